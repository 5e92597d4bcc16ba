#!/usr/bin/env python3
"""Register header against doc/interface.rst and rtl/lkb_defs.vh, both ways, and the bus test's table."""

import argparse
import os
import re
import subprocess
import sys
import tempfile

# Register names whose fields use another prefix in the header
FIELD_PREFIX = {
    "JOB_DESC0": "DESC0",
    "JOB_DESC1": "DESC1",
    "JOB_DESC2": "DESC2",
    "JOB_DESC3": "DESC3",
    "CQ_HEAD0": "CQ",
    "INT_EN": "INT",
    "INT_STATUS": "INT",
    "ELOG_STATUS": "ELOG",
}

# Error log fields as the RTL names them
ELOG_RTL_NAME = {"SOURCE": "SRC", "ACTION": "ACT"}

WORD_MASK = 0xFFFFFFFF


class Checker:
    def __init__(self):
        self.errors = []
        self.checked = 0

    def fail(self, text):
        self.errors.append(text)

    def equal(self, what, expected, seen):
        self.checked += 1
        if expected != seen:
            self.fail(f"{what}: document gives {fmt(expected)}, found {fmt(seen)}")


def fmt(value):
    if value is None:
        return "nothing"
    if isinstance(value, int):
        return hex(value)
    return str(value)


def number(text):
    text = text.strip().replace(",", "").replace("_", "")
    return int(text, 0)


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# Document

def simple_tables(lines):
    """Yield (header cells, rows) of every reStructuredText simple table; a
    row whose first cell is empty continues the row above."""
    index = 0
    while index < len(lines):
        line = lines[index]
        if re.fullmatch(r"=+( +=+)+", line.rstrip()):
            spans = [m.span() for m in re.finditer(r"=+", line.rstrip())]
            border = line.rstrip()
            end = index + 1
            while end < len(lines) and lines[end].rstrip() != border:
                end += 1
            head = [cell(lines[index + 1], spans, i) for i in range(len(spans))]
            close = end + 1
            while close < len(lines) and lines[close].rstrip() != border:
                close += 1
            rows = []
            for body in lines[end + 1:close]:
                if not body.strip():
                    continue
                cells = [cell(body, spans, i) for i in range(len(spans))]
                if cells[0] == "" and rows:
                    for i, text in enumerate(cells):
                        if text:
                            rows[-1][i] = (rows[-1][i] + " " + text).strip()
                else:
                    rows.append(cells)
            yield head, rows
            index = close + 1
        else:
            index += 1


def cell(line, spans, i):
    start = spans[i][0]
    end = spans[i + 1][0] if i + 1 < len(spans) else len(line)
    return line[start:end].strip()


def parse_fields(text):
    """Bit fields of a register description: (name or None, high, low, access),
    where access is RO or W1C when the field's text says so."""
    found = []
    parts = list(re.finditer(r"\[(\d+)(?::(\d+))?\]", text))
    for i, match in enumerate(parts):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        rest = text[match.end():parts[i + 1].start() if i + 1 < len(parts) else len(text)]
        name = re.match(r"\s*([A-Z][A-Z0-9_]*)\b", rest)
        access = None
        if "read-only" in rest:
            access = "RO"
        elif "write 1 to clear" in rest:
            access = "W1C"
        found.append((name.group(1) if name else None, high, low, access))
    return found


