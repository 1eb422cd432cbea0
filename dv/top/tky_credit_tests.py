# Top-level tests of MSHR credits, lone slot-1 dispatch, reclaim requests and load counters

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tky_directed_tests import MshrWatch
from tky_l2_model import L2Config
from tky_ref_model import EVT_LOAD_DONE, EVT_LOAD_MISS, FAULT_NONE
from tky_order_tests import dependent_loop
from tky_spec_tests import lap_env, run_ops, warm_lines
from tky_top_env import CoreConfig, ProgOp, TopEnv, bits
from tky_top_shared_tests import floor_bound_assertion, flush_l1_bounded, read_counter
from tky_top_tests import (LQ_DEPTH, MSHR_COUNT, PRIVATE_PA, REG_PART, SEED, THREADS, FloorMonitor, apply_partition,
                           bare_setup, part_word, reset_partition)

CREDIT_PA = 0x9400_0000
THREAD_STRIDE = 0x10_0000
ROUND_STRIDE = 0x1_0000
LQ_IDX_W = 6

# Loads of the dependent stride loop of the LOAD_DONE test
LAUNCH_LOADS = 240

# Rounds of the reclaim test with flushes
FLUSH_ROUNDS = 39

# Issue delay of the loads held without a base register
HELD_ISSUE = 200

# Bounds of the interface guide
OLDEST_LOAD_BOUND = 256
FLOOR_BOUND = 64


