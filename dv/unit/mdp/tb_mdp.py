"""Memory dependence predictor unit tests."""

import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv/models"))

from tky_mdp_model import WAIT_ALL, WAIT_SET, MdpConfig, MdpModel, Prediction  # noqa: E402

THREADS = int(os.environ.get("TB_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TB_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TB_SQ_DEPTH", "48"))
SLOTS = 4
PART_ENTRIES = 128
SETS_PER_PART = 32
ENTRIES = 8 * PART_ENTRIES
SOP_STORE, SOP_AMO, SOP_FENCE = 0, 1, 4
PARK_MISS, PARK_FWD_DATA, PARK_PARTIAL = 6, 8, 9
ALL_ONES = (1 << SQ_DEPTH) - 1
RELEASE_COOLDOWN = 2
# An LQ entry shows in lq_freed in the cycle after its release, and may be allocated again in that cycle
LQ_RELEASE_COOLDOWN = 0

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


def rtl_defines():
    text = (REPO / "rtl/tky_lsu_defs.vh").read_text()
    return {m.group(1): int(m.group(2)) for m in re.finditer(r"`define TKY_MDP_(\w+)\s+(\d+)\s*$", text, re.M)}


def rtl_config():
    """The rule's widths, steps and counts as the RTL defines them, so that the model runs the same rule."""
    value = rtl_defines()
    config = MdpConfig(distance_bits=value["DIST_W"], confidence_bits=value["CONF_W"],
                       confidence_step=value["CONF_DOWN"], threshold=value["CONF_WAIT"],
                       sticky_count=value["STICKY"], sequence_bits=value["SEQ_W"], sticky_freeze=True,
                       freeze_once=True)
    assert value["CONF_UP"] >= config.confidence_top, "the rule raises the confidence to the top"
    return config


CONFIG = rtl_config()
# The lookup record of an LQ entry that no load has reached yet
UNTRAINED = Prediction(WAIT_ALL, partition=0, index=0, tag=0, trained=False)
VIOL_W = rtl_defines()["VIOL_W"]