def parse_document(path, check):
    with open(path) as handle:
        text = handle.read()
    lines = text.splitlines()
    doc = {"registers": [], "constants": {}, "elog": {}}
    constants = doc["constants"]

    for head, rows in simple_tables(lines):
        if head[:5] == ["Off", "Name", "Access", "Reset", "Fields"]:
            for off, name, access, reset, fields in rows:
                if access not in ("RO", "RW", "WO"):
                    check.fail(f"register {name}: access '{access}' is not RO, RW or WO")
                doc["registers"].append({
                    "offset": number(off),
                    "name": name,
                    "access": access,
                    "reset": number(reset),
                    "fields": parse_fields(fields),
                })
        elif head[:3] == ["Bits", "Field", "Meaning"]:
            for bits, name, meaning in rows:
                match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
                high = int(match.group(1))
                low = int(match.group(2)) if match.group(2) else high
                doc["elog"][name] = (high, low)
                if name == "SOURCE" and re.search(r"\b0 for a LOCK or FLUSH entry", meaning):
                    constants["LKB_SRC_NONE"] = 0
                if name == "ACTION":
                    for code, action in re.findall(r"(\d+) ([a-z]+)", meaning):
                        constants["LKB_ACT_" + action.upper()] = int(code)
                if name == "DETAIL":
                    ecc = re.search(r"bank \[(\d+):(\d+)\] and word address \[(\d+):(\d+)\] for ECC", meaning)
                    if not ecc:
                        check.fail("error log DETAIL: the ECC bank and word address fields were not found")
                    else:
                        bank_high, bank_low, addr_high, addr_low = (int(g) for g in ecc.groups())
                        constants["LKB_ELOG_ECC_BANK_SHIFT"] = bank_low
                        constants["LKB_ELOG_ECC_BANK_MASK"] = field_mask(bank_high, bank_low)
                        constants["LKB_ELOG_ECC_ADDR_MASK"] = field_mask(addr_high, addr_low)
        elif head[:3] == ["Code", "Source", "Check"]:
            for code, name, _ in rows:
                constants["LKB_SRC_" + name] = number(code)
        elif head[:3] == ["Code", "Name", "Abort"]:
            for code, name, _, _ in rows:
                constants["LKB_STAT_" + name] = number(code)
        elif head[:2] == ["Field", "Meaning"]:
            for name, meaning in rows:
                if name == "OPCODE":
                    for code, opcode in re.findall(r"(\d+) ([A-Z][A-Z_]*)", meaning):
                        constants["LKB_JOB_" + opcode] = int(code)
        elif head[:3] == ["Byte address", "Region", "Contents"]:
            parse_hb_map(rows, constants, check)

    # Prose facts that the header carries
    facts = [
        (r"Responses\s+are OKAY \((\d+)\) or SLVERR \((\d+)\)", ["LKB_RESP_OKAY", "LKB_RESP_SLVERR"]),
        (r"The error log keeps the last (\d+) alarms", ["LKB_ELOG_DEPTH"]),
        (r"at window byte addresses 0x0000 to (0x[0-9A-F]+)", ["LKB_HB_SIZE"]),
    ]
    flat = " ".join(text.split())
    for pattern, names in facts:
        match = re.search(pattern, flat)
        if not match:
            check.fail(f"document: no sentence matches '{pattern}'")
            continue
        for name, value in zip(names, match.groups()):
            constants[name] = number(value)
    constants["LKB_HB_SIZE"] = constants.get("LKB_HB_SIZE", -1) + 1

    if not doc["registers"]:
        check.fail("document: no register table found")
    if not doc["elog"]:
        check.fail("document: no error log entry table found")
    return doc


def parse_hb_map(rows, constants, check):
    for address, region, contents in rows:
        key = re.fullmatch(r"(0x[0-9A-F]+) \+ (0x[0-9A-F]+)·k", address)
        io = re.fullmatch(r"(0x[0-9A-F]+) \+ (0x[0-9A-F]+)·j", address)
        if key:
            constants["LKB_HB_KEY_BASE"] = number(key.group(1))
            constants["LKB_HB_KEY_STRIDE"] = number(key.group(2))
            slots = re.search(r"\(k = 0, 1\)", region)
            constants["LKB_NUM_KEY_SLOTS"] = 2 if slots else -1
            for name, offset in re.findall(r"\b(N|E|p|q|dp|dq|qinv) at (\d+)", contents):
                constants["LKB_KEY_OFF_" + name.upper()] = int(offset)
        elif io:
            constants["LKB_HB_IO_BASE"] = number(io.group(1))
            constants["LKB_HB_IO_STRIDE"] = number(io.group(2))
            slots = re.search(r"\(j = 0 to (\d+)\)", region)
            constants["LKB_NUM_IO_SLOTS"] = int(slots.group(1)) + 1 if slots else -1
            a_word = re.search(r"Input A .*? at word (\d+)", contents)
            b_word = re.search(r"input B .*? at word (\d+)", contents)
            out = re.search(r"output region at\s+words (\d+) to (\d+)", contents)
            unused = re.search(r"words (\d+) to (\d+) unused", contents)
            if not (a_word and b_word and out and unused):
                check.fail("document: the I/O slot layout was not understood")
                continue
            constants["LKB_IO_OFF_A"] = int(a_word.group(1))
            constants["LKB_IO_OFF_B"] = int(b_word.group(1))
            constants["LKB_IO_OFF_OUT"] = int(out.group(1))
            constants["LKB_IO_OUT_WORDS"] = int(out.group(2)) - int(out.group(1)) + 1
            constants["LKB_IO_OFF_UNUSED"] = int(unused.group(1))
        else:
            check.fail(f"document: host bank row '{address}' not understood")


