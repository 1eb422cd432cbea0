#!/usr/bin/env python3
"""Ports of a unit that are wired straight to the ports of the block."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

from unit_params import REPO, source_files

NAME = re.compile(r"\\(\S+)")
SIGNAL = re.compile(r"\{|\}|([\\$]\S+)(?:\s+\[(\d+)(?::(\d+))?\])?|(\d+)'([01xzm-]*)|(-?\d+)")

# Cell ports that drive, for the cells Yosys makes itself
CELL_OUTPUTS = ("Y", "Q", "X", "CO", "RD_DATA")


def fail(message):
    print(f"edge ports: FAIL: {message}", flush=True)
    sys.exit(1)


def read_modules(path):
    """Ports and cells of every module of an RTLIL file."""
    modules = {}
    blocks = []
    module = None
    cell = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("module", "cell", "process", "switch"):
            blocks.append(words[0])
            if words[0] == "module":
                module = dict(ports={}, cells=[], aliases=[], widths={}, bit_aliases=[])
                modules[words[1].lstrip("\\")] = module
            elif words[0] == "cell":
                cell = dict(type=words[1].lstrip("\\"), name=words[2].lstrip("\\"), connections={}, signals={})
                module["cells"].append(cell)
        elif words[0] == "end":
            kind = blocks.pop()
            if kind == "cell":
                cell = None
        elif words[0] == "wire" and module is not None:
            if words[1] == "width":
                module["widths"][words[-1]] = int(words[2])
            for direction in ("input", "output", "inout"):
                if direction in words:
                    module["ports"][words[-1].lstrip("\\")] = direction
        elif words[0] == "connect" and cell is not None:
            cell["connections"][words[1].lstrip("\\")] = NAME.findall(" ".join(words[2:]))
            cell["signals"][words[1].lstrip("\\")] = " ".join(words[2:])
        elif words[0] == "connect" and module is not None and blocks == ["module"]:
            module["aliases"].append(NAME.findall(" ".join(words[1:])))
            module["bit_aliases"].append(" ".join(words[1:]))
    return modules


def signal_bits(text, widths):
    """The bits of an RTLIL signal, least significant first, each a wire and index or None for a constant."""
    parts = []
    for match in SIGNAL.finditer(text):
        if match.group(0) in ("{", "}"):
            continue
        wire, high, low, size = match.groups()[:4]
        if wire is not None:
            if high is None:
                bits = [(wire, index) for index in range(widths.get(wire, 1))]
            else:
                low = high if low is None else low
                bits = [(wire, index) for index in range(int(low), int(high) + 1)]
        elif size is not None:
            bits = [None] * int(size)
        else:
            bits = [None] * 32
        parts.append(bits)
    return [bit for part in reversed(parts) for bit in part]


def split_connection(text, widths):
    """The two sides of a module-level connect, as bit lists."""
    # Find the end of the first signal, which may be a concatenation
    depth = 0
    for position, character in enumerate(text):
        if character == "{":
            depth += 1
        elif character == "}":
            depth -= 1
        elif character == " " and depth == 0 and position > 0:
            rest = text[position:].lstrip()
            if not rest.startswith("["):
                return signal_bits(text[:position], widths), signal_bits(rest, widths)
    return [], []


def count_receivers(modules, top_name, unit):
    """The most receivers that any bit of each output of a unit reaches in the top."""
    top = modules[top_name]
    widths = top["widths"]

    # Join the bits that the top connects by assignment
    parent = {}

    def root(bit):
        while parent.get(bit, bit) != bit:
            parent[bit] = parent.get(parent[bit], parent[bit])
            bit = parent[bit]
        return bit

    for text in top["bit_aliases"]:
        left, right = split_connection(text, widths)
        for one, other in zip(left, right):
            if one is not None and other is not None:
                parent[root(one)] = root(other)

    # Collect the unit instances and block outputs that read each joined bit.
    # The top's own gates count once, because they are placed together.
    readers = {}
    for cell in top["cells"]:
        reader = "top logic" if cell["type"].startswith("$") else cell["name"]
        ports = modules.get(cell["type"], {}).get("ports", {})
        for port, text in cell["signals"].items():
            direction = ports.get(port, "output" if port in CELL_OUTPUTS else "input")
            if direction != "input":
                continue
            for bit in signal_bits(text, widths):
                if bit is not None:
                    readers.setdefault(root(bit), set()).add(reader)
    for port, direction in top["ports"].items():
        if direction == "output":
            for index in range(widths.get("\\" + port, 1)):
                readers.setdefault(root(("\\" + port, index)), set()).add("port " + port)

    # Take the widest reach over the bits and instances of each output
    outputs = [port for port, direction in modules[unit]["ports"].items() if direction == "output"]
    counts = {port: 0 for port in outputs}
    for cell in top["cells"]:
        if cell["type"] != unit:
            continue
        for port in outputs:
            for bit in signal_bits(cell["signals"].get(port, ""), widths):
                if bit is not None:
                    reach = len(readers.get(root(bit), set()) - {cell["name"]})
                    counts[port] = max(counts[port], reach)
    return counts


def holding_module(unit, file_list):
    """The module of the file list that instantiates a unit, if any."""
    instance = re.compile(rf"^\s*{re.escape(unit)}\s*(#|\w+\s*\()", re.MULTILINE)
    for source in source_files(file_list):
        text = Path(source).read_text()
        if instance.search(text):
            match = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
            if match and match.group(1) != unit:
                return match.group(1)
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--units", required=True, help="units synthesized alone, blank-separated")
    parser.add_argument("--file-list", type=Path, default=REPO / "rtl" / "tky_lsu.f")
    parser.add_argument("--macro-libs", default="", help="Liberty files of the macros, blank-separated")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    # Open up any unit that holds this one, so that only it stays a blackbox
    units = set(args.units.split()) | {args.unit}
    opened = set()
    inner = args.unit
    while inner not in args.units.split():
        holder = holding_module(inner, args.file_list)
        if holder is None:
            break
        opened.add(holder)
        inner = holder
    units -= opened

    # Flatten the parents into the top with every unit as a blackbox
    libs = args.macro_libs.split()
    slang = ["read_slang", "-D", "SYNTHESIS", "-D", "TKY_ASAP7_MACROS", "--keep-hierarchy",
             "--compat=vcs", "--ignore-assertions", "--unroll-limit=200000", "--top", args.top, f"-I{REPO / 'rtl'}"]
    for lib in libs:
        for macro in re.findall(r"^\s*cell\s*\(\s*\"?(\w+)", Path(lib).read_text(), re.MULTILINE):
            slang += ["--blackboxed-module", macro]
    for unit in sorted(units):
        slang += ["--blackboxed-module", unit]
    slang += source_files(args.file_list)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    rtlil = args.out.with_suffix(".il")
    script = [f"read_liberty -lib {lib}" for lib in libs]
    script += [" ".join(slang), f"hierarchy -top {args.top}", "flatten", "opt_clean -purge",
               f"write_rtlil {rtlil}"]
    opening = f" with {', '.join(sorted(opened))} opened" if opened else ""
    print(f"edge ports: elaborating {args.top} around {args.unit}{opening}", flush=True)
    result = subprocess.run(["yosys", "-q", "-p", "; ".join(script)], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0 or not rtlil.exists():
        print(result.stdout + result.stderr)
        fail(f"yosys could not elaborate {args.top}")
    modules = read_modules(rtlil)
    if args.top not in modules:
        fail(f"{args.top} not elaborated")
    if args.unit not in modules:
        fail(f"{args.unit} is not instantiated under {args.top}")

    # Group the wires that the top joins by assignment
    top = modules[args.top]
    group = {}
    for names in top["aliases"]:
        joined = set(names)
        for name in names:
            joined |= group.get(name, set())
        for name in joined:
            group[name] = joined

    # Count the loads of each block port's net, leaving out the driver
    def loads(block_port):
        names = group.get(block_port, {block_port})
        found = set()
        for cell in top["cells"]:
            ports = modules.get(cell["type"], {}).get("ports", {})
            for port, nets in cell["connections"].items():
                direction = ports.get(port, "output" if port in ("Y", "Q") else "input")
                if direction == "input" and names & set(nets):
                    found.add(cell["name"])
        return found

    # Find the unit ports that share a net with a port of the block
    block_ports = top["ports"]
    unit_ports = modules[args.unit]["ports"]
    edge = {}
    instances = 0
    for cell in top["cells"]:
        if cell["type"] != args.unit:
            continue
        instances += 1
        for port, nets in cell["connections"].items():
            if port == "clk" or port not in unit_ports:
                continue
            for net in nets:
                for name in group.get(net, {net}):
                    if block_ports.get(name) in ("input", "output"):
                        others = loads(name) - {cell["name"]}
                        shared = port in edge and edge[port][2] == "shared"
                        sharing = "shared" if others or shared or instances > 1 else "alone"
                        edge[port] = (unit_ports[port], name, sharing)
    if instances == 0:
        fail(f"no instance of {args.unit} in the flattened {args.top}")

    # Count the receivers of each output for its load
    receivers = count_receivers(modules, args.top, args.unit)

    # Write one line per edge port, then one per output with its receivers
    lines = [f"{direction} {port} {net} {sharing}" for port, (direction, net, sharing) in sorted(edge.items())]
    loads = [f"receivers {port} {count}" for port, count in sorted(receivers.items())]
    args.out.write_text("".join(line + "\n" for line in lines + loads))
    widest = max(receivers.items(), key=lambda item: item[1], default=("none", 0))
    print(f"edge ports: {len(lines)} ports of {args.unit} wired to {args.top} ports, {len(loads)} outputs "
          f"with up to {widest[1]} receivers ({widest[0]}), written to {args.out}", flush=True)


if __name__ == "__main__":
    main()
