# Violation, prediction and replay tests of tky_lsu

import dataclasses
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tky_top_env import STORE_ADDR_KNOWN, CoreConfig, ProgOp, TopEnv
from tky_l2_model import L2Config
from tky_mdp_model import MdpConfig, MdpModel
from tky_mdp_timing import Build, TimingModel
from tky_ref_model import PRIV_U, RPL_NAMES, RPL_ORDER
from tky_top_tests import (LQ_DEPTH, PRIVATE_PA, SEED, SQ_DEPTH, THREADS, bare_setup, find_traces, junk_maker,
                           lines_of, map_trace, parse_trace, private_addresses, random_program, stress_l2)
from tky_top_shared_tests import read_counter
from tky_walker_model import WalkerConfig

VIOLATION_PA = 0x8600_0000
THREAD_STRIDE = 0x10_0000

# Stage of a load when an older store is in S2, counted from the load's E0
STAGE_E1 = 1
STAGE_E2 = 2
STAGE_E3 = 3
STAGE_WB = 4
STAGE_LQ = 5
STAGE_NAMES = {STAGE_E1: "E1", STAGE_E2: "E2", STAGE_E3: "E3", STAGE_WB: "writeback", STAGE_LQ: "LQ"}


class Rounds:
    """Outcome of the rounds of one directed test; fails at the end on any shortfall."""

    def __init__(self, env, label):
        self.env = env
        self.label = label
        self.failures = []
        self.count = 0

    def fail(self, text):
        self.failures.append(f"{self.label}: {text}")
        self.env.log.error(f"{self.label}: {text}")

    def check(self):
        self.env.log.info(f"{self.label}: {self.count} rounds, {len(self.failures)} failed")
        assert not self.failures, self.failures[0]


def committed_value(env, prog):
    for _, _, logged, value, _ in reversed(env.core.commit_log):
        if logged is prog:
            return value
    return None


def first(env, prog, event):
    events = env.core.events(prog, event)
    return events[0] if events else None


def store_known(env, store):
    """Cycle in which the first instance of a store had its address in the SQ."""
    sta = first(env, store, "sta")
    return None if sta is None else sta + STORE_ADDR_KNOWN


def check_stale_replayed(env, rounds, load, tag):
    """A load whose first result differed from its committed value must be named by an order-violation
    replay; return whether the first result was stale."""
    results = env.core.events(load, "result")
    value = committed_value(env, load)
    if not results or value is None:
        rounds.fail(f"{tag}: load never committed")
        return False
    stale = results[0][2] != value
    causes = [cause for _, cause in env.core.events(load, "replay")]
    if stale and RPL_ORDER not in causes:
        rounds.fail(f"{tag}: stale data {results[0][2]:#x} was sent (committed {value:#x}) and no "
                    f"order-violation replay named the load, replays {[RPL_NAMES[c] for c in causes]}")
    return stale


async def run_ops(env, tid, ops, max_cycles=4000):
    env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=max_cycles)


async def warm_lines(env, tid, addresses):
    await run_ops(env, tid, [ProgOp("load", address & ~7, 8) for address in addresses])


def overlapping_pair(rng, word):
    """A store and a load inside one aligned word that share at least one byte."""
    while True:
        store_size = rng.choice((1, 2, 4, 8))
        store_va = word + rng.randrange(0, 8, store_size)
        load_size = rng.choice((1, 2, 4, 8))
        load_va = word + rng.randrange(0, 8, load_size)
        if load_va < store_va + store_size and store_va < load_va + load_size:
            return store_va, store_size, load_va, load_size


def violation_env(dut, max_cycles=60000, **core):
    core_cfg = CoreConfig(seed=SEED, operand_delay=(0, 0), **core)
    l2_cfg = L2Config(seed=SEED, latency=(3, 10))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=l2_cfg, max_cycles=max_cycles)
    bare_setup(env)
    return env


async def violation_stage(dut, stage, rounds_per_thread=8):
    """A store resolves while a younger overlapping L1-hit load is in the given stage."""
    env = violation_env(dut)
    await env.start()
    rng = random.Random(SEED * 101 + stage)
    rounds = Rounds(env, f"violation in {STAGE_NAMES[stage]}")
    for tid in range(env.threads):
        base = VIOLATION_PA + tid * THREAD_STRIDE + stage * 0x1000
        words = [base + 64 * index + 8 * rng.randrange(8) for index in range(rounds_per_thread)]
        await warm_lines(env, tid, words)
        stale_rounds = 0
        for index, word in enumerate(words):
            store_va, store_size, load_va, load_size = overlapping_pair(rng, word)

            # Place the store's S2 against the load's stage; both dispatch in one cycle
            gap = stage - STORE_ADDR_KNOWN if stage != STAGE_LQ else rng.randint(STAGE_LQ - 2, 14)
            issue = 6
            pc = 0x2000 + 0x40 * stage + 8 * index
            store = ProgOp("store", store_va, store_size, data=rng.getrandbits(64), pc=pc,
                           addr_delay=issue + gap, data_delay=0)
            load = ProgOp("load", load_va, load_size, rng.random() < 0.5, pc=pc + 4, delay=issue)
            await run_ops(env, tid, [store, load])
            rounds.count += 1
            tag = f"thread {tid} round {index}"
            entry = first(env, load, "entry")
            known = store_known(env, store)
            if entry is None or known is None:
                rounds.fail(f"{tag}: load entry {entry}, store address {known}")
                continue
            reached = known - entry
            hit = reached >= STAGE_LQ if stage == STAGE_LQ else reached == stage
            if not hit:
                rounds.fail(f"{tag}: load entered a pipe in cycle {entry}, store address known in cycle "
                            f"{known}, so the load was not in {STAGE_NAMES[stage]} (stage offset {reached})")
                continue
            stale_rounds += int(check_stale_replayed(env, rounds, load, tag))
            env.log.info(f"{STAGE_NAMES[stage]} {tag}: store {store_va:#x}/{store_size} load {load_va:#x}/"
                         f"{load_size}, stage offset {reached}, replays "
                         f"{[RPL_NAMES[c] for _, c in env.core.events(load, 'replay')]}")
        env.log.info(f"thread {tid}: {stale_rounds} of {len(words)} rounds sent stale data first")
    await env.finish()
    rounds.check()


@cocotb.test()
async def violation_e1(dut):
    """Store address resolves while a younger overlapping load is in E1."""
    await violation_stage(dut, STAGE_E1)


@cocotb.test()
async def violation_e2(dut):
    """Store address resolves while a younger overlapping load is in E2."""
    await violation_stage(dut, STAGE_E2)


@cocotb.test()
async def violation_e3(dut):
    """Store address resolves while a younger overlapping load is in E3."""
    await violation_stage(dut, STAGE_E3)


@cocotb.test()
async def violation_wb(dut):
    """Store address resolves while a younger overlapping load is in the writeback register."""
    await violation_stage(dut, STAGE_WB)


@cocotb.test()
async def violation_lq(dut):
    """Store address resolves after a younger overlapping load has written the LQ and sent its data."""
    await violation_stage(dut, STAGE_LQ)


