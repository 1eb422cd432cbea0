"""Sources of a gate-level run of a synthesized netlist in Icarus."""

import os
import re
from pathlib import Path

from unit_hash import unit_files

REPO = Path(__file__).resolve().parents[2]
MACRO_MODELS = sorted((REPO / "syn" / "asap7").glob("*_model.v"))
MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*\(", re.MULTILINE)


class SourceError(Exception):
    pass


def cell_models():
    """The ASAP7 RVT cell models, the empty physical cells and the macro models."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise SourceError("FLOW_HOME is not set")
    folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(model) for model in models if not model.exists()]
    if missing or len(models) < 2:
        raise SourceError(f"cell models missing in {folder}: {missing}")
    if not MACRO_MODELS:
        raise SourceError("no macro models in syn/asap7")
    return models + MACRO_MODELS


def read_variants(path):
    """Map each variant module of the joined netlist to its unit and parameters."""
    values = {}
    if path is not None and path.exists():
        for line in path.read_text().splitlines():
            if ":=" in line:
                key, value = line.split(":=", 1)
                values[key.strip()] = value.split()
    variants = {}
    for variant in values.get("SYNTH_VARIANTS", []):
        pairs = values.get(f"VARIANT_PARAMS_{variant}", [])
        variants[variant] = (values[f"VARIANT_UNIT_{variant}"][0], list(zip(pairs[0::2], pairs[1::2])))
    return variants


def verilog_number(text):
    """An integer from a Verilog constant such as 32'b101 or 7, or None."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdh])([0-9a-fA-F_]+)", text.strip())
    if match:
        return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)])
    return int(text) if re.fullmatch(r"\d+", text.strip()) else None


def mixed_netlist(netlist, top, rtl_units, variants_path, out):
    """Write the joined netlist with the listed units taken out, and give their RTL files.

    The instances of a variant of such a unit get the unit's name back with
    the variant's parameters, so that the RTL module is built with them.
    """
    # Split the netlist after every endmodule, so each module keeps the
    # attributes written above it
    text = netlist.read_text()
    modules = {}
    start = 0
    for match in re.finditer(r"^endmodule\b.*$", text, re.MULTILINE):
        chunk = text[start:match.end() + 1]
        name = MODULE.search(chunk)
        if name is None:
            raise SourceError(f"{netlist}: no module header before line {text.count(chr(10), 0, match.start()) + 1}")
        modules[name.group(1)] = chunk
        start = match.end() + 1
    if top not in modules:
        raise SourceError(f"{netlist} does not define {top}")
    variants = read_variants(variants_path)

    # Drop the netlists of the units kept as RTL
    dropped = {}
    for unit in rtl_units:
        names = [unit] + [variant for variant, (base, _) in variants.items() if base == unit]
        found = [name for name in names if name in modules]
        instantiated = re.search(rf"^\s*{re.escape(unit)}(\s*#|\s+[\\\w])", modules[top], re.MULTILINE)
        if unit == top or not (found or instantiated):
            raise SourceError(f"{unit} is not a unit of {netlist}")
        for name in found:
            dropped[name] = variants.get(name)
            del modules[name]

    # Keep only the variant parameters of a unit instance that the top netlist
    # wrote with every parameter, localparams included
    top_text = modules[top]
    pattern = re.compile(r"^(\s*)\\?([A-Za-z_]\w*)\s*#\((.*?)\)\s*(\\\S+|[A-Za-z_][\w$]*)\s*\(",
                         re.MULTILINE | re.DOTALL)

    def keep_header(match):
        indent, cell_type, block, name = match.groups()
        if cell_type not in rtl_units:
            return match.group(0)
        given = dict(re.findall(r"\.(\w+)\s*\(([^()]*)\)", block))
        kept = ""
        for base, params in variants.values():
            if base == cell_type and all(verilog_number(given.get(key, "")) == int(value) for key, value in params):
                kept = " #(" + ", ".join(f".{key}({value})" for key, value in params) + ")"
        return f"{indent}{cell_type}{kept} {name} ("

    top_text = pattern.sub(keep_header, top_text)

    # Point the instances of dropped variants at the parameterized unit
    for name, variant in dropped.items():
        if variant is None:
            continue
        unit, params = variant
        given = ", ".join(f".{key}({value})" for key, value in params)
        top_text = re.sub(rf"^(\s*)\\?{re.escape(name)}\s+", rf"\g<1>{unit} #({given}) ", top_text,
                          flags=re.MULTILINE)
    modules[top] = top_text
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("".join(modules.values()))

    # Collect the RTL of the dropped units and of the modules below them
    files = []
    for unit in rtl_units:
        for path in unit_files(unit, REPO / "rtl" / "tky_lsu.f"):
            if path.suffix == ".v" and path not in files:
                files.append(path)
    return files
