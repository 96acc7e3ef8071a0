#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from merged Verilator data."""

import argparse
import collections
import os
import pathlib
import re
import sys

FIELD_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
BRANCH_ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = POINT_LINE.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split(FIELD_SEPARATOR):
                if VALUE_SEPARATOR in item:
                    key, value = item.split(VALUE_SEPARATOR, 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def point_lines(point):
    line = int(point["l"])
    span = SPAN.match(point.get("S", ""))
    if not span:
        return [line]
    first = int(span.group(1))
    last = int(span.group(2) or first)
    return list(range(first, last + 1))


EXCLUSION_LINE = re.compile(r'^(\S+)\s+(?:(\*)|\+(\d+)\s+"([^"]+)")\s+(\S.*)$')


def normalized(text):
    return " ".join(text.split())


def anchor_span(file, anchor, count, where):
    """First and last line of COUNT lines that start at the one line reading ANCHOR."""
    try:
        lines = pathlib.Path(file).read_text(encoding="utf-8").splitlines()
    except OSError as error:
        sys.exit(f"{where}: cannot read {file}: {error.strerror}")
    matches = [number for number, text in enumerate(lines, start=1)
               if normalized(text) == normalized(anchor)]
    if len(matches) != 1:
        found = ", ".join(str(number) for number in matches) or "none"
        sys.exit(f"{where}: anchor \"{anchor}\" must match exactly one line (found: {found})")
    first = matches[0]
    last = first + count - 1
    if count < 1 or last > len(lines):
        sys.exit(f"{where}: {count} lines from line {first} run past the end of the file")
    return first, last


def read_exclusions(path, root):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION_LINE.match(text)
            if not match:
                sys.exit(f"{path}:{number}: expected 'FILE +COUNT \"FIRST LINE\" REASON' "
                         "or 'FILE * REASON'")
            name, whole, count, anchor = match.group(1, 2, 3, 4)
            file = str((root / name).resolve())
            if whole:
                first, last = 1, sys.maxsize
                where = f"{name} *"
            else:
                first, last = anchor_span(file, anchor, int(count), f"{path}:{number}")
                where = f"{name} {first}-{last}"
            exclusions.append({"file": file, "first": first, "last": last, "where": where,
                               "used": False})
    return exclusions


def excluded(exclusions, file, line):
    for exclusion in exclusions:
        if exclusion["file"] == file and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] = True
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--root", required=True, help="project root")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", nargs="+", required=True,
                        help="folders of rtl/ that must each have lines and branches")
    parser.add_argument("--split", nargs="*", default=[], metavar="FOLDER=TOP",
                        help="name each unit of rtl/FOLDER FOLDER/INSTANCE after the instance "
                        "under the module TOP that holds it")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    parser.add_argument("--cover-points", help="cover points that the tests must hit")
    parser.add_argument("--logs", nargs="*", default=[], help="test logs with GMB-COVER lines")
    arguments = parser.parse_args()

    for name in [arguments.data, arguments.exclusions, arguments.cover_points, *arguments.logs]:
        if name and not pathlib.Path(name).is_file():
            sys.exit(f"missing input: {name}")

    root = pathlib.Path(arguments.root).resolve()
    rtl = root / "rtl"
    exclusions = read_exclusions(arguments.exclusions, root)

    points = read_points(arguments.data)

    # A block whose units share one folder is split by instance. The top's
    # path is the longest one that every point of the folder lies under, since
    # the top itself may have no counter, and the next level names the unit.
    splits = {}
    for item in arguments.split:
        folder, _, top = item.partition("=")
        paths = [point.get("h", "").split(".") for point in points
                 if str(pathlib.Path(point["f"]).resolve()).startswith(str(rtl / folder) + "/")]
        common = os.path.commonprefix(paths) if paths else []
        if not common:
            sys.exit(f"--split {item}: no instance of {top} holds the points of rtl/{folder}")
        splits[folder] = ".".join(common)

    def unit_of(file, hierarchy):
        folder = pathlib.Path(file).relative_to(rtl).parts[0]
        if folder not in splits:
            return folder
        below = hierarchy[len(splits[folder]):].lstrip(".").split(".")[0]
        if not hierarchy.startswith(splits[folder]) or not below:
            return f"{folder}/top"
        # u_us_buffer and u_ds_buffer are both the buffer. Verilator writes a
        # counter that it shares between the two as u_*s_buffer.
        name = re.sub(r"^(u_)?((us|ds|\*s)_)?", "", below)
        return f"{folder}/{name}"

    # Lines and branches of the RTL, merged over builds and instances
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    for point in points:
        file = str(pathlib.Path(point["f"]).resolve())
        if not file.startswith(str(rtl) + "/"):
            continue
        unit = unit_of(file, point.get("h", ""))
        # Case items and else-if arms come as line points, and they are branches too
        arm = re.sub(r"S[0-9-]+$", "", point.get("o", ""))
        if point.get("t") == "branch" or arm in BRANCH_ARMS:
            line = int(point["l"])
            if excluded(exclusions, file, line):
                continue
            key = (unit, file, line, point.get("n", ""), point.get("o", ""))
            branch_hits[key] += point["count"]
        for line in point_lines(point):
            if excluded(exclusions, file, line):
                continue
            line_hits[(unit, file, line)] += point["count"]

    # Sums per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (unit, *_), count in line_hits.items():
        units[unit][0] += 1
        units[unit][1] += count > 0
    for (unit, *_), count in branch_hits.items():
        units[unit][2] += 1
        units[unit][3] += count > 0

    # A unit without counters means a missing build or file list, never 100%
    empty = [unit for unit in arguments.units if units[unit][0] == 0 or units[unit][2] == 0]

    total = [sum(values[index] for values in units.values()) for index in range(4)]
    # The target is judged on the total, and a unit below it is marked
    print(f"{'unit':<14}{'lines':>16}{'%':>8}{'branches':>16}{'%':>8}")
    for unit in sorted(set(units) | set(arguments.units)) + ["total"]:
        lines, lines_hit, branches, branches_hit = total if unit == "total" else units[unit]
        below = min(percent(lines_hit, lines), percent(branches_hit, branches)) < arguments.target
        print(f"{unit:<14}{lines_hit:>7} of {lines:<6}{percent(lines_hit, lines):>7.1f}"
              f"{branches_hit:>7} of {branches:<6}{percent(branches_hit, branches):>7.1f}"
              f"{'  below target' if below else ''}")

    if arguments.uncovered:
        with open(arguments.uncovered, "w", encoding="utf-8") as listing:
            for unit, file, line in sorted(key for key, count in line_hits.items() if count == 0):
                listing.write(f"line   {unit} {pathlib.Path(file).relative_to(root)}:{line}\n")
            for unit, file, line, column, comment in sorted(
                    key for key, count in branch_hits.items() if count == 0):
                listing.write(f"branch {unit} {pathlib.Path(file).relative_to(root)}:{line}:{column} {comment}\n")

    print()
    for exclusion in exclusions:
        state = "excluded" if exclusion["used"] else "matches no coverage point"
        print(f"exclusion {exclusion['where']}: {state}")
    stale = [exclusion["where"] for exclusion in exclusions if not exclusion["used"]]

    # Named cover points of the test plan, summed over every run
    missing = []
    if arguments.cover_points:
        hits = collections.defaultdict(int)
        for log in arguments.logs:
            with open(log, encoding="utf-8", errors="replace") as text:
                for row in text:
                    fields = row.split()
                    if len(fields) >= 3 and fields[0] == "GMB-COVER" and fields[-1].isdigit():
                        # Verilator pads the shorter string of a conditional with
                        # blanks, so the name is joined back without them.
                        hits["".join(fields[1:-1])] += int(fields[-1])
        with open(arguments.cover_points, encoding="utf-8") as listing:
            names = [row.strip() for row in listing if row.strip() and not row.startswith("#")]
        print()
        print(f"{'cover point':<36}{'hits':>10}")
        for name in names:
            print(f"{name:<36}{hits[name]:>10}")
            if hits[name] == 0:
                missing.append(name)
        print(f"{len(names) - len(missing)} of {len(names)} cover points hit")

    reached = (percent(total[1], total[0]) >= arguments.target
               and percent(total[3], total[2]) >= arguments.target)
    for unit in empty:
        print(f"unit {unit}: no line or no branch counters")
    passed = reached and not stale and not missing and not empty
    print(f"COVERAGE {'PASSED' if passed else 'FAILED'}: target {arguments.target:.0f}% "
          f"of lines and branches, every cover point hit")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
