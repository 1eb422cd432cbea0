"""Violation search tests against a model of the search rule."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
MAX_THREADS = 2
ROB_W, IDX_W, SQ_IDX_W, PA_W, MASK_W = 8, 6, 6, 53, 8
SPAN = 110
CYCLES = int(os.environ.get("TB_CYCLES", "6000"))


def age(rob, base):
    return (rob - base) & 0xFF


def younger(rob, base):
    """rob is a younger operation than base within one thread."""
    return 0 < age(rob, base) < 0x80


def at_or_after(rob, point):
    """A flush at point removes rob."""
    return age(rob, point) < 0x80


def overlaps(pa, mask, store):
    if pa == store["pa0"] and mask & store["mask0"]:
        return True
    return store["two"] and pa == store["pa1"] and bool(mask & store["mask1"])


def pack(values, width):
    word = 0
    for n, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (n * width)
    return word


class Entry:
    def __init__(self):
        self.live = False
        self.tid = 0
        self.rob = 0
        self.order = 0
        self.clear_record()

    def clear_record(self):
        self.exec = False
        self.pa = [0, 0]
        self.mask = [0, 0]
        self.split = False
        self.fwd = [False, False]
        self.fwd_rob = [0, 0]


class ViolModel:
    """Which executed loads a resolving store must name, and the oldest of them."""

    @staticmethod
    def part_hits(entry, part, store):
        if part == 1 and not entry.split:
            return False
        if not overlaps(entry.pa[part], entry.mask[part], store):
            return False
        # A part that took its bytes from a store younger than the resolving one is correct
        return not (entry.fwd[part] and younger(entry.fwd_rob[part], store["rob"]))

    def record_hits(self, entries, store):
        hits = set()
        for i, e in enumerate(entries):
            if (e.live and e.exec and e.tid == store["tid"] and younger(e.rob, store["rob"])
                    and (self.part_hits(e, 0, store) or self.part_hits(e, 1, store))):
                hits.add(i)
        return hits

    @staticmethod
    def stage_hit(stage, store, sq_cmt, sq_rob):
        if not stage["valid"] or stage["tid"] != store["tid"]:
            return False
        if not younger(stage["rob"], store["rob"]):
            return False
        if not overlaps(stage["pa"], stage["mask"], store):
            return False
        source = stage["fwd_idx"]
        source_young = (stage["fwd"] and not sq_cmt[source] and younger(sq_rob[source], store["rob"]))
        return not source_young

    @staticmethod
    def e2_hit(stage, store):
        return (store is not None and stage["valid"] and stage["tid"] == store["tid"]
                and younger(stage["rob"], store["rob"])
                and overlaps(stage["pa"], stage["mask"], store))


class ViolBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.model = ViolModel()
        self.entries = [Entry() for _ in range(LQ_DEPTH)]
        self.next_rob = [self.rng.randrange(256) for _ in range(MAX_THREADS)]
        self.order = 0
        self.pool = [self.rng.getrandbits(PA_W) for _ in range(4)]
        self.sq_cmt = [0] * SQ_DEPTH
        self.sq_rob = [0] * SQ_DEPTH
        self.last_store = None
        self.store = None
        self.freeing = set()
        self.pending = None
        self.stats = {"stores": 0, "picks": 0,
                      "excluded": 0, "e2_retries": 0, "flushed": 0}

    # State changes between cycles

    def threads(self):
        return list(range(THREADS))

    def live(self, tid):
        return [e for e in self.entries if e.live and e.tid == tid]

    def plan_allocate(self, plan):
        """Pick an entry for the next cycle, free or shown by lq_freed now, committing the oldest
        load of the thread when its ROB span is full. A load younger than the store searched
        in this or the last cycle does not commit yet, because the store has not completed."""
        taken = {index for index, _, _, _ in plan["alloc"]}
        free = [i for i, e in enumerate(self.entries)
                if (not e.live or i in self.freeing) and i not in taken]
        if not free:
            return
        tid = self.rng.choice(self.threads())
        if plan["flush"] is not None and plan["flush"][0] == tid:
            return
        owned = sorted((i for i, e in enumerate(self.entries)
                        if e.live and e.tid == tid and i not in self.freeing and i not in plan["release"]),
                       key=lambda i: age(self.entries[i].rob, self.next_rob[tid]))
        if owned and age(self.next_rob[tid], self.entries[owned[0]].rob) >= SPAN:
            oldest = self.entries[owned[0]]
            for store in (self.store, self.last_store):
                if store is not None and store["tid"] == tid and younger(oldest.rob, store["rob"]):
                    return
            plan["release"].add(owned[0])
        plan["alloc"].append((self.rng.choice(free), tid, self.next_rob[tid], self.order))
        self.order += 1
        self.next_rob[tid] = (self.next_rob[tid] + self.rng.randrange(1, 3)) & 0xFF

    def release(self, entry):
        entry.live = False
        entry.clear_record()

    def random_part(self):
        return self.rng.choice(self.pool), self.rng.randrange(1, 256)

    def random_source(self, tid):
        """A forward source: young (uncommitted, with its ROB index) or old."""
        if self.rng.random() < 0.5:
            return False, self.rng.randrange(256)
        return True, (self.next_rob[tid] - self.rng.randrange(1, SPAN)) & 0xFF

    def execute(self, entry, part0=None):
        entry.exec = True
        entry.pa[0], entry.mask[0] = part0 if part0 else self.random_part()
        entry.split = self.rng.random() < 0.3
        entry.pa[1], entry.mask[1] = self.random_part()
        for part in range(2):
            entry.fwd[part], entry.fwd_rob[part] = self.random_source(entry.tid)
        if not entry.split:
            entry.fwd[1] = False

    def evolve_sq(self):
        for s in range(SQ_DEPTH):
            if self.rng.random() < 0.05:
                self.sq_cmt[s] = self.rng.randrange(2)
                self.sq_rob[s] = (self.next_rob[self.rng.choice(self.threads())] -
                                  self.rng.randrange(1, SPAN)) & 0xFF

    def plan(self, e3):
        """Choose the record writes, releases and allocations that take effect at the next edge,
        so that the writeback and release inputs announce them in this cycle."""
        plan = {"write": [None, None], "release": set(), "alloc": [], "flush": None}
        # Complete some of this cycle's E3 loads into the record, and park the others
        for p, stage in enumerate(e3):
            if stage["valid"]:
                done = self.rng.random() < 0.6
                plan["write"][p] = (stage["lq_idx"], done, (stage["pa"], stage["mask"]))
        # Let a free writeback port fill the record of another load
        busy = {stage["lq_idx"] for stage in e3 if stage["valid"]}
        idle = [i for i, e in enumerate(self.entries)
                if e.live and not e.exec and i not in busy and i not in self.freeing]
        for p in range(2):
            if plan["write"][p] is None and idle and self.rng.random() < 0.5:
                index = self.rng.choice(idle)
                idle.remove(index)
                plan["write"][p] = (index, True, None)
        # Flush a thread now and then from a live load on
        if self.rng.random() < 0.1:
            victims = [i for i, e in enumerate(self.entries) if e.live and i not in self.freeing]
            if victims:
                point = self.entries[self.rng.choice(victims)]
                plan["flush"] = (point.tid, point.rob)
                plan["release"] |= {i for i, e in enumerate(self.entries)
                                    if e.live and i not in self.freeing and e.tid == point.tid
                                    and at_or_after(e.rob, point.rob)}
        for _ in range(self.rng.randrange(3)):
            self.plan_allocate(plan)
        return plan

    def keep(self, plan, index, flush=True):
        """The entry is in the record of the next cycle and not removed by this cycle's flush."""
        entry = self.entries[index]
        done = any(w is not None and w[0] == index and w[1] for w in plan["write"])
        if not (entry.live and (entry.exec or done)) or index in self.freeing:
            return False
        point = plan["flush"] if flush else None
        return not (point is not None and point[0] == entry.tid and at_or_after(entry.rob, point[1]))

    def apply(self, plan):
        """Move the queue to the next cycle. The record clears an entry in the cycle after its
        release, when lq_freed shows it, and an allocation in that cycle wins."""
        for write in plan["write"]:
            if write is None:
                continue
            index, done, part0 = write
            entry = self.entries[index]
            if done and entry.live and index not in self.freeing:
                self.execute(entry, part0)
                if part0 is not None:
                    entry.split = False
                    entry.fwd[1] = False
        for index in self.freeing:
            self.release(self.entries[index])
        for index, tid, rob, order in plan["alloc"]:
            e = self.entries[index]
            e.live, e.tid, e.rob, e.order = True, tid, rob, order
            e.clear_record()
        self.freeing = set(plan["release"])

    # Stimulus

    def draw_store(self):
        if self.rng.random() < 0.4:
            return None
        tid = self.rng.choice(self.threads())
        taken = {e.rob for e in self.live(tid)}
        for _ in range(20):
            rob = (self.next_rob[tid] - self.rng.randrange(1, SPAN + 4)) & 0xFF
            if rob not in taken:
                break
        else:
            return None
        pa0, mask0 = self.random_part()
        pa1, mask1 = self.random_part()
        return {"tid": tid, "rob": rob, "sq_idx": self.rng.randrange(SQ_DEPTH), "pa0": pa0,
                "mask0": mask0, "pa1": pa1, "mask1": mask1, "two": self.rng.random() < 0.3}

    def draw_e3(self):
        stages = []
        idle = [(i, e) for i, e in enumerate(self.entries)
                if e.live and not e.exec and i not in self.freeing]
        for _ in range(2):
            if idle and self.rng.random() < 0.6:
                i, e = self.rng.choice(idle)
                pa, mask = self.random_part()
                stages.append({"valid": True, "tid": e.tid, "rob": e.rob, "lq_idx": i, "pa": pa,
                               "mask": mask, "fwd": self.rng.random() < 0.4,
                               "fwd_idx": self.rng.randrange(SQ_DEPTH)})
            else:
                stages.append({"valid": False, "tid": 0, "rob": 0, "lq_idx": 0, "pa": 0, "mask": 0,
                                "fwd": False, "fwd_idx": 0})
        return stages

    def draw_e2(self):
        stages = []
        for _ in range(2):
            tid = self.rng.choice(self.threads())
            pa, mask = self.random_part()
            stages.append({"valid": self.rng.random() < 0.6, "tid": tid,
                           "rob": (self.next_rob[tid] - self.rng.randrange(SPAN)) & 0xFF,
                           "pa": pa, "mask": mask})
        return stages

    def drive(self, store, e2, e3, plan):
        d = self.dut
        d.srch_valid.value = int(store is not None)
        s = store or {"tid": 0, "rob": 0, "sq_idx": 0, "pa0": 0, "mask0": 0, "pa1": 0,
                      "mask1": 0, "two": False}
        d.srch_tid.value = s["tid"]
        d.srch_rob.value = s["rob"]
        d.srch_sq_idx.value = s["sq_idx"]
        d.srch_pa0.value = s["pa0"]
        d.srch_mask0.value = s["mask0"]
        d.srch_pa1.value = s["pa1"]
        d.srch_mask1.value = s["mask1"]
        d.srch_two_words.value = int(s["two"])

        es = self.entries
        d.tid_vec.value = pack([e.tid for e in es], 1)
        d.rob_vec.value = pack([e.rob for e in es], ROB_W)
        older = 0
        for i, e in enumerate(es):
            for j, other in enumerate(es):
                if other.live and e.live and other.order < e.order:
                    older |= 1 << (i * LQ_DEPTH + j)
        d.older_vec.value = older
        d.exec_vec.value = pack([e.live and e.exec for e in es], 1)
        d.exec_pa0.value = pack([e.pa[0] for e in es], PA_W)
        d.exec_mask0.value = pack([e.mask[0] for e in es], MASK_W)
        d.exec_pa1.value = pack([e.pa[1] for e in es], PA_W)
        d.exec_mask1.value = pack([e.mask[1] for e in es], MASK_W)
        d.exec_split.value = pack([e.split for e in es], 1)
        d.exec_fwd0.value = pack([e.fwd[0] for e in es], 1)
        d.exec_fwd_rob0.value = pack([e.fwd_rob[0] for e in es], ROB_W)
        d.exec_fwd1.value = pack([e.fwd[1] for e in es], 1)
        d.exec_fwd_rob1.value = pack([e.fwd_rob[1] for e in es], ROB_W)

        d.stg_e2_valid.value = pack([x["valid"] for x in e2], 1)
        d.stg_e2_tid.value = pack([x["tid"] for x in e2], 1)
        d.stg_e2_rob.value = pack([x["rob"] for x in e2], ROB_W)
        d.stg_e2_pa.value = pack([x["pa"] for x in e2], PA_W)
        d.stg_e2_mask.value = pack([x["mask"] for x in e2], MASK_W)
        d.stg_e3_valid.value = pack([x["valid"] for x in e3], 1)
        d.stg_e3_tid.value = pack([x["tid"] for x in e3], 1)
        d.stg_e3_rob.value = pack([x["rob"] for x in e3], ROB_W)
        d.stg_e3_lq_idx.value = pack([x["lq_idx"] for x in e3], IDX_W)
        d.stg_e3_pa.value = pack([x["pa"] for x in e3], PA_W)
        d.stg_e3_mask.value = pack([x["mask"] for x in e3], MASK_W)
        d.stg_e3_fwd.value = pack([x["fwd"] for x in e3], 1)
        d.stg_e3_fwd_idx.value = pack([x["fwd_idx"] for x in e3], SQ_IDX_W)
        d.sq_cmt_vec.value = pack(self.sq_cmt, 1)
        d.sq_rob_vec.value = pack(self.sq_rob, ROB_W)

        writes = plan["write"]
        d.wb_valid.value = pack([w is not None for w in writes], 1)
        d.wb_exec.value = pack([w is not None and w[1] for w in writes], 1)
        d.wb_lq_idx.value = pack([w[0] if w is not None else 0 for w in writes], IDX_W)
        d.lq_freed.value = pack([i in self.freeing for i in range(LQ_DEPTH)], 1)
        flush = plan["flush"]
        d.s_flush_valid.value = 0 if flush is None else 1 << flush[0]
        d.s_flush_rob.value = 0 if flush is None else flush[1] << (flush[0] * ROB_W)

    # Checks

    def check_retry(self, want):
        """The retry of an E2 load meeting a store in this or the previous cycle shows one cycle
        later, when the load is in E3."""
        got = int(self.dut.e3_retry.value)
        for p in range(2):
            assert ((got >> p) & 1) == int(want[p]), f"pipe {p}: e3_retry {(got >> p) & 1}, model {want[p]}"
            self.stats["e2_retries"] += int(want[p])

    def retry_due(self, store, e2):
        return [self.model.e2_hit(e2[p], store) or self.model.e2_hit(e2[p], self.last_store)
                for p in range(2)]

    def check_pick(self):
        d = self.dut
        valid = int(d.viol_cand_valid.value)
        robs = int(d.viol_cand_rob.value)
        want = None
        if self.pending is not None:
            store, violators = self.pending
            if violators:
                want = min(violators, key=lambda i: age(violators[i], store["rob"]))
        for tid in range(MAX_THREADS):
            expect = want is not None and tid == self.pending[0]["tid"]
            assert ((valid >> tid) & 1) == int(expect), \
                f"thread {tid}: candidate valid {(valid >> tid) & 1}, model {expect}"
            if expect:
                rob = (robs >> (tid * ROB_W)) & 0xFF
                assert rob == violators[want], f"thread {tid}: candidate ROB {rob}, model {violators[want]}"
        assert int(d.train_valid.value) == int(want is not None), "train_valid differs"
        if want is not None:
            store = self.pending[0]
            assert int(d.train_lq_idx.value) == want, \
                f"train_lq_idx {int(d.train_lq_idx.value)}, model {want}"
            assert int(d.train_sq_idx.value) == store["sq_idx"], "train_sq_idx differs"
            assert int(d.train_tid.value) == store["tid"], "train_tid differs"
            self.stats["picks"] += 1


