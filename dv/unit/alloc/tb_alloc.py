"""Allocator unit tests: offers, credits, floors and caps, store-commit ready, MSHR credit."""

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
WATCHDOG_CYCLES = 40000


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for k, v in enumerate(values):
        out |= v << (k * width)
    return out


class Pool:
    """Live entries of one queue with their owner and the cycle they go."""

    def __init__(self, depth):
        self.depth = depth
        self.live = {}

    def used(self, tid):
        return sum(1 for owner, _ in self.live.values() if owner == tid)


class Bench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.cycle = 0
        self.lq = Pool(LQ_DEPTH)
        self.sq = Pool(SQ_DEPTH)
        self.committed = {}  # SQ idx -> release cycle
        self.sq_cmt = set()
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
        self.prev_parts = None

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

    def drive_partition(self):
        d = self.dut
        for key, value in self.part.items():
            getattr(d, "part_" + key).value = pack(value, CNT_W)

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
        if reset:
            for name in ("s_disp_ld_valid", "s_disp_st_valid", "lq_release", "sq_release",
                         "s_stcmt_valid", "s_stcmt_sq_idx", "sq_cmt_count_t0",
                         "sq_cmt_count_t1", "mshr_used", "s_disp_ld_tid", "s_disp_st_tid"):
                getattr(d, name).value = 0
            return

        # Read the registered offers and credits
        ld_credit = [field(int(d.s_disp_ld_credit.value), t, 2) for t in range(2)]
        st_credit = [field(int(d.s_disp_st_credit.value), t, 1) for t in range(2)]
        ld_offer = [field(int(d.s_disp_ld_lq_idx.value), k, IDX_W) for k in range(2)]
        st_offer = int(d.s_disp_st_sq_idx.value)
        ready = [field(int(d.s_stcmt_ready.value), t, 1) for t in range(2)]
        mshr_credit = [field(int(d.mshr_credit.value), t, 2) for t in range(2)]
        pending = [field(int(d.mshr_floor_pending.value), t, 1) for t in range(2)]
        for t in range(THREADS, 2):
            assert ld_credit[t] == 0 and st_credit[t] == 0 and ready[t] == 0 \
                and mshr_credit[t] == 0 and pending[t] == 0, f"{self.name}: absent thread active"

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

        # Release entries at the end of their life
        lq_release = [i for i, (_, end) in self.lq.live.items() if end <= c]
        sq_release = [i for i, end in self.committed.items() if end <= c]
        for i in lq_release:
            del self.lq.live[i]
        for i in sq_release:
            del self.sq.live[i]
            del self.committed[i]
            self.sq_cmt.discard(i)
        d.lq_release.value = sum(1 << i for i in lq_release)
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
                    sum(1 for x in loads if x == t) < ld_credit[t]:
                loads.append(t)
                self.requests[t] -= 1
        d.s_disp_ld_valid.value = (1 << len(loads)) - 1
        d.s_disp_ld_tid.value = pack(loads, 1)
        if len(loads) == 2:
            assert ld_offer[0] != ld_offer[1], f"{self.name}: same LQ index offered twice"
        for k, tid in enumerate(loads):
            assert ld_offer[k] not in self.lq.live, f"{self.name}: live LQ entry offered"
            assert ld_offer[k] < LQ_DEPTH
            self.lq.live[ld_offer[k]] = (tid, c + rng.randrange(*hold[tid]))
            self.stats["loads"] += 1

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
        if rng.random() < demand[0] + demand[1] and st_credit[tid]:
            assert st_offer not in self.sq.live and st_offer < SQ_DEPTH, \
                f"{self.name}: live SQ entry offered"
            store = (st_offer, tid)
            self.sq.live[st_offer] = (tid, None)
            self.stats["stores"] += 1
        d.s_disp_st_valid.value = int(store is not None)
        d.s_disp_st_tid.value = store[1] if store else 0

        # Commit stores only while the thread is ready
        counts = [sum(1 for i in self.sq_cmt if self.sq.live[i][0] == t) for t in range(2)]
        assert max(counts) <= CMT_MAX, f"{self.name}: cycle {c} committed stores {counts}"
        self.stats["max_committed"] = max(self.stats.get("max_committed", 0), max(counts))
        d.sq_cmt_count_t0.value = counts[0]
        d.sq_cmt_count_t1.value = counts[1]
        commits = []
        for t in range(THREADS):
            if not ready[t]:
                continue
            mine = [i for i, (owner, _) in self.sq.live.items()
                    if owner == t and i not in self.sq_cmt and (store is None or i != store[0])]
            for i in mine[:rng.randrange(self.commit_burst[0], self.commit_burst[1])]:
                if len(commits) < 2:
                    commits.append(i)
        d.s_stcmt_valid.value = (1 << len(commits)) - 1
        d.s_stcmt_sq_idx.value = pack(commits, IDX_W)
        for i in commits:
            self.sq_cmt.add(i)
            self.committed[i] = c + rng.randrange(*self.commit_hold)
            self.stats["commits"] += 1

        # Count MSHRs in use and allocate within the credit
        self.mshr = [(t, end) for t, end in self.mshr if end > c]
        mshr_used = [sum(1 for t, _ in self.mshr if t == tid) for tid in range(2)]
        d.mshr_used.value = pack(mshr_used, 5)
        assert mshr_used[0] + mshr_used[1] + mshr_credit[0] + mshr_credit[1] <= MSHRS
        for t in range(THREADS):
            if self.prev_parts == self.part:
                assert mshr_used[t] + mshr_credit[t] <= max(self.part["mshr_cap"][t],
                                                            mshr_used[t])
            take = rng.randrange(0, mshr_credit[t] + 1) if rng.random() < demand[t] * 2 else 0
            for _ in range(take):
                self.mshr.append((t, c + rng.randrange(*hold[t])))
                self.stats["mshrs"] += 1
        self.prev_mshr_used = mshr_used
        self.prev_parts = dict(self.part)

        # Check the allocation vectors
        await Timer(1, "ns")
        expect_lq = sum(1 << ld_offer[k] for k in range(len(loads)))
        assert int(d.lq_alloc.value) == expect_lq, f"{self.name}: cycle {c} lq_alloc"
        expect_sq = (1 << store[0]) if store else 0
        assert int(d.sq_alloc.value) == expect_sq, f"{self.name}: cycle {c} sq_alloc"

    def report(self):
        self.dut._log.info(f"{self.name} cycle {self.cycle}: {self.stats}")


async def start(dut, seed, name):
    bench = Bench(dut, seed, name)
    dut.rst_n.value = 0
    bench.drive_partition()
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
    bench.sq = Pool(SQ_DEPTH)
    bench.committed = {}
    bench.sq_cmt = set()
    bench.mshr = []
    bench.prev_parts = None
    bench.requests = [0, 0]
    bench.request_since = [None, None]
    await bench.step([0.5, 0.5], [(2, 60), (2, 60)])
    assert bench.stats["loads"] > 0
    first = int(dut.s_disp_ld_credit.value)
    assert first != 0, "no credit in the first cycle after reset"
    await run(bench, 800, [0.5, 0.5], [(2, 60), (2, 60)])
    bench.report()
