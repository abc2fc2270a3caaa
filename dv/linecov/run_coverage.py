#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the test list, measured with Verilator."""

import argparse
import dataclasses
import heapq
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from concurrent.futures import Future
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
BUILD = ROOT / "build" / "coverage"
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import PYTHON_DIRS, parse_list, passed_cocotb, unit_dir  # noqa: E402

TARGET = 90.0

# Every assertion stays on. Variables without an initial value start at zero
# unless --random-init is given, because several testbenches compare
# uninitialized storage of their own with the design's and need both to agree.
COMMON_FLAGS = [
    "--timing", "--assert", "--coverage-line", "--coverage-user", "--timescale", "1ns/1ps",
    "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # the flop tables give very large functions, which the compiler handles
    # far faster once they are cut into pieces
    "--output-split-cfuncs", "3000",
]

# The top level's evaluation code is compiled with -O1, which runs it about 50
# times faster than -O0, and its construction code, which runs once, with -O0.
# Most unit testbenches simulate for seconds and take minutes to compile, so
# they are compiled with -O0 throughout. Those marked -O1 in tests.txt run for
# minutes at -O0 and get the top level's flags.
TOP_MAKE_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
UNIT_MAKE_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
OPTIMIZE_WORD = "-O1"

# cover points, compiled into every build of this run and into no other
COVERS = ROOT / "rtl" / "covers.f"

# tests measured, by name from dv/tests.txt
MEASURED = HERE / "tests.txt"

# The report counts lines and branches of the RTL (.v) only, so the
# testbenches, checkers and Verilator's own package (.sv) are built without
# line and branch counters. Their cover statements and covergroups stay.
COVERAGE_CONFIG = """`verilator_config
coverage_off -file "*.sv"
coverage_off -file "*.svh"
"""

# Verilator's runtime library is the same for every unit build, so it is
# compiled once and copied into each build folder before make runs.
RUNTIME_SEED = """module kl_runtime_seed;
  initial #1 $finish;
endmodule
"""

COCOTB_TEST = """
import sys
from cocotb_tools.runner import get_runner
module, build, out, plusargs = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
get_runner("verilator").test(test_module=module, hdl_toplevel="kl_top", hdl_toplevel_lang="verilog",
                             build_dir=build, test_dir=out, plusargs=plusargs,
                             results_xml=out + "/results.xml")
"""


def read_pairs(path, what):
    """Lines of 'key  reason', with comments; every key needs a reason."""
    pairs = {}
    errors = []
    if not path.exists():
        return pairs, errors
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            errors.append(f"{path.name}:{number}: {what} '{parts[0]}' has no reason")
            continue
        pairs[parts[0]] = parts[1]
    return pairs, errors


def excluded_lines(name, spec):
    """Line numbers an exclusion names: a range, a whole function or every line with a text."""
    source = (ROOT / name).read_text().splitlines()
    if spec[0].isdigit():
        first, _, last = spec.partition("-")
        return set(range(int(first), int(last or first) + 1))
    if spec.startswith("function "):
        function = spec.split()[1]
        numbers = set()
        inside = False
        for number, text in enumerate(source, 1):
            if re.search(rf"\bfunction\b.*\b{function}\b", text):
                inside = True
            if inside:
                numbers.add(number)
                if re.search(r"\bendfunction\b", text):
                    break
        return numbers
    text = spec.strip('"')
    return {number for number, line in enumerate(source, 1) if text in line}


def read_exclusions(path):
    """Excluded lines per file, from 'rtl/FILE:WHAT  reason' where WHAT is FIRST[-LAST],
    'function NAME' or a quoted text. An exclusion that matches no line is an error."""
    excluded = defaultdict(set)
    errors = []
    if not path.exists():
        return excluded, errors
    pattern = re.compile(r'^(rtl/[\w/]+\.v):(\d+(?:-\d+)?|function \w+|"[^"]+")\s+(\S.*)$')
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        match = pattern.match(text)
        if not match:
            errors.append(f"{path.name}:{number}: expected 'rtl/FILE:WHAT  reason'")
            continue
        if not (ROOT / match[1]).is_file():
            errors.append(f"{path.name}:{number}: no file {match[1]}")
            continue
        lines = excluded_lines(match[1], match[2])
        if not lines:
            errors.append(f"{path.name}:{number}: {match[2]} matches nothing in {match[1]}")
        excluded[match[1]] |= lines
    return excluded, errors


