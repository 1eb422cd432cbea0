"""Oldest-load progress under a same-set miss stream"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tky_l2_model import L2Config
from tky_top_env import ProgOp
from tky_top_shared_tests import (ATOMIC_PA, SC_ATTEMPT_BOUND, SEED, THREADS, lrsc_env, same_set_miss_stream,
                                  wait_retired)
from tky_top_tests import MSHR_COUNT, run_thread

# Bound of the interface guide on the oldest uncommitted load of a thread
OLDEST_LOAD_BOUND = 256

# Encodings of tky_mem_defs.vh and tky_lsu_defs.vh
MSHR_EVICT = 1
PARK_MISS = 6


class ProgressMonitor:
    """Time each thread's oldest uncommitted load while the L2 owes nothing that it waits for, and count the
    evictions taken while a higher MSHR waits to evict."""

    def __init__(self, env):
        self.env = env
        self.mshr = env.dut.u_l1_cache.u_mshr
        self.watched = [None] * env.threads
        self.waited = [0] * env.threads
        self.worst = [(0, None)] * env.threads
        self.evict_run = [0] * MSHR_COUNT
        self.evict_worst = 0
        self.passed_over = 0
        self.failures = []

    def l2_owes(self, line):
        """A read of the load's line not yet answered, or any write-back not yet acknowledged, which may
        hold the buffer entry that the victim of its MSHR needs, stops the count."""
        l2 = self.env.l2
        if l2.wb_pending or any(request[1] == line for request in l2.pending.values()):
            return True
        if l2.rsp_current is not None and l2.rsp_current.line == line:
            return True
        return any(response.line == line for response in l2.responses)

    def oldest_load(self, tid):
        for slot in self.env.core.inflight[tid]:
            if slot.prog.kind == "load" and not slot.wrong_path:
                return slot
        return None

    def describe(self, slot):
        """Name the LQ state of the load and the state of the MSHR it waits on."""
        entry = self.env.dut.u_lq.u_entry
        state = int(entry.state_reg[slot.lq_idx].value)
        cause = int(entry.cause_reg[slot.lq_idx].value)
        wait = int(entry.wait_reg[slot.lq_idx].value)
        text = f"LQ entry {slot.lq_idx} state {state} cause {cause} wait {wait}"
        if cause == PARK_MISS:
            index = wait % MSHR_COUNT
            text += (f", MSHR {index} state {int(self.mshr.state_reg[index].value)} line "
                     f"{int(self.mshr.line_reg[index].value) * 64:#x}")
        return text

    def sample(self):
        now = self.env.cycle
        for tid in range(self.env.threads):
            slot = self.oldest_load(tid)
            if slot is not self.watched[tid]:
                self.watched[tid] = slot
                self.waited[tid] = 0
            if slot is None or slot.issue_cycle is None or slot.result is not None:
                continue
            if self.l2_owes(slot.prog.va // 64):
                self.waited[tid] = 0
                continue
            self.waited[tid] += 1
            if self.waited[tid] > self.worst[tid][0]:
                self.worst[tid] = (self.waited[tid], slot)
            if self.waited[tid] == OLDEST_LOAD_BOUND + 1:
                self.failures.append(f"cycle {now}: thread {tid} load of {slot.prog.va:#x} (ROB {slot.rob}, "
                                     f"issued {slot.issue_cycle}) has no result {OLDEST_LOAD_BOUND} cycles "
                                     f"after the L2 last owed its line or a write-back ack, {self.describe(slot)}")
                self.env.log.error(self.failures[-1])

        # Count evictions taken past a higher MSHR that waits to evict
        states = [int(self.mshr.state_reg[i].value) for i in range(MSHR_COUNT)]
        waiting = [i for i in range(MSHR_COUNT) if states[i] == MSHR_EVICT]
        for index in range(MSHR_COUNT):
            self.evict_run[index] = self.evict_run[index] + 1 if index in waiting else 0
        self.evict_worst = max(self.evict_worst, *self.evict_run)
        if int(self.mshr.evict_take.value):
            taken = int(self.mshr.evict_pick.value)
            self.passed_over += sum(1 for index in waiting if index > taken)

    async def run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            self.sample()


@cocotb.test()
async def miss_stream_oldest_load(dut):
    """The stimulus of lrsc_loop_vs_miss_stream, under which the E1 issue check of commit df16f19 left thread 1's
    oldest load parked on an MSHR that never got to evict: every thread's oldest load must get its result
    within the interface bound once the L2 owes nothing that it waits for."""
    assert THREADS == 2, "needs the two-thread build"
    target = ATOMIC_PA[0] + 0x5_0000 + 0x7C0
    l2_cfg = L2Config(seed=SEED + 149, latency=(3, 20), snoop_rate=0.05, snoop_lines=[target // 64], snp_gap=0.2,
                      srsp_ready=0.8, gack_ready=0.8)
    env = lrsc_env(dut, 149, max_cycles=200000, l2_cfg=l2_cfg)
    await env.start()
    monitor = ProgressMonitor(env)
    cocotb.start_soon(monitor.run())

    # Miss stream of thread 1, every access in the set of the LR/SC line
    rng = random.Random(SEED * 100 + 149)
    env.core.load_program(1, same_set_miss_stream(rng, target))

    # LR/SC loop of thread 0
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
        if iteration % 10 == 9:
            env.log.info(f"iteration {iteration + 1}: cycle {env.cycle}, thread 1 at op {env.core.prog_index[1]}, "
                         f"worst oldest-load waits {[w for w, _ in monitor.worst]}, "
                         f"longest eviction wait {monitor.evict_worst}")

    # Drain thread 1
    env.core.programs[1] = env.core.programs[1][:env.core.prog_index[1]]
    env.core.append_fences()
    await env.run_until_done(max_cycles=40000)
    await env.finish()

    for tid, (waited, slot) in enumerate(monitor.worst):
        where = f" (load of {slot.prog.va:#x}, ROB {slot.rob})" if slot is not None else ""
        env.log.info(f"thread {tid}: longest wait of the oldest load with nothing owed by the L2 {waited} "
                     f"cycles{where}")
    env.log.info(f"longest MSHR wait to evict {monitor.evict_worst} cycles, {monitor.passed_over} times an "
                 f"eviction was taken past a higher waiting MSHR, SC tries {max(tries)}")
    assert monitor.passed_over > 0, "no eviction was taken past a waiting MSHR, so the case was not reached"
    assert not monitor.failures, monitor.failures[0]
    assert max(tries) <= SC_ATTEMPT_BOUND, f"an SC needed {max(tries)} tries, bound {SC_ATTEMPT_BOUND}"
