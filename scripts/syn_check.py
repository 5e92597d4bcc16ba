#!/usr/bin/env python3
"""Netlist check: the redundancy listed in syn/redundancy.txt survived synthesis."""

import gzip
import os
import re
import sys

work, table = sys.argv[1], sys.argv[2]
libs = sys.argv[3:]
design = os.path.basename(work.rstrip("/"))
results = os.path.join(work, "results", "asap7", design, "base")
netlist_file = os.path.join(results, "1_2_yosys.v")
rtlil_file = os.path.join(results, "1_1_yosys_canonicalize.rtlil")
full_design = "lkb_top"

for path in [netlist_file, rtlil_file, table] + libs:
    if not os.path.exists(path):
        print(f"FAIL  input missing: {path}")
        sys.exit(1)


def base_of(name):
    return name.lstrip("\\").split("$")[0]


# Liberty pins: direction, and whether the pin is a clock
pin_dir = {}
clock_pins = set()
sequential = set()
for lib in libs:
    opener = gzip.open if lib.endswith(".gz") else open
    with opener(lib, "rt") as handle:
        cell = pin = None
        for line in handle:
            found = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
            if found:
                cell, pin = found.group(1), None
                continue
            found = re.match(r"\s*(?:pin|bus)\s*\(\s*\"?([\w]+)\"?\s*\)", line)
            if found and cell:
                pin = found.group(1)
                continue
            found = re.match(r"\s*direction\s*:\s*\"?(\w+)", line)
            if found and cell and pin:
                pin_dir[(cell, pin)] = found.group(1)
            if re.match(r"\s*clock\s*:\s*true", line) and cell and pin:
                clock_pins.add((cell, pin))
            if re.match(r"\s*ff\s*\(", line) and cell:
                sequential.add(cell)
lib_cells = {cell for cell, _ in pin_dir}

