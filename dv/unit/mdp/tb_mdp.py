"""Memory dependence predictor unit tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
SLOTS = 4
PART_ENTRIES = 128
SETS_PER_PART = 32
ENTRIES = 8 * PART_ENTRIES
SOP_STORE, SOP_AMO, SOP_FENCE = 0, 1, 4
ALL_ONES = (1 << SQ_DEPTH) - 1
RELEASE_COOLDOWN = 2

# Flipping PC bits 1, 8 and 16 together keeps both the index and the tag
SAME_ENTRY = (1 << 1) | (1 << 8) | (1 << 16)
# Flipping PC bit 16 or 17 keeps the index and changes the tag
OTHER_TAG = 1 << 16
THIRD_TAG = 1 << 17


def pc_index(pc):
    """Index inside a partition: PC bits 7:1 XOR PC bits 14:8."""
    return ((pc >> 1) ^ (pc >> 8)) & (PART_ENTRIES - 1)


def pc_tag(pc):
    """Entry tag: PC bits 14:8 XOR bits 22:16, and bit 15 XOR bit 23 on top."""
    return ((pc >> 15 ^ pc >> 23) & 1) << 7 | (pc >> 8 ^ pc >> 16) & 127


def table_index(thread, slot, pc):
    return (thread * SLOTS + slot) * PART_ENTRIES + pc_index(pc)


class MdpModel:
    """Predictor state and timing as the specification gives them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.set_valid = [0] * ENTRIES
        self.set_id = [0] * ENTRIES
        self.alias = [0] * ENTRIES
        self.set_tag = [None] * ENTRIES
        self.alias_tag = [None] * ENTRIES
        self.shared = [0] * ENTRIES
        self.next_set = [0] * 8
        self.tags = {}            # SQ index -> (partition, set) of a live tagged store
        self.last_srch = None     # store address resolved last cycle
        self.lq_record = {}       # LQ index -> (partition, PC index, tag)
        self.sq_record = {}
        self.stage1_loads = []    # loads dispatched last cycle
        self.stage1_store = None
        self.stage2_loads = []    # loads looked up last cycle
        self.train_records = None  # records read last cycle, offered to the tables now
        self.train_stage = None    # update accepted last cycle, merged now
        self.timer = 0
        self.stats = {"all_alias": 0, "all_ssbd": 0, "all_unready": 0, "set_wait": 0,
                      "zero": 0, "dropped": 0, "trained": 0, "lost": 0, "train_busy": 0,
                      "train_in_clear": 0, "train_flushed": 0, "train_cross": 0, "clears": 0,
                      "tagged": 0, "tag_miss": 0, "shared": 0}

    def clear_now(self, interval):
        return interval != 0 and self.timer + 1 >= interval

    def outputs(self, inp):
        """Predictions, hold events and the clear pulse of this cycle."""
        # Stores resolving or released in this cycle still count, because the LQ drops them itself
        resolved = set() if self.last_srch is None else {self.last_srch}
        preds = [None, None]
        for slot, load in enumerate(self.stage2_loads):
            if load is None or load["lq"] in inp["lq_release"]:
                continue
            if load["all"]:
                mask = ALL_ONES
            elif load["set"] is not None:
                mask = 0
                for sq, tag in self.tags.items():
                    if sq not in resolved and tag == load["set"]:
                        mask |= 1 << sq
            else:
                mask = 0
            preds[slot] = (load["lq"], mask, load["tid"])
        return preds, self.clear_now(inp["interval"])

    def edge(self, inp):
        """Advance one clock edge with the inputs of the cycle that ends."""
        st = self.stats
        _, clear = self.outputs(inp)
        resolved = set(inp["sq_release"])
        if self.last_srch is not None:
            resolved.add(self.last_srch)
        self.last_srch = inp["srch"]

        # Stage 1: look up loads and stores dispatched last cycle
        next_stage2 = [None, None]
        for k, load in enumerate(self.stage1_loads):
            if load is None:
                continue
            tid = load["tid"]
            part = tid * SLOTS + inp["ctx_slot"][tid]
            index = part * PART_ENTRIES + pc_index(load["pc"])
            load["record"] = (part, pc_index(load["pc"]), pc_tag(load["pc"]))
            if load["lq"] in inp["lq_release"]:
                st["dropped"] += 1
                continue
            ssbd = inp["ssbd"] >> (4 * tid + load["priv"]) & 1
            ready = inp["ctx_ready"][tid]
            entry = {"lq": load["lq"], "tid": tid, "all": False, "set": None}
            tag = pc_tag(load["pc"])
            alias = self.alias[index] and (self.shared[index] or self.alias_tag[index] == tag)
            has_set = self.set_valid[index] and self.set_tag[index] == tag
            if (self.alias[index] and not alias) or (self.set_valid[index] and not has_set):
                st["tag_miss"] += 1
            # A valid store-set entry overrides the alias bit
            if ssbd or not ready or load["lost"] or (alias and not has_set):
                entry["all"] = True
                st["all_ssbd" if ssbd else "all_unready" if not ready else "lost" if load["lost"]
                   else "all_alias"] += 1
            elif has_set:
                entry["set"] = (part, self.set_id[index])
                st["set_wait"] += 1
            else:
                st["zero"] += 1
            next_stage2[k] = entry
        new_tag = None
        cleared_tag = None
        store = self.stage1_store
        if store is not None:
            tid = store["tid"]
            part = tid * SLOTS + inp["ctx_slot"][tid]
            index = part * PART_ENTRIES + pc_index(store["pc"])
            store["record"] = (part, pc_index(store["pc"]), pc_tag(store["pc"]))
            if (store["op"] == SOP_STORE and inp["ctx_ready"][tid] and self.set_valid[index]
                    and self.set_tag[index] == pc_tag(store["pc"]) and store["sq"] not in inp["sq_release"]):
                new_tag = (store["sq"], (part, self.set_id[index]))
            else:
                # A dispatch without a set leaves its SQ entry in no set
                cleared_tag = store["sq"]

        # Update accepted last cycle: merge against the tables of this cycle
        train_write = None
        if self.train_stage is not None:
            (lpart, lidx, ltag), (spart, sidx, stag) = self.train_stage
            load_index = lpart * PART_ENTRIES + lidx
            store_index = spart * PART_ENTRIES + sidx
            flush_part = inp["flush"]
            if flush_part == lpart:
                st["train_flushed"] += 1
            else:
                lv = self.set_valid[load_index] and self.set_tag[load_index] == ltag
                sv = self.set_valid[store_index] and self.set_tag[store_index] == stag
                ls, ss = self.set_id[load_index], self.set_id[store_index]
                if lv and sv:
                    merged = min(ls, ss)
                elif lv:
                    merged = ls
                elif sv:
                    merged = ss
                else:
                    merged = self.next_set[lpart]
                    self.next_set[lpart] = (merged + 1) % SETS_PER_PART
                # A second PC that trains a live alias bit makes it hold every PC of the index
                shared = bool(self.alias[load_index] and not clear
                              and (self.shared[load_index] or self.alias_tag[load_index] != ltag))
                train_write = (load_index, ltag, store_index, stag, merged, shared)
                st["shared"] += int(shared)
                st["trained"] += 1
                if clear:
                    st["train_in_clear"] += 1

        # Records read last cycle: take both load read ports unless an update was accepted last cycle
        take = self.train_records is not None and self.train_stage is None
        if self.train_records is not None and not take:
            st["train_busy"] += 1
        next_stage = self.train_records if take else None

        # Training presented this cycle: read the records, train one partition only
        next_train = None
        if inp["train"] is not None:
            tid, lq, sq = inp["train"]
            lrec, srec = self.lq_record.get(lq), self.sq_record.get(sq)
            if lrec is not None and srec is not None:
                if lrec[0] == srec[0] and lrec[0] // SLOTS == tid:
                    next_train = (lrec, srec)
                else:
                    st["train_cross"] += 1

        # Records written in stage 1
        for load in self.stage1_loads:
            if load is not None:
                self.lq_record[load["lq"]] = load["record"]
        if store is not None:
            self.sq_record[store["sq"]] = store["record"]

        # Tables: clear, flush, then the training update
        if clear:
            st["clears"] += 1
            self.set_valid = [0] * ENTRIES
            self.alias = [0] * ENTRIES
            self.shared = [0] * ENTRIES
        if inp["flush"] is not None:
            base = inp["flush"] * PART_ENTRIES
            for i in range(base, base + PART_ENTRIES):
                self.set_valid[i] = 0
                self.alias[i] = 0
                self.shared[i] = 0
        if train_write is not None:
            # The store's set entry is written last, so it owns a set entry that both share
            load_index, ltag, store_index, stag, merged, shared = train_write
            for i, tag in ((load_index, ltag), (store_index, stag)):
                self.set_valid[i] = 1
                self.set_id[i] = merged
                self.set_tag[i] = tag
            self.alias[load_index] = 1
            self.shared[load_index] = int(shared)
            if not shared:
                self.alias_tag[load_index] = ltag

        # Store-set tags
        for sq in resolved:
            self.tags.pop(sq, None)
        if cleared_tag is not None:
            self.tags.pop(cleared_tag, None)
        if new_tag is not None and new_tag[0] not in resolved:
            self.tags[new_tag[0]] = new_tag[1]
            st["tagged"] += 1

        # Timer
        if inp["interval"] == 0 or clear:
            self.timer = 0
        else:
            self.timer += 1

        # Pipeline
        self.stage2_loads = next_stage2
        self.stage1_loads = [
            {"lq": lq, "tid": tid, "pc": pc, "priv": inp["ctx_priv"][tid], "lost": take}
            if lq is not None else None
            for (lq, tid, pc) in inp["loads"]
        ]
        self.stage1_store = None
        if inp["store"] is not None:
            sq, tid, pc, op = inp["store"]
            self.stage1_store = {"sq": sq, "tid": tid, "pc": pc, "op": op}
        self.train_stage = next_stage
        self.train_records = next_train


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = MdpModel()
        self.cycle = 0
        self.checked = {"predictions": 0, "nonzero": 0, "holds": 0, "clears": 0, "tables": 0}
        self.lq_free = list(range(LQ_DEPTH))
        self.sq_free = list(range(SQ_DEPTH))
        self.lq_live = {}   # index -> (thread, dispatch cycle)
        self.sq_live = {}   # index -> (thread, dispatch cycle, address resolved)
        self.cooldown = []
        self.ctx_slot = [0, 0]
        self.ctx_ready = [1, 1]
        self.ctx_priv = [0, 0]
        self.ssbd = 0
        self.interval = 0
        # Knobs
        self.ld_pcs = []
        self.st_pcs = []
        self.rate = {"load": 0.6, "store": 0.4, "release": 0.08, "srch": 0.3, "train": 0.15,
                     "flush": 0.01, "ctx": 0.01, "unready": 0.02, "ssbd": 0.005, "priv": 0.01}

    def pick_pcs(self, loads, stores):
        rng = self.rng
        self.ld_pcs = [0x4000 + 2 * rng.randrange(1024) for _ in range(loads)]
        self.st_pcs = [0x8000 + 2 * rng.randrange(1024) for _ in range(stores)]

    def drive_idle(self):
        d = self.dut
        for name in ("s_disp_ld_valid", "s_disp_ld_tid", "s_disp_ld_pc", "disp_ld_lq_idx",
                     "s_disp_st_valid", "s_disp_st_tid", "s_disp_st_pc", "s_disp_st_op",
                     "disp_st_sq_idx", "pflush_valid", "pflush_tid", "pflush_slot", "srch_valid",
                     "srch_sq_idx", "sq_release", "lq_release", "train_valid", "train_tid",
                     "train_lq_idx", "train_sq_idx", "ctx_priv", "ctx_slot", "ssbd",
                     "clear_interval"):
            getattr(d, name).value = 0
        d.ctx_ready.value = 3

    async def reset(self):
        d = self.dut
        d.rst_n.value = 0
        self.drive_idle()
        for _ in range(3):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.model.reset()
        self.hold_expected = [(0, 0), (0, 0)]
        self.clear_expected = 0
        self.lq_free = list(range(LQ_DEPTH))
        self.sq_free = list(range(SQ_DEPTH))
        self.lq_live, self.sq_live, self.cooldown = {}, {}, []

    def choose_inputs(self):
        rng = self.rng
        rate = self.rate
        threads = list(range(THREADS))
        inp = {"loads": [(None, 0, 0), (None, 0, 0)], "store": None, "lq_release": set(),
               "sq_release": set(), "srch": None, "train": None, "flush": None}

        # Context, SSBD and interval controls
        for t in threads:
            if rng.random() < rate["ctx"]:
                self.ctx_slot[t] = rng.randrange(SLOTS)
            if rng.random() < rate["priv"]:
                self.ctx_priv[t] = rng.choice((0, 1, 3))
            self.ctx_ready[t] = int(rng.random() >= rate["unready"])
        if rng.random() < rate["ssbd"]:
            self.ssbd = rng.getrandbits(8) & 0xBB & rng.getrandbits(8)
        if rng.random() < rate["flush"]:
            inp["flush"] = rng.randrange(THREADS) * SLOTS + rng.randrange(SLOTS)

        # Releases and address resolutions
        for idx in list(self.lq_live):
            if rng.random() < rate["release"] / 4:
                inp["lq_release"].add(idx)
        for idx in list(self.sq_live):
            if rng.random() < rate["release"] / 4:
                inp["sq_release"].add(idx)
        candidates = [i for i, (t, c, done) in self.sq_live.items()
                      if not done and self.cycle - c >= 3 and i not in inp["sq_release"]]
        if candidates and rng.random() < rate["srch"]:
            inp["srch"] = rng.choice(candidates)

        # Training on a pair of one thread
        if rng.random() < rate["train"]:
            t = rng.choice(threads)
            loads = [i for i, (lt, c) in self.lq_live.items() if lt == t and self.cycle - c >= 2]
            stores = [i for i, (st, c, _) in self.sq_live.items() if st == t and self.cycle - c >= 2]
            if loads and stores:
                inp["train"] = (t, rng.choice(loads), rng.choice(stores))

        # Dispatches
        for k in range(2):
            if self.lq_free and rng.random() < rate["load"]:
                idx = self.lq_free.pop(rng.randrange(len(self.lq_free)))
                t = rng.choice(threads)
                inp["loads"][k] = (idx, t, rng.choice(self.ld_pcs))
        if self.sq_free and rng.random() < rate["store"]:
            idx = self.sq_free.pop(rng.randrange(len(self.sq_free)))
            t = rng.choice(threads)
            op = SOP_STORE if rng.random() < 0.9 else rng.choice((SOP_AMO, SOP_FENCE))
            # Give some stores a load PC, and some a load's index with another tag, so that loads lose
            # their store-set entries to stores and fall back on their alias bits
            pc = rng.choice(self.st_pcs + self.ld_pcs[:6] + [pc ^ OTHER_TAG for pc in self.ld_pcs[:6]])
            inp["store"] = (idx, t, pc, op)

        inp["ctx_slot"] = list(self.ctx_slot)
        inp["ctx_ready"] = list(self.ctx_ready)
        inp["ctx_priv"] = list(self.ctx_priv)
        inp["ssbd"] = self.ssbd
        inp["interval"] = self.interval
        return inp

    def drive(self, inp):
        d = self.dut
        ld_valid = ld_tid = ld_pc = ld_idx = 0
        for k, (idx, t, pc) in enumerate(inp["loads"]):
            if idx is not None:
                ld_valid |= 1 << k
                ld_tid |= t << k
                ld_pc |= pc << (64 * k)
                ld_idx |= idx << (6 * k)
        d.s_disp_ld_valid.value = ld_valid
        d.s_disp_ld_tid.value = ld_tid
        d.s_disp_ld_pc.value = ld_pc
        d.disp_ld_lq_idx.value = ld_idx
        if inp["store"] is not None:
            idx, t, pc, op = inp["store"]
            d.s_disp_st_valid.value = 1
            d.s_disp_st_tid.value = t
            d.s_disp_st_pc.value = pc
            d.s_disp_st_op.value = op
            d.disp_st_sq_idx.value = idx
        else:
            d.s_disp_st_valid.value = 0
        d.ctx_priv.value = inp["ctx_priv"][0] | inp["ctx_priv"][1] << 2
        d.ctx_slot.value = inp["ctx_slot"][0] | inp["ctx_slot"][1] << 2
        d.ctx_ready.value = inp["ctx_ready"][0] | inp["ctx_ready"][1] << 1
        d.ssbd.value = inp["ssbd"]
        d.clear_interval.value = inp["interval"]
        if inp["flush"] is not None:
            d.pflush_valid.value = 1
            d.pflush_tid.value = inp["flush"] // SLOTS
            d.pflush_slot.value = inp["flush"] % SLOTS
        else:
            d.pflush_valid.value = 0
        d.srch_valid.value = int(inp["srch"] is not None)
        d.srch_sq_idx.value = inp["srch"] or 0
        d.lq_release.value = sum(1 << i for i in inp["lq_release"])
        d.sq_release.value = sum(1 << i for i in inp["sq_release"])
        if inp["train"] is not None:
            t, lq, sq = inp["train"]
            d.train_valid.value = 1
            d.train_tid.value = t
            d.train_lq_idx.value = lq
            d.train_sq_idx.value = sq
        else:
            d.train_valid.value = 0

    def check(self, inp):
        d = self.dut
        where = f"cycle {self.cycle}"
        preds, clear = self.model.outputs(inp)
        valid = int(d.mdp_ld_valid.value)
        lq_idx = int(d.mdp_ld_lq_idx.value)
        masks = int(d.mdp_ld_wait_mask.value)
        hold = int(d.evt_hold.value)
        hold_tid = int(d.evt_hold_tid.value)
        # Event pulses are registered, so they show the previous cycle's predictions
        for k in range(2):
            expected_hold, tid = self.hold_expected[k]
            assert (hold >> k & 1) == expected_hold, f"{where}: slot {k} hold event wrong"
            if expected_hold:
                assert (hold_tid >> k & 1) == tid, f"{where}: slot {k} hold thread wrong"
                self.checked["holds"] += 1
        assert int(d.evt_clear.value) == self.clear_expected, f"{where}: clear pulse wrong"
        self.hold_expected = [(int(p is not None and p[1] != 0), p[2] if p else 0) for p in preds]
        self.clear_expected = int(clear)
        for k in range(2):
            expected = preds[k]
            got_valid = valid >> k & 1
            assert got_valid == int(expected is not None), \
                f"{where}: slot {k} valid {got_valid}, expected {expected}"
            if expected is None:
                continue
            lq, mask, _ = expected
            got_lq = (lq_idx >> (6 * k)) & 63
            got_mask = (masks >> (SQ_DEPTH * k)) & ALL_ONES
            assert got_lq == lq, f"{where}: slot {k} LQ index {got_lq}, expected {lq}"
            assert got_mask == mask, \
                f"{where}: slot {k} LQ {lq} mask {got_mask:#x}, expected {mask:#x}"
            self.checked["predictions"] += 1
            self.checked["nonzero"] += int(mask not in (0, ALL_ONES))
        self.checked["clears"] += int(clear)

    def check_tables(self):
        """Compare the valid and alias flops with the model's tables."""
        table = self.dut.u_bits
        valid = int(table.set_valid_vec.value)
        alias = int(table.alias_vec.value)
        shared = int(table.shared_vec.value)
        m = self.model
        for i in range(ENTRIES):
            assert (valid >> i & 1) == m.set_valid[i], f"cycle {self.cycle}: set valid {i} differs"
            assert (alias >> i & 1) == m.alias[i], f"cycle {self.cycle}: alias {i} differs"
            assert (shared >> i & 1) == m.shared[i], f"cycle {self.cycle}: shared {i} differs"
        self.checked["tables"] += 1

    def retire(self, inp):
        """Book-keep the queue entries after the cycle's edge."""
        for idx in inp["lq_release"]:
            self.lq_live.pop(idx, None)
            self.cooldown.append(("lq", idx, self.cycle + RELEASE_COOLDOWN))
        for idx in inp["sq_release"]:
            self.sq_live.pop(idx, None)
            self.cooldown.append(("sq", idx, self.cycle + RELEASE_COOLDOWN))
        if inp["srch"] is not None and inp["srch"] in self.sq_live:
            t, c, _ = self.sq_live[inp["srch"]]
            self.sq_live[inp["srch"]] = (t, c, True)
        for idx, t, _ in inp["loads"]:
            if idx is not None:
                self.lq_live[idx] = (t, self.cycle)
        if inp["store"] is not None:
            self.sq_live[inp["store"][0]] = (inp["store"][1], self.cycle, False)
        back = [c for c in self.cooldown if c[2] <= self.cycle]
        self.cooldown = [c for c in self.cooldown if c[2] > self.cycle]
        for kind, idx, _ in back:
            (self.lq_free if kind == "lq" else self.sq_free).append(idx)
        # Keep the queues turning over
        if len(self.lq_free) < 4:
            for idx in self.rng.sample(sorted(self.lq_live), 8):
                self.lq_live.pop(idx)
                self.lq_free.append(idx)
        if len(self.sq_free) < 4:
            for idx in self.rng.sample(sorted(self.sq_live), 8):
                self.sq_live.pop(idx)
                self.sq_free.append(idx)

    async def step(self, inp):
        """Drive one cycle, check it against the model and return the checked predictions."""
        self.drive(inp)
        await ReadOnly()
        self.check(inp)
        self.check_tables()
        preds, _ = self.model.outputs(inp)
        self.model.edge(inp)
        self.retire(inp)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        return preds

    def quiet_inputs(self):
        return {"loads": [(None, 0, 0), (None, 0, 0)], "store": None, "lq_release": set(),
                "sq_release": set(), "srch": None, "train": None, "flush": None,
                "ctx_slot": list(self.ctx_slot), "ctx_ready": list(self.ctx_ready),
                "ctx_priv": list(self.ctx_priv), "ssbd": self.ssbd, "interval": self.interval}

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step(self.choose_inputs())
            if self.cycle % 2000 == 0:
                self.dut._log.info("cycle %d: checked %s", self.cycle, self.checked)


