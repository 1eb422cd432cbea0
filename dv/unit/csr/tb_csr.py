"""Register block unit tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
MSHR_COUNT = int(os.environ.get("TB_MSHR_COUNT", "16"))
WATCHDOG_CYCLES = 40000

ID_VALUE = (0x544B << 16) | (1 << 8) | 0  # "TK", version 1.0
REG_ID, REG_CTRL, REG_STATUS, REG_SSBD = 0x000, 0x004, 0x008, 0x00C
REG_INTERVAL, REG_CTX_FLUSH, REG_ERR_STATUS = 0x010, 0x014, 0x018
REG_ERR_LO, REG_ERR_HI, REG_IRQ_ENABLE = 0x01C, 0x020, 0x024
PART_BASE = {0: 0x040, 1: 0x050}
KINDS = ("lq", "sq", "mshr")
DEPTH = {"lq": LQ_DEPTH, "sq": SQ_DEPTH, "mshr": MSHR_COUNT}
FLOOR_LIMIT = {"lq": LQ_DEPTH, "sq": SQ_DEPTH - 8, "mshr": MSHR_COUNT}
EVENTS = 20
EVT_COUNT_W = 3
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1


def pack(values, width):
    out = 0
    for k, v in enumerate(values):
        out |= v << (k * width)
    return out


def counter_addr(thread, event, high):
    return 0x100 + 0x100 * thread + 8 * event + 4 * high


class CsrModel:
    """Register state and access rules, advanced once per clock edge."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ssbd = 0
        self.interval = 50000
        self.err = 0
        self.err_line = 0
        self.err_tid = 0
        self.irq_en = 0
        self.flush = 0
        defaults = {"lq": (8, LQ_DEPTH), "sq": (8, SQ_DEPTH - 8), "mshr": (2, MSHR_COUNT)}
        self.part = {t: {k: (defaults[k] if t < THREADS else (0, 0)) for k in KINDS}
                     for t in range(2)}
        self.counts = [[0] * EVENTS for _ in range(2)]
        self.events_1 = [0, 0]
        self.latch = None
        self.rdata = 0
        self.error = 0

    def part_at(self, addr):
        for t, base in PART_BASE.items():
            for n, kind in enumerate(KINDS):
                if addr == base + 4 * n:
                    return t, kind
        return None

    def access(self, addr, write, data, pending):
        """Return (read data, error) for an access decoded now."""
        if 0x100 <= addr < 0x300:
            thread, offset = (addr >> 8) - 1, addr & 0xFF
            if offset >= 8 * EVENTS or addr & 3 or (thread and THREADS < 2):
                return 0, 1
            event = offset >> 3
            value = self.counts[thread][event]
            if offset & 4:
                word = self.latch[1] if self.latch and self.latch[0] == (thread, event) else value >> 32
            else:
                word = value & MASK32
                if not write:
                    self.latch = ((thread, event), value >> 32)
            return word, int(write)
        if addr == REG_ID:
            return ID_VALUE, int(write)
        if addr in (REG_CTRL, REG_IRQ_ENABLE):
            return self.irq_en, 0
        if addr == REG_STATUS:
            return pending, int(write)
        if addr == REG_SSBD:
            return self.ssbd, 0
        if addr == REG_INTERVAL:
            return self.interval, 0
        if addr == REG_CTX_FLUSH:
            return 0, 0
        if addr == REG_ERR_STATUS:
            return self.err | self.err_tid << 1, 0
        if addr == REG_ERR_LO:
            return (self.err_line << 6) & MASK32, int(write)
        if addr == REG_ERR_HI:
            return self.err_line >> 26, int(write)
        part = self.part_at(addr)
        if part is None:
            return 0, 1
        thread, kind = part
        if thread >= THREADS:
            return 0, 1
        floor, cap = self.part[thread][kind]
        value = floor | cap << 16
        if not write:
            return value, 0
        new_floor, new_cap = data & 0x7F, (data >> 16) & 0x7F
        other = self.part[1 - thread][kind][0]
        refused = (new_floor > new_cap or new_cap > DEPTH[kind] or new_floor > FLOOR_LIMIT[kind]
                   or new_floor + other > DEPTH[kind])
        return value, int(refused)

    def edge(self, apb, events, store_err, pending):
        """Advance one clock edge with the inputs of the cycle that ends."""
        psel, penable, pwrite, addr, data = apb
        flush_next = 0
        err_clear = 0
        if psel and penable and pwrite and not self.error:
            if addr in (REG_CTRL, REG_IRQ_ENABLE):
                self.irq_en = data & 1
            elif addr == REG_SSBD:
                self.ssbd = data & 0xBB & (0xFF if THREADS > 1 else 0x0F)
            elif addr == REG_INTERVAL:
                self.interval = data
            elif addr == REG_CTX_FLUSH:
                flush_next = data & (0xFF if THREADS > 1 else 0x0F)
            elif addr == REG_ERR_STATUS:
                err_clear = data & 1
            else:
                part = self.part_at(addr)
                if part:
                    self.part[part[0]][part[1]] = (data & 0x7F, (data >> 16) & 0x7F)

        # Sticky store error, the first thread and line kept
        if store_err is not None:
            if not self.err or err_clear:
                self.err_tid, self.err_line = store_err
            self.err = 1
        elif err_clear:
            self.err = 0

        # Counters add the counts of the cycle before
        for t in range(THREADS):
            for e in range(EVENTS):
                amount = self.events_1[t] >> (EVT_COUNT_W * e) & ((1 << EVT_COUNT_W) - 1)
                self.counts[t][e] = (self.counts[t][e] + amount) & MASK64
        self.events_1 = list(events)

        # Registered response of a setup phase
        if psel and not penable:
            self.rdata, self.error = self._setup_response
        self.flush = flush_next


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CsrModel()
        self.cycle = 0
        self.events_on = False
        self.errors_on = False
        self.stats = {"reads": 0, "writes": 0, "refused": 0, "flushes": 0, "errors": 0}

    def drive_idle(self):
        d = self.dut
        d.s_apb_psel.value = 0
        d.s_apb_penable.value = 0
        d.s_apb_pwrite.value = 0
        d.s_apb_paddr.value = 0
        d.s_apb_pwdata.value = 0
        d.mshr_floor_pending.value = 0
        d.store_err_valid.value = 0
        d.store_err_tid.value = 0
        d.store_err_line.value = 0
        d.evt_count_t0.value = 0
        d.evt_count_t1.value = 0

    async def cycle_step(self, apb=(0, 0, 0, 0, 0), reset=False):
        """Run one cycle with the given APB phase; check the outputs against the model."""
        d = self.dut
        rng = self.rng
        await RisingEdge(d.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog expired"
        d.rst_n.value = 0 if reset else 1
        psel, penable, pwrite, addr, data = apb
        d.s_apb_psel.value = psel
        d.s_apb_penable.value = penable
        d.s_apb_pwrite.value = pwrite
        d.s_apb_paddr.value = addr
        d.s_apb_pwdata.value = data
        pending = rng.getrandbits(2) if THREADS > 1 else rng.getrandbits(1)
        d.mshr_floor_pending.value = pending
        events = [self.random_events() if self.events_on else 0 for _ in range(2)]
        d.evt_count_t0.value = events[0]
        d.evt_count_t1.value = events[1]
        store_err = None
        if self.errors_on and rng.random() < 0.05:
            store_err = (rng.randrange(THREADS), rng.getrandbits(50))
        d.store_err_valid.value = int(store_err is not None)
        d.store_err_tid.value = store_err[0] if store_err else 0
        d.store_err_line.value = store_err[1] if store_err else 0

        await ReadOnly()
        m = self.model
        if reset:
            assert int(d.s_apb_pready.value) == 0, "PREADY high in reset"
            m.reset()
            return None
        where = f"cycle {self.cycle}"
        assert int(d.s_apb_pready.value) == 1, f"{where}: PREADY low out of reset"
        self.check_outputs(where)

        # Decode a setup phase against the state of this cycle
        if psel and not penable:
            m._setup_response = m.access(addr, pwrite, data, pending)
        result = None
        if psel and penable:
            result = (int(d.s_apb_prdata.value), int(d.s_apb_pslverr.value))
            assert result[1] == m.error, f"{where}: PSLVERR {result[1]} at {addr:#x}, model {m.error}"
            if not pwrite and not m.error:
                assert result[0] == m.rdata, (
                    f"{where}: read {addr:#x} gave {result[0]:#x}, model {m.rdata:#x}")
        m.edge(apb, events, store_err, pending)
        if store_err is not None:
            self.stats["errors"] += 1
        return result

    def check_outputs(self, where):
        d = self.dut
        m = self.model
        for name, kind in (("lq", "lq"), ("sq", "sq"), ("mshr", "mshr")):
            floors = int(getattr(d, f"part_{name}_floor").value)
            caps = int(getattr(d, f"part_{name}_cap").value)
            for t in range(2):
                floor, cap = m.part[t][kind]
                assert (floors >> (7 * t)) & 0x7F == floor, f"{where}: {name} floor of thread {t}"
                assert (caps >> (7 * t)) & 0x7F == cap, f"{where}: {name} cap of thread {t}"
        assert int(d.ssbd.value) == m.ssbd, f"{where}: ssbd"
        assert int(d.clear_interval.value) == m.interval, f"{where}: clear interval"
        assert int(d.ctx_flush.value) == m.flush, f"{where}: ctx_flush {int(d.ctx_flush.value):#x}"
        assert int(d.err_irq.value) == (m.err & m.irq_en), f"{where}: err_irq"
        if m.flush:
            self.stats["flushes"] += 1

    async def access(self, addr, write=0, data=0):
        await self.cycle_step((1, 0, write, addr, data))
        result = await self.cycle_step((1, 1, write, addr, data))
        self.stats["writes" if write else "reads"] += 1
        self.stats["refused"] += result[1] and write
        if self.rng.random() < 0.5:
            await self.cycle_step()
        return result

    def random_events(self):
        """Draw a count of 0 to 7 per event, mostly at the ends of the range."""
        rng = self.rng
        return pack([rng.choice((0, 0, 1, 2, 3, 4, 7, 7)) for _ in range(EVENTS)], EVT_COUNT_W)

    async def read_counter(self, thread, event):
        """Read the low word, then the high word, and check the pair is one snapshot."""
        await self.cycle_step((1, 0, 0, counter_addr(thread, event, 0), 0))
        snapshot = self.model.latch[1] << 32 | self.model.rdata
        low, _ = await self.cycle_step((1, 1, 0, counter_addr(thread, event, 0), 0))
        for _ in range(self.rng.randrange(0, 4)):
            await self.cycle_step()
        high, _ = await self.access(counter_addr(thread, event, 1))
        value = high << 32 | low
        assert value == snapshot, f"thread {thread} event {event}: read {value:#x}, snapshot {snapshot:#x}"
        self.stats["reads"] += 2
        return value

    async def preset_counters(self, values):
        """Deposit values in counter flops, with no counts in flight."""
        events_on = self.events_on
        self.events_on = False
        for _ in range(2):
            await self.cycle_step()
        await Timer(1, "ps")
        for (thread, event), value in values.items():
            self.dut.count_reg[thread * EVENTS + event].value = value
            self.model.counts[thread][event] = value
        self.events_on = events_on

    def random_register_access(self):
        rng = self.rng
        roll = rng.random()
        write = rng.getrandbits(1)
        if roll < 0.35:
            t = rng.randrange(2)
            kind = rng.randrange(3)
            addr = PART_BASE[t] + 4 * kind
            floor = rng.choice([0, 1, 2, 4, 8, 12, 20, 24, 30, 33, 40, 41, 64, 65, 200])
            cap = rng.choice([0, 2, 8, 16, 24, 40, 48, 64, 65, 130])
            data = floor | cap << 16 | rng.getrandbits(1) << 8 | rng.getrandbits(1) << 24
        elif roll < 0.75:
            addr = rng.choice([REG_ID, REG_CTRL, REG_STATUS, REG_SSBD, REG_INTERVAL, REG_CTX_FLUSH,
                               REG_ERR_STATUS, REG_ERR_LO, REG_ERR_HI, REG_IRQ_ENABLE])
            data = rng.getrandbits(32)
            if addr == REG_INTERVAL and rng.random() < 0.2:
                data = 0
        elif roll < 0.9:
            addr = counter_addr(rng.randrange(2), rng.randrange(EVENTS), rng.getrandbits(1))
            data = rng.getrandbits(32)
        else:
            addr = rng.choice([0x028, 0x03C, 0x04C, 0x05C, 0x060, 0x0FC, 0x1A0, 0x1FC, 0x101,
                               0x2A0, 0x300, 0xFFC, 0x006])
            data = rng.getrandbits(32)
        return addr, write, data


async def start(dut, seed):
    bench = Bench(dut, seed)
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    bench.drive_idle()
    dut.rst_n.value = 0
    for _ in range(2):
        await bench.cycle_step(reset=True)
    return bench


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_values(dut):
    """Read every register from the first cycle after reset."""
    bench = await start(dut, 31)
    addrs = [REG_ID, REG_CTRL, REG_STATUS, REG_SSBD, REG_INTERVAL, REG_CTX_FLUSH, REG_ERR_STATUS,
             REG_ERR_LO, REG_ERR_HI, REG_IRQ_ENABLE]
    addrs += [PART_BASE[t] + 4 * k for t in range(THREADS) for k in range(3)]
    addrs += [counter_addr(t, e, h) for t in range(THREADS) for e in range(EVENTS) for h in (0, 1)]
    for addr in addrs:
        data, error = await bench.access(addr)
        assert not error, f"read of {addr:#x} refused"
    id_value, _ = await bench.access(REG_ID)
    assert id_value == ID_VALUE
    dut._log.info("read %d registers after reset", len(addrs))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_accesses(dut):
    """Random reads and writes with events and store errors running."""
    bench = await start(dut, 32)
    bench.events_on = True
    bench.errors_on = True
    for n in range(2500):
        await bench.access(*bench.random_register_access())
        if n % 500 == 0:
            dut._log.info("access %d: %s", n, bench.stats)
    dut._log.info("done: %s", bench.stats)
    assert bench.stats["refused"] > 50 and bench.stats["flushes"] > 10


@cocotb.test(timeout_time=400, timeout_unit="us")
async def counters(dut):
    """Count random events and read every counter as two words, with and without traffic."""
    bench = await start(dut, 33)
    for round_number in range(3):
        bench.events_on = True
        for _ in range(300 + 200 * round_number):
            await bench.cycle_step()
        for t in range(THREADS):
            for e in range(EVENTS):
                before = bench.model.counts[t][e]
                value = await bench.read_counter(t, e)
                after = bench.model.counts[t][e]
                assert before <= value <= after, f"thread {t} event {e}: {value} not in [{before}, {after}]"
        bench.events_on = False
        await bench.cycle_step()
        for t in range(THREADS):
            for e in range(EVENTS):
                value = await bench.read_counter(t, e)
                assert value == bench.model.counts[t][e], (
                    f"thread {t} event {e}: read {value}, model {bench.model.counts[t][e]}")
        dut._log.info("round %d: thread 0 counts %s", round_number, bench.model.counts[0])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def store_errors_and_reset(dut):
    """Sticky error capture, clear and interrupt, then reset in mid-traffic."""
    bench = await start(dut, 34)
    await bench.access(REG_IRQ_ENABLE, 1, 1)
    bench.errors_on = True
    bench.events_on = True
    for n in range(400):
        addr = bench.rng.choice([REG_ERR_STATUS, REG_ERR_LO, REG_ERR_HI, REG_IRQ_ENABLE])
        write = int(addr in (REG_ERR_STATUS, REG_IRQ_ENABLE) and bench.rng.random() < 0.5)
        await bench.access(addr, write, bench.rng.getrandbits(2) | (addr == REG_IRQ_ENABLE))
    dut._log.info("store errors: %s", bench.stats)
    assert bench.stats["errors"] > 20

    # Reset in the middle of an access, then access in the first cycle after it
    await bench.cycle_step((1, 0, 1, REG_SSBD, 0xFF))
    for _ in range(2):
        await bench.cycle_step((1, 1, 1, REG_SSBD, 0xFF), reset=True)
    data, error = await bench.access(PART_BASE[0])
    assert not error and data == (8 | LQ_DEPTH << 16), f"partition after reset {data:#x}"
    await bench.access(REG_SSBD)
    dut._log.info("access after reset: %s", bench.stats)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def partition_limits(dut):
    """Write each partition at and just past every limit."""
    bench = await start(dut, 35)
    threads = list(range(THREADS))
    for kind_index, kind in enumerate(KINDS):
        depth, limit = DEPTH[kind], FLOOR_LIMIT[kind]
        for t in threads:
            other = PART_BASE[1 - t] + 4 * kind_index
            addr = PART_BASE[t] + 4 * kind_index
            cases = [
                (None, 0 | depth << 16, 0),           # own floor 0 so the other may grow
                (other if THREADS > 1 else None, 0 | depth << 16, 0),
                (None, limit | depth << 16, 0),       # floor at its limit
                (None, (limit + 1) | depth << 16, 1),  # floor past its limit
                (None, 2 | (depth + 1) << 16, 1),     # cap past the pool
                (None, 5 | 4 << 16, 1),               # cap below the floor
                (None, 3 | 3 << 16, 0),
            ]
            if THREADS > 1:
                cases += [
                    (other, (depth - 3) | depth << 16, int(depth - 3 > limit)),
                    (other, min(limit, depth - 3) | depth << 16, 0),
                    (None, 3 | depth << 16, int(min(limit, depth - 3) + 3 > depth)),
                    (None, 4 | depth << 16, int(min(limit, depth - 3) + 4 > depth)),
                ]
            for target, data, refused in cases:
                where = target if target is not None else addr
                _, error = await bench.access(where, 1, data)
                assert error == refused, (
                    f"{kind} write {data:#x} at {where:#x}: PSLVERR {error}, expected {refused}")
                value, _ = await bench.access(where)
                dut._log.info("%s at %#x: wrote %#x, error %d, reads %#x", kind, where, data, error,
                              value)
            # Restore the reset partition for the next kind
            await bench.access(addr, 1, 0 | depth << 16)
    for addr in (REG_ID, REG_STATUS, REG_ERR_LO, REG_ERR_HI, counter_addr(0, 3, 1), 0x028, 0x0FC):
        _, error = await bench.access(addr, 1, 0x1234)
        assert error == 1, f"write to {addr:#x} not refused"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def counter_carry_and_wrap(dut):
    """Carry into the high word and wrap at 2**64 with three events a cycle, and read pairs that
    straddle the carry."""
    bench = await start(dut, 36)
    rng = bench.rng
    for round_number in range(4):
        values = {}
        for t in range(THREADS):
            for e in range(EVENTS):
                base = rng.choice((MASK32, MASK64, (5 << 32) | MASK32, rng.getrandbits(64)))
                values[(t, e)] = (base - rng.randrange(0, 40)) & MASK64
        await bench.preset_counters(values)
        bench.events_on = True
        for _ in range(rng.randrange(5, 30)):
            await bench.cycle_step()
        carries = 0
        for t in range(THREADS):
            for e in range(EVENTS):
                value = await bench.read_counter(t, e)
                carries += (value >> 32) != (values[(t, e)] >> 32)
        bench.events_on = False
        dut._log.info("round %d: %d of %d counters carried or wrapped", round_number, carries,
                      THREADS * EVENTS)
        assert carries > 0, "no counter crossed a word boundary"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def counter_high_without_low(dut):
    """A high-word read of a counter other than the last low-word read returns the live high word."""
    bench = await start(dut, 37)
    await bench.preset_counters({(0, 0): MASK32 - 2, (0, 1): 7})
    await bench.read_counter(0, 1)
    bench.events_on = True
    for _ in range(10):
        await bench.cycle_step()
    bench.events_on = False
    await bench.cycle_step()
    await bench.cycle_step()
    high, _ = await bench.access(counter_addr(0, 0, 1))
    assert high == bench.model.counts[0][0] >> 32, "high word of an unlatched counter is stale"
    dut._log.info("counter 0 of thread 0 at %#x", bench.model.counts[0][0])
