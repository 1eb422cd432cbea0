"""Cycle model of the load-address predictor, written from the interface guide."""

MASK64 = (1 << 64) - 1
INIT, TRANSIENT, STEADY = 0, 1, 2
STRIDE_BITS = 16
ENTRIES = 64


def entry_of(tid, slot, pc):
    return 32 * tid + 8 * slot + (((pc >> 1) & 7) ^ ((pc >> 4) & 7))


def tag_of(pc):
    return (pc >> 4) & 0xFFF


def at_or_younger(rob, flush_rob):
    return ((rob - flush_rob) & 0xFF) < 0x80


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class Entry:
    def __init__(self):
        self.valid = False
        self.tag = 0
        self.last = 0
        self.stride = 0
        self.state = INIT
        self.spec = 0
        self.synced = False
        self.pending = False
        self.young = None


class Record:
    def __init__(self):
        self.live = False
        self.entry = 0
        self.tag = 0
        self.train = False
        self.track = False
        self.pred = 0
        self.next = None
        self.marked = False
        self.tid = 0
        self.rob = 0


class LapModel:
    def __init__(self, lq_depth):
        self.entries = [Entry() for _ in range(ENTRIES)]
        self.records = [Record() for _ in range(lq_depth)]
        self.training = []

    def _copy_entry(self, n):
        e = self.entries[n]
        c = Entry()
        c.__dict__.update(e.__dict__)
        return c

    def _untrack(self, n, keep=()):
        for i, r in enumerate(self.records):
            if r.live and r.entry == n and i not in keep:
                r.track = False
        self.entries[n].young = None

    def step(self, disp, ctx_slot, pflush, commits, flush, mismatches, ctx_ready=(True, True)):
        """Advance one cycle. Returns the registered outputs seen in the next cycle.

        disp: two (valid, tid, rob, pc, lq_idx); ctx_slot: per-thread slot; pflush: (valid, tid,
        slot); commits: two (valid, lq_idx, va); flush: per-thread (valid, rob); mismatches: two
        (valid, lq_idx); ctx_ready: per thread, low while the current slot waits for its flush.
        """
        start = [self._copy_entry(n) for n in range(ENTRIES)]
        marked_threads = {r.tid for r in self.records if r.live and r.marked}

        # Work out the trainings first, because their effects decide whether a dispatch is tracked
        train_effects = self._train(marked_threads)
        rewritten = {n for n, kind, _, _ in train_effects if kind is not None}
        pflush_partition = (pflush[1], pflush[2]) if pflush[0] else None

        corrected = {n for n, kind, _, _ in train_effects if kind == "correct"}
        advances = {}

        # Dispatches read the entries as they stood at the start of the cycle
        outputs = []
        tracked_entries = []
        cancels = []
        for k, (valid, tid, rob, pc, idx) in enumerate(disp):
            if not valid:
                outputs.append((False, False, idx, 0))
                tracked_entries.append(None)
                continue
            slot = ctx_slot[tid]
            n = entry_of(tid, slot, pc)
            e0 = start[n]
            hit = ctx_ready[tid] and e0.valid and e0.tag == tag_of(pc)
            track = (hit and n not in rewritten and pflush_partition != (tid, slot)
                     and not e0.pending)
            if hit and e0.pending:
                cancels.append(n)
            if hit and n in corrected and pflush_partition != (tid, slot):
                advances[n] = advances.get(n, 0) + e0.stride
            pred = track and e0.state == STEADY and e0.synced
            va = e0.spec
            if track and k == 1 and tracked_entries[0] == n:
                va = (e0.spec + e0.stride) & MASK64
            r = self.records[idx]
            r.live, r.train, r.track, r.pred = True, True, track, va
            r.entry, r.tag, r.next, r.marked, r.tid, r.rob = n, tag_of(pc), None, False, tid, rob
            if track:
                e = self.entries[n]
                if k == 1 and tracked_entries[0] == n:
                    e.spec = (e0.spec + 2 * e0.stride) & MASK64
                    self.records[disp[0][4]].next = idx
                else:
                    e.spec = (e0.spec + e0.stride) & MASK64
                    if e0.young is not None and self.records[e0.young].live:
                        self.records[e0.young].next = idx
                e.young = idx
            tracked_entries.append(n if track else None)
            outputs.append((track, pred, idx, va if track else None))

        # Apply the trainings computed above
        self._apply_training(train_effects, advances)

        # Mismatches send a still-tracked entry to init
        for valid, idx in mismatches:
            r = self.records[idx]
            if valid and r.live and r.track:
                self.entries[r.entry].state = INIT

        # Repair step on the lowest marked record
        marked = [i for i, r in enumerate(self.records) if r.live and r.marked]
        if marked:
            s = marked[0]
            r = self.records[s]
            r.marked = False
            r.next = None
            e = self.entries[r.entry]
            if r.track and e.pending:
                e.spec = (r.pred + e.stride) & MASK64
                e.synced = True
                e.pending = False
                e.young = s

        # Cancellations by dispatches to pending entries
        for n in cancels:
            e = self.entries[n]
            e.pending = False
            e.synced = False
            self._untrack(n)

        # Repairs that found no survivor end
        for n in range(ENTRIES):
            if start[n].pending and (n >> 5) not in marked_threads:
                self.entries[n].pending = False
                self.entries[n].synced = False

        # Flush
        killed = set()
        for i, r in enumerate(self.records):
            valid, rob = flush[r.tid]
            if r.live and valid and at_or_younger(r.rob, rob) and not self._dispatched_now(i, disp):
                killed.add(i)
        if killed:
            for n, e in enumerate(self.entries):
                if e.young is not None and e.young in killed:
                    e.young = None
                    if e.synced:
                        e.pending = True
                        e.synced = False
                    else:
                        for i, r in enumerate(self.records):
                            if r.live and r.entry == n and i not in killed:
                                r.track = False
            for i, r in enumerate(self.records):
                if r.live and r.track and i not in killed and r.next is not None and r.next in killed:
                    r.marked = True

        # Context flush
        if pflush_partition is not None:
            tid, slot = pflush_partition
            for n in range(32 * tid + 8 * slot, 32 * tid + 8 * slot + 8):
                self.entries[n].valid = False
            for r in self.records:
                if r.live and (r.entry >> 3) == 4 * tid + slot:
                    r.train = False
                    r.track = False

        # Capture commits, then release committed and removed records
        self.training = []
        for valid, idx, va in commits:
            if valid:
                r = self.records[idx]
                if r.live and r.train:
                    self.training.append(dict(entry=r.entry, tag=r.tag, track=r.track, pred=r.pred,
                                              addr=va & MASK64, idx=idx))
                r.live = r.train = r.track = r.marked = False
        for i in killed:
            r = self.records[i]
            r.live = r.train = r.track = r.marked = False
        return outputs

    @staticmethod
    def _dispatched_now(idx, disp):
        return any(valid and lq == idx for valid, _, _, _, lq in disp)

    def _train(self, marked_threads):
        """Compute the trainings of this cycle in order without touching state."""
        effects = []
        view = {}
        for t in self.training:
            n = t["entry"]
            e = Entry()
            e.__dict__.update((view[n] if n in view else self.entries[n]).__dict__)
            kind = None
            track = t["track"] and not any(m == n and k is not None for m, k, _, _ in effects)
            if not e.valid or e.tag != t["tag"]:
                kind = "alloc"
                e.valid, e.tag, e.last, e.stride, e.state = True, t["tag"], t["addr"], 0, INIT
                e.spec = t["addr"]
                e.synced = e.pending = False
                e.young = None
            else:
                delta = signed64(t["addr"] - e.last)
                e.last = t["addr"]
                fits = -(1 << (STRIDE_BITS - 1)) <= delta < (1 << (STRIDE_BITS - 1))
                if fits and delta == e.stride:
                    e.state = TRANSIENT if e.state == INIT else STEADY
                    if track and (n >> 5) not in marked_threads:
                        e.synced = True
                        if t["addr"] != t["pred"]:
                            kind = "correct"
                            e.spec = (e.spec + t["addr"] - t["pred"]) & MASK64
                else:
                    kind = "restride"
                    e.stride = delta if fits else 0
                    e.state = INIT
                    e.synced = e.pending = False
            if e.young == t["idx"]:
                e.young = None
            view[n] = e
            effects.append((n, kind, e, t["idx"]))
        return effects

    def _apply_training(self, effects, advances):
        for n, kind, e, idx in effects:
            if kind == "correct":
                e.spec = (e.spec + advances.get(n, 0)) & MASK64
            cur = self.entries[n]
            # A dispatch in this cycle may have set a new youngest, which stays
            young = None if kind is not None or cur.young == idx else cur.young
            spec = e.spec if kind in ("correct", "alloc") else cur.spec
            cur.__dict__.update(e.__dict__)
            cur.spec = spec
            cur.young = young
            if kind is not None:
                for i, r in enumerate(self.records):
                    if r.live and r.entry == n:
                        r.track = False
