"""L1 tag, data and state arrays on the flop build and the macro build."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "common"))

UNITS = ("tky_l1_tag", "tky_l1_data", "tky_l1_state")
TESTBENCHES = ["l1_tag_tb", "l1_data_tb", "l1_state_tb"]


@pytest.mark.parametrize("build", ["flops", "macros"])
def test_l1_arrays(build):
    import tky_runner

    sources = [REPO / "rtl" / "tky_ram_1r1w.v", REPO / "dv" / "sva" / "tky_ram_1r1w_sva.sv"]
    for unit in UNITS:
        sources += [REPO / "rtl" / f"{unit}.v", REPO / "dv" / "sva" / f"{unit}_sva.sv"]
    sources.append(HERE / "tky_l1_arrays_tb.v")
    defines = {}
    if build == "macros":
        defines["TKY_ASAP7_MACROS"] = 1
        sources.append(REPO / "syn" / "asap7" / "fakeregfile_64x64_model.v")
    print(f"running the L1 arrays on the {build} build", flush=True)
    tky_runner.run(
        toplevel="tky_l1_arrays_tb",
        sources=sources,
        test_module=TESTBENCHES,
        test_dir=HERE,
        defines=defines,
        tag=build,
        seed=7,
    )
