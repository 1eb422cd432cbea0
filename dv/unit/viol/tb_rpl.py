"""Replay request port tests against a model of the request rule."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

THREADS = int(os.environ.get("TB_THREADS", "2"))
MAX_THREADS = 2
ROB_W = 8
SOURCES = ("viol", "ldld", "addr", "recl")
CAUSE = {"viol": 0, "ldld": 1, "addr": 2, "recl": 3}
WINDOW = 120
PICKS = 5
IDX_W = 6


def age(rob, base):
    """Distance of rob after base, modulo 256."""
    return (rob - base) & 0xFF


def removed(rob, flush):
    return flush is not None and age(rob, flush) < 0x80


class RplModel:
    """One request per thread: the oldest of the held request and the candidates."""

    def __init__(self):
        self.request = [None] * MAX_THREADS
        self.last_flush = [None] * MAX_THREADS

    def step(self, tid, cands, flush):
        """Apply one cycle; return the new request and the source taken, if any.

        A candidate that the flush of the previous cycle removed is dropped too, because its
        source could not see that flush when it registered the candidate."""
        last, self.last_flush[tid] = self.last_flush[tid], flush
        held = self.request[tid]
        if held is not None and removed(held[0], flush):
            held = None
        best, taken = held, None
        # A candidate must be strictly older to move the request; a tie keeps the earlier one
        for source in SOURCES:
            rob = cands.get(source)
            if rob is None or removed(rob, flush) or removed(rob, last):
                continue
            if best is None or age(rob, best[0]) >= 0x80:
                best, taken = (rob, CAUSE[source]), source
        if tid >= THREADS:
            best, taken = None, None
        self.request[tid] = best
        return taken


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class RplBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = RplModel()
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.base = [self.rng.randrange(256) for _ in range(MAX_THREADS)]
        self.checked = 0
        self.moves = {s: 0 for s in SOURCES}
        self.drops = 0
        self.fallbacks = 0
        self.picks = [[] for _ in range(MAX_THREADS)]
        self.commits = []
        self.freed = set()

    def idle(self):
        for source in SOURCES:
            if source != "ldld":
                getattr(self.dut, f"{source}_cand_valid").value = 0
                getattr(self.dut, f"{source}_cand_rob").value = 0
        self.dut.ldld_pick_valid.value = 0
        self.dut.ldld_pick_lq_idx.value = 0
        self.dut.ldld_pick_rob.value = 0
        self.dut.s_ldcmt_valid.value = 0
        self.dut.s_ldcmt_lq_idx.value = 0
        self.dut.lq_freed.value = 0
        self.dut.s_flush_valid.value = 0
        self.dut.s_flush_rob.value = 0

    def draw_picks(self, stimulus, density):
        """Give some threads up to five load-load picks, oldest first, commit some of them and
        show some as released in the cycle before.

        The load-load candidate is the oldest pick that neither commits nor was freed."""
        indices = self.rng.sample(range(64), MAX_THREADS * PICKS)
        self.picks = [[] for _ in range(MAX_THREADS)]
        for tid in range(MAX_THREADS):
            if self.rng.random() < density:
                count = self.rng.choice((1, 2, 3, 4, 5, 5))
                offsets = sorted(self.rng.sample(range(WINDOW), count))
                self.picks[tid] = [(indices[tid * PICKS + r], (self.base[tid] + offsets[r]) & 0xFF)
                                   for r in range(count)]
        pool = [idx for picks in self.picks for idx, _ in picks]
        self.commits = []
        for _ in range(2):
            if self.rng.random() < 0.5:
                choice = self.rng.choice(pool) if pool and self.rng.random() < 0.8 else self.rng.randrange(64)
                if choice not in self.commits:
                    self.commits.append(choice)
        self.freed = {idx for idx in pool if self.rng.random() < 0.2}
        self.freed |= {self.rng.randrange(64) for _ in range(self.rng.randrange(3))}
        for tid, (cands, _) in enumerate(stimulus):
            left = [rob for idx, rob in self.picks[tid] if idx not in self.commits and idx not in self.freed]
            if left:
                cands["ldld"] = left[0]
                if left[0] != self.picks[tid][0][1]:
                    self.fallbacks += 1

    def single_picks(self, stimulus):
        """Offer each thread's load-load candidate as its only pick, with no commit."""
        self.picks = [[] for _ in range(MAX_THREADS)]
        self.commits = []
        self.freed = set()
        for tid, (cands, _) in enumerate(stimulus):
            if "ldld" in cands:
                self.picks[tid] = [(self.rng.randrange(64), cands["ldld"])]

    def draw(self, density, flush_rate):
        """Pick candidates and flushes inside each thread's window of 120 ROB indices."""
        stimulus = []
        for tid in range(MAX_THREADS):
            # Advance the window as the core commits, never past a held request, so that every
            # index in play stays within the 128 operations a thread may have in flight
            if self.rng.random() < 0.05:
                step = self.rng.randrange(1, 12)
                held = self.model.request[tid]
                if held is None or age(held[0], self.base[tid]) >= step:
                    self.base[tid] = (self.base[tid] + step) & 0xFF
            cands = {}
            for source in SOURCES:
                if source != "ldld" and self.rng.random() < density:
                    cands[source] = (self.base[tid] + self.rng.randrange(WINDOW)) & 0xFF
            flush = None
            if self.rng.random() < flush_rate:
                held = self.model.request[tid]
                if held is not None and self.rng.random() < 0.5:
                    flush = (held[0] + self.rng.choice((-2, -1, 0, 0, 1, 3))) & 0xFF
                else:
                    flush = (self.base[tid] + self.rng.randrange(WINDOW)) & 0xFF
                if age(flush, self.base[tid]) >= WINDOW:
                    flush = self.base[tid]
            stimulus.append((cands, flush))
        self.draw_picks(stimulus, density)
        return stimulus

    def drive(self, stimulus):
        values = {s: [0, 0] for s in SOURCES}
        flush_valid, flush_rob = 0, 0
        for tid, (cands, flush) in enumerate(stimulus):
            for source, rob in cands.items():
                values[source][0] |= 1 << tid
                values[source][1] |= rob << (tid * ROB_W)
            if flush is not None:
                flush_valid |= 1 << tid
                flush_rob |= flush << (tid * ROB_W)
        for source in SOURCES:
            if source != "ldld":
                getattr(self.dut, f"{source}_cand_valid").value = values[source][0]
                getattr(self.dut, f"{source}_cand_rob").value = values[source][1]
        pick_valid, pick_idx, pick_rob = 0, 0, 0
        for tid in range(MAX_THREADS):
            for r, (idx, rob) in enumerate(self.picks[tid]):
                n = tid * PICKS + r
                pick_valid |= 1 << n
                pick_idx |= idx << (n * IDX_W)
                pick_rob |= rob << (n * ROB_W)
        # Fill the empty pick fields with random values, which the port must not read
        for n in range(MAX_THREADS * PICKS):
            if not (pick_valid >> n) & 1:
                pick_idx |= self.rng.randrange(64) << (n * IDX_W)
                pick_rob |= self.rng.randrange(256) << (n * ROB_W)
        self.dut.ldld_pick_valid.value = pick_valid
        self.dut.ldld_pick_lq_idx.value = pick_idx
        self.dut.ldld_pick_rob.value = pick_rob
        commits = self.commits + [self.rng.randrange(64)] * (2 - len(self.commits))
        self.dut.s_ldcmt_valid.value = (1 << len(self.commits)) - 1
        self.dut.s_ldcmt_lq_idx.value = commits[0] | (commits[1] << IDX_W)
        self.dut.lq_freed.value = sum(1 << idx for idx in self.freed)
        self.dut.s_flush_valid.value = flush_valid
        self.dut.s_flush_rob.value = flush_rob

    def check_outputs(self):
        dut = self.dut
        valid = int(dut.m_rpl_valid.value)
        robs = int(dut.m_rpl_rob.value)
        causes = int(dut.m_rpl_cause.value)
        for tid in range(MAX_THREADS):
            want = self.model.request[tid]
            got_valid = (valid >> tid) & 1
            assert got_valid == (want is not None), \
                f"thread {tid}: valid {got_valid}, model {want}"
            if want is not None:
                assert field(robs, tid, ROB_W) == want[0], \
                    f"thread {tid}: rob {field(robs, tid, ROB_W)}, model {want[0]}"
                assert field(causes, tid, 2) == want[1], \
                    f"thread {tid}: cause {field(causes, tid, 2)}, model {want[1]}"
        self.checked += 1

    def check_events(self, taken):
        """The pulses of the sources that moved the request show with the request itself."""
        events = int(self.dut.rpl_evt.value)
        for tid in range(MAX_THREADS):
            for n, source in enumerate(SOURCES):
                want = int(taken[tid] == source)
                got = (events >> (tid * 4 + n)) & 1
                assert got == want, f"thread {tid}: event {source} {got}, model {want}"


