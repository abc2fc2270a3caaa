#!/usr/bin/env python3
"""Run the tests listed in dv/tests.txt in parallel and summarize them."""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SIM = ROOT / "tools" / "sim"
BUILD = ROOT / "build" / "tests"
PYTHON_DIRS = ["dv/tests", "dv/model", "dv/tabdesign", "dv"]


@dataclass
class Test:
    kind: str
    name: str
    line: int
    target: str = ""
    build: str = ""
    words: list = field(default_factory=list)


@dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    seconds: float
    cpu_seconds: float = 0.0
    sim_ns: float | None = None


def build_words(build, words):
    """The test's words with KL_<PARAMETER> for every -G of the build list.

    The testbench learns the build from these, so a test line that names a
    different value for one of them is refused.
    """
    given = dict(word.split("=", 1) for word in words)
    added = []
    for text in build.read_text().splitlines():
        text = text.split("//", 1)[0].strip()
        if not text.startswith("-G") or "=" not in text:
            continue
        name, value = text[2:].split("=", 1)
        key = f"KL_{name}"
        if key in given and given[key] != value:
            return None, f"{key}={given[key]} disagrees with {build.name} ({name}={value})"
        if key not in given:
            added.append(f"{key}={value}")
    return words + added, None


def parse_list(path):
    tests = []
    errors = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        try:
            words = shlex.split(text)
        except ValueError as error:
            errors.append(f"{path.name}:{number}: {error}")
            continue
        kind = words[0]
        if kind == "sv" and len(words) >= 3:
            extra = words[3:]
            bad = [w for w in extra if not (w.startswith("-G") or w.startswith("+"))]
            if bad:
                errors.append(f"{path.name}:{number}: unexpected words {bad}")
                continue
            tests.append(Test("sv", words[1], number, target=words[2], words=extra))
        elif kind == "cocotb" and len(words) >= 4:
            extra = words[4:]
            bad = [w for w in extra if "=" not in w or w.startswith("=")]
            if bad:
                errors.append(f"{path.name}:{number}: expected NAME=VALUE, got {bad}")
                continue
            build = ROOT / "rtl" / f"build_{words[3]}.f"
            if build.is_file():
                extra, problem = build_words(build, extra)
                if problem:
                    errors.append(f"{path.name}:{number}: {problem}")
                    continue
            tests.append(
                Test("cocotb", words[1], number, target=words[2], build=words[3], words=extra)
            )
        elif kind == "py" and len(words) >= 3:
            tests.append(Test("py", words[1], number, target=words[2], words=words[3:]))
        else:
            errors.append(f"{path.name}:{number}: cannot parse '{text}'")
    names = [t.name for t in tests]
    for name in sorted({n for n in names if names.count(n) > 1}):
        errors.append(f"{path.name}: test name '{name}' appears more than once")
    return tests, errors


def parse_known(path):
    known = {}
    if not path.exists():
        return known
    for text in path.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            parts = text.split(None, 1)
            known[parts[0]] = parts[1] if len(parts) > 1 else "no reason given"
    return known


def unit_dir(target):
    path = ROOT / target
    if "/" not in target:
        path = ROOT / "dv" / "unit" / target
    return path


def command_for(test, seed, out, sim_options):
    if test.kind == "sv":
        folder = unit_dir(test.target)
        files = folder / "files.f"
        if not files.is_file():
            return None, f"no {files.relative_to(ROOT)}"
        command = [str(SIM), "sv", "--dir", str(out), "--top", "tb", "--seed", str(seed)]
        command += sim_options
        return command + ["-F", str(files)] + test.words, None

    if test.kind == "py":
        return [sys.executable, "-m", test.target] + test.words, None

    build = ROOT / "rtl" / f"build_{test.build}.f"
    if not build.is_file():
        return None, f"no rtl/build_{test.build}.f"
    command = [str(SIM), "cocotb", "--dir", str(out), "--top", "kl_top"]
    command += sim_options
    command += ["--module", test.target, "--seed", str(seed)]
    command += ["-F", str(ROOT / "rtl" / "models.f"), "-F", str(build)]
    command += ["-F", str(ROOT / "rtl" / "checkers.f")]
    return command + test.words, None


def passed_sv(log):
    return any(line.strip() == "TEST PASSED" for line in log.splitlines())


