#!/usr/bin/env python3
"""Register and port slack of every unit netlist at the WC corner, as one Markdown table."""

import argparse
import re
import sys
from pathlib import Path

KINDS = ("register", "input", "output", "through")
HEADER = re.compile(r"^unit (\S+) module (\S+)$")
COUNTS = re.compile(r"^cells (\d+) flops (\d+) macros (\d+)$")
PATH = re.compile(r"^(register|input|output|through) (?:none|(-?\d+\.\d) (\S+) (\S+))$")


class Unreadable(Exception):
    pass


def read_report(path, unit):
    """Counts and the worst slack of each path kind from one unit's report."""
    if not path.exists():
        raise Unreadable(f"{path} not found")
    lines = path.read_text().splitlines()
    row = dict(unit=unit, slack={})
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        if line == "end":
            if number != len(lines):
                raise Unreadable(f"{where}: text after the end line")
            break
        header = HEADER.match(line)
        counts = COUNTS.match(line)
        worst = PATH.match(line)
        if header:
            if header.group(1) != unit:
                raise Unreadable(f"{where}: report of {header.group(1)}, expected {unit}")
            row["module"] = header.group(2)
        elif counts:
            row["cells"], row["flops"], row["macros"] = (int(value) for value in counts.groups())
        elif worst:
            kind = worst.group(1)
            if kind in row["slack"]:
                raise Unreadable(f"{where}: second {kind} line")
            row["slack"][kind] = None if worst.group(2) is None else float(worst.group(2))
        else:
            raise Unreadable(f"{where}: cannot parse '{line}'")
    else:
        raise Unreadable(f"{path} has no end line, so the run did not finish")
    for field in ("module", "cells"):
        if field not in row:
            raise Unreadable(f"{path} has no {field} line")
    for kind in KINDS:
        if kind not in row["slack"]:
            raise Unreadable(f"{path} has no {kind} line")
    return row


def read_commit(path):
    """The commit the unit was mapped from, marked when the checkout differed."""
    if not path.exists():
        raise Unreadable(f"{path} not found")
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if not lines or not re.fullmatch(r"[0-9a-f]{7,40}", lines[0]):
        raise Unreadable(f"{path} names no commit")
    return lines[0] + (" (changed)" if len(lines) > 1 else "")


def ps(value):
    return "none" if value is None else f"{value:+,.0f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder that holds one folder per unit")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # Read every report before writing anything
    rows = []
    errors = []
    for unit in args.units:
        print(f"timing table: reading {unit}", flush=True)
        try:
            row = read_report(args.build / unit / "unit_timing.rpt", unit)
            row["commit"] = read_commit(args.build / unit / "commit.txt")
            rows.append(row)
        except Unreadable as error:
            errors.append(str(error))
    if errors:
        for error in errors:
            print(f"timing table: FAIL: {error}", flush=True)
        sys.exit(1)

    # Write the table, worst register slack first
    rows.sort(key=lambda row: (row["slack"]["register"] is None, row["slack"]["register"] or 0.0))
    lines = ["| Unit | Commit | Cells | Flops | Macros | Register to register | Input to register "
             "| Register to output | Input to output |",
             "|---|---|---|---|---|---|---|---|---|"]
    for row in rows:
        slacks = " | ".join(ps(row["slack"][kind]) for kind in KINDS)
        lines.append(f"| `{row['unit']}` | {row['commit']} | {row['cells']:,} | {row['flops']:,} | {row['macros']} | {slacks} |")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines), flush=True)
    missed = [row["unit"] for row in rows if any(value is not None and value < 0 for value in row["slack"].values())]
    print(f"timing table: {len(rows)} units, {len(missed)} with a negative slack, written to {args.out}", flush=True)


if __name__ == "__main__":
    main()
