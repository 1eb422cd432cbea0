# Predicted-launch and load-load order tests of tky_lsu

import random

import cocotb

from tky_top_env import AQ, OPERAND_NEVER, ProgOp
from tky_ref_model import RPL_LDLD, RPL_NAMES, Litmus
from tky_spec_tests import (LAP_PA, THREAD_STRIDE, Rounds, committed_value, lap_env, lap_report, run_ops, stream,
                            warm_lines)
from tky_top_tests import SEED, add_thread_events, litmus_value, run_round, word_patch

DEPENDENT_PA = 0x8A00_0000
BLOCK_PA = 0x8B00_0000
POINTER_PA = 0x8C00_0000
LDLD_PA = 0x8D00_0000
POINTER_STALL_OFFSET = 0x80_0000
ROUND_STRIDE = 0x2000

# Dependent loop: one load every LOOP_PERIOD cycles once the first base arrives LOOP_START cycles late
LOOP_LOADS = 400
LOOP_PERIOD = 3
LOOP_START = 40
LOOP_WARMUP = 128

# Fence and acquire block: the blocker's commit is held, and the core issues the load late
BLOCK_HOLD = 60
BLOCK_ISSUE = 400
BLOCK_TRAIN = 6
BLOCK_KINDS = ("fence", "amo", "lr")

# Pointer message passing
POINTER_TRAIN = 6
POINTER_ROUNDS = 12
POINTER_PC = 0xC0F6
POINTER_LOAD_PC = 0xC35A
EVICT_LINES = 10
WAIT_LIMIT = 600

# Load-load order rounds
LDLD_ROUNDS = 12
LDLD_SETTLE = 40


# Helpers

def line_of(address):
    return address // 64


def slot_of(env, tid, prog):
    return next((s for s in env.core.inflight[tid] if s.prog is prog), None)


def first_event(env, prog, event):
    events = env.core.events(prog, event)
    return events[0] if events else None


def last_event(env, prog, event):
    events = env.core.events(prog, event)
    return events[-1] if events else None


async def wait_for(env, condition, limit=WAIT_LIMIT):
    """Wait until condition() holds; return whether it did within limit cycles."""
    for _ in range(limit):
        if condition():
            return True
        await env.wait_cycles(1)
    return condition()


async def train(env, tid, pc, first, stride, count=BLOCK_TRAIN):
    """Bring a PC to the steady state in two runs, so that the second run's instances are tracked when they
    commit and the entry's next address is synchronized; return the next address of the stride."""
    await run_ops(env, tid, stream(pc, first, stride, count, 0))
    await run_ops(env, tid, stream(pc, first + stride * count, stride, count, 0))
    return first + 2 * stride * count


# Dependent loop

def dependent_loop(pc, base, stride, count):
    """A stride stream whose first base arrives late and whose every later base is produced LOOP_PERIOD cycles
    after the one before, as in a loop whose address chain limits it."""
    ops = []
    for index in range(count):
        op = ProgOp("load", base + stride * index, 8, pc=pc, delay=LOOP_START)
        if ops:
            op.after = ops[-1]
            op.after_delay = LOOP_PERIOD
        ops.append(op)
    return ops


def launch_figures(env, ops):
    """Share of loads whose data came from a launch before their issue, and the mean issue-to-data cycles of
    launched and of other loads (negative when the data came first)."""
    launched = []
    others = []
    for op in ops:
        issue = last_event(env, op, "issue")
        predicted = last_event(env, op, "pred_result")
        result = last_event(env, op, "result")
        if issue is None or result is None:
            continue
        if predicted is not None and predicted[0] < issue and env.core.events(op, "verified"):
            launched.append(predicted[0] - issue)
        else:
            others.append(result[0] - issue)
    total = len(launched) + len(others)

    def mean(values):
        return sum(values) / len(values) if values else float("nan")

    return dict(loads=total, launched=len(launched), share=len(launched) / total if total else 0.0,
                launched_latency=mean(launched), other_latency=mean(others))


