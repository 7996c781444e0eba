#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import sys
from collections import defaultdict

FIELD = "\x01"
VALUE = "\x02"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: FAIL {message}")
    return 1


def parse_data(path):
    points = []
    errors = []
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("# SystemC::Coverage"):
                continue
            match = POINT_LINE.match(text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for field in match.group(1).split(FIELD):
                if not field:
                    continue
                if VALUE not in field:
                    errors.append(f"{path}:{number}: unparsed field {field!r}")
                    continue
                key, value = field.split(VALUE, 1)
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    errors.append(f"{path}:{number}: point without '{key}'")
            points.append((fields, int(match.group(2))))
    return points, errors


def source_path(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


# Name a cover point by its label and the generate indices below the bind instance
def point_name(fields):
    hierarchy = fields.get("h", "").split(".")
    indices = []
    if "u_cover" in hierarchy:
        for part in hierarchy[hierarchy.index("u_cover") + 1:]:
            indices += re.findall(r"(?:\[|__BRA__)(\d+|\*)(?:\]|__KET__)", part)
    return fields["o"] + "".join(f"[{index}]" for index in indices)


# Expand the point table. A fourth column marks a point known not to be hit, with its reason.
def read_points(path):
    expected = []
    known = {}
    errors = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.rstrip("\n").split("\t")
            if columns[0] == "name":
                continue
            if len(columns) not in (3, 4) or (len(columns) == 4 and not columns[3].strip()):
                errors.append(f"{path}:{number}: expected name, range, description and an optional reason")
                continue
            name, span = columns[0], columns[1]
            if span == "-":
                names = [name]
            else:
                match = re.fullmatch(r"(\d+)-(\d+)", span)
                if not match:
                    errors.append(f"{path}:{number}: bad range {span!r}")
                    continue
                names = [f"{name}[{index}]" for index in range(int(match.group(1)), int(match.group(2)) + 1)]
            expected += names
            if len(columns) == 4:
                for item in names:
                    known[item] = columns[3]
    return expected, known, errors


def read_exclusions(path, root):
    exclusions = []
    errors = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.rstrip("\n").split("\t")
            if columns[0] == "file":
                continue
            if len(columns) != 5 or not columns[4].strip():
                errors.append(f"{path}:{number}: expected file, line, kind, text and a reason")
                continue
            file_name, line, kind, snippet, _ = columns
            kind, _, arm = kind.partition("/")
            if kind not in ("line", "branch", "both"):
                errors.append(f"{path}:{number}: kind must be line, branch or both, optionally with /arm")
                continue
            # Check that the line still holds the text, so a moved line is not excluded by accident
            try:
                with open(os.path.join(root, file_name)) as source:
                    lines = source.read().split("\n")
            except OSError:
                errors.append(f"{path}:{number}: {file_name} not found")
                continue
            if not line.isdigit() or int(line) > len(lines) or snippet not in lines[int(line) - 1]:
                errors.append(f"{path}:{number}: {file_name}:{line} no longer holds {snippet!r}")
                continue
            exclusions.append((file_name, int(line), kind, arm, number))
    return exclusions, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--uncovered")
    args = parser.parse_args()
    root = os.getcwd()

    # Read the inputs
    for path in (args.data, args.exclusions, args.points):
        if not os.path.isfile(path):
            return fail(f"{path} is missing")
    print(f"coverage: reading {args.data}")
    points, errors = parse_data(args.data)
    expected, known, point_errors = read_points(args.points)
    exclusions, exclusion_errors = read_exclusions(args.exclusions, root)
    errors += point_errors + exclusion_errors
    if not points:
        errors.append(f"{args.data} holds no coverage points")

    # Sum the counts of each source point over instances and runs
    counts = {"line": defaultdict(int), "branch": defaultdict(int)}
    user = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind == "user":
            user[point_name(fields)] += count
        elif kind in counts:
            path = source_path(fields["f"], root)
            if path.startswith("rtl" + os.sep):
                counts[kind][(path, int(fields["l"]), fields.get("n", ""), fields["o"])] += count
        else:
            errors.append(f"point of unknown type {kind!r} in {fields.get('f')}:{fields.get('l')}")

    # Drop the excluded points
    excluded = {"line": 0, "branch": 0}
    used = set()
    for kind in counts:
        for key in list(counts[kind]):
            for file_name, line, exclusion_kind, arm, number in exclusions:
                if key[0] == file_name and key[1] == line and exclusion_kind in (kind, "both") and arm in ("", key[3]):
                    del counts[kind][key]
                    excluded[kind] += 1
                    used.add(number)
                    break
    for file_name, line, _, _, number in exclusions:
        if number not in used:
            errors.append(f"{args.exclusions}:{number}: {file_name}:{line} matches no coverage point")

    # Report each file
    print(f"{'file':42} {'lines':>14} {'branches':>14}")
    files = sorted({key[0] for kind in counts for key in counts[kind]})
    for path in files:
        row = []
        for kind in ("line", "branch"):
            keys = [key for key in counts[kind] if key[0] == path]
            hit = sum(1 for key in keys if counts[kind][key] > 0)
            row.append(f"{hit:5}/{len(keys):5}" + (f" {100.0 * hit / len(keys):5.1f}%" if keys else "       "))
        print(f"{path:42} {row[0]:>14} {row[1]:>14}")

    # Report the totals
    status = 0
    for kind, label in (("line", "Line"), ("branch", "Branch")):
        total = len(counts[kind])
        hit = sum(1 for value in counts[kind].values() if value > 0)
        percent = 100.0 * hit / total if total else 0.0
        print(f"coverage: {label} {hit}/{total} = {percent:.2f}% ({excluded[kind]} excluded), minimum {args.minimum:g}%")
        if total == 0 or percent < args.minimum:
            status = fail(f"{label.lower()} coverage {percent:.2f}% is below {args.minimum:g}%")

    # Report the named cover points
    print(f"coverage: {len(expected)} named cover points")
    missing = []
    listed = []
    for name in expected:
        count = user.get(name)
        if count is None:
            print(f"  {name:40} not built")
            missing.append(name)
        elif count == 0 and name in known:
            print(f"  {name:40} 0, not hit, known issue: {known[name]}")
            listed.append(name)
        else:
            print(f"  {name:40} {count}")
            if count == 0:
                missing.append(name)
            elif name in known:
                print(f"  {'':40} hit although listed as a known issue")
    for name in sorted(set(user) - set(expected)):
        errors.append(f"cover point {name} is not in {args.points}")
    if missing:
        status = fail(f"{len(missing)} named cover points not hit: {' '.join(missing[:20])}")
    if listed:
        print(f"coverage: cover point target not met, {len(listed)} points not hit and listed as known issues: "
              f"{' '.join(listed)}")

    # Write the unreached points for the next round of tests
    if args.uncovered:
        with open(args.uncovered, "w") as listing:
            for kind in ("line", "branch"):
                for key in sorted(counts[kind]):
                    if counts[kind][key] == 0:
                        listing.write(f"{kind}\t{key[0]}:{key[1]}\t{key[3]}\n")
        print(f"coverage: unreached lines and branches listed in {args.uncovered}")

    for error in errors:
        print(f"coverage: {error}")
    if errors:
        status = fail(f"{len(errors)} errors in the inputs")
    if status == 0 and listed:
        print("coverage: figures met and every other point hit, with the known issues above")
    elif status == 0:
        print("coverage: passed")
    return status


if __name__ == "__main__":
    sys.exit(main())
