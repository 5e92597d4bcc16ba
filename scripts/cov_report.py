#!/usr/bin/env python3
"""Merge the coverage databases of a coverage build and report line coverage
per RTL module and the hits of every functional bin."""

import argparse
import collections
import fnmatch
import glob
import os
import subprocess
import sys


def parse_dat(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if not line.startswith("C '"):
                if line.startswith("#") or not line.strip():
                    continue
                raise ValueError(f"{path}:{number}: unparsed line")
            end = line.rindex("'")
            key = line[3:end]
            count = int(line[end + 1:].strip())
            fields = {}
            for item in key.split("\x01"):
                if not item:
                    continue
                name, _, value = item.partition("\x02")
                fields[name] = value
            yield fields, count


def merge(tool, files, out):
    if not files:
        raise SystemExit(f"cov_report: no coverage data for {out}")
    subprocess.run([tool, "--write", out] + files, check=True, stdout=subprocess.DEVNULL)


def read_table(path, width, scope):
    """Tab-separated rows of a notes file; the last column may hold tabs. A
    first column that starts with ci: or full: holds for that run only."""
    rows = []
    if not path:
        return rows
    if not os.path.exists(path):
        raise SystemExit(f"cov_report: notes file {path} is missing")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.rstrip("\n").split("\t", width - 1)
            if len(parts) != width:
                raise SystemExit(f"cov_report: {path}: bad row: {line.strip()}")
            only, colon, rest = parts[0].partition(":")
            if colon and only in ("ci", "full"):
                if only != scope:
                    continue
                parts[0] = rest
            rows.append(parts)
    return rows


def rtl_module(path, rtl):
    """RTL file name of a point, or None for testbench, checker and model code."""
    norm = os.path.normpath(path)
    rtl_abs = os.path.abspath(rtl)
    full = os.path.abspath(norm)
    if os.path.dirname(full) != rtl_abs or not norm.endswith(".v"):
        return None
    return os.path.basename(norm)


def expand_lines(spec):
    """Line numbers of a point's S field, such as 12-15,20."""
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def line_report(merged, rtl, notes_path, out, scope):
    # Points of every instance and every run with the same place are one point
    points = {}
    spans = {}
    for fields, count in parse_dat(merged):
        if fields.get("t") == "covergroup":
            continue
        if not fields.get("page", "").startswith("v_line/"):
            continue
        module = rtl_module(fields.get("f", ""), rtl)
        if module is None:
            continue
        key = (module, int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))
        points[key] = points.get(key, 0) + count
        spans.setdefault(key, set()).update(expand_lines(fields.get("S", "")) or {key[1]})

    sources = {}
    for module in {key[0] for key in points}:
        with open(os.path.join(rtl, module), encoding="utf-8") as handle:
            sources[module] = handle.read().split("\n")

    notes = {}
    for module, line, reason in read_table(notes_path, 3, scope):
        notes[(module, int(line))] = reason

    # A source line is hit when a point that holds it is hit
    line_hit = collections.defaultdict(dict)
    point_totals = collections.defaultdict(lambda: [0, 0])
    missed = []
    for key, count in sorted(points.items()):
        module = key[0]
        point_totals[module][1] += 1
        if count > 0:
            point_totals[module][0] += 1
        else:
            missed.append(key)
        for line in spans[key]:
            line_hit[module][line] = line_hit[module].get(line, False) or count > 0

    all_modules = sorted(os.path.basename(p) for p in glob.glob(os.path.join(rtl, "*.v")))
    lines = ["Line coverage per RTL module: source lines, and points (every branch arm is a point)", ""]
    lines.append(f"{'module':<24} {'lines':>6} {'of':>6} {'percent':>8}   {'points':>6} {'of':>6}")
    sums = [0, 0, 0, 0]
    for module in all_modules:
        hit = sum(1 for v in line_hit.get(module, {}).values() if v)
        total = len(line_hit.get(module, {}))
        phit, ptotal = point_totals.get(module, (0, 0))
        sums = [sums[0] + hit, sums[1] + total, sums[2] + phit, sums[3] + ptotal]
        if total == 0:
            lines.append(f"{module:<24} {hit:>6} {total:>6} {'no lines':>8}")
        else:
            flag = "" if 100.0 * hit / total >= 90.0 else "  below 90%"
            lines.append(f"{module:<24} {hit:>6} {total:>6} {100.0 * hit / total:>7.1f}%   "
                         f"{phit:>6} {ptotal:>6}{flag}")
    lines.append(f"{'all':<24} {sums[0]:>6} {sums[1]:>6} {100.0 * sums[0] / max(sums[1], 1):>7.1f}%   "
                 f"{sums[2]:>6} {sums[3]:>6}")
    lines.append("")
    lines.append("Uncovered points")
    unexplained = 0
    for module, line, column, kind in missed:
        text = sources[module][line - 1].strip() if line <= len(sources[module]) else "?"
        span = sorted(spans[(module, line, column, kind)])
        where = f"{span[0]}-{span[-1]}" if len(span) > 1 else f"{span[0]}"
        reason = notes.get((module, line))
        if reason is None:
            unexplained += 1
            reason = "NO REASON RECORDED"
        lines.append(f"{module}:{line} {kind} (lines {where}): {text}")
        lines.append(f"    {reason}")
    # A reason must name a point that no run reached, in a module that was measured
    missed_places = {(m, l) for m, l, _, _ in missed}
    stale = 0
    for module, line in sorted(notes):
        if (module, line) not in missed_places:
            stale += 1
            state = "covered" if module in point_totals else "in no measured module"
            lines.append(f"STALE REASON for {module}:{line}: the point is {state} or gone")
    lines.append("")
    lines.append(f"{len(missed)} uncovered points, {unexplained} with no reason recorded, "
                 f"{stale} stale reasons")
    with open(os.path.join(out, "lines.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return lines, unexplained + stale


def bin_hits(merged):
    hits = collections.OrderedDict()
    for fields, count in parse_dat(merged):
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h", "")
        # Covergroups of lkb_coverage only, named group.point.bin
        if "lkb_coverage" not in fields.get("page", "") and "cg_" not in name:
            continue
        name = name.split("__vlAnonCG_")[-1]
        hits[name] = hits.get(name, 0) + count
    return hits


def bin_report(groups, notes_path, out, scope):
    # A note names a bin or a pattern of bins, and the first match gives the reason
    notes = read_table(notes_path, 2, scope)
    names = sorted({name for _, hits in groups for name in hits})
    header = f"{'bin':<52}" + "".join(f" {label:>9}" for label, _ in groups) + f" {'total':>9}"
    lines = ["Functional coverage: hits of every bin", "", header]
    holes = []
    for name in names:
        counts = [hits.get(name, 0) for _, hits in groups]
        total = sum(counts)
        row = f"{name:<52}" + "".join(f" {c:>9}" for c in counts) + f" {total:>9}"
        if total == 0:
            row += "  HOLE"
            holes.append(name)
        lines.append(row)
    lines.append("")
    lines.append("Holes")
    unexplained = 0
    for name in holes:
        reason = next((text for pattern, text in notes if fnmatch.fnmatchcase(name, pattern)), None)
        if reason is None:
            unexplained += 1
            reason = "NO REASON RECORDED"
        lines.append(f"{name}: {reason}")
    # Holes grouped by their reason, every hole by name, for the documentation
    grouped = collections.OrderedDict()
    for name in holes:
        reason = next((text for pattern, text in notes if fnmatch.fnmatchcase(name, pattern)),
                      "NO REASON RECORDED")
        grouped.setdefault(reason, []).append(name)
    with open(os.path.join(out, "holes.rst"), "w", encoding="utf-8") as handle:
        for reason, members in grouped.items():
            short = [name.replace("cg_alarm.x_source_phase_flight.", "").replace("_x_", "/")
                     for name in members]
            handle.write(f"- {reason} ({len(members)}): " + ", ".join(f"``{n}``" for n in short) + "\n")
    # A note that gives the reason of no hole is stale: its bins were hit, or are gone
    used = {next((pattern for pattern, _ in notes if fnmatch.fnmatchcase(name, pattern)), None)
            for name in holes}
    stale = 0
    for pattern, _ in notes:
        if pattern not in used:
            stale += 1
            lines.append(f"STALE REASON for {pattern}: it gives the reason of no hole")
    lines.append("")
    lines.append(f"{len(names)} bins, {len(names) - len(holes)} hit, {len(holes)} holes, "
                 f"{unexplained} holes with no reason recorded, {stale} stale reasons")
    with open(os.path.join(out, "bins.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return lines, names, unexplained + stale


def rst_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for row in rows:
        out.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    out.append(rule)
    return out


def rst_tables(groups, out):
    """Crosses as grids for the documentation, hits summed over the runs. The
    job crosses name the operation first, so it is the column."""
    hits = collections.Counter()
    for _, group in groups:
        hits.update(group)

    def grid(cross, rows, columns, row_label):
        table = []
        for row in rows:
            cells = [hits.get(f"{cross}.{column}_x_{row}", 0) for column in columns]
            table.append([row] + cells)
        return rst_table([row_label] + columns, table)

    lines = []
    lines += grid("cg_job.x_op_len", ["words_1", "words_32", "words_33", "words_64", "words_127",
                                      "words_128", "other_odd", "other_even"],
                  ["montmul", "modexp", "rsa_crt"], "Length")
    lines.append("")
    lines += grid("cg_job.x_op_input", ["zero", "one", "n_minus_1", "not_below_n", "other"],
                  ["montmul", "modexp", "rsa_crt"], "Input")
    lines.append("")
    lines += grid("cg_exp.x_op_elen", ["shorter", "same", "past_1_to_63", "past_64", "past_over_64"],
                  ["modexp", "rsa_crt"], "Exponent")
    lines.append("")
    phases = ["precompute", "exponentiation", "garner", "verification", "retry"]
    sources = ["pe_csa", "pe_reg", "pe_qadd", "pe_pass", "ring", "feed", "fixbus", "fadd", "res_mul",
               "res_tag", "res_ctx", "seq", "ecc", "arr_ctl", "verify"]
    table = []
    for source in sources:
        cells = []
        for phase in phases:
            one = hits.get(f"cg_alarm.x_source_phase_flight.{source}_x_{phase}_x_one", 0)
            two = hits.get(f"cg_alarm.x_source_phase_flight.{source}_x_{phase}_x_two", 0)
            cells.append(f"{one}/{two}")
        table.append([source] + cells)
    lines += rst_table(["Source"] + phases, table)
    lines.append("")
    rest = [name for name in sorted(hits) if name.split(".")[0] in
            ("cg_crt", "cg_retired", "cg_queue", "cg_event", "cg_first") and ".cp_" in name
            or ".x_kind_during." in name or ".x_after_port." in name]
    lines += rst_table(["Bin", "Hits"], [[name, hits[name]] for name in rest])
    with open(os.path.join(out, "tables.rst"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def module_table(report_lines, out):
    rows = []
    for line in report_lines:
        parts = line.split()
        if len(parts) >= 6 and parts[0].endswith(".v") and parts[3].endswith("%"):
            rows.append([parts[0], parts[1], parts[2], parts[3], parts[4], parts[5]])
    table = rst_table(["Module", "Lines hit", "Lines", "Percent", "Points hit", "Points"], rows)
    with open(os.path.join(out, "modules.rst"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(table) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--build", required=True, help="coverage build folder")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--lines", help="reasons for uncovered lines: module, line, reason")
    parser.add_argument("--bins", help="reasons for holes: bin, reason")
    parser.add_argument("--scope", choices=("ci", "full"), default="ci",
                        help="which run is reported, for notes that hold for one run only")
    args = parser.parse_args()

    out = os.path.join(args.build, "report")
    os.makedirs(out, exist_ok=True)
    data = sorted(glob.glob(os.path.join(args.build, "**", "covdata", "*.dat"), recursive=True))
    merged = os.path.join(out, "merged.dat")
    merge(args.tool, data, merged)

    # Functional bins per top-level model, so that the report shows which runs reach them
    groups = []
    for label, folder in (("reduced", "top-reduced"), ("full", "top-full")):
        files = sorted(glob.glob(os.path.join(args.build, folder, "covdata", "*.dat")))
        if files:
            part = os.path.join(out, f"{folder}.dat")
            merge(args.tool, files, part)
            groups.append((label, bin_hits(part)))
        else:
            groups.append((label, {}))

    lines, bad_lines = line_report(merged, args.rtl, args.lines, out, args.scope)
    bins, names, bad_bins = bin_report(groups, args.bins, out, args.scope)
    rst_tables(groups, out)
    module_table(lines, out)
    if not names:
        raise SystemExit("cov_report: the top-level runs wrote no functional bins")
    print(f"coverage data: {len(data)} runs merged into {merged}")
    print("\n".join(line for line in lines if not line.startswith("    ")))
    print("\n".join(bins))
    print(f"reports in {out}/lines.txt and {out}/bins.txt")

    # Every uncovered point and every hole has a current reason, or the report fails
    if bad_lines or bad_bins:
        print(f"cov_report: {bad_lines} uncovered points without a reason or stale line reasons, "
              f"{bad_bins} holes without a reason or stale bin reasons")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
