"""Context slot unit tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

THREADS = int(os.environ.get("TB_THREADS", "2"))
SLOTS = 4
PARTS = 2 * SLOTS
PRIV_M = 3
FLUSH_BOUND = PARTS


def context_key(priv, sv39, asid):
    """Context of a thread: the ASID counts only while translation is on."""
    translate = int(sv39 and priv != PRIV_M)
    return (priv, translate, asid if translate else 0)


class CtxModel:
    """Slot map, recency order and pending flushes, advanced once per clock edge."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.tags = [[None] * SLOTS for _ in range(2)]
        self.recency = [list(range(SLOTS)) for _ in range(2)]  # front is most recent
        self.slot = [0, 0]
        self.pending = [0] * PARTS
        self.rr = 0

    def pick(self):
        for i in range(PARTS):
            part = (self.rr + i) % PARTS
            if self.pending[part]:
                return part
        return None

    def outputs(self):
        ready = [int(not self.pending[t * SLOTS + self.slot[t]]) for t in range(2)]
        return list(self.slot), ready, self.pick()

    def edge(self, keys, flush_bits):
        served = self.pick()
        requests = []
        for t in range(THREADS):
            tags = self.tags[t]
            if tags[self.slot[t]] == keys[t]:
                continue
            if keys[t] in tags:
                slot = tags.index(keys[t])
            elif None in tags:
                slot = tags.index(None)
                tags[slot] = keys[t]
            else:
                slot = self.recency[t][-1]
                tags[slot] = keys[t]
                requests.append(t * SLOTS + slot)
            self.recency[t].remove(slot)
            self.recency[t].insert(0, slot)
            self.slot[t] = slot
        if served is not None:
            self.pending[served] = 0
            self.rr = (served + 1) % PARTS
        for part in requests:
            self.pending[part] = 1
        for part in range(PARTS):
            if flush_bits >> part & 1 and part // SLOTS < THREADS:
                self.pending[part] = 1


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CtxModel()
        self.cycle = 0
        self.ctx = [(0, 0, 0), (0, 0, 0)]
        self.flush_bits = 0
        # Isolation bookkeeping, from the outputs only
        self.owner = [[None] * SLOTS for _ in range(2)]
        self.needs_flush = [[False] * SLOTS for _ in range(2)]
        self.request_age = [None] * PARTS
        self.prev_keys = [context_key(*self.ctx[0]), context_key(*self.ctx[1])]
        self.stats = {"changes": 0, "reuse_flushes": 0, "reg_flushes": 0, "max_wait": 0}

    def drive(self):
        d = self.dut
        priv = sv39 = asid = 0
        for t in range(2):
            p, s, a = self.ctx[t]
            priv |= p << (2 * t)
            sv39 |= s << t
            asid |= a << (16 * t)
        d.ctx_priv.value = priv
        d.ctx_sv39.value = sv39
        d.ctx_asid.value = asid
        d.ctx_flush.value = self.flush_bits

    async def reset(self):
        d = self.dut
        d.rst_n.value = 0
        self.drive()
        for _ in range(3):
            await RisingEdge(d.clk)
        await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.model.reset()
        self.owner = [[None] * SLOTS for _ in range(2)]
        self.needs_flush = [[False] * SLOTS for _ in range(2)]
        self.request_age = [None] * PARTS
        self.prev_keys = [context_key(*self.ctx[t]) for t in range(2)]
        self.fresh = True

    def check(self):
        """Compare the outputs with the model and check isolation from the outputs alone."""
        d = self.dut
        slot_vec = int(d.ctx_slot.value)
        ready_vec = int(d.ctx_ready.value)
        slots = [(slot_vec >> (2 * t)) & 3 for t in range(2)]
        ready = [(ready_vec >> t) & 1 for t in range(2)]
        flush = None
        if int(d.pflush_valid.value):
            flush = int(d.pflush_tid.value) * SLOTS + int(d.pflush_slot.value)
        where = f"cycle {self.cycle}"
        m_slots, m_ready, m_flush = self.model.outputs()
        for t in range(THREADS):
            assert slots[t] == m_slots[t], f"{where}: thread {t} slot {slots[t]}, expected {m_slots[t]}"
            assert ready[t] == m_ready[t], f"{where}: thread {t} ready {ready[t]}, expected {m_ready[t]}"
        assert flush == m_flush, f"{where}: flush {flush}, expected {m_flush}"

        # A slot taken over by another context is flushed before it is ready. The slot shown in
        # the first cycle after reset belongs to no context yet.
        for t in range(THREADS if not self.fresh else 0):
            s = slots[t]
            key = self.prev_keys[t]
            if self.owner[t][s] is not None and self.owner[t][s] != key:
                self.needs_flush[t][s] = True
                self.stats["changes"] += 1
            self.owner[t][s] = key
            assert not (ready[t] and self.needs_flush[t][s]), \
                f"{where}: thread {t} slot {s} ready before the previous context's flush"
        self.fresh = False
        if flush is not None:
            t, s = divmod(flush, SLOTS)
            if self.needs_flush[t][s]:
                self.stats["reuse_flushes"] += 1
            self.needs_flush[t][s] = False
            self.request_age[flush] = None

        # Every register request is served within the bound
        for part in range(PARTS):
            if self.request_age[part] is not None:
                self.request_age[part] += 1
                self.stats["max_wait"] = max(self.stats["max_wait"], self.request_age[part])
                assert self.request_age[part] <= FLUSH_BOUND, f"{where}: flush {part} not served"

    async def run(self, cycles, change_rate, flush_rate, asids):
        d = self.dut
        rng = self.rng
        for _ in range(cycles):
            # Outputs of the state after the last edge, then the inputs of this cycle
            self.check()
            for t in range(THREADS):
                if rng.random() < change_rate:
                    self.ctx[t] = (rng.choice((0, 1, 3)), rng.getrandbits(1), rng.choice(asids))
            self.flush_bits = 0
            if rng.random() < flush_rate:
                self.flush_bits = rng.getrandbits(PARTS) & (0xFF if THREADS > 1 else 0x0F)
                if rng.random() < 0.1:
                    self.flush_bits = 0xFF if THREADS > 1 else 0x0F
                self.stats["reg_flushes"] += bin(self.flush_bits).count("1")
                for part in range(PARTS):
                    if self.flush_bits >> part & 1 and self.request_age[part] is None:
                        self.request_age[part] = 0
            self.drive()
            keys = [context_key(*self.ctx[t]) for t in range(2)]
            self.model.edge(keys, self.flush_bits)
            self.prev_keys = keys
            await FallingEdge(d.clk)
            self.cycle += 1
            if self.cycle % 1000 == 0:
                d._log.info("cycle %d: %s", self.cycle, self.stats)


