# Top-level tests of tky_lsu

import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tky_top_env import CoreConfig, ProgOp, TopEnv, bits
from tky_l2_model import SNP_INVAL, L2Config
from tky_ref_model import FAULT_ACCESS, FAULT_NONE, PAGE_2M, PRIV_M, PRIV_U, Litmus, PageMap
from tky_walker_model import WalkerConfig

SEED = int(os.environ.get("TKY_SEED", "1"))
THREADS = int(os.environ.get("TKY_THREADS", "2"))

# Physical regions of the bare-mode tests
PRIVATE_PA = (0x8000_0000, 0x8100_0000)
SHARED_PA = 0x8200_0000
EXT_PA = 0x8300_0000

# Virtual layout of the Sv39 tests
PRIVATE_VA = 0x0040_0000
SHARED_VA = 0x0080_0000
UNMAPPED_VA = 0x00C0_0000
EXT_VA = 0x4000_0000
PRIVATE_PAGES = 12
ERROR_PA = 0x8400_0000

REG_ID = 0x000
REG_ERR_STATUS = 0x018
REG_ERR_ADDR_LO = 0x01C
REG_IRQ_ENABLE = 0x024
ID_VALUE = 0x544B_0100


def private_addresses(base):
    """Lines spread over 12 pages so that some sets overflow their eight ways."""
    lines = []
    for page in range(PRIVATE_PAGES):
        for line in (0, 1, 2, 33, 63):
            lines.append(base + page * 0x1000 + line * 64)
    return lines


def pick_va(rng, lines, size):
    line = rng.choice(lines)
    shape = rng.random()
    if shape < 0.6:
        offset = rng.randrange(0, 64, size)
    elif shape < 0.8:
        offset = rng.randrange(0, 64)
    elif shape < 0.9:
        offset = 64 - rng.randint(1, size - 1) if size > 1 else 63
    else:
        offset = 0x1000 - (line & 0xFFF) - (rng.randint(1, size - 1) if size > 1 else 1)
    va = line + offset
    return va


def random_program(rng, tid, count, private, shared=None, ext=None, fences=True, extra=None):
    ops = []
    for _ in range(count):
        roll = rng.random()
        size = rng.choice((1, 2, 4, 8, 8))
        pc = 0x1000 + 4 * len(ops)
        if roll < 0.42:
            ops.append(ProgOp("load", pick_va(rng, private, size), size, rng.random() < 0.5, pc=pc))
        elif roll < 0.78:
            ops.append(ProgOp("store", pick_va(rng, private, size), size, data=rng.getrandbits(64), pc=pc))
        elif roll < 0.86 and shared:
            ops.append(ProgOp("load", rng.choice(shared) + rng.randrange(0, 64, size), size, pc=pc))
        elif roll < 0.94 and ext:
            ops.append(ProgOp("load", rng.choice(ext) + rng.randrange(0, 64, size), size, pc=pc))
        elif roll < 0.97 and extra:
            ops.append(extra(rng, pc))
        elif fences and roll >= 0.985:
            ops.append(ProgOp("fence", pc=pc))
        else:
            ops.append(ProgOp("load", pick_va(rng, private, size), size, pc=pc))
    return ops


def junk_maker(private):
    """Wrong-path ops for each thread inside its own region; private is a list per thread."""
    counter = [0]

    def make(tid, rng):
        counter[0] += 1
        if rng.random() < 0.6:
            return ProgOp("store", rng.choice(private[tid]) + 8 * rng.randrange(8), 8,
                          data=0xDEAD_0000_0000_0000 | (tid << 40) | counter[0])
        return ProgOp("load", rng.choice(private[tid]) + 8 * rng.randrange(8), 8)

    return make


def stress_l2(seed, snoop_lines, new_lines, stalls=True):
    return L2Config(seed=seed, latency=(3, 30), req_ready=0.7 if stalls else 1.0,
                    srsp_ready=0.7 if stalls else 1.0, gack_ready=0.7 if stalls else 1.0,
                    rsp_gap=0.2 if stalls else 0.0, snp_gap=0.3, snoop_rate=0.03 if snoop_lines else 0.0,
                    snoop_lines=snoop_lines, ext_new_lines=set(new_lines))


def bare_setup(env):
    for tid in range(env.threads):
        env.set_context(tid, priv=PRIV_M, sv39=False)


def sv39_setup(env, asid=5):
    """Same VAs in both threads with one ASID, mapped to different physical pages."""
    for tid in range(env.threads):
        pages = env.ref.pages[tid]
        for page in range(PRIVATE_PAGES + 1):
            pages.map(PRIVATE_VA + page * 0x1000, PRIVATE_PA[tid] + page * 0x1000, perm="rwuad")
        pages.map(SHARED_VA, SHARED_PA, perm="ruad")
        pages.map(SHARED_VA + 0x1000, SHARED_PA + 0x1000, perm="ru")
        pages.map(EXT_VA, EXT_PA & ~(PAGE_2M - 1), size=PAGE_2M, perm="rwua")
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=asid)
        env.load_pages(tid)


