# Design review cover points

import inspect
import json
import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db

LINE_SHIFT = 6
SET_MASK = 63
ROB_W = 8
ROB_SPAN = 256
RECENT = 400
SNP_INVAL = 1
REQ_WRITEBACK = 3
WBB_FULL = 0xF
PIPE_WINDOW = 4
RSP_DATA = 0
FINDINGS = [f"DR-{number}" for number in range(1, 31)]
TEST_MODULES = ("tky_top_tests", "tky_spec_tests", "tky_top_shared_tests", "tky_order_tests", "tky_directed_tests",
                "tky_hang_tests", "tky_flush_tests", "tky_credit_tests", "tky_access_tests", "tky_throughput_tests",
                "test_mem")

# Tests in which each finding's bin may be hit; None means any top-level test
TOP_TESTS = {
    1: ("store_commit_load_e1", "drain_same_row", "drain_sweep"),
    3: ("litmus_message_passing_snooped",),
    5: ("l2_error_responses",),
    6: None,
    7: ("throughput", "store_throughput_two_threads"),
    9: ("partition_floor_latency", "partition_floor_raise"),
    10: ("lap_stride_steady", "lap_flush_repair"),
    11: ("same_asid_two_tables",),
    12: ("litmus_same_address_loads", "ldld_snoop_between_return_and_commit"),
    14: ("committed_store_rob_wrap",),
    15: ("violation_completion_order",),
    16: ("mdp_cross_context", "mdp_context_switch", "mdp_context_flush"),
    17: ("lap_fence_block",),
    18: ("violation_split_forward", "violation_committed_source_wrap", "violation_younger_source"),
    19: ("lrsc_loop_vs_miss_stream",),
    20: ("mdp_two_stores_one_set", "mdp_clear_with_update"),
    21: ("lap_snoop_wrong_address",),
    22: ("lap_pointer_mp_drain", "lap_pointer_mp_snoop", "lap_pointer_mp_eviction"),
    23: ("load_to_use",),
    24: ("lap_flush_repair", "lap_dependent_loop"),
    25: ("alias_traces", "violation_e3_young_source"),
    26: ("mdp_rare_alias",),
    27: ("mdp_distance_change",),
    30: ("mdp_clear_in_merge",),
}
MEM_TESTS = {
    2: ("dr2_fill_drain_same_set",),
    3: ("dr3_snooped_line_way_reuse",),
    4: ("dr4_fill_during_e2_e3", "dr4_two_pipes_one_line"),
    8: ("dr8_dirty_cache_stalled_requests", "clean_victim_full_buffer"),
    13: ("drain_starvation_snoop_bound", "drain_stream_starves_set"),
}
UNIT_TESTS = {
    28: ("alias_tag_two_pcs",),
    29: ("raise_and_lower_one_cycle",),
}


@CoverPoint("review.finding", xf=lambda name: name, bins=FINDINGS)
def sample_finding(name):
    pass


def running_test():
    """Name of the cocotb test that built the testbench, taken from the outermost test frame."""
    name = None
    for frame in inspect.stack():
        if frame.frame.f_globals.get("__name__") in TEST_MODULES:
            name = frame.function
    return name


def hit(table, test, number):
    if number not in table:
        return
    tests = table[number]
    if tests is None or test in tests:
        sample_finding(f"DR-{number}")


