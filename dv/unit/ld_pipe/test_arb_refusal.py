"""Load pipe arbiter refusal limit"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

# Rule and encodings from the specification
REFUSAL_LIMIT = 16
SIZE_D = 3
SET_SHIFT, BANK_SHIFT = 6, 3
ROB_W, LQ_IDX_W, SET_W, BANK_W, VA_W = 8, 6, 6, 3, 64

# Thread 1 reads bank 2 of set 5, thread 0 reads banks 6 and 7 of set 40 with one split load
STARVED_BANK = 2
STARVED_VA = 0x7000 | (5 << SET_SHIFT) | (STARVED_BANK << BANK_SHIFT)
SPLIT_VA = 0x3000 | (40 << SET_SHIFT) | (6 << BANK_SHIFT) | 4


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def field(signal, index, width):
    return (int(signal.value) >> (index * width)) & ((1 << width) - 1)


async def reset(dut):
    """Tie every other source off and hold reset for two cycles."""
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    for name in ("rpl_valid", "rpl_lq_idx", "rpl_tid", "rpl_rob", "rpl_va", "rpl_size", "rpl_signed",
                 "rpl_prefault", "rpl_prefault_va", "lch_valid", "lch_lq_idx", "lch_tid", "lch_rob",
                 "lch_va", "lch_size", "lch_signed", "ctrl_bank_busy_next", "ctrl_set_wr_next_valid",
                 "ctrl_set_wr_next_set", "ctrl_set_wr_next_banks", "flush_valid", "flush_rob",
                 "s_ldis_valid", "s_ldis_lq_idx", "s_ldis_base", "s_ldis_offset", "s_ldis_tid",
                 "s_ldis_rob", "s_ldis_size", "s_ldis_signed"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(2):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


def offer(dut, rob):
    """Present a thread 0 split load on issue port 0 and a thread 1 word load on port 1."""
    dut.s_ldis_valid.value = 0b11
    dut.s_ldis_lq_idx.value = pack([rob % 32, 32 + rob % 32], LQ_IDX_W)
    dut.s_ldis_base.value = pack([SPLIT_VA, STARVED_VA], VA_W)
    dut.s_ldis_offset.value = 0
    dut.s_ldis_tid.value = pack([0, 1], 1)
    dut.s_ldis_rob.value = pack([rob, rob], ROB_W)
    dut.s_ldis_size.value = pack([SIZE_D, SIZE_D], 2)
    dut.s_ldis_signed.value = 0


async def refusal_run(dut, window):
    """Hold thread 1's bank busy for `window` cycles, then free it and return the picks of the next cycle."""
    # Publish the busy bank a cycle ahead, as the control pipe does
    dut.s_ldis_valid.value = 0
    dut.ctrl_bank_busy_next.value = 1 << STARVED_BANK
    await RisingEdge(dut.clk)

    refused = 0
    for cycle in range(window + 1):
        offer(dut, cycle)
        if cycle == window - 1:
            dut.ctrl_bank_busy_next.value = 0
        await ReadOnly()
        park = int(dut.rec_park.value)
        if cycle < window:
            # The bank read of the control pipe wins, so the split load takes both pipes
            assert park & 0b10, f"window {window}, cycle {cycle}: thread 1 granted on a busy bank"
            assert not park & 0b01, f"window {window}, cycle {cycle}: thread 0 refused beside a blocked load"
            refused += 1
        await RisingEdge(dut.clk)
    dut.s_ldis_valid.value = 0

    # Read the picks of the last cycle from the E1 registers
    await ReadOnly()
    picks = [(int(dut.e1_valid.value) >> pipe & 1, field(dut.e1_tid, pipe, 1)) for pipe in range(2)]
    await RisingEdge(dut.clk)
    return refused, park, picks


@cocotb.test()
async def test_refusal_limit(dut):
    """A thread refused 16 cycles in a row wins the next slot, whichever thread the round-robin would pick."""
    await reset(dut)
    for window in range(REFUSAL_LIMIT, REFUSAL_LIMIT + 4):
        refused, park, picks = await refusal_run(dut, window)
        dut._log.info(f"window {window}: thread 1 refused {refused} cycles, then parks {park:02b}, pipes {picks}")
        assert not park & 0b10, f"window {window}: thread 1 refused again after {refused} cycles"
        assert picks[0] == (1, 1), f"window {window}: pipe 0 took {picks[0]}, not thread 1"
        assert park & 0b01, f"window {window}: the split load of thread 0 went beside the winner"


def test_arb_refusal():
    import tky_runner

    repo = HERE.parents[2]
    rtl = repo / "rtl"
    tky_runner.run(
        toplevel="tky_pipe_arb",
        sources=[rtl / "tky_agu.v", rtl / "tky_pipe_arb.v", repo / "dv" / "sva" / "tky_pipe_arb_sva.sv"],
        test_module="test_arb_refusal",
        test_dir=HERE,
        parameters={"THREADS": 2},
        tag="refusal",
        seed=7,
    )