@cocotb.test()
async def violation_split_forward(dut):
    """A split load forwards one part from a younger store and overlaps the resolving store on the other."""
    env = violation_env(dut)
    await env.start()
    rng = random.Random(SEED * 103)
    rounds = Rounds(env, "split load with one part forwarded")
    for tid in range(env.threads):
        base = VIOLATION_PA + tid * THREAD_STRIDE + 0x8000
        words = [base + 64 * index + 16 * rng.randrange(3) for index in range(12)]
        await warm_lines(env, tid, words + [w + 8 for w in words])
        for index, word in enumerate(words):
            low_bytes = rng.randint(1, 7)
            load_va = word + 8 - low_bytes
            forwarded = "low" if index % 2 == 0 else "high"

            # The resolving store touches the first byte of the high part or the last of the low part
            old_size = rng.choice((1, 2, 4, 8))
            old_va = word + 8 if forwarded == "low" else word + 8 - old_size
            pc = 0x3000 + 16 * index
            issue = 6
            old = ProgOp("store", old_va, old_size, data=rng.getrandbits(64), pc=pc,
                         addr_delay=issue + rng.randint(1, 8), data_delay=0)
            young = ProgOp("store", word if forwarded == "low" else word + 8, 8, data=rng.getrandbits(64),
                           pc=pc + 4, addr_delay=0, data_delay=0)
            load = ProgOp("load", load_va, 8, pc=pc + 8, delay=issue)
            await run_ops(env, tid, [old, young, load])
            rounds.count += 1
            tag = f"thread {tid} round {index} ({forwarded} part forwarded)"
            entry = first(env, load, "entry")
            known = store_known(env, old)
            if entry is None or known is None or entry >= known:
                rounds.fail(f"{tag}: load entered in cycle {entry}, resolving store known in cycle {known}, "
                            "so the load did not run before the store address")
                continue
            check_stale_replayed(env, rounds, load, tag)
    await env.finish()
    rounds.check()


@cocotb.test()
async def violation_younger_source(dut):
    """A load forwarded in full from a store younger than the resolving one is not replayed."""
    env = violation_env(dut)
    await env.start()
    rng = random.Random(SEED * 107)
    rounds = Rounds(env, "forward from a younger store")
    for tid in range(env.threads):
        base = VIOLATION_PA + tid * THREAD_STRIDE + 0xA000
        words = [base + 64 * index for index in range(10)]
        await warm_lines(env, tid, words)
        for index, word in enumerate(words):
            load_size = rng.choice((1, 2, 4, 8))
            load_va = word + rng.randrange(0, 8, load_size)
            pc = 0x3400 + 16 * index
            issue = 6
            old = ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc, addr_delay=issue + rng.randint(1, 8),
                         data_delay=0)
            young = ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc + 4, addr_delay=0, data_delay=0)
            load = ProgOp("load", load_va, load_size, pc=pc + 8, delay=issue)
            await run_ops(env, tid, [old, young, load])
            rounds.count += 1
            tag = f"thread {tid} round {index}"
            entry = first(env, load, "entry")
            known = store_known(env, old)
            if entry is None or known is None or entry >= known:
                rounds.fail(f"{tag}: load entered in cycle {entry}, older store known in cycle {known}, "
                            "so the load did not run before the store address")
                continue
            causes = [RPL_NAMES[c] for _, c in env.core.events(load, "replay")]
            if "order" in causes:
                rounds.fail(f"{tag}: load forwarded from the younger store was replayed for an order violation")
    await env.finish()
    rounds.check()


@cocotb.test()
async def violation_committed_source_wrap(dut):
    """A load forwards from a committed store held past 128 younger commits; an older uncommitted store
    that resolves later still replays it."""
    core_cfg = CoreConfig(seed=SEED, operand_delay=(0, 0))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=L2Config(seed=SEED, latency=(2, 6)),
                 max_cycles=40000, stall_limit=6000)
    bare_setup(env)
    await env.start()
    rounds = Rounds(env, "committed source across a ROB wrap")
    for tid in range(env.threads):
        base = VIOLATION_PA + tid * THREAD_STRIDE + 0xC000
        target = base + 0x100
        await warm_lines(env, tid, [target + 8 * i for i in range(8)])

        # Hold ownership so that the committed source store stays in the SQ
        far = [base + 0x2_0000 + 0x40 * i for i in range(8)]
        env.l2.cfg.hold_lines = {address // 64 for address in far}
        ops = [ProgOp("store", address, 8, data=0x7100 + i) for i, address in enumerate(far)]
        source = ProgOp("store", target, 8, data=0x5050_0000_0000_0000 | tid)
        ops.append(source)
        ops += [ProgOp("load", target + 8 + 8 * (i % 7), 8) for i in range(140)]
        env.core.load_program(tid, ops)
        await env.run_until_done(max_cycles=8000)

        # The resolving store is uncommitted, so it is younger than the source whatever its ROB index
        resolving = ProgOp("store", target + 4, 4, data=0xA1B2C3D4, pc=0x3800, addr_delay=12, data_delay=0)
        load = ProgOp("load", target + 4, 4, pc=0x3804, delay=2)
        env.core.load_program(tid, [resolving, load])
        await env.run_until_done(max_cycles=4000)
        env.log.info(f"thread {tid}: source store still held, next ROB {env.core.rob_next[tid]}")
        rounds.count += 1
        entry = first(env, load, "entry")
        known = store_known(env, resolving)
        if entry is None or known is None or entry >= known:
            rounds.fail(f"thread {tid}: load entered in cycle {entry}, resolving store known in cycle {known}, "
                        "so the load did not run before the store address")
        else:
            check_stale_replayed(env, rounds, load, f"thread {tid}")
        env.l2.release_all()
        env.l2.cfg.hold_lines = set()
        env.core.append_fences()
        await env.run_until_done(max_cycles=8000)
    await env.finish()
    rounds.check()


@cocotb.test()
async def violation_after_walk(dut):
    """A store whose page walks resolves after a younger load to the same physical bytes has run."""
    walker_cfg = WalkerConfig(seed=SEED, latency=(30, 40))
    core_cfg = CoreConfig(seed=SEED, operand_delay=(0, 0))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, walker_cfg=walker_cfg, max_cycles=60000)
    rounds = Rounds(env, "violation after a walk")
    count = 8
    load_page = 0x0050_0000
    store_pages = [0x0060_0000 + 0x1000 * k for k in range(count)]
    for tid in range(env.threads):
        physical = VIOLATION_PA + tid * THREAD_STRIDE + 0xE000
        pages = env.ref.pages[tid]
        pages.map(load_page, physical, perm="rwuad")
        for page in store_pages:
            pages.map(page, physical, perm="rwuad")
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=3 + tid)
        env.load_pages(tid)
    await env.start()
    rng = random.Random(SEED * 109)
    for tid in range(env.threads):
        offsets = [64 * k + 8 * rng.randrange(8) for k in range(count)]
        await warm_lines(env, tid, [load_page + offset for offset in offsets])
        for index, offset in enumerate(offsets):
            store_va, store_size, load_va, load_size = overlapping_pair(rng, offset)
            walks_before = len(env.walker.walks)
            store = ProgOp("store", store_pages[index] + store_va, store_size, data=rng.getrandbits(64),
                           pc=0x3C00 + 8 * index, addr_delay=0, data_delay=0)
            load = ProgOp("load", load_page + load_va, load_size, pc=0x3C04 + 8 * index, delay=3)
            await run_ops(env, tid, [store, load])
            rounds.count += 1
            tag = f"thread {tid} round {index}"
            walks = [w for w in env.walker.walks[walks_before:]
                     if w[1] == tid and w[2] == (store_pages[index] >> 12)]
            entry = first(env, load, "entry")
            if not walks or entry is None:
                rounds.fail(f"{tag}: store walk {walks}, load entry {entry}")
                continue
            if entry >= walks[0][0] + walker_cfg.latency[0]:
                rounds.fail(f"{tag}: load entered in cycle {entry}, after the store's walk could have returned "
                            f"(sent in cycle {walks[0][0]})")
                continue
            check_stale_replayed(env, rounds, load, tag)
    await env.finish()
    rounds.check()


