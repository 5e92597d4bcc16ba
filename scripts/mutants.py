#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/mutants.tsv and the
checker mutants of dv/mutants/checkers.tsv."""

import argparse
import csv
import glob
import math
import os
import re
import shutil
import signal
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
CHECKER_TABLE = "dv/mutants/checkers.tsv"
# above and below hold the nearest code lines around the row's line, which
# single it out when its text occurs more than once in its file
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "status", "reason",
          "above", "below"]

UNITS = {
    "regs": ["lkb_regs*.v", "lkb_axil_slave.v", "lkb_axi_window.v", "lkb_fifo.v"],
    "opmem": ["lkb_opmem*.v", "lkb_ram_2048x39.v", "lkb_secded_*.v"],
    "seq": ["lkb_seq*.v"],
    "mmarray": ["lkb_mm*.v"],
    "fadd": ["lkb_fadd*.v"],
    "resid": ["lkb_res*.v"],
    "fmgr": ["lkb_fmgr*.v", "lkb_elog*.v"],
}

# The datapath units run the reduced build of their test; the full build takes
# minutes to compile for each mutant
TESTS = {
    "regs": "test-regs",
    "opmem": "test-opmem",
    "seq": "test-seq",
    "mmarray": "test-datapath-reduced",
    "fadd": "test-datapath-reduced",
    "resid": "test-datapath-reduced",
    "fmgr": "test-fmgr",
}

# Rows per unit; the total is 30, and 15 of them are in control logic
SHARE = {"regs": 5, "opmem": 4, "seq": 4, "mmarray": 5, "fadd": 4, "resid": 4, "fmgr": 4}
CONTROL_ROWS = 15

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

# Rows of class "checker" each silence one alarm source. They are written by
# hand, not drawn, run against one named fault test, and form a group of their
# own (make mutants-checkers) outside the drawn rows and their CI shares. They
# live in a table of their own with ids c1, c2 and so on, so that a checker
# row and a drawn row can never share an id.
CHECKER = "checker"
ID_FORMAT = {TABLE: re.compile(r"[1-9][0-9]*"), CHECKER_TABLE: re.compile(r"c[1-9][0-9]*")}

# A row's test is a make target, or a target and one of its tests
# (test-top-fault:fixpass_pe). Then only that test runs, as the make targets
# below, and its verdict files decide: a run fails when any verdict is "fail".
SINGLE = {
    "test-top-fault": (["top-fault-run-{test}"], ["top-reduced/test-top-fault-{test}.log"]),
    "test-top-retry": (["top-retry-run-{test}"], ["top-reduced/test-top-retry-{test}.log"]),
    "test-datapath-reduced": (["dp-run-reduced-{test}-%d" % seed for seed in (1, 2, 3)],
                              ["datapath/reduced/{test}.%d.log" % seed for seed in (1, 2, 3)]),
}

# Statuses that a run records
GONE = "line gone"
NO_BUILD = "does not build"
# A survivor that still needs a test is reported and listed as a known issue,
# and does not fail the run
KNOWN = "known issue"


def code(text):
    return text.split("//")[0].strip()


def candidates(unit, rtl="rtl"):
    rows = []
    for pattern in UNITS[unit]:
        for path in sorted(glob.glob(os.path.join(rtl, pattern))):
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


class Unlocated(Exception):
    """Several lines hold a row's text, and its neighbours do not single one out."""


def squeeze(text):
    return " ".join(code(text).split())


def neighbours(lines, number):
    """The nearest code lines above and below line number, with their blanks
    squeezed so that a realignment does not lose them."""
    above = next((squeeze(text) for text in reversed(lines[:number - 1]) if code(text)), "")
    below = next((squeeze(text) for text in lines[number:] if code(text)), "")
    return above, below


