"""Executed-load record tests against a model of the record."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
ROB_W, IDX_W, SQ_IDX_W, PA_W, MASK_W = 8, 6, 6, 53, 8
CYCLES = int(os.environ.get("TB_CYCLES", "5000"))


def pack(values, width):
    word = 0
    for n, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (n * width)
    return word


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


class Record:
    def __init__(self):
        self.exec = False
        self.split = False
        self.pa = [0, 0]
        self.mask = [0, 0]
        self.fwd = [False, False]
        self.fwd_rob = [0, 0]
        self.fwd_idx = [0, 0]


class StoreQueue:
    """Store entries that commit, then leave, and come back with a new ROB index."""

    def __init__(self, rng):
        self.rng = rng
        self.cmt = [False] * SQ_DEPTH
        self.rob = [rng.randrange(256) for _ in range(SQ_DEPTH)]
        self.release = [False] * SQ_DEPTH
        self.stcmt = []

    def step(self):
        # Apply last cycle's commits and releases
        for s in self.stcmt:
            self.cmt[s] = True
        for s in range(SQ_DEPTH):
            if self.release[s]:
                self.cmt[s] = False
                self.rob[s] = self.rng.randrange(256)

        # Draw this cycle's commits and releases
        young = [s for s in range(SQ_DEPTH) if not self.cmt[s]]
        self.stcmt = []
        for _ in range(2):
            if young and self.rng.random() < 0.15:
                s = self.rng.choice(young)
                young.remove(s)
                self.stcmt.append(s)
        self.release = [False] * SQ_DEPTH
        for s in range(SQ_DEPTH):
            if s in self.stcmt:
                continue
            chance = 0.08 if self.cmt[s] else 0.004
            self.release[s] = self.rng.random() < chance

    def old(self, s):
        """The store has committed, commits now or leaves the queue now."""
        return self.cmt[s] or self.release[s] or s in self.stcmt


class ExecBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.records = [Record() for _ in range(LQ_DEPTH)]
        self.sq = StoreQueue(self.rng)
        self.pool = [self.rng.getrandbits(PA_W) for _ in range(8)]
        self.stats = {"writes": 0, "young_parts": 0, "aged_parts": 0, "releases": 0}

    # Stimulus

    def draw_writes(self):
        writes = []
        taken = set()
        for _ in range(2):
            if self.rng.random() < 0.5:
                writes.append(None)
                continue
            index = self.rng.randrange(LQ_DEPTH)
            while index in taken:
                index = self.rng.randrange(LQ_DEPTH)
            taken.add(index)
            write = {"lq_idx": index, "exec": self.rng.random() < 0.85,
                     "split": self.rng.random() < 0.4}
            for part in range(2):
                write[f"pa{part}"] = self.rng.choice(self.pool)
                write[f"mask{part}"] = self.rng.randrange(1, 256)
                write[f"fwd{part}"] = self.rng.random() < 0.6
                write[f"fwd_idx{part}"] = self.rng.randrange(SQ_DEPTH)
            writes.append(write)
        return writes

    def draw_releases(self, writes):
        written = {w["lq_idx"] for w in writes if w is not None}
        return [i not in written and self.records[i].exec and self.rng.random() < 0.04
                for i in range(LQ_DEPTH)]

    def drive(self, writes, releases):
        d = self.dut
        blank = {"lq_idx": 0, "exec": False, "split": False, "pa0": 0, "mask0": 0, "fwd0": False,
                 "fwd_idx0": 0, "pa1": 0, "mask1": 0, "fwd1": False, "fwd_idx1": 0}
        ports = [w or blank for w in writes]
        d.wb_valid.value = pack([w is not None for w in writes], 1)
        d.wb_lq_idx.value = pack([p["lq_idx"] for p in ports], IDX_W)
        d.wb_exec.value = pack([p["exec"] for p in ports], 1)
        d.wb_split.value = pack([p["split"] for p in ports], 1)
        for part in range(2):
            getattr(d, f"wb_pa{part}").value = pack([p[f"pa{part}"] for p in ports], PA_W)
            getattr(d, f"wb_mask{part}").value = pack([p[f"mask{part}"] for p in ports], MASK_W)
            getattr(d, f"wb_fwd{part}").value = pack([p[f"fwd{part}"] for p in ports], 1)
            getattr(d, f"wb_fwd_idx{part}").value = pack([p[f"fwd_idx{part}"] for p in ports],
                                                          SQ_IDX_W)
        sq = self.sq
        d.sq_cmt_vec.value = pack(sq.cmt, 1)
        d.sq_rob_vec.value = pack(sq.rob, ROB_W)
        d.sq_release.value = pack(sq.release, 1)
        stcmt = sq.stcmt + [0] * (2 - len(sq.stcmt))
        d.s_stcmt_valid.value = (1 << len(sq.stcmt)) - 1
        d.s_stcmt_sq_idx.value = pack(stcmt, SQ_IDX_W)
        d.lq_freed.value = pack(releases, 1)

    def drive_idle(self):
        self.drive([None, None], [False] * LQ_DEPTH)

    # Model

    def update(self, writes, releases):
        """Advance the record by one clock edge."""
        sq = self.sq

        # Age parts whose source commits or leaves
        for r in self.records:
            for part in range(2):
                if r.fwd[part] and sq.old(r.fwd_idx[part]):
                    r.fwd[part] = False
                    self.stats["aged_parts"] += 1

        # Write the loads that read data
        for w in writes:
            if w is None or not w["exec"]:
                continue
            r = self.records[w["lq_idx"]]
            r.exec = True
            r.split = w["split"]
            for part in range(2):
                r.pa[part] = w[f"pa{part}"]
                r.mask[part] = w[f"mask{part}"]
                source = w[f"fwd_idx{part}"]
                r.fwd_idx[part] = source
                r.fwd_rob[part] = sq.rob[source]
                r.fwd[part] = w[f"fwd{part}"] and not sq.old(source) and (part == 0 or r.split)
                self.stats["young_parts"] += int(r.fwd[part])
            self.stats["writes"] += 1

        # Clear released entries
        for i, release in enumerate(releases):
            if release:
                self.records[i] = Record()
                self.stats["releases"] += 1

    # Checks

    def check(self, cycle):
        d = self.dut
        got = {name: int(getattr(d, name).value) for name in (
            "exec_vec", "exec_split", "exec_pa0", "exec_mask0", "exec_pa1",
            "exec_mask1", "exec_fwd0", "exec_fwd1", "exec_fwd_rob0", "exec_fwd_rob1")}
        for i, r in enumerate(self.records):
            where = f"cycle {cycle} entry {i}"
            assert field(got["exec_vec"], i, 1) == int(r.exec), f"{where}: exec_vec differs"
            for part in range(2):
                assert field(got[f"exec_fwd{part}"], i, 1) == int(r.fwd[part]), \
                    f"{where}: exec_fwd{part} {field(got[f'exec_fwd{part}'], i, 1)}, model {r.fwd[part]}"
                if r.fwd[part]:
                    rob = field(got[f"exec_fwd_rob{part}"], i, ROB_W)
                    assert rob == r.fwd_rob[part], \
                        f"{where}: exec_fwd_rob{part} {rob}, model {r.fwd_rob[part]}"
            if not r.exec:
                continue
            assert field(got["exec_split"], i, 1) == int(r.split), f"{where}: exec_split differs"
            for part in range(2 if r.split else 1):
                assert field(got[f"exec_pa{part}"], i, PA_W) == r.pa[part], \
                    f"{where}: exec_pa{part} differs"
                assert field(got[f"exec_mask{part}"], i, MASK_W) == r.mask[part], \
                    f"{where}: exec_mask{part} differs"


@cocotb.test()
async def random_record(dut):
    """Random writebacks, store commits and releases against the record model."""
    bench = ExecBench(dut)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    # Reset with idle inputs
    bench.drive_idle()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)

    for cycle in range(CYCLES):
        if cycle % 1000 == 0:
            dut._log.info(f"cycle {cycle}: {bench.stats}")
        bench.check(cycle)

        # Drive one cycle and advance the model over its edge
        bench.sq.step()
        writes = bench.draw_writes()
        releases = bench.draw_releases(writes)
        bench.drive(writes, releases)
        bench.update(writes, releases)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    dut._log.info(f"end: {bench.stats}")
    assert bench.stats["writes"] > 1000, "too few writebacks"
    assert bench.stats["young_parts"] > 500, "too few parts forwarded from young stores"
    assert bench.stats["aged_parts"] > 200, "too few parts aged by their source"
    assert bench.stats["releases"] > 200, "too few releases"
