#!/usr/bin/env python3
"""Top-level cocotb tests on the synthesized netlist of tky_lsu."""

import argparse
import os
import resource
import sys
import time
from pathlib import Path
import xml.etree.ElementTree as ET

REPO = Path(__file__).resolve().parents[2]
TEST_MODULE = "tky_top_tests"
DEFAULT_BUILD = dict(THREADS=2, LQ_DEPTH=64, SQ_DEPTH=48, MSHR_COUNT=16)


def fail(message):
    print(f"gate top test: FAIL: {message}", flush=True)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, help="synthesized netlist of tky_lsu")
    parser.add_argument("--rtl", action="store_true", help="run the RTL of rtl/tky_lsu.f instead of a netlist")
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--tests", default="smoke", help="comma-separated tests of tky_top_tests")
    parser.add_argument("--simulator", default="icarus", choices=("icarus", "verilator"))
    parser.add_argument("--memory-gb", type=float, default=10.0, help="address space cap of the build and the run")
    args = parser.parse_args()

    # Check the inputs
    flow_home = os.environ.get("FLOW_HOME")
    if args.rtl:
        sys.path.insert(0, str(REPO / "syn" / "scripts"))
        from unit_params import source_files

        sources = source_files(REPO / "rtl" / "tky_lsu.f")
        name = "the RTL"
    else:
        if args.netlist is None or not args.netlist.exists():
            fail(f"netlist {args.netlist} not found")
        if not flow_home:
            fail("FLOW_HOME is not set")
        cells = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
        models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
        macros = sorted((REPO / "syn" / "asap7").glob("*_model.v"))
        if not macros or not (cells / "empty.v").exists():
            fail("cell or macro models missing")
        sources = [str(args.netlist)] + [str(m) for m in models + macros]
        name = "the netlist"

    from cocotb_tools.runner import get_runner

    for folder in ("common", "models", "top"):
        sys.path.insert(0, str(REPO / "dv" / folder))
    tests = args.tests.split(",")

    # Cap the memory of every tool started from here
    limit = int(args.memory_gb * 2**30)
    resource.setrlimit(resource.RLIMIT_AS, (limit, limit))

    # Build the sources with the models. Verilator has no unknown state, so
    # its registers start from random values instead.
    runner = get_runner(args.simulator)
    build_args = []
    plusargs = []
    if args.simulator == "verilator":
        build_args = ["--timing", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"]
        plusargs = ["+verilator+rand+reset+2"]
    elif args.rtl:
        build_args = ["-g2012"]
    print(f"gate top test: building {name} for {args.simulator}", flush=True)
    started = time.monotonic()
    try:
        runner.build(
            sources=sources,
            includes=[str(REPO / "rtl")],
            hdl_toplevel="tky_lsu",
            build_dir=str(args.work),
            build_args=build_args,
            timescale=("1ns", "1ps"),
            always=True,
        )
    except (Exception, SystemExit) as error:
        fail(f"the build of {name} stopped: {error}")
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    print(f"gate top test: built in {time.monotonic() - started:.0f} s, peak {peak:.1f} GB", flush=True)

    # Run the selected tests on the default build's environment
    results = args.work / "results.xml"
    results.unlink(missing_ok=True)
    print(f"gate top test: running {', '.join(tests)}", flush=True)
    try:
        runner.test(
            test_module=TEST_MODULE,
            hdl_toplevel="tky_lsu",
            build_dir=str(args.work),
            test_dir=str(args.work),
            results_xml=str(results),
            plusargs=plusargs,
            extra_env={
                "COCOTB_TEST_FILTER": f"^{TEST_MODULE}\\.({'|'.join(tests)})$",
                "TKY_THREADS": str(DEFAULT_BUILD["THREADS"]),
                "TKY_LQ_DEPTH": str(DEFAULT_BUILD["LQ_DEPTH"]),
                "TKY_SQ_DEPTH": str(DEFAULT_BUILD["SQ_DEPTH"]),
                "TKY_MSHR_COUNT": str(DEFAULT_BUILD["MSHR_COUNT"]),
                "TKY_SEED": "1",
                "PYTHONPATH": os.pathsep.join(str(REPO / "dv" / f) for f in ("common", "models", "top")),
            },
        )
    except (Exception, SystemExit) as error:
        fail(f"the run on {name} stopped: {error}")

    # Read the verdict
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    print(f"gate top test: peak of the build and the run {peak:.1f} GB", flush=True)
    if not results.exists():
        fail(f"no results file {results}")
    cases = list(ET.parse(results).getroot().iter("testcase"))
    if len(cases) != len(tests):
        fail(f"{len(cases)} results for {len(tests)} tests")
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    if failed:
        fail(f"failed on {name}: {', '.join(failed)}")
    print(f"gate top test: PASS, {', '.join(tests)} on {name} in {args.simulator}, "
          f"{time.monotonic() - started:.0f} s in all", flush=True)


if __name__ == "__main__":
    main()
