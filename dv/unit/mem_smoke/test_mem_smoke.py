"""Memory-side smoke tests against a small L2 responder and a byte-level memory model."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

WATCHDOG = 60000
THREADS = int(os.environ.get("TKY_MEM_THREADS", "2"))
LINE_BYTES = 64
BEAT_BITS = 256
TAG_W = 44
SET_W = 6
LINE_W = 50
MESI = {0: "I", 1: "S", 2: "E", 3: "M"}

READ_SHARED, READ_UNIQUE, UPGRADE, WRITEBACK = range(4)
RSP_DATA, RSP_UPG_ACK, RSP_WB_ACK = range(3)
SNP_SHARED, SNP_INVAL = range(2)
MISS_ALLOC, MISS_JOIN, MISS_RETRY, MISS_FULL = range(4)


def initial_line(line):
    """Give every line a recognisable initial image."""
    rng = random.Random(line * 7919 + 13)
    return bytearray(rng.getrandbits(8) for _ in range(LINE_BYTES))


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Memory:
    """The L2's image plus the value every line must have once all dirty copies are written back."""

    def __init__(self):
        self.l2 = {}
        self.expected = {}

    def l2_line(self, line):
        if line not in self.l2:
            self.l2[line] = initial_line(line)
        return self.l2[line]

    def expected_line(self, line):
        if line not in self.expected:
            self.expected[line] = bytearray(self.l2_line(line))
        return self.expected[line]

    def apply_store(self, line, mask, data):
        image = self.expected_line(line)
        for byte in range(LINE_BYTES):
            if (mask >> byte) & 1:
                image[byte] = (data >> (8 * byte)) & 0xFF


