#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import glob
import json
import os
import re
import shlex
import subprocess
import sys
import time
from dataclasses import dataclass, field

PASS_LINE = re.compile(r"^\s*(TEST PASSED: (?P<name>\S+)|PASS(ED)?\b)")
FAIL_LINE = re.compile(r"^\s*(TEST FAILED\b|FAIL(ED)?\b)")
# Verilator goes on after an assertion error below its error limit and still exits 0
ERROR_LINE = re.compile(r"%(Error|Fatal)\b")
# The first line that reports a failure is what a known-issue entry is matched against
REPORT_LINE = re.compile(r"^\s*%?(ERROR|Error|FATAL|Fatal)\b")
MODULE_LINE = re.compile(r"^\s*module\s+(tb\w*)\b", re.MULTILINE)
INITIAL_WORD = re.compile(r"^\+initial=(?P<kind>\w+)$")


@dataclass
class Bench:
    name: str
    top: str
    sources: list
    error: str = ""
    build_dir: str = ""


@dataclass
class Test:
    name: str
    bench: Bench
    plusargs: list = field(default_factory=list)
    seed: int = 1
    error: str = ""


@dataclass
class Result:
    name: str
    status: str  # pass, fail, build, timeout, missing
    reason: str = ""
    seconds: float = 0.0
    log: str = ""
    first_failure: str = ""
    build: str = ""


# TEST DISCOVERY

