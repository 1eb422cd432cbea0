# Top-level tests of atomics, ordering, reclaim and counters

import itertools
import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tky_top_env import AQ, RL, CoreConfig, ProgOp, TopEnv, bits
from tky_top_tests import (LQ_DEPTH, MSHR_COUNT, POOL_SIZE, PRIVATE_PA, REG_CLEAR_INTERVAL, REG_COUNTERS,
                           REG_CTX_FLUSH, REG_PART, REG_SSBD, SQ_DEPTH, FloorMonitor, add_thread_events,
                           apply_partition, bare_setup, map_trace, part_word, report_outcomes, reset_partition,
                           run_program, run_round, run_thread)
from tky_l2_model import L2Config
from tky_ref_model import (AMO_FUNCS, EVENT_NAMES, EVT_AMO, EVT_LQ_NO_CREDIT, EVT_SC_FAIL, EVT_SQ_NO_CREDIT,
                           MASK64, PRIV_M, PRIV_U, EventModel, Litmus, amo_apply)

SEED = int(os.environ.get("TKY_SEED", "1"))
THREADS = int(os.environ.get("TKY_THREADS", "2"))

# Physical regions of these tests
ATOMIC_PA = (0x8600_0000, 0x8640_0000)
SHARED_ATOMIC_PA = 0x8680_0000
ORDER_PA = 0x86C0_0000
STREAM_PA = 0x8700_0000
COUNTER_VA = 0x0060_0000
COUNTER_PA = (0x8780_0000, 0x87C0_0000)

# Bounds of the specification
AMO_LOCK_BOUND = 32
LR_LOCK_BOUND = 64
FLOOR_BOUND = 64
SC_ATTEMPT_BOUND = 4


def interesting_value(rng, size):
    """A random operand that often has the sign bit or the upper word set."""
    bits_total = 8 * size
    choice = rng.random()
    if choice < 0.2:
        return (1 << (bits_total - 1)) | rng.getrandbits(bits_total - 1)
    if choice < 0.3:
        return (1 << bits_total) - 1 - rng.randrange(4)
    if choice < 0.4:
        return rng.randrange(4)
    return rng.getrandbits(64)


def atomic_ops(prog_ops):
    return [op for op in prog_ops if op.kind in ("amo", "lr", "sc")]


def is_one_of(prog, ops):
    return any(prog is op for op in ops)


def retired_atomics(env, first=0):
    """(tid, ProgOp, value) of every atomic retired since commit-log position first."""
    return [(tid, prog, value) for _, tid, prog, value, _ in env.core.commit_log[first:]
            if prog.kind in ("amo", "lr", "sc")]


class SnoopTimer:
    """Measure, per snoop, the cycles from its first offer to the first beat of its response."""

    def __init__(self, env):
        self.env = env
        self.offered = None
        self.accepted = []
        self.in_beats = False
        self.samples = []
        self.running = True

    async def run(self):
        dut = self.env.dut

        # Sample where the L2 model samples, after the falling edge, so that valid and ready belong to
        # the same rising edge
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.offered = None
                self.accepted = []
                self.in_beats = False
                continue
            now = self.env.cycle
            if int(dut.s_l2_snp_valid.value):
                line = int(dut.s_l2_snp_addr.value)
                if self.offered is None or self.offered[0] != line:
                    self.offered = (line, now)
                if int(dut.s_l2_snp_ready.value):
                    self.accepted.append(self.offered)
                    self.offered = None
            if not int(dut.m_l2_srsp_valid.value):
                continue
            if not self.in_beats and self.accepted:
                line, start = self.accepted.pop(0)
                self.samples.append((line, start, now, now - start))
            if int(dut.m_l2_srsp_ready.value):
                self.in_beats = not int(dut.m_l2_srsp_last.value)
            else:
                self.in_beats = True


# Atomics against the model

def atomic_program(rng, tid, count, lines):
    """AMOs of every function and width, LR/SC pairs, fences with their bits, and loads that read the results."""
    ops = []
    pairs = [(func, size) for func in AMO_FUNCS for size in (4, 8)]
    rng.shuffle(pairs)
    while len(ops) < count:
        roll = rng.random()
        if pairs and roll < 0.75:
            func, size = pairs.pop()
        else:
            func, size = rng.choice(AMO_FUNCS), rng.choice((4, 8))
        line = rng.choice(lines)
        address = line + rng.randrange(0, 64, size)
        aqrl = rng.randrange(4)
        if roll < 0.5:
            ops.append(ProgOp("store", address, size, data=interesting_value(rng, size)))
            ops.append(ProgOp("amo", address, size, data=interesting_value(rng, size), amo=func, aqrl=aqrl))
            ops.append(ProgOp("load", address, size, signed=rng.random() < 0.5))
        elif roll < 0.75:
            ops.append(ProgOp("amo", address, size, data=interesting_value(rng, size), amo=func, aqrl=aqrl))
        elif roll < 0.9:
            ops.append(ProgOp("lr", address, size, aqrl=aqrl & AQ))
            if rng.random() < 0.8:
                ops.append(ProgOp("load", line + rng.randrange(0, 64, 8), 8))
            ops.append(ProgOp("sc", address, size, data=rng.getrandbits(64), aqrl=aqrl & RL))
            ops.append(ProgOp("load", address, size))
        elif roll < 0.95:
            ops.append(ProgOp("fence"))
        else:
            ops.append(ProgOp("amo", address + rng.choice((1, 2, 3)), size, data=1, amo=func))
    return ops


@cocotb.test()
async def amo_all_ops(dut):
    """Every AMO function at both widths, LR, SC and fences with aq/rl bits on every thread, against the model."""
    core_cfg = CoreConfig(seed=SEED + 101, operand_delay=(0, 8))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, max_cycles=60000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 101)
    programs = []
    for tid in range(env.threads):
        lines = [ATOMIC_PA[tid] + 64 * k + 0x1000 * (k % 3) for k in range(6)]
        programs.append(atomic_program(rng, tid, 160, lines))
    await run_program(env, programs, max_cycles=50000)
    wanted = sum(len([op for op in atomic_ops(p) if op.va % op.size == 0]) for p in programs)
    seen = retired_atomics(env)
    funcs = {(prog.amo, prog.size) for _, prog, _ in seen if prog.kind == "amo"}
    sc_results = [value for _, prog, value in seen if prog.kind == "sc"]
    env.log.info(f"amo_all_ops: {len(seen)} atomics retired of {wanted} aligned, {len(funcs)} function and width "
                 f"pairs, SC results {sc_results.count(0)} success {sc_results.count(1)} failure, "
                 f"faults {env.core.stats['faults']}, model {env.ref.atomic_stats}")
    assert len(seen) == wanted, f"{len(seen)} of {wanted} aligned atomics retired"
    assert len(funcs) == 2 * len(AMO_FUNCS), f"only {len(funcs)} function and width pairs ran"
    assert env.core.stats["faults"] > 0, "no misaligned atomic was seen to fault"
    assert sc_results.count(0) > 0, "no SC succeeded"


@cocotb.test()
async def amo_counter_two_threads(dut):
    """Counters incremented by AMOs of both threads and by the L2's second requester lose no update."""
    counter64 = SHARED_ATOMIC_PA
    counter32 = SHARED_ATOMIC_PA + 0x1040
    step = {0: 1, 1: 1 << 20, "l2": 1 << 40}
    l2_cfg = L2Config(seed=SEED + 103, latency=(3, 30), req_ready=0.8, srsp_ready=0.8, gack_ready=0.8,
                      rsp_gap=0.1, snp_gap=0.2, snoop_rate=0.02, snoop_lines=[counter64 // 64, counter32 // 64],
                      ext_read_share=1.0)
    core_cfg = CoreConfig(seed=SEED + 103, operand_delay=(0, 6))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=80000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 103)
    start64 = env.ref.read(counter64, 8)
    start32 = env.ref.read(counter32, 4)
    programs = []
    for tid in range(env.threads):
        ops = []
        for index in range(120):
            roll = rng.random()
            if roll < 0.45:
                ops.append(ProgOp("amo", counter64, 8, data=step[tid], amo="add", aqrl=rng.randrange(4)))
            elif roll < 0.7:
                ops.append(ProgOp("amo", counter32, 4, data=step[tid] & 0xFFFF_FFFF, amo="add"))
            elif roll < 0.85:
                ops.append(ProgOp("load", ATOMIC_PA[tid] + rng.randrange(0, 512, 8), 8))
            else:
                ops.append(ProgOp("store", ATOMIC_PA[tid] + rng.randrange(0, 512, 8), 8, data=rng.getrandbits(64)))
        programs.append(ops)

    # Increment the 64-bit counter from the L2 side at random times
    l2_olds = []

    def l2_increment(data):
        old = int.from_bytes(bytes(data[counter64 % 64:counter64 % 64 + 8]), "little")
        l2_olds.append(old)
        data[counter64 % 64:counter64 % 64 + 8] = ((old + step["l2"]) & MASK64).to_bytes(8, "little")

    async def l2_side(count):
        for _ in range(count):
            await env.wait_cycles(rng.randint(20, 120))
            env.l2.ext_update(counter64 // 64, l2_increment)

    l2_count = 40
    side = cocotb.start_soon(l2_side(l2_count))
    for tid, ops in enumerate(programs[:env.threads]):
        env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=60000)
    await side
    await env.finish()

    # Check the final values and that every increment read a distinct state
    failures = []
    seen = retired_atomics(env)
    final64 = int.from_bytes(env.l2.read_bytes(counter64, 8), "little")
    final32 = int.from_bytes(env.l2.read_bytes(counter32, 4), "little")
    adds64 = [(tid, value) for tid, prog, value in seen if prog.va == counter64]
    adds32 = [(tid, value & 0xFFFF_FFFF) for tid, prog, value in seen if prog.va == counter32]
    want64 = (start64 + sum(step[t] for t, _ in adds64) + step["l2"] * len(l2_olds)) & MASK64
    want32 = (start32 + sum(step[t] & 0xFFFF_FFFF for t, _ in adds32)) & 0xFFFF_FFFF
    env.log.info(f"64-bit counter: {len(adds64)} AMOs, {len(l2_olds)} L2 increments, final {final64:#x}, "
                 f"expected {want64:#x}")
    env.log.info(f"32-bit counter: {len(adds32)} AMOs, final {final32:#x}, expected {want32:#x}")
    if len(l2_olds) != l2_count:
        failures.append(f"second requester performed {len(l2_olds)} of {l2_count} increments")
    if final64 != want64:
        failures.append(f"64-bit counter {final64:#x}, expected {want64:#x}")
    if final32 != want32:
        failures.append(f"32-bit counter {final32:#x}, expected {want32:#x}")
    olds = [value for _, value in adds64] + l2_olds
    news = [(value + (step[t] if t != "l2" else step["l2"])) & MASK64
            for t, value in adds64 + [("l2", v) for v in l2_olds]]
    if sorted(olds + [final64]) != sorted(news + [start64]):
        failures.append("64-bit counter: the old values do not chain from the start to the final value")
    olds32 = [value for _, value in adds32]
    news32 = [(value + (step[t] & 0xFFFF_FFFF)) & 0xFFFF_FFFF for t, value in adds32]
    if sorted(olds32 + [final32]) != sorted(news32 + [start32]):
        failures.append("32-bit counter: the old values do not chain from the start to the final value")
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


