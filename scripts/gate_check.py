#!/usr/bin/env python3
"""Verdict of one make gate run from its Icarus compile and run logs."""

import re
import sys

kind, compile_log = sys.argv[1:3]
run_logs, flop_map = sys.argv[3:-1], sys.argv[-1]
names = open(flop_map).read().split("\n")
problems = []
if not run_logs:
    problems.append("no run log")

# The platform's cell models have specify paths that Icarus does not take; timing is not
# simulated, so those lines are expected. Any other compiler output fails the run.
for line in open(compile_log):
    line = line.rstrip("\n")
    if not line.strip():
        continue
    if re.search(r"asap7sc7p5t_SEQ_RVT_\w+\.v:\d+: sorry: ifnone with an edge-sensitive path "
                 r"is not supported\.$", line):
        continue
    problems.append(f"compiler: {line}")

known = [
    r"gate mismatch row \d+: expected [0-9a-fA-FxXzZ]+ got [0-9a-fA-FxXzZ]+",
    r"gate xflop \d+ at \d+",
    r"gate xport \w+ at cycle \d+",
    r"gate sweep done at cycle \d+",
    r"gate job \d+: opcode \d+, \d+ bits, completion [0-9a-fA-FxXzZ]+, [0-9xXzZ]+ cycles",
    r"gate job \d+ word \d+: expected [0-9a-f]+ got [0-9a-fA-FxXzZ]+",
    r"gate fail: .+",
    r"\S+\.v:\d+: \$finish called at \d+ \(1ps\)",
    # The case array is larger than the case file, whose contents are checked after reading
    r"WARNING: \S+\.v:\d+: \$readmemh\(\S+\): Not enough words in the file for the "
    r"requested range \[0:\d+\]\.",
]
for run_log in run_logs:
    summary = None
    shown = []
    for line in open(run_log):
        line = line.rstrip("\n")
        if not line.strip():
            continue
        found = re.fullmatch(r"gate pe: (\d+) rows, (\d+) compared, (\d+) mismatches, (\d+) with X, "
                             r"(\d+) control flops X, (\d+) control flops", line)
        if kind == "pe" and found:
            summary = [int(value) for value in found.groups()]
            continue
        found = re.fullmatch(r"gate top: (\d+) jobs, (\d+) passed, (\d+) failures, (\d+) output X, "
                             r"(\d+) control flop X, (\d+) control flops, (\d+) cycles", line)
        if kind == "top" and found:
            summary = [int(value) for value in found.groups()]
            continue
        if not any(re.fullmatch(pattern, line) for pattern in known):
            problems.append(f"{run_log}: not understood: {line}")
            continue
        print(f"  {line}")
        found = re.fullmatch(r"gate xflop (\d+) at \d+", line)
        if found:
            index = int(found.group(1))
            shown.append(names[index] if index < len(names) else f"flop {index} outside the map")

    for name in sorted(set(shown)):
        print(f"  X in {name}")

    if summary is None:
        problems.append(f"{run_log}: no summary line")
    elif kind == "pe":
        rows, compared, mismatches, xrows, xflops, control = summary
        print(f"gate pe {run_log}: {rows} rows, {compared} compared, {mismatches} mismatches, "
              f"{xrows} rows with an X output, {control} of {len(names) - 1} flops known after "
              f"reset, {xflops} X in them later")
        if compared == 0 or control == 0:
            problems.append(f"{run_log}: no row compared or no flop known after reset")
        if mismatches or xrows or xflops:
            problems.append(f"{run_log}: outputs differ from the RTL or X after reset")
    else:
        jobs, passed, failures, xout, xflops, control, cycles = summary
        print(f"gate top {run_log}: {passed} of {jobs} jobs right, {failures} failures, "
              f"{xout} X on outputs, {control} of {len(names) - 1} flops known after reset, "
              f"{xflops} X in them later, {cycles} cycles")
        if passed != jobs or failures or xout or xflops or control == 0:
            problems.append(f"{run_log}: a job failed or an X was seen after reset")

for problem in problems:
    print(f"FAIL  {problem}")
print(f"gate {kind}: {'FAIL' if problems else 'PASS'}")
sys.exit(1 if problems else 0)
