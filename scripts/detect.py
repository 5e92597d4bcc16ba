#!/usr/bin/env python3
"""Detection coverage of single stuck-at faults in a synthesized unit, with kyupy."""

import argparse
import copy
import gzip
import hashlib
import itertools
import json
import multiprocessing
import os
import random
import re
import sys
import time

import numba
import numpy as np
from kyupy import logic_sim, sim, verilog
from kyupy.techlib import TechLib

INFINITE = 1 << 40
ALL_ONES = ~np.uint64(0)
RESTLESS_LIMIT = 64


def fail(message):
    print(f"detect: {message}", file=sys.stderr)
    sys.exit(1)


# Liberty reader


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def group_body(text, start):
    """Text between the brace at or after start and its match."""
    open_at = text.index("{", start)
    depth = 0
    for position in range(open_at, len(text)):
        char = text[position]
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
            if depth == 0:
                return text[open_at + 1:position]
    raise ValueError("unbalanced braces")


def top_groups(body, kind):
    """Name and body of every group of one kind directly inside body."""
    found = []
    pattern = re.compile(r"\b" + kind + r"\s*\(([^)]*)\)\s*\{")
    depth = 0
    position = 0
    while position < len(body):
        char = body[position]
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif depth == 0:
            match = pattern.match(body, position)
            if match and (position == 0 or not (body[position - 1].isalnum() or body[position - 1] == "_")):
                inner = group_body(body, match.start())
                found.append((match.group(1).strip().strip('"'), inner))
                position = match.end() + len(inner) + 1
                continue
        position += 1
    return found


def attribute(body, name):
    match = re.search(r"(?<![\w])" + name + r"\s*:\s*(\"[^\"]*\"|[^;\s]+)\s*;", body)
    return match.group(1).strip('"') if match else None


def own_attributes(body):
    """The body with nested groups removed, so attributes of sub-groups are not seen."""
    out = []
    depth = 0
    for char in body:
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif depth == 0:
            out.append(char)
    return "".join(out)


def read_cells(liberty_paths, wanted):
    """Pins, functions and state elements of the wanted cells."""
    cells = {}
    for path in liberty_paths:
        text = read_text(path)
        for match in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text):
            name = match.group(1)
            if name not in wanted or name in cells:
                continue
            body = group_body(text, match.start())
            cell = {"pins": [], "functions": {}, "clocks": set(), "state": None, "other": []}
            for pin_name, pin_body in top_groups(body, "pin"):
                own = own_attributes(pin_body)
                direction = attribute(own, "direction")
                cell["pins"].append((pin_name, direction))
                function = attribute(own, "function")
                if direction == "output" and function is not None:
                    cell["functions"][pin_name] = function
                if attribute(own, "clock") == "true":
                    cell["clocks"].add(pin_name)
            for kind in ("latch", "statetable", "clock_gating_integrated_cell"):
                if re.search(r"\b" + kind + r"\b", body):
                    cell["other"].append(kind)
            flops = top_groups(body, "ff")
            if len(flops) > 1:
                cell["other"].append("two ff groups")
            for state_names, flop_body in flops:
                own = own_attributes(flop_body)
                names = [n.strip() for n in state_names.split(",")]
                cell["state"] = {
                    "names": names,
                    "clocked_on": attribute(own, "clocked_on"),
                    "next_state": attribute(own, "next_state"),
                    "clear": attribute(own, "clear"),
                    "preset": attribute(own, "preset"),
                }
                cell["clocks"].add((attribute(own, "clocked_on") or "").strip())
            cells[name] = cell
    return cells


# Liberty functions


def parse_function(text):
    """Liberty boolean expression as a nested tuple tree."""
    tokens = re.findall(r"[A-Za-z_][\w\[\]]*|[01]|[!'()*&+|^]", text)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def primary():
        token = take()
        if token == "!":
            return ("not", primary())
        if token == "(":
            inner = expr_or()
            if take() != ")":
                raise ValueError(f"bad function {text}")
            node = inner
        elif token in ("0", "1"):
            node = ("const", int(token))
        else:
            node = ("var", token)
        while peek() == "'":
            take()
            node = ("not", node)
        return node

    def term_and():
        node = primary()
        while True:
            if peek() in ("*", "&"):
                take()
                node = ("and", node, primary())
            elif peek() is not None and peek() not in (")", "+", "|", "^"):
                node = ("and", node, primary())
            else:
                return node

    def term_xor():
        node = term_and()
        while peek() == "^":
            take()
            node = ("xor", node, term_and())
        return node

    def expr_or():
        node = term_xor()
        while peek() in ("+", "|"):
            take()
            node = ("or", node, term_xor())
        return node

    tree = expr_or()
    if position != len(tokens):
        raise ValueError(f"bad function {text}")
    return tree


def evaluate(tree, values):
    kind = tree[0]
    if kind == "var":
        return values[tree[1]]
    if kind == "const":
        return tree[1]
    if kind == "not":
        return 1 - evaluate(tree[1], values)
    left = evaluate(tree[1], values)
    right = evaluate(tree[2], values)
    if kind == "and":
        return left & right
    if kind == "or":
        return left | right
    return left ^ right


def truth_table(tree, inputs):
    table = 0
    for row in range(1 << len(inputs)):
        values = {name: (row >> k) & 1 for k, name in enumerate(inputs)}
        table |= evaluate(tree, values) << row
    return table


PRIMITIVES = [
    ("BUF1", 1, lambda v: v[0]),
    ("AND2", 2, lambda v: v[0] & v[1]),
    ("AND3", 3, lambda v: v[0] & v[1] & v[2]),
    ("AND4", 4, lambda v: v[0] & v[1] & v[2] & v[3]),
    ("OR2", 2, lambda v: v[0] | v[1]),
    ("OR3", 3, lambda v: v[0] | v[1] | v[2]),
    ("OR4", 4, lambda v: v[0] | v[1] | v[2] | v[3]),
    ("XOR2", 2, lambda v: v[0] ^ v[1]),
    ("XOR3", 3, lambda v: v[0] ^ v[1] ^ v[2]),
    ("AO21", 3, lambda v: (v[0] & v[1]) | v[2]),
    ("OA21", 3, lambda v: (v[0] | v[1]) & v[2]),
    ("AO22", 4, lambda v: (v[0] & v[1]) | (v[2] & v[3])),
    ("OA22", 4, lambda v: (v[0] | v[1]) & (v[2] | v[3])),
    ("AO211", 4, lambda v: (v[0] & v[1]) | v[2] | v[3]),
    ("OA211", 4, lambda v: (v[0] | v[1]) & v[2] & v[3]),
    ("MUX21", 3, lambda v: v[1] if v[2] else v[0]),
]
INVERTED = {
    "BUF1": "INV1", "AND2": "NAND2", "AND3": "NAND3", "AND4": "NAND4", "OR2": "NOR2",
    "OR3": "NOR3", "OR4": "NOR4", "XOR2": "XNOR2", "XOR3": "XNOR3", "AO21": "AOI21",
    "OA21": "OAI21", "AO22": "AOI22", "OA22": "OAI22", "AO211": "AOI211", "OA211": "OAI211",
}


MAJORITY = 0b11101000


def match_primitive(table, inputs):
    """A single kyupy primitive, with its input order, that computes the table."""
    count = len(inputs)
    for name, arity, function in PRIMITIVES:
        if arity != count:
            continue
        for order in itertools.permutations(range(count)):
            plain = 0
            for row in range(1 << count):
                bits = [(row >> order[k]) & 1 for k in range(count)]
                plain |= function(bits) << row
            if plain == table:
                return name, [inputs[k] for k in order]
            if name in INVERTED and plain ^ ((1 << (1 << count)) - 1) == table:
                return INVERTED[name], [inputs[k] for k in order]
    return None