def passed_cocotb(results, words=()):
    if not results.is_file():
        return False, "no results.xml"
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        return False, f"results.xml unreadable: {error}"
    cases = root.findall(".//testcase")
    # Every alternative of a test filter must select a test, so a misspelt
    # name cannot drop a test without notice.
    names = [f"{c.get('classname')}.{c.get('name')}" for c in cases]
    for word in words:
        if word.startswith("COCOTB_TEST_FILTER="):
            for pattern in word.split("=", 1)[1].split("|"):
                if not any(re.search(pattern, name) for name in names):
                    return False, f"test filter '{pattern}' selects no test"
    failed = [c.get("name") for c in cases if c.find("failure") is not None
              or c.find("error") is not None]
    run = [c for c in cases if c.find("skipped") is None]
    if not run:
        return False, "results.xml lists no test that ran"
    if failed:
        return False, "failed: " + ", ".join(failed)
    return True, f"{len(run)} cocotb tests"


def sim_time_sv(log):
    """Simulated time in ns from the line that tools/sim adds at the end."""
    found = re.findall(r"^simulated time: (\d+) ps$", log, re.MULTILINE)
    return int(found[-1]) / 1000 if found else None


def sim_time_cocotb(log):
    """Simulated time in ns from the total line of cocotb's summary."""
    found = re.findall(r"\*\* TESTS=\d+ PASS=\d+ FAIL=\d+ SKIP=\d+.*?\s+([0-9.]+)\s+[0-9.]+\s+[0-9.]+\s+\*\*",
                       log)
    return float(found[-1]) if found else None


def wait_with_usage(process, timeout):
    """Exit status and CPU seconds of the process and of its waited-for children."""
    deadline = time.monotonic() + timeout
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            raise subprocess.TimeoutExpired(process.args, timeout)
        time.sleep(delay)
        delay = min(delay * 2, 0.5)


