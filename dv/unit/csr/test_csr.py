"""Register block unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [REPO / "rtl/tky_csr.v", REPO / "dv/sva/tky_csr_sva.sv"]


def test_csr():
    tky_runner.run("tky_csr", SOURCES, "tb_csr", HERE, seed=31)


def test_csr_small_one_thread():
    sizes = {"THREADS": 1, "LQ_DEPTH": 32, "SQ_DEPTH": 24, "MSHR_COUNT": 8}
    tky_runner.run("tky_csr", SOURCES, "tb_csr", HERE, parameters=sizes, tag="small", seed=32,
                   extra_env={f"TB_{k}": str(v) for k, v in sizes.items()})
