#!/usr/bin/env python3
"""Gate-level reset check of a synthesized netlist in Icarus."""

import argparse
import os
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
MACRO_MODELS = sorted((REPO / "syn" / "asap7").glob("*_model.v"))
CONTROL = re.compile(r"valid|ready|credit|irq", re.IGNORECASE)
RESET_CYCLES = 16
CHECK_CYCLES = 64
HALF_PERIOD_NS = 1.25

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?([A-Za-z_][\w$]*)\s*;")


def fail(message):
    print(f"gate check: FAIL: {message}", flush=True)
    sys.exit(1)


def run_limited(command, memory_gb):
    """Run a tool with its address space capped, and give its result and peak memory in GB."""

    def cap():
        limit = int(memory_gb * 2**30)
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))

    result = subprocess.run(command, capture_output=True, text=True, preexec_fn=cap)
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    return result, peak


def cell_models():
    """The ASAP7 RVT cell models and the empty physical cells."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(m) for m in models if not m.exists()]
    if missing or len(models) < 2:
        fail(f"cell models missing in {folder}: {missing}")
    return models


def top_ports(netlist, top):
    """Read the port directions and widths of the top module."""
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = re.match(rf"^\s*module\s+\\?{re.escape(top)}\s*\(", line) is not None
                continue
            if re.match(r"^\s*endmodule", line):
                break
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not inside:
        fail(f"module {top} not found in {netlist}")
    if not ports:
        fail(f"module {top} in {netlist} has no ports")
    return ports


def testbench(top, ports):
    """Hold every data input at zero, reset from X and watch the outputs."""
    names = {name for _, name, _ in ports}
    for needed in ("clk", "rst_n"):
        if needed not in names:
            fail(f"{top} has no {needed} port")
    lines = ["`timescale 1ns / 1ps", "", "module tky_gate_tb;", ""]
    lines.append("  reg clk = 1'b0;")
    lines.append("  reg rst_n = 1'b0;")
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    lines.append("  integer cycle;")
    lines.append("  integer control_errors = 0;")
    lines.append("  integer data_unknown = 0;")
    lines.append("")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines.append(f"  {top} u_dut (\n{connections}\n  );")
    lines.append("")
    lines.append(f"  always #{HALF_PERIOD_NS} clk = ~clk;")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    @(negedge clk) rst_n = 1'b1;")
    lines.append('    $display("reset released");')
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    for direction, name, width in ports:
        if direction != "output":
            continue
        if CONTROL.search(name):
            lines.append(f"      if (^{name} === 1'bx) begin")
            lines.append(f'        $display("X on control output {name} in cycle %0d: %b", cycle, {name});')
            lines.append("        control_errors = control_errors + 1;")
            lines.append("      end")
        else:
            lines.append(f"      if (cycle == {CHECK_CYCLES - 1} && ^{name} === 1'bx) begin")
            lines.append(f'        $display("unknown data output {name}: %b", {name});')
            lines.append("        data_unknown = data_unknown + 1;")
            lines.append("      end")
    lines.append("    end")
    lines.append('    $display("control errors %0d, data outputs unknown %0d", control_errors, data_unknown);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--memory-gb", type=float, default=10.0, help="address space cap of Icarus")
    args = parser.parse_args()

    # Check the inputs
    if not args.netlist.exists():
        fail(f"netlist {args.netlist} not found")
    models = cell_models()
    if not MACRO_MODELS:
        fail("no macro models in syn/asap7")
    ports = top_ports(args.netlist, args.top)
    controls = [name for direction, name, _ in ports if direction == "output" and CONTROL.search(name)]
    if not controls:
        fail(f"{args.top} has no valid, ready or credit output to check")
    print(f"gate check: {args.top} has {len(ports)} ports, {len(controls)} control outputs", flush=True)

    # Write the testbench
    args.work.mkdir(parents=True, exist_ok=True)
    bench = args.work / "tky_gate_tb.v"
    bench.write_text(testbench(args.top, ports))

    # Compile the netlist with the cell and macro models
    image = args.work / "tky_gate_tb.vvp"
    command = ["iverilog", "-g2005", "-o", str(image), "-s", "tky_gate_tb", str(bench), str(args.netlist)]
    command += [str(m) for m in models] + [str(m) for m in MACRO_MODELS]
    print(f"gate check: compiling {args.netlist} within {args.memory_gb:g} GB", flush=True)
    started = time.monotonic()
    result, peak = run_limited(command, args.memory_gb)
    if result.returncode != 0:
        print(result.stdout[-4000:] + result.stderr[-4000:])
        fail(f"iverilog could not compile the netlist (exit {result.returncode} after "
             f"{time.monotonic() - started:.0f} s, peak {peak:.1f} GB of {args.memory_gb:g} GB)")

    # Run from X and read the verdict
    print(f"gate check: compiled in {time.monotonic() - started:.0f} s, peak {peak:.1f} GB, simulating from X",
          flush=True)
    started = time.monotonic()
    result, peak = run_limited(["vvp", "-n", str(image)], args.memory_gb)
    print(f"gate check: simulated in {time.monotonic() - started:.0f} s, peak of both steps {peak:.1f} GB",
          flush=True)
    (args.work / "vvp.log").write_text(result.stdout + result.stderr)
    print(result.stdout, end="", flush=True)
    verdict = re.search(r"control errors (\d+), data outputs unknown (\d+)", result.stdout)
    if result.returncode != 0 or verdict is None:
        print(result.stderr[-4000:], end="", flush=True)
        fail(f"the simulation did not finish (exit {result.returncode})")
    if int(verdict.group(1)) != 0:
        fail(f"unknown control outputs after reset in {args.top}")
    print(f"gate check: PASS, {len(controls)} control outputs of {args.top} known in the "
          f"{CHECK_CYCLES} cycles after reset", flush=True)


if __name__ == "__main__":
    main()
