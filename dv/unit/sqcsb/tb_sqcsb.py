"""Store queue and CSB unit tests"""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sqcsb_model import (  # noqa: E402
    FAULT_MISALIGN, FAULT_NONE, FAULT_PAGE, OP_AMO, OP_FENCE, OP_STORE, SqCsbModel, at_or_younger,
    older, store_masks,
)

THREADS = int(os.environ.get("TB_THREADS", "2"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
SEED = int(os.environ.get("TB_SEED", "1"))

IDX_W = 6
CSB_IDX_W = 3
ROB_W = 8
PPN_W = 44
LINE_W = 50
MSHRS = 16
WATCHDOG_CYCLES = 30000
PROGRESS_EVERY = 1000

PPNS = (0x100, 0x2A5, 0xFFFF_0000_123)
WORDS = (0x28, 0x29, 0x2F, 0x30, 0x31, 0x37, 0x1FF, 0x000)

INPUTS = (
    "s_disp_st_valid", "s_disp_st_tid", "s_disp_st_rob", "s_disp_st_size", "s_disp_st_op", "disp_sq_idx",
    "look_sq_idx", "rpl_take", "aw_valid", "aw_sq_idx", "aw_va", "aw_ppn0", "aw_ppn1", "aw_mask0",
    "aw_mask1", "aw_two_words", "aw_fault", "aw_miss", "aw_miss_high", "ww_valid", "ww_sq_idx", "ww_full",
    "ww_done", "ww_walk_id", "ww_fault", "walk_done_valid", "walk_done_id", "walk_done_fault", "walk_free",
    "s_std_valid", "s_std_sq_idx", "s_std_data", "s_stcmt_valid", "s_stcmt_sq_idx", "s_flush_valid",
    "s_flush_rob", "fwd_e1_valid", "fwd_e1_tid", "fwd_e1_rob", "fwd_e1_va", "fwd_e1_mask", "fwd_e1_vpn",
    "fwd_e1_ppn", "fwd_e2_pa",
    "fwd_e2_kill", "drain_take", "drain_done_valid", "drain_done_tid", "drain_done_csb_idx",
    "drain_retry_valid", "drain_retry_tid", "drain_retry_csb_idx", "drain_retry_mshr_valid",
    "drain_retry_mshr_idx", "drain_error_valid", "drain_error_tid", "drain_error_csb_idx", "mshr_fill_valid",
    "mshr_fill_idx", "mshr_fill_error",
)

SCALARS = (
    "look_tid", "look_rob", "look_size", "look_op", "rpl_valid", "rpl_sq_idx", "rpl_tid", "rpl_rob",
    "rpl_size", "rpl_op", "rpl_va", "rpl_prefault", "s_std_ready", "m_stc_valid", "m_stc_tid", "m_stc_rob",
    "m_stc_sq_idx", "m_stc_fault", "m_stc_data", "sq_valid_vec", "sq_tid_vec", "sq_blocking_vec",
    "sq_release", "sq_freed", "sq_data_valid", "sq_data_idx", "sq_cmt_count_t0", "sq_cmt_count_t1", "drain_valid",
    "csb_free_valid", "csb_empty",
)

PER_PIPE = {
    "sq_fwd_cand": 1, "sq_fwd_hit": 1, "sq_fwd_wait_data": 1, "sq_fwd_partial": 1, "sq_fwd_alias": 1,
    "sq_fwd_data": 64, "sq_fwd_idx": IDX_W, "csb_fwd_cand": 1, "csb_fwd_hit": 1, "csb_fwd_partial": 1,
    "csb_fwd_alias": 1, "csb_fwd_data": 64, "csb_fwd_idx": CSB_IDX_W, "sq_fwd_other": 1,
    "sq_fwd_other_idx": IDX_W,
}

PER_THREAD = {"drain_csb_idx": CSB_IDX_W, "drain_line": LINE_W, "drain_mask": 64, "drain_data": 512,
              "csb_free_idx": CSB_IDX_W}


def split(value, width, count=2):
    return [(value >> (width * k)) & ((1 << width) - 1) for k in range(count)]


def load_mask(rng):
    size = rng.randrange(4)
    count = 1 << size
    offset = rng.randrange(0, 9 - count)
    return ((1 << count) - 1) << offset


class Knobs:
    def __init__(self, **changes):
        self.disp = 0.5
        self.fence = 0.03
        self.addr = 0.5
        self.data = 0.5
        self.fault = 0.01
        self.miss = 0.03
        self.commit = 0.6
        self.flush = 0.01
        self.load = 0.8
        self.kill = 0.03
        self.take = 0.5
        self.retry = 0.05
        self.retry_mshr = 0.06
        self.fill_error = 0.25
        self.noise_fill = 0.02
        self.replay_take = 0.5
        self.auto_results = True
        self.take_threads = 3
        self.thread1 = 0.5
        for key, value in changes.items():
            setattr(self, key, value)


class Entry:
    def __init__(self, idx, tid, rob, op, size):
        self.idx = idx
        self.tid = tid
        self.rob = rob
        self.op = op
        self.size = size
        self.addr = None
        self.addr_sent = False
        self.data_sent = False
        self.completed = False
        self.fault = FAULT_NONE
        self.committed = False


class Bench:
    def __init__(self, dut, seed, name, knobs=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.name = name
        self.knobs = knobs or Knobs()
        self.cycle = 0
        self.model = SqCsbModel(THREADS, SQ_DEPTH, dut._log)
        self.model.tracing = bool(os.environ.get("TB_TRACE"))
        self.forced = {}
        self.record = {}
        self.reset_driver()

    def log(self, text):
        self.dut._log.info(f"{self.name}: {text}")

    def reset_driver(self):
        self.free = {idx: 0 for idx in range(SQ_DEPTH)}
        self.entries = {}
        self.order = [[], []]
        self.next_rob = [self.rng.randrange(256) for _ in range(2)]
        self.recent = [[], []]
        self.e2 = [None, None]
        self.taken = [deque(), deque()]
        self.retry_block = [-1, -1]
        self.waits = {}
        self.walks = {}
        self.pending_aw = []
        self.pending_ww = []
        self.flushing = {}
        self.took = []
        self.released_fences = {}
        self.results = []

    def thread_choice(self):
        if THREADS == 1:
            return 0
        return int(self.rng.random() < self.knobs.thread1)

    def live(self, tid):
        return [self.entries[idx] for idx in self.order[tid]]

    def window_ok(self, tid):
        robs = [e.rob for e in self.live(tid) if not e.committed] + self.recent[tid]
        return all(((self.next_rob[tid] - rob) & 0xFF) < 100 for rob in robs)

    # Stimulus pieces
    def make_address(self, entry, word=None, offset=None, ppn=None):
        rng = self.rng
        word = rng.choice(WORDS) if word is None else word
        count = 1 << entry.size
        offset = rng.randrange(8) if offset is None else offset
        ppn = rng.choice(PPNS) if ppn is None else ppn
        va = (ppn << 12) | (word << 3) | offset
        mask0, mask1, two = store_masks(va, entry.size)
        ppn1 = ppn if word != 0x1FF else PPNS[(PPNS.index(ppn) + 1) % len(PPNS)] if ppn in PPNS else ppn + 1
        return {"va": va, "ppn0": ppn, "ppn1": ppn1, "mask0": mask0, "mask1": mask1, "two_words": int(two),
                "count": count}

    def pick_dispatch(self):
        knobs = self.knobs
        if self.rng.random() >= knobs.disp:
            return None
        tid = self.thread_choice()
        if tid in self.flushing or not self.window_ok(tid):
            return None
        free = [idx for idx, ready in self.free.items() if ready <= self.cycle]
        if not free:
            return None
        idx = self.rng.choice(free)
        op = OP_FENCE if self.rng.random() < knobs.fence else OP_STORE
        size = self.rng.randrange(4)
        return (tid, op, size, idx)

    def dispatch(self, tid, op, size, idx, rob=None):
        rob = self.next_rob[tid] if rob is None else rob
        self.next_rob[tid] = (rob + 1) & 0xFF
        entry = Entry(idx, tid, rob, op, size)
        entry.born = self.cycle
        del self.free[idx]
        self.entries[idx] = entry
        self.order[tid].append(idx)
        return entry

    def flush_thread(self, tid, rob):
        for idx in list(self.order[tid]):
            entry = self.entries[idx]
            if not entry.committed and at_or_younger(entry.rob, rob):
                self.order[tid].remove(idx)
                del self.entries[idx]
        self.recent[tid] = [r for r in self.recent[tid] if not at_or_younger(r, rob)]
        self.next_rob[tid] = rob
        self.pending_aw = [p for p in self.pending_aw if p[1] in self.entries]
        self.pending_ww = [p for p in self.pending_ww if p[1] in self.entries]

    # One cycle
    async def step(self, traffic=True, reset=False):
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(1, "ns")
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise AssertionError(f"{self.name}: watchdog expired at cycle {self.cycle}")
        if self.cycle % PROGRESS_EVERY == 0:
            self.log(f"cycle {self.cycle}, model counts {dict(sorted(self.model.stats.items()))}")
        drive = {name: 0 for name in INPUTS}
        obs = {"cycle": self.cycle, "rst_n": int(not reset), "flush": [], "commits": [], "disp": None,
               "aw": None, "ww": None, "walk_done": None, "walk_free": 0, "std": None, "done": None,
               "retry": None, "error": None, "fill": None}
        prev = self.record.get(self.cycle - 1)
        obs["reset_checked"] = reset and prev is not None and not prev["rst_n"]
        if reset:
            self.reset_driver()
            self.forced = {}
        else:
            flops = {name: int(getattr(dut, name).value) for name in
                     ("drain_valid", "rpl_valid", "rpl_sq_idx", "m_stc_valid", "m_stc_sq_idx", "m_stc_fault")}
            flops["drain_csb_idx"] = split(int(dut.drain_csb_idx.value), CSB_IDX_W)
            self.drive_cycle(drive, obs, flops, traffic)
        drive["rst_n"] = int(not reset)
        for name, value in drive.items():
            getattr(dut, name).value = value
        await Timer(1, "ns")

        # Sample every output
        for name in SCALARS:
            obs[name] = int(getattr(dut, name).value)
        for name, width in PER_PIPE.items():
            obs[name] = split(int(getattr(dut, name).value), width)
        for name, width in PER_THREAD.items():
            obs[name] = split(int(getattr(dut, name).value), width)
        obs["release_set"] = {k for k in range(SQ_DEPTH) if obs["sq_release"] >> k & 1}

        # Check that the port shows the releases of the cycle before
        if not reset and prev is not None and prev["rst_n"]:
            expect_freed = sum(1 << k for k in prev["release_set"])
            assert obs["sq_freed"] == expect_freed, (
                f"{self.name}: cycle {self.cycle}: sq_freed {obs['sq_freed']:#x}, expected {expect_freed:#x}")

        # Copy handshakes between the SQ and the CSB, read from the harness nets
        copy_valid = int(dut.sq2csb_valid.value) & int(dut.csb2sq_ready.value)
        copy_line = split(int(dut.sq2csb_line.value), LINE_W)
        obs["copies"] = [copy_line[t] if copy_valid >> t & 1 else None for t in range(2)]
        obs["look_sq_idx"] = drive["look_sq_idx"]
        obs["drain_take"] = drive["drain_take"]
        obs["rpl_take"] = drive["rpl_take"]
        obs["fwd_e1_valid"] = drive["fwd_e1_valid"]
        obs["fwd_e2_pa"] = split(drive["fwd_e2_pa"], PPN_W)
        obs["fwd_e2_kill"] = drive["fwd_e2_kill"]
        if not reset:
            if not obs["s_std_ready"]:
                raise AssertionError(f"{self.name}: cycle {self.cycle} s_std_ready low out of reset")
            self.observe(obs)
        self.record[self.cycle] = obs
        self.record.pop(self.cycle - 400, None)
        self.model.process(self.cycle, obs)
        return obs

    def drive_cycle(self, drive, obs, flops, traffic):
        rng, knobs, forced = self.rng, self.knobs, self.forced
        self.forced = {}
        self.forced_now = forced
        cycle = self.cycle

        # Flush
        self.flushing = {}
        flushes = list(forced.get("flush", []))
        if traffic and rng.random() < knobs.flush and not flushes:
            both = THREADS == 2 and rng.random() < 0.3
            for tid in (0, 1) if both else (self.thread_choice(),):
                targets = [e.rob for e in self.live(tid) if not e.committed] + self.recent[tid]
                if targets:
                    flushes.append((tid, rng.choice(targets)))
        faulted = [e for t in range(THREADS) for e in self.live(t) if e.completed and e.fault and not e.committed]
        if traffic and faulted and not flushes:
            flushes = [(faulted[0].tid, faulted[0].rob)]
        for tid, rob in flushes:
            drive["s_flush_valid"] |= 1 << tid
            drive["s_flush_rob"] |= rob << (ROB_W * tid)
            self.flushing[tid] = rob
            self.flush_thread(tid, rob)
            obs["flush"].append((tid, rob))
            for pipe in range(2):
                if self.e2[pipe] is not None and self.e2[pipe]["tid"] == tid \
                        and at_or_younger(self.e2[pipe]["rob"], rob):
                    self.e2[pipe]["kill"] = 1

        # Dispatch
        pick = forced.get("disp")
        if pick is None and traffic:
            pick = self.pick_dispatch()
        if pick is not None:
            tid, op, size, idx = pick[:4]
            entry = self.dispatch(tid, op, size, idx, pick[4] if len(pick) > 4 else None)
            drive.update(s_disp_st_valid=1, s_disp_st_tid=tid, s_disp_st_rob=entry.rob, s_disp_st_size=size,
                         s_disp_st_op=op, disp_sq_idx=idx)
            obs["disp"] = (tid, entry.rob, size, op, idx)

        # Address write, replays first
        aw = forced.get("aw")
        due = [p for p in self.pending_aw if p[0] <= cycle]
        if aw is None and due:
            self.pending_aw.remove(due[0])
            entry = self.entries[due[0][1]]
            aw = dict(entry.addr, idx=entry.idx, fault=0, miss=0, miss_high=0)
        if aw is None and traffic and rng.random() < knobs.addr:
            waiting = [e for t in range(THREADS) for e in self.live(t)
                       if not e.addr_sent and e.op in (OP_STORE,) and e.born < cycle]
            if waiting:
                entry = rng.choice(waiting)
                address = self.make_address(entry)
                aw = dict(address, idx=entry.idx, fault=0, miss=0, miss_high=0)
                roll = rng.random()
                if roll < knobs.fault:
                    aw["fault"] = FAULT_PAGE
                elif roll < knobs.fault + knobs.miss:
                    aw["miss"] = 1
                    aw["miss_high"] = aw["two_words"] and rng.random() < 0.5
        if aw is not None:
            entry = self.entries.get(aw["idx"])
            if entry is not None:
                entry.addr_sent = True
                entry.addr = {k: aw[k] for k in ("va", "ppn0", "ppn1", "mask0", "mask1", "two_words")}
                entry.fault = aw["fault"]
                if aw["miss"]:
                    self.pending_ww.append((cycle + 1, entry.idx))
            drive.update(aw_valid=1, aw_sq_idx=aw["idx"], aw_va=aw["va"], aw_ppn0=aw["ppn0"], aw_ppn1=aw["ppn1"],
                         aw_mask0=aw["mask0"], aw_mask1=aw["mask1"], aw_two_words=aw["two_words"],
                         aw_fault=aw["fault"], aw_miss=aw["miss"], aw_miss_high=int(aw["miss_high"]))
            obs["aw"] = aw

        # Walk results, wakes and replays
        self.drive_walks(drive, obs, flops, traffic)

        # Store data
        std = forced.get("std")
        if std is None and traffic and rng.random() < knobs.data:
            waiting = [e for t in range(THREADS) for e in self.live(t)
                       if not e.data_sent and e.op == OP_STORE and e.born < cycle]
            if waiting:
                std = (rng.choice(waiting).idx, rng.getrandbits(64))
        if std is not None:
            if std[0] in self.entries:
                self.entries[std[0]].data_sent = True
            drive.update(s_std_valid=1, s_std_sq_idx=std[0], s_std_data=std[1])
            obs["std"] = std

        # Commit
        commits = forced.get("commit", [])
        if not commits and traffic and rng.random() < knobs.commit:
            commits = self.pick_commits()
        for slot, idx in enumerate(commits):
            if idx is None:
                # Leave the slot idle, with the index that a directed case gives it
                drive["s_stcmt_sq_idx"] |= forced.get("idle_idx", 0) << (IDX_W * slot)
                continue
            entry = self.entries[idx]
            if self.model.tracing:
                self.log(f"cycle {cycle} commit {idx} t{entry.tid} rob {entry.rob} op {entry.op} "
                         f"completed {entry.completed} fault {entry.fault}")
            entry.committed = True
            self.recent[entry.tid] = [r for r in self.recent[entry.tid] if older(entry.rob, r)]
            drive["s_stcmt_valid"] |= 1 << slot
            drive["s_stcmt_sq_idx"] |= idx << (IDX_W * slot)
            obs["commits"].append(idx)

        # Forward searches
        self.drive_loads(drive, obs, forced.get("loads"), traffic)

        # Control pipe
        self.drive_control(drive, obs, flops, forced, traffic)

        # Lookup port
        live = list(self.entries)
        drive["look_sq_idx"] = rng.choice(live) if live else 0

    def pick_commits(self):
        commits = []
        for tid in range(THREADS):
            held = sum(1 for e in self.live(tid) if e.committed)
            for entry in self.live(tid):
                if entry.committed and entry.op == OP_FENCE:
                    break
                if entry.committed:
                    continue
                if len(commits) == 2 or held >= 8 or entry.born >= self.cycle:
                    break
                if entry.op == OP_FENCE:
                    commits.append(entry.idx)
                    break
                if entry.op != OP_STORE or not entry.completed or entry.fault:
                    break
                commits.append(entry.idx)
                held += 1
            if self.rng.random() < 0.5:
                break
        return commits

    def drive_walks(self, drive, obs, flops, traffic):
        rng, cycle = self.rng, self.cycle
        forced = self.forced_now
        if "ww" in forced:
            ww = forced["ww"]
            drive.update(ww_valid=1, ww_sq_idx=ww["idx"], ww_done=ww["done"], ww_full=ww["full"],
                         ww_walk_id=ww["walk_id"], ww_fault=ww["fault"])
            obs["ww"] = ww
        if "walk_done" in forced:
            walk_id, fault = forced["walk_done"]
            drive.update(walk_done_valid=1, walk_done_id=walk_id, walk_done_fault=fault)
            obs["walk_done"] = (walk_id, fault)
        if forced.get("walk_free"):
            drive["walk_free"] = 1
            obs["walk_free"] = 1
        if forced.get("rpl_take") and flops["rpl_valid"]:
            drive["rpl_take"] = 1
        for walk_id, when in list(self.walks.items()):
            if when <= cycle and not drive["walk_done_valid"]:
                del self.walks[walk_id]
                drive.update(walk_done_valid=1, walk_done_id=walk_id, walk_done_fault=0)
                obs["walk_done"] = (walk_id, 0)
        due = [p for p in self.pending_ww if p[0] <= cycle]
        if due:
            self.pending_ww.remove(due[0])
            idx = due[0][1]
            roll = rng.random()
            drive.update(ww_valid=1, ww_sq_idx=idx)
            ww = {"idx": idx, "done": 0, "full": 0, "walk_id": 0, "fault": 0}
            if roll < 0.4:
                ww["done"] = 1
            elif roll < 0.6:
                ww["full"] = 1
            else:
                ww["walk_id"] = rng.randrange(2)
                self.walks.setdefault(ww["walk_id"], cycle + rng.randrange(3, 12))
            drive.update(ww_done=ww["done"], ww_full=ww["full"], ww_walk_id=ww["walk_id"])
            obs["ww"] = ww
        if traffic and rng.random() < 0.1:
            drive["walk_free"] = 1
            obs["walk_free"] = 1
        if flops["rpl_valid"] and rng.random() < self.knobs.replay_take:
            idx = flops["rpl_sq_idx"]
            if idx in self.entries and not any(p[1] == idx for p in self.pending_aw):
                drive["rpl_take"] = 1
                self.pending_aw.append((cycle + 2, idx))

    def drive_loads(self, drive, obs, forced_loads, traffic):
        rng, knobs = self.rng, self.knobs

        # E2 of last cycle's loads
        for pipe in range(2):
            load = self.e2[pipe]
            if load is None:
                continue
            drive["fwd_e2_pa"] |= load["pa"] << (PPN_W * pipe)
            drive["fwd_e2_kill"] |= load["kill"] << pipe
            self.e2[pipe] = None

        # New E1 loads
        loads = forced_loads if forced_loads is not None else []
        if forced_loads is None and traffic:
            for pipe in range(2):
                if rng.random() < knobs.load:
                    load = self.make_load(pipe)
                    if load is not None:
                        loads.append(load)
        obs["fwd_e1"] = [None, None]
        for load in loads:
            pipe = load["pipe"]
            drive["fwd_e1_valid"] |= 1 << pipe
            drive["fwd_e1_tid"] |= load["tid"] << pipe
            drive["fwd_e1_rob"] |= load["rob"] << (ROB_W * pipe)
            drive["fwd_e1_va"] |= load["va9"] << (9 * pipe)
            drive["fwd_e1_mask"] |= load["mask"] << (8 * pipe)
            load.setdefault("kill", 0)
            load.setdefault("vpn", load["pa"])
            drive["fwd_e1_vpn"] |= (load["vpn"] & 0xFF) << (8 * pipe)
            drive["fwd_e1_ppn"] |= (load["pa"] & 0xFF) << (8 * pipe)
            self.e2[pipe] = load
            obs["fwd_e1"][pipe] = (load["tid"], load["rob"], load["va9"], load["mask"], load["vpn"] & 0xFF,
                                   load["pa"] & 0xFF)

    def make_load(self, pipe):
        rng = self.rng
        tid = self.thread_choice()
        if self.recent[tid] and rng.random() < 0.4:
            rob = rng.choice(self.recent[tid])
        elif self.window_ok(tid):
            rob = self.next_rob[tid]
            self.next_rob[tid] = (rob + 1) & 0xFF
            self.recent[tid].append(rob)
            self.recent[tid] = [r for r in self.recent[tid] if ((self.next_rob[tid] - r) & 0xFF) < 60]
        else:
            return None
        source_tid = tid if rng.random() < 0.85 or THREADS == 1 else 1 - tid
        targets = [e for e in self.live(source_tid) if e.addr is not None]
        if targets and rng.random() < 0.8:
            entry = rng.choice(targets)
            word = entry.addr["va"] >> 3 & 0x1FF
            ppn = entry.addr["ppn0"]
            if entry.addr["two_words"] and rng.random() < 0.5:
                word = (word + 1) & 0x1FF
                ppn = entry.addr["ppn1"]
            if rng.random() < 0.12:
                ppn = rng.choice([p for p in PPNS if p != ppn])
        else:
            word = rng.choice(WORDS)
            ppn = rng.choice(PPNS)
        kill = int(rng.random() < self.knobs.kill)

        # Reach some pages through the VA of another, as a synonym does
        vpn = rng.choice([p for p in PPNS if p != ppn]) if rng.random() < 0.1 else ppn

        # Kill a load of a thread flushed in its E1 cycle
        if tid in self.flushing and at_or_younger(rob, self.flushing[tid]):
            kill = 1
        return {"pipe": pipe, "tid": tid, "rob": rob, "va9": word, "mask": load_mask(rng), "pa": ppn, "vpn": vpn,
                "kill": kill}

    def drive_control(self, drive, obs, flops, forced, traffic):
        rng, knobs, cycle = self.rng, self.knobs, self.cycle

        # Results chosen by a directed test
        result = forced.get("result")
        if result is not None:
            kind, tid, idx = result[:3]
            if kind == "done":
                drive.update(drain_done_valid=1, drain_done_tid=tid, drain_done_csb_idx=idx)
                obs["done"] = (tid, idx)
            elif kind == "retry":
                mshr = result[3]
                drive.update(drain_retry_valid=1, drain_retry_tid=tid, drain_retry_csb_idx=idx,
                             drain_retry_mshr_valid=int(mshr is not None), drain_retry_mshr_idx=mshr or 0)
                obs["retry"] = (tid, idx, mshr)
                self.retry_block[tid] = cycle + 1
            else:
                drive.update(drain_error_valid=1, drain_error_tid=tid, drain_error_csb_idx=idx)
                obs["error"] = (tid, idx)
        if forced.get("fill") is not None:
            mshr, error = forced["fill"]
            drive.update(mshr_fill_valid=1, mshr_fill_idx=mshr, mshr_fill_error=error)
            obs["fill"] = (mshr, error)

        # Results, oldest first per thread
        sent_done = sent_retry = not knobs.auto_results
        for tid in rng.sample(range(THREADS), THREADS):
            queue = self.taken[tid]
            if not queue or queue[0][1] > cycle:
                continue
            idx = queue[0][0]
            roll = rng.random()
            if roll < knobs.retry + knobs.retry_mshr:
                if sent_retry:
                    continue
                sent_retry = True
                queue.clear()
                mshr = None
                if roll >= knobs.retry:
                    free = [m for m in range(MSHRS) if m not in self.waits]
                    mshr = rng.choice(free)
                    self.waits[mshr] = (tid, idx, cycle + rng.randrange(3, 25), rng.random() < knobs.fill_error)
                drive.update(drain_retry_valid=1, drain_retry_tid=tid, drain_retry_csb_idx=idx,
                             drain_retry_mshr_valid=int(mshr is not None), drain_retry_mshr_idx=mshr or 0)
                obs["retry"] = (tid, idx, mshr)
                self.retry_block[tid] = cycle + 1
            elif not sent_done:
                sent_done = True
                queue.popleft()
                drive.update(drain_done_valid=1, drain_done_tid=tid, drain_done_csb_idx=idx)
                obs["done"] = (tid, idx)

        # Fills
        ripe = [m for m, w in self.waits.items() if w[2] <= cycle]
        if obs["fill"] is not None:
            pass
        elif ripe:
            mshr = ripe[0]
            tid, idx, _, error = self.waits.pop(mshr)
            drive.update(mshr_fill_valid=1, mshr_fill_idx=mshr, mshr_fill_error=int(error))
            obs["fill"] = (mshr, int(error))
            if error:
                drive.update(drain_error_valid=1, drain_error_tid=tid, drain_error_csb_idx=idx)
                obs["error"] = (tid, idx)
        elif traffic and rng.random() < knobs.noise_fill:
            mshr = rng.choice([m for m in range(MSHRS) if m not in self.waits])
            drive.update(mshr_fill_valid=1, mshr_fill_idx=mshr, mshr_fill_error=int(rng.random() < 0.3))
            obs["fill"] = (mshr, drive["mshr_fill_error"])

        # Takes
        take = forced.get("take")
        for tid in range(THREADS):
            if not flops["drain_valid"] >> tid & 1 or self.retry_block[tid] >= cycle:
                continue
            if take is not None:
                want = take >> tid & 1
            else:
                want = knobs.take_threads >> tid & 1 and rng.random() < knobs.take
            if want:
                drive["drain_take"] |= 1 << tid
                self.took.append((cycle, tid, flops["drain_csb_idx"][tid]))
                if not knobs.auto_results:
                    continue
                last = self.taken[tid][-1][1] if self.taken[tid] else cycle
                self.taken[tid].append((flops["drain_csb_idx"][tid], max(last + 1, cycle + rng.randrange(3, 7))))

    def observe(self, obs):
        if obs["m_stc_valid"]:
            entry = self.entries.get(obs["m_stc_sq_idx"], self.released_fences.pop(obs["m_stc_sq_idx"], None))
            if entry is not None:
                entry.completed = True
        for idx in obs["release_set"]:
            entry = self.entries.pop(idx, None)
            if entry is not None:
                self.order[entry.tid].remove(idx)
                if entry.op == OP_FENCE and entry.committed:
                    self.released_fences[idx] = entry
            self.free[idx] = self.cycle + 2

    async def idle(self, cycles, traffic=False):
        for _ in range(cycles):
            await self.step(traffic=traffic)

    async def finish(self, limit=3000):
        """Stop new work, commit and drain everything, and check the queues empty."""
        saved = self.knobs
        self.knobs = Knobs(disp=0, flush=0, load=0.3, fault=0, miss=0, noise_fill=0, take=0.7, retry=0.02,
                           retry_mshr=0.02, fill_error=0.1, commit=1.0, addr=1.0, data=1.0)
        for _ in range(limit):
            obs = await self.step(traffic=True)
            if not self.entries and obs["csb_empty"] & ((1 << THREADS) - 1) == (1 << THREADS) - 1 \
                    and not any(self.taken) and not self.waits:
                break
        else:
            raise AssertionError(f"{self.name}: queues not empty after {limit} cycles: "
                                 f"{sorted(self.entries)} csb_empty {obs['csb_empty']}")
        await self.idle(4)
        self.knobs = saved


async def start(dut, seed, name, knobs=None):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name_in in INPUTS:
        getattr(dut, name_in).value = 0
    dut.rst_n.value = 0
    bench = Bench(dut, seed, name, knobs)
    bench.log(f"THREADS={THREADS} SQ_DEPTH={SQ_DEPTH} seed {seed}")
    for _ in range(4):
        await bench.step(reset=True)
    return bench


def require(bench, **minimum):
    stats = bench.model.stats
    for key, count in minimum.items():
        assert stats.get(key, 0) >= count, f"{bench.name}: only {stats.get(key, 0)} '{key}' events, need {count}"
    bench.log(f"done, model counts {dict(sorted(stats.items()))}")


@cocotb.test()
async def random_traffic(dut):
    """Mixed traffic on fixed seeds with the model as scoreboard."""
    bench = await start(dut, SEED * 100 + 1, "random_traffic")
    for _ in range(4000):
        await bench.step()
    await bench.finish()
    require(bench, sq_hit=50, sq_partial=10, sq_alias=5, sq_wait=5, csb_hit=20, merge=5, drain_done=50,
            drain_retry=2, drain_retry_mshr=2, complete=200, sq_other_page_synonym=5, sq_other_page_passed=5)


async def do(bench, **forced):
    bench.forced = forced
    return await bench.step(traffic=False)


def free_index(bench):
    return min(idx for idx, ready in bench.free.items() if ready <= bench.cycle + 1)


async def new_store(bench, tid, size, word, offset, ppn, data=None, rob=None):
    idx = free_index(bench)
    disp = (tid, OP_STORE, size, idx) if rob is None else (tid, OP_STORE, size, idx, rob)
    await do(bench, disp=disp)
    entry = bench.entries[idx]
    address = bench.make_address(entry, word=word, offset=offset, ppn=ppn)
    entry.data = bench.rng.getrandbits(64) if data is None else data
    await do(bench, aw=dict(address, idx=idx, fault=0, miss=0, miss_high=0), std=(idx, entry.data))
    return entry


async def wait_for(bench, condition, what, limit=300, **forced):
    for _ in range(limit):
        if condition():
            return
        await do(bench, **forced)
    raise AssertionError(f"{bench.name}: timed out waiting for {what}")


async def commit(bench, *entries, loads=None):
    await wait_for(bench, lambda: all(e.completed for e in entries), "store completion")
    return await do(bench, commit=[e.idx for e in entries], loads=loads)


def forward(obs, pipe):
    """Return the load pipe's view of one E2 result: (source, flags, data)."""
    if obs["sq_fwd_cand"][pipe]:
        flags = tuple(obs[f"sq_fwd_{k}"][pipe] for k in ("hit", "wait_data", "partial", "alias"))
        return "sq", flags, obs["sq_fwd_data"][pipe]
    if obs["csb_fwd_cand"][pipe]:
        flags = (obs["csb_fwd_hit"][pipe], 0, obs["csb_fwd_partial"][pipe], obs["csb_fwd_alias"][pipe])
        return "csb", flags, obs["csb_fwd_data"][pipe]
    return None, (0, 0, 0, 0), 0


def offers(bench, tid, first, last):
    """Distinct drain offers of a thread between two cycles, as (cycle, idx, line, mask)."""
    seen = []
    for cycle in range(first, last + 1):
        obs = bench.record.get(cycle)
        if obs is None or not obs["rst_n"] or not obs["drain_valid"] >> tid & 1:
            continue
        item = (obs["drain_csb_idx"][tid], obs["drain_line"][tid], obs["drain_mask"][tid])
        if not seen or seen[-1][1:] != item:
            seen.append((cycle,) + item)
    return seen


@cocotb.test()
async def forward_sweep(dut):
    """Every store size and offset against every load size and offset in its words."""
    bench = await start(dut, SEED * 100 + 2, "forward_sweep", Knobs(take=0.5, retry=0, retry_mshr=0))
    counts = {"hit": 0, "partial": 0, "alias": 0, "none": 0, "other_page": 0, "synonym": 0}
    for tid in range(THREADS):
        for size in range(4):
            for offset in range(8):
                word = (0x30, 0x37, 0x1FF)[(size + offset) % 3]
                ppn = PPNS[offset % 2]
                entry = await new_store(bench, tid, size, word, offset, ppn)
                count = 1 << size
                window = ((1 << count) - 1) << offset
                words = [(word, ppn, window & 0xFF)]
                if window >> 8:
                    words.append(((word + 1) & 0x1FF, entry.addr["ppn1"], window >> 8))

                # Plan the loads of this store
                plan = []
                younger = (entry.rob + 1) & 0xFF
                for k, (load_word, load_ppn, store_mask) in enumerate(words):
                    for load_size in range(4):
                        load_count = 1 << load_size
                        for load_offset in range(9 - load_count):
                            mask = ((1 << load_count) - 1) << load_offset
                            plan.append((k, load_word, load_ppn, store_mask, mask, tid, younger, load_ppn))
                    alias_ppn = PPNS[2] if load_ppn != PPNS[2] else PPNS[0]
                    plan.append((k, load_word, alias_ppn, store_mask, 0xFF, tid, younger, alias_ppn))
                    plan.append((k, load_word, load_ppn, store_mask, 0xFF, tid, younger, alias_ppn))
                    plan.append((k, load_word, alias_ppn, store_mask, 0xFF, tid, younger, load_ppn))
                    plan.append((k, load_word, load_ppn, store_mask, 0xFF, tid, (entry.rob - 1) & 0xFF, load_ppn))
                    if THREADS == 2:
                        plan.append((k, load_word, load_ppn, store_mask, 0xFF, 1 - tid, bench.next_rob[1 - tid],
                                     load_ppn))

                # Issue two loads per cycle
                issued = []
                for first in range(0, len(plan), 2):
                    loads = []
                    for pipe, item in enumerate(plan[first:first + 2]):
                        k, load_word, load_ppn, store_mask, mask, load_tid, rob, load_vpn = item
                        loads.append({"pipe": pipe, "tid": load_tid, "rob": rob, "va9": load_word, "mask": mask,
                                      "pa": load_ppn, "vpn": load_vpn})
                        issued.append((bench.cycle + 1, pipe, item))
                    await do(bench, loads=loads)
                await do(bench)

                # Check against the byte arithmetic of this test
                for cycle, pipe, item in issued:
                    k, load_word, load_ppn, store_mask, mask, load_tid, rob, load_vpn = item
                    source, flags, data = forward(bench.record[cycle + 1], pipe)
                    other = bench.record[cycle + 1]["sq_fwd_other"][pipe]
                    other_idx = bench.record[cycle + 1]["sq_fwd_other_idx"][pipe]
                    overlap = store_mask & mask
                    own = load_tid == tid and older(entry.rob, rob)
                    where = (f"store size {size} offset {offset} word {k} load mask {mask:#04x} rob {rob} "
                             f"t{load_tid} page {load_vpn:#x}")
                    if not own or not overlap:
                        assert source is None and not other, f"{where}: forwarded from {source}, other {other}"
                        counts["none"] += 1
                        continue

                    # A store of another VA page is passed over, and flagged if its low PPN bits are the load's
                    crossing = k == 1 and load_word == 0
                    if (load_vpn & 0xFF) != (ppn & 0xFF) and not crossing:
                        synonym = (words[k][1] & 0xFF) == (load_ppn & 0xFF)
                        assert source is None, f"{where}: forwarded from {source} across pages"
                        assert other == int(synonym) and (not other or other_idx == entry.idx), \
                            f"{where}: other-page flag {other} index {other_idx}, expected {int(synonym)}"
                        counts["synonym" if synonym else "other_page"] += 1
                        continue
                    assert not other, f"{where}: other-page flag for a store of the load's page"
                    assert source == "sq", f"{where}: source {source}"
                    if load_ppn != words[k][1]:
                        assert flags == (0, 0, 0, 1), f"{where}: flags {flags}, expected alias"
                        counts["alias"] += 1
                    elif overlap == mask:
                        assert flags == (1, 0, 0, 0), f"{where}: flags {flags}, expected hit"
                        for j in range(8):
                            if mask >> j & 1:
                                want = (entry.data >> (8 * (8 * k + j - offset))) & 0xFF
                                assert (data >> (8 * j)) & 0xFF == want, f"{where}: byte {j}"
                        counts["hit"] += 1
                    else:
                        assert flags == (0, 0, 1, 0), f"{where}: flags {flags}, expected partial"
                        counts["partial"] += 1

                # Remove the store before the next one
                await do(bench, flush=[(tid, entry.rob)])
                await do(bench)
        bench.log(f"thread {tid} swept, counts {counts}")
    assert min(counts.values()) > 0, f"sweep missed a case: {counts}"
    await bench.finish()


@cocotb.test()
async def youngest_older_pick(dut):
    """Youngest older store wins, younger stores and the other thread are ignored, data waits and wakes."""
    bench = await start(dut, SEED * 100 + 3, "youngest_older_pick", Knobs(take=0))
    tid = 0
    first = await new_store(bench, tid, 3, 0x28, 0, PPNS[0], data=0x1111111111111111)
    middle = await new_store(bench, tid, 1, 0x28, 2, PPNS[0], data=0x2222)
    gap_rob = bench.next_rob[tid]
    bench.next_rob[tid] = (gap_rob + 1) & 0xFF
    last = await new_store(bench, tid, 0, 0x28, 3, PPNS[0], data=0x33)
    if THREADS == 2:
        await new_store(bench, 1, 3, 0x28, 0, PPNS[0], data=0x4444444444444444)
    await do(bench)

    # Loads placed between the stores in age
    cases = [
        ((middle.rob + 1) & 0xFF, 0x0C, "sq", (1, 0, 0, 0), middle.idx),
        ((middle.rob + 1) & 0xFF, 0xFF, "sq", (0, 0, 1, 0), middle.idx),
        ((middle.rob + 1) & 0xFF, 0x03, "sq", (1, 0, 0, 0), first.idx),
        (gap_rob, 0x08, "sq", (1, 0, 0, 0), middle.idx),
        ((last.rob + 1) & 0xFF, 0x08, "sq", (1, 0, 0, 0), last.idx),
        ((last.rob + 1) & 0xFF, 0x0C, "sq", (0, 0, 1, 0), last.idx),
        (first.rob, 0xFF, None, (0, 0, 0, 0), None),
    ]
    for rob, mask, source, flags, idx in cases:
        await do(bench, loads=[{"pipe": 0, "tid": tid, "rob": rob, "va9": 0x28, "mask": mask, "pa": PPNS[0]}])
        obs = await do(bench)
        got = forward(obs, 0)
        assert (got[0], got[1]) == (source, flags), f"load rob {rob} mask {mask:#x}: {got[:2]}, expected {source} {flags}"
        if source == "sq":
            assert obs["sq_fwd_idx"][0] == idx, f"load rob {rob}: picked entry {obs['sq_fwd_idx'][0]}, expected {idx}"
    if THREADS == 2:
        await do(bench, loads=[{"pipe": 1, "tid": 1, "rob": bench.next_rob[1], "va9": 0x28, "mask": 0x01,
                                "pa": PPNS[0]}])
        obs = await do(bench)
        assert forward(obs, 1)[:2] == ("sq", (1, 0, 0, 0)), "thread 1 load did not see its own store"
        assert (obs["sq_fwd_data"][1] & 0xFF) == 0x44, "thread 1 load saw another thread's data"

    # Data missing, then written
    waiting_idx = free_index(bench)
    await do(bench, disp=(tid, OP_STORE, 2, waiting_idx))
    waiting = bench.entries[waiting_idx]
    address = bench.make_address(waiting, word=0x29, offset=4, ppn=PPNS[1])
    await do(bench, aw=dict(address, idx=waiting_idx, fault=0, miss=0, miss_high=0))
    probe = {"pipe": 1, "tid": tid, "rob": (waiting.rob + 1) & 0xFF, "va9": 0x29, "mask": 0x30, "pa": PPNS[1]}
    await do(bench, loads=[probe])
    obs = await do(bench)
    assert forward(obs, 1)[:2] == ("sq", (0, 1, 0, 0)), f"missing data gave {forward(obs, 1)[:2]}"
    obs = await do(bench, std=(waiting_idx, 0xAABBCCDD))
    assert obs["sq_data_valid"] and obs["sq_data_idx"] == waiting_idx, "no data wake pulse"
    await do(bench, loads=[probe])
    obs = await do(bench)
    assert forward(obs, 1)[:2] == ("sq", (1, 0, 0, 0)), f"written data gave {forward(obs, 1)[:2]}"
    assert (obs["sq_fwd_data"][1] >> 32) & 0xFFFF == 0xCCDD, "forwarded bytes wrong after data write"
    await bench.finish()
    require(bench, sq_wait=1, sq_hit=5, sq_partial=2)


@cocotb.test()
async def commit_hold_search(dut):
    """A committed store stays searchable in the SQ two cycles after its copy, then in the CSB until its write."""
    bench = await start(dut, SEED * 100 + 4, "commit_hold_search",
                        Knobs(take=0, retry=0, retry_mshr=0))
    for tid in range(THREADS):
        store = await new_store(bench, tid, 3, 0x31, 0, PPNS[0])
        load = {"pipe": 0, "tid": tid, "rob": (store.rob + 1) & 0xFF, "va9": 0x31, "mask": 0xFF, "pa": PPNS[0]}
        await commit(bench, store, loads=[load])
        commit_cycle = bench.cycle
        for _ in range(8):
            await do(bench, loads=[load])
        await do(bench)
        release = next(c for c in range(commit_cycle, bench.cycle + 1) if store.idx in bench.record[c]["release_set"])
        assert release == commit_cycle + 4, f"thread {tid} store released {release - commit_cycle} cycles after commit"
        for e1 in range(commit_cycle, commit_cycle + 9):
            source, flags, data = forward(bench.record[e1 + 1], 0)
            step = e1 - commit_cycle
            assert flags[0] and data == store.data, f"thread {tid} load E1 at commit+{step}: {source} {flags}"
            if step <= 3:
                assert source == "sq", f"thread {tid} load E1 at commit+{step} not served by the SQ"
            if step >= 3:
                obs = bench.record[e1 + 1]
                assert obs["csb_fwd_hit"][0], f"thread {tid} load E1 at commit+{step} not found in the CSB"

        # Drain it while loads keep reading it
        bench.knobs.take = 1.0
        start_cycle = bench.cycle
        while not bench.took or bench.took[-1][1] != tid:
            await do(bench, loads=[load])
        while not any(bench.record[c]["done"] for c in range(start_cycle, bench.cycle + 1)):
            await do(bench, loads=[load])
        done = next(c for c in range(start_cycle, bench.cycle + 1) if bench.record[c]["done"])
        for _ in range(4):
            await do(bench, loads=[load])
        await do(bench)
        assert bench.record[done + 1]["csb_fwd_hit"][0], f"thread {tid} load E1 in the write cycle missed the CSB"
        assert not bench.record[done + 3]["csb_fwd_cand"][0], f"thread {tid} CSB entry still found after its free"
        bench.knobs.take = 0
    await bench.finish()


@cocotb.test()
async def committed_store_rob_wrap(dut):
    """A committed store waiting on a full CSB is older than any load and survives a flush."""
    bench = await start(dut, SEED * 100 + 5, "committed_store_rob_wrap", Knobs(take=0, retry=0, retry_mshr=0))
    tid = THREADS - 1
    fillers = []
    for n in range(6):
        entry = await new_store(bench, tid, 3, 0x08 * n + 0x100, 0, PPNS[1])
        await commit(bench, entry)
        fillers.append(entry)
    store = await new_store(bench, tid, 2, 0x2F, 4, PPNS[0], data=0x5A5A5A5A)
    await commit(bench, store)
    await bench.idle(6)
    assert store.idx in bench.entries, "committed store left the SQ with the CSB full"

    # Load whose ROB index has advanced by 130
    far = (store.rob + 130) & 0xFF
    load = {"pipe": 1, "tid": tid, "rob": far, "va9": 0x2F, "mask": 0xF0, "pa": PPNS[0]}
    await do(bench, loads=[load])
    obs = await do(bench)
    assert forward(obs, 1)[:2] == ("sq", (1, 0, 0, 0)), f"wrapped load gave {forward(obs, 1)[:2]}"
    assert obs["sq_fwd_data"][1] >> 32 == 0x5A5A5A5A

    # Younger uncommitted store whose index compares older than the committed one's would
    bench.next_rob[tid] = (store.rob + 131) & 0xFF
    newer = await new_store(bench, tid, 0, 0x2F, 5, PPNS[0], data=0xC3)
    await do(bench)
    load["rob"] = (store.rob + 140) & 0xFF
    await do(bench, loads=[load])
    obs = await do(bench)
    assert forward(obs, 1)[:2] == ("sq", (0, 0, 1, 0)) and obs["sq_fwd_idx"][1] == newer.idx, \
        f"load after a younger store picked {obs['sq_fwd_idx'][1]} with {forward(obs, 1)[:2]}"
    await do(bench, flush=[(tid, newer.rob)])

    # Flush that covers the store's ROB index
    flush_rob = (store.rob + 200) & 0xFF
    bench.next_rob[tid] = (flush_rob + 1) & 0xFF
    young = await new_store(bench, tid, 3, 0x2F, 0, PPNS[0])
    await do(bench, flush=[(tid, flush_rob)])
    obs = await do(bench)
    assert obs["sq_valid_vec"] >> store.idx & 1, "flush removed a committed store"
    assert not obs["sq_valid_vec"] >> young.idx & 1, "flush kept an uncommitted store"
    load["rob"] = (flush_rob + 3) & 0xFF
    await do(bench, loads=[load])
    obs = await do(bench)
    assert forward(obs, 1)[:2] == ("sq", (1, 0, 0, 0)), f"load after flush gave {forward(obs, 1)[:2]}"
    await bench.finish()
    require(bench, sq_committed_rob_wrap=2)


@cocotb.test()
async def coalesce_youngest(dut):
    """Stores merge only into the youngest entry, and never into one on offer."""
    bench = await start(dut, SEED * 100 + 6, "coalesce_youngest", Knobs(take=0, retry=0, retry_mshr=0))
    for tid in range(THREADS):
        begin = bench.cycle
        line_m, line_l = 0x10, 0x11
        x = await new_store(bench, tid, 3, line_m * 8, 0, PPNS[0])
        await commit(bench, x)
        a = await new_store(bench, tid, 0, line_l * 8 + 1, 0, PPNS[0])
        b = await new_store(bench, tid, 1, line_l * 8 + 2, 2, PPNS[0])
        await commit(bench, a, b)
        c = await new_store(bench, tid, 2, line_l * 8 + 5, 4, PPNS[0])
        await commit(bench, c)
        e = await new_store(bench, tid, 0, line_m * 8 + 7, 7, PPNS[0])
        await commit(bench, e)
        f = await new_store(bench, tid, 0, line_l * 8 + 1, 1, PPNS[0])
        await commit(bench, f)
        await bench.idle(6)

        # Take until the youngest entry is on offer, then store to its line
        for _ in range(3):
            await do(bench, take=1 << tid)
            await bench.idle(3)
        d = await new_store(bench, tid, 0, line_l * 8 + 3, 0, PPNS[0])
        await commit(bench, d)
        await bench.idle(6)
        bench.knobs.take = 1.0
        await bench.idle(30)
        bench.knobs.take = 0
        seen = [(line & 0x3F, mask) for _, _, line, mask in offers(bench, tid, begin, bench.cycle)]
        expected = [(line_m, 0xFF), (line_l, 0x01 << 8 | 0x0C << 16 | 0xF0 << 40), (line_m, 0x80 << 56),
                    (line_l, 0x02 << 8), (line_l, 0x01 << 24)]
        assert seen == expected, f"thread {tid} drain offers {[(hex(l), hex(m)) for l, m in seen]}"
    await bench.finish()
    require(bench, merge=2 * THREADS)


async def take_one(bench, tid):
    for _ in range(50):
        await do(bench, take=1 << tid)
        if bench.took and bench.took[-1][0] == bench.cycle and bench.took[-1][1] == tid:
            return bench.took[-1][2]
    raise AssertionError(f"{bench.name}: thread {tid} offered no drain")


async def committed_lines(bench, tid, lines):
    stores = []
    for line in lines:
        entry = await new_store(bench, tid, 3, line * 8, 0, PPNS[0])
        await commit(bench, entry)
        stores.append(entry)
    await bench.idle(6)
    return stores


@cocotb.test()
async def drain_retry_rewind(dut):
    """Retry rewinds the thread's drains, an MSHR retry waits for its fill, an error drops the entry."""
    bench = await start(dut, SEED * 100 + 7, "drain_retry_rewind", Knobs(take=0, auto_results=False))
    for tid in range(THREADS):
        # Retry without an MSHR
        await committed_lines(bench, tid, [0x20, 0x21, 0x22])
        first = [await take_one(bench, tid) for _ in range(3)]
        await do(bench, result=("retry", tid, first[0], None))
        again = [await take_one(bench, tid) for _ in range(3)]
        assert again == first, f"thread {tid} re-drain order {again}, first order {first}"
        for idx in again:
            await do(bench, result=("done", tid, idx))
        await bench.idle(3)

        # Retry that waits for its MSHR
        await committed_lines(bench, tid, [0x23, 0x24])
        first = [await take_one(bench, tid) for _ in range(2)]
        await do(bench, result=("retry", tid, first[0], 5))
        begin = bench.cycle
        await bench.idle(8)
        await do(bench, fill=(7, 0))
        await bench.idle(4)
        assert not offers(bench, tid, begin + 2, bench.cycle), f"thread {tid} drained before its MSHR fill"
        await do(bench, fill=(5, 0))
        again = [await take_one(bench, tid) for _ in range(2)]
        assert again == first, f"thread {tid} re-drain after fill {again}, first order {first}"
        for idx in again:
            await do(bench, result=("done", tid, idx))

        # Fill in the retry cycle
        await committed_lines(bench, tid, [0x25])
        idx = await take_one(bench, tid)
        await do(bench, result=("retry", tid, idx, 11), fill=(11, 0))
        assert await take_one(bench, tid) == idx, f"thread {tid} fill in the retry cycle was lost"
        await do(bench, result=("done", tid, idx))

        # Store to the line of an entry waiting for ownership
        await committed_lines(bench, tid, [0x28])
        idx = await take_one(bench, tid)
        await do(bench, result=("retry", tid, idx, 3))
        late = await new_store(bench, tid, 0, 0x28 * 8 + 5, 1, PPNS[0])
        await commit(bench, late)
        await bench.idle(6)
        await do(bench, fill=(3, 0))
        assert await take_one(bench, tid) == idx, f"thread {tid} waiting entry not re-drained"
        obs = bench.record[bench.cycle]
        assert obs["drain_mask"][tid] == 0xFF | 0x02 << 40, \
            f"thread {tid} store not merged into the waiting entry: mask {obs['drain_mask'][tid]:#x}"
        await do(bench, result=("done", tid, idx))

        # Errored ownership drops the entry
        await committed_lines(bench, tid, [0x26, 0x27])
        first = [await take_one(bench, tid) for _ in range(2)]
        await do(bench, result=("retry", tid, first[0], 9))
        await bench.idle(3)
        await do(bench, fill=(9, 1), result=("error", tid, first[0]))
        obs = await do(bench)
        assert obs["csb_free_valid"] >> tid & 1 and obs["csb_free_idx"][tid] == first[0], \
            f"thread {tid} errored entry not freed"
        second = await take_one(bench, tid)
        assert second == first[1], f"thread {tid} drained {second} after the error, expected {first[1]}"
        await do(bench, result=("done", tid, second))
        await bench.idle(4)
        assert bench.record[bench.cycle]["csb_empty"] >> tid & 1, f"thread {tid} CSB not empty at the end"
    bench.knobs.auto_results = True
    await bench.finish()
    require(bench, drain_retry=THREADS, drain_retry_mshr=4 * THREADS, drain_error=THREADS, merge_into_waiting=THREADS)


@cocotb.test()
async def completion_and_fence(dut):
    """Completion after address and data, faults without data, atomics, and fences behind the CSB."""
    bench = await start(dut, SEED * 100 + 8, "completion_and_fence", Knobs(take=0))
    tid = 0

    # Address first, data later
    idx = free_index(bench)
    await do(bench, disp=(tid, OP_STORE, 2, idx))
    entry = bench.entries[idx]
    address = bench.make_address(entry, word=0x40, offset=0, ppn=PPNS[0])
    await do(bench, aw=dict(address, idx=idx, fault=0, miss=0, miss_high=0))
    await bench.idle(6)
    assert not entry.completed, "store completed without data"
    await do(bench, std=(idx, 0x12345678))
    await wait_for(bench, lambda: entry.completed, "store completion", limit=10)
    await bench.idle(4)
    completions = [c for c in range(bench.cycle - 15, bench.cycle + 1)
                   if bench.record[c]["m_stc_valid"] and bench.record[c]["m_stc_sq_idx"] == idx]
    assert len(completions) == 1, f"store completed {len(completions)} times"
    await do(bench, flush=[(tid, entry.rob)])

    # Data first, address later
    idx = free_index(bench)
    await do(bench, disp=(tid, OP_STORE, 3, idx))
    entry = bench.entries[idx]
    await do(bench, std=(idx, 0x0102030405060708))
    await bench.idle(4)
    assert not entry.completed, "store completed without its address"
    address = bench.make_address(entry, word=0x41, offset=0, ppn=PPNS[0])
    obs = await do(bench, aw=dict(address, idx=idx, fault=0, miss=0, miss_high=0))
    written = bench.cycle
    await wait_for(bench, lambda: entry.completed, "store completion", limit=10)
    done = max(c for c in range(written, bench.cycle + 1) if bench.record[c]["m_stc_valid"])
    assert done >= written + 2, f"completion {done - written} cycles after the address write"
    await do(bench, flush=[(tid, entry.rob)])

    # Faulted store and misaligned atomic, no data
    for op, fault in ((OP_STORE, FAULT_PAGE), (OP_AMO, FAULT_MISALIGN)):
        idx = free_index(bench)
        await do(bench, disp=(tid, op, 3, idx))
        entry = bench.entries[idx]
        address = bench.make_address(entry, word=0x42, offset=3, ppn=PPNS[1])
        await do(bench, aw=dict(address, idx=idx, fault=fault, miss=0, miss_high=0))
        await wait_for(bench, lambda: entry.completed, "faulted completion", limit=10)
        obs = bench.record[bench.cycle]
        assert (obs["m_stc_fault"], obs["m_stc_data"]) == (fault, address["va"]), \
            f"op {op} fault {obs['m_stc_fault']} data {obs['m_stc_data']:#x}"
        await do(bench, flush=[(tid, entry.rob)])

    # Aligned atomic never completes in this release
    idx = free_index(bench)
    await do(bench, disp=(tid, OP_AMO, 3, idx))
    entry = bench.entries[idx]
    address = bench.make_address(entry, word=0x43, offset=0, ppn=PPNS[1])
    await do(bench, aw=dict(address, idx=idx, fault=0, miss=0, miss_high=0), std=(idx, 5))
    await bench.idle(20)
    assert not entry.completed, "atomic completed"
    assert bench.record[bench.cycle]["sq_blocking_vec"] >> idx & 1, "atomic not blocking"
    await do(bench, flush=[(tid, entry.rob)])

    # Fence behind committed stores, with the other thread's CSB held full
    if THREADS == 2:
        await committed_lines(bench, 1, [0x38, 0x39, 0x3A, 0x3B, 0x3C, 0x3D])
        bench.knobs.take_threads = 1
    stores = await committed_lines(bench, tid, [0x30, 0x31])
    idx = free_index(bench)
    await do(bench, disp=(tid, OP_FENCE, 0, idx))
    fence = bench.entries[idx]
    await do(bench, commit=[idx])
    await bench.idle(20)
    assert not fence.completed, "fence completed with stores in the CSB"
    assert bench.record[bench.cycle]["sq_blocking_vec"] >> idx & 1, "fence not blocking"
    assert bench.record[bench.cycle]["sq_cmt_count_t0"] == 1, "committed fence not counted"
    bench.knobs.take = 1.0
    await wait_for(bench, lambda: fence.completed, "fence completion", limit=100)
    frees = [c for c in range(bench.cycle - 100, bench.cycle) if c in bench.record
             and bench.record[c]["rst_n"] and bench.record[c]["csb_free_valid"] & 1]
    assert frees and max(frees) < bench.cycle, "fence completed before the CSB emptied"
    assert stores
    if THREADS == 2:
        assert not bench.record[bench.cycle]["csb_empty"] >> 1 & 1, "thread 1 CSB drained during the fence check"
    bench.knobs.take_threads = 3
    await bench.finish()
    require(bench, fence=1, complete=6)


@cocotb.test()
async def flush_keeps_committed(dut):
    """Flush removes uncommitted entries at or after its index and keeps committed ones."""
    bench = await start(dut, SEED * 100 + 9, "flush_keeps_committed", Knobs(take=0))
    for tid in range(THREADS):
        # Fill the CSB so that the committed store waits in the SQ
        await committed_lines(bench, tid, [0x08 * n + 0x100 for n in range(6)])
        kept = await new_store(bench, tid, 3, 0x50, 0, PPNS[0])
        await commit(bench, kept)
        older_store = await new_store(bench, tid, 3, 0x51, 0, PPNS[0])
        target = await new_store(bench, tid, 3, 0x52, 0, PPNS[0])
        younger = await new_store(bench, tid, 3, 0x53, 0, PPNS[0])
        if THREADS == 2:
            other = await new_store(bench, 1 - tid, 3, 0x52, 0, PPNS[0])
        late = free_index(bench)
        await do(bench, disp=(tid, OP_STORE, 3, late))
        late_address = bench.make_address(bench.entries[late], word=0x54, offset=0, ppn=PPNS[0])
        obs = await do(bench, flush=[(tid, target.rob)],
                       aw=dict(late_address, idx=late, fault=0, miss=0, miss_high=0), std=(late, 0x66))
        assert late in obs["release_set"], "entry written in the flush cycle not released"
        assert {target.idx, younger.idx} <= obs["release_set"], "flushed entries not released"
        assert kept.idx not in obs["release_set"] and older_store.idx not in obs["release_set"], \
            "flush released an older or committed entry"
        obs = await do(bench)
        valid = obs["sq_valid_vec"]
        assert not valid >> target.idx & 1 and not valid >> younger.idx & 1, "flushed entries still valid"
        assert valid >> older_store.idx & 1, "older entry removed"
        assert valid >> kept.idx & 1, "committed entry removed"
        if THREADS == 2:
            assert valid >> other.idx & 1, "other thread's entry removed"
            await do(bench, flush=[(1 - tid, other.rob)])
        await do(bench, flush=[(tid, older_store.rob)])
        bench.knobs.take = 1.0
        await bench.idle(20)
        bench.knobs.take = 0
    await bench.finish()


@cocotb.test()
async def commit_second_port(dut):
    """A commit on the second port alone, while the idle first port carries the same index."""
    bench = await start(dut, SEED * 100 + 14, "commit_second_port", Knobs(take=0))
    for tid in range(THREADS):
        # Fill the CSB so that the committed store waits in the SQ
        await committed_lines(bench, tid, [0x20 + n for n in range(6)])
        store = await new_store(bench, tid, 3, 0x70, 0, PPNS[0])
        await wait_for(bench, lambda: store.completed, "store completion")
        await do(bench, commit=[None, store.idx], idle_idx=store.idx)
        await bench.idle(4)
        count = bench.record[bench.cycle][f"sq_cmt_count_t{tid}"]
        bench.log(f"thread {tid}: committed count {count} after a second-port commit")
        assert count == 1, f"thread {tid}: committed count {count} after one commit, expected 1"
        bench.knobs.take = 1.0
        await bench.idle(40)
        bench.knobs.take = 0
    await bench.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Access in the first cycle after reset, and reset with every queue busy."""
    bench = await start(dut, SEED * 100 + 10, "reset_mid_traffic")
    for round_number in range(3):
        # First cycle after reset
        idx = free_index(bench)
        load = {"pipe": 0, "tid": 0, "rob": (bench.next_rob[0] + 1) & 0xFF, "va9": 0x60, "mask": 0xFF,
                "pa": PPNS[0]}
        obs = await do(bench, disp=(0, OP_STORE, 3, idx), loads=[load])
        assert obs["s_std_ready"], "data port not ready in the first cycle after reset"
        entry = bench.entries[idx]
        address = bench.make_address(entry, word=0x60, offset=0, ppn=PPNS[0])
        obs = await do(bench, aw=dict(address, idx=idx, fault=0, miss=0, miss_high=0), std=(idx, 0x77))
        assert obs["sq_valid_vec"] >> idx & 1, "store dispatched in the first cycle after reset was lost"
        await commit(bench)
        await wait_for(bench, lambda: entry.completed, "first store completion", limit=20)

        # Busy traffic, then reset
        bench.knobs = Knobs(take=0.3)
        for _ in range(400):
            await bench.step()
        busy = bench.record[bench.cycle]
        bench.log(f"reset {round_number} with {bin(busy['sq_valid_vec']).count('1')} SQ entries, "
                  f"csb_empty {busy['csb_empty']}")
        for _ in range(3):
            await bench.step(reset=True)
    await bench.finish()
    require(bench, complete=100)


@cocotb.test()
async def random_flush_storm(dut):
    """Frequent flushes and kills against the model."""
    bench = await start(dut, SEED * 100 + 11, "random_flush_storm", Knobs(flush=0.08, kill=0.1))
    for _ in range(2500):
        await bench.step()
    await bench.finish()
    require(bench, sq_hit=20, complete=200)


@cocotb.test()
async def random_csb_pressure(dut):
    """Slow drains keep the CSB full and committed stores waiting in the SQ."""
    bench = await start(dut, SEED * 100 + 12, "random_csb_pressure",
                        Knobs(take=0.08, commit=0.9, load=0.9, disp=0.6))
    for _ in range(3000):
        await bench.step()
    await bench.finish()
    require(bench, sq_committed_pick=20, merge=5, drain_done=50)


@cocotb.test()
async def store_walk_replay(dut):
    """DTLB misses wait for their walk, replay with the walk's fault, and complete."""
    bench = await start(dut, SEED * 100 + 13, "store_walk_replay", Knobs(replay_take=0, take=0.5))
    tid = THREADS - 1
    cases = [("walk", 0, 1), ("walk", 1, 0), ("full", 0, 0), ("done", 0, 0), ("done", 2, 0)]
    for kind, fault, walk_id in cases:
        idx = free_index(bench)
        await do(bench, disp=(tid, OP_STORE, 3, idx))
        entry = bench.entries[idx]
        address = bench.make_address(entry, word=0x70, offset=0, ppn=PPNS[0])
        await do(bench, aw=dict(address, idx=idx, fault=0, miss=1, miss_high=0), std=(idx, 0x99))
        bench.pending_ww.clear()
        ww = {"idx": idx, "done": int(kind == "done"), "full": int(kind == "full"), "walk_id": walk_id,
              "fault": fault if kind == "done" else 0}
        await do(bench, ww=ww)
        await bench.idle(5)
        assert not bench.record[bench.cycle]["rpl_valid"] or kind == "done", f"{kind}: replay offered before its walk"
        if kind == "walk":
            await do(bench, walk_done=(1 - walk_id, 0))
            await bench.idle(3)
            assert not bench.record[bench.cycle]["rpl_valid"], "replay woken by another walk"
            await do(bench, walk_done=(walk_id, fault))
        elif kind == "full":
            await do(bench, walk_free=1)
        await wait_for(bench, lambda: bench.record[bench.cycle]["rpl_valid"], "replay offer", limit=10)
        obs = bench.record[bench.cycle]
        assert (obs["rpl_sq_idx"], obs["rpl_va"], obs["rpl_prefault"]) == (idx, address["va"], fault), \
            f"{kind}: replay offer {obs['rpl_sq_idx']} {obs['rpl_va']:#x} {obs['rpl_prefault']}"
        await do(bench, rpl_take=1)
        await do(bench)
        aw = dict(address, idx=idx, fault=fault, miss=0, miss_high=0)
        await do(bench, aw=aw)
        await wait_for(bench, lambda: entry.completed, "replayed store completion", limit=10)
        assert bench.record[bench.cycle]["m_stc_fault"] == fault
        await do(bench, flush=[(tid, entry.rob)])
    await bench.finish()
    require(bench, replay_taken=len(cases))
