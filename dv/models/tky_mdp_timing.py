"""Trace-driven timing model of load speculation."""

import heapq
import random
from dataclasses import dataclass, field

from tky_mdp_model import RULE_PERFECT, WAIT_SET, MdpModel

# Pipe timing in cycles
ADDR_KNOWN = 2
DATA_KNOWN = 1
RESULT_LATENCY = 4
WAKE_LATENCY = 2
DATA_WAKE_LATENCY = 3
COMPLETION_LATENCY = 4
PREDICTION_READY = 2
LOAD_PIPES = 2
PICK_LATENCY = 1
TRAIN_LATENCY = 2
LQ_REOFFER = 3
SQ_RELEASE = 3
DRAIN_LATENCY = 6
REPLAY_DELAY = (1, 16)
WALK_LATENCY = (9, 18)
FILL_LATENCY = (12, 28)
L1_SETS = 64
L1_WAYS = 8
MAX_INFLIGHT = 96
OLD_STORE = -1


@dataclass(frozen=True)
class Build:
    name: str
    threads: int
    lq_depth: int
    sq_depth: int


BUILDS = {
    "default": Build("default", 2, 64, 48),
    "small": Build("small", 1, 32, 24),
}


@dataclass(eq=False)
class Op:
    """One dispatched instance of a trace load or store."""

    prog: object
    tid: int
    order: int
    dispatch: int
    is_load: bool
    start: int
    end: int
    issue_at: int = 0
    addr_at: int = 0
    data_at: int = 0
    known: int = None
    data: int = None
    completion: int = None
    store_tag: object = None
    prediction: object = None
    older: list = None
    awaited: set = None
    held: bool = False
    held_on: set = None
    issued: int = None
    unknown_at_issue: bool = False
    access: int = None
    result: int = None
    source: object = None
    pending_access: int = None
    waiting_on: object = None
    drained_at: int = None
    live: bool = True
    watchers: list = field(default_factory=list)


class Thread:
    def __init__(self, tid):
        self.tid = tid
        self.program = []
        self.next = 0
        self.window = []
        self.committed = []
        self.replay = None
        self.order = 0
        self.resume_at = 0