async def start(dut, seed):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


def report(dut, name, bench):
    dut._log.info("%s: checked %s", name, bench.checked)
    dut._log.info("%s: model %s", name, bench.model.stats)


@cocotb.test()
async def train_and_predict(dut):
    """Random dispatch, resolution, release and training with colliding PCs, no clear."""
    bench = await start(dut, 21)
    bench.pick_pcs(24, 12)
    await bench.run(8000)
    report(dut, "train_and_predict", bench)
    st = bench.model.stats
    assert bench.checked["nonzero"] > 50, "too few store-set waits exercised"
    assert st["all_alias"] > 50 and st["zero"] > 200, "too few alias or free predictions"
    assert st["set_wait"] > 500 and st["lost"] > 50, "too few set waits or lost lookups"
    assert st["trained"] > 300 and st["train_cross"] > 0, "too little training exercised"


@cocotb.test()
async def clear_meets_training(dut):
    """Short clear interval with training every cycle, so updates land in clear cycles."""
    bench = await start(dut, 22)
    bench.pick_pcs(12, 6)
    bench.interval = 17
    bench.rate["train"] = 0.9
    await bench.run(3000)
    bench.interval = 0
    await bench.run(300)
    bench.interval = 5
    await bench.run(300)
    report(dut, "clear_meets_training", bench)
    st = bench.model.stats
    assert st["clears"] > 150, "too few clears"
    assert st["train_in_clear"] > 20, "no training landed in a clear cycle"