def locate(row, rtl="rtl"):
    """Line number of the row's text in the RTL, or None if the line is gone.

    A line is found by its text wherever it has moved. Where that text occurs
    more than once in the file, the one line whose neighbours are still the
    row's above and below is taken. Otherwise Unlocated is raised, because
    taking any of them could mutate the wrong line.
    """
    path = os.path.join(rtl, os.path.relpath(row["file"], "rtl"))
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.readlines()
    matches = [i + 1 for i, text in enumerate(lines) if code(text) == row["old"]]
    if len(matches) < 2:
        return matches[0] if matches else None
    winners = [number for number in matches
               if neighbours(lines, number) == (row["above"], row["below"])]
    if len(winners) != 1:
        raise Unlocated(
            f"row {row['id']}: lines {', '.join(map(str, matches))} of {row['file']} hold its text, "
            f"and {'none' if not winners else 'more than one'} of them has its neighbours")
    return winners[0]


def follow(row, number, rtl="rtl"):
    """Give a located row its current line number and neighbours."""
    with open(os.path.join(rtl, os.path.relpath(row["file"], "rtl"))) as handle:
        lines = handle.readlines()
    row["line"] = str(number)
    row["above"], row["below"] = neighbours(lines, number)


def draw(args):
    """Drop rows whose line is gone or that do not build, then draw new rows
    until every unit has its share again. Kept rows are never changed except
    for the line number and neighbours of a line that moved. A row that
    cannot be located stops the draw before anything is written."""
    table = read_table(TABLE)
    existing = []
    unlocated = []
    for row in table:
        try:
            number = locate(row)
        except Unlocated as error:
            unlocated.append(str(error))
            continue
        if number is None or row["status"] == NO_BUILD:
            print(f"row {row['id']} leaves the table: "
                  f"{'its line is gone' if number is None else 'it does not build'}")
            continue
        if str(number) != row["line"]:
            print(f"row {row['id']} follows its line from {row['line']} to {number}")
        follow(row, number)
        existing.append(row)
    if unlocated:
        sys.exit("\n".join(unlocated) + "\nnothing drawn: give these rows their current line, above and below by hand")

    taken = {(row["file"], row["line"]) for row in existing}
    next_id = next_drawn_id(table)
    control_left = max(CONTROL_ROWS - sum(1 for row in existing if row["class"] == "control"), 0)
    wants = {unit: SHARE[unit] - sum(1 for row in existing if row["unit"] == unit)
             for unit in sorted(SHARE)}
    want_left = sum(want for want in wants.values() if want > 0)
    new_rows = []
    for unit, want in wants.items():
        if want <= 0:
            continue
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        control = [c for c in pool if c[3] == "control"]
        data = [c for c in pool if c[3] == "data"]
        ctl_want = min(len(control), control_left, math.ceil(want * control_left / want_left))
        keys = {f"{c[0]}:{c[1]}": c for c in pool}
        picked = shuf([f"{c[0]}:{c[1]}" for c in control], ctl_want)
        picked += shuf([f"{c[0]}:{c[1]}" for c in data], want - len(picked))
        control_left -= sum(1 for key in picked if keys[key][3] == "control")
        want_left -= want
        for key in picked:
            path, number, body, kind = keys[key]
            match, replacement = first_operator(body)
            row = {
                "id": str(next_id), "unit": unit, "class": kind, "file": path,
                "line": str(number), "old": body.strip(),
                "new": (body[:match.start()] + replacement + body[match.end():]).strip(),
                "test": TESTS[unit], "status": "not run", "reason": ""}
            follow(row, number)
            new_rows.append(row)
            next_id += 1
    write_table(TABLE, existing + new_rows, next_id)
    print(f"drew {len(new_rows)} rows into {TABLE}, which now has {len(existing) + len(new_rows)} rows")
    return 0


NEXT_ID = re.compile(r"^# Next id: (\d+)$")


def next_drawn_id(rows):
    """The id of the next drawn row. The table keeps it in a comment, so that
    the id of a row that has left is never given to another."""
    stored = 0
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                match = NEXT_ID.match(line.rstrip("\n"))
                if match:
                    stored = int(match.group(1))
    return max([stored] + [int(row["id"]) + 1 for row in rows])


