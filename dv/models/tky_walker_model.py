# Page-table walker model

import random
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, ReadOnly

from tky_ref_model import PAGE_1G, PAGE_2M, PAGE_4K, PTE_A, PTE_D, PTE_R, PTE_V, PTE_W, PTE_X

TLB_FLT_NONE = 0
TLB_FLT_PAGE = 1
TLB_FLT_ACCESS = 2
LEVEL_OF_SIZE = {PAGE_1G: 2, PAGE_2M: 1, PAGE_4K: 0}
TABLE_BASE = 0x1000_0000
TABLE_STRIDE = 0x0100_0000


@dataclass
class WalkerConfig:
    seed: int = 1
    latency: tuple = (3, 12)
    req_ready: float = 1.0
    rsp_gap: float = 0.0
    hw_ad: bool = True


class PageTables:
    """Sv39 page tables of one thread held as PTE words in the walker's own memory."""

    def __init__(self, base):
        self.words = {}
        self.fetch_errors = set()
        self.dirty_refusals = set()
        self.next_table = base
        self.root = self._new_table()

    def _new_table(self):
        address = self.next_table
        self.next_table += 0x1000
        return address

    def build(self, page_map):
        for leaf in sorted(page_map.leaves.values(), key=lambda m: -m.size):
            level = LEVEL_OF_SIZE[leaf.size]
            table = self.root
            for depth in range(2, level, -1):
                index = (leaf.va >> (12 + 9 * depth)) & 0x1FF
                address = table + 8 * index
                pte = self.words.get(address, 0)
                if not pte & PTE_V:
                    child = self._new_table()
                    pte = ((child >> 12) << 10) | PTE_V
                    self.words[address] = pte
                elif pte & (PTE_R | PTE_X):
                    raise ValueError(f"leaf at {leaf.va:#x} lies under a superpage")
                table = (pte >> 10) << 12
            address = table + 8 * ((leaf.va >> (12 + 9 * level)) & 0x1FF)
            self.words[address] = ((leaf.pa >> 12) << 10) | leaf.perm
            if leaf.access_fault:
                self.fetch_errors.add(address)
            if leaf.refuse_d:
                self.dirty_refusals.add(address)

    def walk(self, vpn, write, hw_ad):
        """Run the Sv39 walk; return (fault, ppn, size_code, perm)."""
        table = self.root
        for level in (2, 1, 0):
            address = table + 8 * ((vpn >> (9 * level)) & 0x1FF)
            if address in self.fetch_errors:
                return TLB_FLT_ACCESS, 0, 0, 0
            pte = self.words.get(address, 0)
            if not pte & PTE_V or (pte & PTE_W and not pte & PTE_R):
                return TLB_FLT_PAGE, 0, 0, 0
            if pte & (PTE_R | PTE_X):
                ppn = pte >> 10 & ((1 << 44) - 1)
                if level and ppn & ((1 << (9 * level)) - 1):
                    return TLB_FLT_PAGE, 0, 0, 0
                # Refuse to set D with a page fault, as a walker without hardware D updates does
                if write and pte & PTE_W and not pte & PTE_D and address in self.dirty_refusals:
                    return TLB_FLT_PAGE, 0, 0, 0
                if hw_ad:
                    pte |= PTE_A
                    if write and pte & PTE_W:
                        pte |= PTE_D
                    self.words[address] = pte
                return TLB_FLT_NONE, ppn, level, pte & 0xFF
            table = (pte >> 10 & ((1 << 44) - 1)) << 12
        return TLB_FLT_PAGE, 0, 0, 0


