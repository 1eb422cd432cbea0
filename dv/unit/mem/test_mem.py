# Memory-side testbench

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[1] / "models"))

from tky_l2_model import L2Config  # noqa: E402
from tky_mem_env import (AMO_ADD, AMO_NAMES, LINE_BYTES, MESI_E, MESI_I, MESI_S, SETS, SOP_AMO,  # noqa: E402
                         SOP_LR, SOP_SC, MemEnv, line_of)

REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITEBACK = range(4)
SNP_SHARED, SNP_INVAL = range(2)
WATCHDOG = 20000

# Stop any test that runs ten times longer than the longest one needs, so a hang fails
TEST_TIME_LIMIT_US = 250
ALL_BYTES = (1 << LINE_BYTES) - 1


async def setup(dut, seed=1, **cfg):
    env = MemEnv(dut, seed=seed, l2_cfg=L2Config(seed=seed, **cfg))
    await env.start()
    dut._log.info(f"reset released at cycle {env.cycle}")
    return env


def requests_for(env, line, ops=(REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE)):
    return [r for r in env.requests if r[2] == line and r[1] in ops]


async def fill_set(env, set_index, tags, tid=0, dirty=False):
    """Bring one line per tag into the set, clean by loads or dirty by full-line drains."""
    for tag in tags:
        line = line_of(set_index, tag)
        if dirty:
            while env.csb_full(tid):
                await RisingEdge(env.dut.clk)
            env.store(tid, line)
        else:
            env.load(tid, line)
    await env.drain_all(limit=WATCHDOG)


# Basic flow

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def miss_fill_hit(dut):
    env = await setup(dut, latency=(4, 12))
    line = line_of(3, 0x123)
    first = env.load(0, line, word=2)
    await env.drain_all()
    assert not first.fault and first.responses[0][1] == "ALLOC", first.responses
    second = env.load(1, line, word=5)
    await env.drain_all()
    assert second.responses == [], f"second load should hit, got {second.responses}"
    env.store(0, line)
    await env.final_check()


# DR-2: fill and drain, and two fills, to one set back to back

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr2_fill_drain_same_set(dut):
    env = await setup(dut, latency=(2, 4))
    set_index = 9
    await fill_set(env, set_index, range(1, 8), dirty=True)
    for round_index in range(6):
        hot = line_of(set_index, 1 + round_index % 7)
        fresh_a = line_of(set_index, 0x40 + 2 * round_index)
        fresh_b = line_of(set_index, 0x41 + 2 * round_index)
        env.store(0, hot)
        env.load(0, fresh_a)
        env.load(1, fresh_b)
        env.store(1, hot)
        await env.drain_all(limit=WATCHDOG)
        dut._log.info(f"round {round_index}: fills and drains to set {set_index} done")
    await env.final_check()


# DR-3: load to a snooped-away line in the cycle a fill reuses its way

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr3_snooped_line_way_reuse(dut):
    set_index = 17
    victim = line_of(set_index, 0x77)
    env = await setup(dut, latency=(3, 3), ext_new_lines={victim})
    await fill_set(env, set_index, [0x77] + list(range(1, 8)))
    env.l2.snoop_queue.append((SNP_INVAL, victim, True))
    await env.wait_for(lambda: env.l2.stats["ext_writes"] >= 1, 200, "snoop of the victim line")
    newcomer = env.load(0, line_of(set_index, 0x99))
    near = []
    for _ in range(40):
        env.load(1, victim, word=env.rng.randrange(8))
        await RisingEdge(dut.clk)
    await env.drain_all()
    fill_cycles = [c for c, _, _ in env.fills]
    for item in env.loads:
        if item.line == victim and item.passes and any(abs(item.issued - c) <= 3 for c in fill_cycles):
            near.append(item.ident)
    dut._log.info(f"{len(near)} loads of the snooped line ran within 3 cycles of a fill")
    assert near, "no load of the snooped line met the fill"
    assert not newcomer.fault
    await env.final_check()


# DR-4: fill while loads of the line are in E2 or E3, and two pipes missing together

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr4_fill_during_e2_e3(dut):
    env = await setup(dut, latency=(6, 6))
    line = line_of(21, 0x300)
    env.load(0, line)
    for _ in range(30):
        env.load(0, line)
        env.load(1, line)
        await RisingEdge(dut.clk)
    await env.drain_all()
    reads = requests_for(env, line)
    assert len(reads) == 1, f"expected one request for the line, saw {reads}"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr4_two_pipes_one_line(dut):
    env = await setup(dut, latency=(4, 8))
    for case, tids in enumerate(((0, 0), (0, 1), (1, 1), (1, 0))):
        line = line_of(30 + case, 0x500 + case)
        env.pipe_enable = [False, False]
        first = env.load(tids[0], line, word=1)
        second = env.load(tids[1], line, word=1)
        await FallingEdge(dut.clk)
        env.pipe_enable = [True, True]
        await env.drain_all()
        assert first.issued == second.issued
        reads = requests_for(env, line)
        dut._log.info(f"threads {tids}: answers {first.responses} {second.responses}, requests {len(reads)}")
        assert len(reads) == 1, f"threads {tids}: expected one request, saw {reads}"
    await env.final_check()