def read_table(path):
    """Rows of one table. A table with a wrong header, a short or long row, an
    id out of its table's form, a row of the other group or an id used twice
    is refused, and so is a row of an unknown unit."""
    if not os.path.exists(path):
        sys.exit(f"{path}: no such table")
    with open(path) as handle:
        numbered = [(number, line) for number, line in enumerate(handle, 1) if not line.startswith("#")]
    reader = csv.DictReader([line for _, line in numbered], delimiter="\t")
    if reader.fieldnames != FIELDS:
        sys.exit(f"{path}: the header is not {' '.join(FIELDS)}")
    rows = list(reader)
    errors = []
    seen = {}
    for (number, _), row in zip(numbered[1:], rows):
        if None in row or None in row.values():
            errors.append(f"{path}:{number}: {len(FIELDS)} fields wanted")
            continue
        if not ID_FORMAT[path].fullmatch(row["id"]):
            errors.append(f"{path}:{number}: id {row['id']} is out of this table's form")
        if (row["class"] == CHECKER) != (path == CHECKER_TABLE):
            errors.append(f"{path}: row {row['id']} is of class {row['class']}, which belongs in the other table")
        if row["unit"] not in UNITS:
            errors.append(f"{path}: row {row['id']} names no known unit ({row['unit']})")
        if row["id"] in seen:
            errors.append(f"{path}: id {row['id']} is used on lines {seen[row['id']]} and {number}")
        seen.setdefault(row["id"], number)
    if errors:
        sys.exit("\n".join(errors))
    return rows


def write_table(path, rows, next_id=None):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    if path == TABLE:
        next_id = max(next_id or 0, next_drawn_id(rows))
    with open(path, "w") as handle:
        if path == TABLE:
            handle.write("# Deliberate test bugs: each row is applied to a copy of rtl/, never to the product.\n")
            handle.write("# Drawn by scripts/mutants.py draw; rows are only added, and leave only if they do not"
                         " build or their line is gone.\n")
            handle.write(f"# Next id: {next_id}\n")
        else:
            handle.write("# Deliberate test bugs: each row silences one alarm source in a copy of rtl/,"
                         " never in the product.\n")
            handle.write("# Written by hand; ids start with c, so that they never meet those of mutants.tsv.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def apply(row, workdir):
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    rtl_copy = os.path.join(workdir, "rtl")
    number = locate(row)
    if number is None:
        return None
    shutil.copytree("rtl", rtl_copy)
    target = os.path.join(rtl_copy, os.path.relpath(row["file"], "rtl"))
    with open(target) as handle:
        lines = handle.readlines()
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    return rtl_copy


RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.M)
# A bound checker lives in rtl/checkers/ and is named after its module
ASSERTION = re.compile(r"%(Error|Fatal): (\S*/)?lkb_\w+_chk\.sv:\d+")
# The testbench's own assertions count as testbench failures
TB_ASSERTION = re.compile(r"%(Error|Fatal): \S+:\d+: Assertion failed")


def evidence(workdir):
    """How the testbench caught the mutant, from the logs of its test runs."""
    kinds = set()
    for path in glob.glob(os.path.join(workdir, "**", "*.log"), recursive=True):
        if os.path.basename(path) in ("build.log", "mutant.log"):
            continue
        # A run whose own verdict is a pass or a known issue did not catch it
        if os.path.exists(path + ".verdict"):
            with open(path + ".verdict") as handle:
                if handle.read().strip() in ("pass", "known"):
                    continue
        with open(path, errors="replace") as handle:
            text = handle.read()
        if ASSERTION.search(text):
            kinds.add("assertion")
        elif TB_ASSERTION.search(text):
            kinds.add("testbench")
        if any(int(failed) > 0 for _, failed in RESULT.findall(text)):
            failing = [line for line in text.splitlines() if re.search(r"\bFAIL", line)]
            if any(re.search(r"watchdog", line, re.I) for line in failing):
                kinds.add("watchdog")
            if not failing or any(not re.search(r"watchdog", line, re.I) for line in failing):
                kinds.add("testbench")
    return kinds


def build_failed(workdir):
    for path in glob.glob(os.path.join(workdir, "**", "build.log"), recursive=True):
        with open(path, errors="replace") as handle:
            if re.search(r"^%Error", handle.read(), re.M):
                return True
    return False


