#!/usr/bin/env python3
"""Cell count and worst slack per unit of one synthesis run."""

import os
import re
import sys

work = sys.argv[1]
design = os.path.basename(work.rstrip("/"))
stat = os.path.join(work, "reports", "asap7", design, "base", "synth_stat.txt")
netlist = os.path.join(work, "results", "asap7", design, "base", "1_2_yosys.v")
timing = os.path.join(work, "timing.txt")
groups = timing + ".groups"
failing_file = timing + ".failing"

for path in (stat, netlist, timing, groups, failing_file):
    if not os.path.exists(path):
        print(f"synthesis report missing: {path}")
        sys.exit(1)


def base_module(name):
    return name.lstrip("\\").split("$")[0]


# Local cell count of every module
# (a module with only submodules prints no cell line)
local = {}
counted = set()
module = None
for line in open(stat):
    head = re.match(r"^=== (.+) ===$", line.strip())
    if head:
        module = head.group(1).lstrip("\\")
        if module != "design hierarchy":
            local.setdefault(module, 0)
        continue
    count = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
    if module in local and count and module not in counted:
        local[module] = int(count.group(1))
        counted.add(module)

if not local:
    print(f"no cell counts parsed from {stat}")
    sys.exit(1)

# Submodule instances of every module in the netlist
children = {}
module = None
for line in open(netlist):
    head = re.match(r"^module (\\?\S+?)\s*\(", line)
    if head:
        module = head.group(1).lstrip("\\")
        children[module] = []
        continue
    cell = re.match(r"^\s+(\\?\S+)\s+(\\?\S+)\s+\($", line)
    if module and cell and cell.group(1).lstrip("\\") in local:
        child = cell.group(1).lstrip("\\")
        children[module].append((child, cell.group(2).lstrip("\\").rstrip()))

missing = [name for name in local if name not in children]
if missing:
    print(f"modules of {stat} not found in {netlist}: {' '.join(missing)}")
    sys.exit(1)

total = {}


def total_of(name):
    if name not in total:
        total[name] = local[name] + sum(total_of(child) for child, _ in children[name])
    return total[name]


for name in local:
    total_of(name)

# Instances of every module in the flattened design
flat = {name: 0 for name in local}


def count_down(name, times):
    flat[name] += times
    for child, _ in children[name]:
        count_down(child, times)


count_down(design, 1)

values = {}
for line in open(timing):
    fields = line.split(None, 1)
    if len(fields) == 1:
        print(f"unparsed line in {timing}: {line.strip()}")
        sys.exit(1)
    if fields:
        values[fields[0]] = fields[1]


def timing_value(key, kind):
    if key not in values:
        print(f"{key} missing from {timing}")
        sys.exit(1)
    text = values[key].strip()
    if kind is str:
        return text
    try:
        return kind(text)
    except ValueError:
        print(f"unparsed {key} in {timing}: {text}")
        sys.exit(1)


wns = timing_value("wns_ps", float)
tns = timing_value("tns_ps", float)
endpoint_count = timing_value("endpoints", int)
failing_count = timing_value("failing_endpoints", int)

rows = []
for line in open(groups):
    fields = line.rstrip("\n").split("\t")
    if len(fields) != 4:
        print(f"unparsed line in {groups}: {line.strip()}")
        sys.exit(1)
    rows.append((float(fields[0]), fields[1], fields[2], fields[3]))

failing_ends = []
for line in open(failing_file):
    fields = line.rstrip("\n").split("\t")
    if len(fields) != 2:
        print(f"unparsed line in {failing_file}: {line.strip()}")
        sys.exit(1)
    failing_ends.append(fields[1])
if len(failing_ends) != failing_count:
    print(f"{failing_file} lists {len(failing_ends)} endpoints, {timing} counts {failing_count}")
    sys.exit(1)

# Units are the instances in the design module
top_units = {}
for child, inst in children.get(design, []):
    top_units[inst] = (f"{base_module(child)} ({inst})", total[child])

print(f"design {design}")
print(f"{'module':<48}{'local':>10}{'with submodules':>17}{'instances':>11}")
for name in sorted(local, key=lambda item: -total[item]):
    print(f"{name[:46]:<48}{local[name]:>10}{total[name]:>17}{flat[name]:>11}")


