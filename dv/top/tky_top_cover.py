# Top-level functional coverage

import json
import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db

from tky_ref_model import FAULT_ACCESS, FAULT_MISALIGN, FAULT_PAGE, RPL_NAMES
from tky_review_cover import ReviewCover

PAGE = 4096
LINE_SHIFT = 6
ROB_W = 8
LQ_IDX_W = 6
PARK_W = 4
APB_PART_BASE = 0x040
APB_PART_STRIDE = 0x010
SNP_INVAL = 1
WRITE_EVERY = 500

THREADS = (0, 1)
FAULT_NAMES = {FAULT_PAGE: "page", FAULT_ACCESS: "access", FAULT_MISALIGN: "misaligned"}
PARK_NAMES = {1: "stores", 2: "arb", 3: "bank", 4: "tlb", 5: "walk_full", 6: "miss", 7: "mshr_full",
              8: "fwd_data", 9: "partial", 10: "alias", 11: "csb", 12: "fence", 13: "verify", 14: "retry"}
POOLS = ("lq", "sq", "mshr")
CORNERS = ("page_cross_second_fault", "snoop_between_return_and_commit", "flush_while_other_drains",
           "clear_with_violation_update", "lrsc_intervening_snoop")
FLUSH_EVENTS = ("issue_of_removed_load", "store_address_of_removed_store", "store_data_of_removed_store",
                "launch_in_pipe", "redispatch_next_cycle", "load_commit_with_snoop", "lq_reuse_within_three_cycles")


