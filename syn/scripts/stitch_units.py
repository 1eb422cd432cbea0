#!/usr/bin/env python3
"""Join the netlists of the units and the top into one netlist of the block."""

import argparse
import gzip
import re
import sys
from pathlib import Path

KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}
MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.MULTILINE)


def fail(message):
    print(f"stitch: FAIL: {message}", flush=True)
    sys.exit(1)


def library_cells(folder):
    """Map every cell of the slow-corner RVT and macro Liberty files in a folder to its kind."""
    cells = {}
    files = sorted(folder.glob("*_RVT_SS_*.lib*")) + sorted(folder.glob("fakeregfile_*.lib"))
    if not files:
        fail(f"no Liberty files in {folder}")
    for path in files:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as handle:
            text = handle.read()
        starts = [(m.start(), m.group(1)) for m in re.finditer(r"^\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", text, re.MULTILINE)]
        for index, (start, name) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            body = text[start:end]
            if path.name.startswith("fakeregfile") or "memory (" in body or "memory(" in body:
                kind = "macro"
            elif re.search(r"^\s*ff\s*\(", body, re.MULTILINE):
                kind = "flop"
            elif re.search(r"^\s*latch\s*\(", body, re.MULTILINE):
                kind = "latch"
            else:
                kind = "cell"
            cells.setdefault(name, kind)
    return cells


def split_modules(text):
    """Map each module name of a netlist to its text."""
    modules = {}
    for match in MODULE.finditer(text):
        end = text.find("endmodule", match.end())
        if end < 0:
            fail(f"module {match.group(1)} has no endmodule")
        name = match.group(1).lstrip("\\")
        if name in modules:
            fail(f"module {name} is defined twice")
        modules[name] = text[match.start():end + len("endmodule")]
    return modules


def instances(module_text):
    """The (type, name) of every instance in a module."""
    body = module_text[module_text.find(";") + 1:]
    found = []
    for match in INSTANCE.finditer(body):
        cell_type = match.group(1).lstrip("\\")
        if cell_type not in KEYWORDS:
            found.append((cell_type, match.group(2)))
    return found


def read_variants(path):
    """Map each variant to its unit and parameters, from the unit check's make file."""
    variants = {}
    if path is None:
        return variants
    if not path.exists():
        fail(f"variant list {path} not found")
    values = {}
    for line in path.read_text().splitlines():
        if ":=" in line:
            key, value = line.split(":=", 1)
            values[key.strip()] = value.split()
    for variant in values.get("SYNTH_VARIANTS", []):
        pairs = values.get(f"VARIANT_PARAMS_{variant}", [])
        params = {pairs[i]: int(pairs[i + 1]) for i in range(0, len(pairs), 2)}
        variants[variant] = (values[f"VARIANT_UNIT_{variant}"][0], params)
    return variants


