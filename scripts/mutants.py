#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv."""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "status", "reason"]

UNITS = {
    "regs": ["lkb_regs*.v", "lkb_axil_slave.v", "lkb_axi_window.v", "lkb_fifo.v"],
    "opmem": ["lkb_opmem*.v", "lkb_ram_2048x39.v", "lkb_secded_*.v"],
    "seq": ["lkb_seq*.v"],
    "mmarray": ["lkb_mm*.v"],
    "fadd": ["lkb_fadd*.v"],
    "resid": ["lkb_res*.v"],
    "fmgr": ["lkb_fmgr*.v", "lkb_elog*.v"],
}

TESTS = {
    "regs": "test-regs",
    "opmem": "test-opmem",
    "seq": "test-seq",
    "mmarray": "test-datapath",
    "fadd": "test-datapath",
    "resid": "test-datapath",
    "fmgr": "test-fmgr",
}

# Rows per unit; the total is 30
SHARE = {"regs": 5, "opmem": 4, "seq": 4, "mmarray": 5, "fadd": 4, "resid": 4, "fmgr": 4}

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" \^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|req|gnt|busy|done|count|cnt|ctr|enable|issue|commit|retry|abort|"
    r"flush|lock|sweep|first|last|idle|push|pop|full|empty|phase|iter|round|step|sel|mask|"
    r"\bif\b|\bcase\b"
)
# Reset values and loop headers are left out: a constant assignment is nearly
# always a reset branch, and a loop bound change rarely builds
CONSTANT_ASSIGN = re.compile(r"^\s*[\w\[\]:.]+\s*<?=\s*(\{[^;]*\}|\d*'[bdh][0-9a-fA-F_]+|\d+);\s*$")
SKIP = re.compile(
    r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|`|module|endmodule|end|begin|"
    r"else\s*$|generate|endgenerate|genvar|integer|function|endfunction|default)"
)


def candidates(unit):
    rows = []
    for pattern in UNITS[unit]:
        for path in sorted(glob.glob(os.path.join("rtl", pattern))):
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    body = text.split("//")[0].rstrip()
                    if not body.strip() or SKIP.match(body):
                        continue
                    if "=" not in body and "if" not in body:
                        continue
                    if CONSTANT_ASSIGN.match(body) or re.match(r"^\s*for\s*\(", body):
                        continue
                    if first_operator(body) is None:
                        continue
                    kind = "control" if CONTROL_WORDS.search(body) else "data"
                    rows.append((path, number, body, kind))
    return rows


def first_operator(body):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, body)
        if match:
            return match, replacement
    return None


def shuf(lines, count):
    if count <= 0 or not lines:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
        capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = 1 + max([int(row["id"]) for row in existing] or [0])
    control_left = 15 - sum(1 for row in existing if row["class"] == "control")
    new_rows = []
    for index, unit in enumerate(sorted(SHARE)):
        want = SHARE[unit] - sum(1 for row in existing if row["unit"] == unit)
        if want <= 0:
            continue
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        control = [c for c in pool if c[3] == "control"]
        data = [c for c in pool if c[3] == "data"]
        ctl_want = min(len(control), (want + 1 - (index % 2)) // 2, max(control_left, 0))
        keys = {f"{c[0]}:{c[1]}": c for c in pool}
        picked = shuf([f"{c[0]}:{c[1]}" for c in control], ctl_want)
        picked += shuf([f"{c[0]}:{c[1]}" for c in data], want - len(picked))
        control_left -= ctl_want
        for key in picked:
            path, number, body, kind = keys[key]
            match, replacement = first_operator(body)
            old = body.strip()
            new = (body[:match.start()] + replacement + body[match.end():]).strip()
            new_rows.append({
                "id": str(next_id), "unit": unit, "class": kind, "file": path,
                "line": str(number), "old": old, "new": new, "test": TESTS[unit],
                "status": "not run", "reason": ""})
            next_id += 1
    write_table(existing + new_rows)
    print(f"drew {len(new_rows)} rows into {TABLE}")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of rtl/, never to the product.\n")
        handle.write("# Drawn by scripts/mutants.py draw; rows are only added, and leave only if they do not build.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def apply(row, workdir):
    rtl_copy = os.path.join(workdir, "rtl")
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    shutil.copytree("rtl", rtl_copy)
    target = os.path.join(rtl_copy, os.path.relpath(row["file"], "rtl"))
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old"]:
        # The line may have moved; it is gone only if its text is not there
        # exactly once
        matches = [i + 1 for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    return rtl_copy


def classify(log, code):
    """Killed only by the testbench's own checks or its cycle watchdog."""
    results = re.findall(r"(\d+) passed, (\d+) failed", log)
    if results and any(int(f) > 0 for _, f in results):
        return "killed"
    # A bound assertion or the cycle watchdog stopped the simulation
    if "%Error: Exiting due to" not in log and re.search(r"^Aborting\.\.\.|watchdog", log, re.M | re.I):
        return "killed"
    if code == 0 and results:
        return "survived"
    return "error"


def run_one(row, args):
    workdir = os.path.abspath(os.path.join(args.build, "mutants", "m" + row["id"]))
    rtl_copy = apply(row, workdir)
    if rtl_copy is None:
        return "line gone"
    command = ["make", "-s", row["test"], f"RTL_DIR={rtl_copy}", f"BUILD={workdir}"]
    try:
        done = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
        log, code = done.stdout + done.stderr, done.returncode
        verdict = classify(log, code)
    except subprocess.TimeoutExpired:
        verdict, log = "error", "wall-clock time-out"
    with open(os.path.join(workdir, "run.log"), "w") as handle:
        handle.write(log)
    return verdict


def run(args):
    rows = read_table()
    units = set(args.units.split()) if args.units else set()
    selected = [row for row in rows if row["unit"] in units]
    if not selected:
        print("no mutant rows for units: " + (args.units or "(none)"))
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, args), selected))
    failures = 0
    for row, verdict in zip(selected, verdicts):
        waived = row["status"] == "waived"
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict}"
              + (" (waived: " + row["reason"] + ")" if waived and verdict == "survived" else ""))
        if verdict != "killed" and not (verdict == "survived" and waived):
            failures += 1
    killed = len(selected) - failures
    print(f"mutants: {killed} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    runner = sub.add_parser("run")
    runner.add_argument("--units", default="")
    runner.add_argument("--build", default="build")
    runner.add_argument("--timeout", type=int, default=1200)
    runner.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
