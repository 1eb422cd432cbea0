"""Load queue unit tests against a transaction-level model of the queue."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))

ROB_W = 8
IDX_W = 6
VA_W = 64
MSHRS = 16
WALKS = 2
CSB_ENTRIES = 6

PARK_NONE, PARK_STORES, PARK_ARB, PARK_BANK, PARK_TLB, PARK_WALK_FULL = 0, 1, 2, 3, 4, 5
PARK_MISS, PARK_MSHR_FULL, PARK_FWD_DATA, PARK_PARTIAL, PARK_ALIAS = 6, 7, 8, 9, 10
PARK_CSB, PARK_FENCE, PARK_VERIFY = 11, 12, 13
LEVEL_CAUSES = (PARK_STORES, PARK_FENCE)
EVENT_CAUSES = (PARK_MISS, PARK_MSHR_FULL, PARK_TLB, PARK_WALK_FULL, PARK_FWD_DATA,
                PARK_PARTIAL, PARK_ALIAS, PARK_CSB)
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS = 0, 1, 2
SOP_STORE, SOP_FENCE = 0, 4
TLB_FLT_NONE, TLB_FLT_PAGE, TLB_FLT_ACCESS = 0, 1, 2

WATCHDOG_CYCLES = 40000
READY_WAIT_LIMIT = 400
# An entry is offered no earlier than two cycles after it becomes ready: the pick takes it as a
# candidate, and the next cycle loads the candidate into a free offer slot.
OFFER_DELAY = 2
# A younger entry may stand on offer for a few cycles while an older entry of its thread waits:
# the older one becomes a candidate within about three cycles, and an offer passing it is
# replaced two cycles after the pass is seen.
PASS_WINDOW = 8
LOAD_LIFE_LIMIT = 6000
REUSE_DELAY = 3
# An LQ entry may be dispatched again in the cycle in which lq_freed shows it
LQ_REUSE_DELAY = 1


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def older(a, b):
    """ROB index a is older than b (modulo-256 age rule)."""
    return a != b and ((a - b) & 0xFF) >= 0x80


def at_or_younger(rob, flush_rob):
    return ((rob - flush_rob) & 0xFF) < 0x80


def tlb_fault(code):
    return {TLB_FLT_PAGE: FAULT_PAGE, TLB_FLT_ACCESS: FAULT_ACCESS}.get(code, FAULT_NONE)


class Load:
    def __init__(self, idx, tid, rob, size, signed, blockset, cycle):
        self.idx = idx
        self.tid = tid
        self.rob = rob
        self.size = size
        self.signed = signed
        self.va = 0
        self.state = "WAIT"
        self.cause = PARK_NONE
        self.wait = 0
        self.high = 0
        self.fault = FAULT_NONE
        self.blockset = blockset
        self.ready_at = None
        self.park_from = None
        self.wb_cycle = None
        self.done_cycle = None
        self.verify_from = None
        self.born = cycle
        self.offered_last = False


class Store:
    def __init__(self, idx, tid, rob):
        self.idx = idx
        self.tid = tid
        self.rob = rob
        self.blocking = True
        self.committed = False
        self.release_at = None


class Events:
    def __init__(self):
        self.fill = None
        self.free_any = False
        self.credit_wake = set()
        self.walk = None
        self.walk_free = False
        self.sq_data = None
        self.release = set()
        self.csb = {}

    def match(self, cause, wait, tid):
        """Return (hit, fault) of this cycle's events for a park."""
        if cause == PARK_MISS and self.fill and self.fill[0] == (wait & (MSHRS - 1)):
            return True, FAULT_ACCESS if self.fill[1] else FAULT_NONE
        if cause == PARK_MSHR_FULL:
            return self.free_any or tid in self.credit_wake, FAULT_NONE
        if cause == PARK_TLB and self.walk and self.walk[0] == (wait & (WALKS - 1)):
            return True, tlb_fault(self.walk[1])
        if cause == PARK_WALK_FULL:
            return self.walk_free, FAULT_NONE
        if cause == PARK_FWD_DATA:
            return self.sq_data == wait or wait in self.release, FAULT_NONE
        if cause in (PARK_PARTIAL, PARK_ALIAS):
            return wait in self.release, FAULT_NONE
        if cause == PARK_CSB:
            return self.csb.get(tid) == (wait & 7), FAULT_NONE
        return False, FAULT_NONE