pe_module = next((name for name in local if base_module(name) == "lkb_mmpe"), None)
pe_label = None
if pe_module and design != "lkb_mmpe":
    pe_label = f"lkb_mmpe (x{flat[pe_module]})"


def unit_of(point):
    clean = point.replace("\\", "")
    parts = clean.split("/")
    if pe_label and len(parts) > 2 and re.match(r"^g_pe\[\d+\]\.u_pe$", parts[1]):
        return pe_label
    if len(parts) > 1 and parts[0] in top_units:
        return top_units[parts[0]][0]
    return design


def cells_of(unit):
    if unit == pe_label:
        return total[pe_module] * flat[pe_module]
    if unit == design:
        return local[design]
    return sum(count for name, count in top_units.values() if name == unit)


print()
print(f"{'unit':<32}{'cells':>10}{'worst ps':>10}{'failing ends':>14}  worst path")
labels = {unit for unit, _ in top_units.values()} | {design} | ({pe_label} if pe_label else set())
for unit in sorted(labels):
    mine = [row for row in rows if unit_of(row[3]) == unit]
    cells = cells_of(unit)
    if not mine:
        print(f"{unit:<32}{cells:>10}{'-':>10}{0:>14}  no timed endpoint")
        continue
    worst = mine[0]
    failing = sum(1 for end in failing_ends if unit_of(end) == unit)
    print(f"{unit:<32}{cells:>10}{worst[0]:>10.1f}{failing:>14}  {worst[2]} -> {worst[3]}")
if pe_label:
    print("(the lkb_mmarray row counts its PEs, its slack excludes their registers)")

print()
print("worst register groups")
for slack, group, start, end in rows[:25]:
    print(f"  {slack:>9.1f}  {group}  (from {start})")

if design == "lkb_top" and "macros" not in values:
    print(f"no SRAM macro figures in {timing}")
    sys.exit(1)
if "macros" in values:
    print()
    print(f"{timing_value('macros', int)} SRAM macros")
    for label in ("macro_out", "macro_in"):
        if timing_value(f"{label}_ps", str) == "none":
            print(f"no timed {label} path in {timing}")
            sys.exit(1)
        print(f"  {label:<10}{timing_value(label + '_ps', float):>9.1f}  {timing_value(label + '_path', str)}")

# Reset paths
reset_ideal = timing_value("reset_ideal_cells", int)
reset_count = timing_value("reset_endpoints", int)
reset_found = {}
for label in ("reset", "reset_out"):
    if timing_value(f"{label}_ps", str) == "none":
        continue
    reset_found[label] = (timing_value(f"{label}_ps", float), timing_value(f"{label}_path", str))
if reset_count == 0 or "reset" not in reset_found:
    print(f"no timed path from rst_n in {timing}")
    sys.exit(1)
if design == "lkb_top" and "reset_out" not in reset_found:
    print(f"no timed path from rst_n to an output in {timing}")
    sys.exit(1)
print()
print(f"rst_n reaches {reset_count} endpoints through {reset_ideal} ideal buffers and inverters")
for label, text in (("reset", "worst"), ("reset_out", "outputs")):
    if label in reset_found:
        print(f"  {text:<10}{reset_found[label][0]:>9.1f}  {reset_found[label][1]}")

# Retirement modes (report only)
for mode, text in (("none", "no PE retired"), ("four", "PEs 8 to 11 retired")):
    if design != "lkb_top" and f"mode_{mode}_wns_ps" not in values:
        continue
    print(f"mode {text} (report only): worst slack {timing_value(f'mode_{mode}_wns_ps', float)} ps, "
          f"total negative slack {timing_value(f'mode_{mode}_tns_ps', float)} ps, "
          f"{timing_value(f'mode_{mode}_path', str)}")

print()
print(f"worst slack {wns} ps, total negative slack {tns} ps "
      f"at {values.get('clock_period_ps', '?').strip()} ps, "
      f"{failing_count} of {endpoint_count} endpoints failing")
if wns < 0:
    print("timing not met")
    sys.exit(1)