@cocotb.test()
async def violation_completion_order(dut):
    """The core commits in the cycle after a store completes, using only the requests visible with the
    completion; a violation the store raises must already be visible then."""
    env = violation_env(dut, commit_on_sample=True)
    await env.start()
    rng = random.Random(SEED * 113)
    rounds = Rounds(env, "completion against replay")
    stale_rounds = 0
    for tid in range(env.threads):
        base = VIOLATION_PA + tid * THREAD_STRIDE + 0x1_0000
        words = [base + 64 * index + 8 * rng.randrange(8) for index in range(16)]
        await warm_lines(env, tid, words)
        for index, word in enumerate(words):
            store_va, store_size, load_va, load_size = overlapping_pair(rng, word)
            issue = 4
            store = ProgOp("store", store_va, store_size, data=rng.getrandbits(64), pc=0x4000 + 16 * index,
                           addr_delay=issue + rng.randint(-1, 8), data_delay=0)
            load = ProgOp("load", load_va, load_size, pc=0x4004 + 16 * index, delay=issue)
            after = ProgOp("load", word ^ 0x20, 8, pc=0x4008 + 16 * index, delay=0)
            await run_ops(env, tid, [store, load, after])
            rounds.count += 1
            stale_rounds += int(check_stale_replayed(env, rounds, load, f"thread {tid} round {index}"))
    env.log.info(f"{stale_rounds} rounds raised a violation")
    if not stale_rounds:
        rounds.fail("no round sent stale data, so no violation met a completion")
    await env.finish()
    rounds.check()


@cocotb.test()
async def random_speculative(dut):
    """Random traffic with late store addresses, flushes and wrong-path ops; every committed load is checked."""
    count = 600
    rng = random.Random(SEED * 127)
    private = [private_addresses(PRIVATE_PA[t])[:20] for t in range(2)]
    l2_cfg = stress_l2(SEED + 3, lines_of(private[0][:4] + private[1][:4]), [], stalls=True)
    core_cfg = CoreConfig(seed=SEED + 3, flush_rate=0.003, wrong_path_rate=0.02, operand_delay=(0, 3))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=count * 250)
    env.junk_gen = junk_maker([private_addresses(PRIVATE_PA[t])[:20] for t in range(2)])
    bare_setup(env)
    await env.start()
    programs = []
    for tid in range(2):
        ops = random_program(rng, tid, count, private[tid])
        for op in ops:
            if op.kind == "store":
                op.addr_delay = rng.randint(0, 40)
            elif op.kind == "load":
                op.delay = rng.randint(0, 4)
        programs.append(ops)
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    env.core.append_fences()
    await env.run_until_done(max_cycles=count * 200)
    await env.finish()
    stats = env.core.stats
    figures = env.core.speculation_figures()
    env.log.info(f"random speculative: {stats}")
    env.log.info(f"random speculative: {figures['early']} of {figures['candidates']} loads without a true "
                 f"alias ran before an older store address, {stats['replay_order']} order-violation replays")
    assert figures["early"] > 0, "no load ran before an older store address was known"
    assert stats["replay_order"] > 0, "no order-violation replay was raised"


# Aliasing trace set

ALIAS_SHARE_TARGET = 0.85
ALIAS_REPLAY_TARGET = 2.0
ALIAS_WARMUP_LOADS = 1000


def program_figures(env, tid, first_cycle, last_cycle, warmup_loads):
    """Early share and violation replays per 1,000 loads of one thread between two cycles, counted as
    the totals are: committed loads past the warm-up, replays raised from the first of them on."""
    log = env.core.speculation_log
    start = max(first_cycle, log[warmup_loads][0] if len(log) > warmup_loads else last_cycle)
    log = [entry for entry in log[warmup_loads:] if entry[1] == tid and first_cycle <= entry[0] < last_cycle]
    candidates = [entry for entry in log if not entry[2] and entry[3]]
    early = sum(1 for entry in candidates if entry[4])
    violations = sum(1 for since, _, thread, _, cause in env.core.replay_log
                     if thread == tid and start <= since < last_cycle and cause == RPL_ORDER)
    return dict(loads=len(log), candidates=len(candidates), early=early, violations=violations,
                share=early / len(candidates) if candidates else None,
                per_thousand=1000.0 * violations / len(log) if log else None)


@cocotb.test()
async def alias_traces(dut):
    """Every RV64 trace with store addresses delayed: the share of loads without a true older alias that
    run before every older store address is known, and order-violation replays per 1,000 loads, in total
    and per program."""
    traces = find_traces()
    assert traces, "no reference traces found (build them with make -f dv/tests/traces.mk)"
    core_cfg = CoreConfig(seed=SEED + 5, operand_delay=(0, 4))
    l2_cfg = L2Config(seed=SEED + 5, latency=(4, 20))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=l2_cfg, max_cycles=900000,
                 stall_limit=5000)
    await env.start()
    rng = random.Random(SEED * 131)
    queue = list(traces)
    if env.threads > 1 and len(queue) % 2:
        queue.append(queue[0])
    round_index = 0
    runs = []
    while queue:
        batch = [queue.pop(0) for _ in range(min(env.threads, len(queue)))]
        programs = []
        for tid, path in enumerate(batch):
            regions, memory, ops = parse_trace(path)
            physical = 0xA000_0000 + (round_index * 2 + tid) * 0x0100_0000
            map_trace(env, tid, regions, memory, physical)
            await env.sfence(tid)

            # Delay store address operands so that loads meet unresolved older stores
            for op in ops:
                if op.kind == "store":
                    op.addr_delay = rng.randint(6, 24)
                    op.data_delay = rng.randint(0, 24)
                elif op.kind == "load":
                    op.delay = rng.randint(0, 4)
            env.log.info(f"alias round {round_index} thread {tid}: {path.name}, {len(ops)} memory ops")
            programs.append(ops)
        for tid in range(env.threads):
            env.core.load_program(tid, programs[tid] if tid < len(programs) else [])
        env.core.append_fences()
        first_cycle = env.cycle
        await env.run_until_done(max_cycles=300000)
        runs += [(round_index, tid, path.name, first_cycle, env.cycle, programs[tid]) for tid, path in enumerate(batch)]
        round_index += 1
    await env.finish()
    figures = env.core.speculation_figures(ALIAS_WARMUP_LOADS)

    # Report each program run with the load PCs that were replayed, then the total
    log = env.core.speculation_log
    warm = log[ALIAS_WARMUP_LOADS][0] if len(log) > ALIAS_WARMUP_LOADS else env.cycle
    for round_number, tid, name, first_cycle, last_cycle, ops in runs:
        run = program_figures(env, tid, first_cycle, last_cycle, ALIAS_WARMUP_LOADS)
        share = "n/a" if run["share"] is None else f"{100 * run['share']:.1f}%"
        rate = "n/a" if run["per_thousand"] is None else f"{run['per_thousand']:.2f}"
        env.log.info(f"alias program {name} (round {round_number}, thread {tid}): {run['loads']} loads, "
                     f"{run['early']} of {run['candidates']} ran early ({share}), {run['violations']} "
                     f"violation replays ({rate} per 1,000 loads)")
        replayed = {}
        for op in ops:
            if op.kind == "load":
                for cycle, cause in env.core.events(op, "replay"):
                    if cause == RPL_ORDER and cycle >= max(first_cycle, warm):
                        replayed[op.pc] = replayed.get(op.pc, 0) + 1
        if replayed:
            listed = ", ".join(f"{pc:#x} x{count}" for pc, count in sorted(replayed.items()))
            env.log.info(f"alias program {name} (round {round_number}, thread {tid}): replayed load PCs {listed}")
    env.log.info(f"alias traces: {figures['loads']} loads after warm-up, {figures['candidates']} without a true "
                 f"older alias met an unknown older store address, {figures['early']} of them ran early and "
                 f"{figures['held']} were held; {figures['aliased_held']} of {figures['aliased']} truly aliasing "
                 "loads that met an unknown older store address were held")
    env.log.info(f"alias traces: early share {100 * figures['share']:.1f}% (target at least "
                 f"{100 * ALIAS_SHARE_TARGET:.0f}%), {figures['per_thousand']:.2f} violation replays per 1,000 "
                 f"loads (target at most {ALIAS_REPLAY_TARGET:.0f})")
    assert figures["candidates"] > 0, "no load met an unknown older store address"
    assert figures["share"] >= ALIAS_SHARE_TARGET, f"early share {100 * figures['share']:.1f}% below target"
    assert figures["per_thousand"] <= ALIAS_REPLAY_TARGET, \
        f"{figures['per_thousand']:.2f} violation replays per 1,000 loads above target"


# Loads launched on a predicted address

LAP_PA = 0x8700_0000

