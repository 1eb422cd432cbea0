# Directed tests of arbitration, violation exclusion, park causes and MSHR floors

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tky_top_env import CoreConfig, ProgOp, TopEnv, bits, pack
from tky_l2_model import L2Config
from tky_ref_model import PRIV_M, RPL_NAMES, RPL_ORDER, SIZE_CODE
from tky_spec_tests import Rounds, check_stale_replayed, first, run_ops, store_known, violation_env, warm_lines
from tky_top_tests import MSHR_COUNT, REG_PART, REG_STATUS, SEED, THREADS, bare_setup, part_word

DIRECTED_PA = 0x8E00_0000
THREAD_STRIDE = 0x10_0000
ROUND_STRIDE = 0x1000

LQ_IDX_W = 6
PARK_STORES = 1
PARK_FENCE = 12
PARK_NAMES = {PARK_STORES: "STORES", PARK_FENCE: "FENCE"}

# Load-pipe arbitration: split loads take both pipes, so the threads meet on one slot per cycle
ARBITER_ROUNDS = 12
ARBITER_LOADS = 48
STARVATION_LIMIT = 16

# MSHR floor: the bound of the interface guide, counted from the last beat of the freeing Data response
MSHR_FLOOR_BOUND = 64
MSHR_RAISED_FLOOR = 8
MSHR_RELEASE_GAP = 120
REQ_READ_SHARED = 0
RSP_DATA = 0


def rounds_label(name, env):
    return f"{name} ({env.threads} thread{'s' if env.threads > 1 else ''})"


def replay_causes(env, prog):
    return [cause for _, cause in env.core.events(prog, "replay")]


# Violation search against an E3 load that forwarded from a younger store

async def exclusion_round(env, rounds, tid, index, rng, with_violator):
    """Store S resolves while load L, forwarded in full from a store younger than S, is in E3. L is not a
    violator. A younger load V that read S's other bytes from the cache is, when with_violator is set."""
    word = DIRECTED_PA + tid * THREAD_STRIDE + ROUND_STRIDE * index + 8 * rng.randrange(4)
    await warm_lines(env, tid, [word, word + 8])
    pc = 0x3000 + 0x40 * index

    # Time the resolving store's S2 to the excluded load's E3; both enter the pipes without waiting
    issue = rng.randint(6, 9)
    resolving = ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc, addr_delay=issue + 2, data_delay=0)
    source = ProgOp("store", word, 4, data=rng.getrandbits(32), pc=pc + 4, addr_delay=0, data_delay=0)
    excluded = ProgOp("load", word, 4, pc=pc + 8, delay=issue)
    violator = ProgOp("load", word + 4 if with_violator else word + 8, 4, pc=pc + 12, delay=0)
    await run_ops(env, tid, [resolving, source, excluded, violator])
    rounds.count += 1

    # Judge only the rounds whose timing placed the load in E3
    tag = f"thread {tid} round {index} ({'with' if with_violator else 'without'} a younger violator)"
    entry = first(env, excluded, "entry")
    known = store_known(env, resolving)
    if entry is None or known is None or known - entry != 3:
        env.log.info(f"{tag}: excluded load entered in cycle {entry}, store address known in cycle {known}, "
                     "not in E3")
        return False

    # The excluded load must never be named, and the violator must be, as the oldest real violator
    named = replay_causes(env, excluded)
    if RPL_ORDER in named:
        rounds.fail(f"{tag}: order-violation replay named the load forwarded from the younger store")
    if with_violator:
        stale = check_stale_replayed(env, rounds, violator, tag)
        result = first(env, violator, "result")
        if result is not None and result[0] < known and RPL_ORDER not in replay_causes(env, violator):
            rounds.fail(f"{tag}: the younger load read the store's bytes in cycle {result[0]}, before the store "
                        f"resolved, and was not named by an order-violation replay")
        env.log.info(f"{tag}: E3 exclusion reached, violator replays "
                     f"{[RPL_NAMES[c] for c in replay_causes(env, violator)]}, stale first result {stale}")
    else:
        env.log.info(f"{tag}: E3 exclusion reached, replays {[RPL_NAMES[c] for c in named]}")
    return True


