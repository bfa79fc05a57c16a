#!/usr/bin/env python3
"""Runs the front-end tests of dv/tests/list under the simulator and Verilator.

Environment:
  SIM              simulator command (compiles and runs in one call)
  SIM_SEED         its seed option, with the word SEED standing for the seed
  SIM_RANDOM_TEMPLATE  its random-initial-state options, with the words SEED and MODULE
  VERILATOR        Verilator command (default: verilator)
  RTL_ROOT         RTL tree to test (default: rtl of this tree)
  WH_JOB_POOL      named pipe of a job pool shared with other scripts (see job_slot.sh)
"""

import argparse
import concurrent.futures
import contextlib
import fcntl
import os
import re
import shlex
import signal
import stat
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TOP = "wh_tb_top"
DUT = "wh_ifu"
ENV_DIR = ROOT / "dv" / "tb" / "env"
REF_DIR = ROOT / "dv" / "tb" / "ref"
CASES_DIR = ROOT / "build" / "cases"
FAIL_PATTERNS = re.compile(r"TEST FAILED|%Error|^ERROR|Assertion failed|assertion failed",
                           re.MULTILINE)
MEASURE = re.compile(r"^measure: (\S+) (\S+)$", re.MULTILINE)

# CHECKS
# A known line names the checks it excuses. Every failing line of a log is
# given one of these names, and a line that gets none fails as unparsed.
CHECKS = ("stream", "progress", "protocol", "registers", "prediction", "redirect-latency",
          "redirect-latency-uc", "redirect-latency-ic", "delivery-rate", "uc-share", "prefetch-use", "miss-reduction", "case", "assertion",
          "setup", "run")
# Message prefixes of the bench, each with its check.
PREFIX_CHECK = {name: name for name in CHECKS}
PREFIX_CHECK.update({
    "check": "stream",
    "backend": "stream",
    "micro-op mismatch": "stream",
    "port": "protocol",
    "axi": "protocol",
    "apb": "protocol",
    "walker": "protocol",
})
PREFIX = re.compile(r"^(%s):" % "|".join(
    re.escape(p) for p in sorted(PREFIX_CHECK, key=len, reverse=True)))
SIM_ERROR = re.compile(r"^ERROR: (?:(\S+?):(\d+): )?(.*)$")
SIM_SCOPE = re.compile(r"^\s+Time: .*Scope: (\S+)")
# Verilator names a source file without its folder.
BENCH_SOURCE = re.compile(r"(^|/)(dv/tb/|wh_tb_|wh_ref_)")
VERILATOR_ERROR = re.compile(
    r"^(?:\[\d+\] )?%Error: (?:(\S+?):(\d+): )?(?:Assertion failed in (\S+?): )?(.*)$")
# A run listed as known goes on past its failures to the end of its program,
# so that every other check still sees the whole run.
KNOWN_ERROR_LIMIT = 100000
STOP_NOTE = re.compile(r"^note: (the run stopped on its errors.*)$", re.MULTILINE)


class Test:
    def __init__(self, name, program, build, seed, plusargs):
        self.name = name
        self.program = program
        self.build = build
        self.seed = seed
        self.plusargs = plusargs
        self.known = None  # a Known, when listed as failing

    @property
    def random_init(self):
        return "random_init" in self.plusargs

    def sim_plusargs(self):
        args = [a for a in self.plusargs if a != "random_init"]
        if self.known:
            args.append(f"+error_limit={KNOWN_ERROR_LIMIT}")
        return [f"+case={CASES_DIR / self.program}", f"+seed={self.seed}"] + args


class Comparison:
    """A figure of one test against the same figure of another.

    "compare NAME TEST BASELINE MEASURE MIN_PCT" passes when MEASURE of TEST
    is at least MIN_PCT percent below MEASURE of BASELINE, and both tests
    passed under the same simulator. A short reduction fails the check
    miss-reduction.
    """

    def __init__(self, name, test, baseline, measure, min_pct):
        self.name = name
        self.test = test
        self.baseline = baseline
        self.measure = measure
        self.min_pct = min_pct
        self.known = None


