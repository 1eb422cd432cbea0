"""Allocator unit tests: offers, credits, floors and caps, store-commit ready, MSHR credit, reclaim."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
MSHRS = int(os.environ.get("TB_MSHRS", "16"))
IDX_W = 6
CNT_W = 7
CMT_MAX = 8
FLOOR_BOUND = 64
FLUSH_BOUND = 16
SOP_STORE = 0
SOP_FENCE = 4
ROB_WINDOW = 120
ROB_W = 8
WATCHDOG_CYCLES = 40000
WAKE_TRIP = 24  # a woken load is picked within 20 cycles and reaches its MSHR in E3 3 cycles later


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for k, v in enumerate(values):
        out |= v << (k * width)
    return out


class Pool:
    """Live entries of one queue with their owner, the cycle they go and their program-order number."""

    def __init__(self, depth):
        self.depth = depth
        self.live = {}

    def used(self, tid):
        return sum(1 for entry in self.live.values() if entry[0] == tid)


class Bench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.cycle = 0
        self.lq = Pool(LQ_DEPTH)
        self.sq = Pool(SQ_DEPTH)
        self.lq_leaving = []  # LQ entries committed or flushed last cycle, freed this cycle
        self.committed = {}  # SQ idx -> release cycle
        self.sq_cmt = set()
        self.sq_op = {}
        self.mshr = []  # (tid, free cycle)
        self.stats = {"loads": 0, "stores": 0, "commits": 0, "mshrs": 0, "floor_wait": 0,
                      "pending": 0}
        self.requests = [0, 0]
        self.request_since = [None, None]
        self.below_at_request = [False, False]
        self.commit_burst = (0, 3)
        self.commit_hold = (1, 8)
        self.set_partition([8, 8], [LQ_DEPTH, LQ_DEPTH], [8, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                           [2, 2], [MSHRS, MSHRS])
        self.prev_mshr_used = [0, 0]
        self.prev_mshr_credit = [0, 0]
        self.prev_sent = [0, 0]
        self.prev_mshr_refused = [False, False]
        self.mshr_credit_now = [0, 0]
        self.mshr_wake_now = [0, 0]
        self.mshr_script = None  # (thread, cycle, credit) -> (requests, takes), else random misses
        self.slot1_rate = 0.0  # share of single loads sent on slot 1 alone
        self.prev_parts = None
        self.seq = [0, 0]
        self.pending = [None, None]  # (seq, flush cycle) of an unanswered reclaim request
        self.flushes = [0, 0]
        self.peak = [0, 0]
        self.short_history = {"lq": [], "sq": []}
        self.starve = {(t, name): 0 for t in range(2) for name in ("lq", "sq")}
        self.stats.update({"reclaims": 0, "reclaimed": 0, "worst_starve": 0})

        # Take requests as the replay port shows them, a cycle after the candidate
        self.port_timing = False
        self.flushed_robs = [set(), set()]

        # Entry vectors of the queues, written at dispatch; free entries keep junk
        rng = random.Random(seed + 7919)
        self.lq_vec = [[rng.randrange(2), rng.randrange(256)] for _ in range(LQ_DEPTH)]
        self.sq_vec = [[rng.randrange(2), rng.randrange(256)] for _ in range(SQ_DEPTH)]

    def set_partition(self, lq_floor, lq_cap, sq_floor, sq_cap, mshr_floor, mshr_cap):
        self.part = {"lq_floor": lq_floor, "lq_cap": lq_cap, "sq_floor": sq_floor,
                     "sq_cap": sq_cap, "mshr_floor": mshr_floor, "mshr_cap": mshr_cap}

    def random_partition(self):
        rng = self.rng
        part = {}
        for pool, depth, top in (("lq", LQ_DEPTH, LQ_DEPTH), ("sq", SQ_DEPTH, SQ_DEPTH - 8),
                                 ("mshr", MSHRS, MSHRS)):
            floors = [rng.randrange(0, top // 2 + 1) for _ in range(2)]
            if THREADS == 1:
                floors[1] = 0
            caps = [rng.randrange(max(f, 1), depth + 1) for f in floors]
            part[pool + "_floor"] = floors
            part[pool + "_cap"] = caps
        self.part = part

    def drive_entries(self):
        d = self.dut
        for prefix, vec in (("lq", self.lq_vec), ("sq", self.sq_vec)):
            getattr(d, prefix + "_tid_vec").value = pack([tid for tid, _ in vec], 1)
            getattr(d, prefix + "_rob_vec").value = pack([rob for _, rob in vec], ROB_W)

    def drive_partition(self):
        d = self.dut
        for key, value in self.part.items():
            getattr(d, "part_" + key).value = pack(value, CNT_W)

    def shortfall(self, name, pool, holder):
        """Entries the holder must give back so that the other thread can reach its floor."""
        if THREADS < 2:
            return 0
        used = [pool.used(t) for t in range(2)]
        other = 1 - holder
        deficit = max(0, self.part[name + "_floor"][other] - used[other])
        return max(0, deficit - (pool.depth - used[0] - used[1]))

    def flushable(self, pool, tid, first):
        """Live entries of a thread at or after a program-order number that a flush frees."""
        gone = self.sq_cmt if pool is self.sq else self.lq_leaving
        return [i for i, entry in pool.live.items()
                if entry[0] == tid and entry[2] >= first and i not in gone]

    def check_candidates(self, valid, robs, c):
        """Match each reclaim request against the model and schedule the flush that answers it."""
        for t in range(2):
            if not valid[t]:
                continue
            if self.port_timing and robs[t] in self.flushed_robs[t]:
                # The replay port drops a candidate that this cycle's flush removes
                continue
            assert t < THREADS, f"{self.name}: reclaim request for an absent thread"
            found = None
            for name, pool in (("lq", self.lq), ("sq", self.sq)):
                for i in self.flushable(pool, t, 0):
                    if pool.live[i][2] % 256 == robs[t]:
                        found = (name, pool, pool.live[i][2])
            assert found, f"{self.name}: cycle {c} reclaim ROB {robs[t]} of thread {t} names no flushable entry"
            name, pool, first = found
            freed = len(self.flushable(pool, t, first))
            history = [h[t] for h in self.short_history[name]]
            assert max(history, default=0) > 0, \
                f"{self.name}: cycle {c} reclaim of thread {t} with no {name} shortfall"
            assert freed <= max(history), \
                f"{self.name}: cycle {c} reclaim frees {freed} {name} entries for a shortfall of {max(history)}"
            self.stats["reclaims"] += 1
            if self.pending[t] is None:
                self.pending[t] = (first, c + self.rng.randint(1, FLUSH_BOUND))
            elif first < self.pending[t][0]:
                self.pending[t] = (first, self.pending[t][1])

    def check_starvation(self, ld_credit, st_credit, c):
        """Fail when a thread below its floor goes 64 cycles without a credit."""
        for t in range(THREADS):
            for name, pool, credit in (("lq", self.lq, ld_credit[t]), ("sq", self.sq, st_credit[t])):
                key = (t, name)
                below = pool.used(t) < self.part[name + "_floor"][t]
                self.starve[key] = self.starve[key] + 1 if below and not credit else 0
                self.stats["worst_starve"] = max(self.stats["worst_starve"], self.starve[key])
                assert self.starve[key] <= FLOOR_BOUND, \
                    f"{self.name}: cycle {c} thread {t} below its {name} floor had no credit for {FLOOR_BOUND} cycles"

    def take_seq(self, tid):
        self.seq[tid] += 1
        return self.seq[tid] - 1

    def window_full(self, tid):
        oldest = [e[2] for pool in (self.lq, self.sq) for e in pool.live.values() if e[0] == tid]
        return bool(oldest) and self.seq[tid] - min(oldest) >= ROB_WINDOW

    def frozen(self, tid, seq):
        """The core commits nothing at or past a pending reclaim request."""
        return self.pending[tid] is not None and seq >= self.pending[tid][0]

    async def step(self, demand, hold, reset=False):
        """demand[t]: probability a slot carries thread t; hold[t]: entry lifetime range."""
        d = self.dut
        rng = self.rng
        await RisingEdge(d.clk)
        self.cycle += 1
        c = self.cycle
        assert c < WATCHDOG_CYCLES, f"{self.name}: watchdog expired"
        d.rst_n.value = 0 if reset else 1
        await Timer(1, "ns")
        self.drive_partition()
        self.drive_entries()
        if reset:
            for name in ("s_disp_ld_valid", "s_disp_st_valid", "lq_freed", "sq_release", "s_ldcmt_valid",
                         "s_stcmt_valid", "s_stcmt_sq_idx", "sq_cmt_count_t0",
                         "sq_cmt_count_t1", "mshr_used", "mshr_req_count", "s_disp_ld_tid", "s_disp_st_tid",
                         "s_disp_ld_rob", "s_disp_st_rob", "s_disp_st_op", "s_flush_valid"):
                getattr(d, name).value = 0
            return

        # Read the registered offers and credits
        ld_credit = [field(int(d.s_disp_ld_credit.value), t, 2) for t in range(2)]
        st_credit = [field(int(d.s_disp_st_credit.value), t, 1) for t in range(2)]
        ld_offer = [field(int(d.s_disp_ld_lq_idx.value), k, IDX_W) for k in range(2)]
        st_offer = int(d.s_disp_st_sq_idx.value)
        ready = [field(int(d.s_stcmt_ready.value), t, 1) for t in range(2)]
        mshr_credit = [field(int(d.mshr_credit.value), t, 2) for t in range(2)]
        mshr_wake = [field(int(d.mshr_credit_wake.value), t, 1) for t in range(2)]
        self.mshr_credit_now = mshr_credit
        self.mshr_wake_now = mshr_wake
        pending = [field(int(d.mshr_floor_pending.value), t, 1) for t in range(2)]
        recl_valid = [field(int(d.recl_cand_valid.value), t, 1) for t in range(2)]
        recl_rob = [field(int(d.recl_cand_rob.value), t, ROB_W) for t in range(2)]
        for t in range(THREADS, 2):
            assert ld_credit[t] == 0 and st_credit[t] == 0 and ready[t] == 0 \
                and mshr_credit[t] == 0 and pending[t] == 0 and mshr_wake[t] == 0, \
                f"{self.name}: absent thread active"

        # Wake the MSHR_FULL parks of a thread whose credit comes up, or stays up after a refusal
        for t in range(THREADS):
            if mshr_credit[t] and (not self.prev_mshr_credit[t] or self.prev_mshr_refused[t]):
                assert mshr_wake[t], \
                    f"{self.name}: cycle {c} MSHR credit {mshr_credit[t]} of thread {t} came without a wake"

        # Check reclaim requests and the floor bound
        for name, pool in (("lq", self.lq), ("sq", self.sq)):
            self.short_history[name] = (self.short_history[name] +
                                        [[self.shortfall(name, pool, t) for t in range(2)]])[-24:]
        if not self.port_timing:
            self.check_candidates(recl_valid, recl_rob, c)
        if self.prev_parts is not None:
            self.check_starvation(ld_credit, st_credit, c)

        # Check both credits against the caps and the other thread's floor reserve
        if self.prev_parts == self.part:
            for name, pool, credit in (("lq", self.lq, ld_credit), ("sq", self.sq, st_credit)):
                used = [pool.used(t) for t in range(2)]
                for t in range(THREADS):
                    if not credit[t]:
                        continue
                    other = 1 - t
                    floor = self.part[name + "_floor"][other] if THREADS > 1 else 0
                    deficit = max(0, floor - used[other])
                    assert used[t] + credit[t] <= self.part[name + "_cap"][t], \
                        f"{self.name}: cycle {c} {name} credit {credit[t]} of thread {t} passes its cap"
                    assert pool.depth - used[0] - used[1] - credit[t] >= deficit, \
                        f"{self.name}: cycle {c} {name} credit {credit[t]} of thread {t} with {used} held " \
                        f"leaves thread {other} short of its floor {floor}"

        # Check the pending MSHR floor flag against last cycle's counts
        if self.prev_parts is not None:
            used = self.prev_mshr_used
            for t in range(THREADS):
                floor = self.prev_parts["mshr_floor"][t]
                expect = int(used[t] < floor and MSHRS - used[0] - used[1] < floor - used[t])
                assert pending[t] == expect, f"{self.name}: cycle {c} pending {pending[t]}"
                self.stats["pending"] += pending[t]

        # Answer a reclaim request with a flush of the thread from its ROB index
        flush = 0
        flushed_lq = []
        flushed_sq = []
        self.flushed_robs = [set(), set()]
        for t in range(2):
            if self.pending[t] is not None and self.pending[t][1] <= c:
                first = self.pending[t][0]
                flushed_lq += self.flushable(self.lq, t, first)
                flushed_sq += self.flushable(self.sq, t, first)
                self.flushed_robs[t] = {entry[2] % 256 for pool in (self.lq, self.sq)
                                        for entry in pool.live.values()
                                        if entry[0] == t and entry[2] >= first}
                self.stats["reclaimed"] += len(self.flushable(self.lq, t, first)) + \
                    len(self.flushable(self.sq, t, first))
                self.seq[t] = first
                self.pending[t] = None
                self.flushes[t] += 1
                flush |= 1 << t
        d.s_flush_valid.value = flush

        # Release entries at the end of their life
        # Release an entry once even when its life ends in the cycle a flush takes it
        # Commit at most two loads at the end of their life. The LQ shows a committed or flushed
        # entry as freed in the next cycle.
        ld_commits = [i for i, entry in self.lq.live.items()
                      if entry[1] <= c and not self.frozen(entry[0], entry[2])
                      and i not in self.lq_leaving and i not in flushed_lq][:2]
        d.s_ldcmt_valid.value = (1 << len(ld_commits)) - 1
        d.s_ldcmt_lq_idx.value = pack(ld_commits, IDX_W)
        lq_release = ld_commits + flushed_lq
        sq_release = [i for i, end in self.committed.items() if end <= c] + flushed_sq
        lq_freed = self.lq_leaving
        self.lq_leaving = lq_release
        for i in lq_freed:
            del self.lq.live[i]
        for i in sq_release:
            del self.sq.live[i]
            self.committed.pop(i, None)
            self.sq_cmt.discard(i)
        d.lq_freed.value = sum(1 << i for i in lq_freed)
        d.sq_release.value = sum(1 << i for i in sq_release)

        # Queue new load requests and dispatch them within the credits, slot 0 first
        for t in range(THREADS):
            if rng.random() < demand[t] and self.requests[t] < 4:
                if self.requests[t] == 0:
                    self.request_since[t] = c
                self.requests[t] += 1
        loads = []
        for t in rng.sample(range(THREADS), THREADS):
            while self.requests[t] > 0 and len(loads) < 2 and \
                    sum(1 for x in loads if x == t) < ld_credit[t] and not self.window_full(t):
                loads.append(t)
                self.requests[t] -= 1
        slots = list(range(len(loads)))
        if len(loads) == 1 and rng.random() < self.slot1_rate:
            slots = [1]
            self.stats["slot1_alone"] = self.stats.get("slot1_alone", 0) + 1
        d.s_disp_ld_valid.value = sum(1 << k for k in slots)
        d.s_disp_ld_tid.value = sum(tid << k for k, tid in zip(slots, loads))
        if len(loads) == 2:
            assert ld_offer[0] != ld_offer[1], f"{self.name}: same LQ index offered twice"
        if ld_credit[0] + ld_credit[1]:
            for k in range(2):
                assert ld_offer[k] not in self.lq.live, \
                    f"{self.name}: cycle {c} slot {k} shows LQ index {ld_offer[k]}, held by a load in flight"
        robs = [0, 0]
        for k, tid in zip(slots, loads):
            assert ld_offer[k] not in self.lq.live, f"{self.name}: live LQ entry offered"
            assert ld_offer[k] < LQ_DEPTH
            seq = self.take_seq(tid)
            robs[k] = seq % 256
            self.lq.live[ld_offer[k]] = (tid, c + rng.randrange(*hold[tid]), seq)
            self.lq_vec[ld_offer[k]] = [tid, seq % 256]
            self.stats["loads"] += 1
        d.s_disp_ld_rob.value = pack(robs, ROB_W)

        # Measure how long a request below the LQ floor waits
        for t in set(loads):
            if self.request_since[t] is not None and self.below_at_request[t]:
                self.stats["floor_wait"] = max(self.stats["floor_wait"],
                                               c - self.request_since[t])
            self.request_since[t] = c if self.requests[t] else None
            self.below_at_request[t] = self.lq.used(t) < self.part["lq_floor"][t]
        for t in range(THREADS):
            if self.request_since[t] == c and t not in loads:
                self.below_at_request[t] = self.lq.used(t) < self.part["lq_floor"][t]

        # Dispatch a store-slot op within the credit
        store = None
        tid = 1 if THREADS > 1 and rng.random() < demand[1] else 0
        if rng.random() < demand[0] + demand[1] and st_credit[tid] and not self.window_full(tid):
            assert st_offer not in self.sq.live and st_offer < SQ_DEPTH, \
                f"{self.name}: live SQ entry offered"
            store = (st_offer, tid)
            seq = self.take_seq(tid)
            self.sq.live[st_offer] = (tid, None, seq)
            self.sq_vec[st_offer] = [tid, seq % 256]
            op = SOP_FENCE if rng.random() < 0.1 else SOP_STORE
            self.sq_op[st_offer] = op
            d.s_disp_st_rob.value = seq % 256
            d.s_disp_st_op.value = op
            self.stats["stores"] += 1
        d.s_disp_st_valid.value = int(store is not None)
        d.s_disp_st_tid.value = store[1] if store else 0

        # Commit stores in program order only while the thread is ready
        counts = [sum(1 for i in self.sq_cmt if self.sq.live[i][0] == t) for t in range(2)]
        assert max(counts) <= CMT_MAX, f"{self.name}: cycle {c} committed stores {counts}"
        self.stats["max_committed"] = max(self.stats.get("max_committed", 0), max(counts))
        d.sq_cmt_count_t0.value = counts[0]
        d.sq_cmt_count_t1.value = counts[1]
        commits = []
        for t in range(THREADS):
            if not ready[t]:
                continue
            mine = sorted((entry[2], i) for i, entry in self.sq.live.items()
                          if entry[0] == t and i not in self.sq_cmt and (store is None or i != store[0]))
            mine = [i for seq, i in mine if not self.frozen(t, seq)]
            for i in mine[:rng.randrange(self.commit_burst[0], self.commit_burst[1])]:
                if len(commits) < 2:
                    commits.append(i)
        d.s_stcmt_valid.value = (1 << len(commits)) - 1
        d.s_stcmt_sq_idx.value = pack(commits, IDX_W)
        for i in commits:
            self.sq_cmt.add(i)
            self.committed[i] = c + rng.randrange(*self.commit_hold)
            self.stats["commits"] += 1

        # Count MSHRs in use, send miss requests and allocate within the credit and the requests
        self.mshr = [(t, end) for t, end in self.mshr if end > c]
        mshr_used = [sum(1 for t, _ in self.mshr if t == tid) for tid in range(2)]
        d.mshr_used.value = pack(mshr_used, 5)
        assert mshr_used[0] + mshr_used[1] + mshr_credit[0] + mshr_credit[1] <= MSHRS, \
            f"{self.name}: cycle {c} MSHR credits {mshr_credit} with {mshr_used} held, last {self.prev_mshr_credit} {self.prev_mshr_used} {self.prev_sent}"
        sent = [0, 0]
        for t in range(THREADS):
            if self.prev_parts == self.part:
                assert mshr_used[t] + mshr_credit[t] <= max(self.part["mshr_cap"][t],
                                                            mshr_used[t])
            if self.mshr_script:
                sent[t], take = self.mshr_script(t, c, mshr_credit[t])
            else:
                sent[t] = rng.randrange(1, 4) if rng.random() < demand[t] * 2 else 0
                take = rng.randrange(0, min(sent[t], mshr_credit[t]) + 1)
            assert take <= min(sent[t], mshr_credit[t])
            for _ in range(take):
                self.mshr.append((t, c + rng.randrange(*hold[t])))
                self.stats["mshrs"] += 1
        d.mshr_req_count.value = pack(sent, 2)
        self.prev_sent = sent
        self.prev_mshr_refused = [sent[t] > mshr_credit[t] for t in range(2)]
        self.prev_mshr_credit = mshr_credit
        self.prev_mshr_used = mshr_used
        self.prev_parts = dict(self.part)
        self.peak = [max(self.peak[0], self.lq.used(0)), max(self.peak[1], self.sq.used(0))]

        # Check the allocation vectors
        await Timer(1, "ns")
        expect_lq = sum(1 << ld_offer[k] for k in slots)
        assert int(d.lq_alloc.value) == expect_lq, f"{self.name}: cycle {c} lq_alloc"
        expect_sq = (1 << store[0]) if store else 0
        assert int(d.sq_alloc.value) == expect_sq, f"{self.name}: cycle {c} sq_alloc"
        stored = [sum(1 for i in commits if self.sq_op[i] == SOP_STORE and self.sq.live[i][0] == t)
                  for t in range(2)]
        assert int(d.store_cmt_count.value) == pack(stored, 2), \
            f"{self.name}: cycle {c} store commit count {int(d.store_cmt_count.value):#x}, expected {stored}"
        self.stats["store_commits"] = self.stats.get("store_commits", 0) + sum(stored)

        # Check the candidate against this cycle's commits and flushes; the core sees it next cycle
        if self.port_timing:
            recl_valid = [field(int(d.recl_cand_valid.value), t, 1) for t in range(2)]
            recl_rob = [field(int(d.recl_cand_rob.value), t, ROB_W) for t in range(2)]
            self.check_candidates(recl_valid, recl_rob, c)

    def report(self):
        self.dut._log.info(f"{self.name} cycle {self.cycle}: {self.stats}")


async def start(dut, seed, name):
    bench = Bench(dut, seed, name)
    dut.rst_n.value = 0
    bench.drive_partition()
    bench.drive_entries()
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await bench.step([0, 0], [(1, 2), (1, 2)], reset=True)
    return bench


async def run(bench, cycles, demand, hold, change_rate=0.0):
    for n in range(cycles):
        if change_rate and bench.rng.random() < change_rate:
            bench.random_partition()
        await bench.step(demand, hold)
        if n % 1000 == 999:
            bench.report()


@cocotb.test()
async def balanced_traffic(dut):
    """Both threads dispatch steadily with short entry lifetimes."""
    bench = await start(dut, 2001, "balanced_traffic")
    await run(bench, 3000, [0.4, 0.4], [(2, 30), (2, 30)])
    bench.report()
    assert bench.stats["loads"] > 1000 * THREADS and bench.stats["commits"] > 500


@cocotb.test()
async def adversary_floor_bound(dut):
    """Thread 0 floods and holds entries; thread 1 below its floor still gets one in time."""
    bench = await start(dut, 2002, "adversary_floor_bound")
    bench.set_partition([4, 12], [LQ_DEPTH, LQ_DEPTH], [4, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                        [2, 4], [MSHRS, MSHRS])
    await run(bench, 4000, [0.9, 0.05 if THREADS > 1 else 0.0], [(200, 600), (5, 40)])
    bench.report()
    assert bench.stats["floor_wait"] <= FLOOR_BOUND, \
        f"thread below its floor waited {bench.stats['floor_wait']} cycles"


@cocotb.test()
async def floor_reserve_squeeze(dut):
    """Thread 1 fills the pools with long-lived entries while thread 0 hovers at its floor and both
    threads dispatch in the same cycles."""
    bench = await start(dut, 2006, "floor_reserve_squeeze")
    bench.commit_hold = (40, 200)
    await run(bench, 4000, [0.6, 0.95 if THREADS > 1 else 0.0], [(4, 30), (150, 400)])
    bench.report()
    assert bench.stats["loads"] > 1000


@cocotb.test()
async def run_time_partition(dut):
    """Floors and caps change while both threads run."""
    bench = await start(dut, 2003, "run_time_partition")
    await run(bench, 4000, [0.45, 0.45], [(2, 80), (2, 80)], change_rate=0.01)
    bench.report()


@cocotb.test()
async def commit_backpressure(dut):
    """Committed stores leave slowly while both threads commit two per cycle."""
    bench = await start(dut, 2005, "commit_backpressure")
    bench.commit_burst = (2, 3)
    bench.commit_hold = (10, 40)
    await run(bench, 2000, [0.3, 0.3], [(2, 30), (2, 30)])
    bench.report()
    assert bench.stats["max_committed"] >= CMT_MAX - 1, "commit limit never approached"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with entries live, then dispatch in the first cycle after reset."""
    bench = await start(dut, 2004, "reset_mid_traffic")
    await run(bench, 800, [0.5, 0.5], [(2, 60), (2, 60)])
    for _ in range(3):
        await bench.step([0, 0], [(1, 2), (1, 2)], reset=True)
    bench.lq = Pool(LQ_DEPTH)
    bench.lq_leaving = []
    bench.sq = Pool(SQ_DEPTH)
    bench.committed = {}
    bench.sq_cmt = set()
    bench.mshr = []
    bench.prev_parts = None
    bench.requests = [0, 0]
    bench.request_since = [None, None]
    bench.seq = [0, 0]
    bench.pending = [None, None]
    bench.short_history = {"lq": [], "sq": []}
    bench.starve = {key: 0 for key in bench.starve}
    await bench.step([0.5, 0.5], [(2, 60), (2, 60)])
    assert bench.stats["loads"] > 0
    first = int(dut.s_disp_ld_credit.value)
    assert first != 0, "no credit in the first cycle after reset"
    await run(bench, 800, [0.5, 0.5], [(2, 60), (2, 60)])
    bench.report()