def clean_environment(jobserver=None):
    """The environment without the flags of a make that started this run, whose
    job server and output options must not reach the builds below. The builds
    share the job server of this run instead, when there is one."""
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    if jobserver:
        env["MAKEFLAGS"] = jobserver
    return env


def start_jobserver(jobs):
    """A job server that every make of this run joins, so that the C++
    compiles of all builds together keep to about --jobs processes."""
    fifo = BUILD / "jobserver.fifo"
    fifo.unlink(missing_ok=True)
    os.mkfifo(fifo)
    # kept open for the whole run, so the tokens stay in the pipe
    descriptor = os.open(fifo, os.O_RDWR)
    os.write(descriptor, b"+" * max(0, jobs - 1))
    return f" -j{jobs} --jobserver-auth=fifo:{fifo}"


def run_logged(command, cwd, log_path, timeout, env=None):
    env = clean_environment() if env is None else env
    with open(log_path, "w") as log:
        log.write(" ".join(str(c) for c in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(c) for c in command], cwd=cwd, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def first_error(log_path):
    """The most telling line of a failed build or run."""
    lines = log_path.read_text(errors="replace").splitlines() if log_path.exists() else []
    for pattern in ("%Fatal", "Assertion failed", "%Error", "Error", "FAIL"):
        hits = [l for l in lines if pattern in l and "Verilog $stop" not in l]
        if hits:
            return hits[0].strip()[:160]
    return (lines[-1:] or ["no output"])[0].strip()[:160]


class Scheduler:
    """Worker threads that take the waiting task of lowest priority first.

    A task can wait on the result of another, so the tests of a top-level
    build are queued when that build ends and are then run before the unit
    tests still waiting, because they lie on the longest path of the run.
    """

    def __init__(self, workers):
        self.queue = []
        self.count = 0
        self.ready = threading.Condition()
        self.closed = False
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, priority, function, *args):
        future = Future()
        with self.ready:
            heapq.heappush(self.queue, (priority, self.count, future, function, args))
            self.count += 1
            self.ready.notify()
        return future

    def after(self, first, priority, function, *args):
        """Queue function(first's result, *args) once first is done."""
        future = Future()

        def queue(done):
            if done.exception() is not None:
                future.set_exception(done.exception())
                return
            inner = self.submit(priority, function, done.result(), *args)
            inner.add_done_callback(lambda ended: copy_result(ended, future))

        first.add_done_callback(queue)
        return future

    def work(self):
        while True:
            with self.ready:
                while not self.queue and not self.closed:
                    self.ready.wait()
                if not self.queue:
                    return
                _, _, future, function, args = heapq.heappop(self.queue)
            try:
                future.set_result(function(*args))
            except BaseException as error:  # reported with the test
                future.set_exception(error)

    def close(self):
        with self.ready:
            self.closed = True
            self.ready.notify_all()
        for thread in self.threads:
            thread.join()


def copy_result(source, target):
    if source.exception() is not None:
        target.set_exception(source.exception())
    else:
        target.set_result(source.result())


def run_options(seed, random_init, coverage):
    return [f"+verilator+seed+{seed}", f"+verilator+rand+reset+{2 if random_init else 0}",
            f"+verilator+coverage+file+{coverage}"]


def fresh_folder(test):
    out = BUILD / test.name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    return out