class Known:
    """A known line: the checks whose failures it excuses, and the reason."""

    def __init__(self, checks, reason):
        self.checks = checks
        self.reason = reason

    def __str__(self):
        return f"{','.join(self.checks)}: {self.reason}"


# JOB POOL
# The slots this process holds go back to the pool when it is stopped by a
# signal, or the other stages would run on fewer slots from then on. Threads
# still waiting for a slot may take them first, so those hand any slot they
# get straight back, and the exit waits a moment for them.
held_slots = {}
held_lock = threading.RLock()
stopping = threading.Event()


def release_and_exit(number, frame):
    stopping.set()
    with held_lock:
        for handle, token in held_slots.values():
            os.write(handle, token)
        held_slots.clear()
    time.sleep(1)
    os._exit(128 + number)


if os.environ.get("WH_JOB_POOL") and threading.current_thread() is threading.main_thread():
    for stop in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(stop, release_and_exit)


@contextlib.contextmanager
def job_slot():
    """Holds one slot of the shared pool, when there is one, while a build or
    a test runs."""
    path = os.environ.get("WH_JOB_POOL")
    if not path or not os.path.exists(path) or not stat.S_ISFIFO(os.stat(path).st_mode):
        yield
        return
    handle = os.open(path, os.O_RDWR)
    key = object()
    try:
        token = os.read(handle, 1)
        if stopping.is_set():
            os.write(handle, token)
            threading.Event().wait()
        with held_lock:
            held_slots[key] = (handle, token)
        try:
            yield
        finally:
            with held_lock:
                if held_slots.pop(key, None):
                    os.write(handle, token)
    finally:
        os.close(handle)


def pool_workers(jobs, count):
    """Threads for COUNT jobs: every job may wait for its slot under a shared
    pool, otherwise JOBS at a time."""
    if os.environ.get("WH_JOB_POOL"):
        return max(1, count)
    return max(1, jobs)


def read_list(path):
    return read_entries(path)[0]


def read_entries(path):
    """The tests and the comparisons of the list."""
    tests = []
    comparisons = []
    known = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] == "known":
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected: known name check[,check] reason")
            checks = tuple(words[2].split(","))
            unlisted = [c for c in checks if c not in CHECKS]
            if unlisted:
                sys.exit(f"{path}:{number}: {', '.join(unlisted)} is not a check name; "
                         f"the names are {', '.join(CHECKS)}")
            known[words[1]] = Known(checks, " ".join(words[3:]))
            continue
        if words[0] == "compare":
            if len(words) != 6:
                sys.exit(f"{path}:{number}: expected: compare name test baseline measure min_pct")
            comparisons.append(Comparison(words[1], words[2], words[3], words[4],
                                          float(words[5])))
            continue
        if len(words) < 4 or words[2] not in ("large", "small"):
            sys.exit(f"{path}:{number}: expected: name program large|small seed plusargs")
        tests.append(Test(words[0], words[1], words[2], int(words[3]), words[4:]))
    names = {t.name for t in tests}
    for comparison in comparisons:
        for name in (comparison.test, comparison.baseline):
            if name not in names:
                sys.exit(f"{path}: comparison {comparison.name} names no test {name}")
    names |= {c.name for c in comparisons}
    for name in known:
        if name not in names:
            sys.exit(f"{path}: known-failing test {name} is not in the list")
    for item in tests + comparisons:
        item.known = known.get(item.name)
    return tests, comparisons