@cocotb.test()
async def violation_e3_young_source(dut):
    """A load in E3 forwarded in full from a store younger than the resolving one is not named, and the
    younger load behind it that read the resolving store's bytes from the cache is."""
    env = violation_env(dut)
    await env.start()
    rng = random.Random(SEED * 211)
    rounds = Rounds(env, rounds_label("E3 exclusion", env))
    reached = 0
    for tid in range(env.threads):
        for index in range(12):
            reached += int(await exclusion_round(env, rounds, tid, index, rng, with_violator=index % 3 != 2))
    env.log.info(f"E3 exclusion: {reached} of {rounds.count} rounds had the load in E3 at the store's S2")
    await env.finish()
    assert reached >= rounds.count // 2, f"only {reached} of {rounds.count} rounds reached the E3 case"
    rounds.check()


# Store resolving over a parked younger load

async def parked_round(env, rounds, tid, index, rng, cause, offset):
    """Store S resolves offset cycles after a younger overlapping load L entered a pipe, where L parks in
    E3 without data, on a held miss or on an older store's missing data. L has read nothing, so no
    order-violation replay may name it. Return whether L was in E3 (3) or parked (more) at S's S2."""
    base = DIRECTED_PA + 0x40_0000 + tid * THREAD_STRIDE + ROUND_STRIDE * index
    word = base + 8 * rng.randrange(8)
    pc = 0x4000 + 0x40 * index
    ops = []

    # Park the load on a miss that the L2 holds, or on an older store whose data comes late
    if cause == "miss":
        env.l2.cfg.hold_lines.add(word // 64)
    else:
        await warm_lines(env, tid, [word])
        ops.append(ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc, addr_delay=0, data_delay=60))

    # Place S's S2 offset cycles after L's entry
    issue = 6
    resolving = ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc + 4, addr_delay=issue + offset - 2,
                       data_delay=0)
    load = ProgOp("load", word + rng.randrange(0, 8, 4), 4, pc=pc + 8, delay=issue)
    ops += [resolving, load]
    env.core.load_program(tid, ops)
    env.core.append_fences()

    # Release the held line only after the store has resolved
    if cause == "miss":
        while store_known(env, resolving) is None or env.cycle < store_known(env, resolving) + 10:
            await env.wait_cycles(1)
        env.l2.release(word // 64)
    await env.run_until_done(max_cycles=4000)
    rounds.count += 1

    # Judge only the rounds in which the load had entered and read nothing by the store's S2
    tag = f"thread {tid} round {index} (parked on {cause})"
    entry = first(env, load, "entry")
    known = store_known(env, resolving)
    results = [cycle for cycle, _, _ in env.core.events(load, "result")]
    if entry is None or known is None or known - entry < 3 or any(cycle <= known + 1 for cycle in results):
        env.log.info(f"{tag}: load entered in cycle {entry}, store address known in cycle {known}, results in "
                     f"cycles {results}, so the load had not parked without data at the store's S2")
        return None
    causes = replay_causes(env, load)
    if RPL_ORDER in causes:
        rounds.fail(f"{tag}: order-violation replay named a load that had read no data when the store "
                    f"resolved in cycle {known}, {known - entry} cycles after its entry")
    env.log.info(f"{tag}: store resolved {known - entry} cycles after the load's entry, replays "
                 f"{[RPL_NAMES[c] for c in causes]}")
    return known - entry


async def retry_round(env, rounds, tid, index, rng):
    """Store S1 resolves while load L is in E2, so L goes back to the LQ without data, and store S2
    resolves a few cycles later, while L waits or runs again. An order-violation replay may name L only
    if L had read data by S2's search."""
    word = DIRECTED_PA + 0x60_0000 + tid * THREAD_STRIDE + ROUND_STRIDE * index + 8 * rng.randrange(8)
    await warm_lines(env, tid, [word])
    pc = 0x4800 + 0x40 * index

    # Place S1's S2 at L's E2, and S2's a few cycles after it
    issue = rng.randint(6, 9)
    first_delay = issue + 1
    gap = 1 + index % 5
    first_store = ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc, addr_delay=first_delay, data_delay=0)
    second_store = ProgOp("store", word, 8, data=rng.getrandbits(64), pc=pc + 4,
                          addr_delay=first_delay + gap - 1, data_delay=0)
    load = ProgOp("load", word + rng.randrange(0, 8, 4), 4, pc=pc + 8, delay=issue)
    await run_ops(env, tid, [first_store, second_store, load])
    rounds.count += 1

    # Judge the rounds in which L was sent back by S1 and had no result by S2's search
    tag = f"thread {tid} round {index} (sent back by one store, then searched by another)"
    entry = first(env, load, "entry")
    first_known = store_known(env, first_store)
    second_known = store_known(env, second_store)
    results = [cycle for cycle, _, _ in env.core.events(load, "result")]
    if entry is None or first_known is None or second_known is None or first_known - entry != 2:
        env.log.info(f"{tag}: load entered in cycle {entry}, first store known in cycle {first_known}, not in E2")
        return False
    read = any(cycle <= second_known + 1 for cycle in results)
    causes = replay_causes(env, load)
    if not read and RPL_ORDER in causes:
        rounds.fail(f"{tag}: order-violation replay named the load, which had read no data when the second "
                    f"store resolved in cycle {second_known} (results in cycles {results})")
    env.log.info(f"{tag}: second store known {second_known - first_known} cycles after the first, load read "
                 f"by then {read}, replays {[RPL_NAMES[c] for c in causes]}")
    return not read