class TimingModel:
    """Dispatch, issue, parking, forwarding, violation search and replay of the trace programs on one
    build, with the dependence predictor given by an MdpModel."""

    def __init__(self, build, mdp=None, seed=1, cold=True):
        self.build = build
        self.cold = cold
        self.mdp = mdp or MdpModel(threads=build.threads)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.threads = [Thread(tid) for tid in range(build.threads)]
        self.lq_free = build.lq_depth
        self.sq_free = build.sq_depth
        self.releases = []
        self.events = []
        self.training = []
        self.issue_ready = []
        self.address_ready = []
        self.data_ready = []
        self.speculation_log = []
        self.replay_log = []
        self.early_loads = {}
        self.pipe_requests = []
        self.park_requests = []
        self.clears = []
        self.stats = dict(violations=0, parked=0, forwards=0, partial=0, data_waits=0, learned=0, lowered=0,
                          walks=0, misses=0, pipe_losses=0)
        self.violators = {}
        self.serial = 0
        self.round = 0
        self.pages = {}
        self.lines = [[] for _ in range(L1_SETS)]
        self.fills = {}

    # Program control

    def load_program(self, tid, ops, round_index=0):
        """Start a program on a thread. Every round maps fresh pages, so its translations and lines are
        cold."""
        thread = self.threads[tid]
        thread.program = list(ops)
        thread.next = 0
        self.round = round_index

    # Translation and L1 lines, cold at the start of each round

    def _translated(self, tid, address, now):
        """Cycle from which the page of an address is in the DTLB; a first touch starts a walk."""
        if not self.cold:
            return now
        page = (self.round, tid, address >> 12)
        ready = self.pages.get(page)
        if ready is None:
            ready = now + self.rng.randint(*WALK_LATENCY)
            self.pages[page] = ready
            self.stats["walks"] += 1
        return ready

    def _line_ready(self, tid, address, now):
        """Cycle from which a line is in the L1; a miss starts a fill and evicts the least recent way."""
        if not self.cold:
            return now
        line = (self.round, tid, address >> 6)
        ways = self.lines[(address >> 6) % L1_SETS]
        if line in ways:
            ways.remove(line)
            ways.append(line)
            return self.fills.get(line, now)
        self.stats["misses"] += 1
        if len(ways) == L1_WAYS:
            self.fills.pop(ways.pop(0), None)
        ways.append(line)
        ready = now + self.rng.randint(*FILL_LATENCY)
        self.fills[line] = ready
        return ready

    def done(self):
        return all(t.next >= len(t.program) and not t.window for t in self.threads)

    def run(self, max_cycles=2_000_000):
        first = self.cycle
        while not self.done():
            self.step()
            if self.cycle - first > max_cycles:
                raise RuntimeError(f"timing model made no end after {max_cycles} cycles")
        return first, self.cycle

    def idle(self, cycles):
        for _ in range(cycles):
            self.step()

    # One cycle

    def step(self):
        now = self.cycle
        if self.mdp.tick():
            self.clears.append(now)
        self._train(now)
        self._release(now)
        self._timed_events(now)
        flushed = self._flush(now)
        self._commit(now, flushed)
        self._dispatch(now, flushed)
        self._issue(now)
        self._store_ports(now)
        self._pipes(now)
        self.cycle += 1

    def _train(self, now):
        while self.training and self.training[0][0] <= now:
            _, _, tid, load_pc, store_pc, prediction = heapq.heappop(self.training)
            self.mdp.violation(tid, load_pc, store_pc, prediction=prediction)

    def _release(self, now):
        while self.releases and self.releases[0][0] <= now:
            _, _, kind = heapq.heappop(self.releases)
            if kind == "lq":
                self.lq_free += 1
            else:
                self.sq_free += 1

    def _ticket(self):
        """Tie-breaker for the event heaps, so that a run does not depend on object addresses."""
        self.serial += 1
        return self.serial

    def _schedule(self, cycle, action, op):
        heapq.heappush(self.events, (cycle, self._ticket(), action, op))

    def _timed_events(self, now):
        while self.events and self.events[0][0] <= now:
            _, _, action, op = heapq.heappop(self.events)
            if not op.live:
                continue
            if action == "access":
                if op.pending_access == now:
                    self.pipe_requests.append(op)
            elif action == "known":
                self._store_known(op, now)
            elif action == "pick":
                self._pick(op, now)

    # Replay and flush

    def _flush(self, now):
        flushed = set()
        for thread in self.threads:
            pending = thread.replay
            if pending is None or now < pending["due"]:
                continue
            load = pending["load"]
            index = thread.window.index(load)
            removed = thread.window[index:]
            thread.window = thread.window[:index]
            for op in removed:
                op.live = False
                heapq.heappush(self.releases, (now + LQ_REOFFER, self._ticket(), "lq" if op.is_load else "sq"))
            thread.next = load.prog.index
            thread.resume_at = now + 1
            thread.replay = None
            self.replay_log.append((pending["since"], now, thread.tid, load.prog.pc, pending["store"].prog.pc,
                                    load.prog.index))
            flushed.add(thread.tid)
        return flushed

    def _request_replay(self, load, store, now):
        thread = self.threads[load.tid]
        held = thread.replay
        if held is not None and held["load"].order <= load.order:
            return
        low, high = REPLAY_DELAY
        thread.replay = dict(load=load, store=store, since=now, due=now + self.rng.randint(low, high))

    # Commit

    def _commit(self, now, flushed):
        load_ports = 0
        store_ports = 0
        order = list(self.threads)
        if now % 2:
            order.reverse()
        for thread in order:
            if thread.tid in flushed:
                continue
            stores = 0
            barrier = thread.replay["load"] if thread.replay else None
            while thread.window:
                op = thread.window[0]
                if op is barrier:
                    break
                if op.is_load:
                    if op.result is None or op.result > now or load_ports == 2:
                        break
                    load_ports += 1
                    self._measure(op, now)
                    heapq.heappush(self.releases, (now + LQ_REOFFER, self._ticket(), "lq"))
                else:
                    if op.completion is None or op.completion > now or store_ports == 2 or stores == 2:
                        break
                    store_ports += 1
                    stores += 1
                    op.drained_at = now + DRAIN_LATENCY
                    self._line_ready(op.tid, op.start, now)
                    thread.committed.append(op)
                    self._drain_known(op)
                    heapq.heappush(self.releases, (now + SQ_RELEASE, self._ticket(), "sq"))
                thread.window.pop(0)
                op.live = False
            thread.committed = [s for s in thread.committed if s.drained_at > now]

    def _measure(self, load, now):
        """Log a committed load as the top-level testbench does: true alias with an older store in flight
        at dispatch, whether it met an unknown older store address, and whether it ran early."""
        alias = any(s.start < load.end and load.start < s.end for s in load.older)
        early = self._unknown_older(load, load.access)
        waited = early or load.unknown_at_issue
        self.speculation_log.append((now, load.tid, alias, waited, early, load.held_on is not None))
        self.early_loads[(load.tid, load.prog.index)] = early

    @staticmethod
    def _unknown_older(load, cycle):
        return any(s.known is None or s.known > cycle for s in load.older)

    # Dispatch

    def _dispatch(self, now, flushed):
        loads = 0
        store = False
        order = list(self.threads)
        self.rng.shuffle(order)
        for thread in order:
            if thread.tid in flushed or now < thread.resume_at:
                continue
            while thread.next < len(thread.program) and len(thread.window) < MAX_INFLIGHT:
                prog = thread.program[thread.next]
                if prog.kind == "load":
                    if loads == 2 or self.lq_free == 0:
                        break
                    loads += 1
                    self.lq_free -= 1
                else:
                    if store or self.sq_free == 0:
                        break
                    store = True
                    self.sq_free -= 1
                self._new_op(thread, prog, now)
                thread.next += 1

    def _new_op(self, thread, prog, now):
        thread.order += 1
        op = Op(prog, thread.tid, thread.order, now, prog.kind == "load", prog.va, prog.va + prog.size)
        if op.is_load:
            op.issue_at = now + 1 + prog.delay
            op.older = [s for s in thread.window if not s.is_load]
            op.prediction = self.mdp.load_dispatch(thread.tid, prog.pc)
            heapq.heappush(self.issue_ready, (op.issue_at, self._ticket(), op))
        else:
            op.addr_at = now + 1 + prog.addr_delay
            op.data_at = now + 1 + prog.data_delay
            op.store_tag = self.mdp.store_dispatch(thread.tid, prog.pc)
            heapq.heappush(self.address_ready, (op.addr_at, self._ticket(), op))
            heapq.heappush(self.data_ready, (op.data_at, self._ticket(), op))
        thread.window.append(op)

    # Load issue, park and wake

    def _issue(self, now):
        ready = []
        while self.issue_ready and self.issue_ready[0][0] <= now:
            ready.append(heapq.heappop(self.issue_ready)[2])
        ready = [op for op in ready if op.live]
        self.rng.shuffle(ready)
        for op in ready[2:]:
            heapq.heappush(self.issue_ready, (now + 1, self._ticket(), op))
        for op in ready[:2]:
            op.issued = now
            op.unknown_at_issue = self._unknown_older(op, now)

            # Park at E1 while an awaited store address is unknown. Until the prediction reaches the wait mask
            # the load waits for every older store, which a load issued right after dispatch never meets at E1.
            # A parked load still takes its pipe slot for the cycle.
            prediction = op.prediction
            early_e1 = now + 1 < op.dispatch + PREDICTION_READY
            if self.mdp.config.rule == RULE_PERFECT:
                awaited = {s for s in op.older if s.live and s.start < op.end and op.start < s.end
                           and (s.known is None or s.known > now)}
            else:
                awaited = {s for s in op.older if s.live and (early_e1 or prediction.waits_for(s.store_tag))
                           and (s.known is None or s.known > now)}
            if awaited:
                op.awaited = awaited
                op.held = prediction.kind == WAIT_SET and not early_e1
                op.held_on = set(awaited)
                self.stats["parked"] += 1
                for store in awaited:
                    store.watchers.append(op)
                self.park_requests.append(op)
            else:
                self.pipe_requests.append(op)

    def _pipes(self, now):
        """Give the two load pipes to the oldest requests, taking the threads in turn; a load that loses
        is parked and asks again in the next cycle."""
        requests = [op for op in self.pipe_requests if op.live]
        parking = set(self.park_requests)
        requests += self.park_requests
        self.pipe_requests = []
        self.park_requests = []
        if len(requests) > LOAD_PIPES:
            first = now % len(self.threads)
            requests.sort(key=lambda op: (op.order, (op.tid - first) % len(self.threads)))
            requests.sort(key=lambda op: (op.tid - first) % len(self.threads))
            chosen = []
            for rank in range(LOAD_PIPES):
                pool = [op for op in requests if op not in chosen]
                tids = sorted({op.tid for op in pool}, key=lambda tid: (tid - first - rank) % len(self.threads))
                chosen.append(min((op for op in pool if op.tid == tids[0]), key=lambda op: op.order))
            for op in requests:
                if op not in chosen and op not in parking:
                    op.pending_access = now + 1
                    self._schedule(now + 1, "access", op)
                    self.stats["pipe_losses"] += 1
            requests = chosen
        for op in requests:
            if op not in parking:
                self._access(op, now)

    def _wake(self, load, store, now):
        load.awaited.discard(store)
        if not load.awaited:
            load.pending_access = now + WAKE_LATENCY
            self._schedule(load.pending_access, "access", load)

    # Load access, forwarding and overlap

    def _candidate(self, load, now):
        """Youngest older store of the thread whose address is known and overlaps the load."""
        thread = self.threads[load.tid]
        index = thread.window.index(load)
        for op in reversed(thread.window[:index]):
            if not op.is_load and op.known is not None and op.known <= now and \
                    op.start < load.end and load.start < op.end:
                return op
        for op in reversed(thread.committed):
            if op.drained_at > now and op.start < load.end and load.start < op.end:
                return op
        return None

    def _access(self, load, now):
        load.pending_access = None

        # Replay after a walk
        translated = self._translated(load.tid, load.start, now)
        if translated > now:
            load.pending_access = translated + WAKE_LATENCY
            self._schedule(load.pending_access, "access", load)
            return
        candidate = self._candidate(load, now)
        if load.held:
            load.held = False
            prediction = load.prediction
            if candidate is not None and (candidate in load.held_on or prediction.waits_for(candidate.store_tag)):
                if self.mdp.load_overlapped(prediction, candidate.store_tag):
                    self.stats["learned"] += 1
            elif self.mdp.load_resolved_clear(prediction):
                self.stats["lowered"] += 1
        if candidate is not None:
            covers = candidate.start <= load.start and load.end <= candidate.end
            if not covers:
                self.stats["partial"] += 1
                load.pending_access = max(now + 1, (candidate.drained_at or 0) + 1) \
                    if candidate.drained_at is not None else None
                if load.pending_access is not None:
                    self._schedule(load.pending_access, "access", load)
                else:
                    load.waiting_on = ("drain", candidate)
                    candidate.watchers.append(load)
                return
            if candidate.data is None or candidate.data > now + 1:
                self.stats["data_waits"] += 1
                if candidate.data is not None:
                    load.pending_access = candidate.data + DATA_WAKE_LATENCY - 1
                    self._schedule(load.pending_access, "access", load)
                else:
                    load.waiting_on = ("data", candidate)
                    candidate.watchers.append(load)
                return
            self.stats["forwards"] += 1
            load.source = candidate if candidate.live else OLD_STORE
        else:
            # Replay after a fill
            filled = self._line_ready(load.tid, load.start, now)
            if filled > now:
                load.pending_access = filled + WAKE_LATENCY
                self._schedule(load.pending_access, "access", load)
                return
            load.source = None
        load.access = now
        load.result = now + RESULT_LATENCY + 1

    # Store address and data ports

    def _store_ports(self, now):
        for heap, kind in ((self.address_ready, "address"), (self.data_ready, "data")):
            ready = []
            while heap and heap[0][0] <= now:
                op = heapq.heappop(heap)[2]
                if op.live:
                    ready.append(op)
            if not ready:
                continue
            chosen = self.rng.choice(ready)
            for op in ready:
                if op is not chosen:
                    heapq.heappush(heap, (now + 1, self._ticket(), op))
            if kind == "address":
                chosen.known = max(now, self._translated(chosen.tid, chosen.start, now)) + ADDR_KNOWN
                self._schedule(chosen.known, "known", chosen)
            else:
                chosen.data = now + DATA_KNOWN
                self._data_known(chosen, now)
            if chosen.known is not None and chosen.data is not None:
                chosen.completion = max(chosen.known - ADDR_KNOWN + COMPLETION_LATENCY, chosen.data + 1)

    def _drain_known(self, store):
        for load in list(store.watchers):
            if load.live and load.waiting_on == ("drain", store):
                store.watchers.remove(load)
                load.waiting_on = None
                load.pending_access = store.drained_at + 1
                self._schedule(load.pending_access, "access", load)

    def _data_known(self, store, now):
        for load in list(store.watchers):
            if load.live and load.waiting_on == ("data", store):
                store.watchers.remove(load)
                load.waiting_on = None
                load.pending_access = store.data + DATA_WAKE_LATENCY - 1
                self._schedule(load.pending_access, "access", load)

    def _store_known(self, store, now):
        """The address is in the SQ: wake parked loads and search younger loads that read data."""
        for load in list(store.watchers):
            if not load.live:
                continue
            if load.awaited is not None and store in load.awaited:
                store.watchers.remove(load)
                self._wake(load, store, now)
        thread = self.threads[store.tid]
        index = thread.window.index(store)
        violator = None
        for op in thread.window[index + 1:]:
            if not op.is_load or op.access is None or op.access >= now:
                continue
            if not (store.start < op.end and op.start < store.end):
                continue
            source = op.source
            if source is not None and source is not OLD_STORE and source.order > store.order:
                continue
            violator = op
            break
        if violator is not None:
            self._schedule(now + PICK_LATENCY, "pick", store)
            self.violators[id(store)] = violator

    def _pick(self, store, now):
        load = self.violators.pop(id(store), None)
        if load is None or not load.live:
            return
        self.stats["violations"] += 1
        heapq.heappush(self.training, (now + TRAIN_LATENCY, self._ticket(), load.tid, load.prog.pc, store.prog.pc,
                                       load.prediction))
        self._request_replay(load, store, now + 1)

    # Figures

    def repeats(self, first_cycle=0, last_cycle=None):
        """Violations between two cycles split into first encounters of their load and store PCs in the
        thread's partition since the last clear, and repeats."""
        last = self.cycle if last_cycle is None else last_cycle
        clears = list(self.clears)
        seen = set()
        first = []
        again = []
        for since, _, tid, load_pc, store_pc, _ in sorted(self.replay_log):
            while clears and clears[0] < since:
                clears.pop(0)
                seen = set()
            pair = (tid, load_pc, store_pc)
            if first_cycle <= since < last:
                (again if pair in seen else first).append(pair)
            seen.add(pair)
        return first, again

    def figures(self, warmup_loads, tid=None, first_cycle=0, last_cycle=None):
        """Early share and violation replays per 1,000 loads, counted as the top-level testbench counts
        them: committed loads past the warm-up, and replays raised from the first of them on."""
        log = self.speculation_log
        last = self.cycle if last_cycle is None else last_cycle
        start = max(first_cycle, log[warmup_loads][0] if len(log) > warmup_loads else last)
        log = [e for e in log[warmup_loads:] if (tid is None or e[1] == tid) and first_cycle <= e[0] < last]
        candidates = [e for e in log if not e[2] and e[3]]
        early = sum(1 for e in candidates if e[4])
        contention = sum(1 for e in candidates if not e[4] and not e[5])
        violations = [r for r in self.replay_log if (tid is None or r[2] == tid) and start <= r[0] < last]
        return dict(loads=len(log), candidates=len(candidates), early=early, violations=len(violations),
                    contention=contention / len(candidates) if candidates else None,
                    share=early / len(candidates) if candidates else None,
                    per_thousand=1000.0 * len(violations) / len(log) if log else None,
                    pairs=[(r[3], r[4]) for r in violations])