def compare(comparison, simulator, outcomes, out, log_of=None):
    """Returns the failures, as (check, text), of one comparison under one
    simulator. A test of the pair that failed, did not run or gave no figure
    fails the check run. LOG_OF gives a test's log when it is not
    OUT/SIMULATOR/NAME/run.log."""
    values = {}
    failures = []
    for name in (comparison.test, comparison.baseline):
        outcome = outcomes.get((name, simulator))
        if outcome is None:
            return [("run", f"{name} did not run")]
        if not outcome:
            failures.append(("run", f"{name} failed"))
        log = log_of(name) if log_of else out / simulator / name / "run.log"
        found = dict(MEASURE.findall(log.read_text(errors="replace"))) if log.exists() else {}
        if comparison.measure not in found:
            return failures + [("run", f"{name} reports no {comparison.measure}")]
        values[name] = float(found[comparison.measure])
    baseline = values[comparison.baseline]
    if baseline <= 0:
        return failures + [("run", f"{comparison.measure} of {comparison.baseline} is {baseline:g}")]
    reduction = 100.0 * (1.0 - values[comparison.test] / baseline)
    print(f"measure: {comparison.name} {simulator} {comparison.measure} "
          f"{values[comparison.test]:g} against {baseline:g}, {reduction:.1f}% lower", flush=True)
    if reduction < comparison.min_pct:
        failures.append(("miss-reduction",
                         f"{reduction:.1f}% lower, {comparison.min_pct:g}% required"))
    return failures


# SOURCES
# A netlist under test replaces the RTL. The bench is then built with
# WH_GATE_LEVEL, which leaves out everything that reaches inside the design,
# and without the proofs' assertions, which are bound into RTL modules.
GATE_FILES = None


def rtl_sources(build):
    """The RTL file list of the build, or every RTL file with packages first."""
    if GATE_FILES:
        return ["-f", str(GATE_FILES)]
    rtl = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
    listed = rtl / f"wh_ifu_{build}.f"
    if listed.exists():
        return ["-F", str(listed)]
    files = sorted(rtl.rglob("*.sv"))
    packages = [f for f in files if f.name.endswith("_pkg.sv")]
    packages.sort(key=lambda f: f.name != "wh_pkg.sv")
    others = [f for f in files if f not in packages]
    return [str(f) for f in packages + others]


# The RAM list of the RTL under test, written before the benches are built so
# that new RAM wrappers take part in the parity flips. It is searched before
# the bench folder, whose copy serves lint.
RAM_LIST_DIR = None


def bench_sources():
    files = [f"+incdir+{RAM_LIST_DIR}"] if RAM_LIST_DIR else []
    files.append(f"+incdir+{ENV_DIR}")
    if REF_DIR.exists():
        files.append(f"+incdir+{REF_DIR}")
        refs = sorted(REF_DIR.glob("*_pkg.sv")) + sorted(
            f for f in REF_DIR.glob("*.sv") if not f.name.endswith("_pkg.sv"))
        files += [str(f) for f in refs]
    # The invariants proved in formal/ are bound into every instance of their
    # units, so the top-level runs check them too.
    if not GATE_FILES:
        files += sorted(str(f) for f in (ROOT / "formal" / "sva").glob("*.sv"))
    files += [str(ENV_DIR / "wh_tb_pkg.sv"), str(ENV_DIR / "wh_tb_port_checker.sv"),
              str(ENV_DIR / "wh_tb_top.sv")]
    return files


def write_filelist(out, build):
    out.mkdir(parents=True, exist_ok=True)
    path = out / "files.f"
    lines = []
    if build == "small":
        lines.append("+define+WH_BUILD_SMALL")
    if GATE_FILES:
        lines.append("+define+WH_GATE_LEVEL")
    lines += rtl_sources(build) + bench_sources()
    path.write_text("\n".join(lines) + "\n")
    return path


