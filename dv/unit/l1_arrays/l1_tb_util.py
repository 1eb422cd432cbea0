"""Port access and value utilities for the L1 arrays testbench."""


class Unit:
    """One unit of the testbench top, reached through its port prefix."""

    SHARED = ("clk", "rst_n")

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix
        self._log = dut._log

    def __getattr__(self, name):
        if name in self.SHARED:
            return getattr(self._dut, name)
        return getattr(self._dut, self._prefix + name)


INPUTS = (
    "tag_rd_en", "tag_rd_set", "tag_wr_en", "tag_wr_set", "tag_wr_way_mask", "tag_wr_tag",
    "data_rd_en", "data_rd_bank", "data_rd_set", "data_ctrl_rd_en_banks", "data_ctrl_rd_set",
    "data_wr_en", "data_wr_set", "data_wr_mask", "data_wr_data",
    "state_ld_set", "state_ctrl_set", "state_mesi_wr_en", "state_mesi_wr_set",
    "state_mesi_wr_way", "state_mesi_wr_state", "state_ld_touch_valid", "state_ld_touch_set",
    "state_ld_touch_way", "state_ctrl_touch_valid", "state_ctrl_touch_set",
    "state_ctrl_touch_way",
)


def idle_all(dut):
    """Drive every input of every unit to zero and hold reset."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0


def known_value(signal):
    """Return the value and the mask of bits that are 0 or 1."""
    text = str(signal.value).lower()
    value = int(text.replace("x", "0").replace("z", "0"), 2)
    known = int("".join("1" if ch in "01" else "0" for ch in text), 2)
    return value, known
