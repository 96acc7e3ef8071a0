#!/usr/bin/env python3
"""Sign-off table of the unit layouts under build/pnr."""

import argparse
import re
import sys
from pathlib import Path

FIELDS = ["cells", "macros", "area", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "unrouted"]
INTEGER_FIELDS = {"cells", "macros", "unrouted"}
SIGNOFF_LINE = re.compile(r"^(\w+)\s+(-?\d+(?:\.\d+)?)$")
DRC_VIOLATION = re.compile(r"^\s*violation type:", re.IGNORECASE)


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SIGNOFF_LINE.match(line.strip())
        if not match or match.group(1) not in FIELDS:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        name, value = match.groups()
        figures[name] = int(value) if name in INTEGER_FIELDS else float(value)
    missing = [name for name in FIELDS if name not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if DRC_VIOLATION.match(line))


def read_unit(unit_dir, build, unit):
    exit_file = unit_dir / "layout.exit"
    if not exit_file.is_file():
        raise ReportError(f"missing {exit_file}")
    status = exit_file.read_text().strip()
    if status != "0":
        raise ReportError(f"layout exited with {status}, see {unit_dir / 'layout.log'}")
    reports = unit_dir / "reports" / "asap7" / f"{build}_{unit}" / "base"
    figures = read_signoff(reports / "gmb_signoff.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    return figures


def misses(figures):
    found = [name for name in ("setup_WC", "hold_WC", "setup_BC", "hold_BC") if figures[name] < 0]
    if figures["drc"]:
        found.append("drc")
    if figures["unrouted"]:
        found.append("unrouted")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("--builds", nargs="+", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()

    header = ["unit", "cells", "area (um2)", "macros", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "unrouted"]
    failed = []
    for build in args.builds:
        rows = []
        for unit in args.units:
            try:
                figures = read_unit(args.pnr_dir / build / unit, build, unit)
            except ReportError as error:
                failed.append(f"{build} {unit}: {error}")
                rows.append([unit] + ["n/a"] * (len(header) - 1))
                continue
            rows.append([unit, str(figures["cells"]), f"{figures['area']:.0f}", str(figures["macros"])]
                        + [f"{figures[name]:.0f}" for name in ("setup_WC", "hold_WC", "setup_BC", "hold_BC")]
                        + [str(figures["drc"]), str(figures["unrouted"])])
            for name in misses(figures):
                failed.append(f"{build} {unit}: {name} fails")

        # reStructuredText simple table, slack in ps
        widths = [max(len(row[col]) for row in rows + [header]) for col in range(len(header))]
        rule = "  ".join("=" * width for width in widths)
        print(f"{build}\n")
        print(rule)
        print("  ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip())
        print(rule)
        for row in rows:
            print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
        print(rule + "\n")

    for line in failed:
        print(f"FAIL {line}")
    print("layout sign-off " + ("failed" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