async def snoop_phase(env, rng, ops_of, rounds, line, trigger=None):
    """Run rounds of ops on thread 0 while the second requester reads or writes the line; trigger(ops)
    picks the moment and returns whether the atomic was executing then. Return that count."""
    hits = 0
    for index in range(rounds):
        ops = ops_of(index)
        patch = {(8 * k + index) % 64: rng.getrandbits(8) for k in range(2)}
        env.core.load_program(0, ops)
        env.core.append_fences()
        if trigger is None:
            await env.wait_cycles(rng.randint(0, 12))
        else:
            hits += await trigger(ops)
        if rng.random() < 0.5:
            env.l2.ext_store(line, patch)
        else:
            env.l2.snoop_queue.append((0, line, False))
        await env.run_until_done(max_cycles=4000)
    return hits


def executing(env, prog):
    """prog has been committed and has not completed."""
    return any(slot.prog is prog and slot.commit_sent and slot.completion is None for slot in env.core.inflight[0])


async def during_amo(env, ops, limit=400):
    """Wait until one of the AMOs of ops is executing."""
    for _ in range(limit):
        if any(executing(env, op) for op in ops):
            return True
        await env.wait_cycles(1)
    return False


@cocotb.test()
async def amo_snoop_lock_bound(dut):
    """A snoop to a line locked by an AMO waits at most 32 cycles more than an unlocked one, 64 behind an LR
    whose SC is held back past the window."""
    target = ATOMIC_PA[0] + 0x2000
    line = target // 64
    l2_cfg = L2Config(seed=SEED + 107, latency=(3, 12), srsp_ready=1.0, snp_gap=0.0)
    core_cfg = CoreConfig(seed=SEED + 107, operand_delay=(0, 2))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=80000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 107)
    timer = SnoopTimer(env)
    cocotb.start_soon(timer.run())

    # Measure snoops against loads and stores to the line
    await snoop_phase(env, rng, lambda i: [op for k in range(3) for op in (
        ProgOp("store", target + 8 * ((i + k) % 8), 8, data=i, addr_delay=0), ProgOp("load", target, 8, delay=0))],
        40, line)
    plain = [sample for sample in timer.samples if sample[0] == line]
    timer.samples = []

    # Measure them against back-to-back AMOs, sent while one executes
    amo_hits = await snoop_phase(env, rng, lambda i: [ProgOp("amo", target + 8 * (k % 8), 8, data=i + k, amo="add")
                                                      for k in range(6)], 60, line, lambda ops: during_amo(env, ops))
    locked = [sample for sample in timer.samples if sample[0] == line]
    timer.samples = []

    # And against LR windows, with the SC held for up to 80 cycles so that some windows run out
    async def during_lr(ops):
        lr, sc = ops[0], ops[-1]
        env.core.commit_held.add(id(sc))
        await wait_completed(env, 0, lr)
        hold = rng.randint(0, 80)

        async def release():
            await env.wait_cycles(hold)
            env.core.commit_held.discard(id(sc))

        cocotb.start_soon(release())
        return True

    await snoop_phase(env, rng, lambda i: [ProgOp("lr", target, 8), ProgOp("load", target + 8, 8, delay=0),
                                                     ProgOp("sc", target, 8, data=i)], 40, line, during_lr)
    reserved = [sample for sample in timer.samples if sample[0] == line]
    timer.running = False
    await env.finish()
    assert plain and locked and reserved, "a phase saw no snoop of the line"
    base = max(sample[3] for sample in plain)
    worst_amo = max(sample[3] for sample in locked)
    worst_lr = max(sample[3] for sample in reserved)
    env.log.info(f"snoop offer to response: unlocked worst {base} over {len(plain)} snoops, behind AMOs worst "
                 f"{worst_amo} over {len(locked)} ({amo_hits} sent during an AMO), sent after an LR completed "
                 f"worst {worst_lr} over {len(reserved)}")
    assert amo_hits >= 30, f"only {amo_hits} snoops were sent while an AMO executed"
    assert worst_amo <= base + AMO_LOCK_BOUND, f"a snoop waited {worst_amo} cycles behind AMOs (unlocked {base})"
    assert worst_lr <= base + LR_LOCK_BOUND, f"a snoop waited {worst_lr} cycles behind an LR (unlocked {base})"


class AtomicCoverage:
    """Count atomics whose line had another fill, or a write-back, in flight when they were committed."""

    def __init__(self, env):
        self.env = env
        self.fill = 0
        self.writeback = 0
        self.seen = set()
        self.running = True

    async def run(self):
        core = self.env.core
        l2 = self.env.l2
        while self.running:
            await self.env.wait_cycles(1)
            for tid in range(self.env.threads):
                for slot in core.inflight[tid]:
                    if slot.prog.kind not in ("amo", "lr") or not slot.commit_sent or id(slot) in self.seen:
                        continue
                    self.seen.add(id(slot))
                    line = slot.ref.parts[0][0] // 64 if slot.ref.parts else None
                    if any(request[1] == line for request in l2.pending.values()) or \
                            any(grant[0] == line for grant in l2.grants.values()):
                        self.fill += 1
                    if line in l2.wb_pending.values():
                        self.writeback += 1


@cocotb.test()
async def amo_wbb_and_fill(dut):
    """AMO and LR on a line that sits in the write-back buffer and on a line whose fill is in flight."""
    l2_cfg = L2Config(seed=SEED + 109, latency=(40, 90), req_ready=0.9, grant_exclusive=1.0, wb_ack_delay=300)
    core_cfg = CoreConfig(seed=SEED + 109, operand_delay=(0, 2))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=120000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 109)
    coverage = AtomicCoverage(env)
    cocotb.start_soon(coverage.run())
    for index in range(12):
        target = ATOMIC_PA[0] + 0x8000 + 0x40 * index
        kind = "amo" if index % 2 == 0 else "lr"
        atomic = [ProgOp("amo", target, 8, data=index + 1, amo=rng.choice(AMO_FUNCS))] if kind == "amo" else \
            [ProgOp("lr", target, 8), ProgOp("sc", target, 8, data=index)]

        # Dirty the line, then push it out with eight other lines of its set and touch it at once
        evict = [ProgOp("load", target + 0x1000 * (k + 1), 8, delay=0) for k in range(9)]
        await run_program_keep(env, [[ProgOp("store", target, 8, data=rng.getrandbits(64)), ProgOp("fence")]])
        await run_program_keep(env, [evict + atomic + [ProgOp("load", target, 8)]])

        # Start a miss on another line from thread 1 (or thread 0) and hit it with an atomic
        other = target + 0x20_0000
        if env.threads > 1:
            late = atomic_on(other, kind, index)
            late[0].addr_delay = rng.randint(8, 30)
            await run_program_keep(env, [late, [ProgOp("load", other + 8, 8, delay=0)]])
        else:
            await run_program_keep(env, [[ProgOp("load", other + 8, 8, delay=0)] + atomic_on(other, kind, index)])
    coverage.running = False
    await env.finish()
    env.log.info(f"atomics committed with their line in flight: fill {coverage.fill}, write-back {coverage.writeback}")
    assert coverage.writeback > 0, "no atomic ran while its line sat in the write-back buffer"
    if env.threads > 1:
        assert coverage.fill > 0, "no atomic ran while another fill of its line was in flight"