@cocotb.test()
async def flush_and_context(dut):
    """Partition flushes, unready slots, context moves and SSBD during traffic."""
    bench = await start(dut, 23)
    bench.pick_pcs(16, 8)
    bench.rate.update({"flush": 0.1, "ctx": 0.05, "unready": 0.1, "ssbd": 0.05, "priv": 0.05,
                       "train": 0.4})
    await bench.run(6000)
    report(dut, "flush_and_context", bench)
    st = bench.model.stats
    assert st["train_flushed"] > 5, "no training met a flush of its partition"
    assert st["all_ssbd"] > 50 and st["all_unready"] > 50, "too few SSBD or unready predictions"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with predictions and training in flight, then traffic from the first cycle."""
    bench = await start(dut, 24)
    bench.pick_pcs(12, 6)
    bench.rate["train"] = 0.5
    await bench.run(500)
    await bench.reset()
    await bench.run(800)
    report(dut, "reset_mid_traffic", bench)


class Directed:
    """Single dispatches and training steps on thread 0 for the directed tests."""

    def __init__(self, bench):
        self.bench = bench

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.bench.step(self.bench.quiet_inputs())

    async def store(self, sq, pc):
        inp = self.bench.quiet_inputs()
        inp["store"] = (sq, 0, pc, SOP_STORE)
        await self.bench.step(inp)

    async def load(self, lq, pc):
        """Dispatch one load and return its wait mask two cycles later."""
        inp = self.bench.quiet_inputs()
        inp["loads"][0] = (lq, 0, pc)
        await self.bench.step(inp)
        await self.idle(1)
        preds = await self.bench.step(self.bench.quiet_inputs())
        assert preds[0] is not None and preds[0][0] == lq, "no prediction two cycles after dispatch"
        return preds[0][1]

    async def train(self, lq, sq):
        inp = self.bench.quiet_inputs()
        inp["train"] = (0, lq, sq)
        await self.bench.step(inp)
        await self.idle(2)


def pc_with(index, avoid=()):
    pc = 0x6000
    while pc_index(pc) != index or pc in avoid:
        pc += 2
    return pc


@cocotb.test()
async def every_store_of_the_set(dut):
    """A trained load waits for every live store of its set, not only the youngest, and not for others."""
    bench = await start(dut, 25)
    run = Directed(bench)
    dispatch_store, dispatch_load, train = run.store, run.load, run.train

    load_a = pc_with(3)
    store_a = pc_with(9)
    store_b = pc_with(17)
    store_c = pc_with(33)
    load_b = store_a ^ SAME_ENTRY
    assert pc_index(load_b) == pc_index(store_a) and pc_tag(load_b) == pc_tag(store_a)

    # Train load A against store A, then against store B: one set holds all three PCs
    await dispatch_store(3, store_a)
    await dispatch_store(4, store_b)
    assert await dispatch_load(1, load_a) == 0, "untrained load must not wait"
    await train(1, 3)
    await train(1, 4)

    # Load A has its alias bit too, but its set entry decides: it waits for stores 10 and 11 only
    await dispatch_store(10, store_a)
    await dispatch_store(11, store_b)
    await dispatch_store(12, store_c)
    mask = await dispatch_load(5, load_a)
    assert mask == (1 << 10) | (1 << 11), f"load A mask {mask:#x}, expected stores 10 and 11"
    mask = await dispatch_load(2, load_b)
    assert mask == (1 << 10) | (1 << 11), f"load B mask {mask:#x}, expected stores 10 and 11"

    # Resolve the younger store of the set: the older one still holds the load
    inp = bench.quiet_inputs()
    inp["srch"] = 11
    await bench.step(inp)
    mask = await dispatch_load(6, load_a)
    assert mask == 1 << 10, f"load A mask {mask:#x}, expected store 10 only"

    # Release the last store of the set: nothing left to wait for
    inp = bench.quiet_inputs()
    inp["sq_release"] = {10}
    await bench.step(inp)
    assert await dispatch_load(8, load_a) == 0, "load A waits with no live store in its set"
    dut._log.info("every_store_of_the_set: checked %s", bench.checked)


@cocotb.test()
async def adversary_retraining(dut):
    """Training and flushes in other partitions never change a context's predictions."""
    if THREADS < 2:
        dut._log.info("adversary_retraining: one thread, the adversary runs in other slots of thread 0")
    bench = await start(dut, 26)
    victim_slot, adversary = 1, (1 if THREADS > 1 else 0)
    bench.ctx_slot = [victim_slot, 2]
    pc_a = 0x7000
    pc_b = pc_a + OTHER_TAG

    async def step(loads=(), store=None, train=None, flush=None):
        inp = bench.quiet_inputs()
        for k, load in enumerate(loads):
            inp["loads"][k] = load
        inp["store"] = store
        inp["train"] = train
        inp["flush"] = flush
        return await bench.step(inp)

    async def predict(lq, tid, pc):
        await step(loads=[(lq, tid, pc)])
        await step()
        preds = await step()
        return preds[0][1]

    # The victim trains load A against one store
    await step(store=(1, 0, pc_a + 0x40, SOP_STORE))
    assert await predict(1, 0, pc_a) == 0, "untrained victim load waits"
    await step(train=(0, 1, 1))
    await step()
    await step()
    assert pc_index(pc_a) == pc_index(pc_b)

    # The adversary trains every index of its partitions and flushes them
    rng = random.Random(7)
    for round_index in range(300):
        if THREADS > 1:
            bench.ctx_slot[adversary] = rng.randrange(SLOTS)
        else:
            bench.ctx_slot[0] = rng.choice([s for s in range(SLOTS) if s != victim_slot])
        lq, sq = 2 + round_index % 16, 2 + round_index % 16
        pc = pc_b + 2 * rng.randrange(PART_ENTRIES)
        await step(store=(sq, adversary, pc + 0x20, SOP_STORE))
        await step(loads=[(lq, adversary, pc)])
        await step()
        await step(train=(adversary, lq, sq))
        if rng.random() < 0.2:
            other = adversary * SLOTS + rng.randrange(SLOTS)
            if other != victim_slot:
                await step(flush=other)
    bench.ctx_slot[0] = victim_slot

    # The victim's store joins the victim's set, and its trained load waits for that store alone
    await step(store=(20, 0, pc_a + 0x40, SOP_STORE))
    await step()
    mask = await predict(20, 0, pc_a)
    assert mask == 1 << 20, f"victim's store set lost to the adversary, mask {mask:#x}"
    assert pc_index(pc_a + 0x2) != pc_index(pc_a)
    assert await predict(21, 0, pc_a + 0x2) == 0, "adversary training steered the victim"
    untouched = [pc_b + 2 * i for i in range(64) if pc_index(pc_b + 2 * i) != pc_index(pc_a)]
    for n, pc in enumerate(untouched[:8]):
        assert await predict(22 + n, 0, pc) == 0, f"victim load {pc:#x} steered by the adversary"
    report(dut, "adversary_retraining", bench)
    assert bench.model.stats["trained"] > 250, "too little adversary training"