# DR-5: snoop storm with waiting loads, error responses, upgrade then snoop

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr5_snoop_storm_oldest_load(dut):
    line = line_of(40, 0x640)
    env = await setup(dut, latency=(4, 10), ext_new_lines={line}, snp_gap=0.0)
    worst = 0
    for burst in range(8):
        batch = [env.load(burst % 2, line, word=w) for w in range(4)]
        for _ in range(60):
            if len(env.l2.snoop_queue) < 2:
                env.l2.snoop_queue.append((SNP_INVAL, line, True))
            await RisingEdge(dut.clk)
            if all(item.state == "done" for item in batch):
                break
        await env.wait_for(lambda: all(item.state == "done" for item in batch), 2000, "loads under snoop storm")
        for item in batch:
            if item.woken is not None:
                worst = max(worst, item.done_cycle - item.woken)
    dut._log.info(f"oldest-load bound: worst {worst} cycles from fill wake to completion")
    env.l2.snoop_queue.clear()
    assert worst <= 20, f"a woken load took {worst} cycles, more than the 16-cycle hold allows"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr5_error_responses(dut):
    bad_load = line_of(41, 0x1)
    bad_drain = line_of(42, 0x2)
    env = await setup(dut, latency=(4, 8), error_lines={bad_load, bad_drain})
    item = env.load(0, bad_load)
    await env.drain_all()
    assert item.fault, "load on an errored fill must take an access fault"
    entry = env.store(1, bad_drain, mask=0xFF, data=0x1122334455667788)
    before = bytes(env.line_value(bad_drain))
    env.expected.pop(bad_drain)
    await env.wait_for(lambda: entry.state == "error", 500, "drain error report")
    assert any(line == bad_drain for _, line in env.store_errors), "no sticky store error for the line"
    env.expected[bad_drain] = bytearray(before)
    good = env.load(0, line_of(41, 0x3))
    await env.drain_all()
    assert not good.fault
    env.l2.cfg.error_lines = set()
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr5_upgrade_then_snoop(dut):
    line = line_of(43, 0x4)
    env = await setup(dut, latency=(3, 6), grant_exclusive=0.0)
    env.load(0, line)
    await env.drain_all()
    env.l2.cfg.hold_lines = {line}
    env.store(0, line, mask=0xF0, data=0xAABBCCDD << 32)
    await env.wait_for(lambda: requests_for(env, line, (REQ_UPGRADE,)), 300, "Upgrade request")
    env.l2.snoop_queue.append((SNP_INVAL, line, False))
    await env.wait_for(lambda: env.snoop_latency, 300, "snoop answered")
    env.l2.release(line)
    await env.drain_all()
    dut._log.info(f"requests for the line: {requests_for(env, line)}")
    await env.final_check()


# DR-8: fully dirty cache, 16 misses, stalled request channel

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr8_dirty_cache_stalled_requests(dut):
    env = await setup(dut, latency=(2, 6))
    env.progress_every = 500
    for set_index in range(64):
        for tag in range(8):
            while env.csb_full(set_index % 2):
                await RisingEdge(dut.clk)
            env.store(set_index % 2, line_of(set_index, tag), mask=0xFF << (8 * (tag % 8)))
    await env.drain_all(limit=40000)
    dut._log.info(f"cache fully dirty at cycle {env.cycle}")
    env.l2.cfg.req_ready = 0.5
    misses = [env.load(i % 2, line_of(i * 4, 0x100 + i)) for i in range(16)]
    await env.cycles(30)
    env.l2.cfg.req_ready = 0.0
    await env.cycles(300)
    env.check()
    env.l2.cfg.req_ready = 1.0
    await env.wait_for(lambda: all(item.state == "done" for item in misses), 4000, "16 misses")
    await env.final_check(limit=40000)


# A clean victim leaves while every write-back buffer entry waits for its ack

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def clean_victim_full_buffer(dut):
    env = await setup(dut, latency=(2, 6))
    dirty_sets = [20, 21, 22, 23, 24]
    clean_set = 30
    for set_index in dirty_sets:
        await fill_set(env, set_index, range(8), dirty=True)
    await fill_set(env, clean_set, range(8))
    dut._log.info(f"five sets dirty and one clean at cycle {env.cycle}")

    # Fill the buffer with four dirty victims whose acks come late
    env.l2.cfg.wb_ack_delay = 600
    for set_index in dirty_sets[:4]:
        env.load(0, line_of(set_index, 0x80))
    await env.wait_for(lambda: int(dut.u_wbb.valid_reg.value) == 0xF, 200, "full write-back buffer")
    full_at = env.cycle
    dut._log.info(f"write-back buffer full at cycle {full_at}")

    # Miss on a dirty victim, which must wait, and on a clean one, which must not
    dirty_miss = env.load(1, line_of(dirty_sets[4], 0x80))
    clean_line = line_of(clean_set, 0x80)
    clean_miss = env.load(1, clean_line)
    await env.wait_for(lambda: requests_for(env, clean_line), 60, "read request of the clean-victim miss")
    sent_at = requests_for(env, clean_line)[0][0]
    assert int(dut.u_wbb.valid_reg.value) == 0xF, "buffer drained before the clean-victim request"
    assert not requests_for(env, line_of(dirty_sets[4], 0x80)), "dirty-victim miss sent with a full buffer"
    dut._log.info(f"clean-victim request {sent_at - full_at} cycles after the buffer filled")
    await env.wait_for(lambda: clean_miss.state == "done", 100, "clean-victim load")
    await env.wait_for(lambda: dirty_miss.state == "done", 1000, "dirty-victim load")
    env.l2.cfg.wb_ack_delay = 0
    await env.final_check(limit=10000)


# Control-pipe fairness: steady drains to one set while a snoop and a fill wait

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def drain_starvation_snoop_bound(dut):
    env = await setup(dut, latency=(2, 4))
    set_index = 50
    await fill_set(env, set_index, range(8), dirty=True)
    target = line_of(set_index, 3)
    for step in range(400):
        for tid in range(2):
            if not env.csb_full(tid):
                env.store(tid, line_of(set_index, (step + 4 * tid) % 8))
        if step in (50, 150, 250):
            env.l2.snoop_queue.append((SNP_SHARED, target, False))
            env.load(0, line_of(set_index, 0x40 + step))
        await RisingEdge(dut.clk)
    await env.drain_all()
    latencies = [lat for line, lat in env.snoop_latency if line == target]
    dut._log.info(f"snoop latencies under a drain stream: {latencies}")
    assert len(latencies) >= 3 and max(latencies) <= 40, f"snoop not answered in time: {latencies}"
    await env.final_check()


