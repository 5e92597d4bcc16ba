#!/usr/bin/env python3
"""Print one line per SymbiYosys task of the given .sby files and fail unless all pass.

A task passes only when its proof is complete (unbounded) or, for a reachability
task, when the target was reached. A bounded pass, an undecided proof, a time-out
and a task without a readable result all fail.
"""

import re
import sys
from pathlib import Path


def sections(sby_text):
    """Lines of each [section]."""
    result = {}
    name = None
    for line in sby_text.splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            name = stripped[1:-1]
            result[name] = []
        elif name and stripped and not stripped.startswith("#"):
            result[name].append(stripped)
    return result


def tasks_of(sby_text):
    """Task name and groups, from the [tasks] section."""
    tasks = []
    for line in sections(sby_text).get("tasks", []):
        name, *groups = line.split()
        tasks.append((name, tuple(groups)))
    return tasks


def qualified(lines, name, groups):
    """The lines that apply to a task: unqualified ones and those of its name or groups."""
    chosen = []
    for line in lines:
        match = re.match(r"^(\w+):\s*(.*)$", line)
        if match and " " not in match.group(1):
            if match.group(1) == name or match.group(1) in groups:
                chosen.append(match.group(2))
        else:
            chosen.append(line)
    return chosen


def option(sby_text, name, groups, key):
    value = None
    for line in qualified(sections(sby_text).get("options", []), name, groups):
        parts = line.split()
        if len(parts) >= 2 and parts[0] == key:
            value = parts[1]
    return value


def engine(sby_text, name, groups):
    lines = qualified(sections(sby_text).get("engines", []), name, groups)
    return lines[-1] if lines else "?"


def run_time(log):
    match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)
    return f"{match.group(1)} s" if match else "time unknown"


def result(workdir, mode, depth):
    status_file = workdir / "status"
    if not status_file.exists():
        return False, "FAIL (no result, the run did not finish)", ""
    words = status_file.read_text().split()
    status = words[0] if words else "UNPARSED"
    log_file = workdir / "logfile.txt"
    log = log_file.read_text() if log_file.exists() else ""
    seconds = run_time(log)
    step = re.search(r"failed assertion .* step (\d+)", log) or \
        re.search(r"was asserted in frame (\d+)", log) or \
        re.search(r"Assert failed in .*\n.*step (\d+)", log)
    if mode == "reach":
        if status == "FAIL":
            where = f" at step {step.group(1)}" if step else ""
            return True, f"PASS (reached{where})", seconds
        return False, f"FAIL (not reached within depth {depth}, status {status})", seconds
    if status == "PASS" and mode == "prove":
        return True, "PASS (proved, unbounded)", seconds
    if status == "PASS":
        return False, f"FAIL (bounded only, depth {depth})", seconds
    where = f" at step {step.group(1)}" if step else ""
    return False, f"FAIL ({status}{where})", seconds


def main():
    build = Path(sys.argv[1])
    ok = True
    for argument in sys.argv[2:]:
        # file.sby:task,task keeps those tasks only
        sby, _, chosen = argument.partition(":")
        text = Path(sby).read_text()
        stem = Path(sby).stem
        wanted = set(chosen.split(",")) if chosen else None
        for name, groups in tasks_of(text):
            if wanted is not None and name not in wanted:
                continue
            mode = option(text, name, groups, "mode") or "bmc"
            if "reach" in groups:
                mode = "reach"
            depth = option(text, name, groups, "depth") or "20"
            passed, line, seconds = result(build / f"{stem}_{name}", mode, depth)
            ok = ok and passed
            print(f"formal {stem} {name} [{engine(text, name, groups)}]: {line}, {seconds}")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
