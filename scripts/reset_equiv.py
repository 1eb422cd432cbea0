#!/usr/bin/env python3
"""Prove a mutated module equal to the original from reset, with a sequential miter in SymbiYosys."""

import argparse
import json
import re
import subprocess
import sys
import textwrap
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True, help="module to compare, read from <rtl>/<module>.v")
    parser.add_argument("--gold", type=Path, default=REPO / "rtl", help="folder of the original RTL")
    parser.add_argument("--gate", type=Path, required=True, help="folder of the mutated RTL")
    parser.add_argument("--work", type=Path, required=True, help="folder for the proof")
    parser.add_argument("--reset", default="rst_n", help="active-low synchronous reset input")
    parser.add_argument("--qualify", action="append", default=[], metavar="OUTPUT=VALID",
                        help="compare OUTPUT only while the original drives VALID high")
    parser.add_argument("--define", action="append", default=[], metavar="NAME",
                        help="Verilog define for both sides, such as TKY_ASAP7_MACROS")
    parser.add_argument("--model", action="append", default=[], type=Path, metavar="FILE",
                        help="model read beside the module on both sides, such as a macro model")
    parser.add_argument("--params", action="append", default=[], metavar="NAME=VALUE,...",
                        help="parameter set to prove at; each set is proved in turn, the defaults without one")
    parser.add_argument("--engine", choices=["miter", "equiv", "step"], default="miter",
                        help="miter: sequential miter from reset in SymbiYosys; equiv: yosys equiv_induct over "
                             "the signals of the same name, for a change that reaches no output; step: one "
                             "induction step over the flops, which must be equal but for the --except entries")
    parser.add_argument("--except", dest="exceptions", action="append", default=[], metavar="ARRAY=GUARD:VALUE",
                        help="step: entry i of the flop array ARRAY may differ while entry i of GUARD is VALUE")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()
    args.gold, args.gate, args.work = (path.resolve() for path in (args.gold, args.gate, args.work))
    args.model = [(path if path.is_absolute() else REPO / path).resolve() for path in args.model]
    return args


def parse_params(text):
    return [tuple(item.split("=", 1)) for item in text.split(",") if item]


def read_script(side, folder, module, args, params=()):
    """Read one side with the children it instantiates, flattened and renamed to the side. The step engine
    turns every flop into an input for its present value and an output for its next value."""
    defines = " ".join(f"-D{name}" for name in args.define)
    models = "".join(f"read_verilog -sv {defines} {path}\n" for path in args.model)
    chparams = " ".join(f"-chparam {name} {value}" for name, value in params)
    evert = "expose -evert-dff t:$dff" if args.engine == "step" else ""

    # Keep read registers out of the memories, because expose skips a flop without a public name
    memory = "memory -nordff" if args.engine == "step" else "memory"
    return models + textwrap.dedent(f"""
        read_verilog -sv {defines} -I{folder} {folder / (module + '.v')}
        hierarchy -top {module} -libdir {folder} {chparams}
        proc
        flatten
        {memory}
        opt_clean
        {evert}
        rename {module} {side}
        design -stash {side}
    """)


def module_ports(args):
    """Read the original module once in yosys and return its ports."""
    args.work.mkdir(parents=True, exist_ok=True)
    script = args.work / "ports.ys"
    script.write_text(read_script("gold", args.gold, args.module, args) + textwrap.dedent(f"""
        design -load gold
        write_json {args.work / 'ports.json'}
    """))
    print(f"reset_equiv: reading the ports of {args.module}", flush=True)
    subprocess.run(["yosys", "-q", "-s", str(script)], check=True, cwd=args.work)
    ports = json.loads((args.work / "ports.json").read_text())["modules"]["gold"]["ports"]
    return {name: (port["direction"], len(port["bits"])) for name, port in ports.items()}


def write_wrapper(args, ports):
    """Hold the reset low in the first cycle, leave every other input free and compare every output.
    An output named in a qualifier is compared only while its valid is high in the original."""
    inputs = [(name, width) for name, (direction, width) in ports.items() if direction == "input"]
    outputs = [(name, width) for name, (direction, width) in ports.items() if direction == "output"]
    if args.reset not in dict(inputs):
        raise SystemExit(f"reset_equiv: {args.module} has no input {args.reset}")
    qualifiers = dict(item.split("=", 1) for item in args.qualify)
    lines = ["module reset_equiv_top ("]
    lines += [f"    input wire [{width - 1}:0] {name}," for name, width in inputs]
    lines += ["    output wire done", ");", "",
              "  reg started = 1'b0;", "", "  always @(posedge clk) started <= 1'b1;", ""]
    for side in ("gold", "gate"):
        lines += [f"  wire [{width - 1}:0] {side}_{name};" for name, width in outputs]
        lines += ["", f"  {side} u_{side} ("]
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({side}_{name})" for name, _ in outputs]
        lines += [",\n".join(connections), "  );", ""]
    lines += ["  assign done = started;", "", "  always @* begin", f"    if (!started) assume (!{args.reset});"]
    for name, _ in outputs:
        if name in qualifiers:
            lines.append(f"    if (gold_{qualifiers[name]}) assert (gold_{name} == gate_{name});")
        else:
            lines.append(f"    assert (gold_{name} == gate_{name});")
    lines += ["  end", "endmodule", ""]
    (args.work / "reset_equiv_top.sv").write_text("\n".join(lines))


