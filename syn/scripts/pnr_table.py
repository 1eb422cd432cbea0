#!/usr/bin/env python3
"""Layout results of each unit as a Markdown table."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path):
    if not path.exists():
        raise Missing(f"{path} not found")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise Missing(f"{path} has no {key}")
    return data[key]


def corner_slacks(path):
    """Worst setup and hold slack per corner from the per-corner report."""
    if not path.exists():
        raise Missing(f"{path} not found")
    text = path.read_text()
    slacks = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            match = re.search(rf"^corner {corner} {check} slack (\S+)", text, re.MULTILINE)
            if match is None:
                raise Missing(f"{path} has no {check} slack for corner {corner}")
            slacks[(corner, check)] = None if match.group(1) == "none" else float(match.group(1))
    match = re.search(r"^register setup slack (\S+)", text, re.MULTILINE)
    if match is None:
        raise Missing(f"{path} has no register-to-register setup slack")
    slacks["register"] = None if match.group(1) == "none" else float(match.group(1))
    match = re.search(r"^unrouted nets (\d+)", text, re.MULTILINE)
    if match is None:
        raise Missing(f"{path} has no unrouted net count")
    slacks["unrouted"] = int(match.group(1))
    return slacks


def unit_row(folder):
    """Read one unit's reports into a table row."""
    unit = folder.name
    logs = folder / "logs" / PLATFORM / unit / "base"
    reports = folder / "reports" / PLATFORM / unit / "base"

    # Read the source commit
    commit_file = folder / "commit.txt"
    if not commit_file.exists():
        raise Missing(f"{commit_file} not found")
    lines = commit_file.read_text().split("\n")
    if len(lines) > 2 and lines[1].strip():
        raise Missing(f"{folder.name} was laid out from RTL that differs from commit {lines[0]}")
    commit = lines[0].strip()

    # Read routing, area and timing
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    area = float(metric(finish, "finish__design__instance__area__stdcell", finish_path))
    macro_area = float(metric(finish, "finish__design__instance__area__macros", finish_path))
    utilization = float(metric(finish, "finish__design__instance__utilization", finish_path))
    grt_path = logs / "5_1_grt.json"
    grt = read_json(grt_path)
    cells = int(metric(grt, "globalroute__design__instance__count__stdcell", grt_path))
    macros = int(metric(grt, "globalroute__design__instance__count__macros", grt_path))
    slacks = corner_slacks(reports / "6_corners.rpt")
    unrouted = slacks.pop("unrouted")
    return dict(unit=unit, commit=commit, drc=drc, unrouted=unrouted, cells=cells, macros=macros,
                area=area + macro_area, utilization=utilization, slacks=slacks)


def ps(value):
    return "none" if value is None else f"{value:+,.0f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, help="folder that holds one folder per unit")
    parser.add_argument("units", nargs="+", help="unit names under --build, or unit folders")
    args = parser.parse_args()

    rows = []
    missing = []
    for name in args.units:
        folder = Path(name) if Path(name).is_dir() else (args.build or Path(".")) / name
        print(f"reading {folder}", file=sys.stderr, flush=True)
        try:
            rows.append(unit_row(folder))
        except Missing as error:
            missing.append(f"{folder.name}: {error}")

    header = ("| Unit | Commit | Cells | Macros | Area (um2) | Utilization | DRC | Unrouted "
              "| Setup WC | Hold WC | Setup BC | Hold BC | Register setup WC |")
    print(header)
    print("|" + "---|" * header.count(" | ") + "---|")
    for row in rows:
        slacks = row["slacks"]
        print(f"| `{row['unit']}` | {row['commit']} | {row['cells']:,} | {row['macros']} | {row['area']:,.0f} "
              f"| {row['utilization']:.0%} | {row['drc']} | {row['unrouted']} "
              f"| {ps(slacks[('WC', 'setup')])} | {ps(slacks[('WC', 'hold')])} "
              f"| {ps(slacks[('BC', 'setup')])} | {ps(slacks[('BC', 'hold')])} | {ps(slacks['register'])} |")

    if missing:
        for text in missing:
            print(f"missing: {text}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
