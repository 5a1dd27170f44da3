#!/usr/bin/env python3
import json
import math
import sys
from pathlib import Path

SLACKS = [("setup_ws", "WC"), ("setup_tns", "WC"), ("hold_ws", "WC"), ("setup_ws", "BC"), ("hold_ws", "BC")]


def read_json(path, keys):
    data = json.loads(path.read_text())
    return {key: data[key] for key in keys}


def read_corners(path):
    slack = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[0] not in ("setup_ws", "setup_tns", "hold_ws", "hold_tns"):
            raise ValueError(f"{path}: unparsed line '{line}'")
        value = float(fields[2])

        # OpenSTA gives 1e30 for a corner without a timed path, which is no figure at all
        if not math.isfinite(value) or abs(value) >= 1e29:
            raise ValueError(f"{path}: no figure in '{line}'")
        slack[(fields[0], fields[1])] = value
    missing = [f"{kind} {corner}" for kind, corner in SLACKS if (kind, corner) not in slack]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return slack


def unit_row(build, unit):
    logs = build / "logs/asap7" / unit / "base"
    reports = build / "reports/asap7" / unit / "base"
    status = (build / unit / "status").read_text().strip()
    if status != "0":
        raise ValueError(f"flow exited with status {status}")
    final = read_json(logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__core__area",
        "finish__design__instance__utilization",
    ])
    route = read_json(logs / "5_2_route.json", [
        "detailedroute__route__drc_errors",
        "detailedroute__route__wirelength",
    ])
    slack = read_corners(reports / "6_corner_slack.rpt")
    wall, peak_kb = (build / unit / "time.txt").read_text().split()
    drc = int(route["detailedroute__route__drc_errors"])

    # Judged on the values as read, because a slack of -0.04 ps prints as -0.0
    passed = drc == 0 and all(slack[key] >= 0 for key in SLACKS if key[0] != "setup_tns")
    row = [
        unit,
        str(final["finish__design__instance__count__stdcell"]),
        str(final["finish__design__instance__count__macros"]),
        f"{final['finish__design__core__area']:.0f}",
        f"{100 * final['finish__design__instance__utilization']:.1f}",
        *(f"{slack[key]:.1f}" for key in SLACKS),
        str(drc),
        str(route["detailedroute__route__wirelength"]),
        f"{float(wall) / 60:.0f}",
        f"{int(peak_kb) // 1024}",
    ]
    return row, passed


def main():
    build = Path(sys.argv[1])
    header = ["unit", "cells", "macros", "core um2", "util %", "setup WC", "TNS WC", "hold WC",
              "setup BC", "hold BC", "DRC", "wire um", "min", "peak MB"]
    rows = [header]
    failed = []
    for unit in sys.argv[2:]:
        try:
            row, passed = unit_row(build, unit)
        except (OSError, KeyError, ValueError) as error:
            print(f"{unit}: report incomplete ({error})")
            failed.append(unit)
            continue
        rows.append(row)
        if not passed:
            failed.append(unit)
    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    if failed or len(sys.argv) < 3:
        print("PNR FAILED: " + " ".join(failed))
        return 1
    print("PNR PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
