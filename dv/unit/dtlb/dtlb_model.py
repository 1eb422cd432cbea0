"""DTLB reference model."""

PGSZ_4K, PGSZ_2M, PGSZ_1G = 0, 1, 2
PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_G, PTE_A, PTE_D = range(8)
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS = 0, 1, 2
PRIV_U, PRIV_S, PRIV_M = 0, 1, 3
ENTRIES = 48

# VPN bits that a page of each size compares
SIZE_MASK = {PGSZ_4K: (1 << 27) - 1, PGSZ_2M: ((1 << 27) - 1) & ~0x1FF, PGSZ_1G: ((1 << 27) - 1) & ~0x3FFFF}


def bit(value, n):
    return (value >> n) & 1


class Entry:
    def __init__(self, tid, vpn, asid, ppn, size, perm):
        self.tid, self.vpn, self.asid = tid, vpn, asid
        self.ppn, self.size, self.perm = ppn, size, perm

    @property
    def glob(self):
        return bit(self.perm, PTE_G)

    def covers(self, vpn):
        mask = SIZE_MASK[self.size]
        return (self.vpn & mask) == (vpn & mask)


class DtlbModel:
    def __init__(self):
        self.entries = []

    def reset(self):
        self.entries = []

    def install(self, tid, vpn, asid, ppn, size, perm):
        """Replace every overlapping entry of the thread, then add the new one."""
        glob = bit(perm, PTE_G)
        kept = []
        for e in self.entries:
            mask = SIZE_MASK[e.size] & SIZE_MASK[size]
            overlap = (e.tid == tid and (e.glob or glob or e.asid == asid)
                       and (e.vpn & mask) == (vpn & mask))
            if not overlap:
                kept.append(e)
        kept.append(Entry(tid, vpn, asid, ppn, size, perm))
        self.entries = kept

    def fence(self, tid, va_valid, vpn, asid_valid, asid):
        self.entries = [
            e for e in self.entries
            if not (e.tid == tid and (not asid_valid or (not e.glob and e.asid == asid))
                    and (not va_valid or e.covers(vpn)))
        ]

    def lookup(self, tid, va, store, ctx):
        """Return (outcome, fault, ppn, entry): outcome is 'hit', 'miss' or 'fault'."""
        priv, sv39, asid, sum_bit, mxr = ctx[tid]
        if not sv39 or priv == PRIV_M:
            if va >> 56:
                return "fault", FAULT_ACCESS, None, None
            return "hit", FAULT_NONE, (va >> 12) & ((1 << 44) - 1), None
        upper = va >> 38
        if upper not in (0, (1 << 26) - 1):
            return "fault", FAULT_PAGE, None, None
        vpn = (va >> 12) & ((1 << 27) - 1)
        hits = [e for e in self.entries
                if e.tid == tid and (e.glob or e.asid == asid) and e.covers(vpn)]
        assert len(hits) <= 1, "model holds overlapping entries"
        if not hits:
            return "miss", FAULT_NONE, None, None
        e = hits[0]
        p = e.perm
        if priv == PRIV_U:
            user_ok = bit(p, PTE_U)
        else:
            user_ok = (not bit(p, PTE_U)) or sum_bit
        if store:
            kind_ok = bit(p, PTE_W)
        else:
            kind_ok = bit(p, PTE_R) or (bit(p, PTE_X) and mxr)
        if not (bit(p, PTE_V) and bit(p, PTE_A) and user_ok and kind_ok):
            return "fault", FAULT_PAGE, None, e
        if store and not bit(p, PTE_D):
            return "miss", FAULT_NONE, None, e
        keep = ~SIZE_MASK[e.size] & ((1 << 27) - 1)
        ppn = (e.ppn & ~keep) | (vpn & keep)
        return "hit", FAULT_NONE, ppn, e
