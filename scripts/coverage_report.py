#!/usr/bin/env python3
"""Merge the coverage of a test run and judge every RTL unit and cover bin."""

import argparse
import csv
import json
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.tsv"
GOAL = 90.0
KINDS = ("line", "branch")
TOP_BUILDS = ("default", "small")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, required=True, help="folder of Verilator coverage files")
    parser.add_argument("--bins", type=Path, required=True, help="folder of functional bin files")
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged data and the report")
    parser.add_argument("--exclusions", type=Path, default=EXCLUSIONS)
    return parser.parse_args()


def merge(data, out):
    """Merge every run with verilator_coverage and keep an annotated copy of the sources."""
    files = sorted(data.glob("*.dat"))
    for build in TOP_BUILDS:
        if not any(path.name.startswith(f"tky_lsu_{build}_") for path in files):
            raise SystemExit(f"coverage: no coverage file of the {build} top-level build in {data}")
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    print(f"coverage: merging {len(files)} runs into {merged}", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    return merged


def read_points(merged):
    """Return {(unit, line, column, kind, comment): count}, summed over instances and builds."""
    points = defaultdict(int)
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        path = Path(fields.get("f", ""))
        kind = fields.get("t", "")
        if path.parent.name != "rtl" or path.suffix != ".v" or kind not in KINDS:
            continue
        point = (path.name, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        points[point] += int(count)
    return points


def read_exclusions(path):
    """Return {(unit, line, kind, comment): reason}; every row must give a reason."""
    table = {}
    if not path.exists():
        return table
    with path.open() as handle:
        for row in csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"):
            reason = (row.get("reason") or "").strip()
            if not reason:
                raise SystemExit(f"coverage: exclusion without a reason: {row}")
            table[(row["unit"], int(row["line"]), row["kind"], row["comment"])] = reason
    return table


def judge_units(points, exclusions):
    """Count hit and total points per unit and kind, leaving out the excluded points."""
    units = sorted({path.name for path in (REPO / "rtl").glob("*.v")})
    figures = {unit: {kind: [0, 0, 0] for kind in KINDS} for unit in units}
    uncovered = defaultdict(list)
    used = set()
    for (unit, line, _column, kind, comment), count in sorted(points.items()):
        if unit not in figures:
            continue
        excluded = (unit, line, kind, comment) in exclusions
        if excluded and count == 0:
            used.add((unit, line, kind, comment))
            figures[unit][kind][2] += 1
            continue
        figures[unit][kind][1] += 1
        if count:
            figures[unit][kind][0] += 1
        else:
            uncovered[unit].append((line, kind, comment))
    stale = [key for key in exclusions if key not in used]
    return figures, uncovered, stale


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def unit_table(figures):
    """Print and return the per-unit table and the failing units."""
    rows = []
    failed = []
    for unit, kinds in figures.items():
        line_hit, line_total, line_excl = kinds["line"]
        branch_hit, branch_total, branch_excl = kinds["branch"]
        if line_total + branch_total == 0:
            verdict = "no points"
        elif percent(line_hit, line_total) < GOAL or (branch_total and percent(branch_hit, branch_total) < GOAL):
            verdict = "missed"
        else:
            verdict = "met"
        if verdict == "missed":
            failed.append(unit)
        rows.append([unit, f"{line_hit}/{line_total}", f"{percent(line_hit, line_total):.1f}%",
                     f"{branch_hit}/{branch_total}",
                     f"{percent(branch_hit, branch_total):.1f}%" if branch_total else "none",
                     str(line_excl + branch_excl), verdict])
    header = ["Unit", "Lines", "Line %", "Branches", "Branch %", "Excluded", "Verdict"]
    return header, rows, failed


def rst_table(header, rows):
    widths = [max(len(header[i]), *(len(row[i]) for row in rows)) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip() for row in rows]
    lines.append(rule)
    return "\n".join(lines)


def read_bins(folder):
    """Sum the hit counts of every bin over all simulations."""
    files = sorted(folder.glob("bins_*.json")) if folder.exists() else []
    if not files:
        raise SystemExit(f"coverage: no functional bin files in {folder}")
    hits = {}
    missing = set()
    for path in files:
        content = json.loads(path.read_text())
        missing.update(content.get("missing", []))
        for point, bins in content["points"].items():
            for key, count in bins:
                name = (point, "/".join(map(str, key)) if isinstance(key, list) else str(key))
                hits[name] = hits.get(name, 0) + count
    print(f"coverage: read {len(files)} bin files", flush=True)
    return hits, sorted(missing)


def main():
    args = parse_args()
    merged = merge(args.data, args.out)
    points = read_points(merged)
    exclusions = read_exclusions(args.exclusions)
    figures, uncovered, stale = judge_units(points, exclusions)
    header, rows, failed = unit_table(figures)
    unit_text = rst_table(header, rows)
    print(unit_text, flush=True)

    # List the uncovered points of each missed unit
    with (args.out / "uncovered.txt").open("w") as handle:
        for unit in sorted(uncovered):
            for line, kind, comment in uncovered[unit]:
                handle.write(f"{unit}\t{line}\t{kind}\t{comment}\n")
    for unit in failed:
        print(f"coverage: {unit} below {GOAL:.0f}%, {len(uncovered[unit])} points uncovered "
              f"(see {args.out / 'uncovered.txt'})", flush=True)
    for key in stale:
        print(f"coverage: exclusion {key} matches no uncovered point", flush=True)

    # Judge the functional bins
    hits, missing = read_bins(args.bins)
    bin_rows = [[point, name, str(count)] for (point, name), count in sorted(hits.items())]
    bin_text = rst_table(["Cover point", "Bin", "Hits"], bin_rows)
    print(bin_text, flush=True)
    empty = [f"{point} {name}" for (point, name), count in sorted(hits.items()) if count == 0]
    for name in missing:
        print(f"coverage: signal {name} not found in the model", flush=True)
    print(f"coverage: {len(hits) - len(empty)} of {len(hits)} bins hit", flush=True)

    (args.out / "report.rst").write_text(unit_text + "\n\n" + bin_text + "\n")
    problems = len(failed) + len(empty) + len(missing)
    if problems:
        print(f"coverage: FAILED, {len(failed)} units below goal, {len(empty)} empty bins, "
              f"{len(stale)} stale exclusions", flush=True)
        return 1
    print("coverage: passed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
