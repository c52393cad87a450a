#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys

import run_tests

TABLE = "dv/mutants/table.md"
ENABLED = "dv/mutants/enabled.txt"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "waiver", "result"]
TABLE_HEAD = """# Mutants

Every row below is a deliberate test bug. It is applied by `make mutants` to a copy
of rtl/ under build/mutants/ and never to the design itself. A row is killed when its
test fails after the copy builds, the testbench's cycle watchdog included. A build
error or a wall-clock time-out is not a kill. Rows are only added by later draws, and
a row leaves the table only when it does not build or its line is gone. A waiver
gives the reason a surviving row is accepted. The result column holds the verdict
of the last run written back by `make mutants MUTANTS_RECORD=1`.

"""

# Units by file name prefix; the rest take the file name without fb_
UNIT_PREFIXES = [
    ("fb_sf_", "sf_pipe"),
    ("fb_trk_", "tracker"),
    ("fb_bi_", "backinv"),
    ("fb_secded_", "secded"),
    ("fb_atomic_alu", "atomic_alu"),
    ("fb_mem_", "mem_if"),
    ("fb_databuf", "databuf"),
    ("fb_link", "link"),
]
UNIT_TESTS = {
    "sf_pipe": "sf_pipe_random,sf_pipe_set_conflict,sf_pipe_basic,sf_pipe_dead_way,sf_pipe_ecc",
    "sharer_enc": "sharer_enc",
    "migratory": "migratory",
    "secded": "secded",
    "atomic_alu": "atomic_alu",
    "mem_if": "mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random",
    "databuf": "top_err_dat_repeat,top_err_dat_after,top_write_unique,top_write_ptl_one_flit,top_atomic,top_rs_random",
    "link": "link_random,link_credits,link_snoop_flood,link_stash_decline,link_unexpected_slot,link_error_response,"
            "link_retry_grant,link_requests,link_out_backpressure",
}
DEFAULT_TEST = "top_rs_random"
SKIP_FILES = {"fb_pkg.sv"}

CONTROL_NAME = re.compile(
    r"\b\w*(valid|ready|state|busy|grant|gnt|_en|sel|hit|replay|stall|done|full|empty|count|ptr|req|ack)\w*\s*(<=|=)")
CONTROL_WORD = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique|priority)\b|\?")
SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|end\b|begin\b|endcase|endmodule|endfunction|module\b|import\b|typedef\b|"
    r"input\b|output\b|inout\b|parameter\b|\)|\(|[a-z_]\w*\s*:\s*assert|assert\b|assume\b|cover\b|"
    r"property\b|endproperty|default\s*:\s*;|always|initial|genvar|generate|endgenerate|function|task)")

DECLARATION = re.compile(r"^\s*(localparam\s+)?[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(=.*)?;")


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in UNIT_PREFIXES:
        if name.startswith(prefix):
            return unit
    return name[3:-3] if name.startswith("fb_") else name[:-3]


# FAULT OPERATORS, tried in this order
def op_invert(text):
    match = re.search(r"\bif\s*\((.*)\)", text)
    if match:
        return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]
    return None


def op_equal(text):
    return text.replace("==", "!=", 1) if "==" in text and "===" not in text else None


def op_and(text):
    return text.replace("&&", "||", 1) if "&&" in text else None


def op_plus(text):
    match = re.search(r"(?<=\w|\))\s*\+\s*(?=[\w(])", text)
    if match and "+:" not in text[match.start():match.end() + 2]:
        return text[:match.start()] + " - " + text[match.end():]
    return None


def op_constant(text):
    match = re.search(r"(\d+)'d(\d+)\b|(?<![\w'.\[])(\d+)(?![\w'.:\]])", text)
    if not match:
        return None
    if match.group(2) is not None:
        value = int(match.group(2)) + 1
        return text[:match.start()] + f"{match.group(1)}'d{value}" + text[match.end():]
    return text[:match.start()] + str(int(match.group(3)) + 1) + text[match.end():]


