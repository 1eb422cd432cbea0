#!/usr/bin/env python3
"""Layout results of each unit as a Markdown table."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

from unit_hash import unit_files
from unit_params import REPO

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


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


def slack(text):
    return None if text == "none" else float(text)


def corner_report(path):
    """Worst slack, negative slack sum and unrouted nets from the per-corner report."""
    if not path.exists():
        raise Missing(f"{path} not found")
    text = path.read_text()
    figures = {}
    for corner in CORNERS:
        for check in CHECKS:
            match = re.search(rf"^corner {corner} {check} slack (\S+)", text, re.MULTILINE)
            if match is None:
                raise Missing(f"{path} has no {check} slack for corner {corner}")
            figures[(corner, check)] = slack(match.group(1))
            match = re.search(rf"^corner {corner} {check} tns (\S+) endpoints (\d+)$", text, re.MULTILINE)
            if match is None:
                raise Missing(f"{path} has no {check} negative slack sum for corner {corner}")
            figures[(corner, check, "tns")] = float(match.group(1))
    match = re.search(r"^register setup slack (\S+)", text, re.MULTILINE)
    if match is None:
        raise Missing(f"{path} has no register-to-register setup slack")
    figures["register"] = slack(match.group(1))
    match = re.search(r"^unrouted nets (\d+)$", text, re.MULTILINE)
    if match is None:
        raise Missing(f"{path} has no unrouted net count")
    figures["unrouted"] = int(match.group(1))
    return figures


def read_commit(folder):
    """The commit a unit was laid out from, marked when its checkout differed."""
    lines = [line.strip() for line in (folder / "commit.txt").read_text().splitlines() if line.strip()]
    if not lines:
        return "unknown"
    return lines[0] + (" (changed)" if len(lines) > 1 else "")


def current_commit(unit):
    """The last commit that changed the unit's RTL in this checkout."""
    files = [str(path.relative_to(REPO)) for path in unit_files(unit, REPO / "rtl" / "tky_lsu.f")]
    result = subprocess.run(["git", "-C", str(REPO), "log", "-1", "--format=%h", "--"] + files,
                            capture_output=True, text=True)
    return result.stdout.strip() if result.returncode == 0 else ""


def in_progress(folder):
    """Whether a running process of the flow works in the unit's folder."""
    marker = f"WORK_HOME={folder.resolve()}".encode()
    for command in Path("/proc").glob("[0-9]*/cmdline"):
        try:
            if marker in command.read_bytes().split(b"\0"):
                return True
        except OSError:
            continue
    return False


def last_stage(logs):
    """The name of the last log the flow wrote for a unit."""
    found = sorted(logs.glob("*.log"), key=lambda path: path.stat().st_mtime) if logs.exists() else []
    return found[-1].name if found else "none"


def unit_row(folder, commit):
    """Read one unit's reports into a table row."""
    unit = folder.name
    logs = folder / "logs" / PLATFORM / unit / "base"
    reports = folder / "reports" / PLATFORM / unit / "base"

    # Read routing, area and timing
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    area = float(metric(finish, "finish__design__instance__area__stdcell", finish_path))
    macro_area = float(metric(finish, "finish__design__instance__area__macros", finish_path))
    grt_path = logs / "5_1_grt.json"
    grt = read_json(grt_path)
    cells = int(metric(grt, "globalroute__design__instance__count__stdcell", grt_path))
    macros = int(metric(grt, "globalroute__design__instance__count__macros", grt_path))
    figures = corner_report(reports / "6_corners.rpt")
    return dict(unit=unit, commit=commit, drc=drc, cells=cells, macros=macros, area=area + macro_area,
                figures=figures)


def clean(row):
    """Routed with every net, no violation left and no negative slack at either corner."""
    figures = row["figures"]
    if row["drc"] or figures["unrouted"] or "changed" in row["commit"]:
        return False
    for corner in CORNERS:
        for check in CHECKS:
            worst = figures[(corner, check)]
            if worst is not None and worst < 0:
                return False
    return True


def ps(value):
    return "none" if value is None else f"{value:+,.0f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder that holds one folder per unit")
    parser.add_argument("units", nargs="+", help="unit names under --build")
    args = parser.parse_args()
    print(f"layout report: reading {len(args.units)} units in {args.build}", file=sys.stderr, flush=True)

    header = ("| Unit | Commit | Result | Cells | Macros | Area (um2) | DRC | Unrouted | Setup WC | TNS WC "
              "| Hold WC | Hold TNS WC | Setup BC | TNS BC | Hold BC | Hold TNS BC | Register setup WC |")
    print(header)
    print("|" + "---|" * (header.count("|") - 1))
    failures = []
    for unit in args.units:
        folder = args.build / unit
        print(f"reading {folder}", file=sys.stderr, flush=True)
        if not (folder / "commit.txt").exists():
            print(f"| `{unit}` | | not run |" + " |" * 14)
            failures.append(f"{unit}: not run")
            continue

        # Mark a layout of older RTL than this checkout holds
        commit = read_commit(folder)
        latest = current_commit(unit)
        if latest and not commit.startswith(latest):
            commit += f" (RTL now {latest})"

        # Show a unit that the flow is still working on as not run
        if not (folder / "pnr_hash.txt").exists() and in_progress(folder):
            print(f"| `{unit}` | {commit} | not run (in progress) |" + " |" * 14)
            failures.append(f"{unit}: not run, in progress after {last_stage(folder / 'logs' / PLATFORM / unit / 'base')}")
            continue
        try:
            row = unit_row(folder, commit)
        except Missing as error:
            print(f"| `{unit}` | {commit} | failed |" + " |" * 14)
            failures.append(f"{unit}: failed after {last_stage(folder / 'logs' / PLATFORM / unit / 'base')}, {error}")
            continue
        figures = row["figures"]
        result = "met" if clean(row) else "missed"
        if result != "met":
            failures.append(f"{unit}: not laid out clean")
        cells = [f"`{unit}`", row["commit"], result, f"{row['cells']:,}", str(row["macros"]), f"{row['area']:,.0f}",
                 str(row["drc"]), str(figures["unrouted"])]
        for corner in CORNERS:
            for check in CHECKS:
                cells += [ps(figures[(corner, check)]), f"{figures[(corner, check, 'tns')]:,.0f}"]
        cells.append(ps(figures["register"]))
        print("| " + " | ".join(cells) + " |")

    for text in failures:
        print(f"layout report: {text}", file=sys.stderr)
    if failures:
        print(f"layout report: FAIL, {len(failures)} of {len(args.units)} units not laid out clean", file=sys.stderr)
        sys.exit(1)
    print(f"layout report: every one of {len(args.units)} units laid out clean", file=sys.stderr)


if __name__ == "__main__":
    main()
