"""DTLB miss unit tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

PORTS = 3
WALKS = 2
THREADS = int(os.environ.get("TB_THREADS", "2"))
FLT_NONE, FLT_PAGE, FLT_ACCESS = 0, 1, 2
WATCHDOG_CYCLES = 30000


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Walk:
    def __init__(self, key, cycle):
        self.key = key  # (tid, vpn, asid, write)
        self.state = "queued"
        self.cancel = False
        self.cycle = cycle


class Bench:
    """Drives the miss ports, stands in for the walker and checks every answer."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.slots = [None] * WALKS
        self.presented = []  # misses driven last cycle
        self.pending_done = None  # response taken last cycle
        self.walker = []  # (due cycle, id, response)
        self.waiters = {}  # walk id -> acceptance cycles
        self.sent = [0, 0]
        self.events = [0, 0]
        self.stats = {"new": 0, "merged": 0, "full": 0, "done": 0, "cancelled": 0, "faulted": 0,
                      "write_joined_read": 0, "read_refused_by_write": 0}
        self.vpns = [self.rng.getrandbits(27) for _ in range(5)]

    def idle(self):
        d = self.dut
        d.miss_valid.value = 0
        d.miss_tid.value = 0
        d.miss_vpn.value = 0
        d.miss_asid.value = 0
        d.miss_write.value = 0
        d.m_tlb_req_ready.value = 0
        d.s_tlb_rsp_valid.value = 0
        d.s_tlb_rsp_id.value = 0
        d.s_tlb_rsp_fault.value = 0
        d.s_tlb_rsp_ppn.value = 0
        d.s_tlb_rsp_size.value = 0
        d.s_tlb_rsp_perm.value = 0
        d.s_sfence_valid.value = 0
        d.s_sfence_tid.value = 0

    async def step(self, miss_rate=0.3, fence_rate=0.02, ready_rate=0.7, reset=False, forced=None):
        d = self.dut
        rng = self.rng
        await RisingEdge(d.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog expired"
        self.idle()
        d.rst_n.value = 0 if reset else 1

        # Misses on every port
        misses = []
        valid = tid = vpn = asid = write = 0
        for p in range(PORTS):
            if forced is not None:
                key = forced.get(p)
            elif rng.random() < miss_rate:
                key = (rng.randrange(THREADS), rng.choice(self.vpns), rng.choice([1, 2]),
                       int(rng.random() < 0.3))
            else:
                key = None
            if key is not None:
                misses.append((p, key))
                valid |= 1 << p
                tid |= key[0] << p
                vpn |= key[1] << (27 * p)
                asid |= key[2] << (16 * p)
                write |= key[3] << p
        d.miss_valid.value = valid
        d.miss_tid.value = tid
        d.miss_vpn.value = vpn
        d.miss_asid.value = asid
        d.miss_write.value = write

        # Walker request ready and one due response, in any order
        d.m_tlb_req_ready.value = int(rng.random() < ready_rate)
        due = [w for w in self.walker if w[0] <= self.cycle]
        response = None
        if due and rng.random() < 0.8:
            response = rng.choice(due)
            _, walk_id, (fault, ppn, size, perm) = response
            d.s_tlb_rsp_valid.value = 1
            d.s_tlb_rsp_id.value = walk_id
            d.s_tlb_rsp_fault.value = fault
            d.s_tlb_rsp_ppn.value = ppn
            d.s_tlb_rsp_size.value = size
            d.s_tlb_rsp_perm.value = perm

        fence_tid = None
        if rng.random() < fence_rate:
            fence_tid = rng.randrange(THREADS)
            d.s_sfence_valid.value = 1
            d.s_sfence_tid.value = fence_tid

        await ReadOnly()
        if reset:
            self.reset_model()
            return
        self.check(misses, response, fence_tid)

    def reset_model(self):
        self.slots = [None] * WALKS
        self.presented = []
        self.pending_done = None
        self.walker = []
        self.waiters = {}
        # A request taken just before reset loses its event pulse with the reset
        self.sent = list(self.events)

    def check(self, misses, response, fence_tid):
        d = self.dut
        where = f"cycle {self.cycle}"
        assert int(d.s_sfence_ready.value) == 1, f"{where}: fence not ready out of reset"
        assert int(d.s_tlb_rsp_ready.value) == 1, f"{where}: response not ready out of reset"

        # Count per-thread walk events, which lag the request by one cycle
        evt = int(d.evt_walk.value)
        for t in range(2):
            self.events[t] += (evt >> t) & 1

        # Cancel every walk of a fenced thread, the finishing one too
        if fence_tid is not None:
            for walk in self.slots:
                if walk is not None and walk.key[0] == fence_tid:
                    walk.cancel = True

        # Check the completion of the response taken last cycle
        done_valid = int(d.walk_done_valid.value)
        if self.pending_done is None:
            assert not done_valid, f"{where}: walk done without a response"
            assert not int(d.fill_valid.value), f"{where}: install without a response"
        else:
            walk_id, (fault, ppn, size, perm) = self.pending_done
            walk = self.slots[walk_id]
            assert done_valid and int(d.walk_done_id.value) == walk_id, f"{where}: walk done missing"
            assert int(d.walk_free.value) == 1, f"{where}: walk slot not freed"
            want_fault = FLT_NONE if walk.cancel else fault
            assert int(d.walk_done_fault.value) == want_fault, f"{where}: walk fault"
            want_fill = (not walk.cancel) and fault == FLT_NONE
            assert int(d.fill_valid.value) == want_fill, f"{where}: install {want_fill} expected"
            if want_fill:
                tid, vpn, asid, _ = walk.key
                got = (int(d.fill_tid.value), int(d.fill_vpn.value), int(d.fill_asid.value),
                       int(d.fill_ppn.value), int(d.fill_size.value), int(d.fill_perm.value))
                assert got == (tid, vpn, asid, ppn, size, perm), f"{where}: install {got}"
            self.stats["done"] += 1
            self.stats["cancelled"] += walk.cancel
            self.stats["faulted"] += fault != FLT_NONE
            self.waiters.pop(walk_id, None)

        # Check the answers to last cycle's misses
        accepted = int(d.miss_rsp_accepted.value)
        full = int(d.miss_rsp_full.value)
        ids = int(d.miss_rsp_walk_id.value)
        presented_ports = {p for p, _ in self.presented}
        for p in range(PORTS):
            if p not in presented_ports:
                assert not (accepted >> p & 1) and not (full >> p & 1), f"{where}: answer on idle port {p}"
        new_this_cycle = []
        for p, key in self.presented:
            tid, vpn, asid, write = key
            # A miss waits for a walk of its page, but one without write intent never takes the
            # answer of a walk with write intent, which may be a refusal to set D
            same_page = [
                n for n, walk in enumerate(self.slots)
                if walk is not None and walk.key[:3] == key[:3]
            ]
            compatible = [n for n in same_page if write or not self.slots[n].key[3]]
            if full >> p & 1:
                assert not (accepted >> p & 1), f"{where}: port {p} both accepted and full"
                assert not compatible, f"{where}: port {p} full but walk {compatible} fits"
                assert same_page or all(walk is not None for walk in self.slots), \
                    f"{where}: port {p} full with a free slot"
                self.stats["full"] += 1
                self.stats["read_refused_by_write"] += bool(same_page)
                continue
            assert accepted >> p & 1, f"{where}: port {p} got no answer"
            walk_id = field(ids, p, 1)
            walk = self.slots[walk_id]
            if walk is None:
                assert not same_page, f"{where}: port {p} started a walk while {same_page} walks its page"
                self.slots[walk_id] = Walk(key, self.cycle)
                new_this_cycle.append(walk_id)
                self.stats["new"] += 1
            else:
                assert walk_id in compatible, f"{where}: port {p} {key} joined walk {walk.key}"
                self.stats["merged"] += 1
                self.stats["write_joined_read"] += write and not walk.key[3]
            self.waiters.setdefault(walk_id, []).append(self.cycle)
        self.presented = misses

        # Check the request channel
        queued = any(w is not None and w.state == "queued" and n not in new_this_cycle
                     for n, w in enumerate(self.slots))
        assert int(d.m_tlb_req_valid.value) == queued, (
            f"{where}: request valid {queued} expected, slots "
            f"{[(w.key, w.state, w.cycle) if w else None for w in self.slots]}, id {int(d.m_tlb_req_id.value)}")

        if int(d.m_tlb_req_valid.value) and int(d.m_tlb_req_ready.value):
            walk_id = int(d.m_tlb_req_id.value)
            walk = self.slots[walk_id]
            assert walk is not None and walk.state == "queued", f"{where}: request for walk {walk_id}"
            assert walk_id not in new_this_cycle, f"{where}: request before the walk was recorded"
            got = (int(d.m_tlb_req_tid.value), int(d.m_tlb_req_vpn.value),
                   int(d.m_tlb_req_asid.value), int(d.m_tlb_req_write.value))
            assert got == walk.key, f"{where}: request {got} for walk {walk.key}"
            walk.state = "sent"
            self.sent[walk.key[0]] += 1
            fault = self.rng.choice([FLT_NONE] * 6 + [FLT_PAGE, FLT_ACCESS])
            self.walker.append((self.cycle + self.rng.randint(1, 12), walk_id,
                                (fault, self.rng.getrandbits(44), self.rng.randrange(3),
                                 self.rng.getrandbits(8))))
        # Free the finished slot and note the response taken now
        if self.pending_done is not None:
            self.slots[self.pending_done[0]] = None
        self.pending_done = None
        if response is not None:
            walk_id = response[1]
            walk = self.slots[walk_id]
            assert walk is not None and walk.state == "sent", f"{where}: walker answered idle walk"
            self.walker.remove(response)
            self.pending_done = (walk_id, response[2])


async def start(dut, seed):
    bench = Bench(dut, seed)
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    bench.idle()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    return bench


async def drain(bench):
    for _ in range(200):
        await bench.step(miss_rate=0.0, fence_rate=0.0, ready_rate=1.0)
        if all(s is None for s in bench.slots) and not bench.presented:
            break
    await bench.step(miss_rate=0.0, fence_rate=0.0, ready_rate=1.0)
    assert all(s is None for s in bench.slots), "walks left after the drain"
    assert not bench.waiters, f"misses never woken: {bench.waiters}"
    assert bench.events == bench.sent, f"walk events {bench.events}, requests {bench.sent}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def random_traffic(dut):
    """Random misses on few pages, random walker latency, stalls and fences."""
    bench = await start(dut, 7)
    for n in range(6000):
        await bench.step()
        if n % 1000 == 0:
            dut._log.info("cycle %d: %s", bench.cycle, bench.stats)
    await drain(bench)
    dut._log.info("drained: %s, requests per thread %s", bench.stats, bench.sent)
    for kind in ("new", "merged", "full", "cancelled", "faulted", "write_joined_read",
                 "read_refused_by_write"):
        assert bench.stats[kind] > 20, f"too few {kind} cases: {bench.stats}"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def stalled_walker(dut):
    """Hold the request channel so both walks stay queued and misses see full."""
    bench = await start(dut, 8)
    for _ in range(400):
        await bench.step(miss_rate=0.5, fence_rate=0.01, ready_rate=0.05)
    await drain(bench)
    dut._log.info("stalled walker: %s", bench.stats)
    assert bench.stats["full"] > 50


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with walks in flight, then miss in the first cycle after reset."""
    bench = await start(dut, 9)
    for _ in range(300):
        await bench.step()
    for _ in range(2):
        await bench.step(reset=True)
    dut._log.info("reset done with traffic still driven")
    await bench.step(miss_rate=1.0)
    for _ in range(300):
        await bench.step(miss_rate=0.6)
    await drain(bench)
    dut._log.info("after reset: %s", bench.stats)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def store_waits_for_load_walk(dut):
    """A store missing on a page whose read walk is queued or sent joins that walk."""
    bench = await start(dut, 10)
    page = (THREADS - 1, bench.vpns[0], 2)
    other = (0, bench.vpns[1], 2)
    for round_index in range(12):
        # Start a read walk, then miss a store on its page while the walk waits or runs
        await bench.step(ready_rate=0.0, fence_rate=0.0, forced={0: page + (0,)})
        ready = 0.0 if round_index % 2 else 1.0
        for gap in range(round_index % 4):
            await bench.step(ready_rate=ready, fence_rate=0.0, forced={})
        await bench.step(ready_rate=ready, fence_rate=0.0, forced={2: page + (1,), 1: other + (1,)})
        await bench.step(ready_rate=ready, fence_rate=0.0, forced={})
        read_walks = [w for w in bench.slots if w is not None and w.key[:3] == page]
        assert len(read_walks) == 1 and read_walks[0].key[3] == 0, (
            f"round {round_index}: walks of the page {[w.key if w else None for w in bench.slots]}")
        await drain(bench)
        dut._log.info("round %d: %s", round_index, bench.stats)

    # Also join a read walk started by an earlier port in the same cycle
    await bench.step(ready_rate=0.0, fence_rate=0.0, forced={0: page + (0,), 1: page + (1,)})
    await bench.step(ready_rate=0.0, fence_rate=0.0, forced={})
    await drain(bench)
    assert bench.stats["write_joined_read"] == 13, bench.stats
    assert sum(bench.sent) == 2 * 12 + 1, f"requests per thread {bench.sent}"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def load_refused_by_write_walk(dut):
    """A miss without write intent never joins a write walk of its page, which may refuse D."""
    bench = await start(dut, 11)
    page = (THREADS - 1, bench.vpns[2], 1)
    refused = 0
    for round_index in range(12):
        # Start a write walk, then miss a load on its page while the walk waits or runs
        await bench.step(ready_rate=0.0, fence_rate=0.0, forced={2: page + (1,)})
        ready = 0.0 if round_index % 2 else 1.0
        for _ in range(round_index % 4):
            await bench.step(ready_rate=ready, fence_rate=0.0, forced={})
        await bench.step(ready_rate=ready, fence_rate=0.0, forced={0: page + (0,)})
        await bench.step(ready_rate=ready, fence_rate=0.0, forced={})
        walks = [w.key for w in bench.slots if w is not None and w.key[:3] == page]
        assert walks == [page + (1,)], f"round {round_index}: walks of the page {walks}"
        assert bench.stats["read_refused_by_write"] == refused + 1, bench.stats
        refused += 1
        await drain(bench)

        # Once the write walk has finished, the load starts a walk of its own
        await bench.step(ready_rate=0.0, fence_rate=0.0, forced={0: page + (0,)})
        await bench.step(ready_rate=0.0, fence_rate=0.0, forced={})
        walks = [w.key for w in bench.slots if w is not None and w.key[:3] == page]
        assert walks == [page + (0,)], f"round {round_index}: walks after the write {walks}"
        await drain(bench)
        dut._log.info("round %d: %s", round_index, bench.stats)

    # Also refuse a load behind a write walk started by an earlier port in the same cycle
    await bench.step(ready_rate=0.0, fence_rate=0.0, forced={0: page + (1,), 2: page + (0,)})
    await bench.step(ready_rate=0.0, fence_rate=0.0, forced={})
    await drain(bench)
    assert bench.stats["read_refused_by_write"] == 13, bench.stats
    assert bench.stats["merged"] == 0, bench.stats
