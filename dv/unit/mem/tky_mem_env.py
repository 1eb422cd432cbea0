# Memory-side testbench environment

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tky_l2_model import L2Config, L2Model

LINE_BYTES = 64
WORD_BYTES = 8
SETS = 64
WAYS = 8
TAG_W = 44
SET_W = 6
LINE_W = 50
CSB_ENTRIES = 6
MESI_I, MESI_S, MESI_E, MESI_M = range(4)
MISS_ALLOC, MISS_JOIN, MISS_RETRY, MISS_FULL = range(4)
MISS_NAMES = {0: "ALLOC", 1: "JOIN", 2: "RETRY", 3: "FULL"}


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def line_of(set_index, tag):
    return (tag << SET_W) | set_index


class Load:
    """One load as the load pipe and LQ would carry it."""

    count = 0

    def __init__(self, tid, line, word, issued):
        Load.count += 1
        self.ident = Load.count
        self.tid = tid
        self.line = line
        self.word = word
        self.issued = issued
        self.state = "ready"
        self.mshr = None
        self.hit = False
        self.expected = None
        self.data = None
        self.fault = False
        self.done_cycle = None
        self.passes = 0
        self.responses = []
        self.woken = None
        self.hit_way = None
        self.first_e0 = None

    @property
    def set_index(self):
        return self.line & (SETS - 1)

    @property
    def tag(self):
        return self.line >> SET_W


SOP_AMO, SOP_LR, SOP_SC = 1, 2, 3
AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU = range(9)
AMO_NAMES = ["swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"]


def amo_compute(func, old, operand, dword):
    """New memory value of an AMO, computed on the access width as the ISA defines it."""
    bits = 64 if dword else 32
    mask = (1 << bits) - 1
    a = old & mask
    b = operand & mask

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    if func == AMO_SWAP:
        return b
    if func == AMO_ADD:
        return (a + b) & mask
    if func == AMO_XOR:
        return a ^ b
    if func == AMO_AND:
        return a & b
    if func == AMO_OR:
        return a | b
    if func == AMO_MIN:
        return a if signed(a) <= signed(b) else b
    if func == AMO_MAX:
        return a if signed(a) >= signed(b) else b
    if func == AMO_MINU:
        return min(a, b)
    if func == AMO_MAXU:
        return max(a, b)
    raise ValueError(f"AMO function {func}")


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Atomic:
    """One committed AMO, LR or SC as the store queue hands it over."""

    def __init__(self, tid, op, line, offset, dword, func, operand, expect_sc):
        self.tid = tid
        self.op = op
        self.line = line
        self.offset = offset
        self.dword = dword
        self.func = func
        self.operand = operand
        self.expect_sc = expect_sc
        self.state = "queued"
        self.result = None
        self.error = False
        self.taken_cycle = None
        self.done_cycle = None

    @property
    def pa(self):
        return (self.line << 6) | self.offset

    @property
    def name(self):
        kind = {SOP_AMO: "AMO" + AMO_NAMES[self.func], SOP_LR: "LR", SOP_SC: "SC"}[self.op]
        return f"{kind}.{'D' if self.dword else 'W'} thread {self.tid} line {self.line:#x} offset {self.offset}"


class DrainEntry:
    """One committed-store-buffer entry of a thread."""

    def __init__(self, tid, csb_idx, line, mask, data):
        self.tid = tid
        self.csb_idx = csb_idx
        self.line = line
        self.mask = mask
        self.data = data
        self.state = "queued"
        self.mshr = None
        self.done_cycle = None
        self.taken_cycle = None