def wire_name(side, name):
    return f"{side}_" + re.sub(r"\W", "_", name)


def port_name(name):
    """Escape a flop port such as state_reg[3].q."""
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def prove_step(args, ports):
    """Prove that equal flops, but for the --except entries whose guard holds, stay so and give equal outputs.
    Both copies read the same inputs and the same present flop values, apart from the excepted entries of
    the mutated copy, which are free while their guard holds. Flattening then merges the identical logic of
    the two copies, so the SAT problem holds little more than the cone of those entries. Both copies start
    from the same state, which the relation holds, so the step proves them equal from every common start."""
    inputs = [(name, width) for name, (direction, width) in ports.items() if direction == "input"]
    outputs = [(name, width) for name, (direction, width) in ports.items() if direction == "output"]
    present = dict(inputs)
    loose, checks = {}, {}
    for item in args.exceptions:
        array, rest = item.split("=", 1)
        guard, value = rest.rsplit(":", 1)
        entries = [name[:-2] for name in present if re.fullmatch(re.escape(array) + r"\[\d+\]\.q", name)]
        if not entries:
            raise SystemExit(f"reset_equiv: --except {item} names no flop array of {args.module}")
        for entry in entries:
            guard_entry = guard + entry[len(array):]
            if guard_entry + ".q" not in present:
                raise SystemExit(f"reset_equiv: {args.module} has no flop {guard_entry}")
            loose[entry + ".q"] = f"{wire_name('in', guard_entry + '.q')} == {value}"
            checks[entry + ".d"] = f"{wire_name('gold', guard_entry + '.d')} != {value}"
    print(f"reset_equiv: {args.module} has {sum(name.endswith('.q') for name in present)} flops, "
          f"{len(loose)} of them excepted", flush=True)

    # Write the step wrapper
    lines = ["module reset_equiv_step ("]
    lines += [f"    input wire [{width - 1}:0] {wire_name('in', name)}," for name, width in inputs]
    lines += [f"    input wire [{present[name] - 1}:0] {wire_name('free', name)}," for name in loose]
    lines += ["    output wire done", ");", ""]
    for side in ("gold", "gate"):
        lines += [f"  wire [{width - 1}:0] {wire_name(side, name)};" for name, width in outputs]
        lines += ["", f"  {side} u_{side} ("]
        connections = []
        for name, _ in inputs:
            source = wire_name("free" if side == "gate" and name in loose else "in", name)
            connections.append(f"      .{port_name(name)}({source})")
        connections += [f"      .{port_name(name)}({wire_name(side, name)})" for name, _ in outputs]
        lines += [",\n".join(connections), "  );", ""]
    lines += ["  assign done = 1'b1;", "", "  always @* begin"]
    for name, condition in loose.items():
        lines.append(f"    if (!({condition})) assume ({wire_name('free', name)} == {wire_name('in', name)});")
    for name, _ in outputs:
        check = f"assert ({wire_name('gold', name)} == {wire_name('gate', name)});"
        lines.append(f"    if ({checks[name]}) {check}" if name in checks else f"    {check}")
    lines += ["  end", "endmodule", ""]
    (args.work / "reset_equiv_step.sv").write_text("\n".join(lines))

    # Prove the step with the SAT solver of yosys
    script = args.work / "step.ys"
    script.write_text(read_script("gold", args.gold, args.module, args) + read_script("gate", args.gate, args.module, args)
                      + textwrap.dedent(f"""
        design -reset
        design -copy-from gold -as gold gold
        design -copy-from gate -as gate gate
        read_verilog -formal {args.work / 'reset_equiv_step.sv'}
        hierarchy -top reset_equiv_step
        proc
        chformal -lower
        flatten
        opt -fast
        stat
        sat -prove-asserts -set-assumes -verify reset_equiv_step
    """))
    print(f"reset_equiv: {args.module} step started", flush=True)
    try:
        result = subprocess.run(["yosys", "-s", str(script)], cwd=args.work, capture_output=True, text=True,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"reset_equiv: {args.module} step timed out after {args.timeout} s", flush=True)
        return False
    (args.work / "step.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "SAT proof finished - no model found: SUCCESS!" in result.stdout
    print(f"reset_equiv: {args.module} step {'passed' if passed else 'did not pass'}", flush=True)
    if not passed:
        print("\n".join((result.stdout + result.stderr).splitlines()[-15:]), flush=True)
    return passed


def write_sby(args):
    """Start every flop of both copies at zero, so the copies differ only by what reset does."""
    text = textwrap.dedent(f"""
        [tasks]
        bmc
        prove

        [options]
        bmc: mode bmc
        bmc: depth 12
        prove: mode prove

        [engines]
        bmc: smtbmc bitwuzla
        prove: abc pdr

        [script]
    """)
    text += read_script("gold", args.gold, args.module, args) + read_script("gate", args.gate, args.module, args)
    text += textwrap.dedent(f"""
        design -copy-from gold -as gold gold
        design -copy-from gate -as gate gate
        setundef -zero -init gold gate
        read_verilog -formal reset_equiv_top.sv
        prep -top reset_equiv_top

        [files]
        {args.work / 'reset_equiv_top.sv'}
    """)
    path = args.work / "reset_equiv.sby"
    path.write_text(text)
    return path


def run_task(args, sby, task):
    print(f"reset_equiv: {args.module} {task} started", flush=True)
    try:
        result = subprocess.run(["sby", "-f", str(sby), task], cwd=args.work, capture_output=True, text=True,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"reset_equiv: {args.module} {task} timed out after {args.timeout} s", flush=True)
        return False
    (args.work / f"{task}.log").write_text(result.stdout + result.stderr)
    passed = "DONE (PASS" in result.stdout
    print(f"reset_equiv: {args.module} {task} {'passed' if passed else 'did not pass'}", flush=True)
    if not passed:
        print("\n".join(result.stdout.splitlines()[-15:]), flush=True)
    return passed


def prove_equiv(args, params):
    """Match the signals of both sides by name and prove all matches together by induction. Both sides are
    mapped to single-bit gates and nets first, so that a bit that reaches no output is removed and not matched."""
    label = ",".join(f"{name}={value}" for name, value in params) or "defaults"
    script = args.work / f"equiv_{label.replace(',', '_').replace('=', '')}.ys"
    text = read_script("gold", args.gold, args.module, args, params)
    text += read_script("gate", args.gate, args.module, args, params)
    text += textwrap.dedent("""
        design -reset
        design -copy-from gold -as gold gold
        design -copy-from gate -as gate gate
        techmap
        opt_clean
        splitnets
        opt_clean -purge
        equiv_make gold gate equiv
        hierarchy -top equiv
        equiv_induct -seq 1
        equiv_status -assert
    """)
    script.write_text(text)
    print(f"reset_equiv: {args.module} equiv at {label} started", flush=True)
    try:
        result = subprocess.run(["yosys", "-s", str(script)], cwd=args.work, capture_output=True, text=True,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"reset_equiv: {args.module} equiv at {label} timed out after {args.timeout} s", flush=True)
        return False
    (script.with_suffix(".log")).write_text(result.stdout + result.stderr)
    status = [line.strip() for line in result.stdout.splitlines() if "cells" in line and
              ("Found" in line or "proven" in line)]
    found = [int(count) for count in re.findall(r"^Found (\d+) \$equiv cells in", result.stdout, re.MULTILINE)]
    passed = result.returncode == 0 and bool(found) and found[-1] > 0
    for line in status[-3:]:
        print(f"reset_equiv: {line}", flush=True)
    print(f"reset_equiv: {args.module} equiv at {label} {'passed' if passed else 'did not pass'}", flush=True)
    if not passed:
        print("\n".join((result.stdout + result.stderr).splitlines()[-15:]), flush=True)
    return passed


def main():
    args = parse_args()
    args.work.mkdir(parents=True, exist_ok=True)
    if args.engine == "equiv":
        sets = [parse_params(text) for text in args.params] or [[]]
        return 0 if all(prove_equiv(args, params) for params in sets) else 1
    if args.params:
        raise SystemExit("reset_equiv: the miter proves at the module defaults only")
    ports = module_ports(args)
    if args.engine == "step":
        return 0 if prove_step(args, ports) else 1
    if args.exceptions:
        raise SystemExit("reset_equiv: --except needs --engine=step")
    write_wrapper(args, ports)
    sby = write_sby(args)
    if not run_task(args, sby, "bmc"):
        return 1
    return 0 if run_task(args, sby, "prove") else 1


if __name__ == "__main__":
    sys.exit(main())