def classify(workdir, code):
    """Killed only by a failing test: a testbench check, a bound assertion or
    the testbench's cycle watchdog. A build error is not a kill."""
    if code == 0:
        return "survived"
    if build_failed(workdir):
        return NO_BUILD
    kinds = evidence(workdir)
    if not kinds:
        return "error: the test failed without a test verdict"
    return "killed by " + " and ".join(sorted(kinds))


def make_targets(test):
    """Make targets of a row's test, and for a single test the logs whose
    verdicts decide it."""
    if ":" not in test:
        return [test], []
    target, name = test.split(":", 1)
    if target not in SINGLE or not re.fullmatch(r"\w+", name):
        sys.exit(f"unknown single test: {test}")
    targets, logs = SINGLE[target]
    return [t.format(test=name) for t in targets], [l.format(test=name) for l in logs]


def single_code(workdir, logs):
    """Exit code of a single-test run from its verdict files. These runs never
    fail their make target, so a missing verdict is a failure of its own."""
    code = 0
    for log in logs:
        path = os.path.join(workdir, log + ".verdict")
        if not os.path.exists(path):
            return 1
        with open(path) as handle:
            if handle.read().strip() == "fail":
                code = 1
    return code


def run_one(row, args):
    workdir = os.path.abspath(os.path.join(args.build, "mutants", "m" + row["id"]))
    log = ""
    try:
        rtl_copy = apply(row, workdir)
    except Unlocated as error:
        rtl_copy, verdict = None, f"error: {error}"
    else:
        verdict = GONE
    if rtl_copy is not None:
        targets, logs = make_targets(row["test"])
        # One failing run kills the mutant, so a target that runs many tests
        # stops at the first failure when it supports STOP_AT_FAIL
        command = ["make", "-s"] + targets + [f"RTL_DIR={rtl_copy}", f"BUILD={workdir}", "STOP_AT_FAIL=1"]
        try:
            done = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
            log = done.stdout + done.stderr
            code = done.returncode
            if logs and code == 0:
                code = single_code(workdir, logs)
            verdict = classify(workdir, code)
        except subprocess.TimeoutExpired:
            verdict, log = "error: wall-clock time-out", ""
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "mutant.log"), "w") as handle:
        handle.write(log)
    with open(os.path.join(workdir, "verdict"), "w") as handle:
        handle.write(verdict + "\n")
    return verdict


def table_of(group):
    return CHECKER_TABLE if group == "checkers" else TABLE


def selected(args):
    """Rows named by --ids (spaces or commas) or --units. Naming a row or unit
    that the table does not hold is an error, so a typo never passes as an
    empty run."""
    group = getattr(args, "group", "")
    rows = read_table(table_of(group))
    if args.ids:
        ids = set(args.ids.replace(",", " ").split())
        missing = ids - {row["id"] for row in rows}
        if missing:
            sys.exit("no mutant rows with ids: " + " ".join(sorted(missing)))
        return [row for row in rows if row["id"] in ids]
    if group == "checkers" and not args.units:
        return rows
    units = set(args.units.split())
    return [row for row in rows if row["unit"] in units]


def report(args):
    """Print every verdict and fail unless each row is killed, or survives
    with a waiver."""
    rows = selected(args)
    if not rows:
        print("no mutant rows for units: " + (args.units or "(none)"))
        return 1
    failures = 0
    known = 0
    verdicts = {}
    for row in rows:
        path = os.path.join(args.build, "mutants", "m" + row["id"], "verdict")
        verdict = open(path).read().strip() if os.path.exists(path) else "error: no verdict"
        # Only a verdict of this run is recorded, so that a row not run here keeps its status
        if os.path.exists(path):
            verdicts[row["id"]] = verdict
        note = ""
        if verdict == "survived" and row["status"] in ("waived", KNOWN):
            note = f" ({row['status']}: {row['reason']})"
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} ({row['test']}): {verdict}{note}")
        if verdict == "survived" and row["status"] == KNOWN:
            known += 1
        elif not verdict.startswith("killed") and not note:
            failures += 1
    print(f"mutants: {len(rows) - failures - known} passed, {failures} failed, {known} known issues")
    if args.record:
        path = table_of(args.group)
        table = read_table(path)
        for row in table:
            verdict = verdicts.get(row["id"])
            if verdict and not (row["status"] in ("waived", KNOWN) and verdict == "survived"):
                row["status"] = verdict
        write_table(path, table)
    return 1 if failures else 0