class GateWriter:
    """Bench statements for one cell, built from expression trees with named internal nets."""

    def __init__(self, prefix):
        self.prefix = prefix
        self.count = 0
        self.lines = []
        self.inverted = {}

    def net(self):
        self.count += 1
        return f"{self.prefix}{self.count}"

    def emit(self, target, kind, operands):
        self.lines.append(f"{target}={kind}({','.join(operands)})")
        return target

    def build(self, tree, target=None):
        kind = tree[0]
        if kind == "var":
            return self.emit(target, "BUF1", [tree[1]]) if target else tree[1]
        if kind == "const":
            return self.emit(target or self.net(), f"__const{tree[1]}__", [])
        if kind == "not":
            inner = tree[1]
            if inner[0] == "var" and target is None:
                if inner[1] not in self.inverted:
                    self.inverted[inner[1]] = self.emit(self.net(), "INV1", [inner[1]])
                return self.inverted[inner[1]]
            return self.emit(target or self.net(), "INV1", [self.build(inner)])
        operands = []

        def flatten(node):
            if node[0] == kind and kind != "xor":
                flatten(node[1])
                flatten(node[2])
            else:
                operands.append(self.build(node))

        flatten(tree)
        if kind == "xor":
            return self.emit(target or self.net(), "XOR2", operands)
        gate = {"and": "AND", "or": "OR"}[kind]
        while len(operands) > 4:
            operands = [self.emit(self.net(), f"{gate}{len(chunk)}", chunk) if len(chunk) > 1 else chunk[0]
                        for chunk in (operands[k:k + 4] for k in range(0, len(operands), 4))]
        return self.emit(target or self.net(), f"{gate}{len(operands)}", operands)


def cell_statement(name, cell):
    """One TechLib entry in kyupy's bench-like syntax."""
    if cell["other"]:
        raise ValueError(f"cell {name} has {', '.join(cell['other'])}, which the engine does not model")
    inputs = [pin for pin, direction in cell["pins"] if direction == "input"]
    outputs = [pin for pin, direction in cell["pins"] if direction == "output"]
    writer = GateWriter("n_")
    state = cell["state"]
    if state is not None:
        if state["clear"] or state["preset"]:
            raise ValueError(f"cell {name} has an asynchronous clear or preset")
        clock = state["clocked_on"].strip()
        if not re.fullmatch(r"\w+", clock):
            raise ValueError(f"cell {name} is clocked on {clock}, not a rising edge")
        data = writer.build(parse_function(state["next_state"]))
        writer.emit("n_state", "DFF", [data, clock])
    for pin in outputs:
        function = cell["functions"].get(pin)
        if function is None:
            raise ValueError(f"output {pin} of cell {name} has no function")
        tree = parse_function(function)
        if state is not None:
            names = state["names"]
            substitute = {names[0]: ("var", "n_state")}
            if len(names) > 1:
                substitute[names[1]] = ("not", ("var", "n_state"))

            def replace(node):
                if node[0] == "var":
                    return substitute.get(node[1], node)
                if node[0] == "const":
                    return node
                return (node[0],) + tuple(replace(child) for child in node[1:])

            tree = replace(tree)
            writer.build(tree, target=pin)
            continue
        used = [pin_name for pin_name in inputs if re.search(r"\b" + re.escape(pin_name) + r"\b", function)]
        table = truth_table(tree, used) if len(used) <= 6 else None
        matched = match_primitive(table, used) if 0 < len(used) <= 4 else None
        if matched:
            writer.emit(pin, matched[0], matched[1])
        elif len(used) == 3 and table == MAJORITY:
            either = writer.emit(writer.net(), "OR2", used[:2])
            writer.emit(pin, "AO21", [used[0], used[1], writer.emit(writer.net(), "AND2", [either, used[2]])])
        else:
            writer.build(tree, target=pin)
    listed = " ".join(writer.lines)
    for pin in inputs:
        if not re.search(r"[(,]" + re.escape(pin) + r"[,)]", listed):
            raise ValueError(f"input {pin} of cell {name} is not used by any function")
    return f"{name} input({','.join(inputs)}) output({','.join(outputs)}) {listed} ;"


def build_techlib(liberty_paths, netlist_text, out_path):
    kinds = set(re.findall(r"^\s*(\w+)\s+\\?[\w.$\[\]]+\s*\(", netlist_text, re.M))
    kinds -= {"module", "input", "output", "wire", "assign", "inout", "endmodule"}
    cells = read_cells(liberty_paths, kinds)
    missing = sorted(kinds - set(cells))
    if missing:
        fail(f"cells not found in the Liberty files: {' '.join(missing)}")
    statements = [cell_statement(name, cells[name]) for name in sorted(cells)]
    text = "\n".join(statements) + "\n"
    with open(out_path, "w") as handle:
        handle.write("# kyupy TechLib generated by scripts/detect.py from the ASAP7 Liberty functions\n")
        handle.write(text)
    clocks = {name: cells[name]["clocks"] for name in cells}
    return text, clocks


# Propagation kernel

# kyupy's primitives as small codes for the kernel, in the operand order of kyupy's own kernel
KERNEL_CODES = {name: code for code, name in enumerate([
    "BUF1", "INV1", "AND2", "AND3", "AND4", "NAND2", "NAND3", "NAND4", "OR2", "OR3", "OR4", "NOR2", "NOR3",
    "NOR4", "XOR2", "XOR3", "XOR4", "XNOR2", "XNOR3", "XNOR4", "AO21", "OA21", "AO22", "OA22", "AOI21",
    "OAI21", "AOI22", "OAI22", "AO211", "OA211", "AOI211", "OAI211", "MUX21"])}


@numba.njit
def propagate(kinds, ops, c_locs, c):
    """kyupy's two-valued propagation over 64-bit words, one op after the other in kyupy's order.

    kyupy's kernel forms every op with whole-row array expressions, which allocate a temporary
    per op. This loop computes the same functions word by word in place and is several times
    faster on the batch sizes used here. The engine checks it against kyupy's kernel.
    """
    words = c.shape[1]
    for k in range(ops.shape[0]):
        kind = kinds[k]
        o = c_locs[ops[k, 1]]
        a = c_locs[ops[k, 2]]
        b = c_locs[ops[k, 3]]
        x = c_locs[ops[k, 4]]
        y = c_locs[ops[k, 5]]
        if kind == 0:
            for w in range(words):
                c[o, w] = c[a, w]
        elif kind == 1:
            for w in range(words):
                c[o, w] = ~c[a, w]
        elif kind == 2:
            for w in range(words):
                c[o, w] = c[a, w] & c[b, w]
        elif kind == 3:
            for w in range(words):
                c[o, w] = c[a, w] & c[b, w] & c[x, w]
        elif kind == 4:
            for w in range(words):
                c[o, w] = c[a, w] & c[b, w] & c[x, w] & c[y, w]
        elif kind == 5:
            for w in range(words):
                c[o, w] = ~(c[a, w] & c[b, w])
        elif kind == 6:
            for w in range(words):
                c[o, w] = ~(c[a, w] & c[b, w] & c[x, w])
        elif kind == 7:
            for w in range(words):
                c[o, w] = ~(c[a, w] & c[b, w] & c[x, w] & c[y, w])
        elif kind == 8:
            for w in range(words):
                c[o, w] = c[a, w] | c[b, w]
        elif kind == 9:
            for w in range(words):
                c[o, w] = c[a, w] | c[b, w] | c[x, w]
        elif kind == 10:
            for w in range(words):
                c[o, w] = c[a, w] | c[b, w] | c[x, w] | c[y, w]
        elif kind == 11:
            for w in range(words):
                c[o, w] = ~(c[a, w] | c[b, w])
        elif kind == 12:
            for w in range(words):
                c[o, w] = ~(c[a, w] | c[b, w] | c[x, w])
        elif kind == 13:
            for w in range(words):
                c[o, w] = ~(c[a, w] | c[b, w] | c[x, w] | c[y, w])
        elif kind == 14:
            for w in range(words):
                c[o, w] = c[a, w] ^ c[b, w]
        elif kind == 15:
            for w in range(words):
                c[o, w] = c[a, w] ^ c[b, w] ^ c[x, w]
        elif kind == 16:
            for w in range(words):
                c[o, w] = c[a, w] ^ c[b, w] ^ c[x, w] ^ c[y, w]
        elif kind == 17:
            for w in range(words):
                c[o, w] = ~(c[a, w] ^ c[b, w])
        elif kind == 18:
            for w in range(words):
                c[o, w] = ~(c[a, w] ^ c[b, w] ^ c[x, w])
        elif kind == 19:
            for w in range(words):
                c[o, w] = ~(c[a, w] ^ c[b, w] ^ c[x, w] ^ c[y, w])
        elif kind == 20:
            for w in range(words):
                c[o, w] = (c[a, w] & c[b, w]) | c[x, w]
        elif kind == 21:
            for w in range(words):
                c[o, w] = (c[a, w] | c[b, w]) & c[x, w]
        elif kind == 22:
            for w in range(words):
                c[o, w] = (c[a, w] & c[b, w]) | (c[x, w] & c[y, w])
        elif kind == 23:
            for w in range(words):
                c[o, w] = (c[a, w] | c[b, w]) & (c[x, w] | c[y, w])
        elif kind == 24:
            for w in range(words):
                c[o, w] = ~((c[a, w] & c[b, w]) | c[x, w])
        elif kind == 25:
            for w in range(words):
                c[o, w] = ~((c[a, w] | c[b, w]) & c[x, w])
        elif kind == 26:
            for w in range(words):
                c[o, w] = ~((c[a, w] & c[b, w]) | (c[x, w] & c[y, w]))
        elif kind == 27:
            for w in range(words):
                c[o, w] = ~((c[a, w] | c[b, w]) & (c[x, w] | c[y, w]))
        elif kind == 28:
            for w in range(words):
                c[o, w] = (c[a, w] & c[b, w]) | c[x, w] | c[y, w]
        elif kind == 29:
            for w in range(words):
                c[o, w] = (c[a, w] | c[b, w]) & c[x, w] & c[y, w]
        elif kind == 30:
            for w in range(words):
                c[o, w] = ~((c[a, w] & c[b, w]) | c[x, w] | c[y, w])
        elif kind == 31:
            for w in range(words):
                c[o, w] = ~((c[a, w] | c[b, w]) & c[x, w] & c[y, w])
        else:
            for w in range(words):
                c[o, w] = (c[a, w] & ~c[x, w]) | (c[b, w] & c[x, w])