class Bench:
    """Drive every harness input once per cycle and keep the agents' state."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.mem = Memory()
        self.req_ready_rate = 1.0
        self.latency = (3, 8)
        self.error_lines = set()
        self.grant_unique = False
        self.req_log = []
        self.gack_log = []
        self.srsp_log = []
        self.fill_log = []
        self.retry_log = []
        self.done_log = []
        self.error_log = []
        self.rsp_queue = []
        self.rsp_active = None
        self.wb_beats = None
        self.snoop_queue = deque()
        self.srsp_beats = []
        self.outstanding = {}
        self.last_req = None
        self.l1_copy = set()
        self.wb_pending = set()
        self.wb_ack_delay = 0
        self.snoop_inflight = []
        self.granted = set()
        self.busy = {}
        self.miss_next = [None, None]
        self.miss_result = []
        self.miss_pending = [None, None]
        self.hits = deque()
        self.drains = [deque(), deque()]
        self.drain_pos = [0, 0]
        self.drain_wait = [None, None]
        self.probe_req = None
        self.probe_result = None
        self.credit = 2
        self.loads = [deque(), deque()]
        self.load_stage = [None, None]
        self.load_log = []
        self.published = []

    # Per-cycle driving
    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.m_l2_req_ready.value = int(rng.random() < self.req_ready_rate)
        dut.m_l2_srsp_ready.value = 1
        dut.m_l2_gack_ready.value = int(rng.random() < 0.8)
        dut.mshr_credit.value = self.credit | (self.credit << 2)

        # Response channel
        if self.rsp_active is None:
            ready = [r for r in self.rsp_queue
                     if r["due"] <= self.cycle and r.get("line") not in self.snoop_lines()]
            if ready:
                self.rsp_active = ready[0]
                self.rsp_queue.remove(ready[0])
                self.activate(self.rsp_active)
        if self.rsp_active is not None:
            rsp = self.rsp_active
            beat = rsp["beats"][0]
            dut.s_l2_rsp_valid.value = 1
            dut.s_l2_rsp_op.value = rsp["op"]
            dut.s_l2_rsp_id.value = rsp["id"]
            dut.s_l2_rsp_state.value = rsp["state"]
            dut.s_l2_rsp_error.value = rsp["error"]
            dut.s_l2_rsp_data.value = beat
            dut.s_l2_rsp_last.value = int(len(rsp["beats"]) == 1)
        else:
            dut.s_l2_rsp_valid.value = 0

        # Snoop channel
        if self.snoop_queue:
            op, line = self.snoop_queue[0]
            dut.s_l2_snp_valid.value = 1
            dut.s_l2_snp_op.value = op
            dut.s_l2_snp_addr.value = line
        else:
            dut.s_l2_snp_valid.value = 0

        # Miss ports, registered by the harness at the end of this cycle
        valid = 0
        tids = 0
        lines = 0
        for pipe in range(2):
            miss = self.miss_next[pipe]
            if miss is not None:
                valid |= 1 << pipe
                tids |= miss[0] << pipe
                lines |= miss[1] << (pipe * LINE_W)
        dut.miss_valid.value = valid
        dut.miss_tid.value = tids
        dut.miss_line.value = lines
        dut.miss_kill.value = 0

        # Hit port
        if self.hits:
            tid, line = self.hits.popleft()
            dut.hit_valid.value = 1
            dut.hit_tid.value = tid
            dut.hit_line.value = line
        else:
            dut.hit_valid.value = 0

        # Drain ports
        dvalid = 0
        didx = 0
        dline = 0
        dmask = 0
        ddata = 0
        for tid in range(2):
            queue = self.drains[tid]
            pos = self.drain_pos[tid]
            if self.drain_wait[tid] is None and pos < len(queue):
                entry = queue[pos]
                dvalid |= 1 << tid
                didx |= entry["csb"] << (3 * tid)
                dline |= entry["line"] << (LINE_W * tid)
                dmask |= entry["mask"] << (64 * tid)
                ddata |= entry["data"] << (512 * tid)
        dut.drain_valid.value = dvalid
        dut.drain_csb_idx.value = didx
        dut.drain_line.value = dline
        dut.drain_mask.value = dmask
        dut.drain_data.value = ddata

        # Probe reads through the load ports
        self.drive_probe()

    def drive_probe(self):
        dut = self.dut
        tag_en = 0
        data_en = 0
        banks = 0
        sets = 0
        probe = self.probe_req
        if probe is not None and probe["step"] < 4:
            step = probe["step"]
            sets = probe["set"] | (probe["set"] << SET_W)
            tag_en = 1 if step == 0 else 0
            data_en = 3
            banks = (2 * step) | ((2 * step + 1) << 3)
        mesi_sets = sets
        if probe is None:
            tag_en, data_en, banks, sets, mesi_sets = self.drive_loads()
        dut.ld_tag_rd_en.value = tag_en
        dut.ld_tag_rd_set.value = sets
        dut.ld_data_rd_en.value = data_en
        dut.ld_data_rd_bank.value = banks
        dut.ld_data_rd_set.value = sets
        dut.ld_mesi_set.value = mesi_sets
        dut.ld_plru_valid.value = 0

    def set_blocked(self, set_index, bank):
        # Writes published last cycle land now, this cycle's land next cycle
        for item in self.published[-2:]:
            if item[0] and item[1] == set_index:
                return True
        return bool((self.published[-2][2] >> bank) & 1) if len(self.published) > 1 else False

    def drive_loads(self):
        dut = self.dut
        busy = int(dut.ctrl_bank_busy_next.value)
        wr_valid = int(dut.ctrl_set_wr_next_valid.value)
        wr_set = int(dut.ctrl_set_wr_next_set.value)
        self.published.append((wr_valid, wr_set, busy))
        self.published = self.published[-3:]
        tag_en = data_en = banks = sets = mesi_sets = 0
        used_banks = {}
        for pipe in range(2):
            stage = self.load_stage[pipe]
            if stage is None and self.loads[pipe] and self.miss_next[pipe] is None:
                load = self.loads[pipe][0]
                set_index = load["line"] & 63
                same_bank = used_banks.get(load["bank"])
                if not self.set_blocked(set_index, load["bank"]) and same_bank in (None, set_index):
                    used_banks[load["bank"]] = set_index
                    tag_en |= 1 << pipe
                    data_en |= 1 << pipe
                    banks |= load["bank"] << (3 * pipe)
                    sets |= set_index << (SET_W * pipe)
                    self.load_stage[pipe] = "e0"
            elif stage == "e1":
                mesi_sets |= (self.loads[pipe][0]["line"] & 63) << (SET_W * pipe)
        return tag_en, data_en, banks, sets, mesi_sets

    # Per-cycle sampling, after the inputs settle
    def sample(self):
        dut = self.dut
        self.trace_line()
        self.sample_l2()
        self.sample_miss()
        self.sample_drain()
        self.sample_probe()
        self.sample_loads()
        if int(dut.mshr_fill_valid.value):
            self.fill_log.append((self.cycle, int(dut.mshr_fill_idx.value), int(dut.mshr_fill_error.value)))

    def trace_line(self):
        dut = self.dut
        watch = int(os.environ.get("TKY_TRACE_LINE", "-1"))
        if watch < 0:
            return
        events = []
        if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value) and int(dut.m_l2_req_addr.value) == watch:
            events.append(f"req op {int(dut.m_l2_req_op.value)} id {int(dut.m_l2_req_id.value)}")
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value) and int(dut.s_l2_snp_addr.value) == watch:
            events.append(f"snoop op {int(dut.s_l2_snp_op.value)}")
        if int(dut.m_l2_srsp_valid.value) and int(dut.m_l2_srsp_ready.value) and int(dut.m_l2_srsp_addr.value) == watch:
            events.append(f"srsp op {int(dut.m_l2_srsp_op.value)} state {int(dut.m_l2_srsp_state.value)}")
        for tid in range(2):
            if (int(dut.drain_take.value) >> tid) & 1 and self.drains[tid][self.drain_pos[tid]]["line"] == watch:
                events.append(f"drain take t{tid} csb {self.drains[tid][self.drain_pos[tid]]['csb']}")
        if int(dut.drain_done_valid.value):
            tid = int(dut.drain_done_tid.value)
            if self.drains[tid][0]["line"] == watch:
                events.append(f"drain done t{tid} csb {int(dut.drain_done_csb_idx.value)}")
        if int(dut.drain_retry_valid.value):
            tid = int(dut.drain_retry_tid.value)
            if self.drains[tid][0]["line"] == watch:
                events.append(f"drain retry t{tid} mshr {int(dut.drain_retry_mshr_valid.value)} {int(dut.drain_retry_mshr_idx.value)}")
        for pipe in range(2):
            if self.miss_next[pipe] is not None and self.miss_next[pipe][1] == watch:
                events.append(f"miss pipe {pipe} t{self.miss_next[pipe][0]}")
        if int(dut.ldord_valid.value) and int(dut.ldord_line.value) == watch:
            events.append("ldord")
        for event in events:
            dut._log.info(f"cycle {self.cycle} line {watch:#x}: {event}")

    def sample_l2(self):
        dut = self.dut
        if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value):
            op = int(dut.m_l2_req_op.value)
            rid = int(dut.m_l2_req_id.value)
            line = int(dut.m_l2_req_addr.value)
            last = int(dut.m_l2_req_last.value)
            data = int(dut.m_l2_req_data.value)
            if op == WRITEBACK:
                if self.wb_beats is None:
                    assert not last, "WriteBack must have two beats"
                    self.wb_beats = data
                else:
                    assert last, "WriteBack has exactly two beats"
                    image = self.wb_beats | (data << BEAT_BITS)
                    self.wb_beats = None
                    self.mem.l2[line] = bytearray(image.to_bytes(LINE_BYTES, "little"))
                    self.l1_copy.discard(line)
                    self.req_log.append((self.cycle, op, rid, line))
                    self.last_req = op
                    self.queue_rsp(RSP_WB_ACK, rid, 0, 0, [0], wb_line=line)
                    self.wb_pending.add(line)
            else:
                assert last, "read requests are one beat"
                assert line not in self.outstanding, f"second request for line {line:#x}"
                assert line not in self.wb_pending, f"read of line {line:#x} before its WriteBackAck"
                self.outstanding[line] = op
                self.last_req = op
                self.busy[rid] = line
                self.req_log.append((self.cycle, op, rid, line))
                error = int(line in self.error_lines)
                if op == UPGRADE:
                    self.queue_rsp(RSP_UPG_ACK, rid, 2, error, [0], line)
                else:
                    image = int.from_bytes(self.mem.l2_line(line), "little")
                    state = 3 if (op == READ_UNIQUE or self.grant_unique) else 2
                    beats = [image & ((1 << BEAT_BITS) - 1), image >> BEAT_BITS]
                    self.queue_rsp(RSP_DATA, rid, state, error, beats, line)
        if self.rsp_active is not None and int(dut.s_l2_rsp_ready.value):
            rsp = self.rsp_active
            rsp["beats"].pop(0)
            if not rsp["beats"]:
                if rsp.get("wb_line") is not None:
                    self.wb_pending.discard(rsp["wb_line"])
                if rsp.get("line") is not None:
                    self.outstanding.pop(rsp["line"], None)
                    if rsp["op"] != RSP_WB_ACK:
                        self.granted.add(rsp["line"])
                self.rsp_active = None
        if self.snoop_queue and int(dut.s_l2_snp_ready.value):
            self.snoop_inflight.append(self.snoop_queue.popleft())
        if int(dut.m_l2_srsp_valid.value) and int(dut.m_l2_srsp_ready.value):
            self.srsp_beats.append(int(dut.m_l2_srsp_data.value))
            if int(dut.m_l2_srsp_last.value):
                op = int(dut.m_l2_srsp_op.value)
                line = int(dut.m_l2_srsp_addr.value)
                state = MESI[int(dut.m_l2_srsp_state.value)]
                image = None
                if op == 1:
                    assert len(self.srsp_beats) == 2, "AckData has two beats"
                    image = self.srsp_beats[0] | (self.srsp_beats[1] << BEAT_BITS)
                    self.mem.l2[line] = bytearray(image.to_bytes(LINE_BYTES, "little"))
                else:
                    assert len(self.srsp_beats) == 1, "Ack has one beat"
                self.srsp_log.append((self.cycle, line, op, state, image))
                snoop_op, snoop_line = self.snoop_inflight.pop(0)
                assert line == snoop_line, "snoop response for the wrong line"
                if snoop_op == SNP_INVAL:
                    self.l1_copy.discard(line)
                self.srsp_beats = []
        if int(dut.m_l2_gack_valid.value) and int(dut.m_l2_gack_ready.value):
            gid = int(dut.m_l2_gack_id.value)
            assert gid in self.busy, f"grant ack for idle id {gid}"
            self.granted.discard(self.busy.pop(gid))
            self.gack_log.append((self.cycle, gid))

    def snoop_lines(self):
        return {line for _, line in self.snoop_queue} | {line for _, line in self.snoop_inflight}

    def activate(self, rsp):
        # The L2 orders each response after the snoops it sent before
        line = rsp.get("line")
        if rsp.get("req") == UPGRADE and line not in self.l1_copy:
            rsp["op"] = RSP_DATA
            rsp["state"] = 3
        if rsp["op"] == RSP_DATA:
            image = int.from_bytes(self.mem.l2_line(line), "little")
            rsp["beats"] = [image & ((1 << BEAT_BITS) - 1), image >> BEAT_BITS]
            if not rsp["error"]:
                self.l1_copy.add(line)

    def queue_rsp(self, op, rid, state, error, beats, line=None, wb_line=None):
        due = self.cycle + self.rng.randint(*self.latency) + (self.wb_ack_delay if wb_line is not None else 0)
        self.rsp_queue.append(
            {"op": op, "id": rid, "state": state, "error": error, "beats": list(beats), "due": due,
             "line": line, "req": self.last_req, "wb_line": wb_line}
        )

    def sample_loads(self):
        dut = self.dut
        fill = int(dut.mshr_fill_valid.value)
        fill_idx = int(dut.mshr_fill_idx.value)
        fill_error = int(dut.mshr_fill_error.value)
        free_any = int(dut.mshr_free_any.value)
        for pipe in range(2):
            stage = self.load_stage[pipe]
            if stage is None:
                continue
            load = self.loads[pipe][0]
            if stage == "e0":
                self.load_stage[pipe] = "e1"
            elif stage == "e1":
                tags = field(int(dut.ld_tag_rd_tags.value), pipe, 352)
                mesi = field(int(dut.ld_mesi_state.value), pipe, 16)
                row = field(int(dut.ld_data_rd_data.value), pipe, 512)
                hit_way = None
                for way in range(8):
                    if field(mesi, way, 2) != 0 and field(tags, way, TAG_W) == load["line"] >> SET_W:
                        assert hit_way is None, f"line {load['line']:#x} in two ways"
                        hit_way = way
                if hit_way is not None:
                    word = field(row, hit_way, 64)
                    bank = load["bank"]
                    expected = int.from_bytes(self.mem.expected_line(load["line"])[8 * bank:8 * bank + 8], "little")
                    assert word == expected, (
                        f"cycle {self.cycle}: load of line {load['line']:#x} bank {bank} read {word:#x}, "
                        f"expected {expected:#x}"
                    )
                    self.hits.append((load["tid"], load["line"]))
                    self.load_log.append((self.cycle, load["line"], "hit"))
                    self.loads[pipe].popleft()
                    self.load_stage[pipe] = None
                else:
                    self.miss_next[pipe] = (load["tid"], load["line"], load)
                    self.load_stage[pipe] = "e3"
            elif stage == "e3":
                answers = [r for r in self.miss_result if r[0] is load]
                if answers:
                    kind, idx = answers[0][2], answers[0][3]
                    if os.environ.get("TKY_TRACE_LOADS"):
                        dut._log.info(f"cycle {self.cycle} pipe {pipe} line {load['line']:#x} t{load['tid']} answer {kind} {idx}")
                    self.miss_result = [r for r in self.miss_result if r[0] is not load]
                    if kind in (MISS_ALLOC, MISS_JOIN):
                        load["wait"] = idx
                        self.load_stage[pipe] = "wait"
                    elif kind == MISS_FULL:
                        self.load_stage[pipe] = "full"
                    else:
                        self.load_stage[pipe] = None
            elif stage == "wait":
                if fill and fill_idx == load["wait"]:
                    if fill_error:
                        self.load_log.append((self.cycle, load["line"], "fault"))
                        self.loads[pipe].popleft()
                    self.load_stage[pipe] = None
            elif stage == "full":
                if free_any:
                    self.load_stage[pipe] = None

    def sample_miss(self):
        dut = self.dut
        # The answer in E3 belongs to last cycle's request
        kinds = int(dut.miss_rsp_kind.value)
        idxs = int(dut.miss_rsp_idx.value)
        for pipe in range(2):
            if self.miss_pending[pipe] is not None:
                tid, line, tag = self.miss_pending[pipe]
                self.miss_result.append((tag, pipe, field(kinds, pipe, 2), field(idxs, pipe, 4)))
        self.miss_pending = list(self.miss_next)
        self.miss_next = [None, None]

    def sample_drain(self):
        dut = self.dut
        take = int(dut.drain_take.value)
        for tid in range(2):
            if (take >> tid) & 1:
                self.drain_pos[tid] += 1
        if int(dut.mshr_fill_valid.value):
            idx = int(dut.mshr_fill_idx.value)
            for tid in range(2):
                if self.drain_wait[tid] == idx:
                    self.drain_wait[tid] = None
        if int(dut.drain_error_valid.value):
            tid = int(dut.drain_error_tid.value)
            csb = int(dut.drain_error_csb_idx.value)
            entry = self.drains[tid][0]
            assert entry["csb"] == csb, "dropped drain is not the thread's oldest"
            self.drains[tid].popleft()
            self.drain_pos[tid] = 0
            self.drain_wait[tid] = None
            self.error_log.append((self.cycle, tid, csb, int(dut.drain_error_line.value)))
        if int(dut.drain_done_valid.value):
            tid = int(dut.drain_done_tid.value)
            csb = int(dut.drain_done_csb_idx.value)
            entry = self.drains[tid][0]
            assert entry["csb"] == csb, f"drain {csb} done out of order, expected {entry['csb']}"
            self.mem.apply_store(entry["line"], entry["mask"], entry["data"])
            self.drains[tid].popleft()
            self.drain_pos[tid] -= 1
            self.done_log.append((self.cycle, tid, csb))
        if int(dut.drain_retry_valid.value):
            tid = int(dut.drain_retry_tid.value)
            csb = int(dut.drain_retry_csb_idx.value)
            assert self.drains[tid][0]["csb"] == csb, "retry is not for the thread's oldest drain"
            self.drain_pos[tid] = 0
            if int(dut.drain_retry_mshr_valid.value):
                self.drain_wait[tid] = int(dut.drain_retry_mshr_idx.value)
            self.retry_log.append((self.cycle, tid, csb, int(dut.drain_retry_mshr_valid.value)))

    def sample_probe(self):
        dut = self.dut
        probe = self.probe_req
        if probe is None:
            return
        if int(dut.ctrl_set_wr_next_valid.value) and int(dut.ctrl_set_wr_next_set.value) == probe["set"]:
            probe["dirty"] = True
        step = probe["step"]
        if step >= 1:
            if step == 1:
                probe["tags"] = int(dut.ld_tag_rd_tags.value) & ((1 << 352) - 1)
                probe["mesi"] = int(dut.ld_mesi_state.value) & 0xFFFF
            rows = int(dut.ld_data_rd_data.value)
            probe["rows"][2 * (step - 1)] = rows & ((1 << 512) - 1)
            probe["rows"][2 * (step - 1) + 1] = rows >> 512
        probe["step"] += 1
        if probe["step"] == 5:
            self.probe_req = None
            self.probe_result = probe

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1
            assert self.cycle < WATCHDOG, "cycle watchdog expired"

    async def wait(self, cond, limit, what):
        start = self.cycle
        while not cond():
            await FallingEdge(self.dut.clk)
            if self.cycle - start >= limit:
                self.report()
            assert self.cycle - start < limit, f"timeout waiting for {what}"

    def report(self):
        dut = self.dut
        log = dut._log
        log.info(f"cycle {self.cycle}: mshr_used {int(dut.mshr_used.value):#x}")
        for pipe in range(2):
            head = self.loads[pipe][0] if self.loads[pipe] else None
            log.info(f"pipe {pipe}: stage {self.load_stage[pipe]} head {head and hex(head['line'])} "
                     f"wait {head and head.get('wait')} queued {len(self.loads[pipe])}")
        for tid in range(2):
            head = self.drains[tid][0] if self.drains[tid] else None
            log.info(f"thread {tid}: drains {len(self.drains[tid])} pos {self.drain_pos[tid]} "
                     f"wait {self.drain_wait[tid]} head {head and hex(head['line'])}")
        log.info(f"busy {self.busy} outstanding {self.outstanding} rsp {len(self.rsp_queue)}")
        log.info(f"last fills {self.fill_log[-6:]}")
        if os.environ.get("TKY_TRACE_LOADS"):
            mshr = dut.u_mshr
            try:
                log.info(f"set 1 mesi {int(dut.u_state.mesi_reg[1].value):#06x} plru {int(dut.u_state.plru_reg[1].value):#x}")
                row = int(dut.u_tag.g_copy[1].u_ram.g_flops.mem[1].value)
                log.info("set 1 tags " + " ".join(f"{field(row, w, TAG_W):#x}" for w in range(8)))
            except Exception as exc:
                log.info(f"no array view: {exc}")
            for i in range(16):
                try:
                    state = int(mshr.state_reg[i].value)
                    line = int(mshr.line_reg[i].value)
                    log.info(f"mshr {i}: state {state} line {line:#x} way {int(mshr.way_reg[i].value)} "
                             f"resv {int(mshr.resv_reg[i].value)} wbb {int(mshr.wbb_wait_reg[i].value)}")
                except Exception as exc:
                    log.info(f"mshr {i}: {exc}")
                    break

    async def idle(self, cycles):
        target = self.cycle + cycles
        await self.wait(lambda: self.cycle >= target, cycles + 2, "idle")

    # Test-level helpers
    async def miss(self, pipe, tid, line):
        tag = object()
        self.miss_next[pipe] = (tid, line, tag)
        await self.wait(lambda: any(r[0] is tag for r in self.miss_result), 5, "miss answer")
        result = [r for r in self.miss_result if r[0] is tag][0]
        return result[2], result[3]

    async def probe(self, line):
        """Read the line through the load ports; return (state, bytes) or ('I', None)."""
        while True:
            self.probe_result = None
            self.probe_req = {"set": line & 63, "step": 0, "rows": [0] * 8, "dirty": False}
            await self.wait(lambda: self.probe_result is not None, 10, "probe")
            probe = self.probe_result
            if not probe["dirty"]:
                break
        tag = line >> SET_W
        for way in range(8):
            state = MESI[field(probe["mesi"], way, 2)]
            if state != "I" and field(probe["tags"], way, TAG_W) == tag:
                image = bytearray()
                for bank in range(8):
                    word = field(probe["rows"][bank], way, 64)
                    image += word.to_bytes(8, "little")
                return state, image, way
        return "I", None, None

    async def quiesce(self, limit=400):
        await self.wait(
            lambda: not self.rsp_queue and self.rsp_active is None and not self.snoop_queue
            and all(not self.drains[t] for t in range(2)) and not any(self.loads)
            and int(self.dut.m_l2_req_valid.value) == 0 and int(self.dut.m_l2_gack_valid.value) == 0
            and int(self.dut.mshr_used.value) == 0 and int(self.dut.s_l2_snp_ready.value) == 1,
            limit,
            "quiet",
        )
        await self.idle(12)

    def store(self, tid, csb, line, mask, data):
        self.drains[tid].append({"csb": csb, "line": line, "mask": mask, "data": data})


async def start(dut, seed):
    dut.rst_n.value = 0
    dut.s_amo_valid.value = 0
    bench = Bench(dut, seed)
    bench.drive()
    dut.clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(bench.run())
    return bench


def line_in_set(index, set_index):
    return (0x1234 + index) << SET_W | set_index


@cocotb.test()
async def load_miss_fill_and_gack(dut):
    """A load miss allocates, the fill installs the L2 image, and one grant ack follows."""
    bench = await start(dut, 1)
    line = line_in_set(1, 5)
    dut._log.info("load miss on pipe 0")
    kind, idx = await bench.miss(0, 0, line)
    assert kind == MISS_ALLOC, f"expected ALLOC, got {kind}"
    await bench.wait(lambda: any(f[1] == idx for f in bench.fill_log), 100, "fill broadcast")
    assert bench.fill_log[-1][2] == 0, "good fill reported an error"
    state, image, _ = await bench.probe(line)
    dut._log.info(f"installed in state {state}")
    assert state == "E", f"expected E, got {state}"
    assert image == bench.mem.l2_line(line), "installed data differs from the L2 image"
    reads = [r for r in bench.req_log if r[3] == line]
    assert len(reads) == 1 and reads[0][1] == READ_SHARED, f"requests {reads}"
    await bench.wait(lambda: any(g[1] == idx for g in bench.gack_log), 40, "grant ack")
    fill_cycle = [f[0] for f in bench.fill_log if f[1] == idx][0]
    gack_cycle = [g[0] for g in bench.gack_log if g[1] == idx][0]
    dut._log.info(f"grant ack {gack_cycle - fill_cycle} cycles after the fill")
    assert gack_cycle - fill_cycle <= 20, "grant ack held too long"


@cocotb.test()
async def same_line_two_pipes(dut):
    """Both pipes missing on one line for one thread make one request."""
    bench = await start(dut, 2)
    line = line_in_set(2, 9)
    tag0 = object()
    tag1 = object()
    bench.miss_next = [(0, line, tag0), (0, line, tag1)]
    await bench.wait(lambda: len(bench.miss_result) == 2, 5, "both answers")
    results = {r[1]: (r[2], r[3]) for r in bench.miss_result}
    assert results[0][0] == MISS_ALLOC, f"pipe 0 {results[0]}"
    assert results[1] == (MISS_JOIN, results[0][1]), f"pipe 1 {results[1]}"
    await bench.quiesce()
    reads = [r for r in bench.req_log if r[3] == line]
    assert len(reads) == 1, f"expected one request, saw {reads}"


@cocotb.test()
async def other_thread_shadow(dut):
    """A second thread's miss to a line in flight sends nothing and completes after the owner."""
    bench = await start(dut, 3)
    bench.latency = (20, 20)
    line = line_in_set(3, 11)
    kind0, idx0 = await bench.miss(0, 0, line)
    await bench.idle(2)
    if THREADS == 1:
        dut._log.info("one thread: a later miss of the same thread joins")
        kind1, idx1 = await bench.miss(1, 0, line)
        assert (kind0, kind1, idx1) == (MISS_ALLOC, MISS_JOIN, idx0), f"{kind0} {idx0} {kind1} {idx1}"
        await bench.quiesce()
        assert len([r for r in bench.req_log if r[3] == line]) == 1, "expected one request"
        return
    kind1, idx1 = await bench.miss(1, 1, line)
    assert kind0 == MISS_ALLOC and kind1 == MISS_ALLOC and idx0 != idx1, f"{kind0} {idx0} {kind1} {idx1}"
    await bench.quiesce()
    reads = [r for r in bench.req_log if r[3] == line]
    assert len(reads) == 1, f"expected one request, saw {reads}"
    order = [f[1] for f in bench.fill_log]
    assert idx0 in order and idx1 in order and order.index(idx0) < order.index(idx1), f"fills {order}"