# Netlist: declarations, cells and assigns of every module
text = open(netlist_file).read()
text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
text = re.sub(r"//[^\n]*", " ", text)
token_re = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bhdBHD][0-9a-fA-FxXzZ_]+|\d+|[\[\]{}():,.=#]")

modules = {}


def parse_module(statements):
    head = statements[0].split()
    module = {"name": head[1].split("(")[0].lstrip("\\"), "width": {}, "dir": {},
              "cells": [], "assigns": []}
    for statement in statements[1:]:
        tokens = token_re.findall(statement)
        if not tokens:
            continue
        if tokens[0] in ("input", "output", "inout", "wire", "reg"):
            msb = lsb = None
            rest = [tok for tok in tokens[1:] if tok != "signed"]
            if rest and rest[0] == "[":
                msb, lsb, rest = int(rest[1]), int(rest[3]), rest[5:]
            for name in [tok.lstrip("\\") for tok in rest if tok != ","]:
                module["width"][name] = (msb, lsb)
                if tokens[0] != "wire":
                    module["dir"][name] = tokens[0]
        elif tokens[0] == "assign":
            split = tokens.index("=")
            module["assigns"].append((tokens[1:split], tokens[split + 1:]))
        else:
            kind, name = tokens[0].lstrip("\\"), tokens[1].lstrip("\\")
            pins = {}
            index = 3
            while index < len(tokens):
                if tokens[index] == "." and tokens[index + 2] == "(":
                    depth, start, index = 1, index + 3, index + 3
                    while depth:
                        depth += {"(": 1, ")": -1}.get(tokens[index], 0)
                        index += 1
                    pins[tokens[start - 2]] = tokens[start:index - 1]
                else:
                    index += 1
            module["cells"].append((kind, name, pins))
    return module


for chunk in re.split(r"\bendmodule\b", text):
    statements = [part.strip() for part in chunk.split(";")]
    statements = [part for part in statements if part]
    if statements and statements[0].startswith("module"):
        module = parse_module(statements)
        modules[module["name"]] = module


def bits_of(module, tokens):
    """Bits of an expression, MSB first: (wire, index) or ("const", value)."""
    bits = []
    index = 0
    while index < len(tokens):
        tok = tokens[index]
        if tok in ("{", "}", ","):
            index += 1
            continue
        found = re.match(r"(\d+)'[bB]([01xXzZ_]+)", tok)
        if found:
            bits += [("const", ch) for ch in found.group(2).replace("_", "")[-int(found.group(1)):]]
            index += 1
            continue
        if re.match(r"\d+'", tok):
            raise ValueError(f"constant {tok}")
        name = tok.lstrip("\\")
        msb, lsb = module["width"].get(name, (None, None))
        if index + 1 < len(tokens) and tokens[index + 1] == "[":
            high = int(tokens[index + 2])
            low = high
            if tokens[index + 3] == ":":
                low = int(tokens[index + 4])
                index += 6
            else:
                index += 4
            step = -1 if high >= low else 1
            bits += [(name, bit) for bit in range(high, low + step, step)]
            continue
        if msb is None:
            bits.append((name, None))
        else:
            step = -1 if msb >= lsb else 1
            bits += [(name, bit) for bit in range(msb, lsb + step, step)]
        index += 1
    return bits


drivers_cache = {}


def drivers(name):
    """Driver of every bit of a module: a cell pin, an alias or an input port."""
    if name in drivers_cache:
        return drivers_cache[name]
    module = modules[name]
    driven = {}
    for lhs, rhs in module["assigns"]:
        for left, right in zip(bits_of(module, lhs), bits_of(module, rhs)):
            driven[left] = ("alias", right)
    for cell_index, (kind, _, pins) in enumerate(module["cells"]):
        for pin, expr in pins.items():
            if kind in modules:
                is_output = modules[kind]["dir"].get(pin) == "output"
            else:
                is_output = pin_dir.get((kind, pin)) == "output"
            if is_output:
                for position, bit in enumerate(reversed(bits_of(module, expr))):
                    driven[bit] = ("cell", cell_index, pin, position)
    drivers_cache[name] = driven
    return driven


def port_bit(module, port, position):
    msb, lsb = module["width"][port]
    if msb is None:
        return (port, None)
    return (port, lsb + position if msb >= lsb else lsb - position)


def live(top, bit):
    """True when the bit can be traced back to an input port of top."""
    stack = [((), top, bit)]
    seen = set()
    while stack:
        context, name, bit = stack.pop()
        if (context, bit) in seen or bit[0] == "const":
            continue
        seen.add((context, bit))
        module = modules[name]
        if module["dir"].get(bit[0]) == "input":
            if not context:
                return True
            parent, cell_index = context[-1]
            _, _, pins = modules[parent]["cells"][cell_index]
            msb, lsb = module["width"][bit[0]]
            position = 0 if msb is None else abs(bit[1] - lsb)
            upper = list(reversed(bits_of(modules[parent], pins.get(bit[0], []))))
            if position < len(upper):
                stack.append((context[:-1], parent, upper[position]))
            continue
        driver = drivers(name).get(bit)
        if driver is None:
            continue
        if driver[0] == "alias":
            stack.append((context, name, driver[1]))
            continue
        _, cell_index, pin, position = driver
        kind, _, pins = module["cells"][cell_index]
        if kind in modules:
            stack.append((context + ((name, cell_index),), kind,
                          port_bit(modules[kind], pin, position)))
            continue
        if kind not in lib_cells:
            raise ValueError(f"cell type {kind} is neither a module nor a library cell")
        for other, expr in pins.items():
            if pin_dir.get((kind, other)) == "input" and (kind, other) not in clock_pins:
                stack += [(context, name, source) for source in bits_of(module, expr)]
    return False


# Modules of the elaborated RTL, before any flattening
rtl_modules = set()
with open(rtlil_file) as handle:
    for line in handle:
        if line.startswith("module "):
            rtl_modules.add(base_of(line.split()[1]))

by_base = {}
for name in modules:
    by_base.setdefault(base_of(name), []).append(name)

failures = 0
outside = 0


def report(passed, item, detail):
    global failures
    failures += 0 if passed else 1
    print(f"{'PASS' if passed else 'FAIL'}  {item:<52} {detail}")


def flop_count(module, register):
    pattern = re.compile(re.escape(register) + r"(\[\d+\])*(\$.*)?$")
    return sum(1 for kind, name, _ in module["cells"]
               if kind in sequential and pattern.match(name))


for number, line in enumerate(open(table), 1):
    fields = line.split("#")[0].split()
    if not fields:
        continue
    item = " ".join(fields)
    shapes = {"keep": 2, "alarm": 3, "pair": 5, "state": 4, "inst": 3}
    if fields[0] not in shapes or len(fields) != shapes[fields[0]]:
        report(False, item, f"line {number} of {table} not understood")
        continue
    kind, unit = fields[0], fields[1]
    if unit not in rtl_modules:
        if design == full_design:
            report(False, item, f"{unit} is not in the RTL of {design}")
        else:
            outside += 1
        continue
    copies = by_base.get(unit, [])
    if not copies:
        report(False, item, f"{unit} is not a module of the netlist (flattened)")
        continue
    try:
        if kind == "keep":
            report(True, item, f"{len(copies)} module(s)")
        elif kind == "alarm":
            dead = []
            for name in copies:
                if fields[2] not in modules[name]["dir"]:
                    dead.append(f"{name}: no such output")
                    continue
                msb, lsb = modules[name]["width"][fields[2]]
                for position in range(1 if msb is None else abs(msb - lsb) + 1):
                    bit = port_bit(modules[name], fields[2], position)
                    if not live(name, bit):
                        dead.append(f"{name}: bit {position} constant or undriven")
            report(not dead, item, "; ".join(dead) if dead else "driven by logic")
        elif kind == "pair":
            problems = []
            for name in copies:
                module = modules[name]
                where = f"{name}: " if len(copies) > 1 else ""
                if fields[4] == "=":
                    counts = [flop_count(module, register) for register in fields[2:4]]
                    if counts[0] != counts[1] or counts[0] == 0:
                        problems.append(f"{where}{fields[2]} has {counts[0]} flops and "
                                        f"{fields[3]} has {counts[1]}")
                    continue
                for register in fields[2:4]:
                    if fields[4] == "-":
                        found = sum(1 for _, cell, _ in module["cells"] if cell == register)
                        if found != 1:
                            problems.append(f"{where}instance {register} missing")
                    else:
                        found = flop_count(module, register)
                        if found != int(fields[4]):
                            problems.append(f"{where}{register} has {found} of {fields[4]} flops")
            report(not problems, item, "; ".join(problems) if problems else "both copies present")
        elif kind == "inst":
            missing = [name for name in copies
                       if sum(1 for _, cell, _ in modules[name]["cells"] if cell == fields[2]) != 1]
            report(not missing, item, f"missing in {', '.join(missing)}" if missing else "present")
        elif kind == "state":
            counts = [flop_count(modules[name], fields[2]) for name in copies]
            passed = all(count == int(fields[3]) for count in counts)
            report(passed, item, f"{'/'.join(map(str, counts))} of {fields[3]} flops")
    except (ValueError, KeyError, IndexError) as error:
        report(False, item, f"netlist not understood: {error}")

if outside:
    print(f"{outside} items of units outside {design} are checked by the full design")
print(f"netlist check: {failures} failing")
sys.exit(1 if failures else 0)
