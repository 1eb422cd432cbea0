"""DTLB unit tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dtlb_model import (
    ENTRIES, FAULT_NONE, PGSZ_1G, PGSZ_2M, PGSZ_4K, PRIV_M, PRIV_S, PRIV_U, PTE_A, PTE_D,
    PTE_G, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X, DtlbModel,
)

PORTS = 3
THREADS = int(os.environ.get("TB_THREADS", "2"))
WATCHDOG_CYCLES = 20000


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DtlbModel()
        self.ctx = {t: (PRIV_S, 1, 1, 0, 0) for t in range(2)}
        self.pages = []
        self.cycle = 0
        self.checked = {"hit": 0, "miss": 0, "fault": 0}
        self.pending = []
        self.exact = True

    # Drive helpers
    def idle_inputs(self):
        d = self.dut
        d.lookup_valid.value = 0
        d.lookup_tid.value = 0
        d.lookup_va.value = 0
        d.lookup_store.value = 0
        d.fill_valid.value = 0
        d.fill_tid.value = 0
        d.fill_vpn.value = 0
        d.fill_asid.value = 0
        d.fill_ppn.value = 0
        d.fill_size.value = 0
        d.fill_perm.value = 0
        d.sfence_valid.value = 0
        d.sfence_tid.value = 0
        d.sfence_va_valid.value = 0
        d.sfence_vpn.value = 0
        d.sfence_asid_valid.value = 0
        d.sfence_asid.value = 0

    def drive_context(self):
        priv = sv39 = asid = sum_bits = mxr = 0
        for t in range(2):
            p, s, a, u, m = self.ctx[t]
            priv |= p << (2 * t)
            sv39 |= s << t
            asid |= a << (16 * t)
            sum_bits |= u << t
            mxr |= m << t
        d = self.dut
        d.ctx_priv.value = priv
        d.ctx_sv39.value = sv39
        d.ctx_asid.value = asid
        d.ctx_sum.value = sum_bits
        d.ctx_mxr.value = mxr

    # Stimulus
    def random_page(self):
        rng = self.rng
        size = rng.choice([PGSZ_4K] * 6 + [PGSZ_2M] * 2 + [PGSZ_1G])
        perm = (1 << PTE_V) | (rng.random() < 0.9) << PTE_A
        kind = rng.choice(["r", "rw", "x", "rx", "rwx", "w"])
        perm |= ("r" in kind) << PTE_R | ("w" in kind and "r" in kind) << PTE_W
        perm |= ("x" in kind) << PTE_X
        perm |= (rng.random() < 0.4) << PTE_U | (rng.random() < 0.15) << PTE_G
        perm |= (rng.random() < 0.6) << PTE_D
        vpn = rng.getrandbits(27)
        if rng.random() < 0.3 and self.pages:
            # Reuse a nearby page so overlaps and superpage merges happen
            vpn = rng.choice(self.pages)[1] ^ rng.getrandbits(rng.choice([0, 3, 9, 12]))
        return (rng.randrange(THREADS), vpn, rng.choice([1, 2, 3]), rng.getrandbits(44), size, perm)

    def va_for(self, vpn):
        va = (vpn << 12) | self.rng.getrandbits(12)
        if va >> 38 & 1:
            va |= ((1 << 25) - 1) << 39
        return va

    def random_va(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.75 and self.pages:
            page = rng.choice(self.pages)
            return self.va_for(page[1] ^ (rng.getrandbits(9) if rng.random() < 0.2 else 0))
        if roll < 0.85:
            return rng.getrandbits(64)
        if roll < 0.92:
            return rng.getrandbits(56)
        return self.va_for(rng.getrandbits(27))

    def random_context(self):
        rng = self.rng
        t = rng.randrange(2)
        self.ctx[t] = (rng.choice([PRIV_U, PRIV_S, PRIV_S, PRIV_M]), int(rng.random() < 0.85),
                       rng.choice([1, 2, 3]), rng.getrandbits(1), rng.getrandbits(1))

    # One clock cycle
    async def step(self, fill_rate, fence_rate, reset=False):
        d = self.dut
        rng = self.rng
        await RisingEdge(d.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog expired"
        for action in self.pending:
            action()
        self.pending = []
        self.idle_inputs()
        d.rst_n.value = 0 if reset else 1

        if rng.random() < 0.02:
            self.random_context()
        self.drive_context()

        # Lookups on every port
        requests = []
        valid = tids = vas = stores = 0
        for p in range(PORTS):
            if rng.random() < 0.8:
                tid, va, store = rng.randrange(THREADS), self.random_va(), rng.getrandbits(1)
                requests.append((p, tid, va, store))
                valid |= 1 << p
                tids |= tid << p
                vas |= va << (64 * p)
                stores |= store << p
        d.lookup_valid.value = valid
        d.lookup_tid.value = tids
        d.lookup_va.value = vas
        d.lookup_store.value = stores

        # Install and fence, never for one thread in the same cycle
        fill_tid = None
        if rng.random() < fill_rate:
            page = self.random_page()
            fill_tid, vpn, asid, ppn, size, perm = page
            self.pages.append(page)
            d.fill_valid.value = 1
            d.fill_tid.value = fill_tid
            d.fill_vpn.value = vpn
            d.fill_asid.value = asid
            d.fill_ppn.value = ppn
            d.fill_size.value = size
            d.fill_perm.value = perm
            self.pending.append(lambda p=page: self.model.install(*p))
        if rng.random() < fence_rate:
            tid = rng.randrange(THREADS)
            if tid != fill_tid:
                va_valid = rng.getrandbits(1)
                asid_valid = rng.getrandbits(1)
                vpn = rng.choice(self.pages)[1] if self.pages else 0
                asid = rng.choice([1, 2, 3])
                d.sfence_valid.value = 1
                d.sfence_tid.value = tid
                d.sfence_va_valid.value = va_valid
                d.sfence_vpn.value = vpn
                d.sfence_asid_valid.value = asid_valid
                d.sfence_asid.value = asid
                self.pending.append(
                    lambda a=(tid, va_valid, vpn, asid_valid, asid): self.model.fence(*a))

        if reset:
            self.pending = [self.model.reset]
        await ReadOnly()
        if reset:
            return
        hit = int(d.lookup_hit.value)
        miss = int(d.lookup_miss.value)
        fault = int(d.lookup_fault.value)
        ppn = int(d.lookup_ppn.value)
        for p, tid, va, store in requests:
            outcome, want_fault, want_ppn, entry = self.model.lookup(tid, va, store, self.ctx)
            got_fault = (fault >> (2 * p)) & 3
            got_ppn = (ppn >> (44 * p)) & ((1 << 44) - 1)
            got = "hit" if hit >> p & 1 else "miss" if miss >> p & 1 else "fault"
            where = f"cycle {self.cycle} port {p} tid {tid} va {va:#x} store {store}"
            if not self.exact and got == "miss" and entry is not None:
                # The entry may have been evicted once the table overflowed
                self.checked["miss"] += 1
                continue
            assert got == outcome, f"{where}: got {got}, model {outcome}"
            assert got_fault == want_fault, f"{where}: fault {got_fault}, model {want_fault}"
            if outcome == "hit":
                assert got_ppn == want_ppn, f"{where}: ppn {got_ppn:#x}, model {want_ppn:#x}"
            self.checked[outcome] += 1


async def start(dut, seed):
    bench = Bench(dut, seed)
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    bench.idle_inputs()
    bench.drive_context()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_exact(dut):
    """Keep at most 48 live pages so every lookup is predicted exactly."""
    bench = await start(dut, 101)
    for n in range(3000):
        fill = 0.25 if len(bench.model.entries) < ENTRIES - 2 else 0.0
        await bench.step(fill, 0.01)
        if n % 500 == 0:
            dut._log.info("cycle %d: %d entries, checked %s", bench.cycle,
                          len(bench.model.entries), bench.checked)
    assert min(bench.checked.values()) > 100, f"too few outcomes of some kind: {bench.checked}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def overflow_and_reset(dut):
    """Overflow the table, then reset in mid-traffic and look up in the first cycle after."""
    bench = await start(dut, 202)
    bench.exact = False
    for n in range(2000):
        await bench.step(0.5, 0.01)
        if n % 500 == 0:
            dut._log.info("cycle %d: %d pages installed, checked %s", bench.cycle,
                          len(bench.pages), bench.checked)

    # Reset with lookups and installs still driven
    for _ in range(2):
        await bench.step(0.5, 0.0, reset=True)
    bench.exact = True
    dut._log.info("reset done, checking the first cycles after it")
    for _ in range(300):
        await bench.step(0.1, 0.02)
    dut._log.info("checked %s", bench.checked)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def fence_everything(dut):
    """A fence without VA or ASID drops every entry of its thread, global ones too."""
    bench = await start(dut, 303)
    for _ in range(200):
        fill = 0.4 if len(bench.model.entries) < ENTRIES - 2 else 0.0
        await bench.step(fill, 0.0)
    before = len(bench.model.entries)
    await RisingEdge(dut.clk)
    for action in bench.pending:
        action()
    bench.pending = []
    bench.idle_inputs()
    dut.sfence_valid.value = 1
    dut.sfence_tid.value = 0
    bench.model.fence(0, 0, 0, 0, 0)
    after = len(bench.model.entries)
    dut._log.info("fence of thread 0: %d entries before, %d after", before, after)
    assert after < before
    for _ in range(200):
        await bench.step(0.0, 0.0)
    dut._log.info("checked %s", bench.checked)