@cocotb.test()
async def drain_hit_miss_and_dirty_victim(dut):
    """Drains write owned lines, miss for ownership, and dirty victims reach the L2 intact."""
    bench = await start(dut, 4)
    set_index = 17
    lines = [line_in_set(10 + i, set_index) for i in range(10)]
    rng = random.Random(4)

    dut._log.info("load miss then a drain hit on the E line")
    kind, idx = await bench.miss(0, 0, lines[0])
    assert kind == MISS_ALLOC
    await bench.quiesce()
    bench.store(0, 0, lines[0], 0xFF, 0x1122334455667788)
    await bench.quiesce()
    state, image, _ = await bench.probe(lines[0])
    assert state == "M", f"expected M after a drain, got {state}"
    assert image == bench.mem.expected_line(lines[0]), "drained bytes missing"

    dut._log.info("drain misses take ReadUnique")
    for i in range(1, 4):
        mask = rng.getrandbits(64) | 1
        bench.store(THREADS - 1, i, lines[i], mask, rng.getrandbits(512))
    await bench.quiesce(800)
    for i in range(1, 4):
        state, image, _ = await bench.probe(lines[i])
        assert state == "M", f"line {i} in {state}"
        assert image == bench.mem.expected_line(lines[i]), f"line {i} data"
    ops = {r[3]: r[1] for r in bench.req_log}
    assert all(ops[lines[i]] == READ_UNIQUE for i in range(1, 4)), "drain miss did not ask ReadUnique"

    dut._log.info("fill the set past 8 ways to push the dirty lines out")
    for i in range(4, 10):
        kind, _ = await bench.miss(0, 0, lines[i])
        assert kind in (MISS_ALLOC, MISS_JOIN), f"miss {i} got {kind}"
        await bench.quiesce(800)
    written = [r[3] for r in bench.req_log if r[1] == WRITEBACK]
    dut._log.info(f"{len(written)} WriteBacks")
    assert written, "no dirty victim was written back"

    dut._log.info("snoop every line out and compare memory")
    for line in lines:
        bench.snoop_queue.append((SNP_INVAL, line))
    await bench.quiesce(800)
    for i, line in enumerate(lines):
        assert bench.mem.l2_line(line) == bench.mem.expected_line(line), f"line {i} lost data"
        state, _, _ = await bench.probe(line)
        assert state == "I", f"line {i} still {state} after SnoopInvalidate"