def lines_of(addresses):
    return sorted({a // 64 for a in addresses})


async def run_program(env, programs, max_cycles=60000):
    for tid, ops in enumerate(programs[:env.threads]):
        env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=max_cycles)
    await env.finish()


def report_latency(env, label):
    by_thread = {}
    for tid, latency, slot in env.core.latencies:
        by_thread.setdefault(tid, []).append(latency)
    for tid, values in sorted(by_thread.items()):
        env.log.info(f"{label} thread {tid}: load-to-use min {min(values)} max {max(values)} "
                     f"mean {sum(values) / len(values):.2f} over {len(values)} loads")


@cocotb.test()
async def smoke(dut):
    """A few loads and stores on thread 0 in bare mode, checked against the model."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, max_cycles=8000)
    bare_setup(env)
    await env.start()
    base = PRIVATE_PA[0]
    ops = [ProgOp("load", base, 8), ProgOp("store", base + 8, 8, data=0x1122334455667788),
           ProgOp("load", base + 8, 8), ProgOp("load", base + 12, 4, signed=True),
           ProgOp("store", base + 0x40, 2, data=0xBEEF), ProgOp("load", base + 0x40, 8),
           ProgOp("load", base + 0x1000, 1)]
    await run_program(env, [ops], max_cycles=6000)
    env.log.info(f"smoke passed at cycle {env.cycle}")


async def random_mix(dut, mode, count, flush_rate=0.003, wrong_path_rate=0.01, stalls=True, seed_offset=0):
    rng = random.Random(SEED * 1000 + seed_offset)
    core_cfg = CoreConfig(seed=SEED + seed_offset, flush_rate=flush_rate, wrong_path_rate=wrong_path_rate)
    if mode == "bare":
        private = [private_addresses(PRIVATE_PA[t]) for t in range(2)]
        shared = [SHARED_PA + 64 * i for i in range(8)]
        ext = [EXT_PA + 64 * i for i in range(8)]
        snoop_pa = private[0][:10] + private[1][:10] + ext
        ext_pa = ext
    else:
        private = [private_addresses(PRIVATE_VA) for _ in range(2)]
        shared = [SHARED_VA + 64 * i for i in range(8)] + [SHARED_VA + 0x1000 + 64 * i for i in range(4)]
        ext = [EXT_VA + 64 * i for i in range(8)]
        snoop_pa = [PRIVATE_PA[t] + (a - PRIVATE_VA) for t in range(2) for a in private[0][:10]]
        snoop_pa += [EXT_PA + 64 * i for i in range(8)]
        ext_pa = [EXT_PA + 64 * i for i in range(8)]
    l2_cfg = stress_l2(SEED + seed_offset, lines_of(snoop_pa), lines_of(ext_pa), stalls=stalls)
    poisoned = [ERROR_PA + 64 * i for i in range(2)]
    if mode == "bare":
        l2_cfg.error_lines = set(lines_of(poisoned))
    walker_cfg = WalkerConfig(seed=SEED, latency=(3, 25), req_ready=0.7 if stalls else 1.0,
                              rsp_gap=0.2 if stalls else 0.0)
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, walker_cfg=walker_cfg, core_cfg=core_cfg,
                 max_cycles=count * 200)
    env.junk_gen = junk_maker(private)
    extra = None
    if mode == "bare":
        bare_setup(env)

        # Loads to lines whose every fill has the error flag take access faults under traffic
        env.ref.error_lines = set(lines_of(poisoned))

        def extra(rng, pc):
            return ProgOp("load", rng.choice(poisoned) + rng.randrange(0, 64, 8), 8, pc=pc)
    else:
        sv39_setup(env)

        def extra(rng, pc):
            roll = rng.random()
            if roll < 0.3:
                return ProgOp("load", UNMAPPED_VA + rng.randrange(0, 4096, 8), 8, pc=pc)
            if roll < 0.6:
                return ProgOp("store", SHARED_VA + rng.randrange(0, 4096, 8), 8, data=1, pc=pc)
            return ProgOp("load", PRIVATE_VA + PRIVATE_PAGES * 0x1000 + 0x1000 - 4, 8, pc=pc)

    await env.start()
    programs = [random_program(rng, t, count, private[t], shared, ext, extra=extra) for t in range(2)]
    await run_program(env, programs, max_cycles=count * 200)
    stats = env.core.stats
    env.log.info(f"random mix {mode}: {stats}")
    assert stats["loads_committed"] > count // 4
    if flush_rate:
        assert stats["flushes"] > 0
    report_latency(env, f"random {mode}")


@cocotb.test()
async def random_bare(dut):
    """Random loads, stores and fences on both threads with flushes, snoops and stalls."""
    await random_mix(dut, "bare", 500)


@cocotb.test()
async def random_sv39(dut):
    """Random traffic under Sv39 with one ASID and per-thread tables, faults and superpages."""
    await random_mix(dut, "sv39", 400, seed_offset=7)


@cocotb.test()
async def random_no_stall(dut):
    """Random traffic without channel stalls or flushes."""
    await random_mix(dut, "bare", 400, flush_rate=0.0, wrong_path_rate=0.0, stalls=False, seed_offset=13)


@cocotb.test()
async def load_to_use(dut):
    """L1 hit and full store forward give the result four cycles after issue on both threads."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, max_cycles=12000)
    bare_setup(env)
    await env.start()
    failures = []
    for tid in range(env.threads):
        base = PRIVATE_PA[tid] + 0x200

        # Warm the line, then hit it
        env.core.load_program(tid, [ProgOp("load", base + 8 * i, 8) for i in range(2)])
        await env.run_until_done(max_cycles=3000)
        first = len(env.core.latencies)
        env.core.load_program(tid, [ProgOp("load", base + 8 * i, 8, delay=4 * i) for i in range(4)])
        await env.run_until_done(max_cycles=3000)
        hits = [lat for _, lat, _ in env.core.latencies[first:]]

        # Forward from an uncommitted store
        env.core.hold_commit[tid] = True
        first = len(env.core.latencies)
        env.core.load_program(tid, [ProgOp("store", base + 0x10, 8, data=0x0123456789ABCDEF + tid, addr_delay=0,
                                           data_delay=0),
                                    ProgOp("load", base + 0x10, 8, delay=10),
                                    ProgOp("load", base + 0x14, 4, delay=14)])
        for _ in range(400):
            await RisingEdge(dut.clk)
            loads = [s for s in env.core.inflight[tid] if s.prog.kind == "load"]
            if loads and all(s.result is not None for s in loads):
                break
        env.core.hold_commit[tid] = False
        await env.run_until_done(max_cycles=3000)
        forwards = [lat for _, lat, _ in env.core.latencies[first:]]
        env.log.info(f"thread {tid} load-to-use in cycles from issue to result: L1 hit {hits}, forward {forwards}")
        if len(hits) != 4 or any(lat != 4 for lat in hits):
            failures.append(f"thread {tid} L1 hit load-to-use {hits}, expected 4")
        if len(forwards) != 2 or any(lat != 4 for lat in forwards):
            failures.append(f"thread {tid} forward load-to-use {forwards}, expected 4")
    env.core.append_fences()
    await env.run_until_done(max_cycles=3000)
    await env.finish()
    assert not failures, "; ".join(failures)


@cocotb.test()
async def page_cross_second_fault(dut):
    """A load crossing into an unmapped page faults with the second part's address."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, max_cycles=10000)
    sv39_setup(env)
    await env.start()
    last = PRIVATE_VA + PRIVATE_PAGES * 0x1000
    cross = last + 0x1000 - 4
    ops = [ProgOp("load", cross, 8), ProgOp("load", cross - 0x1000, 8),
           ProgOp("load", cross + 2, 4, signed=True), ProgOp("store", cross, 8, data=5),
           ProgOp("load", last + 0xFF8, 8)]
    await run_program(env, [ops, list(ops)], max_cycles=8000)
    assert env.core.stats["faults"] >= 3 * env.threads


@cocotb.test()
async def dtlb_miss_walks_busy(dut):
    """Loads to many new pages while both walks are busy and the walker is slow."""
    walker_cfg = WalkerConfig(seed=SEED, latency=(30, 60))
    env = TopEnv(dut, threads=THREADS, seed=SEED, walker_cfg=walker_cfg, max_cycles=20000)
    sv39_setup(env)
    await env.start()
    rng = random.Random(SEED + 3)
    programs = []
    for tid in range(env.threads):
        ops = [ProgOp("load", PRIVATE_VA + page * 0x1000 + 8 * rng.randrange(8), 8, delay=0)
               for page in range(PRIVATE_PAGES)]
        ops += [ProgOp("store", PRIVATE_VA + page * 0x1000 + 0x80, 8, data=rng.getrandbits(64))
                for page in range(0, PRIVATE_PAGES, 3)]
        programs.append(ops)
    await run_program(env, programs, max_cycles=15000)
    env.log.info(f"walker: {env.walker.stats}")
    assert env.walker.stats["max_outstanding"] == 2


@cocotb.test()
async def sfence_walks_in_flight(dut):
    """Remap a page while walks for it are in flight, fence, and check the new mapping is used."""
    walker_cfg = WalkerConfig(seed=SEED, latency=(40, 60))
    env = TopEnv(dut, threads=THREADS, seed=SEED, walker_cfg=walker_cfg, max_cycles=20000)
    sv39_setup(env)
    await env.start()
    page = PRIVATE_VA + 5 * 0x1000
    wrong = [ProgOp("load", page + 8 * i, 8, delay=0) for i in range(4)]
    env.core.load_program(0, wrong)
    env.core.hold_commit[0] = True
    for _ in range(200):
        await RisingEdge(dut.clk)
        if env.walker.outstanding:
            break
    assert env.walker.outstanding, "no walk started"
    await env.wait_cycles(3)
    env.core.hold_dispatch[0] = True
    env.core.cfg.flush_rate = 0.0
    slots = list(env.core.inflight[0])
    env.log.info(f"flushing {len(slots)} loads with a walk in flight")
    env.core.wrong_flush[0] = (env.cycle, slots[0].rob)
    for slot in slots:
        slot.wrong_path = True
    await env.wait_cycles(2)
    assert not env.core.inflight[0]
    env.core.hold_commit[0] = False
    pages = env.ref.pages[0]
    pages.unmap(page)
    pages.map(page, PRIVATE_PA[0] + 0x40_0000, perm="rwuad")
    env.load_pages(0)
    await env.sfence(0)
    env.log.info(f"cycle {env.cycle}: page remapped and fenced, walks outstanding {len(env.walker.outstanding)}")
    env.core.hold_dispatch[0] = False
    env.core.prog_index[0] = 0
    fresh = [ProgOp("load", page + 8 * i, 8) for i in range(4)]
    fresh += [ProgOp("store", page + 0x40, 8, data=0x5151), ProgOp("load", page + 0x40, 8)]
    env.core.load_program(0, fresh)
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    await env.finish()


@cocotb.test()
async def same_asid_two_tables(dut):
    """Both threads use ASID 5 and the same VAs, each sees only its own physical pages."""
    if THREADS < 2:
        dut._log.info("one-thread build: nothing to share")
        return
    env = TopEnv(dut, threads=2, seed=SEED, max_cycles=20000)
    sv39_setup(env, asid=5)
    for tid in range(2):
        for page in range(4):
            env.preload(PRIVATE_PA[tid] + page * 0x1000, [0x10 * (tid + 1) + page] * 64)
    await env.start()
    programs = []
    for tid in range(2):
        ops = []
        for round_index in range(6):
            for page in range(4):
                ops.append(ProgOp("load", PRIVATE_VA + page * 0x1000 + 8 * round_index, 8, delay=0))
            ops.append(ProgOp("store", PRIVATE_VA + 0x1000 * round_index % 0x4000 + 0x100, 8,
                              data=(tid << 32) | round_index))
        programs.append(ops)
    await run_program(env, programs, max_cycles=15000)


@cocotb.test()
async def committed_store_rob_wrap(dut):
    """A committed store stuck behind ownership misses forwards after the ROB index moves 128 on and survives a flush."""
    l2_cfg = L2Config(seed=SEED, latency=(2, 6))
    core_cfg = CoreConfig(seed=SEED, flush_rate=0.0)
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=30000,
                 stall_limit=6000)
    bare_setup(env)
    await env.start()
    base = PRIVATE_PA[0]
    target = base + 0x3000
    env.core.load_program(0, [ProgOp("load", target + 8 * i, 8) for i in range(8)])
    await env.run_until_done(max_cycles=3000)

    # Hold ownership of eight lines so that the CSB fills and later commits wait in the SQ
    far = [base + 0x2_0000 + 0x40 * i for i in range(8)]
    env.l2.cfg.hold_lines = {address // 64 for address in far}
    ops = [ProgOp("store", address, 8, data=0x7000 + i) for i, address in enumerate(far)]
    ops.append(ProgOp("store", target, 8, data=0xC0FFEE))
    ops += [ProgOp("load", target + 8 + 8 * (i % 7), 8) for i in range(140)]
    ops.append(ProgOp("load", target, 8))
    env.core.load_program(0, ops)
    await env.run_until_done(max_cycles=8000)
    store_rob = (env.core.rob_next[0] - 142) & 0xFF
    env.log.info(f"cycle {env.cycle}: store ROB {store_rob}, next ROB {env.core.rob_next[0]}, "
                 f"L2 held {len(env.l2.pending)} requests")

    # Flush younger loads whose ROB index looks older than the store's
    env.core.hold_commit[0] = True
    env.core.load_program(0, [ProgOp("load", target, 8), ProgOp("load", target + 4, 4)])
    for _ in range(300):
        await RisingEdge(dut.clk)
        window = env.core.inflight[0]
        if len(window) == 2 and all(slot.result is not None for slot in window):
            break
    window = env.core.inflight[0]
    env.log.info(f"flushing thread 0 at ROB {window[0].rob}")
    for slot in window:
        slot.wrong_path = True
    env.core.wrong_flush[0] = (env.cycle, window[0].rob)
    await env.wait_cycles(4)
    assert not env.core.inflight[0]
    env.core.hold_commit[0] = False
    env.l2.release_all()
    env.core.load_program(0, [ProgOp("load", target, 8)])
    env.core.append_fences()
    await env.run_until_done(max_cycles=8000)
    await env.finish()


@cocotb.test()
async def flush_while_other_drains(dut):
    """Thread 1 is flushed again and again while thread 0 streams stores."""
    if THREADS < 2:
        dut._log.info("one-thread build: skipped")
        return
    core_cfg = CoreConfig(seed=SEED, flush_rate=0.0)
    env = TopEnv(dut, threads=2, seed=SEED, core_cfg=core_cfg, max_cycles=30000)
    bare_setup(env)
    env.junk_gen = junk_maker([private_addresses(PRIVATE_PA[t]) for t in range(2)])
    await env.start()
    rng = random.Random(SEED + 11)
    stores = [ProgOp("store", PRIVATE_PA[0] + 8 * rng.randrange(512), 8, data=rng.getrandbits(64))
              for _ in range(200)]
    stores += [ProgOp("load", PRIVATE_PA[0] + 8 * rng.randrange(512), 8) for _ in range(20)]
    other = random_program(rng, 1, 200, private_addresses(PRIVATE_PA[1]))
    env.core.cfg.wrong_path_rate = 0.05
    env.core.cfg.wrong_path_threads = (1,)
    env.core.load_program(0, stores)
    env.core.load_program(1, other)
    env.core.append_fences()
    await env.run_until_done(max_cycles=25000)
    await env.finish()
    assert env.core.stats["wrong_path"] > 0


async def timed_commit(env, tid, offsets):
    """Store then same-address load, with the store's commit placed at each offset from the load's issue."""
    base = PRIVATE_PA[tid] + 0x600
    for offset in offsets:
        address = base + 8 * (offset % 8)
        ops = [ProgOp("load", address, 8, delay=0),
               ProgOp("store", address, 8, data=0xA5A5_0000 | (tid << 8) | offset, addr_delay=0, data_delay=0),
               ProgOp("load", address, 8, delay=12)]
        env.core.hold_commit[tid] = True
        env.core.load_program(tid, ops)
        issue = None
        for _ in range(400):
            await RisingEdge(env.dut.clk)
            window = env.core.inflight[tid]
            if (len(window) == 3 and window[0].result is not None and window[1].completion is not None
                    and window[2].issue_cycle is not None):
                issue = window[2].issue_cycle
                break
        assert issue is not None, f"thread {tid}: store and load did not reach their start state"
        while env.cycle < issue + offset:
            await RisingEdge(env.dut.clk)
        env.core.hold_commit[tid] = False
        env.log.info(f"thread {tid}: store commit released {env.cycle - issue} cycles after the load issue")
        env.core.append_fences()
        await env.run_until_done(max_cycles=3000)


@cocotb.test()
async def store_commit_load_e1(dut):
    """Store commit in the cycle a younger same-address load is in E1 or E2, on both threads."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=CoreConfig(seed=SEED, operand_delay=(0, 0)),
                 max_cycles=40000)
    bare_setup(env)
    await env.start()
    for tid in range(env.threads):
        await timed_commit(env, tid, range(0, 5))
    await env.finish()