# Model cases

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def held_line_not_victim(dut):
    set_index = 12
    held = {line_of(set_index, 0x200 + i) for i in range(1, 8)}
    env = await setup(dut, latency=(3, 3), hold_lines=set(held))
    await fill_set(env, set_index, range(8))
    first = line_of(set_index, 0x200)
    waiter = env.load(0, first)
    others = [env.load(0, line) for line in sorted(held)]
    await env.cycles(2)
    late = env.load(1, line_of(set_index, 0x300))
    await env.wait_for(lambda: waiter.woken is not None, 300, "first fill")
    env.pipe_enable = [False, False]
    await env.cycles(10)
    env.pipe_enable = [True, True]
    await env.wait_for(lambda: waiter.state == "done", 300, "waiter of the held line")
    env.l2.release_all()
    await env.drain_all()
    assert len(requests_for(env, first)) == 1, f"held line requested again: {requests_for(env, first)}"
    assert late.state == "done" and all(o.state == "done" for o in others)
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def clean_victim_rerequest(dut):
    env = await setup(dut, latency=(3, 5), grant_exclusive=1.0)
    set_index = 13
    line = line_of(set_index, 0x1)
    env.load(0, line)
    await env.drain_all()
    await fill_set(env, set_index, range(0x10, 0x18))
    again = env.load(1, line)
    await env.drain_all()
    assert again.responses and again.responses[0][1] == "ALLOC", again.responses
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def stale_writeback(dut):
    set_index = 14
    line = line_of(set_index, 0x5)
    env = await setup(dut, latency=(3, 5), ext_new_lines={line})
    env.store(0, line, mask=ALL_BYTES)
    await env.drain_all()
    env.l2.cfg.req_ready = 0.0
    for tag in range(0x20, 0x28):
        env.load(0, line_of(set_index, tag))
    await env.cycles(40)
    env.l2.snoop_queue.append((SNP_INVAL, line, True))
    await env.cycles(40)
    env.l2.cfg.req_ready = 1.0
    await env.drain_all()
    dut._log.info(f"stale WriteBacks seen by the L2: {env.l2.stats['stale_writebacks']}")
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def drain_and_load_miss_same_cycle(dut):
    env = await setup(dut, latency=(4, 6))
    for offset in range(-3, 4):
        line = line_of(20, 0x700 + offset + 3)
        env.pipe_enable = [False, False]
        env.drain_enable = [False, False]
        env.load(0, line)
        env.store(0, line, mask=0xFF)
        await FallingEdge(dut.clk)
        if offset <= 0:
            env.drain_enable = [True, True]
            await env.cycles(-offset)
            env.pipe_enable = [True, True]
        else:
            env.pipe_enable = [True, True]
            await env.cycles(offset)
            env.drain_enable = [True, True]
        await env.drain_all()
        dut._log.info(f"offset {offset}: requests {requests_for(env, line)}")
        env.check()
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def held_drain_vs_snoop_storm(dut):
    env = await setup(dut, latency=(3, 3))
    set_index = 22
    await fill_set(env, set_index, range(1, 8))
    target = line_of(set_index, 0x40)
    others = [line_of(set_index, tag) for tag in range(1, 8)]
    entry = env.store(0, target, mask=0xFF)
    stolen = False
    for step in range(400):
        if len(env.l2.snoop_queue) < 2:
            env.l2.snoop_queue.append((SNP_SHARED, others[step % len(others)], False))
        owns = requests_for(env, target, (REQ_READ_UNIQUE,))
        if not stolen and owns and any(idx == owns[0][3] and cycle > owns[0][0] for cycle, idx, _ in env.fills):
            # A writer elsewhere wants the line as soon as the grant ack lets the L2 snoop it
            env.l2.snoop_queue.insert(0, (SNP_INVAL, target, False))
            stolen = True
        await RisingEdge(dut.clk)
        if entry.state == "done":
            break
    env.l2.snoop_queue.clear()
    await env.drain_all()
    owns = requests_for(env, target, (REQ_READ_UNIQUE, REQ_UPGRADE))
    first = owns[0]
    gack = next((cycle for cycle, ident in env.gacks if ident == first[3] and cycle > first[0]), None)
    dut._log.info(f"ownership requests for the drained line: {owns}, grant ack at {gack}, "
                  f"drain done at {entry.done_cycle}")
    assert len(owns) == 1, f"drain lost its line after the grant ack: {owns}"
    assert gack is not None and entry.done_cycle <= gack, "grant ack left before the held drain wrote"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def drain_stream_starves_set(dut):
    env = await setup(dut, latency=(2, 4))
    set_index = 23
    await fill_set(env, set_index, range(8), tid=1, dirty=True)
    probe = []
    for step in range(300):
        for tid in range(2):
            if not env.csb_full(tid):
                env.store(tid, line_of(set_index, (step + 3 * tid) % 8), mask=0xFF << (8 * tid))
        if step % 50 == 10:
            probe.append(env.load(0, line_of(set_index, 0)))
        await RisingEdge(dut.clk)
    await env.drain_all()
    waits = [item.done_cycle - item.issued for item in probe]
    dut._log.info(f"load latency to a set under a drain stream: {waits}")
    assert max(waits) <= 64, f"loads to the set waited {max(waits)} cycles"
    await env.final_check()


# Reset in mid-traffic and an access in the first cycle after reset

async def random_traffic(env, cycles, lines, store_rate=0.3, load_rate=0.6):
    for _ in range(cycles):
        for tid in range(2):
            if env.rng.random() < store_rate and not env.csb_full(tid):
                env.store(tid, env.rng.choice(lines))
        for _pipe in range(2):
            if env.rng.random() < load_rate and len(env.ready_loads) < 8:
                env.load(env.rng.randrange(2), env.rng.choice(lines))
        await RisingEdge(env.dut.clk)
        if env.errors:
            env.check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def reset_mid_traffic(dut):
    env = await setup(dut, seed=5, latency=(2, 8), req_ready=0.8, rsp_gap=0.2)
    lines = [line_of(s, t) for s in (1, 2) for t in range(10)]
    await random_traffic(env, 400, lines)
    await env.reset()
    first_load = env.load(0, lines[0])
    first_store = env.store(1, lines[1], mask=0xF)
    await env.wait_for(lambda: first_store.taken_cycle is not None and first_load.first_e0 is not None, 50,
                       "first accesses after reset")
    dut._log.info(f"first cycle after reset {env.first_cycle}: drain taken in {first_store.taken_cycle}, "
                  f"load in E0 in {first_load.first_e0}")
    assert first_store.taken_cycle == env.first_cycle, "drain offered in the first cycle was not taken"
    assert first_load.first_e0 == env.first_cycle, "load offered in the first cycle did not enter E0"
    await random_traffic(env, 300, lines)
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def first_cycle_after_reset_set_zero(dut):
    """Resets of one to four cycles in mid-traffic to set 0, then a drain and two loads to set 0 in the first
    cycle after reset. The control pipe is empty, so it takes the drain at once, and no array write may come
    from an operation that the reset removed."""
    env = await setup(dut, seed=7, latency=(2, 6))
    lines = [line_of(0, tag) for tag in range(1, 11)]
    for round_index in range(4):
        await random_traffic(env, 120, lines)
        await env.reset(cycles=1 + round_index)
        drain = env.store(0, line_of(0, 0x40 + round_index), mask=0xFF << (16 * round_index))
        loads = [env.load(pipe, line_of(0, 0x50 + 2 * round_index + pipe), word=2 * round_index + pipe)
                 for pipe in range(2)]
        await env.wait_for(lambda: drain.taken_cycle is not None and all(item.first_e0 is not None for item in loads),
                           50, "first accesses after reset")
        dut._log.info(f"round {round_index}: first cycle {env.first_cycle}, drain taken in {drain.taken_cycle}, "
                      f"loads in E0 in {[item.first_e0 for item in loads]}")
        assert drain.taken_cycle == env.first_cycle, "drain to set 0 offered in the first cycle was not taken at once"
        assert all(item.first_e0 == env.first_cycle for item in loads), "a load of the first cycle did not enter E0"
        await env.drain_all()
    await env.final_check()