@cocotb.test()
async def reclaim_floor_raise(dut):
    """Thread 1 fills both queues with entries that never commit, then thread 0's floors are raised;
    reclaim requests and the flushes that answer them must give thread 0 a credit within 64 cycles."""
    bench = await start(dut, 2007, "reclaim_floor_raise")
    if THREADS < 2:
        await run(bench, 200, [0.5, 0.0], [(2, 30), (2, 30)])
        assert bench.stats["reclaims"] == 0
        return
    rng = bench.rng
    for trial in range(6):
        bench.commit_burst = (0, 1)
        bench.set_partition([0, 8], [LQ_DEPTH, LQ_DEPTH], [0, 8], [SQ_DEPTH - 8, SQ_DEPTH],
                            [2, 2], [MSHRS, MSHRS])
        await run(bench, 300, [0.0, 0.9], [(2, 4), (2000, 3000)])
        held = [bench.lq.used(1), bench.sq.used(1)]
        lq_floor = rng.randrange(4, LQ_DEPTH // 2 + 1)
        sq_floor = rng.randrange(4, SQ_DEPTH // 2 - 4 + 1)
        before = bench.stats["reclaims"]
        bench.peak = [0, 0]
        bench.set_partition([lq_floor, 8], [LQ_DEPTH, LQ_DEPTH], [sq_floor, 8], [SQ_DEPTH - 8, SQ_DEPTH],
                            [2, 2], [MSHRS, MSHRS])
        await run(bench, 400, [0.6, 0.9], [(200, 400), (2000, 3000)])
        dut._log.info(f"trial {trial}: thread 1 held {held[0]} LQ and {held[1]} SQ entries, floors raised to "
                      f"{lq_floor} and {sq_floor}, thread 0 reached {bench.peak[0]} and {bench.peak[1]}, "
                      f"{bench.stats['reclaims'] - before} reclaim requests")
        assert bench.stats["reclaims"] > before, "a floor raise over a full pool raised no reclaim request"
        assert bench.peak[0] >= lq_floor and bench.peak[1] >= sq_floor, "thread 0 never reached its floors"

        # Drain everything before the next trial
        bench.commit_burst = (1, 3)
        bench.set_partition([0, 0], [LQ_DEPTH, LQ_DEPTH], [0, 0], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                            [2, 2], [MSHRS, MSHRS])
        for entry in list(bench.lq.live):
            tid, end, seq = bench.lq.live[entry]
            bench.lq.live[entry] = (tid, min(end, bench.cycle + 5), seq)
        await run(bench, 300, [0.0, 0.0], [(2, 4), (2, 4)])
    bench.report()
    assert bench.stats["worst_starve"] > 8, "no thread waited below its floor"


@cocotb.test()
async def reclaim_random_partition(dut):
    """Floors and caps change often while both threads hold long-lived entries; every thread below
    its floor gets a credit within 64 cycles."""
    bench = await start(dut, 2008, "reclaim_random_partition")
    bench.commit_hold = (2, 20)
    await run(bench, 6000, [0.7, 0.7], [(20, 300), (20, 300)], change_rate=0.02)
    bench.report()
    if THREADS > 1:
        assert bench.stats["reclaims"] > 0, "no reclaim request in the run"


async def hold_mshrs(bench, counts, cycles):
    """Take long-lived MSHRs within the credits up to the given counts, then run with no miss."""
    need = [counts[t] - sum(1 for tid, end in bench.mshr if tid == t and end > bench.cycle + 1)
            for t in range(2)]
    assert min(need) >= 0

    def fill(t, c, credit):
        sent = min(need[t], 2)
        take = min(credit, sent)
        need[t] -= take
        return (sent, take)

    bench.mshr_script = fill
    for _ in range(4 * MSHRS):
        await bench.step([0.2, 0.2], [(100000, 100001), (100000, 100001)])
        if max(need) == 0:
            break
    assert max(need) == 0, f"{bench.name}: MSHRs {counts} not reached"
    bench.mshr_script = lambda t, c, credit: (0, 0)
    credits = []
    for _ in range(cycles):
        await bench.step([0.2, 0.2], [(2, 30), (2, 30)])
        credits.append(list(bench.mshr_credit_now))
    return credits


def drop_mshrs(bench):
    """End every MSHR in the next cycle."""
    bench.mshr = [(t, bench.cycle + 1) for t, _ in bench.mshr]


@cocotb.test()
async def mshr_credit_steady(dut):
    """A thread that sends no miss keeps its MSHR credit in every cycle, at one below its cap and
    next to the other thread's floor."""
    bench = await start(dut, 2009, "mshr_credit_steady")

    # Cap 1 with nothing outstanding allows one MSHR in every cycle
    bench.set_partition([8, 8], [LQ_DEPTH, LQ_DEPTH], [8, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                        [0, 0], [1, MSHRS])
    credits = (await hold_mshrs(bench, [0, 0], 40))[8:]
    dut._log.info(f"cap 1: thread 0 MSHR credits {[x[0] for x in credits]}")
    assert all(x[0] == 1 for x in credits), "thread 0 at one below its cap lost its MSHR credit"

    # Cap 2 with one outstanding allows one more in every cycle
    drop_mshrs(bench)
    bench.set_partition([8, 8], [LQ_DEPTH, LQ_DEPTH], [8, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                        [0, 0], [2, MSHRS])
    credits = (await hold_mshrs(bench, [1, 0], 40))[8:]
    assert all(x[0] == 1 for x in credits), "thread 0 at one below its cap lost its MSHR credit"
    if THREADS < 2:
        bench.report()
        return

    # Thread 0 holds all but two and thread 1 has floor 2, so thread 1 may take both
    drop_mshrs(bench)
    bench.set_partition([8, 8], [LQ_DEPTH, LQ_DEPTH], [8, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                        [0, 2], [MSHRS, MSHRS])
    credits = (await hold_mshrs(bench, [MSHRS - 2, 0], 40))[8:]
    dut._log.info(f"floor 2: MSHR credits {credits}")
    assert all(x == [0, 2] for x in credits), f"thread 1 below its floor lost its MSHR credit: {credits}"
    bench.report()


@cocotb.test()
async def mshr_shared_last(dut):
    """Both threads may take the last free MSHR. A miss refused for the credit must find its thread's
    credit offered long enough for the woken load to reach the MSHR again."""
    bench = await start(dut, 2010, "mshr_shared_last")
    if THREADS < 2:
        return
    bench.set_partition([8, 8], [LQ_DEPTH, LQ_DEPTH], [8, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                        [0, 0], [MSHRS, MSHRS])
    for trial in range(8):
        thread = trial % 2
        other = 1 - thread
        drop_mshrs(bench)
        await hold_mshrs(bench, [MSHRS - 1, 0] if thread else [0, MSHRS - 1], 8)

        # Refuse a miss of the other thread until this thread's credit drops
        for _ in range(80):
            if not bench.mshr_credit_now[thread]:
                break
            ask = bench.cycle + 1 if not bench.mshr_credit_now[other] else None
            bench.mshr_script = lambda t, c, credit, ask=ask: (1 if t == other and c == ask else 0, 0)
            await bench.step([0.2, 0.2], [(2, 30), (2, 30)])
        assert not bench.mshr_credit_now[thread], f"trial {trial}: thread {thread} credit never dropped"
        refused_at = bench.cycle + 1
        bench.mshr_script = lambda t, c, credit: (1 if t == thread and c == refused_at else 0, 0)
        run_length = 0
        first = None
        for _ in range(2 * WAKE_TRIP + 24):
            await bench.step([0.2, 0.2], [(2, 30), (2, 30)])
            if bench.mshr_credit_now[thread]:
                if first is None:
                    first = bench.cycle - refused_at
                    assert bench.mshr_wake_now[thread], f"trial {trial}: credit came without a wake"
                run_length += 1
            elif first is not None:
                break
        dut._log.info(f"trial {trial}: thread {thread} credit {first} cycles after the refusal, "
                      f"offered for {run_length} cycles")
        assert first is not None and first <= WAKE_TRIP + 16, \
            f"trial {trial}: refused thread {thread} got no credit within {WAKE_TRIP + 16} cycles"
        assert run_length >= WAKE_TRIP, \
            f"trial {trial}: credit of refused thread {thread} lasted {run_length} cycles"
    bench.report()


@cocotb.test()
async def slot_one_alone(dut):
    """Single loads go on slot 1 alone while the LQ runs full, so that one free entry is often the only
    offer."""
    bench = await start(dut, 2011, "slot_one_alone")
    bench.slot1_rate = 0.5
    bench.set_partition([0, 0], [LQ_DEPTH, LQ_DEPTH], [8, 8], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                        [2, 2], [MSHRS, MSHRS])
    await run(bench, 3000, [0.5, 0.5], [(60, 120), (60, 120)])
    bench.report()
    assert bench.stats.get("slot1_alone", 0) > 200, "few loads went on slot 1 alone"


@cocotb.test()
async def reclaim_commit_race(dut):
    """Thread 0 holds most of the LQ when thread 1's floor is raised, and starts committing its loads two a
    cycle a varied number of cycles later. The core sees a request one cycle after the allocator offers it,
    so the offered entry must still be uncommitted after that cycle's commits."""
    bench = await start(dut, 2009, "reclaim_commit_race")
    if THREADS < 2:
        return
    bench.port_timing = True
    bench.commit_burst = (0, 1)
    forever = (10**6, 10**6 + 1)
    raised = 0
    for delay in range(10, 34):
        bench.set_partition([0, 0], [LQ_DEPTH, LQ_DEPTH], [0, 0], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                            [2, 2], [MSHRS, MSHRS])
        await run(bench, 4, [0.0, 0.0], [forever, forever])
        while bench.lq.used(0) < LQ_DEPTH - 5:
            await bench.step([1.0, 0.0], [forever, forever])
        bench.requests = [0, 0]
        while bench.lq.used(1) < 4:
            await bench.step([0.0, 1.0], [forever, forever])
        bench.requests = [0, 0]
        before = bench.stats["reclaims"]
        bench.set_partition([0, LQ_DEPTH - 4], [LQ_DEPTH, LQ_DEPTH], [0, 0],
                            [SQ_DEPTH - 8, SQ_DEPTH - 8], [2, 2], [MSHRS, MSHRS])
        await run(bench, delay, [0.0, 1.0], [forever, forever])
        for entry in list(bench.lq.live):
            tid, end, seq = bench.lq.live[entry]
            if tid == 0:
                bench.lq.live[entry] = (tid, bench.cycle, seq)
        await run(bench, 100, [0.0, 1.0], [forever, forever])
        raised += bench.stats["reclaims"] > before
        dut._log.info(f"commits {delay} cycles after the floor raise: "
                      f"{bench.stats['reclaims'] - before} reclaim requests")

        # Drain both threads before the next trial
        bench.set_partition([0, 0], [LQ_DEPTH, LQ_DEPTH], [0, 0], [SQ_DEPTH - 8, SQ_DEPTH - 8],
                            [2, 2], [MSHRS, MSHRS])
        bench.commit_burst = (1, 3)
        for entry in list(bench.lq.live):
            tid, end, seq = bench.lq.live[entry]
            bench.lq.live[entry] = (tid, bench.cycle, seq)
        await run(bench, 200, [0.0, 0.0], [forever, forever])
        bench.commit_burst = (0, 1)
    bench.report()
    assert raised > 0, "no floor raise led to a reclaim request"