def kernel_kinds(ops):
    names = {int(value) & 0xFFFF: name for name, value in sim.name2prim.items() if name in KERNEL_CODES}
    kinds = np.empty(len(ops), dtype=np.int8)
    for k, code in enumerate(ops[:, 0]):
        name = names.get(int(code) & 0xFFFF)
        if name is None:
            fail(f"kyupy primitive {int(code)} has no kernel code")
        kinds[k] = KERNEL_CODES[name]
    return kinds


# Trace and spec


def read_trace(path):
    columns = []
    rows = []
    unknown = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                fields = line[1:].split()
                if not fields:
                    continue
                if fields[0] in ("in", "out") and len(fields) == 3:
                    columns.append((fields[0], fields[1], int(fields[2])))
                elif fields[0] == "mark" and len(fields) == 2:
                    columns.append(("mark", fields[1], 1))
                else:
                    fail(f"{path}:{number}: unparsed header line")
                continue
            values = line.split()
            if not values:
                continue
            if len(values) != len(columns):
                fail(f"{path}:{number}: {len(values)} columns, the header has {len(columns)}")
            try:
                rows.append([int(value.replace("x", "0"), 16) for value in values])
            except ValueError:
                fail(f"{path}:{number}: unparsed value")
            for index, value in enumerate(values):
                if "x" in value:
                    unknown.append((len(rows) - 1, columns[index][1]))
    if not rows:
        fail(f"{path}: no cycles")
    bits = {}
    for index, (_, name, width) in enumerate(columns):
        values = [row[index] for row in rows]
        matrix = np.zeros((len(rows), width), dtype=np.uint8)
        for bit in range(width):
            matrix[:, bit] = [(value >> bit) & 1 for value in values]
        bits[name] = matrix
    return columns, bits, len(rows), unknown


def port_bits(reference, widths):
    """Port name with an optional [i] or [hi:lo] select, as (port, bit) pairs."""
    match = re.fullmatch(r"(\w+)(?:\[(\d+)(?::(\d+))?\])?", reference)
    if not match:
        fail(f"bad port reference {reference}")
    name = match.group(1)
    if name not in widths:
        fail(f"spec names {name}, which is not a trace column")
    if match.group(2) is None:
        return [(name, bit) for bit in range(widths[name])]
    high = int(match.group(2))
    low = int(match.group(3)) if match.group(3) is not None else high
    if high >= widths[name] or low > high:
        fail(f"select {reference} is outside the port")
    return [(name, bit) for bit in range(low, high + 1)]


# Circuit, fault sites and injection


def netlist_bit(name, bit, width):
    return f"{name}[{bit}]" if width > 1 else name


def load_circuit(netlist_path, techlib_text):
    tlib = TechLib(techlib_text)
    with open(netlist_path) as handle:
        text = handle.read()
    circuit = verilog.parse(text, tlib=tlib)
    return circuit, tlib


def remove_unread(circuit, tlib):
    """Removes nets that nothing reads and the cells that drive only such nets.

    Yosys keeps alias wires of flattened buses that no cell reads. kyupy's scheduler releases a
    net only when every branch of it has been scheduled, so one unread alias would leave its
    whole input cone out of the simulation. Cells with no read output are returned, because
    their pins stay fault sites that can have no effect.
    """
    ios = set(circuit.io_nodes)
    dead_cells = []
    changed = True
    while changed:
        changed = False
        for node in list(circuit.nodes):
            if node in ios or node.circuit is None:
                continue
            if any(line is not None for line in node.outs):
                continue
            if node.kind != "__fork__" and node.kind not in tlib.cells:
                continue
            if node.kind != "__fork__":
                dead_cells.append((node.name, node.kind, [line is not None for line in node.ins]))
            for line in list(node.ins):
                if line is not None:
                    line.remove()
            node.remove()
            changed = True
    return dead_cells


def in_scope(cell, scope):
    """Whether a cell of the flat netlist lies in one of the scope's instances (all cells if none)."""
    if not scope:
        return True
    name = cell.lstrip("\\")
    return any(name.startswith(prefix + ".") for prefix in scope)


def fault_sites(circuit, tlib, clocks, scope=None):
    """Collapsed stuck-at sites as (line, names), and the fault count before collapsing.

    A net with one reader is one line after the one-to-one forks are removed, so the driver's
    output fault and the reader's input fault land on the same line and count once. Pins of
    cells that nothing reads get sites without a line. With a scope, only pins of cells in its
    instances are fault sites, and a line that joins such a pin with a pin outside is one site.
    """
    undriven = [node.name for node in circuit.forks.values()
                if (not node.ins or node.ins[0] is None) and any(line is not None for line in node.outs)]
    if undriven:
        fail(f"nets read but not driven in the netlist: {' '.join(undriven[:8])}")
    dead_cells = remove_unread(circuit, tlib)
    circuit.eliminate_1to1_forks()
    cells = [node for node in circuit.cells.values() if node.kind in tlib.cells]
    sites = {}
    pins_total = 0
    for name, kind, inputs in dead_cells:
        if kind.startswith("TIE") or not in_scope(name, scope):
            continue
        for position, connected in enumerate(inputs):
            pin = tlib.pin_name(kind, position, False)
            if connected and pin not in clocks.get(kind, set()):
                pins_total += 1
                sites[("dead", name, pin)] = [None, [f"{name}/{pin}"]]

    def is_tie(node):
        return node.kind.startswith("TIE") or node.kind.startswith("__const")

    def pin_label(node, position, output):
        return f"{node.name}/{tlib.pin_name(node.kind, position, output)}"

    outside = {}
    for node in cells:
        if is_tie(node):
            continue
        inside = in_scope(node.name, scope)
        found = sites if inside else outside
        for position, line in enumerate(node.outs):
            if line is None:
                continue
            pins_total += inside
            found.setdefault(id(line), [line, []])[1].append(pin_label(node, position, True))
        for position, line in enumerate(node.ins):
            if line is None:
                continue
            if tlib.pin_name(node.kind, position, False) in clocks.get(node.kind, set()):
                continue
            pins_total += inside
            found.setdefault(id(line), [line, []])[1].append(pin_label(node, position, False))
    for key, (_, names) in outside.items():
        if key in sites:
            sites[key][1] += names
    return list(sites.values()), 2 * pins_total


def register_of(name):
    """A flop or port name without its bit index and Yosys suffix: u_out.wr_data_reg[3]$_DFF_P_ is u_out.wr_data_reg."""
    name = re.sub(r"\$.*$", "", name.lstrip("\\"))
    return re.sub(r"\[\d+\]", "", name)


def site_places(circuit, sites, clocks):
    """For each site the register it belongs to: the flop whose pin it is, or else the first flop or
    output port that its line reaches, searched breadth first."""
    def is_flop(node):
        return node is not None and bool(clocks.get(node.kind))

    places = []
    for line, names in sites:
        own = [circuit.cells.get(name.split("/")[0]) for name in names]
        flops = [node.name for node in own if is_flop(node)]
        if flops:
            places.append(register_of(flops[0]))
            continue
        if line is None:
            places.append("(cell with no reader)")
            continue
        found = None
        queue = [line]
        seen = set()
        while queue and found is None and len(seen) < 2000:
            node = queue.pop(0).reader
            if node is None or id(node) in seen:
                continue
            seen.add(id(node))
            if node.kind == "output" or is_flop(node):
                found = node.name
            else:
                queue += [out for out in node.outs if out is not None]
        places.append(register_of(found) if found else "(no register within reach)")
    return places


