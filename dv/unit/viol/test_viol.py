"""Violation search and replay request unit testbenches."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
VIOL_CHECKER = REPO / "dv/sva/tky_lq_viol_formal_sva.sv"
EXEC_CHECKER = REPO / "dv/sva/tky_lq_exec_formal_sva.sv"
RPL_SOURCES = [REPO / "rtl/tky_rpl_ldld.v", REPO / "rtl/tky_rpl.v", REPO / "dv/sva/tky_rpl_sva.sv"]
SELECT = REPO / "rtl/tky_index_select.v"
EXEC_SOURCES = [SELECT, REPO / "rtl/tky_lq_exec_half.v", REPO / "rtl/tky_lq_exec.v", EXEC_CHECKER]


def test_rpl():
    tky_runner.run("tky_rpl", RPL_SOURCES, "tb_rpl", HERE, seed=41)


def test_rpl_one_thread():
    tky_runner.run("tky_rpl", RPL_SOURCES, "tb_rpl", HERE, parameters={"THREADS": 1}, tag="t1",
                   seed=42, extra_env={"TB_THREADS": "1"})


def test_lq_viol():
    tky_runner.run("tky_lq_viol", [SELECT, REPO / "rtl/tky_lq_viol.v", VIOL_CHECKER], "tb_lq_viol", HERE, seed=43)


def test_lq_viol_small_one_thread():
    tky_runner.run("tky_lq_viol", [SELECT, REPO / "rtl/tky_lq_viol.v", VIOL_CHECKER], "tb_lq_viol", HERE,
                   parameters={"THREADS": 1, "LQ_DEPTH": 32, "SQ_DEPTH": 24}, tag="t1_lq32",
                   seed=44, extra_env={"TB_THREADS": "1", "TB_LQ_DEPTH": "32", "TB_SQ_DEPTH": "24"})


def test_lq_exec():
    tky_runner.run("tky_lq_exec", EXEC_SOURCES, "tb_lq_exec", HERE, seed=45)


def test_lq_exec_small():
    tky_runner.run("tky_lq_exec", EXEC_SOURCES, "tb_lq_exec", HERE,
                   parameters={"LQ_DEPTH": 32, "SQ_DEPTH": 24}, tag="lq32_sq24", seed=46,
                   extra_env={"TB_LQ_DEPTH": "32", "TB_SQ_DEPTH": "24"})