def run_unit(runtime_objects, test, seed, timeout, random_init, jobserver, optimized):
    """Build and run one unit testbench; returns (passed, reason, seconds, coverage file)."""
    out = fresh_folder(test)
    start = time.monotonic()
    coverage = out / "coverage.dat"
    plusargs = [w for w in test.words if w.startswith("+")]
    params = [w for w in test.words if not w.startswith("+")]
    files = unit_dir(test.target) / "files.f"
    if not files.is_file():
        return False, f"no {files.relative_to(ROOT)}", 0.0, None
    if not isinstance(runtime_objects, list):
        return False, runtime_objects, 0.0, None
    config = out / "coverage.vlt"
    config.write_text(COVERAGE_CONFIG)
    verilate = ["verilator", "--cc", "--exe", "--main", *COMMON_FLAGS, "--top-module", "tb",
                config, "-F", files, *covers_for(files), *params, "--Mdir", out / "obj",
                "-o", "sim"]
    status = run_logged(verilate, out, out / "build.log", timeout)
    if status != 0:
        return False, "build: " + first_error(out / "build.log"), time.monotonic() - start, None
    for obj in runtime_objects:
        shutil.copyfile(obj, out / "obj" / obj.name)
    flags = TOP_MAKE_OPT if optimized else UNIT_MAKE_OPT
    make = ["make", *make_jobs(jobserver, 2), "-C", out / "obj", "-f", "Vtb.mk", *flags.split()]
    status = run_logged(make, out, out / "make.log", timeout, clean_environment(jobserver))
    if status != 0:
        return False, "build: " + first_error(out / "make.log"), time.monotonic() - start, None
    run = [out / "obj" / "sim", f"+seed={seed}", *run_options(seed, random_init, coverage),
           *plusargs]
    status = run_logged(run, out, out / "sim.log", timeout)
    seconds = time.monotonic() - start
    log = (out / "sim.log").read_text(errors="replace")
    if status is None:
        return False, f"timed out after {timeout} s", seconds, None
    if status != 0 or not any(l.strip() == "TEST PASSED" for l in log.splitlines()):
        return False, f"run: exit {status}, " + first_error(out / "sim.log"), seconds, None
    (out / "passed").touch()
    return True, "", seconds, coverage


def run_cocotb(built, test, seed, timeout, random_init):
    """Run one cocotb test on its top-level build, with the pass rule of make test."""
    out = fresh_folder(test)
    start = time.monotonic()
    if built is not True:
        return False, built, 0.0, None
    coverage = out / "coverage.dat"
    env = clean_environment()
    for word in test.words:
        name, _, value = word.partition("=")
        env[name] = value
    paths = [str(ROOT / d) for d in PYTHON_DIRS]
    env["PYTHONPATH"] = os.pathsep.join(paths + [env.get("PYTHONPATH", "")])
    env["COCOTB_RANDOM_SEED"] = str(seed)
    command = [sys.executable, "-c", COCOTB_TEST, test.target, top_dir(test.build), out,
               *run_options(seed, random_init, coverage)]
    status = run_logged(command, out, out / "sim.log", timeout, env)
    seconds = time.monotonic() - start
    if status is None:
        return False, f"timed out after {timeout} s", seconds, None
    passed, detail = passed_cocotb(out / "results.xml", test.words)
    if status != 0 or not passed:
        reason = detail if status == 0 else f"exit {status}, " + first_error(out / "sim.log")
        return False, reason, seconds, None
    (out / "passed").touch()
    return True, "", seconds, coverage


def make_jobs(jobserver, jobs):
    """make's own -j, only when there is no shared job server to join."""
    return [] if jobserver else ["-j", str(jobs)]


def listed_files(listing):
    """Source files of a Verilator file list, nested lists included."""
    names = []
    words = listing.read_text().split()
    for index, word in enumerate(words):
        if word.startswith("//") or word.startswith("+"):
            continue
        if word in ("-F", "-f", "-v"):
            continue
        path = (listing.parent / word).resolve()
        if index > 0 and words[index - 1] in ("-F", "-f"):
            names += listed_files(path)
        elif path.suffix in (".v", ".sv"):
            names.append(path)
    return names


def covers_for(listing):
    """Cover files whose bound module a unit testbench compiles. A bind to a
    module that is not compiled would make Verilator look for its file."""
    modules = {p.stem for p in listed_files(listing)}
    chosen = []
    for path in listed_files(COVERS):
        bound = re.search(r"^bind\s+(\w+)", path.read_text(), re.MULTILINE)
        if bound and bound[1] in modules:
            chosen.append(path)
    return chosen


def top_dir(build):
    return BUILD / f"kl_top_{build}"