def bits(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


# Cover points

@CoverPoint("top.corner", xf=lambda name: name, bins=list(CORNERS))
def sample_corner(name):
    pass


@CoverPoint("top.replay", xf=lambda tid, cause: (tid, cause),
            bins=[(tid, name) for tid in THREADS for name in RPL_NAMES.values()])
def sample_replay(tid, cause):
    pass


@CoverPoint("top.fault", xf=lambda tid, kind: (tid, kind),
            bins=[(tid, name) for tid in THREADS for name in FAULT_NAMES.values()])
def sample_fault(tid, kind):
    pass


@CoverPoint("top.park", xf=lambda tid, cause: (tid, cause),
            bins=[(tid, name) for tid in THREADS for name in PARK_NAMES.values()])
def sample_park(tid, cause):
    pass


@CoverPoint("top.flush_event", xf=lambda tid, name: (tid, name),
            bins=[(tid, name) for tid in THREADS for name in FLUSH_EVENTS])
def sample_flush_event(tid, name):
    pass


@CoverPoint("top.amo_retry", xf=lambda tid: tid, bins=list(THREADS))
def sample_amo_retry(tid):
    pass


@CoverPoint("top.partition_change", xf=lambda pool, field: (pool, field),
            bins=[(pool, field) for pool in POOLS for field in ("floor", "cap")])
def sample_partition(pool, field):
    pass


class TopCover:
    """Samples the cover points once a cycle, beside the core model."""

    def __init__(self, env, folder):
        self.env = env
        self.dut = env.dut
        self.core = env.core
        self.path = Path(folder) / f"bins_{os.getpid()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.samples = 0
        self.last_replay = [None, None]
        self.reservation = [None, None]
        self.partition = {}
        self.fenced = 0
        self.missing = []
        self.reset_count = env.reset_count
        self.launches = []
        self.flushed = [None, None]
        self.freed = {}

        # No port shows park causes, the predictor clear or CSB drains, so these few are read inside
        self.lq = self._handle("u_lq")
        self.mdp = self._handle("u_mdp")
        self.drain = self._handle("drain_valid")
        cache = self._handle("u_l1_cache")
        self.amo = None if cache is None else getattr(cache, "u_amo", None)
        if self.amo is None:
            self.missing.append("u_l1_cache.u_amo")
        self.review = ReviewCover(self)

    def _handle(self, name):
        try:
            return getattr(self.dut, name)
        except AttributeError:
            self.missing.append(name)
            self.dut._log.warning(f"coverage: no {name} in the model, its cover points stay empty")
            return None

    def sample(self):
        dut = self.dut
        self._sample_replays(dut)
        self._sample_loads(dut)
        self._sample_completion(dut)
        self._sample_snoop(dut)
        self._sample_flush(dut)
        self._sample_flush_events(dut)
        self._sample_parks()
        self._sample_clear()
        self._sample_apb(dut)
        self._sample_amo_retry()
        self.review.sample()
        self.samples += 1
        if self.samples % WRITE_EVERY == 0:
            self.write(quiet=True)

    def write(self, quiet=False):
        """Write the hit counts of every bin so far, so a stopped simulation keeps them."""
        table = {}
        for name in sorted(coverage_db):
            item = coverage_db[name]
            if name.count(".") == 1 and hasattr(item, "detailed_coverage"):
                table[name] = [[list(key) if isinstance(key, tuple) else key, hits]
                               for key, hits in item.detailed_coverage.items()]
        self.path.write_text(json.dumps({"points": table, "missing": self.missing}))
        if not quiet:
            counts = [hits for bins in table.values() for _, hits in bins]
            hit = sum(1 for hits in counts if hits)
            self.dut._log.info(f"coverage: {hit} of {len(counts)} bins hit so far in this simulation")

    # Replay requests

    def _sample_replays(self, dut):
        valid = int(dut.m_rpl_valid.value)
        robs = int(dut.m_rpl_rob.value)
        causes = int(dut.m_rpl_cause.value)
        for tid in range(self.env.threads):
            if not (valid >> tid) & 1:
                self.last_replay[tid] = None
                continue
            request = (bits(robs, tid, ROB_W), bits(causes, tid, 2))
            if request != self.last_replay[tid]:
                sample_replay(tid, RPL_NAMES[request[1]])
            self.last_replay[tid] = request

    # Load results and completions

    def _sample_loads(self, dut):
        valid = int(dut.m_ldres_valid.value)
        for pipe in range(2):
            if not (valid >> pipe) & 1:
                continue
            fault = bits(int(dut.m_ldres_fault.value), pipe, 2)
            if not fault:
                continue
            tid = bits(int(dut.m_ldres_tid.value), pipe, 1)
            sample_fault(tid, FAULT_NAMES[fault])
            slot = self.core.lq_owner.get(bits(int(dut.m_ldres_lq_idx.value), pipe, LQ_IDX_W))
            if slot is None:
                continue
            first = slot.prog.va
            last = first + slot.prog.size - 1
            address = bits(int(dut.m_ldres_data.value), pipe, 64)
            if first // PAGE != last // PAGE and address // PAGE == last // PAGE:
                sample_corner("page_cross_second_fault")

    def _sample_completion(self, dut):
        if not int(dut.m_stc_valid.value):
            return
        tid = int(dut.m_stc_tid.value)
        fault = int(dut.m_stc_fault.value)
        if fault:
            sample_fault(tid, FAULT_NAMES[fault])
        slot = self.core.sq_owner.get(int(dut.m_stc_sq_idx.value))
        if slot is None or slot.tid != tid:
            return
        if slot.prog.kind == "lr" and not fault and slot.ref.parts:
            self.reservation[tid] = [slot.ref.parts[0][0] >> LINE_SHIFT, False]
        elif slot.prog.kind == "sc":
            if self.reservation[tid] is not None and self.reservation[tid][1]:
                sample_corner("lrsc_intervening_snoop")
            self.reservation[tid] = None

    # Snoops

    def _sample_snoop(self, dut):
        if not (int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value)):
            return
        line = int(dut.s_l2_snp_addr.value)
        for reservation in self.reservation:
            if reservation is not None and reservation[0] == line:
                reservation[1] = True
        if int(dut.s_l2_snp_op.value) != SNP_INVAL:
            return
        for window in self.core.inflight:
            if self._returned_over_pending(window, line):
                sample_corner("snoop_between_return_and_commit")
                return

    @staticmethod
    def _returned_over_pending(window, line):
        """True when a returned, uncommitted load of the line has an older load of it still waiting."""
        pending = False
        for slot in window:
            if slot.prog.kind != "load" or slot.wrong_path or slot.commit_sent:
                continue
            if not any(pa >> LINE_SHIFT == line for pa, _ in slot.ref.parts):
                continue
            if slot.result is None:
                pending = True
            elif pending:
                return True
        return False

    # Flushes beside draining stores

    def _sample_flush(self, dut):
        if self.drain is None:
            return
        valid = int(dut.s_flush_valid.value)
        draining = int(self.drain.value)
        for tid in range(self.env.threads):
            others = draining & ~(1 << tid) & ((1 << self.env.threads) - 1)
            if (valid >> tid) & 1 and others:
                sample_corner("flush_while_other_drains")

    # Flushes against offers, launches, dispatch and commit

    def _sample_flush_events(self, dut):
        now = self.env.cycle
        removed = self.core.removed_now
        stores = {(key[1], key[2]) for key in removed if key[0] == "st"}
        flush = int(dut.s_flush_valid.value)

        # Offers of ops that the flush of this cycle removes
        issue = int(dut.s_ldis_valid.value)
        for port in range(2):
            key = ("ld", bits(int(dut.s_ldis_tid.value), port, 1), bits(int(dut.s_ldis_lq_idx.value), port, LQ_IDX_W),
                   bits(int(dut.s_ldis_rob.value), port, ROB_W))
            if (issue >> port) & 1 and key in removed:
                sample_flush_event(key[1], "issue_of_removed_load")
        for valid, index, name in ((dut.s_sta_valid, dut.s_sta_sq_idx, "store_address_of_removed_store"),
                                   (dut.s_std_valid, dut.s_std_sq_idx, "store_data_of_removed_store")):
            for tid in range(self.env.threads):
                if int(valid.value) and (tid, int(index.value)) in stores:
                    sample_flush_event(tid, name)

        # Launches still in the pipes when their load is removed
        self.launches = [item for item in self.launches if item[2] >= now - 3]
        for tid, rob, _ in self.launches:
            if any(key[0] == "ld" and key[1] == tid and key[3] == rob for key in removed):
                sample_flush_event(tid, "launch_in_pipe")
        woken = int(dut.m_ldwk_valid.value)
        for pipe in range(2):
            if (woken >> pipe) & 1:
                tid = bits(int(dut.m_ldwk_tid.value), pipe, 1)
                rob = bits(int(dut.m_ldwk_rob.value), pipe, ROB_W)
                slot = self._load_in_flight(tid, rob)
                if slot is not None and slot.issue_cycle is None:
                    self.launches.append((tid, rob, now - 1))

        # Dispatch into a thread flushed in the cycle before, reusing the flushed ROB index
        for tid in range(self.env.threads):
            flushed = self.flushed[tid]
            if flushed is not None and flushed[0] == now - 1:
                robs = [bits(int(dut.s_disp_ld_rob.value), slot, ROB_W) for slot in range(2)
                        if (int(dut.s_disp_ld_valid.value) >> slot) & 1
                        and bits(int(dut.s_disp_ld_tid.value), slot, 1) == tid]
                if int(dut.s_disp_st_valid.value) and int(dut.s_disp_st_tid.value) == tid:
                    robs.append(int(dut.s_disp_st_rob.value))
                if flushed[1] in robs:
                    sample_flush_event(tid, "redispatch_next_cycle")
            if (flush >> tid) & 1:
                self.flushed[tid] = (now, bits(int(dut.s_flush_rob.value), tid, ROB_W))

        # Load commits beside a snoop of their line, and LQ entries taken again soon after a commit
        snooped = None
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value):
            snooped = int(dut.s_l2_snp_addr.value)
        for slot in self.core._committed_now:
            if slot.prog.kind != "load":
                continue
            self.freed[slot.lq_idx] = now
            if snooped is not None and any(pa >> LINE_SHIFT == snooped for pa, _ in slot.ref.parts):
                sample_flush_event(slot.tid, "load_commit_with_snoop")
        dispatched = int(dut.s_disp_ld_valid.value)
        for slot in range(2):
            index = bits(int(dut.s_disp_ld_lq_idx.value), slot, LQ_IDX_W)
            if (dispatched >> slot) & 1 and now - self.freed.pop(index, -10) <= 3:
                sample_flush_event(bits(int(dut.s_disp_ld_tid.value), slot, 1), "lq_reuse_within_three_cycles")

    def _load_in_flight(self, tid, rob):
        if tid >= self.env.threads:
            return None
        for slot in self.core.inflight[tid]:
            if slot.rob == rob and slot.prog.kind == "load":
                return slot
        return None

    # Park records of the load queue

    def _sample_parks(self):
        if self.lq is None:
            return
        lq = self.lq
        for valid, park, index, cause in (
                (lq.rec_valid, lq.rec_park, lq.rec_lq_idx, lq.rec_cause),
                (lq.wb_valid, lq.wb_park, lq.wb_lq_idx, lq.wb_cause)):
            parked = int(valid.value) & int(park.value)
            for pipe in range(2):
                if not (parked >> pipe) & 1:
                    continue
                slot = self.core.lq_owner.get(bits(int(index.value), pipe, LQ_IDX_W))
                name = PARK_NAMES.get(bits(int(cause.value), pipe, PARK_W))
                if slot is not None and name is not None:
                    sample_park(slot.tid, name)
                if name == "alias":
                    self.review.found(6)

        # Parks of the E1 check leave no record; the entry's fence flag of the E0 cycle tells FENCE from STORES
        woken = int(self.dut.m_ldwk_valid.value)
        blocked = int(lq.look_blocked.value) & woken
        verify = int(lq.look_verify.value) & woken
        for pipe in range(2):
            if not ((blocked | verify) >> pipe) & 1:
                continue
            index = bits(int(lq.look_lq_idx.value), pipe, LQ_IDX_W)
            slot = self.core.lq_owner.get(index)
            if slot is None:
                continue
            if (blocked >> pipe) & 1:
                sample_park(slot.tid, "fence" if (self.fenced >> index) & 1 else "stores")
            else:
                sample_park(slot.tid, "verify")
        self.fenced = int(lq.fenced_vec.value)

    # Predictor clear against a violation update

    def _sample_clear(self):
        if self.mdp is None:
            return
        clear = int(self.mdp.u_lookup.clear_now.value)
        train = int(self.mdp.train_valid.value)
        if clear and train:
            sample_corner("clear_with_violation_update")
        self.review.clear_and_training(clear, train, self.env.cycle)

    # AMO passes sent back to read the line again

    def _sample_amo_retry(self):
        if self.amo is None:
            return
        if int(self.amo.c3_valid.value) and int(self.amo.c3_again.value):
            sample_amo_retry(int(self.amo.c3_tid.value))

    # Partition writes while both threads run

    def _sample_apb(self, dut):
        if not (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pwrite.value)
                and int(dut.s_apb_pready.value)) or int(dut.s_apb_pslverr.value):
            return
        address = int(dut.s_apb_paddr.value)
        offset = address - APB_PART_BASE
        if offset < 0 or offset >= 2 * APB_PART_STRIDE or offset % APB_PART_STRIDE >= 4 * len(POOLS):
            return
        pool = POOLS[(offset % APB_PART_STRIDE) // 4]
        value = int(dut.s_apb_pwdata.value)
        fields = {"floor": value & 0x7F, "cap": (value >> 16) & 0x7F}
        if self.reset_count != self.env.reset_count:
            self.reset_count = self.env.reset_count
            self.partition = {}
        old = self.partition.get(address, self._reset_partition(pool))
        self.partition[address] = fields
        running = len(self.core.inflight) > 1 and all(self.core.inflight)
        if not running:
            return
        for field, number in fields.items():
            if old[field] != number:
                sample_partition(pool, field)

    @staticmethod
    def _reset_partition(pool):
        depth = {"lq": int(os.environ.get("TKY_LQ_DEPTH", "64")),
                 "sq": int(os.environ.get("TKY_SQ_DEPTH", "48")) - 8,
                 "mshr": int(os.environ.get("TKY_MSHR_COUNT", "16"))}
        return {"floor": 2 if pool == "mshr" else 8, "cap": depth[pool]}
