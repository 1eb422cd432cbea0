"""DTLB unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [REPO / "rtl/tky_dtlb_table.v", REPO / "rtl/tky_dtlb_port.v", REPO / "rtl/tky_dtlb.v",
           REPO / "dv/sva/tky_dtlb_sva.sv"]


def test_dtlb():
    tky_runner.run("tky_dtlb", SOURCES, "tb_dtlb", HERE, seed=11)


def test_dtlb_one_thread():
    tky_runner.run("tky_dtlb", SOURCES, "tb_dtlb", HERE, parameters={"THREADS": 1},
                   tag="t1", seed=12, extra_env={"TB_THREADS": "1"})
