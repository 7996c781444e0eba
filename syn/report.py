#!/usr/bin/env python3
"""Summary table of the unit synthesis runs."""

import pathlib
import re
import sys

FLOP_CELL = re.compile(r"^\s*(\d+)\s+\S+\s+(?:ASYNC_)?DFF\w*\s*$", re.M)


def read_run(folder):
    cells_text = (folder / "cells.txt").read_text()
    wns_text = (folder / "wns.txt").read_text()
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", cells_text, re.M)
    area = re.findall(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", cells_text)
    boxes = re.findall(r"^\s*(\d+)\s+\S+\s+\S*czf_ram_1r1w\S*\s*$", cells_text, re.M)
    flops = sum(int(count) for count in FLOP_CELL.findall(cells_text))
    if not cells or not area:
        raise ValueError(f"{folder}: unparsed cell statistics")
    if wns_text.startswith("not timed"):
        slack = None
    else:
        match = re.search(r"^worst slack\s+(?:max\s+)?(-?[\d.]+)", wns_text, re.M)
        if not match:
            raise ValueError(f"{folder}: unparsed timing report")
        slack = float(match.group(1))
    internal = None
    if slack is not None:
        match = re.search(r"^\s*(-?[\d.]+)\s+slack \(", (folder / "timing_reg.txt").read_text(), re.M)
        internal = float(match.group(1)) if match else None
    seconds = (folder / "seconds.txt").read_text().strip()
    return int(cells[-1]), flops, sum(int(box) for box in boxes), float(area[-1]), slack, internal, seconds


def main():
    root = pathlib.Path(sys.argv[1])
    failed = False
    print(f"{'run':30} {'cells':>9} {'flops':>8} {'RAMs':>5} {'area um2':>10} "
          f"{'slack ps':>9} {'flop to flop':>12} {'time s':>7}")
    results = []
    for run in sys.argv[2:]:
        try:
            cells, flops, boxes, area, slack, internal, seconds = read_run(root / run)
        except (OSError, ValueError) as error:
            print(f"synth: {run}: {error}")
            failed = True
            continue
        shown = "-" if slack is None else f"{slack:.1f}"
        inside = "-" if internal is None else f"{internal:.1f}"
        print(f"{run:30} {cells:9d} {flops:8d} {boxes:5d} {area:10.1f} {shown:>9} {inside:>12} "
              f"{seconds:>7}")
        results.append((run, slack))

    # Every timed run must close at the slow corner
    for run, slack in results:
        if slack is None:
            print(f"synth: {run} not timed, RAM wrapper black-boxed for the cell count")
            continue
        verdict = "PASS" if slack >= 0 else "MISS"
        name = run.replace("/", "_")
        print(f"TARGET slack_{name}: measured {slack:.1f} ps (requirement 0) {verdict}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
