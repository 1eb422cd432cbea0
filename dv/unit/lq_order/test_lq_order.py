"""Load-load ordering search unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [
    REPO / "rtl/tky_lq_order_half.v",
    REPO / "rtl/tky_lq_order_pick.v",
    REPO / "rtl/tky_lq_order.v",
    REPO / "rtl/tky_rpl_ldld.v",
    HERE / "tky_lq_order_harness.v",
    REPO / "dv/sva/tky_lq_order_sva.sv",
]


def test_lq_order():
    tky_runner.run("tky_lq_order_harness", SOURCES, "tb_lq_order", HERE, seed=41)


def test_lq_order_small_one_thread():
    tky_runner.run("tky_lq_order_harness", SOURCES, "tb_lq_order", HERE,
                   parameters={"THREADS": 1, "LQ_DEPTH": 32},
                   tag="t1_lq32", seed=42,
                   extra_env={"TB_THREADS": "1", "TB_LQ_DEPTH": "32"})