@cocotb.test()
async def drain_same_row(dut):
    """Stores drain while loads to the same sets issue every cycle, on both threads."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=CoreConfig(seed=SEED, operand_delay=(0, 3)),
                 max_cycles=30000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED + 5)
    programs = []
    for tid in range(env.threads):
        base = PRIVATE_PA[tid] + 0x800
        ops = []
        for index in range(150):
            row = base + 64 * rng.randrange(2)
            if index % 3 == 0:
                ops.append(ProgOp("store", row + 8 * rng.randrange(8), 8, data=rng.getrandbits(64)))
            else:
                ops.append(ProgOp("load", row + 8 * rng.randrange(8), 8))
        programs.append(ops)
    await run_program(env, programs, max_cycles=25000)


@cocotb.test()
async def drain_sweep(dut):
    """Load of a just-committed store's bytes issued 1 to 16 cycles after the commit, across the drain."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, max_cycles=40000)
    bare_setup(env)
    await env.start()
    for tid in range(env.threads):
        base = PRIVATE_PA[tid] + 0xA00
        env.core.load_program(tid, [ProgOp("store", base + 8 * i, 8, data=i) for i in range(8)])
        env.core.append_fences()
        await env.run_until_done(max_cycles=3000)
        for distance in range(16):
            address = base + 8 * (distance % 8)
            env.core.load_program(tid, [ProgOp("store", address, 8, data=0x5EED_0000 | (tid << 8) | distance,
                                               addr_delay=0, data_delay=0),
                                        ProgOp("load", address, 8, delay=100000)])
            load = None
            for _ in range(400):
                await RisingEdge(dut.clk)
                window = env.core.inflight[tid]
                if env.core.prog_index[tid] == 2 and len(window) == 1 and window[0].prog.kind == "load":
                    load = window[0]
                    break
            assert load is not None, f"thread {tid}: store did not commit"
            load.issue_at = env.cycle + distance
            await env.run_until_done(max_cycles=3000)
            env.log.info(f"thread {tid}: load issued {distance + 1} cycles after the store commit, "
                         f"result {load.result[1]:#x}")
    env.core.append_fences()
    await env.run_until_done(max_cycles=3000)
    await env.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in the middle of random traffic, then an access in the first cycle after reset."""
    private = [private_addresses(PRIVATE_PA[t]) for t in range(2)]
    l2_cfg = stress_l2(SEED, lines_of(private[0][:6]), [], stalls=True)
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, max_cycles=40000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED + 17)
    programs = [random_program(rng, t, 300, private[t]) for t in range(2)]
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    await env.wait_cycles(400)
    env.log.info(f"cycle {env.cycle}: reset in mid-traffic, {env.core.stats}")
    snoop_line = private[0][0] // 64
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    env.l2.after_reset.append((SNP_INVAL, snoop_line, False))
    dut.rst_n.value = 1
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = REG_ID
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await ReadOnly()
    ready = int(dut.s_apb_pready.value)
    data = int(dut.s_apb_prdata.value)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    env.log.info(f"first APB read after reset: ready {ready} data {data:#x}")
    assert ready and data == ID_VALUE, f"APB read in the first cycles after reset gave ready {ready} data {data:#x}"
    env.core.append_fences()
    await env.run_until_done(max_cycles=30000)
    await env.finish()


def find_traces():
    folder = Path(os.environ.get("TKY_TRACE_DIR", Path(os.environ.get("TKY_BUILD_DIR", "build")) / "tests"))
    return sorted(folder.glob("*.trace")) if folder.is_dir() else []


def parse_trace(path):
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
        elif fields[0] in ("L", "S"):
            pc, address, size = int(fields[1], 16), int(fields[2], 16), int(fields[3])
            value = int(fields[5], 16)
            if fields[0] == "L":
                ops.append(ProgOp("load", address, size, fields[4] == "s", pc=pc, expect=value))
            else:
                ops.append(ProgOp("store", address, size, data=value, pc=pc))
    return regions, memory, ops


def map_trace(env, tid, regions, memory, physical):
    """Map a trace's regions to fresh physical pages of one thread and load its image."""
    env.ref.pages[tid] = PageMap()
    pages = env.ref.pages[tid]
    mapped = {}
    for base, size in regions:
        for page in range(base & ~0xFFF, base + size, 0x1000):
            if page not in mapped:
                mapped[page] = physical + 0x1000 * len(mapped)
                pages.map(page, mapped[page], perm="rwuad")
    for address, data in memory:
        env.preload(mapped[address & ~0xFFF] + (address & 0xFFF), list(data))
    env.set_context(tid, priv=PRIV_U, sv39=True, asid=1)
    env.load_pages(tid)


@cocotb.test()
async def trace_replay(dut):
    """Replay every RV64 trace, two at a time on the two threads; every committed load is checked."""
    traces = find_traces()
    assert traces, "no reference traces found (build them with make -f dv/tests/traces.mk)"
    core_cfg = CoreConfig(seed=SEED, flush_rate=0.005)
    l2_cfg = L2Config(seed=SEED, latency=(4, 24), req_ready=0.8, srsp_ready=0.8, gack_ready=0.8, rsp_gap=0.1)
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=l2_cfg, max_cycles=600000,
                 stall_limit=5000)
    await env.start()
    queue = list(traces)
    if env.threads > 1 and len(queue) % 2:
        queue.append(queue[0])
    round_index = 0
    while queue:
        batch = [queue.pop(0) for _ in range(min(env.threads, len(queue)))]
        programs = []
        for tid, path in enumerate(batch):
            regions, memory, ops = parse_trace(path)
            physical = 0x9000_0000 + (round_index * 2 + tid) * 0x0100_0000
            map_trace(env, tid, regions, memory, physical)
            await env.sfence(tid)
            loads = sum(op.kind == "load" for op in ops)
            env.log.info(f"round {round_index} thread {tid}: {path.name}, {len(ops)} memory ops, {loads} loads")
            programs.append(ops)
        for tid in range(env.threads):
            env.core.load_program(tid, programs[tid] if tid < len(programs) else [])
        env.core.append_fences()
        await env.run_until_done(max_cycles=250000)
        env.log.info(f"round {round_index} done at cycle {env.cycle}: {env.core.stats}")
        round_index += 1
    await env.finish()