def forward_lines(line):
    """The line and every line it reaches through forks (a pin read by several gates of a cell)."""
    lines = [line.index]
    if line.reader.kind == "__fork__":
        for branch in line.reader.outs:
            if branch is not None:
                lines += forward_lines(branch)
    return lines


class Engine:
    """Fault-parallel sequential simulation of one netlist against one trace."""

    def __init__(self, netlist, techlib_text, clocks, trace, spec, kernel_check=0):
        self.kernel_check = kernel_check
        circuit, tlib = load_circuit(netlist, techlib_text)
        unknown = sorted({n.kind for n in circuit.cells.values()
                          if n.kind not in tlib.cells and n.kind not in ("input", "output")
                          and not n.kind.startswith("__const")})
        if unknown:
            fail(f"netlist cells without a TechLib entry: {' '.join(unknown)}")
        self.scope = spec.get("faults_in", [])
        self.sites, self.faults_uncollapsed = fault_sites(circuit, tlib, clocks, self.scope)
        if not self.sites:
            fail(f"no fault site in {' '.join(self.scope)}")
        self.site_places = site_places(circuit, self.sites, clocks)
        circuit.resolve_tlib_cells(tlib)
        self.circuit = circuit
        self.site_lines = np.array([entry[0].index if entry[0] is not None else -1 for entry in self.sites],
                                   dtype=np.int64)
        self.site_names = [entry[1] for entry in self.sites]
        self.base = logic_sim.LogicSim(circuit, sims=8, m=2, c_reuse=True, strip_forks=True)
        self.ops_model = self.base
        producer = np.full(len(self.base.c_locs), -1, dtype=np.int64)
        producer[self.base.ops[:, 1]] = np.arange(len(self.base.ops))
        # Outputs and flops read their line through their own c_locs entry, so a private copy of
        # a line they read must move that entry as well
        self.port_entry = {node.ins[0].index: self.base.ppo_offset + position
                           for position, node in enumerate(circuit.s_nodes) if len(node.ins) > 0}
        self.poppo_entries = self.base.ppo_offset + self.base.poppo_s_locs
        self.site_stem = np.full(len(self.sites), -1, dtype=np.int64)
        self.site_op = np.full(len(self.sites), -1, dtype=np.int64)
        self.site_private = [[] for _ in self.sites]
        for site, (line, _) in enumerate(self.sites):
            if line is None:
                continue
            stem = line
            while stem.driver.kind == "__fork__":
                stem = stem.driver.ins[0]
            self.site_stem[site] = stem.index
            self.site_op[site] = producer[stem.index]
            if stem is not line:
                self.site_private[site] = forward_lines(line)

        self.columns, self.bits, self.cycles, self.unknown = trace
        self.spec = spec
        self.widths = {name: width for _, name, width in self.columns}
        self.setup_ports()
        self.setup_checks()
        self.memories = Memories(self, spec["memories"]) if spec.get("memories") else None

    def setup_ports(self):
        io_index = {node.name: k for k, node in enumerate(self.circuit.io_nodes)}
        clock = self.spec.get("clock")
        self.in_cols = []
        self.out_cols = []
        seen_in = set()
        for kind, name, width in self.columns:
            if kind == "mark":
                continue
            for bit in range(width):
                port = netlist_bit(name, bit, width)
                if port not in io_index:
                    fail(f"trace port {port} is not a port of the netlist")
                entry = (io_index[port], name, bit)
                (self.in_cols if kind == "in" else self.out_cols).append(entry)
                if kind == "in":
                    seen_in.add(port)
        for node in self.circuit.io_nodes:
            if node.kind == "input" and node.name not in seen_in and node.name != clock:
                fail(f"netlist input {node.name} has no trace column")
        outs_seen = {netlist_bit(n, b, self.widths[n]) for _, n, b in self.out_cols}
        for node in self.circuit.io_nodes:
            if node.kind == "output" and node.name not in outs_seen:
                fail(f"netlist output {node.name} has no trace column")
        self.in_index = np.array([k for k, _, _ in self.in_cols], dtype=np.int64)
        self.out_index = np.array([k for k, _, _ in self.out_cols], dtype=np.int64)
        self.in_values = np.stack([self.bits[n][:, b] for _, n, b in self.in_cols], axis=1)
        self.out_values = np.stack([self.bits[n][:, b] for _, n, b in self.out_cols], axis=1)
        self.out_row = {(n, b): k for k, (_, n, b) in enumerate(self.out_cols)}

        reset = self.spec.get("reset", "rst_n")
        if reset not in self.bits:
            fail(f"reset {reset} is not a trace column")
        reset_bits = self.bits[reset][:, 0]
        low = 0
        while low < self.cycles and reset_bits[low] == 0:
            low += 1
        if low < 4:
            fail(f"the trace holds reset for {low} cycles, at least 4 are needed")
        self.first_cycle = low

        # A register without reset starts at 0 in the netlist and at a random value in the
        # recorded run, so an output it drives is compared from its first load. The spec names,
        # for each such output, the output whose first high cycle marks that load.
        self.check_from = np.full(len(self.out_cols), low, dtype=np.int64)
        for reference, loaded in self.spec.get("compare_after", {}).items():
            rows = [self.out_row[key] for key in port_bits(reference, self.widths) if key in self.out_row]
            marks = np.flatnonzero(self.column_bits(loaded)[low:])
            if not rows or len(marks) == 0:
                fail(f"compare_after: {reference} is not an output or {loaded} never rises")
            self.check_from[rows] = np.maximum(self.check_from[rows], low + marks[0])

        # X is allowed only in outputs and marks during the reset cycles, which are not compared
        inputs = {name for kind, name, _ in self.columns if kind == "in"}
        for row, name in self.unknown:
            if name in inputs or row >= low:
                fail(f"trace column {name} is X at cycle {row}")

    def rows_of(self, reference):
        rows = []
        for name, bit in port_bits(reference, self.widths):
            if (name, bit) not in self.out_row:
                fail(f"{reference} is not an output of the unit")
            rows.append(self.out_row[(name, bit)])
        return rows

    def column(self, name):
        if name not in self.bits or self.bits[name].shape[1] != 1:
            fail(f"{name} is not a one-bit trace column")
        return self.bits[name][:, 0]

    def column_bits(self, reference):
        """One bit of a trace column, as name or name[bit]."""
        bits = port_bits(reference, self.widths)
        if len(bits) != 1:
            fail(f"{reference} is not one bit")
        name, bit = bits[0]
        return self.bits[name][:, bit]

    def setup_checks(self):
        self.groups = []
        for group in self.spec.get("results", []):
            rows = [row for port in group["ports"] for row in self.rows_of(port)]
            valid = group.get("valid")
            if valid is not None:
                valid = np.array([self.rows_of(port)[0] for port in ([valid] if isinstance(valid, str) else valid)])
            if group.get("consume") == "now":
                consume = np.ones(self.cycles, dtype=np.uint8)
            elif "consume" in group:
                consume = self.column(group["consume"])
            else:
                consume = np.zeros(self.cycles, dtype=np.uint8)
            next_consume = np.full(self.cycles, self.cycles, dtype=np.int64)
            upcoming = self.cycles
            for cycle in range(self.cycles - 1, -1, -1):
                if consume[cycle]:
                    upcoming = cycle
                next_consume[cycle] = upcoming
            labels = [f"{name}[{bit}]" for port in group["ports"] for name, bit in port_bits(port, self.widths)]
            self.groups.append({"rows": np.array(rows), "valid": valid, "next": next_consume,
                                "labels": labels, "name": "/".join(group["ports"])})
        # Alarm sources: an alarm port names its unit, or the spec's unit when it is a bare name
        self.alarm_lead = int(self.spec.get("alarm_lead", 0))
        self.alarms = []
        self.alarm_chains = []
        for entry in self.spec.get("alarms", []):
            if isinstance(entry, str):
                entry = {"port": entry, "source": self.spec.get("unit", "unit")}
            self.alarms.append((entry["source"], np.array(self.rows_of(entry["port"]), dtype=np.int64),
                                int(entry.get("lead", self.alarm_lead))))
            if "one" in entry:
                self.alarm_chains.append((len(self.alarms) - 1, self.rows_of(entry["one"])[0],
                                          self.rows_of(entry["chain"])[0]))
        self.setup_in_flight()
        self.parity = []
        for entry in self.spec.get("parity", []):
            data = [row for port in entry["data"] for row in self.rows_of(port)]
            parity = self.rows_of(entry["parity"])
            valid = self.rows_of(entry["valid"])[0] if entry.get("valid") else None
            unless = self.rows_of(entry["unless"])[0] if entry.get("unless") else None
            self.parity.append((np.array(data + parity), valid, 255 if entry.get("odd") else 0,
                                int(entry.get("lead", 0)), unless))
        if not self.groups:
            fail("the spec lists no results")
        if not self.alarms and not self.parity:
            fail("the spec lists no alarms and no parity checks")
        for source, rows, _ in self.alarms:
            raised = np.flatnonzero(self.out_values[self.first_cycle:, rows].any(axis=1))
            if len(raised):
                fail(f"the recorded run raises an alarm of {source} at cycle {self.first_cycle + raised[0]}")
        self.sources = list(dict.fromkeys([source for source, _, _ in self.alarms]
                                          + (["parity"] if self.parity else [])))
        self.check_outputs()

    def setup_in_flight(self):
        """Which chains have an operation in flight in each cycle of the fault-free run.

        An alarm that names one chain while the other chain has an operation in flight makes
        lkb_fmgr retry that chain alone and lets the other one commit. We cannot tell which chain
        a corrupted bank row belongs to, so such an alarm is not credited: the machine stays
        watched, and only a later alarm that stops both chains, or one at a time when the other
        chain has nothing in flight, detects its corruption.
        """
        self.other_busy = None
        if not self.alarm_chains:
            return
        flight = self.spec.get("in_flight")
        if flight is None:
            fail("alarms that name one chain need the spec's in_flight columns")
        issue = self.column_bits(flight["issue"])
        issue_chain = self.column_bits(flight["issue_chain"])
        commit = self.column_bits(flight["commit"])
        commit_chain = self.column_bits(flight["commit_chain"])
        flush = self.column_bits(flight["flush"])
        busy = np.zeros((self.cycles, 2), dtype=bool)
        state = [False, False]
        for cycle in range(self.cycles):
            busy[cycle] = state
            if flush[cycle]:
                state = [False, False]
            if commit[cycle]:
                state[commit_chain[cycle]] = False
            if issue[cycle]:
                state[issue_chain[cycle]] = True
        # Per cycle and named chain: whether the other chain is in flight, as a byte mask
        self.other_busy = np.where(busy[:, ::-1], np.uint8(255), np.uint8(0))

    def check_outputs(self):
        """With a list of the other outputs in the spec, every output must be a result, an alarm,
        a parity bit or on that list, so that no output of the netlist is left unwatched unawares."""
        others = self.spec.get("other_outputs")
        if others is None:
            return
        listed = set()
        for group in self.spec.get("results", []):
            valid = group.get("valid") or []
            for port in group["ports"] + ([valid] if isinstance(valid, str) else valid):
                listed.update(self.rows_of(port))
        for _, rows, _ in self.alarms:
            listed.update(rows.tolist())
        for rows, valid, _, _, unless in self.parity:
            listed.update(rows.tolist())
            listed.update(row for row in (valid, unless) if row is not None)
        for port in others:
            listed.update(self.rows_of(port))
        left = [self.out_label(row) for row in range(len(self.out_cols)) if row not in listed]
        if left:
            fail(f"outputs that the spec does not account for: {' '.join(left[:12])}")

    def simulator(self, faults, machines):
        """A kyupy LogicSim whose op list carries one injection gate per fault site of the batch.

        The bit-parallel arrays hold 64-bit words rather than bytes, which kyupy's numba kernel
        takes unchanged and which cuts its per-op work eightfold. Machine m is bit m % 8 of byte
        m // 8 of the little-endian byte view, as in a byte array.

        Machine 0 is fault-free and machine k carries faults[k-1]. The gate AO21(line, keep, force)
        follows the op that drives the site's net, where keep clears the value in the stuck-at-0
        machines and force sets it in the stuck-at-1 machines. A fanout branch gets a private copy
        of its net, so only its own reader sees the fault.
        """
        model = self.base
        logic = copy.copy(model)
        words = (machines + 63) // 64
        nbytes = 8 * words
        site_of = {}
        for machine, (site, value) in enumerate(faults, 1):
            site_of.setdefault(site, []).append((machine, value))
        sites = [site for site in site_of if self.site_op[site] >= 0]
        private = sum(1 for site in sites if self.site_private[site])
        base_len = model.c_len
        extra = 2 * len(sites) + private
        c = np.zeros((base_len + extra, 1, words), dtype=np.uint64)
        extra_line = len(model.c_locs)
        locs = np.concatenate([model.c_locs, base_len + np.arange(extra, dtype=model.c_locs.dtype)])
        new_rows = []
        positions = []
        branches = []
        spare = extra_line + 2 * len(sites)
        for k, site in enumerate(sites):
            keep = extra_line + 2 * k
            force = keep + 1
            keep_mask = np.full(nbytes, 255, dtype=np.uint8)
            force_mask = np.zeros(nbytes, dtype=np.uint8)
            for machine, value in site_of[site]:
                if value:
                    force_mask[machine >> 3] |= np.uint8(1 << (machine & 7))
                else:
                    keep_mask[machine >> 3] &= np.uint8(~(1 << (machine & 7)) & 255)
            c[locs[keep], 0] = keep_mask.view(np.uint64)
            c[locs[force], 0] = force_mask.view(np.uint64)
            stem = self.site_stem[site]
            target = stem
            if self.site_private[site]:
                target = self.site_private[site][0]
                locs[self.site_private[site]] = locs[spare]
                for line in self.site_private[site]:
                    if line in self.port_entry:
                        locs[self.port_entry[line]] = locs[spare]
                spare += 1
            row = np.zeros(model.ops.shape[1], dtype=model.ops.dtype)
            row[:6] = (sim.AO21, target, stem, keep, force, model.zero_idx)
            new_rows.append(row)
            positions.append(self.site_op[site] + 1)
            branches.append(target != stem)
        if new_rows:
            # A branch copies its net after the net's own fault is in, so the branch sees it too
            order = np.lexsort((np.array(branches), np.array(positions)))
            logic.ops = np.insert(model.ops, np.array(positions)[order], np.array(new_rows)[order], axis=0)
        if private:
            logic.poppo_c_locs = locs[self.poppo_entries]
        logic.c_locs = locs
        logic.c = c
        logic.s = np.zeros((2, model.s_len, 3, words), dtype=np.uint64)
        logic.sims = machines
        return logic

    def run(self, faults, machines, evict=True):
        """Simulates one batch: per-machine first corruption, consume and alarm cycles, and a
        message if machine 0 ever differs from the trace.

        A machine is finished once a corruption has been consumed with no alarm in time (missed)
        or once its first alarm has taken effect. The hardware flushes and retries on that alarm,
        so the recorded inputs no longer apply to the machine, and nothing it does afterwards is
        counted. A corruption after it could only have turned alarm only into detected.
        """
        logic = self.simulator(faults, machines)
        nbytes = 8 * logic.c.shape[-1]
        kinds = kernel_kinds(logic.ops)
        values = logic.c.reshape(logic.c.shape[0], logic.c.shape[-1])
        self.check_left = self.kernel_check
        track = Tracker(self, machines, nbytes)
        restless = np.zeros(machines, dtype=np.int64)
        ppio = logic.ppio_s_locs
        previous_inputs = None
        stable = False
        mismatch = None
        self.simulated = 0
        overrides = []
        overridden = False
        if self.memories:
            self.memories.start()
        cycle = 0
        while cycle < self.cycles:
            inputs = self.in_values[cycle]
            if stable and not overrides and not overridden and np.array_equal(inputs, previous_inputs):
                # Same inputs and no machine still watched changed its state in the last cycle,
                # so for every watched machine this cycle repeats the last one
                mismatch = mismatch or self.check_good(outputs, cycle)
                cycle += 1
                continue
            logic.s[0, self.in_index, 0, :] = np.where(inputs[:, None] != 0, ALL_ONES, np.uint64(0))
            if overrides:
                self.memories.apply(logic, self.in_index, overrides)
            overridden = bool(overrides)
            state_before = logic.s[0, ppio, 0, :].copy()
            logic.s_to_c()
            if self.check_left > 0:
                # The same cycle through kyupy's own kernel, on a copy of the values
                reference = copy.copy(logic)
                reference.c = logic.c.copy()
                reference.c_prop()
            propagate(kinds, logic.ops, logic.c_locs, values)
            if self.check_left > 0:
                self.check_left -= 1
                if not np.array_equal(reference.c, logic.c):
                    mismatch = mismatch or f"the kernel differs from kyupy's at cycle {cycle}"
            logic.c_to_s()
            outputs = logic.s[1, self.out_index, 0, :].copy().view(np.uint8)
            logic.s_ppo_to_ppi()
            self.simulated += 1
            previous_inputs = inputs
            if cycle >= self.first_cycle:
                mismatch = mismatch or self.check_good(outputs, cycle)
                track.cycle(cycle, outputs)
            if self.memories:
                overrides = self.memories.step(cycle, outputs, track.watched, track)
            changed = np.bitwise_or.reduce((state_before ^ logic.s[0, ppio, 0, :]).view(np.uint8), axis=0)
            changed &= track.watched
            stable = not changed.any()
            if not stable and evict and not (changed[0] & 1) and np.array_equal(inputs, self.in_values[cycle - 1]):
                # Only faulty machines keep the state moving under steady inputs. One that does so
                # for long is set aside for a batch of its own, so that the others can skip.
                restless[track.machines(changed)] += 1
                track.defer(np.flatnonzero(restless >= RESTLESS_LIMIT))
            cycle += 1
        return (track.first_corrupt, track.first_port, track.earliest_consume, track.first_alarm, mismatch,
                track.deferred, track.source_alarm)

    def check_good(self, outputs, cycle):
        """Machine 0 against the recorded outputs: a message on a mismatch."""
        good = outputs[:, 0] & 1
        expected = self.out_values[cycle]
        compared = self.check_from <= cycle
        if cycle >= self.first_cycle and not np.array_equal(good[compared], expected[compared]):
            bad = [f"{self.out_cols[k][1]}[{self.out_cols[k][2]}]"
                   for k in np.flatnonzero((good != expected) & compared)]
            return f"the fault-free netlist differs from the trace at cycle {cycle}: {' '.join(bad[:12])}"
        return None

    def first_port(self, group, differ, machine):
        byte, bit = machine >> 3, machine & 7
        for row in group["valid"] if group["valid"] is not None else []:
            if (differ[row, byte] >> bit) & 1:
                return self.out_label(row)
        for position, row in enumerate(group["rows"]):
            if (differ[row, byte] >> bit) & 1:
                return group["labels"][position]
        return ""

    def out_label(self, row):
        _, name, bit = self.out_cols[row]
        return f"{name}[{bit}]"


