"""Cycle model of the predicted launch and its verification, written from the interface guide."""

NONE, ARMED, FLIGHT, SENT, DROPPED, FILL = range(6)
STATE_NAMES = ["none", "armed", "flight", "sent", "dropped", "fill"]
OPEN = (FLIGHT, SENT, DROPPED, FILL)

PARK_MISS = 6
FILL_HISTORY = 2
ROB_HALF = 0x80


def crosses_word(va, size):
    return (va & 7) + (1 << size) - 1 >= 8


class Entry:
    def __init__(self):
        self.state = NONE
        self.has_pred = False
        self.issued = False
        self.verify = False
        self.known = False
        self.match = False
        self.stale = False
        self.unread = False
        self.tid = 0
        self.rob = 0
        self.size = 3
        self.signed = 0
        self.va = 0
        self.mshr = 0


class Inputs:
    """What the bench drives in one cycle."""

    def __init__(self, depth):
        self.disp = []              # (idx, tid, rob, size, signed)
        self.lap = []               # (idx, launch, va)
        self.blocked = set()
        self.release = set()        # lq_freed: committed or flushed in the cycle before
        self.flush = None           # (tid, rob) of this cycle's flush
        self.take = [False, False]
        self.rec = []               # (port, idx, va)
        self.wbp = []               # (port, idx, sent, cause, mshr)
        self.wbx = []               # idx
        self.fill = None            # (mshr, error)
        self.discard = set()
        self.depth = depth


class Outputs:
    def __init__(self):
        self.lch = [None, None]     # idx of a valid offer
        self.verify = [False, False]
        self.mis = [None, None]
        self.done_vec = set()
        self.rerun_vec = set()
        self.ldvf = [None, None]    # (tid, rob, idx)
        self.addr_cand = {}
        self.unread = set()
        self.open = set()


