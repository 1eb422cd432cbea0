"""Allocator unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [
    REPO / "rtl/tky_alloc_credit.v",
    REPO / "rtl/tky_alloc_pool.v",
    REPO / "rtl/tky_alloc_reclaim.v",
    REPO / "rtl/tky_lq_reclaim.v",
    REPO / "rtl/tky_sq_reclaim.v",
    REPO / "rtl/tky_alloc.v",
    REPO / "dv/sva/tky_alloc_sva.sv",
    REPO / "dv/sva/tky_alloc_reclaim_sva.sv",
    REPO / "dv/sva/tky_alloc_formal_sva.sv",
    REPO / "dv/sva/tky_alloc_reclaim_formal_sva.sv",
]


def test_alloc():
    tky_runner.run("tky_alloc", SOURCES, "tb_alloc", HERE, seed=41)


def test_alloc_small_one_thread():
    tky_runner.run("tky_alloc", SOURCES, "tb_alloc", HERE,
                   parameters={"THREADS": 1, "LQ_DEPTH": 32, "SQ_DEPTH": 24, "MSHR_COUNT": 8},
                   tag="t1_small", seed=42,
                   extra_env={"TB_THREADS": "1", "TB_LQ_DEPTH": "32", "TB_SQ_DEPTH": "24",
                              "TB_MSHRS": "8"})


def test_alloc_small_two_threads():
    tky_runner.run("tky_alloc", SOURCES, "tb_alloc", HERE,
                   parameters={"LQ_DEPTH": 32, "SQ_DEPTH": 24, "MSHR_COUNT": 8},
                   tag="small", seed=43,
                   extra_env={"TB_LQ_DEPTH": "32", "TB_SQ_DEPTH": "24", "TB_MSHRS": "8"})
