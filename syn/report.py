#!/usr/bin/env python3
"""Summary table of the unit synthesis runs."""

import pathlib
import re
import sys

FLOP_CELL = re.compile(r"^\s*(\d+)\s+\S+\s+(?:ASYNC_)?DFF\w*\s*$", re.M)
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \(", re.M)


def read_run(folder):
    cells_text = (folder / "cells.txt").read_text()
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", cells_text, re.M)
    area = re.findall(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", cells_text)
    flops = sum(int(count) for count in FLOP_CELL.findall(cells_text))
    worst = re.search(r"^worst slack\s+(?:max\s+)?(-?[\d.]+)", (folder / "wns.txt").read_text(), re.M)
    if not cells or not area or not worst:
        raise ValueError(f"{folder}: unparsed cell or timing report")

    # A unit without flops has no path between flops
    flop_text = (folder / "timing_reg.txt").read_text()
    internal = SLACK.search(flop_text)
    if not internal and not flop_text.startswith("No flops"):
        raise ValueError(f"{folder}: unparsed flop-to-flop timing report")
    internal = float(internal.group(1)) if internal else None
    seconds = (folder / "seconds.txt").read_text().strip()
    return int(cells[-1]), flops, float(area[-1]), float(worst.group(1)), internal, seconds


def main():
    root = pathlib.Path(sys.argv[1])
    failed = False
    print(f"{'run':30} {'cells':>9} {'flops':>8} {'area um2':>10} {'slack ps':>9} "
          f"{'flop to flop':>12} {'time s':>7}")
    results = []
    for run in sys.argv[2:]:
        try:
            cells, flops, area, worst, internal, seconds = read_run(root / run)
        except (OSError, ValueError) as error:
            print(f"synth: {run}: {error}")
            failed = True
            continue
        inside = "-" if internal is None else f"{internal:.1f}"
        print(f"{run:30} {cells:9d} {flops:8d} {area:10.1f} {worst:9.1f} {inside:>12} {seconds:>7}")
        results.append((run, worst))

    # Every run must close at the slow corner
    for run, worst in results:
        verdict = "PASS" if worst >= 0 else "MISS"
        print(f"TARGET slack_{run.replace('/', '_')}: measured {worst:.1f} ps (requirement 0) {verdict}")
        failed = failed or worst < 0
    print("synth: FAIL" if failed else "synth: PASS")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
