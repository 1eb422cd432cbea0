"""Load queue unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [
    REPO / "rtl/tky_lq_pick.v",
    REPO / "rtl/tky_lq_entry.v",
    REPO / "rtl/tky_lq_wait.v",
    REPO / "rtl/tky_lq_addr.v",
    REPO / "rtl/tky_lq.v",
    REPO / "dv/sva/tky_lq_sva.sv",
    REPO / "dv/sva/tky_lq_pick_sva.sv",
]


def test_lq():
    tky_runner.run("tky_lq", SOURCES, "tb_lq", HERE, seed=31)


def test_lq_small_one_thread():
    tky_runner.run("tky_lq", SOURCES, "tb_lq", HERE,
                   parameters={"THREADS": 1, "LQ_DEPTH": 32, "SQ_DEPTH": 24},
                   tag="t1_lq32", seed=32,
                   extra_env={"TB_THREADS": "1", "TB_LQ_DEPTH": "32", "TB_SQ_DEPTH": "24"})


def test_lq_small_two_threads():
    tky_runner.run("tky_lq", SOURCES, "tb_lq", HERE,
                   parameters={"LQ_DEPTH": 32, "SQ_DEPTH": 24},
                   tag="lq32", seed=33,
                   extra_env={"TB_LQ_DEPTH": "32", "TB_SQ_DEPTH": "24"})