class WalkerModel:
    """Shared L2 TLB and walker answering the DTLB miss port."""

    def __init__(self, dut, cfg=None, threads=2, prefix="", cycle=None, log=None):
        self.dut = dut
        self.cfg = cfg or WalkerConfig()
        self.rng = random.Random(self.cfg.seed)
        self.prefix = prefix
        self.threads = threads
        self.tables = [PageTables(TABLE_BASE + t * TABLE_STRIDE) for t in range(threads)]
        self.asid = [0] * threads
        self.own_cycle = 0
        self.cycle = cycle or (lambda: self.own_cycle)
        self.log = log or dut._log
        self.errors = []
        self.walks = []
        self.stats = dict(walks=0, faults=0, max_outstanding=0)
        self.hold = False
        self._reset_state()

    def _sig(self, name):
        return getattr(self.dut, self.prefix + name)

    def _reset_state(self):
        self.outstanding = {}
        self.current = None
        self.req_hold = None

    def load_map(self, tid, page_map, asid=None):
        """Rebuild thread tid's tables from page_map (A and D start as in the map)."""
        self.tables[tid] = PageTables(TABLE_BASE + tid * TABLE_STRIDE)
        self.tables[tid].build(page_map)
        if asid is not None:
            self.asid[tid] = asid

    def idle(self):
        return not self.outstanding and self.current is None

    def _error(self, text):
        message = f"walker cycle {self.cycle()}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def check(self):
        if self.errors:
            raise AssertionError(self.errors[0])

    def start(self):
        import cocotb
        return cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.own_cycle += 1
            if not int(self.dut.rst_n.value):
                self._reset_state()
                self._sig("m_tlb_req_ready").value = 0
                self._sig("s_tlb_rsp_valid").value = 0
                continue
            self._drive()
            await ReadOnly()
            self._sample()

    def _drive(self):
        now = self.cycle()
        self._sig("m_tlb_req_ready").value = int(self.rng.random() < self.cfg.req_ready)
        if self.current is None and not self.hold:
            ready = [i for i, w in self.outstanding.items() if w["due"] <= now]
            if ready and self.rng.random() >= self.cfg.rsp_gap:
                self.current = self.rng.choice(ready)
        if self.current is None:
            self._sig("s_tlb_rsp_valid").value = 0
            return
        walk = self.outstanding[self.current]
        fault, ppn, size, perm = walk["result"]
        self._sig("s_tlb_rsp_valid").value = 1
        self._sig("s_tlb_rsp_id").value = self.current
        self._sig("s_tlb_rsp_fault").value = fault
        self._sig("s_tlb_rsp_ppn").value = ppn
        self._sig("s_tlb_rsp_size").value = size
        self._sig("s_tlb_rsp_perm").value = perm

    def _sample(self):
        now = self.cycle()
        if self.current is not None and int(self._sig("s_tlb_rsp_ready").value):
            del self.outstanding[self.current]
            self.current = None
        valid = int(self._sig("m_tlb_req_valid").value)
        ready = int(self._sig("m_tlb_req_ready").value)
        payload = None
        if valid:
            payload = tuple(int(self._sig(name).value) for name in
                            ("m_tlb_req_id", "m_tlb_req_tid", "m_tlb_req_vpn", "m_tlb_req_asid",
                             "m_tlb_req_write"))
        if self.req_hold is not None and payload != self.req_hold:
            self._error("walk request dropped or changed before its transfer")
        self.req_hold = payload if valid and not ready else None
        if not (valid and ready):
            return
        ident, tid, vpn, asid, write = payload
        if ident in self.outstanding:
            self._error(f"walk slot {ident} reused before its response")
        if tid >= self.threads:
            self._error(f"walk for thread {tid} in a {self.threads}-thread build")
            return
        if asid != self.asid[tid]:
            self._error(f"walk of thread {tid} carries ASID {asid:#x}, context has {self.asid[tid]:#x}")
        for other in self.outstanding.values():
            if (other["tid"], other["vpn"], other["write"]) == (tid, vpn, write):
                self._error(f"second walk for thread {tid} page {vpn:#x} while one is outstanding")
        result = self.tables[tid].walk(vpn, write, self.cfg.hw_ad)
        low, high = self.cfg.latency
        self.outstanding[ident] = dict(tid=tid, vpn=vpn, write=write, result=result,
                                       due=now + self.rng.randint(low, high), start=now)
        self.walks.append((now, tid, vpn, write, result[0]))
        self.stats["walks"] += 1
        self.stats["faults"] += int(result[0] != TLB_FLT_NONE)
        self.stats["max_outstanding"] = max(self.stats["max_outstanding"], len(self.outstanding))
        if len(self.outstanding) > 2:
            self._error("more than two walks outstanding")