class AmoRetryWatch:
    """Count, per thread, the AMO passes that the atomic unit sends back to read the line again. No port
    shows them, so this reads the unit's C3 result; the results themselves are checked at the ports."""

    def __init__(self, env):
        self.env = env
        self.amo = env.dut.u_l1_cache.u_amo
        self.count = [0] * env.threads
        self.snooped = [0] * env.threads
        self.running = True

    async def run(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if not int(self.amo.c3_valid.value):
                continue
            tid = int(self.amo.c3_tid.value)
            if tid >= self.env.threads:
                continue
            if int(self.amo.c3_again.value):
                self.count[tid] += 1
            if int(self.amo.c3_snooped.value):
                self.snooped[tid] += 1


@cocotb.test()
async def amo_retry_flood(dut):
    """AMOs of both threads while the other thread's misses fill their set and the L2 snoops other lines of
    it, until an AMO of each thread has read its line again; every result and the final memory against the
    model."""
    amo_sets = [40 + 3 * tid for tid in range(THREADS)]
    amo_lines = [(ATOMIC_PA[0] + 0x1_0000) // 64 // 64 * 64 + amo_set for amo_set in amo_sets]
    snooped = amo_lines + [line + 64 * way for line in amo_lines for way in range(1, 5)]
    l2_cfg = L2Config(seed=SEED + 223, latency=(1, 3), snoop_rate=0.9, snoop_lines=snooped, max_snoops=4,
                      grant_exclusive=0.7)
    core_cfg = CoreConfig(seed=SEED + 223, operand_delay=(0, 0))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=150000,
                 stall_limit=6000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 223)
    watch = AmoRetryWatch(env)
    cocotb.start_soon(watch.run())
    tags = itertools.cycle(range(8, 32))

    # Each thread's misses go to the other thread's AMO set, so that its fills meet those AMOs. The 24 lines
    # of a set keep missing in its eight ways and keep the lines that the L2 records, and so the final flush,
    # short
    for round_index in range(4):
        programs = []
        for tid in range(env.threads):
            target = amo_lines[tid]
            flooded = amo_lines[(tid + 1) % env.threads]
            ops = []
            for _ in range(8):
                size = rng.choice((4, 8))
                ops.append(ProgOp("amo", 64 * target + rng.randrange(0, 64, size), size,
                                  data=interesting_value(rng, size), amo=rng.choice(AMO_FUNCS),
                                  aqrl=rng.randrange(4)))
                for _ in range(16):
                    ops.append(ProgOp("load", 64 * (flooded + 64 * next(tags)), 8, delay=0))
            programs.append(ops)
        await run_program_keep(env, programs, max_cycles=30000)
        env.log.info(f"round {round_index}: {len(retired_atomics(env))} atomics retired, write passes sent back "
                     f"per thread {watch.count}, passes that met a snoop of their line {watch.snooped}")
        if all(watch.count):
            break

    # Stop the snoop flood, so that the end-of-test flush of the L1 can finish
    env.l2.cfg.snoop_rate = 0.0
    watch.running = False
    await env.finish()
    env.log.info(f"write passes sent back per thread {watch.count}, L2 {env.l2.stats}")
    for tid in range(env.threads):
        assert watch.count[tid], f"thread {tid}: no AMO write pass was sent back to read its line again"


def word_versions(ref, pa):
    """Every value an aligned word has held, oldest first; each write in these tests covers the whole word."""
    versions = [int.from_bytes(bytes(ref.base_byte(pa + i) for i in range(8)), "little")]
    histories = [ref.history.get(pa + i, []) for i in range(8)]
    for k in range(min(len(h) for h in histories)):
        versions.append(int.from_bytes(bytes(h[k][0] for h in histories), "little"))
    return versions


def atomic_on(address, kind, index):
    if kind == "amo":
        return [ProgOp("amo", address, 8, data=index + 5, amo="add")]
    return [ProgOp("lr", address, 8), ProgOp("sc", address, 8, data=index + 7)]


async def run_program_keep(env, programs, max_cycles=6000):
    """Run programs to completion without the end-of-test drain."""
    for tid, ops in enumerate(programs[:env.threads]):
        env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=max_cycles)


@cocotb.test()
async def amo_reset_mid(dut):
    """Reset while an AMO executes; its word then holds a whole value, and the programs, AMOs included,
    finish against the model restarted from memory."""
    core_cfg = CoreConfig(seed=SEED + 113, operand_delay=(0, 4))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, max_cycles=60000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 113)
    failures = []
    for trial in range(4):
        words = [ATOMIC_PA[0] + 0x4000 + 0x40 * trial + 8 * k for k in range(4)]
        programs = []
        for tid in range(env.threads):
            ops = []
            for index in range(40):
                address = rng.choice(words) if tid == 0 else ATOMIC_PA[1] + 0x4000 + 8 * rng.randrange(8)
                ops.append(ProgOp("amo", address, 8, data=rng.getrandbits(64), amo=rng.choice(AMO_FUNCS)))
                if rng.random() < 0.3:
                    ops.append(ProgOp("store", address, 8, data=rng.getrandbits(64)))
            programs.append(ops)
            env.core.load_program(tid, ops)

        # Wait for an AMO of thread 0 in execution, then reset a few cycles into it
        executing = None
        for _ in range(3000):
            await env.wait_cycles(1)
            found = next((s for s in env.core.inflight[0] if s.prog.kind == "amo" and s.commit_sent
                          and s.completion is None), None)
            if found is None:
                continue
            await env.wait_cycles(rng.randint(0, 3))
            if found in env.core.inflight[0] and found.completion is None:
                executing = found
                break
        assert executing is not None, f"trial {trial}: no AMO was caught in execution"
        old_ref = env.ref
        pa = executing.ref.parts[0][0]
        versions = word_versions(old_ref, pa)
        versions.append(amo_apply(executing.prog.amo, versions[-1], executing.prog.data, 8))
        env.log.info(f"trial {trial} cycle {env.cycle}: reset during an AMO {executing.prog.amo} on {pa:#x}")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await env.wait_cycles(2)
        after = int.from_bytes(env.l2.read_bytes(pa, 8), "little")
        env.log.info(f"trial {trial}: word {pa:#x} after reset {after:#x}, before the AMO {versions[-2]:#x}, "
                     f"after it {versions[-1]:#x}, {len(versions)} versions")
        if after not in versions:
            failures.append(f"trial {trial}: word {pa:#x} holds {after:#x} after reset, never a whole value")

        # Run the rest of the programs, AMOs included, against the restarted model
        env.core.append_fences()
        await env.run_until_done(max_cycles=20000)
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


# LR and SC

async def wait_retired(env, prog, limit=4000):
    """Wait until prog has retired and return its value from the commit log."""
    for _ in range(limit):
        for _, _, done, value, _ in reversed(env.core.commit_log[-64:]):
            if done is prog:
                return value
        await env.wait_cycles(1)
    env.dump_state()
    raise AssertionError(f"{prog.kind} at {prog.va:#x} did not retire within {limit} cycles")


async def wait_completed(env, tid, prog, limit=4000):
    """Wait until prog has its completion or has retired."""
    for _ in range(limit):
        if any(done is prog for _, _, done, _, _ in env.core.commit_log[-16:]) or any(
                slot.prog is prog and slot.completion is not None for slot in env.core.inflight[tid]):
            return
        await env.wait_cycles(1)
    raise AssertionError(f"{prog.kind} at {prog.va:#x} did not complete within {limit} cycles")


async def wait_ext_write(env, line, first, limit=4000):
    """Wait until the second requester has performed a write of line logged after position first."""
    for _ in range(limit):
        if any(source == "ext" and written == line for _, written, _, source in env.l2.writes[first:]):
            return
        await env.wait_cycles(1)
    raise AssertionError(f"second requester's write of line {line:#x} not performed within {limit} cycles")


async def wait_snoop_answered(env, line, limit=4000):
    """Wait until no snoop of line is queued, offered or waiting for its answer."""
    for _ in range(limit):
        await env.wait_cycles(1)
        if not env.l2.snoop_open(line):
            return
    raise AssertionError(f"snoop of line {line:#x} not answered within {limit} cycles")


async def gated_pair(env, tid, target, sc_target, between, data):
    """LR target, then hold the SC to sc_target until between() has run; return the SC result."""
    lr = ProgOp("lr", target, 8)
    sc = ProgOp("sc", sc_target, 8, data=data, addr_delay=0, data_delay=0)
    env.core.commit_held.add(id(sc))
    env.core.load_program(tid, [lr, sc])
    await wait_retired(env, lr)
    await between()
    env.core.commit_held.discard(id(sc))
    return await wait_retired(env, sc)


def lrsc_env(dut, seed_offset, max_cycles=60000, l2_cfg=None):
    core_cfg = CoreConfig(seed=SEED + seed_offset, operand_delay=(0, 4))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, max_cycles=max_cycles,
                 l2_cfg=l2_cfg or L2Config(seed=SEED + seed_offset, latency=(3, 20)))
    bare_setup(env)
    return env


@cocotb.test()
async def lrsc_snoop(dut):
    """A snoop that takes the reserved line, or ends its write permission, between LR and SC makes the SC
    fail; a snoop of another line does not; an SC that raced a remote write and succeeded was ordered
    before that write."""
    env = lrsc_env(dut, 127)
    await env.start()
    rng = random.Random(SEED * 100 + 127)
    failures = []
    outcomes = {}
    for index in range(24):
        tid = index % env.threads
        target = ATOMIC_PA[tid] + 0x1_0000 + 0x40 * index
        line = target // 64
        mode = ("invalidate", "read", "other line", "race")[index % 4]
        patch = {(target % 64) + k: (0xC0 + index + k) & 0xFF for k in range(8)}
        remote = int.from_bytes(bytes(patch[(target % 64) + k] for k in range(8)), "little")
        data = 0x5C00_0000_0000_0000 | index
        first = len(env.l2.writes)

        async def between():
            if mode == "invalidate":
                env.l2.ext_store(line, patch)
                await wait_ext_write(env, line, first)
            elif mode == "read":
                env.l2.snoop_queue.append((0, line, False))
                await wait_snoop_answered(env, line)
            elif mode == "other line":
                env.l2.ext_store(line + 2, {0: index})
                await wait_ext_write(env, line + 2, first)

        seen_by_lr = None
        if mode == "race":
            race = [ProgOp("lr", target, 8), ProgOp("sc", target, 8, data=data)]
            env.core.load_program(tid, race)

            # Send the remote write at a random time in odd rounds, and in the LR window in even ones
            if index % 8 == 3:
                await env.wait_cycles(rng.randint(2, 30))
            else:
                await wait_completed(env, tid, race[0])
                await env.wait_cycles(rng.randint(0, 3))
            env.l2.ext_store(line, patch)
            env.core.append_fences()
            await env.run_until_done(max_cycles=4000)
            await wait_ext_write(env, line, first)
            seen_by_lr = next(v for _, prog, v in retired_atomics(env) if prog is race[0])
            result = next(v for _, prog, v in retired_atomics(env) if prog is race[1])
        else:
            result = await gated_pair(env, tid, target, target, between, data)
            env.core.append_fences()
            await env.run_until_done(max_cycles=4000)
        await env.l2.flush_l1()
        final = int.from_bytes(env.l2.read_bytes(target, 8), "little")
        outcomes[(mode, result)] = outcomes.get((mode, result), 0) + 1
        env.log.info(f"round {index} thread {tid} {mode}: SC result {result}, word {final:#x}")
        if mode == "invalidate" and result != 1:
            failures.append(f"round {index}: SC succeeded after a snoop invalidated the reserved line")
        if mode == "read" and result != 1:
            failures.append(f"round {index}: SC succeeded after a SnoopShared took write permission of the line")
        if mode == "other line" and result != 0:
            failures.append(f"round {index}: SC failed although only another line was snooped")
        # Place the remote write by the value the LR read: before the LR, the SC may succeed and its
        # data ends up in memory; after the LR, a successful SC must come before the remote write
        if mode == "race":
            before_lr = seen_by_lr == remote
            want = data if before_lr and result == 0 else remote
            env.log.info(f"round {index}: remote write {'before' if before_lr else 'after'} the LR's read")
            if final != want:
                failures.append(f"round {index}: SC result {result} with the remote write "
                                f"{'before' if before_lr else 'after'} the LR left {final:#x}, expected {want:#x}")
    await env.finish()
    env.log.info(f"lrsc_snoop outcomes: {outcomes}")
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


