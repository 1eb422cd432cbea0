# Evictions beside a locked way

import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tky_access_tests import PortMonitor, bare_setup, check_clean, committed_value, run_round
from tky_l2_model import MESI_M, SNP_INVAL, SNP_SHARED, L2Config
from tky_ref_model import AMO_FUNCS
from tky_top_env import AQ, RL, CoreConfig, ProgOp, TopEnv

SEED = int(os.environ.get("TKY_SEED", "1"))
THREADS = int(os.environ.get("TKY_THREADS", "2"))
MSHR_COUNT = int(os.environ.get("TKY_MSHR_COUNT", "16"))

# Physical region of each thread's lines, and of the lines that fill the write-back buffer
EVICT_PA = (0x9A00_0000, 0x9C00_0000)
BUFFER_PA = 0x9B00_0000

SETS = 64
WAYS = 8
PAGE = 0x1000
WBB_FULL = 0xF

# Pages of one round: the lock line, up to seven resident lines and up to twelve misses
ROUND_PAGES = 32

# L2 latency ranges; sets are brought in at the short one
LATENCIES = {"short": (3, 8), "middle": (16, 30), "long": (40, 70)}

# MSHR states of tky_mem_defs.vh that hold no way
MSHR_NO_WAY = (0, 9, 10)

# Variants of the LR test and their rounds
LR_VARIANTS = ("swapped", "clean", "dirty", "snooped", "buffer_full", "two_locks")
ROUNDS = {"swapped": 8, "clean": 4, "dirty": 4, "snooped": 4, "buffer_full": 4, "two_locks": 8}

# Rounds of the AMO test, one per offset of the AMOs' dispatch before the later misses issue
AMO_OFFSETS = range(-4, 14)
LATER_MISSES = 60


def variants_selected(names):
    """The variants named in TKY_LOCK_VARIANTS, or all of them."""
    chosen = os.environ.get("TKY_LOCK_VARIANTS")
    if not chosen:
        return list(names)
    picked = [name for name in names if name in chosen.split(",")]
    assert picked, f"TKY_LOCK_VARIANTS={chosen} names none of {', '.join(names)}"
    return picked


@dataclass
class Wait:
    cycle: int
    line: int
    victim_state: int
    go: bool
    lock_valid: bool
    lock_tid: int
    wbb_full: bool

    @property
    def state_not_m(self):
        """A pass without a victim whose victim state register holds a state other than M."""
        return self.victim_state != MESI_M and not self.go


class LockWaitMonitor:
    """Record every eviction that reaches C2 of the control pipe without a victim, and count the cycles in
    which an eviction is offered to the set of an AMO lock while the other seven ways are reserved. No port
    shows either, so this reads the control pipe's C2 flops, the lock, the MSHRs and the write-back buffer;
    the results themselves are checked at the ports."""

    def __init__(self, env):
        self.env = env
        cache = env.dut.u_l1_cache
        self.ctrl = cache.u_ctrl
        self.wbb = cache.u_wbb
        self.mshr = cache.u_mshr
        self.amo = cache.u_amo
        self.waits = []
        self.met = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        ctrl = self.ctrl
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if int(ctrl.lock_valid.value) and int(self.amo.lock_amo_reg.value) and int(ctrl.evict_valid.value):
                set_index = int(ctrl.lock_line.value) % SETS
                if int(ctrl.evict_line.value) % SETS == set_index and self.reserved_ways(set_index) == WAYS - 1:
                    self.met += 1
            if not int(ctrl.c2_is_evict.value) or int(ctrl.c2_victim_ok_reg.value):
                continue
            self.waits.append(Wait(self.env.cycle, int(ctrl.c2_line.value), int(ctrl.c2_victim_state_reg.value),
                                   bool(int(ctrl.c2_evict_go.value)), bool(int(ctrl.lock_valid.value)),
                                   int(ctrl.lock_tid.value), int(self.wbb.valid_reg.value) == WBB_FULL))

    def reserved_ways(self, set_index):
        ways = set()
        for index in range(MSHR_COUNT):
            if int(self.mshr.state_reg[index].value) in MSHR_NO_WAY or not int(self.mshr.resv_reg[index].value):
                continue
            if int(self.mshr.line_reg[index].value) % SETS == set_index:
                ways.add(int(self.mshr.way_reg[index].value))
        return len(ways)

    def since(self, first, set_index):
        return [w for w in self.waits[first:] if w.line % SETS == set_index]