def bits(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def lines_of(slot):
    return {pa >> LINE_SHIFT for pa, _ in slot.ref.parts}


def overlaps(first, second):
    return any(a < b + m and b < a + n for a, n in first.ref.parts for b, m in second.ref.parts)


def older(first, second):
    """True when ROB index first is older than second within one thread."""
    return (first - second) % ROB_SPAN >= ROB_SPAN // 2


class ReviewCover:
    """Samples, once a cycle at the top level, the case each design review finding is about."""

    def __init__(self, cover):
        self.cover = cover
        self.env = cover.env
        self.core = cover.core
        self.test = running_test()
        self.woken = []
        self.completions = []
        self.committed = []
        self.blockers = []
        self.last_store_line = None
        self.asid_pages = {}
        self.trained = {}
        self.set_stores = {}
        self.lr_open = [None, None]
        self.last_replay = [None, None]
        self.violations = {}
        self.last_train = None
        self.dut = cover.dut
        self.dut._log.info(f"review coverage: sampling findings for test {self.test}")

    def found(self, number):
        hit(TOP_TESTS, self.test, number)

    def sample(self):
        dut = self.dut
        now = self.env.cycle
        self.woken = [(cycle, slot) for cycle, slot in self.woken if now - cycle <= 3]
        self.completions = [item for item in self.completions if now - item[0] <= 2]
        self.committed = [item for item in self.committed if now - item[0] <= RECENT]
        self._wakeups(dut, now)
        self._commits(now)
        self._completion(dut, now)
        self._results(dut, now)
        self._replays(dut, now)
        self._snoop(dut)
        self._l2(dut)
        self._dispatch(dut, now)

    # Loads entering the pipes

    def _slot(self, tid, rob):
        return self.core._inflight_load(tid, rob)

    def _wakeups(self, dut, now):
        valid = int(dut.m_ldwk_valid.value)
        for pipe in range(2):
            if not (valid >> pipe) & 1:
                continue
            slot = self._slot(bits(int(dut.m_ldwk_tid.value), pipe, 1),
                              bits(int(dut.m_ldwk_rob.value), pipe, ROB_W))
            if slot is None:
                continue
            self.woken.append((now, slot))
            if slot.launch_cycle == now - 1:
                self._launch(slot)

    def _launch(self, slot):
        window = self.core.inflight[slot.tid]
        twins = [s for s in window if s is not slot and s.prog.kind == "load" and s.prog.pc == slot.prog.pc]
        if any(s.launch_cycle is not None and not s.verified for s in twins):
            self.found(10)
        if any(abs(s.dispatch_cycle - slot.dispatch_cycle) <= 1 for s in twins):
            self.found(24)
        for cycle, tid, rob in self.blockers:
            if tid == slot.tid and slot.dispatch_cycle < cycle and older(rob, slot.rob):
                self.found(17)

    # Store commits

    def _commits(self, now):
        for slot in self.core._committed_now:
            if slot.prog.kind != "store":
                continue
            self.committed.append((now, slot))
            for cycle, load in self.woken:
                if now - cycle <= 1 and load.tid == slot.tid and older(slot.rob, load.rob) and overlaps(slot, load):
                    self.found(1)
            lines = lines_of(slot)
            other = self.core.inflight[1 - slot.tid] if self.env.threads > 1 else []
            for load in other:
                if load.prog.kind == "load" and load.result is not None and lines & lines_of(load):
                    self.found(12)
                if self._unmatched_launch(load) and lines & self._launch_lines(load):
                    self.found(22)

    @staticmethod
    def _unmatched_launch(slot):
        return slot.prog.kind == "load" and slot.pred_result is not None and not slot.verified

    def _launch_lines(self, slot):
        """Line that a launch read, from its predicted address, because the real one may not be known yet."""
        record = self.core._lap_record(slot)
        if record is None or record.prediction is None:
            return set()
        address = record.prediction
        context = self.env.ref.ctx[slot.tid]
        if context.sv39:
            mapping = self.env.ref.pages[slot.tid].lookup(address)
            if mapping is None:
                return set()
            address = mapping.pa + (address - mapping.va)
        return {address >> LINE_SHIFT}

    # Completions of the store slot

    def _completion(self, dut, now):
        if not int(dut.m_stc_valid.value):
            return
        tid = int(dut.m_stc_tid.value)
        rob = int(dut.m_stc_rob.value)
        slot = self.core.sq_owner.get(int(dut.m_stc_sq_idx.value))
        if slot is None or slot.tid != tid or slot.rob != rob:
            return
        kind = slot.prog.kind
        self.completions.append((now, tid, rob))
        if kind == "store" and slot.ref.parts:
            line = slot.ref.parts[0][0] >> LINE_SHIFT
            if self.last_store_line is not None and self.last_store_line[0] == now - 1 \
                    and self.last_store_line[1] != line:
                self.found(7)
            self.last_store_line = (now, line)
        if kind in ("fence", "amo", "lr"):
            self.blockers = [item for item in self.blockers if now - item[0] <= RECENT][-8:]
            self.blockers.append((now, tid, rob))
        if kind == "lr" and slot.ref.parts and not int(dut.m_stc_fault.value):
            self.lr_open[tid] = [slot.ref.parts[0][0] >> LINE_SHIFT, False]
        if kind == "sc":
            reservation = self.lr_open[tid]
            if reservation is not None and reservation[1] and int(dut.m_stc_data.value) == 0:
                self.found(19)
            self.lr_open[tid] = None

    # Load results

    def _results(self, dut, now):
        valid = int(dut.m_ldres_valid.value)
        for pipe in range(2):
            if not (valid >> pipe) & 1 or bits(int(dut.m_ldres_fault.value), pipe, 2):
                continue
            tid = bits(int(dut.m_ldres_tid.value), pipe, 1)
            slot = self._slot(tid, bits(int(dut.m_ldres_rob.value), pipe, ROB_W))
            if slot is None or not slot.ref.parts:
                continue
            self._same_asid(slot)
            self._forwarded_after_violation(slot)
            for cycle, store in self.committed:
                if store.tid == tid and overlaps(store, slot) and not older(store.rob, slot.rob):
                    self.found(14)
            window = self.core.inflight[tid]
            if slot.issue_cycle == now - 4:
                index = window.index(slot) if slot in window else 0
                for store in window[:index]:
                    if store.prog.kind == "store" and self._covers(store, slot):
                        self.found(23)

    @staticmethod
    def _covers(store, load):
        return all(any(b <= a and a + n <= b + m for b, m in store.ref.parts) for a, n in load.ref.parts)

    def _same_asid(self, slot):
        context = self.env.ref.ctx[slot.tid]
        if not context.sv39:
            return
        key = (context.asid, slot.prog.va >> 12)
        pages = self.asid_pages.setdefault(key, {})
        pages[slot.tid] = slot.ref.parts[0][0] >> 12
        if len(pages) > 1 and len(set(pages.values())) > 1:
            self.found(11)

    # Replay requests

    def _replays(self, dut, now):
        valid = int(dut.m_rpl_valid.value)
        for tid in range(self.env.threads):
            if not (valid >> tid) & 1:
                self.last_replay[tid] = None
                continue
            rob = bits(int(dut.m_rpl_rob.value), tid, ROB_W)
            cause = bits(int(dut.m_rpl_cause.value), tid, 2)
            if (rob, cause) == self.last_replay[tid]:
                continue
            self.last_replay[tid] = (rob, cause)
            if cause == 3:
                self.found(9)
            slot = self._slot(tid, rob)
            if cause != 0 or slot is None:
                continue
            if any(t == tid and older(r, rob) for _, t, r in self.completions):
                self.found(15)
            if len(slot.ref.parts) > 1:
                self.found(18)
            self._trained(slot)
            self._violated_again(slot)

    def _trained(self, slot):
        """Record the context and older stores that a violation trains, and the table entry it uses."""
        pc = slot.prog.pc
        if ((pc >> 1) & 0x7F) ^ ((pc >> 8) & 0x7F) >= 32:
            self.found(25)
        context = self.env.ref.ctx[slot.tid]
        self.trained.setdefault(pc, set()).add((slot.tid, context.priv, context.asid))
        window = self.core.inflight[slot.tid]
        index = window.index(slot) if slot in window else 0
        stores = self.set_stores.setdefault((slot.tid, pc), set())
        stores.update(s.prog.pc for s in window[:index] if s.prog.kind == "store" and overlaps(s, slot))

    def _violated_again(self, slot):
        """A load PC that violates again in the test (DR-26), or at another store distance (DR-27)."""
        window = self.core.inflight[slot.tid]
        index = window.index(slot) if slot in window else 0
        stores = [s for s in window[:index] if s.prog.kind == "store" and overlaps(s, slot)]
        distance = index - window.index(stores[-1]) if stores else None
        key = (slot.tid, slot.prog.pc)
        earlier = self.violations.setdefault(key, set())
        if earlier:
            self.found(26)
            if distance is not None and distance not in earlier:
                self.found(27)
        earlier.add(distance)

    def _forwarded_after_violation(self, slot):
        """A later instance of a violating load PC takes its data from an older store still in flight, the
        instance that records its store distance (DR-27)."""
        if (slot.tid, slot.prog.pc) not in self.violations:
            return
        window = self.core.inflight[slot.tid]
        index = window.index(slot) if slot in window else 0
        if any(s.prog.kind == "store" and self._covers(s, slot) for s in window[:index]):
            self.found(27)

    def clear_and_training(self, clear, train, now):
        """A predictor clear in the cycle of a violation update or the cycle after it, while the update is
        written (DR-30)."""
        if train:
            self.last_train = now
        if clear and self.last_train is not None and now - self.last_train <= 1:
            self.found(30)

    # Snoops and L2 traffic

    def _snoop(self, dut):
        if not (int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value)):
            return
        line = int(dut.s_l2_snp_addr.value)
        for window in self.core.inflight:
            wrong = False
            for slot in window:
                if slot.prog.kind != "load" or line not in lines_of(slot):
                    continue
                if wrong and slot.result is not None:
                    self.found(21)
                if slot.launch_cycle is not None and not slot.verified:
                    wrong = True
            if any(self._unmatched_launch(slot) and line in self._launch_lines(slot) for slot in window):
                self.found(22)
        if int(dut.s_l2_snp_op.value) == SNP_INVAL:
            if any(slot.result is None for _, slot in self.woken if line in lines_of(slot)):
                self.found(3)

    def _l2(self, dut):
        if int(dut.s_l2_rsp_valid.value) and int(dut.s_l2_rsp_ready.value) and int(dut.s_l2_rsp_error.value):
            self.found(5)
        if not (int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value)):
            return
        line = int(dut.m_l2_req_addr.value)
        if int(dut.m_l2_req_op.value) == REQ_WRITEBACK:
            for window in self.core.inflight:
                if any(self._unmatched_launch(slot) and line in self._launch_lines(slot) for slot in window):
                    self.found(22)
            return
        for reservation in self.lr_open:
            if reservation is not None and reservation[0] != line \
                    and reservation[0] & SET_MASK == line & SET_MASK:
                reservation[1] = True

    # Dispatches against trained predictor entries

    def _dispatch(self, dut, now):
        valid = int(dut.s_disp_ld_valid.value)
        for port in range(2):
            if not (valid >> port) & 1:
                continue
            tid = bits(int(dut.s_disp_ld_tid.value), port, 1)
            pc = bits(int(dut.s_disp_ld_pc.value), port, 64)
            context = self.env.ref.ctx[tid]
            owners = self.trained.get(pc, set())
            if owners - {(tid, context.priv, context.asid)}:
                self.found(16)
            stores = self.set_stores.get((tid, pc), set())
            if len(stores) > 1:
                window = self.core.inflight[tid]
                if len({s.prog.pc for s in window if s.prog.kind == "store" and s.prog.pc in stores}) > 1:
                    self.found(20)