@cocotb.test()
async def tagged_entries(dut):
    """PCs that share an index but not a tag never read each other's entries, and a load whose store-set
    entry another PC took falls back on its alias bit."""
    bench = await start(dut, 27)
    run = Directed(bench)
    load_a = pc_with(5)
    load_b = load_a + OTHER_TAG
    store_a = pc_with(12)
    store_b = store_a + OTHER_TAG
    assert pc_index(load_a) == pc_index(load_b) and pc_tag(load_a) != pc_tag(load_b)
    assert pc_index(store_a) == pc_index(store_b) and pc_tag(store_a) != pc_tag(store_b)

    # Train load A against store A: with no store of its set in flight the load waits for nothing
    await run.store(1, store_a)
    assert await run.load(1, load_a) == 0, "untrained load must not wait"
    await run.train(1, 1)
    assert await run.load(2, load_a) == 0, "trained load waits with no store of its set in flight"
    assert await run.load(3, load_b) == 0, "load of another PC read load A's entries"

    # Only store A joins the set, so load A and a PC of store A's entry wait for it alone
    await run.store(2, store_b)
    await run.store(3, store_a)
    mask = await run.load(8, load_a)
    assert mask == 1 << 3, f"load A mask {mask:#x}, expected store A's SQ entry 3 only"
    mask = await run.load(12, store_a ^ SAME_ENTRY)
    assert mask == 1 << 3, f"set mask {mask:#x}, expected store A's SQ entry 3 only"

    # A store of another PC trained at load A's index takes the set entry, and load A waits for all
    store_c = load_a ^ THIRD_TAG
    assert pc_index(store_c) == pc_index(load_a) and pc_tag(store_c) not in (pc_tag(load_a), pc_tag(load_b))
    await run.store(4, store_c)
    await run.load(6, pc_with(20))
    await run.train(6, 4)
    assert await run.load(7, load_a) == ALL_ONES, "load A without its set entry must wait on its alias bit"
    assert await run.load(10, load_b) == 0, "a store's training made load B wait"
    await run.store(5, store_c)
    mask = await run.load(9, store_c ^ SAME_ENTRY)
    assert mask == 1 << 5, f"set mask {mask:#x}, expected store C's SQ entry 5 only"

    # Train load B while load A's bit is set: the bit is shared, and every PC of the index without a set waits.
    # Load B opens a new set, so it does not wait for store A.
    await run.train(3, 2)
    await run.store(6, store_b)
    mask = await run.load(4, load_b)
    assert mask == 1 << 6, f"load B mask {mask:#x}, expected store B's SQ entry 6 only"
    assert await run.load(5, load_a) == ALL_ONES, "load A lost its alias bit to load B"
    assert await run.load(11, load_a ^ (1 << 18)) == ALL_ONES, "a shared alias bit must hold every PC"
    assert bench.model.stats["tag_miss"] >= 3, "too few tag misses exercised"
    assert bench.model.stats["shared"] == 1, "the second PC did not share the alias bit"
    dut._log.info("tagged_entries: checked %s, model %s", bench.checked, bench.model.stats)