# Snoop against a launch on a wrong address: training length and the late issue of the older load
SNOOP_WRONG_ROUNDS = 16
SNOOP_WRONG_TRAIN = 6
SNOOP_WRONG_ISSUE = 120


def lap_report(env, label):
    stats = env.core.lap_stats
    counts = env.core.lap.counts
    env.log.info(f"{label}: model {counts}, launches {stats['launches']}, predicted results "
                 f"{stats['pred_results']}, matched {stats['verified']}, re-runs {stats['reruns']}, "
                 f"address-mispredict replays {stats['addr_replays']} ({stats['discarded']} of discarded launches)")


def stream(pc, base, stride, count, delay):
    return [ProgOp("load", base + stride * index, 8, pc=pc, delay=delay) for index in range(count)]


def interleave(*streams):
    ops = []
    for group in zip(*streams):
        ops.extend(group)
    return ops


def lap_env(dut, max_cycles=80000, **core):
    core_cfg = CoreConfig(seed=SEED + 17, operand_delay=(0, 2), **core)
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=L2Config(seed=SEED, latency=(3, 10)),
                 max_cycles=max_cycles)
    bare_setup(env)
    return env


def completed_from_prediction(env, ops):
    loads = [op for op in ops if op.kind == "load"]
    matched = sum(1 for op in loads if env.core.events(op, "verified"))
    return matched, len(loads)


@cocotb.test()
async def lap_stride_steady(dut):
    """Stride streams on both threads reach the steady state and complete from predicted addresses."""
    env = lap_env(dut)
    await env.start()
    programs = []
    for tid in range(env.threads):
        base = LAP_PA + tid * THREAD_STRIDE
        strides = (8, 16, -8)
        starts = [base + 0x1000 * k + (0xF00 if strides[k] < 0 else 0) for k in range(3)]
        await warm_lines(env, tid, [start + sign * 64 * line for start, sign in
                                    zip(starts, (1, 1, -1)) for line in range(44)])
        programs.append(interleave(*[stream(0x5000 + 0x20 * k, starts[k], strides[k], 160, 12)
                                     for k in range(3)]))
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    env.core.append_fences()
    await env.run_until_done(max_cycles=60000)
    await env.finish()
    lap_report(env, "stride streams")
    for tid in range(env.threads):
        matched, loads = completed_from_prediction(env, programs[tid])
        env.log.info(f"thread {tid}: {matched} of {loads} loads ({100 * matched / loads:.1f}%) completed from a "
                     "predicted address")
        assert matched > 0, f"thread {tid}: no load completed from a predicted address"