def expected_macros(doc, check):
    """Every macro the header should hold, with its value, from the document."""
    expect = dict(doc["constants"])
    for reg in doc["registers"]:
        name = reg["name"]
        expect["LKB_" + name] = reg["offset"]
        if name == "ID":
            expect["LKB_ID_VALUE"] = reg["reset"]
        elif reg["reset"] != 0 and reg["access"] == "RW":
            expect[f"LKB_{name}_RESET"] = reg["reset"]
        prefix = FIELD_PREFIX.get(name, name)
        for field, high, low, _ in reg["fields"]:
            mask = field_mask(high, low)
            if field is None:
                if len(reg["fields"]) != 1:
                    check.fail(f"{name}: an unnamed field beside other fields")
                expect[f"LKB_{name}_MASK"] = mask
                continue
            for macro, value in ((f"LKB_{prefix}_{field}_SHIFT", low), (f"LKB_{prefix}_{field}_MASK", mask)):
                if macro in expect and expect[macro] != value:
                    check.fail(f"{name}.{field}: {macro} would be both {fmt(expect[macro])} and {fmt(value)}")
                expect[macro] = value
    for field, (high, low) in doc["elog"].items():
        expect[f"LKB_ELOG_{field}_SHIFT"] = low
        expect[f"LKB_ELOG_{field}_MASK"] = field_mask(high, low)
    return expect


# Header

def header_values(path, cc):
    """Names and values of the header's macros, from a program compiled against it."""
    with open(path) as handle:
        text = handle.read()
    objects = []
    functions = []
    for name, params in re.findall(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\([^)]*\))?", text, re.M):
        (functions if params else objects).append(name)
    guard = re.search(r"^\s*#\s*ifndef\s+(\w+)", text, re.M)
    if guard and guard.group(1) in objects:
        objects.remove(guard.group(1))

    program = ['#include <stdio.h>', f'#include "{os.path.basename(path)}"', "int main(void) {"]
    for name in objects:
        program.append(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    program.append("  for (unsigned k = 0; k < LKB_NUM_KEY_SLOTS; k++)")
    program.append('    printf("LKB_HB_KEY(%u) %llu\\nLKB_HB_KEY_WORD(%u,5) %llu\\n", k, '
                   "(unsigned long long)LKB_HB_KEY(k), k, (unsigned long long)LKB_HB_KEY_WORD(k, 5u));")
    program.append("  for (unsigned j = 0; j < LKB_NUM_IO_SLOTS; j++)")
    program.append('    printf("LKB_HB_IO(%u) %llu\\nLKB_HB_IO_WORD(%u,5) %llu\\n", j, '
                   "(unsigned long long)LKB_HB_IO(j), j, (unsigned long long)LKB_HB_IO_WORD(j, 5u));")
    program.append("  return 0;\n}")

    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "values.c")
        binary = os.path.join(work, "values")
        with open(source, "w") as handle:
            handle.write("\n".join(program) + "\n")
        subprocess.run([cc, "-std=c11", "-Wall", "-Werror", "-I", os.path.dirname(os.path.abspath(path)),
                        source, "-o", binary], check=True)
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.rsplit(" ", 1)
        values[name] = int(value)
    return values, functions


