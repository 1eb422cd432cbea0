"""Store pipe: random store addresses, replays and flushes against a Python model of S0 to S3."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CYCLES = int(os.environ.get("TB_CYCLES", "3000"))
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS, FAULT_MISALIGN = 0, 1, 2, 3
SOP_STORE, SOP_AMO, SOP_LR, SOP_SC = 0, 1, 2, 3
ATOMICS = (SOP_AMO, SOP_LR, SOP_SC)
TLB_FLT_NONE, TLB_FLT_PAGE, TLB_FLT_ACCESS = 0, 1, 2
SIZES = (1, 2, 4, 8)
MASK64 = (1 << 64) - 1


def older(a, b):
    return a != b and ((a - b) & 0xFF) >= 128


def sext12(value):
    return value - 4096 if value & 0x800 else value


class Op:
    def __init__(self, idx, tid, rob, size, op, va, prefault=FAULT_NONE, prefault_high=0):
        self.idx = idx
        self.tid = tid
        self.rob = rob
        self.size = size
        self.op = op
        self.va = va
        self.prefault = prefault
        self.prefault_high = prefault_high
        span = ((1 << size) - 1) << (va & 7)
        self.mask0 = span & 0xFF
        self.mask1 = span >> 8
        misaligned = op in ATOMICS and va % size != 0
        self.misaligned = misaligned
        self.two = bool(self.mask1) and not misaligned
        self.va1 = ((va >> 3) + 1 << 3) & MASK64


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.pages = {}
        self.expected_aw = {}
        self.expected_ww = {}
        self.inflight = []
        self.rob_base = [self.rng.randrange(256), self.rng.randrange(256)]
        self.last_walk_free = False
        self.held = None
        self.flush = None
        self.counts = {"aw": 0, "split": 0, "miss": 0, "fault": 0, "killed": 0, "replay": 0,
                       "ww": 0, "lr_lookup": 0, "lr_miss": 0}

    def page(self, tid, vpn):
        key = (tid, vpn)
        if key not in self.pages:
            kind = self.rng.choice(["hit"] * 6 + ["miss", "fault"])
            self.pages[key] = (kind, self.rng.getrandbits(44))
        return self.pages[key]

    def translate(self, tid, va):
        kind, ppn = self.page(tid, va >> 12)
        return kind, ppn

    def expect(self, op):
        """S2 outputs for one op, with the fault and miss priority of the store pipe."""
        kind0, ppn0 = self.translate(op.tid, op.va)
        kind1, ppn1 = self.translate(op.tid, op.va1) if op.two else ("hit", ppn0)
        fault, fault_va, miss, miss_high = FAULT_NONE, op.va, 0, 0
        if op.misaligned:
            fault = FAULT_MISALIGN
        elif kind0 == "fault":
            fault = FAULT_PAGE
        elif kind0 == "miss" and op.prefault and not op.prefault_high:
            fault = op.prefault
        elif kind0 == "miss":
            miss = 1
        elif kind1 == "fault":
            fault, fault_va = FAULT_PAGE, op.va1
        elif kind1 == "miss" and op.prefault and op.prefault_high:
            fault, fault_va = op.prefault, op.va1
        elif kind1 == "miss":
            miss, miss_high = 1, 1
        return dict(idx=op.idx, va=fault_va if fault else op.va, ppn0=ppn0,
                    ppn1=ppn1 if op.two else ppn0, mask0=op.mask0, mask1=op.mask1,
                    two=int(op.two), fault=fault, miss=miss, miss_high=miss_high,
                    vpn=((op.va1 if miss_high else op.va) >> 12) & ((1 << 27) - 1))

    def idle(self):
        d = self.dut
        for name in ("s_sta_valid", "s_flush_valid", "rpl_valid", "tlb_hit", "tlb_miss",
                     "tlb_fault", "miss_rsp_accepted", "walk_done_valid", "walk_free"):
            getattr(d, name).value = 0

    def drive(self):
        d = self.dut
        rng = self.rng
        c = self.cycle
        self.idle()
        d.ctx_asid.value = 0x1234 | (0x5678 << 16)

        # DTLB answer for the S1 lookup, from the model's pages. An LR is looked up as a load.
        if int(d.tlb_valid.value):
            tid = int(d.tlb_tid.value)
            va = int(d.tlb_va.value)
            in_s1 = [op for op, stage in self.inflight if stage == 1 or (op.two and stage == 2)]
            assert len(in_s1) == 1, f"cycle {c}: DTLB lookup with S1 holding {len(in_s1)} ops"
            assert int(d.tlb_store.value) == int(in_s1[0].op != SOP_LR), \
                f"cycle {c}: op {in_s1[0].op} looked up with store {int(d.tlb_store.value)}"
            self.counts["lr_lookup"] += int(in_s1[0].op == SOP_LR)
            kind, ppn = self.translate(tid, va)
            d.tlb_hit.value = int(kind == "hit")
            d.tlb_miss.value = int(kind == "miss")
            d.tlb_fault.value = FAULT_PAGE if kind == "fault" else FAULT_NONE
            d.tlb_ppn.value = ppn if kind == "hit" else rng.getrandbits(44)

        # Walk response for last cycle's miss request
        self.drive_rsp = None
        if self.pending_miss is not None:
            accepted = rng.random() < 0.7
            walk_id = rng.randrange(2)
            d.miss_rsp_accepted.value = int(accepted)
            d.miss_rsp_walk_id.value = walk_id
            self.drive_rsp = (accepted, walk_id)
        if rng.random() < 0.15:
            d.walk_done_valid.value = 1
            d.walk_done_id.value = rng.randrange(2)
            d.walk_done_fault.value = rng.choice([0, 0, 1, 2])
        if rng.random() < 0.1:
            d.walk_free.value = 1

        # Replay offer from the SQ, and the core's store address (held until taken)
        self.rpl_offer = None
        self.sta_offer = None
        tid = rng.randrange(2)
        rob = (self.rob_base[tid] + rng.randrange(40)) & 0xFF
        size_code = rng.randrange(4)
        op_code = rng.choice([SOP_AMO, SOP_LR, SOP_SC]) if rng.random() < 0.15 else SOP_STORE
        idx = rng.randrange(48)
        vpn = rng.choice([0x10, 0x11, 0x12, 0x7FFFFFF])
        if rng.random() < 0.2:
            va = (vpn << 12) | rng.randrange(4096 - 8, 4096)
        else:
            va = (vpn << 12) | rng.randrange(4096)
        if rng.random() < 0.15:
            d.rpl_valid.value = 1
            d.rpl_sq_idx.value = idx
            d.rpl_tid.value = tid
            d.rpl_rob.value = rob
            d.rpl_size.value = size_code
            d.rpl_op.value = op_code
            d.rpl_va.value = va
            prefault = rng.choice([0, 0, 1, 2])
            high = rng.randrange(2)
            d.rpl_prefault.value = prefault
            d.rpl_prefault_high.value = high
            self.rpl_offer = Op(idx, tid, rob, SIZES[size_code], op_code, va, prefault, high)
        if self.held is None and rng.random() < 0.6:
            tid = rng.randrange(2)
            rob = (self.rob_base[tid] + rng.randrange(40)) & 0xFF
            idx = rng.randrange(48)
            base = rng.getrandbits(64)
            offset = (va - base) & 0xFFF
            base = (va - sext12(offset)) & MASK64
            self.held = (Op(idx, tid, rob, SIZES[size_code], op_code, va), base, offset)
        d.look_tid.value = rng.randrange(2)
        d.look_rob.value = rng.randrange(256)
        d.look_size.value = rng.randrange(4)
        d.look_op.value = 0
        if self.held is not None:
            op, base, offset = self.held
            d.s_sta_valid.value = 1
            d.s_sta_sq_idx.value = op.idx
            d.s_sta_base.value = base
            d.s_sta_offset.value = offset
            d.look_tid.value = op.tid
            d.look_rob.value = op.rob
            d.look_size.value = SIZES.index(op.size)
            d.look_op.value = op.op
            self.sta_offer = op

        # Flush, now and then; the core drops a held address that the flush removes
        self.flush = None
        if rng.random() < 0.05:
            ftid = rng.randrange(2)
            frob = (self.rob_base[ftid] + rng.randrange(40)) & 0xFF
            d.s_flush_valid.value = 1 << ftid
            d.s_flush_rob.value = frob << (8 * ftid)
            self.flush = (ftid, frob)

    def flushed(self, op):
        if self.flush is None:
            return False
        ftid, frob = self.flush
        return op.tid == ftid and not older(op.rob, frob)

    def sample(self):
        d = self.dut
        c = self.cycle

        # The split stall and the replay priority show on the ready
        ready = int(d.s_sta_ready.value)
        take_rpl = int(d.rpl_take.value)
        busy = any(op.two and stage == 1 for op, stage in self.inflight)
        assert ready == int(not busy and self.rpl_offer is None), f"cycle {c}: s_sta_ready {ready}"
        assert take_rpl == int(self.rpl_offer is not None and not busy)

        # Address write and LQ search
        aw = int(d.aw_valid.value)
        done = [op for op, stage in self.inflight if stage == (3 if op.two else 2)]
        live_done = [op for op in done if not self.flushed(op)]
        assert aw == len(live_done), f"cycle {c}: aw_valid {aw}, expected {len(live_done)}"
        self.pending_miss = None
        if live_done:
            exp = self.expect(live_done[0])
            got = dict(idx=int(d.aw_sq_idx.value), va=int(d.aw_va.value),
                       ppn0=int(d.aw_ppn0.value), ppn1=int(d.aw_ppn1.value),
                       mask0=int(d.aw_mask0.value), mask1=int(d.aw_mask1.value),
                       two=int(d.aw_two_words.value), fault=int(d.aw_fault.value),
                       miss=int(d.aw_miss.value), miss_high=int(d.aw_miss_high.value))
            exp_vpn = exp.pop("vpn")
            for key in ("ppn0", "ppn1"):
                if exp["fault"] or exp["miss"]:
                    got.pop(key)
                    exp.pop(key)
            assert got == exp, f"cycle {c}: address write {got}, expected {exp}"
            srch = int(d.srch_valid.value)
            assert srch == int(not exp["fault"] and not exp["miss"])
            if srch:
                op = live_done[0]
                assert int(d.srch_pa0.value) == (exp["ppn0"] << 9) | ((op.va >> 3) & 0x1FF)
                assert int(d.srch_rob.value) == op.rob and int(d.srch_tid.value) == op.tid
            assert int(d.miss_valid.value) == exp["miss"]
            if exp["miss"]:
                assert int(d.miss_vpn.value) == exp_vpn
                assert int(d.miss_asid.value) == (0x1234, 0x5678)[live_done[0].tid]
                assert int(d.miss_write.value) == int(live_done[0].op != SOP_LR), \
                    f"cycle {c}: op {live_done[0].op} walks with write {int(d.miss_write.value)}"
                self.counts["lr_miss"] += int(live_done[0].op == SOP_LR)
                self.pending_miss = live_done[0]
                self.counts["miss"] += 1
            self.counts["fault"] += int(exp["fault"] != 0)
            self.counts["aw"] += 1
        else:
            assert int(d.miss_valid.value) == 0 and int(d.srch_valid.value) == 0
        self.counts["killed"] += len(done) - len(live_done)

        # Walk result in S3
        ww = int(d.ww_valid.value)
        rsp = self.drive_rsp
        exp_ww = rsp is not None and not self.flushed(self.rsp_op)
        assert ww == int(exp_ww), f"cycle {c}: ww_valid {ww}"
        if exp_ww:
            accepted, walk_id = rsp
            # An accepted miss holds its slot from S3, so only an answer in S3 is its own. An
            # answer in S2 belongs to the walk that the slot held before.
            done_now = int(d.walk_done_valid.value) and int(d.walk_done_id.value) == walk_id
            free = int(d.walk_free.value) or self.last_walk_free
            if accepted:
                exp_done = int(bool(done_now))
                raw = int(d.walk_done_fault.value) if done_now else 0
            else:
                exp_done = int(bool(free))
                raw = 0
            assert int(d.ww_sq_idx.value) == self.rsp_op.idx
            assert int(d.ww_done.value) == exp_done, f"cycle {c}: ww_done"
            assert int(d.ww_full.value) == int(not accepted)
            if accepted:
                assert int(d.ww_walk_id.value) == walk_id
            assert int(d.ww_fault.value) == (raw if exp_done and accepted else 0), \
                f"cycle {c}: ww_fault"
            self.counts["ww"] += 1
        self.last_walk_free = bool(int(d.walk_free.value))

        # Advance the model's pipe
        self.rsp_op = self.pending_miss
        nxt = []
        for op, stage in self.inflight:
            if self.flushed(op):
                continue
            last = 3 if op.two else 2
            if stage < last:
                nxt.append((op, stage + 1))
        accepted_op = None
        if self.rpl_offer is not None and take_rpl:
            accepted_op = self.rpl_offer
            self.counts["replay"] += 1
        elif self.sta_offer is not None and ready:
            accepted_op = self.sta_offer
            self.held = None
        if self.held is not None and self.flushed(self.held[0]):
            self.held = None
        if accepted_op is not None and not self.flushed(accepted_op):
            nxt.append((accepted_op, 1))
            self.counts["split"] += int(accepted_op.two)
        self.inflight = nxt


@cocotb.test()
async def st_pipe_random(dut):
    """Random store addresses through S0 to S3, checked against the model."""
    seed = int(os.environ.get("TB_SEED", "1"))
    bench = Bench(dut, seed)
    bench.pending_miss = None
    bench.rsp_op = None
    bench.drive_rsp = None
    bench.idle()
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("reset released, %d cycles, seed %d", CYCLES, seed)
    for cycle in range(1, CYCLES + 1):
        await FallingEdge(dut.clk)
        bench.cycle = cycle
        bench.drive()
        await ReadOnly()
        bench.sample()
        if cycle % 1000 == 0:
            dut._log.info("cycle %d: %s", cycle, bench.counts)
    dut._log.info("done: %s", bench.counts)
    assert bench.counts["split"] > 20 and bench.counts["miss"] > 20 and bench.counts["ww"] > 10
    assert bench.counts["lr_lookup"] > 10 and bench.counts["lr_miss"] > 2, bench.counts


class Directed:
    """Drives one store-slot operation at a time, with the DTLB and walk answers of each stage."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    def idle(self):
        d = self.dut
        for name in ("s_sta_valid", "s_flush_valid", "rpl_valid", "tlb_hit", "tlb_miss",
                     "tlb_fault", "miss_rsp_accepted", "miss_rsp_walk_id", "walk_done_valid",
                     "walk_done_id", "walk_done_fault", "walk_free", "look_tid", "look_rob",
                     "look_size", "look_op", "s_sta_sq_idx", "s_sta_base", "s_sta_offset"):
            getattr(d, name).value = 0
        d.ctx_asid.value = 0x1234 | (0x5678 << 16)

    async def step(self, **drive):
        """Drive one cycle's inputs after the falling edge; return the outputs of that cycle."""
        d = self.dut
        await FallingEdge(d.clk)
        self.cycle += 1
        self.idle()
        for name, value in drive.items():
            getattr(d, name).value = value
        await ReadOnly()
        names = ("s_sta_ready", "tlb_valid", "tlb_store", "miss_valid", "miss_write", "miss_vpn",
                 "ww_valid", "ww_sq_idx", "ww_done", "ww_full", "ww_walk_id", "ww_fault",
                 "aw_valid", "aw_miss", "aw_fault")
        return {name: int(getattr(d, name).value) for name in names}

    async def run(self, idx, va, op, walk_id, done_s2=None, done_s3=None):
        """Send one 8-byte access that misses the DTLB; return the S1, S2 and S3 outputs.

        done_s2 and done_s3 are (slot, fault) answers of the walk port in those cycles."""
        s0 = await self.step(s_sta_valid=1, s_sta_sq_idx=idx, s_sta_base=va, look_tid=0,
                             look_rob=5, look_size=3, look_op=op)
        assert s0["s_sta_ready"], f"cycle {self.cycle}: address not taken"
        s1 = await self.step(tlb_miss=1)
        walk = {}
        if done_s2 is not None:
            walk = dict(walk_done_valid=1, walk_done_id=done_s2[0], walk_done_fault=done_s2[1],
                        walk_free=1)
        s2 = await self.step(**walk)
        walk = dict(miss_rsp_accepted=1, miss_rsp_walk_id=walk_id)
        if done_s3 is not None:
            walk.update(walk_done_valid=1, walk_done_id=done_s3[0], walk_done_fault=done_s3[1],
                        walk_free=1)
        s3 = await self.step(**walk)
        await self.step()
        return s1, s2, s3