class MemEnv:
    """Load pipes, CSB drains and scoreboard around tky_l1_cache."""

    def __init__(self, dut, seed=1, l2_cfg=None, threads=2):
        self.dut = dut
        self.rng = random.Random(seed)
        self.threads = threads
        self.cycle = 0
        self.log = dut._log
        cfg = l2_cfg or L2Config(seed=seed)
        self.l2 = L2Model(dut, cfg, cycle=lambda: self.cycle, log=dut._log)
        self.l2.on_write = self._on_l2_write
        self.expected = {}
        self.ready_loads = deque()
        self.parked = []
        self.loads = []
        self.stage = [[None] * 4 for _ in range(2)]
        self.csb = [deque() for _ in range(2)]
        self.csb_next_idx = [0, 0]
        self.offer = [None, None]
        self.drain_wait_fill = [None, None]
        self.fills = []
        self.fill_errors = []
        self.drain_errors = []
        self.store_errors = []
        self.snoop_accept = {}
        self.snoop_latency = []
        self.gacks = []
        self.requests = []
        self.errors = []
        self.set_block = {}
        self.bank_block = {}
        self.free_any = False
        self.in_reset = True
        self.first_cycle = None
        self.pipe_enable = [True, True]
        self.drain_enable = [True, True]
        self.mshr_credit = [2, 2]
        self.load_done = 0
        self.drain_done = 0
        self.gack_offered = None
        self.last_fill = {}
        self.holds = []
        self.hold_min = 2
        self.hold_max = 16
        self.hold_strict = False
        self.hold_violations = []
        self.progress_every = 2000
        self.atomics = [deque(), deque()]
        self.atomic_offer = [None, None]
        self.atomic_done = []
        self.cover = None
        if os.environ.get("TKY_BINS_DIR"):
            sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "top"))
            from tky_review_cover import MemReviewCover
            self.cover = MemReviewCover(self, os.environ["TKY_BINS_DIR"])

    # Scoreboard

    def line_value(self, line):
        if line not in self.expected:
            self.expected[line] = bytearray(self.l2.read_line(line))
        return self.expected[line]

    def word_value(self, line, word):
        data = self.line_value(line)
        return int.from_bytes(data[word * WORD_BYTES:(word + 1) * WORD_BYTES], "little")

    def _on_l2_write(self, line, data, source):
        if source == "ext":
            self.expected[line] = bytearray(data)
            return
        if bytes(self.line_value(line)) != bytes(data):
            self.fail(f"{source} of line {line:#x} carries {bytes(data).hex()} "
                      f"but the latest value is {bytes(self.line_value(line)).hex()}")

    def fail(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def check(self):
        self.l2.check()
        if self.errors:
            raise AssertionError(self.errors[0])

    # Stimulus

    def load(self, tid, line, word=None):
        word = self.rng.randrange(8) if word is None else word
        item = Load(tid, line, word, self.cycle)
        self.loads.append(item)
        self.ready_loads.append(item)
        return item

    def store(self, tid, line, mask=None, data=None):
        if mask is None:
            start = self.rng.randrange(LINE_BYTES)
            length = self.rng.randint(1, 16)
            mask = 0
            for byte in range(start, min(LINE_BYTES, start + length)):
                mask |= 1 << byte
        if data is None:
            data = self.rng.getrandbits(LINE_BYTES * 8)
        entry = DrainEntry(tid, self.csb_next_idx[tid], line, mask, data)
        self.csb_next_idx[tid] = (self.csb_next_idx[tid] + 1) % CSB_ENTRIES
        self.csb[tid].append(entry)
        return entry

    def atomic(self, tid, op, line, offset=0, dword=True, func=AMO_SWAP, operand=0, expect_sc=None):
        item = Atomic(tid, op, line, offset, dword, func, operand, expect_sc)
        self.atomics[tid].append(item)
        return item

    def csb_full(self, tid):
        return len(self.csb[tid]) >= CSB_ENTRIES

    # Clock and reset

    async def start(self, reset_cycles=5):
        cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps").start())
        self._drive_zero()
        self.dut.rst_n.value = 0
        self.l2.start()
        cocotb.start_soon(self._run())
        for _ in range(reset_cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def _drop_state(self):
        """Forget everything the L1 held; dirty lines it had are lost with the reset."""
        self.expected = {}
        self.ready_loads.clear()
        self.parked = []
        self.stage = [[None] * 4 for _ in range(2)]
        for tid in range(2):
            self.csb[tid].clear()
        self.csb_next_idx = [0, 0]
        self.offer = [None, None]
        self.drain_wait_fill = [None, None]
        self.set_block = {}
        self.bank_block = {}
        self.snoop_accept = {}
        self.gack_offered = None
        self.last_fill = {}
        for tid in range(2):
            self.atomics[tid].clear()
        self.atomic_offer = [None, None]

    def _drive_zero(self):
        dut = self.dut
        for name in ("ld_tag_rd_en", "ld_tag_rd_set", "ld_data_rd_en", "ld_data_rd_bank", "ld_data_rd_set",
                     "ld_mesi_set", "ld_plru_valid", "ld_plru_set", "ld_plru_way", "miss_valid", "miss_tid",
                     "miss_line", "miss_kill", "hit_valid", "hit_tid", "hit_line", "drain_valid",
                     "drain_csb_idx", "drain_line", "drain_mask", "drain_data", "s_amo_valid", "s_amo_op",
                     "s_amo_func", "s_amo_dword", "s_amo_pa", "s_amo_data"):
            getattr(dut, name).value = 0
        dut.mshr_credit.value = 0

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if not int(self.dut.rst_n.value):
                if not self.in_reset:
                    self.log.info(f"cycle {self.cycle}: reset asserted")
                self.in_reset = True
                self._drop_state()
                self._drive_zero()
                continue
            if self.in_reset:
                self.in_reset = False
                self.first_cycle = self.cycle
                self.log.info(f"cycle {self.cycle}: first cycle after reset")
            self._drive()
            await ReadOnly()
            self._sample()
            if self.cover is not None:
                self.cover.sample()
            if self.cycle % self.progress_every == 0:
                self.log.info(f"cycle {self.cycle}: {self.load_done} loads and {self.drain_done} drains done, "
                              f"{len(self.ready_loads) + len(self.parked)} loads waiting, "
                              f"L2 {self.l2.stats}")

    # Drive one cycle

    def _drive(self):
        dut = self.dut
        now = self.cycle

        # Advance the load pipes
        for pipe in range(2):
            self.stage[pipe] = [None] + self.stage[pipe][:3]
        self._pick_loads(now)

        tag_en, tag_set, data_en, data_bank, data_set, mesi_set = [0, 0], [0, 0], [0, 0], [0, 0], [0, 0], [0, 0]
        hit_valid, hit_tid, hit_line = [0, 0], [0, 0], [0, 0]
        plru_valid, plru_set, plru_way = [0, 0], [0, 0], [0, 0]
        miss_valid, miss_tid, miss_line = [0, 0], [0, 0], [0, 0]
        for pipe in range(2):
            e0, e1, e2, _ = self.stage[pipe]
            if e0 is not None:
                tag_en[pipe] = 1
                tag_set[pipe] = e0.set_index
                data_en[pipe] = 1
                data_bank[pipe] = e0.word
                data_set[pipe] = e0.set_index
            if e1 is not None:
                mesi_set[pipe] = e1.set_index
            if e2 is not None:
                if e2.hit:
                    hit_valid[pipe] = 1
                    hit_tid[pipe] = e2.tid
                    hit_line[pipe] = e2.line
                    plru_valid[pipe] = 1
                    plru_set[pipe] = e2.set_index
                    plru_way[pipe] = e2.hit_way
                else:
                    miss_valid[pipe] = 1
                    miss_tid[pipe] = e2.tid
                    miss_line[pipe] = e2.line
        dut.ld_tag_rd_en.value = pack(tag_en, 1)
        dut.ld_tag_rd_set.value = pack(tag_set, SET_W)
        dut.ld_data_rd_en.value = pack(data_en, 1)
        dut.ld_data_rd_bank.value = pack(data_bank, 3)
        dut.ld_data_rd_set.value = pack(data_set, SET_W)
        dut.ld_mesi_set.value = pack(mesi_set, SET_W)
        dut.hit_valid.value = pack(hit_valid, 1)
        dut.hit_tid.value = pack(hit_tid, 1)
        dut.hit_line.value = pack(hit_line, LINE_W)
        dut.ld_plru_valid.value = pack(plru_valid, 1)
        dut.ld_plru_set.value = pack(plru_set, SET_W)
        dut.ld_plru_way.value = pack(plru_way, 3)
        dut.miss_valid.value = pack(miss_valid, 1)
        dut.miss_tid.value = pack(miss_tid, 1)
        dut.miss_line.value = pack(miss_line, LINE_W)
        dut.miss_kill.value = 0
        dut.mshr_credit.value = pack(self.mshr_credit, 2)

        # Offer the oldest undrained entry of each thread
        valid, idx, line, mask, data = [0, 0], [0, 0], [0, 0], [0, 0], [0, 0]
        for tid in range(self.threads):
            self.offer[tid] = None
            if not self.drain_enable[tid] or self.drain_wait_fill[tid] is not None:
                continue
            for entry in self.csb[tid]:
                if entry.state == "queued":
                    self.offer[tid] = entry
                    break
            entry = self.offer[tid]
            if entry is not None:
                valid[tid] = 1
                idx[tid] = entry.csb_idx
                line[tid] = entry.line
                mask[tid] = entry.mask
                data[tid] = entry.data
        dut.drain_valid.value = pack(valid, 1)
        dut.drain_csb_idx.value = pack(idx, 3)
        dut.drain_line.value = pack(line, LINE_W)
        dut.drain_mask.value = pack(mask, LINE_BYTES)
        dut.drain_data.value = pack(data, LINE_BYTES * 8)

        # Hand over a thread's atomic once its stores have drained
        avalid, aop, afunc, adword, apa, adata = [0, 0], [0, 0], [0, 0], [0, 0], [0, 0], [0, 0]
        for tid in range(self.threads):
            self.atomic_offer[tid] = None
            if self.csb[tid] or not self.atomics[tid] or self.atomics[tid][0].state != "queued":
                continue
            item = self.atomics[tid][0]
            self.atomic_offer[tid] = item
            avalid[tid] = 1
            aop[tid] = item.op
            afunc[tid] = item.func
            adword[tid] = int(item.dword)
            apa[tid] = item.pa
            adata[tid] = item.operand
        dut.s_amo_valid.value = pack(avalid, 1)
        dut.s_amo_op.value = pack(aop, 3)
        dut.s_amo_func.value = pack(afunc, 4)
        dut.s_amo_dword.value = pack(adword, 1)
        dut.s_amo_pa.value = pack(apa, 56)
        dut.s_amo_data.value = pack(adata, 64)

    def _pick_loads(self, now):
        """Fill E0 of both pipes, keeping loads off published control-pipe writes and bank reads."""
        wr_valid = int(self.dut.ctrl_set_wr_next_valid.value)
        if wr_valid:
            write_set = int(self.dut.ctrl_set_wr_next_set.value)
            self.set_block.setdefault(now, set()).add(write_set)
            self.set_block.setdefault(now + 1, set()).add(write_set)
        blocked_sets = self.set_block.pop(now, set())
        busy_banks = self.bank_block.pop(now, 0)
        self.set_block.pop(now - 1, None)
        used_bank = {}
        for pipe in range(2):
            if not self.pipe_enable[pipe]:
                continue
            for _ in range(len(self.ready_loads)):
                item = self.ready_loads.popleft()
                bank_set = used_bank.get(item.word)
                if (item.set_index in blocked_sets or (busy_banks >> item.word) & 1
                        or (bank_set is not None and bank_set != item.set_index)):
                    self.ready_loads.append(item)
                    continue
                used_bank[item.word] = item.set_index
                item.state = "pipe"
                item.passes += 1
                if item.first_e0 is None:
                    item.first_e0 = now
                self.stage[pipe][0] = item
                break

    # Sample one cycle

    def _sample(self):
        dut = self.dut
        now = self.cycle
        self.bank_block[now + 1] = int(dut.ctrl_bank_busy_next.value)

        # E1 reads tag, data and MESI of the load's set
        tags = int(dut.ld_tag_rd_tags.value)
        rows = int(dut.ld_data_rd_data.value)
        mesi = int(dut.ld_mesi_state.value)
        for pipe in range(2):
            e1 = self.stage[pipe][1]
            if e1 is None:
                continue
            row_tags = field(tags, pipe, WAYS * TAG_W)
            row_data = field(rows, pipe, WAYS * 64)
            row_mesi = field(mesi, pipe, WAYS * 2)
            e1.hit = False
            for way in range(WAYS):
                if field(row_mesi, way, 2) != MESI_I and field(row_tags, way, TAG_W) == e1.tag:
                    if e1.hit:
                        self.fail(f"line {e1.line:#x} valid in two ways")
                    e1.hit = True
                    e1.hit_way = way
                    e1.data = field(row_data, way, 64)
            if e1.hit:
                e1.expected = self.word_value(e1.line, e1.word)

        # E2 result of a hit
        for pipe in range(2):
            e2 = self.stage[pipe][2]
            if e2 is not None and e2.hit:
                if e2.data != e2.expected:
                    self.fail(f"load {e2.ident} thread {e2.tid} line {e2.line:#x} word {e2.word} returned "
                              f"{e2.data:#018x}, latest value {e2.expected:#018x}")
                e2.state = "done"
                e2.done_cycle = now
                self.load_done += 1

        # Fill broadcast and frees
        fill_valid = int(dut.mshr_fill_valid.value)
        fill_idx = int(dut.mshr_fill_idx.value)
        fill_error = int(dut.mshr_fill_error.value)
        free_any = int(dut.mshr_free_any.value)

        # E3 MSHR answer
        kinds = int(dut.miss_rsp_kind.value)
        idxs = int(dut.miss_rsp_idx.value)
        for pipe in range(2):
            e3 = self.stage[pipe][3]
            if e3 is None or e3.hit:
                continue
            kind = field(kinds, pipe, 2)
            idx = field(idxs, pipe, 4)
            e3.responses.append((now, MISS_NAMES[kind], idx))
            if kind in (MISS_ALLOC, MISS_JOIN):
                e3.state = "parked"
                e3.mshr = idx
                self.parked.append(e3)
            elif kind == MISS_RETRY:
                e3.state = "ready"
                self.ready_loads.append(e3)
            else:
                e3.state = "full"
                self.parked.append(e3)

        # Wake loads; a park in this cycle sees this cycle's fill
        if fill_valid:
            self.fills.append((now, fill_idx, fill_error))
            self.last_fill[fill_idx] = (now, fill_error)
            for item in list(self.parked):
                if item.state == "parked" and item.mshr == fill_idx:
                    self.parked.remove(item)
                    if fill_error:
                        item.state = "done"
                        item.fault = True
                        item.done_cycle = now
                        self.load_done += 1
                    else:
                        item.state = "ready"
                        if item.woken is None:
                            item.woken = now
                        self.ready_loads.append(item)
            for tid in range(2):
                if self.drain_wait_fill[tid] == fill_idx:
                    self.drain_wait_fill[tid] = None
        if free_any:
            for item in list(self.parked):
                if item.state == "full":
                    self.parked.remove(item)
                    item.state = "ready"
                    self.ready_loads.append(item)

        self._sample_drains(now)
        self._sample_atomics(now)
        self._sample_l2(now)

    def _sample_atomics(self, now):
        dut = self.dut
        ready = int(dut.s_amo_ready.value)
        for tid in range(self.threads):
            item = self.atomic_offer[tid]
            if item is not None and (ready >> tid) & 1:
                item.state = "taken"
                item.taken_cycle = now
        if not int(dut.m_amo_valid.value):
            return
        tid = int(dut.m_amo_tid.value)
        queue = self.atomics[tid]
        if not queue or queue[0].state != "taken":
            self.fail(f"atomic completion for thread {tid} with no atomic taken")
            return
        item = queue.popleft()
        item.state = "done"
        item.done_cycle = now
        item.error = bool(int(dut.m_amo_error.value))
        item.result = int(dut.m_amo_data.value)
        self.atomic_done.append(item)
        if item.error:
            self.log.info(f"cycle {now}: {item.name} ended with an access fault")
            return

        # Check against the scoreboard's latest value, then apply the write
        data = self.line_value(item.line)
        width = 8 if item.dword else 4
        if item.offset % width:
            self.fail(f"{item.name} is misaligned and must never reach the cache")
            return
        old = int.from_bytes(data[item.offset:item.offset + width], "little")
        old_ext = sign_extend(old, width * 8) & ((1 << 64) - 1)
        new = None
        if item.op in (SOP_AMO, SOP_LR):
            if item.result != old_ext:
                self.fail(f"{item.name} returned {item.result:#018x}, memory held {old_ext:#018x}")
            if item.op == SOP_AMO:
                new = amo_compute(item.func, old, item.operand, item.dword)
        else:
            if item.result not in (0, 1):
                self.fail(f"{item.name} returned {item.result:#x}, not 0 or 1")
            elif item.expect_sc is not None and item.result != item.expect_sc:
                self.fail(f"{item.name} returned {item.result}, expected {item.expect_sc}")
            if item.result == 0:
                new = item.operand & ((1 << (width * 8)) - 1)
        if new is not None:
            data[item.offset:item.offset + width] = new.to_bytes(width, "little")
        self.log.info(f"cycle {now}: {item.name} done with {item.result:#x}")

    def _sample_drains(self, now):
        dut = self.dut
        take = int(dut.drain_take.value)
        for tid in range(self.threads):
            entry = self.offer[tid]
            if (take >> tid) & 1:
                if entry is None:
                    self.fail(f"drain_take for thread {tid} with nothing offered")
                    continue
                entry.state = "taken"
                entry.taken_cycle = now

        if int(dut.drain_done_valid.value):
            tid = int(dut.drain_done_tid.value)
            idx = int(dut.drain_done_csb_idx.value)
            entry = self._oldest_live(tid)
            if entry is None or entry.csb_idx != idx or entry.state != "taken":
                self.fail(f"drain_done thread {tid} entry {idx}, oldest live entry is "
                          f"{None if entry is None else (entry.csb_idx, entry.state)}")
            else:
                data = self.line_value(entry.line)
                for byte in range(LINE_BYTES):
                    if (entry.mask >> byte) & 1:
                        data[byte] = (entry.data >> (8 * byte)) & 0xFF
                entry.state = "done"
                entry.done_cycle = now
                self.csb[tid].popleft()
                self.drain_done += 1

        if int(dut.drain_retry_valid.value):
            tid = int(dut.drain_retry_tid.value)
            idx = int(dut.drain_retry_csb_idx.value)
            entry = self._oldest_live(tid)
            if entry is None or entry.csb_idx != idx:
                self.fail(f"drain_retry thread {tid} entry {idx} is not the oldest live entry")
            else:
                for other in self.csb[tid]:
                    other.state = "queued"
                if int(dut.drain_retry_mshr_valid.value):
                    self.drain_wait_fill[tid] = int(dut.drain_retry_mshr_idx.value)
                    entry.mshr = self.drain_wait_fill[tid]

        if int(dut.drain_error_valid.value):
            tid = int(dut.drain_error_tid.value)
            idx = int(dut.drain_error_csb_idx.value)
            line = int(dut.drain_error_line.value)
            entry = self._oldest_live(tid)
            self.drain_errors.append((now, tid, idx, line))
            if entry is None or entry.csb_idx != idx or entry.line != line:
                self.fail(f"drain_error thread {tid} entry {idx} line {line:#x} is not the oldest live entry")
            else:
                entry.state = "error"
                self.csb[tid].popleft()
                for other in self.csb[tid]:
                    other.state = "queued"
            self.drain_wait_fill[tid] = None
            self.store_errors.append((now, line))

    def _check_hold(self, ident, now):
        """A good fill's grant ack is held 2 to 16 cycles after the install."""
        fill = self.last_fill.pop(ident, None)
        if fill is None:
            return
        cycle, error = fill
        held = now - cycle
        self.holds.append(held)
        if held > self.hold_max or (not error and held < self.hold_min):
            text = f"grant ack of MSHR {ident} offered {held} cycles after its fill"
            self.hold_violations.append(text)
            if self.hold_strict:
                self.fail(text)
            else:
                self.log.warning(f"cycle {now}: {text}")

    def _oldest_live(self, tid):
        return self.csb[tid][0] if self.csb[tid] else None

    def _sample_l2(self, now):
        dut = self.dut
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value):
            self.snoop_accept.setdefault(int(dut.s_l2_snp_addr.value), deque()).append(now)
        if int(dut.m_l2_srsp_valid.value) and int(dut.m_l2_srsp_ready.value) and int(dut.m_l2_srsp_last.value):
            line = int(dut.m_l2_srsp_addr.value)
            queue = self.snoop_accept.get(line)
            if queue:
                self.snoop_latency.append((line, now - queue.popleft()))
        if int(dut.m_l2_gack_valid.value):
            ident = int(dut.m_l2_gack_id.value)
            if self.gack_offered is None:
                self.gack_offered = now
                self._check_hold(ident, now)
            if int(dut.m_l2_gack_ready.value):
                self.gacks.append((now, ident))
                self.gack_offered = None
        if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value) and int(dut.m_l2_req_last.value):
            self.requests.append((now, int(dut.m_l2_req_op.value), int(dut.m_l2_req_addr.value),
                                  int(dut.m_l2_req_id.value)))

    # Waiting

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: {what} not reached within {limit} cycles (cycle {self.cycle})")
            if self.errors:
                self.check()
            await RisingEdge(self.dut.clk)
        self.check()

    def quiet(self):
        return (not self.ready_loads and not self.parked and all(s is None for p in self.stage for s in p)
                and not self.csb[0] and not self.csb[1] and not self.atomics[0] and not self.atomics[1])

    async def drain_all(self, limit=4000):
        await self.wait_for(self.quiet, limit, "all loads and drains done")
        await self.wait_for(lambda: self.l2.idle(), limit, "L2 idle")

    async def final_check(self, limit=6000):
        """Write every dirty line back and compare the L2 image with the scoreboard."""
        await self.drain_all(limit)
        await self.l2.flush_l1(timeout=limit)
        await self.cycles(4)
        for line, data in self.expected.items():
            image = self.l2.read_line(line)
            if bytes(image) != bytes(data):
                self.fail(f"memory line {line:#x} is {bytes(image).hex()}, expected {bytes(data).hex()}")
        self.l2.check_end()
        self.check()
        longest = max(self.holds) if self.holds else None
        self.log.info(f"final check passed: {self.load_done} loads, {self.drain_done} drains, "
                      f"longest grant-ack hold {longest}, L2 {self.l2.stats}")