class Bench:
    """Core, arbiter, pipe and store-queue stand-ins around the LQ, with the queue model."""

    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.cycle = 0
        self.stats = {"dispatched": 0, "committed": 0, "flushed": 0, "offers": 0, "replays": 0,
                      "parks": 0, "prefaults": 0, "bypass": 0, "max_ready_wait": 0, "max_pass_age": 0,
                      "predicted": 0, "released_by_prediction": 0, "issue_blocked": 0,
                      "verified": 0, "reruns": 0, "reused_when_freed": 0,
                      "dispatch_issues": 0, "full_wakes": 0}
        self.predict = False
        self.order_mask = 0
        self.free_any_rate = 0.08
        self.credit_wake_rate = 0.04
        self.full_rate = 0.0  # share of parks that wait for an MSHR credit
        self.clear()

    def clear(self):
        self.loads = {}
        self.lq_free = {i: -100 for i in range(LQ_DEPTH)}
        self.stores = {}
        self.sq_free = {i: -100 for i in range(SQ_DEPTH)}
        self.program = [deque() for _ in range(2)]
        self.next_rob = [self.rng.randrange(256) for _ in range(2)]
        self.pipe = []
        self.events = {}
        self.freed_next = set()
        self.offer_hist = {}
        self.predictions = []
        self.arrivals = []
        self.recorded = []

    # Drive helpers

    def idle(self):
        d = self.dut
        for name in ("s_disp_ld_valid", "s_disp_ld_tid", "s_disp_ld_rob", "s_disp_ld_size",
                     "s_disp_ld_signed", "disp_ld_lq_idx", "s_disp_st_valid", "s_disp_st_tid",
                     "s_disp_st_rob", "disp_st_sq_idx", "sq_valid_vec", "sq_tid_vec",
                     "sq_blocking_vec", "sq_release", "sq_data_valid", "sq_data_idx",
                     "look_verify", "rec_valid", "rec_lq_idx", "rec_va", "rec_park", "rec_cause",
                     "rpl_take", "wb_valid", "wb_lq_idx", "wb_park", "wb_cause", "wb_wait",
                     "wb_high", "mshr_fill_valid", "mshr_fill_idx", "mshr_fill_error",
                     "mshr_free_any", "mshr_credit_wake", "walk_done_valid", "walk_done_id", "walk_done_fault",
                     "walk_free", "csb_free_valid", "csb_free_idx", "s_ldcmt_valid",
                     "s_ldcmt_lq_idx", "s_flush_valid", "s_flush_rob", "mdp_ld_valid",
                     "mdp_ld_lq_idx", "mdp_ld_wait_mask", "sq_order_vec", "vf_done_vec",
                     "vf_rerun_vec"):
            getattr(d, name).value = 0
        # Ports that only some versions of the LQ have: the resolving-store search stays idle,
        # and a dispatched store slot carries a plain store unless set below
        for name in ("srch_valid", "srch_sq_idx", "s_disp_st_op"):
            if hasattr(d, name):
                getattr(d, name).value = 0

    def in_flight(self, tid):
        return len(self.program[tid])

    def blocked(self, load):
        return bool(load.blockset)

    # One clock cycle

    async def step(self, traffic=True, flush_rate=0.01, reset=False):
        d = self.dut
        rng = self.rng
        await RisingEdge(d.clk)
        self.cycle += 1
        c = self.cycle
        assert c < WATCHDOG_CYCLES, f"{self.name}: watchdog expired"
        self.idle()
        d.rst_n.value = 0 if reset else 1
        if reset:
            self.clear()
            return
        ev = Events()
        self.events[c] = ev
        self.events.pop(c - 8, None)

        # Flush one thread now and then
        flush = {}
        if traffic and rng.random() < flush_rate:
            tid = rng.randrange(THREADS)
            ops = list(self.program[tid])
            if ops:
                rob = ops[rng.randrange(len(ops))][2]
                flush[tid] = rob
        flush_valid = flush_rob = 0
        killed = set()
        for tid, rob in flush.items():
            flush_valid |= 1 << tid
            flush_rob |= rob << (tid * ROB_W)
            kept = deque()
            for op in self.program[tid]:
                kind, idx, op_rob = op
                if at_or_younger(op_rob, rob):
                    if kind == "L":
                        killed.add(idx)
                    else:
                        ev.release.add(idx)
                        self.stores.pop(idx)
                        self.sq_free[idx] = c
                else:
                    kept.append(op)
            self.program[tid] = kept
            self.next_rob[tid] = rob
        self.pipe = [p for p in self.pipe if p[0] not in killed]
        self.stats["flushed"] += len(killed)
        d.s_flush_valid.value = flush_valid
        d.s_flush_rob.value = flush_rob

        # Release committed stores
        for idx in [i for i, s in self.stores.items() if s.committed and s.release_at <= c]:
            ev.release.add(idx)
            del self.stores[idx]
            self.sq_free[idx] = c

        # Resolve store addresses
        for s in self.stores.values():
            if s.blocking and rng.random() < 0.12:
                s.blocking = False

        # Present store-queue status
        valid = tids = blocking = release = 0
        for idx, s in self.stores.items():
            valid |= 1 << idx
            tids |= s.tid << idx
            blocking |= int(s.blocking) << idx
        for idx in ev.release:
            release |= 1 << idx
        d.sq_valid_vec.value = valid
        d.sq_tid_vec.value = tids
        d.sq_blocking_vec.value = blocking
        d.sq_release.value = release

        # Raise wake events, mostly for indices that loads wait on
        parked = [ld for ld in self.loads.values() if ld.state in ("PARK", "PENDWB")]
        if rng.random() < 0.15:
            waits = [ld.wait for ld in parked if ld.cause == PARK_MISS]
            idx = rng.choice(waits) & 15 if waits and rng.random() < 0.7 else rng.randrange(MSHRS)
            ev.fill = (idx, int(rng.random() < 0.1))
            d.mshr_fill_valid.value = 1
            d.mshr_fill_idx.value = idx
            d.mshr_fill_error.value = ev.fill[1]
        if rng.random() < self.free_any_rate:
            ev.free_any = True
            d.mshr_free_any.value = 1
        credit_wake = 0
        for tid in range(THREADS):
            if rng.random() < self.credit_wake_rate:
                ev.credit_wake.add(tid)
                credit_wake |= 1 << tid
        d.mshr_credit_wake.value = credit_wake
        if rng.random() < 0.1:
            fault = rng.choice([TLB_FLT_NONE] * 6 + [TLB_FLT_PAGE, TLB_FLT_ACCESS])
            ev.walk = (rng.randrange(WALKS), fault)
            d.walk_done_valid.value = 1
            d.walk_done_id.value = ev.walk[0]
            d.walk_done_fault.value = fault
        if rng.random() < 0.08:
            ev.walk_free = True
            d.walk_free.value = 1
        if rng.random() < 0.15:
            waits = [ld.wait for ld in parked if ld.cause == PARK_FWD_DATA]
            idx = rng.choice(waits) if waits and rng.random() < 0.6 else rng.randrange(SQ_DEPTH)
            ev.sq_data = idx
            d.sq_data_valid.value = 1
            d.sq_data_idx.value = idx
        csb_valid = csb_idx = 0
        for tid in range(THREADS):
            if rng.random() < 0.12:
                idx = rng.randrange(CSB_ENTRIES)
                ev.csb[tid] = idx
                csb_valid |= 1 << tid
                csb_idx |= idx << (3 * tid)
        d.csb_free_valid.value = csb_valid
        d.csb_free_idx.value = csb_idx

        # Send each load dispatched last cycle its dependence prediction
        d.sq_order_vec.value = self.order_mask
        self.arrivals = []
        if self.predict:
            mdp_valid = mdp_idx = mdp_mask = 0
            for k, idx in enumerate(self.predictions):
                roll = rng.random()
                if roll < 0.4:
                    wait = 0
                elif roll < 0.6:
                    wait = (1 << SQ_DEPTH) - 1
                else:
                    wait = rng.getrandbits(SQ_DEPTH)
                mdp_valid |= 1 << k
                mdp_idx |= idx << (k * IDX_W)
                mdp_mask |= wait << (k * SQ_DEPTH)
                self.arrivals.append((idx, wait))
            d.mdp_ld_valid.value = mdp_valid
            d.mdp_ld_lq_idx.value = mdp_idx
            d.mdp_ld_wait_mask.value = mdp_mask
            self.stats["predicted"] += len(self.arrivals)

        # Commit loads in program order, at most two per cycle
        commits = []
        for tid in rng.sample(range(THREADS), THREADS):
            prog = self.program[tid]
            while prog:
                kind, idx, rob = prog[0]
                if kind == "S":
                    s = self.stores[idx]
                    if s.blocking or s.committed:
                        break
                    s.committed = True
                    s.release_at = c + rng.randrange(1, 5)
                    prog.popleft()
                    continue
                ld = self.loads[idx]
                if len(commits) < 2 and ld.done_cycle is not None and ld.done_cycle < c \
                        and rng.random() < 0.8:
                    commits.append(idx)
                    prog.popleft()
                    continue
                break
        cmt_valid = cmt_idx = 0
        for k, idx in enumerate(commits):
            cmt_valid |= 1 << k
            cmt_idx |= idx << (k * IDX_W)
        d.s_ldcmt_valid.value = cmt_valid
        d.s_ldcmt_lq_idx.value = cmt_idx

        # Write back loads leaving E3
        wbs = [p for p in self.pipe if p[1] == c]
        self.pipe = [p for p in self.pipe if p[1] != c]
        assert len(wbs) <= 2
        wb = {"valid": 0, "idx": 0, "park": 0, "cause": 0, "wait": 0, "high": 0}
        for k, (idx, _, prefault) in enumerate(wbs):
            ld = self.loads[idx]
            wb["valid"] |= 1 << k
            wb["idx"] |= idx << (k * IDX_W)
            cause = None
            if not prefault and rng.random() < 0.55:
                cause = rng.choice(EVENT_CAUSES + (PARK_ARB, PARK_BANK, PARK_STORES))
                if rng.random() < self.full_rate:
                    cause = PARK_MSHR_FULL
                older_stores = [s.idx for s in self.stores.values()
                                if s.tid == ld.tid and (s.committed or older(s.rob, ld.rob))]
                if cause in (PARK_FWD_DATA, PARK_PARTIAL, PARK_ALIAS):
                    if older_stores:
                        wait = rng.choice(older_stores)
                    else:
                        cause = PARK_MISS
                if cause == PARK_MISS:
                    wait = rng.randrange(MSHRS)
                elif cause == PARK_TLB:
                    wait = rng.randrange(WALKS)
                elif cause == PARK_CSB:
                    wait = rng.randrange(CSB_ENTRIES)
                elif cause not in (PARK_FWD_DATA, PARK_PARTIAL, PARK_ALIAS):
                    wait = 0
            if cause is None:
                ld.state = "DONE_WB"
                ld.done_cycle = c
            else:
                high = int(rng.random() < 0.25)
                wb["park"] |= 1 << k
                wb["cause"] |= cause << (4 * k)
                wb["wait"] |= wait << (IDX_W * k)
                wb["high"] |= high << k
                ld.state = "PENDWB"
                ld.cause, ld.wait, ld.high = cause, wait, high
                ld.wb_cycle = c
                self.stats["parks"] += 1
        d.wb_valid.value = wb["valid"]
        d.wb_lq_idx.value = wb["idx"]
        d.wb_park.value = wb["park"]
        d.wb_cause.value = wb["cause"]
        d.wb_wait.value = wb["wait"]
        d.wb_high.value = wb["high"]

        # Dispatch loads and one store-slot op
        dispatched = []
        st_disp = None
        if traffic:
            slots = []
            for _ in range(2):
                if rng.random() < 0.55:
                    slots.append("L")
            if rng.random() < 0.35:
                slots.append("S")
            rng.shuffle(slots)
            ld_free = [i for i, t in self.lq_free.items() if c - t >= LQ_REUSE_DELAY]
            sq_free = [i for i, t in self.sq_free.items() if c - t >= REUSE_DELAY]
            rng.shuffle(ld_free)
            rng.shuffle(sq_free)
            for kind in slots:
                tid = rng.randrange(THREADS)
                if tid in flush or self.in_flight(tid) >= 100:
                    continue
                if kind == "S" and sq_free and st_disp is None:
                    idx = sq_free.pop()
                    st_disp = (idx, tid, self.next_rob[tid])
                elif kind == "L" and ld_free and len(dispatched) < 2:
                    idx = ld_free.pop()
                    if c - self.lq_free[idx] == LQ_REUSE_DELAY:
                        self.stats["reused_when_freed"] += 1
                    dispatched.append((idx, tid, self.next_rob[tid], rng.randrange(4),
                                       rng.randrange(2)))
                else:
                    continue
                self.program[tid].append((kind, idx, self.next_rob[tid]))
                self.next_rob[tid] = (self.next_rob[tid] + 1) & 0xFF
        disp = {"valid": 0, "tid": 0, "rob": 0, "size": 0, "signed": 0, "idx": 0}
        for k, (idx, tid, rob, size, sign) in enumerate(dispatched):
            disp["valid"] |= 1 << k
            disp["tid"] |= tid << k
            disp["rob"] |= rob << (ROB_W * k)
            disp["size"] |= size << (2 * k)
            disp["signed"] |= sign << k
            disp["idx"] |= idx << (IDX_W * k)
        d.s_disp_ld_valid.value = disp["valid"]
        d.s_disp_ld_tid.value = disp["tid"]
        d.s_disp_ld_rob.value = disp["rob"]
        d.s_disp_ld_size.value = disp["size"]
        d.s_disp_ld_signed.value = disp["signed"]
        d.disp_ld_lq_idx.value = disp["idx"]
        if st_disp:
            d.s_disp_st_valid.value = 1
            d.disp_st_sq_idx.value = st_disp[0]
            d.s_disp_st_tid.value = st_disp[1]
            d.s_disp_st_rob.value = st_disp[2]
            # Dispatch a fence where the order mask marks the entry, so both views agree
            if hasattr(d, "s_disp_st_op"):
                d.s_disp_st_op.value = SOP_FENCE if (self.order_mask >> st_disp[0]) & 1 else SOP_STORE

        # Finish or re-run loads waiting for their launch
        done_vec = rerun_vec = 0
        for ld in self.loads.values():
            if ld.state == "VERIFY" and ld.verify_from <= c and ld.idx not in killed \
                    and rng.random() < 0.2:
                if rng.random() < 0.5:
                    done_vec |= 1 << ld.idx
                    ld.state, ld.done_cycle = "DONE_WB", c
                    self.stats["verified"] += 1
                else:
                    rerun_vec |= 1 << ld.idx
                    ld.state, ld.ready_at = "READY", c + 1
                    self.stats["reruns"] += 1
        d.vf_done_vec.value = done_vec
        d.vf_rerun_vec.value = rerun_vec

        # Tell E1 which loads recorded last cycle wait for a launch
        verify = 0
        for k, ld, _ in self.recorded:
            if rng.random() < 0.05:
                verify |= 1 << k
        d.look_verify.value = verify

        # Pick loads for the issue ports
        waiting = [ld for ld in self.loads.values()
                   if ld.state == "WAIT" and ld.born < c and ld.idx not in killed]
        issuing = rng.sample(waiting, min(len(waiting), rng.choice([0, 1, 1, 2])))
        fresh = []
        if dispatched and len(issuing) < 2 and rng.random() < 0.15:
            fresh.append(rng.choice(dispatched)[0])
        await Timer(1, "ns")

        # Check the E1 issue check and settle the loads recorded last cycle
        for k, ld, cause in self.recorded:
            seen_idx = field(int(d.look_lq_idx.value), k, IDX_W)
            assert seen_idx == ld.idx, f"{self.name}: cycle {c} E1 index {seen_idx}, model {ld.idx}"
            seen = field(int(d.look_blocked.value), k, 1)
            assert seen == int(self.blocked(ld)), \
                f"{self.name}: cycle {c} entry {ld.idx} blocked {seen}, model {int(self.blocked(ld))}"
            if ld.idx in killed:
                continue
            if (verify >> k) & 1:
                ld.state, ld.cause, ld.verify_from = "VERIFY", PARK_VERIFY, c + 1
            elif self.blocked(ld):
                ld.state, ld.cause, ld.park_from = "PARK", PARK_STORES, c + 1
                self.stats["issue_blocked"] += 1
            elif cause is not None:
                ld.state, ld.cause, ld.ready_at = "READY", cause, c + 1
            else:
                ld.state = "FLIGHT"
                self.pipe.append((ld.idx, c + 2, False))
            ld.wait, ld.high = 0, 0

        # Record the issued loads
        pipe_slots = 2
        rec = {"valid": 0, "idx": 0, "va": 0, "park": 0, "cause": 0}
        self.recorded = []
        for k, ld in enumerate(issuing):
            ld.va = rng.getrandbits(VA_W)
            rec["valid"] |= 1 << k
            rec["idx"] |= ld.idx << (IDX_W * k)
            rec["va"] |= ld.va << (VA_W * k)
            if rng.random() < 0.15 or pipe_slots == 0:
                cause = rng.choice([PARK_ARB, PARK_BANK])
                rec["park"] |= 1 << k
                rec["cause"] |= cause << (4 * k)
            else:
                cause = None
                pipe_slots -= 1
            ld.state = "ISSUED"
            self.recorded.append((k, ld, cause))

        # Issue a load in its dispatch cycle on the next port. Its entry is created below.
        issued_now = []
        for k, idx in enumerate(fresh, start=len(issuing)):
            va = rng.getrandbits(VA_W)
            rec["valid"] |= 1 << k
            rec["idx"] |= idx << (IDX_W * k)
            rec["va"] |= va << (VA_W * k)
            if rng.random() < 0.15 or pipe_slots == 0:
                cause = rng.choice([PARK_ARB, PARK_BANK])
                rec["park"] |= 1 << k
                rec["cause"] |= cause << (4 * k)
            else:
                cause = None
                pipe_slots -= 1
            issued_now.append((k, idx, va, cause))
        d.rec_valid.value = rec["valid"]
        d.rec_lq_idx.value = rec["idx"]
        d.rec_va.value = rec["va"]
        d.rec_park.value = rec["park"]
        d.rec_cause.value = rec["cause"]

        # Check the replay offers and take some
        offered = set()
        take = 0
        rpl_valid = int(d.rpl_valid.value)
        for k in range(2):
            if not (rpl_valid >> k) & 1:
                continue
            idx = field(int(d.rpl_lq_idx.value), k, IDX_W)
            ld = self.loads.get(idx)
            assert ld is not None, f"{self.name}: cycle {c} offer of dead entry {idx}"
            assert ld.state == "READY" and ld.ready_at <= c - OFFER_DELAY, \
                f"{self.name}: cycle {c} offer of entry {idx} in state {ld.state}"
            assert field(int(d.rpl_tid.value), k, 1) == ld.tid
            assert field(int(d.rpl_rob.value), k, ROB_W) == ld.rob
            assert field(int(d.rpl_size.value), k, 2) == ld.size
            assert field(int(d.rpl_signed.value), k, 1) == ld.signed
            assert field(int(d.rpl_va.value), k, VA_W) == ld.va, f"{self.name}: offer va"
            assert field(int(d.rpl_prefault.value), k, 2) == ld.fault, \
                f"{self.name}: cycle {c} entry {idx} prefault " \
                f"{field(int(d.rpl_prefault.value), k, 2)}, model {ld.fault}"
            if ld.fault != FAULT_NONE:
                fault_va = (((ld.va >> 3) + 1) << 3) & ((1 << VA_W) - 1) if ld.high else ld.va
                assert field(int(d.rpl_prefault_va.value), k, VA_W) == fault_va, \
                    f"{self.name}: prefault va"
            # The arbiter drops an offer that the flush of its cycle removes
            if idx in killed:
                continue
            offered.add(idx)
            self.stats["offers"] += 1
            if pipe_slots > 0 and rng.random() < 0.7:
                pipe_slots -= 1
                take |= 1 << k
                ld.state = "FLIGHT"
                self.pipe.append((idx, c + 3, ld.fault != FAULT_NONE))
                self.stats["replays"] += 1
                if ld.fault != FAULT_NONE:
                    self.stats["prefaults"] += 1
                self.stats["max_ready_wait"] = max(self.stats["max_ready_wait"],
                                                   c - ld.ready_at)
        d.rpl_take.value = take

        # Check oldest-first within a thread, allowing the pick its candidate stage
        for idx in offered:
            ld = self.loads[idx]
            for other in self.loads.values():
                if (other.tid == ld.tid and other.state == "READY" and older(other.rob, ld.rob)
                        and other.idx not in offered and other.idx not in killed):
                    passed = c - max(other.ready_at, self.offer_hist.get(other.idx, -1) + 1)
                    self.stats["max_pass_age"] = max(self.stats["max_pass_age"], passed)
                    assert passed < PASS_WINDOW, \
                        f"{self.name}: cycle {c} offer {idx} passes older {other.idx} after {passed} cycles"
        for idx in offered:
            self.offer_hist[idx] = c
        await Timer(1, "ns")

        # Check the entries freed in the previous cycle
        expected = set(commits) | (killed & set(self.loads))
        seen_freed = int(d.lq_freed.value)
        seen = {i for i in range(LQ_DEPTH) if (seen_freed >> i) & 1}
        assert seen == self.freed_next, f"{self.name}: cycle {c} freed {sorted(seen)}, " \
                                        f"model {sorted(self.freed_next)}"
        self.freed_next = expected
        for idx in expected:
            del self.loads[idx]
            self.lq_free[idx] = c
        self.stats["committed"] += len(commits)

        # Advance the model to the end of the cycle
        self.advance(c, ev)

        # Create the dispatched entries
        self.predictions = [idx for idx, *_ in dispatched]
        for idx, tid, rob, size, sign in dispatched:
            blockset = {s.idx for s in self.stores.values()
                        if s.tid == tid and s.blocking and s.idx not in ev.release}
            if st_disp and st_disp[1] == tid and older(st_disp[2], rob):
                blockset.add(st_disp[0])
            self.loads[idx] = Load(idx, tid, rob, size, sign, blockset, c)
            self.stats["dispatched"] += 1
        for k, idx, va, cause in issued_now:
            ld = self.loads[idx]
            ld.va = va
            ld.state = "ISSUED"
            self.recorded.append((k, ld, cause))
            self.stats["dispatch_issues"] += 1
        if st_disp:
            self.stores[st_disp[0]] = Store(*st_disp)
            del self.sq_free[st_disp[0]]
        for idx, *_ in dispatched:
            del self.lq_free[idx]

        # Watch every load for progress
        for ld in self.loads.values():
            assert c - ld.born < LOAD_LIFE_LIMIT, f"{self.name}: entry {ld.idx} stuck in {ld.state}"
            if ld.state == "READY":
                assert c - ld.ready_at < READY_WAIT_LIMIT, \
                    f"{self.name}: entry {ld.idx} ready since {ld.ready_at} and never replayed"

    def advance(self, c, ev):
        """Apply this cycle's wake events and registered writebacks to the model."""
        for idx, wait in self.arrivals:
            ld = self.loads.get(idx)
            if ld is not None:
                kept = {s for s in ld.blockset if (wait | self.order_mask) >> s & 1}
                self.stats["released_by_prediction"] += len(ld.blockset - kept)
                ld.blockset = kept
        for ld in self.loads.values():
            # Wake parked entries
            if ld.state == "PARK" and ld.park_from <= c:
                if ld.cause in LEVEL_CAUSES:
                    if not self.blocked(ld):
                        ld.state, ld.ready_at = "READY", c + 1
                elif ld.cause in EVENT_CAUSES:
                    hit, fault = ev.match(ld.cause, ld.wait, ld.tid)
                    if hit:
                        ld.state, ld.ready_at, ld.fault = "READY", c + 1, fault
                        if ld.cause == PARK_MSHR_FULL:
                            self.stats["full_wakes"] += 1
                else:
                    ld.state, ld.ready_at = "READY", c + 1

            # Apply a writeback from the cycle before, with its event window
            elif ld.state == "PENDWB" and ld.wb_cycle == c - 1:
                c0 = ld.wb_cycle
                if ld.cause in LEVEL_CAUSES:
                    ld.state, ld.park_from = "PARK", c + 1
                elif ld.cause in EVENT_CAUSES:
                    hit = False
                    fault = FAULT_NONE
                    # A walk slot holds the load's own walk only from E3, so earlier answers of
                    # the slot belong to another walk
                    first = c0 if ld.cause == PARK_TLB else c0 - 2
                    for e in range(first, c0 + 2):
                        past = self.events.get(e)
                        if past is None:
                            continue
                        h, f = past.match(ld.cause, ld.wait, ld.tid)
                        hit |= h
                    for e in (c0 + 1, c0):
                        past = self.events.get(e)
                        if past is not None and fault == FAULT_NONE:
                            h, f = past.match(ld.cause, ld.wait, ld.tid)
                            if h:
                                fault = f
                    if hit:
                        ld.state, ld.ready_at, ld.fault = "READY", c + 1, fault
                        self.stats["bypass"] += 1
                    else:
                        ld.state, ld.park_from = "PARK", c + 1
                else:
                    ld.state, ld.ready_at = "READY", c + 1
            elif ld.state == "DONE_WB" and ld.done_cycle == c - 1:
                ld.state = "DONE"

            # Drop resolved or released stores from the older-store set
            ld.blockset = {s for s in ld.blockset
                           if s in self.stores and self.stores[s].blocking and s not in ev.release}
            ld.offered_last = False

    def report(self):
        self.dut._log.info(f"{self.name} cycle {self.cycle}: {self.stats}")


