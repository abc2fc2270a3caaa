#!/usr/bin/env python3
"""Run the mutants of dv/mutants/mutants.tsv against their tests."""

import argparse
import os
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from prove import prove
from table import (EQUIVALENT, ROOT, TABLE, WAIVERS, read_equivalent, read_table,
                   read_waivers, unit_of, unit_stems)

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BUILD = ROOT / "build" / "mutants"
SIM = ROOT / "tools" / "sim"


def line_gone(row):
    path = ROOT / row["file"]
    lines = path.read_text().splitlines() if path.is_file() else []
    if row["line"] <= len(lines) and lines[row["line"] - 1].strip() == row["old"]:
        return None
    moved = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    return f"old text now at line {moved[0]}" if len(moved) == 1 else "old text not found"


def make_copy(folder, test, row=None):
    """Copy the RTL and the unit testbenches, then plant the mutant if any."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv" / "unit", folder / "dv" / "unit")
    if test is not None and test.kind == "sv":
        own = run_tests.unit_dir(test.target).relative_to(ROOT)
        if not (folder / own).exists():
            shutil.copytree(ROOT / own, folder / own)
    if row is not None:
        path = folder / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        text = lines[row["line"] - 1]
        indent = text[:len(text) - len(text.lstrip())]
        lines[row["line"] - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))


def builds(folder, unit):
    """Elaborate the unit's top module from the copy with its default parameters."""
    rtl = folder / "rtl"
    command = ["slang", "--quiet", "--timescale", "1ns/1ps", "--top", f"kl_{unit}",
               "-I", str(rtl), "-I", str(rtl / "common"), "--libext", ".v",
               "-y", str(rtl), "-y", str(rtl / "common"), "-y", str(rtl / "models"),
               str(rtl / f"kl_{unit}.v")]
    with open(folder / "build.log", "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode == 0


def simulate(folder, test, seed, timeout):
    """Run one test on the copy: (passed, None) or (None, reason) when it could not tell."""
    out = folder / "sim"
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    if test.kind == "sv":
        files = folder / run_tests.unit_dir(test.target).relative_to(ROOT) / "files.f"
        command = [str(SIM), "sv", "--dir", str(out), "--top", "tb", "--seed", str(seed),
                   "-F", str(files)] + test.words
    else:
        rtl = folder / "rtl"
        command = [str(SIM), "cocotb", "--dir", str(out), "--top", "kl_top",
                   "--module", test.target, "--seed", str(seed),
                   "-F", str(rtl / "models.f"), "-F", str(rtl / f"build_{test.build}.f"),
                   "-F", str(rtl / "checkers.f")] + test.words

    environment = dict(os.environ)
    environment["KL_PYTHON"] = sys.executable
    environment["PATH"] = os.path.dirname(sys.executable) + os.pathsep + environment["PATH"]
    paths = [str(ROOT / d) for d in run_tests.PYTHON_DIRS]
    if environment.get("PYTHONPATH"):
        paths.append(environment["PYTHONPATH"])
    environment["PYTHONPATH"] = os.pathsep.join(paths)

    with open(out / "run.log", "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, f"timed out after {timeout} s"

    # the testbench's cycle watchdog ends in $fatal, so it counts as a failure
    if test.kind == "sv":
        log_path = out / "sim.log"
        log = log_path.read_text(errors="replace") if log_path.exists() else ""
        return status == 0 and run_tests.passed_sv(log), None
    passed, _ = run_tests.passed_cocotb(out / "results.xml")
    return status == 0 and passed, None


def run_row(row, test, args):
    """Outcome of one mutant: killed, survived, equivalent, no build, line gone, timed out,
    no test."""
    start = time.monotonic()
    gone = line_gone(row)
    if gone:
        return "line gone", gone, 0.0
    folder = BUILD / row["id"]
    make_copy(folder, test, row)
    if not builds(folder, row["unit"]):
        return "no build", f"see {(folder / 'build.log').relative_to(ROOT)}", 0.0
    if test is None:
        return "no test", "", time.monotonic() - start
    passed, problem = simulate(folder, test, args.seed, args.timeout)
    seconds = time.monotonic() - start
    if problem:
        return "timed out", problem, seconds
    where = (folder / "sim" / "sim.log").relative_to(ROOT)
    if passed and row["id"] in args.equivalent:
        proved, note = prove(row, folder, args.timeout, args.equivalent[row["id"]])
        return ("equivalent" if proved else "survived"), note, time.monotonic() - start
    return ("survived" if passed else "killed"), f"see {where}", seconds


def run_baseline(unit, test, args):
    """The test and the build check must pass on an unchanged copy first."""
    folder = BUILD / "baseline" / f"{unit}-{test.name if test else 'build'}"
    make_copy(folder, test)
    if not builds(folder, unit):
        return f"kl_{unit} does not build unchanged, see {(folder / 'build.log').relative_to(ROOT)}"
    if test is None:
        return None
    passed, problem = simulate(folder, test, args.seed, args.timeout)
    if problem or not passed:
        where = (folder / "sim" / "sim.log").relative_to(ROOT)
        return f"{test.name} fails unchanged: {problem or 'see ' + str(where)}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutants to run (default: all)")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--waivers", type=Path, default=WAIVERS)
    parser.add_argument("--list", type=Path, default=ROOT / "dv" / "tests.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per simulation")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    # table, waivers and tests
    rows, errors = read_table(args.table)
    waivers, waiver_errors = read_waivers(args.waivers, {row["id"] for row in rows})
    errors += waiver_errors
    equivalent, equivalent_errors = read_equivalent(EQUIVALENT, {row["id"] for row in rows})
    errors += equivalent_errors
    args.equivalent = equivalent
    tests, list_errors = run_tests.parse_list(args.list)
    errors += list_errors
    tests = {test.name: test for test in tests}
    stems = unit_stems()
    if args.ids:
        unknown = sorted(set(args.ids) - {row["id"] for row in rows})
        errors += [f"no mutant {name} in the table" for name in unknown]
        rows = [row for row in rows if row["id"] in args.ids]
    for row in rows:
        row["unit"] = unit_of(row["file"], stems)
        if row["test"] and row["test"] not in tests:
            errors.append(f"{row['id']}: no test {row['test']} in {args.list.name}")
        if row["status"] == "ci" and not row["test"]:
            errors.append(f"{row['id']}: in CI but no test is named")
    for error in errors:
        print(f"ERROR {error}")
    if not rows:
        print("ERROR no mutant selected")
        return 1

    BUILD.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # Each unit and test pair queues its mutants as soon as its own check
        # passes, and the pairs with the most mutants start first.
        def check_then_queue(pair, pair_rows):
            problem = run_baseline(pair[0], tests.get(pair[1]), args)
            if problem:
                return problem, {}
            return None, {row["id"]: pool.submit(run_row, row, tests.get(row["test"]), args)
                          for row in pair_rows}

        by_pair = {}
        for row in rows:
            by_pair.setdefault((row["unit"], row["test"]), []).append(row)
        pairs = sorted(by_pair, key=lambda pair: (-len(by_pair[pair]), pair))
        checks = {pair: pool.submit(check_then_queue, pair, by_pair[pair]) for pair in pairs}
        baseline = {pair: future.result() for pair, future in checks.items()}

        # report in table order
        counts = {}
        failing = 0
        for row in rows:
            problem, queued = baseline[row["unit"], row["test"]]
            outcome, note, seconds = (("error", problem, 0.0) if problem
                                      else queued[row["id"]].result())
            if outcome == "survived" and row["id"] in waivers:
                outcome, note = "waived", waivers[row["id"]]
            counts[outcome] = counts.get(outcome, 0) + 1
            fails = row["status"] == "ci" and outcome not in ("killed", "equivalent", "waived")
            failing += fails
            where = f"{row['file']}:{row['line']}"
            print(f"{outcome.upper():9} {row['id']:4} {row['status']:5} {where:32} "
                  f"{row['kind']:7} {row['test'] or '-':24} {seconds:6.1f} s  {note}".rstrip(),
                  flush=True)

    print("mutants: " + ", ".join(f"{n} {name}" for name, n in sorted(counts.items())))
    print(f"{failing} of {sum(r['status'] == 'ci' for r in rows)} mutants in CI not killed")
    return 1 if failing or errors else 0


if __name__ == "__main__":
    sys.exit(main())