# Random traffic with a memory scoreboard

async def random_run(dut, seed):
    snoop_lines = [line_of(s, t) for s in (4, 5) for t in range(6)]
    env = await setup(dut, seed=seed, latency=(2, 14), req_ready=0.8, srsp_ready=0.8, gack_ready=0.8,
                      rsp_gap=0.2, snp_gap=0.3, snoop_rate=0.05, snoop_lines=snoop_lines)
    lines = snoop_lines + [line_of(s, t) for s in (4, 5, 6) for t in range(6, 14)]
    await random_traffic(env, 3000, lines)
    await env.final_check(limit=10000)


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def grant_ack_hold_bound(dut):
    snoop_lines = [line_of(s, t) for s in (7, 8) for t in range(4)]
    env = await setup(dut, seed=3, latency=(2, 10), snoop_rate=0.05, snoop_lines=snoop_lines)
    env.hold_strict = True
    lines = snoop_lines + [line_of(s, t) for s in (7, 8) for t in range(4, 12)]
    await random_traffic(env, 1500, lines)
    await env.final_check(limit=10000)
    dut._log.info(f"grant-ack holds after good fills: {sorted(set(env.holds))}")


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def grant_ack_bound_ready_low(dut):
    snoop_lines = [line_of(s, t) for s in (7, 8) for t in range(4)]
    env = await setup(dut, seed=4, latency=(2, 10), snoop_rate=0.05, snoop_lines=snoop_lines, gack_bound=400)
    lines = snoop_lines + [line_of(s, t) for s in (7, 8, 9, 10) for t in range(4, 12)]

    # Hold the L2's ready low for stretches of up to 24 cycles, so acks queue behind the port
    for phase in range(120):
        env.l2.cfg.gack_ready = 0.0 if phase % 2 == 0 else 1.0
        await random_traffic(env, env.rng.randint(8, 24) if phase % 2 == 0 else env.rng.randint(1, 4), lines)
        if phase % 20 == 0:
            dut._log.info(f"phase {phase}: {len(env.gacks)} grant acks taken, {len(env.fills)} fills")
    env.l2.cfg.gack_ready = 1.0
    await env.final_check(limit=10000)
    late = [held for held in env.holds if held > 16]
    dut._log.info(f"{len(env.holds)} grant acks, {len(late)} offered after 16 cycles behind a stalled one")
    assert late, "no ack waited behind a stalled one, so the stalls did not bite"


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def random_seed_1(dut):
    await random_run(dut, 1)


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def random_seed_2(dut):
    await random_run(dut, 2)


# Atomics

EDGE_VALUES = [0, 1, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x7FFFFFFFFFFFFFFF, 0x8000000000000000,
               0xFFFFFFFFFFFFFFFF, 0x123456789ABCDEF0, 0x00000000FFFF0000]


async def run_atomics(env, items, limit=4000):
    await env.wait_for(lambda: all(item.state == "done" for item in items), limit, "atomics done")


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def amo_every_op_and_width(dut):
    env = await setup(dut, latency=(3, 9))
    items = []
    for func in range(len(AMO_NAMES)):
        for dword in (True, False):
            for offset in ((0, 8, 56) if dword else (0, 4, 60)):
                line = line_of(10 + func, 0x200 + int(dword))
                tid = (func + offset) % 2
                value = env.rng.choice(EDGE_VALUES + [env.rng.getrandbits(64)])
                env.atomic(tid, SOP_AMO, line, offset, dword, func, value)
                items.append(env.atomic(tid, SOP_LR, line, offset, dword))
                items.append(env.atomic(tid, SOP_AMO, line, offset, dword, func,
                                        env.rng.choice(EDGE_VALUES)))
        await run_atomics(env, items)
        dut._log.info(f"AMO {AMO_NAMES[func]} checked on both widths")
    done = [item for item in env.atomic_done if item.op == SOP_AMO]
    assert len(done) == len(AMO_NAMES) * 2 * 3 * 2, f"{len(done)} AMOs completed"
    assert not any(item.error for item in env.atomic_done), "an atomic faulted"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def amo_lr_on_buffered_and_filling_lines(dut):
    env = await setup(dut, seed=4, latency=(20, 40), req_ready=0.5)
    set_index = 12
    dirty = [line_of(set_index, 0x300 + t) for t in range(8)]
    await fill_set(env, set_index, [line >> 6 for line in dirty], dirty=True)

    # Push dirty victims into the write-back buffer and chase them with atomics
    newcomers = [line_of(set_index, 0x400 + t) for t in range(3)]
    for line in newcomers:
        env.load(1, line)
    await env.cycles(6)
    items = [env.atomic(0, SOP_AMO, line, 8, True, 1, 5) for line in dirty]
    items += [env.atomic(0, SOP_LR, line, 0, True) for line in dirty[:4]]

    # Chase a line that the other thread is filling, and one of the own thread
    filling = line_of(13, 0x500)
    own = line_of(13, 0x501)
    env.load(1, filling)
    env.load(0, own)
    await env.cycles(3)
    items.append(env.atomic(0, SOP_AMO, filling, 16, False, 0, 0xABCD))
    items.append(env.atomic(1, SOP_LR, own, 24, True))
    items.append(env.atomic(1, SOP_SC, own, 24, True, operand=0x55, expect_sc=None))
    await run_atomics(env, items, limit=WATCHDOG)
    upgrades = [r for r in env.requests if r[1] in (REQ_READ_UNIQUE, REQ_UPGRADE)]
    dut._log.info(f"{len(upgrades)} ownership requests, {env.l2.stats}")
    assert not any(item.error for item in items), "an atomic faulted"
    await env.final_check(limit=WATCHDOG)