def bits_value(column):
    return sum(int(bit) << position for position, bit in enumerate(column))


class Memories:
    """SRAM macros cut out of the netlist, modelled per machine.

    The spec names each macro's ports: chip enable, write enable, address and write data are
    outputs of the netlist, the read data an input. A read returns the row in the cycle after
    the access, and a write or an idle cycle leaves the read data undefined. The fault-free
    contents are rebuilt from the writes in the trace, and every fault-free read must return
    what the trace recorded. A row read before any write takes the recorded value as its initial
    content. A faulty machine that accesses a macro differently keeps the rows where its contents
    differ, and a read of its own gets its own data in the next cycle; in every other cycle a
    machine sees the recorded read data.
    """

    def __init__(self, engine, entries):
        self.engine = engine
        self.macros = []
        for entry in entries:
            macro = {"name": entry["name"]}
            for key in ("ce", "we", "addr", "wdata"):
                macro[key] = np.array(engine.rows_of(entry[key]), dtype=np.int64)
            in_rows = {(name, bit): k for k, (_, name, bit) in enumerate(engine.in_cols)}
            rdata = [in_rows.get(key) for key in port_bits(entry["rdata"], engine.widths)]
            if None in rdata:
                fail(f"{entry['rdata']} is not an input of the netlist")
            macro["rdata"] = np.array(rdata, dtype=np.int64)
            macro["access"] = np.concatenate([macro[key] for key in ("ce", "we", "addr", "wdata")])
            self.macros.append(macro)
        self.initial = [self.replay(macro) for macro in self.macros]

    def good_access(self, macro, cycle):
        return (bool(macro["good_ce"][cycle]), bool(macro["good_we"][cycle]), int(macro["good_addr"][cycle]),
                int(macro["good_data"][cycle]))

    def recorded(self, macro, cycle):
        return bits_value(self.engine.in_values[cycle][macro["rdata"]])

    def replay(self, macro):
        """Initial contents of the rows read before they are written, checking every fault-free read."""
        engine = self.engine
        values = engine.out_values.astype(np.int64)
        macro["addr_weights"] = np.int64(1) << np.arange(len(macro["addr"]), dtype=np.int64)
        macro["data_weights"] = np.int64(1) << np.arange(len(macro["wdata"]), dtype=np.int64)
        macro["good_ce"] = values[:, macro["ce"][0]] != 0
        macro["good_we"] = values[:, macro["we"][0]] != 0
        macro["good_addr"] = values[:, macro["addr"]] @ macro["addr_weights"]
        macro["good_data"] = values[:, macro["wdata"]] @ macro["data_weights"]
        contents = {}
        initial = np.full(1 << len(macro["addr"]), -1, dtype=np.int64)
        for cycle in np.flatnonzero(macro["good_ce"][engine.first_cycle:engine.cycles - 1]) + engine.first_cycle:
            ce, we, address, data = self.good_access(macro, cycle)
            if we:
                contents[address] = data
                continue
            value = self.recorded(macro, cycle + 1)
            if address not in contents:
                initial[address] = contents[address] = value
            elif contents[address] != value:
                fail(f"{macro['name']}: the read of row {address} at cycle {cycle} returned {value:x} in the "
                     f"trace, but the trace wrote {contents[address]:x} there")
        return initial

    def start(self):
        self.contents = [initial.copy() for initial in self.initial]
        self.own = [dict() for _ in self.macros]

    def step(self, cycle, outputs, watched, track):
        """Updates the contents after cycle and returns the read data of single machines in the next
        one, as (macro, machines, values)."""
        if cycle < self.engine.first_cycle:
            return []
        good_bytes = (outputs[:, 0] & 1).astype(np.uint8) * np.uint8(255)
        overrides = []
        for index, macro in enumerate(self.macros):
            contents = self.contents[index]
            own = self.own[index]
            rows = macro["access"]
            ce, we, address, data = self.good_access(macro, cycle)
            good_write = ce and we
            deviate = np.bitwise_or.reduce(outputs[rows] ^ good_bytes[rows, None], axis=0) & watched
            deviate[0] &= 0xFE
            owners = [machine for machine in own if track.is_watched(machine)]
            if not deviate.any() and not owners:
                if good_write:
                    contents[address] = data
                continue

            # Access of every machine that differs or holds rows of its own
            machines = np.union1d(track.machines(deviate), np.array(owners, dtype=np.int64))
            bits = ((outputs[rows][:, machines >> 3] >> (machines & 7).astype(np.uint8)) & 1).astype(np.int64)
            width = len(macro["addr"])
            m_ce = bits[0] != 0
            m_we = bits[1] != 0
            m_address = macro["addr_weights"] @ bits[2:2 + width]
            m_data = macro["data_weights"] @ bits[2 + width:]

            # Reads see the contents before this cycle's writes
            reads = m_ce & ~m_we
            values = np.where(reads, contents[m_address], -1)
            for machine in owners:
                position = np.searchsorted(machines, machine)
                row = int(m_address[position])
                if reads[position] and row in own[machine]:
                    values[position] = own[machine][row]
            keep = reads & (values >= 0)
            if keep.any():
                overrides.append((index, machines[keep], values[keep]))

            # A machine that misses the fault-free write keeps the old row, and its own writes are its own
            writers = m_ce & m_we
            touched = set(owners)
            if good_write:
                for machine in machines[~(writers & (m_address == address))].tolist():
                    own.setdefault(machine, {}).setdefault(address, int(contents[address]))
                    touched.add(machine)
            for position in np.flatnonzero(writers).tolist():
                machine = int(machines[position])
                own.setdefault(machine, {})[int(m_address[position])] = int(m_data[position])
                touched.add(machine)
            if good_write:
                contents[address] = data
            for machine in touched:
                rows_own = own.get(machine, {})
                for row in [row for row, value in rows_own.items() if value == contents[row]]:
                    del rows_own[row]
                if not rows_own:
                    own.pop(machine, None)
        return overrides

    def apply(self, logic, in_index, overrides):
        """Sets the read data inputs of single machines."""
        view = logic.s[0, :, 0, :].view(np.uint8)
        for index, machines, values in overrides:
            places = machines >> 3
            masks = (np.int64(1) << (machines & 7)).astype(np.uint8)
            for position, row in enumerate(self.macros[index]["rdata"]):
                line = view[in_index[row]]
                ones = ((values >> position) & 1) != 0
                np.bitwise_or.at(line, places[ones], masks[ones])
                np.bitwise_and.at(line, places[~ones], ~masks[~ones])