@cocotb.test()
async def violation_over_parked_load(dut):
    """A store that resolves while a younger overlapping load parks in E3 or waits in the LQ without data
    names no load."""
    env = violation_env(dut)
    await env.start()
    rng = random.Random(SEED * 223)
    rounds = Rounds(env, rounds_label("store over a parked load", env))
    stages = []
    retried = 0
    for tid in range(env.threads):
        for index in range(12):
            stages.append(await parked_round(env, rounds, tid, index, rng, ("miss", "data")[index % 2],
                                             6 if index % 3 == 2 else 3))
        for index in range(10):
            retried += int(await retry_round(env, rounds, tid, 12 + index, rng))
    in_e3 = stages.count(3)
    parked = sum(1 for stage in stages if stage is not None and stage > 3)
    env.log.info(f"store over a parked load: {in_e3} rounds resolved the store at the load's parking E3, "
                 f"{parked} while it waited in the LQ, {retried} after a retry with the load still unread")
    await env.finish()
    assert in_e3 >= 4 * env.threads, f"only {in_e3} rounds resolved the store at the load's parking E3"
    assert parked and retried, "a kind of round never reached its case"
    rounds.check()


# Park causes of the issue rule

class ParkWatch:
    """Record the issue-rule parks of each load: a load in E1 that the LQ finds blocked parks with FENCE
    when a fence or atomic is among its blockers and with STORES otherwise."""

    def __init__(self, env):
        self.env = env
        self.lq = env.dut.u_lq
        self.seen = {}
        self.running = True

    def causes(self, prog):
        return self.seen.get(id(prog), [])

    async def run(self):
        dut = self.env.dut
        lq = self.lq
        fenced = 0
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            blocked = int(lq.look_blocked.value) & int(dut.m_ldwk_valid.value)
            for pipe in range(2):
                if not (blocked >> pipe) & 1:
                    continue
                index = bits(int(lq.look_lq_idx.value), pipe, LQ_IDX_W)
                slot = self.env.core.lq_owner.get(index)

                # Take the entry's fence flag of the E0 cycle, which the LQ registers for its E1 check
                code = PARK_FENCE if (fenced >> index) & 1 else PARK_STORES
                if slot is not None:
                    self.seen.setdefault(id(slot.prog), []).append((self.env.cycle, code))
            fenced = int(lq.fenced_vec.value)


