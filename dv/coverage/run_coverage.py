#!/usr/bin/env python3
"""Verilator runs of every testbench, and line and branch coverage of the RTL.

Builds every unit testbench of dv/unit/*/unit.cfg and the front-end bench of
dv/tests/list with Verilator's line coverage (which carries its branch points
too), runs every test with its own data file, merges the data of the passing
tests and reports lines and branches per RTL file and in total. The same runs
give the Verilator results of the test stage (--test-results), so every
bench is built once.

Environment:
  VERILATOR            Verilator command (default: verilator)
  VERILATOR_COVERAGE   its coverage reader (default: verilator_coverage)
  WH_JOB_POOL          named pipe of a job pool shared with other scripts
"""

import argparse
import concurrent.futures
import fnmatch
import importlib.util
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
VERILATOR = shlex.split(os.environ.get("VERILATOR", "verilator"))
UNIT_DIR = ROOT / "dv" / "unit"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET_PERCENT = 90.0
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]
UNIT_FAIL = re.compile(r"TEST FAILED|ERROR:|[Aa]ssertion failed")
CODE_TYPES = ("line", "branch")
SHOWN_FILES = 8  # worst files listed with their missed lines
SHOWN_LINES = 6

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def coverage_reader():
    return shlex.split(os.environ.get("VERILATOR_COVERAGE", "verilator_coverage"))


class Run:
    """One test of one bench, with the data file it leaves."""

    def __init__(self, label, build_key, workdir):
        self.label = label
        self.build_key = build_key
        self.workdir = workdir
        self.data = workdir / "coverage.dat"
        self.known = None
        self.command = None
        self.judge = None
        self.passed = False
        self.reason = ""
        self.seconds = 0.0
        self.result_name = None  # its line in the test stage's results
        self.test_passed = False
        self.failures = None  # a front-end test's failures, as (check, text)


# ---------------------------------------------------------------------------
# UNIT BENCHES
# ---------------------------------------------------------------------------
def read_unit(unit):
    cfg = UNIT_DIR / unit / "unit.cfg"
    fields = {"pass": "TEST PASSED"}
    tests = []
    known = {}
    for line in cfg.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] in ("top", "sources", "dut"):
            fields[words[0]] = words[1]
        elif words[0] == "pass":
            fields["pass"] = " ".join(words[1:])
        elif words[0] == "verilator_make":
            fields["verilator_make"] = " ".join(words[1:])
        elif words[0] == "known":
            known[words[1]] = " ".join(words[2:])
        elif words[0] == "test":
            tests.append((words[1], words[2], words[3], words[4:]))
    return fields, tests, known


def unit_filelist(unit, sources, build, dest):
    lines = ["+define+WH_BUILD_SMALL"] if build == "small" else []
    for path in (UNIT_DIR / unit / sources).read_text().splitlines():
        path = path.strip()
        if not path or path.startswith("#"):
            continue
        if path.startswith("+incdir+"):
            lines.append("+incdir+" + str(ROOT / path[len("+incdir+"):]))
        else:
            lines.append(path if path[0] in "+-" else str(ROOT / path))
    dest.write_text("\n".join(lines) + "\n")