class Tracker:
    """Corruptions and alarms of the machines of one batch, as bit masks and per-machine cycles."""

    def __init__(self, engine, machines, nbytes):
        self.engine = engine
        self.total = machines
        self.corrupted = np.zeros(nbytes, dtype=np.uint8)
        self.group_hit = [np.zeros(nbytes, dtype=np.uint8) for _ in engine.groups]
        self.source_alarm = np.full((len(engine.sources), machines), INFINITE, dtype=np.int64)
        self.first_corrupt = np.full(machines, -1, dtype=np.int64)
        self.first_port = [""] * machines
        self.earliest_consume = np.full(machines, INFINITE, dtype=np.int64)
        self.first_alarm = np.full(machines, INFINITE, dtype=np.int64)
        self.finished = np.zeros(machines, dtype=bool)
        self.deferred = np.zeros(machines, dtype=bool)
        self.watched = np.full(nbytes, 255, dtype=np.uint8)

    def defer(self, machines):
        machines = machines[~self.finished[machines] & (machines != 0)]
        if len(machines):
            self.deferred[machines] = True
            self.finish(self.finished | self.deferred)

    def finish(self, done):
        self.finished |= done
        watched = ~np.packbits(self.finished, bitorder="little")
        self.watched = np.pad(watched, (0, len(self.corrupted) - len(watched)))
        self.watched[0] |= 1

    def machines(self, mask):
        return np.flatnonzero(np.unpackbits(mask, bitorder="little")[:self.total])

    def is_watched(self, machine):
        return bool((self.watched[machine >> 3] >> (machine & 7)) & 1)

    def cycle(self, cycle, outputs):
        engine = self.engine
        # The reference is machine 0, which has the faulty machines' own initial state. It equals
        # the trace wherever the trace is compared.
        good = outputs[:, 0] & 1
        good_bytes = good.astype(np.uint8) * np.uint8(255)
        differ = outputs ^ good_bytes[:, None]
        fresh_all = np.zeros_like(self.corrupted)
        for index, group in enumerate(engine.groups):
            hit = np.bitwise_or.reduce(differ[group["rows"]], axis=0)
            if group["valid"] is not None:
                valid_faulty = np.bitwise_and.reduce(outputs[group["valid"]], axis=0)
                hit = (~valid_faulty | hit) if good[group["valid"]].all() else valid_faulty
            new = hit & ~self.group_hit[index] & self.watched
            if not new.any():
                continue
            self.group_hit[index] |= new
            machines = self.machines(new)
            consume = group["next"][cycle]
            self.earliest_consume[machines] = np.minimum(self.earliest_consume[machines], consume)
            fresh = new & ~self.corrupted & ~fresh_all
            for machine in self.machines(fresh):
                self.first_corrupt[machine] = cycle
                self.first_port[machine] = engine.first_port(group, differ, machine)
            fresh_all |= fresh
        self.corrupted |= fresh_all

        # An alarm at this cycle stops a consume at cycle + lead or later
        raised = []
        for source, rows, lead in engine.alarms:
            raised.append((engine.sources.index(source), lead,
                           np.bitwise_or.reduce(outputs[rows] & ~good_bytes[rows, None], axis=0)))
        if engine.alarm_chains:
            # Alarms of one chain only, while the other chain has an operation in flight
            plain = np.zeros_like(self.corrupted)
            named = [np.zeros_like(self.corrupted), np.zeros_like(self.corrupted)]
            chained = {index for index, _, _ in engine.alarm_chains}
            for index, (_, _, alarm) in enumerate(raised):
                if index not in chained:
                    plain |= alarm
            for index, one, chain in engine.alarm_chains:
                alarm = raised[index][2]
                plain |= alarm & ~outputs[one]
                named[1] |= alarm & outputs[chain]
                named[0] |= alarm & ~outputs[chain]
            single = ~plain & (named[0] ^ named[1])
            held = single & ((named[0] & engine.other_busy[cycle, 0]) | (named[1] & engine.other_busy[cycle, 1]))
            if held.any():
                raised = [(source, lead, alarm & ~held) for source, lead, alarm in raised]
        for rows, valid, odd, lead, unless in engine.parity:
            bad = np.bitwise_xor.reduce(outputs[rows], axis=0) ^ np.uint8(odd)
            if valid is not None:
                bad &= outputs[valid]
            if unless is not None:
                bad &= ~outputs[unless]
            raised.append((engine.sources.index("parity"), lead, bad))
        for source, lead, alarm in raised:
            new_alarm = alarm & self.watched
            if new_alarm.any():
                machines = self.machines(new_alarm)
                self.source_alarm[source, machines] = np.minimum(self.source_alarm[source, machines], cycle + lead)
                self.first_alarm[machines] = np.minimum(self.first_alarm[machines], cycle + lead)

        # Finished machines: missed, or the first alarm has taken effect
        done = (self.first_alarm <= cycle) | (
            (self.earliest_consume <= cycle) & (self.first_alarm > self.earliest_consume))
        if (done & ~self.finished).any():
            self.finish(done)


