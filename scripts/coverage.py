#!/usr/bin/env python3

import argparse
import collections
import hashlib
import json
import os
import subprocess
import sys

import run_tests

POINT_KINDS = ("line", "branch")
COVER_PAGES = ("v_user", "v_covergroup")


# INPUTS

def read_tests(path):
    """Lines of run_tests.py --list: name, bench, plusargs."""
    tests = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                tests[words[0]] = (words[1], words[2:])
    return tests


def data_file(out, bench, plusargs):
    digest = hashlib.md5("".join(plusargs).encode()).hexdigest()[:12]
    return os.path.join(out, "bench", bench, f"cov_{digest}.dat")


def read_rtl_files(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line.endswith(".sv") and "/macros/" not in line:
                files.append(os.path.normpath(line))
    return files


def synthesis_off_lines(name):
    """Lines between `ifndef SYNTHESIS and its `endif."""
    lines, depth, inside = set(), 0, False
    with open(name) as handle:
        for number, text in enumerate(handle, 1):
            word = text.strip()
            if inside:
                lines.add(number)
                if word.startswith("`if"):
                    depth += 1
                elif word.startswith("`endif"):
                    if depth == 0:
                        inside = False
                    else:
                        depth -= 1
            elif word.startswith("`ifndef SYNTHESIS"):
                inside, depth = True, 0
                lines.add(number)
    return lines


def read_exclusions(path):
    """Rows of: file first[-last] reason, file * reason, file synthesis-off reason, or cover label reason."""
    rows, errors, covers = [], [], {}
    if not os.path.exists(path):
        return rows, [f"{path} not found"], covers
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                errors.append(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
                continue
            name, span, reason = words
            if name == "cover":
                covers[span] = reason
                continue
            lines = None
            first, last = 0, sys.maxsize
            if span == "synthesis-off":
                lines = synthesis_off_lines(name) if os.path.exists(name) else set()
            elif span == "*":
                pass
            else:
                try:
                    first, _, last = span.partition("-")
                    first = int(first)
                    last = int(last) if last else first
                except ValueError:
                    errors.append(f"{path}:{number}: cannot read line range '{span}'")
                    continue
            rows.append({"file": os.path.normpath(name), "first": first, "last": last, "lines": lines,
                         "reason": reason, "matched": 0, "where": f"{path}:{number}"})
    return rows, errors, covers


# COVERAGE DATA

def parse_key(key):
    fields = {}
    for part in key.split("\001")[1:]:
        name, _, value = part.partition("\002")
        fields[name] = value
    return fields


def read_data(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '") or "' " not in line:
                raise ValueError(f"{path}:{number}: unreadable line")
            key, _, count = line[3:].rpartition("' ")
            fields = parse_key(key)
            fields["count"] = int(count)
            points.append(fields)
    return points


def relative(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


def source_lines(text, default):
    """The S field of a point lists its source lines, as in 12,14-16."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {default}


def read_known(path):
    """Cover points (kind cover) and coverage shortfalls (kind coverage) of the known-issues list."""
    entries, errors = run_tests.read_known(path)
    return {entry["name"] for entry in entries if entry["kind"] in ("cover", "coverage")}, errors


# REPORT

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data of passing tests and report it.")
    parser.add_argument("--out", required=True, help="coverage folder of the test run")
    parser.add_argument("--results", required=True, help="run_tests.py --json output")
    parser.add_argument("--tests", required=True, help="run_tests.py --list output")
    parser.add_argument("--rtl", required=True, help="file list of the RTL that counts")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--known", default="dv/tests/known_issues.txt",
                        help="cover points and coverage shortfalls (coverage-line, coverage-branch, "
                             "coverage-cover-points) listed here are known issues")
    args = parser.parse_args()
    root = os.getcwd()
    problems = []

    # Data files of passing tests
    with open(args.results) as handle:
        results = json.load(handle)
    tests = read_tests(args.tests)
    inputs, left_out = [], []
    for result in results:
        if result["status"] != "pass":
            left_out.append(f"{result['name']} ({result['status']})")
            continue
        if result["name"] not in tests:
            problems.append(f"test {result['name']} passed but is not in the test list")
            continue
        path = data_file(args.out, *tests[result["name"]])
        if os.path.exists(path):
            inputs.append(path)
        else:
            problems.append(f"test {result['name']} passed but wrote no coverage data ({path})")
    print(f"coverage: data of {len(inputs)} passing tests merged")
    if left_out:
        print(f"coverage: {len(left_out)} tests did not pass and are left out: {', '.join(left_out)}")
    if not inputs:
        print("coverage: FAILED, no coverage data to merge")
        return 1

    # Merge
    merged = os.path.join(args.out, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + inputs
    if subprocess.run(command).returncode != 0 or not os.path.exists(merged):
        print("coverage: FAILED, verilator_coverage could not merge the data")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"), merged],
                   stdout=subprocess.DEVNULL)
    try:
        points = read_data(merged)
    except ValueError as error:
        print(f"coverage: FAILED, {error}")
        return 1

    # One point per source location, hit if any instance or bench hit it
    rtl_files = read_rtl_files(args.rtl)
    exclusions, errors, cover_exclusions = read_exclusions(args.exclusions)
    problems += errors
    located = {}
    spans = {}
    covers = {}
    cover_files = {}
    for point in points:
        page = point.get("page", "").split("/")[0]
        name = relative(point.get("f", ""), root)
        if page in COVER_PAGES:
            # An RTL cover property counts once for all its instances and benches. An unnamed
            # one carries the comment "cover" and is told apart by its line.
            label = point.get("h", "")
            if page == "v_user" and (name in rtl_files or point.get("o", "cover") == "cover"):
                named = point.get("o", "cover") != "cover"
                label = f"{name}:{point.get('o') if named else point.get('l', '')}"
            covers[label] = covers.get(label, 0) + point["count"]
            cover_files[label] = name
            continue
        kind = point.get("t", "")
        if name not in rtl_files or kind not in POINT_KINDS:
            continue
        key = (name, int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""))
        located[key] = located.get(key, 0) + point["count"]
        spans.setdefault(key, set()).update(source_lines(point.get("S", ""), int(point.get("l", 0))))

    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    line_hits = collections.defaultdict(dict)  # file -> source line -> hit
    for key, count in located.items():
        name, line, _, kind, _ = key
        rule = next((row for row in exclusions if row["file"] == name and row["first"] <= line <= row["last"]
                     and (row["lines"] is None or line in row["lines"])), None)
        if rule:
            rule["matched"] += 1
            table[name]["excluded"] += 1
            continue
        # Verilator gives if/else arms as branch points and case items as line points,
        # so a case item counts as a branch and its lines as lines
        if kind == "branch" or key[4] == "case":
            table[name]["branch"][1] += 1
            table[name]["branch"][0] += count > 0
        if kind == "line":
            for source_line in spans[key]:
                line_hits[name][source_line] = line_hits[name].get(source_line, False) or count > 0
    for name, hits in line_hits.items():
        table[name]["line"] = [sum(hits.values()), len(hits)]

    # Per-file table
    print()
    print(f"{'RTL file':32s} {'source lines':>15s} {'branches':>15s} {'excluded':>9s}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in rtl_files:
        whole = next((row for row in exclusions if row["file"] == name and row["last"] == sys.maxsize
                      and row["lines"] is None), None)
        if name not in table and whole:
            whole["matched"] += 1
            print(f"{name:32s} {'excluded':>15s}")
            continue
        if name not in table:
            with open(name) as handle:
                procedural = any(word in handle.read() for word in ("always", "assign "))
            print(f"{name:32s} {'no data' if procedural else 'no code':>15s}")
            if procedural:
                problems.append(f"{name} has no coverage data, so no passing test ran it")
            continue
        row = table[name]
        cells = []
        for kind in POINT_KINDS:
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit}/{total} {percent(hit, total):5.1f}%" if total else "none")
        print(f"{name:32s} {cells[0]:>15s} {cells[1]:>15s} {row['excluded']:9d}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    print(f"{'total of files with data':32s} {totals['line'][0]}/{totals['line'][1]} {line_pct:5.1f}%"
          f"   {totals['branch'][0]}/{totals['branch'][1]} {branch_pct:5.1f}%")
    print()
    for row in exclusions:
        if row["matched"] == 0:
            print(f"coverage: note, exclusion {row['where']} matches no coverage point")

    # Cover points, from the testbench and from the RTL's assertion sections
    known, errors = read_known(args.known)
    problems += errors
    if covers:
        missed = []
        print(f"{'cover point':58s} {'source':24s} {'hits':>9s}")
        for label in sorted(covers, key=lambda item: (not cover_files[item].startswith("dv/"), item)):
            count = covers[label]
            note = ""
            if count == 0:
                if label in cover_exclusions:
                    note = f"  excluded: {cover_exclusions[label]}"
                elif label in known:
                    note = "  known issue"
                else:
                    note = "  NEVER HIT"
                    missed.append(label)
            print(f"{label:58s} {cover_files[label]:24s} {count:9d}{note}")
        print(f"cover points: {sum(1 for count in covers.values() if count)} of {len(covers)} hit")
        for label in cover_exclusions:
            if label not in covers:
                print(f"coverage: note, cover exclusion {label} names no cover point in the data")
        if missed:
            problems.append(f"{len(missed)} cover points never hit and not excluded: {', '.join(missed)}")
    else:
        print("cover points: none found in the coverage data")
        problems.append("the coverage data holds no cover points (cover property or covergroup)")

    # Verdict
    # Only a shortfall listed as a known issue is excused; every other problem fails
    shortfalls = []
    for kind, figure in (("line", line_pct), ("branch", branch_pct)):
        if figure < args.min:
            shortfalls.append((f"coverage-{kind}",
                               f"{kind} coverage {figure:.1f}% is below the required {args.min:.0f}%"))
    if not covers:
        problems.remove("the coverage data holds no cover points (cover property or covergroup)")
        shortfalls.append(("coverage-cover-points",
                           "the coverage data holds no cover points (cover property or covergroup)"))
    for key, text in shortfalls:
        if key in known:
            print(f"coverage: known issue ({key}), {text}")
        else:
            problems.append(text)
    for problem in problems:
        print(f"coverage: FAILED, {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
