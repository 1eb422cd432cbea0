"""Load-address predictor unit testbench."""

from pathlib import Path

import tky_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
SOURCES = [
    REPO / "rtl/tky_ram_1r1w.v",
    REPO / "rtl/tky_lap_table.v",
    REPO / "rtl/tky_lap_match.v",
    REPO / "rtl/tky_lap_record.v",
    REPO / "rtl/tky_lap_lookup.v",
    REPO / "rtl/tky_lap_count.v",
    REPO / "rtl/tky_lap.v",
    REPO / "dv/sva/tky_lap_sva.sv",
]


def test_lap():
    tky_runner.run("tky_lap", SOURCES, "tb_lap", HERE, seed=41)


def test_lap_lq32():
    tky_runner.run("tky_lap", SOURCES, "tb_lap", HERE, parameters={"LQ_DEPTH": 32},
                   tag="lq32", seed=42, extra_env={"TB_LQ_DEPTH": "32"})