async def snoop_wait(env, line, op=SNP_INVAL, write=True):
    before = len(env.snoop_latency)
    env.l2.snoop_queue.append((op, line, write))
    await env.wait_for(lambda: len(env.snoop_latency) > before, 400, f"snoop of line {line:#x} answered")
    return env.snoop_latency[-1][1]


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def lock_holds_snoop_within_bound(dut):
    env = await setup(dut, latency=(3, 6), snp_gap=0.0)
    line = line_of(20, 0x700)

    # An LR window with no SC holds a snoop for its whole window
    lr = env.atomic(0, SOP_LR, line, 0, True)
    await run_atomics(env, [lr])
    held = await snoop_wait(env, line)
    dut._log.info(f"snoop behind an LR window answered after {held} cycles")
    assert 40 <= held <= 64, f"snoop behind an LR window took {held} cycles, the bound is 64"
    sc = env.atomic(0, SOP_SC, line, 0, True, operand=7, expect_sc=1)
    await run_atomics(env, [sc])

    # An AMO holds a snoop only until its write
    first = len(env.snoop_latency)
    for round_index in range(20):
        amo = env.atomic(round_index % 2, SOP_AMO, line, 8 * (round_index % 8), True, 1, round_index)
        await env.cycles(env.rng.randrange(12))
        env.l2.snoop_queue.append((SNP_INVAL, line, True))
        await run_atomics(env, [amo])
        await env.wait_for(lambda: not env.l2.snoop_queue and env.l2.idle(), 400, "snoop answered")
    waits = [lat for ln, lat in env.snoop_latency[first:] if ln == line]
    assert len(waits) == 20, f"{len(waits)} of 20 snoops answered"
    worst = max(waits)
    dut._log.info(f"longest snoop wait around AMOs: {worst} cycles")
    assert worst <= 32, f"a snoop waited {worst} cycles behind an AMO, the bound is 32"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def lr_sc_with_intervening_snoop(dut):
    env = await setup(dut, latency=(3, 6), snp_gap=0.0)
    line = line_of(21, 0x710)

    # A snoop that waits on the LR window cannot hold off the SC
    lr = env.atomic(1, SOP_LR, line, 0, True)
    await run_atomics(env, [lr])
    env.l2.snoop_queue.append((SNP_INVAL, line, True))
    await env.cycles(4)
    sc = env.atomic(1, SOP_SC, line, 0, True, operand=0x1111, expect_sc=0)
    await run_atomics(env, [sc])
    await env.wait_for(lambda: env.l2.idle(), 400, "snoop answered")

    # A snoop that took the line ends the reservation
    lr = env.atomic(1, SOP_LR, line, 8, True)
    await run_atomics(env, [lr])
    await snoop_wait(env, line)
    sc = env.atomic(1, SOP_SC, line, 8, True, operand=0x2222, expect_sc=1)
    await run_atomics(env, [sc])

    # A SnoopShared takes the write permission and ends it too
    lr = env.atomic(0, SOP_LR, line, 4, False)
    await run_atomics(env, [lr])
    await snoop_wait(env, line, op=SNP_SHARED, write=False)
    sc = env.atomic(0, SOP_SC, line, 4, False, operand=0x3333, expect_sc=1)
    await run_atomics(env, [sc])
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def sc_without_live_reservation(dut):
    env = await setup(dut, latency=(3, 6))
    first = line_of(22, 0x720)
    second = line_of(22, 0x721)
    env.load(0, first)
    await env.drain_all()

    # No LR at all
    items = [env.atomic(0, SOP_SC, first, 0, True, operand=1, expect_sc=1)]

    # LR to one line, SC to another
    items.append(env.atomic(0, SOP_LR, first, 0, True))
    items.append(env.atomic(0, SOP_SC, second, 0, True, operand=2, expect_sc=1))

    # A second SC after a successful one
    items.append(env.atomic(0, SOP_LR, first, 0, True))
    items.append(env.atomic(0, SOP_SC, first, 0, True, operand=3, expect_sc=0))
    items.append(env.atomic(0, SOP_SC, first, 0, True, operand=4, expect_sc=1))

    # The other thread's SC does not use this thread's reservation
    items.append(env.atomic(0, SOP_LR, first, 8, True))
    await run_atomics(env, items)
    other = env.atomic(1, SOP_SC, first, 8, True, operand=5, expect_sc=1)
    await run_atomics(env, [other])
    own = env.atomic(0, SOP_SC, first, 8, True, operand=6, expect_sc=0)
    await run_atomics(env, [own])

    # A write by the other thread after the window ends the reservation
    lr = env.atomic(0, SOP_LR, first, 16, True)
    await run_atomics(env, [lr])
    await env.cycles(70)
    env.store(1, first, mask=0xFF << 16, data=0x77 << (16 * 8))
    await env.drain_all()
    sc = env.atomic(0, SOP_SC, first, 16, True, operand=8, expect_sc=1)
    await run_atomics(env, [sc])

    # Inside the window the other thread's drain waits for the SC
    lr = env.atomic(0, SOP_LR, first, 24, True)
    await run_atomics(env, [lr])
    drain = env.store(1, first, mask=0xFF << 24, data=0x99 << (24 * 8))
    await env.cycles(3)
    assert drain.state != "done", "the other thread's drain wrote a locked line"
    sc = env.atomic(0, SOP_SC, first, 24, True, operand=9, expect_sc=0)
    await run_atomics(env, [sc])
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def dr19_lr_sc_against_same_set_misses(dut):
    snoop_lines = [line_of(23, 0x800 + t) for t in range(1, 4)]
    env = await setup(dut, seed=6, latency=(2, 8), snoop_rate=0.1, snoop_lines=snoop_lines)
    target = line_of(23, 0x800)
    stream = [line_of(23, 0x900 + t) for t in range(24)]
    for round_index in range(40):
        for _ in range(4):
            env.load(1, env.rng.choice(stream + snoop_lines))
        lr = env.atomic(0, SOP_LR, target, 0, True)
        await run_atomics(env, [lr])
        sc = env.atomic(0, SOP_SC, target, 0, True, operand=round_index, expect_sc=0)
        await run_atomics(env, [sc])
    dut._log.info(f"40 LR/SC pairs succeeded against a same-set miss stream, L2 {env.l2.stats}")
    await env.final_check(limit=WATCHDOG)


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def atomic_ownership_error(dut):
    line = line_of(24, 0x900)
    env = await setup(dut, latency=(3, 6), error_lines={line})
    amo = env.atomic(0, SOP_AMO, line, 0, True, 1, 1)
    lr = env.atomic(1, SOP_LR, line, 8, True)
    await run_atomics(env, [amo, lr])
    assert amo.error and lr.error, "an atomic whose ownership request failed did not fault"
    assert not env.store_errors, "an atomic's failed request set the sticky store error"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def held_atomic_and_drain_vs_snoop_storm(dut):
    env = await setup(dut, latency=(3, 3))
    env.hold_strict = True
    set_index = 28
    await fill_set(env, set_index, range(1, 6))
    others = [line_of(set_index, tag) for tag in range(1, 6)]
    atomic_line = line_of(set_index, 0x40)
    drain_line = line_of(set_index, 0x41)
    amo = env.atomic(0, SOP_AMO, atomic_line, 0, True, 1, 3)
    entry = env.store(1, drain_line, mask=0xFF)
    for step in range(400):
        if len(env.l2.snoop_queue) < 2:
            env.l2.snoop_queue.append((SNP_SHARED, others[step % len(others)], False))
        await RisingEdge(dut.clk)
        if entry.state == "done" and amo.state == "done":
            break
    env.l2.snoop_queue.clear()
    await env.drain_all()
    for line, what in ((atomic_line, "AMO"), (drain_line, "drain")):
        owns = requests_for(env, line, (REQ_READ_UNIQUE, REQ_UPGRADE))
        dut._log.info(f"{what} line {line:#x}: ownership requests {owns}")
        assert len(owns) == 1, f"the {what} lost its held line and asked again: {owns}"
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def lr_after_upgrade_then_snoop(dut):
    env = await setup(dut, latency=(3, 6), grant_exclusive=0.0)
    line = line_of(29, 0x60)
    env.load(0, line)
    await env.drain_all()
    lr = env.atomic(0, SOP_LR, line, 0, True)
    await run_atomics(env, [lr])
    upgrades = requests_for(env, line, (REQ_UPGRADE,))
    assert upgrades, "the LR found no shared copy to upgrade"
    await env.cycles(70)
    await snoop_wait(env, line)
    env.check()
    await env.final_check()