@cocotb.test()
async def lap_dependent_loop(dut):
    """A stride stream issued at the rate of a dependent loop, over L1-resident and over cold lines: most
    steady-state loads of the resident stream get their data from a launch before their issue."""
    env = lap_env(dut, max_cycles=120000)
    await env.start()
    programs = {}
    for kind in ("resident", "cold"):
        streams = []
        for tid in range(env.threads):
            base = DEPENDENT_PA + tid * THREAD_STRIDE + (0x8_0000 if kind == "cold" else 0)
            if kind == "resident":
                await warm_lines(env, tid, [base + 64 * line for line in range(LOOP_LOADS * 8 // 64 + 1)])
            streams.append(dependent_loop(0xD0A6 + 0x100 * tid + (0x40 if kind == "cold" else 0), base, 8,
                                          LOOP_LOADS))
        env.log.info(f"{kind} dependent loop: {LOOP_LOADS} loads per thread, one every {LOOP_PERIOD} cycles")
        start = env.cycle
        for tid in range(env.threads):
            env.core.load_program(tid, streams[tid])
        env.core.append_fences()
        await env.run_until_done(max_cycles=40000)
        env.log.info(f"{kind} dependent loop done in {env.cycle - start} cycles")
        programs[kind] = streams
        lap_report(env, f"{kind} dependent loop")
    await env.finish()

    # Report both streams, then hold the resident one to its share
    shares = {}
    for kind, streams in programs.items():
        for tid, ops in enumerate(streams):
            figures = launch_figures(env, ops[LOOP_WARMUP:])
            shares[(kind, tid)] = figures
            env.log.info(f"{kind} stream thread {tid}: {figures['launched']} of {figures['loads']} steady-state "
                         f"loads ({100 * figures['share']:.1f}%) had data from a launch before their issue; mean "
                         f"issue-to-data {figures['launched_latency']:.1f} cycles launched, "
                         f"{figures['other_latency']:.1f} cycles otherwise")
    for tid in range(env.threads):
        figures = shares[("resident", tid)]
        assert figures["loads"] == LOOP_LOADS - LOOP_WARMUP, f"thread {tid}: steady-state loads missing"
        assert figures["share"] > 0.5, (f"thread {tid}: only {100 * figures['share']:.1f}% of the resident "
                                        "stream's steady-state loads had data from a launch before their issue")


# Fence and acquire block

def blocker_op(kind, word, index):
    if kind == "fence":
        return ProgOp("fence", pc=0x9104)
    if kind == "amo":
        return ProgOp("amo", word, 8, data=index + 1, amo="add", aqrl=AQ, pc=0x9204)
    return ProgOp("lr", word + 0x40, 8, aqrl=AQ, pc=0x9208)


async def block_round(env, rounds, tid, index, kind):
    """Hold a FENCE, AMO.aq or LR.aq incomplete while a predicted load waits behind it; the load must not
    launch before the blocker completes, and must launch after it, ahead of its issue."""
    base = BLOCK_PA + tid * THREAD_STRIDE + ROUND_STRIDE * index
    pc = 0x9300 + 0x20 * (index % 4)
    await warm_lines(env, tid, [base + 64 * line for line in range(4)])
    target = await train(env, tid, pc, base, 8)
    blocker = blocker_op(kind, base + 0x1000, index)
    load = ProgOp("load", target, 8, pc=pc, delay=BLOCK_ISSUE)
    env.core.commit_held.add(id(blocker))
    env.core.load_program(tid, [blocker, load])
    await env.wait_cycles(BLOCK_HOLD)
    slot = slot_of(env, tid, load)
    record = env.core._lap_record(slot) if slot is not None else None
    predicted = record is not None and record.prediction == target
    env.core.commit_held.discard(id(blocker))
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    rounds.count += 1
    tag = f"thread {tid} round {index} ({kind})"
    done = first_event(env, blocker, "completion")
    launch = first_event(env, load, "launch")
    issue = first_event(env, load, "issue")
    if not predicted:
        env.log.info(f"{tag}: the load had no prediction of {target:#x}, round not reached")
        return False
    if done is None:
        rounds.fail(f"{tag}: the {kind} never completed")
    elif launch is None:
        rounds.fail(f"{tag}: the load was not launched after the {kind} completed in cycle {done} "
                    f"(issued in cycle {issue})")
    elif launch < done:
        rounds.fail(f"{tag}: launch in cycle {launch} before the {kind} completed in cycle {done}")
    elif issue is not None and launch >= issue:
        rounds.fail(f"{tag}: launch in cycle {launch} not ahead of the issue in cycle {issue}")
    else:
        env.log.info(f"{tag}: {kind} completed in cycle {done}, launch in cycle {launch}, issue in cycle {issue}")
    return True


@cocotb.test()
async def lap_fence_block(dut):
    """A steady-state load behind an incomplete FENCE, AMO.aq or LR.aq is not launched until the blocker
    completes and is launched after it; fenced litmus tests with the predictor in the steady state."""
    env = lap_env(dut)
    await env.start()
    rounds = Rounds(env, "fence and acquire block")
    reached = {}
    for tid in range(env.threads):
        for index in range(3 * len(BLOCK_KINDS)):
            kind = BLOCK_KINDS[index % len(BLOCK_KINDS)]
            if await block_round(env, rounds, tid, index, kind):
                reached[(tid, kind)] = reached.get((tid, kind), 0) + 1
        lap_report(env, f"blocked launches thread {tid}")
    env.log.info(f"rounds reached: {reached}")
    for tid in range(env.threads):
        for kind in BLOCK_KINDS:
            if not reached.get((tid, kind)):
                rounds.fail(f"thread {tid}: no {kind} round had a predicted load behind it")
    if env.threads > 1:
        await fenced_litmus(env, random.Random(SEED * 139))
    await env.finish()
    rounds.check()


async def fenced_litmus(env, rng):
    """Store buffering and message passing with fences, where every load address follows a stride across
    rounds so that the predictor launches it."""
    base = LAP_PA + 0xA_0000
    forbidden = []
    for kind in ("store buffering", "message passing"):
        for index in range(24):
            x = base + (0x4_0000 if kind == "message passing" else 0) + 0x200 * index
            y = x + 0x100
            initial = {x: env.ref.read(x, 8), y: env.ref.read(y, 8)}
            if kind == "store buffering":
                programs = []
                for tid, (mine, other) in enumerate(((x, y), (y, x))):
                    programs.append([ProgOp("store", mine, 8, data=litmus_value(index, tid, 0), pc=0xA000 + tid,
                                            addr_delay=rng.randint(0, 10), data_delay=rng.randint(0, 10)),
                                     ProgOp("fence", pc=0xA010),
                                     ProgOp("load", other, 8, pc=0xA020 + 0x40 * tid, delay=rng.randint(8, 20))])
            else:
                reader = [ProgOp("load", y, 8, pc=0xA100, delay=rng.randint(8, 30)), ProgOp("fence", pc=0xA110),
                          ProgOp("load", x, 8, pc=0xA120, delay=rng.randint(8, 30))]
                writer = [ProgOp("store", x, 8, data=litmus_value(index, 1, 0), pc=0xA140,
                                 addr_delay=rng.randint(0, 20), data_delay=rng.randint(0, 20)),
                          ProgOp("fence", pc=0xA150),
                          ProgOp("store", y, 8, data=litmus_value(index, 1, 1), pc=0xA160,
                                 addr_delay=rng.randint(0, 20), data_delay=rng.randint(0, 20))]
                programs = [reader, writer]
            seen = await run_round(env, programs)
            test = Litmus(initial)
            for tid in range(2):
                add_thread_events(test, tid, programs[tid], seen)
            verdict = test.check()
            if verdict:
                forbidden.append(f"{kind} round {index}: {verdict}")
        lap_report(env, f"fenced {kind}")
    for text in forbidden:
        env.log.error(text)
    assert not forbidden, forbidden[0]


# Pointer message passing with the dependent load launched on a predicted address

class PointerRound:
    """Addresses and values of one round: P holds &Z until the writer stores &X into it after X."""

    def __init__(self, index, rng):
        base = POINTER_PA + 0x8000 * index
        self.x = base + 0x40 * (index % 32) + 0x20
        self.pointer = base + 0x4000 + 0x40 * ((index + 11) % 32) + 8 * rng.randrange(8)
        self.z = base + 0x6000 + 0x40 * ((index + 23) % 32) + 8 * rng.randrange(8)
        self.evict = [POINTER_PA + 0x40_0000 + 0x1_0000 * index + 0x1000 * k + (self.x & 0xFC0)
                      for k in range(EVICT_LINES)]
        self.new_x = litmus_value(index, 1, 0)


def pointer_reader(round_data):
    """ld r1,0(P) on a PC that never settles, then ld r2,0(r1) on a steady PC."""
    first = ProgOp("load", round_data.pointer, 8, pc=POINTER_LOAD_PC, delay=0)
    second = ProgOp("load", 0, 8, pc=POINTER_PC, after=first, after_delay=1, address_from=True)
    return first, second


def pointer_outcome(env, round_data, initial, first, second, writer):
    """Check one round's committed values against RVWMO; return (r1, r2, verdict)."""
    r1 = committed_value(env, first)
    r2 = committed_value(env, second)
    test = Litmus(initial)
    if writer == "ext":
        test.order_hart("ext")
    test.store(writer, round_data.x, round_data.new_x)
    if writer != "ext":
        test.fence(writer)
    test.store(writer, round_data.pointer, round_data.x)
    loaded = test.load(0, round_data.pointer, r1)
    test.load(0, r1, r2, depends=loaded)
    return r1, r2, test.check()


def launched_early(env, first, second, before):
    """The dependent load's predicted data was sent before the cycle of the finding event, while the first load
    had issued and not yet read its data."""
    predicted = env.core.events(second, "pred_result")
    issued = first_event(env, first, "issue")
    read = first_event(env, first, "result")
    return (bool(predicted) and predicted[0][0] < before and issued is not None and issued < before
            and (read is None or read[0] > before))


async def pointer_rounds(dut, finder):
    """DR-22 rounds: the second load is launched on a predicted &X and reads the old X while the first load
    waits, then a drain, a snoop or an eviction finds it; r1=&X with the old X must never commit."""
    env = lap_env(dut, max_cycles=POINTER_ROUNDS * 12000)
    rng = random.Random(SEED * 151 + len(finder))
    plan = [PointerRound(index, rng) for index in range(POINTER_ROUNDS)]
    for round_data in plan:
        env.preload(round_data.pointer, list(round_data.z.to_bytes(8, "little")))
    await env.start()
    label = f"pointer message passing, {finder}"
    rounds = Rounds(env, label)
    covered = 0
    outcomes = {}
    for index, round_data in enumerate(plan):
        tag = f"round {index}"
        x_line = line_of(round_data.x)
        p_line = line_of(round_data.pointer)

        # Train the dependent load's PC so that its next address is X
        train_start = round_data.x - 16 * POINTER_TRAIN
        await warm_lines(env, 0, [train_start, round_data.x, round_data.z])
        if finder == "eviction":
            await run_ops(env, 0, [ProgOp("store", round_data.x + 8, 8, data=index)])
        if finder == "drain":
            await warm_lines(env, 1, [round_data.x, round_data.pointer, round_data.pointer + 0x1000])
        next_address = await train(env, 0, POINTER_PC, train_start, 8, POINTER_TRAIN)
        assert next_address == round_data.x
        initial = {round_data.x: env.ref.read(round_data.x, 8), round_data.pointer: env.ref.read(round_data.pointer, 8),
                   round_data.z: env.ref.read(round_data.z, 8)}
        assert initial[round_data.pointer] == round_data.z
        first, second = pointer_reader(round_data)
        writer = "ext"
        if finder == "drain":
            writer = 1
            await drain_finder(env, round_data, first, second)
            finding = first_event(env, env.core.programs[1][0], "completion")
        else:
            env.l2.cfg.hold_lines.add(p_line)
            program = [first, second]
            if finder == "eviction":
                program += [ProgOp("load", line, 8, pc=0xC400, delay=rng.randint(6, 12)) for line in round_data.evict]
            env.core.load_program(0, program)
            finding = await remote_finder(env, round_data, first, second, finder, x_line)
            env.l2.release(p_line)
        env.core.append_fences()
        await env.run_until_done(max_cycles=6000)
        rounds.count += 1
        early = finding is not None and launched_early(env, first, second, finding)
        covered += early
        r1, r2, verdict = pointer_outcome(env, round_data, initial, first, second, writer)
        names = {round_data.x: "&X", round_data.z: "&Z", initial[round_data.x]: "old",
                 round_data.new_x: "new", initial[round_data.z]: "Z"}
        outcome = f"r1={names.get(r1, hex(r1))} r2={names.get(r2, hex(r2))}"
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        causes = [RPL_NAMES[cause] for _, cause in env.core.events(second, "replay")]
        env.log.info(f"{tag}: {outcome}, launched ahead of the {finder}: {early}, replays of the second load "
                     f"{causes}")
        if verdict:
            rounds.fail(f"{tag}: {outcome} is forbidden by RVWMO: {verdict}")
    lap_report(env, label)
    for outcome, count in sorted(outcomes.items()):
        env.log.info(f"{label}: {outcome} in {count} rounds")
    env.log.info(f"{label}: {covered} of {POINTER_ROUNDS} rounds had the second load's predicted data sent before "
                 "the finding event")
    if not covered:
        rounds.fail(f"no round launched the second load ahead of the {finder}, so the case was not reached")
    await env.finish()
    rounds.check()


async def remote_finder(env, round_data, first, second, finder, x_line):
    """Once the first load waits on P and the second has its predicted data, take X's line away (snoop, or
    evictions by younger loads), then have the second requester write X and P in that order."""
    await wait_for(env, lambda: (slot_of(env, 0, first) is not None and slot_of(env, 0, first).issue_cycle is not None
                                 and env.core.events(second, "pred_result") != []), limit=200)
    finding = None
    if finder == "eviction":
        written = len(env.l2.writes)
        evicted = await wait_for(env, lambda: any(line == x_line and source == "wb"
                                                  for _, line, _, source in env.l2.writes[written:]))
        if evicted:
            finding = next(cycle for cycle, line, _, source in env.l2.writes[written:]
                           if line == x_line and source == "wb")
        else:
            env.log.info("X's line was not evicted while the first load waited")
    else:
        finding = env.cycle
    first_write = len(env.l2.writes)
    env.l2.ext_store(x_line, word_patch(round_data.x % 64, round_data.new_x))
    await wait_for(env, lambda: any(source == "ext" and line == x_line
                                    for _, line, _, source in env.l2.writes[first_write:]), limit=2000)
    first_write = len(env.l2.writes)
    p_line = line_of(round_data.pointer)
    env.l2.ext_store(p_line, word_patch(round_data.pointer % 64, round_data.x))
    await wait_for(env, lambda: any(source == "ext" and line == p_line
                                    for _, line, _, source in env.l2.writes[first_write:]), limit=2000)
    waiting = slot_of(env, 0, first)
    if waiting is not None and waiting.result is not None and finding is not None and waiting.result[2] < finding:
        finding = None
    return finding


async def drain_finder(env, round_data, first, second):
    """Thread 1 writes X, fences and writes P while thread 0's first load waits behind its own older store to
    the same VA bits 19:3 in another page 8 MiB away (a page alias stall), so its address is known and its data
    unread when thread 1's drain of X finds the second load."""
    stall = ProgOp("store", round_data.pointer + POINTER_STALL_OFFSET, 8, data=0x77, addr_delay=0,
                   data_delay=OPERAND_NEVER >> 1)
    first.delay = 6
    writer = [ProgOp("store", round_data.x, 8, data=round_data.new_x, pc=0xC500, addr_delay=24, data_delay=0),
              ProgOp("fence", pc=0xC504),
              ProgOp("store", round_data.pointer, 8, data=round_data.x, pc=0xC508, addr_delay=0, data_delay=0),
              ProgOp("fence", pc=0xC50C)]
    env.core.load_program(0, [stall, first, second])
    env.core.load_program(1, writer)
    await wait_for(env, lambda: first_event(env, writer[-1], "completion") is not None, limit=2000)
    held = slot_of(env, 0, stall)
    if held is not None:
        held.data_at = env.cycle


@cocotb.test()
async def lap_pointer_mp_drain(dut):
    """DR-22 with the other thread's drain of X as the finding event."""
    await pointer_rounds(dut, "drain")


@cocotb.test()
async def lap_pointer_mp_snoop(dut):
    """DR-22 with a snoop of X's line as the finding event."""
    await pointer_rounds(dut, "snoop")


@cocotb.test()
async def lap_pointer_mp_eviction(dut):
    """DR-22 with an eviction of X's line as the finding event."""
    await pointer_rounds(dut, "eviction")


# Same-line load-load order

async def ldld_rounds(dut, older_known):
    """A younger load of line A has read data when a snoop rewrites A. With the only older unread load known
    to be on line B (a held miss), no load-load replay may follow. With the older load's address still
    unknown, the younger load must be replayed with cause load-load order."""
    env = lap_env(dut, max_cycles=LDLD_ROUNDS * 6000)
    await env.start()
    rng = random.Random(SEED * 157 + int(older_known))
    label = "older load on another line" if older_known else "older load address unknown"
    rounds = Rounds(env, label)
    covered = 0
    for index in range(LDLD_ROUNDS):
        tid = index % env.threads
        base = LDLD_PA + tid * THREAD_STRIDE + ROUND_STRIDE * index + 0x100 * older_known
        a_word = base + 0x40 * (index % 16) + 8 * rng.randrange(8)
        b_word = base + 0x1000 + 0x40 * ((index + 5) % 16) + 8 * rng.randrange(8)
        same_line = not older_known and index % 2 == 1
        older_word = a_word if same_line else b_word
        await warm_lines(env, tid, [a_word])
        initial = {a_word: env.ref.read(a_word, 8), b_word: env.ref.read(b_word, 8)}
        new_value = litmus_value(index, 3, 0)
        older = ProgOp("load", older_word, 8, pc=0xE000 + 0x40 * index, delay=0 if older_known else OPERAND_NEVER >> 1)
        younger = ProgOp("load", a_word, 8, pc=0xE020 + 0x40 * index, delay=2)
        if older_known:
            env.l2.cfg.hold_lines.add(line_of(b_word))
        ldld_before = env.core.stats["replay_ldld"]
        env.core.load_program(tid, [older, younger])
        tag = f"thread {tid} round {index}"

        # Wait for the younger load's data, and for the older load's miss when its address is known
        def ready():
            young = slot_of(env, tid, younger)
            old = slot_of(env, tid, older)
            if young is None or young.result is None or old is None:
                return False
            return not older_known or (old.issue_cycle is not None and line_of(b_word) in
                                       {request[1] for request in env.l2.pending.values()})
        if not await wait_for(env, ready):
            rounds.fail(f"{tag}: the younger load returned no data, or the older load sent no miss")
        first_write = len(env.l2.writes)
        env.l2.ext_store(line_of(a_word), word_patch(a_word % 64, new_value))
        await wait_for(env, lambda: any(source == "ext" and line == line_of(a_word)
                                        for _, line, _, source in env.l2.writes[first_write:]), limit=2000)
        written = env.cycle
        old_slot = slot_of(env, tid, older)
        unread = old_slot is not None and old_slot.result is None
        await env.wait_cycles(LDLD_SETTLE)
        if older_known:
            env.l2.release(line_of(b_word))
        else:
            issue_now(env, tid, older)
        env.core.append_fences()
        await env.run_until_done(max_cycles=4000)
        rounds.count += 1
        seen_old = committed_value(env, older)
        seen_young = committed_value(env, younger)
        replays = env.core.events(younger, "replay")
        ldld = env.core.stats["replay_ldld"] - ldld_before
        env.log.info(f"{tag}: older load on {'line A' if same_line else 'line B'}, unread at the write "
                     f"({written}): {unread}, values old {seen_old:#x} young {seen_young:#x}, replays of the "
                     f"younger load {[(c, RPL_NAMES[k]) for c, k in replays]}")
        if not unread:
            env.log.info(f"{tag}: the older load had read data before the write, round not reached")
            continue
        covered += 1
        test = Litmus(initial)
        test.store("ext", a_word, new_value)
        test.load(tid, older_word, seen_old)
        test.load(tid, a_word, seen_young)
        verdict = test.check()
        if verdict:
            rounds.fail(f"{tag}: values forbidden by RVWMO: {verdict}")
        if older_known and ldld:
            rounds.fail(f"{tag}: {ldld} load-load replays although the only older unread load was known to be on "
                        "another line")
        if not older_known and RPL_LDLD not in [cause for _, cause in replays]:
            rounds.fail(f"{tag}: the younger load was not replayed with cause load-load order although the older "
                        "load's address was unknown")
    env.log.info(f"{label}: {covered} of {LDLD_ROUNDS} rounds had the older load unread at the write")
    if not covered:
        rounds.fail("no round held the older load unread at the write")
    await env.finish()
    rounds.check()


def issue_now(env, tid, older):
    """Make the held load's base ready, so that the core issues it."""
    slot = slot_of(env, tid, older)
    if slot is not None and slot.issue_cycle is None:
        slot.issue_at = env.cycle


@cocotb.test()
async def ldld_other_line_miss(dut):
    """A snoop to line A keeps a younger load of A whose only older unread load misses on line B."""
    await ldld_rounds(dut, older_known=True)


@cocotb.test()
async def ldld_unknown_address(dut):
    """A snoop to line A replays a younger load of A while an older load's address is unknown."""
    await ldld_rounds(dut, older_known=False)