@dataclass
class Round:
    lock_tid: int
    set_index: int
    page: int
    latency: str = "long"
    others: str = "clean"
    resident: int = WAYS - 1
    target_state: str = "clean"
    target_first: bool = False
    misses: int = 12
    hold: int = 40
    snoops: int = 0
    buffer_full: bool = False


@dataclass
class Outcome:
    rounds: int = 0
    reached: int = 0
    passes: int = 0
    state_not_m: int = 0
    sc_success: int = 0
    sc_fail: int = 0
    owners: set = field(default_factory=set)
    roles: set = field(default_factory=set)
    snooped_waits: int = 0
    full_waits: int = 0

    def add(self, waits, scs=()):
        self.rounds += 1
        self.reached += bool(waits)
        self.passes += len(waits)
        self.state_not_m += sum(w.state_not_m for w in waits)
        self.full_waits += sum(w.wbb_full for w in waits)
        self.owners |= {w.lock_tid for w in waits if w.lock_valid}
        for value in scs:
            self.sc_success += value == 0
            self.sc_fail += value == 1

    def text(self):
        text = (f"{self.reached} of {self.rounds} rounds reached the wait, {self.passes} eviction passes without a "
                f"victim, {self.state_not_m} of them with a victim state other than M, {self.full_waits} with the "
                f"write-back buffer full, lock owners {sorted(self.owners)}")
        if self.sc_success or self.sc_fail:
            text += f", SCs {self.sc_success} succeeded and {self.sc_fail} failed"
        return text


def lock_env(dut, seed_offset, max_cycles):
    core_cfg = CoreConfig(seed=SEED + seed_offset, operand_delay=(0, 2))
    l2_cfg = L2Config(seed=SEED + seed_offset, latency=LATENCIES["long"])
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, l2_cfg=l2_cfg, max_cycles=max_cycles)
    bare_setup(env)
    return env


def set_line(tid, page, set_index):
    return EVICT_PA[tid] + PAGE * page + 64 * set_index


def miss_loads(lines, rng, delay=0):
    return [ProgOp("load", line + 8 * rng.randrange(8), 8, delay=delay) for line in lines]


async def fill_set(env, rng, owner, lines, state):
    """Bring lines into the L1 through thread owner: clean with loads, dirty with stores, or half of each."""
    if state == "cold" or not lines:
        return
    ops = []
    for index, line in enumerate(lines):
        address = line + 8 * rng.randrange(8)
        if state == "dirty" or (state == "mixed" and index % 2):
            ops.append(ProgOp("store", address, 8, data=rng.getrandbits(64)))
        else:
            ops.append(ProgOp("load", address, 8, delay=0))
    await run_round(env, owner, ops, max_cycles=6000)


async def settle(env):
    """Let the grant acks of the last fills go, so that no way of the set stays reserved."""
    await env.wait_cycles(24)


async def wait_completion(env, prog, limit=3000):
    """Wait for an atomic's completion on m_stc and return its cycle."""
    for _ in range(limit):
        seen = env.core.events(prog, "completion")
        if seen:
            return seen[0]
        await env.wait_cycles(1)
    env.dump_state()
    raise AssertionError(f"{prog.kind} of {prog.va:#x} did not complete within {limit} cycles")


async def release_after(env, prog, cycles):
    await env.wait_cycles(cycles)
    env.core.commit_held.discard(id(prog))