@cocotb.test()
async def snoop_shared_and_upgrade(dut):
    """SnoopShared downgrades an M line with data, and a drain on S upgrades it."""
    bench = await start(dut, 5)
    line = line_in_set(30, 40)
    bench.store(0, 2, line, 0xF0, 0xAABBCCDD << 32)
    await bench.quiesce()
    bench.snoop_queue.append((SNP_SHARED, line))
    await bench.quiesce()
    last = bench.srsp_log[-1]
    assert last[1] == line and last[2] == 1 and last[3] == "M", f"snoop response {last}"
    assert bench.mem.l2_line(line) == bench.mem.expected_line(line), "AckData lost the store"
    state, _, _ = await bench.probe(line)
    assert state == "S", f"expected S, got {state}"
    bench.store(0, 3, line, 0x0F, 0x01020304)
    await bench.quiesce()
    ops = [r[1] for r in bench.req_log if r[3] == line]
    assert ops == [READ_UNIQUE, UPGRADE], f"requests {ops}"
    state, image, _ = await bench.probe(line)
    assert state == "M", f"expected M, got {state}"
    assert image == bench.mem.expected_line(line), "upgrade lost data"


@cocotb.test()
async def write_back_buffer_hits(dut):
    """A snoop finds a dirty victim in the write-back buffer, and a miss to it waits for the ack."""
    bench = await start(dut, 9)
    bench.wb_ack_delay = 150
    set_index = 22
    victim = line_in_set(50, set_index)
    others = [line_in_set(51 + i, set_index) for i in range(8)]
    bench.store(0, 0, victim, (1 << 64) - 1, random.Random(9).getrandbits(512))
    await bench.quiesce()
    dut._log.info("push the dirty line out with eight misses to its set")
    for i, line in enumerate(others):
        bench.loads[i % 2].append({"tid": 0, "line": line, "bank": i})
        await bench.wait(lambda: not any(bench.loads), 400, "miss to the set")
    await bench.wait(lambda: victim in bench.wb_pending, 400, "WriteBack of the victim")
    dut._log.info("snoop the line while its WriteBack waits for the ack")
    bench.snoop_queue.append((SNP_SHARED, victim))
    await bench.wait(lambda: any(r[1] == victim for r in bench.srsp_log), 100, "snoop response")
    response = [r for r in bench.srsp_log if r[1] == victim][-1]
    assert response[2] == 1 and response[3] == "M", f"expected AckData in M, got {response}"
    assert response[4] == int.from_bytes(bench.mem.expected_line(victim), "little"), "AckData lost the store"
    dut._log.info("load the line again, the read must wait for the WriteBackAck")
    assert victim in bench.wb_pending, "ack came too early for the check"
    bench.loads[0].append({"tid": 0, "line": victim, "bank": 3})
    await bench.quiesce(600)
    reads = [r for r in bench.req_log if r[3] == victim and r[1] == READ_SHARED]
    assert len(reads) == 1, f"expected one ReadShared of the victim, saw {reads}"


