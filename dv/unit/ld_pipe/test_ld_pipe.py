"""Load pipe testbench: arbiter and both pipes against Python stand-ins for their neighbours."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

# Encodings from the specification
SIZE_BYTES = [1, 2, 4, 8]
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS = 0, 1, 2
PARK = {
    "NONE": 0, "STORES": 1, "ARB": 2, "BANK": 3, "TLB": 4, "WALK_FULL": 5, "MISS": 6,
    "MSHR_FULL": 7, "FWD_DATA": 8, "PARTIAL": 9, "ALIAS": 10, "CSB": 11,
}
MISS_ALLOC, MISS_JOIN, MISS_RETRY, MISS_FULL = 0, 1, 2, 3
MESI_I, MESI_S, MESI_E, MESI_M = 0, 1, 2, 3
WAYS = 8
SETS = 64
TAG_W = 44
ROB_HALF = 128
WATCHDOG_CYCLES = 20000


def older(a, b):
    """ROB index a is older than b, modulo 256."""
    return a != b and ((a - b) & 0xFF) >= ROB_HALF


def at_or_younger(rob, flush_rob):
    return ((rob - flush_rob) & 0xFF) < ROB_HALF


def mem_byte(pa):
    return ((pa * 0x9E3779B1) >> 11) & 0xFF


def mem_word(pa_word):
    return sum(mem_byte(pa_word * 8 + k) << (8 * k) for k in range(8))


def get(sig, index, width):
    return (int(sig.value) >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= (v & ((1 << width) - 1)) << (i * width)
    return out


class Load:
    def __init__(self, lq_idx, tid, rob, va, size, signed):
        self.lq_idx = lq_idx
        self.tid = tid
        self.rob = rob
        self.va = va
        self.size = size
        self.signed = signed
        self.prefault = FAULT_NONE
        self.prefault_va = 0
        self.entered = None
        self.taken = None
        self.pipe = None
        self.expect = None
        self.parts = []
        self.decisions = {}
        self.killed = False
        self.issue_ok = 1

    def byte_span(self):
        return [self.va + k for k in range(SIZE_BYTES[self.size])]

    def part_list(self):
        """Word parts as (va of the part, byte mask), low part first."""
        words = {}
        for addr in self.byte_span():
            words.setdefault(addr >> 3, 0)
            words[addr >> 3] |= 1 << (addr & 7)
        parts = []
        for index, word in enumerate(sorted(words)):
            va = self.va if index == 0 else word << 3
            parts.append((va, words[word]))
        return parts


class Env:
    """Stand-ins for the DTLB, arrays, SQ, CSB, MSHR and walker, and the reference outcome."""

    def __init__(self, rng, threads=2):
        self.rng = rng
        self.pages = [dict() for _ in range(threads)]
        self.tags = [[0] * WAYS for _ in range(SETS)]
        self.state = [[MESI_I] * WAYS for _ in range(SETS)]
        self.sq = [[] for _ in range(threads)]
        self.csb = [[] for _ in range(threads)]
        self.vpns = []
        self.synonym_parks = 0

    def map_pages(self, count, fault_rate):
        for tid in range(len(self.pages)):
            for n in range(count):
                vpn = 0x40 + n
                fault = FAULT_NONE
                if self.rng.random() < fault_rate:
                    fault = self.rng.choice([FAULT_PAGE, FAULT_ACCESS])
                ppn = self.rng.getrandbits(30) | (tid << 30)
                self.pages[tid][vpn] = (ppn, fault)
            self.vpns = list(range(0x40, 0x40 + count))

    def fill_cache(self, rate):
        for tid in range(len(self.pages)):
            for vpn, (ppn, fault) in self.pages[tid].items():
                for s in range(SETS):
                    if self.rng.random() < rate:
                        free = [w for w in range(WAYS) if self.state[s][w] == MESI_I]
                        if len(free) > 2:
                            w = self.rng.choice(free)
                            self.tags[s][w] = ppn
                            self.state[s][w] = self.rng.choice([MESI_S, MESI_E, MESI_M])
        # Leave stale tags in invalid ways
        for s in range(SETS):
            for w in range(WAYS):
                if self.state[s][w] == MESI_I and self.rng.random() < 0.5:
                    tid = self.rng.randrange(len(self.pages))
                    vpn = self.rng.choice(self.vpns)
                    self.tags[s][w] = self.pages[tid][vpn][0]

    def tag_row(self, s):
        return pack(self.tags[s], TAG_W)

    def data_row(self, bank, s):
        words = []
        for w in range(WAYS):
            words.append(mem_word((self.tags[s][w] << 9) | (s << 3) | bank))
        return pack(words, 64)

    def mesi_row(self, s):
        return pack(self.state[s], 2)

    def translate(self, tid, va):
        entry = self.pages[tid].get((va >> 12) & ((1 << 27) - 1))
        if entry is None:
            return "miss", 0, FAULT_NONE
        ppn, fault = entry
        if fault != FAULT_NONE:
            return "fault", ppn, fault
        return "hit", ppn, FAULT_NONE

    def sq_matches(self, tid, rob, va, mask):
        """Older stores of the thread overlapping on VA[11:3] and the byte mask."""
        for index, st in enumerate(self.sq[tid]):
            if older(st["rob"], rob) and ((st["pa"] >> 3) & 0x1FF) == ((va >> 3) & 0x1FF) and st["mask"] & mask:
                yield index, st

    def sq_pick(self, tid, rob, va, mask):
        """Youngest of those stores whose VA[19:12] equals the load's."""
        best = None
        for index, st in self.sq_matches(tid, rob, va, mask):
            if (st["vpn"] & 0xFF) != ((va >> 12) & 0xFF):
                continue
            if best is None or older(self.sq[tid][best]["rob"], st["rob"]):
                best = index
        return best

    def sq_other(self, tid, rob, va, mask, ppn):
        """Lowest-numbered store of another VA[19:12] whose low PPN bits equal the load's."""
        for index, st in self.sq_matches(tid, rob, va, mask):
            if (st["vpn"] & 0xFF) != ((va >> 12) & 0xFF) and ((st["pa"] >> 12) & 0xFF) == (ppn & 0xFF):
                return index
        return None

    def csb_pick(self, tid, va, mask):
        best = None
        for index, ent in enumerate(self.csb[tid]):
            if ((ent["pa"] >> 3) & 0x1FF) == ((va >> 3) & 0x1FF) and (ent["mask"] & mask):
                best = index
        return best

    def part_outcome(self, load, va, mask):
        """Reference outcome of one part: (kind, detail)."""
        if load.prefault != FAULT_NONE:
            return ("fault", load.prefault, load.prefault_va)
        kind, ppn, fault = self.translate(load.tid, va)
        if kind == "fault":
            return ("fault", fault, va)
        if kind == "miss":
            return ("walk", None, None)
        pa = (ppn << 12) | (va & 0xFFF)
        other = self.sq_other(load.tid, load.rob, va, mask, ppn)
        if other is not None:
            self.synonym_parks += 1
            return ("park", "ALIAS", other)
        pick = self.sq_pick(load.tid, load.rob, va, mask)
        if pick is not None:
            st = self.sq[load.tid][pick]
            if (st["pa"] >> 12) != ppn:
                return ("park", "ALIAS", pick)
            if (st["mask"] & mask) != mask:
                return ("park", "PARTIAL", pick)
            if not st["data_present"]:
                return ("park", "FWD_DATA", pick)
            return ("data", st["data"], "fwd")
        pick = self.csb_pick(load.tid, va, mask)
        if pick is not None:
            ent = self.csb[load.tid][pick]
            if (ent["pa"] >> 12) != ppn or (ent["mask"] & mask) != mask:
                return ("park", "CSB", pick)
            return ("data", ent["data"], "fwd")
        s = (pa >> 6) & 63
        for w in range(WAYS):
            if self.state[s][w] != MESI_I and self.tags[s][w] == ppn:
                return ("data", mem_word(pa >> 3), "hit")
        return ("miss", pa >> 6, None)