class OldestLoadWatch:
    """Fail the run when a thread's oldest issued load has no result 256 cycles after the L2 last owed
    anything, and when a thread has more read requests outstanding than its MSHR cap."""

    def __init__(self, env):
        self.env = env
        self.watched = [None] * env.threads
        self.waited = [0] * env.threads
        self.worst = [0] * env.threads
        self.cap = None
        self.most = 0
        self.running = True

    def l2_owes(self):
        l2 = self.env.l2
        return bool(l2.pending or l2.responses or l2.rsp_current is not None or l2.wb_pending)

    def oldest_load(self, tid):
        for slot in self.env.core.inflight[tid]:
            if slot.prog.kind == "load" and not slot.wrong_path:
                return slot
        return None

    def sample(self):
        env = self.env
        owes = self.l2_owes()
        for tid in range(env.threads):
            slot = self.oldest_load(tid)
            if slot is not self.watched[tid]:
                self.watched[tid] = slot
                self.waited[tid] = 0
            if slot is None or slot.issue_cycle is None or slot.result is not None or owes:
                self.waited[tid] = 0
                continue
            self.waited[tid] += 1
            self.worst[tid] = max(self.worst[tid], self.waited[tid])
            if self.waited[tid] == OLDEST_LOAD_BOUND + 1:
                env.error(f"thread {tid} load of {slot.prog.va:#x} (ROB {slot.rob}, issued in cycle "
                          f"{slot.issue_cycle}) has no result {OLDEST_LOAD_BOUND} cycles after the L2 last owed "
                          "a response")

        # Each outstanding read or upgrade holds an MSHR of the one thread that runs
        outstanding = len(env.l2.pending) + len(env.l2.grants)
        self.most = max(self.most, outstanding)
        if self.cap is not None and outstanding > self.cap:
            env.error(f"{outstanding} reads outstanding, thread 0 MSHR cap {self.cap}")

    async def run(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not self.env.in_reset:
                self.sample()


async def write_part(env, tid, pool, floor, cap):
    _, error = await env.apb(REG_PART[(tid, pool)], part_word(floor, cap))
    assert not error, f"thread {tid} {pool.upper()} partition ({floor}, {cap}) refused"


def fresh_line(tid, round_index, line):
    """A line of its own page, never touched by another round."""
    return CREDIT_PA + THREAD_STRIDE * tid + ROUND_STRIDE * round_index + 0x1040 * line


# MSHR credits

@cocotb.test()
async def mshr_cap_one_miss_retry(dut):
    """With thread 0's MSHR cap at 1, four loads to three missing lines all complete, and with cap 2 twelve
    loads to twelve lines do; the oldest load gets its result within 256 cycles of the L2's last response."""
    l2_cfg = L2Config(seed=SEED + 301, latency=(20, 20))
    core_cfg = CoreConfig(seed=SEED + 301, operand_delay=(1, 5))
    env = TopEnv(dut, threads=THREADS, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=30000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 301)
    watch = OldestLoadWatch(env)
    cocotb.start_soon(watch.run())

    # Cap 1: loads A, B, A+4 and C, three lines not in the L1
    await write_part(env, 0, "mshr", 1, 1)
    watch.cap = 1
    for round_index in range(4):
        a, b, c = (fresh_line(0, round_index, line) for line in range(3))
        ops = [ProgOp("load", a, 8, delay=rng.randint(1, 5), pc=0x9000),
               ProgOp("load", b, 4, delay=rng.randint(1, 5), pc=0x9004),
               ProgOp("load", a + 4, 1, delay=rng.randint(1, 5), pc=0x9008),
               ProgOp("load", c, 4, delay=rng.randint(1, 5), pc=0x900C)]
        env.log.info(f"cycle {env.cycle}: cap 1, round {round_index}, loads to lines {a:#x}, {b:#x}, {c:#x}")
        await run_ops(env, 0, ops, max_cycles=3000)
        env.log.info(f"cycle {env.cycle}: round done, longest wait of the oldest load {watch.worst[0]} cycles")

    # Cap 2: twelve loads to twelve lines
    await write_part(env, 0, "mshr", 1, 2)
    watch.cap = 2
    for round_index in range(4, 10):
        ops = [ProgOp("load", fresh_line(0, round_index, line) + rng.randrange(0, 64, 4), rng.choice((1, 2, 4)),
                      delay=rng.randint(1, 5), pc=0x9100 + 4 * line) for line in range(12)]
        env.log.info(f"cycle {env.cycle}: cap 2, round {round_index}, twelve loads to twelve lines")
        await run_ops(env, 0, ops, max_cycles=3000)
        env.log.info(f"cycle {env.cycle}: round done, longest wait of the oldest load {watch.worst[0]} cycles")

    watch.cap = None
    await write_part(env, 0, "mshr", 2, MSHR_COUNT)
    watch.running = False
    await env.finish()
    env.log.info(f"most reads outstanding {watch.most}, longest wait of the oldest load {watch.worst[0]} cycles")
    assert watch.most >= 2, "cap 2 never had two reads outstanding"


@cocotb.test()
async def mshr_other_floor_retry(dut):
    """Thread 0 takes 14 of the 16 MSHRs with slow misses and has more waiting; thread 1, below its floor of 2
    with two MSHRs free, issues two misses 0 to 22 cycles after thread 0's first and sends both reads within
    64 cycles of their issue."""
    assert THREADS == 2, "needs the two-thread build"
    l2_cfg = L2Config(seed=SEED + 303, latency=(400, 400))
    core_cfg = CoreConfig(seed=SEED + 303, operand_delay=(0, 2))
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=40000)
    bare_setup(env)
    await env.start()
    requests = MshrWatch(env)
    cocotb.start_soon(requests.run())
    watch = OldestLoadWatch(env)
    cocotb.start_soon(watch.run())
    failures = []
    holder_count = MSHR_COUNT - 2
    for round_index, offset in enumerate(range(0, 24, 2)):
        holder = [fresh_line(0, round_index, line) for line in range(holder_count + 4)]
        waiter = [fresh_line(1, round_index, line) for line in range(2)]
        holder_lines = {va // 64 for va in holder}

        # Thread 0 misses on 18 lines, thread 1 on two lines from the chosen offset
        start = env.cycle
        env.core.load_program(0, [ProgOp("load", va, 8, delay=0, pc=0x9200 + 4 * k) for k, va in enumerate(holder)])
        loads = [ProgOp("load", va, 8, delay=offset + 2 * k, pc=0x9280 + 4 * k) for k, va in enumerate(waiter)]
        env.core.load_program(1, loads)
        while any(not env.core.events(op, "issue") for op in loads):
            await env.wait_cycles(1)
        await env.wait_cycles(FLOOR_BOUND + 2)
        for op in loads:
            issued = env.core.events(op, "issue")[0]
            seen = [cycle for cycle, line, _ in requests.requests if line == op.va // 64]
            env.log.info(f"offset {offset}: thread 1 load of {op.va:#x} issued in cycle {issued}, read request "
                         f"{'in cycle ' + str(seen[0]) if seen else 'not sent'}")
            if not seen or seen[0] - issued > FLOOR_BOUND:
                failures.append(f"offset {offset}: thread 1 below its MSHR floor with two MSHRs free sent no read "
                                f"for {op.va:#x} within {FLOOR_BOUND} cycles of its issue in cycle {issued}")

        # No Data has come back yet, so thread 0 may hold no more than the pool less thread 1's floor
        early = [item for item in requests.requested(holder_lines, start) if item[0] < start + 400]
        env.log.info(f"offset {offset}: thread 0 sent {len(early)} reads before the first Data")
        if len(early) > holder_count:
            failures.append(f"offset {offset}: thread 0 sent {len(early)} reads, more than the {holder_count} that "
                            "thread 1's floor leaves it")
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
    watch.running = False
    requests.running = False
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


# Lone dispatch on load slot 1

class OfferWatch:
    """Check the LQ indices offered on the load slots against the loads in flight: while a thread has a load
    credit, no offered index is held by a load dispatched earlier, and while two loads may go in one cycle
    the two slots offer different indices."""

    def __init__(self, env):
        self.env = env
        self.checked = 0
        self.one_free = 0
        self.running = True

    def sample(self):
        env = self.env
        dut = env.dut
        now = env.cycle
        credit = int(dut.s_disp_ld_credit.value)
        credits = [bits(credit, tid, 2) for tid in range(env.threads)]
        if not any(credits):
            return
        offers = [bits(int(dut.s_disp_ld_lq_idx.value), port, LQ_IDX_W) for port in range(2)]
        owners = env.core.lq_owner
        self.checked += 1
        for port, index in enumerate(offers):
            slot = owners.get(index)
            if slot is not None and slot.dispatch_cycle < now:
                env.error(f"load slot {port} offers LQ index {index} with credits {credits}, held by thread "
                          f"{slot.tid} ROB {slot.rob} dispatched in cycle {slot.dispatch_cycle}")
        two = max(credits) == 2 or sum(1 for value in credits if value) == 2
        if two and offers[0] == offers[1]:
            env.error(f"both load slots offer LQ index {offers[0]} with credits {credits}")
        if sum(1 for slot in owners.values() if slot.dispatch_cycle < now) == LQ_DEPTH - 1:
            self.one_free += 1

    async def run(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not self.env.in_reset:
                self.sample()


async def sample_credits(env):
    await FallingEdge(env.dut.clk)
    await ReadOnly()
    credit = int(env.dut.s_disp_ld_credit.value)
    return [bits(credit, tid, 2) for tid in range(env.threads)]


async def wait_results(env, tid, count, limit=2000):
    for _ in range(limit):
        loads = [s for s in env.core.inflight[tid] if s.prog.kind == "load"]
        if len(loads) >= count and all(s.result is not None for s in loads):
            return
        await env.wait_cycles(1)
    raise AssertionError(f"thread {tid}: {count} loads did not all return")


@cocotb.test()
async def dispatch_slot_one_alone(dut):
    """With one LQ entry free and a load credit of 1, a load dispatched alone on slot 1 with slot 1's index
    is taken; no index offered while a credit is up belongs to a load in flight. Random traffic of both
    threads then puts lone loads on slot 1 while long misses fill the LQ."""
    assert THREADS == 2, "needs the two-thread build"
    l2_cfg = L2Config(seed=SEED + 307, latency=(60, 160))
    core_cfg = CoreConfig(seed=SEED + 307, operand_delay=(0, 3), max_inflight=96)
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=60000, stall_limit=4000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 100 + 307)
    resident = [[PRIVATE_PA[tid] + 0x3000 + 64 * line for line in range(16)] for tid in range(2)]
    for tid in range(2):
        await warm_lines(env, tid, resident[tid])

    # Fill the LQ to one free entry with loads held at commit: thread 1 at its floor of 8, thread 0 the rest
    held = [8, LQ_DEPTH - 9]
    for tid in (1, 0):
        env.core.hold_commit[tid] = True
        env.core.load_program(tid, [ProgOp("load", rng.choice(resident[tid]) + 8 * rng.randrange(8), 8,
                                           pc=0x9400 + 4 * k) for k in range(held[tid])])
        await wait_results(env, tid, held[tid])
    await env.wait_cycles(8)
    credits = [await sample_credits(env) for _ in range(8)]
    env.log.info(f"cycle {env.cycle}: LQ holds {len(env.core.lq_owner)} loads, load credits of the last eight "
                 f"cycles {credits}")
    assert len(env.core.lq_owner) == LQ_DEPTH - 1, "the LQ is not at one free entry"
    assert any(value[0] == 1 for value in credits), "thread 0 had no load credit of 1 with one LQ entry free"

    # Dispatch one load of thread 0 on slot 1 alone, and watch the offers from now on
    offers = OfferWatch(env)
    cocotb.start_soon(offers.run())
    lone = ProgOp("load", resident[0][0] + 16, 8, pc=0x9500, port=1, index=len(env.core.programs[0]))
    env.core.programs[0].append(lone)
    for _ in range(20):
        await env.wait_cycles(1)
        if env.core.events(lone, "result"):
            break
    slot = next((s for s in env.core.inflight[0] if s.prog is lone), None)
    assert slot is not None, "the lone load was not dispatched"
    env.log.info(f"cycle {env.cycle}: lone load dispatched in cycle {slot.dispatch_cycle} on slot 1 with LQ index "
                 f"{slot.lq_idx}, result {env.core.events(lone, 'result')}")
    await env.wait_cycles(20)
    for tid in range(2):
        env.core.hold_commit[tid] = False
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    if not env.core.events(lone, "result"):
        env.error("the load dispatched alone on slot 1 never gave a result")

    # Random traffic with long misses and lone loads on slot 1
    env.core.cfg.lone_load_slot_one = 0.5
    for tid in range(2):
        ops = []
        for k in range(1200):
            roll = rng.random()
            if roll < 0.35:
                va = CREDIT_PA + 0x80_0000 + THREAD_STRIDE * tid + 64 * rng.randrange(1 << 13)
                ops.append(ProgOp("load", va, 8, pc=0xA000 + 4 * k))
            elif roll < 0.85:
                ops.append(ProgOp("load", rng.choice(resident[tid]) + rng.randrange(0, 64, 4), 4, pc=0xA000 + 4 * k))
            else:
                ops.append(ProgOp("store", rng.choice(resident[tid]) + 8 * rng.randrange(8), 8,
                                  data=rng.getrandbits(64), pc=0xA000 + 4 * k))
        env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=40000)
    offers.running = False
    await env.finish()
    env.log.info(f"offers checked in {offers.checked} cycles with a credit, {offers.one_free} of them with one LQ "
                 f"entry free, {env.core.stats.get('lone_slot_one', 0)} loads dispatched alone on slot 1")
    assert offers.one_free, "no cycle with one LQ entry free was checked"


# Reclaim requests beside commits and flushes

def reclaim_env(dut, seed_offset):
    assert THREADS == 2, "needs the two-thread build"
    core_cfg = CoreConfig(seed=SEED + seed_offset, operand_delay=(0, 2), max_inflight=128, redispatch_delay=4)
    l2_cfg = L2Config(seed=SEED + seed_offset, latency=(3, 10))
    env = TopEnv(dut, threads=2, seed=SEED, l2_cfg=l2_cfg, core_cfg=core_cfg, max_cycles=80000, stall_limit=4000)
    bare_setup(env)
    return env


async def fill_held(env, rng, resident, counts, pc, order=(1, 0), kind="hit"):
    """Dispatch counts[tid] loads of each thread and hold them uncommitted: hits that have their results,
    loads whose base register comes late, or misses that the L2 holds back."""
    for tid in order:
        env.core.hold_commit[tid] = True
        ops = []
        for k in range(counts[tid]):
            va = rng.choice(resident[tid]) + 8 * rng.randrange(8)
            if kind == "miss" and tid == 0:
                va = CREDIT_PA + 0xC0_0000 + 64 * rng.randrange(1 << 14)
                env.l2.cfg.hold_lines.add(va // 64)
            ops.append(ProgOp("load", va, 8, pc=pc + 0x100 * tid + 4 * k,
                              delay=HELD_ISSUE if kind == "late" and tid == 0 else None))
        env.core.load_program(tid, ops)
        if kind == "hit" or tid == 1:
            await wait_results(env, tid, counts[tid])
            continue
        for _ in range(400):
            await env.wait_cycles(1)
            if env.core.prog_index[tid] == len(ops):
                break
        await env.wait_cycles(12)
    return [len([s for s in env.core.inflight[tid] if s.prog.kind == "load"]) for tid in range(2)]


async def write_timed(env, tid, pool, floor, cap):
    """Write a partition register; return the cycle of the access phase."""
    _, error = await env.apb(REG_PART[(tid, pool)], part_word(floor, cap))
    assert not error, f"thread {tid} {pool.upper()} partition ({floor}, {cap}) refused"
    return env.cycle - 1


def reclaim_requests(env, first):
    return [entry for entry in env.core.replay_log[first:] if entry[4] == 3]


async def finish_round(env):
    """Release the held commits and run everything out."""
    for tid in range(2):
        env.core.hold_commit[tid] = False
    env.core.append_fences()
    await env.run_until_done(max_cycles=8000)


@cocotb.test()
async def reclaim_beside_commits(dut):
    """Thread 0 holds 60 loads with results, thread 1 holds 4, and thread 1's LQ floor is raised to 60; 17 to
    24 cycles after the write the core commits thread 0's loads two a cycle. A reclaim request never names
    a committed load, and thread 1 gets its credit within 64 cycles."""
    env = reclaim_env(dut, 311)
    await env.start()
    rng = random.Random(SEED * 100 + 311)
    resident = [[PRIVATE_PA[tid] + 0x5000 + 64 * line for line in range(16)] for tid in range(2)]
    for tid in range(2):
        await warm_lines(env, tid, resident[tid])
    monitor = FloorMonitor(env)
    monitor.running = False
    failures = []
    requests = 0
    current = reset_partition()
    for offset in range(17, 25):
        current, _, _ = await apply_partition(env, current, current | {(0, "lq"): (0, LQ_DEPTH),
                                                                       (1, "lq"): (0, LQ_DEPTH)}, failures, monitor)
        held = await fill_held(env, rng, resident, (60, 4), 0xB000)
        assert held == [60, 4], f"threads hold {held} loads, expected [60, 4]"

        # Give thread 1 loads that wait for its raised floor
        env.core.hold_dispatch[1] = True
        env.core.programs[1] += [ProgOp("load", rng.choice(resident[1]), 8, pc=0xB300 + 4 * k,
                                        index=len(env.core.programs[1]) + k) for k in range(8)]
        monitor = FloorMonitor(env)
        monitor.floor[(0, "lq")] = 0
        monitor.floor[(1, "lq")] = 0
        cocotb.start_soon(monitor.run())
        cocotb.start_soon(floor_bound_assertion(env, monitor))
        first = len(env.core.replay_log)
        env.core.hold_dispatch[1] = False
        access = await write_timed(env, 1, "lq", 60, LQ_DEPTH)
        monitor.set_floor((1, "lq"), 60)
        current[(1, "lq")] = (60, LQ_DEPTH)

        # Commit thread 0's loads two a cycle from the chosen offset
        await env.wait_cycles(access + offset - env.cycle)
        env.core.hold_commit[0] = False
        env.log.info(f"cycle {env.cycle}: write access phase {access}, thread 0 commits from offset {offset}")
        await env.wait_cycles(80)
        seen = reclaim_requests(env, first)
        requests += len(seen)
        env.log.info(f"offset {offset}: reclaim requests {[(since - access, rob) for since, _, _, rob, _ in seen]}")
        await finish_round(env)
        monitor.running = False
        current, _, _ = await apply_partition(env, current, reset_partition(), failures, monitor)
    await env.finish()
    env.log.info(f"{requests} reclaim requests answered over 8 rounds, floor waits {monitor.worst}")
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]
    assert requests, "no round raised a reclaim request"


@cocotb.test()
async def reclaim_beside_flush(dut):
    """Thread 0 holds 56 loads (hits with results, loads without a base register or misses the L2 holds) and
    thread 1's LQ floor is raised by 4 to 16; 14 to 26 cycles after the write the core flushes at least that
    many of thread 0's youngest loads. A reclaim request never names a load that was removed."""
    env = reclaim_env(dut, 313)
    await env.start()
    rng = random.Random(SEED * 100 + 313)
    resident = [[PRIVATE_PA[tid] + 0x6000 + 64 * line for line in range(16)] for tid in range(2)]
    for tid in range(2):
        await warm_lines(env, tid, resident[tid])
    flushes = 0
    for round_index in range(FLUSH_ROUNDS):
        offset = 14 + round_index % 13
        shortfall = rng.choice((4, 8, 12, 16))
        removed = rng.randint(shortfall, 40)
        held_other = rng.choice((0, 4, 8))
        order = rng.choice(((1, 0), (0, 1)))
        env.core.cfg.redispatch_delay = rng.choice((0, 4))
        kind = ("hit", "late", "miss")[round_index % 3]

        # Move the free LQ entries about with a few committed loads of both threads
        for tid in range(2):
            env.core.load_program(tid, [ProgOp("load", rng.choice(resident[tid]), 8, pc=0xC400 + 4 * k)
                                        for k in range(rng.randint(1, 12))])
        env.core.append_fences()
        await env.run_until_done(max_cycles=2000)

        held = await fill_held(env, rng, resident, (LQ_DEPTH - 8, held_other), 0xC000,
                                order if held_other else (0,), kind)
        assert held == [LQ_DEPTH - 8, held_other], f"threads hold {held} loads"
        floor = 8 + shortfall
        env.core.hold_dispatch[1] = True
        env.core.programs[1] += [ProgOp("load", rng.choice(resident[1]), 8, pc=0xC300 + 4 * k,
                                        index=len(env.core.programs[1]) + k) for k in range(16)]
        env.core.hold_dispatch[1] = False
        first_flush = len(env.flushes)
        first = len(env.core.replay_log)
        access = await write_timed(env, 1, "lq", floor, LQ_DEPTH)

        # Flush thread 0 from its chosen youngest load in the chosen cycle
        await env.wait_cycles(access + offset - 1 - env.cycle)
        target = env.core.inflight[0][-removed]
        env.core.wrong_flush[0] = (access + offset, target.rob)
        await env.wait_cycles(3)
        if env.core.wrong_flush[0] is not None and env.core.wrong_flush[0][1] == target.rob:
            env.core.wrong_flush[0] = None
        done = [entry for entry in env.flushes[first_flush:] if entry[1] == 0 and entry[2] == target.rob
                and entry[3] == "wrong path"]
        flushes += bool(done)
        await env.wait_cycles(40)
        env.log.info(f"round {round_index}: {kind} loads, thread 1 holds {held_other}, floor raised to {floor}, "
                     f"flush of thread 0's {removed} youngest loads from ROB {target.rob} "
                     f"{'at write + ' + str(done[0][0] - access) if done else 'not made'}, reclaim requests "
                     f"answered {[(since - access, rob) for since, _, _, rob, _ in reclaim_requests(env, first)]}")
        env.l2.release_all()
        await finish_round(env)
        await write_part(env, 1, "lq", 8, LQ_DEPTH)
    await flush_l1_bounded(env)
    await env.finish()
    env.log.info(f"{flushes} of {FLUSH_ROUNDS} rounds flushed at their offset")
    assert flushes, "no round flushed thread 0 at its offset"


# Load counters

async def counter(env, tid, event):
    await env.wait_cycles(4)
    value, _ = await read_counter(env, tid, event)
    return value


@cocotb.test()
async def counters_launch_done(dut):
    """LOAD_DONE counts every load of a stride loop with late base registers once, whether it completed with
    data on its result port or on m_ldvf after a launch on its predicted address."""
    env = lap_env(dut)
    await env.start()
    failures = []
    for tid in range(env.threads):
        base = CREDIT_PA + 0x40_0000 + THREAD_STRIDE * tid
        await warm_lines(env, tid, [base + 64 * line for line in range(LAUNCH_LOADS * 8 // 64 + 1)])
        before = await counter(env, tid, EVT_LOAD_DONE)
        committed = env.core.stats["loads_committed"]
        verified = env.core.lap_stats["verified"]
        flushes = len(env.flushes)
        ops = dependent_loop(0x9806 + 0x100 * tid, base, 8, LAUNCH_LOADS)
        await run_ops(env, tid, ops, max_cycles=20000)
        after = await counter(env, tid, EVT_LOAD_DONE)
        matched = env.core.lap_stats["verified"] - verified
        with_data = sum(1 for op in ops for result in env.core.events(op, "result") if result[1] == FAULT_NONE)
        line = (f"thread {tid}: LOAD_DONE {after - before}, expected {len(ops)} loads "
                f"({matched} completed on m_ldvf, {with_data - matched} with data on the result port)")
        env.log.info(line)
        if env.core.stats["loads_committed"] - committed != len(ops) or len(env.flushes) != flushes:
            failures.append(f"thread {tid}: the stream was flushed or did not commit every load once")
        elif not matched:
            failures.append(f"thread {tid}: no load completed on m_ldvf")
        elif after - before != len(ops):
            failures.append(line)
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]


@cocotb.test()
async def counters_split_miss(dut):
    """An 8-byte load at line offset 60 adds 1 to LOAD_MISS when either or both of its lines are absent, and
    nothing when both are present."""
    core_cfg = CoreConfig(seed=SEED + 317, operand_delay=(0, 2))
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg,
                 l2_cfg=L2Config(seed=SEED + 317, latency=(10, 30)), max_cycles=30000)
    bare_setup(env)
    await env.start()
    failures = []
    cases = (("both lines absent", (), 1), ("low line absent", (1,), 1), ("high line absent", (0,), 1),
             ("both lines present", (0, 1), 0))
    for tid in range(env.threads):
        for index, (label, present, expected) in enumerate(cases):
            for repeat in range(2):
                low = CREDIT_PA + 0x60_0000 + THREAD_STRIDE * tid + ROUND_STRIDE * (2 * index + repeat)
                warm = [low + 64 * line for line in present]
                if warm:
                    await warm_lines(env, tid, warm)
                before = await counter(env, tid, EVT_LOAD_MISS)
                done = await counter(env, tid, EVT_LOAD_DONE)
                await run_ops(env, tid, [ProgOp("load", low + 60, 8, delay=repeat, pc=0x9C00 + 8 * index)])
                added = await counter(env, tid, EVT_LOAD_MISS) - before
                completed = await counter(env, tid, EVT_LOAD_DONE) - done
                line = (f"thread {tid}, {label}: 8-byte load at {low + 60:#x} added {added} to LOAD_MISS "
                        f"(expected {expected}) and {completed} to LOAD_DONE (expected 1)")
                env.log.info(line)
                if added != expected or completed != 1:
                    failures.append(line)
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]
