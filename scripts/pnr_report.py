#!/usr/bin/env python3
"""Print and check the layout figures of make pnr: slack per corner, DRC, routing, area, power."""
import re
import sys
from pathlib import Path

DESIGN = "lkb_mmpe"


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_report.py WORK")
    work = Path(sys.argv[1])
    reports = work / "reports" / "asap7" / DESIGN / "base"
    logs = work / "logs" / "asap7" / DESIGN / "base"

    corners_file = reports / "pnr_corners.txt"
    if not corners_file.is_file():
        fail(f"missing {corners_file.name}")

    timing = {}
    power = {}
    area = None
    unrouted = None
    parasitics = None
    for line in corners_file.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        try:
            if key == "timing" and len(fields) == 7:
                corner, check = fields[1], fields[2]
                timing[(corner, check)] = (float(fields[3]), float(fields[4]), int(fields[5]), int(fields[6]))
            elif key == "power" and len(fields) == 3:
                power[fields[1]] = float(fields[2])
            elif key == "area" and len(fields) == 4:
                area = (float(fields[1]), float(fields[2]), int(fields[3]))
            elif key == "unrouted" and len(fields) == 2:
                unrouted = int(fields[1])
            elif key == "parasitics" and len(fields) == 2:
                parasitics = fields[1]
            elif key == "stage" and len(fields) == 2:
                pass
            else:
                fail(f"cannot parse: {line}")
        except ValueError:
            fail(f"cannot parse: {line}")

    corners = sorted({corner for corner, _ in timing})
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                fail(f"no {check} timing at corner {corner}")
        if corner not in power:
            fail(f"no power at corner {corner}")
    if area is None or unrouted is None or parasitics is None:
        fail("area, routing or parasitics line missing")

    # Router violations: the last count the detailed router printed
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        fail(f"missing {route_log.name}")
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text(errors="replace"))
    if not counts:
        fail("no violation count in the routing log")
    drc = int(counts[-1])

    ok = True
    print(f"Layout of {DESIGN} at 480 MHz, parasitics {parasitics}")
    print(f"{'corner':<7}{'check':<7}{'worst ps':>10}{'total ps':>12}{'failing':>9}{'endpoints':>11}")
    for corner in corners:
        for check in ("setup", "hold"):
            worst, total, failing, endpoints = timing[(corner, check)]
            print(f"{corner:<7}{check:<7}{worst:>10.1f}{total:>12.1f}{failing:>9d}{endpoints:>11d}")
            if worst < 0:
                ok = False
    cell_area, core_area, cells = area
    print(f"cells {cells}, cell area {cell_area:.1f} um2, core {core_area:.1f} um2, "
          f"utilization {100.0 * cell_area / core_area:.1f}%")
    for corner in corners:
        print(f"power {corner}: {power[corner] * 1e3:.2f} mW")
    print(f"router violations {drc}, unrouted nets {unrouted}")
    if drc or unrouted:
        ok = False
    print("pnr: PASS" if ok else "pnr: FAIL")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
