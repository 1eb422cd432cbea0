"""MESI and PLRU state testbench."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from l1_array_models import SETS, WAYS, StateModel
from l1_tb_util import Unit, idle_all

CYCLES = 4000


@cocotb.test(timeout_time=100, timeout_unit="us")
async def state_random(top):
    """MESI writes, PLRU touches on three ports, reads and resets in traffic."""
    idle_all(top)
    dut = Unit(top, "state_")
    rng = random.Random(int(os.environ.get("TKY_SEED", "13")))
    model = StateModel()
    hot = [rng.randrange(SETS) for _ in range(3)]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)

    checks = 0
    same_set_touches = 0
    resets = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        def pick_set():
            return rng.choice(hot) if rng.random() < 0.5 else rng.randrange(SETS)

        # Pulse reset now and then in traffic
        in_reset = cycle % 1500 in (700, 701)
        dut.rst_n.value = 0 if in_reset else 1

        ld_sets = [pick_set(), pick_set()]
        ctrl_set = pick_set()
        wr = dict(en=int(rng.random() < 0.5), set=pick_set(), way=rng.randrange(WAYS),
                  state=rng.randrange(4))
        touches = []
        for _ in range(3):
            touches.append((int(rng.random() < 0.6), pick_set(), rng.randrange(WAYS)))
        dut.ld_set.value = ld_sets[0] | (ld_sets[1] << 6)
        dut.ctrl_set.value = ctrl_set
        dut.mesi_wr_en.value = wr["en"]
        dut.mesi_wr_set.value = wr["set"]
        dut.mesi_wr_way.value = wr["way"]
        dut.mesi_wr_state.value = wr["state"]
        dut.ld_touch_valid.value = touches[0][0] | (touches[1][0] << 1)
        dut.ld_touch_set.value = touches[0][1] | (touches[1][1] << 6)
        dut.ld_touch_way.value = touches[0][2] | (touches[1][2] << 3)
        dut.ctrl_touch_valid.value = touches[2][0]
        dut.ctrl_touch_set.value = touches[2][1]
        dut.ctrl_touch_way.value = touches[2][2]

        # Check the combinational reads against state before this edge
        await ReadOnly()
        ld_mesi = int(dut.ld_mesi.value)
        for pipe in range(2):
            got = (ld_mesi >> (16 * pipe)) & 0xFFFF
            expected = model.mesi_row(ld_sets[pipe])
            assert got == expected, f"cycle {cycle}: pipe {pipe} MESI {got:#x}, model {expected:#x}"
        got = int(dut.ctrl_mesi.value)
        assert got == model.mesi_row(ctrl_set), f"cycle {cycle}: control MESI {got:#x}"
        got = int(dut.ctrl_plru.value)
        expected = model.plru[ctrl_set].bits()
        assert got == expected, f"cycle {cycle}: PLRU {got:#x}, model {expected:#x}"
        checks += 1

        # Advance the model as the edge will
        if in_reset:
            model.reset()
            resets += 1
            continue
        if wr["en"]:
            model.mesi[wr["set"]][wr["way"]] = wr["state"]
        valid = [t for t in touches if t[0]]
        if len({t[1] for t in valid}) < len(valid):
            same_set_touches += 1
        for _, set_index, way in valid:
            model.plru[set_index].touch(way)

        if cycle % 1000 == 0:
            dut._log.info(f"cycle {cycle}: {checks} cycles of reads checked")

    dut._log.info(f"done: {checks} cycles checked, {same_set_touches} cycles with two touches "
                  f"on one set, {resets} reset cycles")
    assert same_set_touches > 100, "too few same-set touches"
    assert resets >= 2, "reset in traffic was not reached"


@cocotb.test(timeout_time=20, timeout_unit="us")
async def plru_victim_order(top):
    """Hand-worked PLRU values for a fixed touch order."""
    idle_all(top)
    dut = Unit(top, "state_")
    model = StateModel()
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.ctrl_set.value = 5

    async def touch(way):
        dut.ctrl_touch_valid.value = 1
        dut.ctrl_touch_set.value = 5
        dut.ctrl_touch_way.value = way
        model.plru[5].touch(way)
        await FallingEdge(dut.clk)
        dut.ctrl_touch_valid.value = 0
        await ReadOnly()
        bits = int(dut.ctrl_plru.value)
        await FallingEdge(dut.clk)
        return bits

    # Touching ways 0 to 7 in order points every node back at way 0
    for way in range(WAYS):
        bits = await touch(way)
    assert bits == 0x00, f"PLRU {bits:#04x} after touching 0 to 7"
    assert model.plru[5].victim() == 0

    # Touching way 0 again turns nodes 0, 1 and 3, so way 4 is next
    bits = await touch(0)
    assert bits == 0x0B, f"PLRU {bits:#04x} after touching way 0 again"
    assert model.plru[5].victim() == 4
    dut._log.info(f"PLRU bits {bits:#04x}, victim way {model.plru[5].victim()}")
