"""Store queue and CSB testbench against the reference model"""

from pathlib import Path

import pytest
import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [
    REPO / "rtl/tky_amo_sq.v",
    REPO / "rtl/tky_sq_state.v",
    REPO / "rtl/tky_sq_age.v",
    REPO / "rtl/tky_sq_addr.v",
    REPO / "rtl/tky_sq_data.v",
    REPO / "rtl/tky_sq.v",
    REPO / "rtl/tky_sq_fwd.v",
    REPO / "rtl/tky_sq_copy.v",
    REPO / "rtl/tky_csb_merge.v",
    REPO / "rtl/tky_csb.v",
    REPO / "rtl/tky_csb_thread.v",
    HERE / "tky_sqcsb_harness.v",
    REPO / "dv/sva/tky_sq_sva.sv",
    REPO / "dv/sva/tky_sq_age_sva.sv",
    REPO / "dv/sva/tky_csb_thread_sva.sv",
    REPO / "dv/sva/tky_sq_formal_sva.sv",
    REPO / "dv/sva/tky_csb_formal_sva.sv",
    REPO / "dv/sva/tky_csb_thread_formal_sva.sv",
]

BUILDS = [(2, 48, 41), (2, 24, 42), (1, 48, 43), (1, 24, 44)]


@pytest.mark.parametrize("threads,depth,seed", BUILDS)
def test_sqcsb(threads, depth, seed):
    tky_runner.run(
        "tky_sqcsb_harness",
        SOURCES,
        "tb_sqcsb",
        HERE,
        parameters={"THREADS": threads, "SQ_DEPTH": depth},
        tag=f"model_t{threads}_sq{depth}",
        seed=seed,
        extra_env={"TB_THREADS": str(threads), "TB_SQ_DEPTH": str(depth), "TB_SEED": str(seed)},
    )