@cocotb.test()
async def drain_storm_admits_snoop_and_fill(dut):
    """Steady drains to one set do not hold off a snoop or a fill to that set."""
    bench = await start(dut, 10)
    set_index = 33
    owned = [line_in_set(60 + i, set_index) for i in range(4)]
    rng = random.Random(10)
    for i, line in enumerate(owned):
        bench.store(i % THREADS, i, line, 1, 0)
    await bench.quiesce()
    target = line_in_set(70, set_index)
    bench.loads[0].append({"tid": 0, "line": target, "bank": 0})
    await bench.quiesce()
    csb = [0, 0]
    snoop_at = None
    miss_line = line_in_set(71, set_index)
    storm_start = bench.cycle
    bench.done_log = []
    for step in range(120):
        for tid in range(THREADS):
            while len(bench.drains[tid]) < 6:
                bench.store(tid, csb[tid], rng.choice(owned), rng.getrandbits(64), rng.getrandbits(512))
                csb[tid] = (csb[tid] + 1) % 6
        if step == 20:
            dut._log.info("snoop into the drain stream")
            bench.snoop_queue.append((SNP_SHARED, target))
            snoop_at = bench.cycle
        if step == 50:
            dut._log.info("load miss into the drain stream")
            bench.loads[1].append({"tid": 0, "line": miss_line, "bank": 1})
        await bench.idle(1)
    responses = [r for r in bench.srsp_log if r[1] == target]
    assert responses, "snoop starved by drains"
    delay = responses[0][0] - snoop_at
    dut._log.info(f"snoop answered {delay} cycles after it was offered")
    assert delay <= 16, f"snoop took {delay} cycles"
    hits = [entry for entry in bench.load_log if entry[1] == miss_line and entry[2] == "hit"]
    assert hits, "load miss starved by drains"
    cycles = bench.cycle - storm_start
    dut._log.info(f"{len(bench.done_log)} drains in {cycles} cycles of the storm")
    assert len(bench.done_log) > 50, f"drains stalled: {len(bench.done_log)} done"
    await bench.quiesce(800)