@cocotb.test()
async def throughput(dut):
    """Loads and stores completed per cycle on one thread with an L1-resident stream."""
    core_cfg = CoreConfig(seed=SEED, operand_delay=(0, 0), max_inflight=120)
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, max_cycles=30000)
    bare_setup(env)
    await env.start()
    base = PRIVATE_PA[0] + 0x4000
    warm = [ProgOp("store", base + 64 * line, 8, data=line) for line in range(16)]
    warm += [ProgOp("load", base + 64 * line + 8, 8) for line in range(16)]
    env.core.load_program(0, warm)
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    rng = random.Random(SEED + 23)
    stream = []
    for index in range(1500):
        stream.append(ProgOp("load", base + 64 * rng.randrange(16) + 8 * rng.randrange(8), 8, delay=0))
        stream.append(ProgOp("load", base + 64 * rng.randrange(16) + 8 * rng.randrange(8), 8, delay=0))
        stream.append(ProgOp("store", base + 64 * rng.randrange(16) + 8 * (index % 8), 8,
                             data=index, addr_delay=0, data_delay=0))
    loads_before = len(env.core.result_log)
    stores_before = len(env.core.stc_log)
    credit_before = env.core.stats.get("credit_cycles_t0", 0)
    inflight_before = env.core.stats.get("inflight_sum_t0", 0)
    start = env.cycle
    env.core.load_program(0, stream)
    await env.run_until_done(max_cycles=20000)
    cycles = env.cycle - start
    loads = len(env.core.result_log) - loads_before
    stores = len(env.core.stc_log) - stores_before
    env.log.info(f"throughput: {loads} loads and {stores} stores in {cycles} cycles, "
                 f"{loads / cycles:.2f} loads and {stores / cycles:.2f} stores per cycle")
    results = [entry[0] for entry in env.core.result_log[loads_before:]]
    completions = [entry[0] for entry in env.core.stc_log[stores_before:]]
    low, high = results[len(results) // 10], results[9 * len(results) // 10]
    middle_loads = sum(low <= cycle < high for cycle in results)
    middle_stores = sum(low <= cycle < high for cycle in completions)
    env.log.info(f"throughput: middle 80% of the stream, cycles {low} to {high}: "
                 f"{middle_loads / (high - low):.2f} loads and {middle_stores / (high - low):.2f} stores per cycle")
    credit = env.core.stats["credit_cycles_t0"] - credit_before
    inflight = env.core.stats["inflight_sum_t0"] - inflight_before
    env.log.info(f"throughput: thread 0 had a load credit in {credit} of {cycles} cycles, "
                 f"mean ops in flight {inflight / cycles:.1f}")
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    await env.finish()
    assert loads / cycles >= 1.8, f"load throughput {loads / cycles:.2f} below 1.8 per cycle"
    assert stores / cycles >= 0.9, f"store throughput {stores / cycles:.2f} below 0.9 per cycle"


@cocotb.test()
async def store_throughput_two_threads(dut):
    """Stores per cycle of two interleaved streams that never coalesce, against the single-thread target."""
    assert THREADS == 2, "needs the two-thread build"
    core_cfg = CoreConfig(seed=SEED + 29, operand_delay=(0, 0), max_inflight=120)
    env = TopEnv(dut, threads=2, seed=SEED + 29, core_cfg=core_cfg, max_cycles=40000)
    bare_setup(env)
    await env.start()

    # Own sixteen lines per thread, so every drain hits a line in M
    bases = [PRIVATE_PA[tid] + 0x8000 for tid in range(2)]
    for tid in range(2):
        env.core.load_program(tid, [ProgOp("store", bases[tid] + 64 * line, 8, data=line) for line in range(16)])
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    env.log.info(f"store streams: lines owned at cycle {env.cycle}")

    # Step each thread through its lines, so no store finds its line in the youngest CSB entry
    count = 1500
    stores_before = len(env.core.stc_log)
    start = env.cycle
    for tid in range(2):
        env.core.load_program(tid, [
            ProgOp("store", bases[tid] + 64 * (index % 16) + 8 * ((index // 16) % 8), 8,
                   data=(tid << 32) | index, addr_delay=0, data_delay=0)
            for index in range(count)])
    await env.run_until_done(max_cycles=20000)
    cycles = env.cycle - start
    log = env.core.stc_log[stores_before:]
    stores = len(log)
    per_thread = [sum(1 for entry in log if entry[1] == tid) for tid in range(2)]
    completions = sorted(entry[0] for entry in log)
    low, high = completions[len(completions) // 10], completions[9 * len(completions) // 10]
    middle = sum(low <= cycle < high for cycle in completions)
    env.log.info(f"store streams: {stores} stores ({per_thread[0]} and {per_thread[1]}) in {cycles} cycles, "
                 f"{stores / cycles:.2f} per cycle, middle 80% {middle / (high - low):.2f} per cycle")
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    await env.finish()
    assert per_thread == [count, count], f"stores per thread {per_thread}"
    assert stores / cycles >= 0.9, f"two-thread store throughput {stores / cycles:.2f} below 0.9 per cycle"


@cocotb.test()
async def l2_error_responses(dut):
    """Data with the error flag gives a load an access fault and a drain the sticky store error."""
    bad_load = ERROR_PA
    bad_store = ERROR_PA + 0x1000
    l2_cfg = L2Config(seed=SEED, error_lines={bad_load // 64, bad_store // 64})
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, max_cycles=10000)
    env.ref.error_lines = {bad_load // 64}
    bare_setup(env)
    await env.start()
    await env.apb(REG_IRQ_ENABLE, 1)
    ops = [ProgOp("load", bad_load + 8, 8), ProgOp("load", PRIVATE_PA[0], 8)]
    env.core.load_program(0, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    faults = [r for r in env.core.result_log if r[3] != FAULT_NONE]
    env.log.info(f"load results with faults: {faults}")
    assert any(r[3] == FAULT_ACCESS and r[4] == bad_load + 8 for r in faults), "no access fault on the errored fill"
    env.core.load_program(0, [ProgOp("store", bad_store + 16, 8, data=0x77)])
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    await env.wait_cycles(100)
    status, _ = await env.apb(REG_ERR_STATUS)
    address, _ = await env.apb(REG_ERR_ADDR_LO)
    irq = int(dut.err_irq.value)
    env.log.info(f"ERR_STATUS {status:#x} ERR_ADDR_LO {address:#x} err_irq {irq}")
    assert status & 1, "sticky store error not set"
    assert (address & ~0x3F) == (bad_store & 0xFFFF_FFC0), "store error address wrong"
    assert irq == 1, "err_irq not raised"
    env.ref.history.pop(bad_store + 16, None)
    for offset in range(8):
        env.ref.mem.pop(bad_store + 16 + offset, None)
        env.ref.history.pop(bad_store + 16 + offset, None)
    await env.apb(REG_ERR_STATUS, 1)
    await env.finish()


# Shared-memory tests checked against RVWMO

LQ_DEPTH = int(os.environ.get("TKY_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TKY_SQ_DEPTH", "48"))
MSHR_COUNT = int(os.environ.get("TKY_MSHR_COUNT", "16"))
LITMUS_PA = 0x8500_0000
ADVERSARY_PA = 0x8800_0000


def litmus_value(round_index, hart, step):
    return 0x5A00_0000_0000_0000 | (round_index << 24) | (hart << 16) | step


def litmus_env(dut, seed_offset, lines, max_cycles):
    l2_cfg = L2Config(seed=SEED + seed_offset, latency=(3, 20), req_ready=0.8, srsp_ready=0.8, gack_ready=0.8,
                      rsp_gap=0.1, snp_gap=0.2, snoop_rate=0.04, snoop_lines=lines)
    core_cfg = CoreConfig(seed=SEED + seed_offset, operand_delay=(0, 4))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=max_cycles)
    bare_setup(env)
    return env


async def run_round(env, programs, max_cycles=4000):
    """Run one round to completion and return (value, issue cycle) of each committed load by its ProgOp."""
    first = len(env.core.commit_log)
    for tid, ops in enumerate(programs):
        env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=max_cycles)
    return {id(prog): (value, issue) for _, _, prog, value, issue in env.core.commit_log[first:] if prog.kind == "load"}


def add_thread_events(test, tid, ops, seen):
    for op in ops:
        if op.kind == "load":
            if id(op) not in seen:
                raise AssertionError(f"thread {tid} load of {op.va:#x} never committed")
            test.load(tid, op.va, seen[id(op)][0])
        elif op.kind == "store":
            test.store(tid, op.va, op.data)
        else:
            test.fence(tid)


def report_outcomes(env, label, outcomes, forbidden):
    for outcome, count in sorted(outcomes.items()):
        env.log.info(f"{label}: outcome {outcome} seen {count} times")
    env.log.info(f"{label}: {sum(outcomes.values())} rounds, {len(forbidden)} forbidden by RVWMO")
    for text in forbidden[:5]:
        env.log.error(f"{label}: {text}")


async def message_passing(dut, fenced, seed_offset):
    rounds = 30
    lines = [(LITMUS_PA + 0x40_000 * fenced + 0x200 * r) // 64 + k * 4 for r in range(rounds) for k in range(2)]
    env = litmus_env(dut, seed_offset, lines, max_cycles=rounds * 3000)
    await env.start()
    rng = random.Random(SEED * 100 + seed_offset)
    outcomes = {}
    forbidden = []
    for index in range(rounds):
        x = LITMUS_PA + 0x40_000 * fenced + 0x200 * index
        y = x + 0x100
        initial = {x: env.ref.read(x, 8), y: env.ref.read(y, 8)}
        writer = [ProgOp("store", x, 8, data=litmus_value(index, 1, 0), addr_delay=rng.randint(0, 20),
                         data_delay=rng.randint(0, 20))]
        if fenced:
            writer.append(ProgOp("fence"))
        writer.append(ProgOp("store", y, 8, data=litmus_value(index, 1, 1), addr_delay=rng.randint(0, 20),
                             data_delay=rng.randint(0, 20)))
        reader = []

        # Warm both lines in thread 0 behind a fence, so that no same-address load pair is left unordered
        if rng.random() < 0.5:
            reader += [ProgOp("load", x, 8, delay=0), ProgOp("load", y, 8, delay=0), ProgOp("fence")]

        # Issue the data load early and the flag load late in half the rounds, which exposes reordering
        late = rng.random() < 0.5
        reader.append(ProgOp("load", y, 8, delay=rng.randint(80, 200) if late else rng.randint(0, 40)))
        if fenced:
            reader.append(ProgOp("fence"))
        reader.append(ProgOp("load", x, 8, delay=0 if late else rng.randint(0, 40)))
        seen = await run_round(env, [reader, writer])
        test = Litmus(initial)
        add_thread_events(test, 0, reader, seen)
        add_thread_events(test, 1, writer, seen)
        flag_y = seen[id(reader[-3 if fenced else -2])][0] == litmus_value(index, 1, 1)
        flag_x = seen[id(reader[-1])][0] == litmus_value(index, 1, 0)
        outcome = f"y={'new' if flag_y else 'old'} x={'new' if flag_x else 'old'}"
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        verdict = test.check()
        if verdict:
            forbidden.append(f"round {index}: {outcome}: {verdict}")
    label = f"message passing {'with' if fenced else 'without'} fences"
    report_outcomes(env, label, outcomes, forbidden)
    await env.finish()
    assert not forbidden, f"{label}: {forbidden[0]}"


@cocotb.test()
async def litmus_message_passing(dut):
    """Thread 1 writes data then flag, thread 0 reads flag then data, without fences."""
    await message_passing(dut, fenced=False, seed_offset=31)


@cocotb.test()
async def litmus_message_passing_fenced(dut):
    """Message passing with a FENCE between the stores and between the loads."""
    await message_passing(dut, fenced=True, seed_offset=37)


async def store_buffering(dut, fenced, seed_offset):
    rounds = 30
    lines = [(LITMUS_PA + 0x80_000 + 0x40_000 * fenced + 0x200 * r) // 64 + k * 4
             for r in range(rounds) for k in range(2)]
    env = litmus_env(dut, seed_offset, lines, max_cycles=rounds * 3000)
    await env.start()
    rng = random.Random(SEED * 100 + seed_offset)
    outcomes = {}
    forbidden = []
    for index in range(rounds):
        x = LITMUS_PA + 0x80_000 + 0x40_000 * fenced + 0x200 * index
        y = x + 0x100
        initial = {x: env.ref.read(x, 8), y: env.ref.read(y, 8)}
        programs = []
        for tid, (mine, other) in enumerate(((x, y), (y, x))):
            ops = [ProgOp("store", mine, 8, data=litmus_value(index, tid, 0), addr_delay=rng.randint(0, 10),
                          data_delay=rng.randint(0, 10))]
            if fenced:
                ops.append(ProgOp("fence"))
            ops.append(ProgOp("load", other, 8, delay=rng.randint(0, 10)))
            programs.append(ops)
        seen = await run_round(env, programs)
        test = Litmus(initial)
        for tid in range(2):
            add_thread_events(test, tid, programs[tid], seen)
        saw = [seen[id(programs[tid][-1])][0] for tid in range(2)]
        outcome = " ".join(f"t{tid}={'new' if saw[tid] == litmus_value(index, 1 - tid, 0) else 'old'}"
                           for tid in range(2))
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        verdict = test.check()
        if verdict:
            forbidden.append(f"round {index}: {outcome}: {verdict}")
    label = f"store buffering {'with' if fenced else 'without'} fences"
    report_outcomes(env, label, outcomes, forbidden)
    await env.finish()
    assert not forbidden, f"{label}: {forbidden[0]}"


@cocotb.test()
async def litmus_store_buffering(dut):
    """Each thread stores its own flag and loads the other's, without fences."""
    await store_buffering(dut, fenced=False, seed_offset=41)


@cocotb.test()
async def litmus_store_buffering_fenced(dut):
    """Store buffering with a FENCE between each thread's store and load."""
    await store_buffering(dut, fenced=True, seed_offset=43)


async def ext_writes(env, line, patches, rng, window):
    """Issue the second requester's writes of one word at random times in the round."""
    for patch in patches:
        await env.wait_cycles(rng.randint(1, window))
        env.l2.ext_store(line, patch)


def word_patch(offset, value):
    return {offset + i: (value >> (8 * i)) & 0xFF for i in range(8)}


async def same_address_rounds(dut):
    """Thread 0 reads one word seven times while thread 1 and the L2's second requester write it.

    Return the rounds that RVWMO forbids and the loads that read a value older than a write
    performed before they issued.
    """
    rounds = 25
    base = LITMUS_PA + 0x10_0000
    lines = [(base + 0x200 * r) // 64 for r in range(rounds)]
    env = litmus_env(dut, 47, lines, max_cycles=rounds * 4000)
    await env.start()
    rng = random.Random(SEED * 100 + 47)
    outcomes = {}
    forbidden = []
    stale = []
    for index in range(rounds):
        x = base + 0x200 * index
        initial = {x: env.ref.read(x, 8)}
        reader = [ProgOp("load", x, 8, delay=0)]
        reader += [ProgOp("load", x, 8, delay=rng.randint(0, 60)) for _ in range(6)]
        programs = [reader]
        if env.threads > 1:
            writer = [ProgOp("store", x, 8, data=litmus_value(index, 1, step), addr_delay=rng.randint(0, 30),
                             data_delay=rng.randint(0, 30)) for step in range(3)]
            programs.append(writer)
        values = [litmus_value(index, 2, step) for step in range(3)]
        first_write = len(env.l2.writes)
        writes = cocotb.start_soon(ext_writes(env, x // 64, [word_patch(x % 64, v) for v in values], rng, 25))
        seen = await run_round(env, programs)
        await writes
        for _ in range(2000):
            done = {int.from_bytes(bytes(data[x % 64:x % 64 + 8]), "little")
                    for _, line, data, source in env.l2.writes[first_write:] if source == "ext" and line == x // 64}
            if all(v in done for v in values):
                break
            await env.wait_cycles(1)
        test = Litmus(initial)
        add_thread_events(test, 0, reader, seen)
        if env.threads > 1:
            add_thread_events(test, 1, writer, seen)

        # Take the second requester's writes in the order the L2 performed them
        test.order_hart("l2")
        performed = []
        for _, line, data, source in env.l2.writes[first_write:]:
            value = int.from_bytes(bytes(data[x % 64:x % 64 + 8]), "little")
            if source == "ext" and line == x // 64 and value in values and value not in performed:
                performed.append(value)
        if len(performed) != len(values):
            raise AssertionError(f"round {index}: second requester performed {len(performed)} of {len(values)} writes")
        for value in performed:
            test.store("l2", x, value)

        # Flag loads that issued after a second-requester write and still read an older value
        performed_at = {}
        for cycle, line, data, source in env.l2.writes[first_write:]:
            value = int.from_bytes(bytes(data[x % 64:x % 64 + 8]), "little")
            if source == "ext" and line == x // 64 and value in values:
                performed_at.setdefault(value, cycle)
        for position, op in enumerate(reader):
            value, issue = seen[id(op)]
            for rank, written in enumerate(performed):
                older = [initial[x]] + performed[:rank]
                if issue >= performed_at[written] + 2 and value in older:
                    stale.append(f"round {index} load {position} issued at cycle {issue} read {value:#x}, "
                                 f"{written:#x} was written at cycle {performed_at[written]}")
                    break
        order = [seen[id(op)][0] for op in reader]
        names = {initial[x]: "init"}
        names.update({litmus_value(index, 1, s): f"t1.{s}" for s in range(3)})
        names.update({litmus_value(index, 2, s): f"l2.{s}" for s in range(3)})
        outcome = " ".join(names.get(v, hex(v)) for v in order)
        verdict = test.check()
        outcomes["forbidden" if verdict else "allowed"] = outcomes.get("forbidden" if verdict else "allowed", 0) + 1
        if verdict:
            written = " ".join(names[v] for v in performed)
            forbidden.append(f"round {index}: loads saw {outcome}, second requester wrote {written}: {verdict}")
        env.log.info(f"round {index}: loads in program order saw {outcome}{' (forbidden)' if verdict else ''}")
    report_outcomes(env, "same-address loads", outcomes, forbidden)
    env.log.info(f"same-address loads: {len(stale)} loads read a value older than a write done before their issue")
    for text in stale[:10]:
        env.log.error(text)
    await env.finish()
    return forbidden, stale


@cocotb.test()
async def litmus_same_address_loads(dut):
    """Same-address loads of one thread keep coherence order while the line is written by the second
    requester and, on the two-thread build, by the other thread's drains."""
    forbidden, _ = await same_address_rounds(dut)
    assert not forbidden, f"same-address load-load order broken: {forbidden[0]}"


@cocotb.test()
async def same_address_loads_current(dut):
    """No load returns a value older than a write the second requester performed before the load issued."""
    _, stale = await same_address_rounds(dut)
    assert not stale, stale[0]


# Register port

REG_CTRL = 0x004
REG_STATUS = 0x008
REG_SSBD = 0x00C
REG_CLEAR_INTERVAL = 0x010
REG_CTX_FLUSH = 0x014
REG_ERR_ADDR_HI = 0x020
REG_PART = {(0, "lq"): 0x040, (0, "sq"): 0x044, (0, "mshr"): 0x048,
            (1, "lq"): 0x050, (1, "sq"): 0x054, (1, "mshr"): 0x058}
REG_COUNTERS = 0x100
COUNTER_STRIDE = 0x100
COUNTER_EVENTS = 20
POOL_SIZE = {"lq": LQ_DEPTH, "sq": SQ_DEPTH, "mshr": MSHR_COUNT}


def part_word(floor, cap):
    return (floor & 0x7F) | ((cap & 0x7F) << 16)


def reset_partition():
    """Floor and cap of every (thread, pool) after reset."""
    return {(t, "lq"): (8, LQ_DEPTH) for t in range(2)} | {(t, "sq"): (8, SQ_DEPTH - 8) for t in range(2)} | \
        {(t, "mshr"): (2, MSHR_COUNT) for t in range(2)}


def partition_legal(config, threads):
    """Apply the partition rules of the register description to a full configuration."""
    for pool, size in POOL_SIZE.items():
        floors = 0
        for tid in range(threads):
            floor, cap = config[(tid, pool)]
            if floor > cap or cap > size or (pool == "sq" and floor > SQ_DEPTH - 8):
                return False
            floors += floor
        if floors > size:
            return False
    return True


def register_expectations(threads):
    expected = {REG_ID: ID_VALUE, REG_CTRL: 0, REG_STATUS: 0, REG_SSBD: 0, REG_CLEAR_INTERVAL: 50000,
                REG_ERR_STATUS: 0, REG_ERR_ADDR_LO: 0, REG_ERR_ADDR_HI: 0, REG_IRQ_ENABLE: 0}
    for (tid, pool), (floor, cap) in reset_partition().items():
        if tid < threads:
            expected[REG_PART[(tid, pool)]] = part_word(floor, cap)
    for tid in range(threads):
        for word in range(2 * COUNTER_EVENTS):
            expected[REG_COUNTERS + COUNTER_STRIDE * tid + 4 * word] = 0
    return expected


@cocotb.test()
async def registers_reset(dut):
    """Every register of the map reads its reset value, and unknown addresses read zero with an error."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, max_cycles=6000)
    bare_setup(env)
    await env.start()
    failures = []
    for address, value in register_expectations(env.threads).items():
        data, error = await env.apb(address)
        if data != value or error:
            failures.append(f"{address:#05x}: read {data:#x} error {error}, expected {value:#x}")
    env.log.info(f"read {len(register_expectations(env.threads))} registers after reset")
    for address in (0x028, 0x03C, 0x04C, 0x05C, 0x060, 0x1A0, 0x300, 0xFFC):
        data, error = await env.apb(address)
        if data != 0 or not error:
            failures.append(f"unknown {address:#05x}: read {data:#x} error {error}, expected 0 with PSLVERR")
    if int(dut.err_irq.value):
        failures.append("err_irq high after reset")
    for text in failures:
        env.log.error(text)
    await env.finish(check_memory=False)
    assert not failures, failures[0]


@cocotb.test()
async def registers_refused(dut):
    """Refused writes raise PSLVERR and keep the register; legal writes take effect."""
    env = TopEnv(dut, threads=THREADS, seed=SEED, max_cycles=8000)
    bare_setup(env)
    await env.start()
    failures = []

    async def write(address, value, accept, keep=None):
        before, _ = await env.apb(address)
        _, error = await env.apb(address, value)
        after, _ = await env.apb(address)
        want = (keep if keep is not None else value) if accept else before
        if error == accept or after != want:
            failures.append(f"write {value:#x} to {address:#05x}: PSLVERR {error}, reads {after:#x}, "
                            f"expected {'accept' if accept else 'refuse'} and {want:#x}")

    # Refuse writes to read-only and unknown registers
    for address in (REG_ID, REG_STATUS, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_COUNTERS, REG_COUNTERS + 4):
        await write(address, 0x5555_AAAA, accept=False)
    for address in (0x028, 0x04C, 0x300):
        _, error = await env.apb(address, 0x1234)
        if not error:
            failures.append(f"write to unknown {address:#05x} without PSLVERR")

    # Take legal writes of the control registers
    await write(REG_CLEAR_INTERVAL, 1234, accept=True)
    await write(REG_CLEAR_INTERVAL, 0, accept=True)
    await write(REG_CLEAR_INTERVAL, 50000, accept=True)
    await write(REG_SSBD, 0x0B, accept=True)
    await write(REG_SSBD, 0, accept=True)
    await write(REG_IRQ_ENABLE, 1, accept=True)
    ctrl, _ = await env.apb(REG_CTRL)
    if ctrl & 1 != 1:
        failures.append(f"CTRL bit 0 reads {ctrl & 1} with IRQ_ENABLE set")
    await write(REG_CTRL, 0, accept=True)
    enable, _ = await env.apb(REG_IRQ_ENABLE)
    if enable & 1:
        failures.append("IRQ_ENABLE bit 0 still set after CTRL bit 0 was cleared")
    await write(REG_ERR_STATUS, 1, accept=True, keep=0)

    # Refuse partition writes that break a rule, and take those on the boundary
    cases = [((0, "lq"), (20, 10)), ((0, "lq"), (8, LQ_DEPTH + 1)), ((0, "sq"), (8, SQ_DEPTH + 1)),
             ((0, "mshr"), (2, MSHR_COUNT + 1)), ((0, "mshr"), (5, 4)), ((0, "sq"), (SQ_DEPTH - 7, SQ_DEPTH - 7)),
             ((0, "sq"), (SQ_DEPTH - 16, SQ_DEPTH - 8)), ((0, "lq"), (LQ_DEPTH - 8, LQ_DEPTH))]
    if env.threads > 1:
        cases += [((0, "lq"), (LQ_DEPTH - 7, LQ_DEPTH)), ((1, "mshr"), (MSHR_COUNT - 1, MSHR_COUNT)),
                  ((1, "sq"), (SQ_DEPTH - 15, SQ_DEPTH - 8)), ((1, "lq"), (8, LQ_DEPTH))]
    refused = 0
    for key, value in cases:
        config = reset_partition()
        config[key] = value
        legal = partition_legal(config, env.threads)
        await write(REG_PART[key], part_word(*value), accept=legal)
        refused += not legal
        env.log.info(f"partition {key} floor {value[0]} cap {value[1]}: {'accepted' if legal else 'refused'}")
        if legal:
            await write(REG_PART[key], part_word(*reset_partition()[key]), accept=True)
    assert refused >= 6, "fewer refused partition cases than planned"

    # Take legal partition writes and restore
    config = reset_partition()
    legal_writes = [((0, "lq"), (16, LQ_DEPTH - 8)), ((0, "sq"), (SQ_DEPTH - 24, SQ_DEPTH - 8)), ((0, "mshr"), (4, 8))]
    for key, value in legal_writes:
        config[key] = value
        assert partition_legal(config, env.threads)
        await write(REG_PART[key], part_word(*value), accept=True)
    for key, value in reset_partition().items():
        if key[0] < env.threads:
            await write(REG_PART[key], part_word(*value), accept=True)
    for text in failures:
        env.log.error(text)

    # Check the pools still serve traffic under the restored partition
    await run_program(env, [[ProgOp("store", PRIVATE_PA[0] + 8, 8, data=0x77), ProgOp("load", PRIVATE_PA[0] + 8, 8)]],
                      max_cycles=3000)
    assert not failures, failures[0]


@cocotb.test()
async def sticky_store_error(dut):
    """An errored ownership fill sets the sticky store error with its thread and line; err_irq follows IRQ_ENABLE."""
    tid = 1 if THREADS > 1 else 0
    bad = 0x12_3456_7000
    bad_line = bad // 64
    l2_cfg = L2Config(seed=SEED, error_lines={bad_line, bad_line + 1})
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, max_cycles=12000)
    bare_setup(env)
    await env.start()
    failures = []

    def expect(name, seen, want):
        env.log.info(f"{name}: {seen:#x}")
        if seen != want:
            failures.append(f"{name} {seen:#x}, expected {want:#x}")

    async def store_and_drain(address, value):
        env.core.load_program(tid, [ProgOp("store", address, 8, data=value),
                                     ProgOp("store", PRIVATE_PA[tid], 8, data=value)])
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
        await env.wait_cycles(50)
        for offset in range(8):
            env.ref.mem.pop(address + offset, None)
            env.ref.history.pop(address + offset, None)

    # Raise a store error with the interrupt disabled
    await store_and_drain(bad + 0x18, 0x1111)
    status, _ = await env.apb(REG_ERR_STATUS)
    expect("ERR_STATUS", status, 1 | (tid << 1))
    low, _ = await env.apb(REG_ERR_ADDR_LO)
    expect("ERR_ADDR_LO", low, bad & 0xFFFF_FFC0)
    high, _ = await env.apb(REG_ERR_ADDR_HI)
    expect("ERR_ADDR_HI", high, bad >> 32)
    expect("err_irq, interrupt disabled", int(dut.err_irq.value), 0)

    # Follow IRQ_ENABLE and its CTRL alias
    await env.apb(REG_IRQ_ENABLE, 1)
    await env.wait_cycles(2)
    expect("err_irq, IRQ_ENABLE set", int(dut.err_irq.value), 1)
    await env.apb(REG_CTRL, 0)
    await env.wait_cycles(2)
    expect("err_irq, CTRL bit 0 cleared", int(dut.err_irq.value), 0)
    await env.apb(REG_CTRL, 1)
    await env.wait_cycles(2)
    expect("err_irq, CTRL bit 0 set", int(dut.err_irq.value), 1)

    # Keep the error across a second one, then clear it by writing one
    await store_and_drain(bad + 0x40, 0x2222)
    status, _ = await env.apb(REG_ERR_STATUS)
    expect("ERR_STATUS after a second error", status & 1, 1)
    await env.apb(REG_ERR_STATUS, 1)
    await env.wait_cycles(2)
    status, _ = await env.apb(REG_ERR_STATUS)
    expect("ERR_STATUS after clear", status & 1, 0)
    expect("err_irq after clear", int(dut.err_irq.value), 0)

    # Set it again from a good state
    await store_and_drain(bad + 0x8, 0x3333)
    status, _ = await env.apb(REG_ERR_STATUS)
    expect("ERR_STATUS after a third error", status & 1, 1)
    expect("err_irq after a third error", int(dut.err_irq.value), 1)
    await env.apb(REG_ERR_STATUS, 1)
    for text in failures:
        env.log.error(text)
    await env.finish()
    assert not failures, failures[0]


# Sharing between threads

def adversary_program(rng, count, base=ADVERSARY_PA, loads_per_store=(2, 6)):
    """Loads to lines never used before, behind stores whose addresses come late."""
    ops = []
    line = 0
    while len(ops) < count:
        ops.append(ProgOp("store", base + 64 * rng.randrange(1 << 14) + 8 * rng.randrange(8), 8,
                          data=rng.getrandbits(64), addr_delay=rng.randint(80, 200), data_delay=rng.randint(0, 20)))
        for _ in range(rng.randint(*loads_per_store)):
            line += 1
            ops.append(ProgOp("load", base + 0x100_0000 + 64 * line, 8, delay=rng.randint(0, 6)))
    return ops


def victim_program(rng, count, base):
    ops = []
    for index in range(count):
        address = base + 64 * rng.randrange(16) + 8 * rng.randrange(8)
        roll = rng.random()
        if roll < 0.55:
            ops.append(ProgOp("load", address, 8, delay=rng.randint(0, 3)))
        elif roll < 0.97:
            ops.append(ProgOp("store", address, 8, data=rng.getrandbits(64), addr_delay=rng.randint(0, 3),
                              data_delay=rng.randint(0, 3)))
        else:
            ops.append(ProgOp("fence"))
    return ops


class FloorMonitor:
    """Measure, per thread and pool, how long a thread below its floor waits for a dispatch credit."""

    def __init__(self, env):
        self.env = env
        self.floor = {key: value[0] for key, value in reset_partition().items()}
        self.waiting = {}
        self.worst = {}
        self.measured = {}
        self.committed_stores = [0, 0]
        self.log_position = 0
        self.long_waits = []
        self.running = True

    def set_floor(self, key, floor):
        self.floor[key] = floor

    def held(self, tid, pool):
        window = self.env.core.inflight[tid]
        if pool == "lq":
            return sum(s.lq_idx is not None for s in window)
        return sum(s.sq_idx is not None for s in window) + min(8, self.committed_stores[tid])

    async def run(self):
        dut = self.env.dut
        core = self.env.core
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.env.in_reset:
                continue
            for _, tid, prog, *_ in core.commit_log[self.log_position:]:
                if prog.kind == "store":
                    self.committed_stores[tid] += 1
                elif prog.kind == "fence":
                    self.committed_stores[tid] = 0
            self.log_position = len(core.commit_log)
            ld_credit = int(dut.s_disp_ld_credit.value)
            st_credit = int(dut.s_disp_st_credit.value)
            for tid in range(self.env.threads):
                program = core.programs[tid]
                index = core.prog_index[tid]
                if index >= len(program) or core.hold_dispatch[tid] or len(core.inflight[tid]) >= core.cfg.max_inflight:
                    self._stop(tid, None)
                    continue
                pool = "lq" if program[index].kind == "load" else "sq"
                credit = bits(ld_credit, tid, 2) if pool == "lq" else (st_credit >> tid) & 1
                key = (tid, pool)
                other = (tid, "sq" if pool == "lq" else "lq")
                self._stop(tid, other)
                if credit:
                    self._stop(tid, key)
                elif key in self.waiting:
                    self.waiting[key] += 1
                    if self.waiting[key] == 65:
                        self.long_waits.append(
                            f"cycle {self.env.cycle}: thread {tid} waited 65 cycles for an {pool.upper()} credit, "
                            f"holding {self.held(tid, pool)} below floor {self.floor[key]}, other thread holds "
                            f"{self.held(1 - tid, pool)}, partition {self.floor}")
                elif self.held(tid, pool) < self.floor[key]:
                    self.waiting[key] = 1

    def _stop(self, tid, key):
        keys = [key] if key is not None else [(tid, "lq"), (tid, "sq")]
        for item in keys:
            wait = self.waiting.pop(item, None)
            if wait is not None:
                self.worst[item] = max(self.worst.get(item, 0), wait)
                self.measured[item] = self.measured.get(item, 0) + 1


async def apply_partition(env, current, target, failures, monitor):
    """Write a new partition, lowering floors first so that every intermediate state is legal."""
    writes = 0
    refused = 0
    for key in sorted(target, key=lambda k: target[k][0] - current[k][0]):
        if target[key] == current[key]:
            continue
        trial = dict(current)
        trial[key] = target[key]
        legal = partition_legal(trial, 2)
        _, error = await env.apb(REG_PART[key], part_word(*target[key]))
        writes += 1
        if error == legal:
            failures.append(f"cycle {env.cycle}: write {key} {target[key]} PSLVERR {error}, legal {legal}")
        if legal:
            current = trial
            monitor.set_floor(key, target[key][0])
        else:
            refused += 1
    return current, writes, refused


@cocotb.test()
async def partition_floor_latency(dut):
    """Floors and caps change while thread 1 floods misses and late stores; a thread below its floor
    must get a dispatch credit within 64 cycles."""
    assert THREADS == 2, "needs the two-thread build"
    l2_cfg = L2Config(seed=SEED, latency=(30, 60), req_ready=0.9, rsp_gap=0.1)
    core_cfg = CoreConfig(seed=SEED + 53, operand_delay=(0, 3), max_inflight=128)
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=40000, stall_limit=4000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 53)
    victim_base = PRIVATE_PA[0] + 0x2000
    env.core.load_program(0, [ProgOp("load", victim_base + 64 * line, 8) for line in range(16)])
    env.core.append_fences()
    await env.run_until_done(max_cycles=3000)
    monitor = FloorMonitor(env)
    cocotb.start_soon(monitor.run())
    env.core.load_program(1, adversary_program(rng, 3000))
    env.core.load_program(0, victim_program(rng, 1500, victim_base))
    configs = [
        reset_partition(),
        reset_partition() | {(0, "lq"): (32, LQ_DEPTH), (0, "sq"): (24, SQ_DEPTH - 8), (0, "mshr"): (8, MSHR_COUNT)},
        reset_partition() | {(1, "lq"): (0, 16), (1, "sq"): (0, 8), (1, "mshr"): (0, 4)},
        reset_partition() | {(0, "lq"): (LQ_DEPTH - 8, LQ_DEPTH), (0, "sq"): (SQ_DEPTH - 8, SQ_DEPTH - 8),
                             (0, "mshr"): (MSHR_COUNT - 2, MSHR_COUNT)},
        reset_partition() | {(0, "lq"): (8, 24), (1, "lq"): (48, LQ_DEPTH), (1, "sq"): (24, SQ_DEPTH - 8),
                             (1, "mshr"): (8, MSHR_COUNT)},
        reset_partition() | {(0, "lq"): (16, 16), (1, "lq"): (16, 48), (0, "sq"): (4, 12), (1, "sq"): (4, 36)},
    ]
    current = reset_partition()
    failures = []
    writes = 0
    refusals = 0
    illegal = 0
    step = 0
    while not env.core.thread_done(0):
        await env.wait_cycles(rng.randint(150, 350))
        if env.core.thread_done(0):
            break
        target = configs[(step * 5 + 1) % len(configs)] if step % 2 == 0 else rng.choice(configs)
        step += 1

        current, count, refused = await apply_partition(env, current, target, failures, monitor)
        writes += count
        refusals += refused

        # Try one illegal write under traffic and check the register kept its value
        bad_key = (rng.randrange(2), rng.choice(("lq", "sq", "mshr")))
        bad = (current[bad_key][0], POOL_SIZE[bad_key[1]] + 1)
        _, error = await env.apb(REG_PART[bad_key], part_word(*bad))
        illegal += 1
        value, _ = await env.apb(REG_PART[bad_key])
        if not error or value != part_word(*current[bad_key]):
            failures.append(f"cycle {env.cycle}: illegal write {bad_key} {bad} PSLVERR {error}, reads {value:#x}")
        status, _ = await env.apb(REG_STATUS)
        env.log.info(f"cycle {env.cycle}: partition step {step}, STATUS {status:#x}, "
                     f"thread 0 {env.core.prog_index[0]} ops, thread 1 {env.core.prog_index[1]} ops, "
                     f"worst wait so far {monitor.worst}")
    monitor.running = False
    for text in monitor.long_waits[:5]:
        env.log.error(text)
    adversary_ops = env.core.prog_index[1]
    env.core.programs[1] = env.core.programs[1][:adversary_ops]
    env.core.append_fences()
    await env.run_until_done(max_cycles=20000)
    env.log.info(f"adversary dispatched {adversary_ops} ops while the victim ran")
    for key in sorted(monitor.measured):
        env.log.info(f"floor wait thread {key[0]} {key[1].upper()}: {monitor.measured[key]} waits below the floor, "
                     f"worst {monitor.worst[key]} cycles")
    env.log.info(f"{writes} legal partition writes ({refusals} refused), {illegal} illegal cap writes refused, "
                 f"replays {env.core.stats['replays']}")
    for key, worst in monitor.worst.items():
        if worst > 64:
            failures.append(f"thread {key[0]} below its {key[1].upper()} floor waited {worst} cycles for a credit")
    await apply_partition(env, current, reset_partition(), failures, monitor)
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert monitor.measured, "no thread was ever below its floor with a dispatch waiting"
    assert not failures, failures[0]


@cocotb.test()
async def partition_floor_raise(dut):
    """Thread 0 has no floor while thread 1 fills the LQ or SQ, then its floor is raised to 8 with a
    dispatch waiting; it must get a credit within 64 cycles."""
    assert THREADS == 2, "needs the two-thread build"
    l2_cfg = L2Config(seed=SEED, latency=(30, 60))
    core_cfg = CoreConfig(seed=SEED + 61, operand_delay=(0, 3), max_inflight=128)
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=40000, stall_limit=4000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 61)
    failures = []
    monitor = FloorMonitor(env)
    cocotb.start_soon(monitor.run())
    open_floor = reset_partition() | {(0, "lq"): (0, LQ_DEPTH), (0, "sq"): (0, SQ_DEPTH - 8), (1, "sq"): (8, SQ_DEPTH)}
    raised = open_floor | {(0, "lq"): (8, LQ_DEPTH), (0, "sq"): (8, SQ_DEPTH - 8)}
    current = reset_partition()
    for trial, pool in enumerate(("lq", "sq", "lq", "sq")):
        current, _, _ = await apply_partition(env, current, open_floor, failures, monitor)

        # Let thread 1 fill the pool while thread 0 holds its dispatches back
        env.core.hold_dispatch[0] = True
        mix = (2, 6) if pool == "lq" else (0, 1)
        env.core.load_program(1, adversary_program(rng, 600, base=ADVERSARY_PA + trial * 0x40_0000,
                                                   loads_per_store=mix))
        first = ProgOp("load", PRIVATE_PA[0] + 8 * trial, 8) if pool == "lq" else \
            ProgOp("store", PRIVATE_PA[0] + 8 * trial, 8, data=trial)
        env.core.load_program(0, [first] + victim_program(rng, 60, PRIVATE_PA[0] + 0x1000))
        await env.wait_cycles(400)
        held = [monitor.held(1, name) for name in ("lq", "sq")]
        env.log.info(f"cycle {env.cycle}: trial {trial}, thread 1 holds {held[0]} LQ and {held[1]} SQ entries")
        before = dict(monitor.worst)
        env.core.hold_dispatch[0] = False
        current, _, _ = await apply_partition(env, current, raised, failures, monitor)
        await run_thread(env, 0, 5000)
        key = (0, pool)
        env.log.info(f"trial {trial}: thread 0 worst wait for an {pool.upper()} credit "
                     f"{monitor.worst.get(key, 0)} cycles (before the trial {before.get(key, 0)})")
        env.core.programs[1] = env.core.programs[1][:env.core.prog_index[1]]
        env.core.append_fences()
        await env.run_until_done(max_cycles=20000)
    monitor.running = False
    for text in monitor.long_waits[:5]:
        env.log.error(text)
    for key in sorted(monitor.measured):
        env.log.info(f"floor wait thread {key[0]} {key[1].upper()}: {monitor.measured[key]} waits below the floor, "
                     f"worst {monitor.worst[key]} cycles")
    await apply_partition(env, current, reset_partition(), failures, monitor)
    await env.finish()
    for key, worst in monitor.worst.items():
        if worst > 64:
            failures.append(f"thread {key[0]} below its {key[1].upper()} floor waited {worst} cycles for a credit")
    assert monitor.measured.get((0, "lq")) and monitor.measured.get((0, "sq")), "a trial measured no floor wait"
    assert not failures, failures[0]


async def run_thread(env, tid, max_cycles):
    limit = env.cycle + max_cycles
    while not env.core.thread_done(tid):
        await env.wait_cycles(1)
        if env.cycle - env.last_progress > env.stall_limit or env.cycle >= limit:
            env.dump_state()
            raise AssertionError(f"thread {tid} did not finish")


async def victim_stream(env, base, rng, count):
    """Run an L1-resident load stream on thread 0 and return loads completed per cycle."""
    ops = [ProgOp("load", base + 64 * rng.randrange(16) + 8 * rng.randrange(8), 8, delay=0) for _ in range(count)]
    first = len(env.core.commit_log)
    start = env.cycle
    env.core.load_program(0, ops)
    await run_thread(env, 0, 20000)
    commits = [cycle for cycle, tid, prog, *_ in env.core.commit_log[first:] if tid == 0 and prog.kind == "load"]
    assert len(commits) == count
    return count / (commits[-1] - start)


async def victim_corun(dut, adversary_lq_cap=None):
    """Return thread 0's load throughput alone and beside thread 1 flooding misses and late stores."""
    assert THREADS == 2, "needs the two-thread build"
    l2_cfg = L2Config(seed=SEED, latency=(20, 40))
    core_cfg = CoreConfig(seed=SEED + 59, operand_delay=(0, 0), max_inflight=128)
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=60000, stall_limit=4000)
    bare_setup(env)
    await env.start()
    if adversary_lq_cap is not None:
        _, error = await env.apb(REG_PART[(1, "lq")], part_word(8, adversary_lq_cap))
        assert not error, "adversary LQ cap refused"
    rng = random.Random(SEED * 100 + 59)
    base = PRIVATE_PA[0] + 0x4000
    env.core.load_program(0, [ProgOp("load", base + 64 * line, 8) for line in range(16)])
    env.core.append_fences()
    await env.run_until_done(max_cycles=3000)
    solo = await victim_stream(env, base, rng, 1500)
    env.log.info(f"victim alone: {solo:.3f} loads per cycle")

    # Start the adversary and let it fill the queues first
    env.core.load_program(1, adversary_program(rng, 6000))
    await env.wait_cycles(400)
    held = sum(s.lq_idx is not None for s in env.core.inflight[1])
    env.log.info(f"cycle {env.cycle}: adversary holds {held} LQ entries, "
                 f"{sum(s.sq_idx is not None for s in env.core.inflight[1])} SQ entries")
    shared = await victim_stream(env, base, rng, 1500)
    adversary_ops = env.core.prog_index[1]
    env.core.programs[1] = env.core.programs[1][:env.core.prog_index[1]]
    env.core.append_fences()
    await env.run_until_done(max_cycles=30000)
    ratio = shared / solo
    env.log.info(f"victim throughput: alone {solo:.3f}, beside the adversary {shared:.3f} loads per cycle, "
                 f"ratio {ratio:.2f} (adversary dispatched {adversary_ops} ops, LQ cap {adversary_lq_cap})")
    await env.finish()
    return ratio


@cocotb.test()
async def victim_throughput(dut):
    """Thread 0 keeps at least 40% of its solo load throughput beside an adversary on reset partitions."""
    ratio = await victim_corun(dut)
    assert ratio >= 0.4, f"victim kept {ratio:.2f} of its solo load throughput, below 0.4"


@cocotb.test()
async def victim_throughput_capped(dut):
    """The same with the adversary's LQ cap at LQ_DEPTH - 8, so it can never reach the victim's floor reserve."""
    ratio = await victim_corun(dut, adversary_lq_cap=LQ_DEPTH - 8)
    assert ratio >= 0.4, f"victim kept {ratio:.2f} of its solo load throughput, below 0.4"
