#!/usr/bin/env python3
"""Adopt a unit's layout from another build folder when its inputs hash the same."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HASH_SCRIPT = Path(__file__).resolve().parent / "pnr_hash.py"

# Files that a finished layout must have, in the order the flow writes them
RESULT_FILES = ("commit.txt", "edge_ports.txt", "logs/asap7/{unit}/base/5_1_grt.json",
                "logs/asap7/{unit}/base/5_2_route.json", "logs/asap7/{unit}/base/6_report.json",
                "results/asap7/{unit}/base/6_final.odb", "results/asap7/{unit}/base/6_final.sdc",
                "results/asap7/{unit}/base/6_final.spef")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--hash", required=True, type=Path, help="this tree's hash of the unit")
    parser.add_argument("--from", dest="source", required=True, type=Path, help="the unit's folder elsewhere")
    parser.add_argument("--to", required=True, type=Path, help="the unit's folder here")
    parser.add_argument("--repo", type=Path, help="checkout the other layout was made from, if it kept no hash")
    args = parser.parse_args()

    def decline(reason):
        print(f"layout import: not taking {args.unit} from {args.source}: {reason}", flush=True)
        sys.exit(1)

    # Check that the other layout finished
    for name in RESULT_FILES:
        if not (args.source / name.format(unit=args.unit)).exists():
            decline(f"{name.format(unit=args.unit)} not found")

    # Take its hash as kept, or hash its checkout
    wanted = args.hash.read_text().split()[0]
    kept = args.source / "pnr_hash.txt"
    if kept.exists():
        found = kept.read_text().split()[0]
    elif args.repo is not None:
        result = subprocess.run([sys.executable, str(HASH_SCRIPT), "--unit", args.unit, "--edge-ports",
                                 str(args.source / "edge_ports.txt"), "--repo", str(args.repo)],
                                capture_output=True, text=True)
        if result.returncode != 0:
            decline(result.stderr.strip())
        found = result.stdout.split()[0]
    else:
        decline("it kept no hash and no checkout was named")
    if found != wanted:
        decline(f"its inputs hash {found[:12]}, this tree's {wanted[:12]}")

    # Copy the layout over this tree's folder
    print(f"layout import: taking {args.unit} from {args.source}, whose inputs hash the same", flush=True)
    for name in ("results", "logs", "reports", "objects"):
        shutil.rmtree(args.to / name, ignore_errors=True)
        if (args.source / name).exists():
            shutil.copytree(args.source / name, args.to / name, symlinks=True)
    for name in ("commit.txt", "edge_ports.txt"):
        shutil.copy2(args.source / name, args.to / name)


if __name__ == "__main__":
    main()