def expected_value(load, words):
    value = 0
    for k, addr in enumerate(load.byte_span()):
        word = words[0] if (addr >> 3) == (load.va >> 3) else words[1]
        value |= ((word >> (8 * (addr & 7))) & 0xFF) << (8 * k)
    bits = 8 * SIZE_BYTES[load.size]
    if load.signed and (value >> (bits - 1)) & 1:
        value |= ((1 << 64) - 1) ^ ((1 << bits) - 1)
    return value


class Bench:
    def __init__(self, dut, seed, cfg):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = cfg
        self.env = Env(self.rng)
        self.env.map_pages(cfg.get("pages", 6), cfg.get("fault_rate", 0.0))
        self.env.fill_cache(cfg.get("resident", 0.8))
        self.cycle = 0
        self.free_lq = list(range(64))
        self.free_rob = [list(range(128)) for _ in range(2)]
        self.live = {}
        self.ready = []
        self.pending_wake = []
        self.done = 0
        self.issued = 0
        self.errors = []
        self.load_to_use = []
        self.counts = {}
        self.results_no_fault = 0
        self.evt_done = 0
        self.last = {}
        self.looked_up = [None, None]
        self.set_writes = []
        self.wr_publish = None
        self.wr_now = None
        self.force_issue = False

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(f"cycle {self.cycle}: {text}")

    def count(self, key):
        self.counts[key] = self.counts.get(key, 0) + 1

    # Load generation
    def new_load(self):
        if not self.free_lq:
            return None
        tid = self.rng.randrange(self.cfg["threads"])
        if not self.free_rob[tid]:
            return None
        lq_idx = self.free_lq.pop(self.rng.randrange(len(self.free_lq)))
        rob = self.free_rob[tid].pop(self.rng.randrange(len(self.free_rob[tid])))
        size = self.rng.randrange(4)
        vpn = self.rng.choice(self.env.vpns)
        if self.rng.random() < self.cfg.get("hot_rate", 0.0) and self.env.sq[tid] + self.env.csb[tid]:
            target = self.rng.choice(self.env.sq[tid] + self.env.csb[tid])
            if self.rng.random() < 0.8:
                vpn = target["vpn"]
            elif "synonym" in target:
                vpn = target["synonym"]
            va = (vpn << 12) | (target["pa"] & 0xFF8) | self.rng.randrange(8)
        elif self.rng.random() < 0.1:
            va = ((vpn + 1) << 12) - self.rng.randrange(1, 8)
        else:
            va = (vpn << 12) | self.rng.randrange(4096)
        return Load(lq_idx, tid, rob, va, size, self.rng.randrange(2))

    def retire(self, load):
        self.live.pop(load.lq_idx, None)
        self.free_lq.append(load.lq_idx)
        self.free_rob[load.tid].append(load.rob)
        self.done += 1

    def add_stores(self, count):
        for tid in range(2):
            for n in range(count):
                vpn = self.rng.choice(self.env.vpns)
                other_page = self.rng.random() < 0.15

                # Place one store on a page it does not map and one on another VPN's page, as a synonym
                readable = [v for v in self.env.vpns if self.env.pages[tid][v][1] == FAULT_NONE]
                synonym = None
                if n in (0, 3) and len(readable) > 1:
                    vpn = readable[n // 3]
                    synonym = readable[0] if n == 3 else None
                ppn = self.env.pages[tid][vpn][0]
                if synonym is not None:
                    ppn = self.env.pages[tid][synonym][0]
                elif other_page or n == 0:
                    ppn ^= 0x5
                pa = (ppn << 12) | (self.rng.randrange(512) << 3)
                mask = self.rng.choice([0xFF, 0x0F, 0xF0, 0x3C, 0x01, 0xFF])
                data = self.rng.getrandbits(64)
                entry = {"rob": self.rng.randrange(128), "pa": pa, "mask": mask, "vpn": vpn,
                         "data": data, "data_present": n > 0 and self.rng.random() < 0.8}
                if synonym is not None:
                    entry["synonym"] = synonym
                if n % 3 == 2:
                    self.env.csb[tid].append(entry)
                else:
                    self.env.sq[tid].append(entry)

    # Per-cycle drive of the neighbour responses
    def drive_responses(self):
        dut = self.dut
        env = self.env
        last = self.last

        # Answer the DTLB lookups, keeping the address and page of last cycle's for the SQ offers
        looked_up = self.looked_up
        self.looked_up = [None, None]
        hit = [0, 0]
        miss = [0, 0]
        fault = [0, 0]
        ppn = [0, 0]
        for p in range(2):
            if get(dut.dtlb_valid, p, 1):
                kind, page, code = env.translate(get(dut.dtlb_tid, p, 1), get(dut.dtlb_va, p, 64))
                hit[p] = int(kind == "hit")
                miss[p] = int(kind == "miss")
                fault[p] = code
                ppn[p] = page if kind != "miss" else self.rng.getrandbits(44)
                self.looked_up[p] = (get(dut.dtlb_va, p, 64), ppn[p])
            else:
                ppn[p] = self.rng.getrandbits(44)
        dut.dtlb_hit.value = pack(hit, 1)
        dut.dtlb_miss.value = pack(miss, 1)
        dut.dtlb_fault.value = pack(fault, 2)
        dut.dtlb_ppn.value = pack(ppn, 44)

        # Return the rows read in the last cycle and the MESI bits of this one
        tags = []
        rows = []
        for p in range(2):
            if last.get("rd_en", [0, 0])[p]:
                tags.append(last["tag_rows"][p])
                rows.append(last["data_rows"][p])
            else:
                tags.append(self.rng.getrandbits(352))
                rows.append(self.rng.getrandbits(512))
        dut.tag_rd_tags.value = pack(tags, 352)
        dut.data_rd_row.value = pack(rows, 512)
        dut.mesi_rd_state.value = pack([env.mesi_row(get(dut.mesi_rd_set, p, 6)) for p in range(2)], 16)

        # Offer the SQ and CSB candidates picked in E1; the load pipe checks them in E2
        fields = {k: [0, 0] for k in ("sq_cand", "sq_ppn", "sq_covers", "sq_dv", "sq_idx", "sq_alias",
                                      "sq_alias_idx")}
        csb_fields = {k: [0] * 4 for k in ("cand", "ppn", "covers", "idx")}
        sq_data = [self.rng.getrandbits(64), self.rng.getrandbits(64)]
        csb_data = [self.rng.getrandbits(64) for _ in range(4)]
        for p in range(2):
            e1 = last.get("fwd_e1", [None, None])[p]
            if e1 is None:
                continue
            tid, rob, va_bits, mask = e1
            va = va_bits << 3
            pick = None
            if looked_up[p] is not None:
                va, load_ppn = looked_up[p]
                pick = env.sq_pick(tid, rob, va, mask)
                other = env.sq_other(tid, rob, va, mask, load_ppn)
                if other is not None:
                    fields["sq_alias"][p] = 1
                    fields["sq_alias_idx"][p] = other
            if pick is not None:
                st = env.sq[tid][pick]
                fields["sq_cand"][p] = 1
                fields["sq_idx"][p] = pick
                fields["sq_ppn"][p] = st["pa"] >> 12
                fields["sq_covers"][p] = int((st["mask"] & mask) == mask)
                fields["sq_dv"][p] = int(st["data_present"])
                if st["data_present"]:
                    sq_data[p] = st["data"]
            pick = env.csb_pick(tid, va, mask)
            if pick is not None:
                ent = env.csb[tid][pick]
                slot = 2 * p + tid
                csb_fields["cand"][slot] = 1
                csb_fields["idx"][slot] = pick
                csb_fields["ppn"][slot] = ent["pa"] >> 12
                csb_fields["covers"][slot] = int((ent["mask"] & mask) == mask)
                csb_data[slot] = ent["data"]
        dut.sq_fwd_cand.value = pack(fields["sq_cand"], 1)
        dut.sq_fwd_ppn.value = pack(fields["sq_ppn"], 44)
        dut.sq_fwd_covers.value = pack(fields["sq_covers"], 1)
        dut.sq_fwd_has_data.value = pack(fields["sq_dv"], 1)
        dut.sq_fwd_idx.value = pack(fields["sq_idx"], 6)
        dut.sq_fwd_data.value = pack(sq_data, 64)
        dut.sq_fwd_alias.value = pack(fields["sq_alias"], 1)
        dut.sq_fwd_alias_idx.value = pack(fields["sq_alias_idx"], 6)
        dut.csb_fwd_cand.value = pack(csb_fields["cand"], 1)
        dut.csb_fwd_ppn.value = pack(csb_fields["ppn"], 44)
        dut.csb_fwd_covers.value = pack(csb_fields["covers"], 1)
        dut.csb_fwd_idx.value = pack(csb_fields["idx"], 3)
        dut.csb_fwd_data.value = pack(csb_data, 64)

        # Answer the miss and walk requests registered last cycle
        kind = [0, 0]
        idx = [0, 0]
        acc = [0, 0]
        full = [0, 0]
        wid = [0, 0]
        for p in range(2):
            req = last.get("miss", [None, None])[p]
            if req is not None:
                kind[p] = self.rng.choice([MISS_ALLOC, MISS_ALLOC, MISS_JOIN, MISS_RETRY, MISS_FULL])
                idx[p] = self.rng.randrange(16)
                req["decision"] = (kind[p], idx[p])
            req = last.get("walk", [None, None])[p]
            if req is not None:
                full[p] = int(self.rng.random() < 0.2)
                acc[p] = 1 - full[p]
                wid[p] = self.rng.randrange(2)
                req["decision"] = (acc[p], wid[p])
        dut.miss_rsp_kind.value = pack(kind, 2)
        dut.miss_rsp_idx.value = pack(idx, 4)
        dut.walk_rsp_accepted.value = pack(acc, 1)
        dut.walk_rsp_full.value = pack(full, 1)
        dut.walk_rsp_id.value = pack(wid, 1)

    def drive_stimulus(self):
        dut = self.dut
        rng = self.rng
        cfg = self.cfg

        # Answer the E1 issue check of the loads recorded last cycle
        dut.issue_blocked.value = pack([int(ld is not None and not ld.issue_ok) for ld in self.recorded], 1)

        # Publish a queued set write one cycle ahead
        self.wr_now = self.wr_publish
        self.wr_publish = None
        if self.cycle <= cfg.get("starve_cycles", 0):
            self.drive_starvation()
            return
        if self.set_writes and rng.random() < 0.5:
            self.wr_publish = self.set_writes.pop(0)
        elif rng.random() < cfg.get("drain_rate", 0.0):
            self.wr_publish = self.drain_write()
        dut.ctrl_set_wr_next_valid.value = int(self.wr_publish is not None)
        dut.ctrl_set_wr_next_set.value = self.wr_publish[0] if self.wr_publish else rng.randrange(64)
        dut.ctrl_set_wr_next_banks.value = self.wr_publish[3] if self.wr_publish else rng.getrandbits(8)
        busy = 0
        for b in range(8):
            if rng.random() < cfg.get("busy_rate", 0.0):
                busy |= 1 << b
        dut.ctrl_bank_busy_next.value = busy

        # Flush a thread now and then
        self.flush = [None, None]
        if rng.random() < cfg.get("flush_rate", 0.0):
            tid = rng.randrange(cfg["threads"])
            self.flush[tid] = rng.randrange(128)
        dut.flush_valid.value = pack([int(f is not None) for f in self.flush], 1)
        dut.flush_rob.value = pack([f or 0 for f in self.flush], 8)

        # Offer parked loads again
        self.offers = [None, None]
        self.ready = [ld for ld in self.ready if ld.lq_idx in self.live]
        candidates = [ld for ld in self.ready if ld.entered is None]
        rng.shuffle(candidates)
        for k in range(2):
            if k < len(candidates):
                self.offers[k] = candidates[k]
        dut.rpl_valid.value = pack([int(o is not None) for o in self.offers], 1)
        dut.rpl_lq_idx.value = pack([o.lq_idx if o else 0 for o in self.offers], 6)
        dut.rpl_tid.value = pack([o.tid if o else 0 for o in self.offers], 1)
        dut.rpl_rob.value = pack([o.rob if o else 0 for o in self.offers], 8)
        dut.rpl_va.value = pack([o.va if o else 0 for o in self.offers], 64)
        dut.rpl_size.value = pack([o.size if o else 0 for o in self.offers], 2)
        dut.rpl_signed.value = pack([o.signed if o else 0 for o in self.offers], 1)
        dut.rpl_prefault.value = pack([o.prefault if o else 0 for o in self.offers], 2)
        dut.rpl_prefault_va.value = pack([o.prefault_va if o else 0 for o in self.offers], 64)

        # Issue new loads
        self.issues = [None, None]
        force = self.force_issue
        self.force_issue = False
        if self.issued < cfg["loads"]:
            for p in range(2):
                if force or rng.random() < cfg.get("issue_rate", 0.7):
                    ld = self.new_load()
                    if ld is not None:
                        ld.issue_ok = int(rng.random() >= cfg.get("blocked_rate", 0.0))
                        self.live[ld.lq_idx] = ld
                        self.issues[p] = ld
                        self.issued += 1
        base = []
        offset = []
        for ld in self.issues:
            if ld is None:
                base.append(rng.getrandbits(64))
                offset.append(rng.getrandbits(12))
                continue
            off = rng.randrange(-2048, 2048)
            base.append((ld.va - off) & ((1 << 64) - 1))
            offset.append(off & 0xFFF)
        dut.s_ldis_valid.value = pack([int(ld is not None) for ld in self.issues], 1)
        dut.s_ldis_lq_idx.value = pack([ld.lq_idx if ld else 0 for ld in self.issues], 6)
        dut.s_ldis_base.value = pack(base, 64)
        dut.s_ldis_offset.value = pack(offset, 12)
        dut.s_ldis_tid.value = pack([ld.tid if ld else 0 for ld in self.issues], 1)
        dut.s_ldis_rob.value = pack([ld.rob if ld else 0 for ld in self.issues], 8)
        dut.s_ldis_size.value = pack([ld.size if ld else 0 for ld in self.issues], 2)
        dut.s_ldis_signed.value = pack([ld.signed if ld else 0 for ld in self.issues], 1)

    def drain_write(self):
        """A drain to an owned line of a random set: its banks only, E becomes M, data unchanged."""
        s = self.rng.randrange(SETS)
        if self.live and self.rng.random() < 0.5:
            s = (self.rng.choice(list(self.live.values())).va >> 6) % SETS
        owned = [w for w in range(WAYS) if self.env.state[s][w] in (MESI_E, MESI_M)]
        way = self.rng.choice(owned) if owned else None
        banks = 0
        while not banks:
            banks = self.rng.getrandbits(8) & self.rng.getrandbits(8)
        return (s, way, None, banks)

    def drive_starvation(self):
        """Refuse thread 1 every cycle: lose to a thread 0 split load, or find its bank busy."""
        dut = self.dut
        low_set, high_set = 5, 40
        self.issues = [None, None]
        for port, (tid, vpn, offset) in enumerate(((0, self.env.vpns[0], (high_set << 6) | (3 << 3) | 4),
                                                  (1, self.env.vpns[1], low_set << 6))):
            if not self.free_lq or not self.free_rob[tid]:
                continue
            lq_idx = self.free_lq.pop(0)
            rob = self.free_rob[tid].pop(0)
            ld = Load(lq_idx, tid, rob, (vpn << 12) | offset, 3, 0)
            ld.issue_ok = 1
            self.live[lq_idx] = ld
            self.issues[port] = ld
            self.issued += 1

        dut.ctrl_set_wr_next_valid.value = 0
        dut.ctrl_set_wr_next_banks.value = 0
        dut.ctrl_bank_busy_next.value = 0
        self.flush = [None, None]
        dut.flush_valid.value = 0
        self.offers = [None, None]
        dut.rpl_valid.value = 0
        base = [ld.va if ld else 0 for ld in self.issues]
        dut.s_ldis_valid.value = pack([int(ld is not None) for ld in self.issues], 1)
        dut.s_ldis_lq_idx.value = pack([ld.lq_idx if ld else 0 for ld in self.issues], 6)
        dut.s_ldis_base.value = pack(base, 64)
        dut.s_ldis_offset.value = 0
        dut.s_ldis_tid.value = pack([ld.tid if ld else 0 for ld in self.issues], 1)
        dut.s_ldis_rob.value = pack([ld.rob if ld else 0 for ld in self.issues], 8)
        dut.s_ldis_size.value = pack([3, 3], 2)
        dut.s_ldis_signed.value = 0

    def killed_by(self, ld, flush):
        return flush[ld.tid] is not None and at_or_younger(ld.rob, flush[ld.tid])

    def sample(self):
        """Read the outputs after the cycle settles and check them against the reference."""
        dut = self.dut
        env = self.env
        now = self.cycle
        flush = self.flush
        last = {}

        # Find the replays that the arbiter sent to E1 last cycle, straight from their take or from
        # its holding register
        for p in range(2):
            if get(dut.e1_valid, p, 1) and not get(dut.e1_high, p, 1):
                ld = self.live.get(get(dut.e1_lq_idx, p, 6))
                if ld is not None and ld.taken is not None and ld.entered is None and not ld.killed:
                    ld.entered = now - 1
                    self.count("replays_direct" if ld.taken == now - 1 else "replays_held")
                    ld.taken = None

        # Remove flushed loads; a result already registered may still appear this cycle
        killed_now = []
        for ld in list(self.live.values()):
            if ld.entered is not None and ld.entered == now - 4:
                continue
            if ld in self.issues or ld in self.offers:
                continue
            if self.killed_by(ld, flush):
                killed_now.append(ld)
                ld.killed = True
                self.retire(ld)
        self.ready = [ld for ld in self.ready if not ld.killed]

        # Count grants that only the refusal counter explains
        if self.cfg.get("starve_cycles"):
            starving = (int(dut.u_arb.starving.value) >> 1) & 1
            if starving and int(dut.u_arb.turn_reg.value) == 0 and (int(dut.u_arb.thread_grant.value) >> 1) & 1:
                self.count("starvation_wins")

        # Capture array reads for next cycle
        last["rd_en"] = [get(dut.rd_en, p, 1) for p in range(2)]
        last["tag_rows"] = [env.tag_row(get(dut.rd_set, p, 6)) for p in range(2)]
        last["data_rows"] = [env.data_row(get(dut.rd_bank, p, 3), get(dut.rd_set, p, 6))
                             for p in range(2)]
        for p in range(2):
            if last["rd_en"][p] and self.wr_now is not None and get(dut.rd_set, p, 6) == self.wr_now[0]:
                if (self.wr_now[3] >> get(dut.rd_bank, p, 3)) & 1:
                    self.fail(f"pipe {p} reads set {self.wr_now[0]} bank {get(dut.rd_bank, p, 3)} "
                              f"in its write cycle")
                else:
                    self.count("read_beside_write")

        # Check the issue records
        self.recorded = [None, None]
        for p in range(2):
            ld = self.issues[p]
            rec = get(dut.rec_valid, p, 1)
            if ld is None:
                if rec:
                    self.fail(f"record on idle issue port {p}")
                continue
            if self.killed_by(ld, flush):
                if rec:
                    self.fail(f"record of a flushed load lq {ld.lq_idx}")
                ld.killed = True
                self.retire(ld)
                continue
            if not rec:
                self.fail(f"no record for issue port {p} lq {ld.lq_idx}")
                continue
            if get(dut.rec_lq_idx, p, 6) != ld.lq_idx or get(dut.rec_va, p, 64) != ld.va:
                self.fail(f"record fields wrong on port {p}: va {get(dut.rec_va, p, 64):#x} want {ld.va:#x}")
            park = get(dut.rec_park, p, 1)
            cause = get(dut.rec_cause, p, 4)
            self.recorded[p] = ld
            if park:
                if cause not in (PARK["ARB"], PARK["BANK"]):
                    self.fail(f"issue park cause {cause} for lq {ld.lq_idx}")
                if not ld.issue_ok:
                    # The LQ parks a blocked load in E1 whatever the arbiter decided
                    self.count("park_issue_STORES")
                    self.retire(ld)
                    continue
                self.count("park_issue_" + ("ARB" if cause == PARK["ARB"] else "BANK"))
                self.ready.append(ld)
            else:
                ld.entered = now
                ld.direct = True
                if cause != PARK["NONE"]:
                    self.fail(f"entered load lq {ld.lq_idx} with cause {cause}")

        # Check the replay takes
        for k in range(2):
            take = get(dut.rpl_take, k, 1)
            offer = self.offers[k]
            if offer is None:
                if take:
                    self.fail(f"take of idle offer {k}")
                continue
            # The take does not wait for the flush, which removes the offer in the arbiter
            if self.killed_by(offer, flush):
                if not offer.killed:
                    offer.killed = True
                    self.retire(offer)
                continue
            if take:
                offer.taken = now
                offer.direct = False
                self.ready.remove(offer)

        # Check wakeups one cycle after entry and compute the reference outcome
        woken = {}
        for p in range(2):
            if get(dut.m_ldwk_valid, p, 1):
                woken[(get(dut.m_ldwk_tid, p, 1), get(dut.m_ldwk_rob, p, 8))] = p
        for ld in list(self.live.values()):
            if ld.entered == now - 1 and not ld.killed:
                key = (ld.tid, ld.rob)
                if key not in woken:
                    self.fail(f"no wakeup for lq {ld.lq_idx} entered at {ld.entered}")
                    continue
                ld.pipe = woken.pop(key)
                if len(ld.part_list()) > 1 and ld.pipe != 0:
                    self.fail(f"split load lq {ld.lq_idx} woke on pipe {ld.pipe}")
                ld.parts = []
                for part_index, (va, mask) in enumerate(ld.part_list()):
                    if ld.prefault != FAULT_NONE and part_index > 0:
                        ld.parts.append(("fault", ld.prefault, ld.prefault_va))
                    else:
                        ld.parts.append(env.part_outcome(ld, va, mask))
        for ld in killed_now:
            woken.pop((ld.tid, ld.rob), None)
        for key in woken:
            self.fail(f"unexpected wakeup {key}")

        # Check the E2 requests of every part, and that a load held in E1 sends none
        miss_now = [None, None]
        walk_now = [None, None]
        for ld in list(self.live.values()):
            if ld.entered != now - 2 or ld.killed or ld.pipe is None:
                continue
            if not ld.issue_ok:
                for p in {ld.pipe, 1 if len(ld.part_list()) > 1 else ld.pipe}:
                    if get(dut.miss_valid, p, 1) or get(dut.walk_req_valid, p, 1) or get(dut.hit_valid, p, 1):
                        self.fail(f"held load lq {ld.lq_idx} sent a request on pipe {p} in E2")
                continue
            for part_index, outcome in enumerate(ld.parts):
                p = ld.pipe if part_index == 0 else 1
                if get(dut.miss_valid, p, 1) != int(outcome[0] == "miss"):
                    self.fail(f"lq {ld.lq_idx} part {part_index}: miss request {get(dut.miss_valid, p, 1)}, reference {outcome[0]}")
                if get(dut.walk_req_valid, p, 1) != int(outcome[0] == "walk"):
                    self.fail(f"lq {ld.lq_idx} part {part_index}: walk request {get(dut.walk_req_valid, p, 1)}, reference {outcome[0]}")
                if get(dut.hit_valid, p, 1) != int(outcome[0] == "data" and outcome[2] == "hit"):
                    self.fail(f"lq {ld.lq_idx} part {part_index}: hit report wrong")
                if outcome[0] == "miss":
                    if get(dut.miss_line, p, 50) != outcome[1] or get(dut.miss_lq_idx, p, 6) != ld.lq_idx:
                        self.fail(f"lq {ld.lq_idx}: miss line {get(dut.miss_line, p, 50):#x} want {outcome[1]:#x}")
                    miss_now[p] = ld.decisions.setdefault(part_index, {"kind": "miss"})
                if outcome[0] == "walk":
                    vpn = ((ld.va if part_index == 0 else ld.part_list()[1][0]) >> 12) & ((1 << 27) - 1)
                    if get(dut.walk_req_vpn, p, 27) != vpn:
                        self.fail(f"lq {ld.lq_idx}: walk vpn wrong")
                    walk_now[p] = ld.decisions.setdefault(part_index, {"kind": "walk"})
        last["miss"] = miss_now
        last["walk"] = walk_now
        last["fwd_e1"] = [None, None]
        for p in range(2):
            if get(dut.fwd_e1_valid, p, 1):
                last["fwd_e1"][p] = (get(dut.fwd_e1_tid, p, 1), get(dut.fwd_e1_rob, p, 8),
                                     get(dut.fwd_e1_va, p, 9), get(dut.fwd_e1_mask, p, 8))

        # Check the E3 writeback, the cancel and queue the expected result
        e3_loads = [(ld.lq_idx, ld.pipe, ld.killed)
                    for ld in list(self.live.values()) + killed_now if ld.entered == now - 3]
        for ld in list(self.live.values()):
            if ld.entered != now - 3 or ld.killed or ld.pipe is None:
                continue
            p = ld.pipe
            if not ld.issue_ok:
                if get(dut.wb_valid, p, 1) and get(dut.wb_lq_idx, p, 6) == ld.lq_idx:
                    self.fail(f"held load lq {ld.lq_idx} wrote back on pipe {p}")
                if not get(dut.m_ldcan_valid, p, 1):
                    self.fail(f"held load lq {ld.lq_idx} not cancelled on pipe {p}")
                self.count("park_STORES")
                self.retire(ld)
                continue
            kind, cause, wait, fault, fault_va, high, value = self.combine(ld)
            if not get(dut.wb_valid, p, 1) or get(dut.wb_lq_idx, p, 6) != ld.lq_idx:
                self.fail(f"no writeback for lq {ld.lq_idx} on pipe {p}")
                continue
            park = kind == "park"
            if get(dut.wb_park, p, 1) != int(park):
                self.fail(f"lq {ld.lq_idx}: wb_park {get(dut.wb_park, p, 1)} reference {kind} {cause}")
                continue
            if get(dut.m_ldcan_valid, p, 1) != int(park):
                self.fail(f"lq {ld.lq_idx}: cancel {get(dut.m_ldcan_valid, p, 1)} for {kind}")
            if park:
                got = (get(dut.wb_cause, p, 4), get(dut.wb_wait, p, 6), get(dut.wb_high, p, 1))
                if got != (PARK[cause], wait, high):
                    self.fail(f"lq {ld.lq_idx}: park {got} reference {(PARK[cause], wait, high)}")
                self.count("park_" + cause)
                self.after_park(ld, cause, high)
            else:
                ld.expect = (fault, fault_va if fault else value)
                if kind == "done" and any(part[2] == "fwd" for part in ld.parts):
                    self.count("done_forward")
                if kind == "done" and len(ld.parts) > 1:
                    self.count("done_split")
        for p in range(2):
            if get(dut.m_ldcan_valid, p, 1) and not any(pipe == p for _, pipe, _ in e3_loads):
                self.fail(f"cancel on pipe {p} without a load in E3")
            # A load flushed in this cycle may still write back, because the writeback leaves
            # out the flush of its own cycle and the LQ drops it
            if get(dut.wb_valid, p, 1) and not any(
                    pipe == p and lq_idx == get(dut.wb_lq_idx, p, 6)
                    for lq_idx, pipe, _ in e3_loads):
                self.fail(f"writeback on pipe {p} lq {get(dut.wb_lq_idx, p, 6)} without a load in E3")
            if get(dut.wb_valid, p, 1) and any(
                    pipe == p and killed and lq_idx == get(dut.wb_lq_idx, p, 6)
                    for lq_idx, pipe, killed in e3_loads):
                self.count("writeback_in_flush")

        # Check results four cycles after entry
        for p in range(2):
            if get(dut.evt_done, p, 1):
                self.evt_done += 1
        due = [ld for ld in self.live.values()
               if ld.entered == now - 4 and not ld.killed and ld.pipe is not None and ld.expect is not None]
        for p in range(2):
            if get(dut.m_ldres_valid, p, 1) and not any(
                    ld.pipe == p and ld.lq_idx == get(dut.m_ldres_lq_idx, p, 6) for ld in due):
                self.fail(f"result on pipe {p} with no load due")
        for ld in due:
            p = ld.pipe
            if not get(dut.m_ldres_valid, p, 1) or get(dut.m_ldres_lq_idx, p, 6) != ld.lq_idx:
                self.fail(f"no result for lq {ld.lq_idx} on pipe {p} at entry+4")
                continue
            got = (get(dut.m_ldres_fault, p, 2), get(dut.m_ldres_data, p, 64))
            if (get(dut.m_ldres_tid, p, 1), get(dut.m_ldres_rob, p, 8)) != (ld.tid, ld.rob):
                self.fail(f"lq {ld.lq_idx}: result tid/rob wrong")
            if got != ld.expect:
                self.fail(f"lq {ld.lq_idx} va {ld.va:#x} size {SIZE_BYTES[ld.size]} signed {ld.signed}: "
                          f"result {got[0]} {got[1]:#x} reference {ld.expect[0]} {ld.expect[1]:#x}")
            if ld.expect[0] == FAULT_NONE:
                self.results_no_fault += 1
                self.count("done_data")
            else:
                self.count("done_fault")
            if ld.direct:
                self.load_to_use.append(now - ld.entered)
            self.retire(ld)

        # Apply a set write at the end of its cycle
        if self.wr_now is not None and self.wr_now[2] is None:
            s, w = self.wr_now[:2]
            if w is not None:
                env.state[s][w] = MESI_M
        elif self.wr_now is not None:
            s, w, ppn = self.wr_now[:3]
            for other in range(WAYS):
                if env.tags[s][other] == ppn:
                    env.state[s][other] = MESI_I
            env.tags[s][w] = ppn
            env.state[s][w] = MESI_E
        self.last = last

    def combine(self, ld):
        """Merge the part outcomes as the specification orders them."""
        resolved = []
        for part_index, outcome in enumerate(ld.parts):
            kind = outcome[0]
            if kind == "miss":
                decision = ld.decisions[part_index]["decision"]
                code, idx = decision
                if code in (MISS_ALLOC, MISS_JOIN):
                    resolved.append(("park", "MISS", idx))
                elif code == MISS_RETRY:
                    resolved.append(("park", "ARB", 0))
                else:
                    resolved.append(("park", "MSHR_FULL", 0))
            elif kind == "walk":
                accepted, walk_id = ld.decisions[part_index]["decision"]
                resolved.append(("park", "TLB", walk_id) if accepted else ("park", "WALK_FULL", 0))
            else:
                resolved.append(outcome)
        ld.decisions = {}
        words = []
        for index, outcome in enumerate(resolved):
            if outcome[0] == "fault":
                return ("fault", None, 0, outcome[1], outcome[2], index, None)
            if outcome[0] == "park":
                return ("park", outcome[1], outcome[2], 0, 0, index, None)
            words.append(outcome[1])
        return ("done", None, 0, FAULT_NONE, 0, 0, expected_value(ld, words))

    def after_park(self, ld, cause, high):
        """Act as the LQ and the memory side: make the parked load ready again."""
        ld.entered = None
        ld.taken = None
        ld.pipe = None
        part_va = ld.part_list()[1][0] if high else ld.va
        if cause in ("ARB", "BANK", "WALK_FULL", "MSHR_FULL"):
            self.ready.append(ld)
        elif cause == "TLB":
            vpn = (part_va >> 12) & ((1 << 27) - 1)
            if self.rng.random() < 0.2:
                ld.prefault = self.rng.choice([FAULT_PAGE, FAULT_ACCESS])
                ld.prefault_va = part_va
            else:
                self.env.pages[ld.tid][vpn] = (self.rng.getrandbits(30) | (ld.tid << 30), FAULT_NONE)
            self.ready.append(ld)
        elif cause == "MISS":
            kind, page, code = self.env.translate(ld.tid, part_va)
            if self.rng.random() < 0.1:
                ld.prefault = FAULT_ACCESS
                ld.prefault_va = part_va
                self.ready.append(ld)
            else:
                s = (part_va >> 6) & 63
                way = self.rng.randrange(WAYS)
                self.set_writes.append((s, way, page, 0xFF))
                ld.wait_fill = True
                self.ready.append(ld)
        else:
            self.retire(ld)


QUIET_IN_RESET = ("m_ldwk_valid", "m_ldcan_valid", "m_ldres_valid", "wb_valid", "rec_valid", "rpl_take",
                  "miss_valid", "hit_valid", "walk_req_valid", "plru_valid", "dtlb_valid",
                  "fwd_e1_valid", "rd_en", "s_ldis_ready")


async def reset_in_traffic(bench, dut, cycles):
    """Pulse reset with loads in every stage, check the outputs stay quiet, then issue at once."""
    dut._log.info(f"cycle {bench.cycle}: reset with {len(bench.live)} loads live")
    bench.count("resets")
    dut.rst_n.value = 0
    for name in ("s_ldis_valid", "rpl_valid", "flush_valid", "ctrl_set_wr_next_valid",
                 "ctrl_set_wr_next_banks"):
        getattr(dut, name).value = 0
    dut.ctrl_bank_busy_next.value = 0xFF
    for k in range(cycles):
        await ReadOnly()
        if k > 0:
            for name in QUIET_IN_RESET:
                if int(getattr(dut, name).value) != 0:
                    bench.fail(f"{name} high in reset")
        await FallingEdge(dut.clk)
        bench.cycle += 1
    for ld in list(bench.live.values()):
        ld.killed = True
        bench.retire(ld)
    bench.ready = []
    bench.last = {}
    bench.set_writes = []
    bench.wr_publish = None
    bench.wr_now = None
    bench.flush = [None, None]
    bench.recorded = [None, None]
    bench.force_issue = True
    bench.evt_done = 0
    bench.results_no_fault = 0
    dut.rst_n.value = 1


async def run_bench(dut, seed, cfg):
    cfg = dict(cfg, threads=int(os.environ.get("TKY_LD_THREADS", "2")))
    bench = Bench(dut, seed, cfg)
    if cfg.get("stores"):
        bench.add_stores(8)
    dut.rst_n.value = 0
    for name in ("s_ldis_valid", "rpl_valid", "flush_valid", "ctrl_set_wr_next_valid",
                 "ctrl_set_wr_next_banks", "ctrl_bank_busy_next", "issue_blocked", "dtlb_hit",
                 "dtlb_miss", "dtlb_fault", "sq_fwd_cand", "csb_fwd_cand", "walk_rsp_accepted",
                 "walk_rsp_full"):
        getattr(dut, name).value = 0
    dut.ctx_asid.value = pack([0x11, 0x22], 16)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    if int(dut.s_ldis_ready.value) != 0:
        bench.fail("issue ready high in reset")
    dut.rst_n.value = 1
    bench.flush = [None, None]
    bench.issues = [None, None]
    bench.offers = [None, None]
    bench.recorded = [None, None]
    while True:
        await FallingEdge(dut.clk)
        bench.cycle += 1
        if bench.cycle > WATCHDOG_CYCLES:
            bench.fail(f"watchdog: {len(bench.live)} loads still live")
            break
        if bench.cycle in cfg.get("reset_at", ()):
            await reset_in_traffic(bench, dut, 3)
        bench.drive_responses()
        bench.drive_stimulus()
        await ReadOnly()
        bench.sample()
        if bench.cycle <= cfg.get("starve_cycles", 0):
            # Make thread 1's bank busy in the cycles where the alternation would favour it
            turn_next = int(dut.u_arb.turn_next.value)
            await Timer(1, unit="ns")
            dut.ctrl_bank_busy_next.value = 0x01 if turn_next == 1 else 0
        if bench.cycle % 1000 == 0:
            dut._log.info(f"cycle {bench.cycle}: {bench.done} loads finished, {len(bench.live)} live")
        if bench.issued >= cfg["loads"] and not bench.live:
            break
        if len(bench.errors) > 20:
            break
    await RisingEdge(dut.clk)
    lat = sorted(set(bench.load_to_use))
    dut._log.info(f"{bench.done} loads finished in {bench.cycle} cycles, load-to-use seen {lat}")
    dut._log.info(f"outcomes: {dict(sorted(bench.counts.items()))}")
    if bench.evt_done != bench.results_no_fault:
        bench.fail(f"done events {bench.evt_done} against {bench.results_no_fault} data results")
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.done == bench.issued, f"{bench.issued} issued, {bench.done} finished"
    assert lat == [4] or not lat, f"load-to-use {lat}"
    return bench


@cocotb.test()
async def test_hits(dut):
    """L1-resident loads of every size and alignment on both threads, beside drain writes."""
    bench = await run_bench(dut, 11, {"loads": 3000, "resident": 1.0, "pages": 2, "drain_rate": 0.3})
    assert bench.counts.get("done_data", 0) > 2500
    assert bench.counts.get("read_beside_write", 0) > 0, "no load read beside a drain write"


@cocotb.test()
async def test_mixed(dut):
    """Misses, walks, faults, forwards, store waits, bank blocks and set writes."""
    bench = await run_bench(dut, 23, {"loads": 3000, "resident": 0.5, "pages": 6, "fault_rate": 0.2,
                                      "busy_rate": 0.05, "blocked_rate": 0.05, "hot_rate": 0.3,
                                      "stores": True, "drain_rate": 0.1})
    for key in ("park_MISS", "park_TLB", "done_fault", "park_ARB", "done_forward", "park_FWD_DATA",
                "park_ALIAS", "park_CSB", "park_STORES", "done_split"):
        assert bench.counts.get(key, 0) > 0, f"no {key} seen"
    assert bench.env.synonym_parks > 0, "no load parked on a store of another VA page with its PPN"


@cocotb.test()
async def test_flush(dut):
    """Random flushes against loads in every stage."""
    await run_bench(dut, 37, {"loads": 2000, "resident": 0.7, "pages": 4, "flush_rate": 0.05,
                              "fault_rate": 0.1})


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic, then loads issued in the first cycle after it."""
    bench = await run_bench(dut, 41, {"loads": 1500, "resident": 0.7, "pages": 4, "busy_rate": 0.05,
                                      "reset_at": (200, 577, 901)})
    assert bench.counts.get("resets", 0) == 3


@cocotb.test()
async def test_starvation(dut):
    """A thread refused 16 cycles in a row wins the next slot."""
    assert os.environ.get("TKY_LD_THREADS", "2") == "2", "needs two threads"
    bench = await run_bench(dut, 53, {"loads": 200, "resident": 1.0, "pages": 2, "starve_cycles": 60})
    assert bench.counts.get("starvation_wins", 0) > 0, "no win by the refusal counter"


@pytest.mark.parametrize("threads", [2, 1])
def test_ld_pipe(threads):
    import tky_runner

    repo = HERE.parents[2]
    rtl = repo / "rtl"
    sources = [rtl / "tky_agu.v", rtl / "tky_pipe_arb.v", rtl / "tky_csb_merge.v", rtl / "tky_ld_pipe.v",
               repo / "dv" / "sva" / "tky_pipe_arb_sva.sv", repo / "dv" / "sva" / "tky_ld_pipe_sva.sv",
               HERE / "tky_ld_unit.v"]
    env = {"TKY_LD_THREADS": str(threads)}
    if threads == 1:
        # Starvation needs a second thread
        env["COCOTB_TEST_FILTER"] = "test_(hits|mixed|flush|reset)$"
    tky_runner.run(
        toplevel="tky_ld_unit",
        sources=sources,
        test_module="test_ld_pipe",
        test_dir=HERE,
        parameters={"THREADS": threads},
        tag=f"t{threads}",
        seed=5,
        extra_env=env,
    )