# VERILATOR
def build_verilator(out, build, jobs):
    filelist = write_filelist(out, build)
    binary = out / "obj" / f"V{TOP}"
    command = shlex.split(os.environ.get("VERILATOR", "verilator")) + [
        "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-j", str(jobs), "--top-module", TOP, "-Mdir", str(out / "obj"),
        "-f", str(filelist)]
    log = out / "build.log"
    with open(log, "w") as handle, job_slot():
        handle.write(" ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not binary.exists():
        return None, f"Verilator build failed, see {log}"
    return binary, None


def verilator_command(binary, test):
    command = [str(binary)] + test.sim_plusargs() + [
        f"+verilator+seed+{test.seed}", "+verilator+error+limit+1000"]
    if test.random_init:
        command.append("+verilator+rand+reset+2")
    return command


# SIMULATOR
def fill_template(text, seed):
    text = re.sub(r"\bSEED\b", str(seed), text)
    return re.sub(r"\bMODULE\b", DUT, text)


def simulator_command(filelist, test):
    sim = os.environ.get("SIM")
    if not sim:
        return None, "SIM does not name the simulator command"
    command = shlex.split(sim) + ["-f", str(filelist), "--top", TOP]
    seed_option = os.environ.get("SIM_SEED")
    if seed_option:
        command += shlex.split(fill_template(seed_option, test.seed))
    if test.random_init:
        template = os.environ.get("SIM_RANDOM_TEMPLATE")
        if not template:
            return None, "SIM_RANDOM_TEMPLATE is not set for a random-initial-state test"
        command += shlex.split(fill_template(template, test.seed))
    return command + test.sim_plusargs(), None


# RAM INSTANCE LIST
# The parity tests reach every RAM wrapper by its instance path. The paths
# are read from Verilator's elaborated tree of each build.
RAM_MODULES = ("wh_ram_1rw", "wh_ram_1r1w")
RAM_LIST = ENV_DIR / "wh_tb_ram_list.svh"


def tree_children(node):
    for value in node.values():
        if isinstance(value, list):
            for item in value:
                if isinstance(item, dict):
                    yield item
        elif isinstance(value, dict):
            yield value


def tree_find(node, kind):
    if node.get("type") == kind:
        yield node
    for child in tree_children(node):
        yield from tree_find(child, kind)


def ram_instances(out, build):
    import json
    filelist = write_filelist(out, build)
    command = shlex.split(os.environ.get("VERILATOR", "verilator")) + [
        "--json-only", "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--top-module", TOP, "-Mdir", str(out), "-f", str(filelist)]
    subprocess.run(command, cwd=ROOT, check=True, stdout=subprocess.DEVNULL,
                   stderr=subprocess.DEVNULL)
    tree = json.loads((out / f"V{TOP}.tree.json").read_text())
    modules = {m["addr"]: m for m in tree_find(tree, "MODULE")}

    def parameter(module, name):
        for var in tree_find(module, "VAR"):
            if var.get("name") == name and var.get("varType") in ("GPARAM", "LPARAM"):
                for const in tree_find(var, "CONST"):
                    return int(const["name"].split("h")[-1], 16)
        return None

    def cells(node, path):
        for child in tree_children(node):
            kind = child.get("type")
            if kind == "CELL":
                yield path + [child["name"]], child
            elif kind in ("GENBLOCK", "BEGIN") and child.get("name"):
                yield from cells(child, path + [child["name"]])
            elif kind != "MODULE":
                yield from cells(child, path)

    found = []

    def walk(module, path):
        for cell_path, cell in cells(module, path):
            sub = modules.get(cell.get("modp"))
            if sub is None:
                continue
            if sub.get("origName") in RAM_MODULES:
                found.append((".".join(cell_path), parameter(sub, "DEPTH"),
                              parameter(sub, "WIDTH")))
            else:
                walk(sub, cell_path)

    top = next(m for m in modules.values() if m.get("name") == TOP)
    walk(top, [])
    return found


def write_ram_list(out, target=RAM_LIST):
    sections = {}
    for build in ("small", "large"):
        sections[build] = ram_instances(out / f"rams_{build}", build)
    lines = ["// Generated by dv/scripts/run_tests.py --ram-list from the RTL's RAM wrappers."]
    for build, define in (("small", "`ifdef WH_BUILD_SMALL"), ("large", "`else")):
        lines.append(define)
        lines.append(f"  localparam int unsigned RAM_COUNT = {len(sections[build])};")
    lines += ["`endif", "",
              "function automatic string ram_path(int unsigned which);"]
    for build, define in (("small", "`ifdef WH_BUILD_SMALL"), ("large", "`else")):
        lines.append(define)
        lines.append("  case (which)")
        for number, (path, _, _) in enumerate(sections[build]):
            lines.append(f'    {number}: return "{path}";')
        lines.append("    default: return \"\";")
        lines.append("  endcase")
    lines += ["`endif", "endfunction", "",
              "// +flip_ram=TEXT limits the flips to the RAMs whose path holds TEXT.",
              "function automatic bit ram_chosen(int unsigned which);",
              "  string only;",
              "  string path;",
              "  if (!$value$plusargs(\"flip_ram=%s\", only)) return 1;",
              "  path = ram_path(which);",
              "  for (int start = 0; start + only.len() <= path.len(); start++) begin",
              "    if (path.substr(start, start + only.len() - 1) == only) return 1;",
              "  end",
              "  return 0;",
              "endfunction", "",
              "task automatic ram_flip(int unsigned which, int unsigned row, int unsigned bit_index);",
              "  if (!ram_chosen(which)) return;"]
    for build, define in (("small", "`ifdef WH_BUILD_SMALL"), ("large", "`else")):
        lines.append(define)
        if sections[build]:
            lines.append("  case (which)")
            for number, (path, depth, width) in enumerate(sections[build]):
                lines.append(f"    {number}: {path}.flip(row % {depth}, bit_index % {width});")
            lines.append("    default: ;")
            lines.append("  endcase")
    lines += ["`endif", "endtask", ""]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("\n".join(lines))
    for build in sections:
        print(f"{build}: {len(sections[build])} RAM instances")


# RUN AND JUDGE
def check_of(message, source, scope):
    """The check of one failure message. An assertion in the RTL or in the
    proofs' bound properties carries no prefix and is named by its label."""
    match = PREFIX.match(message)
    if match:
        return PREFIX_CHECK[match.group(1)], message
    if source and not BENCH_SOURCE.search(source):
        label = scope.split(".")[-1] if scope else "unnamed"
        return "assertion", f"{label}: {message}"
    return None, message


def failures_of(log_text, returncode):
    """Every failing line of a log as (check, line), in log order. A failing
    line that names no check counts as the check unparsed, which no known
    line can excuse."""
    lines = log_text.splitlines()
    found = []
    for number, line in enumerate(lines):
        if not FAIL_PATTERNS.search(line) or line.startswith("TEST FAILED"):
            continue
        check = None
        text = line.strip()
        match = VERILATOR_ERROR.match(line)
        if match:
            check, text = check_of(match.group(4), match.group(1), match.group(3))
        else:
            match = SIM_ERROR.match(line)
            if match:
                scope = None
                if number + 1 < len(lines):
                    scope_match = SIM_SCOPE.match(lines[number + 1])
                    scope = scope_match.group(1) if scope_match else None
                check, text = check_of(match.group(3), match.group(1), scope)
        found.append((check or "unparsed", text[:200]))
    ended = re.search(r"^TEST (PASSED|FAILED)", log_text, re.MULTILINE)
    if not ended:
        found.append(("run", "no TEST PASSED line"))
    elif ended.group(1) == "FAILED" and not found:
        found.append(("unparsed", "TEST FAILED with no failure message"))
    elif not found and returncode != 0:
        found.append(("run", f"exit code {returncode}"))
    return found


def describe(failure):
    """One failure as text that starts with its check."""
    check, text = failure
    return text if text.startswith(f"{check}:") else f"{check}: {text}"


def judge(log_text, returncode):
    failures = failures_of(log_text, returncode)
    if failures:
        return False, describe(failures[0])
    return True, ""


def settle(failures, known):
    """Returns (verdict, reason) with verdict pass, known or fail. A run is
    known only when every failure belongs to a check its known line names;
    otherwise the first failure of another check is the reason."""
    if not failures:
        return "pass", ""
    excused = known.checks if known else ()
    for failure in failures:
        if failure[0] not in excused:
            return "fail", describe(failure)
    checks = []
    for check, _ in failures:
        if check not in checks:
            checks.append(check)
    return "known", f"{', '.join(checks)} failed, first {describe(failures[0])}"


def stop_note(log):
    """The bench's note that a run stopped on its errors, or ''."""
    if not log or not Path(log).exists():
        return ""
    match = STOP_NOTE.search(Path(log).read_text(errors="replace"))
    return match.group(1) if match else ""


def run_one(command, workdir, log, timeout):
    """Runs one test and returns its failures, as (check, text), and its
    time in seconds."""
    with job_slot():
        start = time.time()
        try:
            with open(log, "w") as handle:
                handle.write(" ".join(command) + "\n")
                handle.flush()
                result = subprocess.run(command, cwd=workdir, stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            return [("run", f"timed out after {timeout} s")], time.time() - start
        except OSError as error:
            return [("run", str(error))], time.time() - start
        seconds = time.time() - start
    text = Path(log).read_text(errors="replace")
    text = text.split("\n", 1)[1] if "\n" in text else ""
    return failures_of(text, code), seconds


def cost(test):
    """Expected length of a test, for starting the longest first: the size of
    its trace, doubled when the ready rates or latencies slow it down."""
    trace = CASES_DIR / f"{test.program}.trace"
    size = trace.stat().st_size if trace.exists() else 0
    slow = any(re.match(r"\+(deliver_ready|arready|walk_ready)_pct=[1-5]\d?$", p)
               or re.match(r"\+axi_lat_mode=\d{2,}", p) for p in test.plusargs)
    return size * (2 if slow else 1)


def prepare_cases(tests):
    """Builds the programs that are missing, one caller at a time, since the
    simulator and Verilator runs may ask for them together."""
    builder = ROOT / "dv" / "scripts" / "build_cases.py"
    if not builder.exists() or not any(missing_inputs(t) for t in tests):
        return
    CASES_DIR.mkdir(parents=True, exist_ok=True)
    with open(CASES_DIR / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        missing = sorted({t.program for t in tests if missing_inputs(t)})
        if missing:
            subprocess.run([sys.executable, str(builder), "--out", str(CASES_DIR)] + missing,
                           cwd=ROOT)


def missing_inputs(test):
    for suffix in (".hex", ".info", ".trace"):
        path = CASES_DIR / f"{test.program}{suffix}"
        if not path.exists():
            return f"missing {path}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests" / "list"))
    parser.add_argument("--out", default=str(ROOT / "build" / "tbenv" / "run"))
    parser.add_argument("--simulators", default="sim,verilator",
                        help="comma-separated: sim, verilator")
    parser.add_argument("--only", nargs="*", help="test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--cases", help="folder of the .hex and .trace files")
    parser.add_argument("--results", help="file to append pass, fail and known lines to")
    parser.add_argument("--plusargs", default="", help="added to every test, such as +verbose=1")
    parser.add_argument("--gate-files", help="file list of a netlist to test in place of the RTL")
    parser.add_argument("--ram-list", action="store_true",
                        help=f"write {RAM_LIST.relative_to(ROOT)} from the RTL and stop")
    args = parser.parse_args()

    if args.cases:
        global CASES_DIR
        CASES_DIR = Path(args.cases).resolve()
    if args.gate_files:
        global GATE_FILES
        GATE_FILES = Path(args.gate_files).resolve()
        if not GATE_FILES.is_file():
            sys.exit(f"no gate-level file list {GATE_FILES}")

    out = Path(args.out).resolve()
    if args.ram_list:
        write_ram_list(out)
        return 0
    tests, comparisons = read_entries(Path(args.list))
    if args.only:
        comparisons = [c for c in comparisons if c.name in args.only]
        wanted = set(args.only)
        for comparison in comparisons:
            wanted |= {comparison.test, comparison.baseline}
        tests = [t for t in tests if t.name in wanted]
    simulators = [s for s in args.simulators.split(",") if s]
    for test in tests:
        test.plusargs = test.plusargs + args.plusargs.split()

    # programs, built by the case flow when missing
    prepare_cases(tests)

    # the RAM list of this RTL; a netlist has no RAM wrappers to flip
    global RAM_LIST_DIR
    try:
        if not GATE_FILES:
            write_ram_list(out, out / "ram_list" / RAM_LIST.name)
            RAM_LIST_DIR = out / "ram_list"
    except (subprocess.CalledProcessError, OSError, StopIteration, ValueError) as error:
        print(f"RAM list not regenerated ({error}); the parity tests use {RAM_LIST}", flush=True)

    # builds, once per build and simulator
    prepared = {}
    for build in sorted({t.build for t in tests}):
        if "sim" in simulators:
            prepared[("sim", build)] = (write_filelist(out / f"sim_{build}", build), None)
        if "verilator" in simulators:
            prepared[("verilator", build)] = build_verilator(out / f"verilator_{build}", build,
                                                             args.jobs)

    jobs = []
    for test in sorted(tests, key=cost, reverse=True):
        for simulator in simulators:
            jobs.append((test, simulator))

    def execute(job):
        test, simulator = job
        workdir = out / simulator / test.name
        workdir.mkdir(parents=True, exist_ok=True)
        log = workdir / "run.log"
        problem = missing_inputs(test)
        if problem:
            return job, [("run", problem)], 0.0, log
        artifact, problem = prepared[(simulator, test.build)]
        if problem:
            return job, [("run", problem)], 0.0, log
        if simulator == "sim":
            command, problem = simulator_command(artifact, test)
            if problem:
                return job, [("run", problem)], 0.0, log
        else:
            command = verilator_command(artifact, test)
        failures, seconds = run_one(command, ROOT, log, args.timeout)
        return job, failures, seconds, log

    counts = {"passed": 0, "failed": 0, "blocking": 0}
    measures = []
    outcomes = {}
    results = open(args.results, "a") if args.results else None

    def record(label, result_name, failures, known, where, note=""):
        verdict, reason = settle(failures, known)
        suffix = f" ({where})" if where else ""
        if verdict == "pass":
            counts["passed"] += 1
            if known:
                print(f"PASS {label} (listed known for {','.join(known.checks)}, which did "
                      f"not fail: the known line can go)", flush=True)
            else:
                print(f"PASS {label}", flush=True)
            result_line = f"pass {result_name}"
        elif verdict == "known":
            counts["failed"] += 1
            extra = f"; {note}" if note else ""
            print(f"FAIL {label}: {reason}{extra} (known: {known})", flush=True)
            result_line = f"known {result_name}: {known}"
        else:
            counts["failed"] += 1
            counts["blocking"] += 1
            listed = f", listed known for {','.join(known.checks)} only" if known else ""
            print(f"FAIL {label}: {reason}{suffix}{listed}", flush=True)
            result_line = f"fail {result_name}"
        if results:
            results.write(result_line + "\n")
            results.flush()

    with concurrent.futures.ThreadPoolExecutor(
            max_workers=pool_workers(args.jobs, len(jobs))) as pool:
        for job, failures, seconds, log in pool.map(execute, jobs):
            test, simulator = job
            outcomes[(test.name, simulator)] = not failures
            label = f"{test.name} [{simulator}]"
            if not failures:
                label += f" {seconds:.0f} s"
            record(label, f"top-{test.name}-{simulator}", failures, test.known,
                   log.relative_to(out), stop_note(log))
            if log.exists():
                for name, value in MEASURE.findall(log.read_text(errors="replace")):
                    measures.append(f"{test.name} {simulator} {name} {value}")

    for comparison in comparisons:
        for simulator in simulators:
            failures = compare(comparison, simulator, outcomes, out)
            record(f"{comparison.name} [{simulator}]", f"top-{comparison.name}-{simulator}",
                   failures, comparison.known, None)

    (out / "measures.txt").write_text("\n".join(measures) + "\n")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["blocking"] else 0


if __name__ == "__main__":
    sys.exit(main())
