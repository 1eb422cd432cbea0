"""Predicted launch unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [
    REPO / "rtl/tky_lq_pred_pick.v",
    REPO / "rtl/tky_lq_pred_offer.v",
    REPO / "rtl/tky_lq_pred_addr.v",
    REPO / "rtl/tky_lq_pred_launch.v",
    REPO / "rtl/tky_lq_pred_verify.v",
    REPO / "rtl/tky_lq_pred.v",
    REPO / "dv/sva/tky_lq_pred_sva.sv",
]


def test_lq_pred():
    tky_runner.run("tky_lq_pred", SOURCES, "tb_lq_pred", HERE, seed=51)


def test_lq_pred_lq32():
    tky_runner.run("tky_lq_pred", SOURCES, "tb_lq_pred", HERE, parameters={"LQ_DEPTH": 32},
                   tag="lq32", seed=52, extra_env={"TB_LQ_DEPTH": "32"})