@cocotb.test()
async def sc_no_reservation(dut):
    """An SC without a reservation fails and writes nothing: first SC, second SC after one LR, SC after reset."""
    env = lrsc_env(dut, 131)
    await env.start()
    failures = []
    for tid in range(env.threads):
        target = ATOMIC_PA[tid] + 0x2_0000
        ops = [ProgOp("sc", target, 8, data=0x11), ProgOp("load", target, 8),
               ProgOp("lr", target, 8), ProgOp("sc", target, 8, data=0x22), ProgOp("sc", target, 8, data=0x33),
               ProgOp("load", target, 8), ProgOp("sc", target + 8, 4, data=0x44)]
        await run_program_keep(env, [[] for _ in range(tid)] + [ops])
        results = [value for _, prog, value in retired_atomics(env) if is_one_of(prog, ops) and prog.kind == "sc"]
        env.log.info(f"thread {tid}: SC results {results}")
        if results != [1, 0, 1, 1]:
            failures.append(f"thread {tid}: SC results {results}, expected [1, 0, 1, 1]")

    # Take a reservation, reset, and try the SC in the first cycles after reset
    target = ATOMIC_PA[0] + 0x2_0100
    await run_program_keep(env, [[ProgOp("lr", target, 8)]])
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    sc = ProgOp("sc", target, 8, data=0x55, addr_delay=0, data_delay=0)
    await run_program_keep(env, [[sc]])
    result = await wait_retired(env, sc)
    env.log.info(f"SC after reset: {result}")
    if result != 1:
        failures.append("SC succeeded on a reservation taken before reset")
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


@cocotb.test()
async def sc_other_line(dut):
    """An SC to a line other than the reserved one fails and uses up the reservation."""
    env = lrsc_env(dut, 137)
    await env.start()
    failures = []
    for tid in range(env.threads):
        target = ATOMIC_PA[tid] + 0x3_0000
        for offset in (0x40, 0x1000, 0x80_0000):
            ops = [ProgOp("lr", target, 8), ProgOp("sc", target + offset, 8, data=offset),
                   ProgOp("sc", target, 8, data=offset + 1), ProgOp("load", target + offset, 8)]
            await run_program_keep(env, [[] for _ in range(tid)] + [ops])
            results = [v for _, prog, v in retired_atomics(env) if is_one_of(prog, ops) and prog.kind == "sc"]
            env.log.info(f"thread {tid} offset {offset:#x}: SC results {results}")
            if results != [1, 1]:
                failures.append(f"thread {tid}: LR then SC {offset:#x} away gave {results}, expected [1, 1]")
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


@cocotb.test()
async def sc_after_other_thread_write(dut):
    """A write by the other thread to the reserved line makes the SC fail; a write to another line does not."""
    assert THREADS == 2, "needs the two-thread build"
    env = lrsc_env(dut, 139)
    await env.start()
    failures = []
    for index in range(12):
        tid = index % 2
        target = ATOMIC_PA[0] + 0x4_0000 + 0x100 * index
        offset = (0, 8, 0x40)[index % 3]
        writer = [ProgOp("store", target + offset, 8, data=0x0700 + index), ProgOp("fence")]

        async def between():
            env.core.load_program(1 - tid, writer)
            await wait_retired(env, writer[-1])

        result = await gated_pair(env, tid, target, target, between, 0x0800 + index)
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
        want = 0 if offset == 0x40 else 1
        env.log.info(f"round {index}: thread {tid} SC after thread {1 - tid} wrote {offset:#x} away: {result}")
        if result != want:
            failures.append(f"round {index}: SC result {result} after the other thread wrote {offset:#x} from "
                            f"the reserved word, expected {want}")
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


def same_set_miss_stream(rng, target):
    """Loads and stores of 40 lines in the set of the target line, the miss stream of the LR/SC tests."""
    stream = []
    for k in range(2400):
        address = STREAM_PA + 0x1000 * (k % 40) + (target & 0xFC0) + 8 * rng.randrange(8)
        if rng.random() < 0.3:
            stream.append(ProgOp("store", address, 8, data=rng.getrandbits(64)))
        else:
            stream.append(ProgOp("load", address, 8, delay=rng.randint(0, 3)))
    return stream


@cocotb.test()
async def lrsc_loop_vs_miss_stream(dut):
    """An LR/SC loop on thread 0 succeeds within four tries while thread 1 misses to the same set
    and the second requester snoops the line."""
    assert THREADS == 2, "needs the two-thread build"
    target = ATOMIC_PA[0] + 0x5_0000 + 0x7C0
    l2_cfg = L2Config(seed=SEED + 149, latency=(3, 20), snoop_rate=0.05, snoop_lines=[target // 64], snp_gap=0.2,
                      srsp_ready=0.8, gack_ready=0.8)
    env = lrsc_env(dut, 149, max_cycles=200000, l2_cfg=l2_cfg)
    await env.start()
    rng = random.Random(SEED * 100 + 149)
    env.core.load_program(1, same_set_miss_stream(rng, target))
    tries = []
    for iteration in range(60):
        for attempt in range(1, 20):
            lr = ProgOp("lr", target, 8)
            sc = ProgOp("sc", target, 8, data=(iteration << 8) | attempt)
            env.core.load_program(0, [lr, sc])
            await run_thread(env, 0, 4000)
            if await wait_retired(env, sc) == 0:
                break
        tries.append(attempt)
    wb = env.l2.stats["writebacks"]
    snoops = env.l2.stats["snoops"]
    env.core.programs[1] = env.core.programs[1][:env.core.prog_index[1]]
    env.core.append_fences()
    await env.run_until_done(max_cycles=40000)
    await env.finish()
    histogram = {n: tries.count(n) for n in sorted(set(tries))}
    env.log.info(f"LR/SC tries per success {histogram}, thread 1 ran {env.core.prog_index[1]} ops, "
                 f"{wb} write-backs, {snoops} remote snoops")
    assert wb > 0 and snoops > 0, "the miss stream evicted nothing or no remote snoop was sent"
    assert max(tries) <= SC_ATTEMPT_BOUND, f"an SC needed {max(tries)} tries, bound {SC_ATTEMPT_BOUND}"


# Litmus tests with atomics

def add_atomic_events(test, tid, ops, seen_atomics, seen_loads):
    """Add a thread's loads, stores, fences, AMOs and LRs to a litmus test."""
    for op in ops:
        if op.kind in ("amo", "lr"):
            value = next((v for prog, v in seen_atomics if prog is op), None)
            if value is None:
                raise AssertionError(f"thread {tid} {op.kind} of {op.va:#x} never retired")
            old = value & ((1 << (8 * op.size)) - 1)
            if op.kind == "lr":
                test.load(tid, op.va, old, aq=bool(op.aqrl & AQ))
            else:
                test.amo(tid, op.va, old, amo_apply(op.amo, old, op.data, op.size), aq=bool(op.aqrl & AQ),
                         rl=bool(op.aqrl & RL))
        else:
            add_thread_events(test, tid, [op], seen_loads)


async def atomic_round(env, programs, first):
    seen_loads = await run_round(env, programs)
    seen_atomics = [(prog, value) for _, prog, value in retired_atomics(env, first)]
    return seen_loads, seen_atomics


def litmus_atomic_env(dut, seed_offset, lines, rounds):
    l2_cfg = L2Config(seed=SEED + seed_offset, latency=(3, 20), req_ready=0.8, srsp_ready=0.8, gack_ready=0.8,
                      rsp_gap=0.1, snp_gap=0.2, snoop_rate=0.04, snoop_lines=lines)
    core_cfg = CoreConfig(seed=SEED + seed_offset, operand_delay=(0, 4))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=rounds * 3000)
    bare_setup(env)
    return env


def unique(round_index, hart, step):
    return 0x6A00_0000_0000_0000 | (round_index << 24) | (hart << 16) | step