def op_bit(text):
    match = re.search(r"\[(\d+)\]", text)
    if match:
        return text[:match.start()] + f"[{int(match.group(1)) ^ 1}]" + text[match.end():]
    return None


def op_reset(text):
    return text.replace("!rst_ni", "1'b0", 1) if "!rst_ni" in text else None


# The cast keeps the stuck value legal for enum and struct targets
def op_stuck(text):
    match = re.match(r"^(\s*(?:assign\s+)?([\w.\[\]:+]+)\s*(<=|=)\s*)(.+?)(;\s*(//.*)?)$", text)
    if match and match.group(4).strip() not in ("'0", "1'b0"):
        return match.group(1) + f"type({match.group(2)})'(0)" + match.group(5)
    return None


OPERATORS = [op_invert, op_equal, op_and, op_plus, op_constant, op_bit, op_reset, op_stuck]


# CANDIDATE LINES
def candidates(rtl_dir, macro_dir):
    control, other = [], []
    for name in sorted(os.listdir(rtl_dir)):
        path = os.path.join(rtl_dir, name)
        if not name.endswith(".sv") or name in SKIP_FILES or name.endswith("_pkg.sv"):
            continue
        if os.path.commonpath([os.path.abspath(path), os.path.abspath(macro_dir)]) == os.path.abspath(macro_dir):
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        context = None
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            # The assertion section at the end of a module checks the design and is no part of it
            if stripped == "// ASSERTIONS":
                break
            if re.match(r"^(always_ff|always_comb|always_latch|always)\b", stripped):
                context = "always"
            elif re.match(r"^(assign)\b", stripped):
                context = "assign"
            elif re.match(r"^(end(module|function|task)?|[a-z_]\w*\s*:\s*assert|assert|property)\b", stripped) \
                    and not text.startswith("    "):
                context = None
            if SKIP_LINE.match(text) or DECLARATION.match(text) or stripped.endswith(",") or \
                    not any(op(text) for op in OPERATORS):
                continue
            row = (os.path.join("rtl", name), number, text)
            in_logic = context is not None or stripped.startswith("assign")
            if in_logic and (CONTROL_WORD.search(text) or CONTROL_NAME.search(text)):
                control.append(row)
            else:
                other.append(row)
    return control, other


def pick_operator(text, seed_text):
    usable = [op for op in OPERATORS if op(text) not in (None, text)]
    if not usable:
        return None
    index = sum(seed_text.encode()) % len(usable)
    return usable[index](text)


def lines_added_since(revision, rtl_dir):
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", revision, "--", rtl_dir],
                            capture_output=True, text=True, check=True)
    added = set()
    path = None
    for line in result.stdout.split("\n"):
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            start, count = int(match.group(1)), int(match.group(2) or "1")
            added.update((path, number) for number in range(start, start + count))
    return added


def shuf_pick(rows, count, source):
    if not rows or count <= 0:
        return []
    keys = "\n".join(str(index) for index in range(len(rows))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=keys,
                            capture_output=True, text=True, check=True)
    return [rows[int(line)] for line in result.stdout.split()]


# TABLE
def escape(text):
    return text.replace("\\", "\\\\").replace("|", "\\|")


def unescape(text):
    return re.sub(r"\\(.)", r"\1", text)


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if not line.startswith("|") or line.startswith("| id") or line.startswith("|--") or \
                    line.startswith("| --"):
                continue
            cells = [unescape(cell.strip()) for cell in re.split(r"(?<!\\)\|", line.strip())[1:-1]]
            if len(cells) != len(COLUMNS):
                raise SystemExit(f"mutants: cannot parse table line: {line.strip()}")
            row = dict(zip(COLUMNS, cells))
            for key in ("old", "new"):
                row[key] = row[key].strip("`")
            rows.append(row)
    return rows