def locate_rows(args):
    """Find the line of every row of a group and fail if any row's line is
    gone or cannot be told from the others that hold its text. With --write,
    rows that moved get their current line numbers and neighbours."""
    read_table(TABLE)
    read_table(CHECKER_TABLE)
    path = table_of(args.group)
    table = read_table(path)
    failures = 0
    for row in table:
        try:
            number = locate(row)
        except Unlocated as error:
            print(f"mutants: {error}")
            failures += 1
            continue
        if number is None:
            print(f"mutants: row {row['id']}: {GONE} from {row['file']} "
                  f"({'make mutants-draw drops it and draws another' if path == TABLE else 'rewrite it by hand'})")
            failures += 1
            continue
        moved = str(number) != row["line"]
        if moved:
            print(f"row {row['id']} follows its line in {row['file']} from {row['line']} to {number}")
        above, below = row["above"], row["below"]
        follow(row, number)
        if not moved and (row["above"], row["below"]) != (above, below):
            print(f"row {row['id']} has new neighbours at line {number} of {row['file']}")
    if args.write and not failures:
        write_table(path, table)
    print(f"{path}: {len(table) - failures} of {len(table)} rows located")
    return 1 if failures else 0


def eqy_read(rtl, row, args):
    """Yosys commands that read one side: the module that holds the line with
    its unit's files, or with --design the whole lkb_top of one build, with
    the SRAM macro as a black box as in the elaboration check."""
    if not args.design:
        with open(os.path.join(rtl, os.path.relpath(row["file"], "rtl"))) as handle:
            top = re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
        files = sorted({path for pattern in UNITS[row["unit"]]
                        for path in glob.glob(os.path.join(rtl, pattern))})
        return top, f"read_slang -I{rtl} {' '.join(files)} --top {top}\n"
    with open(os.path.join("rtl", f"lkb_{args.design}.f")) as handle:
        entries = [line.strip() for line in handle if line.strip() and not line.startswith("//")]
    defines = " ".join("-D " + entry[len("+define+"):] for entry in entries if entry.startswith("+define+"))
    files = " ".join(os.path.join(rtl, os.path.relpath(entry, "rtl")) for entry in entries
                     if entry.startswith("rtl/") and "/models/" not in entry)
    macro = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms/asap7/lib/NLDM/fakeram7_2048x39.lib")
    boxes = " ".join(f"--blackboxed-module {name}" for name in args.blackbox.split())
    return "lkb_top", f"read_liberty -lib {macro}\nread_slang -I{rtl} {defines} {boxes} {files} --top lkb_top\n"