async def random_atomic_traffic(env, cycles, lines):
    for _ in range(cycles):
        for tid in range(2):
            roll = env.rng.random()
            if roll < 0.2 and not env.csb_full(tid) and not env.atomics[tid]:
                env.store(tid, env.rng.choice(lines))
            elif roll < 0.26 and len(env.atomics[tid]) < 2:
                line = env.rng.choice(lines)
                dword = env.rng.random() < 0.5
                offset = env.rng.randrange(0, 64, 8 if dword else 4)
                op = env.rng.choice([SOP_AMO, SOP_AMO, SOP_LR, SOP_SC])
                env.atomic(tid, op, line, offset, dword, env.rng.randrange(9), env.rng.getrandbits(64))
        if env.rng.random() < 0.5 and len(env.ready_loads) < 8:
            env.load(env.rng.randrange(2), env.rng.choice(lines))
        await RisingEdge(env.dut.clk)
        if env.errors:
            env.check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def atomics_random_with_snoops(dut):
    snoop_lines = [line_of(s, t) for s in (25, 26) for t in range(4)]
    env = await setup(dut, seed=7, latency=(2, 12), req_ready=0.8, srsp_ready=0.8, rsp_gap=0.2,
                      snp_gap=0.3, snoop_rate=0.05, snoop_lines=snoop_lines)
    lines = snoop_lines + [line_of(s, t) for s in (25, 26) for t in range(4, 12)]
    await random_atomic_traffic(env, 3000, lines)
    done = len(env.atomic_done)
    dut._log.info(f"{done} atomics completed in random traffic")
    assert done > 100, f"only {done} atomics completed"
    await env.final_check(limit=WATCHDOG)


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def amo_retry_bound_flood(dut):
    """AMOs on both threads while fills and snoops to other lines of their set flood the control pipe."""
    amo_set = 40
    snoop_lines = [line_of(amo_set, t) for t in range(0x10, 0x14)]
    env = await setup(dut, seed=9, latency=(1, 1), snoop_rate=0.9, snoop_lines=snoop_lines, max_snoops=4)
    amo_lines = [line_of(amo_set, 0x1), line_of(amo_set, 0x2)]
    miss_lines = [line_of(amo_set, t) for t in range(0x20, 0xA0)]

    # Count the write passes that came back late
    retries = [0]

    async def count_retries():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.u_amo.c3_again.value):
                retries[0] += 1

    cocotb.start_soon(count_retries())
    for cycle in range(6000):
        for tid in range(2):
            if not env.atomics[tid]:
                env.atomic(tid, SOP_AMO, amo_lines[tid], 8 * env.rng.randrange(8), True,
                           env.rng.randrange(9), env.rng.getrandbits(64))
        for _pipe in range(2):
            if len(env.ready_loads) < 16:
                env.load(env.rng.randrange(2), env.rng.choice(miss_lines + snoop_lines))
        await RisingEdge(dut.clk)
        if env.errors:
            env.check()
        if cycle % 1000 == 0:
            dut._log.info(f"cycle {env.cycle}: {len(env.atomic_done)} atomics, {len(env.fills)} fills, "
                          f"{len(env.snoop_latency)} snoops, {retries[0]} late write passes")
    await env.final_check(limit=WATCHDOG)
    dut._log.info(f"{len(env.atomic_done)} AMOs beside {len(env.fills)} fills and {len(env.snoop_latency)} "
                  f"snoops, {retries[0]} late write passes")
    assert len(env.atomic_done) > 50, "too few AMOs completed"


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def reset_mid_atomic(dut):
    env = await setup(dut, seed=8, latency=(2, 8), req_ready=0.8)
    lines = [line_of(27, t) for t in range(10)]
    await random_atomic_traffic(env, 300, lines)
    for tid in range(2):
        env.atomic(tid, SOP_LR, lines[tid], 0, True)
        env.atomic(tid, SOP_AMO, lines[tid], 8, True, 1, 1)
    await env.cycles(5)
    await env.reset()
    first = env.atomic(0, SOP_AMO, lines[2], 0, True, 0, 0x42)
    sc = env.atomic(1, SOP_SC, lines[0], 0, True, operand=1, expect_sc=1)
    await env.wait_for(lambda: first.taken_cycle is not None, 50, "first atomic after reset")
    dut._log.info(f"first cycle after reset {env.first_cycle}: atomic taken in {first.taken_cycle}")
    assert first.taken_cycle == env.first_cycle, "atomic offered in the first cycle was not taken"
    await run_atomics(env, [first, sc])
    await random_atomic_traffic(env, 300, lines)
    await env.final_check()


