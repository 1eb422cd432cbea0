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


def test_register_header():
    import re
    import tb_csr

    # Read every constant of the software header
    text = (REPO / "tky_lsu_regs.h").read_text()
    header = {name: int(value, 16) for name, value in
              re.findall(r"^#define (TKY_\w+)\s+(0x[0-9A-Fa-f]+)u\s*$", text, re.MULTILINE)}
    print(f"header: {len(header)} constants read")

    # Compare the register map with the one the testbench drives
    expected = {
        "TKY_REG_ID": tb_csr.REG_ID, "TKY_REG_CTRL": tb_csr.REG_CTRL, "TKY_REG_STATUS": tb_csr.REG_STATUS,
        "TKY_REG_SSBD": tb_csr.REG_SSBD, "TKY_REG_CLEAR_INTERVAL": tb_csr.REG_INTERVAL,
        "TKY_REG_CTX_FLUSH": tb_csr.REG_CTX_FLUSH, "TKY_REG_ERR_STATUS": tb_csr.REG_ERR_STATUS,
        "TKY_REG_ERR_ADDR_LO": tb_csr.REG_ERR_LO, "TKY_REG_ERR_ADDR_HI": tb_csr.REG_ERR_HI,
        "TKY_REG_IRQ_ENABLE": tb_csr.REG_IRQ_ENABLE,
        "TKY_REG_CNT_BASE": tb_csr.counter_addr(0, 0, 0),
        "TKY_REG_CNT_THREAD_STRIDE": tb_csr.counter_addr(1, 0, 0) - tb_csr.counter_addr(0, 0, 0),
        "TKY_ID_VALUE": tb_csr.ID_VALUE,
    }
    for thread, base in tb_csr.PART_BASE.items():
        for index, kind in enumerate(tb_csr.KINDS):
            expected[f"TKY_REG_T{thread}_{kind.upper()}_PART"] = base + 4 * index
    for name, value in expected.items():
        found = f"{header[name]:#x}" if name in header else "missing"
        print(f"header: {name} = {found}, expected {value:#x}")
        assert header.get(name) == value, f"{name} in tky_lsu_regs.h differs from the register map"

    # Check the identification fields: "TK", version 1.0
    ident = header["TKY_ID_VALUE"]
    assert (ident >> 16, (ident >> 8) & 0xFF, ident & 0xFF) == (0x544B, 1, 0)