async def directed_start(dut):
    bench = Directed(dut)
    bench.idle()
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


@cocotb.test()
async def st_pipe_slot_answer_before_miss(dut):
    """A miss given a walk slot takes no answer that the slot gave in the cycle before."""
    bench = await directed_start(dut)
    for slot in (0, 1):
        for fault in (TLB_FLT_PAGE, TLB_FLT_ACCESS, TLB_FLT_NONE):
            va = 0x4000_0000 + 0x1000 * (slot * 4 + fault)
            s1, s2, s3 = await bench.run(idx=7, va=va, op=SOP_STORE, walk_id=slot,
                                         done_s2=(slot, fault))
            assert s2["miss_valid"] and s2["aw_miss"], f"cycle {bench.cycle}: no miss request"
            assert s3["ww_valid"] and s3["ww_walk_id"] == slot and not s3["ww_full"]
            assert s3["ww_done"] == 0 and s3["ww_fault"] == FAULT_NONE, (
                f"slot {slot} fault {fault}: took the slot's previous answer, done "
                f"{s3['ww_done']} fault {s3['ww_fault']}")
            dut._log.info("slot %d, answer %d in S2: walk result waits for its own answer", slot, fault)

            # The answer in S3 is the miss's own, because the slot is already held for it
            s1, s2, s3 = await bench.run(idx=8, va=va, op=SOP_STORE, walk_id=slot,
                                         done_s3=(slot, fault))
            assert s3["ww_done"] == 1 and s3["ww_fault"] == fault, (
                f"slot {slot} fault {fault}: own answer in S3 gave done {s3['ww_done']} "
                f"fault {s3['ww_fault']}")

            # The other slot's answer in S3 is not the miss's
            s1, s2, s3 = await bench.run(idx=9, va=va, op=SOP_STORE, walk_id=slot,
                                         done_s3=(1 - slot, fault))
            assert s3["ww_done"] == 0 and s3["ww_fault"] == FAULT_NONE


@cocotb.test()
async def st_pipe_lr_translates_as_load(dut):
    """An LR is looked up and walked as a load, an SC, an AMO and a store with write intent."""
    bench = await directed_start(dut)
    for op, name in ((SOP_LR, "LR"), (SOP_SC, "SC"), (SOP_AMO, "AMO"), (SOP_STORE, "store")):
        s1, s2, s3 = await bench.run(idx=3, va=0x5000_0000, op=op, walk_id=0)
        wants_write = int(op != SOP_LR)
        assert s1["tlb_valid"] and s1["tlb_store"] == wants_write, \
            f"{name}: DTLB lookup with store {s1['tlb_store']}"
        assert s2["miss_valid"] and s2["miss_write"] == wants_write, \
            f"{name}: walk request with write intent {s2['miss_write']}"
        dut._log.info("%s: lookup store %d, walk write %d", name, s1["tlb_store"], s2["miss_write"])
