"""Load-address predictor unit tests against the cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from lap_model import MASK64, LapModel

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
    def __init__(self, tid, rob, pc, idx, seq, addr):
        self.tid = tid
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
        self.next_seq = {pc: 0 for tid in range(THREADS) for pc in pcs[tid]}
        self.pc_cursor = [0] * THREADS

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
            seq = self.next_seq[(pc)]
            self.next_seq[pc] = seq + 1
            rob = self.next_rob[tid]
            self.next_rob[tid] = (rob + 1 + self.rng.choice([0, 0, 1])) & 0xFF
            load = Load(tid, rob, pc, idx, seq, self.streams[pc].address(seq))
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
            self.next_seq[pc] = seq
        if removed:
            self.next_rob[tid] = removed[0].rob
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
        self.model = LapModel(LQ_DEPTH)
        self.ctx_slot = [0, 0]
        self.ctx_ready = [True, True]
        self.expected = None
        self.cycle = 0
        self.stats = dict(predicted=0, tracked=0, checked=0, right=0, wrong=0)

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
        dut.ctx_slot.value = 0
        dut.ctx_ready.value = 3
        dut.pflush_valid.value = 0
        dut.pflush_tid.value = 0
        dut.pflush_slot.value = 0
        dut.s_ldcmt_valid.value = 0
        dut.s_ldcmt_lq_idx.value = 0
        dut.cmt_va.value = 0
        dut.s_flush_valid.value = 0
        dut.s_flush_rob.value = 0
        dut.mis_valid.value = 0
        dut.mis_lq_idx.value = 0

    async def cycle_step(self, disp, commits, flush, mismatches, pflush):
        """Drive one cycle, step the model and check the previous cycle's outputs."""
        dut = self.dut
        disp_t = [(True, l.tid, l.rob, l.pc, l.idx) for l in disp]
        while len(disp_t) < 2:
            disp_t.append((False, 0, 0, 0, 0))
        cmt_t = [(True, l.idx, l.addr) for l in commits]
        while len(cmt_t) < 2:
            cmt_t.append((False, 0, 0))
        mis_t = list(mismatches) + [(False, 0)] * (2 - len(mismatches))
        dut.s_disp_ld_valid.value = pack([d[0] for d in disp_t], 1)
        dut.s_disp_ld_tid.value = pack([d[1] for d in disp_t], 1)
        dut.s_disp_ld_rob.value = pack([d[2] for d in disp_t], ROB_W)
        dut.s_disp_ld_pc.value = pack([d[3] for d in disp_t], PC_W)
        dut.disp_ld_lq_idx.value = pack([d[4] for d in disp_t], IDX_W)
        dut.ctx_slot.value = pack(self.ctx_slot, 2)
        dut.ctx_ready.value = pack([int(r) for r in self.ctx_ready], 1)
        dut.pflush_valid.value = int(pflush[0])
        dut.pflush_tid.value = pflush[1]
        dut.pflush_slot.value = pflush[2]
        dut.s_ldcmt_valid.value = pack([c[0] for c in cmt_t], 1)
        dut.s_ldcmt_lq_idx.value = pack([c[1] for c in cmt_t], IDX_W)
        dut.cmt_va.value = pack([c[2] for c in cmt_t], VA_W)
        dut.s_flush_valid.value = pack([f[0] for f in flush], 1)
        dut.s_flush_rob.value = pack([f[1] for f in flush], ROB_W)
        dut.mis_valid.value = pack([m[0] for m in mis_t], 1)
        dut.mis_lq_idx.value = pack([m[1] for m in mis_t], IDX_W)
        outputs = self.model.step(disp_t, self.ctx_slot, pflush, cmt_t, flush, mis_t, self.ctx_ready)
        await RisingEdge(dut.clk)
        await ReadOnly()
        if os.environ.get("TB_LAP_DEBUG"):
            self.compare_state()
        self.check(outputs, disp)
        await Timer(100, unit="ps")
        self.cycle += 1

    def compare_state(self):
        dut = self.dut
        for n, e in enumerate(self.model.entries):
            got = (int(dut.valid_reg.value) >> n) & 1
            assert got == int(e.valid), f"cycle {self.cycle} entry {n} valid"
            if not e.valid:
                continue
            pairs = dict(spec=(int(dut.spec_reg[n].value), e.spec),
                         state=(int(dut.state_reg[n].value), e.state),
                         synced=((int(dut.synced_reg.value) >> n) & 1, int(e.synced)),
                         pending=((int(dut.pending_reg.value) >> n) & 1, int(e.pending)),
                         young=((int(dut.young_valid_reg.value) >> n) & 1, int(e.young is not None)))
            for name, (got, want) in pairs.items():
                assert got == want, f"cycle {self.cycle} entry {n} {name}: rtl {got:#x} model {want:#x}"
        for i, r in enumerate(self.model.records):
            got = (int(dut.track_reg.value) >> i) & 1
            assert got == int(r.track and r.live), f"cycle {self.cycle} record {i} track"
            got = (int(dut.mark_reg.value) >> i) & 1
            assert got == int(r.marked and r.live), f"cycle {self.cycle} record {i} mark"

    def check(self, outputs, disp):
        dut = self.dut
        valid = int(dut.lap_ld_valid.value)
        launch = int(dut.lap_ld_launch.value)
        idx = int(dut.lap_ld_lq_idx.value)
        va = int(dut.lap_ld_va.value)
        evt = int(dut.evt_pred_valid.value)
        for k, (track, pred, lq, want_va) in enumerate(outputs):
            got_valid = (valid >> k) & 1
            got_launch = (launch >> k) & 1
            assert got_valid == int(track), (
                f"cycle {self.cycle} slot {k}: tracked {got_valid}, model {int(track)}")
            assert got_launch == int(pred), (
                f"cycle {self.cycle} slot {k}: predicted {got_launch}, model {int(pred)}")
            assert ((evt >> k) & 1) == int(pred), f"cycle {self.cycle} slot {k}: event mismatch"
            if track:
                assert field(idx, k, IDX_W) == lq, f"cycle {self.cycle} slot {k}: LQ index"
                assert field(va, k, VA_W) == want_va, (
                    f"cycle {self.cycle} slot {k}: address {field(va, k, VA_W):#x}, "
                    f"model {want_va:#x}")
                self.stats["tracked"] += 1
            if pred:
                self.stats["predicted"] += 1
                load = disp[k]
                load.predicted = want_va
                self.stats["checked"] += 1
                if want_va == load.addr:
                    self.stats["right"] += 1
                else:
                    self.stats["wrong"] += 1