def build_top(build, timeout, jobs, jobserver):
    """Build kl_top once for every cocotb test of a build; True or the reason it failed.

    cocotb's runner would add --public-flat-rw, which keeps every signal
    visible over VPI. With the clock gates that gave a 26 MB model header whose
    precompilation alone took more than 18 minutes. The tests touch only the
    top-level ports, so the top is built here as the runner would, with only
    kl_top's own signals public.
    """
    import cocotb_tools.config as cocotb_config

    folder = top_dir(build)
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    if not (ROOT / "rtl" / f"build_{build}.f").is_file():
        return f"no rtl/build_{build}.f"
    libs = cocotb_config.libs_dir
    main = cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp"
    lists = ["-F", ROOT / "rtl" / "models.f", "-F", ROOT / "rtl" / f"build_{build}.f",
             "-F", ROOT / "rtl" / "checkers.f", "-F", COVERS]
    config = folder / "coverage.vlt"
    config.write_text(COVERAGE_CONFIG + 'public_flat_rw -module "kl_top" -var "*"\n')
    verilate = ["verilator", "--cc", "--exe", "--vpi", "--top-module", "kl_top", "--prefix", "Vtop",
                "-o", "kl_top", "--Mdir", folder,
                "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
                *COMMON_FLAGS, config, main, *lists]
    status = run_logged(verilate, folder, folder / "build.log", timeout)
    if status != 0:
        return "build: " + first_error(folder / "build.log")
    make = ["make", *make_jobs(jobserver, jobs), "-C", folder, "-f", "Vtop.mk", *TOP_MAKE_OPT.split()]
    status = run_logged(make, folder, folder / "make.log", timeout, clean_environment(jobserver))
    return True if status == 0 else "build: " + first_error(folder / "make.log")


def build_runtime(timeout):
    """Verilator's runtime objects for the unit builds, or the reason they failed."""
    folder = BUILD / "runtime"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    (folder / "seed.sv").write_text(RUNTIME_SEED)
    command = ["verilator", "--binary", *COMMON_FLAGS, "--top-module", "kl_runtime_seed",
               "seed.sv", "--Mdir", "obj", "-o", "seed", "-j", "2", "-MAKEFLAGS", UNIT_MAKE_OPT]
    status = run_logged(command, folder, folder / "build.log", timeout)
    objects = sorted((folder / "obj").glob("verilated*.o"))
    if status != 0 or not objects:
        return "runtime build: " + first_error(folder / "build.log")
    return objects


def rtl_files():
    """Synthesizable sources, as listed for the build, and the headers they include."""
    names = []
    for text in (ROOT / "rtl" / "files.f").read_text().splitlines():
        text = text.split("//", 1)[0].strip()
        if text and not text.startswith(("+", "-")):
            names.append(f"rtl/{text}")
    headers = sorted(p for folder in ("rtl", "rtl/common") for p in (ROOT / folder).glob("*.vh"))
    return names + [str(p.relative_to(ROOT)) for p in headers]


def read_points(path):
    """Line, branch and cover point hits from a merged coverage file.

    A point counts as hit when any instance of any build hit it. A line is
    every source line a line or branch point spans, and a branch is one arm
    of an if or case, told apart by its column. Cover statements are keyed by
    file, line and label, and covergroup bins by file and bin path, so the
    instances of one checker add up.
    """
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    unparsed = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in path.read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if not match:
            if text.strip() and not text.startswith("#"):
                unparsed.append(text[:80])
            continue
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:])
        hits = int(match[2])
        name = os.path.relpath(os.path.normpath(fields.get("f", "")), ROOT)
        kind = fields.get("t", "")
        line = int(fields.get("l", "0"))
        if kind == "user":
            covers[(name, fields.get("o", "") or f"line {line}")] += hits
            continue
        if kind == "covergroup":
            covers[(name, fields.get("h", ""))] += hits
            continue
        if kind not in ("line", "branch"):
            continue
        for span in fields.get("S", str(line)).split(","):
            first, _, last = span.partition("-")
            for number in range(int(first), int(last or first) + 1):
                lines[name][number] += hits
        if kind == "branch":
            branches[name][(line, int(fields.get("n", "0")), fields.get("o", ""))] += hits
    return lines, branches, covers, unparsed


def checker_files():
    """Checker and cover sources read by the top-level builds of this run."""
    names = []
    for listing in (ROOT / "rtl" / "checkers.f", COVERS):
        for text in listing.read_text().splitlines():
            text = text.split("//", 1)[0].strip()
            if text and not text.startswith(("+", "-")):
                names.append(f"rtl/{text}")
    return names