@cocotb.test()
async def error_responses(dut):
    """An errored fill wakes loads with the error and drops a waiting drain."""
    bench = await start(dut, 6)
    load_line = line_in_set(40, 3)
    store_line = line_in_set(41, 4)
    bench.error_lines = {load_line, store_line}
    kind, idx = await bench.miss(1, 0, load_line)
    assert kind == MISS_ALLOC
    await bench.wait(lambda: any(f[1] == idx for f in bench.fill_log), 100, "error broadcast")
    assert [f for f in bench.fill_log if f[1] == idx][0][2] == 1, "error flag missing"
    bench.store(THREADS - 1, 5, store_line, 0xFF, 0x55)
    await bench.quiesce()
    assert len(bench.error_log) == 1 and bench.error_log[0][3] == store_line, f"{bench.error_log}"
    assert len(bench.gack_log) == 2, f"grant acks {bench.gack_log}"
    state, _, _ = await bench.probe(load_line)
    assert state == "I", "errored data was installed"



@cocotb.test()
async def set_with_every_way_reserved(dut):
    """A miss to a set whose eight ways are all reserved answers FULL, then allocates after a free."""
    bench = await start(dut, 9)
    pool = int(os.environ.get("TKY_MEM_MSHRS", "16"))
    set_index = 17
    bench.req_ready_rate = 0.0
    taken = []
    for index in range(8):
        tid = index % THREADS
        kind, idx = await bench.miss(index % 2, tid, line_in_set(0x80 + index, set_index))
        assert kind == MISS_ALLOC, f"miss {index} to set {set_index} answered {kind}"
        taken.append(idx)
    await bench.idle(4)
    used = int(dut.mshr_used.value)
    in_use = (used & 31) + (used >> 5)
    dut._log.info(f"eight ways of set {set_index} reserved by MSHRs {taken}, {in_use} of {pool} in use")

    # Refuse the ninth line of the set, free MSHRs or not
    extra = line_in_set(0x90, set_index)
    kind, _ = await bench.miss(0, 0, extra)
    assert kind == MISS_FULL, f"miss to a fully reserved set answered {kind}"
    if in_use < pool:
        other, other_idx = await bench.miss(1, THREADS - 1, line_in_set(0x91, set_index + 1))
        assert other == MISS_ALLOC, f"miss to another set answered {other} with MSHRs free"
        taken.append(other_idx)
    else:
        dut._log.info("pool exhausted as well, so no other set is tried")
    assert not any(r[3] == extra for r in bench.req_log), "request sent for the refused line"

    # Let the requests out and retry after the first free
    bench.req_ready_rate = 1.0
    await bench.wait(lambda: int(dut.mshr_free_any.value) == 1, 300, "an MSHR to free")
    dut._log.info(f"cycle {bench.cycle}: an MSHR freed, retrying the refused line")
    kind = MISS_FULL
    for _ in range(100):
        kind, idx = await bench.miss(0, 0, extra)
        if kind != MISS_FULL:
            break
        await bench.idle(1)
    assert kind == MISS_ALLOC, f"retried miss answered {kind}"
    await bench.quiesce(1000)
    reads = [r for r in bench.req_log if r[3] == extra]
    assert len(reads) == 1, f"requests for the refused line {reads}"
    assert len(bench.gack_log) == len(taken) + 1, f"grant acks {bench.gack_log}"
    state, image, _ = await bench.probe(extra)
    assert state != "I" and image == bench.mem.l2_line(extra), f"refused line not installed ({state})"