# RTL

def rtl_defines(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*`define\s+(\w+)\s+(\S+)\s*$", line)
            if not match:
                continue
            name, text = match.groups()
            text = text.replace("_", "")
            sized = re.fullmatch(r"\d+'([hdb])([0-9a-fA-F]+)", text)
            span = re.fullmatch(r"(\d+):(\d+)", text)
            if sized:
                values[name] = int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
            elif span:
                values[name] = (int(span.group(1)), int(span.group(2)))
            elif re.fullmatch(r"\d+", text):
                values[name] = int(text)
    return values


def compare_rtl(doc, expect, rtl, check):
    registers = {reg["name"]: reg for reg in doc["registers"]}
    for name, reg in registers.items():
        check.equal(f"RTL LKB_REG_{name}", reg["offset"], rtl.get(f"LKB_REG_{name}"))
    for name in rtl:
        if name.startswith("LKB_REG_") and name != "LKB_REG_AW" and name[8:] not in registers:
            check.fail(f"RTL {name}: a register decoded by the RTL and missing from the document")
    check.equal("RTL LKB_ID_VALUE", expect.get("LKB_ID_VALUE"), rtl.get("LKB_ID_VALUE"))
    check.equal("RTL LKB_ABORT_THRESH_RESET", expect.get("LKB_ABORT_THRESH_RESET"), rtl.get("LKB_ABORT_THRESH_RESET"))
    check.equal("RTL LKB_ELOG_DEPTH", expect.get("LKB_ELOG_DEPTH"), rtl.get("LKB_ELOG_DEPTH"))

    for field, (high, low) in doc["elog"].items():
        name = "LKB_ELOG_" + ELOG_RTL_NAME.get(field, field)
        seen = rtl.get(name)
        if isinstance(seen, int):
            seen = (seen, seen)
        check.equal(f"RTL {name}", (high, low), seen)
    rtl_elog = {n for n in rtl if re.fullmatch(r"LKB_ELOG_[A-Z]+", n) and isinstance(rtl[n], tuple)}
    rtl_elog |= {"LKB_ELOG_CHAIN"} if "LKB_ELOG_CHAIN" in rtl else set()
    named = {"LKB_ELOG_" + ELOG_RTL_NAME.get(f, f) for f in doc["elog"]}
    for name in sorted(rtl_elog - named):
        check.fail(f"RTL {name}: an error log field missing from the document")

    families = [("LKB_SRC_", "LKB_ASRC_"), ("LKB_ACT_", "LKB_ACT_"), ("LKB_STAT_", "LKB_STAT_"),
                ("LKB_JOB_", "LKB_JOB_")]
    for doc_prefix, rtl_prefix in families:
        doc_names = {n[len(doc_prefix):]: v for n, v in expect.items() if n.startswith(doc_prefix)}
        if doc_prefix == "LKB_JOB_":
            doc_names = {n: v for n, v in doc_names.items() if n in ("MONTMUL", "MODEXP", "RSA_CRT")}
        rtl_names = {n[len(rtl_prefix):]: v for n, v in rtl.items()
                     if n.startswith(rtl_prefix) and isinstance(v, int) and not n.endswith("_W")}
        if doc_prefix == "LKB_JOB_":
            rtl_names = {n: v for n, v in rtl_names.items() if n in ("MONTMUL", "MODEXP", "RSA_CRT")}
        for name in sorted(set(doc_names) | set(rtl_names)):
            check.equal(f"RTL {rtl_prefix}{name}", doc_names.get(name), rtl_names.get(name))

    # The RTL keeps the host bank map in 32-bit words
    for name in ("KEY_BASE", "KEY_STRIDE", "IO_BASE", "IO_STRIDE"):
        seen = rtl.get("LKB_HB_" + name)
        check.equal(f"RTL LKB_HB_{name} (bytes)", expect.get("LKB_HB_" + name), None if seen is None else 4 * seen)
    for name in ("N", "E", "P", "Q", "DP", "DQ", "QINV"):
        check.equal(f"RTL LKB_KEY_OFF_{name}", expect.get("LKB_KEY_OFF_" + name), rtl.get("LKB_KEY_OFF_" + name))
    for name in ("IO_OFF_A", "IO_OFF_B", "IO_OFF_OUT", "IO_OUT_WORDS"):
        check.equal(f"RTL LKB_{name}", expect.get("LKB_" + name), rtl.get("LKB_" + name))


# Table for the bus test

def write_table(path, doc, header):
    lines = ["# generated by scripts/regmap_check.py: R offset access reset name, "
             "F offset mask access register.field, C macro value"]
    for reg in doc["registers"]:
        name = reg["name"]
        offset = header.get("LKB_" + name, reg["offset"])
        lines.append(f"R {offset:02x} {reg['access']} {reg['reset']:08x} {name}")
        prefix = FIELD_PREFIX.get(name, name)
        for field, high, low, access in reg["fields"]:
            macro = f"LKB_{name}_MASK" if field is None else f"LKB_{prefix}_{field}_MASK"
            mask = header.get(macro, field_mask(high, low)) & WORD_MASK
            lines.append(f"F {offset:02x} {mask:08x} {access or reg['access']} {name}.{field or 'VALUE'}")
    for name, value in sorted(header.items()):
        if re.fullmatch(r"[A-Z0-9_]+", name):
            lines.append(f"C {name} {value:016x}")
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--doc", default="doc/interface.rst")
    parser.add_argument("--header", default="sw/lkb_pka_regs.h")
    parser.add_argument("--defs", default="rtl/lkb_defs.vh")
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    parser.add_argument("--table", help="write the table of the bus test here")
    args = parser.parse_args()

    check = Checker()
    doc = parse_document(args.doc, check)
    expect = expected_macros(doc, check)
    header, functions = header_values(args.header, args.cc)

    # Document and header, in both directions
    for name in sorted(set(expect) | set(header)):
        if name.startswith("LKB_HB_KEY(") or name.startswith("LKB_HB_IO("):
            continue
        if name.startswith("LKB_HB_KEY_WORD(") or name.startswith("LKB_HB_IO_WORD("):
            continue
        if name not in header:
            check.fail(f"{name}: in the document, missing from the header")
        elif name not in expect:
            check.fail(f"{name}: in the header, not in the document")
        else:
            check.equal(name, expect[name], header[name])

    # Address helpers of the header against the host bank map
    for macro in functions:
        if macro not in ("LKB_HB_KEY", "LKB_HB_IO", "LKB_HB_KEY_WORD", "LKB_HB_IO_WORD"):
            check.fail(f"{macro}(): a function-like macro this check does not know")
    slots = {"KEY": expect.get("LKB_NUM_KEY_SLOTS", 0), "IO": expect.get("LKB_NUM_IO_SLOTS", 0)}
    for kind, count in slots.items():
        for slot in range(count):
            base = expect.get(f"LKB_HB_{kind}_BASE", 0) + slot * expect.get(f"LKB_HB_{kind}_STRIDE", 0)
            check.equal(f"LKB_HB_{kind}({slot})", base, header.get(f"LKB_HB_{kind}({slot})"))
            check.equal(f"LKB_HB_{kind}_WORD({slot},5)", base + 20, header.get(f"LKB_HB_{kind}_WORD({slot},5)"))

    compare_rtl(doc, expect, rtl_defines(args.defs), check)

    if args.table:
        write_table(args.table, doc, header)

    for error in check.errors:
        print("FAIL: " + error)
    registers = len(doc["registers"])
    fields = sum(len(reg["fields"]) for reg in doc["registers"])
    print(f"regmap: {registers} registers, {fields} register fields, {len(doc['elog'])} error log fields, "
          f"{len(header)} header values; {check.checked} compared, {len(check.errors)} differences")
    return 1 if check.errors or check.checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