async def run_random(dut, seed, cycles, max_flight, change_rate, flush_rate, pflush_rate,
                     mismatch_rate, slot_rate):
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
            streams[pc] = AddressStream(rng, rng.randrange(1 << 40) & ~7, rng.choice([0, 8, 16, -8]),
                                        change_rate)
    core = Core(rng, pcs, streams, max_flight)
    live = {}
    for n in range(cycles):
        core.tick()
        flush = [(False, 0), (False, 0)]
        flushed_tids = []
        if rng.random() < flush_rate:
            tid = rng.randrange(THREADS)
            if core.flight[tid]:
                position = rng.randrange(len(core.flight[tid]))
                rob = core.flight[tid][position].rob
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
        pflush = (False, 0, 0)
        if rng.random() < pflush_rate:
            pflush = (True, rng.randrange(THREADS), rng.randrange(4))
        if rng.random() < slot_rate:
            bench.ctx_slot[rng.randrange(THREADS)] = rng.randrange(4)
        for t in range(THREADS):
            bench.ctx_ready[t] = rng.random() >= slot_rate * 20
        await bench.cycle_step(disp, commits, flush, mismatches, pflush)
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


@cocotb.test()
async def test_many_in_flight_and_flush(dut):
    """One strided load with up to 40 instances in flight: every prediction after warm-up and
    after a flush must equal the load's real address."""
    bench = Bench(dut, 13)
    await bench.reset()
    pc = 0x2468
    stride = 24
    base = 0x40_0000_1000
    rng = bench.rng
    streams = {pc: AddressStream(rng, base, stride, 0.0)}
    depth = min(40, LQ_DEPTH - 4)
    core = Core(rng, [[pc], [0x9990]], streams, depth)
    streams[0x9990] = AddressStream(rng, 0, 8, 0.0)
    refetch_gap = 3
    first_after_flush = None
    for n in range(1200):
        core.tick()
        flush = [(False, 0), (False, 0)]
        if n == 600:
            position = len(core.flight[0]) - 10
            flush[0] = (True, core.flight[0][position].rob)
            core.release(core.flush(0, position))
        commits = []
        if len(core.flight[0]) >= depth:
            commits = [core.flight[0].pop(0) for _ in range(2)]
            core.release(commits)
        gap = 600 <= n <= 600 + refetch_gap
        disp = [] if gap else core.pick_dispatch([0], 2)
        await bench.cycle_step(disp, commits, flush, [], (False, 0, 0))
        if n > 600 + refetch_gap and first_after_flush is None and disp:
            first_after_flush = disp[0]
    stats = bench.stats
    dut._log.info(f"stats {stats}")
    assert stats["predicted"] > 1000, f"the loop never reached a steady prediction: {stats}"
    assert stats["wrong"] == 0, f"wrong predicted addresses: {stats}"
    assert first_after_flush.predicted == first_after_flush.addr, (
        "the first load dispatched after the flush was not predicted from the survivors")
