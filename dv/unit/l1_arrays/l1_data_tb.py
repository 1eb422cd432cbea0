"""Data bank testbench."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from l1_array_models import BANKS, LINE_BITS, SETS, WORD_BITS, WAYS, MaskedRows
from l1_tb_util import Unit, idle_all, known_value

CYCLES = 3000
LINE_FULL = (1 << LINE_BITS) - 1


def random_line_mask(rng):
    kind = rng.randrange(3)
    if kind == 0:
        return LINE_FULL
    if kind == 1:
        return ((1 << WORD_BITS) - 1) << (WORD_BITS * rng.randrange(WAYS))
    return rng.getrandbits(LINE_BITS)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def data_random(top):
    """Pipe and control-pipe reads against masked bank writes."""
    idle_all(top)
    dut = Unit(top, "data_")
    rng = random.Random(int(os.environ.get("TKY_SEED", "12")))
    banks = [MaskedRows(SETS, LINE_BITS) for _ in range(BANKS)]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    pipe_expected = [None, None]
    ctrl_expected = {}
    pipe_checks = 0
    ctrl_checks = 0
    shared = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        # Check last cycle's reads
        pipe_data, pipe_known = known_value(dut.pipe_rd_data)
        for pipe in range(2):
            if pipe_expected[pipe] is None:
                continue
            data, known = pipe_expected[pipe]
            got = (pipe_data >> (pipe * LINE_BITS)) & LINE_FULL
            got_known = (pipe_known >> (pipe * LINE_BITS)) & known
            assert got_known == known, f"cycle {cycle}: pipe {pipe} read unknown bits"
            assert got & known == data & known, f"cycle {cycle}: pipe {pipe} row differs from the model"
            pipe_checks += 1
        ctrl_data, ctrl_known = known_value(dut.ctrl_rd_data)
        for bank, (data, known) in ctrl_expected.items():
            got = (ctrl_data >> (bank * LINE_BITS)) & LINE_FULL
            got_known = (ctrl_known >> (bank * LINE_BITS)) & known
            assert got_known == known, f"cycle {cycle}: bank {bank} read unknown bits"
            assert got & known == data & known, f"cycle {cycle}: control read of bank {bank} differs"
            ctrl_checks += 1

        # Fill every row first, then random traffic
        filling = cycle < SETS
        wr_set = cycle if filling else rng.randrange(SETS)
        wr_banks = 0xFF if filling else (rng.getrandbits(BANKS) if rng.random() < 0.5 else 0)
        masks = [LINE_FULL if filling else random_line_mask(rng) for _ in range(BANKS)]
        datas = [rng.getrandbits(LINE_BITS) for _ in range(BANKS)]

        ctrl_banks = 0 if filling or rng.random() < 0.6 else rng.getrandbits(BANKS)
        ctrl_set = rng.randrange(SETS) if rng.random() < 0.7 else wr_set
        ctrl_expected = {b: banks[b].read(ctrl_set) for b in range(BANKS) if (ctrl_banks >> b) & 1}

        # Keep loads off control banks and off the written row
        free_banks = [b for b in range(BANKS) if not (ctrl_banks >> b) & 1]
        rd_en = 0
        rd_bank = 0
        rd_set = 0
        chosen = []
        for pipe in range(2):
            enable = not filling and free_banks and rng.random() < 0.8
            if not enable:
                pipe_expected[pipe] = None
                chosen.append(None)
                continue
            if pipe == 1 and chosen[0] is not None and rng.random() < 0.3:
                bank, set_index = chosen[0]
                shared += 1
            else:
                bank = rng.choice(free_banks)
                set_index = rng.randrange(SETS)
                if (wr_banks >> bank) & 1 and set_index == wr_set:
                    set_index = (set_index + 1) % SETS
                if pipe == 1 and chosen[0] is not None and chosen[0][0] == bank:
                    set_index = chosen[0][1]
            chosen.append((bank, set_index))
            rd_en |= 1 << pipe
            rd_bank |= bank << (3 * pipe)
            rd_set |= set_index << (6 * pipe)
            pipe_expected[pipe] = banks[bank].read(set_index)

        dut.rd_en.value = rd_en
        dut.rd_bank.value = rd_bank
        dut.rd_set.value = rd_set
        dut.ctrl_rd_en_banks.value = ctrl_banks
        dut.ctrl_rd_set.value = ctrl_set
        dut.wr_en.value = wr_banks
        dut.wr_set.value = wr_set
        dut.wr_mask.value = sum(m << (b * LINE_BITS) for b, m in enumerate(masks))
        dut.wr_data.value = sum(d << (b * LINE_BITS) for b, d in enumerate(datas))

        # Advance the model as the edge will
        for bank in range(BANKS):
            if (wr_banks >> bank) & 1:
                banks[bank].write(wr_set, masks[bank], datas[bank])

        if cycle % 1000 == 0:
            dut._log.info(f"cycle {cycle}: {pipe_checks} pipe and {ctrl_checks} control reads checked")

    dut._log.info(f"done: {pipe_checks} pipe reads, {ctrl_checks} control reads, {shared} shared-bank pairs")
    assert pipe_checks > CYCLES, "too few pipe reads checked"
    assert ctrl_checks > CYCLES // 2, "too few control reads checked"
    assert shared > 50, "too few shared-bank reads"