async def start(dut, seed, name):
    bench = Bench(dut, seed, name)
    bench.idle()
    dut.rst_n.value = 0
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await bench.step(traffic=False, reset=True)
    return bench


async def run_traffic(bench, cycles, flush_rate=0.01):
    for n in range(cycles):
        await bench.step(traffic=True, flush_rate=flush_rate)
        if n % 1000 == 999:
            bench.report()


async def drain(bench, limit=3000):
    for _ in range(limit):
        if not bench.loads and not any(bench.program):
            return
        await bench.step(traffic=False, flush_rate=0.0)
    assert False, f"{bench.name}: queue did not drain, {len(bench.loads)} loads left"


@cocotb.test()
async def random_traffic(dut):
    """Dispatch, issue, park, wake, replay, commit and flush against the model."""
    bench = await start(dut, 1001, "random_traffic")
    await run_traffic(bench, 6600)
    await drain(bench)
    bench.report()
    assert bench.stats["committed"] > 1000, "too few loads committed"
    assert bench.stats["reused_when_freed"] > 20, "too few entries dispatched in their lq_freed cycle"
    assert bench.stats["replays"] > 500 and bench.stats["prefaults"] > 10
    assert bench.stats["bypass"] > 20, "no park met its wake event"
    assert bench.stats["issue_blocked"] > 20, "too few issued loads parked on older stores in E1"
    assert bench.stats["verified"] > 5 and bench.stats["reruns"] > 5, "too few launch waits ended"
    assert bench.stats["dispatch_issues"] > 150, "too few loads issued in their dispatch cycle"


