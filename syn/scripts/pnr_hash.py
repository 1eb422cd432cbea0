#!/usr/bin/env python3
"""Hash of everything the layout of one unit reads."""

import argparse
import hashlib
import os
import subprocess
import sys
import tempfile
from pathlib import Path

from unit_hash import unit_files
from unit_params import REPO

# Leave out make's own variables, the thread count and the settings that list
# files by path, because the files themselves are hashed
UNHASHED_SETTINGS = {"TKY_REPO", "VERILOG_FILES", "NUM_CORES", "PNR_UNITS", "SYNTH_UNITS", "SYNTH_PARENTS",
                     "CURDIR", "MAKEFILE_LIST", "MAKEFLAGS", "GNUMAKEFLAGS", "SHELL"}

PRINT_SETTINGS = """
print-settings:
\t@$(foreach name,$(sort $(.VARIABLES)),$(if $(filter file override,$(origin $(name))),$(info $(name)=$($(name)))))
"""


def fail(message):
    print(f"layout hash: FAIL: {message}", file=sys.stderr, flush=True)
    sys.exit(1)


def unit_settings(repo, unit):
    """The settings that config.mk gives one unit, with the checkout path left out."""
    with tempfile.NamedTemporaryFile("w", suffix=".mk", delete=False) as printer:
        printer.write(PRINT_SETTINGS)
    try:
        result = subprocess.run(
            ["make", "--no-print-directory", "-s", "-f", str(repo / "syn" / "config.mk"), "-f", printer.name,
             f"DESIGN_NAME={unit}", "print-settings"],
            capture_output=True, text=True, env={key: value for key, value in os.environ.items()
                                                 if not key.startswith("MAKE")})
    finally:
        os.unlink(printer.name)
    if result.returncode != 0:
        fail(f"make could not read {repo}/syn/config.mk: {result.stderr.strip()}")
    lines = []
    for line in result.stdout.splitlines():
        name = line.split("=", 1)[0]
        if "=" in line and name not in UNHASHED_SETTINGS and not name.startswith("."):
            lines.append(line.replace(str(repo), "<repo>"))
    if not any(line.startswith("PLATFORM=") for line in lines):
        fail(f"{repo}/syn/config.mk gave no PLATFORM for {unit}")
    return "\n".join(lines)


def table_rows(path, unit, columns):
    """The rows of a comma-separated table that name a unit in one of the given columns."""
    if not path.exists():
        fail(f"{path} not found")
    rows = []
    for row in path.read_text().splitlines()[1:]:
        fields = row.split(",")
        if any(len(fields) > column and fields[column] == unit for column in columns):
            rows.append(row)
    return "\n".join(rows)


def tool_version(command):
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=120)
    except (OSError, subprocess.TimeoutExpired) as error:
        fail(f"{' '.join(command)} did not run: {error}")
    if result.returncode != 0:
        fail(f"{' '.join(command)} failed")
    return result.stdout.strip()


def flow_files(flow_home):
    """The flow's own scripts and the platform settings, without the libraries."""
    files = [flow_home / "Makefile"]
    for pattern in ("*.tcl", "*.sh", "*.py", "*.mk", "*.script"):
        files += sorted((flow_home / "scripts").rglob(pattern))
    platform = flow_home / "platforms" / "asap7"
    for pattern in ("*.tcl", "*.mk", "*.sdc", "*.cfg"):
        files += sorted(platform.glob(pattern))
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--edge-ports", required=True, type=Path, help="the unit's list from edge_ports.py")
    parser.add_argument("--repo", type=Path, default=REPO, help="checkout whose files are hashed")
    args = parser.parse_args()
    repo = args.repo.resolve()
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    if not args.edge_ports.exists():
        fail(f"{args.edge_ports} not found")

    # Hash the unit's sources, the SDC and the synthesis script
    digest = hashlib.sha256()
    files = unit_files(args.unit, repo / "rtl" / "tky_lsu.f", repo)
    files += [repo / "syn" / "constraints.sdc", repo / "syn" / "scripts" / "synth_no_fsm.tcl"]
    for path in files:
        if not path.exists():
            fail(f"{path} not found")
        digest.update(str(path.relative_to(repo)).encode())
        digest.update(path.read_bytes())

    # Hash the unit's settings, budget rows, macro rows and edge ports
    digest.update(unit_settings(repo, args.unit).encode())
    digest.update(table_rows(repo / "syn" / "port_budgets.csv", args.unit, (0, 3)).encode())
    digest.update(table_rows(repo / "syn" / "macro_ports.csv", args.unit, (0,)).encode())
    digest.update(args.edge_ports.read_bytes())

    # Hash the flow scripts and the tool versions
    scripts = flow_files(Path(flow_home))
    for path in scripts:
        digest.update(str(path.relative_to(flow_home)).encode())
        digest.update(path.read_bytes())
    digest.update(tool_version(["yosys", "-V"]).encode())
    digest.update(tool_version(["openroad", "-version"]).encode())
    print(f"{digest.hexdigest()} {args.unit} {len(files)} files {len(scripts)} flow scripts")


if __name__ == "__main__":
    main()