async def start(dut):
    bench = RplBench(dut)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench.idle()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.m_rpl_valid.value) == 0, "request out of reset"
    return bench


async def run_cycle(bench, stimulus):
    """Drive one cycle at the falling edge, check the events, then the registered request."""
    dut = bench.dut
    bench.drive(stimulus)
    await ReadOnly()
    taken = [None] * MAX_THREADS
    for tid, (cands, flush) in enumerate(stimulus):
        before = bench.model.request[tid]
        taken[tid] = bench.model.step(tid, cands, flush)
        if taken[tid]:
            bench.moves[taken[tid]] += 1
        if before is not None and bench.model.request[tid] is None:
            bench.drops += 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    bench.check_outputs()
    bench.check_events(taken)


async def run_phase(bench, cycles, density, flush_rate):
    for _ in range(cycles):
        await run_cycle(bench, bench.draw(density, flush_rate))


@cocotb.test()
async def random_requests(dut):
    """Random candidates from all four sources against random flushes."""
    bench = await start(dut)
    for density, flush_rate in ((0.05, 0.05), (0.3, 0.2), (0.02, 0.4), (0.6, 0.1)):
        dut._log.info(f"phase: candidate density {density}, flush rate {flush_rate}")
        await run_phase(bench, 1500, density, flush_rate)
    dut._log.info(f"checked {bench.checked} cycles, moves {bench.moves}, drops {bench.drops}, "
                  f"load-load offers past a committing pick {bench.fallbacks}")
    for source in SOURCES:
        assert bench.moves[source] > 20, f"too few requests taken from {source}"
    assert bench.drops > 20, "too few requests dropped by a flush"
    assert bench.fallbacks > 50, "too few load-load offers past a committing pick"


@cocotb.test()
async def directed_rules(dut):
    """Hold, move older, ignore younger, drop on an inclusive flush, skip a flushed candidate."""
    bench = await start(dut)
    steps = [
        ({"viol": 40}, None),
        ({}, None),
        ({"ldld": 50}, None),
        ({"addr": 30}, None),
        ({"recl": 30}, None),
        ({}, 31),
        ({}, 30),
        ({"viol": 20, "recl": 20}, None),
        ({"addr": 10}, 10),
        ({"ldld": 250}, None),
        ({}, 5),
        ({"viol": 127 + 20}, None),
    ]
    for cands, flush in steps:
        stimulus = [(cands, flush)] + [({}, None)] * (MAX_THREADS - 1)
        bench.single_picks(stimulus)
        await run_cycle(bench, stimulus)
        dut._log.info(f"step {cands} flush {flush}: request {bench.model.request[0]}")