async def random_run(dut, seed, steps, sets, line_count, req_ready, store_rate, load_rate):
    """Random loads, drains and snoops; every load hit and the final memory are checked."""
    bench = await start(dut, seed)
    bench.req_ready_rate = req_ready
    bench.latency = (2, 30)
    rng = random.Random(seed)
    lines = [line_in_set(100 + i, rng.choice(sets)) for i in range(line_count)]
    csb = [0, 0]
    for step in range(steps):
        if step % 200 == 0:
            dut._log.info(f"random step {step}, cycle {bench.cycle}")
        choice = rng.random()
        if choice < load_rate:
            pipe = rng.randrange(2)
            if len(bench.loads[pipe]) < 4:
                bench.loads[pipe].append(
                    {"tid": rng.randrange(THREADS), "line": rng.choice(lines), "bank": rng.randrange(8)}
                )
        elif choice < load_rate + store_rate:
            tid = rng.randrange(THREADS)
            if len(bench.drains[tid]) < 6:
                bench.store(tid, csb[tid], rng.choice(lines), rng.getrandbits(64), rng.getrandbits(512))
                csb[tid] = (csb[tid] + 1) % 6
        elif choice < load_rate + store_rate + 0.05:
            line = rng.choice(lines)
            if not bench.snoop_queue and line not in bench.granted:
                bench.snoop_queue.append((rng.randrange(2), line))
        await bench.idle(rng.randrange(1, 4))
    await bench.quiesce(8000)
    for line in lines:
        bench.snoop_queue.append((SNP_INVAL, line))
    await bench.quiesce(8000)
    assert not bench.error_log
    for i, line in enumerate(lines):
        assert bench.mem.l2_line(line) == bench.mem.expected_line(line), f"line {i} lost data"
    hits = sum(1 for entry in bench.load_log if entry[2] == "hit")
    writebacks = sum(1 for entry in bench.req_log if entry[1] == WRITEBACK)
    dut._log.info(
        f"{hits} load hits checked, {len(bench.done_log)} drains, {len(bench.req_log)} requests, "
        f"{writebacks} WriteBacks, {len(bench.srsp_log)} snoops"
    )
    return hits, writebacks


