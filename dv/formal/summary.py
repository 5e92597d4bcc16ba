#!/usr/bin/env python3
"""Print one line per SymbiYosys task of the given .sby files and fail unless all pass."""

import re
import sys
from pathlib import Path


def tasks_of(sby_text):
    """Task name and group, from the [tasks] section."""
    tasks = []
    section = None
    for line in sby_text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section == "[tasks]" and line:
            name, *groups = line.split()
            tasks.append((name, groups[0] if groups else ""))
    return tasks


def option(sby_text, group, key):
    """Value of an option, taking a group-qualified line first."""
    plain = None
    for line in sby_text.splitlines():
        match = re.match(r"^(?:(\w+):\s*)?" + key + r"\s+(\S+)", line.strip())
        if match:
            if match.group(1) == group:
                return match.group(2)
            if match.group(1) is None:
                plain = match.group(2)
    return plain


def result(workdir, group, depth):
    status_file = workdir / "status"
    if not status_file.exists():
        return False, "FAIL (no result, the run did not finish)"
    status = status_file.read_text().split()[0]
    log = (workdir / "logfile.txt").read_text() if (workdir / "logfile.txt").exists() else ""
    if group == "reach":
        step = re.search(r"failed assertion .* step (\d+)", log) or \
            re.search(r"was asserted in frame (\d+)", log)
        if step:
            return True, f"PASS (reached at step {step.group(1)})"
        return False, f"FAIL (not reached within depth {depth}, status {status})"
    if status == "PASS":
        if group in ("pdr", "kind"):
            return True, "PASS (proved, unbounded)"
        return True, f"PASS (bounded, depth {depth})"
    step = re.search(r"failed assertion .* step (\d+)", log) or \
        re.search(r"was asserted in frame (\d+)", log)
    where = f" at step {step.group(1)}" if step else ""
    return False, f"FAIL ({status}{where})"


def main():
    build = Path(sys.argv[1])
    ok = True
    for sby in sys.argv[2:]:
        text = Path(sby).read_text()
        stem = Path(sby).stem
        for name, group in tasks_of(text):
            depth = option(text, group, "depth") or "20"
            passed, line = result(build / f"{stem}_{name}", group, depth)
            ok = ok and passed
            engine = {"pdr": "abc pdr", "kind": "smtbmc k-induction", "bmc": "abc bmc3",
                      "reach": "abc bmc3"}.get(group, group)
            print(f"formal {stem} {name} [{engine}]: {line}")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