class CycleModel:
    """The RTL's pipeline timing around the predictor rule model."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.rule = MdpModel(CONFIG, threads=THREADS)
        self.rule.set_clear_interval(0)
        self.tags = {}            # SQ index -> StoreTag of a live store of a set
        self.members = {}         # SQ index -> StoreTag of the last store written there, or None
        self.last_srch = None     # store address resolved last cycle
        self.lq_record = {}       # LQ index -> (thread, slot, PC)
        self.lq_lookup = {}       # LQ index -> prediction at lookup, recorded in stage 2, for the epoch
        self.stage2_lookups = []  # (LQ index, prediction) of the loads looked up last cycle
        self.sq_record = {}
        self.stage1_loads = []    # loads dispatched last cycle
        self.stage1_store = None
        self.stage2_loads = []    # loads looked up last cycle
        self.stage3_loads = []    # predictions delivered last cycle
        self.waits = {}           # LQ index -> (held, prediction)
        self.learn1 = [None, None]
        self.learn2 = [None, None]
        self.learn3 = [None, None]
        self.train_records = None  # records read last cycle, offered to the tables now
        self.train_stage = None    # update accepted last cycle, merged now
        self.raise_lower = 0      # cycles in which a raise and a lowering met on one entry
        self.stats = {"all_alias": 0, "all_ssbd": 0, "all_unready": 0, "set_wait": 0,
                      "zero": 0, "dropped": 0, "trained": 0, "lost": 0, "train_busy": 0,
                      "train_in_clear": 0, "train_flushed": 0, "train_cross": 0, "clears": 0,
                      "tagged": 0, "tag_miss": 0, "held": 0, "learned": 0, "lowered": 0,
                      "outcomes": 0, "sticky": 0, "confident_none": 0}

    def clear_now(self, interval):
        return interval != 0 and self.rule.timer + 1 >= interval

    def mask_of(self, load, resolved):
        if load["all"]:
            return ALL_ONES
        pred = load["pred"]
        if pred is None or pred.kind != WAIT_SET:
            return 0
        mask = 0
        for sq, tag in self.tags.items():
            if sq not in resolved and pred.waits_for(tag):
                mask |= 1 << sq
        return mask

    def outputs(self, inp):
        """Predictions, hold events and the clear pulse of this cycle."""
        # Stores resolving or released in this cycle still count, because the LQ drops them itself
        resolved = set() if self.last_srch is None else {self.last_srch}
        preds = [None, None]
        for slot, load in enumerate(self.stage2_loads):
            if load is None:
                continue
            preds[slot] = (load["lq"], self.mask_of(load, resolved), load["tid"],
                           load["lq"] not in inp["lq_freed"])
        return preds, self.clear_now(inp["interval"])

    def lookup_load(self, load, inp):
        """Stage 1 of a load: the rule's prediction, or a wait for every store."""
        st = self.stats
        tid = load["tid"]
        slot = inp["ctx_slot"][tid]
        pc = load["pc"]
        load["record"] = (tid, slot, pc)
        ssbd = inp["ssbd"] >> (4 * tid + load["priv"]) & 1
        ready = inp["ctx_ready"][tid]
        entry = {"lq": load["lq"], "tid": tid, "all": False, "pred": None}
        state = self.rule.entry_state(tid, pc, slot)
        index = self.rule.entry(self.rule.partition(tid, slot), pc)
        if (self.rule.alias[index] and not state["alias"]) or (self.rule.set_valid[index] and not state["valid"]):
            st["tag_miss"] += 1
        if ssbd or not ready or load["lost"]:
            entry["all"] = True
            st["all_ssbd" if ssbd else "all_unready" if not ready else "lost"] += 1
            # A conservative lookup still records whether the load found its own set entry
            load["lookup"] = Prediction(WAIT_ALL, partition=self.rule.partition(tid, slot), index=index,
                                        tag=pc_tag(pc), trained=state["valid"] and not load["lost"],
                                        epoch=self.rule.epoch[index])
            return entry
        pred = self.rule.load_dispatch(tid, pc, slot)
        load["lookup"] = pred
        entry["pred"] = pred
        if pred.kind == WAIT_ALL:
            entry["all"] = True
            st["all_alias"] += 1
        elif pred.kind == WAIT_SET:
            st["set_wait"] += 1
        else:
            st["zero"] += 1
            st["confident_none"] += int(state["valid"])
        return entry

    def edge(self, inp):
        """Advance one clock edge with the inputs of the cycle that ends."""
        st = self.stats
        preds, clear = self.outputs(inp)
        resolved = set(inp["sq_release"])
        if self.last_srch is not None:
            resolved.add(self.last_srch)
        self.last_srch = inp["srch"]

        # Learning stage 2: read the load's record and the SQ entry of the store it met
        next_learn2 = [None, None]
        for k, event in enumerate(self.learn1):
            if event is None:
                continue
            held, pred = self.waits.get(event["lq"], (False, None))
            store = self.members.get(event["sq"]) if event["store"] else None
            next_learn2[k] = {"held": held, "pred": pred, "store": store}

        # Learning stage 3: a held load met an awaited store of its set, or did not
        next_learn3 = [None, None]
        for k, event in enumerate(self.learn2):
            if event is None or not event["held"]:
                continue
            pred, store = event["pred"], event["store"]
            met = store is not None and pred.waits_for(store)
            next_learn3[k] = ("record" if met else "lower", pred, store)

        # Stage 1: look up loads and stores dispatched last cycle. A store older than a load of
        # the same cycle steps its set's count before that load reads it.
        next_stage2 = [None, None]
        store = self.stage1_store
        store_tag = None
        new_tag = None
        cleared_tag = None
        order = [k for k, load in enumerate(self.stage1_loads) if load is not None and not load["after_store"]]
        for k in order:
            next_stage2[k] = self.lookup_load(self.stage1_loads[k], inp)
        if store is not None:
            tid = store["tid"]
            slot = inp["ctx_slot"][tid]
            store["record"] = (tid, slot, store["pc"])
            if store["op"] == SOP_STORE and inp["ctx_ready"][tid]:
                store_tag = self.rule.store_dispatch(tid, store["pc"], slot)
            if store["sq"] not in inp["sq_release"]:
                self.members[store["sq"]] = store_tag
                if store_tag is not None:
                    new_tag = (store["sq"], store_tag)
                else:
                    # A dispatch without a set leaves its SQ entry in no set
                    cleared_tag = store["sq"]
        for k, load in enumerate(self.stage1_loads):
            if load is not None and load["after_store"]:
                next_stage2[k] = self.lookup_load(load, inp)
        for k, load in enumerate(self.stage1_loads):
            if load is not None and load["lq"] in inp["lq_freed"]:
                st["dropped"] += 1
                next_stage2[k] = None

        # Predictions delivered now, recorded for the learning
        next_stage3 = []
        for slot, load in enumerate(self.stage2_loads):
            if load is None or preds[slot] is None or not preds[slot][3]:
                continue
            held = (not load["all"] and load["pred"] is not None and load["pred"].kind == WAIT_SET
                    and preds[slot][1] != 0)
            st["held"] += int(held)
            next_stage3.append((load["lq"], held, load["pred"]))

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
                if lrec[:2] == srec[:2] and lrec[0] == tid:
                    next_train = (lrec, srec, self.lq_lookup.get(lq, UNTRAINED))
                else:
                    st["train_cross"] += 1

        # Records written in stage 1, and the lookups of last cycle's loads in stage 2
        for lq, lookup in self.stage2_lookups:
            self.lq_lookup[lq] = lookup
        self.stage2_lookups = []
        for load in self.stage1_loads:
            if load is not None:
                self.lq_record[load["lq"]] = load["record"]
                self.stage2_lookups.append((load["lq"], load["lookup"]))
        if store is not None:
            self.sq_record[store["sq"]] = store["record"]

        # Tables: clear and flush, then distance records, the training update and the lowerings,
        # so that a raise wins over a lowering of the same entry
        self.rule.set_clear_interval(inp["interval"])
        if self.rule.tick():
            st["clears"] += 1
        if inp["flush"] is not None:
            self.rule.flush(inp["flush"] // SLOTS, inp["flush"] % SLOTS)
        for op in self.learn3:
            if op is not None and op[0] == "record":
                st["learned"] += int(self.rule.load_overlapped(op[1], op[2]))
        if self.train_stage is not None:
            (tid, slot, load_pc), (_, _, store_pc), lookup = self.train_stage
            if inp["flush"] == tid * SLOTS + slot:
                st["train_flushed"] += 1
            else:
                sticky = self.rule.stats["sticky"]
                self.rule.violation(tid, load_pc, store_pc, slot, prediction=lookup)
                st["sticky"] += self.rule.stats["sticky"] - sticky
                st["trained"] += 1
                st["train_in_clear"] += int(clear)
        for op in self.learn3:
            if op is not None and op[0] == "lower":
                raised = op[1].index in self.rule.raised
                self.raise_lower += int(raised)
                st["lowered"] += int(self.rule.load_resolved_clear(op[1]))

        # Store-set tags
        for sq in resolved:
            self.tags.pop(sq, None)
        if cleared_tag is not None:
            self.tags.pop(cleared_tag, None)
        if new_tag is not None and new_tag[0] not in resolved:
            self.tags[new_tag[0]] = new_tag[1]
            st["tagged"] += 1

        # Held marks: a load's first outcome drops it, a delivered prediction sets it unless lq_freed shows
        # that its entry was released in the delivery cycle
        for event in self.learn1:
            if event is not None and event["lq"] in self.waits:
                self.waits[event["lq"]] = (False, self.waits[event["lq"]][1])
        for lq, held, pred in self.stage3_loads:
            if lq not in inp["lq_freed"]:
                self.waits[lq] = (held, pred)

        # Learning stage 1: an executed load, or a load parked on a store it overlaps
        next_learn1 = [None, None]
        for k, wb in enumerate(inp["wb"]):
            if wb is None:
                continue
            overlap = wb["park"] in (PARK_PARTIAL, PARK_FWD_DATA)
            if not (wb["exec"] or overlap):
                continue
            st["outcomes"] += 1
            sq = wb["wait"] if overlap else wb["idx0"] if wb["fwd0"] else wb["idx1"]
            next_learn1[k] = {"lq": wb["lq"], "store": overlap or wb["fwd0"] or wb["fwd1"], "sq": sq}

        # Pipeline
        self.learn3 = next_learn3
        self.learn2 = next_learn2
        self.learn1 = next_learn1
        self.stage3_loads = next_stage3
        self.stage2_loads = next_stage2
        self.stage1_loads = [
            {"lq": lq, "tid": tid, "pc": pc, "priv": inp["ctx_priv"][tid], "lost": take,
             "after_store": inp["store"] is not None and inp["store"][1] == tid
             and (inp["store"][4] - rob) % 256 >= 128}
            if lq is not None else None
            for (lq, tid, pc, rob) in inp["loads"]
        ]
        self.stage1_store = None
        if inp["store"] is not None:
            sq, tid, pc, op, _ = inp["store"]
            self.stage1_store = {"sq": sq, "tid": tid, "pc": pc, "op": op}
        self.train_stage = next_stage
        self.train_records = next_train


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CycleModel()
        self.cycle = 0
        self.checked = {"predictions": 0, "nonzero": 0, "holds": 0, "clears": 0, "tables": 0}
        self.lq_free = list(range(LQ_DEPTH))
        self.sq_free = list(range(SQ_DEPTH))
        self.lq_live = {}   # index -> (thread, dispatch cycle)
        self.sq_live = {}   # index -> (thread, dispatch cycle, address resolved)
        self.cooldown = []
        self.rob = [0, 0]
        self.ctx_slot = [0, 0]
        self.ctx_ready = [1, 1]
        self.ctx_priv = [0, 0]
        self.ssbd = 0
        self.interval = 0
        # Knobs
        self.ld_pcs = []
        self.st_pcs = []
        self.rate = {"load": 0.6, "store": 0.4, "release": 0.08, "srch": 0.3, "train": 0.15,
                     "flush": 0.01, "ctx": 0.01, "unready": 0.02, "ssbd": 0.005, "priv": 0.01,
                     "wb": 0.3}

    def pick_pcs(self, loads, stores):
        rng = self.rng
        self.ld_pcs = [0x4000 + 2 * rng.randrange(1024) for _ in range(loads)]
        self.st_pcs = [0x8000 + 2 * rng.randrange(1024) for _ in range(stores)]

    def drive_idle(self):
        d = self.dut
        for name in ("s_disp_ld_valid", "s_disp_ld_tid", "s_disp_ld_pc", "disp_ld_lq_idx",
                     "s_disp_st_valid", "s_disp_st_tid", "s_disp_st_pc", "s_disp_st_op",
                     "disp_st_sq_idx", "pflush_valid", "pflush_tid", "pflush_slot", "srch_valid",
                     "srch_sq_idx", "sq_release", "lq_freed", "train_valid", "train_tid",
                     "train_lq_idx", "train_sq_idx", "ctx_priv", "ctx_slot", "ssbd",
                     "clear_interval", "s_disp_ld_rob", "s_disp_st_rob", "wb_valid", "wb_lq_idx",
                     "wb_exec", "wb_park", "wb_cause", "wb_wait", "wb_fwd0", "wb_fwd_idx0",
                     "wb_fwd1", "wb_fwd_idx1"):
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
        self.freed = set()
        self.hold_stage = [(0, 0, 0), (0, 0, 0)]
        self.hold_expected = [(0, 0), (0, 0)]
        self.lq_free = list(range(LQ_DEPTH))
        self.sq_free = list(range(SQ_DEPTH))
        self.lq_live, self.sq_live, self.cooldown = {}, {}, []

    def choose_inputs(self):
        rng = self.rng
        rate = self.rate
        threads = list(range(THREADS))
        inp = {"loads": [(None, 0, 0, 0), (None, 0, 0, 0)], "store": None, "lq_release": set(),
               "sq_release": set(), "srch": None, "train": None, "flush": None, "wb": [None, None]}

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

        # Load pipe outcomes of loads in flight: executed, forwarded, or parked on a store
        picked = set()
        for k in range(2):
            loads = [i for i, (lt, c) in self.lq_live.items() if self.cycle - c >= 4 and i not in picked]
            if not loads or rng.random() >= rate["wb"]:
                continue
            lq = rng.choice(loads)
            picked.add(lq)
            tid = self.lq_live[lq][0]
            stores = [i for i, (st, c, _) in self.sq_live.items() if st == tid and c < self.lq_live[lq][1]]
            sq = rng.choice(stores) if stores else rng.randrange(SQ_DEPTH)
            # Aim half of the outcomes at a store of the set that the load was held for
            held, pred = self.model.waits.get(lq, (False, None))
            own = [i for i, tag in self.model.members.items()
                   if held and tag is not None and pred.waits_for(tag)]
            if own and rng.random() < 0.5:
                sq = rng.choice(own)
            other = rng.randrange(SQ_DEPTH)
            kind = rng.random()
            wb = {"lq": lq, "exec": 0, "park": 0, "wait": other, "fwd0": 0, "idx0": other, "fwd1": 0,
                  "idx1": other}
            if kind < 0.35:
                wb["exec"] = 1
            elif kind < 0.6:
                wb.update(exec=1, fwd0=1, idx0=sq)
            elif kind < 0.7:
                wb.update(exec=1, fwd1=1, idx1=sq)
            elif kind < 0.9:
                wb.update(park=rng.choice((PARK_PARTIAL, PARK_FWD_DATA)), wait=sq)
            else:
                wb["park"] = PARK_MISS
            inp["wb"][k] = wb

        # Dispatches, with the store slot between or around the loads in program order
        store_first = rng.random() < 0.5
        for k in range(2):
            if self.lq_free and rng.random() < rate["load"]:
                idx = self.lq_free.pop(rng.randrange(len(self.lq_free)))
                t = rng.choice(threads)
                inp["loads"][k] = (idx, t, rng.choice(self.ld_pcs), 0)
        if self.sq_free and rng.random() < rate["store"]:
            idx = self.sq_free.pop(rng.randrange(len(self.sq_free)))
            t = rng.choice(threads)
            op = SOP_STORE if rng.random() < 0.9 else rng.choice((SOP_AMO, SOP_FENCE))
            # Give some stores a load PC, and some a load's index with another tag, so that loads lose
            # their store-set entries to stores and fall back on their alias bits
            pc = rng.choice(self.st_pcs + self.ld_pcs[:6] + 2 * [pc ^ OTHER_TAG for pc in self.ld_pcs[:6]])
            inp["store"] = (idx, t, pc, op, 0)
        inp["store_first"] = store_first

        inp["ctx_slot"] = list(self.ctx_slot)
        inp["ctx_ready"] = list(self.ctx_ready)
        inp["ctx_priv"] = list(self.ctx_priv)
        inp["ssbd"] = self.ssbd
        inp["interval"] = self.interval
        return inp

    def number(self, inp, store_first):
        """Give the cycle's dispatches ROB indices in program order: load 0, load 1, and the store first
        or last."""
        def take(t):
            rob = self.rob[t]
            self.rob[t] = (rob + 1) % 256
            return rob

        inp["numbered"] = True
        store = inp["store"]
        if store is not None and store_first:
            inp["store"] = store[:4] + (take(store[1]),)
        for k, load in enumerate(inp["loads"]):
            if load[0] is not None:
                inp["loads"][k] = load[:3] + (take(load[1]),)
        if store is not None and not store_first:
            inp["store"] = store[:4] + (take(store[1]),)

    def drive(self, inp):
        d = self.dut
        ld_valid = ld_tid = ld_pc = ld_idx = ld_rob = 0
        for k, (idx, t, pc, rob) in enumerate(inp["loads"]):
            if idx is not None:
                ld_valid |= 1 << k
                ld_tid |= t << k
                ld_pc |= pc << (64 * k)
                ld_idx |= idx << (6 * k)
                ld_rob |= rob << (8 * k)
        d.s_disp_ld_valid.value = ld_valid
        d.s_disp_ld_tid.value = ld_tid
        d.s_disp_ld_pc.value = ld_pc
        d.disp_ld_lq_idx.value = ld_idx
        d.s_disp_ld_rob.value = ld_rob
        if inp["store"] is not None:
            idx, t, pc, op, rob = inp["store"]
            d.s_disp_st_valid.value = 1
            d.s_disp_st_tid.value = t
            d.s_disp_st_pc.value = pc
            d.s_disp_st_op.value = op
            d.s_disp_st_rob.value = rob
            d.disp_st_sq_idx.value = idx
        else:
            d.s_disp_st_valid.value = 0
        fields = {name: 0 for name in ("valid", "lq_idx", "exec", "park", "cause", "wait", "fwd0", "fwd_idx0",
                                        "fwd1", "fwd_idx1")}
        for k, wb in enumerate(inp["wb"]):
            if wb is None:
                continue
            fields["valid"] |= 1 << k
            fields["lq_idx"] |= wb["lq"] << (6 * k)
            fields["exec"] |= wb["exec"] << k
            fields["park"] |= int(wb["park"] != 0) << k
            fields["cause"] |= wb["park"] << (4 * k)
            fields["wait"] |= wb["wait"] << (6 * k)
            fields["fwd0"] |= wb["fwd0"] << k
            fields["fwd_idx0"] |= wb["idx0"] << (6 * k)
            fields["fwd1"] |= wb["fwd1"] << k
            fields["fwd_idx1"] |= wb["idx1"] << (6 * k)
        for name, value in fields.items():
            getattr(d, "wb_" + name).value = value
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
        d.lq_freed.value = sum(1 << i for i in inp["lq_freed"])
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
        # Hold pulses show the predictions of two cycles before, and lq_freed of the cycle between drops them
        for k in range(2):
            expected_hold, tid = self.hold_expected[k]
            assert (hold >> k & 1) == expected_hold, f"{where}: slot {k} hold event wrong"
            if expected_hold:
                assert (hold_tid >> k & 1) == tid, f"{where}: slot {k} hold thread wrong"
                self.checked["holds"] += 1
        # Every copy of the clear timer clears in the model's clear cycle
        timers = {"lookup": d.u_lookup.clear_now, "training": d.u_train.clear_now,
                  "bits": d.u_bits.clear, "fields": d.u_conf.clear}
        for name, timer in timers.items():
            assert int(timer.value) == int(clear), f"{where}: clear of the {name} timer wrong"
        self.hold_expected = [(hold and lq not in inp["lq_freed"], tid) for hold, tid, lq in self.hold_stage]
        self.hold_stage = [(int(p is not None and p[3] and p[1] != 0), p[2] if p else 0, p[0] if p else 0)
                           for p in preds]
        for k in range(2):
            expected = preds[k]
            got_valid = valid >> k & 1
            assert got_valid == int(expected is not None), \
                f"{where}: slot {k} valid {got_valid}, expected {expected}"
            if expected is None:
                continue
            lq, mask, _, _ = expected
            got_lq = (lq_idx >> (6 * k)) & 63
            got_mask = (masks >> (SQ_DEPTH * k)) & ALL_ONES
            assert got_lq == lq, f"{where}: slot {k} LQ index {got_lq}, expected {lq}"
            if got_mask != mask:
                load = self.model.stage2_loads[k]
                diff = got_mask ^ mask
                tags = {sq: tag for sq, tag in self.model.tags.items() if diff >> sq & 1}
                lookup = self.dut.u_lookup
                self.dut._log.error("%s: prediction %s, model tags %s, RTL count %s distance %s", where,
                                    load["pred"], tags, lookup.ld2_count_reg.value, lookup.ld2_dist_reg.value)
            assert got_mask == mask, \
                f"{where}: slot {k} LQ {lq} mask {got_mask:#x}, expected {mask:#x}"
            self.checked["predictions"] += 1
            self.checked["nonzero"] += int(mask not in (0, ALL_ONES))
        self.checked["clears"] += int(clear)

    def check_tables(self):
        """Compare the valid, alias, violation, distance and confidence flops with the rule model."""
        bits = self.dut.u_bits
        fields = self.dut.u_conf
        valid = int(bits.set_valid_vec.value)
        alias = int(bits.alias_vec.value)
        epoch = int(bits.epoch_vec.value)
        viol = int(bits.viol_vec.value)
        distance = int(fields.dist_vec.value)
        confidence = int(fields.conf_vec.value)
        frozen = int(fields.frozen_vec.value)
        m = self.model.rule
        viol_w = VIOL_W
        where = f"cycle {self.cycle}"
        for i in range(ENTRIES):
            assert (valid >> i & 1) == m.set_valid[i], f"{where}: set valid {i} differs"
            assert (alias >> i & 1) == m.alias[i], f"{where}: alias {i} differs"
            assert (epoch >> i & 1) == m.epoch[i], f"{where}: epoch {i} differs"
            assert (viol >> (viol_w * i) & ((1 << viol_w) - 1)) == m.violation_count[i], \
                f"{where}: violation count {i} differs"
            got = distance >> (CONFIG.distance_bits * i) & CONFIG.distance_top
            assert got == m.distance[i], f"{where}: distance {i} is {got}, expected {m.distance[i]}"
            got = confidence >> (CONFIG.confidence_bits * i) & CONFIG.confidence_top
            assert got == m.confidence[i], f"{where}: confidence {i} is {got}, expected {m.confidence[i]}"
            assert (frozen >> i & 1) == int(i in m.frozen), f"{where}: frozen mark {i} differs"
        self.checked["tables"] += 1

    def retire(self, inp):
        """Book-keep the queue entries after the cycle's edge."""
        for idx in inp["lq_release"]:
            self.lq_live.pop(idx, None)
            self.cooldown.append(("lq", idx, self.cycle + LQ_RELEASE_COOLDOWN))
        for idx in inp["sq_release"]:
            self.sq_live.pop(idx, None)
            self.cooldown.append(("sq", idx, self.cycle + RELEASE_COOLDOWN))
        if inp["srch"] is not None and inp["srch"] in self.sq_live:
            t, c, _ = self.sq_live[inp["srch"]]
            self.sq_live[inp["srch"]] = (t, c, True)
        for idx, t, _, _ in inp["loads"]:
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
        if "numbered" not in inp:
            self.number(inp, inp.get("store_first", True))
        inp["lq_freed"] = self.freed
        self.freed = set(inp["lq_release"])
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
        return {"loads": [(None, 0, 0, 0), (None, 0, 0, 0)], "store": None, "lq_release": set(),
                "sq_release": set(), "srch": None, "train": None, "flush": None, "wb": [None, None],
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
    assert st["learned"] > 5 and st["lowered"] > 20, "too few distance records or lowerings"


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
    # Load B reads store A's entry, whose confidence no violation raised, so it waits for none
    mask = await dispatch_load(2, load_b)
    assert mask == 0, f"load B mask {mask:#x}, expected none"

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

    # Train load A against store A until its alias bit sticks: with no store of its set in flight the
    # load waits for nothing
    await run.store(1, store_a)
    assert await run.load(1, load_a) == 0, "untrained load must not wait"
    for _ in range(max(CONFIG.sticky_count, 1)):
        await run.train(1, 1)
    assert await run.load(2, load_a) == 0, "trained load waits with no store of its set in flight"
    assert await run.load(3, load_b) == 0, "load of another PC read load A's entries"

    # Only store A joins the set, so load A and a PC of store A's entry wait for it alone
    await run.store(2, store_b)
    await run.store(3, store_a)
    mask = await run.load(8, load_a)
    assert mask == 1 << 3, f"load A mask {mask:#x}, expected store A's SQ entry 3 only"
    mask = await run.load(12, store_a ^ SAME_ENTRY)
    assert mask == 0, f"load on store A's entry mask {mask:#x}, expected none without its own confidence"

    # A store of another PC trained at load A's index takes the set entry, and load A waits for all
    store_c = load_a ^ THIRD_TAG
    assert pc_index(store_c) == pc_index(load_a) and pc_tag(store_c) not in (pc_tag(load_a), pc_tag(load_b))
    await run.store(4, store_c)
    await run.load(6, pc_with(20))
    await run.train(6, 4)
    assert await run.load(7, load_a) == ALL_ONES, "load A without its set entry must wait on its alias bit"
    assert await run.load(10, load_b) == 0, "a store's training made load B wait"
    await run.store(5, store_c)
    # Store C now owns the entry whose confidence load A's violations raised
    mask = await run.load(9, store_c ^ SAME_ENTRY)
    assert mask == 1 << 5, f"set mask {mask:#x}, expected store C's SQ entry 5 only"

    # Train load B while load A's bit is set: load A keeps the alias entry until the clear, and a third PC
    # of the index reads it as empty. Load B opens a new set, so it does not wait for store A.
    await run.train(3, 2)
    await run.store(6, store_b)
    mask = await run.load(4, load_b)
    assert mask == 1 << 6, f"load B mask {mask:#x}, expected store B's SQ entry 6 only"
    assert await run.load(5, load_a) == ALL_ONES, "load A lost its alias bit to load B"
    assert await run.load(11, load_a ^ (1 << 18)) == 0, "a third PC read load A's alias bit"
    assert bench.model.stats["tag_miss"] >= 3, "too few tag misses exercised"
    assert bench.model.rule.entry_state(0, load_a)["alias"], "load B took load A's sticky alias entry"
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
    assert preds[0][:3] == (5, ALL_ONES, 0) and preds[1][:3] == (6, ALL_ONES, 0), \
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


def review_found(number, test):
    """Mark a design review case as reached for the coverage run."""
    folder = os.environ.get("TKY_BINS_DIR")
    if not folder:
        return
    sys.path.insert(0, str(REPO / "dv/top"))
    from tky_review_cover import UnitReviewCover
    UnitReviewCover(folder).found(number, test)


async def outcome(bench, lq, exec_=1, park=0, fwd_sq=None, wait_sq=0, extra=None):
    """Report one load pipe outcome for an LQ entry, optionally with other inputs in the same cycle."""
    inp = bench.quiet_inputs()
    wb = {"lq": lq, "exec": exec_, "park": park, "wait": wait_sq, "fwd0": int(fwd_sq is not None),
          "idx0": fwd_sq or 0, "fwd1": 0, "idx1": 0}
    inp["wb"][0] = wb
    if extra:
        inp.update(extra)
    await bench.step(inp)


def entry_of(bench, pc, tid=0):
    rule = bench.model.rule
    slot = bench.ctx_slot[tid]
    return rule.entry(rule.partition(tid, slot), pc)


@cocotb.test()
async def distance_and_confidence(dut):
    """A held load records the distance of the store of its set that it forwards from, then waits only for
    stores that far back or further. Held loads that meet no store of their set lower the confidence until
    the load runs free, and a violation raises it to the top again."""
    bench = await start(dut, 29)
    run = Directed(bench)
    load_a, store_a = pc_with(21), pc_with(44)
    await run.store(1, store_a)
    await run.load(1, load_a)
    await run.train(1, 1)
    index = entry_of(bench, load_a)
    assert bench.model.rule.confidence[index] == CONFIG.confidence_top

    # Three stores of the set in flight: the distance is unknown, so the load waits for all of them
    for sq in (10, 11, 12):
        await run.store(sq, store_a)
    mask = await run.load(5, load_a)
    assert mask == (1 << 10) | (1 << 11) | (1 << 12), f"mask {mask:#x}, expected the whole set"

    # The load forwards from the middle store, two stores back
    await outcome(bench, 5, fwd_sq=11)
    await run.idle(4)
    assert bench.model.rule.distance[index] == 2, f"distance {bench.model.rule.distance[index]}, expected 2"
    assert bench.model.stats["learned"] == 1

    # Now it waits for stores at least two back: 10 and 11, not 12
    mask = await run.load(6, load_a)
    assert mask == (1 << 10) | (1 << 11), f"mask {mask:#x}, expected stores 10 and 11"

    # Held instances that meet no store of their set step the confidence down until the load runs free
    lq = 7
    while bench.model.rule.confidence[index] >= CONFIG.threshold:
        assert await run.load(lq, load_a) != 0, "a confident load stopped waiting"
        await outcome(bench, lq)
        await run.idle(4)
        lq += 1
    assert await run.load(lq, load_a) == 0, "a load below the threshold still waits"
    assert bench.model.stats["lowered"] >= 1

    # A violation raises it to the top and forgets the distance
    await run.train(lq, 12)
    assert bench.model.rule.distance[index] == 0 and \
        bench.model.rule.confidence[index] == CONFIG.confidence_top
    mask = await run.load(lq + 1, load_a)
    assert mask == (1 << 10) | (1 << 11) | (1 << 12), f"mask {mask:#x}, expected the whole set again"
    dut._log.info("distance_and_confidence: checked %s, model %s", bench.checked, bench.model.stats)


@cocotb.test()
async def sticky_after_repeats(dut):
    """The alias bit sets only at the configured count of violations in one interval, and then holds the
    load behind its set whatever its confidence."""
    bench = await start(dut, 30)
    run = Directed(bench)
    load_a, store_a = pc_with(25), pc_with(48)
    index = entry_of(bench, load_a)
    await run.store(1, store_a)
    await run.load(1, load_a)
    for count in range(1, max(CONFIG.sticky_count, 1) + 1):
        assert not bench.model.rule.alias[index], f"alias bit set after {count - 1} violations"
        await run.train(1, 1)
    assert bench.model.rule.alias[index], "alias bit not set at the configured count"

    # Lower the confidence to zero: the sticky bit still holds the load
    await run.store(3, store_a)
    lq = 2
    while bench.model.rule.confidence[index] > 0:
        assert await run.load(lq, load_a) == 1 << 3
        await outcome(bench, lq)
        await run.idle(4)
        lq += 1
    assert await run.load(lq, load_a) == 1 << 3, "sticky load stopped waiting for its set"

    # One more violation freezes the distance: a forward from its set no longer records one
    await run.train(lq, 3)
    assert index in bench.model.rule.frozen, "a violation after the alias bit did not freeze the distance"
    await run.store(4, store_a)
    mask = await run.load(lq + 1, load_a)
    assert mask == (1 << 3) | (1 << 4), f"frozen load mask {mask:#x}, expected its whole set"
    await outcome(bench, lq + 1, fwd_sq=3)
    await run.idle(4)
    assert bench.model.rule.distance[index] == 0, "a frozen load recorded a distance"
    dut._log.info("sticky_after_repeats: checked %s, model %s", bench.checked, bench.model.stats)


@cocotb.test()
async def alias_tag_two_pcs(dut):
    """Two load PCs of one alias index: the tags keep them apart, so the load that never aliases does not
    wait behind the other's alias bit."""
    bench = await start(dut, 31)
    run = Directed(bench)
    load_a = pc_with(37)
    load_b = load_a + OTHER_TAG
    store_a, store_c = pc_with(52), load_a ^ THIRD_TAG
    assert pc_index(load_b) == pc_index(load_a) and pc_tag(load_b) != pc_tag(load_a)
    await run.store(1, store_a)
    await run.load(1, load_a)
    for _ in range(max(CONFIG.sticky_count, 1)):
        await run.train(1, 1)

    # A store of a third PC takes the set entry, so load A waits on its alias bit alone
    await run.store(2, store_c)
    await run.load(2, pc_with(60))
    await run.train(2, 2)
    await run.store(4, store_a)
    assert await run.load(3, load_a) == ALL_ONES, "load A without its set entry ignored its alias bit"
    mask = await run.load(4, load_b)
    review_found(28, "alias_tag_two_pcs")
    assert mask == 0, f"load B waited behind load A's alias bit, mask {mask:#x}"
    assert bench.model.stats["tag_miss"] >= 2
    dut._log.info("alias_tag_two_pcs: checked %s, model %s", bench.checked, bench.model.stats)


@cocotb.test()
async def raise_and_lower_one_cycle(dut):
    """A violation raises an entry in the cycle in which a held load lowers it: the raise wins."""
    bench = await start(dut, 32)
    run = Directed(bench)
    load_a, store_a = pc_with(70), pc_with(90)
    index = entry_of(bench, load_a)
    await run.store(1, store_a)
    await run.load(1, load_a)
    await run.train(1, 1)
    await run.store(2, store_a)
    assert await run.load(2, load_a) == 1 << 2

    # The lowering lands three cycles after the outcome, the raise two cycles after the violation
    await outcome(bench, 2)
    inp = bench.quiet_inputs()
    inp["train"] = (0, 1, 1)
    await bench.step(inp)
    await run.idle(1)
    before = bench.model.raise_lower
    await run.idle(1)
    assert bench.model.raise_lower == before + 1, "the raise and the lowering did not meet"
    review_found(29, "raise_and_lower_one_cycle")
    assert bench.model.rule.confidence[index] == CONFIG.confidence_top, "the lowering won over the raise"
    assert bench.model.stats["lowered"] == 0
    await run.idle(2)
    dut._log.info("raise_and_lower_one_cycle: checked %s, model %s", bench.checked, bench.model.stats)


@cocotb.test()
async def stale_violation_keeps_distance(dut):
    """Only a violation of an instance looked up after the last fresh training freezes a sticky load's distance.
    An instance already in flight at that training violates without freezing it, so the next held instance
    still records a distance."""
    bench = await start(dut, 33)
    run = Directed(bench)
    load_a, store_a = pc_with(81), pc_with(99)
    index = entry_of(bench, load_a)
    rule = bench.model.rule
    await run.store(1, store_a)
    await run.load(1, load_a)
    await run.train(1, 1)
    epoch = rule.epoch[index]

    # Look up two instances, then let the first violate: it is fresh and sets the alias bit
    await run.store(2, store_a)
    await run.load(2, load_a)
    await run.load(3, load_a)
    await run.train(2, 2)
    assert rule.alias[index], "the second violation did not set the alias bit"
    assert rule.epoch[index] != epoch, "a fresh violation left the epoch"
    assert index not in rule.frozen, "the violation that set the alias bit froze the distance"

    # The second instance was in flight at that training, so its violation freezes nothing
    epoch = rule.epoch[index]
    await run.train(3, 2)
    assert rule.epoch[index] == epoch, "a stale violation flipped the epoch"
    assert index not in rule.frozen, "a stale violation froze the distance"

    # A held instance looked up now records the distance of the store it forwards from
    await run.store(5, store_a)
    assert await run.load(4, load_a) == (1 << 2) | (1 << 5)
    await outcome(bench, 4, fwd_sq=5)
    await run.idle(4)
    assert rule.distance[index] == 1, f"distance {rule.distance[index]}, expected 1"

    # Its own violation is fresh, so it freezes the distance until the clear
    await run.train(4, 5)
    assert index in rule.frozen, "a fresh violation of a sticky load did not freeze the distance"
    dut._log.info("stale_violation_keeps_distance: checked %s, model %s", bench.checked, bench.model.stats)
