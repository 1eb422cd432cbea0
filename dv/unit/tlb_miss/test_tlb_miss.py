"""DTLB miss unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [REPO / "rtl/tky_tlb_miss.v", REPO / "dv/sva/tky_tlb_miss_sva.sv"]


def test_tlb_miss():
    tky_runner.run("tky_tlb_miss", SOURCES, "tb_tlb_miss", HERE, seed=21)


def test_tlb_miss_one_thread():
    tky_runner.run("tky_tlb_miss", SOURCES, "tb_tlb_miss", HERE, parameters={"THREADS": 1},
                   tag="t1", seed=22, extra_env={"TB_THREADS": "1"})