async def start(dut, seed):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def slot_reuse_and_flush(dut):
    """Random context changes over a pool larger than the slots, with register flushes."""
    bench = await start(dut, 11)
    await bench.run(4000, 0.05, 0.02, (0, 1, 2, 5, 0xFFFF))
    dut._log.info("slot_reuse_and_flush: %s", bench.stats)
    assert bench.stats["reuse_flushes"] > 20, "too few slot reuses exercised"
    assert bench.stats["reg_flushes"] > 50, "too few register flushes exercised"


@cocotb.test()
async def flush_storm(dut):
    """Every partition flushed at once, repeatedly, while both threads change context."""
    bench = await start(dut, 12)
    await bench.run(1500, 0.2, 0.4, (3, 4, 7, 9, 11, 13))
    dut._log.info("flush_storm: %s", bench.stats)
    assert bench.stats["max_wait"] >= THREADS * SLOTS - 1, "flush queue never backed up"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while flushes are pending, then a context change in the first cycle after it."""
    bench = await start(dut, 13)
    await bench.run(300, 0.3, 0.3, (1, 2, 3, 4, 5, 6))
    await bench.reset()
    await bench.run(600, 0.3, 0.1, (1, 2, 3, 4, 5, 6))
    dut._log.info("reset_mid_traffic: %s", bench.stats)