class LqPredModel:
    def __init__(self, depth):
        self.depth = depth
        self.e = [Entry() for _ in range(depth)]
        self.offers = [None, None]
        self.cmp = [None, None]     # (idx, va)
        self.fills = [None] * FILL_HISTORY  # (mshr, error) or None per cycle, newest first
        self.reports = Outputs()

    # Combinational view of the current state

    def launchable(self, i, inp):
        """Pick rule: armed and let go by the issue rule, whether or not it is released now."""
        return self.e[i].state == ARMED and i not in inp.blocked

    def resolvable(self, i, inp):
        e = self.e[i]
        return e.verify and e.known and e.state in (SENT, DROPPED, FILL)

    def offers_now(self, inp):
        """An offer is driven while its entry is still armed."""
        return [k if k is not None and self.e[k].state == ARMED else None for k in self.offers]

    def flushed(self, i, inp):
        """The flush of this cycle removes the entry."""
        if inp.flush is None:
            return False
        tid, rob = inp.flush
        return self.e[i].tid == tid and ((self.e[i].rob - rob) & 0xFF) < ROB_HALF

    def look_verify(self, idx):
        """An issue recorded in the cycle before waits for its launch if it met one in FLIGHT or SENT."""
        return self.e[idx].verify

    def comb(self, inp, look):
        out = Outputs()
        out.lch = self.offers_now(inp)
        out.verify = [self.look_verify(idx) if idx is not None else None for idx in look]
        for port, cmp in enumerate(self.cmp):
            if cmp is not None:
                idx, va = cmp
                if self.e[idx].has_pred and self.e[idx].va != va:
                    out.mis[port] = idx
        out.unread = {i for i in range(self.depth) if self.e[i].unread}
        out.open = {i for i in range(self.depth) if self.e[i].state in OPEN}
        out.done_vec = self.reports.done_vec
        out.rerun_vec = self.reports.rerun_vec
        out.ldvf = self.reports.ldvf
        out.addr_cand = self.reports.addr_cand
        return out

    # Next state

    def step(self, inp):
        e = self.e
        nxt = [vars(x).copy() for x in e]
        recs = {idx for _, idx, _ in inp.rec}
        lowest_all = [i for i in range(self.depth) if self.launchable(i, inp) and i not in
                      [k for k in self.offers if k is not None]]
        lowest = lowest_all[:2]
        resolving = [i for i in range(self.depth) if self.resolvable(i, inp)][:2]

        # Resolve: completion only for sent data that matched and that the ordering search left alone
        reports = Outputs()
        replays = []
        done = []
        for idx in resolving:
            # A pick of an entry shown freed, or removed by this cycle's flush, reports nothing
            if idx in inp.release or self.flushed(idx, inp):
                continue
            x = e[idx]
            sent = x.state == SENT
            trusted = x.match and not x.stale and idx not in inp.discard
            if sent and trusted:
                done.append(idx)
                reports.done_vec.add(idx)
            else:
                reports.rerun_vec.add(idx)
            if sent and not trusted:
                replays.append(idx)
        reports.ldvf = [None, None]
        for slot, idx in enumerate(resolving):
            if idx in done:
                reports.ldvf[slot] = (e[idx].tid, e[idx].rob, idx)
        for idx in replays:
            tid = e[idx].tid
            held = reports.addr_cand.get(tid)
            if held is None or ((e[idx].rob - held) & 0xFF) >= ROB_HALF:
                reports.addr_cand[tid] = e[idx].rob

        # Prediction arms a load that has not been issued and fits in one word
        for idx, launch, va in inp.lap:
            if launch and idx not in inp.release and not e[idx].issued and idx not in recs:
                nxt[idx]["has_pred"] = True
                if not crosses_word(va, e[idx].size):
                    nxt[idx]["state"] = ARMED

        # Taken offers start a launch
        for port in range(2):
            if inp.take[port]:
                idx = self.offers[port]
                nxt[idx]["state"] = FLIGHT
                nxt[idx]["unread"] = True

        # The ordering search marks launches whose data may be stale
        for idx in inp.discard:
            if e[idx].state in (FLIGHT, SENT):
                nxt[idx]["stale"] = True

        # Writeback: data sent, a miss waits for its fill, anything else drops the launch
        for port, idx, sent, cause, mshr in inp.wbp:
            if e[idx].state != FLIGHT:
                continue
            if sent:
                nxt[idx]["state"] = SENT
                continue
            nxt[idx]["stale"] = False
            nxt[idx]["mshr"] = mshr
            seen = [err for m, err in self.fills_with(inp) if m == mshr]
            if cause != PARK_MISS or any(seen):
                nxt[idx]["state"] = DROPPED
            elif seen and not e[idx].verify:
                nxt[idx]["state"] = ARMED
            else:
                nxt[idx]["state"] = FILL

        # A fill relaunches its waiting launches
        if inp.fill is not None:
            mshr, error = inp.fill
            for i in range(self.depth):
                if e[i].state == FILL and not e[i].verify and e[i].mshr == mshr:
                    nxt[i]["state"] = DROPPED if error else ARMED

        # The core's issue withdraws a launch without data and waits for one that may send data
        for _, idx, _ in inp.rec:
            if e[idx].state in (ARMED, FILL, DROPPED):
                nxt[idx]["state"] = NONE
            elif e[idx].state in (FLIGHT, SENT):
                nxt[idx]["verify"] = True
                if nxt[idx]["state"] == ARMED:
                    nxt[idx]["state"] = DROPPED

        # The compare of the cycle after the issue
        for cmp in self.cmp:
            if cmp is not None:
                idx, va = cmp
                nxt[idx]["known"] = True
                nxt[idx]["match"] = e[idx].va == va

        # The launch state ends with the resolution, and its data counts as read when it matched,
        # whether or not this cycle's flush removes the load
        for idx in resolving:
            nxt[idx]["verify"] = False
            nxt[idx]["stale"] = False
            nxt[idx]["state"] = NONE
            x = e[idx]
            if x.state == SENT and x.match and not x.stale and idx not in inp.discard:
                nxt[idx]["unread"] = False

        for idx in inp.wbx:
            nxt[idx]["unread"] = False

        # The flush ends the launch state at once, and the other state when lq_freed shows it
        for i in range(self.depth):
            if self.flushed(i, inp):
                nxt[i].update(state=NONE, stale=False, unread=False)
        for idx in list(inp.release) + [d[0] for d in inp.disp]:
            nxt[idx].update(state=NONE, has_pred=False, issued=False, verify=False, known=False, stale=False,
                            unread=False)

        # An issue in the dispatch cycle belongs to the load dispatched now
        for _, idx, _ in inp.rec:
            nxt[idx]["issued"] = True

        # Fields written without reset
        for idx, tid, rob, size, signed in inp.disp:
            nxt[idx].update(tid=tid, rob=rob, size=size, signed=signed)
        for idx, launch, va in inp.lap:
            if launch:
                nxt[idx]["va"] = va

        # Offers: a refused offer keeps its slot; free slots take the lowest launchable entry of each thread,
        # or the lowest entries when only one thread has any, and a single free slot prefers the thread that
        # the kept offer does not serve
        now = self.offers_now(inp)
        keep = [now[k] is not None and not inp.take[k] and now[k] not in recs for k in range(2)]
        offers = [now[k] if keep[k] else None for k in range(2)]
        per_thread = [[i for i in lowest_all if e[i].tid == t][:1] for t in range(2)]
        if not keep[0] and not keep[1]:
            if per_thread[0] and per_thread[1]:
                offers = [per_thread[0][0], per_thread[1][0]]
            else:
                offers = (lowest + [None, None])[:2]
        elif not all(keep):
            free = 0 if not keep[0] else 1
            other = 1 - e[offers[1 - free]].tid
            offers[free] = per_thread[other][0] if per_thread[other] else (lowest[0] if lowest else None)

        self.cmp = [None, None]
        for port, idx, va in inp.rec:
            self.cmp[port] = (idx, va)
        self.fills = ([inp.fill] + self.fills)[:FILL_HISTORY]
        for i in range(self.depth):
            for key, value in nxt[i].items():
                setattr(e[i], key, value)
        self.offers = offers
        self.reports = reports
        return reports

    def fills_with(self, inp):
        """Fills of this cycle and the two before it."""
        return [f for f in [inp.fill] + self.fills if f is not None]
