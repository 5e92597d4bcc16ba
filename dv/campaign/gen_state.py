#!/usr/bin/env python3
"""Flip targets and state digest of lkb_top for the recovery campaign.

Reads the design as Yosys elaborates it (write_json after read_slang and proc)
and writes a SystemVerilog module with one entry per state variable of the
DUT, every array element on its own, and a target table for the plan.
"""

import argparse
import json
import re
import sys

# Flip groups, first match wins. The accumulator group is the carry-save state
# of each PE: the product register, the carried high part and lkb_mmpe_acc.
GROUPS = [
    ("residue", r"^u_resid\.|\.u_pe\.u_res\."),
    ("accumulator", r"\.u_pe\.(prod_(sum|carry|par)_reg|hi_(sum|carry|par)_reg|u_acc\.)"),
    ("array", r"^u_mmarray\."),
    ("sequencer", r"^u_seq\."),
]

# State left out of the digest, because a recovered job may differ there and
# the difference cannot reach a result: the error log and its input stage,
# the alarm and retry bookkeeping of lkb_fmgr, the abort and ECC counters,
# cycle counters (the progress count of lkb_fmgr among them) and the host side
# of lkb_regs. The datapath units hold words of the operations in flight,
# which a flush drops and a retry leaves elsewhere (the ring buffer pointers,
# for example), so their state is left out as well, except for what outlives
# an operation: the phase bits, the retirement state, the slot tags and the
# context residues. The monitor makes up for it by converging only at a
# commit after which every operation that was in flight at the flip has
# committed.
EXCLUDE = [
    r"^u_fmgr\.u_elog\.",
    r"^u_fmgr\.g_log_in\[",
    r"^u_fmgr\.(event_|patch_|orig_|fail_count_reg|stage_|log_|wait_reg|stall_reg)",
    r"^u_seq\.(mc0_reg|mc1_reg|cyc_reg)$",
    r"^u_opmem\..*(corr|uncorr|ecc_count)",
    r"^u_regs\.",
    r"^u_mmarray\.",
    r"^u_fadd\.",
    r"^u_resid\.",
]
KEEP = [
    r"\.phase_reg$",
    r"^u_mmarray\.active_count_reg$",
    r"retire",
    r"^u_resid\.u_tags\.",
    r"^u_resid\.ctx_",
]

# State kept only while a condition holds. The chain flush of lkb_fmgr reads
# its dropped chain, end flag and wait count in ST_CHAIN alone and sets all
# three when it enters that state, so elsewhere they are leftovers of the last
# retry of one chain. The exponent reader of lkb_seq issues nothing while it
# is not busy, and its next start writes every register it reads, so a
# rollback that read the rows again leaves only leftovers there.
KEEP_WHILE = [
    (r"^u_fmgr\.drop_(chain|end|wait)_reg$", "lkb_tb_top.dut.u_fmgr.state_reg == lkb_tb_top.dut.u_fmgr.ST_CHAIN"),
    (r"^u_seq\.u_step\.u_exp\.(kind|kind_b|index|index_b|issued|pipe_copy|pipe_sel)_reg$",
     "lkb_tb_top.dut.u_seq.u_step.u_exp.busy"),
]

# Verilator inlines every function into each caller, which makes these case
# tables far too large to compile. The flip task stays inlined, because a
# task that is not may not write the design's variables.
NO_INLINE = "    /*verilator no_inline_task*/"

SCOPE_INDEX = re.compile(r"\[(\d+):(\d+)\]$")


def variables(design):
    top = design["modules"]["lkb_top"]
    found = {}
    for cell_name, cell in top["cells"].items():
        if cell["type"] != "$dff":
            continue
        if not cell_name.startswith("$driver$"):
            sys.exit(f"flop without a driver name: {cell_name}")
        name = cell_name[len("$driver$"):]
        part = SCOPE_INDEX.search(name)
        if part:
            name = name[: part.start()]
        found.setdefault(name, {"width": 0, "depth": 0, "base": 0})
        found[name]["width"] += int(cell["parameters"]["WIDTH"], 2)
    for name, memory in top.get("memories", {}).items():
        if name.startswith("$"):
            continue
        found[name] = {
            "width": memory["width"],
            "depth": memory["size"],
            "base": memory.get("start_offset", 0),
        }
    # A variable split into several flop cells is declared whole
    for name, entry in found.items():
        entry["offset"] = 0
        netname = top["netnames"].get(name)
        if entry["depth"] == 0 and netname is not None:
            entry["width"] = max(entry["width"], len(netname["bits"]))
            entry["offset"] = netname.get("offset", 0)
            if netname.get("upto"):
                sys.exit(f"ascending bit range not handled: {name}")
    macros = sorted(name for name, cell in top["cells"].items() if cell["type"] == "fakeram7_2048x39")
    return found, macros


def group_of(name):
    for group, pattern in GROUPS:
        if re.search(pattern, name):
            return group
    return ""


def kept_while(name):
    for pattern, condition in KEEP_WHILE:
        if re.search(pattern, name):
            return condition
    return ""