@cocotb.test()
async def random_traffic(dut):
    """Mixed traffic on three sets with request stalls."""
    hits, _ = await random_run(dut, 7, 1200, [1, 2, 3], 24, 0.6, 0.2, 0.3)
    assert hits > 100, "too few loads completed"


@cocotb.test()
async def dirty_set_stalled_requests(dut):
    """Every way of one set dirty, the request channel mostly stalled, the buffer full."""
    hits, writebacks = await random_run(dut, 8, 800, [9], 20, 0.15, 0.45, 0.2)
    assert writebacks > 10, "too few WriteBacks to fill the buffer"
    assert hits > 20, "too few loads completed"


@pytest.mark.parametrize("threads,mshrs", [(2, 16), (1, 8)])
def test_mem_smoke(threads, mshrs):
    import tky_runner

    repo = HERE.parents[2]
    rtl = repo / "rtl"
    sources = [
        rtl / "tky_l1_cache.v",
        rtl / "tky_ram_1r1w.v",
        rtl / "tky_l1_tag.v",
        rtl / "tky_l1_data.v",
        rtl / "tky_l1_state.v",
        rtl / "tky_l1_ctrl.v",
        rtl / "tky_l1_ctrl_arb.v",
        rtl / "tky_mshr.v",
        rtl / "tky_wbb.v",
        rtl / "tky_l2_if.v",
        rtl / "tky_amo_alu.v",
        rtl / "tky_amo.v",
    ]
    sva = repo / "dv" / "sva"
    for name in ("tky_l1_ctrl_sva.sv", "tky_mshr_sva.sv", "tky_wbb_sva.sv", "tky_l2_if_sva.sv", "tky_l1_cache_sva.sv"):
        sources.append(sva / name)
    print(f"memory side, THREADS={threads} MSHR_COUNT={mshrs}", flush=True)
    tky_runner.run(
        toplevel="tky_l1_cache",
        sources=sources,
        test_module="test_mem_smoke",
        test_dir=HERE,
        parameters={"THREADS": threads, "MSHR_COUNT": mshrs},
        tag=f"t{threads}_m{mshrs}",
        seed=11,
        extra_env={"TKY_MEM_THREADS": str(threads), "TKY_MEM_MSHRS": str(mshrs)},
    )
