#!/usr/bin/env python3
"""Print the timing of each synthesized block and fail on a missing figure or a negative slack."""

import pathlib
import re
import sys

FIGURES = {
    "cells": r"^cells\s+(\d+)",
    "flops": r"^flops\s+(\d+)",
    "macros": r"^macros\s+(\d+)",
    "setup_wc": r"^setup wns\s+(-?[\d.]+) ps \(WC, buffered\)",
    "failing_wc": r"^failing\s+(\d+) endpoints in \d+ groups \(WC, buffered\)",
    "hold_bc": r"^hold wns\s+(-?[\d.]+) ps \(BC, buffered\)",
}


def read_block(out, block):
    path = out / "reports" / "asap7" / block / "base" / "synth_summary.txt"
    text = path.read_text()
    row = {}
    for key, pattern in FIGURES.items():
        match = re.search(pattern, text, flags=re.M)
        if not match:
            raise ValueError(f"{path}: no line for {key}")
        row[key] = float(match.group(1))
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: synth_report.py FLOW_OUTPUT_DIR BLOCK [BLOCK ...]")
    out = pathlib.Path(sys.argv[1])
    failed = []
    print(f"{'block':<28} {'cells':>8} {'flops':>7} {'macros':>6} {'setup WC':>9} {'failing':>7} {'hold BC':>8}")
    for block in sys.argv[2:]:
        try:
            row = read_block(out, block)
        except (OSError, ValueError) as error:
            print(f"{block:<28} error: {error}")
            failed.append(block)
            continue
        print(f"{block:<28} {int(row['cells']):>8} {int(row['flops']):>7} {int(row['macros']):>6} "
              f"{row['setup_wc']:>9.1f} {int(row['failing_wc']):>7} {row['hold_bc']:>8.1f}")
        if row["setup_wc"] < 0 or row["hold_bc"] < 0 or row["failing_wc"]:
            failed.append(block)
    print("slack after the resizer's buffering, no wire load, ideal clock")
    if failed:
        print(f"failed: {' '.join(failed)}")
        return 1
    print("every block meets the clock")
    return 0


if __name__ == "__main__":
    sys.exit(main())