def excluded(name):
    if any(re.search(pattern, name) for pattern in KEEP):
        return False
    return any(re.search(pattern, name) for pattern in EXCLUDE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("design")
    parser.add_argument("--sv", required=True)
    parser.add_argument("--targets", required=True)
    args = parser.parse_args()

    with open(args.design) as handle:
        found, macros = variables(json.load(handle))

    entries = []
    for name in sorted(found):
        entry = found[name]
        elements = [None] if entry["depth"] == 0 else list(range(entry["base"], entry["base"] + entry["depth"]))
        for element in elements:
            entries.append((name, element, entry["width"], group_of(name), excluded(name), entry["offset"]))

    out = []
    out.append("// Generated by dv/campaign/gen_state.py from the elaborated lkb_top; do not edit")
    out.append("")
    out.append("module lkb_camp_state;")
    out.append(f"  localparam int NUM_VARS = {len(entries)};")
    out.append(f"  localparam int NUM_MACROS = {len(macros)};")
    out.append("")
    out.append("  function automatic longint unsigned mix(longint unsigned h, longint unsigned v);")
    out.append("    h = (h ^ v) * 64'h9E37_79B9_7F4A_7C15;")
    out.append("    return h ^ (h >> 29);")
    out.append("  endfunction")
    out.append("")
    out.append("  // Hash of one variable, or of one array element")
    out.append("  function automatic longint unsigned var_hash(int id);")
    out.append(NO_INLINE)
    out.append("    case (id)")
    for index, (name, element, width, _, _, offset) in enumerate(entries):
        ref = f"lkb_tb_top.dut.{name}" + ("" if element is None else f"[{element}]")
        if width <= 64:
            value = f"mix(64'd{width}, 64'({ref}))"
        else:
            value = f"64'd{width}"
            for low in range(0, width, 64):
                high = min(low + 64, width) - 1
                value = f"mix({value}, 64'({ref}[{high + offset}:{low + offset}]))"
        out.append(f"      {index}: return {value};")
    out.append("      default: return 0;")
    out.append("    endcase")
    out.append("  endfunction")
    out.append("")
    out.append("  function automatic bit var_kept(int id);")
    out.append(NO_INLINE)
    out.append("    case (id)")
    skipped = [index for index, entry in enumerate(entries) if entry[4]]
    for start in range(0, len(skipped), 16):
        labels = ", ".join(str(index) for index in skipped[start:start + 16])
        out.append(f"      {labels}: return 0;")
    out.append("      default: return 1;")
    out.append("    endcase")
    out.append("  endfunction")
    out.append("")
    out.append("  // State kept only while its condition holds")
    out.append("  function automatic bit kept_now(int id);")
    out.append("    case (id)")
    for index, entry in enumerate(entries):
        condition = kept_while(entry[0])
        if condition and not entry[4]:
            out.append(f"      {index}: return {condition};")
    out.append("      default: return 1;")
    out.append("    endcase")
    out.append("  endfunction")
    out.append("")
    out.append("  function automatic string var_name(int id);")
    out.append(NO_INLINE)
    out.append("    case (id)")
    for index, (name, element, _, _, _, _) in enumerate(entries):
        label = name + ("" if element is None else f"[{element}]")
        out.append(f'      {index}: return "{label}";')
    out.append('      default: return "?";')
    out.append("    endcase")
    out.append("  endfunction")
    out.append("")
    out.append("  // Contents of every SRAM macro model")
    out.append("  function automatic longint unsigned memory_hash();")
    out.append(NO_INLINE)
    out.append("    longint unsigned h = 0;")
    for macro in macros:
        out.append("    for (int row = 0; row < 2048; row++)")
        out.append(f"      h = mix(h, 64'(lkb_tb_top.dut.{macro}.mem[row]));")
    out.append("    return h;")
    out.append("  endfunction")
    out.append("")
    out.append("  // Nonblocking, so that the design's own update in this cycle cannot overtake it")
    out.append("  task automatic flip(int id, int position);")
    out.append("    case (id)")
    for index, (name, element, width, group, _, offset) in enumerate(entries):
        if not group:
            continue
        ref = f"lkb_tb_top.dut.{name}" + ("" if element is None else f"[{element}]")
        if width == 1 and element is None:
            out.append(f"      {index}: {ref} <= !{ref};")
        else:
            where = "position" if offset == 0 else f"position + {offset}"
            out.append(f"      {index}: {ref}[{where}] <= !{ref}[{where}];")
    out.append("      default: ;")
    out.append("    endcase")
    out.append("  endtask")
    out.append("endmodule")
    out.append("")
    with open(args.sv, "w") as handle:
        handle.write("\n".join(out))

    with open(args.targets, "w") as handle:
        handle.write("# id group width name\n")
        for index, (name, element, width, group, _, _) in enumerate(entries):
            if group:
                label = name + ("" if element is None else f"[{element}]")
                handle.write(f"{index} {group} {width} {label}\n")

    counts = {}
    for _, _, width, group, _, _ in entries:
        if group:
            counts[group] = counts.get(group, 0) + width
    summary = ", ".join(f"{group} {bits} bits" for group, bits in sorted(counts.items()))
    print(f"gen_state: {len(entries)} state entries, {len(skipped)} outside the digest, "
          f"{len(macros)} macros; targets: {summary}")


if __name__ == "__main__":
    main()