def descendants(pid):
    """Process ids below pid, read from /proc."""
    children = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    parent = int(handle.read().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                continue
            children.setdefault(parent, []).append(int(entry))
    found = []
    queue = [pid]
    while queue:
        for child in children.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


def stop(process):
    """Stop eqy and everything it started. sby runs each engine in a process
    group of its own, so the processes are collected first and any that
    outlive eqy's own clean-up are killed one by one."""
    below = descendants(process.pid)
    process.terminate()
    try:
        process.wait(timeout=30)
    except subprocess.TimeoutExpired:
        process.kill()
    for pid in below:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def eqy(args):
    """Check each selected row for equivalence with eqy, original against
    mutant."""
    failures = 0
    for row in selected(args):
        # A black box is the same on both sides only if it holds none of the
        # row's unit, so modules of the row's own unit are refused
        own = set()
        for pattern in UNITS[row["unit"]]:
            for path in glob.glob(os.path.join("rtl", pattern)):
                with open(path) as handle:
                    own.update(re.findall(r"^module\s+(\w+)", handle.read(), re.M))
        if own & set(args.blackbox.split()):
            print(f"mutant {row['id']}: cannot black-box {' '.join(sorted(own & set(args.blackbox.split())))}")
            failures += 1
            continue
        workdir = os.path.abspath(os.path.join(args.build, "mutants", "eqy" + row["id"]))
        try:
            rtl_copy = apply(row, os.path.join(workdir, "gate"))
        except Unlocated as error:
            print(f"mutant {row['id']}: {error}")
            failures += 1
            continue
        if rtl_copy is None:
            print(f"mutant {row['id']}: {GONE}")
            failures += 1
            continue
        sections = []
        for name, rtl in (("gold", os.path.abspath("rtl")), ("gate", rtl_copy)):
            top, read = eqy_read(rtl, row, args)
            sections.append(f"[{name}]\n{read}prep -top {top}\nmemory_map\nopt_clean\n")
        config = os.path.join(workdir, "check.eqy")
        with open(config, "w") as handle:
            handle.write("\n".join(sections))
            handle.write("\n[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n")
        process = subprocess.Popen(["eqy", "-f", config], cwd=workdir, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        try:
            log = process.communicate(timeout=args.timeout)[0]
            code = process.returncode
        except subprocess.TimeoutExpired:
            stop(process)
            log = process.communicate()[0] + "eqy: wall-clock time-out\n"
            code = None
        with open(os.path.join(workdir, "eqy.log"), "w") as handle:
            handle.write(log)
        proved = code == 0 and "DONE (PASS" in log
        print(f"mutant {row['id']} {top}: " + ("equivalent" if proved else
              f"not proven equivalent (eqy returned {code}, see {workdir}/eqy.log)"))
        failures += 0 if proved else 1
    return 1 if failures else 0


def copy(args):
    """Write one row's mutant into a copy of rtl/ under --out and rename every
    module of its unit with --suffix, so that a formal harness can hold the
    product and the mutant side by side. --new gives other text for the
    line, for a negative control."""
    rows = selected(args)
    if len(rows) != 1:
        sys.exit("copy takes exactly one row")
    row = dict(rows[0])
    if args.new:
        row["new"] = args.new
    try:
        rtl_copy = apply(row, args.out)
    except Unlocated as error:
        sys.exit(f"mutant {row['id']}: {error}")
    if rtl_copy is None:
        sys.exit(f"mutant {row['id']}: {GONE}")
    files = sorted({path for pattern in UNITS[row["unit"]]
                    for path in glob.glob(os.path.join(rtl_copy, pattern))})
    names = set()
    for path in files:
        with open(path) as handle:
            names.update(re.findall(r"^module\s+(\w+)", handle.read(), re.M))
    module = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    for path in files:
        with open(path) as handle:
            text = handle.read()
        with open(path, "w") as handle:
            handle.write(module.sub(lambda match: match.group(1) + args.suffix, text))
    print(rtl_copy)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    command = sub.add_parser("copy")
    command.add_argument("--ids", required=True)
    command.add_argument("--out", required=True)
    command.add_argument("--suffix", default="_m")
    command.add_argument("--new", default="")
    command = sub.add_parser("locate")
    command.add_argument("--group", default="", choices=["", "checkers"])
    command.add_argument("--write", action="store_true")
    for name in ("ids", "run", "report", "eqy"):
        command = sub.add_parser(name)
        command.add_argument("--units", default="")
        command.add_argument("--ids", default="")
        command.add_argument("--build", default="build")
        command.add_argument("--timeout", type=int, default=1800)
        command.add_argument("--record", action="store_true")
        command.add_argument("--design", default="", choices=["", "formal", "reduced", "full"])
        command.add_argument("--blackbox", default="")
        command.add_argument("--group", default="", choices=["", "checkers"])
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "locate":
        return locate_rows(args)
    if args.command == "ids":
        if args.group == "checkers":
            print(" ".join(row["id"] for row in selected(args)))
        else:
            print(" ".join(f"{row['id']}:{row['test']}" for row in selected(args)))
        return 0
    if args.command == "eqy":
        return eqy(args)
    if args.command == "copy":
        return copy(args)
    if args.command == "run":
        rows = selected(args)
        if not rows:
            sys.exit("no mutant rows for units: " + (args.units or "(none)"))
        for row in rows:
            print(f"mutant {row['id']}: {run_one(row, args)}")
        return 0
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