def run_one(test, seed, timeout, sim_options, started=None):
    out = BUILD / test.name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    start = time.monotonic()
    if started:
        started()
    command, problem = command_for(test, seed, out, sim_options)
    if command is None:
        return Result(test, False, problem, 0.0)

    environment = dict(os.environ)
    environment["KL_PYTHON"] = sys.executable
    environment["PATH"] = os.path.dirname(sys.executable) + os.pathsep + environment["PATH"]
    paths = [str(ROOT / d) for d in PYTHON_DIRS]
    if environment.get("PYTHONPATH"):
        paths.append(environment["PYTHONPATH"])
    environment["PYTHONPATH"] = os.pathsep.join(paths)

    with open(out / "run.log", "w") as runner_log:
        runner_log.write(shlex.join(command) + "\n")
        process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=runner_log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status, cpu = wait_with_usage(process, timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return Result(test, False, f"timed out after {timeout} s",
                          time.monotonic() - start)
    seconds = time.monotonic() - start
    result = Result(test, False, "", seconds, cpu)

    if test.kind == "py":
        where = (out / "run.log").relative_to(ROOT)
        if status != 0:
            result.reason = f"exit {status}, see {where}"
            return result
        result.passed = True
        return result

    log_path = out / "sim.log"
    log = log_path.read_text(errors="replace") if log_path.exists() else ""
    where = log_path.relative_to(ROOT)
    if test.kind == "sv":
        result.sim_ns = sim_time_sv(log)
        if status != 0:
            result.reason = f"exit {status}, see {where}"
        elif not passed_sv(log):
            result.reason = f"no TEST PASSED line, see {where}"
        elif result.sim_ns is None:
            result.reason = f"no simulated time, see {where}"
        else:
            result.passed = True
        return result

    result.sim_ns = sim_time_cocotb(log)
    ok, detail = passed_cocotb(out / "results.xml", test.words)
    if status != 0 and ok:
        ok, detail = False, f"exit {status}"
    if ok and result.sim_ns is None:
        ok, detail = False, "no simulated time in cocotb's summary"
    result.passed = ok
    result.reason = f"{detail}, see {where}" if not ok else detail
    return result


def read_times(path):
    """CPU seconds per test from a table that --save-times wrote."""
    times = {}
    if not path.exists():
        return times
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split()
        try:
            times[words[0]] = float(words[1])
        except (IndexError, ValueError):
            raise SystemExit(f"ERROR {path.name}:{number}: cannot parse '{text}'")
    return times


def save_times(path, results, tests):
    """Merge this run's passed tests into the table and rewrite it."""
    listed = {t.name for t in tests}
    rows = {}
    if path.exists():
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split()
            if len(words) == 3 and words[0] in listed:
                rows[words[0]] = words[1:]
    for result in results:
        if result.passed:
            sim = "-" if result.sim_ns is None else f"{result.sim_ns:.0f}"
            rows[result.test.name] = [f"{result.cpu_seconds:.1f}", sim]
    width = max((len(name) for name in rows), default=4)
    lines = [
        "# Generated by dv/run_tests.py --save-times from measured runs, do not edit.",
        "# The runner starts the tests with the most CPU seconds first.",
        f"# {'test'.ljust(width - 2)} cpu_s  sim_ns",
    ]
    lines += [f"{name.ljust(width)} {cpu:>6} {sim}" for name, (cpu, sim) in sorted(rows.items())]
    path.write_text("\n".join(lines) + "\n")


def write_table(path, results, known):
    """This run's wall, CPU and simulated time of every test."""
    width = max(len(r.test.name) for r in results)
    lines = [f"{'test'.ljust(width)} {'kind':6} {'state':5} {'wall_s':>8} {'cpu_s':>8} "
             f"{'sim_ns':>12} {'ns_per_cpu_s':>12}"]
    for r in results:
        state = ("XPASS" if r.passed else "KNOWN") if r.test.name in known else \
            ("PASS" if r.passed else "FAIL")
        sim = "-" if r.sim_ns is None else f"{r.sim_ns:.0f}"
        rate = "-" if r.sim_ns is None or r.cpu_seconds <= 0 else f"{r.sim_ns / r.cpu_seconds:.0f}"
        lines.append(f"{r.test.name.ljust(width)} {r.test.kind:6} {state:5} {r.seconds:8.1f} "
                     f"{r.cpu_seconds:8.1f} {sim:>12} {rate:>12}")
    cpu = sum(r.cpu_seconds for r in results)
    sim = sum(r.sim_ns or 0 for r in results)
    lines.append(f"{'total'.ljust(width)} {'':6} {'':5} {'':>8} {cpu:8.1f} {sim:12.0f}")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="tests to run (default: all)")
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.txt"))
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_failures.txt"))
    parser.add_argument("--times", default=str(ROOT / "dv" / "test_times.txt"),
                        help="CPU seconds per test, longest started first")
    parser.add_argument("--save-times", action="store_true",
                        help="merge the passed tests' times into the --times table")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    # One thread a run cost a little less CPU than the simulator's own choice
    # with runs side by side, and gave the same results.
    parser.add_argument("--sim-threads", type=int, default=1,
                        help="simulator threads per run, 0 for the simulator's own choice")
    parser.add_argument("--started-all", metavar="FILE",
                        help="file created once the last test has started")
    args = parser.parse_args()
    sim_options = ["--threads", str(args.sim_threads)] if args.sim_threads else []

    tests, errors = parse_list(Path(args.list))
    known = parse_known(Path(args.known))
    times = read_times(Path(args.times))
    if args.names:
        wanted = set(args.names)
        unknown = sorted(wanted - {t.name for t in tests})
        errors += [f"no test named '{name}'" for name in unknown]
        tests = [t for t in tests if t.name in wanted]
    for error in errors:
        print(f"ERROR {error}")
    if not tests:
        print("ERROR no test selected")

    width = max((len(t.name) for t in tests), default=4)
    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # Tests start longest first by the table, and tests missing from it
        # before those, because a new test may be long. Results are still
        # printed in list order.
        order = sorted(tests, key=lambda t: (t.name in times, -times.get(t.name, 0.0)))
        # the marker lets later checks start on the cores that free up
        lock = threading.Lock()
        begun = 0

        def started():
            nonlocal begun
            with lock:
                begun += 1
                if begun == len(order) and args.started_all:
                    marker.parent.mkdir(parents=True, exist_ok=True)
                    marker.touch()

        if args.started_all:
            marker = Path(args.started_all)
            marker.unlink(missing_ok=True)
        submitted = {id(t): pool.submit(run_one, t, args.seed, args.timeout, sim_options, started)
                     for t in order}
        for test in tests:
            result = submitted[id(test)].result()
            results.append(result)
            name = result.test.name.ljust(width)
            sim = "-" if result.sim_ns is None else f"{result.sim_ns:,.0f}"
            timing = f"{result.seconds:7.1f} s {result.cpu_seconds:7.1f} s cpu {sim:>13} ns"
            if result.test.name in known:
                state = "XPASS" if result.passed else "KNOWN"
                note = "listed as a known failure but passed" if result.passed \
                    else known[result.test.name]
            else:
                state = "PASS " if result.passed else "FAIL "
                note = result.reason
            print(f"{state} {name} {timing}  {note}".rstrip(), flush=True)

    if results:
        write_table(BUILD / "times.txt", results, known)
    if args.save_times:
        save_times(Path(args.times), results, parse_list(Path(args.list))[0])

    counted = [r for r in results if r.test.name not in known]
    passed = sum(r.passed for r in counted)
    failed = len(counted) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or errors or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
