"""Context slot and memory dependence predictor unit testbenches."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
CTX_SOURCES = [REPO / "rtl/tky_ctx.v", REPO / "dv/sva/tky_ctx_sva.sv"]


def test_ctx():
    tky_runner.run("tky_ctx", CTX_SOURCES, "tb_ctx", HERE, seed=41, extra_env={"TB_THREADS": "2"})


def test_ctx_one_thread():
    tky_runner.run("tky_ctx", CTX_SOURCES, "tb_ctx", HERE, parameters={"THREADS": 1},
                   tag="t1", seed=42, extra_env={"TB_THREADS": "1"})


MDP_SOURCES = [
    REPO / "rtl/tky_ram_1r1w.v",
    REPO / "rtl/tky_mdp_bits.v",
    REPO / "rtl/tky_mdp_conf.v",
    REPO / "rtl/tky_mdp_table.v",
    REPO / "rtl/tky_mdp_sq.v",
    REPO / "rtl/tky_mdp_lookup.v",
    REPO / "rtl/tky_mdp_train.v",
    REPO / "rtl/tky_mdp.v",
    REPO / "dv/sva/tky_mdp_table_sva.sv",
    REPO / "dv/sva/tky_mdp_conf_sva.sv",
    REPO / "dv/sva/tky_mdp_sva.sv",
]


def test_mdp():
    sizes = {"THREADS": 2, "LQ_DEPTH": 64, "SQ_DEPTH": 48}
    tky_runner.run("tky_mdp", MDP_SOURCES, "tb_mdp", HERE, seed=43,
                   extra_env={f"TB_{k}": str(v) for k, v in sizes.items()})


def test_mdp_small_one_thread():
    sizes = {"THREADS": 1, "LQ_DEPTH": 32, "SQ_DEPTH": 24}
    tky_runner.run("tky_mdp", MDP_SOURCES, "tb_mdp", HERE, parameters=sizes, tag="small", seed=44,
                   extra_env={f"TB_{k}": str(v) for k, v in sizes.items()})
