#!/usr/bin/env python3
"""Unit list and parameter check of the block synthesized unit by unit."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
WRAPPER = "tky_unit_defaults"


def fail(message):
    print(f"unit check: FAIL: {message}", flush=True)
    sys.exit(1)


def source_files(file_list, repo=REPO):
    """The Verilog files of a .f list, relative to the repository."""
    files = []
    for line in file_list.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files.append(str(repo / line))
    return files


def read_rtlil(path):
    """Map each module that is not a blackbox to its cells as (name, type, parameters)."""
    modules = {}
    blocks = []
    module = None
    cell = None
    blackbox = False
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "attribute" and not blocks:
            blackbox = blackbox or words[1] == "\\blackbox"
        elif words[0] in ("module", "cell", "process", "switch"):
            blocks.append(words[0])
            if words[0] == "module":
                module = words[1].lstrip("\\")
                if not blackbox:
                    modules[module] = []
            elif words[0] == "cell" and module in modules:
                cell = (words[2].lstrip("\\"), words[1].lstrip("\\"), {})
                modules[module].append(cell)
        elif words[0] == "end":
            kind = blocks.pop()
            if kind == "module":
                module = None
                blackbox = False
            elif kind == "cell":
                cell = None
        elif words[0] == "parameter" and cell is not None:
            cell[2][words[1].lstrip("\\")] = parameter_value(" ".join(words[2:]))
    return modules


def parameter_value(text):
    """An RTLIL constant as an integer where it is one, else as text."""
    sized = re.fullmatch(r"(\d+)'([01xz]+)", text)
    if sized:
        bits = sized.group(2)
        return int(bits, 2) if re.fullmatch(r"[01]+", bits) else bits
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="units synthesized alone, blank-separated")
    parser.add_argument("--parents", default="", help="wiring-only parents, blank-separated")
    parser.add_argument("--file-list", type=Path, default=REPO / "rtl" / "tky_lsu.f")
    parser.add_argument("--macro-libs", default="", help="Liberty files of the macros, blank-separated")
    parser.add_argument("--work", required=True, type=Path)
    args = parser.parse_args()

    units = args.units.split()
    parents = set(args.parents.split())
    if not units:
        fail("the unit list is empty")
    args.work.mkdir(parents=True, exist_ok=True)

    # Instantiate every unit with its own defaults
    wrapper = args.work / f"{WRAPPER}.v"
    body = "".join(f"  {unit} u_{unit} ();\n" for unit in units)
    wrapper.write_text(f"module {WRAPPER};\n{body}endmodule\n")

    # Elaborate the block and the wrapper with the units as blackboxes
    libs = args.macro_libs.split()
    macros = []
    for lib in libs:
        macros += re.findall(r"^\s*cell\s*\(\s*\"?(\w+)", Path(lib).read_text(), re.MULTILINE)
    slang = ["read_slang", "-D", "SYNTHESIS", "-D", "TKY_ASAP7_MACROS", "--keep-hierarchy",
             "--compat=vcs", "--ignore-assertions", "--unroll-limit=200000", "--top", args.top, "--top", WRAPPER,
             f"-I{REPO / 'rtl'}"]
    for name in units + macros:
        slang += ["--blackboxed-module", name]
    slang += source_files(args.file_list) + [str(wrapper)]
    rtlil = args.work / "units.il"
    script = [f"read_liberty -lib {lib}" for lib in libs]
    script += [" ".join(slang), f"write_rtlil {rtlil}"]
    print(f"unit check: elaborating {args.top} with {len(units)} units as blackboxes", flush=True)
    result = subprocess.run(["yosys", "-q", "-p", "; ".join(script)], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    (args.work / "yosys.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0 or not rtlil.exists():
        print(result.stdout + result.stderr)
        fail(f"yosys could not elaborate {args.top}")
    modules = read_rtlil(rtlil)

    # Read the defaults from the wrapper
    defaults = {cell_type: params for _, cell_type, params in modules.pop(WRAPPER, [])}
    missing = [unit for unit in units if unit not in defaults]
    if missing:
        fail(f"no defaults elaborated for {', '.join(missing)}")

    # Check that only the top and the listed parents are left as modules
    errors = []
    for module in modules:
        base = module.split("$")[0]
        if base != args.top and base not in parents:
            errors.append(f"{base} is neither a unit nor a listed parent, so it would be mapped inside the top")
    found = {module.split("$")[0] for module in modules}
    for parent in sorted(parents - found):
        errors.append(f"parent {parent} is not in the hierarchy of {args.top}")

    # Compare every unit instance with the unit's defaults. An instance that
    # overrides header parameters gets a netlist of its own, mapped with them.
    instances = {}
    variants = {}
    for module, cells in modules.items():
        for name, cell_type, params in cells:
            if cell_type not in defaults:
                continue
            where = f"{module.split('$')[0]}.{name}"
            instances.setdefault(cell_type, []).append(where)
            header = header_parameters(cell_type, args.file_list)
            differ = sorted(key for key in set(params) | set(defaults[cell_type])
                            if params.get(key) != defaults[cell_type].get(key))
            overrides = {key: params[key] for key in differ if key in header}
            if differ and not overrides:
                errors.append(f"{where} ({cell_type}) differs from its defaults in {', '.join(differ)}, "
                              f"none of which is a header parameter")
                continue
            if overrides:
                if any(not isinstance(value, int) or value < 0 for value in overrides.values()):
                    errors.append(f"{where} ({cell_type}) overrides {overrides} with a value that is not a number")
                    continue
                variant = cell_type + "".join(f"__{key}_{value}" for key, value in sorted(overrides.items()))
                variants.setdefault(variant, (cell_type, overrides, []))[2].append(where)
    for unit in units:
        if unit not in instances:
            errors.append(f"unit {unit} is not instantiated under {args.top}")
        else:
            print(f"unit check: {unit}: {len(instances[unit])} instances", flush=True)
    for variant, (unit, overrides, places) in sorted(variants.items()):
        print(f"unit check: {', '.join(places)} map as {variant}", flush=True)

    if errors:
        for text in errors:
            print(f"unit check: {text}", flush=True)
        fail(f"{len(errors)} problems in the unit list or parameters")

    # Write the variants for make and for the stitch
    lines = ["SYNTH_VARIANTS := " + " ".join(sorted(variants))]
    for variant, (unit, overrides, _) in sorted(variants.items()):
        lines.append(f"VARIANT_UNIT_{variant} := {unit}")
        lines.append(f"VARIANT_PARAMS_{variant} := " + " ".join(f"{k} {v}" for k, v in sorted(overrides.items())))
    (args.work / "variants.mk").write_text("\n".join(lines) + "\n")
    print(f"unit check: PASS, {len(units)} units, {len(variants)} mapped again with their own parameters", flush=True)


def header_parameters(unit, file_list):
    """The parameters in the header of a unit's module."""
    for source in source_files(file_list):
        text = Path(source).read_text()
        match = re.search(rf"^\s*module\s+{re.escape(unit)}\s*#\s*\((.*?)\)\s*\(", text, re.MULTILINE | re.DOTALL)
        if match:
            return set(re.findall(r"\bparameter\s+(?:integer\s+)?(\w+)", match.group(1)))
        if re.search(rf"^\s*module\s+{re.escape(unit)}\b", text, re.MULTILINE):
            return set()
    return set()

if __name__ == "__main__":
    main()
