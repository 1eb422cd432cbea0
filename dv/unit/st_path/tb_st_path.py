"""Store queue and CSB: random stores, walks, commits, flushes, forwarding probes and drains."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

THREADS = int(os.environ.get("TB_THREADS", "2"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
CYCLES = int(os.environ.get("TB_CYCLES", "4000"))
WATCHDOG = CYCLES + 3000
CSB_ENTRIES = 6
SIZES = (1, 2, 4, 8)
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS, FAULT_MISALIGN = 0, 1, 2, 3
SOP_STORE, SOP_FENCE = 0, 4
PPNS = ({0: 0x100, 1: 0x101}, {0: 0x200, 1: 0x201})

# Page bits of the forward pick, VA and PPN bits 19:12, with every page mapped at its own VA
PAGE_TAG_MASK = 0xFF


def older(a, b):
    """ROB index a is older than b."""
    return a != b and ((a - b) & 0xFF) >= 128


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Store:
    def __init__(self, seq, idx, tid, rob, fence):
        self.seq = seq
        self.idx = idx
        self.tid = tid
        self.rob = rob
        self.fence = fence
        self.size = 8
        self.off = 0
        self.ppn0 = 0
        self.ppn1 = 0
        self.data = 0
        self.addr = "none"
        self.addr_cycle = None
        self.data_cycle = None
        self.fault = FAULT_NONE
        self.fault_va = 0
        self.walk_id = 0
        self.prefault = FAULT_NONE
        self.completed = None
        self.cmt_cycle = None
        self.release_cycle = None

    def va(self):
        return (self.ppn0 << 12) | self.off

    def bytes(self):
        """Physical byte addresses and values, in program byte order."""
        out = []
        for k in range(self.size):
            o = self.off + k
            ppn = self.ppn0 if o < 4096 else self.ppn1
            out.append(((ppn << 12) | (o & 0xFFF), (self.data >> (8 * k)) & 0xFF))
        return out

    def words(self):
        """(word PA[55:3], byte mask) of each word the store touches."""
        words = {}
        for pa, _ in self.bytes():
            words.setdefault(pa >> 3, 0)
            words[pa >> 3] |= 1 << (pa & 7)
        return words


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.seq = 0
        self.free = list(range(SQ_DEPTH))
        self.free_at = {}
        self.stores = {}
        self.rob_next = [self.rng.randrange(256) for _ in range(2)]
        self.program = [[] for _ in range(2)]
        self.memory = {}
        self.committed_image = [{}, {}]
        self.drain_pipe = []
        self.drain_wait = [None, None]
        self.drain_order = [[], []]
        self.fills = []
        self.walks = {}
        self.ww_pending = []
        self.walk_free_due = None
        self.probes = []
        self.flush_block = [0, 0]
        self.fault_flush = []
        self.counts = {"fwd_hit": 0, "fwd_partial": 0, "fwd_alias": 0, "fwd_wait": 0,
                       "csb_hit": 0, "probe": 0, "stc": 0, "drain": 0, "retry": 0,
                       "flush": 0, "walk": 0, "fence": 0}
        self.stop_dispatch = False
        self.last_writer = [{}, {}]
        self.e2_probes = []
        self.drive_info = {}
        self.killed = set()

    # Drive every input idle
    def idle(self):
        d = self.dut
        for name in ("s_disp_st_valid", "aw_valid", "ww_valid", "walk_done_valid", "walk_free",
                     "s_std_valid", "s_stcmt_valid", "s_flush_valid", "fwd_e1_valid",
                     "fwd_e2_kill", "rpl_take", "drain_take", "drain_done_valid",
                     "drain_retry_valid", "drain_retry_mshr_valid", "drain_error_valid",
                     "mshr_fill_valid", "mshr_fill_error"):
            getattr(d, name).value = 0

    def live(self, tid=None):
        return [s for s in self.stores.values()
                if s.release_cycle is None and (tid is None or s.tid == tid)]

    def cmt_waiting(self, tid):
        return sum(1 for s in self.live(tid) if s.cmt_cycle is not None)

    # Stimulus for one cycle
    def drive(self):
        d = self.dut
        rng = self.rng
        c = self.cycle
        self.idle()
        self.drive_info = {}

        # Dispatch
        ready_free = [i for i in self.free if self.free_at.get(i, -10) <= c - 2]
        tid = rng.randrange(THREADS)
        uncommitted = [s for s in self.live(tid) if s.cmt_cycle is None]
        # Keep the thread's uncommitted stores inside a 100-entry ROB window
        span_ok = not uncommitted or ((self.rob_next[tid] - uncommitted[0].rob) & 0xFF) < 100
        if (not self.stop_dispatch and ready_free and (rng.random() < 0.5 or c == 1) and span_ok and
                len(uncommitted) < 16 and self.flush_block[tid] <= c):
            idx = rng.choice(ready_free)
            fence = rng.random() < 0.03
            rob = self.rob_next[tid]
            self.rob_next[tid] = (rob + rng.choice([1, 2, 3] * 10 + [40, 70])) & 0xFF
            st = Store(self.seq, idx, tid, rob, fence)
            self.seq += 1
            st.size = rng.choice(SIZES)
            st.off = rng.randrange(0, 256)
            if rng.random() < 0.05:
                st.off = rng.randrange(4096 - 8, 4096)
            page = rng.randrange(2)
            st.ppn0 = PPNS[tid][page]
            st.ppn1 = st.ppn0 + 1 if st.off + st.size > 4096 else st.ppn0
            st.data = rng.getrandbits(8 * st.size)
            d.s_disp_st_valid.value = 1
            d.s_disp_st_tid.value = tid
            d.s_disp_st_rob.value = rob
            d.s_disp_st_size.value = SIZES.index(st.size)
            d.s_disp_st_op.value = SOP_FENCE if fence else SOP_STORE
            d.disp_sq_idx.value = idx
            self.drive_info["disp"] = st

        # Address write (S2 form)
        cands = [s for s in self.live() if not s.fence and s.addr == "none" and
                 s.seq not in self.pending_dispatch()]
        if cands and rng.random() < 0.6:
            st = rng.choice(cands)
            mask = ((1 << st.size) - 1) << (st.off & 7)
            miss = rng.random() < 0.08 and st.prefault == FAULT_NONE
            fault = FAULT_NONE
            if st.prefault != FAULT_NONE:
                fault = st.prefault
            elif rng.random() < 0.01:
                fault = FAULT_PAGE
            d.aw_valid.value = 1
            d.aw_sq_idx.value = st.idx
            d.aw_va.value = st.va()
            d.aw_ppn0.value = st.ppn0
            d.aw_ppn1.value = st.ppn1
            d.aw_mask0.value = mask & 0xFF
            d.aw_mask1.value = mask >> 8
            d.aw_two_words.value = 1 if mask >> 8 else 0
            d.aw_fault.value = fault
            d.aw_miss.value = 1 if (miss and fault == FAULT_NONE) else 0
            d.aw_miss_high.value = 0
            self.drive_info["aw"] = (st, fault, miss and fault == FAULT_NONE)

        # Walk result (S3) of last cycle's miss
        for st in self.ww_pending:
            if st.release_cycle is not None:
                continue
            kind = rng.choice(["wait", "wait", "done", "full"])
            walk_id = rng.randrange(2)
            wfault = FAULT_PAGE if rng.random() < 0.2 else FAULT_NONE
            d.ww_valid.value = 1
            d.ww_sq_idx.value = st.idx
            d.ww_done.value = 1 if kind == "done" else 0
            d.ww_full.value = 1 if kind == "full" else 0
            d.ww_walk_id.value = walk_id
            d.ww_fault.value = wfault
            self.drive_info["ww"] = (st, kind, walk_id, wfault)
        self.ww_pending = []

        # Walk completions
        waiting_ids = {s.walk_id for s in self.live() if s.addr == "walk"}
        if waiting_ids and rng.random() < 0.1:
            walk_id = rng.choice(sorted(waiting_ids))
            wfault = 1 if rng.random() < 0.2 else 0
            d.walk_done_valid.value = 1
            d.walk_done_id.value = walk_id
            d.walk_done_fault.value = wfault
            self.drive_info["walk_done"] = (walk_id, wfault)
        if any(s.addr == "full" for s in self.live()) and rng.random() < 0.1:
            d.walk_free.value = 1
            self.drive_info["walk_free"] = True

        # Replay take
        if int(d.rpl_valid.value) and rng.random() < 0.7:
            d.rpl_take.value = 1
            self.drive_info["rpl_take"] = int(d.rpl_sq_idx.value)
            self.rpl_seen = (int(d.rpl_va.value), int(d.rpl_prefault.value))

        # Store data
        cands = [s for s in self.live() if not s.fence and s.data_cycle is None and
                 s.seq not in self.pending_dispatch() and
                 (s.seq % 4 != 0 or s.addr_cycle is not None and c > s.addr_cycle + 6)]
        if cands and rng.random() < 0.6:
            st = rng.choice(cands)
            d.s_std_valid.value = 1
            d.s_std_sq_idx.value = st.idx
            d.s_std_data.value = st.data
            self.drive_info["std"] = st

        # Forwarding probes, E1 now, E2 next cycle
        probes = []
        for p in range(2):
            t = rng.randrange(THREADS)
            if self.flush_block[t] > c - 1 or rng.random() < 0.3:
                continue
            size = rng.choice(SIZES)
            off = rng.randrange(0, 256 - 8)
            targets = [x for x in self.live(t) if x.addr == "done" and not x.fence]
            if targets and rng.random() < 0.5:
                target = rng.choice(targets)
                off = target.off & 0xFF8 | rng.randrange(8)
                target_ppn = target.ppn0
            else:
                target_ppn = None
            off &= ~(size - 1)
            robs = [s.rob for s in self.program[t] if s.cmt_cycle is None and
                    s.release_cycle is None]
            if robs and rng.random() < 0.6:
                rob = (rng.choice(robs) + 1) & 0xFF
                if rob in robs:
                    continue
            else:
                rob = self.rob_next[t]
            ppn = rng.choice(list(PPNS[t].values()) + [PPNS[1 - t][0]])
            if target_ppn is not None and rng.random() < 0.6:
                ppn = target_ppn
            mask = ((1 << size) - 1) << (off & 7)
            probes.append((p, t, rob, ppn, off, mask))
        self.drive_info["probes"] = probes
        self.drive_probes_e1()

        # Commit in program order, at most two per cycle
        commits = []
        for t in rng.sample(range(THREADS), THREADS):
            for st in self.program[t]:
                if len(commits) == 2:
                    break
                if st.cmt_cycle is not None:
                    if st.fence and st.completed is None:
                        break
                    continue
                if st.release_cycle is not None or st.completed is None and not st.fence:
                    break
                if st.completed is not None and st.fault != FAULT_NONE:
                    break
                if self.cmt_waiting(t) > 6:
                    break
                # A load still in the pipes commits first, so no younger store may commit
                in_flight = self.probes + self.drive_info["probes"]
                if any(pt == t and older(prob, st.rob) for _, pt, prob, _, _, _ in in_flight):
                    break
                if rng.random() < 0.5:
                    break
                commits.append(st)
                if st.fence:
                    break
            if commits and commits[-1].fence:
                break
        if commits:
            d.s_stcmt_valid.value = (1 << len(commits)) - 1
            d.s_stcmt_sq_idx.value = sum(st.idx << (6 * k) for k, st in enumerate(commits))
            self.drive_info["cmt"] = commits

        # Flush, also the core's answer to a faulting store
        flush = None
        from_fault = False
        if self.fault_flush:
            flush = self.fault_flush.pop(0)
            from_fault = True
        elif rng.random() < 0.01:
            t = rng.randrange(THREADS)
            unc = [s for s in self.program[t] if s.cmt_cycle is None and s.release_cycle is None
                   and s not in commits]
            if unc:
                flush = (t, rng.choice(unc).rob)
        disp_tid = self.drive_info["disp"].tid if "disp" in self.drive_info else None
        if flush is not None and flush[0] == disp_tid:
            if from_fault:
                self.fault_flush.insert(0, flush)
            flush = None
        self.killed = set()
        if flush is not None:
            t, rob = flush
            d.s_flush_valid.value = 1 << t
            d.s_flush_rob.value = rob << (8 * t)
            self.drive_info["flush"] = (t, rob)
            self.flush_block[t] = c + 2

            # The flush removes the thread's loads in E1 and the younger ones in E2
            self.drive_info["probes"] = [x for x in self.drive_info["probes"] if x[1] != t]
            self.drive_probes_e1()
            kill = 0
            for p, pt, prob, _, _, _ in self.probes:
                if pt == t and not older(prob, rob):
                    kill |= 1 << p
                    self.killed.add(p)
            d.fwd_e2_kill.value = kill

        # E2 of last cycle's probes
        e2_pa = 0
        for p, _, _, ppn, _, _ in self.probes:
            e2_pa |= ppn << (44 * p)
        d.fwd_e2_pa.value = e2_pa

        # Drain takes and results
        self.drive_drains()

    def drive_probes_e1(self):
        d = self.dut
        e1_valid = e1_tid = e1_rob = e1_va = e1_mask = e1_vpn = e1_ppn = 0
        for p, t, rob, ppn, off, mask in self.drive_info["probes"]:
            e1_valid |= 1 << p
            e1_tid |= t << p
            e1_rob |= rob << (8 * p)
            e1_va |= (off >> 3) << (9 * p)
            e1_mask |= mask << (8 * p)
            e1_vpn |= (ppn & PAGE_TAG_MASK) << (8 * p)
            e1_ppn |= (ppn & PAGE_TAG_MASK) << (8 * p)
        d.fwd_e1_valid.value = e1_valid
        d.fwd_e1_tid.value = e1_tid
        d.fwd_e1_rob.value = e1_rob
        d.fwd_e1_va.value = e1_va
        d.fwd_e1_mask.value = e1_mask
        d.fwd_e1_vpn.value = e1_vpn
        d.fwd_e1_ppn.value = e1_ppn

    def pending_dispatch(self):
        return {self.drive_info["disp"].seq} if "disp" in self.drive_info else set()

    def drive_drains(self):
        d = self.dut
        rng = self.rng
        c = self.cycle
        results = [r for r in self.drain_pipe if r[0] == c]
        self.drain_pipe = [r for r in self.drain_pipe if r[0] != c]
        retry_tids = set()
        if results:
            due, t, idx, line, mask, data = results[0]
            for extra in results[1:]:
                self.drain_pipe.append((c + 1,) + extra[1:])
            if rng.random() < 0.15:
                mshr = rng.randrange(16)
                d.drain_retry_valid.value = 1
                d.drain_retry_tid.value = t
                d.drain_retry_csb_idx.value = idx
                named = rng.random() < 0.7
                d.drain_retry_mshr_valid.value = 1 if named else 0
                d.drain_retry_mshr_idx.value = mshr
                self.drain_pipe = [r for r in self.drain_pipe if r[1] != t]
                if named:
                    self.fills.append((c + rng.randrange(2, 20), mshr))
                retry_tids.add(t)
                self.counts["retry"] += 1
            else:
                d.drain_done_valid.value = 1
                d.drain_done_tid.value = t
                d.drain_done_csb_idx.value = idx
                for b in range(64):
                    if (mask >> b) & 1:
                        self.memory[(line << 6) | b] = (data >> (8 * b)) & 0xFF
                self.counts["drain"] += 1
        due_fills = [f for f in self.fills if f[0] <= c]
        if due_fills:
            f = due_fills[0]
            self.fills.remove(f)
            d.mshr_fill_valid.value = 1
            d.mshr_fill_idx.value = f[1]
        take = 0
        offers = [t for t in range(THREADS) if (int(d.drain_valid.value) >> t) & 1 and
                  t not in retry_tids]
        if offers and rng.random() < 0.8:
            t = rng.choice(offers)
            take = 1 << t
            idx = field(int(d.drain_csb_idx.value), t, 3)
            line = field(int(d.drain_line.value), t, 50)
            mask = field(int(d.drain_mask.value), t, 64)
            data = field(int(d.drain_data.value), t, 512)
            self.drain_pipe.append((c + 3, t, idx, line, mask, data))
        d.drain_take.value = take

    # Expected forwarding result from the model, at E1
    def expect_sq(self, t, rob, ppn, off, mask):
        best = None
        for s in self.live(t):
            if s.fence or s.addr != "done" or s.addr_cycle >= self.cycle:
                continue
            committed = s.cmt_cycle is not None and s.cmt_cycle < self.cycle
            if not (committed or older(s.rob, rob)):
                continue

            # Pass over a store whose first word's VA bits 19:12 differ from the load's, except for the high
            # word of a store that crosses into the load's page at its first double word
            same_page = ((s.va() >> 12) & PAGE_TAG_MASK) == (ppn & PAGE_TAG_MASK)
            for part, (word, wmask) in enumerate(s.words().items()):
                if not (same_page or (part == 1 and off >> 3 == 0)):
                    continue
                if (word & 0x1FF) == (off >> 3) and wmask & mask:
                    if best is None or s.seq > best[0].seq:
                        best = (s, word, wmask)
        return best

    def check_e2(self):
        d = self.dut
        for p, t, rob, ppn, off, mask, best in self.e2_probes:
            if p in self.killed:
                assert not (int(d.sq_fwd_cand.value) >> p) & 1 and \
                    not (int(d.csb_fwd_cand.value) >> p) & 1, \
                    f"cycle {self.cycle} pipe {p}: killed load got a candidate"
                continue
            self.counts["probe"] += 1
            cand = (int(d.sq_fwd_cand.value) >> p) & 1
            hit = (int(d.sq_fwd_hit.value) >> p) & 1
            wait = (int(d.sq_fwd_wait_data.value) >> p) & 1
            partial = (int(d.sq_fwd_partial.value) >> p) & 1
            alias = (int(d.sq_fwd_alias.value) >> p) & 1
            got = (cand, hit, wait, partial, alias)
            # A store whose release shows on sq_freed now left in the cycle before
            freed = (int(d.sq_freed.value) >> best[0].idx) & 1 if best is not None else 0
            if best is not None and (freed or best[0].release_cycle is not None and
                                     best[0].release_cycle < self.cycle):
                best = None
            if best is None:
                exp = (0, 0, 0, 0, 0)
            else:
                s, word, wmask = best
                same = (word >> 9) == ppn
                covers = (mask & ~wmask) == 0
                has_data = s.data_cycle is not None and s.data_cycle < self.cycle
                exp = (1, int(same and covers and has_data), int(same and covers and not has_data),
                       int(same and not covers), int(not same))
                got_idx = field(int(d.sq_fwd_idx.value), p, 6)
                assert got_idx == s.idx, (
                    f"cycle {self.cycle} pipe {p} rob {rob} off {off:#x} mask {mask:#x}: SQ index "
                    f"{got_idx}, expected {s.idx}; " + str(
                        [(x.seq, x.idx, x.tid, x.rob, x.off, x.size, x.addr, x.addr_cycle,
                          x.cmt_cycle, x.release_cycle) for x in self.stores.values()
                         if x.idx in (got_idx, s.idx)]))
                if exp[1]:
                    data = field(int(d.sq_fwd_data.value), p, 64)
                    for pa, value in s.bytes():
                        if (pa >> 3) == word and (mask >> (pa & 7)) & 1:
                            assert (data >> (8 * (pa & 7))) & 0xFF == value, \
                                f"cycle {self.cycle} pipe {p}: forwarded byte {pa:#x} wrong"
                    self.counts["fwd_hit"] += 1
                self.counts["fwd_partial"] += exp[3]
                self.counts["fwd_alias"] += exp[4]
                self.counts["fwd_wait"] += exp[2]
            assert got == exp, (f"cycle {self.cycle} pipe {p} tid {t} rob {rob} off {off:#x} "
                                f"mask {mask:#x}: SQ result {got}, expected {exp}")
            if exp[0] == 0 and (int(d.csb_fwd_hit.value) >> p) & 1:
                # A CSB hit must give the thread's latest committed bytes
                data = field(int(d.csb_fwd_data.value), p, 64)
                for b in range(8):
                    if (mask >> b) & 1:
                        pa = (ppn << 12) | ((off & ~7) + b)
                        exp_byte = self.committed_image[t].get(pa)
                        assert exp_byte is not None and (data >> (8 * b)) & 0xFF == exp_byte, \
                            f"cycle {self.cycle} pipe {p}: CSB byte {pa:#x} wrong"
                self.counts["csb_hit"] += 1
            if exp[0] == 0 and not (int(d.csb_fwd_cand.value) >> p) & 1:
                # With no candidate anywhere, the cache already holds the committed bytes
                for b in range(8):
                    if (mask >> b) & 1:
                        pa = (ppn << 12) | ((off & ~7) + b)
                        if pa in self.committed_image[t] and \
                                self.last_writer[t].get(pa, (None,))[0] != "done":
                            writers = [(x.seq, x.idx, x.rob, x.addr, x.addr_cycle, x.cmt_cycle,
                                        x.release_cycle) for x in self.stores.values()
                                       if x.tid == t and any(q == pa for q, _ in x.bytes())]
                            raise AssertionError(
                                f"cycle {self.cycle} pipe {p}: byte {pa:#x} committed but "
                                f"neither forwarded nor drained; probe rob {rob} off {off:#x} "
                                f"mask {mask:#x} ppn {ppn:#x}; writers {writers}; "
                                f"memory {self.memory.get(pa)} image {self.committed_image[t][pa]} "
                                f"last {self.last_writer[t].get(pa)}")

    # Model update at the end of the cycle, from what was driven and sampled
    def update(self):
        d = self.dut
        c = self.cycle
        info = self.drive_info

        # Snapshot the forwarding expectation as the SQ stood during E1
        self.probes = info["probes"]
        self.e2_probes = [(p, t, rob, ppn, off, mask, self.expect_sq(t, rob, ppn, off, mask))
                          for p, t, rob, ppn, off, mask in self.probes]

        if "disp" in info:
            st = info["disp"]
            self.stores[st.seq] = st
            self.program[st.tid].append(st)
            self.free.remove(st.idx)
        if "aw" in info:
            st, fault, miss = info["aw"]
            if st.release_cycle is None:
                st.addr_cycle = c
                if fault != FAULT_NONE:
                    st.addr = "fault"
                    st.fault = fault
                    st.fault_va = st.va()
                elif miss:
                    st.addr = "miss"
                    self.ww_pending.append(st)
                    self.counts["walk"] += 1
                else:
                    st.addr = "done"
        # A walk event in the S3 cycle is the store pipe's to catch, not the SQ's
        if "walk_done" in info:
            walk_id, wfault = info["walk_done"]
            for s in self.live():
                if s.addr == "walk" and s.walk_id == walk_id:
                    s.addr = "replay"
                    s.prefault = wfault
        if "walk_free" in info:
            for s in self.live():
                if s.addr == "full":
                    s.addr = "replay"
                    s.prefault = FAULT_NONE
        if "ww" in info:
            st, kind, walk_id, wfault = info["ww"]
            if st.release_cycle is None and st.addr == "miss":
                st.walk_id = walk_id
                st.prefault = wfault
                st.addr = {"done": "replay", "full": "full", "wait": "walk"}[kind]
        if "rpl_take" in info:
            idx = info["rpl_take"]
            st = next(s for s in self.live() if s.idx == idx)
            assert st.addr == "replay", f"cycle {c}: replay offered for SQ {idx} in state {st.addr}"
            assert self.rpl_seen == (st.va(), st.prefault), \
                f"cycle {c}: replay offer {self.rpl_seen} for SQ {idx}, expected {(st.va(), st.prefault)}"
            st.addr = "none"
        if "std" in info:
            st = info["std"]
            if st.release_cycle is None:
                st.data_cycle = c
        for st in info.get("cmt", []):
            st.cmt_cycle = c
            for pa, value in ([] if st.fence else st.bytes()):
                self.committed_image[st.tid][pa] = value
                self.last_writer[st.tid][pa] = ("cmt", st.seq)
            if st.fence:
                self.counts["fence"] += 1
        if "flush" in info:
            t, rob = info["flush"]
            self.counts["flush"] += 1
            for s in self.live(t):
                if s.cmt_cycle is None and not older(s.rob, rob):
                    s.release_cycle = c
            self.program[t] = [s for s in self.program[t] if s.release_cycle is None]

        # Releases reported by the SQ a cycle after the entry left, and only then reused
        release = int(d.sq_freed.value)
        for s in list(self.live()):
            if (release >> s.idx) & 1:
                assert s.cmt_cycle is not None and s.cmt_cycle < c, f"cycle {c}: uncommitted SQ {s.idx} released"
                assert s.fence or c - 1 >= s.cmt_cycle + 4, \
                    f"cycle {c}: SQ {s.idx} released {c - 1 - s.cmt_cycle} cycles after commit"
                s.release_cycle = c - 1
                self.program[s.tid] = [x for x in self.program[s.tid] if x is not s]
        expect = sum(1 << s.idx for s in self.stores.values() if s.release_cycle == c - 1)
        assert release == expect, f"cycle {c}: sq_freed {release:#x}, expected {expect:#x}"
        for s in self.stores.values():
            if s.release_cycle == c - 1:
                self.free.append(s.idx)
                self.free_at[s.idx] = c - 1

        # Completion port
        if int(d.m_stc_valid.value):
            idx = int(d.m_stc_sq_idx.value)
            cands = [s for s in self.stores.values() if s.idx == idx and
                     (s.release_cycle is None or s.release_cycle == c or
                      (s.fence and s.release_cycle == c - 1))]
            assert len(cands) == 1, (f"cycle {c}: completion for unknown SQ {idx}: " + str(
                [(x.seq, x.tid, x.rob, x.fence, x.addr, x.addr_cycle, x.data_cycle, x.cmt_cycle,
                  x.release_cycle, x.completed) for x in self.stores.values() if x.idx == idx]))
            st = cands[0]
            assert st.completed is None, f"cycle {c}: SQ {idx} completed twice"
            assert int(d.m_stc_tid.value) == st.tid and int(d.m_stc_rob.value) == st.rob
            fault = int(d.m_stc_fault.value)
            if st.fence:
                assert st.cmt_cycle is not None, f"cycle {c}: fence completed before commit"
                for s in self.stores.values():
                    if s.tid == st.tid and s.seq < st.seq:
                        assert s.release_cycle is not None, \
                            f"cycle {c}: fence completed with an older store in the SQ"
                assert not any(r[1] == st.tid for r in self.drain_pipe), \
                    f"cycle {c}: fence completed with a drain in flight"
                older_image = {}
                for x in sorted(self.stores.values(), key=lambda x: x.seq):
                    if x.tid == st.tid and x.seq < st.seq and x.cmt_cycle is not None and \
                            not x.fence:
                        for pa, value in x.bytes():
                            older_image[pa] = value
                for pa, value in older_image.items():
                    assert self.memory.get(pa) == value, \
                        f"cycle {c}: fence seq {st.seq} completed before byte {pa:#x} was written"
            elif st.addr == "fault":
                assert fault == st.fault and int(d.m_stc_data.value) == st.fault_va, \
                    f"cycle {c}: SQ {idx} fault report wrong"
                assert c > st.addr_cycle
                self.fault_flush.append((st.tid, st.rob))
            else:
                assert fault == FAULT_NONE, f"cycle {c}: SQ {idx} reported fault {fault}"
                assert st.addr == "done" and st.data_cycle is not None, \
                    f"cycle {c}: SQ {idx} completed without address or data"
                assert c > st.addr_cycle and c > st.data_cycle, \
                    f"cycle {c}: SQ {idx} completed too early"
            st.completed = c
            self.counts["stc"] += 1

        # Drain writes make the committed bytes visible in the cache
        if int(d.drain_done_valid.value):
            t = int(d.drain_done_tid.value)
            for pa in list(self.last_writer[t]):
                kind, seq = self.last_writer[t][pa]
                if kind == "cmt" and self.memory.get(pa) == self.committed_image[t][pa]:
                    self.last_writer[t][pa] = ("done", seq)



async def reset(dut, cycles=4):
    """Hold reset for a few cycles and release it at a falling edge."""
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_traffic(dut, bench, cycles, finish=True, start_now=False):
    """Run the random traffic; with finish, stop dispatching after `cycles` and drain."""
    while True:
        if not start_now:
            await FallingEdge(dut.clk)
        start_now = False
        bench.cycle += 1
        if bench.cycle == cycles:
            if not finish:
                bench.idle()
                return
            bench.stop_dispatch = True
            dut._log.info("dispatch stopped, draining")
        bench.drive()
        await ReadOnly()
        bench.check_e2()
        bench.update()
        if bench.cycle % 1000 == 0:
            dut._log.info("cycle %d: %s", bench.cycle, bench.counts)
        if bench.stop_dispatch and not bench.live() and not bench.drain_pipe and \
                int(dut.csb_empty.value) & ((1 << THREADS) - 1) == (1 << THREADS) - 1:
            break
        assert bench.cycle < cycles + 3000, f"watchdog: {len(bench.live())} stores left"
    await RisingEdge(dut.clk)
    for t in range(THREADS):
        for pa, value in bench.committed_image[t].items():
            assert bench.memory.get(pa) == value, f"thread {t} byte {pa:#x} not in memory"
    dut._log.info("done at cycle %d: %s", bench.cycle, bench.counts)


@cocotb.test()
async def st_path_random(dut):
    """Random store traffic with forwarding probes, checked against the Python model."""
    seed = int(os.environ.get("TB_SEED", "1"))
    bench = Bench(dut, seed)
    bench.idle()
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    dut._log.info("reset released, %d cycles of traffic, seed %d", CYCLES, seed)
    await run_traffic(dut, bench, CYCLES)
    assert bench.counts["fwd_hit"] > 20 and bench.counts["drain"] > 50


@cocotb.test()
async def st_path_mid_reset(dut):
    """Reset in mid-traffic: everything empties, and traffic from the first cycle after works."""
    seed = int(os.environ.get("TB_SEED", "1")) + 100
    bench = Bench(dut, seed)
    bench.idle()
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    await run_traffic(dut, bench, 700, finish=False)
    assert bench.live(), "no traffic in flight at the reset"
    dut._log.info("reset with %d stores in flight", len(bench.live()))
    dut.rst_n.value = 0
    for _ in range(3):
        await ReadOnly()
        assert int(dut.s_std_ready.value) == 0, "store data ready during reset"
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.sq_valid_vec.value) == 0 and int(dut.m_stc_valid.value) == 0
    assert int(dut.drain_valid.value) == 0 and int(dut.rpl_valid.value) == 0
    assert int(dut.csb_empty.value) == 3
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = Bench(dut, seed + 1)
    dut._log.info("traffic again from the first cycle after reset")
    await run_traffic(dut, bench, 1500, start_now=True)
    assert bench.counts["drain"] > 20


@cocotb.test()
async def st_path_drain_error(dut):
    """An errored ownership drops the store, frees its entry and lets the next one drain."""
    bench = Bench(dut, 7)
    bench.idle()
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    d = dut

    async def step():
        await FallingEdge(d.clk)
        bench.idle()

    # Two stores of thread 0 to different lines, addresses, data, commit
    for k, (idx, rob, line_off) in enumerate([(3, 10, 0x40), (4, 11, 0x80)]):
        await step()
        d.s_disp_st_valid.value = 1
        d.s_disp_st_tid.value = 0
        d.s_disp_st_rob.value = rob
        d.s_disp_st_size.value = 3
        d.s_disp_st_op.value = SOP_STORE
        d.disp_sq_idx.value = idx
    for idx, line_off, data in [(3, 0x40, 0x1111), (4, 0x80, 0x2222)]:
        await step()
        d.aw_valid.value = 1
        d.aw_sq_idx.value = idx
        d.aw_va.value = (0x100 << 12) | line_off
        d.aw_ppn0.value = 0x100
        d.aw_ppn1.value = 0x100
        d.aw_mask0.value = 0xFF
        d.aw_mask1.value = 0
        d.aw_two_words.value = 0
        d.aw_fault.value = 0
        d.aw_miss.value = 0
        d.s_std_valid.value = 1
        d.s_std_sq_idx.value = idx
        d.s_std_data.value = data
    completed = set()
    for _ in range(6):
        await step()
        await ReadOnly()
        if int(d.m_stc_valid.value):
            completed.add(int(d.m_stc_sq_idx.value))
    assert completed == {3, 4}, f"completions {completed}"
    await step()
    d.s_stcmt_valid.value = 3
    d.s_stcmt_sq_idx.value = 3 | (4 << 6)

    # Take the first drain, answer with a retry that names MSHR 5
    for _ in range(20):
        await step()
        if int(d.drain_valid.value) & 1:
            break
    first = int(d.drain_csb_idx.value) & 7
    assert (int(d.drain_line.value) & ((1 << 50) - 1)) == (0x100 << 6) | 1
    d.drain_take.value = 1
    for _ in range(3):
        await step()
    d.drain_retry_valid.value = 1
    d.drain_retry_tid.value = 0
    d.drain_retry_csb_idx.value = first
    d.drain_retry_mshr_valid.value = 1
    d.drain_retry_mshr_idx.value = 5
    for _ in range(4):
        await step()
        await ReadOnly()
        assert not int(d.drain_valid.value) & 1, "drain offered while waiting for ownership"

    # Errored fill with the drain error: the entry is dropped, not offered again
    await step()
    d.mshr_fill_valid.value = 1
    d.mshr_fill_idx.value = 5
    d.mshr_fill_error.value = 1
    d.drain_error_valid.value = 1
    d.drain_error_tid.value = 0
    d.drain_error_csb_idx.value = first
    await step()
    await ReadOnly()
    assert int(d.csb_free_valid.value) & 1 and (int(d.csb_free_idx.value) & 7) == first, \
        "errored entry not freed in the next cycle"
    for _ in range(10):
        await step()
        await ReadOnly()
        if int(d.drain_valid.value) & 1:
            break
    assert int(d.drain_valid.value) & 1, "second store never offered"
    assert (int(d.drain_line.value) & ((1 << 50) - 1)) == (0x100 << 6) | 2, \
        "errored store offered again"
    dut._log.info("errored drain dropped, next drain offered")


@cocotb.test()
async def st_path_stream(dut):
    """Single-thread stream of stores to distinct lines: measure stores drained per cycle."""
    d = dut
    bench = Bench(dut, 9)
    bench.idle()
    d.rst_n.value = 0
    cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
    await reset(dut)
    total = 400
    free = list(range(SQ_DEPTH))
    dispatched = []
    state = {}
    committed = []
    in_pipe = []
    drained = 0
    first_drain = last_drain = None
    cycle = 0
    rob = 0
    while drained < total:
        await FallingEdge(d.clk)
        bench.idle()
        cycle += 1
        assert cycle < 20 * total, "stream watchdog"

        # Dispatch one store per cycle, address and data in the next cycle
        if len(dispatched) < total and free:
            idx = free.pop(0)
            d.s_disp_st_valid.value = 1
            d.s_disp_st_tid.value = 0
            d.s_disp_st_rob.value = rob & 0xFF
            d.s_disp_st_size.value = 3
            d.s_disp_st_op.value = SOP_STORE
            d.disp_sq_idx.value = idx
            state[idx] = {"n": len(dispatched), "at": cycle, "done": False}
            dispatched.append(idx)
            rob += 1
        ready_aw = [i for i in dispatched if i in state and state[i]["at"] == cycle - 1]
        if ready_aw:
            idx = ready_aw[0]
            n = state[idx]["n"]
            d.aw_valid.value = 1
            d.aw_sq_idx.value = idx
            d.aw_va.value = (0x100 << 12) | ((n % 64) << 6)
            d.aw_ppn0.value = 0x100 + n // 64
            d.aw_ppn1.value = 0x100 + n // 64
            d.aw_mask0.value = 0xFF
            d.aw_mask1.value = 0
            d.aw_two_words.value = 0
            d.aw_fault.value = 0
            d.aw_miss.value = 0
            d.s_std_valid.value = 1
            d.s_std_sq_idx.value = idx
            d.s_std_data.value = n

        # Commit completed stores in order, two per cycle, at most eight waiting
        order = [i for i in dispatched if i in state and not state[i].get("cmt")]
        picks = []
        for idx in order[:2]:
            if state[idx]["done"] and len(committed) <= 6:
                picks.append(idx)
            else:
                break
        if picks:
            d.s_stcmt_valid.value = (1 << len(picks)) - 1
            d.s_stcmt_sq_idx.value = sum(i << (6 * k) for k, i in enumerate(picks))
            for idx in picks:
                state[idx]["cmt"] = True
                committed.append(idx)

        # The control pipe takes a drain every cycle and writes it three cycles later
        done_now = [x for x in in_pipe if x[0] == cycle]
        in_pipe = [x for x in in_pipe if x[0] != cycle]
        if done_now:
            d.drain_done_valid.value = 1
            d.drain_done_tid.value = 0
            d.drain_done_csb_idx.value = done_now[0][1]
            drained += int(bin(done_now[0][2]).count("1") // 8)
            last_drain = cycle
            first_drain = first_drain or cycle
        if int(d.drain_valid.value) & 1:
            d.drain_take.value = 1
            in_pipe.append((cycle + 3, int(d.drain_csb_idx.value) & 7,
                            int(d.drain_mask.value) & ((1 << 64) - 1)))

        await ReadOnly()
        if int(d.m_stc_valid.value):
            state[int(d.m_stc_sq_idx.value)]["done"] = True
        release = int(d.sq_freed.value)
        for idx in list(committed):
            if (release >> idx) & 1:
                committed.remove(idx)
                del state[idx]
                free.append(idx)
                dispatched.remove(idx)
        if cycle % 200 == 0:
            dut._log.info("cycle %d: %d stores drained", cycle, drained)
    rate = (total - 1) / (last_drain - first_drain)
    dut._log.info("%d stores drained in %d cycles after the first: %.2f stores per cycle",
                  total, last_drain - first_drain, rate)
    assert rate >= 0.9, f"store drain rate {rate:.2f} per cycle is below 0.9"
