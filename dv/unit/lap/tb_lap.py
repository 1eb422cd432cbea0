"""Load-address predictor unit tests against the cycle model."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "models"))

from tky_lap_model import MASK64, LapModel  # noqa: E402

LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
THREADS = 2
IDX_W = 6
ROB_W = 8
PC_W = 64
VA_W = 64


def pack(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (k * width)
    return word


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class AddressStream:
    """Addresses of one static load in program order: runs of constant stride."""

    def __init__(self, rng, base, stride, change_rate):
        self.rng = rng
        self.change_rate = change_rate
        self.values = [base]
        self.strides = [stride]

    def address(self, seq):
        while len(self.values) <= seq:
            stride = self.strides[-1]
            if self.rng.random() < self.change_rate:
                stride = self.rng.choice([0, 8, -8, 16, 24, 4096, 0x12340, -64])
            self.strides.append(stride)
            self.values.append((self.values[-1] + stride) & MASK64)
        return self.values[seq]


class Load:
    def __init__(self, tid, rob, pc, idx, seq, addr, order):
        self.tid = tid
        self.order = order
        self.rob = rob
        self.pc = pc
        self.idx = idx
        self.seq = seq
        self.addr = addr
        self.predicted = None


class Core:
    """Dispatches, commits and flushes loads in program order per thread."""

    def __init__(self, rng, pcs, streams, max_flight):
        self.rng = rng
        self.pcs = pcs
        self.streams = streams
        self.max_flight = max_flight
        self.free = list(range(LQ_DEPTH))
        self.cooling = []
        self.flight = [[] for _ in range(THREADS)]
        self.next_rob = [0] * THREADS
        self.next_seq = {(tid, pc): 0 for tid in range(THREADS) for pc in pcs[tid]}
        self.pc_cursor = [0] * THREADS
        self.next_order = [0] * THREADS

    def pick_dispatch(self, threads_allowed, count):
        loads = []
        for _ in range(count):
            if not self.free:
                break
            tid = self.rng.choice(threads_allowed)
            if len(self.flight[tid]) >= self.max_flight:
                continue
            pcs = self.pcs[tid]
            pc = pcs[self.pc_cursor[tid] % len(pcs)]
            self.pc_cursor[tid] += 1
            idx = self.free.pop(self.rng.randrange(len(self.free)))
            seq = self.next_seq[(tid, pc)]
            self.next_seq[(tid, pc)] = seq + 1
            rob = self.next_rob[tid]
            self.next_rob[tid] = (rob + 1 + self.rng.choice([0, 0, 1])) & 0xFF
            load = Load(tid, rob, pc, idx, seq, self.streams[(tid, pc)].address(seq), self.next_order[tid])
            self.next_order[tid] += 1
            self.flight[tid].append(load)
            loads.append(load)
        return loads

    def pick_commits(self, count):
        done = []
        tids = list(range(THREADS))
        self.rng.shuffle(tids)
        for tid in tids:
            while len(done) < count and self.flight[tid] and self.rng.random() < 0.7:
                done.append(self.flight[tid].pop(0))
        return done

    def flush(self, tid, position):
        removed = self.flight[tid][position:]
        del self.flight[tid][position:]
        first_seq = {}
        for load in removed:
            first_seq.setdefault(load.pc, load.seq)
        for pc, seq in first_seq.items():
            self.next_seq[(tid, pc)] = seq
        if removed:
            self.next_rob[tid] = removed[0].rob
            self.next_order[tid] = removed[0].order
            self.pc_cursor[tid] = self.pcs[tid].index(removed[0].pc)
        return removed

    def release(self, loads):
        self.cooling.append([load.idx for load in loads])

    def tick(self):
        if len(self.cooling) > 1:
            self.free += self.cooling.pop(0)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = LapModel(THREADS)
        self.ctx_slot = [0, 0]
        self.ctx_ready = [True, True]
        self.looking = []
        self.last_pend = (0, [0, 0])
        self.cycle = 0
        self.trn_va = 0
        self.stats = dict(predicted=0, tracked=0, checked=0, right=0, wrong=0, pend_bypass=0,
                          done_bypass=0, steps=0, recounts=0)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def drive_idle(self):
        dut = self.dut
        dut.s_disp_ld_valid.value = 0
        dut.s_disp_ld_tid.value = 0
        dut.s_disp_ld_rob.value = 0
        dut.s_disp_ld_pc.value = 0
        dut.disp_ld_lq_idx.value = 0
        dut.s_ldis_valid.value = 0
        dut.s_ldis_lq_idx.value = 0
        dut.ctx_slot.value = 0
        dut.ctx_ready.value = 3
        dut.pflush_valid.value = 0
        dut.pflush_tid.value = 0
        dut.pflush_slot.value = 0
        dut.s_ldcmt_valid.value = 0
        dut.s_ldcmt_lq_idx.value = 0
        dut.trn_va.value = 0
        dut.s_flush_valid.value = 0
        dut.s_flush_rob.value = 0
        dut.mis_valid.value = 0
        dut.mis_lq_idx.value = 0

    async def cycle_step(self, disp, commits, flush, mismatches, pflush, issues=(), flush_order=None):
        """Drive one cycle, step the model and check the lookups that reach the outputs after it.

        flush: per thread (valid, rob); flush_order: per thread the program-order number of the first
        removed load, which the model uses instead of the ROB index."""
        dut = self.dut
        disp_t = [(True, l.tid, l.rob, l.pc, l.idx) for l in disp]
        while len(disp_t) < 2:
            disp_t.append((False, 0, 0, 0, 0))
        cmt_t = [(True, l.idx, l.addr) for l in commits]
        while len(cmt_t) < 2:
            cmt_t.append((False, 0, 0))
        mis_t = list(mismatches) + [(False, 0)] * (2 - len(mismatches))
        issue_t = list(issues) + [0] * (2 - len(issues))
        dut.s_disp_ld_valid.value = pack([d[0] for d in disp_t], 1)
        dut.s_disp_ld_tid.value = pack([d[1] for d in disp_t], 1)
        dut.s_disp_ld_rob.value = pack([d[2] for d in disp_t], ROB_W)
        dut.s_disp_ld_pc.value = pack([d[3] for d in disp_t], PC_W)
        dut.disp_ld_lq_idx.value = pack([d[4] for d in disp_t], IDX_W)
        dut.s_ldis_valid.value = (1 << len(issues)) - 1
        dut.s_ldis_lq_idx.value = pack(issue_t, IDX_W)
        dut.ctx_slot.value = pack(self.ctx_slot, 2)
        dut.ctx_ready.value = pack([int(r) for r in self.ctx_ready], 1)
        dut.pflush_valid.value = int(pflush[0])
        dut.pflush_tid.value = pflush[1]
        dut.pflush_slot.value = pflush[2]
        dut.s_ldcmt_valid.value = pack([c[0] for c in cmt_t], 1)
        dut.s_ldcmt_lq_idx.value = pack([c[1] for c in cmt_t], IDX_W)
        # The LQ gives the committed address one cycle after the commit
        dut.trn_va.value = self.trn_va
        self.trn_va = pack([c[2] for c in cmt_t], VA_W)
        dut.s_flush_valid.value = pack([f[0] for f in flush], 1)
        dut.s_flush_rob.value = pack([f[1] for f in flush], ROB_W)
        dut.mis_valid.value = pack([m[0] for m in mis_t], 1)
        dut.mis_lq_idx.value = pack([m[1] for m in mis_t], IDX_W)
        flushes = [(tid, flush_order[tid]) for tid in range(THREADS) if flush[tid][0]]
        outputs = self.model.step(
            self.cycle,
            dispatches=[(l.idx, l.tid, l.order, l.pc, 8, self.ctx_slot[l.tid]) for l in disp],
            commits=[(l.idx, l.addr) for l in commits],
            issues=[(idx, 0) for idx in issues],
            flushes=flushes,
            partition_flushes=[(pflush[1], pflush[2])] if pflush[0] else [],
            mismatches=[idx for valid, idx in mismatches if valid],
            ctx_ready=list(self.ctx_ready))
        looked, self.looking = self.looking, list(disp)
        self.watch_table()
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.check(outputs, looked)
        await Timer(100, unit="ps")
        self.cycle += 1

    def watch_table(self):
        """Count dispatch reads served by the write buffer, which only a correct bypass predicts right."""
        table = self.dut.u_lookup.u_table
        if not int(self.dut.u_lookup.look_valid_reg.value) & 1:
            self.last_pend = (int(table.pend_valid_reg.value),
                              [int(table.pend_entry_reg[s].value) for s in range(2)])
            return
        entry = int(self.dut.u_lookup.look_entry_reg[0].value)
        pend = int(table.pend_valid_reg.value)
        pend_entries = [int(table.pend_entry_reg[s].value) for s in range(2)]
        done, done_entries = self.last_pend
        self.last_pend = (pend, pend_entries)
        for s in range(2):
            if (pend >> s) & 1 and pend_entries[s] == entry:
                self.stats["pend_bypass"] += 1
            if (done >> s) & 1 and done_entries[s] == entry:
                self.stats["done_bypass"] += 1
        if int(self.dut.u_lookup.look_step_reg.value):
            self.stats["steps"] += 1
        if int(self.dut.pick_valid.value):
            self.stats["recounts"] += 1

    def check(self, outputs, looked):
        dut = self.dut
        valid = int(dut.lap_ld_valid.value)
        launch = int(dut.lap_ld_launch.value)
        idx = int(dut.lap_ld_lq_idx.value)
        va = int(dut.lap_ld_va.value)
        for k, (counted, pred, lq, want_va) in enumerate(outputs):
            got_valid = (valid >> k) & 1
            got_launch = (launch >> k) & 1
            assert got_valid == int(counted), (
                f"cycle {self.cycle} slot {k}: counted {got_valid}, model {int(counted)}")
            assert got_launch == int(pred), (
                f"cycle {self.cycle} slot {k}: predicted {got_launch}, model {int(pred)}")
            if counted:
                assert field(idx, k, IDX_W) == lq, f"cycle {self.cycle} slot {k}: LQ index"
                assert field(va, k, VA_W) == want_va, (
                    f"cycle {self.cycle} slot {k}: address {field(va, k, VA_W):#x}, "
                    f"model {want_va:#x}")
                self.stats["tracked"] += 1
            if pred:
                self.stats["predicted"] += 1
                load = looked[k]
                load.predicted = want_va
                self.stats["checked"] += 1
                if want_va == load.addr:
                    self.stats["right"] += 1
                else:
                    self.stats["wrong"] += 1


async def run_random(dut, seed, cycles, max_flight, change_rate, flush_rate, pflush_rate,
                     mismatch_rate, slot_rate, issue_rate=0.1):
    bench = Bench(dut, seed)
    rng = bench.rng
    await bench.reset()
    pcs = [[0x1000 + 0x40 * t + 2 * rng.randrange(0, 400) for _ in range(5)] for t in range(THREADS)]
    for t in range(THREADS):
        pcs[t].append(pcs[t][0] ^ 0x10)
        pcs[t].append(pcs[t][1] + 0x1000)
    streams = {}
    for t in range(THREADS):
        for pc in pcs[t]:
            streams[(t, pc)] = AddressStream(rng, rng.randrange(1 << 40) & ~7, rng.choice([0, 8, 16, -8]),
                                             change_rate)
    core = Core(rng, pcs, streams, max_flight)
    live = {}
    for n in range(cycles):
        core.tick()
        flush = [(False, 0), (False, 0)]
        flush_order = [0, 0]
        flushed_tids = []
        if rng.random() < flush_rate:
            tid = rng.randrange(THREADS)
            if core.flight[tid]:
                position = rng.randrange(len(core.flight[tid]))
                rob = core.flight[tid][position].rob
                flush_order[tid] = core.flight[tid][position].order
                removed = core.flush(tid, position)
                for load in removed:
                    live.pop(load.idx, None)
                core.release(removed)
                flush[tid] = (True, rob)
                flushed_tids.append(tid)
        commits = core.pick_commits(rng.choice([0, 1, 2, 2]))
        for load in commits:
            live.pop(load.idx, None)
        core.release(commits)
        allowed = [t for t in range(THREADS) if t not in flushed_tids]
        disp = core.pick_dispatch(allowed, rng.choice([0, 1, 2, 2])) if allowed else []
        mismatches = []
        if live and rng.random() < mismatch_rate:
            mismatches.append((True, rng.choice(list(live))))

        # Issue some loads right after their dispatch, which withdraws their prediction
        issues = []
        candidates = list(live) + [load.idx for load in disp]
        while candidates and len(issues) < 2 and rng.random() < issue_rate:
            issues.append(candidates.pop(rng.randrange(len(candidates))))
        pflush = (False, 0, 0)
        if rng.random() < pflush_rate:
            pflush = (True, rng.randrange(THREADS), rng.randrange(4))
        if rng.random() < slot_rate:
            bench.ctx_slot[rng.randrange(THREADS)] = rng.randrange(4)
        for t in range(THREADS):
            bench.ctx_ready[t] = rng.random() >= slot_rate * 20
        await bench.cycle_step(disp, commits, flush, mismatches, pflush, issues, flush_order)
        for load in disp:
            live[load.idx] = load
        if n % 5000 == 0:
            dut._log.info(f"cycle {n}: {bench.stats}")
    dut._log.info(f"done: {bench.stats}")
    return bench


@cocotb.test()
async def test_random_against_model(dut):
    """Random dispatch, commit, flush, mismatch and context traffic against the model."""
    bench = await run_random(dut, seed=11, cycles=20000, max_flight=24, change_rate=0.02,
                             flush_rate=0.02, pflush_rate=0.002, mismatch_rate=0.05,
                             slot_rate=0.001)
    assert bench.stats["predicted"] > 500, f"too few predictions to mean anything: {bench.stats}"


@cocotb.test()
async def test_deep_loops_against_model(dut):
    """Many instances in flight with rare stride changes and frequent flushes."""
    bench = await run_random(dut, seed=12, cycles=20000, max_flight=48, change_rate=0.003,
                             flush_rate=0.01, pflush_rate=0.0, mismatch_rate=0.0,
                             slot_rate=0.0)
    stats = bench.stats
    assert stats["predicted"] > 2000, f"too few predictions: {stats}"
    assert stats["right"] >= 0.9 * stats["checked"], f"predicted addresses mostly wrong: {stats}"


def check_extras(bench, *names):
    """Fail when a path the test is meant to reach was never taken."""
    for name in names:
        assert bench.stats[name] > 0, f"no {name.replace('_', ' ')} seen: {bench.stats}"


@cocotb.test()
async def test_same_pc_pairs_and_flush(dut):
    """One strided load dispatched twice per cycle, back to back, with up to 40 instances in flight
    and flushes that leave survivors: every prediction must equal the load's real address, the thread
    must predict nothing until its recount is done, and it must predict again afterwards."""
    bench = Bench(dut, 13)
    await bench.reset()
    pc = 0x2468
    rng = bench.rng
    streams = {(0, pc): AddressStream(rng, 0x40_0000_1000, 24, 0.0),
               (1, 0x9990): AddressStream(rng, 0, 8, 0.0)}
    depth = min(40, LQ_DEPTH - 4)
    core = Core(rng, [[pc], [0x9990]], streams, depth)
    flush_cycles = (600, 750, 751, 900)
    after_flush = {}
    for n in range(1300):
        core.tick()
        flush = [(False, 0), (False, 0)]
        flush_order = [0, 0]
        if n in flush_cycles and len(core.flight[0]) > 12:
            position = len(core.flight[0]) - rng.randrange(4, 12)
            flush[0] = (True, core.flight[0][position].rob)
            flush_order[0] = core.flight[0][position].order
            core.release(core.flush(0, position))
        commits = []
        if len(core.flight[0]) >= depth or not core.free:
            commits = [core.flight[0].pop(0) for _ in range(min(2, len(core.flight[0])))]
            core.release(commits)

        # Dispatch again in the cycle after a flush, so the first pairs meet the recount
        disp = [] if flush[0][0] else core.pick_dispatch([0], 2)
        repairing = int(dut.repairing.value) & 1
        await bench.cycle_step(disp, commits, flush, [], (False, 0, 0), flush_order=flush_order)
        if flush[0][0]:
            after_flush[n] = []
        for start, loads in after_flush.items():
            if n > start and not repairing:
                loads.extend(disp)
    stats = bench.stats
    dut._log.info(f"stats {stats}")
    assert stats["predicted"] > 1000, f"the loop never reached a steady prediction: {stats}"
    assert stats["wrong"] == 0, f"wrong predicted addresses: {stats}"
    check_extras(bench, "pend_bypass", "done_bypass", "steps", "recounts")
    assert after_flush, "no flush was applied"
    for start, loads in after_flush.items():
        assert any(load.predicted == load.addr for load in loads), (
            f"no load dispatched after the recount of the flush in cycle {start} was predicted")


@cocotb.test()
async def test_partitions(dut):
    """One PC trained with different strides by both threads and by two context slots of thread 0:
    no partition disturbs another, so the first context predicts again at once when it returns."""
    bench = Bench(dut, 14)
    await bench.reset()
    pc = 0x3A30
    rng = bench.rng
    victim = AddressStream(rng, 0x10_0000_0000, 8, 0.0)
    other = AddressStream(rng, 0x20_0000_0000, 24, 0.0)
    streams = {(0, pc): victim, (1, pc): AddressStream(rng, 0x30_0000_0000, -16, 0.0)}
    core = Core(rng, [[pc], [pc]], streams, 16)
    returned = []

    async def phase(cycles, slot, stream, keep=None):
        bench.ctx_slot[0] = slot
        core.streams[(0, pc)] = stream
        for _ in range(cycles):
            core.tick()
            commits = core.pick_commits(2) if len(core.flight[0]) + len(core.flight[1]) > 12 else []
            core.release(commits)
            disp = core.pick_dispatch([0, 1], 2)
            await bench.cycle_step(disp, commits, [(False, 0), (False, 0)], [], (False, 0, 0),
                                   flush_order=[0, 0])
            if keep is not None:
                keep.extend(load for load in disp if load.tid == 0)

        # Drain thread 0 before its context changes
        while core.flight[0]:
            core.tick()
            commits = [core.flight[0].pop(0)]
            core.release(commits)
            await bench.cycle_step([], commits, [(False, 0), (False, 0)], [], (False, 0, 0),
                                   flush_order=[0, 0])

    await phase(300, 0, victim)
    victim_seq = core.next_seq[(0, pc)]
    core.next_seq[(0, pc)] = 0
    await phase(300, 1, other)
    core.next_seq[(0, pc)] = victim_seq
    await phase(40, 0, victim, returned)
    stats = bench.stats
    dut._log.info(f"stats {stats}")
    assert stats["wrong"] == 0, f"wrong predicted addresses: {stats}"
    assert returned and returned[0].predicted == returned[0].addr, (
        "the first context did not predict at once when it returned to its slot")