async def park_round(env, watch, rounds, tid, index, rng, fenced, issue):
    """A load held by an older store address under SSBD, and in half the rounds also by an older FENCE
    whose commit is held while that store resolves. It must park with FENCE exactly when a fence is among
    its blockers, and must not enter a pipe with data before the fence completes."""
    word = DIRECTED_PA + 0x80_0000 + tid * THREAD_STRIDE + ROUND_STRIDE * index + 8 * rng.randrange(8)
    await warm_lines(env, tid, [word, word + 0x800])
    pc = 0x5000 + 0x40 * index
    fence = ProgOp("fence", pc=pc)
    store = ProgOp("store", word + 0x800, 8, data=rng.getrandbits(64), pc=pc + 4, addr_delay=20, data_delay=0)
    load = ProgOp("load", word, 8, pc=pc + 8, delay=issue)
    ops = ([fence] if fenced else []) + [store, load]

    # Hold the fence incomplete until well after the store has resolved
    if fenced:
        env.core.commit_held.add(id(fence))
    env.core.load_program(tid, ops)
    if fenced:
        while store_known(env, store) is None or env.cycle < store_known(env, store) + 20:
            await env.wait_cycles(1)
        env.core.commit_held.discard(id(fence))
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    rounds.count += 1

    # Check the park causes, and that the load read nothing before the fence completed
    tag = f"thread {tid} round {index} ({'fence and store' if fenced else 'store only'})"
    slot_causes = watch.causes(load)
    if not slot_causes:
        rounds.fail(f"{tag}: the load never parked on the issue rule")
        return
    expected = PARK_FENCE if fenced else PARK_STORES
    wrong = [(cycle, PARK_NAMES[code]) for cycle, code in slot_causes if code != expected]
    if wrong:
        rounds.fail(f"{tag}: parked with {wrong}, expected {PARK_NAMES[expected]} only")
    if fenced:
        done = first(env, fence, "completion")
        result = first(env, load, "result")
        if done is None or result is None or result[0] - 4 < done:
            rounds.fail(f"{tag}: load result {result} against fence completion in cycle {done}")
    env.log.info(f"{tag}: parks {[(cycle, PARK_NAMES[code]) for cycle, code in slot_causes]}, "
                 f"store address known in cycle {store_known(env, store)}")


async def park_rounds(dut, label, issue):
    env = violation_env(dut)
    await env.start()
    watch = ParkWatch(env)
    cocotb.start_soon(watch.run())
    ssbd = sum(1 << (4 * tid + PRIV_M) for tid in range(env.threads))
    await env.set_ssbd(ssbd)
    rng = random.Random(SEED * 227)
    rounds = Rounds(env, rounds_label(label, env))
    for tid in range(env.threads):
        for index in range(8):
            fenced = index % 2 == 1
            await park_round(env, watch, rounds, tid, index, rng, fenced, 0 if fenced else issue)
    watch.running = False
    await env.set_ssbd(0)
    await env.finish()
    rounds.check()


@cocotb.test()
async def park_fence_beside_stores(dut):
    """Loads held by older store addresses park with STORES, and loads held by an older FENCE park with
    FENCE while unrelated older stores resolve."""
    await park_rounds(dut, "park causes", issue=3)


@cocotb.test()
async def park_stores_next_cycle(dut):
    """As park_fence_beside_stores, with each store-only load issued in the cycle after its dispatch, where
    its older store takes an SQ entry that a FENCE held in the round before."""
    await park_rounds(dut, "park causes, issue after dispatch", issue=0)


# Load-pipe arbitration between the threads

def pair_issue_ports(core):
    """Drive issue port t with the oldest ready load of thread t, so both threads offer a load whenever
    both have one."""

    def drive_issue(now, flushed):
        dut = core.dut
        chosen = [None, None]
        for tid in range(core.threads):
            if tid in flushed:
                continue
            ready = [s for s in core.inflight[tid] if s.prog.kind == "load" and s.issue_cycle is None
                     and s.issue_at <= now and s.dispatch_cycle < now]
            chosen[tid] = ready[0] if ready else None
        core._issue_slots = chosen
        core._issue_valid = sum(1 << port for port in range(2) if chosen[port] is not None)
        dut.s_ldis_lq_idx.value = pack([s.lq_idx if s else 0 for s in chosen], LQ_IDX_W)
        dut.s_ldis_base.value = pack([s.base if s else 0 for s in chosen], 64)
        dut.s_ldis_offset.value = pack([s.offset if s else 0 for s in chosen], 12)
        dut.s_ldis_tid.value = pack([s.tid if s else 0 for s in chosen], 1)
        dut.s_ldis_rob.value = pack([s.rob if s else 0 for s in chosen], 8)
        dut.s_ldis_size.value = pack([SIZE_CODE[s.prog.size] if s else 0 for s in chosen], 2)
        dut.s_ldis_signed.value = pack([int(s.prog.signed) if s else 0 for s in chosen], 1)

    core._drive_issue = drive_issue