async def mismatch_rounds(dut, sent):
    """Steady streams whose address jumps; the prediction points to a warm line (data sent) or to a cold one
    whose fill the L2 holds until the issue (launch dropped)."""
    env = lap_env(dut)
    await env.start()
    rng = random.Random(SEED * 137 + int(sent))
    label = "mismatch with data sent" if sent else "mismatch with the launch dropped"
    rounds = Rounds(env, label)
    seen = 0
    for tid in range(env.threads):
        for index in range(6):
            base = LAP_PA + tid * THREAD_STRIDE + 0x2_0000 + 0x2000 * index
            far = base + 0x1000
            steady = 200
            warm = [base + 64 * line for line in range(steady // 8 + (2 if sent else 0))] + [far]
            await warm_lines(env, tid, warm)
            pc = 0x6000 + 0x40 * index
            ops = stream(pc, base, 8, steady, 16)

            # Issue the jumping load late, so that its launch has time to happen
            jump = ProgOp("load", far + 8 * rng.randrange(8), 8, pc=pc, delay=60)
            ops.append(jump)
            release = None
            if not sent:
                predicted_line = (base + 8 * steady) // 64
                env.l2.cfg.hold_lines.add(predicted_line)
                release = cocotb.start_soon(release_after_issue(env, jump, predicted_line))
            await run_ops(env, tid, ops)
            if release is not None:
                await release
            rounds.count += 1
            tag = f"thread {tid} round {index}"
            launched = env.core.events(jump, "launch")
            predicted = env.core.events(jump, "pred_result")
            causes = [cause for _, cause in env.core.events(jump, "replay")]
            if not launched:
                env.log.info(f"{tag}: the jumping load was not launched")
                continue
            if predicted and not sent:
                rounds.fail(f"{tag}: launch on a cold line sent predicted data")
            if predicted:
                seen += 1
                if 2 not in causes:
                    rounds.fail(f"{tag}: predicted data of a wrong address was sent and no address-mispredict "
                                f"replay named the load (replays {causes})")
            else:
                seen += int(not sent)
                if 2 in causes:
                    rounds.fail(f"{tag}: address-mispredict replay although no predicted data was sent")
    lap_report(env, label)
    if not seen:
        rounds.fail("no jumping load was launched, so the case was not reached")
    await env.finish()
    rounds.check()


EVT_RPL_ADDR = 8
EVT_PRED_LAUNCH = 12
EVT_ADDR_MISPRED = 13
PREDICTION_EVENTS = (EVT_RPL_ADDR, EVT_PRED_LAUNCH, EVT_ADDR_MISPRED)


async def prediction_counters(env, tid):
    await env.wait_cycles(4)
    return {event: (await read_counter(env, tid, event))[0] for event in PREDICTION_EVENTS}


@cocotb.test()
async def counters_address_prediction(dut):
    """Launches on a predicted address, predicted addresses that did not match and the address-mispredict
    replays they cause, counted per thread against the predictor model."""
    env = lap_env(dut)
    await env.start()
    rng = random.Random(SEED * 211)
    model = env.core.lap
    failures = []
    for tid in range(env.threads):
        before = await prediction_counters(env, tid)
        mismatched = model.counts["mismatched"]
        predicted = model.counts["predicted"]
        ops_of_thread = []
        expected_replays = 0
        for index in range(3):
            base = LAP_PA + tid * THREAD_STRIDE + 0x3_0000 + 0x2000 * index
            far = base + 0x1000
            steady = 120
            await warm_lines(env, tid, [base + 64 * line for line in range(steady // 8 + 2)] + [far])
            pc = 0x6800 + 0x40 * index
            ops = stream(pc, base, 8, steady, 16)

            # Issue the jumping load late, so that its launch sends the data of the warm predicted line
            jump = ProgOp("load", far + 8 * rng.randrange(8), 8, pc=pc, delay=60)
            ops.append(jump)
            await run_ops(env, tid, ops)
            ops_of_thread += ops
            if env.core.events(jump, "pred_result"):
                expected_replays += 1
            env.log.info(f"thread {tid} round {index}: jump launched {len(env.core.events(jump, 'launch'))} "
                         f"times, predicted data sent {bool(env.core.events(jump, 'pred_result'))}")
        after = await prediction_counters(env, tid)
        launches = sum(len(env.core.events(op, "launch")) for op in ops_of_thread)
        expected = {EVT_PRED_LAUNCH: launches, EVT_ADDR_MISPRED: model.counts["mismatched"] - mismatched,
                    EVT_RPL_ADDR: expected_replays}
        env.log.info(f"thread {tid}: model predicted {model.counts['predicted'] - predicted} addresses, "
                     f"{launches} launches seen at the ports")
        for event in PREDICTION_EVENTS:
            value = after[event] - before[event]
            line = f"thread {tid} counter {event}: {value}, expected {expected[event]}"
            env.log.info(line)
            if not expected[event]:
                failures.append(f"thread {tid}: stimulus raised no event for counter {event}")
            elif value != expected[event]:
                failures.append(line)
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


async def release_after_issue(env, load, line):
    """Let the L2 answer a held line once the core has issued the load."""
    while first(env, load, "issue") is None:
        await env.wait_cycles(1)
    env.l2.release(line)


@cocotb.test()
async def lap_mismatch_sent(dut):
    """A launch on a wrong address sends its data; the load is replayed with cause address mispredict."""
    await mismatch_rounds(dut, sent=True)


@cocotb.test()
async def lap_mismatch_unsent(dut):
    """A launch on a wrong address waits for its fill when the core issues the load; the launch is dropped and
    the load runs as issued with no replay."""
    await mismatch_rounds(dut, sent=False)


@cocotb.test()
async def lap_flush_repair(dut):
    """Flushes in the middle of a loop with many instances in flight; the repaired next address predicts
    the surviving instances and the ones dispatched after the flush."""
    env = lap_env(dut, flush_rate=0.01, redispatch_delay=4)
    await env.start()
    programs = []
    for tid in range(env.threads):
        base = LAP_PA + tid * THREAD_STRIDE + 0x4_0000
        await warm_lines(env, tid, [base + 64 * line for line in range(40)])
        programs.append(interleave(stream(0x7000, base, 8, 300, 20), stream(0x7040, base + 0x800, 16, 300, 20)))
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    env.core.append_fences()
    await env.run_until_done(max_cycles=60000)
    await env.finish()
    lap_report(env, "flush repair")
    counts = env.core.lap.counts
    env.log.info(f"flushes {env.core.stats['flushes']}, repairs {counts['repaired']}")
    assert env.core.stats["flushes"] > 0, "no flush"
    assert counts["repaired"] > 0, "no flush removed a tracked instance with survivors, so no repair happened"
    for tid in range(env.threads):
        matched, loads = completed_from_prediction(env, programs[tid])
        env.log.info(f"thread {tid}: {matched} of {loads} loads completed from a predicted address")
        assert matched > 0, f"thread {tid}: no load completed from a predicted address"


@cocotb.test()
async def lap_cross_context(dut):
    """One PC trained with different strides by another thread and by another ASID of the same thread never
    changes the victim's predictions."""
    env = lap_env(dut)
    pages = 16
    for tid in range(env.threads):
        for asid in (1, 2):
            table = env.ref.pages[tid]
            for page in range(pages):
                va = 0x0070_0000 + 0x1000 * page
                if table.lookup(va) is None:
                    table.map(va, LAP_PA + tid * THREAD_STRIDE + 0x6_0000 + 0x1000 * page, perm="rwuad")
    for tid in range(env.threads):
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=1)
        env.load_pages(tid)
    await env.start()
    base = 0x0070_0000
    victim_ops = []

    async def phase(tid, asid, stride, count, victim, first=0):
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=asid)
        env.load_pages(tid)
        await env.sfence(tid)
        ops = stream(0x8000, base + stride * first, stride, count, 40)
        if victim:
            victim_ops.extend(ops)
        return ops

    # Warm the lines of both ASIDs on every thread
    for tid in range(env.threads):
        for asid in (1, 2):
            env.set_context(tid, priv=PRIV_U, sv39=True, asid=asid)
            env.load_pages(tid)
            await env.sfence(tid)
            await warm_lines(env, tid, [base + 64 * line for line in range(48)])

    # Victim trains stride 8 on thread 0 ASID 1, the adversary stride 24 on thread 1 at the same PC
    ops = [await phase(0, 1, 8, 120, True)]
    if env.threads > 1:
        ops.append(await phase(1, 1, 24, 120, False))
    for tid, program in enumerate(ops):
        env.core.load_program(tid, program)
    env.core.append_fences()
    await env.run_until_done(max_cycles=30000)

    # The adversary moves to ASID 2 of thread 0 and trains stride 16, then the victim comes back
    await run_ops(env, 0, await phase(0, 2, 16, 120, False), max_cycles=30000)
    await run_ops(env, 0, await phase(0, 1, 8, 120, True, first=120), max_cycles=30000)
    await env.finish()
    lap_report(env, "cross context")
    mismatched = [op for op in victim_ops if env.core.events(op, "pred_result") and not env.core.events(op, "verified")]
    matched, loads = completed_from_prediction(env, victim_ops)
    env.log.info(f"victim: {matched} of {loads} loads completed from a predicted address, {len(mismatched)} "
                 "predicted on a wrong address")
    assert not mismatched, "a victim load was launched on a wrong address"
    assert matched > 0, "no victim load completed from a predicted address"


@cocotb.test()
async def lap_snoop_wrong_address(dut):
    """An older load launched on a wrong predicted address does not count as having read data: a snoop to
    the line of a younger same-address load that has read data replays the younger one."""
    from tky_order_tests import slot_of, train, wait_for
    from tky_ref_model import Litmus
    from tky_top_tests import word_patch
    env = lap_env(dut)
    await env.start()
    rng = random.Random(SEED * 149)
    base = LAP_PA + 0xC_0000
    target = base + 0x1000
    forbidden = []
    reached = 0
    for index in range(SNOOP_WRONG_ROUNDS):
        word = target + 0x40 * (index % 16)
        await warm_lines(env, 0, [word])

        # Train the older load's PC on a stride far from the word, on a resident line in half the rounds
        pc = 0xB000 + 0x40 * index
        start = base + 0x2000 * (index + 1)
        predicted = start + 2 * 8 * SNOOP_WRONG_TRAIN
        if index % 2 == 0:
            await warm_lines(env, 0, [predicted])
        await train(env, 0, pc, start, 8, SNOOP_WRONG_TRAIN)
        initial = {word: env.ref.read(word, 8)}
        older = ProgOp("load", word, 8, pc=pc, delay=SNOOP_WRONG_ISSUE)
        younger = ProgOp("load", word, 8, pc=pc + 0x20, delay=0)
        env.core.load_program(0, [older, younger])

        # Snoop the word's line once the older load is launched and the younger one has its data
        def ready():
            slot = slot_of(env, 0, older)
            return (slot is not None and slot.launch_cycle is not None and not slot.verified
                    and first(env, younger, "result") is not None)
        new_value = 0x6B00_0000_0000_0000 | index
        case = False
        if await wait_for(env, ready, limit=SNOOP_WRONG_ISSUE):
            env.l2.ext_store(word // 64, word_patch(word % 64, new_value))
            case = await taken_while(env, word // 64, ready)
        else:
            env.l2.ext_store(word // 64, word_patch(word % 64, new_value))
        reached += int(case)
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
        seen_old = committed_value(env, older)
        seen_young = committed_value(env, younger)
        causes = [RPL_NAMES[cause] for _, cause in env.core.events(younger, "replay")]
        env.log.info(f"round {index}: launch {first(env, older, 'launch')} on {predicted:#x}, snoop over the "
                     f"launch {case}, older {seen_old:#x} younger {seen_young:#x}, replays of the younger {causes}")
        test = Litmus(initial)
        test.load(0, word, seen_old)
        test.load(0, word, seen_young)
        test.store("ext", word, new_value)
        verdict = test.check()
        if verdict:
            forbidden.append(f"round {index}: older {seen_old:#x} younger {seen_young:#x}: {verdict}")
    lap_report(env, "snoop against a wrong launch")
    env.log.info(f"snoop against a wrong launch: {reached} of {SNOOP_WRONG_ROUNDS} rounds snooped the line while "
                 "the older load's launch was unmatched and the younger load had its data")
    await env.finish()
    for text in forbidden:
        env.log.error(text)
    assert not forbidden, forbidden[0]
    assert reached, "no round reached the case: the older load was never launched ahead of the snoop"


async def taken_while(env, line, condition, limit=200):
    """Wait for the L1 to take a snoop of the line; return whether condition() held in that cycle."""
    dut = env.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value) and int(dut.s_l2_snp_addr.value) == line:
            return condition()
    return False


async def snoop_write(env, word, value, delay):
    from tky_top_tests import word_patch
    await env.wait_cycles(delay)
    env.l2.ext_store(word // 64, word_patch(word % 64, value))


# Memory dependence prediction

MDP_PA = 0x8900_0000


def alias_loop(pc, base, iterations, alias, addr_delay=24, second_store=None):
    """A store with a late address and a younger load per iteration; the load reads the store's word when
    alias is true, another word of the line otherwise. second_store(i) may add a store, given as
    (address, address delay)."""
    ops = []
    for index in range(iterations):
        word = base + 0x40 * (index % 16)
        ops.append(ProgOp("store", word, 8, data=(pc << 32) | index, pc=pc, addr_delay=addr_delay, data_delay=0))
        if second_store is not None:
            extra = second_store(index)
            if extra is not None:
                ops.append(ProgOp("store", extra[0], 8, data=(pc << 40) | index, pc=pc + 4, addr_delay=extra[1],
                                  data_delay=0))
        ops.append(ProgOp("load", word if alias else word + 8, 8, pc=pc + 8, delay=0))
    return ops


def order_replays(env, ops):
    loads = [op for op in ops if op.kind == "load"]
    return [index for index, op in enumerate(loads)
            if RPL_ORDER in [cause for _, cause in env.core.events(op, "replay")]]


def early_loads(env, ops):
    """Loads whose first access with a result came before an older store address was known, out of all
    loads."""
    loads = [op for op in ops if op.kind == "load"]
    entered = [op for op in loads if env.core.events(op, "access")]
    early = 0
    for op in entered:
        entry = env.core.events(op, "access")[0]
        older = [s for s in ops[:ops.index(op)] if s.kind == "store" and env.core.events(s, "sta")]
        if any(env.core.events(s, "sta")[0] + STORE_ADDR_KNOWN > entry for s in older):
            early += 1
    return early, len(loads)


def mdp_env(dut, max_cycles=120000):
    env = violation_env(dut, max_cycles=max_cycles)
    env.core.cfg.operand_delay = (0, 0)
    return env


async def warm_region(env, tid, base):
    await warm_lines(env, tid, [base + 0x40 * line for line in range(16)])


@cocotb.test()
async def mdp_ssbd(dut):
    """SSBD for each thread and privilege holds every load of that thread at that privilege until all
    older store addresses are known; the other thread and other privileges still issue at once."""
    env = mdp_env(dut)
    await env.start()
    rounds = Rounds(env, "SSBD")
    for tid in range(env.threads):
        base = MDP_PA + tid * THREAD_STRIDE
        await warm_region(env, tid, base)
        for priv in (0, 1, 3):
            for other in range(env.threads):
                env.set_context(other, priv=priv if other == tid else 3, sv39=False)
            await env.set_ssbd(1 << (4 * tid + priv))
            programs = [alias_loop(0xC000 + 0x100 * priv + 0x40 * t, MDP_PA + t * THREAD_STRIDE, 24, False)
                        for t in range(env.threads)]
            for t in range(env.threads):
                env.core.load_program(t, programs[t])
            env.core.append_fences()
            await env.run_until_done(max_cycles=20000)
            held, loads = early_loads(env, programs[tid])
            env.log.info(f"thread {tid} privilege {priv}: {held} of {loads} loads ran early under SSBD")
            if held:
                rounds.fail(f"thread {tid} privilege {priv}: {held} loads ran before an older store address "
                            "was known under SSBD")
            rounds.count += 1
            for t in range(env.threads):
                if t != tid:
                    early, loads = early_loads(env, programs[t])
                    env.log.info(f"thread {t} without SSBD: {early} of {loads} loads ran early")
                    if not early:
                        rounds.fail(f"thread {t} without SSBD: no load ran early")

            # Run the same thread at another privilege, whose bit is clear
            other_priv = 3 if priv != 3 else 0
            env.set_context(tid, priv=other_priv, sv39=False)
            ops = alias_loop(0xC800 + 0x100 * priv, base, 24, False)
            await run_ops(env, tid, ops, max_cycles=20000)
            early, loads = early_loads(env, ops)
            env.log.info(f"thread {tid} privilege {other_priv} without SSBD: {early} of {loads} loads ran early")
            if not early:
                rounds.fail(f"thread {tid} privilege {other_priv}: no load ran early with its SSBD bit clear")
            await env.set_ssbd(0)
    await env.finish()
    rounds.check()


@cocotb.test()
async def mdp_two_stores_one_set(dut):
    """A load that truly aliases a late store, while a second store joins its set once: after training no
    order-violation replay remains."""
    env = mdp_env(dut)
    await env.start()
    rounds = Rounds(env, "two stores of one set")
    for tid in range(env.threads):
        base = MDP_PA + tid * THREAD_STRIDE + 0x4000
        await warm_region(env, tid, base)

        # The second store aliases the load late in one iteration only, so it joins the load's set once.
        # Its address comes well after the first store's, so the load, released by the first store,
        # reads before it. Otherwise it writes another word of the line, which keeps it clear of a
        # page alias stall.
        def second(index):
            if index == 3:
                return base + 0x40 * (index % 16), 60
            return base + 0x40 * (index % 16) + 0x20, 0

        ops = alias_loop(0xD000 + 0x100 * tid, base, 200, True, second_store=second)
        await run_ops(env, tid, ops, max_cycles=40000)
        replays = order_replays(env, ops)
        late = [index for index in replays if index >= 100]
        env.log.info(f"thread {tid}: order-violation replays at iterations {replays}")
        rounds.count += 1
        if not replays:
            rounds.fail(f"thread {tid}: no violation at all, so the predictor was never trained")
        if late:
            rounds.fail(f"thread {tid}: {len(late)} violations in the second half, at {late[:8]}")
    await env.finish()
    rounds.check()


async def write_clear_interval(env, value):
    _, error = await env.apb(0x010, value)
    assert not error, "CLEAR_INTERVAL write refused"
    readback, _ = await env.apb(0x010)
    assert readback == value, f"CLEAR_INTERVAL reads {readback}, wrote {value}"


@cocotb.test()
async def mdp_clear_with_update(dut):
    """A short clear interval makes the clears meet violation updates; violations come back after clears
    but never while clearing is disabled."""
    env = mdp_env(dut)
    await env.start()
    rounds = Rounds(env, "clear with update")
    tid = 0
    base = MDP_PA + 0x8000
    await warm_region(env, tid, base)

    # Train with clearing disabled: after the first violations none may come back
    await write_clear_interval(env, 0)
    ops = alias_loop(0xE000, base, 120, True)
    await run_ops(env, tid, ops, max_cycles=30000)
    steady = [index for index in order_replays(env, ops) if index >= 60]
    env.log.info(f"clearing disabled: violations at {order_replays(env, ops)}")
    if steady:
        rounds.fail(f"clearing disabled: violations came back at {steady[:8]}")
    rounds.count += 1

    # Clear every few dozen cycles, so that some clears land in the cycle of an update
    for interval in (17, 23, 31, 48):
        await write_clear_interval(env, interval)
        ops = alias_loop(0xE000, base, 120, True)
        await run_ops(env, tid, ops, max_cycles=30000)
        replays = order_replays(env, ops)
        env.log.info(f"interval {interval}: {len(replays)} violations over 120 iterations")
        if len(replays) < 2:
            rounds.fail(f"interval {interval}: {len(replays)} violations, so the clears had no effect")
        rounds.count += 1
    await write_clear_interval(env, 50000)
    await env.finish()
    rounds.check()


# Store address delay of the context flush loops, long enough that a trained load's wait decides its timing
CONTEXT_FLUSH_ADDR_DELAY = 40


@cocotb.test()
async def mdp_context_flush(dut):
    """CTX_FLUSH of one thread's slots in mid-traffic drops that thread's training only."""
    env = mdp_env(dut)
    await env.start()
    rounds = Rounds(env, "context flush")
    bases = [MDP_PA + t * THREAD_STRIDE + 0xC000 for t in range(env.threads)]
    for tid in range(env.threads):
        await warm_region(env, tid, bases[tid])
    programs = [alias_loop(0xF000, bases[t], 80, True, CONTEXT_FLUSH_ADDR_DELAY) for t in range(env.threads)]
    for t in range(env.threads):
        env.core.load_program(t, programs[t])
    env.core.append_fences()
    await env.run_until_done(max_cycles=30000)

    # Check that the training took hold before anything is flushed
    for tid in range(env.threads):
        late = [i for i in order_replays(env, programs[tid]) if i >= 40]
        if late:
            rounds.fail(f"thread {tid}: the trained loop still violated at iterations {late[:8]}")

    # Flush thread 0's slots while both threads run the same trained loops again
    programs = [alias_loop(0xF000, bases[t], 120, True, CONTEXT_FLUSH_ADDR_DELAY) for t in range(env.threads)]
    for t in range(env.threads):
        env.core.load_program(t, programs[t])
    env.core.append_fences()
    await env.wait_cycles(200)
    flush_cycle = env.cycle
    await env.flush_contexts(0xF)
    await env.run_until_done(max_cycles=30000)
    for tid in range(env.threads):
        loads = [op for op in programs[tid] if op.kind == "load"]
        after = [i for i in order_replays(env, programs[tid])
                 if env.core.events(loads[i], "issue") and env.core.events(loads[i], "issue")[0] > flush_cycle]
        env.log.info(f"thread {tid}: violations after the flush at iterations {after}")
        if tid == 0 and not after:
            rounds.fail("thread 0 kept its training through a flush of its context slots")
        if tid == 1 and after:
            rounds.fail(f"thread 1 lost its training when thread 0's slots were flushed ({after[:8]})")
        rounds.count += 1
    await env.finish()
    rounds.check()


@cocotb.test()
async def mdp_context_switch(dut):
    """Thread 0 switches privilege and ASID between trained loops while thread 1 keeps running; each
    context keeps its own training."""
    env = mdp_env(dut)
    await env.start()
    rounds = Rounds(env, "context switch")
    base = MDP_PA + 0x1_0000
    other = MDP_PA + THREAD_STRIDE + 0x1_0000
    await warm_region(env, 0, base)
    if env.threads > 1:
        await warm_region(env, 1, other)
        env.core.load_program(1, alias_loop(0xF400, other, 600, True))
    phases = [("A", 1), ("B", 0), ("A", 1)]
    seen = {}
    for name, priv in phases:
        env.set_context(0, priv=priv, sv39=False)
        ops = alias_loop(0xF800, base, 60, True)
        env.core.load_program(0, ops)
        while not env.core.thread_done(0):
            await env.wait_cycles(1)
        replays = order_replays(env, ops)
        env.log.info(f"context {name} (privilege {priv}): violations at {replays}")
        if name in seen and replays:
            rounds.fail(f"context {name} lost its training across a switch: violations at {replays[:8]}")
        if name not in seen and not replays:
            rounds.fail(f"context {name}: no violation on first use")
        seen[name] = replays
        rounds.count += 1
    env.core.append_fences()
    await env.run_until_done(max_cycles=40000)
    await env.finish()
    rounds.check()


@cocotb.test()
async def mdp_cross_context(dut):
    """The same PCs on two threads and two ASIDs: an adversary that trains aliasing never makes the
    victim's non-aliasing loads wait."""
    env = mdp_env(dut)
    for tid in range(env.threads):
        table = env.ref.pages[tid]
        for page in range(2):
            table.map(0x0090_0000 + 0x1000 * page, MDP_PA + tid * THREAD_STRIDE + 0x2_0000 + 0x1000 * page,
                      perm="rwuad")
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=7)
        env.load_pages(tid)
    await env.start()
    rounds = Rounds(env, "cross context")
    base = 0x0090_0000
    for tid in range(env.threads):
        await warm_region(env, tid, base)

    async def run_context(tid, asid, alias, count):
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=asid)
        env.load_pages(tid)
        await env.sfence(tid)
        ops = alias_loop(0xF000, base, count, alias)
        await run_ops(env, tid, ops, max_cycles=30000)
        return ops

    # Adversaries: thread 1 and ASID 9 of thread 0 train aliasing at the victim's PCs
    if env.threads > 1:
        await run_context(1, 7, True, 80)
    await run_context(0, 9, True, 80)
    victim = await run_context(0, 7, False, 80)
    early, loads = early_loads(env, victim)
    env.log.info(f"victim: {early} of {loads} loads ran before the older store address was known")
    if early < loads:
        rounds.fail(f"victim: {loads - early} of {loads} non-aliasing loads waited for an older store address")
    rounds.count += 1
    await env.finish()
    rounds.check()


# Store distance, wait confidence and sticky alias bit

# Iterations after a violation whose loads may still meet stores dispatched before the training
SETTLE = 12


def model_run(ops, clear_interval=0):
    """The same ops on one thread of the timing model, with the predictor rule of the guide."""
    build = Build("test", 1, LQ_DEPTH, SQ_DEPTH)
    mdp = MdpModel(MdpConfig(), threads=1)
    mdp.set_clear_interval(clear_interval)
    timing = TimingModel(build, mdp, seed=SEED, cold=False)
    copies = [dataclasses.replace(op, index=index) for index, op in enumerate(ops)]
    timing.load_program(0, copies)
    timing.run(max_cycles=200000)
    loads = [op.index for op in copies if op.kind == "load"]
    violated = sorted({entry[5] for entry in timing.replay_log})
    return dict(violations=[loads.index(index) for index in violated],
                early=[loads.index(index) for index in loads if timing.early_loads.get((0, index))])


def load_ran_early(env, ops, load):
    """Whether the access of a load that gave its result came before an older store address was known."""
    access = env.core.events(load, "access")
    if not access:
        return False
    older = [op for op in ops[:ops.index(load)] if op.kind == "store" and env.core.events(op, "sta")]
    return any(env.core.events(op, "sta")[0] + STORE_ADDR_KNOWN > access[0] for op in older)


def rare_alias_loop(pc, base, iterations, period, addr_delay=24):
    """A store with a late address and a younger load per iteration; the load reads the store's word in one
    iteration of each period and the other half of its line otherwise. The word moves inside its line
    every 16 iterations, so no older store of the loop writes it."""
    ops = []
    for index in range(iterations):
        word = base + 0x40 * (index % 16) + 8 * (index // 16 % 4)
        ops.append(ProgOp("store", word, 8, data=(pc << 32) | index, pc=pc, addr_delay=addr_delay, data_delay=0))
        alias = index % period == period - 1
        ops.append(ProgOp("load", word if alias else word + 0x20, 8, pc=pc + 8, delay=0))
    return ops


def copy_loop(load_pc, store_pc, base, count, distance, addr_delay=12):
    """a[i] = a[i - distance] with a store address that resolves in order, late enough that loads meet
    the stores of earlier iterations unresolved."""
    ops = []
    for index in range(count):
        target = base + 8 * (16 + index)
        ops.append(ProgOp("load", target - 8 * distance, 8, pc=load_pc, delay=0))
        ops.append(ProgOp("store", target, 8, data=(distance << 32) | index, pc=store_pc, addr_delay=addr_delay,
                          data_delay=0))
    return ops


async def clear_at(env, target, span=24):
    """Clear the tables once, at about the given cycle, from a count held at zero. The interval is written
    about span cycles ahead and set back to zero just after the clear, before a second one can come."""
    await env.wait_cycles(max(0, target - span - env.cycle))
    await env.apb(0x010, max(target - env.cycle, 1))
    await env.wait_cycles(max(0, target + 2 - env.cycle))
    await env.apb(0x010, 0)


@cocotb.test()
async def mdp_rare_alias(dut):
    """DR-26: a load that aliases a late store in one iteration of twenty costs at most the sticky count of
    violations per clear interval, and between its first two violations its confidence decays so that
    it runs early again."""
    env = mdp_env(dut, max_cycles=200000)
    await env.start()
    rounds = Rounds(env, "rare alias")
    await write_clear_interval(env, 0)
    sticky = MdpConfig().sticky_count
    for tid in range(env.threads):
        base = MDP_PA + tid * THREAD_STRIDE + 0x1_8000
        await warm_region(env, tid, base)
        pc = 0x2_1000 + 0x100 * tid
        ops = rare_alias_loop(pc, base, 400, 20)
        expected = model_run(ops)
        await run_ops(env, tid, ops, max_cycles=60000)
        loads = [op for op in ops if op.kind == "load"]
        replays = order_replays(env, ops)
        env.log.info(f"thread {tid}: violations at iterations {replays}, model {expected['violations']}")
        rounds.count += 1
        if not replays:
            rounds.fail(f"thread {tid}: no violation, so the load was never trained")
            continue
        if len(replays) > sticky:
            rounds.fail(f"thread {tid}: {len(replays)} violations in one interval, at most {sticky} expected "
                        f"(model {expected['violations']})")

        # The held instances lower the confidence, so the load runs unheld and violates again until the
        # violation count sets the sticky bit
        if len(replays) < min(sticky, len(expected["violations"])):
            rounds.fail(f"thread {tid}: {len(replays)} violations, the model has {len(expected['violations'])} "
                        f"before the sticky bit holds the load")

        # Between the first two violations the held instances lower the confidence until the load runs early.
        # Skip the iterations that meet stores dispatched before the training, which no rule holds.
        window = range(replays[0] + SETTLE, replays[1] if len(replays) > 1 else len(loads))
        early = [index for index in window if index % 20 != 19 and load_ran_early(env, ops, loads[index])]
        modelled = []
        if expected["violations"]:
            ahead = expected["violations"][1] if len(expected["violations"]) > 1 else len(loads)
            modelled = [index for index in expected["early"] if expected["violations"][0] + SETTLE <= index < ahead]
        env.log.info(f"thread {tid}: {len(early)} non-aliasing iterations between the first two violations ran "
                     f"early, model {len(modelled)}")
        if modelled and not early:
            rounds.fail(f"thread {tid}: the load waited in every iteration after its first violation, the model "
                        f"runs {len(modelled)} of them early")

    # Clear every few hundred cycles; each interval may cost the sticky count again
    tid = 0
    base = MDP_PA + 0x1_C000
    await warm_region(env, tid, base)
    interval = 600
    await write_clear_interval(env, interval)
    start = env.cycle
    ops = rare_alias_loop(0x2_3000, base, 600, 20)
    expected = model_run(ops, clear_interval=interval)
    await run_ops(env, tid, ops, max_cycles=60000)
    intervals = (env.cycle - start) // interval + 2
    replays = order_replays(env, ops)
    env.log.info(f"interval {interval}: {len(replays)} violations over about {intervals} intervals, model "
                 f"{len(expected['violations'])}")
    if len(replays) > sticky * intervals:
        rounds.fail(f"interval {interval}: {len(replays)} violations over at most {intervals} intervals")
    if len(replays) < 2:
        rounds.fail(f"interval {interval}: {len(replays)} violations, so the clears had no effect")
    rounds.count += 1
    await write_clear_interval(env, 50000)
    await env.finish()
    rounds.check()


@cocotb.test()
async def mdp_distance_change(dut):
    """DR-27: a copy loop whose aliasing distance changes between calls takes at most one violation per
    change, and once a distance is recorded the load runs ahead of the younger stores of its set. The first
    call is the pair's first encounter, in which the confidence may also decay once, so it may take up to
    the sticky count."""
    env = mdp_env(dut, max_cycles=200000)
    await env.start()
    rounds = Rounds(env, "distance change")
    await write_clear_interval(env, 0)
    distances = (6, 4, 8, 5, 2)
    for tid in range(env.threads):
        base = MDP_PA + tid * THREAD_STRIDE + 0x2_0000
        await warm_region(env, tid, base)
        load_pc = 0x2_5000 + 0x100 * tid
        calls = [copy_loop(load_pc, load_pc + 0x10, base, 64, distance) for distance in distances]
        expected = model_run([op for call in calls for op in call])
        offset = 0
        for number, (distance, ops) in enumerate(zip(distances, calls)):
            await run_ops(env, tid, ops, max_cycles=20000)
            replays = order_replays(env, ops)
            early, loads = early_loads(env, ops)
            modelled_violations = [i - offset for i in expected["violations"] if offset <= i < offset + loads]
            modelled_early = [i for i in expected["early"] if offset <= i < offset + loads]
            offset += loads
            env.log.info(f"thread {tid} call {number} distance {distance}: violations at {replays} (model "
                         f"{modelled_violations}), {early} of {loads} loads early (model {len(modelled_early)})")
            rounds.count += 1
            allowed = MdpConfig().sticky_count if number == 0 else 1
            if len(replays) > allowed:
                rounds.fail(f"thread {tid} call {number} distance {distance}: {len(replays)} violations, at most "
                            f"{allowed} expected")
            if len(modelled_early) >= loads // 2 and early < loads // 4:
                rounds.fail(f"thread {tid} call {number} distance {distance}: {early} of {loads} loads early, the "
                            f"model runs {len(modelled_early)} early")
    await write_clear_interval(env, 50000)
    await env.finish()
    rounds.check()


def probe_loop(pc, base, iterations):
    """The trained pair with an unrelated store of another PC ahead of it, whose address comes later still."""
    ops = []
    for index in range(iterations):
        word = base + 0x40 * (index % 16)
        ops.append(ProgOp("store", word + 0x30, 8, data=index, pc=pc + 0x40, addr_delay=40, data_delay=0))
        ops.append(ProgOp("store", word, 8, data=(pc << 32) | index, pc=pc, addr_delay=24, data_delay=0))
        ops.append(ProgOp("load", word, 8, pc=pc + 8, delay=0))
    return ops


@cocotb.test()
async def mdp_clear_in_merge(dut):
    """DR-30: a table clear in each cycle around the merge of a single violating pair. The merge survives (the
    next instance waits for its store and for nothing else) or is dropped whole (the next instance violates
    again), survival comes before dropping as the clear moves later, and the load never keeps an alias
    bit without its set."""
    env = mdp_env(dut, max_cycles=200000)
    await env.start()
    rounds = Rounds(env, "clear in merge")
    tid = 0
    base = MDP_PA + 0x2_8000
    await warm_region(env, tid, base)
    pc = 0x2_7000
    await write_clear_interval(env, 0)

    # Find when the first violation of an untrained pair is picked
    await env.flush_contexts(0xF)
    await env.wait_cycles(20)
    start = env.cycle
    await run_ops(env, tid, alias_loop(pc, base, 1, True), max_cycles=4000)
    picks = [since for since, _, thread, _, cause in env.core.replay_log
             if thread == tid and cause == RPL_ORDER and since >= start]
    if not picks:
        rounds.fail("the untrained pair did not violate")
        await env.finish()
        rounds.check()
        return
    lead = picks[0] - start
    env.log.info(f"the first violation is seen {lead} cycles after the program starts")

    outcomes = []
    for offset in range(-10, 14):
        await env.flush_contexts(0xF)
        await env.wait_cycles(20)
        began = env.cycle
        env.core.load_program(tid, alias_loop(pc, base, 1, True))
        env.core.append_fences()
        await clear_at(env, began + lead + offset)
        await env.run_until_done(max_cycles=4000)

        # Probe the tables with the pair behind an unrelated later store
        probe = probe_loop(pc, base, 3)
        await run_ops(env, tid, probe, max_cycles=4000)
        loads = [op for op in probe if op.kind == "load"]
        violated = bool(order_replays(env, probe))
        first = env.core.events(loads[0], "access")
        unrelated = store_known(env, probe[0])
        waited_unrelated = first and unrelated is not None and first[0] >= unrelated
        outcome = "dropped" if violated else "half" if waited_unrelated else "survived"
        env.log.info(f"clear at violation {offset:+d}: {outcome}")
        outcomes.append(outcome)
        rounds.count += 1
        if outcome == "half":
            rounds.fail(f"clear at violation {offset:+d}: the load waited for an unrelated store, so it kept an "
                        "alias bit without its set")
    env.log.info(f"outcomes {outcomes}")
    switches = sum(1 for a, b in zip(outcomes, outcomes[1:]) if a != b)
    if "survived" not in outcomes or "dropped" not in outcomes:
        rounds.fail(f"the clears did not cross the merge: {outcomes}")
    elif switches != 1 or outcomes[0] != "survived":
        rounds.fail(f"outcomes are not survival then dropping as the clear moves later: {outcomes}")
    await write_clear_interval(env, 50000)
    await env.finish()
    rounds.check()
