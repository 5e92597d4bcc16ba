#!/usr/bin/env python3
"""Every test named in the last column of doc/design_review.rst exists."""

import argparse
import glob
import os
import re
import subprocess
import sys

# Targets whose tests are selected by name, and the make variables that list them
LISTED = {
    "test-top": ["TOP_REDUCED_TESTS", "TOP_FULL_TESTS"],
    "test-top-fault": ["TOP_FAULT_TESTS"],
    "test-top-retry": ["TOP_RETRY_TESTS"],
    "test-top-perf": ["TOP_PERF_TESTS"],
    "test-datapath": ["DP_TESTS"],
    "test-datapath-reduced": ["DP_TESTS"],
    "test-datapath-full": ["DP_TESTS"],
}

# Targets that run one testbench program; a name after them must occur in these sources
SOURCES = {
    "test-regs": "dv/unit/regs/*.sv*",
    "test-fmgr": "dv/unit/fmgr/*.sv",
    "test-seq": "dv/unit/seq/*.sv",
    "test-fadd-smoke": "dv/unit/fadd_smoke/*.sv",
    "test-resid-smoke": "dv/unit/resid_smoke/*.sv",
    "mmarray_smoke": "dv/unit/mmarray_smoke/*.sv",
}

# A row that no test covers starts so, and is listed in this known issue
NO_TEST = "No test"
KNOWN_ISSUE_LINE = "Design review rows without a test"


# A make that runs this script must not hand its job server or flags to ours
MAKE_ENV = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}


def make_query(args):
    return subprocess.run(["make", "--no-print-directory", "-s"] + args, check=True, capture_output=True,
                          text=True, env=MAKE_ENV).stdout


def make_targets():
    database = subprocess.run(["make", "--no-print-directory", "-pRrq", "-s", "__no_such_target__"],
                              capture_output=True, text=True, env=MAKE_ENV).stdout
    targets = set()
    skip = False
    for line in database.splitlines():
        if line.startswith("# Not a target"):
            skip = True
            continue
        match = re.match(r"^([A-Za-z0-9][^\s:=#%$]*(?: [^\s:=#%$]+)*):(?!=)", line)
        if match and not skip:
            targets.update(match.group(1).split())
        skip = False
    return targets


def make_lists():
    names = sorted({v for variables in LISTED.values() for v in variables})
    output = make_query(["--eval", "print-%: ; @echo $*=$($*)"] + [f"print-{n}" for n in names])
    values = {}
    for line in output.splitlines():
        name, _, words = line.partition("=")
        values[name] = words.split()
    lists = {}
    for target, variables in LISTED.items():
        lists[target] = {t for v in variables for t in values.get(v, [])}
        if not lists[target]:
            raise SystemExit(f"review check: no tests listed for {target}")
    with open("dv/unit/opmem/Makefile") as handle:
        match = re.search(r"^TESTS\s*:=\s*(.*)$", handle.read(), re.M)
    lists["test-opmem"] = set(match.group(1).split()) if match else set()
    tasks = set()
    for path in glob.glob("dv/formal/*.sby"):
        with open(path) as handle:
            text = handle.read()
        block = re.search(r"^\[tasks\]\n(.*?)(?=^\[)", text, re.M | re.S)
        if block:
            tasks.update(line.split()[0] for line in block.group(1).splitlines() if line.strip())
    for target in ("formal", "formal-ci"):
        lists[target] = tasks
    return lists


def checker_names():
    names = set()
    for path in glob.glob("rtl/checkers/*.sv"):
        with open(path) as handle:
            text = handle.read()
        names.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
        names.update(re.findall(r"^\s*(\w+)\s*:\s*(?:assert|assume|cover)\b", text, re.M))
        names.update(re.findall(r"^\s*(\w+)\s*:\s*$", text, re.M))
    return names


def in_sources(name, pattern):
    words = re.escape(name)
    found = re.compile(rf"\btest_{words}\b|\"{words}[\"\-]|^\s*{words}\s*:", re.M)
    for path in glob.glob(pattern):
        with open(path) as handle:
            if found.search(handle.read()):
                return True
    return False


def review_rows(path):
    """(section, number, covered-by text) of every list-table row."""
    lines = open(path).read().splitlines()
    rows = []
    section = ""
    current = None
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[index + 1]) and line.strip():
            section = line.strip()
        start = re.match(r"^   \* - (.*)$", line)
        more = re.match(r"^     - (.*)$", line)
        cont = re.match(r"^       (.*)$", line)
        if start:
            current = [start.group(1)]
            rows.append((section, current))
        elif more and current is not None:
            current.append(more.group(1))
        elif cont and current is not None:
            current[-1] += " " + cont.group(1)
        elif line.strip():
            current = None
    return [(s, c[0], c[-1], len(c)) for s, c in rows if c[0] != "No."]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--review", default="doc/design_review.rst")
    parser.add_argument("--verification", default="doc/verification.rst")
    args = parser.parse_args()

    targets = make_targets()
    lists = make_lists()
    checkers = checker_names()
    errors = []
    no_test = []
    named = 0

    rows = review_rows(args.review)
    for section, number, covered, cells in rows:
        where = f"{section}, row {number}"
        if cells != 5:
            errors.append(f"{where}: {cells} cells, expected 5")
            continue
        # A target whose tests run by name must be followed by one of them,
        # unless the cell says that the check runs in every test
        tokens = list(re.finditer(r"``([^`]+)``", covered))
        every = "every test" in covered
        current = None
        waiting = None
        has_target = False
        for token in tokens:
            name = token.group(1)
            target = name[5:] if name.startswith("make ") else name
            if target in targets and (name.startswith("make ") or target not in checkers):
                if waiting and not every:
                    errors.append(f"{where}: ``{waiting}`` is not followed by one of its tests")
                current = target
                waiting = target if target in lists else None
                has_target = True
                named += 1
            elif current in lists and name in lists[current]:
                waiting = None
                named += 1
            elif current in SOURCES and in_sources(name, SOURCES[current]):
                named += 1
            elif name in checkers:
                named += 1
            elif name.startswith("make "):
                errors.append(f"{where}: ``{name}`` is not a make target")
            else:
                context = f"a test of ``{current}``" if current else "a make target"
                errors.append(f"{where}: ``{name}`` is not {context} or a checker name")
        if waiting and not every:
            errors.append(f"{where}: ``{waiting}`` is not followed by one of its tests")
        if covered.startswith(NO_TEST):
            no_test.append((section, number))
        elif not has_target:
            errors.append(f"{where}: names no make target and does not start with '{NO_TEST}'")

    # Rows without a test are known issues
    text = open(args.verification).read()
    known = text.split("\nKnown issues\n", 1)[-1]
    bullet = re.search(r"^- " + KNOWN_ISSUE_LINE + r"(.*?)(?=^- |^\S)", known, re.M | re.S)
    listed = " ".join(bullet.group(1).split()) if bullet else ""
    for section, number in no_test:
        if not re.search(rf"(?<![\w.]){re.escape(number)}(?![\w])", listed):
            errors.append(f"{section}, row {number}: no test, and not in the known issues line "
                          f"'{KNOWN_ISSUE_LINE}' of {args.verification}")

    for error in errors:
        print("FAIL: " + error)
    print(f"review: {len(rows)} rows, {named} names checked, {len(no_test)} rows without a test, "
          f"{len(errors)} errors")
    return 1 if errors or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