async def snoop_on_wait(env, monitor, rng, first, set_index, lines, count, limit=120):
    """Once an eviction of the set has waited for the lock, queue SnoopShared or SnoopInvalidate of count
    lines of the set."""
    for _ in range(limit):
        await env.wait_cycles(1)
        if monitor.since(first, set_index):
            for line in rng.sample(lines, min(count, len(lines))):
                env.l2.snoop_queue.append((rng.choice((SNP_SHARED, SNP_INVAL)), line // 64, False))
            return


async def fill_buffer(env, rng, set_index, page):
    """Fill the write-back buffer with four dirty victims of another set, whose WriteBackAcks come late."""
    other = (set_index + SETS // 2) % SETS
    lines = [BUFFER_PA + PAGE * (page + k) + 64 * other for k in range(WAYS + 4)]
    await fill_set(env, rng, 0, lines[:WAYS], "dirty")
    env.l2.cfg.wb_ack_delay = 200
    await run_round(env, 0, miss_loads(lines[WAYS:], rng), max_cycles=6000)
    env.l2.cfg.wb_ack_delay = 0
    assert int(env.dut.u_l1_cache.u_wbb.valid_reg.value) == WBB_FULL, "the write-back buffer is not full"


def round_lines(spec):
    miss_tid = 1 - spec.lock_tid
    target = set_line(spec.lock_tid, spec.page, spec.set_index)
    resident = [set_line(miss_tid, spec.page + 1 + k, spec.set_index) for k in range(spec.resident)]
    fresh = [set_line(miss_tid, spec.page + WAYS + k, spec.set_index) for k in range(spec.misses)]
    return target, resident, fresh


async def prepare_set(env, rng, spec):
    """Bring the other thread's resident lines and the lock line into the set, in the order asked, then fill
    the write-back buffer if asked."""
    env.l2.cfg.latency = LATENCIES["short"]
    target, resident, _ = round_lines(spec)
    state = spec.target_state
    if state == "shared":
        env.l2.cfg.grant_exclusive = 0.0
        state = "clean"
    steps = [(spec.lock_tid, [target], state), (1 - spec.lock_tid, resident, spec.others)]
    for owner, lines, kind in (steps if spec.target_first else steps[::-1]):
        await fill_set(env, rng, owner, lines, kind)
    env.l2.cfg.grant_exclusive = 0.5
    if spec.buffer_full:
        await fill_buffer(env, rng, spec.set_index, spec.page)
    await settle(env)
    env.l2.cfg.latency = LATENCIES[spec.latency]
    return target


# LR of one thread against the other thread's misses

async def lr_round(env, monitor, rng, spec):
    """LR of the lock line with its SC's commit held, and from the next cycle on the other thread's misses to
    the set, two loads a cycle. Return the SC and the eviction passes without a victim."""
    target = await prepare_set(env, rng, spec)
    _, resident, fresh = round_lines(spec)
    first = len(monitor.waits)
    size = rng.choice((4, 8))
    word = target + size * rng.randrange(64 // size)
    lr = ProgOp("lr", word, size, aqrl=rng.choice((0, AQ)))
    sc = ProgOp("sc", word, size, data=rng.getrandbits(64), aqrl=rng.choice((0, RL)), addr_delay=0, data_delay=0)
    env.core.commit_held.add(id(sc))
    env.core.load_program(spec.lock_tid, [lr, sc])
    done = await wait_completion(env, lr)
    env.core.load_program(1 - spec.lock_tid, miss_loads(fresh, rng))
    cocotb.start_soon(release_after(env, sc, spec.hold))
    if spec.snoops:
        cocotb.start_soon(snoop_on_wait(env, monitor, rng, first, spec.set_index, resident + [target] + fresh,
                                        spec.snoops))
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    return sc, done, monitor.since(first, spec.set_index)


async def two_lock_round(env, monitor, rng, spec, first_misses, second_misses, gap, second_hold):
    """Each thread LRs its own dirty line of the set, and the second LR waits for the first lock to end. The
    first locker misses to the set after its SC, the second thread before its LR, gap cycles after the first
    LR completed. Return both SCs and the eviction passes without a victim."""
    env.l2.cfg.latency = LATENCIES["short"]
    first_tid, second_tid = spec.lock_tid, 1 - spec.lock_tid
    target = {tid: set_line(tid, spec.page, spec.set_index) for tid in (0, 1)}
    for tid in (0, 1):
        await fill_set(env, rng, tid, [set_line(tid, spec.page + 1 + k, spec.set_index) for k in range(3)],
                       spec.others)
    for tid in (0, 1):
        await fill_set(env, rng, tid, [target[tid]], "dirty")
    await settle(env)
    env.l2.cfg.latency = LATENCIES[spec.latency]
    fresh = {tid: [set_line(tid, spec.page + 4 + k, spec.set_index) for k in range(12)] for tid in (0, 1)}
    first = len(monitor.waits)
    pairs = {}
    for tid in (first_tid, second_tid):
        word = target[tid] + 8 * rng.randrange(8)
        pairs[tid] = (ProgOp("lr", word, 8), ProgOp("sc", word, 8, data=rng.getrandbits(64), addr_delay=0,
                                                    data_delay=0))
        env.core.commit_held.add(id(pairs[tid][1]))
    env.core.load_program(first_tid, [*pairs[first_tid], *miss_loads(fresh[first_tid][:first_misses], rng)])
    await wait_completion(env, pairs[first_tid][0])
    cocotb.start_soon(release_after(env, pairs[first_tid][1], spec.hold))
    await env.wait_cycles(gap)
    env.core.load_program(second_tid, [*miss_loads(fresh[second_tid][:second_misses], rng), *pairs[second_tid]])
    await wait_completion(env, pairs[second_tid][0])
    cocotb.start_soon(release_after(env, pairs[second_tid][1], second_hold))
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    return [pairs[tid][1] for tid in (first_tid, second_tid)], monitor.since(first, spec.set_index)


def sc_values(env, scs):
    return [committed_value(env, sc) for sc in scs]


def snoops_beside(ports, waits, set_index):
    """Snoops of the set taken from the first to four cycles after the last eviction pass without a victim."""
    if not waits:
        return 0
    start, end = waits[0].cycle, waits[-1].cycle + 4
    return sum(1 for cycle, _, line in ports.snoops if start <= cycle <= end and line % SETS == set_index)


def variant_round(variant, rng, index, number):
    """Round number of a variant: thread roles, the set's other lines, the SC hold and the buffer. The last
    two swapped rounds hold the SC past the LR window, so that the lock runs out under the waiting miss."""
    spec = Round(lock_tid=0, set_index=index % SETS, page=1 + ROUND_PAGES * index,
                 target_state=rng.choice(("clean", "dirty")), target_first=rng.random() < 0.5,
                 hold=rng.randint(30, 42))
    if variant == "swapped":
        spec.lock_tid = 1
        spec.others = "dirty"
        spec.resident = rng.randint(3, 4)
        spec.target_state = rng.choice(("cold", "clean", "dirty"))
        spec.hold = rng.randint(30, 42) if number < ROUNDS[variant] - 2 else rng.randint(58, 70)
    elif variant == "clean":
        spec.resident = rng.randint(5, 7)
    elif variant == "dirty":
        spec.others = "dirty"
        spec.resident = rng.randint(3, 4)
        spec.hold = rng.randint(36, 42)
    elif variant == "snooped":
        spec.others = "mixed"
        spec.resident = 5
        spec.snoops = rng.randint(3, 6)
    elif variant == "buffer_full":
        spec.resident = rng.randint(5, 7)
        spec.buffer_full = True
    return spec


@cocotb.test()
async def lock_evict_lr(dut):
    """An LR holds one way of a set while the other thread's misses take the set's other seven ways and one
    more miss of the set arrives, which waits for the lock: with the thread roles swapped, with the set's
    other lines clean or dirty, with snoops of the set, with the write-back buffer full, and with both threads
    taking LR locks on lines of the set. Every load, LR and SC against the model, the final memory against
    the model, and each variant must reach the wait."""
    assert THREADS == 2, "needs the two-thread build"
    env = lock_env(dut, 601, max_cycles=120000)
    monitor = LockWaitMonitor(env)
    ports = PortMonitor(env)
    await env.start()
    rng = random.Random(SEED * 100 + 601)
    outcomes = {}
    index = 0
    for variant in variants_selected(LR_VARIANTS):
        outcome = outcomes[variant] = Outcome()
        for number in range(ROUNDS[variant]):
            if variant == "two_locks":
                spec = Round(lock_tid=number // 2 % 2, set_index=index % SETS, page=1 + ROUND_PAGES * index,
                             latency=("long", "middle")[number % 2], others=rng.choice(("clean", "mixed")),
                             hold=rng.randint(40, 56))
                first_misses, second_misses = ((12, 0), (0, 12))[number % 2]
                gap = rng.randint(0, 4)
                second_hold = rng.randint(40, 56)
                scs, waits = await two_lock_round(env, monitor, rng, spec, first_misses, second_misses, gap,
                                                  second_hold)
                detail = (f"first LR thread {spec.lock_tid}, misses {first_misses} after it and {second_misses} "
                          f"before the second LR, holds {spec.hold} and {second_hold}, gap {gap}")
                outcome.roles |= {"second" if w.lock_tid != spec.lock_tid else "first" for w in waits
                                  if w.lock_valid}
            else:
                spec = variant_round(variant, rng, index, number)
                sc, done, waits = await lr_round(env, monitor, rng, spec)
                scs = [sc]
                outcome.snooped_waits += snoops_beside(ports, waits, spec.set_index)
                detail = (f"LR thread {spec.lock_tid}, lock line {spec.target_state}"
                          f"{' first' if spec.target_first else ''}, {spec.resident} {spec.others} lines, SC held "
                          f"{spec.hold} cycles after cycle {done}")
            values = sc_values(env, scs)
            outcome.add(waits, values)
            env.log.info(f"{variant} round {number} set {spec.set_index}: {detail}, SC results {values}, "
                         f"{len(waits)} eviction passes without a victim"
                         f"{f' from cycle {waits[0].cycle}' if waits else ''}")
            check_clean(env, ports)
            index += 1
    await env.finish()
    for variant, outcome in outcomes.items():
        env.log.info(f"{variant}: {outcome.text()}")
    for variant, outcome in outcomes.items():
        assert outcome.reached, f"{variant}: no eviction waited for the lock in {outcome.rounds} rounds"
    if "swapped" in outcomes:
        assert outcomes["swapped"].owners == {1}, "swapped: an eviction waited for a lock other than thread 1's"
    if "snooped" in outcomes:
        assert outcomes["snooped"].snooped_waits, "snooped: no snoop of the set was taken while an eviction waited"
    if "buffer_full" in outcomes:
        assert outcomes["buffer_full"].full_waits, "buffer_full: no eviction waited with the buffer full"
    if "two_locks" in outcomes:
        missing = {"first", "second"} - outcomes["two_locks"].roles
        assert not missing, f"two_locks: no eviction waited for the {' or '.join(sorted(missing))} LR's lock"


# AMO of one thread against the other thread's misses

async def amo_round(env, monitor, rng, spec, count, offset, release, snoops):
    """The other thread misses to the set, seven loads at once with their fills held at the L2 and more
    loads LATER_MISSES cycles after, and once the seven ways are reserved count AMOs of the lock line are
    dispatched offset cycles before the later loads issue. The fills are released release cycles after the
    lock is taken, and snoops of other lines of the set are sent then, so both hold off the write pass."""
    target = await prepare_set(env, rng, spec)
    _, resident, fresh = round_lines(spec)
    first = len(monitor.waits)
    met = monitor.met
    amos = []
    for number in range(count):
        size = rng.choice((4, 8))
        amos.append(ProgOp("amo", target + size * rng.randrange(64 // size), size, data=rng.getrandbits(64),
                           amo=rng.choice(AMO_FUNCS), aqrl=rng.randrange(4), addr_delay=0, data_delay=0))
    held = {line // 64 for line in fresh[:WAYS - 1]}
    env.l2.cfg.hold_lines = set(held)
    loads = miss_loads(fresh[:WAYS - 1], rng) + miss_loads(fresh[WAYS - 1:], rng, delay=LATER_MISSES)
    env.core.load_program(1 - spec.lock_tid, loads)
    start = env.cycle
    for _ in range(LATER_MISSES):
        await env.wait_cycles(1)
        if monitor.reserved_ways(spec.set_index) == WAYS - 1:
            break
    await env.wait_cycles(max(0, start + LATER_MISSES - offset - env.cycle))
    env.core.load_program(spec.lock_tid, amos)
    env.core.append_fences()
    for _ in range(400):
        await env.wait_cycles(1)
        if int(monitor.ctrl.lock_valid.value) and int(monitor.amo.lock_amo_reg.value):
            break
    for line in rng.sample(resident + fresh[:WAYS - 1], min(snoops, len(resident) + WAYS - 1)):
        env.l2.snoop_queue.append((rng.choice((SNP_SHARED, SNP_INVAL)), line // 64, False))
    await env.wait_cycles(release)
    for line in held:
        env.l2.release(line)
    await env.run_until_done(max_cycles=6000)
    env.l2.cfg.hold_lines = set()
    env.l2.released = set()
    return amos, monitor.since(first, spec.set_index), monitor.met - met


@cocotb.test()
async def lock_evict_amo(dut):
    """One to three AMOs with random aq and rl bits hold the lock of a line while the other thread's misses hold
    the set's other seven ways and more misses of the set arrive, at L2 latencies from short to long. Every
    load and AMO against the model, and an eviction must meet the lock in C1 and wait for it."""
    assert THREADS == 2, "needs the two-thread build"
    env = lock_env(dut, 611, max_cycles=120000)
    monitor = LockWaitMonitor(env)
    ports = PortMonitor(env)
    await env.start()
    rng = random.Random(SEED * 100 + 611)
    outcome = Outcome()
    for index, offset in enumerate(AMO_OFFSETS):
        spec = Round(lock_tid=index % 2, set_index=index % SETS, page=1 + ROUND_PAGES * index,
                     latency=("short", "middle", "long")[index % 3], others=rng.choice(("cold", "clean", "dirty")),
                     target_state=rng.choice(("clean", "dirty")), misses=WAYS + index % 3)
        count = 1 + index % 3
        snoops = rng.randint(0, 4)
        amos, waits, met = await amo_round(env, monitor, rng, spec, count, offset, rng.randint(0, 12), snoops)
        outcome.add(waits)
        env.log.info(f"amo round {index} set {spec.set_index}: {count} AMOs of thread {spec.lock_tid}, "
                     f"{spec.latency} latency, dispatched {offset} cycles before the later misses issue, {snoops} "
                     f"snoops, eviction offered beside the lock {met} cycles, {len(waits)} eviction passes without "
                     "a victim")
        check_clean(env, ports)
    await env.finish()
    env.log.info(f"amo: {outcome.text()}, an eviction offered beside the lock with seven ways reserved in "
                 f"{monitor.met} cycles")
    assert monitor.met, "amo: no eviction of the set was offered while an AMO lock held it"
    assert outcome.reached, (f"amo: no eviction waited for the lock in {outcome.rounds} rounds, though one was "
                             f"offered beside it in {monitor.met} cycles")