@cocotb.test()
async def predicted_waits(dut):
    """Dependence predictions one cycle after dispatch narrow the older-store wait, never for
    entries marked as fences or atomics."""
    bench = await start(dut, 1004, "predicted_waits")
    bench.predict = True
    bench.order_mask = bench.rng.getrandbits(SQ_DEPTH) & bench.rng.getrandbits(SQ_DEPTH)
    await run_traffic(bench, 4000)
    await drain(bench)
    bench.report()
    assert bench.stats["committed"] > 500, "too few loads committed"
    assert bench.stats["released_by_prediction"] > 200, "too few waits dropped by a prediction"


@cocotb.test()
async def mshr_credit_wakes(dut):
    """Many loads park for an MSHR credit, and only the credit wakes of their own thread wake them."""
    bench = await start(dut, 1005, "mshr_credit_wakes")
    bench.free_any_rate = 0.0
    bench.credit_wake_rate = 0.03
    bench.full_rate = 0.5
    await run_traffic(bench, 3000)
    await drain(bench)
    bench.report()
    assert bench.stats["committed"] > 250 * THREADS, "too few loads committed"
    assert bench.stats["full_wakes"] > 200, "too few MSHR_FULL parks woken by a credit wake"


@cocotb.test()
async def flush_storm(dut):
    """Frequent flushes on both threads while loads are parked and on offer."""
    bench = await start(dut, 1002, "flush_storm")
    await run_traffic(bench, 3000, flush_rate=0.08)
    await drain(bench)
    bench.report()
    assert bench.stats["flushed"] > 100, "too few loads flushed"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with every state in use, then dispatch in the first cycle after reset."""
    bench = await start(dut, 1003, "reset_mid_traffic")
    await run_traffic(bench, 1500)
    assert bench.loads, "queue empty before reset"
    for _ in range(3):
        await bench.step(traffic=False, reset=True)
    bench.clear()
    await bench.step(traffic=True)
    assert int(bench.dut.rpl_valid.value) == 0, "offer right after reset"
    await run_traffic(bench, 1500)
    await drain(bench)
    bench.report()