# Campaign

ENGINE = None


def run_batch(batch):
    faults, machines, evict = batch
    return faults, ENGINE.run(faults, machines, evict)


def classify(first_corrupt, earliest_consume, first_alarm):
    if first_corrupt < 0:
        return "alarm only" if first_alarm < INFINITE else "no effect"
    return "detected" if first_alarm <= earliest_consume else "missed"


def main():
    global ENGINE
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="flat structural Verilog of the unit")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--techlib", required=True, help="where the generated TechLib is written")
    parser.add_argument("--trace", required=True)
    parser.add_argument("--spec", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--sample", type=int, default=0, help="random sample of this many collapsed faults")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--machines", type=int, default=2048, help="machines per batch, machine 0 fault-free")
    parser.add_argument("--target", type=float, default=99.0, help="coverage target in percent")
    parser.add_argument("--kernel-check", type=int, default=100,
                        help="simulated cycles per batch that are also run through kyupy's kernel and compared")
    parser.add_argument("--results", help="per-fault results, appended batch by batch, so that a run resumes")
    parser.add_argument("--report-only", action="store_true",
                        help="write the report from the results file without simulating")
    args = parser.parse_args()
    started = time.time()

    with open(args.netlist) as handle:
        netlist_text = handle.read()
    try:
        techlib_text, clocks = build_techlib(args.liberty, netlist_text, args.techlib)
    except ValueError as error:
        fail(str(error))
    with open(args.spec) as handle:
        spec = json.load(handle)
    trace = read_trace(args.trace)
    ENGINE = engine = Engine(args.netlist, techlib_text, clocks, trace, spec, args.kernel_check)
    unit = spec.get("unit", "unit")

    # The order is random, so that the faults done at any point of a long run are a random sample
    faults = [(site, value) for site in range(len(engine.sites)) for value in (0, 1)]
    collapsed = len(faults)
    random.Random(args.seed).shuffle(faults)
    if args.sample:
        faults = faults[:args.sample]
    print(f"detect {unit}: {engine.faults_uncollapsed} faults, {collapsed} after collapsing, "
          f"{len(faults)} to simulate, {engine.cycles} trace cycles", flush=True)

    results = load_results(args, [args.netlist, args.trace, args.spec, os.path.abspath(__file__)])
    if args.report_only:
        write_report(args, engine, unit, [f for f in faults if f in results], collapsed, results,
                     time.time() - started, len(faults))
    todo = [fault for fault in faults if fault not in results]
    if len(todo) < len(faults):
        print(f"detect {unit}: {len(faults) - len(todo)} faults taken from {args.results}", flush=True)

    # Compile both kernels once here, so the forked workers inherit them
    warm = engine.simulator([], 64)
    propagate(kernel_kinds(warm.ops), warm.ops, warm.c_locs, warm.c.reshape(warm.c.shape[0], -1))
    if args.kernel_check:
        warm.c_prop()

    # Faults that keep the state moving under steady inputs come back from the first pass and
    # run again in batches that never set a machine aside
    deferred = run_campaign(args, unit, todo, True, results, started)
    if deferred:
        print(f"detect {unit}: {len(deferred)} faults set aside, simulated again without skipping", flush=True)
        if run_campaign(args, unit, deferred, False, results, started):
            fail("a fault was set aside in the pass that sets none aside")

    print(f"detect {unit}: the fault-free machine of every batch matches the trace from cycle "
          f"{engine.first_cycle}", flush=True)
    write_report(args, engine, unit, faults, collapsed, results, time.time() - started, len(faults))


