#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
EQUIV_EXITS = {
    0: "equal",
    1: "not equal",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "did not run",
}


class Unreadable(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise Unreadable(f"missing {path}")
    with open(path) as handle:
        return handle.read()


# SIGNOFF FIGURES
def read_signoff(path):
    figures = {"unrouted_nets": []}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("cells", "macros", "unrouted") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] == "area" and len(words) == 2:
                figures["area"] = float(words[1])
            elif words[0] in CHECKS and len(words) in (3, 4) and words[1] in CORNERS:
                if words[2] == "none":
                    raise Unreadable(f"{path}:{number}: no timed path for {words[0]} at {words[1]}")
                figures[(words[0], words[1])] = (float(words[2]), words[3] if len(words) == 4 else "")
            elif words[:2] == ["unrouted", "net"] and len(words) == 3:
                figures["unrouted_nets"].append(words[2])
            else:
                raise ValueError
        except ValueError:
            raise Unreadable(f"{path}:{number}: cannot parse: {line}")
    wanted = ["cells", "macros", "area", "unrouted"] + [(check, corner) for check in CHECKS
                                                         for corner in CORNERS]
    missing = [name if isinstance(name, str) else " ".join(name) for name in wanted if name not in figures]
    if missing:
        raise Unreadable(f"{path}: no line for {', '.join(missing)}")
    return figures


# ROUTER DRC
# The report lists one "violation type" block per violation. An empty report is a clean route, but
# the route log must then end its last iteration with a count of zero.
def read_drc(report_path, log_path):
    count = len(re.findall(r"^\s*violation type:", read_text(report_path), re.MULTILINE))
    counts = re.findall(r"Number of violations = (\d+)", read_text(log_path))
    if not counts:
        raise Unreadable(f"{log_path}: no violation count from the detailed router")
    if int(counts[-1]) != count:
        raise Unreadable(f"{report_path} lists {count} violations, {log_path} counts {counts[-1]}")
    return count


# EQUIVALENCE
def read_equivalence(folder):
    status_text = read_text(os.path.join(folder, "status")).strip()
    if not status_text.isdigit():
        raise Unreadable(f"{folder}/status: cannot parse: {status_text}")
    status = int(status_text)
    verdict = EQUIV_EXITS.get(status, f"exit {status}")
    if status == 0:
        report = json.loads(read_text(os.path.join(folder, "report.json")))
        if not isinstance(report, dict) or report.get("verdict") != "EQUIVALENT" or report.get("exit_code") != 0:
            raise Unreadable(f"{folder}/report.json: exit 0 without an EQUIVALENT verdict")
    return status, verdict


# GROWTH IN LAYOUT
def read_synth_cells(path):
    found = re.search(r"^cells: (\d+)$", read_text(path), re.MULTILINE)
    if not found:
        raise Unreadable(f"{path}: no cell count")
    return int(found.group(1))


# Each repair reports the hold buffers it inserted, in the clock tree step and after global route
def read_hold_buffers(logs):
    total = 0
    for step in ("4_1_cts.log", "5_1_grt.log"):
        text = read_text(os.path.join(logs, step))
        if "repair_timing" not in text:
            raise Unreadable(f"{logs}/{step}: no timing repair in the log")
        total += sum(int(count) for count in re.findall(r"Inserted (\d+) hold buffers", text))
    return total


def read_unit(folder, unit):
    base = os.path.join(folder, unit)
    reports = os.path.join(base, "reports", "asap7", unit, "base")
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    figures = read_signoff(os.path.join(reports, "6_signoff.rpt"))
    figures["drc"] = read_drc(os.path.join(reports, "5_route_drc.rpt"), os.path.join(logs, "5_2_route.log"))
    figures["equivalence"] = read_equivalence(os.path.join(base, "eq"))
    figures["synth_cells"] = read_synth_cells(os.path.join(base, "synth", "summary.txt"))
    figures["hold_buffers"] = read_hold_buffers(logs)
    return figures


def faults_of(figures):
    faults = []
    for check in CHECKS:
        for corner in CORNERS:
            slack, endpoint = figures[(check, corner)]
            if slack < 0:
                faults.append(f"{check} {corner} {slack:+.1f} ps at {endpoint}")
    if figures["drc"]:
        faults.append(f"{figures['drc']} router DRC violations")
    if figures["unrouted"]:
        faults.append(f"{figures['unrouted']} unrouted nets")
    if figures["equivalence"][0] != 0:
        faults.append(f"equivalence: {figures['equivalence'][1]}")
    return faults


def main():
    parser = argparse.ArgumentParser(description="One line of layout figures per unit.")
    parser.add_argument("--dir", required=True, help="folder that holds one folder per unit")
    parser.add_argument("--build", required=True, help="build of the units, printed on each line")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ["unit", "build", "synth cells", "hold bufs", "cells", "area um2", "macros"]
    columns += [f"{check} {corner}" for check in CHECKS for corner in CORNERS]
    columns += ["DRC", "unrouted", "equivalence", "verdict"]
    row_format = "{:<16}{:<7}{:>12}{:>10}{:>9}{:>11}{:>7}" + "{:>12}" * 8 + "{:>6}{:>9}  {:<12} {}"
    print(row_format.format(*columns))

    failed = 0
    for unit in args.units:
        try:
            figures = read_unit(args.dir, unit)
        except (Unreadable, json.JSONDecodeError) as error:
            print(f"{unit:<16}{args.build:<7}unreadable: {error}")
            failed += 1
            continue
        faults = faults_of(figures)
        slacks = [f"{figures[(check, corner)][0]:+.1f}" for check in CHECKS for corner in CORNERS]
        print(row_format.format(unit, args.build, f"{figures['synth_cells']:,}", f"{figures['hold_buffers']:,}",
                                f"{figures['cells']:,}", f"{figures['area']:,.0f}", figures["macros"],
                                *slacks, figures["drc"], figures["unrouted"], figures["equivalence"][1],
                                "met" if not faults else "FAILED"))
        for fault in faults:
            print(f"{'':<23}{fault}")
        failed += bool(faults)

    print(f"pnr: {len(args.units) - failed} of {len(args.units)} units met every check")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
