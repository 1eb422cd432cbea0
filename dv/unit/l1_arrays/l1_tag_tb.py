"""Tag array testbench."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from l1_array_models import ROW_TAG_BITS, SETS, TAG_BITS, WAYS, MaskedRows
from l1_tb_util import Unit, idle_all, known_value

CYCLES = 3000


@cocotb.test(timeout_time=100, timeout_unit="us")
async def tag_random(top):
    """Random reads on three ports and way-masked writes to all copies."""
    idle_all(top)
    dut = Unit(top, "tag_")
    rng = random.Random(int(os.environ.get("TKY_SEED", "11")))
    model = MaskedRows(SETS, ROW_TAG_BITS)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    expected = [None] * 3
    checks = 0
    collisions = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        # Check last cycle's reads on every port
        rows, rows_known = known_value(dut.rd_tags)
        for port in range(3):
            if expected[port] is None:
                continue
            data, known = expected[port]
            got = (rows >> (port * ROW_TAG_BITS)) & ((1 << ROW_TAG_BITS) - 1)
            got_known = (rows_known >> (port * ROW_TAG_BITS)) & known
            assert got_known == known, f"cycle {cycle}: port {port} read unknown bits"
            assert got & known == data & known, (
                f"cycle {cycle}: port {port} tags {got & known:#x}, model {data & known:#x}")
            checks += 1

        # Pick this cycle's reads and write
        wr_en = rng.random() < 0.5
        wr_set = rng.randrange(SETS) if cycle >= SETS else cycle
        way_mask = 0xFF if cycle < SETS else (rng.randrange(1, 256) if rng.random() < 0.3 else 1 << rng.randrange(WAYS))
        wr_en = wr_en or cycle < SETS
        tag = rng.getrandbits(TAG_BITS)
        rd_en = 0
        rd_set = 0
        for port in range(3):
            set_index = rng.randrange(SETS) if rng.random() < 0.7 else wr_set
            # Load ports never read the row being written
            if port < 2 and wr_en and set_index == wr_set:
                set_index = (set_index + 1) % SETS
            enable = cycle >= SETS and rng.random() < 0.8
            rd_en |= int(enable) << port
            rd_set |= set_index << (6 * port)
            if enable:
                expected[port] = model.read(set_index)
                if port == 2 and wr_en and set_index == wr_set:
                    collisions += 1
            else:
                expected[port] = None
        dut.rd_en.value = rd_en
        dut.rd_set.value = rd_set
        dut.wr_en.value = int(wr_en)
        dut.wr_set.value = wr_set
        dut.wr_way_mask.value = way_mask
        dut.wr_tag.value = tag

        # Advance the model as the edge will
        if wr_en:
            mask = 0
            for way in range(WAYS):
                if (way_mask >> way) & 1:
                    mask |= ((1 << TAG_BITS) - 1) << (way * TAG_BITS)
            row_data = sum(tag << (way * TAG_BITS) for way in range(WAYS))
            model.write(wr_set, mask, row_data)

        if cycle % 1000 == 0:
            dut._log.info(f"cycle {cycle}: {checks} port reads checked")

    dut._log.info(f"done: {checks} port reads, {collisions} control reads of the written row")
    assert checks > CYCLES, "too few reads checked"
    assert collisions > 20, "too few read and write collisions"