def declared_covers():
    """Labelled cover statements and covergroups, per checker file."""
    labels = []
    groups = []
    for name in checker_files():
        source = (ROOT / name).read_text().splitlines()
        for number, text in enumerate(source):
            label = re.match(r"^\s*(\w+)\s*:\s*$", text)
            if label and number + 1 < len(source) and re.match(r"^\s*cover\b", source[number + 1]):
                labels.append((name, label[1]))
            group = re.match(r"^\s*covergroup\s+(\w+)", text)
            if group:
                groups.append((name, group[1]))
    return labels, groups


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(merged, exclusions, out):
    """Write the report; returns the files below target and the cover point errors."""
    lines, branches, covers, unparsed = read_points(merged)
    rows = []
    below = []
    sums = [0, 0, 0, 0]
    for name in rtl_files():
        skip = exclusions.get(name, set())
        file_lines = {n: h for n, h in lines.get(name, {}).items() if n not in skip}
        file_branches = {k: h for k, h in branches.get(name, {}).items() if k[0] not in skip}
        counts = [sum(h > 0 for h in file_lines.values()), len(file_lines),
                  sum(h > 0 for h in file_branches.values()), len(file_branches)]
        sums = [a + b for a, b in zip(sums, counts)]
        line_pct = percent(counts[0], counts[1])
        branch_pct = percent(counts[2], counts[3])
        measured = name in lines
        code = re.sub(r"//[^\n]*|/\*.*?\*/", "", (ROOT / name).read_text(), flags=re.S)
        procedural = re.search(r"\b(always|initial|function|task)\b", code)
        if not measured and not procedural:
            note = "no procedural code"
        elif not measured:
            note = "not measured"
        elif line_pct < TARGET or branch_pct < TARGET:
            note = "below target"
        else:
            note = ""
        if note in ("not measured", "below target"):
            below.append(name)
        rows.append((name, f"{counts[0]}/{counts[1]}", line_pct, f"{counts[2]}/{counts[3]}",
                     branch_pct, note))

    width = max(len(r[0]) for r in rows)
    text = [f"{'file'.ljust(width)}  {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}"]
    for name, line_count, line_pct, branch_count, branch_pct, note in rows:
        text.append(f"{name.ljust(width)}  {line_count:>11} {line_pct:6.1f}  {branch_count:>11} "
                    f"{branch_pct:6.1f}  {note}".rstrip())
    text.append(f"{'total'.ljust(width)}  {sums[0]}/{sums[1]:<5} {percent(sums[0], sums[1]):6.1f}"
                f"  {sums[2]}/{sums[3]:<5} {percent(sums[2], sums[3]):6.1f}")
    text.append(f"target {TARGET:.0f}% of lines and branches in every file")

    # every cover point with its hits; a declared one that left no record was
    # never compiled into any build, which fails like a miss
    problems = [f"unparsed line in {merged.name}: {u}" for u in unparsed]
    labels, groups = declared_covers()
    seen_labels = {(n, k.rsplit(".", 1)[-1]) for n, k in covers}
    seen_groups = {(n, k.split(".", 1)[0]) for n, k in covers}
    problems += [f"{n} {label}: not in any build" for n, label in labels
                 if (n, label) not in seen_labels]
    problems += [f"{n} covergroup {group}: not in any build" for n, group in groups
                 if (n, group) not in seen_groups]
    text.append("")
    text.append(f"{'cover point'.ljust(64)} {'hits':>9}")
    for (name, key), hits in sorted(covers.items()):
        point = f"{Path(name).stem} {key}"
        text.append(f"{point.ljust(64)} {hits:>9}{'  NOT HIT' if hits == 0 else ''}")
        if hits == 0:
            problems.append(f"{name} {key}: never hit")
    hit = sum(h > 0 for h in covers.values())
    text.append(f"cover points {hit}/{len(covers)} hit")
    text += [f"ERROR cover point {p}" for p in problems]
    out.write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return below, problems