@cocotb.test()
async def litmus_mp_acq_rel(dut):
    """Message passing where the writer releases the flag with an AMO.rl and the reader acquires it with
    an AMO.aq or LR.aq; flag new with data old is forbidden."""
    assert THREADS == 2, "needs the two-thread build"
    rounds = 30
    lines = [(ORDER_PA + 0x200 * r) // 64 + k * 4 for r in range(rounds) for k in range(2)]
    env = litmus_atomic_env(dut, 151, lines, rounds)
    await env.start()
    rng = random.Random(SEED * 100 + 151)
    outcomes = {}
    forbidden = []
    for index in range(rounds):
        x = ORDER_PA + 0x200 * index
        y = x + 0x100
        initial = {x: env.ref.read(x, 8), y: env.ref.read(y, 8)}
        writer = [ProgOp("store", x, 8, data=unique(index, 1, 0), addr_delay=rng.randint(0, 20),
                         data_delay=rng.randint(0, 20)),
                  ProgOp("amo", y, 8, data=unique(index, 1, 1), amo="swap", aqrl=rng.choice((RL, AQ | RL)))]
        if rng.random() < 0.5:
            acquire = ProgOp("amo", y, 8, data=unique(index, 0, 1), amo="swap", aqrl=AQ)
        else:
            acquire = ProgOp("lr", y, 8, aqrl=AQ)
        reader = [acquire, ProgOp("load", x, 8, delay=rng.randint(0, 10))]
        if rng.random() < 0.5:
            reader.insert(0, ProgOp("load", x, 8, delay=0))
        first = len(env.core.commit_log)
        seen_loads, seen_atomics = await atomic_round(env, [reader, writer], first)
        test = Litmus(initial)
        add_atomic_events(test, 0, reader, seen_atomics, seen_loads)
        add_atomic_events(test, 1, writer, seen_atomics, seen_loads)
        flag = next(v for prog, v in seen_atomics if prog is acquire) == unique(index, 1, 1)
        data = seen_loads[id(reader[-1])][0] == unique(index, 1, 0)
        outcome = f"{acquire.kind} flag={'new' if flag else 'old'} data={'new' if data else 'old'}"
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        verdict = test.check()
        if verdict:
            forbidden.append(f"round {index}: {outcome}: {verdict}")
    report_outcomes(env, "message passing with acquire and release", outcomes, forbidden)
    await env.finish()
    assert not forbidden, forbidden[0]


@cocotb.test()
async def litmus_sb_amo(dut):
    """Store buffering where each thread's store is an AMO swap, with and without aq; both loads old is
    forbidden with aq and allowed without."""
    assert THREADS == 2, "needs the two-thread build"
    rounds = 30
    lines = [(ORDER_PA + 0x8_0000 + 0x200 * r) // 64 + k * 4 for r in range(rounds) for k in range(2)]
    env = litmus_atomic_env(dut, 157, lines, rounds)
    await env.start()
    rng = random.Random(SEED * 100 + 157)
    outcomes = {}
    forbidden = []
    for index in range(rounds):
        x = ORDER_PA + 0x8_0000 + 0x200 * index
        y = x + 0x100
        initial = {x: env.ref.read(x, 8), y: env.ref.read(y, 8)}
        bits_used = rng.choice((0, AQ, AQ | RL))
        programs = []
        for tid, (mine, other) in enumerate(((x, y), (y, x))):
            programs.append([ProgOp("amo", mine, 8, data=unique(index, tid, 0), amo="swap", aqrl=bits_used,
                                    addr_delay=rng.randint(0, 10), data_delay=rng.randint(0, 10)),
                             ProgOp("load", other, 8, delay=rng.randint(0, 10))])
        first = len(env.core.commit_log)
        seen_loads, seen_atomics = await atomic_round(env, programs, first)
        test = Litmus(initial)
        for tid in range(2):
            add_atomic_events(test, tid, programs[tid], seen_atomics, seen_loads)
        saw = [seen_loads[id(programs[tid][-1])][0] for tid in range(2)]
        outcome = f"aqrl={bits_used} " + " ".join(
            f"t{tid}={'new' if saw[tid] == unique(index, 1 - tid, 0) else 'old'}" for tid in range(2))
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        verdict = test.check()
        if verdict:
            forbidden.append(f"round {index}: {outcome}: {verdict}")
    report_outcomes(env, "store buffering with AMOs", outcomes, forbidden)
    await env.finish()
    assert not forbidden, forbidden[0]


# Load-load order

@cocotb.test()
async def ldld_snoop_between_return_and_commit(dut):
    """A younger load returns its data, a snoop invalidates and rewrites the line, then an older load to the
    same address reads the new value; the younger load must be replayed and read the new value too."""
    rounds = 24
    base = ORDER_PA + 0x10_0000
    l2_cfg = L2Config(seed=SEED + 163, latency=(3, 12))
    core_cfg = CoreConfig(seed=SEED + 163, operand_delay=(0, 2))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=rounds * 4000)
    bare_setup(env)
    await env.start()
    failures = []
    covered = 0
    for index in range(rounds):
        tid = index % env.threads
        x = base + 0x200 * index + 8 * (index % 8)
        await run_program_keep(env, [[] for _ in range(tid)] + [[ProgOp("load", x, 8)]])
        initial = {x: env.ref.read(x, 8)}
        new_value = unique(index, 2, 0)
        older = ProgOp("load", x, 8, delay=400)
        younger = ProgOp("load", x, 8, delay=0)
        replays_before = env.core.stats["replays"]
        env.core.load_program(tid, [older, younger])
        first_write = len(env.l2.writes)

        # Wait for the younger load's data, then have the second requester rewrite the word
        returned = None
        for _ in range(300):
            await env.wait_cycles(1)
            slot = next((s for s in env.core.inflight[tid] if s.prog is younger), None)
            if slot is not None and slot.result is not None:
                returned = slot.result[2]
                break
        assert returned is not None, f"round {index}: the younger load returned no data"
        env.l2.ext_store(x // 64, {x % 64 + k: (new_value >> (8 * k)) & 0xFF for k in range(8)})
        await wait_ext_write(env, x // 64, first_write)
        written = env.cycle
        older_slot = next(s for s in env.core.inflight[tid] if s.prog is older)
        if older_slot.issue_cycle is None:
            covered += 1
        env.core.append_fences()
        seen = {}
        await env.run_until_done(max_cycles=4000)
        for _, _, prog, value, issue in env.core.commit_log[-8:]:
            if prog is older or prog is younger:
                seen[id(prog)] = (value, issue)
        test = Litmus(initial)
        test.store("l2", x, new_value)
        test.load(tid, x, seen[id(older)][0])
        test.load(tid, x, seen[id(younger)][0])
        verdict = test.check()
        names = {initial[x]: "old", new_value: "new"}
        outcome = " ".join(names.get(seen[id(p)][0], hex(seen[id(p)][0])) for p in (older, younger))
        env.log.info(f"round {index} thread {tid}: younger load data at cycle {returned}, remote write at "
                     f"{written}, loads saw {outcome}, replays {env.core.stats['replays'] - replays_before}")
        if seen[id(older)][0] != new_value:
            failures.append(f"round {index}: older load issued after the remote write read {outcome.split()[0]}")
        if verdict:
            failures.append(f"round {index}: loads in program order saw {outcome}: {verdict}")
    await env.finish()
    env.log.info(f"{covered} of {rounds} rounds had the older load still waiting at the remote write")
    for text in failures[:6]:
        env.log.error(text)
    assert covered == rounds, "a round did not hold the older load back past the remote write"
    assert not failures, failures[0]


# Reclaim

async def floor_bound_assertion(env, monitor):
    """Fail the run in the cycle a thread below its floor has waited past the bound for a credit."""
    reported = 0
    while monitor.running:
        await env.wait_cycles(1)
        while reported < len(monitor.long_waits):
            env.error(f"floor bound {FLOOR_BOUND} cycles missed: {monitor.long_waits[reported]}")
            reported += 1


def random_partition(rng, threads):
    """A random partition that obeys the rules, built pool by pool."""
    config = reset_partition()
    for pool, size in POOL_SIZE.items():
        limit = SQ_DEPTH - 8 if pool == "sq" else size
        left = size
        for tid in range(threads):
            floor = rng.randint(0, min(limit, left, size // 2))
            cap = rng.randint(max(floor, 1), size if pool != "sq" else SQ_DEPTH)
            config[(tid, pool)] = (floor, cap)
            left -= floor
    return config


# Limit the end-of-test flush from the snoop rate. The L1 takes one snoop at a time, and with the
# control pipe idle and the snoop response channel ready it takes the next one at most 6 cycles after
# the last (Tokay-LSU interface, Protocol rules). The L2 records every line it granted that the L1 may
# still hold, clean lines dropped without a message included, and the flush snoops each of them once.
# The last snoop needs 8 more cycles to be answered.
SNOOP_PERIOD = 6
SNOOP_LATENCY = 8


async def flush_l1_bounded(env):
    """Invalidate every line the L2 records for the L1, one snoop each, within SNOOP_PERIOD cycles a line."""
    owed = [line for line, state in env.l2.directory.items() if state != 0 and line not in env.l2.locked]
    assert not env.l2.locked and not env.l2.snoop_queue, "L2 busy at the start of the flush"
    limit = SNOOP_PERIOD * len(owed) + SNOOP_LATENCY
    env.l2.snoop_queue.extend((1, line, False) for line in owed)
    start = env.cycle
    done = 0
    while done < len(owed) or not env.l2.idle():
        while done < len(owed) and env.l2.directory.get(owed[done], 0) == 0:
            done += 1
        if env.cycle - start > limit:
            raise AssertionError(f"L1 flush: {len(owed) - done} of {len(owed)} lines left after {limit} cycles")
        await env.wait_cycles(1)
    took = env.cycle - start
    env.log.info(f"L1 flush: {len(owed)} lines recorded at the L2 invalidated in {took} cycles "
                 f"({took / max(len(owed), 1):.2f} a line), limit {limit}")


@cocotb.test()
async def reclaim_random(dut):
    """Floors and caps change every few hundred cycles while both threads run misses, unresolved stores and
    stores stuck behind ownership misses; a thread below its floor gets a credit within 64 cycles."""
    assert THREADS == 2, "needs the two-thread build"
    l2_cfg = L2Config(seed=SEED + 167, latency=(20, 60), req_ready=0.9, rsp_gap=0.1)
    core_cfg = CoreConfig(seed=SEED + 167, operand_delay=(0, 3), max_inflight=128)
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=120000, stall_limit=6000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 167)
    monitor = FloorMonitor(env)
    cocotb.start_soon(monitor.run())
    cocotb.start_soon(floor_bound_assertion(env, monitor))

    # Give each thread misses, stores with late addresses and stores to lines whose ownership is held back
    held_base = STREAM_PA + 0x40_0000
    programs = []
    for tid in range(2):
        ops = []
        while len(ops) < 2500:
            roll = rng.random()
            line = rng.randrange(1 << 12)
            if roll < 0.45:
                ops.append(ProgOp("load", STREAM_PA + 0x10_0000 * tid + 64 * line, 8, delay=rng.randint(0, 6)))
            elif roll < 0.6:
                ops.append(ProgOp("store", STREAM_PA + 0x20_0000 + 0x8_0000 * tid + 64 * line, 8,
                                  data=rng.getrandbits(64), addr_delay=rng.randint(40, 160)))
            elif roll < 0.75:
                ops.append(ProgOp("store", held_base + 0x1000 * tid + 64 * rng.randrange(16), 8,
                                  data=rng.getrandbits(64)))
            else:
                ops.append(ProgOp("load", PRIVATE_PA[tid] + 8 * rng.randrange(64), 8))
        programs.append(ops)
        env.core.load_program(tid, ops)
    held_lines = [(held_base + 0x1000 * tid + 64 * k) // 64 for tid in range(2) for k in range(16)]

    current = reset_partition()
    failures = []
    writes = refusals = 0
    step = 0
    while not (env.core.thread_done(0) and env.core.thread_done(1)) and step < 60:
        await env.wait_cycles(rng.randint(150, 400))

        # Hold back ownership of a few store lines, and let the others go
        env.l2.cfg.hold_lines = set(rng.sample(held_lines, 8))
        env.l2.released = set()

        target = random_partition(rng, 2)
        current, count, refused = await apply_partition(env, current, target, failures, monitor)
        writes += count
        refusals += refused
        step += 1
        env.log.info(f"cycle {env.cycle}: step {step}, partition {current}, threads at "
                     f"{env.core.prog_index[0]} and {env.core.prog_index[1]} ops, worst waits {monitor.worst}")
    env.l2.cfg.hold_lines = set()
    for tid in range(2):
        env.core.programs[tid] = env.core.programs[tid][:env.core.prog_index[tid]]
    env.core.append_fences()
    await env.run_until_done(max_cycles=40000)
    monitor.running = False
    await apply_partition(env, current, reset_partition(), failures, monitor)
    await flush_l1_bounded(env)
    await env.finish()
    reclaims = sum(1 for _, _, _, reason in env.flushes if reason == "replay")
    env.log.info(f"{step} partition steps, {writes} writes ({refusals} refused), {reclaims} replay flushes, "
                 f"waits below a floor {monitor.measured}, worst {monitor.worst}")
    for text in failures:
        env.log.error(text)
    assert monitor.measured, "no thread was ever below its floor with a dispatch waiting"
    assert not failures, failures[0]


# Counters

COUNTER_STRIDE = 0x100


async def read_counter(env, tid, event):
    """Read one 64-bit counter, low word first, which latches the high word; return (value, cycle)."""
    address = REG_COUNTERS + COUNTER_STRIDE * tid + 8 * event
    low, error_low = await env.apb(address)
    cycle = env.cycle
    high, error_high = await env.apb(address + 4)
    assert not error_low and not error_high, f"counter read at {address:#05x} refused"
    return low | (high << 32), cycle


async def read_counters(env, tid):
    values = []
    for event in range(len(EVENT_NAMES)):
        values.append(await read_counter(env, tid, event))
    return values


class CreditWatch:
    """Count, per thread and cycle out of reset, the cycles without a load or a store credit."""

    def __init__(self, env):
        self.env = env
        self.history = {}
        self.totals = [[0, 0] for _ in range(env.threads)]
        self.running = True

    async def run(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.totals = [[0, 0] for _ in range(self.env.threads)]
                self.history = {}
                continue
            load_credit = int(dut.s_disp_ld_credit.value)
            store_credit = int(dut.s_disp_st_credit.value)
            for tid in range(self.env.threads):
                self.totals[tid][0] += bits(load_credit, tid, 2) == 0
                self.totals[tid][1] += (store_credit >> tid) & 1 == 0
            self.history[self.env.cycle] = [list(t) for t in self.totals]

    def matches(self, tid, kind, value, cycle, window=4):
        """The counter read in cycle equals the port count of some cycle shortly before it."""
        return any(self.history.get(c, [[None, None]] * self.env.threads)[tid][kind] == value
                   for c in range(cycle - window, cycle + 1))


async def compare_counters(env, events, credits, label, skip=()):
    """Compare every counter of every thread with the model; return the mismatches."""
    failures = []
    for tid in range(env.threads):
        seen = await read_counters(env, tid)
        for event, name in enumerate(EVENT_NAMES):
            value, cycle = seen[event]
            if event in skip:
                env.log.info(f"{label} thread {tid} counter {event} ({name}): {value}, not compared")
                continue
            if event in (EVT_LQ_NO_CREDIT, EVT_SQ_NO_CREDIT):
                kind = event - EVT_LQ_NO_CREDIT
                good = credits.matches(tid, kind, value, cycle)
                want = f"port count {credits.history.get(cycle - 2, [[0, 0]] * env.threads)[tid][kind]} two cycles earlier"
            else:
                good = value == events.counts[tid][event]
                want = events.counts[tid][event]
            line = f"{label} thread {tid} counter {event} ({name}): {value}, expected {want}"
            env.log.info(line)
            if not good:
                failures.append(line)
    return failures


def count_pairs(env, tid, first):
    """Cycles in which both load pipes gave a result for one thread."""
    cycles = {}
    for cycle, thread, *_ in env.core.result_log[first:]:
        if thread == tid:
            cycles[cycle] = cycles.get(cycle, 0) + 1
    return sum(1 for count in cycles.values() if count == 2)


@cocotb.test()
async def counters_exact(dut):
    """Every per-thread event counter equals the count worked out from the accesses, one at a time where
    the count depends on order, including two loads of one thread completing in one cycle."""
    l2_cfg = L2Config(seed=SEED + 173, latency=(3, 20), grant_exclusive=0.0)
    core_cfg = CoreConfig(seed=SEED + 173, operand_delay=(0, 0))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=60000)
    pages = 6
    for tid in range(env.threads):
        for page in range(pages + 1):
            env.ref.pages[tid].map(COUNTER_VA + 0x1000 * page, COUNTER_PA[tid] + 0x1000 * page, perm="rwuad")
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=3)
        env.load_pages(tid)
    credits = CreditWatch(env)
    cocotb.start_soon(credits.run())
    await env.start()
    events = EventModel(env.threads)
    pc = iter(range(0x10_0000, 0x20_0000, 4))

    def pa_of(tid, va):
        return COUNTER_PA[tid] + (va - COUNTER_VA)

    # Touch each page and line one access at a time, each in a run of its own, because a fence holds
    # back younger loads but not the translation of younger stores; every PC is new, so that no
    # prediction forms
    for page in range(pages):
        loaded = COUNTER_VA + 0x1000 * page + 0x40 * page
        written = loaded + 0x400
        for kind, va in (("load", loaded), ("store", loaded + 8), ("store", written)):
            programs = []
            for tid in range(env.threads):
                if kind == "load":
                    programs.append([ProgOp("load", va, 8, pc=next(pc))])
                    events.load(tid, va, pa_of(tid, va))
                else:
                    programs.append([ProgOp("store", va, 8, data=(page << 8) | tid, pc=next(pc))])
                    events.store(tid, va, pa_of(tid, va))
            await run_program_keep(env, programs, max_cycles=4000)

    # Run back-to-back hits so that two loads of a thread complete in one cycle
    first = len(env.core.result_log)
    programs = []
    for tid in range(env.threads):
        ops = []
        for k in range(60):
            page = k % pages
            va = COUNTER_VA + 0x1000 * page + 0x40 * page + 0x400 * (k % 2) + 8 * (k % 4)
            ops.append(ProgOp("load", va, 8, delay=0, pc=next(pc)))
            events.load(tid, va, pa_of(tid, va))
        programs.append(ops)
    await run_program_keep(env, programs, max_cycles=20000)
    pairs = [count_pairs(env, tid, first) for tid in range(env.threads)]

    # Forward from stores held uncommitted until every load has its data
    for tid in range(env.threads):
        ops = []
        for k in range(8):
            va = COUNTER_VA + 0x1000 * (k % pages) + 0x40 * (k % pages) + 0x10 + 8 * (k // pages)
            ops.append(ProgOp("store", va, 8, data=0xF0 + k, addr_delay=0, data_delay=0, pc=next(pc)))
            ops.append(ProgOp("load", va, 8, delay=12, pc=next(pc)))
            events.store(tid, va, pa_of(tid, va))
            events.load(tid, va, pa_of(tid, va), forwarded=True)
        env.core.hold_commit[tid] = True
        env.core.load_program(tid, ops)
        for _ in range(2000):
            await env.wait_cycles(1)
            loads = [s for s in env.core.inflight[tid] if s.prog.kind == "load"]
            if len(loads) == 8 and all(s.result is not None for s in loads):
                break
        else:
            raise AssertionError(f"thread {tid}: loads behind held stores did not all return")
        env.core.hold_commit[tid] = False
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)

    # Issue loads of lines the L1 holds behind stores of other lines whose addresses come late. Each
    # pair has new PCs, so no prediction holds the load back once it has one.
    for k in range(4):
        programs = []
        for tid in range(env.threads):
            page = k % pages
            store_va = COUNTER_VA + 0x1000 * page + 0x40 * page + 0x400 + 0x18
            load_va = COUNTER_VA + 0x1000 * ((page + 1) % pages) + 0x40 * ((page + 1) % pages) + 0x20
            programs.append([ProgOp("store", store_va, 8, data=0xE0 + k, addr_delay=40, data_delay=0, pc=next(pc)),
                             ProgOp("load", load_va, 8, delay=0, pc=next(pc))])
            events.store(tid, store_va, pa_of(tid, store_va))
            events.load(tid, load_va, pa_of(tid, load_va), early=True)
        await run_program_keep(env, programs, max_cycles=4000)

    # Snoop lines that the threads hold in M, one at a time
    for page in range(pages):
        line = pa_of(0, COUNTER_VA + 0x1000 * page + 0x40 * page) // 64
        first_write = len(env.l2.writes)
        env.l2.snoop_queue.append((0, line, False))
        events.snoop(line)
        for _ in range(400):
            await env.wait_cycles(1)
            if not env.l2.snoop_queue and not env.l2.snoop_offer and not env.l2.snoops_out:
                break
        env.log.info(f"SnoopShared of line {line:#x} answered, {len(env.l2.writes) - first_write} line writes")

    failures = await compare_counters(env, events, credits, "loads, stores and snoops")
    for tid in range(env.threads):
        env.log.info(f"thread {tid}: {pairs[tid]} cycles with two loads of the thread completing")
        if not pairs[tid]:
            failures.append(f"thread {tid}: no cycle had two of its loads completing")
    for text in failures:
        env.log.error(text)

    # Count AMOs and failed SCs last, because they need the atomics
    for tid in range(env.threads):
        base = pa_of(tid, COUNTER_VA + 0x1000 * pages)
        ops = []
        for k in range(5):
            ops.append(ProgOp("amo", COUNTER_VA + 0x1000 * pages + 8 * k, 8, data=k, amo="add", pc=next(pc)))
            events.amo(tid)
        ops += [ProgOp("sc", COUNTER_VA + 0x1000 * pages, 8, data=1, pc=next(pc)),
                ProgOp("lr", COUNTER_VA + 0x1000 * pages, 8, pc=next(pc)),
                ProgOp("sc", COUNTER_VA + 0x1000 * pages, 8, data=2, pc=next(pc)),
                ProgOp("sc", COUNTER_VA + 0x1000 * pages + 8, 8, data=3, pc=next(pc))]
        events.sc(tid, failed=True)
        events.sc(tid, failed=False)
        events.sc(tid, failed=True)
        env.log.info(f"thread {tid}: AMOs and SCs on {base:#x}")
        await run_program_keep(env, [[] for _ in range(tid)] + [ops])
    atomic_events = (EVT_AMO, EVT_SC_FAIL)
    for tid in range(env.threads):
        for event in atomic_events:
            value, _ = await read_counter(env, tid, event)
            line = f"thread {tid} counter {event} ({EVENT_NAMES[event]}): {value}, expected {events.counts[tid][event]}"
            env.log.info(line)
            if value != events.counts[tid][event]:
                failures.append(line)
    credits.running = False
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


@cocotb.test()
async def counters_order_replay(dut):
    """Order-violation replays and their loads' early issue, forwarding and completions counted exactly."""
    core_cfg = CoreConfig(seed=SEED + 179, operand_delay=(0, 0))
    env = TopEnv(dut, threads=THREADS, seed=SEED + 179, core_cfg=core_cfg, max_cycles=40000)
    bare_setup(env)
    credits = CreditWatch(env)
    cocotb.start_soon(credits.run())
    await env.start()
    watch = ReplayWatch(env)
    cocotb.start_soon(watch.run())
    events = EventModel(env.threads)
    pc = iter(range(0x30_0000, 0x40_0000, 4))

    # Own the lines first, so that every later access hits
    words = [[PRIVATE_PA[tid] + 0x6000 + 0x40 * k + 8 * k for k in range(4)] for tid in range(env.threads)]
    await run_program_keep(env, [[ProgOp("store", va, 8, data=va, pc=next(pc)) for va in words[tid]]
                                 for tid in range(env.threads)])
    for tid in range(env.threads):
        for va in words[tid]:
            events.store(tid, va, va, translated=False)

    # Load each word at once behind a store to it whose address comes late, with commits held so that
    # the load run again after its replay forwards from the store. Every pair has new PCs.
    for k in range(4):
        for tid in range(env.threads):
            va = words[tid][k]
            env.core.hold_commit[tid] = True
            env.core.load_program(tid, [
                ProgOp("store", va, 8, data=0x5A00 + 16 * k + tid, addr_delay=40, data_delay=0, pc=next(pc)),
                ProgOp("load", va, 8, delay=0, pc=next(pc))])
            events.store(tid, va, va, translated=False)
            events.load(tid, va, va, translated=False, early=True)
            events.order_replay(tid)
            events.load(tid, va, va, translated=False, forwarded=True)
        for _ in range(400):
            await env.wait_cycles(1)
            if all(watch.count(tid, 0) == k + 1 for tid in range(env.threads)):
                break
        await env.wait_cycles(40)
        for tid in range(env.threads):
            env.core.hold_commit[tid] = False
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
        env.log.info(f"round {k}: order replays {[watch.count(tid, 0) for tid in range(env.threads)]}")

    watch.running = False
    failures = await compare_counters(env, events, credits, "order replays")
    credits.running = False
    for tid in range(env.threads):
        if watch.count(tid, 0) != 4:
            failures.append(f"thread {tid}: {watch.count(tid, 0)} order replays at the port, 4 expected")
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


@cocotb.test()
async def counters_ldld_replay(dut):
    """Load-load order replays after a snoop between a younger load's data and its older load, counted
    exactly with the misses and completions they cause."""
    core_cfg = CoreConfig(seed=SEED + 181, operand_delay=(0, 0))
    env = TopEnv(dut, threads=THREADS, seed=SEED + 181, core_cfg=core_cfg, max_cycles=40000)
    bare_setup(env)
    credits = CreditWatch(env)
    cocotb.start_soon(credits.run())
    await env.start()
    watch = ReplayWatch(env)
    cocotb.start_soon(watch.run())
    events = EventModel(env.threads)
    pc = iter(range(0x40_0000, 0x50_0000, 4))
    rounds = 4
    for index in range(rounds * env.threads):
        tid = index % env.threads
        x = ORDER_PA + 0x20_0000 + 0x200 * index + 8 * (index % 8)
        await run_program_keep(env, [[] for _ in range(tid)] + [[ProgOp("load", x, 8, pc=next(pc))]])
        events.load(tid, x, x, translated=False)

        # Return the younger load's data, then invalidate and rewrite the line before the older load issues
        older = ProgOp("load", x, 8, delay=400, pc=next(pc))
        younger = ProgOp("load", x, 8, delay=0, pc=next(pc))
        env.core.load_program(tid, [older, younger])
        first_write = len(env.l2.writes)
        for _ in range(300):
            await env.wait_cycles(1)
            slot = next((s for s in env.core.inflight[tid] if s.prog is younger), None)
            if slot is not None and slot.result is not None:
                break
        env.l2.ext_store(x // 64, {x % 64 + k: 0xC0 + k for k in range(8)})
        await wait_ext_write(env, x // 64, first_write)
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)

        # The younger load hit, was replayed and ran again; one of the two runs after the snoop missed
        events.load(tid, x, x, translated=False)
        events.snoop(x // 64, invalidate=True)
        events.ldld_replay(tid)
        events.load(tid, x, x, translated=False)
        events.load(tid, x, x, translated=False)
        env.log.info(f"round {index} thread {tid}: load-load replays {watch.count(tid, 1)}")

    watch.running = False
    failures = await compare_counters(env, events, credits, "load-load replays")
    credits.running = False
    for tid in range(env.threads):
        if watch.count(tid, 1) != rounds:
            failures.append(f"thread {tid}: {watch.count(tid, 1)} load-load replays at the port, {rounds} expected")
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


# Controls

class ReplayWatch:
    """Count replay requests per thread and cause, once per request as it first appears or moves."""

    def __init__(self, env):
        self.env = env
        self.counts = {}
        self.last = [None, None]
        self.running = True

    async def run(self):
        dut = self.env.dut
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            valid = int(dut.m_rpl_valid.value)
            for tid in range(self.env.threads):
                if not (valid >> tid) & 1:
                    self.last[tid] = None
                    continue
                request = (bits(int(dut.m_rpl_rob.value), tid, 8), bits(int(dut.m_rpl_cause.value), tid, 2))
                if request != self.last[tid]:
                    key = (tid, request[1])
                    self.counts[key] = self.counts.get(key, 0) + 1
                self.last[tid] = request

    def count(self, tid, cause):
        return self.counts.get((tid, cause), 0)


def early_loads(env, tid, slots):
    """Loads of slots that returned data while an older store of the thread had no address yet."""
    early = 0
    stores = []
    for slot in slots:
        if slot.prog.kind == "store":
            stores.append(slot)
        elif slot.prog.kind == "load" and slot.result is not None:
            if any(s.sta_cycle is None or s.sta_cycle >= slot.result[2] for s in stores):
                early += 1
    return early


async def alias_iteration(env, tid, index, replays, watch, pc):
    """One instance of a store with a late address and a load of the same word; return order replays seen."""
    address = PRIVATE_PA[tid] + 0x3000 + 8 * (index % 4)
    ops = [ProgOp("store", address, 8, data=0xA1A5_0000 + index, pc=pc, addr_delay=40, data_delay=0),
           ProgOp("load", address, 8, pc=pc + 4, delay=0)]
    before = watch.count(tid, 0)
    slots = []
    env.core.load_program(tid, ops)
    env.core.append_fences()
    while not env.core.done():
        await env.wait_cycles(1)
        slots += [slot for slot in env.core.inflight[tid] if slot not in slots]
        if env.cycle - env.last_progress > env.stall_limit:
            raise AssertionError("alias instance did not finish")
    replays.append(watch.count(tid, 0) - before)
    address_cycle = next((slot.sta_cycle for slot in slots if slot.prog is ops[0]), None)
    data_cycles = [slot.result[2] for slot in slots if slot.prog is ops[1] and slot.result is not None]
    env.log.info(f"alias instance {index} at pc {pc:#x}: store address taken in cycle {address_cycle}, load data "
                 f"in cycles {data_cycles}, order replays {replays[-1]}")
    return replays[-1]


@cocotb.test()
async def controls_effect(dut):
    """A cap limits a thread's entries, SSBD holds loads behind unknown store addresses, and a context flush
    and the clear interval forget a learned alias; register writes under traffic are accepted or refused by
    the partition rules. Floors are checked by reclaim_random."""
    core_cfg = CoreConfig(seed=SEED + 179, operand_delay=(0, 2), max_inflight=128)
    l2_cfg = L2Config(seed=SEED + 179, latency=(30, 60))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=150000,
                 stall_limit=6000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 179)
    failures = []
    watch = ReplayWatch(env)
    cocotb.start_soon(watch.run())
    last = env.threads - 1

    # Cap the last thread's LQ share and check that it never takes an entry past the cap
    cap = 12
    config = reset_partition()
    config[(last, "lq")] = (8, cap)
    _, error = await env.apb(REG_PART[(last, "lq")], part_word(8, cap))
    if error:
        failures.append("legal LQ cap write refused")
    misses = [ProgOp("load", STREAM_PA + 0x30_0000 + 64 * k, 8, delay=rng.randint(0, 4)) for k in range(160)]
    env.core.load_program(last, misses)
    worst = 0
    while not env.core.thread_done(last):
        await env.wait_cycles(1)
        held = sum(1 for s in env.core.inflight[last] if s.lq_idx is not None)
        worst = max(worst, held)
        if env.cycle - env.last_progress > 4000:
            raise AssertionError("capped thread stopped")
    env.log.info(f"thread {last} held at most {worst} LQ entries under a cap of {cap}")
    if worst > cap:
        failures.append(f"thread {last} held {worst} LQ entries under a cap of {cap}")
    await env.apb(REG_PART[(last, "lq")], part_word(8, LQ_DEPTH))

    # Refuse and accept register writes while both threads run
    for tid in range(env.threads):
        env.core.load_program(tid, [ProgOp("load", STREAM_PA + 0x38_0000 + 0x1_0000 * tid + 64 * k, 8)
                                    for k in range(100)])
    checks = [(REG_SSBD, 0x08, True), (REG_SSBD, 0, True), (REG_CLEAR_INTERVAL, 777, True),
              (REG_CLEAR_INTERVAL, 50000, True), (REG_CTX_FLUSH, 0x1, True),
              (REG_PART[(0, "lq")], part_word(30, 20), False), (REG_PART[(0, "sq")], part_word(SQ_DEPTH - 7, SQ_DEPTH), False),
              (REG_PART[(0, "mshr")], part_word(2, MSHR_COUNT + 1), False),
              (REG_PART[(0, "lq")], part_word(16, LQ_DEPTH), True), (REG_PART[(0, "lq")], part_word(8, LQ_DEPTH), True)]
    for address, value, accept in checks:
        _, error = await env.apb(address, value)
        env.log.info(f"write {value:#x} to {address:#05x} under traffic: PSLVERR {error}")
        if error == accept:
            failures.append(f"write {value:#x} to {address:#05x}: PSLVERR {error}, expected "
                            f"{'accept' if accept else 'refuse'}")
    env.core.append_fences()
    await env.run_until_done(max_cycles=20000)

    # Hold loads behind unknown store addresses with SSBD, and let them go without it
    early = {}
    for ssbd in (True, False):
        await env.apb(REG_SSBD, (1 << PRIV_M) if ssbd else 0)
        ops = []
        for k in range(40):
            ops.append(ProgOp("store", PRIVATE_PA[0] + 0x5000 + 8 * k, 8, data=k, pc=0x5010,
                              addr_delay=rng.randint(20, 40)))
            ops.append(ProgOp("load", PRIVATE_PA[0] + 0x6000 + 8 * k, 8, pc=0x5014, delay=0))
        slots = []
        env.core.load_program(0, ops)
        while not env.core.thread_done(0):
            await env.wait_cycles(1)
            for slot in env.core.inflight[0]:
                if slot not in slots:
                    slots.append(slot)
        early[ssbd] = early_loads(env, 0, slots)
    await env.apb(REG_SSBD, 0)
    env.log.info(f"loads with data before an older store address: SSBD set {early[True]}, clear {early[False]}")
    if early[True]:
        failures.append(f"{early[True]} loads ran ahead of unknown store addresses with SSBD set")
    if not early[False]:
        failures.append("no load ran ahead of an unknown store address with SSBD clear")

    # Bring the aliased words into the L1 first, because a load that misses reads after the store
    # address is known and so never violates
    warm = [ProgOp("load", PRIVATE_PA[0] + 0x3000 + 8 * k, 8, pc=0x4820 + 4 * k) for k in range(4)]
    await run_program_keep(env, [warm])

    # Learn an alias, then forget it through a context flush and through the clear interval; each round
    # uses PCs of its own, on predictor entries that no other phase uses, so that it starts untrained
    replays = []
    for round_index, forget in enumerate(("context flush", "clear interval")):
        pc = 0x4000 + 0x100 * round_index
        for index in range(5):
            await alias_iteration(env, 0, index, replays, watch, pc)
        learned = replays[-4:]
        if forget == "context flush":
            _, error = await env.apb(REG_CTX_FLUSH, 0xF)
            await env.wait_cycles(12)
        else:
            _, error = await env.apb(REG_CLEAR_INTERVAL, 400)
            await env.wait_cycles(900)
        if error:
            failures.append(f"{forget} write refused")
        again = await alias_iteration(env, 0, 9, replays, watch, pc)
        env.log.info(f"{forget}: order replays per instance while learning {replays[-6:-1]}, after {again}")
        if replays[-6] == 0:
            failures.append(f"{forget}: the first instance of the aliasing load raised no order replay")
        if any(learned):
            failures.append(f"{forget}: the load kept violating after it was learned ({learned})")
        if again == 0:
            failures.append(f"{forget}: the alias was not forgotten")
    await env.apb(REG_CLEAR_INTERVAL, 50000)
    watch.running = False
    for text in failures:
        env.log.error(text)
    await env.finish()
    assert not failures, failures[0]


# RV64 programs with atomics

def find_atomic_traces():
    folder = Path(os.environ.get("TKY_TRACE_DIR", Path(os.environ.get("TKY_BUILD_DIR", "build")) / "tests"))
    folder = folder / "atomics"
    return sorted(folder.glob("*.trace")) if folder.is_dir() else []


def parse_atomic_trace(path):
    """Read a trace with loads, stores, AMOs (A), LRs (R) and SCs (C) into program ops."""
    regions = []
    memory = []
    ops = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "region":
            regions.append((int(fields[1], 16), int(fields[2])))
        elif fields[0] == "mem":
            memory.append((int(fields[1], 16), bytes.fromhex(fields[2])))
        elif fields[0] in ("L", "S", "A", "R", "C"):
            pc, address, size = int(fields[1], 16), int(fields[2], 16), int(fields[3])
            value = int(fields[5], 16)
            if fields[0] == "L":
                ops.append(ProgOp("load", address, size, fields[4] == "s", pc=pc, expect=value))
            elif fields[0] == "S":
                ops.append(ProgOp("store", address, size, data=value, pc=pc))
            elif fields[0] == "A":
                function, aqrl = fields[4].split("/")
                ops.append(ProgOp("amo", address, size, data=value, pc=pc, amo=function, aqrl=int(aqrl),
                                  expect=int(fields[6], 16)))
            elif fields[0] == "R":
                ops.append(ProgOp("lr", address, size, pc=pc, aqrl=int(fields[4]), expect=value))
            else:
                ops.append(ProgOp("sc", address, size, data=value, pc=pc, aqrl=int(fields[4]),
                                  expect=int(fields[6], 16)))
    return regions, memory, ops


@cocotb.test()
async def trace_atomics(dut):
    """Replay the spinlock and atomic-counter programs on every thread; every load, AMO, LR and SC
    result must match QEMU and the model."""
    traces = find_atomic_traces()
    assert traces, "no atomic traces found (build them with make -f dv/tests/traces.mk atomic_traces)"
    core_cfg = CoreConfig(seed=SEED + 181, flush_rate=0.003)
    l2_cfg = L2Config(seed=SEED + 181, latency=(4, 24), req_ready=0.8, srsp_ready=0.8, gack_ready=0.8, rsp_gap=0.1)
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=l2_cfg, max_cycles=400000,
                 stall_limit=5000)
    await env.start()
    for round_index in range(len(traces)):
        programs = []
        for tid in range(env.threads):
            path = traces[(round_index + tid) % len(traces)]
            regions, memory, ops = parse_atomic_trace(path)
            map_trace(env, tid, regions, memory, 0xA000_0000 + (round_index * 2 + tid) * 0x0100_0000)
            await env.sfence(tid)
            env.log.info(f"round {round_index} thread {tid}: {path.name}, {len(ops)} memory ops, "
                         f"{len([op for op in ops if op.kind in ('amo', 'lr', 'sc')])} atomics")
            programs.append(ops)
        first = len(env.core.commit_log)
        for tid in range(env.threads):
            env.core.load_program(tid, programs[tid])
        env.core.append_fences()
        await env.run_until_done(max_cycles=150000)
        retired = retired_atomics(env, first)
        wanted = sum(len(atomic_ops(p)) for p in programs)
        env.log.info(f"round {round_index} done at cycle {env.cycle}: {len(retired)} atomics retired, "
                     f"{env.core.stats}")
        assert len(retired) == wanted, f"{len(retired)} of {wanted} atomics retired"
    await env.finish()