def write_table(path, rows):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(TABLE_HEAD)
        handle.write("| " + " | ".join(COLUMNS) + " |\n")
        handle.write("|" + "|".join("---" for _ in COLUMNS) + "|\n")
        for row in rows:
            cells = [row[key] for key in COLUMNS]
            cells[3] = f"`{cells[3].strip()}`"
            cells[4] = f"`{cells[4].strip()}`"
            handle.write("| " + " | ".join(escape(cell) for cell in cells) + " |\n")


def draw(args):
    rows = read_table(args.table)
    used = {(row["file"], row["old"].strip()) for row in rows}
    control, other = candidates(args.rtl, args.macros)
    # A draw for chosen units takes its lines from their files only, and the half rule counts their rows only
    counted = rows
    if args.unit:
        control = [row for row in control if unit_of(row[0]) in args.unit]
        other = [row for row in other if unit_of(row[0]) in args.unit]
        counted = [row for row in rows if row["unit"] in args.unit]
    # A draw over the lines added since a revision takes half of its own rows from control logic
    if args.since:
        added_lines = lines_added_since(args.since, args.rtl)
        control = [row for row in control if (row[0], row[1]) in added_lines]
        other = [row for row in other if (row[0], row[1]) in added_lines]
        counted = []
    counted_used = {(row["file"], row["old"].strip()) for row in counted}
    in_control = len(counted_used & {(row[0], row[2].strip()) for row in control})
    control = [row for row in control if (row[0], row[2].strip()) not in used]
    other = [row for row in other if (row[0], row[2].strip()) not in used]

    os.makedirs(args.out, exist_ok=True)
    source = os.path.join(args.out, "random_source")
    with open(source, "w") as handle:
        handle.write(f"{args.seed}\n" * 200000)

    # Half of the whole table is control logic once the new rows are in
    half = min(max((len(counted) + args.count) // 2 - in_control, 0), args.count)
    picked = shuf_pick(control, half, source) + shuf_pick(other, args.count - half, source)
    next_id = max([int(row["id"].lstrip("M")) for row in rows] + [0]) + 1
    added = []
    for path, number, text in picked:
        new = pick_operator(text, f"{path}:{number}")
        if new is None:
            continue
        unit = unit_of(path)
        row = {"id": f"M{next_id:02d}", "file": path, "line": str(number), "old": text.strip(),
               "new": new.strip(), "unit": unit, "test": UNIT_TESTS.get(unit, DEFAULT_TEST), "waiver": "",
               "result": "not run"}
        next_id += 1
        added.append(row)
    if args.dry_run:
        for row in added:
            print(f"{row['id']} {row['file']}:{row['line']} [{row['unit']}] {row['old']}  =>  {row['new']}")
        print(f"dry run: {len(added)} rows drawn from {len(control)} control and {len(other)} other lines")
        return 0
    write_table(args.table, rows + added)
    print(f"{len(added)} rows added to {args.table}")
    return 0


# RUN
def apply_row(row, root):
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    shutil.copytree("rtl", os.path.join(root, "rtl"))
    for name in ("dv", "scripts"):
        os.symlink(os.path.abspath(name), os.path.join(root, name))
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"].strip():
        # A line that moved is not gone: take the one place that still holds the old text
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"].strip()]
        if len(places) != 1:
            return False
        number = places[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"].strip()
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_test(args, root, test, out):
    json_path = os.path.join(out, "result.json")
    command = [sys.executable, os.path.abspath("scripts/run_tests.py"), "--root", root, "--out", out,
               "--jobs", "1", "--timeout", str(args.timeout), "--only", f"^{re.escape(test)}$",
               "--build", args.build, "--run", args.run, "--json", json_path, "--known", os.devnull]
    subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if not os.path.exists(json_path):
        return "error", "runner wrote no result"
    with open(json_path) as handle:
        results = [result for result in json.load(handle) if result["name"] == test]
    if len(results) != 1:
        return "error", f"test {test} not found"
    return results[0]["status"], results[0]["reason"]


def run(args):
    rows = read_table(args.table)
    if not rows:
        print(f"mutants: {args.table} has no rows, so nothing can run", file=sys.stderr)
        return 1
    enabled = set()
    if os.path.exists(args.enabled):
        with open(args.enabled) as handle:
            enabled = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    chosen = [row for row in rows if row["unit"] in enabled]
    if args.only:
        # Rows left out keep the verdict the table holds
        chosen = [row for row in chosen if re.search(args.only, row["id"]) or re.search(args.only, row["unit"])]
    for row in rows:
        if row["unit"] not in enabled:
            row["result"] = "not run, unit not enabled"
            print(f"{row['id']:5s} {row['unit']:12s} not run: unit not enabled")
    if not chosen:
        print("mutants: no enabled unit has rows", file=sys.stderr)
        return 1

    os.makedirs(args.out, exist_ok=True)
    tests = sorted({test for row in chosen for test in row["test"].split(",")})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # A row waits only for the baselines of its own tests. They are queued ahead of every row, so
        # they are running or done by the time a row waits on them.
        baseline = {test: pool.submit(run_test, args, os.path.abspath("."), test,
                                      os.path.join(args.out, "baseline", test)) for test in tests}

        # A row may name several tests, and the first that fails kills it
        def one(row):
            names = row["test"].split(",")
            failing = [name for name in names if baseline[name].result()[0] != "pass"]
            if failing:
                return row, "not run", f"test {failing[0]} fails on the design itself"
            root = os.path.join(args.out, row["id"])
            if not apply_row(row, root):
                return row, "line gone", f"{row['file']}:{row['line']} no longer holds the old text"
            for name in names:
                status, reason = run_test(args, root, name, os.path.join(root, "out", name))
                if status != "pass":
                    verdict = {"fail": "killed", "build": "not built", "timeout": "time-out"}.get(status, "error")
                    return row, verdict, f"{name}: {reason}" if verdict != "killed" else name
            return row, "survived", ""

        outcomes = list(pool.map(one, chosen))

    entries, errors = run_tests.read_known(args.known)
    for error in errors:
        print(f"mutants: {error}", file=sys.stderr)
    unresolved = len(errors)
    known = {entry["name"]: entry["reason"] for entry in entries if entry["kind"] == "mutant"}
    counts = {}
    for row, verdict, reason in outcomes:
        if verdict == "survived" and row["waiver"]:
            verdict = "waived"
        elif verdict == "survived" and row["id"] in known:
            verdict = "known issue"
            reason = known[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        if verdict not in ("killed", "waived", "known issue"):
            unresolved += 1
        print(f"{row['id']:5s} {row['unit']:12s} {row['file']}:{row['line']:5s} {verdict}"
              + (f" ({reason})" if reason else ""))
        row["result"] = f"killed by {reason}" if verdict == "killed" else verdict
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    if args.record:
        write_table(args.table, rows)
        print(f"mutants: results written to {args.table}")
    return 1 if unresolved else 0


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults, or run them against their tests.")
    parser.add_argument("--table", default=TABLE)
    sub = parser.add_subparsers(dest="command", required=True)

    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="firebrat-hn mutants")
    draw_parser.add_argument("--rtl", default="rtl")
    draw_parser.add_argument("--macros", default="rtl/macros")
    draw_parser.add_argument("--out", default="build/mutants")
    draw_parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    draw_parser.add_argument("--unit", action="append", default=[], help="draw from this unit's files only")
    draw_parser.add_argument("--since", default="", help="draw from the lines added since this revision only")

    run_parser = sub.add_parser("run")
    run_parser.add_argument("--out", default="build/mutants")
    run_parser.add_argument("--enabled", default=ENABLED)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--build", default="")
    run_parser.add_argument("--run", required=True)
    run_parser.add_argument("--record", action="store_true", help="write each row's verdict into the table")
    run_parser.add_argument("--only", default="", help="run the rows whose id or unit matches this expression")
    run_parser.add_argument("--known", default="dv/tests/known_issues.txt",
                            help="rows listed here as kind mutant, by id, are reported as known issues")

    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