def read_measured(path, tests):
    """The measured tests, in the order listed, the unit tests whose evaluation
    code is optimized, and the errors of the list.

    A cocotb test may be followed by NAME=VALUE words, which replace or add to
    the words of its line in dv/tests.txt (a COCOTB_TEST_FILTER, say), and a
    unit test by -O1 alone.
    """
    by_name = {t.name: t for t in tests}
    chosen = []
    optimized = set()
    errors = []
    if not path.is_file():
        return chosen, optimized, [f"no {path.relative_to(ROOT)}"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        name, extra = words[0], words[1:]
        where = f"{path.name}:{number}"
        if name not in by_name:
            errors.append(f"{where}: no test named '{name}' in dv/tests.txt")
        elif name in {t.name for t in chosen}:
            errors.append(f"{where}: '{name}' is listed twice")
        elif by_name[name].kind == "sv" and extra == [OPTIMIZE_WORD]:
            chosen.append(by_name[name])
            optimized.add(name)
        elif extra and by_name[name].kind == "sv":
            errors.append(f"{where}: a unit test takes {OPTIMIZE_WORD} alone")
        elif extra and (by_name[name].kind != "cocotb" or
                        any("=" not in w or w.startswith("=") for w in extra)):
            errors.append(f"{where}: only a cocotb test takes NAME=VALUE words")
        else:
            test = by_name[name]
            given = dict(w.split("=", 1) for w in extra)
            kept = [w for w in test.words if w.split("=", 1)[0] not in given]
            chosen.append(dataclasses.replace(test, words=kept + extra))
    return chosen, optimized, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*",
                        help="tests to run (default: those of dv/linecov/tests.txt)")
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.txt"))
    parser.add_argument("--measured", default=str(MEASURED),
                        help="the tests that the run measures, by name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build or run")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--random-init", action="store_true",
                        help="start every variable without an initial value at random")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the coverage files of an earlier run")
    args = parser.parse_args()

    tests, errors = parse_list(Path(args.list))
    measured, optimized, measured_errors = read_measured(Path(args.measured), tests)
    waived, waiver_errors = read_pairs(HERE / "waivers.txt", "waived test")
    exclusions, exclusion_errors = read_exclusions(HERE / "exclusions.txt")
    errors += measured_errors + waiver_errors + exclusion_errors
    errors += [f"waivers.txt names no test '{n}'" for n in waived if n not in
               {t.name for t in tests}]
    if args.names:
        listed = {t.name: t for t in measured}
        by_name = {t.name: listed.get(t.name, t) for t in tests}
        errors += [f"no test named '{n}'" for n in args.names if n not in by_name]
        tests = [by_name[n] for n in args.names if n in by_name]
    else:
        tests = measured
    others = [t.name for t in tests if t.kind not in ("sv", "cocotb")]
    tests = [t for t in tests if t.kind in ("sv", "cocotb")]
    if others:
        print(f"not run, no RTL in them: {' '.join(others)}")
    for error in errors:
        print(f"ERROR {error}")
    BUILD.mkdir(parents=True, exist_ok=True)

    failed = []
    files = []
    start = time.monotonic()
    if args.report_only:
        files = [BUILD / t.name / "coverage.dat" for t in tests
                 if (BUILD / t.name / "passed").is_file()]
    else:
        width = max((len(t.name) for t in tests), default=4)
        jobs = max(1, args.jobs)
        jobserver = start_jobserver(jobs)
        scheduler = Scheduler(jobs)
        # The top-level builds come first, because they and their tests are
        # the longest path. Unit tests follow in the order listed.
        futures = {}
        for build in sorted({t.build for t in tests if t.kind == "cocotb"}):
            built = scheduler.submit((0, 0), build_top, build, args.timeout, jobs, jobserver)
            for test in tests:
                if test.kind == "cocotb" and test.build == build:
                    futures[test.name] = scheduler.after(built, (1, test.line), run_cocotb, test,
                                                         args.seed, args.timeout, args.random_init)
        runtime = scheduler.submit((0, 1), build_runtime, args.timeout)
        for index, test in enumerate(tests):
            if test.kind == "sv":
                futures[test.name] = scheduler.after(runtime, (2, index), run_unit, test,
                                                     args.seed, args.timeout, args.random_init,
                                                     jobserver, test.name in optimized)
        for test in tests:
            try:
                passed, reason, seconds, coverage = futures[test.name].result()
            except Exception as error:  # a crash of the runner fails the test
                passed, reason, seconds, coverage = False, f"runner: {error!r}", 0.0, None
            if passed:
                state, note = "PASS ", ""
                files.append(coverage)
            elif test.name in waived:
                state, note = "WAIVE", waived[test.name]
            else:
                state, note = "FAIL ", reason
                failed.append(test.name)
            print(f"{state} {test.name.ljust(width)} {seconds:7.1f} s  {note}".rstrip(),
                  flush=True)
        scheduler.close()

    if not files:
        print("ERROR no coverage data")
        return 1
    merged = BUILD / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    below, problems = report(merged, exclusions, BUILD / "report.txt")
    print(f"{len(files)} tests measured, {len(failed)} failed, {len(below)} files below target, "
          f"{len(problems)} cover point errors, {time.monotonic() - start:.0f} s")
    return 1 if failed or below or problems or errors else 0


if __name__ == "__main__":
    sys.exit(main())
