"""Predicted launch and verification unit tests against the cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from lq_pred_model import ARMED, FILL, NONE, PARK_MISS, STATE_NAMES, Inputs, LqPredModel

LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
IDX_W = 6
ROB_W = 8
VA_W = 64
SIZE_W = 2
PARK_W = 4
WAIT_W = 6
MSHR_COUNT = 16
PIPE_DEPTH = 3
OTHER_CAUSES = [2, 5, 7, 8, 14]


def pack(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (k * width)
    return word


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def bits(values):
    return sum(1 << i for i in values)


class Bench:
    def __init__(self, dut, seed, name, issue_rate=0.05, take_rate=0.6, sent_rate=0.6, miss_rate=0.7,
                 fill_rate=0.15, discard_rate=0.01, blocked_rate=0.1, mismatch_rate=0.15, release_rate=0.01,
                 dispatch_rate=0.5, cross_rate=0.05, dispatch_issue_rate=0.1):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.model = LqPredModel(LQ_DEPTH)
        self.issue_rate = issue_rate
        self.take_rate = take_rate
        self.sent_rate = sent_rate
        self.miss_rate = miss_rate
        self.fill_rate = fill_rate
        self.discard_rate = discard_rate
        self.blocked_rate = blocked_rate
        self.mismatch_rate = mismatch_rate
        self.release_rate = release_rate
        self.dispatch_rate = dispatch_rate
        self.cross_rate = cross_rate
        self.dispatch_issue_rate = dispatch_issue_rate
        self.live = set()
        self.leaving = set()        # committed or flushed, shown on lq_freed in the next cycle
        self.waiting_pred = {}      # idx -> cycles until the prediction
        self.issued = set()
        self.pipe = []              # (cycle of E3, port, idx)
        self.blocked = set()
        self.rob = [self.rng.randrange(256), self.rng.randrange(256)]
        self.cycle = 0
        self.last_rec = []
        self.trace = {}
        self.model_offer_taken = [None, None]
        self.stats = dict(launches=0, relaunches=0, done=0, reruns=0, replays=0, mismatches=0, fills=0,
                          verify_issues=0, withdrawn_fills=0, kept_offers=0, flushed=0, reused=0,
                          dispatch_issues=0)

    def make_inputs(self):
        rng = self.rng
        m = self.model
        inp = Inputs(LQ_DEPTH)

        # Show the entries committed or flushed in the cycle before as freed, then commit some live
        # entries and flush a thread from one of them
        inp.release = set(self.leaving)
        staying = [i for i in self.live if i not in inp.release]
        commits = {idx for idx in staying if rng.random() < self.release_rate and
                   m.e[idx].state == NONE and not m.e[idx].verify}
        flushed = set()
        if staying and rng.random() < self.release_rate * 4:
            first = rng.choice(staying)
            inp.flush = (m.e[first].tid, m.e[first].rob)
            flushed = {i for i in staying if m.flushed(i, inp)}
        self.leaving = commits | flushed
        self.stats["flushed"] += len(flushed)

        # Dispatch into free entries, including those shown freed in this cycle
        free = [i for i in range(LQ_DEPTH) if i not in self.live or i in inp.release]
        self.stats["reused"] += sum(1 for i in free if i in inp.release)
        rng.shuffle(free)
        for _ in range(2):
            if free and rng.random() < self.dispatch_rate:
                idx = free.pop()
                tid = rng.randrange(2)
                self.rob[tid] = (self.rob[tid] + 1) & 0xFF
                inp.disp.append((idx, tid, self.rob[tid], rng.choice([0, 1, 2, 3, 3, 3]), rng.randrange(2)))

        # Predictions one or two cycles after dispatch
        for idx in list(self.waiting_pred):
            self.waiting_pred[idx] -= 1
            if self.waiting_pred[idx] == 0:
                del self.waiting_pred[idx]
                if idx in inp.release or len(inp.lap) == 2:
                    continue
                va = rng.randrange(1 << 40) & ~7
                if rng.random() < self.cross_rate:
                    va |= 7
                inp.lap.append((idx, rng.random() < 0.85, va))

        # The issue rule only ever lets a load go: a load is held or not from the cycle after its
        # dispatch, and a held load is let go later
        for idx in list(self.blocked):
            if rng.random() < self.blocked_rate:
                self.blocked.discard(idx)
        inp.blocked = set(self.blocked)
        for idx, *_ in inp.disp:
            if rng.random() < 0.5:
                self.blocked.add(idx)
            else:
                self.blocked.discard(idx)

        # Issue live loads once, matching the prediction most of the time
        ports = [0, 1]
        rng.shuffle(ports)
        candidates = [i for i in self.live if i not in self.issued and i not in inp.release and
                      i not in self.leaving]
        rng.shuffle(candidates)
        for port in ports:
            if candidates and rng.random() < self.issue_rate:
                idx = candidates.pop()
                va = m.e[idx].va
                if rng.random() < self.mismatch_rate:
                    va ^= 8 << rng.randrange(20)
                inp.rec.append((port, idx, va))

        # Issue some loads in their dispatch cycle, before their prediction arrives
        used = {port for port, _, _ in inp.rec}
        for port in [p for p in ports if p not in used]:
            fresh = [x[0] for x in inp.disp if x[0] not in {idx for _, idx, _ in inp.rec}]
            if fresh and rng.random() < self.dispatch_issue_rate:
                inp.rec.append((port, rng.choice(fresh), rng.randrange(1 << 40) & ~7))
                self.stats["dispatch_issues"] += 1

        # Look up the loads recorded in the cycle before, as the LQ does from its E1 record
        look = [None, None]
        for port, idx, _ in self.last_rec:
            look[port] = idx
        self.last_rec = list(inp.rec)

        # Take offers that no issue of the same entry withdraws and that leave no earlier than the
        # next cycle, as the arbiter drops what this cycle's flush removes
        offers = m.offers_now(inp)
        recs = {idx for _, idx, _ in inp.rec}
        for k in range(2):
            inp.take[k] = offers[k] is not None and offers[k] not in recs and \
                offers[k] not in self.leaving and rng.random() < self.take_rate
            if offers[k] is not None and not inp.take[k]:
                self.stats["kept_offers"] += 1

        # Launches reach E3 three cycles after their take unless flushed or committed on the way
        for cycle, port, idx in list(self.pipe):
            if idx in self.leaving or idx in inp.release:
                self.pipe.remove((cycle, port, idx))
            elif cycle == self.cycle:
                self.pipe.remove((cycle, port, idx))
                sent = rng.random() < self.sent_rate
                cause = PARK_MISS if rng.random() < self.miss_rate else rng.choice(OTHER_CAUSES)
                inp.wbp.append((port, idx, sent, 0 if sent else cause, rng.randrange(MSHR_COUNT)))

        # Fills, issued-run writebacks and discards
        if rng.random() < self.fill_rate:
            inp.fill = (rng.randrange(MSHR_COUNT), rng.random() < 0.1)
        for idx in self.issued:
            if idx in self.live and idx not in inp.release and idx not in self.leaving and \
                    rng.random() < 0.05 and len(inp.wbx) < 2:
                inp.wbx.append(idx)
        for idx in self.live:
            if rng.random() < self.discard_rate:
                inp.discard.add(idx)
        return inp, look

    def drive(self, inp, look):
        d = self.dut
        disp = inp.disp + [(0, 0, 0, 0, 0)] * (2 - len(inp.disp))
        d.s_disp_ld_valid.value = (1 << len(inp.disp)) - 1
        d.s_disp_ld_tid.value = pack([x[1] for x in disp], 1)
        d.s_disp_ld_rob.value = pack([x[2] for x in disp], ROB_W)
        d.s_disp_ld_size.value = pack([x[3] for x in disp], SIZE_W)
        d.s_disp_ld_signed.value = pack([x[4] for x in disp], 1)
        d.disp_ld_lq_idx.value = pack([x[0] for x in disp], IDX_W)
        lap = inp.lap + [(0, False, 0)] * (2 - len(inp.lap))
        d.lap_ld_valid.value = (1 << len(inp.lap)) - 1
        d.lap_ld_launch.value = pack([int(x[1]) for x in lap], 1)
        d.lap_ld_lq_idx.value = pack([x[0] for x in lap], IDX_W)
        d.lap_ld_va.value = pack([x[2] for x in lap], VA_W)
        d.blocked_vec.value = bits(inp.blocked)
        d.lq_freed.value = bits(inp.release)
        d.s_flush_valid.value = (1 << inp.flush[0]) if inp.flush else 0
        d.s_flush_rob.value = (inp.flush[1] << (inp.flush[0] * ROB_W)) if inp.flush else 0
        d.lch_take.value = pack([int(t) for t in inp.take], 1)
        d.look_lq_idx.value = pack([idx if idx is not None else self.rng.randrange(LQ_DEPTH) for idx in look],
                                   IDX_W)
        rec_valid = [0, 0]
        rec_idx = [0, 0]
        rec_va = [0, 0]
        for port, idx, va in inp.rec:
            rec_valid[port], rec_idx[port], rec_va[port] = 1, idx, va
        d.rec_valid.value = pack(rec_valid, 1)
        d.rec_lq_idx.value = pack(rec_idx, IDX_W)
        d.rec_va.value = pack(rec_va, VA_W)
        wbp = [(0, 0, 0, 0, 0, 0)] * 2
        for port, idx, sent, cause, mshr in inp.wbp:
            wbp[port] = (1, idx, int(sent), cause, mshr)
        d.wbp_valid.value = pack([w[0] for w in wbp], 1)
        d.wbp_lq_idx.value = pack([w[1] for w in wbp], IDX_W)
        d.wbp_sent.value = pack([w[2] for w in wbp], 1)
        d.wbp_cause.value = pack([w[3] for w in wbp], PARK_W)
        d.wbp_wait.value = pack([w[4] | (self.rng.randrange(4) << 4) for w in wbp], WAIT_W)
        d.wbx_valid.value = (1 << len(inp.wbx)) - 1
        d.wbx_lq_idx.value = pack(inp.wbx + [0] * (2 - len(inp.wbx)), IDX_W)
        d.mshr_fill_valid.value = int(inp.fill is not None)
        d.mshr_fill_idx.value = inp.fill[0] if inp.fill else 0
        d.mshr_fill_error.value = int(inp.fill[1]) if inp.fill else 0
        history = self.model.fills
        d.fill_hist_valid.value = pack([int(f is not None) for f in history], 1)
        d.fill_hist_idx.value = pack([f[0] if f else 0 for f in history], 4)
        d.fill_hist_error.value = pack([int(f[1]) if f else 0 for f in history], 1)
        d.ord_discard_vec.value = bits(inp.discard)

    def check(self, out):
        d = self.dut
        tag = f"{self.name} cycle {self.cycle}"
        valid = int(d.lch_valid.value)
        idxs = int(d.lch_lq_idx.value)
        for k in range(2):
            seen = field(idxs, k, IDX_W) if (valid >> k) & 1 else None
            assert seen == out.lch[k], f"{tag}: offer {k} is {seen}, model {out.lch[k]}"
            if seen is not None:
                e = self.model.e[seen]
                assert field(int(d.lch_rob.value), k, ROB_W) == e.rob, f"{tag}: offer {k} ROB index"
                assert field(int(d.lch_tid.value), k, 1) == e.tid, f"{tag}: offer {k} thread"
                assert field(int(d.lch_va.value), k, VA_W) == e.va, f"{tag}: offer {k} address"
                assert field(int(d.lch_size.value), k, SIZE_W) == e.size, f"{tag}: offer {k} size"
        verify = int(d.look_verify.value)
        for k in range(2):
            if out.verify[k] is not None:
                assert bool((verify >> k) & 1) == out.verify[k], f"{tag}: look_verify {k}, model {out.verify[k]}"
        mis = int(d.mis_valid.value)
        for k in range(2):
            seen = field(int(d.mis_lq_idx.value), k, IDX_W) if (mis >> k) & 1 else None
            assert seen == out.mis[k], f"{tag}: mismatch {k} is {seen}, model {out.mis[k]}"
        assert int(d.vf_done_vec.value) == bits(out.done_vec), \
            f"{tag}: done {int(d.vf_done_vec.value):#x}, model {bits(out.done_vec):#x}"
        assert int(d.vf_rerun_vec.value) == bits(out.rerun_vec), \
            f"{tag}: rerun {int(d.vf_rerun_vec.value):#x}, model {bits(out.rerun_vec):#x}"
        ldvf = int(d.m_ldvf_valid.value)
        for k in range(2):
            expect = out.ldvf[k]
            if expect is None:
                assert not (ldvf >> k) & 1, f"{tag}: unexpected completion on slot {k}"
            else:
                assert (ldvf >> k) & 1, f"{tag}: missing completion of entry {expect[2]} on slot {k}"
                seen = (field(int(d.m_ldvf_tid.value), k, 1), field(int(d.m_ldvf_rob.value), k, ROB_W),
                        field(int(d.m_ldvf_lq_idx.value), k, IDX_W))
                assert seen == expect, f"{tag}: completion {seen}, model {expect}"
        cand = int(d.addr_cand_valid.value)
        for tid in range(2):
            seen = field(int(d.addr_cand_rob.value), tid, ROB_W) if (cand >> tid) & 1 else None
            assert seen == out.addr_cand.get(tid), f"{tag}: replay candidate of thread {tid}"
        assert int(d.pred_unread_vec.value) == bits(out.unread), \
            f"{tag}: unread {int(d.pred_unread_vec.value):#x}, model {bits(out.unread):#x}"
        seen_open = int(d.pred_open_vec.value)
        assert seen_open == bits(out.open), \
            f"{tag}: open {seen_open:#x}, model {bits(out.open):#x}, " + self.describe(seen_open ^ bits(out.open))

    def describe(self, diff):
        """Model state and recent inputs of the entries in a difference vector."""
        text = []
        for idx in range(LQ_DEPTH):
            if (diff >> idx) & 1:
                e = self.model.e[idx]
                text.append(f"entry {idx} model {STATE_NAMES[e.state]} verify {e.verify} "
                            f"history {self.trace.get(idx, [])[-8:]}")
        return "; ".join(text)

    def account(self, inp, out, before):
        s = self.stats
        for k in range(2):
            if inp.take[k]:
                s["launches"] += 1
                idx = self.model.offers[k]
                if before[idx] == ARMED and self.model.e[idx].unread:
                    s["relaunches"] += 1
                self.pipe.append((self.cycle + PIPE_DEPTH, k, idx))
        for _, idx, _ in inp.rec:
            if before[idx] == FILL:
                s["withdrawn_fills"] += 1
        s["verify_issues"] += sum(1 for verify in out.verify if verify)
        s["done"] += len(out.done_vec)
        s["reruns"] += len(out.rerun_vec)
        s["replays"] += len(out.addr_cand)
        s["mismatches"] += sum(1 for m in out.mis if m is not None)
        if inp.fill is not None and any(self.model.e[i].state == FILL for i in range(LQ_DEPTH)):
            s["fills"] += 1

    async def step(self):
        d = self.dut
        await RisingEdge(d.clk)
        self.cycle += 1
        inp, look = self.make_inputs()
        self.drive(inp, look)
        out = self.model.comb(inp, look)
        await ReadOnly()
        self.check(out)
        before = [x.state for x in self.model.e]
        self.model_offer_taken = list(self.model.offers)
        self.account(inp, out, before)
        self.model.step(inp)
        self.note(inp)

        # Follow the bench's own view of the entries
        for idx in inp.release:
            self.live.discard(idx)
            self.issued.discard(idx)
            self.waiting_pred.pop(idx, None)
        for idx, *_ in inp.disp:
            self.live.add(idx)
            self.issued.discard(idx)
            self.waiting_pred[idx] = self.rng.choice([1, 1, 2])
        for _, idx, _ in inp.rec:
            self.issued.add(idx)


    def note(self, inp):
        """Keep a short history of what touched each entry, for failure messages."""
        events = []
        events += [(d[0], "disp") for d in inp.disp]
        events += [(x[0], f"lap{int(x[1])}") for x in inp.lap]
        events += [(i, "freed") for i in inp.release]
        events += [(i, "flush") for i in range(LQ_DEPTH) if self.model.flushed(i, inp)]
        events += [(self.model_offer_taken[k], "take") for k in range(2) if inp.take[k]]
        events += [(x[1], "rec") for x in inp.rec]
        events += [(x[1], f"wbp sent{int(x[2])} cause{x[3]} m{x[4]}") for x in inp.wbp]
        events += [(i, "wbx") for i in inp.wbx]
        events += [(i, "discard") for i in inp.discard]
        for idx, text in events:
            self.trace.setdefault(idx, []).append(f"{self.cycle}:{text}->{STATE_NAMES[self.model.e[idx].state]}")


async def start(dut, seed, name, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, seed, name, **kwargs)
    bench.drive(Inputs(LQ_DEPTH), [0, 0])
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


def state_summary(model):
    counts = {}
    for e in model.e:
        counts[STATE_NAMES[e.state]] = counts.get(STATE_NAMES[e.state], 0) + 1
    return counts


@cocotb.test()
async def random_launches(dut):
    """Launches, issues, compares and resolutions in random order."""
    bench = await start(dut, 5101, "random_launches")
    await run(bench, 6000)
    s = bench.stats
    assert s["launches"] > 300 and s["done"] > 50 and s["reruns"] > 50, f"too little traffic: {s}"
    assert s["replays"] > 10 and s["mismatches"] > 10, f"too few mismatches: {s}"
    assert s["verify_issues"] > 50, f"too few issues met a launch: {s}"
    assert s["flushed"] > 50 and s["reused"] > 5, f"too few flushes or reused entries: {s}"
    assert s["dispatch_issues"] > 100, f"too few loads issued in their dispatch cycle: {s}"


@cocotb.test()
async def misses_and_fills(dut):
    """Launches that miss wait for their fill and launch again, or are withdrawn by the issue."""
    bench = await start(dut, 5102, "misses_and_fills", sent_rate=0.3, miss_rate=0.9, fill_rate=0.3,
                        issue_rate=0.03)
    await run(bench, 6000)
    s = bench.stats
    assert s["relaunches"] > 50, f"too few launches again after a fill: {s}"
    assert s["withdrawn_fills"] > 10, f"too few issues met a launch waiting for its fill: {s}"


@cocotb.test()
async def discarded_launches(dut):
    """Launches found by the ordering search never complete from their data."""
    bench = await start(dut, 5103, "discarded_launches", discard_rate=0.05, mismatch_rate=0.0,
                        sent_rate=0.9)
    await run(bench, 6000)
    s = bench.stats
    assert s["replays"] > 20, f"too few replays of discarded launches: {s}"
    assert s["mismatches"] == 0, f"mismatches in a run without them: {s}"
    assert s["done"] > 50, f"too few completions: {s}"


@cocotb.test()
async def idle_offers(dut):
    """Offers refused most of the time stay in their slots, and entry 0 launches like the others."""
    bench = await start(dut, 5104, "idle_offers", take_rate=0.1, blocked_rate=0.01, dispatch_rate=0.2)
    await run(bench, 4000)
    s = bench.stats
    assert s["kept_offers"] > 500, f"too few refused offers: {s}"
    assert s["launches"] > 100, f"too few launches: {s}"