class UnitReviewCover:
    """Lets a unit testbench mark the finding its test reaches, for the findings covered by unit tests."""

    def __init__(self, folder):
        self.path = Path(folder) / f"bins_{os.getpid()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        write_bins(self.path)

    def found(self, number, test):
        if test in UNIT_TESTS.get(number, ()):
            sample_finding(f"DR-{number}")
            write_bins(self.path)


def write_bins(path, missing=()):
    """Write the hit counts of every bin so far, so a stopped simulation keeps them."""
    table = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if name.count(".") == 1 and hasattr(item, "detailed_coverage"):
            table[name] = [[list(key) if isinstance(key, tuple) else key, hits]
                           for key, hits in item.detailed_coverage.items()]
    path.write_text(json.dumps({"points": table, "missing": list(missing)}))
    return table


class MemReviewCover:
    """Samples the memory-side findings in the memory testbench."""

    def __init__(self, env, folder):
        self.env = env
        self.dut = env.dut
        self.test = running_test()
        self.path = Path(folder) / f"bins_{os.getpid()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.drains = []
        self.fills = []
        self.lines = {}
        self.invalidated = set()
        self.seen_requests = 0
        self.dut._log.info(f"review coverage: sampling findings for test {self.test}")
        write_bins(self.path)

    def found(self, number):
        if number in MEM_TESTS and self.test in MEM_TESTS[number]:
            sample_finding(f"DR-{number}")
            write_bins(self.path)

    def sample(self):
        env = self.env
        dut = self.dut
        now = env.cycle
        self.drains = [item for item in self.drains if now - item[0] <= PIPE_WINDOW]
        self.fills = [item for item in self.fills if now - item[0] <= PIPE_WINDOW]
        for request in env.requests[self.seen_requests:]:
            if request[1] != REQ_WRITEBACK:
                self.lines[request[3]] = request[2]
        self.seen_requests = len(env.requests)
        lines = self.lines
        pending = {line for line, queue in env.snoop_accept.items() if queue}

        # Drains taken this cycle
        for tid in range(env.threads):
            entry = env.offer[tid]
            if entry is None or getattr(entry, "taken_cycle", None) != now:
                continue
            set_index = entry.line & SET_MASK
            if any(s == set_index for _, s in self.fills):
                self.found(2)
            self.drains.append((now, set_index))
            if any(line & SET_MASK == set_index for line in pending):
                self.found(13)

        # Fills against drains, fills and loads of the same set or line
        if env.fills and env.fills[-1][0] == now and env.fills[-1][1] in lines:
            line = lines[env.fills[-1][1]]
            set_index = line & SET_MASK
            if any(s == set_index for _, s in self.drains + self.fills):
                self.found(2)
            self.fills.append((now, set_index))
            if any(load is not None and load.line == line for pipe in env.stage for load in pipe[2:]):
                self.found(4)

        # Loads of a snooped-away line in the cycle a fill lands in its set
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value) and int(dut.s_l2_snp_op.value) == SNP_INVAL:
            self.invalidated.add(int(dut.s_l2_snp_addr.value))
        if any(when == now for when, _ in self.fills):
            filled = {s for when, s in self.fills if when == now}
            if any(load is not None and load.line in self.invalidated and load.line & SET_MASK in filled
                   for pipe in env.stage for load in pipe[:3]):
                self.found(3)

        # Two pipes missing on one line
        first, second = env.stage[0][2], env.stage[1][2]
        if first is not None and second is not None and not first.hit and not second.hit \
                and first.line == second.line:
            self.found(4)

        # Read request waiting behind a full write-back buffer
        if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_op.value) != REQ_WRITEBACK \
                and int(dut.u_wbb.valid_reg.value) == WBB_FULL:
            self.found(8)