@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def no_completion_across_reset(dut):
    """Reset during atomics shows no valid L2 beat in reset and no completion at the first edge after it."""
    env = await setup(dut, seed=9, latency=(2, 8), req_ready=0.8)
    lines = [line_of(28, t) for t in range(8)]
    await random_atomic_traffic(env, 200, lines)
    for tid in range(2):
        env.atomic(tid, SOP_LR, lines[tid], 0, True)
        env.atomic(tid, SOP_AMO, lines[tid], 8, True, 1, 1)
    await env.cycles(4)

    # Hold reset for four cycles and look at the L2 ports after every edge
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for cycle in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("m_l2_req_valid", "m_l2_srsp_valid", "m_l2_gack_valid"):
            assert not int(getattr(dut, name).value), f"{name} high in reset cycle {cycle}"
        await FallingEdge(dut.clk)

    # Release reset, then check what the first rising edge out of reset will sample
    await Timer(1, unit="ps")
    dut.rst_n.value = 1
    await Timer(1, unit="ps")
    assert not int(dut.m_amo_valid.value), "atomic completion at the first edge after reset"
    dut._log.info("no completion at the first edge after reset")

    # Check that the block still works
    first = env.atomic(0, SOP_AMO, lines[2], 0, True, 0, 0x42)
    await run_atomics(env, [first])
    await random_atomic_traffic(env, 200, lines)
    await env.final_check()


# A SnoopShared answered from the write-back buffer leaves the buffered copy shared

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def wbb_snoop_shared_then_invalidate(dut):
    env = await setup(dut, latency=(2, 6), snp_gap=0.0)
    set_index = 40
    await fill_set(env, set_index, range(8), dirty=True)

    # Evict a dirty line while the request channel holds its WriteBack back
    env.l2.cfg.req_ready = 0.0
    newcomer = env.load(0, line_of(set_index, 0x90))
    await env.wait_for(lambda: int(dut.u_wbb.valid_reg.value) != 0, 200, "dirty victim in the write-back buffer")
    entry = (int(dut.u_wbb.valid_reg.value) & -int(dut.u_wbb.valid_reg.value)).bit_length() - 1
    victim = (int(dut.u_wbb.entry_line.value) >> (entry * 50)) & ((1 << 50) - 1)
    dut._log.info(f"line {victim:#x} waits in write-back buffer entry {entry}")

    # Record the last beat of every snoop response
    answers = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_l2_srsp_valid.value) and int(dut.m_l2_srsp_ready.value) \
                    and int(dut.m_l2_srsp_last.value) and int(dut.m_l2_srsp_addr.value) == victim:
                answers.append((int(dut.m_l2_srsp_op.value), int(dut.m_l2_srsp_state.value)))

    watcher = cocotb.start_soon(watch())
    for op in (SNP_SHARED, SNP_INVAL, SNP_SHARED):
        await snoop_wait(env, victim, op=op, write=False)
    await env.cycles(2)
    watcher.cancel()
    dut._log.info(f"answers (op, state): {answers}")
    assert answers[0] == (1, 3), f"SnoopShared of a dirty buffered line answered {answers[0]}, expected AckData in M"
    assert answers[1][0] == 0, f"SnoopInvalidate after the SnoopShared answered {answers[1]}, expected Ack"
    assert answers[1][1] in (0, 1), f"SnoopInvalidate after the SnoopShared reported state {answers[1][1]}"
    assert answers[2][0] == 0, f"second SnoopShared answered {answers[2]}, expected Ack"

    # Let the stale WriteBack and the load go
    env.l2.cfg.req_ready = 1.0
    await env.wait_for(lambda: newcomer.state == "done", 400, "load of the new line")
    await env.final_check()


# An eviction waits while an LR lock holds the one way that no fill has reserved

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def evict_waits_for_lr_lock(dut):
    env = await setup(dut, latency=(60, 60), snp_gap=0.0)
    set_index = 8
    locked = line_of(set_index, 0x300)
    lr = env.atomic(0, SOP_LR, locked, 0, True)
    await run_atomics(env, [lr])
    dut._log.info(f"LR holds line {locked:#x} of set {set_index} from cycle {env.cycle}")

    # Reserve the other seven ways for fills, then miss once more in the set
    lines = [line_of(set_index, 0x400 + tag) for tag in range(8)]
    misses = [env.load(1, line) for line in lines]
    sent = lambda: [r for r in env.requests if r[2] in lines]
    await env.wait_for(lambda: len(sent()) >= 7, 200, "seven read requests of the set")
    await env.cycles(10)
    assert len(sent()) == 7, "the eighth miss was sent while the LR holds the last way"

    # The SC ends the lock, and only then may the eighth miss evict the locked line
    sc = env.atomic(0, SOP_SC, locked, 0, True, operand=0x77, expect_sc=0)
    await run_atomics(env, [sc])
    sc_done = env.cycle
    await env.wait_for(lambda: all(item.state == "done" for item in misses), 2000, "eight misses of the set")
    last = sent()[-1][0]
    dut._log.info(f"SC done at cycle {sc_done}, eighth read request at cycle {last}")
    assert last >= sc_done - 2, "the eighth miss left before the SC"
    await env.final_check()


def watch_no_victim(env):
    """Record the cycle and victim state of every eviction in C2 that found no usable way."""
    ctrl = env.dut.u_ctrl
    seen = []

    async def watch():
        while True:
            await FallingEdge(env.dut.clk)
            await ReadOnly()
            if int(ctrl.c2_is_evict.value) and not int(ctrl.c2_victim_ok_reg.value):
                seen.append((env.cycle, int(ctrl.c2_victim_state_reg.value)))

    return seen, cocotb.start_soon(watch())


