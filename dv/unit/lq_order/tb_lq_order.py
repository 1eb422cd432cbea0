"""Load-load ordering search against a model of the rule, written from the specification."""

import functools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))

ROB_W = 8
IDX_W = 6
WORD_W = 53
LINE_W = 50
MAX_THREADS = 2
MAX_IN_FLIGHT = 100
KEY_MASK = (1 << 16) - 1
# The last line shares its set index and low page-number bits with the first, so only its key matches
LINES = [0x1234_5678_9A + 7 * k for k in range(5)] + [0x1234_5678_9A + (1 << 20)]


def older_rob(a, b):
    """ROB index a is older than b (modulo-256 age rule)."""
    return a != b and ((a - b) & 0xFF) >= 0x80


def word_of(line, word=0):
    return (line << 3) | word


def pack(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= (value & ((1 << width) - 1)) << (index * width)
    return out


class Entry:
    def __init__(self, tid, rob, seq):
        self.tid = tid
        self.rob = rob
        self.seq = seq
        self.exec = False
        self.lines = (0, 0)
        self.split = False
        self.pred = False
        self.open = False


class Cycle:
    """Everything driven in one cycle, as the model needs it later."""

    def __init__(self):
        self.alloc = set()
        self.release = set()
        self.commits = []
        self.entries = {}
        self.e2 = []
        self.e3 = []
        self.ldord = None
        self.write = None
        self.atomic = {}
        self.live = set()
        self.known = {}
        self.keys = {}


class Bench:
    def __init__(self, dut, seed, name, event_rate=0.35, exec_rate=0.08, flush_rate=0.01, commit_rate=0.5,
                 pred_rate=0.0, atomic_rate=0.0, open_rate=0.0, stage_rate=0.4, hot_rate=0.0):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.event_rate = event_rate
        self.exec_rate = exec_rate
        self.flush_rate = flush_rate
        self.commit_rate = commit_rate
        self.pred_rate = pred_rate
        self.atomic_rate = atomic_rate
        self.open_rate = open_rate
        self.stage_rate = stage_rate
        self.hot_rate = hot_rate
        self.known = {}
        self.keys = {}
        self.cycle = 0
        self.history = {}
        self.entries = {}
        self.live = set()
        self.order = [[] for _ in range(THREADS)]
        self.next_rob = [self.rng.randrange(256) for _ in range(THREADS)]
        self.seq = 0
        self.atomic = {}
        self.freed = set()
        self.mat_key = None
        self.mat = 0
        self.stats = dict(searches=0, candidates=0, fallbacks=0, deep=0, checked=0, e2_hits=0, spared=0, discards=0,
                          lone_discards=0)
        self.stats.update({f"cand_t{t}": 0 for t in range(THREADS)})

    # Stimulus

    def pick_line(self):
        """A line for a load or a search, the first line at the hot rate."""
        return LINES[0] if self.rng.random() < self.hot_rate else self.rng.choice(LINES)

    def make_cycle(self):
        rng = self.rng
        cyc = Cycle()
        cyc.live = set(self.live)
        cyc.known = dict(self.known)
        cyc.keys = dict(self.keys)

        # Read data for some live loads first, so that a load can commit in the cycle its record
        # first shows
        for idx in self.live:
            entry = self.entries[idx]
            if not entry.exec and rng.random() < self.exec_rate:
                entry.exec = True
                line = self.pick_line()
                entry.split = rng.random() < 0.2
                entry.lines = (line, rng.choice(LINES) if entry.split else rng.randrange(1 << LINE_W))
                entry.pred = rng.random() < self.pred_rate
                entry.open = entry.pred and rng.random() < self.open_rate
            elif entry.pred and rng.random() < 0.1:
                entry.pred = False
                entry.open = False
            elif entry.open and rng.random() < 0.1:
                entry.open = False

        # Commit in order and flush now and then
        commits = 0
        for tid in rng.sample(range(THREADS), THREADS):
            while self.order[tid] and commits < 2 and rng.random() < self.commit_rate:
                head = self.entries[self.order[tid][0]]
                if not head.exec or head.pred or (tid in self.atomic and older_rob(self.atomic[tid], head.rob)):
                    break
                idx = self.order[tid].pop(0)
                cyc.release.add(idx)
                cyc.commits.append(idx)
                commits += 1
        for tid in range(THREADS):
            if self.order[tid] and rng.random() < self.flush_rate:
                cut = rng.randrange(len(self.order[tid]))
                flushed = self.order[tid][cut:]
                self.next_rob[tid] = self.entries[flushed[0]].rob
                del self.order[tid][cut:]
                cyc.release.update(flushed)
                self.atomic.pop(tid, None)

        # Allocate up to two loads into entries free since last cycle
        free = [i for i in range(LQ_DEPTH) if i not in self.live]
        rng.shuffle(free)
        for _ in range(rng.choice([0, 0, 1, 1, 2])):
            if not free:
                break
            tid = rng.randrange(THREADS)
            if len(self.order[tid]) >= MAX_IN_FLIGHT:
                continue
            idx = free.pop()
            self.entries[idx] = Entry(tid, self.next_rob[tid], self.seq)
            self.seq += 1
            self.next_rob[tid] = (self.next_rob[tid] + rng.choice([1, 1, 2, 3])) & 0xFF
            self.order[tid].append(idx)
            cyc.alloc.add(idx)

        # Put a few live loads in the pipe stages
        live_now = [i for i in self.live if i not in cyc.release]
        for stage in (cyc.e2, cyc.e3):
            for _ in range(2):
                if live_now and rng.random() < self.stage_rate:
                    stage.append((rng.choice(live_now), rng.choice(LINES)))
                else:
                    stage.append(None)

        # Record line keys at E3; a load over two lines, or a split without its high part, stays unknown
        for idx in cyc.alloc:
            self.known[idx] = False
        idx0 = cyc.e3[0][0] if cyc.e3[0] else 0
        idx1 = cyc.e3[1][0] if cyc.e3[1] else 0
        split = idx0 == idx1
        if cyc.e3[0]:
            key0 = cyc.e3[0][1] & KEY_MASK
            self.known[idx0] = not split or (cyc.e3[1] is not None and (cyc.e3[1][1] & KEY_MASK) == key0)
            self.keys[idx0] = key0
        if cyc.e3[1] and not split:
            self.known[idx1] = True
            self.keys[idx1] = cyc.e3[1][1] & KEY_MASK

        # Atomics pending ahead of some loads
        for tid in range(THREADS):
            if tid in self.atomic and rng.random() < 0.05:
                del self.atomic[tid]
            elif tid not in self.atomic and self.order[tid] and rng.random() < self.atomic_rate:
                self.atomic[tid] = (self.entries[rng.choice(self.order[tid])].rob - 1) & 0xFF
        cyc.atomic = dict(self.atomic)

        # Searches
        if rng.random() < self.event_rate:
            cyc.ldord = self.pick_line()
        if rng.random() < self.event_rate:
            cyc.write = (rng.choice(["drain", "amo"]), rng.randrange(THREADS), rng.choice(LINES))

        for idx, entry in self.entries.items():
            cyc.entries[idx] = (entry.tid, entry.rob, entry.seq, entry.exec, entry.lines, entry.split, entry.pred,
                                entry.open)
        self.live = (self.live - cyc.release) | cyc.alloc
        return cyc

    def drive(self, cyc):
        d = self.dut
        tids = [0] * LQ_DEPTH
        robs = [0] * LQ_DEPTH
        seqs = [-1] * LQ_DEPTH
        execs = [0] * LQ_DEPTH
        pa0 = [0] * LQ_DEPTH
        pa1 = [0] * LQ_DEPTH
        split = [0] * LQ_DEPTH
        pred = [0] * LQ_DEPTH
        opened = [0] * LQ_DEPTH
        for idx, (tid, rob, seq, ex, lines, sp, pr, op) in cyc.entries.items():
            tids[idx], robs[idx], seqs[idx] = tid, rob, seq
            execs[idx], split[idx], pred[idx], opened[idx] = int(ex), int(sp), int(pr), int(op)
            pa0[idx] = word_of(lines[0], self.rng.randrange(8))
            pa1[idx] = word_of(lines[1], self.rng.randrange(8))
        key = tuple(seqs)
        if key != self.mat_key:
            self.mat_key = key
            self.mat = 0
            for i in range(LQ_DEPTH):
                row = sum(1 << j for j in range(LQ_DEPTH) if seqs[j] < seqs[i])
                self.mat |= row << (i * LQ_DEPTH)
        older_mat = self.mat
        d.lq_alloc.value = pack([int(i in cyc.alloc) for i in range(LQ_DEPTH)], 1)
        # The LQ shows each release one cycle later
        d.lq_freed.value = pack([int(i in self.freed) for i in range(LQ_DEPTH)], 1)
        self.freed = set(cyc.release)
        d.s_ldcmt_valid.value = (1 << len(cyc.commits)) - 1
        d.s_ldcmt_lq_idx.value = pack(cyc.commits + [self.rng.randrange(LQ_DEPTH)] * (2 - len(cyc.commits)), IDX_W)
        d.tid_vec.value = pack(tids, 1)
        d.rob_vec.value = pack(robs, ROB_W)
        d.older_mat.value = older_mat
        d.exec_vec.value = pack(execs, 1)
        d.exec_pa0.value = pack(pa0, WORD_W)
        d.exec_pa1.value = pack(pa1, WORD_W)
        d.exec_split.value = pack(split, 1)
        d.pred_unread_vec.value = pack(pred, 1)
        d.pred_open_vec.value = pack(opened, 1)
        for name, stage in (("e2", cyc.e2), ("e3", cyc.e3)):
            getattr(d, f"stg_{name}_valid").value = pack([int(p is not None) for p in stage], 1)
            getattr(d, f"stg_{name}_lq_idx").value = pack([p[0] if p else 0 for p in stage], IDX_W)
            getattr(d, f"stg_{name}_pa").value = pack([word_of(p[1], 5) if p else 0 for p in stage], WORD_W)
        d.ldord_valid.value = int(cyc.ldord is not None)
        d.ldord_line.value = cyc.ldord or 0
        kind, tid, line = cyc.write or (None, 0, 0)
        d.dwr_valid.value = int(kind == "drain")
        d.dwr_tid.value = tid
        d.dwr_line.value = line if kind == "drain" else self.rng.choice(LINES)
        d.xwr_valid.value = int(kind == "amo")
        d.xwr_tid.value = tid
        d.xwr_line.value = line if kind == "amo" else self.rng.choice(LINES)
        d.sq_atomic_pending.value = pack([int(t in cyc.atomic) for t in range(MAX_THREADS)], 1)
        d.sq_atomic_rob.value = pack([cyc.atomic.get(t, 0) for t in range(MAX_THREADS)], ROB_W)

    # Model

    def searches_of(self, event):
        searches = []
        if event.ldord is not None:
            searches.append((event.ldord, set(range(THREADS))))
        if event.write is not None:
            searches.append((event.write[2], set(range(THREADS)) - {event.write[1]}))
        return searches

    def found(self, m, count=False):
        """Loads found by the search of cycle m, which ran on the events of m-1."""
        h = self.history
        event, search = h[m - 1], h[m]
        searches = self.searches_of(event)
        probes = [p for p in search.e2 + search.e3 + event.e3 if p is not None]
        found = set()
        for i in search.live:
            tid, _, _, ex, lines, split = search.entries[i][:6]
            for line, threads in searches:
                if tid not in threads:
                    continue
                if ex and (lines[0] == line or (split and lines[1] == line)):
                    found.add(i)
                if any(p == (i, line) for p in probes):
                    found.add(i)
                    if count:
                        self.stats["e2_hits"] += 1
        return found

    def waits(self, m, i, count=False):
        """An older load of the thread that counts as unread, or an older incomplete atomic."""
        search = self.history[m]
        ent = search.entries
        keys = {line & KEY_MASK for line, threads in self.searches_of(self.history[m - 1]) if threads}
        tid, rob = ent[i][0], ent[i][1]

        def near(j):
            return not search.known.get(j, False) or search.keys[j] in keys

        def unread(j, lines=True):
            return j in search.live and ((not ent[j][3] and (near(j) or not lines)) or ent[j][6])

        older = [j for j in search.live if ent[j][0] == tid and older_rob(ent[j][1], rob)]
        result = any(unread(j) for j in older)
        if tid in search.atomic and older_rob(search.atomic[tid], rob):
            result = True
        if count and not result and any(unread(j, lines=False) for j in older):
            self.stats["spared"] += 1
        return result

    def expected_discards(self, n):
        """Launches found by the search of cycle n-1 that had not matched, including loads released in
        that cycle, which tky_lq_pred drops with lq_freed."""
        if any(k not in self.history for k in (n - 2, n - 1)):
            return None
        search = self.history[n - 1]
        found = self.found(n - 1)
        return {i for i in found if search.entries[i][7]}

    def expected(self, n):
        """Candidates per thread in cycle n: the search ran in n-2 on the events of n-3."""
        h = self.history
        if any(k not in h for k in (n - 3, n - 2, n - 1, n)):
            return [None] * MAX_THREADS
        search, pick, out = h[n - 2], h[n - 1], h[n]
        if self.searches_of(h[n - 3]):
            self.stats["searches"] += 1
        hits = {i for i in self.found(n - 2, count=True)
                if i not in search.release and self.waits(n - 2, i, count=True)}
        pool = hits - pick.release
        result = []
        for tid in range(MAX_THREADS):
            mine = sorted((i for i in pool if pick.entries[i][0] == tid),
                          key=functools.cmp_to_key(
                              lambda a, b: -1 if older_rob(pick.entries[a][1], pick.entries[b][1]) else 1))
            picks = [i for i in mine if i not in out.commits]
            if picks and picks[0] != mine[0]:
                self.stats["fallbacks"] += 1
            # Count offers past the third oldest hit, which the commits of two cycles reach
            older = sorted((i for i in hits if pick.entries[i][0] == tid),
                           key=functools.cmp_to_key(
                               lambda a, b: -1 if older_rob(pick.entries[a][1], pick.entries[b][1]) else 1))
            if picks and older.index(picks[0]) >= 3:
                self.stats["deep"] += 1
            result.append(pick.entries[picks[0]][1] if picks else None)
        return result

    # Run

    async def step(self):
        d = self.dut
        await RisingEdge(d.clk)
        self.cycle += 1
        cyc = self.make_cycle()
        self.history[self.cycle] = cyc
        self.history.pop(self.cycle - 6, None)
        self.drive(cyc)
        await ReadOnly()
        valid = int(d.ldld_cand_valid.value)
        robs = int(d.ldld_cand_rob.value)
        expect = self.expected(self.cycle)
        for tid in range(MAX_THREADS):
            seen = (robs >> (tid * ROB_W)) & 0xFF if (valid >> tid) & 1 else None
            assert seen == expect[tid], (f"{self.name} cycle {self.cycle} thread {tid}: candidate "
                                         f"{seen if seen is None else hex(seen)}, model "
                                         f"{expect[tid] if expect[tid] is None else hex(expect[tid])}")
            if seen is not None:
                self.stats["candidates"] += 1
                self.stats[f"cand_t{tid}"] += 1
        discards = self.expected_discards(self.cycle)
        seen_vec = int(d.discard_vec.value)
        if discards is not None:
            seen_set = {i for i in range(LQ_DEPTH) if (seen_vec >> i) & 1}
            assert seen_set == discards, (f"{self.name} cycle {self.cycle}: discarded {sorted(seen_set)}, model "
                                          f"{sorted(discards)}")
            self.stats["discards"] += len(discards)
            for i in discards:
                if not self.waits(self.cycle - 1, i):
                    self.stats["lone_discards"] += 1
        self.stats["checked"] += 1


async def start(dut, seed, name, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, seed, name, **kwargs)
    bench.drive(Cycle())
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


async def run(bench, cycles):
    for index in range(cycles):
        await bench.step()
        if index % 2000 == 1999:
            bench.dut._log.info(f"{bench.name}: {index + 1} cycles, {bench.stats}")
    bench.dut._log.info(f"{bench.name}: done, {bench.stats}")


@cocotb.test()
async def random_searches(dut):
    """Snoops, evictions, drains and AMO writes against loads of both threads."""
    bench = await start(dut, 4101, "random_searches")
    await run(bench, 6000)
    assert bench.stats["candidates"] > 200, f"too few candidates: {bench.stats}"
    for tid in range(THREADS):
        assert bench.stats[f"cand_t{tid}"] > 50, f"too few candidates of thread {tid}: {bench.stats}"


@cocotb.test()
async def predicted_and_atomic_waits(dut):
    """Older loads launched on a predicted address and older atomics count as unread."""
    bench = await start(dut, 4102, "predicted_and_atomic_waits", exec_rate=0.2, pred_rate=0.3,
                        atomic_rate=0.05)
    await run(bench, 4000)
    assert bench.stats["candidates"] > 100, f"too few candidates: {bench.stats}"


@cocotb.test()
async def commit_race(dut):
    """Fast in-order commits and atomics make the oldest picks leave in the cycle they are offered."""
    bench = await start(dut, 4103, "commit_race", exec_rate=0.5, commit_rate=0.9, event_rate=0.6,
                        atomic_rate=0.05)
    await run(bench, 4000)
    assert bench.stats["candidates"] > 100, f"too few candidates: {bench.stats}"
    assert bench.stats["fallbacks"] > 5, f"too few offers past a committing pick: {bench.stats}"


@cocotb.test()
async def commit_burst(dut):
    """Loads commit in the cycle their record first shows, so up to four picks leave before the offer."""
    bench = await start(dut, 4106, "commit_burst", exec_rate=0.3, commit_rate=1.0, event_rate=0.9, flush_rate=0.002,
                        hot_rate=0.9)
    await run(bench, 4000)
    assert bench.stats["candidates"] > 100, f"too few candidates: {bench.stats}"
    assert bench.stats["deep"] > 0, f"no offer past the third oldest hit: {bench.stats}"


@cocotb.test()
async def other_line_loads(dut):
    """An older unread load known to be on another line does not make a found load replay."""
    bench = await start(dut, 4104, "other_line_loads", exec_rate=0.05, stage_rate=0.8)
    await run(bench, 4000)
    assert bench.stats["spared"] > 100, f"too few found loads behind loads on other lines: {bench.stats}"
    assert bench.stats["candidates"] > 100, f"too few candidates: {bench.stats}"


@cocotb.test()
async def discarded_launches(dut):
    """A found launch that has not matched is discarded, also when nothing older is unread."""
    bench = await start(dut, 4105, "discarded_launches", exec_rate=0.2, pred_rate=0.4, open_rate=0.7)
    await run(bench, 4000)
    assert bench.stats["discards"] > 100, f"too few discards: {bench.stats}"
    assert bench.stats["lone_discards"] > 20, f"too few discards with nothing older unread: {bench.stats}"