def read_list(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def seed_of(plusargs):
    for arg in plusargs:
        match = re.match(r"^\+seed=(\d+)$", arg)
        if match:
            return int(match.group(1))
    return 1


def file_list_mentions(path, needle):
    with open(path) as handle:
        return needle in handle.read()


def rtl_sources(args, own_list=None):
    """RTL and macro models, unless the bench's own file list already names them."""
    sources = []
    if own_list is None or not file_list_mentions(own_list, os.path.basename(args.rtl)):
        sources += ["-f", args.rtl]
    if os.path.exists(args.macros):
        if own_list is None or not file_list_mentions(own_list, os.path.basename(args.macros)):
            sources += ["-f", args.macros]
    return sources


def unit_bench(args, unit):
    directory = os.path.join("dv", "unit", unit)
    if not os.path.isdir(directory):
        return Bench(unit, "", [], error=f"no testbench in {directory}")

    own_list = os.path.join(directory, "files.f")
    c_sources = sorted(glob.glob(os.path.join(directory, "*.c")))
    if os.path.exists(own_list):
        sv_files = []
        with open(own_list) as handle:
            for line in handle:
                line = line.strip()
                if line.endswith(".sv") and line.startswith(directory):
                    sv_files.append(line)
        sources = rtl_sources(args, own_list) + ["-f", own_list] + c_sources
    else:
        sv_files = sorted(glob.glob(os.path.join(directory, "*.sv")),
                          key=lambda path: (not path.endswith("_pkg.sv"), path))
        sources = rtl_sources(args) + sv_files + c_sources

    tops = set()
    for path in sv_files:
        with open(path) as handle:
            tops.update(MODULE_LINE.findall(handle.read()))
    if len(tops) != 1:
        return Bench(unit, "", sources, error=f"expected one tb module in {directory}, found {sorted(tops) or 'none'}")
    return Bench(unit, tops.pop(), sources)


def discover(args):
    tests, missing = [], []
    units = list(args.units)
    for path in sorted(glob.glob(os.path.join("dv", "unit", "*", ""))):
        unit = os.path.basename(os.path.dirname(path))
        if unit not in units:
            units.append(unit)

    for unit in units:
        bench = unit_bench(args, unit)
        listing = os.path.join("dv", "unit", unit, "tests.txt")
        if bench.error and not bench.sources:
            missing.append(Result(unit, "missing", bench.error))
            continue
        rows = read_list(listing) if os.path.exists(listing) else [[unit]]
        variants = {}
        for row in rows:
            tests.append(test_of(row, bench, variants))

    if not os.path.exists(args.top_list):
        missing.append(Result("top_level", "missing", f"{args.top_list} not found"))
    elif not os.path.exists(args.top_files):
        missing.append(Result("top_level", "missing", f"{args.top_files} not found"))
    else:
        models = sorted(glob.glob(args.top_model))
        bench = Bench("top", args.top_module, rtl_sources(args, args.top_files) + ["-f", args.top_files] + models)
        variants = {}
        for row in read_list(args.top_list):
            tests.append(test_of(row, bench, variants))

    for spec in args.bench:
        name, module, files, listing, models = (spec.split(":") + [""] * 5)[:5]
        if not os.path.exists(listing) or not os.path.exists(files):
            missing.append(Result(name, "missing", f"{listing} or {files} not found"))
            continue
        bench = Bench(name, module, rtl_sources(args, files) + ["-f", files] + sorted(glob.glob(models) if models else []))
        variants = {}
        for row in read_list(listing):
            tests.append(test_of(row, bench, variants))
    return tests, missing


def test_of(row, bench, variants):
    """A +define+ word in a test line selects a bench compiled with that define."""
    defines = [word for word in row[1:] if word.startswith("+define+")]
    plusargs = [word for word in row[1:] if not word.startswith("+define+")]
    if defines:
        key = tuple(defines)
        if key not in variants:
            name = bench.name + "_" + "_".join(re.sub(r"\W+", "_", word[8:]).lower() for word in defines)
            variants[key] = Bench(name, bench.top, defines + bench.sources, bench.error)
        bench = variants[key]
    return Test(row[0], bench, plusargs, seed_of(plusargs))


def apply_initial(tests, mapping, listing):
    """Replace +initial=KIND with the run's words for that initial state. A kind the run has no words for fails
    the test, because it would otherwise run from another initial state."""
    for test in tests:
        words = []
        for word in test.plusargs:
            match = INITIAL_WORD.match(word)
            if not match:
                words.append(word)
            elif match.group("kind") in mapping:
                words += shlex.split(mapping[match.group("kind")])
            else:
                words.append(word)
                if not listing:
                    test.error = f"no simulator option for initial state {match.group('kind')} in this run"
        test.plusargs = words


# BUILD AND RUN

def fill(template, bench, test=None):
    values = {
        "sources": " ".join(shlex.quote(word) for word in bench.sources),
        "top": bench.top,
        "dir": shlex.quote(bench.build_dir),
        "seed": str(test.seed if test else 1),
        "plusargs": " ".join(shlex.quote(word) for word in (test.plusargs if test else [])),
    }
    return template.format(**values)


def execute(command, log_path, timeout):
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = None
    return code, time.monotonic() - start


def build(args, bench):
    bench.build_dir = os.path.join(args.out, "bench", bench.name)
    os.makedirs(bench.build_dir, exist_ok=True)
    if bench.error or not args.build:
        return
    log_path = os.path.join(args.out, f"build_{bench.name}.log")
    code, _ = execute(fill(args.build, bench), log_path, args.build_timeout)
    if code != 0:
        bench.error = "build error" if code is not None else "build time-out"
        bench.error += f", see {log_path}"


def run(args, test):
    log_path = os.path.join(args.out, f"{test.name}.log")
    if test.error:
        return Result(test.name, "fail", test.error)
    if test.bench.error:
        status = "timeout" if "time-out" in test.bench.error else "build"
        return Result(test.name, status, test.bench.error, log=log_path)

    code, seconds = execute(fill(args.run, test.bench, test), log_path, args.timeout)
    if code is None:
        return Result(test.name, "timeout", f"wall-clock time-out after {args.timeout} s", seconds, log_path)

    passed, failed = False, False
    first_failure = ""
    with open(log_path, errors="replace") as log:
        next(log, None)  # the command
        for line in log:
            match = PASS_LINE.match(line)
            if match and match.group("name") in (None, test.name):
                passed = True
            if FAIL_LINE.match(line) or ERROR_LINE.search(line):
                failed = True
            if not first_failure and (FAIL_LINE.match(line) or ERROR_LINE.search(line) or REPORT_LINE.match(line)):
                first_failure = line.strip()
    if code != 0:
        return Result(test.name, "fail", f"simulator exit {code}", seconds, log_path, first_failure)
    if failed:
        return Result(test.name, "fail", "failure line in log", seconds, log_path, first_failure)
    if not passed:
        return Result(test.name, "fail", "no pass line in log", seconds, log_path, first_failure)
    return Result(test.name, "pass", "", seconds, log_path)


# SUMMARY

KNOWN_KINDS = ("test", "note", "cover", "coverage", "mutant")
SIMULATORS = ("simulator", "verilator")
BUILDS = ("large", "small")
KNOWN_TEST = re.compile(r'^test\s+(?P<name>\S+)\s+(?P<simulator>\S+)\s+(?P<build>\S+)\s+'
                        r'"(?P<pattern>(?:[^"\\]|\\.)*)"\s+(?P<reason>\S.*)$')


def read_known(path):
    """Entries of the known-issues list and the lines it could not read. A test entry is
    test NAME SIMULATOR BUILD "PATTERN" REASON, every other kind is KIND NAME REASON."""
    entries, errors = [], []
    if not os.path.exists(path):
        return entries, [f"{path} not found"]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line:
                continue
            where = f"{os.path.relpath(path)}:{number}"
            kind = line.split()[0]
            if kind == "test":
                match = KNOWN_TEST.match(line)
                if not match:
                    errors.append(f"{where}: a test entry needs a name, a simulator, a build, a quoted pattern "
                                  "and a reason")
                    continue
                entry = match.groupdict()
                pattern = entry["pattern"].replace('\\"', '"')
                try:
                    entry["regex"] = re.compile(pattern)
                except re.error as error:
                    errors.append(f"{where}: cannot read the pattern: {error}")
                    continue
                if entry["simulator"] not in SIMULATORS or entry["build"] not in BUILDS:
                    errors.append(f"{where}: the simulator is one of {', '.join(SIMULATORS)} and the build one "
                                  f"of {', '.join(BUILDS)}")
                    continue
            elif kind in KNOWN_KINDS:
                words = line.split(None, 2)
                if len(words) < 3:
                    errors.append(f"{where}: a {kind} entry needs a name and a reason")
                    continue
                entry = {"name": words[1], "reason": words[2]}
            else:
                errors.append(f"{where}: unknown kind '{kind}', expected one of {', '.join(KNOWN_KINDS)}")
                continue
            entry["kind"] = kind
            entry["where"] = where
            entries.append(entry)
    return entries, errors


def build_of(bench, rtl):
    if "+define+FB_BUILD_SMALL" in bench.sources or os.path.basename(rtl) == "fb_small.f":
        return "small"
    return "large"


def simulator_of(args):
    """make test-verilator and make coverage build with Verilator, make test and make mutants with the
    simulator of tools/."""
    if args.simulator:
        return args.simulator
    words = shlex.split(args.build) if args.build else []
    return "verilator" if words and os.path.basename(words[0]) == "verilator" else "simulator"


def main():
    parser = argparse.ArgumentParser(
        description="Run the unit and top-level tests. Command templates take {sources}, {top}, {dir}, "
                    "{seed} and {plusargs}.")
    parser.add_argument("--root", default=".", help="tree the relative paths start from")
    parser.add_argument("--out", required=True, help="folder for logs and builds")
    parser.add_argument("--build", default="", help="build command template, once per bench")
    parser.add_argument("--run", required=True, help="run command template, once per test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=600)
    parser.add_argument("--units", default="", help="unit testbenches that must exist")
    parser.add_argument("--rtl", default="rtl/fb_large.f")
    parser.add_argument("--macros", default="rtl/fb_macros_sim.f")
    parser.add_argument("--top-list", default="dv/tests/top_tests.txt")
    parser.add_argument("--top-files", default="dv/tb/tb_top.f")
    parser.add_argument("--top-module", default="tb_top")
    parser.add_argument("--top-model", default="dv/model/*.c")
    parser.add_argument("--bench", action="append", default=[], metavar="NAME:MODULE:FILES:LIST:MODELS",
                        help="a further top-level bench, its file list, test list and C model files (a glob)")
    parser.add_argument("--no-top", action="store_true", help="unit tests only")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--simulator", choices=SIMULATORS, default="",
                        help="the known issues of this simulator apply, by default verilator if the build "
                             "command runs verilator and simulator otherwise")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--json", default="", help="write the results here")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--initial", action="append", default=[], metavar="KIND=WORDS",
                        help="words that replace +initial=KIND on a test line")
    args = parser.parse_args()
    args.units = [unit for unit in args.units.split() if unit]
    args.out = os.path.abspath(args.out)
    args.json = os.path.abspath(args.json) if args.json else ""
    known_path = os.path.abspath(args.known)
    os.chdir(args.root)

    tests, missing = discover(args)
    discovered = {test.name: build_of(test.bench, args.rtl) for test in tests}
    if args.no_top:
        extra = [spec.split(":")[0] for spec in args.bench]
        missing = [result for result in missing if result.name not in ["top_level"] + extra]
        tests = [test for test in tests if test.bench.name != "top" and
                 not any(test.bench.name == name or test.bench.name.startswith(name + "_") for name in extra)]
    mapping = {}
    for item in args.initial:
        kind, _, words = item.partition("=")
        mapping[kind] = words
    apply_initial(tests, mapping, args.list)
    if args.only:
        pattern = re.compile(args.only)
        tests = [test for test in tests if pattern.search(test.name)]
        missing = [result for result in missing if pattern.search(result.name)]
    if args.list:
        for test in tests:
            print(f"{test.name} {test.bench.name} {' '.join(test.plusargs)}")
        return 0

    os.makedirs(args.out, exist_ok=True)
    # Benches with the most tests build first, and each bench's tests are queued as soon as it is built
    sizes = collections.Counter(id(test.bench) for test in tests)
    benches = {id(test.bench): test.bench for test in tests}
    runs = [None] * len(tests)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = {pool.submit(build, args, benches[key]): key for key, _ in sizes.most_common()}
        for done in concurrent.futures.as_completed(builds):
            done.result()
            for index, test in enumerate(tests):
                if id(test.bench) == builds[done]:
                    runs[index] = pool.submit(run, args, test)
        results = [future.result() for future in runs]
    results = missing + results

    # A listed test must fail in this simulator and build with a first failure line that matches its
    # entry. Any other failure fails, and so does a listed test that passes.
    simulator = simulator_of(args)
    entries, problems = read_known(known_path)
    known = {}
    for entry in entries:
        if entry["kind"] != "test":
            continue
        if entry["name"] not in discovered:
            problems.append(f"{entry['where']}: {entry['name']} is not a test")
        elif entry["build"] != discovered[entry["name"]]:
            problems.append(f"{entry['where']}: {entry['name']} runs in the {discovered[entry['name']]} build")
        elif entry["simulator"] != simulator:
            continue
        elif entry["name"] in known:
            problems.append(f"{entry['where']}: {entry['name']} is listed twice for {simulator}")
        else:
            known[entry["name"]] = entry

    passed = failed = known_failing = 0
    for result in results:
        entry = known.get(result.name)
        if result.name in discovered:
            result.build = discovered[result.name]
        if entry and result.status == "pass":
            failed += 1
            print(f"STALE  {result.name:32s} passed, but {entry['where']} lists it as failing in {simulator}")
        elif result.status == "pass":
            passed += 1
            print(f"PASS   {result.name:32s} {result.seconds:7.1f} s")
        elif entry and result.status == "fail" and entry["regex"].search(result.first_failure):
            known_failing += 1
            print(f"KNOWN  {result.name:32s} {result.first_failure} ({entry['where']})")
        else:
            failed += 1
            where = f", log {os.path.relpath(result.log)}" if result.log else ""
            print(f"FAIL   {result.name:32s} {result.status}: {result.reason}{where}")
            if result.first_failure:
                print(f"       {result.first_failure}")
            if entry:
                print(f"       not the failure listed at {entry['where']}")

    if args.json:
        with open(args.json, "w") as handle:
            json.dump([result.__dict__ for result in results], handle, indent=1)

    for problem in problems:
        print(f"known issues: FAILED, {problem}")
    print(f"known issues: {known_failing} failing as listed for {simulator}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or problems or not results else 0


if __name__ == "__main__":
    sys.exit(main())
