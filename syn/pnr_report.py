#!/usr/bin/env python3
"""Print the routed figures of each laid-out unit and fail on a missing report or a failed check."""

import json
import pathlib
import sys

SUMMARY_KEYS = ["setup_wc", "hold_wc", "setup_bc", "hold_bc", "reset_recovery_wc", "reset_removal_bc",
                "unrouted_nets"]


def read_summary(path):
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2:
            values[fields[0]] = fields[1]
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ValueError(f"{path}: no line for {', '.join(missing)}")
    return values


def read_metric(path, key):
    data = json.loads(path.read_text())
    if key not in data:
        raise ValueError(f"{path}: no metric {key}")
    return data[key]


def unit_row(out, unit):
    logs = out / "logs" / "asap7" / unit / "base"
    reports = out / "reports" / "asap7" / unit / "base"
    finish = logs / "6_report.json"
    route = logs / "5_2_route.json"
    summary = read_summary(reports / "route_summary.txt")
    row = {
        "unit": unit,
        "stdcells": int(read_metric(finish, "finish__design__instance__count__stdcell")),
        "macros": int(read_metric(finish, "finish__design__instance__count__macros")),
        "area": float(read_metric(finish, "finish__design__instance__area")),
        "util": 100.0 * float(read_metric(finish, "finish__design__instance__utilization")),
        "drc": int(read_metric(route, "detailedroute__route__drc_errors")),
    }
    for key in SUMMARY_KEYS:
        row[key] = float(summary[key])
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py FLOW_OUTPUT_DIR UNIT [UNIT ...]")
    out = pathlib.Path(sys.argv[1])
    failed = []
    print(f"{'unit':<24} {'stdcells':>8} {'macros':>6} {'area um2':>10} {'util %':>6} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'recov WC':>9} {'remov BC':>9} "
          f"{'DRC':>4} {'open':>4}")
    for unit in sys.argv[2:]:
        try:
            row = unit_row(out, unit)
        except (OSError, ValueError) as error:
            print(f"{unit:<24} error: {error}")
            failed.append(unit)
            continue
        print(f"{unit:<24} {row['stdcells']:>8} {row['macros']:>6} {row['area']:>10.1f} {row['util']:>6.1f} "
              f"{row['setup_wc']:>9.1f} {row['hold_wc']:>8.1f} {row['setup_bc']:>9.1f} "
              f"{row['hold_bc']:>8.1f} {row['reset_recovery_wc']:>9.1f} {row['reset_removal_bc']:>9.1f} "
              f"{row['drc']:>4} {int(row['unrouted_nets']):>4}")
        slacks = [row[key] for key in ("setup_wc", "hold_wc", "setup_bc", "hold_bc",
                                       "reset_recovery_wc", "reset_removal_bc")]
        if min(slacks) < 0 or row["drc"] or row["unrouted_nets"]:
            failed.append(unit)
    if failed:
        print(f"failed: {' '.join(failed)}")
        return 1
    print("every unit routed with no violation")
    return 0


if __name__ == "__main__":
    sys.exit(main())
