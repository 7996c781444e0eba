#!/usr/bin/env python3
"""Check of the finished layouts."""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)$", re.M)
COUNT_LINE = re.compile(r"^(unrouted|macros) (\d+)$", re.M)


def read_json(path):
    # ORFS writes a key twice when a stage reports it twice, so keep the last one
    pairs = json.loads(path.read_text(), object_pairs_hook=lambda items: items)
    return dict(pairs)


def metric(values, key, path):
    if key not in values:
        raise ValueError(f"{path}: no {key}")
    return values[key]


def check_unit(work, unit):
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"

    # Read the router's violation count and the final cell count
    route = read_json(logs / "5_2_route.json")
    violations = int(metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json"))
    final = read_json(logs / "6_report.json")
    cells = int(metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json"))

    # Read the slack of each corner and the unrouted nets
    text = (reports / "6_czf_corners.rpt").read_text()
    slacks = {name: (float(setup), float(hold)) for name, setup, hold in CORNER_LINE.findall(text)}
    counts = {name: int(value) for name, value in COUNT_LINE.findall(text)}
    for corner in CORNERS:
        if corner not in slacks:
            raise ValueError(f"{reports / '6_czf_corners.rpt'}: no corner {corner}")
    for name in ("unrouted", "macros"):
        if name not in counts:
            raise ValueError(f"{reports / '6_czf_corners.rpt'}: no {name} count")

    failures = []
    if counts["unrouted"]:
        failures.append(f"{counts['unrouted']} unrouted nets")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for corner in CORNERS:
        setup, hold = slacks[corner]
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps at {corner}")
    row = (f"{unit:24} {cells:7d} {counts['macros']:6d} "
           + " ".join(f"{slacks[c][0]:8.1f} {slacks[c][1]:7.1f}" for c in CORNERS)
           + f" {violations:5d} {counts['unrouted']:8d}")
    return row, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"{'unit':24} {'cells':>7} {'macros':>6} {'WC setup':>8} {'WC hold':>7} "
          f"{'BC setup':>8} {'BC hold':>7} {'DRC':>5} {'unrouted':>8}")
    failed = False
    for unit in args.units:
        try:
            row, failures = check_unit(args.work, unit)
        except (OSError, ValueError, json.JSONDecodeError) as error:
            print(f"pnr: {unit}: missing or unparsed report: {error}")
            failed = True
            continue
        print(row)
        for failure in failures:
            print(f"pnr: {unit}: {failure}")
        failed = failed or bool(failures)
    print("pnr: FAIL" if failed else "pnr: PASS")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
