"""Store queue and CSB unit testbench."""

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
    REPO / "dv/unit/sqcsb/tky_sqcsb_harness.v",
    REPO / "dv/sva/tky_sq_sva.sv",
    REPO / "dv/sva/tky_csb_thread_sva.sv",
]


@pytest.mark.parametrize("threads,depth,seed", [(2, 48, 21), (2, 24, 22), (1, 24, 23)])
def test_st_path(threads, depth, seed):
    tky_runner.run(
        "tky_sqcsb_harness",
        SOURCES,
        "tb_st_path",
        HERE,
        parameters={"THREADS": threads, "SQ_DEPTH": depth},
        tag=f"t{threads}_sq{depth}",
        seed=seed,
        extra_env={"TB_THREADS": str(threads), "TB_SQ_DEPTH": str(depth), "TB_SEED": str(seed)},
    )


def test_st_pipe():
    tky_runner.run(
        "tky_st_pipe",
        [REPO / "rtl/tky_st_pipe.v", REPO / "dv/sva/tky_st_pipe_sva.sv"],
        "tb_st_pipe",
        HERE,
        seed=31,
        extra_env={"TB_SEED": "31"},
    )