# An eviction that waits for an LR lock holds the state of another way, not of the locked line

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def evict_waits_for_lr_lock_other_state(dut):
    env = await setup(dut, latency=(4, 4), snp_gap=0.0)
    for set_index, walk in ((10, "reserved"), (11, "filled")):
        await fill_set(env, set_index, range(0x500, 0x508), tid=1)
        locked = line_of(set_index, 0x500)
        lr = env.atomic(0, SOP_LR, locked, 0, True)
        await run_atomics(env, [lr])
        dut._log.info(f"LR holds line {locked:#x} of set {set_index} from cycle {env.cycle}")

        # Hold the fills of eight misses, so that seven keep the other ways reserved
        seen, watcher = watch_no_victim(env)
        lines = [line_of(set_index, 0x600 + tag) for tag in range(8)]
        env.l2.cfg.hold_lines = set(lines)
        if walk == "reserved":
            # Touch a way last, so that the walk with no usable way lands on it once it is reserved
            touched = line_of(set_index, 0x501)
            hit = env.load(1, touched)
        misses = [env.load(1, line) for line in lines]
        sent = lambda: [r for r in env.requests if r[2] in lines]
        await env.wait_for(lambda: len(sent()) >= 7, 200, "seven read requests of the set")
        if walk == "reserved":
            await env.cycles(10)
            assert hit.state == "done" and not hit.responses, f"line {touched:#x} missed: {hit.responses}"
        else:
            # Land one fill and keep its waiters out, so that its way stays reserved under the walk
            env.pipe_enable = [False, False]
            fills = len(env.fills)
            env.l2.release(sent()[0][2])
            await env.wait_for(lambda: len(env.fills) > fills, 100, "first fill of the set")
            await env.cycles(6)
        assert len(sent()) == 7, "the eighth miss was sent while the LR holds the last way"

        # End the lock with the SC, after which the eighth miss evicts the locked line
        sc = env.atomic(0, SOP_SC, locked, 0, True, operand=0x55 + set_index, expect_sc=0)
        await run_atomics(env, [sc])
        sc_done = env.cycle
        env.pipe_enable = [True, True]
        env.l2.release_all()
        await env.wait_for(lambda: all(item.state == "done" for item in misses), 2000, "eight misses of the set")
        watcher.cancel()
        states = {state for _, state in seen}
        last = sent()[-1][0]
        dut._log.info(f"{walk} walk: SC done at cycle {sc_done}, eighth read request at cycle {last}, "
                      f"evictions with no usable way (cycle, victim state): {seen}")
        assert last >= sc_done - 2, "the eighth miss left before the SC"
        expected = {MESI_I} if walk == "reserved" else {MESI_S, MESI_E}
        assert states & expected, f"{walk} walk: no eviction without a usable way held state {expected}: {seen}"
    await env.final_check()


# An eviction waits while an AMO lock holds the one way that no fill has reserved

@cocotb.test(timeout_time=TEST_TIME_LIMIT_US, timeout_unit="us")
async def evict_waits_for_amo_lock(dut):
    env = await setup(dut, latency=(4, 4), snp_gap=0.0)
    amo_unit = dut.u_amo
    offered = []

    # Record each cycle in which the AMO lock holds and the MSHRs offer an eviction of its set
    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(amo_unit.lock_valid_reg.value) and int(amo_unit.lock_amo_reg.value) \
                    and int(dut.evict_valid.value):
                lock_line = int(amo_unit.lock_line_reg.value)
                if int(dut.evict_line.value) % SETS == lock_line % SETS:
                    offered.append((env.cycle, lock_line))

    watcher = cocotb.start_soon(watch())
    seen, no_victim = watch_no_victim(env)
    for offset in range(4):
        set_index = 32 + offset
        target = line_of(set_index, 0x700)
        first = env.atomic(0, SOP_AMO, target, 0, True, AMO_ADD, 1)
        await run_atomics(env, [first])

        # Hold the fills of seven misses, so that they keep the other ways reserved
        lines = [line_of(set_index, 0x710 + tag) for tag in range(8)]
        env.l2.cfg.hold_lines = set(lines)
        misses = [env.load(1, line) for line in lines[:7]]
        sent = lambda: [r for r in env.requests if r[2] in lines]
        await env.wait_for(lambda: len(sent()) >= 7, 200, "seven read requests of the set")
        await env.cycles(3)

        # Offer the AMO, then let the eighth miss into the load pipe some cycles later
        env.pipe_enable = [False, False]
        last = env.load(1, lines[7])
        amo = env.atomic(0, SOP_AMO, target, 8, True, AMO_ADD, 0x11 + offset)
        start = env.cycle
        await env.cycles(offset)
        env.pipe_enable = [True, True]
        await run_atomics(env, [amo])
        await env.wait_for(lambda: len(sent()) == 8, 100, "read request of the eighth miss")
        reached = [cycle for cycle, line in offered if line == target and cycle >= start]
        sent_at = sent()[-1][0]
        dut._log.info(f"offset {offset}: AMO done at cycle {amo.done_cycle}, eviction offered under its lock "
                      f"in cycles {reached}, eighth read request at cycle {sent_at}")
        assert reached, f"offset {offset}: no eviction of set {set_index} was offered under the AMO lock"
        assert all(item.woken is None for item in misses), "a held fill landed before the AMO completed"
        assert sent_at >= amo.done_cycle - 2, "the eighth miss left before the AMO ended its lock"
        env.l2.release_all()
        await env.drain_all()
        assert last.state == "done" and not last.fault
    watcher.cancel()
    no_victim.cancel()
    dut._log.info(f"evictions in C2 with no usable way: {seen}")
    await env.final_check()


# Runner

def sources():
    repo = HERE.parents[2]
    rtl = repo / "rtl"
    modules = ["tky_ram_1r1w", "tky_l1_tag", "tky_l1_data", "tky_l1_state", "tky_l1_ctrl", "tky_l1_ctrl_arb",
               "tky_mshr", "tky_wbb", "tky_l2_if", "tky_amo_alu", "tky_amo"]
    files = [rtl / f"{name}.v" for name in modules + ["tky_l1_cache"]]
    checkers = repo / "dv" / "sva"
    files += [checkers / f"{name}_sva.sv" for name in modules + ["tky_l1_cache"]
              if (checkers / f"{name}_sva.sv").exists()]
    return files


def test_mem():
    import tky_runner

    tky_runner.run(
        toplevel="tky_l1_cache",
        sources=sources(),
        test_module="test_mem",
        test_dir=HERE,
        parameters={"THREADS": 2, "MSHR_COUNT": 16},
        seed=int(os.environ.get("TKY_SEED", "1")),
        extra_env={"COCOTB_TEST_FILTER": os.environ.get("TKY_MEM_TESTS", "")} if os.environ.get("TKY_MEM_TESTS") else {},
    )