async def start(dut):
    bench = ViolBench(dut)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench.drive(None, bench.draw_e2(), [{"valid": False, "tid": 0, "rob": 0, "lq_idx": 0,
                                         "pa": 0, "mask": 0, "fwd": False, "fwd_idx": 0}] * 2,
                {"write": [None, None], "release": set(), "alloc": [], "flush": None})
    dut.stg_e2_valid.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    return bench


@cocotb.test()
async def random_search(dut):
    """Random stores against a changing queue, with loads in the record, E3 and E2."""
    bench = await start(dut)
    retry_want = [False, False]
    for cycle in range(CYCLES):
        # Spread the addresses in the second half, so that most stores find no violator
        if cycle == CYCLES // 2:
            dut._log.info(f"cycle {cycle}: {bench.stats}, spreading addresses")
            bench.pool = [bench.rng.getrandbits(PA_W) for _ in range(48)]
        bench.evolve_sq()
        store = bench.draw_store()
        bench.store = store
        e2 = bench.draw_e2()
        e3 = bench.draw_e3()
        plan = bench.plan(e3)
        bench.drive(store, e2, e3, plan)
        await ReadOnly()
        bench.check_pick()
        bench.check_retry(retry_want)
        retry_want = bench.retry_due(store, e2)

        # Work out what this store must catch at S3
        if store is not None:
            bench.stats["stores"] += 1
            hits = bench.model.record_hits(bench.entries, store)
            stage_hits = {s["lq_idx"] for s in e3
                          if bench.model.stage_hit(s, store, bench.sq_cmt, bench.sq_rob)}
            bench.stats["excluded"] += sum(
                1 for e in bench.entries
                if e.live and e.exec and e.tid == store["tid"] and younger(e.rob, store["rob"])
                and e.fwd[0] and younger(e.fwd_rob[0], store["rob"])
                and overlaps(e.pa[0], e.mask[0], store))
            bench.pending = (store, {i: bench.entries[i].rob for i in hits | stage_hits if bench.keep(plan, i)})
            bench.stats["flushed"] += sum(1 for i in hits | stage_hits if bench.keep(plan, i, flush=False)
                                          and not bench.keep(plan, i))
        else:
            bench.pending = None
        bench.last_store = store
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.apply(plan)
    dut._log.info(f"end: {bench.stats}")
    assert bench.stats["picks"] > 100, "too few violations picked"
    assert bench.stats["excluded"] > 20, "too few loads excluded by their forward source"
    assert bench.stats["e2_retries"] > 50, "too few E2 retries"
    assert bench.stats["flushed"] > 20, "too few hits removed by a flush in their search cycle"