class ArbiterWatch:
    """Per cycle, which threads offer a load on the issue ports and which thread pipe 0 takes."""

    def __init__(self, env):
        self.env = env
        self.offers = {}
        self.grants = {}
        self.running = True

    async def run(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            now = self.env.cycle
            valid = int(dut.s_ldis_valid.value)
            tids = int(dut.s_ldis_tid.value)
            self.offers[now] = {bits(tids, port, 1) for port in range(2) if (valid >> port) & 1}
            if int(dut.m_ldwk_valid.value) & 1:
                self.grants[now - 1] = bits(int(dut.m_ldwk_tid.value), 0, 1)

    def judge(self):
        """Return (alternation breaks, pairs judged, longest refusal run per thread)."""
        breaks = []
        judged = 0
        cycles = sorted(self.grants)
        for before, after in zip(cycles, cycles[1:]):
            if self.offers.get(before) == {0, 1} and self.offers.get(after) == {0, 1}:
                judged += 1
                if self.grants[before] == self.grants[after]:
                    breaks.append((before, after, self.grants[after]))
        longest = [0, 0]
        run = [0, 0]
        for cycle in sorted(self.offers):
            for tid in (0, 1):
                if tid in self.offers[cycle] and self.grants.get(cycle) not in (tid, None):
                    run[tid] += 1
                    longest[tid] = max(longest[tid], run[tid])
                elif self.grants.get(cycle) == tid:
                    run[tid] = 0
        return breaks, judged, longest


@cocotb.test()
async def arbiter_two_threads_one_slot(dut):
    """Both threads offer split loads on the issue ports, so only one load enters the pipes per cycle. The
    lead must change on every granting cycle while both offer, and no thread is refused more than 16 cycles
    in a row."""
    assert THREADS == 2, "needs the two-thread build"
    core_cfg = CoreConfig(seed=SEED + 71, operand_delay=(0, 0), max_inflight=64)
    env = TopEnv(dut, threads=2, seed=SEED, core_cfg=core_cfg, l2_cfg=L2Config(seed=SEED, latency=(3, 10)),
                 max_cycles=30000)
    bare_setup(env)
    await env.start()
    rng = random.Random(SEED * 229)
    lines = [[DIRECTED_PA + 0xC0_0000 + tid * THREAD_STRIDE + 64 * line for line in range(32)] for tid in range(2)]
    for tid in range(2):
        await warm_lines(env, tid, lines[tid])
    pair_issue_ports(env.core)
    watch = ArbiterWatch(env)
    cocotb.start_soon(watch.run())

    # Split loads at random words of resident lines, with distinct PCs so that no stride is learned
    for index in range(ARBITER_ROUNDS):
        for tid in range(2):
            env.core.load_program(tid, [ProgOp("load", rng.choice(lines[tid]) + 4 + 8 * rng.randrange(7), 8,
                                               pc=0x6000 + 0x10_0000 * tid + 0x1000 * index + 4 * k, delay=0)
                                        for k in range(ARBITER_LOADS)])
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
    watch.running = False
    breaks, judged, longest = watch.judge()
    shares = [sum(1 for tid in watch.grants.values() if tid == t) for t in range(2)]
    env.log.info(f"arbiter: {judged} consecutive grant pairs with both threads offering, {len(breaks)} without "
                 f"a change of lead; grants per thread {shares}; longest refusal run {longest} cycles")
    for before, after, tid in breaks[:5]:
        env.log.error(f"arbiter: thread {tid} took the slot in cycles {before} and {after} while both offered")
    await env.finish()
    assert judged >= ARBITER_ROUNDS * 8, f"only {judged} grant pairs had both threads offering"
    assert not breaks, f"{len(breaks)} consecutive grants went to one thread while both offered"
    assert max(longest) <= STARVATION_LIMIT, f"a thread was refused {max(longest)} cycles in a row"


# MSHR floor raised while the other thread's misses fill the MSHRs

class MshrWatch:
    """Log read requests and the last beats of Data responses at the L2 ports."""

    def __init__(self, env):
        self.env = env
        self.requests = []
        self.freed = []
        self.running = True

    async def run(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            now = self.env.cycle
            if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value) \
                    and int(dut.m_l2_req_op.value) == REQ_READ_SHARED:
                self.requests.append((now, int(dut.m_l2_req_addr.value), int(dut.m_l2_req_id.value)))
            if int(dut.s_l2_rsp_valid.value) and int(dut.s_l2_rsp_ready.value) and int(dut.s_l2_rsp_last.value) \
                    and int(dut.s_l2_rsp_op.value) == RSP_DATA:
                self.freed.append((now, int(dut.s_l2_rsp_id.value)))

    def requested(self, lines, since=0):
        return [item for item in self.requests if item[1] in lines and item[0] >= since]


async def read_status(env):
    value, error = await env.apb(REG_STATUS)
    assert not error, "STATUS read refused"
    return value


@cocotb.test()
async def mshr_floor_pending(dut):
    """Thread 0 holds every MSHR that the floors leave it with misses the L2 keeps, then thread 1's MSHR
    floor is raised to 8 and thread 1 misses. The raise shows as pending in STATUS, and each freed MSHR
    goes to thread 1 within the bound of the interface guide until thread 1 reaches its floor."""
    assert THREADS == 2, "needs the two-thread build"
    core_cfg = CoreConfig(seed=SEED + 73, operand_delay=(0, 0), max_inflight=96)
    l2_cfg = L2Config(seed=SEED, latency=(3, 6))
    env = TopEnv(dut, threads=2, seed=SEED, core_cfg=core_cfg, l2_cfg=l2_cfg, max_cycles=40000, stall_limit=6000)
    bare_setup(env)
    await env.start()
    watch = MshrWatch(env)
    cocotb.start_soon(watch.run())
    holder_count = MSHR_COUNT - 2
    holder = [DIRECTED_PA + 0x100_0000 + 0x1000 * k + 64 * (k % 64) for k in range(holder_count + 4)]
    waiter = [DIRECTED_PA + 0x180_0000 + 0x1000 * k + 64 * ((k + 32) % 64) for k in range(MSHR_RAISED_FLOOR + 4)]
    holder_lines = {va // 64 for va in holder}
    waiter_lines = {va // 64 for va in waiter}
    env.l2.cfg.hold_lines.update(holder_lines | waiter_lines)

    # Fill the MSHRs from thread 0 behind the reset floors
    env.core.load_program(0, [ProgOp("load", va, 8, pc=0x7000 + 4 * k, delay=0) for k, va in enumerate(holder)])
    for _ in range(400):
        await env.wait_cycles(1)
        if len(watch.requested(holder_lines)) >= holder_count:
            break
    await env.wait_cycles(20)
    sent = len(watch.requested(holder_lines))
    env.log.info(f"cycle {env.cycle}: thread 0 has {sent} misses in flight")
    assert sent == holder_count, f"thread 0 sent {sent} misses, expected {holder_count} under thread 1's floor of 2"

    # Thread 1 misses and takes the two MSHRs of its reset floor
    start = env.cycle
    env.core.load_program(1, [ProgOp("load", va, 8, pc=0x7800 + 4 * k, delay=0) for k, va in enumerate(waiter)])
    await env.wait_cycles(60)
    failures = []
    taken = len(watch.requested(waiter_lines, start))
    env.log.info(f"cycle {env.cycle}: thread 1 sent {taken} misses into the free MSHRs")
    if taken != 2:
        failures.append(f"thread 1 sent {taken} misses into the 2 free MSHRs")

    # Raise thread 1's floor while both threads wait on misses, with no MSHR free
    _, error = await env.apb(REG_PART[(1, "mshr")], part_word(MSHR_RAISED_FLOOR, MSHR_COUNT))
    assert not error, "MSHR floor raise refused"
    status = await read_status(env)
    env.log.info(f"cycle {env.cycle}: STATUS {status:#x} after the raise")
    if not status & 2:
        failures.append(f"STATUS {status:#x} does not show thread 1's raised MSHR floor as pending")

    # Free thread 0's MSHRs one at a time and time thread 1's next request from the freeing response
    waits = []
    in_flight = [line for _, line, _ in watch.requested(holder_lines)]
    for line in in_flight[:MSHR_RAISED_FLOOR - 2]:
        before = len(watch.requested(waiter_lines, start))
        freed_before = len(watch.freed)
        env.l2.release(line)
        await env.wait_cycles(MSHR_RELEASE_GAP)
        freed = [cycle for cycle, _ in watch.freed[freed_before:]]
        requests = watch.requested(waiter_lines, start)[before:]
        if not freed:
            failures.append(f"line {line:#x} released, no Data response in {MSHR_RELEASE_GAP} cycles")
            continue
        if not requests:
            failures.append(f"Data response in cycle {freed[0]}, no thread 1 request in {MSHR_RELEASE_GAP} cycles")
            continue
        wait = requests[0][0] - freed[0]
        waits.append(wait)
        thread0_after = len(watch.requested(holder_lines)) - holder_count
        env.log.info(f"freeing response in cycle {freed[0]}, thread 1 request in cycle {requests[0][0]} "
                     f"({wait} cycles), thread 0 requests beyond its first {holder_count}: {thread0_after}")
        if len(requests) > 1:
            failures.append(f"one freed MSHR gave thread 1 {len(requests)} requests")
        if wait > MSHR_FLOOR_BOUND:
            failures.append(f"thread 1 below its MSHR floor got its MSHR {wait} cycles after the freeing "
                            f"response, bound {MSHR_FLOOR_BOUND}")
    status = await read_status(env)
    env.log.info(f"cycle {env.cycle}: STATUS {status:#x} with thread 1 at its floor, waits {waits}")
    if status & 2:
        failures.append(f"STATUS {status:#x} still shows the floor pending with thread 1 at its floor")
    if len(watch.requested(holder_lines)) != holder_count:
        failures.append("thread 0 took an MSHR while thread 1 was below its raised floor")

    # Let everything finish and put the reset floor back
    env.l2.release_all()
    await env.run_until_done(max_cycles=20000)
    _, error = await env.apb(REG_PART[(1, "mshr")], part_word(2, MSHR_COUNT))
    assert not error, "MSHR floor write back to reset refused"
    await env.finish()
    for text in failures:
        env.log.error(text)
    assert waits, "no freed MSHR was measured"
    assert not failures, failures[0]


# Message passing with snoops of both lines while the reader's loads are in the pipes

class SnoopOverLoad:
    """Count SnoopInvalidates taken while a load of the snooped line is between its wakeup and its result."""

    def __init__(self, env):
        self.env = env
        self.woken = []
        self.hits = 0
        self.snoops = 0
        self.running = True

    async def run(self):
        dut = self.env.dut
        core = self.env.core
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            now = self.env.cycle
            self.woken = [(cycle, slot) for cycle, slot in self.woken if now - cycle <= 3]
            valid = int(dut.m_ldwk_valid.value)
            for pipe in range(2):
                if (valid >> pipe) & 1:
                    slot = core._inflight_load(bits(int(dut.m_ldwk_tid.value), pipe, 1),
                                               bits(int(dut.m_ldwk_rob.value), pipe, 8))
                    if slot is not None:
                        self.woken.append((now, slot))
            if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value) and int(dut.s_l2_snp_op.value) == 1:
                self.snoops += 1
                line = int(dut.s_l2_snp_addr.value)
                if any(slot.result is None and any(pa // 64 == line for pa, _ in slot.ref.parts)
                       for _, slot in self.woken):
                    self.hits += 1


async def snoop_lines(env, lines, rng, until):
    """Take the lines from the L1 with SnoopInvalidates that leave their data unchanged."""
    while not until():
        await env.wait_cycles(rng.randint(4, 12))
        line = rng.choice(lines)
        if not env.l2.snoop_open(line):
            env.l2.ext_update(line, lambda data: None)


@cocotb.test()
async def litmus_message_passing_snooped(dut):
    """Thread 1 writes data then flag, thread 0 reads flag and data several times, while the L2 snoops both
    lines away and the reader's misses refill them; every outcome must be allowed by RVWMO."""
    from tky_ref_model import Litmus
    from tky_top_tests import LITMUS_PA, add_thread_events, litmus_value, report_outcomes, run_round
    assert THREADS == 2, "needs the two-thread build"
    rounds = 30
    core_cfg = CoreConfig(seed=SEED + 79, operand_delay=(0, 4))
    env = TopEnv(dut, threads=2, seed=SEED, core_cfg=core_cfg, max_cycles=rounds * 3000,
                 l2_cfg=L2Config(seed=SEED + 79, latency=(3, 12)))
    bare_setup(env)
    await env.start()
    watch = SnoopOverLoad(env)
    cocotb.start_soon(watch.run())
    rng = random.Random(SEED * 233)
    outcomes = {}
    forbidden = []
    for index in range(rounds):
        x = LITMUS_PA + 0x100_000 + 0x200 * index
        y = x + 0x100
        initial = {x: env.ref.read(x, 8), y: env.ref.read(y, 8)}
        writer = [ProgOp("store", x, 8, data=litmus_value(index, 1, 0), addr_delay=rng.randint(0, 30),
                         data_delay=rng.randint(0, 30)),
                  ProgOp("store", y, 8, data=litmus_value(index, 1, 1), addr_delay=rng.randint(0, 30),
                         data_delay=rng.randint(0, 30))]
        reader = []
        for _ in range(3):
            reader += [ProgOp("load", y, 8, delay=rng.randint(0, 40)), ProgOp("load", x, 8, delay=rng.randint(0, 40))]
        done = [False]
        snooper = cocotb.start_soon(snoop_lines(env, [x // 64, y // 64], rng, lambda: done[0]))
        seen = await run_round(env, [reader, writer])
        done[0] = True
        await snooper
        test = Litmus(initial)
        add_thread_events(test, 0, reader, seen)
        add_thread_events(test, 1, writer, seen)
        values = ["new" if seen[id(op)][0] == litmus_value(index, 1, int(op.va == y)) else "old" for op in reader]
        outcome = " ".join(f"{'y' if op.va == y else 'x'}={value}" for op, value in zip(reader, values))
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        verdict = test.check()
        if verdict:
            forbidden.append(f"round {index}: {outcome}: {verdict}")
    watch.running = False
    label = "message passing with snoops"
    report_outcomes(env, label, outcomes, forbidden)
    env.log.info(f"{label}: {watch.snoops} SnoopInvalidates taken, {watch.hits} of them while a load of the line "
                 "was in a load pipe")
    await env.finish()
    assert not forbidden, f"{label}: {forbidden[0]}"
    assert watch.hits, "no SnoopInvalidate met a load of its line in a load pipe"


# AMO write pass held off past its lock by fills to its set

AMO_LOCK_ROUNDS = 16
AMO_LOCK_PA = 0x8F00_0000
AMO_SET_FILLS = 7


@cocotb.test()
async def amo_lock_runs_out(dut):
    """One thread's AMO reads its line, then seven fills of the other thread's misses to the same set keep
    the set busy, so the write pass comes after the lock has run out and reads the line again. The threads
    swap roles every round, and the release of the fills is swept against the AMO's commit; every result
    is checked against the model."""
    from tky_top_shared_tests import AmoRetryWatch
    assert THREADS == 2, "needs the two-thread build"
    core_cfg = CoreConfig(seed=SEED + 83, operand_delay=(0, 0))
    env = TopEnv(dut, threads=2, seed=SEED, core_cfg=core_cfg, l2_cfg=L2Config(seed=SEED + 83, latency=(1, 1)),
                 max_cycles=60000)
    bare_setup(env)
    await env.start()
    watch = AmoRetryWatch(env)
    cocotb.start_soon(watch.run())
    rng = random.Random(SEED * 239)
    for index in range(AMO_LOCK_ROUNDS):
        owner = index % 2
        delay = index // 2
        set_index = 8 + index
        word = AMO_LOCK_PA + 64 * set_index + 8 * rng.randrange(8)
        fills = [(AMO_LOCK_PA + 0x1000 * (k + 1) + 64 * set_index) // 64 for k in range(AMO_SET_FILLS)]

        # Own the AMO's line in M, then let the other thread miss on seven other lines of its set
        await run_ops(env, owner, [ProgOp("store", word, 8, data=rng.getrandbits(64))])
        env.l2.cfg.hold_lines.update(fills)
        env.core.load_program(1 - owner, [ProgOp("load", 64 * line, 8, delay=0) for line in fills])
        for _ in range(400):
            await env.wait_cycles(1)
            if all(any(request[1] == line for request in env.l2.pending.values()) for line in fills):
                break

        # Release the fills a swept number of cycles after the AMO's commit
        amo = ProgOp("amo", word, 8, data=rng.getrandbits(64), amo="add")
        env.core.load_program(owner, [amo])
        env.core.append_fences()
        before = watch.count[owner]
        for _ in range(400):
            await env.wait_cycles(1)
            slot = next((s for s in env.core.inflight[owner] if s.prog is amo), None)
            if slot is None or slot.commit_sent:
                break
        await env.wait_cycles(delay)
        for line in fills:
            env.l2.release(line)
        await env.run_until_done(max_cycles=4000)
        env.log.info(f"round {index}: thread {owner} AMO, fills released {delay} cycles after its commit, write "
                     f"passes sent back {watch.count[owner] - before}")
    watch.running = False
    await env.finish()
    env.log.info(f"AMO lock run out: passes sent back per thread {watch.count} in {AMO_LOCK_ROUNDS} rounds")
    for tid in range(2):
        assert watch.count[tid], f"thread {tid}: no AMO write pass was sent back after its lock ran out"
