#!/usr/bin/env python3
"""Summary table of the unit synthesis runs."""

import pathlib
import re
import sys


def read_unit(folder):
    cells_text = (folder / "cells.txt").read_text()
    wns_text = (folder / "wns.txt").read_text()
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", cells_text, re.M)
    if not cells:
        cells = re.findall(r"Number of cells:\s+(\d+)", cells_text)
    area = re.findall(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", cells_text)
    wns = re.search(r"^worst slack\s+(?:max\s+)?(-?[\d.]+)", wns_text, re.M)
    if not cells or not area or not wns:
        raise ValueError(f"{folder}: unparsed synthesis or timing report")
    return int(cells[-1]), float(area[-1]), float(wns.group(1))


def main():
    root = pathlib.Path(sys.argv[1])
    failed = False
    print(f"{'size':8} {'unit':16} {'cells':>10} {'area um2':>12} {'slack ps':>9}")
    for size in ("full", "layout"):
        for folder in sorted((root / size).glob("*")):
            try:
                cells, area, wns = read_unit(folder)
            except (OSError, ValueError) as error:
                print(f"synth: {error}")
                failed = True
                continue
            print(f"{size:8} {folder.name:16} {cells:10d} {area:12.1f} {wns:9.1f}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
