# Top-level testbench environment

import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "models"))

from tky_l2_model import L2Config, L2Model  # noqa: E402
from tky_lap_model import LapModel  # noqa: E402
from tky_ref_model import (AMO_FUNCS, FAULT_NONE, MASK64, RPL_ADDR, RPL_NAMES, SIZE_CODE, Context,  # noqa: E402
                           ContextSlots, Op, RefModel, initial_byte)
from tky_walker_model import WalkerConfig, WalkerModel  # noqa: E402

SOP_CODE = {"store": 0, "amo": 1, "lr": 2, "sc": 3, "fence": 4}
ATOMIC_KINDS = ("amo", "lr", "sc")
AQ = 2
RL = 1
ROB_W = 8
LQ_IDX_W = 6
SQ_IDX_W = 6
PC_W = 64
XLEN = 64
ASID_W = 16
PRIV_W = 2
PRIV_M = 3

REG_SSBD = 0x00C
REG_CLEAR_INTERVAL = 0x010
REG_CTX_FLUSH = 0x014

# A store address is in the SQ two cycles after the port takes it (S2)
STORE_ADDR_KNOWN = 2

# Issue cycle of a load whose base is not produced yet
OPERAND_NEVER = 1 << 62


def bits(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


@dataclass
class ProgOp:
    kind: str
    va: int = 0
    size: int = 8
    signed: bool = False
    data: int = 0
    pc: int = 0
    expect: int = None
    # Issue delay after the dispatch cycle; -1 issues in the dispatch cycle itself
    delay: int = None
    addr_delay: int = None
    data_delay: int = None
    index: int = -1
    amo: str = "swap"
    aqrl: int = 0
    # Compare ops without their producers, because a loop's chain of producers is long
    after: object = field(default=None, compare=False)
    after_delay: int = 0
    address_from: bool = False
    # Dispatch a load on load slot 1 with slot 0 idle
    port: int = None


@dataclass(eq=False)
class Slot:
    prog: ProgOp
    ref: Op
    tid: int
    rob: int
    wrong_path: bool = False
    lq_idx: int = None
    sq_idx: int = None
    issue_at: int = 0
    addr_at: int = 0
    data_at: int = 0
    dispatch_cycle: int = 0
    issue_cycle: int = None
    sta_cycle: int = None
    std_cycle: int = None
    result: tuple = None
    completion: tuple = None
    commit_sent: bool = False
    base: int = 0
    offset: int = 0
    older_stores: list = None
    entry_cycle: int = None
    access_cycle: int = None
    early: bool = False
    unknown_at_issue: bool = False
    launch_cycle: int = None
    pred_result: tuple = None
    verified: bool = False
    ssbd: bool = False
    va: int = None
    producer: object = None


@dataclass(eq=False)
class PendingReplay:
    rob: int
    cause: int
    slot: Slot
    since: int
    due: int


@dataclass
class CoreConfig:
    seed: int = 1
    max_inflight: int = 96
    operand_delay: tuple = (0, 12)
    flush_rate: float = 0.0
    wrong_path_rate: float = 0.0
    wrong_path_len: tuple = (1, 6)
    wrong_path_threads: tuple = (0, 1)
    commit_rate: float = 1.0
    flush_waits_for_offers: bool = True
    replay_delay: tuple = (1, 16)
    commit_on_sample: bool = False
    redispatch_delay: int = 0
    lone_load_slot_one: float = 0.0


class CoreModel:
    """In-order dispatch, out-of-order issue, in-order commit, checked against the reference model."""

    def __init__(self, env, cfg):
        self.env = env
        self.dut = env.dut
        self.cfg = cfg
        self.rng = random.Random(cfg.seed)
        self.threads = env.threads
        self.programs = [[] for _ in range(self.threads)]
        self.junk = [None] * self.threads
        self.latencies = []
        self.stats = dict(dispatched=0, issued=0, loads_committed=0, stores_committed=0,
                          fences=0, flushes=0, faults=0, replays=0, wrong_path=0, cancels=0)
        self.stats.update({f"replay_{name}": 0 for name in RPL_NAMES.values()})
        self.replay_log = []
        self.speculation_log = []
        self.trail = {}
        self.lap = LapModel(self.threads)
        self.context_slots = ContextSlots(self.threads)
        self.ssbd = 0
        self.lap_stats = dict(launches=0, pred_results=0, verified=0, reruns=0, addr_replays=0, discarded=0)
        self.hold_commit = [False] * self.threads
        self.hold_dispatch = [False] * self.threads
        self.hold_issue = False
        self.commit_held = set()
        self.result_log = []
        self.stc_log = []
        self.commit_log = []
        self._reset_state()

    def _reset_state(self):
        self.inflight = [[] for _ in range(self.threads)]
        self.prog_index = [0] * self.threads
        self.rob_next = [0] * self.threads
        self.wrong_flush = [None] * self.threads
        self.lq_owner = {}
        self.sq_owner = {}
        self.wakeups = [{}, {}]
        self.cancels = [set(), set()]
        self.removed_now = set()
        self.flushed_at = {}
        self.replay = [None] * self.threads
        self.replay_seen = [None] * self.threads
        self.lap_events = dict(dispatches=[], commits=[], issues=[], flushes=[], partition_flushes=[])
        self.resume_at = [0] * self.threads

        # Reset clears the predictor and the context slots; each thread takes a slot again
        self.lap.reset()
        self.context_slots.reset()
        for tid in range(self.threads):
            context = self.env.ref.ctx[tid]
            translated = context.sv39 and context.priv != PRIV_M
            self.context_slots.select(tid, context.priv, context.asid if translated else 0)
        self._withdrawn = set()
        self._committed_now = []
        self.last_progress = self.env.cycle
        self.turn = 0
        self._issue_held = [None, None]
        self._issue_slots = [None, None]
        self._sta_slot = None
        self._std_slot = None

    def load_program(self, tid, ops):
        for index, op in enumerate(ops):
            op.index = index
        self.programs[tid] = list(ops)
        self.prog_index[tid] = 0

    def append_fences(self):
        for tid in range(self.threads):
            program = self.programs[tid]
            if program and program[-1].kind != "fence":
                program.append(ProgOp("fence", index=len(program)))

    def thread_done(self, tid):
        return self.prog_index[tid] >= len(self.programs[tid]) and not self.inflight[tid]

    def done(self):
        return all(self.thread_done(t) for t in range(self.threads))

    # Per-cycle drive

    def drive_idle(self):
        dut = self.dut
        for name in ("s_disp_ld_valid", "s_disp_st_valid", "s_ldis_valid", "s_sta_valid", "s_std_valid",
                     "s_ldcmt_valid", "s_stcmt_valid", "s_flush_valid"):
            getattr(dut, name).value = 0

    def drive(self):
        now = self.env.cycle
        dut = self.dut
        self.removed_now = set()
        self._withdrawn = set()
        self._committed_now = []
        self.drive_idle()
        self._watch_replay(now)
        flushed = self._drive_flush(now)
        self._drive_commit(now, flushed)
        self._drive_dispatch(now, flushed)
        self._drive_issue(now, flushed)
        self._drive_store_ports(now, flushed)
        dut.s_disp_ld_valid.value = self._disp_ld_valid
        dut.s_ldis_valid.value = self._issue_valid

    def _slot_index(self, tid, rob):
        for index, slot in enumerate(self.inflight[tid]):
            if slot.rob == rob:
                return index
        return None

    def _flush_point(self, tid, now):
        """Pick the oldest reason to flush this thread this cycle: (index, skip, reason)."""
        window = self.inflight[tid]
        if not window:
            return None
        head = window[0]
        candidates = []
        if head.wrong_path:
            candidates.append((0, False, "wrong path"))
        if head.result is not None and head.result[0] != FAULT_NONE:
            candidates.append((0, True, "load fault"))
        if head.completion is not None and head.completion[0] != FAULT_NONE:
            candidates.append((0, True, "store fault"))
        pending = self.replay[tid]
        if pending is not None and now >= pending.due:
            candidates.append((window.index(pending.slot), False, "replay"))
        if self.wrong_flush[tid] is not None and self.wrong_flush[tid][0] <= now:
            index = self._slot_index(tid, self.wrong_flush[tid][1])
            if index is not None:
                candidates.append((index, False, "wrong path"))
        if not candidates and self.cfg.flush_rate and self.rng.random() < self.cfg.flush_rate:
            movable = [i for i, s in enumerate(window) if not s.commit_sent and not s.wrong_path]
            if movable:
                candidates.append((self.rng.choice(movable), False, "random"))
        if not candidates:
            return None
        point = min(candidates, key=lambda c: c[0])

        # Hold the flush while an offer of a removed op waits for ready, because the port
        # must keep an offer until it is taken and must not send it after the flush.
        # A replay that is due goes ahead anyway, because the response bound is fixed,
        # and the offer stays up in the flush cycle and is withdrawn in the next.
        removed = window[point[0]:]
        offers = [self._sta_slot, self._std_slot] + list(self._issue_held)
        waiting = [o for o in offers if o and any(o is s for s in removed)]
        if not waiting:
            return point
        if point[2] == "replay" or (pending is not None and now >= pending.due):
            self._withdrawn.update(waiting)
            return point
        if self.cfg.flush_waits_for_offers:
            return None
        return point

    def _drive_flush(self, now):
        flushed = set()
        valid = 0
        robs = [0] * self.threads
        for tid in range(self.threads):
            point = self._flush_point(tid, now)
            if point is None:
                continue
            index, skip, reason = point
            window = self.inflight[tid]
            slot = window[index]
            if skip:
                self._check_fault(slot)
            removed = window[index:]
            self.inflight[tid] = window[:index]
            if reason != "replay":
                self.env.ref.flush(tid, slot.ref.seq)
            self.lap_events["flushes"].append((tid, slot.ref.seq))
            self.resume_at[tid] = now + 1 + self.cfg.redispatch_delay
            real = [s for s in removed if not s.wrong_path]
            if skip:
                self.prog_index[tid] = slot.prog.index + 1
            elif real:
                self.prog_index[tid] = real[0].prog.index
            self.rob_next[tid] = slot.rob
            for gone in removed:
                if gone.lq_idx is not None:
                    self.lq_owner.pop(gone.lq_idx, None)
                    self.removed_now.add(("ld", tid, gone.lq_idx, gone.rob))
                if gone.sq_idx is not None:
                    self.sq_owner.pop(gone.sq_idx, None)
                    self.removed_now.add(("st", tid, gone.sq_idx, gone.rob))
                self.flushed_at[(tid, gone.rob)] = now
            if not any(s.wrong_path for s in self.inflight[tid]):
                self.wrong_flush[tid] = None
                self.junk[tid] = None
            else:
                self.junk[tid] = []
            pending = self.replay[tid]
            if reason == "replay":
                self.env.ref.replay(tid, slot.ref.seq, pending.cause)
                self.stats["replays"] += 1
                self.stats[f"replay_{RPL_NAMES[pending.cause]}"] += 1
                self.replay_log.append((pending.since, now, tid, pending.rob, pending.cause))
                self.note(slot.prog, "replay", (now, pending.cause))
            if pending is not None and pending.slot in removed:
                self.replay[tid] = None
            self.stats["flushes"] += 1
            self.env.log_flush(tid, slot.rob, reason)
            valid |= 1 << tid
            robs[tid] = slot.rob
            flushed.add(tid)
        self.dut.s_flush_valid.value = valid
        self.dut.s_flush_rob.value = pack(robs, ROB_W)
        return flushed

    def _watch_replay(self, now):
        """Follow the replay request of each thread and pick the cycle of the core's flush."""
        dut = self.dut
        valid = int(dut.m_rpl_valid.value)
        robs = int(dut.m_rpl_rob.value)
        causes = int(dut.m_rpl_cause.value)
        for tid in range(self.threads):
            held = self.replay[tid]
            if not (valid >> tid) & 1:
                self.replay[tid] = None
                continue
            rob = bits(robs, tid, ROB_W)
            cause = bits(causes, tid, 2)
            window = self.inflight[tid]
            index = self._slot_index(tid, rob)
            if index is None:
                self.env.error(f"replay request names ROB {rob} of thread {tid}, not in flight")
                self.replay[tid] = None
                continue
            slot = window[index]
            if slot.commit_sent:
                self.env.error(f"replay request names committed ROB {rob} of thread {tid}")
            live = held is not None and held.slot in window
            if live and held.slot is slot:
                continue
            if live and index > window.index(held.slot):
                self.env.error(f"replay request of thread {tid} moved from ROB {held.rob} to younger ROB {rob}")
            if cause == RPL_ADDR:
                self._check_addr_replay(slot)
            low, high = self.cfg.replay_delay
            self.replay[tid] = PendingReplay(rob, cause, slot, now, now + self.rng.randint(low, high))

    def _check_commit_gate(self):
        """No op at or after a pending replay request may be committed."""
        for slot in self._committed_now:
            pending = self.replay[slot.tid]
            if pending is not None and slot.ref.seq >= pending.slot.ref.seq:
                self.env.error(f"thread {slot.tid} ROB {slot.rob} committed at or past the replay "
                               f"request at ROB {pending.rob}")

    def _check_fault(self, slot):
        ref = self.env.ref
        seen = slot.result if slot.result is not None else slot.completion
        expected = ref.expected(slot.ref)
        if slot.wrong_path:
            return
        if expected.fault != seen[0] or expected.value != seen[1]:
            self.env.error(f"thread {slot.tid} ROB {slot.rob} {slot.prog.kind} va {slot.prog.va:#x}: "
                           f"expected {expected}, seen fault {seen[0]} value {seen[1]:#x}")
        self.stats["faults"] += 1
        self.env.progress()

    def _drive_commit(self, now, flushed):
        dut = self.dut
        ld_ports = []
        st_ports = []
        ready = int(dut.s_stcmt_ready.value)
        order = list(range(self.threads))
        if self.turn:
            order.reverse()
        self.turn ^= 1
        for tid in order:
            if tid in flushed or self.hold_commit[tid]:
                continue
            if self.cfg.commit_rate < 1.0 and self.rng.random() >= self.cfg.commit_rate:
                continue
            stores_this_thread = 0
            barrier = self.replay[tid].slot if self.replay[tid] is not None else None
            if self.cfg.commit_on_sample:
                barrier = self.replay_seen[tid]
            for slot in list(self.inflight[tid]):
                if slot.wrong_path or slot is barrier:
                    break
                kind = slot.prog.kind
                if kind == "load":
                    if slot.result is None or slot.result[0] != FAULT_NONE or len(ld_ports) == 2:
                        break
                    self._commit_load(slot)
                    self._committed_now.append(slot)
                    self.lap_events["commits"].append((slot.lq_idx, slot.va))
                    ld_ports.append(slot.lq_idx)
                elif kind == "store":
                    if (slot.completion is None or slot.completion[0] != FAULT_NONE or len(st_ports) == 2
                            or not (ready >> tid) & 1 or stores_this_thread == 2):
                        break
                    self.env.ref.commit(slot.ref)
                    self.commit_log.append((self.env.cycle, tid, slot.prog, None, None))
                    self._committed_now.append(slot)
                    st_ports.append(slot.sq_idx)
                    stores_this_thread += 1
                    self.inflight[tid].remove(slot)
                    self.sq_owner.pop(slot.sq_idx, None)
                    self.stats["stores_committed"] += 1
                    self.env.progress()
                else:
                    if id(slot.prog) in self.commit_held:
                        break
                    if slot.prog.kind in ATOMIC_KINDS:
                        if slot.completion is not None and slot.completion[0] != FAULT_NONE:
                            break
                        if slot.commit_sent and slot.completion is not None:
                            self._retire_atomic(slot)
                            continue

                        # Commit an atomic only once its address and operand have been taken, as a
                        # core does when the atomic reaches the head with its registers read
                        if slot.sta_cycle is None or (slot.prog.kind != "lr" and slot.std_cycle is None):
                            break
                    if slot.commit_sent:
                        if slot.completion is None:
                            break
                        self.env.ref.commit(slot.ref)
                        self.commit_log.append((self.env.cycle, tid, slot.prog, None, None))
                        self.inflight[tid].remove(slot)
                        self.sq_owner.pop(slot.sq_idx, None)
                        self.stats["fences"] += 1
                        self.env.progress()
                        continue
                    if len(st_ports) == 2 or not (ready >> tid) & 1:
                        break
                    slot.commit_sent = True
                    self._committed_now.append(slot)
                    st_ports.append(slot.sq_idx)
                    break
        self._check_commit_gate()
        dut.s_ldcmt_valid.value = (1 << len(ld_ports)) - 1
        dut.s_ldcmt_lq_idx.value = pack(ld_ports + [0, 0], LQ_IDX_W)
        dut.s_stcmt_valid.value = (1 << len(st_ports)) - 1
        dut.s_stcmt_sq_idx.value = pack(st_ports + [0, 0], SQ_IDX_W)

    def _retire_atomic(self, slot):
        """Check an AMO, LR or SC completion against the model and retire it."""
        ref = self.env.ref
        fault, value, cycle = slot.completion
        error = ref.check_atomic(slot.ref, fault, value)
        if error is None and slot.prog.expect is not None and value != slot.prog.expect:
            error = f"trace value {slot.prog.expect:#018x}, seen {value:#018x}"
        if error:
            self.env.error(f"thread {slot.tid} ROB {slot.rob} {slot.prog.kind} va {slot.prog.va:#x}: {error}")
        ref.commit(slot.ref, observed=value if slot.prog.kind != "lr" else None)
        self.commit_log.append((self.env.cycle, slot.tid, slot.prog, value, cycle))
        self.inflight[slot.tid].remove(slot)
        self.sq_owner.pop(slot.sq_idx, None)
        self.stats["atomics"] = self.stats.get("atomics", 0) + 1
        self.env.progress()

    def _commit_load(self, slot):
        ref = self.env.ref
        fault, value, cycle = slot.result
        if slot.ref.result != (fault, value & MASK64):
            self.env.error(f"thread {slot.tid} ROB {slot.rob}: committed result is not the latest reported")
        if slot.pred_result is not None and not slot.verified:
            self.env.error(f"thread {slot.tid} ROB {slot.rob}: predicted data on a wrong address was sent and the "
                           "load reached commit without an address-mispredict replay")
        error = ref.check_load(slot.ref, fault, value)
        if error is None and slot.prog.expect is not None and value != slot.prog.expect:
            error = f"trace value {slot.prog.expect:#018x}, seen {value:#018x}"
        if error:
            self.env.error(f"thread {slot.tid} ROB {slot.rob} load va {slot.va:#x} size {slot.prog.size}: {error}")
        ref.commit(slot.ref)
        self.commit_log.append((self.env.cycle, slot.tid, slot.prog, value, slot.issue_cycle))
        self.inflight[slot.tid].remove(slot)
        self.lq_owner.pop(slot.lq_idx, None)
        self.stats["loads_committed"] += 1
        self._measure_speculation(slot)
        self.env.progress()

    def _next_op(self, tid, now):
        """Return (ProgOp, wrong_path) for the thread's next op, or None."""
        if self.junk[tid]:
            return self.junk[tid][0], True
        if self.wrong_flush[tid] is not None:
            return None
        if self.prog_index[tid] >= len(self.programs[tid]):
            return None
        op = self.programs[tid][self.prog_index[tid]]
        if (self.cfg.wrong_path_rate and op.kind != "fence" and tid in self.cfg.wrong_path_threads
                and self.rng.random() < self.cfg.wrong_path_rate and self.env.junk_gen is not None):
            count = self.rng.randint(*self.cfg.wrong_path_len)
            self.junk[tid] = [self.env.junk_gen(tid, self.rng) for _ in range(count)]
            self.stats["wrong_path"] += 1
            return self.junk[tid][0], True
        return op, False

    def _consume(self, tid, wrong, slot, now):
        if wrong:
            self.junk[tid].pop(0)
            if self.wrong_flush[tid] is None:
                self.wrong_flush[tid] = (now + self.rng.randint(3, 30), slot.rob)
        else:
            self.prog_index[tid] += 1

    def _new_slot(self, tid, op, wrong, now):
        ref_op = Op(op.kind, tid=tid, va=op.va & MASK64, size=op.size, data=op.data, signed=op.signed,
                    pc=op.pc, amo=op.amo)
        self.env.ref.dispatch(ref_op)
        slot = Slot(op, ref_op, tid, self.rob_next[tid], wrong_path=wrong, dispatch_cycle=now)
        self.rob_next[tid] = (self.rob_next[tid] + 1) & 0xFF
        low, high = self.cfg.operand_delay
        slot.issue_at = now + 1 + (op.delay if op.delay is not None else self.rng.randint(low, high))
        slot.addr_at = now + 1 + (op.addr_delay if op.addr_delay is not None else self.rng.randint(low, high))
        slot.data_at = now + 1 + (op.data_delay if op.data_delay is not None else self.rng.randint(low, high))
        slot.offset = self.rng.randint(-2048, 2047)
        slot.base = (op.va - slot.offset) & MASK64
        slot.va = op.va & MASK64
        self.note(op, "dispatch", now)
        if op.after is not None:
            self._chain(slot, tid, now)
        if op.kind == "load":
            slot.older_stores = [s for s in self.inflight[tid] if s.prog.kind == "store"]
            slot.ssbd = bool((self.ssbd >> (4 * tid + self.env.ref.ctx[tid].priv)) & 1)
        self.inflight[tid].append(slot)
        self.stats["dispatched"] += 1
        return slot

    # Operands produced by an older op

    def _chain(self, slot, tid, now):
        """Hold a load whose base comes from an older op until that op produces it.

        With address_from the base is the producer's loaded value and prog.va is added to it, otherwise
        the base is ready after_delay cycles after the producer issued.
        """
        op = slot.prog
        slot.issue_at = OPERAND_NEVER
        for older in reversed(self.inflight[tid]):
            if older.prog is op.after:
                slot.producer = older
                return
        value = None
        for _, _, logged, committed, _ in reversed(self.commit_log):
            if logged is op.after:
                value = committed
                break
        self._operand_ready(slot, value, now)

    def _operand_ready(self, slot, value, now):
        op = slot.prog
        slot.producer = None
        slot.issue_at = now + 1 + op.after_delay
        if op.address_from:
            if value is None:
                self.env.error(f"thread {slot.tid} ROB {slot.rob}: producer of the base left no value")
                value = 0
            slot.va = (value + op.va) & MASK64
            slot.base = (slot.va - slot.offset) & MASK64
            self.env.ref.readdress(slot.ref, slot.va)
            self.note(op, "address", slot.va)

    def _resolve_operands(self, now):
        for tid in range(self.threads):
            for slot in self.inflight[tid]:
                producer = slot.producer
                if producer is None:
                    continue
                if slot.prog.address_from:
                    seen = producer.pred_result or producer.result
                    if seen is not None:
                        self._operand_ready(slot, seen[1], now)
                elif producer.issue_cycle is not None:
                    slot.producer = None
                    slot.issue_at = producer.issue_cycle + slot.prog.after_delay

    def _drive_dispatch(self, now, flushed):
        dut = self.dut
        ld_credit = int(dut.s_disp_ld_credit.value)
        st_credit = int(dut.s_disp_st_credit.value)
        for tid in range(self.threads):
            if bits(ld_credit, tid, 2):
                self.stats[f"credit_cycles_t{tid}"] = self.stats.get(f"credit_cycles_t{tid}", 0) + 1
            self.stats[f"inflight_sum_t{tid}"] = self.stats.get(f"inflight_sum_t{tid}", 0) + len(self.inflight[tid])
        lq_offer = [bits(int(dut.s_disp_ld_lq_idx.value), i, LQ_IDX_W) for i in range(2)]
        sq_offer = int(dut.s_disp_st_sq_idx.value)
        ld_slots = []
        lone = False
        st_slot = None
        order = list(range(self.threads))
        self.rng.shuffle(order)
        for tid in order:
            if tid in flushed or self.hold_dispatch[tid] or now < self.resume_at[tid]:
                continue
            loads_left = bits(ld_credit, tid, 2)
            store_left = (st_credit >> tid) & 1
            while True:
                if len(self.inflight[tid]) >= self.cfg.max_inflight:
                    break
                picked = self._next_op(tid, now)
                if picked is None:
                    break
                op, wrong = picked
                if op.kind == "load":
                    if loads_left == 0 or len(ld_slots) == 2 or lone or (op.port == 1 and ld_slots):
                        break
                    slot = self._new_slot(tid, op, wrong, now)
                    port = 1 if op.port == 1 else len(ld_slots)
                    slot.lq_idx = lq_offer[port]
                    if slot.lq_idx in self.lq_owner:
                        self.env.error(f"LQ index {slot.lq_idx} offered while still in use")
                    self.lq_owner[slot.lq_idx] = slot
                    ld_slots.append(slot)
                    loads_left -= 1
                    lone = op.port == 1
                else:
                    if store_left == 0 or st_slot is not None:
                        break
                    slot = self._new_slot(tid, op, wrong, now)
                    slot.sq_idx = sq_offer
                    if slot.sq_idx in self.sq_owner:
                        self.env.error(f"SQ index {slot.sq_idx} offered while still in use")
                    self.sq_owner[slot.sq_idx] = slot
                    st_slot = slot
                    store_left = 0
                self._consume(tid, wrong, slot, now)

        # Move a lone load to slot 1 when its op or the configuration asks for it
        ports = ld_slots + [None] * (2 - len(ld_slots))
        if len(ld_slots) == 1 and (lone or (self.cfg.lone_load_slot_one
                                            and self.rng.random() < self.cfg.lone_load_slot_one)):
            slot = ld_slots[0]
            if not lone:
                del self.lq_owner[slot.lq_idx]
                slot.lq_idx = lq_offer[1]
                if slot.lq_idx in self.lq_owner:
                    self.env.error(f"LQ index {slot.lq_idx} offered on slot 1 while still in use")
                self.lq_owner[slot.lq_idx] = slot
            ports = [None, slot]
            self.stats["lone_slot_one"] = self.stats.get("lone_slot_one", 0) + 1
        self._disp_ld_valid = sum(1 << port for port in range(2) if ports[port] is not None)
        for slot in ld_slots:
            context = self.context_slots.current[slot.tid]
            self.lap_events["dispatches"].append((slot.lq_idx, slot.tid, slot.ref.seq, slot.prog.pc, slot.prog.size,
                                                  0 if context is None else context))
        dut.s_disp_ld_tid.value = pack([s.tid if s else 0 for s in ports], 1)
        dut.s_disp_ld_rob.value = pack([s.rob if s else 0 for s in ports], ROB_W)
        dut.s_disp_ld_pc.value = pack([s.prog.pc if s else 0 for s in ports], PC_W)
        dut.s_disp_ld_size.value = pack([SIZE_CODE[s.prog.size] if s else 0 for s in ports], 2)
        dut.s_disp_ld_signed.value = pack([int(s.prog.signed) if s else 0 for s in ports], 1)
        if st_slot is not None:
            dut.s_disp_st_valid.value = 1
            dut.s_disp_st_tid.value = st_slot.tid
            dut.s_disp_st_rob.value = st_slot.rob
            dut.s_disp_st_pc.value = st_slot.prog.pc
            dut.s_disp_st_size.value = SIZE_CODE.get(st_slot.prog.size, 3)
            dut.s_disp_st_op.value = SOP_CODE[st_slot.prog.kind]
            dut.s_disp_st_amo.value = AMO_FUNCS.index(st_slot.prog.amo) if st_slot.prog.kind == "amo" else 0
            dut.s_disp_st_aqrl.value = st_slot.prog.aqrl if st_slot.prog.kind in ATOMIC_KINDS else 0

    def _live(self, slot):
        return slot is not None and slot in self.inflight[slot.tid]

    def _offered(self, slot):
        """An offer stays up while its op lives, and in the cycle of the flush that removes it."""
        return slot is not None and (slot in self._withdrawn or slot in self.inflight[slot.tid])

    def _drive_issue(self, now, flushed):
        dut = self.dut
        held = [s if self._offered(s) else None for s in self._issue_held]
        if self.hold_issue and not any(held):
            self._issue_slots = [None, None]
            self._issue_valid = 0
            return
        ready = []
        for tid in range(self.threads):
            if tid in flushed:
                continue
            ready.extend(s for s in self.inflight[tid]
                         if s.prog.kind == "load" and s.issue_cycle is None and s.issue_at <= now
                         and (s.dispatch_cycle < now or s.issue_at <= s.dispatch_cycle) and s not in held)
        self.rng.shuffle(ready)

        # Take loads due in their dispatch cycle first, because that cycle is their only chance
        ready.sort(key=lambda s: s.dispatch_cycle == now)
        chosen = list(held)
        for port in range(2):
            if chosen[port] is None and ready and not self.hold_issue:
                chosen[port] = ready.pop()
        self._issue_slots = chosen
        self._issue_valid = sum(1 << port for port in range(2) if chosen[port] is not None)
        dut.s_ldis_lq_idx.value = pack([s.lq_idx if s else 0 for s in chosen], LQ_IDX_W)
        dut.s_ldis_base.value = pack([s.base if s else 0 for s in chosen], XLEN)
        dut.s_ldis_offset.value = pack([s.offset if s else 0 for s in chosen], 12)
        dut.s_ldis_tid.value = pack([s.tid if s else 0 for s in chosen], 1)
        dut.s_ldis_rob.value = pack([s.rob if s else 0 for s in chosen], ROB_W)
        dut.s_ldis_size.value = pack([SIZE_CODE[s.prog.size] if s else 0 for s in chosen], 2)
        dut.s_ldis_signed.value = pack([int(s.prog.signed) if s else 0 for s in chosen], 1)

    def _drive_store_ports(self, now, flushed):
        """Offer one store address and one store data; an offer not taken is held until it is."""
        dut = self.dut
        address_ready = []
        data_ready = []
        for tid in range(self.threads):
            if tid in flushed:
                continue
            for s in self.inflight[tid]:
                if s.prog.kind not in ("store",) + ATOMIC_KINDS or s.dispatch_cycle >= now:
                    continue
                if s.sta_cycle is None and s.addr_at <= now:
                    address_ready.append(s)
                if s.std_cycle is None and s.data_at <= now and s.prog.kind != "lr":
                    data_ready.append(s)
        if not self._offered(self._sta_slot):
            self._sta_slot = self.rng.choice(address_ready) if address_ready else None
        if not self._offered(self._std_slot):
            self._std_slot = self.rng.choice(data_ready) if data_ready else None
        slot = self._sta_slot
        if slot is not None:
            dut.s_sta_valid.value = 1
            dut.s_sta_sq_idx.value = slot.sq_idx
            dut.s_sta_base.value = slot.base
            dut.s_sta_offset.value = slot.offset & 0xFFF
        slot = self._std_slot
        if slot is not None:
            dut.s_std_valid.value = 1
            dut.s_std_sq_idx.value = slot.sq_idx
            dut.s_std_data.value = slot.prog.data & MASK64

    # Per-cycle sample

    def sample(self):
        now = self.env.cycle
        dut = self.dut
        issue_ready = int(dut.s_ldis_ready.value)
        self._issue_held = [None, None]
        for port, slot in enumerate(self._issue_slots):
            if slot is None:
                continue
            if (issue_ready >> port) & 1:
                slot.issue_cycle = now
                slot.unknown_at_issue = self._older_address_unknown(slot, now)
                self.note(slot.prog, "issue", now)
                if self._live(slot):
                    self.lap_events["issues"].append((slot.lq_idx, slot.va))
                self.stats["issued"] += 1
            else:
                self._issue_held[port] = slot
        if self._sta_slot is not None and int(dut.s_sta_ready.value):
            self._sta_slot.sta_cycle = now
            self.note(self._sta_slot.prog, "sta", now)
            self._sta_slot = None
        if self._std_slot is not None and int(dut.s_std_ready.value):
            self._std_slot.std_cycle = now
            self._std_slot = None
        self._sample_loads(now)
        self._sample_completion(now)
        self._sample_replay()
        self._sample_verify(now)
        self._resolve_operands(now)
        self.lap.step(now, **self.lap_events)
        self.lap_events = dict(dispatches=[], commits=[], issues=[], flushes=[], partition_flushes=[])

    # Loads launched on a predicted address

    def _lap_record(self, slot):
        record = self.lap.records.get(slot.lq_idx)
        if record is None or record.tid != slot.tid or record.seq != slot.ref.seq:
            return None
        return record

    def _note_launch(self, tid, rob, cycle):
        """A wakeup of a load that the core has not issued yet is a launch on a predicted address."""
        if tid >= self.threads:
            return
        index = self._slot_index(tid, rob)
        if index is None:
            return
        slot = self.inflight[tid][index]
        if slot.prog.kind != "load" or (slot.issue_cycle is not None and slot.issue_cycle <= cycle):
            return
        record = self._lap_record(slot)
        where = f"thread {tid} ROB {rob} pc {slot.prog.pc:#x} va {slot.prog.va:#x}"
        if slot.launch_cycle is not None and slot.pred_result is not None:
            self.env.error(f"{where}: launch again after a predicted result")
        elif record is None or not self.lap.armed(record) or cycle < record.arrive:
            self.env.error(f"{where}: launch in cycle {cycle} that the predictor model does not arm "
                           f"({'no record' if record is None else f'prediction {record.prediction}'})")
        if slot.ssbd and self._older_address_unknown(slot, cycle):
            self.env.error(f"{where}: launch under SSBD before every older store address was known")
        for older in self.inflight[tid][:index]:
            if older.prog.kind in ("fence",) + ATOMIC_KINDS and older.completion is None:
                self.env.error(f"{where}: launch past an incomplete older {older.prog.kind}")
                break
        # Count a launch once, though it enters a pipe again after the fill of a miss
        if slot.launch_cycle is not None:
            return
        slot.launch_cycle = cycle
        self.lap_stats["launches"] += 1
        self.note(slot.prog, "launch", cycle)

    def _take_pred_result(self, slot, fault, data, now):
        where = f"thread {slot.tid} ROB {slot.rob}"
        if slot.launch_cycle is None or now < slot.launch_cycle + 4:
            self.env.error(f"{where}: predicted result in cycle {now} without a launch at least four cycles "
                           "earlier")
        if fault != FAULT_NONE:
            self.env.error(f"{where}: predicted result reports fault {fault}")
        if slot.pred_result is not None or slot.result is not None:
            self.env.error(f"{where}: predicted result after another result")
        slot.pred_result = (fault, data, now)
        self.lap_stats["pred_results"] += 1
        self.note(slot.prog, "pred_result", (now, fault, data))

    def _sample_verify(self, now):
        """m_ldvf_* completes a load whose predicted result is now known to be on its real address."""
        dut = self.dut
        valid = int(dut.m_ldvf_valid.value)
        for port in range(2):
            if not (valid >> port) & 1:
                continue
            tid = bits(int(dut.m_ldvf_tid.value), port, 1)
            rob = bits(int(dut.m_ldvf_rob.value), port, ROB_W)
            lq_idx = bits(int(dut.m_ldvf_lq_idx.value), port, LQ_IDX_W)
            slot = self.lq_owner.get(lq_idx)
            if slot is None or slot.tid != tid or slot.rob != rob:
                if ("ld", tid, lq_idx, rob) not in self.removed_now:
                    self.env.error(f"address match for thread {tid} ROB {rob} LQ {lq_idx}, no such load in flight")
                continue
            where = f"thread {tid} ROB {rob}"
            record = self._lap_record(slot)
            if slot.pred_result is None:
                self.env.error(f"{where}: address match without a predicted result")
                continue
            if slot.issue_cycle is None or now < slot.issue_cycle + 2:
                self.env.error(f"{where}: address match earlier than two cycles after the issue")
            if record is None or record.prediction != slot.va:
                self.env.error(f"{where}: address match, but the predictor model predicted "
                               f"{None if record is None else record.prediction} for va {slot.va:#x}")
            if slot.result is not None:
                self.env.error(f"{where}: address match after a real result")
                continue
            fault, data, _ = slot.pred_result
            slot.result = (fault, data, now)
            self.env.ref.take_result(slot.ref, fault, data)
            self.note(slot.prog, "result", (now, fault, data))
            self.note(slot.prog, "verified", now)
            slot.verified = True
            self.lap_stats["verified"] += 1

    def _check_addr_replay(self, slot):
        record = self._lap_record(slot)
        self.lap_stats["addr_replays"] += 1
        if slot.pred_result is None:
            self.env.error(f"thread {slot.tid} ROB {slot.rob}: address-mispredict replay of a load that sent no "
                           "predicted data")
        elif slot.issue_cycle is None:
            self.env.error(f"thread {slot.tid} ROB {slot.rob}: address-mispredict replay before the load was issued")
        elif record is not None and record.prediction == slot.va:
            # A launch that the ordering search discarded after its data was sent replays on a matching address
            self.lap_stats["discarded"] += 1

    def select_context(self, tid, priv, asid):
        """Make a thread's context current in the context-slot model; a newly taken slot is flushed."""
        slot, flushed = self.context_slots.select(tid, priv, asid)
        if flushed:
            self.lap_events["partition_flushes"].append((tid, slot))

    def flush_partitions(self, mask):
        """CTX_FLUSH bit 4t+s flushes slot s of thread t."""
        for tid in range(self.threads):
            for slot in range(4):
                if (mask >> (4 * tid + slot)) & 1:
                    self.lap_events["partition_flushes"].append((tid, slot))

    # Per-op trail for directed tests

    def note(self, prog, event, value):
        """Log an event of a program op, kept across the flushes that re-dispatch it."""
        self.trail.setdefault(id(prog), {}).setdefault(event, []).append(value)

    def events(self, prog, event):
        return self.trail.get(id(prog), {}).get(event, [])

    def _sample_replay(self):
        """Keep the requests visible in this cycle for a core that commits in the next cycle without
        looking at the request again."""
        valid = int(self.dut.m_rpl_valid.value)
        robs = int(self.dut.m_rpl_rob.value)
        for tid in range(self.threads):
            self.replay_seen[tid] = None
            if (valid >> tid) & 1:
                index = self._slot_index(tid, bits(robs, tid, ROB_W))
                if index is not None:
                    self.replay_seen[tid] = self.inflight[tid][index]

    # Speculation measurement

    def _older_address_unknown(self, slot, cycle):
        return any(s.sta_cycle is None or s.sta_cycle + STORE_ADDR_KNOWN > cycle for s in slot.older_stores)

    def _inflight_load(self, tid, rob):
        if tid >= self.threads:
            return None
        index = self._slot_index(tid, rob)
        if index is None:
            return None
        slot = self.inflight[tid][index]
        return slot if slot.prog.kind == "load" else None

    def _note_entry(self, tid, rob, cycle):
        """Record the first cycle a load entered a pipe, taken from its wakeup."""
        slot = self._inflight_load(tid, rob)
        if slot is None or slot.entry_cycle is not None:
            return
        slot.entry_cycle = cycle
        self.note(slot.prog, "entry", cycle)

    def _note_access(self, tid, rob, cycle):
        """Record the first access of a load that gave a result, for the speculation figures. A load that the
        LQ parks in E1 on its issue rule wakes and cancels without reading anything, and the ports do not tell
        that cancel from the others, so only an access without a cancel counts."""
        slot = self._inflight_load(tid, rob)
        if slot is None or slot.access_cycle is not None:
            return
        slot.access_cycle = cycle
        slot.early = self._older_address_unknown(slot, cycle)
        self.note(slot.prog, "access", cycle)

    def _measure_speculation(self, slot):
        """Log a committed load: true alias with an older store in flight, whether it had to wait, and
        whether it entered a pipe before every older store address was known."""
        mine = set(self.env.ref.bytes_of(slot.ref))
        alias = any(mine & set(self.env.ref.bytes_of(s.ref)) for s in slot.older_stores)
        waited = slot.early or slot.unknown_at_issue
        self.speculation_log.append((self.env.cycle, slot.tid, alias, waited, slot.early))

    def speculation_figures(self, warmup_loads=0):
        """Share of loads without a true older alias that issued early, and order-violation replays per
        1,000 loads, both counted after the first warmup_loads committed loads."""
        log = self.speculation_log[warmup_loads:]
        if not log:
            return dict(loads=0, candidates=0, early=0, held=0, aliased=0, aliased_held=0, share=0.0,
                        violations=0, per_thousand=0.0)
        start = log[0][0]
        candidates = [entry for entry in log if not entry[2] and entry[3]]
        early = sum(1 for entry in candidates if entry[4])
        aliased = [entry for entry in log if entry[2] and entry[3]]
        violations = sum(1 for since, _, _, _, cause in self.replay_log if since >= start and cause == 0)
        return dict(loads=len(log), candidates=len(candidates), early=early, held=len(candidates) - early,
                    aliased=len(aliased), aliased_held=sum(1 for entry in aliased if not entry[4]),
                    share=early / len(candidates) if candidates else 0.0, violations=violations,
                    per_thousand=1000.0 * violations / len(log))

    def _recently_flushed(self, tid, rob, since):
        cycle = self.flushed_at.get((tid, rob))
        return cycle is not None and cycle >= since

    def _sample_loads(self, now):
        dut = self.dut
        wk_valid = int(dut.m_ldwk_valid.value)
        can_valid = int(dut.m_ldcan_valid.value)
        res_valid = int(dut.m_ldres_valid.value)
        wk_tid = int(dut.m_ldwk_tid.value)
        wk_rob = int(dut.m_ldwk_rob.value)
        for pipe in range(2):
            if (wk_valid >> pipe) & 1:
                self.wakeups[pipe][now] = (bits(wk_tid, pipe, 1), bits(wk_rob, pipe, ROB_W))
                self._note_entry(bits(wk_tid, pipe, 1), bits(wk_rob, pipe, ROB_W), now - 1)
                self._note_launch(bits(wk_tid, pipe, 1), bits(wk_rob, pipe, ROB_W), now - 1)
            if (can_valid >> pipe) & 1:
                self.stats["cancels"] += 1
                if now - 2 not in self.wakeups[pipe]:
                    self.env.error(f"pipe {pipe} cancel without a wakeup two cycles earlier")
                self.cancels[pipe].add(now - 2)
            woken = self.wakeups[pipe].pop(now - 3, None)
            if (res_valid >> pipe) & 1:
                if woken is not None and now - 3 not in self.cancels[pipe]:
                    self._note_access(woken[0], woken[1], now - 4)
                self._take_result(pipe, now, woken)
            elif woken is not None and now - 3 not in self.cancels[pipe]:
                if not self._recently_flushed(woken[0], woken[1], now - 3):
                    self.env.error(f"pipe {pipe} wakeup of thread {woken[0]} ROB {woken[1]} at cycle "
                                   f"{now - 3} had neither cancel nor result")
            self.cancels[pipe].discard(now - 3)

    def _take_result(self, pipe, now, woken):
        dut = self.dut
        tid = bits(int(dut.m_ldres_tid.value), pipe, 1)
        rob = bits(int(dut.m_ldres_rob.value), pipe, ROB_W)
        lq_idx = bits(int(dut.m_ldres_lq_idx.value), pipe, LQ_IDX_W)
        fault = bits(int(dut.m_ldres_fault.value), pipe, 2)
        data = bits(int(dut.m_ldres_data.value), pipe, XLEN)
        if woken is None:
            self.env.error(f"pipe {pipe} result for thread {tid} ROB {rob} without a wakeup at t+1")
        elif now - 3 in self.cancels[pipe]:
            self.env.error(f"pipe {pipe} result after a cancel")
        elif woken != (tid, rob):
            self.env.error(f"pipe {pipe} result for thread {tid} ROB {rob}, wakeup named {woken}")
        slot = self.lq_owner.get(lq_idx)
        if slot is None or slot.tid != tid or slot.rob != rob:
            if ("ld", tid, lq_idx, rob) in self.removed_now:
                return
            self.env.error(f"result for thread {tid} ROB {rob} LQ {lq_idx}, no such load in flight")
            return
        pred = (int(dut.m_ldres_pred.value) >> pipe) & 1
        if pred:
            self._take_pred_result(slot, fault, data, now)
            return
        if slot.issue_cycle is None or now < slot.issue_cycle + 4:
            self.env.error(f"result for thread {tid} ROB {rob} earlier than four cycles after its issue")
            return
        if slot.pred_result is not None:
            record = self._lap_record(slot)
            if record is None:
                self.env.error(f"thread {tid} ROB {rob}: second access after a launch the model has no record of")

            # A launch that the ordering search discarded runs again on a matching address, and the commit
            # check still requires the replay that its sent data calls for
            self.lap_stats["reruns"] += 1
        elif slot.result is not None:
            self.env.error(f"second result for thread {tid} ROB {rob}")
        slot.result = (fault, data, now)
        self.env.ref.take_result(slot.ref, fault, data)
        self.note(slot.prog, "result", (now, fault, data))
        self.latencies.append((tid, now - slot.issue_cycle, slot))
        self.result_log.append((now, tid, rob, fault, data))

    def _sample_completion(self, now):
        dut = self.dut
        if not int(dut.m_stc_valid.value):
            return
        tid = int(dut.m_stc_tid.value)
        rob = int(dut.m_stc_rob.value)
        sq_idx = int(dut.m_stc_sq_idx.value)
        fault = int(dut.m_stc_fault.value)
        data = int(dut.m_stc_data.value)
        self.stc_log.append((now, tid, rob, sq_idx, fault))
        slot = self.sq_owner.get(sq_idx)
        if slot is None or slot.tid != tid or slot.rob != rob:
            if ("st", tid, sq_idx, rob) in self.removed_now:
                return
            self.env.error(f"completion for thread {tid} ROB {rob} SQ {sq_idx}, no such op in flight")
            return
        if slot.completion is not None:
            self.env.error(f"second completion for thread {tid} ROB {rob}")
        if slot.prog.kind == "store":
            if slot.sta_cycle is None or now <= slot.sta_cycle:
                self.env.error(f"store thread {tid} ROB {rob} completed before its address was written")
            if fault == FAULT_NONE and (slot.std_cycle is None or now <= slot.std_cycle):
                self.env.error(f"store thread {tid} ROB {rob} completed before its data arrived")
        elif slot.prog.kind in ATOMIC_KINDS:
            self._check_atomic_completion(slot, fault, now)
        elif not slot.commit_sent:
            self.env.error(f"fence thread {tid} ROB {rob} completed before its commit")
        slot.completion = (fault, data, now)
        self.note(slot.prog, "completion", now)

    def _check_atomic_completion(self, slot, fault, now):
        """An atomic completes after its commit, with its address and, except for LR, its operand."""
        name = f"{slot.prog.kind} thread {slot.tid} ROB {slot.rob}"
        if fault != FAULT_NONE:
            return
        if not slot.commit_sent:
            self.env.error(f"{name} completed before its commit")
        if slot.sta_cycle is None or now <= slot.sta_cycle:
            self.env.error(f"{name} completed before its address was written")
        if slot.prog.kind != "lr" and (slot.std_cycle is None or now <= slot.std_cycle):
            self.env.error(f"{name} completed before its operand arrived")


class TopEnv:
    """Clock, reset, reference model, L2 and walker models and the core model around tky_lsu."""

    def __init__(self, dut, threads=2, seed=1, l2_cfg=None, walker_cfg=None, core_cfg=None,
                 max_cycles=20000, stall_limit=3000, hw_ad=True):
        self.dut = dut
        self.hold_clock_and_reset()
        self.threads = threads
        self.seed = seed
        self.cycle = 0
        self.max_cycles = max_cycles
        self.stall_limit = stall_limit
        self.errors = []
        self.flushes = []
        self.hw_ad = hw_ad
        self.ref = RefModel(threads=threads, hw_ad=hw_ad)
        self.l2 = L2Model(dut, l2_cfg or L2Config(seed=seed), cycle=lambda: self.cycle, log=dut._log)
        self.l2.on_write = self._on_line_write
        self.walker = WalkerModel(dut, walker_cfg or WalkerConfig(seed=seed, hw_ad=hw_ad), threads=threads,
                                  cycle=lambda: self.cycle, log=dut._log)
        self.core = CoreModel(self, core_cfg or CoreConfig(seed=seed))
        self.junk_gen = None
        self.in_reset = True
        self.in_reset_cycles = 0
        self.reset_count = 0
        self.last_progress = 0
        self.progress_count = 0
        self.log = dut._log
        self.cover = None
        if os.environ.get("TKY_BINS_DIR"):
            from tky_top_cover import TopCover
            self.cover = TopCover(self, os.environ["TKY_BINS_DIR"])

    # Reporting

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def progress(self):
        self.last_progress = self.cycle
        self.progress_count += 1

    def log_flush(self, tid, rob, reason):
        self.flushes.append((self.cycle, tid, rob, reason))

    def _on_line_write(self, line, data, source):
        if source == "ext":
            self.ref.external_write(line * 64, list(data))
            return
        for message in self.ref.check_line_write(line, list(data)):
            self.error(f"memory write ({source}): {message}")

    # Setup

    def set_context(self, tid, priv, sv39, asid=0, sum_bit=False, mxr=False):
        self.ref.set_context(tid, priv=priv, sv39=sv39, asid=asid, sum=sum_bit, mxr=mxr)
        self.walker.asid[tid] = asid
        self.core.select_context(tid, priv, asid if sv39 and priv != PRIV_M else 0)
        self._drive_context()

    def _drive_context(self):
        """Drive the context levels; thread-1 inputs stay zero in a one-thread build."""
        dut = self.dut
        ctx = list(self.ref.ctx[:self.threads])
        while len(ctx) < 2:
            ctx.append(Context(priv=0))
        dut.ctx_priv.value = pack([c.priv for c in ctx], PRIV_W)
        dut.ctx_sv39.value = pack([int(c.sv39) for c in ctx], 1)
        dut.ctx_asid.value = pack([c.asid for c in ctx], ASID_W)
        dut.ctx_sum.value = pack([int(c.sum) for c in ctx], 1)
        dut.ctx_mxr.value = pack([int(c.mxr) for c in ctx], 1)

    def load_pages(self, tid):
        self.walker.load_map(tid, self.ref.pages[tid], asid=self.ref.ctx[tid].asid)

    def preload(self, pa, data):
        """Place bytes in memory before traffic, in the L2 image and in the model."""
        self.ref.preload(pa, data)
        for offset in range(0, len(data)):
            line = (pa + offset) // 64
            image = bytearray(self.l2.read_line(line))
            image[(pa + offset) % 64] = data[offset]
            self.l2.write_line(line, image)

    def _drive_inputs_zero(self):
        dut = self.dut
        for name in ("s_disp_ld_valid", "s_disp_ld_tid", "s_disp_ld_rob", "s_disp_ld_pc", "s_disp_ld_size",
                     "s_disp_ld_signed", "s_disp_st_valid", "s_disp_st_tid", "s_disp_st_rob", "s_disp_st_pc",
                     "s_disp_st_size", "s_disp_st_op", "s_disp_st_amo", "s_disp_st_aqrl", "s_ldis_valid",
                     "s_ldis_lq_idx", "s_ldis_base", "s_ldis_offset", "s_ldis_tid", "s_ldis_rob",
                     "s_ldis_size", "s_ldis_signed", "s_sta_valid", "s_sta_sq_idx",
                     "s_sta_base", "s_sta_offset", "s_std_valid", "s_std_sq_idx", "s_std_data",
                     "s_ldcmt_valid", "s_ldcmt_lq_idx", "s_stcmt_valid", "s_stcmt_sq_idx", "s_flush_valid",
                     "s_flush_rob", "s_sfence_valid", "s_sfence_tid", "s_sfence_va_valid", "s_sfence_va",
                     "s_sfence_asid_valid", "s_sfence_asid", "s_apb_psel", "s_apb_penable", "s_apb_pwrite",
                     "s_apb_paddr", "s_apb_pwdata", "m_l2_req_ready", "s_l2_rsp_valid", "s_l2_rsp_op",
                     "s_l2_rsp_id", "s_l2_rsp_state", "s_l2_rsp_error", "s_l2_rsp_data", "s_l2_rsp_last",
                     "s_l2_snp_valid", "s_l2_snp_op", "s_l2_snp_addr", "m_l2_srsp_ready", "m_l2_gack_ready",
                     "m_tlb_req_ready", "s_tlb_rsp_valid", "s_tlb_rsp_id", "s_tlb_rsp_fault", "s_tlb_rsp_ppn",
                     "s_tlb_rsp_size", "s_tlb_rsp_perm"):
            getattr(dut, name).value = 0

    def hold_clock_and_reset(self):
        """Hold clk and rst_n low before the simulator first evaluates the design."""
        # Write both now, not at the next write phase. Verilator starts each instance's copy of clk
        # and rst_n at its own random value, so its first evaluation can clock some instances with
        # rst_n high before reset has reached them.
        self.dut.rst_n.set(Immediate(0))
        self.dut.clk.set(Immediate(0))

    async def start(self, reset_cycles=5):
        """Start the clock and the models and apply the first reset."""
        self._drive_inputs_zero()
        self._drive_context()
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self._count())
        self.l2.start()
        self.walker.start()
        cocotb.start_soon(self._core_loop())
        await self.reset(reset_cycles)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.cycle >= self.max_cycles:
                self.error(f"watchdog: {self.max_cycles} cycles")
                raise AssertionError(f"watchdog: test ran past {self.max_cycles} cycles")

    async def reset(self, cycles=5):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.reset_count += 1
        self.log.info(f"cycle {self.cycle}: reset released")

    def resync_after_reset(self):
        """Restart the model from the L2 image, because the L1 dropped its lines in reset."""
        snapshot = {line: bytes(data) for line, data in self.l2.lines.items()}

        def initial(pa):
            line = snapshot.get(pa // 64)
            return line[pa % 64] if line is not None else initial_byte(pa)

        old = self.ref
        fresh = RefModel(threads=self.threads, initial=initial, hw_ad=self.hw_ad)
        fresh.ctx = old.ctx
        fresh.pages = old.pages
        self.ref = fresh
        core = self.core
        resume = list(core.prog_index)
        for tid in range(self.threads):
            real = [s for s in core.inflight[tid] if not s.wrong_path]
            if real:
                resume[tid] = real[0].prog.index
        core.junk = [None] * self.threads
        core._reset_state()
        core.prog_index = resume

    async def _core_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.core.drive_idle()
                self.in_reset = True
                self.in_reset_cycles += 1
                if self.in_reset_cycles >= 3:
                    await ReadOnly()
                    if not int(dut.rst_n.value):
                        self._check_quiet_in_reset()
                continue
            self.in_reset_cycles = 0
            if self.in_reset:
                self.in_reset = False
                if self.reset_count > 1 or self.core.stats["dispatched"]:
                    self.resync_after_reset()
                else:
                    self.core._reset_state()
                self.last_progress = self.cycle
            self.core.drive()
            await ReadOnly()
            self.core.sample()
            if self.cover is not None:
                self.cover.sample()
            self.l2_walker_errors()

    def _check_quiet_in_reset(self):
        dut = self.dut
        names = ("s_disp_ld_credit", "s_disp_st_credit", "s_ldis_ready", "s_sta_ready", "s_std_ready",
                 "s_stcmt_ready", "s_sfence_ready", "m_ldwk_valid", "m_ldcan_valid", "m_ldres_valid",
                 "m_rpl_valid", "m_stc_valid", "m_l2_req_valid", "s_l2_rsp_ready", "s_l2_snp_ready",
                 "m_l2_srsp_valid", "m_l2_gack_valid", "m_tlb_req_valid", "s_tlb_rsp_ready", "s_apb_pready")
        busy = [name for name in names if int(getattr(dut, name).value)]
        if busy:
            self.error(f"in reset, still high: {', '.join(busy)}")

    def l2_walker_errors(self):
        for source in (self.l2.errors, self.walker.errors):
            while source:
                self.errors.append(source.pop(0))

    # Running

    async def run_until_done(self, max_cycles=None, report_every=1000):
        """Run until every op of every thread has retired; fail on an error or a stall."""
        limit = self.cycle + (max_cycles or self.max_cycles)
        next_report = self.cycle + report_every
        while not self.core.done():
            await RisingEdge(self.dut.clk)
            if self.errors:
                raise AssertionError(self.errors[0])
            if self.cycle - self.last_progress > self.stall_limit:
                self.dump_state()
                raise AssertionError(f"no op retired for {self.stall_limit} cycles")
            if self.cycle >= limit:
                self.dump_state()
                raise AssertionError("run did not finish in time")
            if self.cycle >= next_report:
                next_report += report_every
                self.report_progress()
        self.report_progress()

    def report_progress(self):
        stats = self.core.stats
        done = [f"t{t} {self.core.prog_index[t]}/{len(self.core.programs[t])}" for t in range(self.threads)]
        self.log.info(f"cycle {self.cycle}: {', '.join(done)} loads {stats['loads_committed']} "
                      f"stores {stats['stores_committed']} flushes {stats['flushes']} faults {stats['faults']}")

    def dump_state(self):
        for tid in range(self.threads):
            for slot in self.core.inflight[tid][:8]:
                self.log.error(f"thread {tid} ROB {slot.rob} {slot.prog.kind} va {slot.prog.va:#x} "
                               f"lq {slot.lq_idx} sq {slot.sq_idx} issued {slot.issue_cycle} sta {slot.sta_cycle} "
                               f"std {slot.std_cycle} result {slot.result} completion {slot.completion} "
                               f"wrong {slot.wrong_path}")
        self.log.error(f"L2 pending {self.l2.pending} grants {self.l2.grants} wb {self.l2.wb_pending} "
                       f"walker {self.walker.outstanding}")

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            if self.errors:
                raise AssertionError(self.errors[0])

    async def finish(self, check_memory=True):
        """Drain, flush the L1 into the L2 image and check the end state."""
        if self.cover is not None:
            self.cover.write()
        await self.wait_cycles(20)
        dut = self.dut
        full_ld = pack([2] * self.threads, 2)
        full_st = (1 << self.threads) - 1
        seen_ld = [0] * self.threads
        seen_st = 0
        for _ in range(8):
            await FallingEdge(dut.clk)
            credit = int(dut.s_disp_ld_credit.value)
            for tid in range(self.threads):
                seen_ld[tid] = max(seen_ld[tid], bits(credit, tid, 2))
            seen_st |= int(dut.s_disp_st_credit.value)
        if pack(seen_ld, 2) != full_ld or seen_st != full_st:
            self.error(f"credits not restored at end: load {seen_ld} store {seen_st:#x}")
        if check_memory:
            await self.l2.flush_l1()
            for message in self.ref.check_final(self.l2.read_byte):
                self.error(f"final memory: {message}")
        await self.wait_cycles(10)
        if int(dut.m_l2_req_valid.value) or int(dut.m_tlb_req_valid.value) or int(dut.m_stc_valid.value):
            self.error("request or completion still valid after the end")
        if not self.walker.idle():
            self.error("walks still outstanding at end")
        self.l2_walker_errors()
        if self.errors:
            raise AssertionError(self.errors[0])
        self.l2.check_end()
        self.log.info(f"end: {self.core.stats} L2 {self.l2.stats} walker {self.walker.stats}")
        self.report_ldld()

    def ldld_rate(self):
        """Load-load order replays that the core honoured, per 1,000 committed loads."""
        loads = self.core.stats["loads_committed"]
        replays = self.core.stats["replay_ldld"]
        return replays, loads, 1000.0 * replays / loads if loads else 0.0

    def report_ldld(self):
        replays, loads, rate = self.ldld_rate()
        self.log.info(f"load-load order replays: {replays} in {loads} committed loads, {rate:.2f} per 1,000 loads")

    # Register port

    async def apb(self, address, data=None):
        """One APB access; return (prdata, pslverr)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(data is not None)
        dut.s_apb_paddr.value = address
        dut.s_apb_pwdata.value = data or 0
        await FallingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for _ in range(32):
            await ReadOnly()
            if int(dut.s_apb_pready.value):
                result = (int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value))
                await FallingEdge(dut.clk)
                dut.s_apb_psel.value = 0
                dut.s_apb_penable.value = 0
                return result
            await FallingEdge(dut.clk)
        raise AssertionError("APB access got no PREADY")

    async def set_ssbd(self, value):
        _, error = await self.apb(REG_SSBD, value)
        assert not error, "SSBD write refused"
        self.core.ssbd = value

    async def flush_contexts(self, mask):
        _, error = await self.apb(REG_CTX_FLUSH, mask)
        assert not error, "CTX_FLUSH write refused"
        self.core.flush_partitions(mask)

    async def sfence(self, tid, va=None, asid=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_sfence_valid.value = 1
        dut.s_sfence_tid.value = tid
        dut.s_sfence_va_valid.value = int(va is not None)
        dut.s_sfence_va.value = (va or 0) & MASK64
        dut.s_sfence_asid_valid.value = int(asid is not None)
        dut.s_sfence_asid.value = asid or 0
        for _ in range(32):
            await ReadOnly()
            if int(dut.s_sfence_ready.value):
                await FallingEdge(dut.clk)
                dut.s_sfence_valid.value = 0
                return
            await FallingEdge(dut.clk)
        raise AssertionError("SFENCE.VMA not accepted")