def fingerprint(paths):
    digest = hashlib.sha256()
    for path in paths:
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def load_results(args, inputs):
    """Results of an earlier run on the same netlist, trace, spec and engine; the file restarts otherwise."""
    results = {}
    if not args.results:
        return results
    key = fingerprint(inputs)
    lines = []
    if os.path.exists(args.results):
        with open(args.results) as handle:
            lines = handle.read().splitlines()
    if lines and lines[0] == f"# {key}":
        for line in lines[1:]:
            fields = line.split("\t")
            if len(fields) != 7:
                continue
            site, value, first_corrupt, consume, alarm = (int(field) for field in fields[:5])
            results[(site, value)] = (first_corrupt, fields[5], consume, alarm, fields[6])
    elif args.report_only:
        fail(f"{args.results} holds no results of this netlist, trace, spec and engine")
    else:
        with open(args.results, "w") as handle:
            handle.write(f"# {key}\n")
    return results


def save_results(args, stored):
    if not args.results:
        return
    with open(args.results, "a") as handle:
        for (site, value), (first_corrupt, port, consume, alarm, sources) in stored.items():
            handle.write(f"{site}\t{value}\t{first_corrupt}\t{consume}\t{alarm}\t{port}\t{sources}\n")


def run_campaign(args, unit, faults, evict, results, started):
    per_batch = args.machines - 1
    batches = [(faults[k:k + per_batch], args.machines, evict) for k in range(0, len(faults), per_batch)]
    deferred = []
    done = 0
    pool = None
    if args.jobs > 1 and len(batches) > 1:
        pool = multiprocessing.get_context("fork").Pool(min(args.jobs, len(batches)))
        outcomes = pool.imap_unordered(run_batch, batches)
    else:
        outcomes = map(run_batch, batches)
    for batch_faults, outcome in outcomes:
        stored = {}
        deferred += store(batch_faults, outcome, stored)
        results.update(stored)
        save_results(args, stored)
        done += 1
        print(f"detect {unit}: batch {done}/{len(batches)} at {time.time() - started:.0f} s", flush=True)
    if pool:
        pool.close()
        pool.join()
    return deferred


def store(faults, outcome, results):
    """Per fault: first corruption, its port, consume and alarm cycles, and the alarm sources. The
    sources of a corrupting fault are those whose alarm came in time for the consume, and of any
    other fault those whose alarm came first."""
    first_corrupt, first_port, earliest_consume, first_alarm, mismatch, deferred, source_alarm = outcome
    if mismatch:
        fail(mismatch)
    set_aside = []
    for machine, fault in enumerate(faults, 1):
        if deferred[machine]:
            set_aside.append(fault)
            continue
        limit = earliest_consume[machine] if first_corrupt[machine] >= 0 else first_alarm[machine]
        sources = ",".join(ENGINE.sources[k] for k in range(len(ENGINE.sources))
                           if source_alarm[k, machine] <= limit and source_alarm[k, machine] < INFINITE)
        results[fault] = (int(first_corrupt[machine]), first_port[machine], int(earliest_consume[machine]),
                          int(first_alarm[machine]), sources or "-")
    return set_aside


def write_report(args, engine, unit, faults, collapsed, results, elapsed, planned):
    counts = {"detected": 0, "missed": 0, "no effect": 0, "alarm only": 0}
    misses = []
    by_sources = {}
    for fault in faults:
        first_corrupt, port, consume, alarm, sources = results[fault]
        verdict = classify(first_corrupt, consume, alarm)
        counts[verdict] += 1
        if verdict in ("detected", "alarm only"):
            key = (verdict, sources)
            by_sources[key] = by_sources.get(key, 0) + 1
        if verdict == "missed":
            site, value = fault
            misses.append((engine.site_places[site], engine.site_names[site], value, first_corrupt, port,
                           consume, alarm if alarm < INFINITE else None))
    unobservable = sum(1 for site, _ in faults if engine.site_op[site] < 0)
    judged = counts["detected"] + counts["missed"]
    coverage = 100.0 * counts["detected"] / judged if judged else 0.0
    own = engine.spec.get("own_source", unit)
    own_count = sum(number for (verdict, sources), number in by_sources.items()
                    if verdict == "detected" and own in sources.split(","))
    lines = [
        f"unit {unit}" + (f", faults in {' '.join(engine.scope)}" if engine.scope else ""),
        f"netlist {os.path.basename(args.netlist)}",
        f"trace cycles {engine.cycles}, checked from cycle {engine.first_cycle}",
        f"faults before collapsing {engine.faults_uncollapsed}",
        f"faults after collapsing {collapsed}",
        f"faults simulated {len(faults)}" + (f" (random sample, seed {args.seed})" if args.sample else "")
        + (f", RUN INCOMPLETE: {planned - len(faults)} of {planned} not simulated" if len(faults) < planned else ""),
        f"detected {counts['detected']}",
        f"missed {counts['missed']}",
        f"no effect {counts['no effect']} ({unobservable} of them on pins with no path to an output or flop)",
        f"alarm only {counts['alarm only']}",
        f"coverage {coverage:.2f}% (target {args.target:.2f}%)",
    ]
    if len(engine.sources) > 1:
        own_share = 100.0 * own_count / judged if judged else 0.0
        lines.append(f"coverage by the alarms of {own} alone {own_share:.2f}% ({own_count} faults)")
        lines += ["", "faults by alarm source: detected (alarm in time for the consume), of them by this source "
                  "alone, and alarm only (first alarm before any corruption); one fault can count under several"]
        for source in engine.sources:
            counted = {verdict: sum(count for (kind, sources), count in by_sources.items()
                                    if kind == verdict and source in sources.split(","))
                       for verdict in ("detected", "alarm only")}
            alone = by_sources.get(("detected", source), 0)
            lines.append(f"  {source:<12} detected {counted['detected']:>7}, alone {alone:>7}, "
                         f"alarm only {counted['alarm only']:>7}")
    lines += [f"run time {elapsed:.0f} s", ""]

    for title, key in (("misses by place (the register of the faulty pin, or the first register or output "
                        "that it drives)", 0), ("misses by the first result they corrupt", 1)):
        places = {}
        for miss in misses:
            place = miss[0] if key == 0 else register_of(miss[4])
            places[place] = places.get(place, 0) + 1
        lines.append(title)
        for place, number in sorted(places.items(), key=lambda item: (-item[1], item[0])):
            lines.append(f"  {number:>7}  {place}")
        if not places:
            lines.append("  none")
        lines.append("")
    lines.append("misses by place (cell/pin, stuck value, first corrupted cycle and port, consumed at, "
                 "first alarm in time for)")
    for place, names, value, cycle, port, consume, alarm in sorted(misses, key=lambda m: (m[0], m[1][0], m[2])):
        alarm_text = f"first alarm in time for cycle {alarm}" if alarm is not None else "no alarm"
        consume_text = f"consumed at {consume}" if consume < engine.cycles else "never consumed"
        lines.append(f"  {place}: {' = '.join(names)} stuck-at-{value}: cycle {cycle} {port}, {consume_text}, "
                     f"{alarm_text}")
    if not misses:
        lines.append("  none")
    text = "\n".join(lines) + "\n"
    with open(args.report, "w") as handle:
        handle.write(text)
    print(text, end="")
    passed = judged > 0 and coverage >= args.target and len(faults) == planned
    print(f"detect {unit}: coverage {coverage:.2f}% of {judged} faults that corrupt a result, "
          f"{'target met' if passed else 'TARGET MISSED'}")
    sys.exit(0 if passed else 2)


if __name__ == "__main__":
    main()
