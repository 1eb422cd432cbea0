#!/usr/bin/env python3
"""Hash of everything the synthesis of one unit reads."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

from unit_params import REPO, source_files

INSTANCE = re.compile(r"^\s*(tky_\w+)\s*(?:#|\w+\s*\()", re.MULTILINE)
INCLUDE = re.compile(r"^\s*`include\s+\"([^\"]+)\"", re.MULTILINE)
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


def fail(message):
    print(f"unit hash: FAIL: {message}", file=sys.stderr, flush=True)
    sys.exit(1)


def unit_files(unit, file_list, repo=REPO):
    """The RTL files of a unit and of every module below it, with their includes."""
    defined = {}
    for source in source_files(file_list, repo):
        for name in MODULE.findall(Path(source).read_text()):
            defined[name] = Path(source)
    if unit not in defined:
        fail(f"{unit} is not defined in {file_list}")
    files = set()
    pending = [unit]
    seen = set()
    while pending:
        module = pending.pop()
        if module in seen:
            continue
        seen.add(module)
        path = defined[module]
        files.add(path)
        text = path.read_text()
        for child in INSTANCE.findall(text):
            if child in defined:
                pending.append(child)
        for name in INCLUDE.findall(text):
            include = repo / "rtl" / name
            if not include.exists():
                fail(f"{path} includes {name}, which is not in rtl/")
            files.add(include)
    return sorted(files)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--file-list", type=Path, default=REPO / "rtl" / "tky_lsu.f")
    parser.add_argument("--scripts", nargs="*", default=[], help="synthesis scripts and configuration files")
    parser.add_argument("--params", default="", help="parameters given to the unit, as name value pairs")
    parser.add_argument("--list-rtl", action="store_true", help="print the unit's RTL files instead of the hash")
    args = parser.parse_args()
    if args.list_rtl:
        print(" ".join(str(path.relative_to(REPO)) for path in unit_files(args.unit, args.file_list)))
        return

    # Collect the unit's sources, the configuration and the scripts
    files = unit_files(args.unit, args.file_list)
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    flow_scripts = Path(flow_home) / "scripts"
    files += [Path(name) for name in args.scripts]
    files += sorted(flow_scripts.glob("synth*.tcl")) + sorted(flow_scripts.glob("synth*.sh"))
    files += [flow_scripts / "abc_speed.script", flow_scripts / "abc_area.script", flow_scripts / "util.tcl"]

    # Hash each file with its name, then the clock period and the Yosys version
    digest = hashlib.sha256()
    for path in files:
        if not path.exists():
            fail(f"{path} not found")
        digest.update(str(path.relative_to(REPO) if path.is_relative_to(REPO) else path).encode())
        digest.update(path.read_bytes())
    sdc = (REPO / "syn" / "constraints.sdc").read_text()
    period = re.search(r"^set clk_period (\S+)", sdc, re.MULTILINE)
    if period is None:
        fail("no clock period in syn/constraints.sdc")
    digest.update(period.group(1).encode())
    digest.update(args.params.encode())
    version = subprocess.run(["yosys", "-V"], capture_output=True, text=True).stdout
    digest.update(version.encode())
    print(f"{digest.hexdigest()} {args.unit} {len(files)} files")


if __name__ == "__main__":
    main()