def verilog_number(text):
    """An integer from a Verilog constant such as 32'b101 or 7."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdh])([0-9a-fA-F_]+)", text.strip())
    if match:
        return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)])
    return int(text) if re.fullmatch(r"\d+", text.strip()) else None


def resolve_variants(text, units, variants):
    """Point each parameterized unit instance of the top at its netlist and drop the parameters."""
    pattern = re.compile(r"^(\s*)(\\?[A-Za-z_]\w*)\s*#\((.*?)\)\s*(\\\S+|[A-Za-z_][\w$]*)\s*\(",
                         re.MULTILINE | re.DOTALL)

    def replace(match):
        indent, cell_type, block, name = match.groups()
        cell_type = cell_type.lstrip("\\")
        if cell_type not in units:
            return match.group(0)
        given = {key: verilog_number(value) for key, value in re.findall(r"\.(\w+)\s*\(([^()]*)\)", block)}
        chosen = cell_type
        for variant, (unit, params) in variants.items():
            if unit == cell_type and all(given.get(key) == value for key, value in params.items()):
                chosen = variant
        return f"{indent}{chosen} {name} ("

    return pattern.sub(replace, text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--top-netlist", required=True, type=Path)
    parser.add_argument("--units", required=True, help="units synthesized alone, blank-separated")
    parser.add_argument("--unit-netlist", required=True,
                        help="netlist path with {name} for the unit or variant and {unit} for the unit")
    parser.add_argument("--variants", type=Path, help="make file of the units mapped with their own parameters")
    parser.add_argument("--libs", required=True, type=Path, help="folder of the Liberty files")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--rtl-units", default="",
                        help="units left as instances of their RTL for a gate-level run, not read or counted")
    args = parser.parse_args()

    rtl_units = set(args.rtl_units.split())
    units = [unit for unit in args.units.split() if unit not in rtl_units]
    variants = {name: value for name, value in read_variants(args.variants).items() if value[0] not in rtl_units}
    cells = library_cells(args.libs)
    print(f"stitch: {len(cells)} library cells", flush=True)

    # Read the top and one netlist per unit
    if not args.top_netlist.exists():
        fail(f"top netlist {args.top_netlist} not found")
    texts = [resolve_variants(args.top_netlist.read_text(), units, variants)]
    modules = split_modules(texts[0])
    if args.top not in modules:
        fail(f"{args.top_netlist} does not define {args.top}")
    for name in units + sorted(variants):
        unit = variants[name][0] if name in variants else name
        path = Path(args.unit_netlist.format(name=name, unit=unit))
        if not path.exists():
            fail(f"netlist of {name} not found at {path}")
        text = path.read_text()
        if not re.search(rf"^\s*module\s+{re.escape(unit)}\s*\(", text, re.MULTILINE):
            fail(f"{path} does not define {unit}")
        if name != unit:
            text = re.sub(rf"^(\s*module\s+){re.escape(unit)}(\s*\()", rf"\g<1>{name}\g<2>", text,
                          flags=re.MULTILINE)
        unit_modules = split_modules(text)
        for name in unit_modules:
            if name in modules:
                fail(f"module {name} of {path} is already defined")
        modules.update(unit_modules)
        texts.append(text)
        print(f"stitch: read {name} from {path}", flush=True)

    # Check that every instance resolves to a module or a library cell
    missing = set()
    for name, text in modules.items():
        for cell_type, instance in instances(text):
            if cell_type not in modules and cell_type not in cells and cell_type not in rtl_units:
                missing.add(f"{cell_type} (instance {instance} in {name})")
    if missing:
        for text in sorted(missing)[:20]:
            print(f"stitch: missing module {text}", flush=True)
        fail(f"{len(missing)} instances of missing modules")
    top_instances = instances(modules[args.top])
    units = units + sorted(variants)
    placed = {unit: sum(1 for cell_type, _ in top_instances if cell_type == unit) for unit in units}
    absent = [unit for unit, count in placed.items() if count == 0]
    if absent:
        fail(f"units not instantiated in the top netlist: {', '.join(absent)}")

    # Count cells, flops and macros per module, and over the block
    def count(name):
        totals = dict(cells=0, flops=0, latches=0, macros=0)
        for cell_type, _ in instances(modules[name]):
            if cell_type in modules:
                for key, value in count(cell_type).items():
                    totals[key] += value
                continue
            if cell_type in rtl_units:
                continue
            kind = cells[cell_type]
            totals["cells"] += 1
            totals["flops"] += kind == "flop"
            totals["latches"] += kind == "latch"
            totals["macros"] += kind == "macro"
        return totals

    rows = [(unit, placed[unit], count(unit)) for unit in units]
    glue = dict(cells=0, flops=0, latches=0, macros=0)
    for cell_type, _ in top_instances:
        if cell_type in cells:
            kind = cells[cell_type]
            glue["cells"] += 1
            glue["flops"] += kind == "flop"
            glue["latches"] += kind == "latch"
            glue["macros"] += kind == "macro"
    total = count(args.top)

    lines = [f"{'module':<32} {'instances':>9} {'cells':>9} {'flops':>8} {'latches':>7} {'macros':>6}"]
    for unit, copies, figures in rows + [(f"{args.top} (own)", 1, glue), (f"{args.top} (total)", 1, total)]:
        lines.append(f"{unit:<32} {copies:>9} {figures['cells']:>9,} {figures['flops']:>8,} "
                     f"{figures['latches']:>7,} {figures['macros']:>6}")
    report = "\n".join(lines) + "\n"
    print(report, end="", flush=True)

    # Write the joined netlist and its counts
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(texts))
    args.out.with_suffix(".counts.txt").write_text(report)
    unit_instances = [f"{name.lstrip(chr(92))} {cell_type}\n" for cell_type, name in top_instances if cell_type in units]
    args.out.with_suffix(".instances.txt").write_text("".join(unit_instances))
    print(f"stitch: PASS, {len(modules)} modules, no instance left unresolved, written to {args.out}", flush=True)


if __name__ == "__main__":
    main()