@cocotb.test()
async def training_conflicts(dut):
    """A training read takes both load read ports, so loads dispatched then wait for every older store,
    and a violation presented in the cycle after an accepted one trains nothing."""
    bench = await start(dut, 28)
    run = Directed(bench)
    load_a, store_a = pc_with(9), pc_with(40)
    load_b, store_b = pc_with(50), pc_with(60)
    await run.store(1, store_a)
    await run.store(2, store_b)
    assert await run.load(1, load_a) == 0, "untrained load A must not wait"
    assert await run.load(2, load_b) == 0, "untrained load B must not wait"

    # Present two violations back to back; loads and a store are dispatched as the first reads the tables
    inp = bench.quiet_inputs()
    inp["train"] = (0, 1, 1)
    await bench.step(inp)
    inp = bench.quiet_inputs()
    inp["train"] = (0, 2, 2)
    inp["loads"] = [(5, 0, pc_with(70)), (6, 0, pc_with(71))]
    inp["store"] = (7, 0, store_b, SOP_STORE)
    await bench.step(inp)
    await run.idle(1)
    preds = await bench.step(bench.quiet_inputs())
    assert preds[0] == (5, ALL_ONES, 0) and preds[1] == (6, ALL_ONES, 0), \
        f"loads that lost their read ports got {preds}"
    await run.idle(2)
    assert bench.model.stats["lost"] == 2 and bench.model.stats["train_busy"] == 1

    # The first violation trained load A, the second one nothing
    await run.store(3, store_a)
    assert await run.load(3, load_a) == 1 << 3, "the first violation did not train load A"
    await run.store(4, store_b)
    assert await run.load(4, load_b) == 0, "the violation presented right after the first one trained"

    # Presented again with a free cycle between, it trains
    await run.train(2, 2)
    await run.store(8, store_b)
    assert await run.load(9, load_b) == 1 << 8, "the repeated violation did not train load B"
    dut._log.info("training_conflicts: checked %s, model %s", bench.checked, bench.model.stats)