def build_unit(out, unit, top, sources, build, jobs, runner, make_flags=""):
    """Returns the binary or None, and a reason."""
    vdir = out / "unit" / unit / f"build_{build}"
    vdir.mkdir(parents=True, exist_ok=True)
    unit_filelist(unit, sources, build, vdir / "files.f")
    command = VERILATOR + [
        "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
        "-Wno-fatal", "-Wno-lint", "-Wno-style"] + COVERAGE_OPTIONS + [
        "--top-module", top, "-f", "files.f", "-o", "sim_bin", "-Mdir", "obj",
        "-j", str(jobs)] + (["-MAKEFLAGS", make_flags] if make_flags else [])
    binary = vdir / "obj" / "sim_bin"
    with open(vdir / "build.log", "w") as handle, runner.job_slot():
        handle.write(" ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=vdir, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not binary.exists():
        return None, f"build failed, see {vdir / 'build.log'}"
    return binary, ""


def unit_runs(out, units):
    builds = {}
    runs = []
    for unit in units:
        fields, tests, known = read_unit(unit)
        pattern = re.compile(fields["pass"], re.MULTILINE)

        def judge(text, code, pattern=pattern):
            bad = UNIT_FAIL.search(text)
            if bad:
                return False, text[bad.start():].splitlines()[0][:160]
            if code != 0:
                return False, f"exit code {code}"
            if not pattern.search(text):
                return False, "no pass line"
            return True, ""

        def test_judge(text, code, pattern=pattern):
            return code == 0 and bool(pattern.search(text))

        for name, build, seed, plusargs in tests:
            key = ("unit", unit, build)
            run = Run(f"unit-{unit}-{name}", key, out / "unit" / unit / name)
            # Every test of the bench has a line of its own in the test stage.
            run.result_name = f"unit-{unit}-{name}-verilator"
            builds[key] = (unit, fields["top"], fields["sources"], build,
                           fields.get("verilator_make", ""))
            run.known = known.get(name)
            run.command = [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + plusargs
            run.judge = judge
            run.test_judge = test_judge
            runs.append(run)
    return builds, runs


# ---------------------------------------------------------------------------
# FRONT-END BENCH
# ---------------------------------------------------------------------------
def load_top_runner():
    spec = importlib.util.spec_from_file_location(
        "run_tests", ROOT / "dv" / "scripts" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def top_runs(out, runner):
    tests, comparisons = runner.read_entries(ROOT / "dv" / "tests" / "list")
    builds = {}
    runs = []
    for test in tests:
        key = ("top", "top", test.build)
        builds[key] = test.build
        run = Run(f"top-{test.name}", key, out / "top" / test.name)
        run.known = test.known
        run.command = test
        run.result_name = f"top-{test.name}-verilator"
        runs.append(run)
    return builds, runs, comparisons


# ---------------------------------------------------------------------------
# BUILD AND RUN
# ---------------------------------------------------------------------------
def run_binary(run, binary, runner, timeout, top_timeout):
    run.workdir.mkdir(parents=True, exist_ok=True)
    if run.data.exists():
        run.data.unlink()
    log = run.workdir / "run.log"
    data_option = f"+verilator+coverage+file+{run.data}"
    if run.build_key[0] == "top":
        if runner.missing_inputs(run.command):
            run.reason = runner.missing_inputs(run.command)
            return
        command = runner.verilator_command(binary, run.command) + [data_option]
        run.failures, run.seconds = runner.run_one(command, ROOT, log, top_timeout)
        run.passed = not run.failures
        run.test_passed = run.passed
        if run.failures:
            run.reason = runner.describe(run.failures[0])
        return
    command = [str(binary)] + run.command + [data_option]
    with runner.job_slot():
        start = time.time()
        try:
            with open(log, "w") as handle:
                result = subprocess.run(command, cwd=run.workdir, stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            run.reason = f"timed out after {timeout} s"
            return
        finally:
            run.seconds = time.time() - start
    text = log.read_text(errors="replace")
    run.passed, run.reason = run.judge(text, code)
    run.test_passed = run.test_judge(text, code)


def build_and_run(out, builds, runs, runner, jobs, timeout, top_timeout):
    """Builds run side by side, each test starts once its build is there.
    Under a shared job pool every build and test waits for its own slot, and
    the longest are asked for first."""
    pooled = bool(os.environ.get("WH_JOB_POOL"))
    builders = len(builds) if pooled else max(1, jobs // 2)
    top_build_jobs = max(2, jobs // 2)
    unit_build_jobs = 2
    results = {}
    pending = []
    runs_of = {}
    for run in runs:
        run.workdir.mkdir(parents=True, exist_ok=True)
        (run.workdir / "result").unlink(missing_ok=True)
        runs_of.setdefault(run.build_key, []).append(run)
    (out / "builds.txt").unlink(missing_ok=True)

    # The front-end bench reads the RAM list of this RTL, and its tests read
    # the programs, which are built while the benches compile.
    top_tests = [r.command for r in runs if r.build_key[0] == "top"]
    if top_tests:
        try:
            runner.write_ram_list(out / "top", out / "top" / "ram_list" / runner.RAM_LIST.name)
            runner.RAM_LIST_DIR = out / "top" / "ram_list"
        except (subprocess.CalledProcessError, OSError, StopIteration, ValueError) as error:
            say(f"RAM list not regenerated ({error}); the parity tests use {runner.RAM_LIST}")
    cases = threading.Thread(target=runner.prepare_cases, args=(top_tests,))
    cases.start()

    def build(key):
        start = time.time()
        if key[0] == "top":
            binary, problem = runner.build_verilator(out / "top" / f"build_{key[2]}", key[2],
                                                     top_build_jobs)
        else:
            unit, top, sources, build_name, make_flags = builds[key]
            binary, problem = build_unit(out, unit, top, sources, build_name, unit_build_jobs,
                                         runner, make_flags)
        say(f"built {'-'.join(key[1:])} in {time.time() - start:.0f} s"
            + (f": {problem}" if problem else ""))
        return key, binary, problem

    # The front-end builds are the longest, so they start first.
    order = sorted(builds, key=lambda k: (k[0] != "top", k))
    workers = runner.pool_workers(jobs, len(runs))
    with concurrent.futures.ThreadPoolExecutor(max_workers=builders) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=workers) as runners:
        for future in concurrent.futures.as_completed(
                [build_pool.submit(build, key) for key in order]):
            key, binary, problem = future.result()
            results[key] = problem
            if key[0] == "top":
                cases.join()
                runs_of[key].sort(key=lambda r: -runner.cost(r.command))
            for run in runs_of.get(key, []):
                if binary is None:
                    run.reason = problem
                    continue
                pending.append(runners.submit(run_binary, run, binary, runner, timeout,
                                              top_timeout))
        for future in concurrent.futures.as_completed(pending):
            future.result()
    cases.join()
    for run in runs:
        (run.workdir / "result").write_text(f"{'pass' if run.passed else 'fail'} {run.reason}\n")
        verdict, reason = verdict_of(run, runner)
        if verdict == "pass":
            say(f"PASS {run.label} {run.seconds:.0f} s")
        else:
            say(f"{verdict.upper()} {run.label}: {reason}")
    (out / "builds.txt").write_text("".join(
        f"{'-'.join(key[1:])}\t{problem or ''}\n" for key, problem in sorted(results.items())))
    return results


def read_results(out, runs, builds):
    """Takes the outcome of an earlier run from its result file, and the
    build problems from the build list. A run or build that left nothing
    counts as a problem, since the merge would then be incomplete."""
    problems = {}
    listed = {}
    build_list = out / "builds.txt"
    if build_list.exists():
        for line in build_list.read_text().splitlines():
            name, _, problem = line.partition("\t")
            listed[name] = problem
    for key in builds:
        name = "-".join(key[1:])
        if name not in listed:
            problems[key] = "no build in the last run"
        elif listed[name]:
            problems[key] = listed[name]
    for run in runs:
        result = run.workdir / "result"
        if result.exists():
            verdict, _, reason = result.read_text().strip().partition(" ")
            run.passed = verdict == "pass"
            run.reason = reason
        else:
            run.reason = "not run"
            problems[("run",) + tuple(run.label.split("-", 1))] = "not run in the last run"
    return problems


# ---------------------------------------------------------------------------
# TEST RESULTS
# ---------------------------------------------------------------------------
def verdict_of(run, runner):
    """pass, known or fail, with the reason. A front-end test is known only
    when every failure belongs to a check its known line names, as under the
    simulator. A unit test's known line excuses the whole run."""
    if run.build_key[0] == "top":
        failures = run.failures
        if failures is None:
            failures = [] if run.test_passed else [("run", run.reason or "not run")]
        return runner.settle(failures, run.known)
    if run.test_passed:
        return "pass", ""
    return ("known" if run.known else "fail"), run.reason


def write_test_results(out, runs, comparisons, runner, path):
    """The Verilator lines of the test stage: one a unit bench and build, one
    a front-end test and one a comparison, each judged as the simulator's."""
    lines = []
    outcomes = {}
    measures = []
    for run in runs:
        if run.build_key[0] == "top":
            name = run.command.name
            outcomes[(name, "verilator")] = run.test_passed
            log = run.workdir / "run.log"
            if log.exists():
                for measure, value in runner.MEASURE.findall(log.read_text(errors="replace")):
                    measures.append(f"{name} verilator {measure} {value}")
        if not run.result_name:
            continue
        verdict, reason = verdict_of(run, runner)
        if verdict == "pass":
            if run.known and run.build_key[0] == "top":
                say(f"PASS {run.label} [verilator] (listed known for "
                    f"{','.join(run.known.checks)}, which did not fail: the known line can go)")
            lines.append(f"pass {run.result_name}")
        elif verdict == "known":
            lines.append(f"known {run.result_name}: {run.known}")
        else:
            if run.known:
                say(f"FAIL {run.label} [verilator]: {reason}, listed known for "
                    f"{','.join(run.known.checks)} only")
            lines.append(f"fail {run.result_name}")
    for comparison in comparisons:
        failures = runner.compare(comparison, "verilator", outcomes, out,
                                  lambda name: out / "top" / name / "run.log")
        verdict, reason = runner.settle(failures, comparison.known)
        result_name = f"top-{comparison.name}-verilator"
        if verdict == "pass":
            lines.append(f"pass {result_name}")
        elif verdict == "known":
            say(f"FAIL {comparison.name} [verilator]: {reason} (known: {comparison.known})")
            lines.append(f"known {result_name}: {comparison.known}")
        else:
            say(f"FAIL {comparison.name} [verilator]: {reason}")
            lines.append(f"fail {result_name}")
    (out / "measures.txt").write_text("\n".join(measures) + "\n")
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a") as handle:
        handle.write("".join(line + "\n" for line in lines))
    say("\n".join(lines))
    return not any(line.startswith("fail ") for line in lines)


# ---------------------------------------------------------------------------
# DATA FILES
# ---------------------------------------------------------------------------
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    for line in Path(path).read_text(errors="replace").splitlines():
        match = POINT.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        yield fields, int(match.group(2))


def point_key(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields.items())


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


# ---------------------------------------------------------------------------
# EXCLUSIONS
# ---------------------------------------------------------------------------
class Exclusion:
    def __init__(self, number, pattern, selector, reason):
        self.number = number
        self.pattern = pattern
        self.selector = selector
        self.reason = reason
        self.points = 0
        self.files = set()
        self.lines_taken = set()  # (file, line) of every point taken out

    def lines(self, text):
        """Source lines of one file that this exclusion takes out."""
        source = text.splitlines()
        chosen = set()
        directive = re.match(r"`(ifdef|ifndef)\s+(\w+)$", self.selector)
        if directive:
            kind, macro = directive.groups()
            depth = 0
            inside = None  # nesting depth of the open region
            for number, line in enumerate(source, 1):
                stripped = line.strip()
                opened = re.match(r"`(ifdef|ifndef)\s+(\w+)", stripped)
                if opened:
                    depth += 1
                    if inside is None and opened.groups() == (kind, macro):
                        inside = depth
                        continue
                elif re.match(r"`(else|elsif)\b", stripped) and inside == depth:
                    inside = None
                elif stripped.startswith("`endif"):
                    if inside == depth:
                        inside = None
                    depth -= 1
                if inside is not None:
                    chosen.add(number)
            return chosen
        if "/../" in self.selector:
            first, last = (re.compile(p) for p in self.selector[1:-1].split("/../"))
            inside = False
            for number, line in enumerate(source, 1):
                inside = inside or bool(first.search(line))
                if inside:
                    chosen.add(number)
                    inside = not last.search(line)
            return chosen
        expression = re.compile(self.selector.strip("/"))
        return {n for n, line in enumerate(source, 1) if expression.search(line)}


def read_exclusions(path):
    exclusions = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 3 or not all(parts):
            problems.append(f"{path.name}:{number}: expected FILES | REGION | REASON")
            continue
        if not (re.match(r"`(ifdef|ifndef)\s+\w+$", parts[1])
                or (parts[1].startswith("/") and parts[1].endswith("/"))):
            problems.append(f"{path.name}:{number}: region is `ifdef M, `ifndef M or /regex/")
            continue
        exclusions.append(Exclusion(number, *parts))
    return exclusions, problems


# ---------------------------------------------------------------------------
# MERGE
# ---------------------------------------------------------------------------
def merge(out, runs, exclusions):
    """Writes the data of every passing test, then the RTL's own points.

    Parameter sets and builds elaborate one module into several Verilator
    modules, each with its own points. They are folded onto the source
    location, so a line counts as covered when any instance reaches it.
    """
    data = [str(r.data) for r in runs if r.passed and r.data.exists()]
    merged = out / "merged.dat"
    subprocess.run(coverage_reader() + ["--write", str(merged)] + data, check=True,
                   stdout=subprocess.DEVNULL)

    excluded_lines = {}
    counts = {}
    user = {}
    for fields, count in read_points(merged):
        path = relative(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind not in CODE_TYPES:
            name = f"{path}:{fields.get('l')} {fields.get('o', '')}"
            user[name] = user.get(name, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        if path not in excluded_lines:
            excluded_lines[path] = {}
            text = (ROOT / path).read_text(errors="replace")
            for exclusion in exclusions:
                if fnmatch.fnmatch(path, exclusion.pattern):
                    for line in exclusion.lines(text):
                        excluded_lines[path].setdefault(line, exclusion)
        exclusion = excluded_lines[path].get(int(fields.get("l", 0)))
        module = re.sub(r"__.*$", "", fields.get("page", "").split("/", 1)[-1])
        fields["page"] = f"v_{kind}/{module}"
        fields["h"] = module
        key = point_key(fields)
        if exclusion is not None:
            if key not in counts:
                counts[key] = None
                exclusion.points += 1
                exclusion.files.add(path)
                exclusion.lines_taken.add((path, int(fields.get("l", 0))))
            continue
        counts[key] = (counts.get(key) or 0) + count

    rtl = out / "rtl.dat"
    with open(rtl, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in counts.items():
            if count is not None:
                handle.write(f"C '{key}' {count}\n")
    return rtl, user


def read_info(path):
    """Per file: {line: count} for DA records and [(line, count)] for BRDA records."""
    files = {}
    current = None
    for line in Path(path).read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(relative(line[3:]), {"lines": {}, "branches": []})
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            current["lines"][int(number)] = int(count)
        elif line.startswith("BRDA:") and current is not None:
            parts = line[5:].split(",")
            count = 0 if parts[3] == "-" else int(parts[3])
            current["branches"].append((int(parts[0]), parts[2], count))
    return files


# ---------------------------------------------------------------------------
# REPORT
# ---------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def share(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})" if total else "      - (0/0)"


def report(out, results_file, runs, build_problems, exclusions, problems, rtl, user):
    reader = coverage_reader()
    summary = subprocess.run(reader + ["--report", "summary", str(rtl)], check=True,
                             capture_output=True, text=True).stdout
    subprocess.run(reader + ["--write-info", str(out / "rtl.info"), str(rtl)], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(reader + ["--annotate", str(out / "annotate"), "--annotate-all",
                             "--annotate-min", "1", str(rtl)], check=True,
                   stdout=subprocess.DEVNULL)
    # Every source line of a line or branch point counts as a line, covered
    # when any point on it was reached. A branch is one branch point; the
    # info file repeats a point on every line it spans, so points are counted
    # from the data file itself.
    lines = read_info(out / "rtl.info")
    branches = {}
    for fields, count in read_points(rtl):
        if fields.get("t") == "branch":
            branches.setdefault(relative(fields["f"]), {"branches": []})["branches"].append(
                (int(fields["l"]), fields.get("o", ""), count))

    rtl_files = sorted(relative(p) for p in (ROOT / "rtl").rglob("*.sv"))
    rows = []
    total = [0, 0, 0, 0]
    missed = {}
    for path in rtl_files:
        line_counts = lines.get(path, {"lines": {}})["lines"]
        branch_counts = branches.get(path, {"branches": []})["branches"]
        row = [sum(1 for c in line_counts.values() if c), len(line_counts),
               sum(1 for b in branch_counts if b[2]), len(branch_counts)]
        total = [a + b for a, b in zip(total, row)]
        rows.append((path, row))
        gaps = sorted({n for n, c in line_counts.items() if not c}
                      | {b[0] for b in branch_counts if not b[2]})
        if gaps:
            missed[path] = gaps

    text = []
    text.append("Line and branch coverage of the RTL")
    text.append("")
    passed = [r for r in runs if r.passed]
    failed = [r for r in runs if not r.passed]
    text.append(f"Tests merged: {len(passed)} of {len(runs)} "
                f"({sum(1 for r in passed if r.build_key[0] == 'unit')} unit, "
                f"{sum(1 for r in passed if r.build_key[0] == 'top')} front-end).")
    for run in failed:
        note = f" (known: {run.known})" if run.known else ""
        text.append(f"  not merged, failed: {run.label}: {run.reason}{note}")
    for key, problem in sorted(build_problems.items()):
        if problem:
            text.append(f"  incomplete: {'-'.join(key[1:])}: {problem}")
    text.append("")
    width = max(len(p) for p in rtl_files)
    text.append(f"{'file':<{width}}  {'lines':>20}  {'branches':>20}")
    for path, row in rows:
        text.append(f"{path:<{width}}  {share(row[0], row[1]):>20}  {share(row[2], row[3]):>20}")
    text.append(f"{'total':<{width}}  {share(total[0], total[1]):>20}  "
                f"{share(total[2], total[3]):>20}")
    own = re.findall(r"^\s+(line|branch)\s+:\s+(.*)$", summary, re.MULTILINE)
    text.append("Verilator's own count of points: "
                + ", ".join(f"{kind} {value.strip()}" for kind, value in own))
    text.append("")
    unmeasured = [p for p, row in rows if row[1] == 0 and row[3] == 0]
    if unmeasured:
        text.append("Files without any line or branch point (packages, whose functions are "
                    "not instrumented, or modules no bench builds): " + ", ".join(unmeasured))
        text.append("")

    text.append("Exclusions (dv/coverage/exclusions.txt):")
    for exclusion in exclusions:
        stale = "" if exclusion.points else ", takes out nothing and can go"
        text.append(f"  line {exclusion.number}: {exclusion.pattern} {exclusion.selector}: "
                    f"{exclusion.points} points in {len(exclusion.files)} files{stale}")
    for problem in problems:
        text.append(f"  error: {problem}")
    text.append("")

    text.append(f"Cover points of the benches: {sum(1 for c in user.values() if c)} "
                f"of {len(user)} reached.")
    for name, count in sorted(user.items()):
        if not count:
            text.append(f"  never reached: {name}")
    text.append("")

    def weight(item):
        path, row = item
        return min(percent(row[0], row[1]), percent(row[2], row[3]))

    worst = [item for item in sorted(rows, key=weight) if item[0] in missed][:SHOWN_FILES]
    text.append("Least covered files, first missed lines:")
    for path, row in worst:
        text.append(f"  {path}: lines {share(row[0], row[1]).strip()}, "
                    f"branches {share(row[2], row[3]).strip()}")
        source = (ROOT / path).read_text(errors="replace").splitlines()
        for number in missed[path][:SHOWN_LINES]:
            text.append(f"    {number:5d}: {source[number - 1].strip()[:90]}")
    text.append("")
    text.append(f"Every missed line: {out / 'missed.txt'}; every excluded point: "
                f"{out / 'excluded.txt'}; annotated sources: {out / 'annotate'}; "
                f"lcov data: {out / 'rtl.info'}.")

    with open(out / "missed.txt", "w") as handle:
        for path in sorted(missed):
            source = (ROOT / path).read_text(errors="replace").splitlines()
            for number in missed[path]:
                handle.write(f"{path}:{number}: {source[number - 1].strip()}\n")
    with open(out / "excluded.txt", "w") as handle:
        for exclusion in exclusions:
            for path, number in sorted(exclusion.lines_taken):
                source = (ROOT / path).read_text(errors="replace").splitlines()
                handle.write(f"{path}:{number}: [line {exclusion.number}] "
                             f"{source[number - 1].strip()}\n")
    (out / "report.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))

    # RESULTS
    verdicts = []
    complete = not problems and not any(build_problems.values())
    for name, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        value = f"{percent(hit, count):.1f}% of {count}, target {TARGET_PERCENT:.0f}%"
        ok = complete and count > 0 and percent(hit, count) >= TARGET_PERCENT
        note = "" if complete else (", incomplete: a build failed, a test left no result "
                                    "or an exclusion is malformed")
        verdicts.append(f"{'pass' if ok else 'fail'} coverage-{name}: {value}{note}")
    if user and all(user.values()):
        verdicts.append(f"pass coverage-points: {len(user)} of {len(user)}")
    elif user:
        verdicts.append(f"fail coverage-points: {sum(1 for c in user.values() if c)} "
                        f"of {len(user)} reached")
    else:
        verdicts.append("fail coverage-points: the benches define no cover points")
    results_file.parent.mkdir(parents=True, exist_ok=True)
    results_file.write_text("\n".join(verdicts) + "\n")
    print("\n".join(verdicts))
    return all(v.startswith("pass") for v in verdicts)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--results", default=str(ROOT / "build" / "results" / "coverage.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per unit test")
    parser.add_argument("--top-timeout", type=int, default=1800,
                        help="seconds per front-end test")
    parser.add_argument("--test-results",
                        help="file to append the test stage's Verilator lines to")
    parser.add_argument("--units", help="comma-separated units (default: every unit.cfg)")
    parser.add_argument("--no-top", action="store_true", help="leave out the front-end bench")
    parser.add_argument("--no-units", action="store_true", help="leave out the unit benches")
    parser.add_argument("--merge-only", action="store_true",
                        help="merge and report the data files of the last run")
    parser.add_argument("--runs-only", action="store_true",
                        help="build and run, and leave the merge to --merge-only")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    start = time.time()
    runner = load_top_runner()
    exclusions, problems = read_exclusions(EXCLUSIONS)

    units = []
    if not args.no_units:
        units = args.units.split(",") if args.units else sorted(
            p.parent.name for p in UNIT_DIR.glob("*/unit.cfg"))
    builds, runs = unit_runs(out, units)
    comparisons = []
    if not args.no_top:
        top_builds, more, comparisons = top_runs(out, runner)
        builds.update(top_builds)
        runs += more

    os.environ["VERILATOR"] = shlex.join(VERILATOR + COVERAGE_OPTIONS)
    if args.merge_only:
        build_problems = read_results(out, runs, builds)
    else:
        build_problems = build_and_run(out, builds, runs, runner, args.jobs, args.timeout,
                                       args.top_timeout)
        tests_met = True
        if args.test_results:
            tests_met = write_test_results(out, runs, comparisons, runner,
                                           Path(args.test_results))
        if args.runs_only:
            print(f"Verilator runs took {time.time() - start:.0f} s")
            return 0 if tests_met else 1
    rtl, user = merge(out, runs, exclusions)
    met = report(out, Path(args.results), runs, build_problems, exclusions, problems, rtl, user)
    print(f"coverage run took {time.time() - start:.0f} s")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
