# Flush, commit and pipe-pressure tests of tky_lsu

import random

import cocotb

from tky_top_env import ATOMIC_KINDS, LQ_IDX_W, OPERAND_NEVER, ROB_W, CoreConfig, ProgOp, TopEnv, bits, pack
from tky_l2_model import L2Config
from tky_ref_model import MASK64, PRIV_M, RPL_LDLD, RPL_NAMES, RPL_ORDER, SIZE_CODE
from tky_order_tests import train
from tky_spec_tests import Rounds, run_ops, stream, warm_lines
from tky_top_tests import (LQ_DEPTH, SEED, SQ_DEPTH, THREADS, junk_maker, lines_of, private_addresses,
                           random_program, stress_l2)

FLUSH_PA = 0x9000_0000
THREAD_STRIDE = 0x10_0000
ROUND_STRIDE = 0x1000

# Partition registers after reset
LQ_FLOOR = 8
SQ_FLOOR = 8
SQ_CAP = SQ_DEPTH - 8

# Bounds of the interface guide
OLDEST_BOUND = 256
FLOOR_BOUND = 64
FILL_PICK_BOUND = 8 + 20 + 4

# Lines that a thread's committed stores may still hold: six CSB entries and eight committed SQ entries,
# each of those split over two lines at most
HELD_STORE_LINES = 6 + 2 * 8

# Cycle positions swept against each event
FILL_OFFSETS = range(-2, 17)
LAUNCH_OFFSETS = range(1, 13)
DATA_OFFSETS = range(-2, 5)
AMO_OFFSETS = range(1, 21)
COMMIT_OFFSETS = range(-6, 5)
FINDER_AT = 3
COMMIT_AT = 6
DATA_DELAY = 12
LAUNCH_ISSUE_DELAY = 14
CAPACITY_SETTLE = 40
ROUND_LIMIT = 3000

# Pipe pressure
PRESSURE_LOADS = 900
PRESSURE_LINES = 16


def line_of(address):
    return address // 64


def region(tid, index=0):
    return FLUSH_PA + tid * THREAD_STRIDE + index * ROUND_STRIDE


def expected_capacity(pool):
    """Entries one thread can hold after reset with the other thread empty, from the partition rule."""
    depth, cap, floor = (LQ_DEPTH, LQ_DEPTH, LQ_FLOOR) if pool == "lq" else (SQ_DEPTH, SQ_CAP, SQ_FLOOR)
    reserve = floor if THREADS == 2 else 0
    return min(cap, depth - reserve)


class FlushWatch:
    """Checks beside the core model that nothing is reported for an op after the cycle of the flush that
    removed it, that order and load-load replays name loads that ran, that dispatches keep the partition rule,
    that a thread below its LQ floor gets a credit in time, and that each thread's oldest load finishes within
    the guide's bound."""

    def __init__(self, env, offer_removed=False, bound_oldest=False):
        self.env = env
        self.core = env.core
        self.offer_removed = offer_removed
        self.bound_oldest = bound_oldest
        self.rng = random.Random(SEED * 31 + 5)
        self.woken = [{}, {}]
        self.removed = {}
        self.reported = set()
        self.hooks = []
        self.forced = {}
        self.commit_cycle = {}
        self.reuse = []
        self.credit_wait = [None, None]
        self.credit_returns = []
        self.floor_wait = [0, 0]
        self.oldest = [None, None]
        self.delivered = {}
        self.deliveries = []
        self.snoops_taken = []
        self.writebacks = []
        self.last_flush = [None, None]
        self.store_lines = [[], []]
        self.counts = dict(flushes=0, removed=0, redispatched=0, offered_removed=0, removed_launches=0)
        self._drive = env.core.drive
        self._sample = env.core.sample
        self._flush_point = env.core._flush_point
        env.core.drive = self.drive
        env.core.sample = self.sample
        env.core._flush_point = self.flush_point

    def fail(self, key, text):
        if key in self.reported:
            return
        self.reported.add(key)
        self.env.error(f"flush watch: {text}")

    # Directed flushes

    def flush_at(self, tid, slot, cycle):
        """Flush the thread from slot in the given cycle, or at once if that cycle has passed."""
        self.forced[tid] = (cycle, slot)

    def flush_point(self, tid, now):
        core = self.core
        point = self._flush_point(tid, now)
        wanted = self.forced.get(tid)
        if wanted is not None and now >= wanted[0]:
            window = core.inflight[tid]
            target = wanted[1]
            if not any(s is target for s in window):
                del self.forced[tid]
            elif point is None or point[0] > window.index(target):
                del self.forced[tid]
                point = window.index(target), False, "directed"

        # Keep the offers of removed ops up in the flush cycle, because they may drop only in the next one
        if point is not None:
            removed = core.inflight[tid][point[0]:]
            offers = [core._sta_slot, core._std_slot] + list(core._issue_held)
            core._withdrawn.update(o for o in offers if o is not None and any(o is s for s in removed))
        return point

    # Drive side

    def drive(self):
        core = self.core
        now = self.env.cycle
        before = {}
        for tid in range(core.threads):
            for slot in core.inflight[tid]:
                if slot.lq_idx is not None:
                    before[("ld", tid, slot.lq_idx, slot.rob)] = slot
                if slot.sq_idx is not None:
                    before[("st", tid, slot.sq_idx, slot.rob)] = slot
        credit = int(self.env.dut.s_disp_ld_credit.value)
        self._drive()

        # Note removed ops and the flush point of each thread
        # Walk them in window order and not in set order, because string hashes change with every interpreter
        # and the offers of removed ops below must follow from the seed alone.
        removed = []
        for key, slot in before.items():
            if key in core.removed_now and getattr(slot, "removed_cycle", None) is None:
                slot.removed_cycle = now
                self.removed[(slot.tid, slot.rob)] = slot
                removed.append(slot)
        for tid in {slot.tid for slot in removed}:
            oldest = min((s for s in removed if s.tid == tid), key=lambda s: s.ref.seq)
            self.last_flush[tid] = (now, oldest.rob)
            self.counts["flushes"] += 1
        self.counts["removed"] += len(removed)
        self.counts["removed_launches"] += sum(1 for s in removed if s.launch_cycle is not None)

        # Note commits and the dispatches that take a freed entry again
        for slot in core._committed_now:
            slot.commit_cycle = now
            if slot.prog.kind == "store":
                self._note_store_lines(slot)
            if slot.prog.kind == "load":
                self.commit_cycle[slot.lq_idx] = now
                others = sum(1 for s in core.lq_owner.values() if s.tid != slot.tid)
                settled = core.threads == 1 or others >= LQ_FLOOR
                if bits(credit, slot.tid, 2) == 0 and self.credit_wait[slot.tid] is None and settled:
                    self.credit_wait[slot.tid] = now
        for slot in core.lq_owner.values():
            if slot.dispatch_cycle == now:
                freed = self.commit_cycle.pop(slot.lq_idx, None)
                if freed is not None:
                    self.reuse.append(now - freed)
                flushed = self.last_flush[slot.tid]
                if flushed is not None and flushed == (now - 1, slot.rob):
                    self.counts["redispatched"] += 1
        self._check_partition(now)
        self._check_credit(now, credit)
        if self.offer_removed and removed and self.rng.random() < 0.7:
            self._offer(removed)
        for hook in list(self.hooks):
            hook(now)

    def _note_store_lines(self, slot):
        held = self.store_lines[slot.tid]
        for pa, _ in slot.ref.parts:
            if line_of(pa) in held:
                held.remove(line_of(pa))
            held.append(line_of(pa))
        del held[:-HELD_STORE_LINES]

    def _check_partition(self, now):
        core = self.core
        pools = (("LQ", core.lq_owner, LQ_DEPTH, LQ_DEPTH, LQ_FLOOR), ("SQ", core.sq_owner, SQ_DEPTH, SQ_CAP, SQ_FLOOR))
        for name, owner, depth, cap, floor in pools:
            held = [0, 0]
            took = set()
            for slot in owner.values():
                # A completed fence or atomic may have left the queue before the core retires it
                if slot.prog.kind in ("fence",) + ATOMIC_KINDS and slot.completion is not None:
                    continue
                held[slot.tid] += 1
                if slot.dispatch_cycle == now:
                    took.add(slot.tid)
            for tid in took:
                reserve = max(held[1 - tid], floor) if core.threads == 2 else 0
                if held[tid] > cap or held[tid] + reserve > depth:
                    self.fail(("partition", name, now), f"thread {tid} holds {held[tid]} {name} entries after a "
                              f"dispatch in cycle {now}, the other thread {held[1 - tid]}: cap {cap}, other floor "
                              f"{floor}, depth {depth}")

    def _check_credit(self, now, credit):
        core = self.core
        for tid in range(core.threads):
            # Measure how long a commit takes to bring a load credit back to a full thread, which the guide
            # bounds only for a thread below its floor
            if self.credit_wait[tid] is not None and bits(credit, tid, 2):
                self.credit_returns.append(now - self.credit_wait[tid])
                self.credit_wait[tid] = None

            # Count the cycles a thread below its LQ floor goes without a credit
            held = sum(1 for slot in core.lq_owner.values() if slot.tid == tid)
            if held < LQ_FLOOR and bits(credit, tid, 2) == 0:
                self.floor_wait[tid] += 1
                if self.floor_wait[tid] > FLOOR_BOUND:
                    self.fail(("floor", tid), f"thread {tid} holds {held} LQ entries, below its floor, and has had no "
                              f"load credit for {self.floor_wait[tid]} cycles")
            else:
                self.floor_wait[tid] = 0

    def _offer(self, removed):
        """Offer removed ops on the free issue, store-address and store-data ports in the flush cycle. The block
        must ignore them. A store-data offer carries inverted data and a store-address offer the next line."""
        core = self.core
        dut = self.env.dut
        loads = [s for s in removed if s.prog.kind == "load" and s.issue_cycle is None]
        ports = [port for port in range(2) if not (core._issue_valid >> port) & 1]
        if loads and ports:
            chosen = list(core._issue_slots)
            port = ports[0]
            chosen[port] = self.rng.choice(loads)
            chosen[port].offered_removed = port
            dut.s_ldis_valid.value = core._issue_valid | (1 << port)
            dut.s_ldis_lq_idx.value = pack([s.lq_idx if s else 0 for s in chosen], LQ_IDX_W)
            dut.s_ldis_base.value = pack([s.base if s else 0 for s in chosen], 64)
            dut.s_ldis_offset.value = pack([s.offset if s else 0 for s in chosen], 12)
            dut.s_ldis_tid.value = pack([s.tid if s else 0 for s in chosen], 1)
            dut.s_ldis_rob.value = pack([s.rob if s else 0 for s in chosen], ROB_W)
            dut.s_ldis_size.value = pack([SIZE_CODE[s.prog.size] if s else 0 for s in chosen], 2)
            dut.s_ldis_signed.value = pack([int(s.prog.signed) if s else 0 for s in chosen], 1)
            self.counts["offered_removed"] += 1
        data = [s for s in removed if s.sq_idx is not None and s.prog.kind not in ("fence", "lr") and s.std_cycle is None]
        if data and core._std_slot is None:
            slot = self.rng.choice(data)
            dut.s_std_valid.value = 1
            dut.s_std_sq_idx.value = slot.sq_idx
            dut.s_std_data.value = ~slot.prog.data & MASK64
            self.counts["offered_removed"] += 1
        addresses = [s for s in removed if s.sq_idx is not None and s.prog.kind != "fence" and s.sta_cycle is None]
        if addresses and core._sta_slot is None:
            slot = self.rng.choice(addresses)
            dut.s_sta_valid.value = 1
            dut.s_sta_sq_idx.value = slot.sq_idx
            dut.s_sta_base.value = (slot.base + 64) & MASK64
            dut.s_sta_offset.value = slot.offset & 0xFFF
            self.counts["offered_removed"] += 1

    # Sample side

    def sample(self):
        now = self.env.cycle
        self._check_outputs(now)
        self._watch_l2(now)
        if self.bound_oldest:
            self._check_oldest(now)
        self._sample()

    def _live_load(self, tid, rob):
        if tid >= self.core.threads:
            return None
        index = self.core._slot_index(tid, rob)
        if index is None:
            return None
        slot = self.core.inflight[tid][index]
        return slot if slot.prog.kind == "load" else None

    @staticmethod
    def _gone_before(slot, now):
        cycle = getattr(slot, "removed_cycle", None)
        return cycle is not None and cycle < now

    def _check_outputs(self, now):
        dut = self.env.dut
        wake = int(dut.m_ldwk_valid.value)
        cancel = int(dut.m_ldcan_valid.value)
        result = int(dut.m_ldres_valid.value)
        for pipe in range(2):
            self.woken[pipe].pop(now - 4, None)
            if (wake >> pipe) & 1:
                self._check_wakeup(now, pipe, bits(int(dut.m_ldwk_tid.value), pipe, 1),
                                   bits(int(dut.m_ldwk_rob.value), pipe, ROB_W))
            for valid, age, name in ((cancel, 2, "cancel"), (result, 3, "result")):
                slot = self.woken[pipe].get(now - age)
                if (valid >> pipe) & 1 and slot is not None and self._gone_before(slot, now):
                    self.fail((name, pipe, now), f"pipe {pipe} {name} in cycle {now} for thread {slot.tid} ROB "
                              f"{slot.rob}, woken in cycle {now - age} and removed by the flush of cycle "
                              f"{slot.removed_cycle}")

        # Address matches and store completions
        verify = int(dut.m_ldvf_valid.value)
        for port in range(2):
            if (verify >> port) & 1:
                self._check_report(now, "address match", "ld", bits(int(dut.m_ldvf_tid.value), port, 1),
                                   bits(int(dut.m_ldvf_rob.value), port, ROB_W),
                                   bits(int(dut.m_ldvf_lq_idx.value), port, LQ_IDX_W), self.core.lq_owner, 4)
        if int(dut.m_stc_valid.value):
            self._check_report(now, "store completion", "st", int(dut.m_stc_tid.value), int(dut.m_stc_rob.value),
                               int(dut.m_stc_sq_idx.value), self.core.sq_owner, 2)
        self._check_replays(now)

    def _check_wakeup(self, now, pipe, tid, rob):
        slot = self._live_load(tid, rob)
        if slot is not None:
            issued = slot.issue_cycle is not None and slot.issue_cycle <= now - 1
            if not issued and slot.dispatch_cycle > now - 3:
                self.fail(("wakeup", pipe, now), f"pipe {pipe} wakeup in cycle {now} names thread {tid} ROB {rob}, "
                          f"whose op in flight was dispatched in cycle {slot.dispatch_cycle} and not yet issued")
                return
            slot.woken_count = getattr(slot, "woken_count", 0) + 1
            self.woken[pipe][now] = slot
            return
        gone = self.removed.get((tid, rob)) if tid < self.core.threads else None
        if gone is not None and gone.removed_cycle == now:
            self.woken[pipe][now] = gone
            return
        where = ""
        if gone is not None:
            where = (f", removed by the flush of cycle {gone.removed_cycle} (LQ {gone.lq_idx}, dispatched in cycle "
                     f"{gone.dispatch_cycle}, issued in cycle {gone.issue_cycle}, launched in cycle "
                     f"{gone.launch_cycle}, woken {getattr(gone, 'woken_count', 0)} times, pc {gone.prog.pc:#x}, "
                     f"offered on issue port {getattr(gone, 'offered_removed', None)} in the flush cycle)")
        self.fail(("wakeup", pipe, now), f"pipe {pipe} wakeup in cycle {now} for thread {tid} ROB {rob}, which is "
                  f"not in flight{where}")

    def _check_report(self, now, name, kind, tid, rob, index, owner, youngest):
        slot = owner.get(index)
        if slot is not None and slot.tid == tid and slot.rob == rob:
            if slot.dispatch_cycle > now - youngest:
                self.fail((name, now), f"{name} in cycle {now} for thread {tid} ROB {rob} index {index}, whose op in "
                          f"flight was dispatched in cycle {slot.dispatch_cycle}")
            return
        gone = self.removed.get((tid, rob)) if tid < self.core.threads else None
        if gone is not None and self._gone_before(gone, now):
            self.fail((name, now), f"{name} in cycle {now} for thread {tid} ROB {rob} index {index}, removed by the "
                      f"flush of cycle {gone.removed_cycle}")

    def _check_replays(self, now):
        dut = self.env.dut
        valid = int(dut.m_rpl_valid.value)
        for tid in range(self.core.threads):
            if not (valid >> tid) & 1:
                continue
            rob = bits(int(dut.m_rpl_rob.value), tid, ROB_W)
            cause = bits(int(dut.m_rpl_cause.value), tid, 2)
            if cause not in (RPL_ORDER, RPL_LDLD):
                continue
            index = self.core._slot_index(tid, rob)
            if index is None:
                continue
            slot = self.core.inflight[tid][index]
            if slot.prog.kind != "load" or not getattr(slot, "woken_count", 0):
                flushed = self.last_flush[tid]
                gone = self.removed.get((tid, rob))
                before = "" if gone is None else (f", the op it held before was removed in cycle {gone.removed_cycle} "
                                                  f"(LQ {gone.lq_idx}, woken {getattr(gone, 'woken_count', 0)} times)")
                self.fail(("replay", id(slot), cause), f"replay request with cause {RPL_NAMES[cause]} in cycle {now} "
                          f"names thread {tid} ROB {rob}, a {slot.prog.kind} dispatched in cycle "
                          f"{slot.dispatch_cycle} that has not entered a pipe, last flush of the thread "
                          f"{flushed}{before}")

    def _watch_l2(self, now):
        dut = self.env.dut
        for line, cycle in list(self.env.l2.grants.values()):
            if cycle is not None and self.delivered.get(line) != cycle:
                self.delivered[line] = cycle
                self.deliveries.append((cycle, line))
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value):
            self.snoops_taken.append((now, int(dut.s_l2_snp_addr.value)))
        if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value) and int(dut.m_l2_req_op.value) == 3:
            self.writebacks.append((now, int(dut.m_l2_req_addr.value)))

    def _check_oldest(self, now):
        core = self.core
        for tid in range(core.threads):
            window = core.inflight[tid]
            head = window[0] if window else None
            if (head is None or head.prog.kind != "load" or head.wrong_path or head.result is not None
                    or core.hold_commit[tid]):
                self.oldest[tid] = None
                continue
            if self.oldest[tid] is None or self.oldest[tid][0] is not head:
                self.oldest[tid] = [head, now]
            pending = core.replay[tid]
            if (pending is not None and pending.slot is head) or head.issue_cycle is None:
                self.oldest[tid][1] = now
                continue
            # Count from the last fill that the load may need, which includes the ownership fills of the
            # thread's committed stores, because a load stalled on a CSB entry or a page alias waits for the
            # in-order drain of every entry ahead of that one.
            needed = [line_of(pa) for pa, _ in head.ref.parts] + self.store_lines[tid]
            start = max([self.oldest[tid][1], head.issue_cycle] + [self.delivered.get(line, 0) for line in needed])
            if now - start > OLDEST_BOUND and ("oldest", id(head)) not in self.reported:
                lines = [line_of(pa) for pa, _ in head.ref.parts]
                self.fail(("oldest", id(head)), f"thread {tid} ROB {head.rob} (LQ {head.lq_idx}, va {head.va:#x}), its "
                          f"oldest load, issued in cycle {head.issue_cycle}, woken {getattr(head, 'woken_count', 0)} "
                          f"times, has had no result and no replay request for {now - start} cycles, last fill of its "
                          f"lines {[self.delivered.get(line) for line in lines]}, of its thread's store lines "
                          f"{max([self.delivered.get(line, 0) for line in self.store_lines[tid]], default=None)}")
                self.env.dump_state()

    def report(self, label):
        reuse = sorted(self.reuse)
        returns = sorted(self.credit_returns)
        self.env.log.info(f"{label}: {self.counts}")
        if reuse:
            self.env.log.info(f"{label}: LQ index dispatched again {reuse[0]} to {reuse[-1]} cycles after its commit, "
                              f"median {reuse[len(reuse) // 2]}, over {len(reuse)} dispatches")
        if returns:
            self.env.log.info(f"{label}: load credit back {returns[0]} to {returns[-1]} cycles after a commit of a "
                              f"full thread, over {len(returns)} commits")


def bare_env(dut, seed_offset=0, max_cycles=60000, l2_cfg=None, **core):
    core.setdefault("max_inflight", 128)
    core_cfg = CoreConfig(seed=SEED + seed_offset, **core)
    env = TopEnv(dut, threads=THREADS, seed=SEED + seed_offset, core_cfg=core_cfg,
                 l2_cfg=l2_cfg or L2Config(seed=SEED + seed_offset, latency=(3, 10)), max_cycles=max_cycles)
    for tid in range(env.threads):
        env.set_context(tid, priv=PRIV_M, sv39=False)
    return env


async def wait_until(env, condition, limit=ROUND_LIMIT, what="condition"):
    for _ in range(limit):
        if condition():
            return
        await env.wait_cycles(1)
    env.dump_state()
    raise AssertionError(f"waited {limit} cycles for {what}")


def live_slot(env, tid, prog):
    return next((s for s in env.core.inflight[tid] if s.prog is prog), None)


async def finish_round(env, limit=ROUND_LIMIT):
    env.core.append_fences()
    await env.run_until_done(max_cycles=limit)


# Capacity of the queues

async def queue_capacity(env, tid, pool):
    """Dispatch ops of one thread that stay uncommitted until the credits stop, and return how many it took."""
    core = env.core
    base = region(tid, 0x60)
    depth = LQ_DEPTH if pool == "lq" else SQ_DEPTH
    if pool == "lq":
        ops = [ProgOp("load", base + 8 * (k % 64), 8, delay=0) for k in range(depth + 8)]
    else:
        ops = [ProgOp("store", base + 8 * (k % 64), 8, data=k, addr_delay=0, data_delay=0) for k in range(depth + 8)]
    core.hold_commit[tid] = True
    core.load_program(tid, ops)
    last = -1
    settled = 0
    while settled < CAPACITY_SETTLE:
        await env.wait_cycles(1)
        count = len(core.inflight[tid])
        settled = settled + 1 if count == last else 0
        last = count
    core.hold_commit[tid] = False
    await finish_round(env, limit=4000)
    return last


async def check_capacity(env, label):
    """Each thread alone can take the LQ and SQ entries that the partition rule gives it."""
    failures = []
    for tid in range(env.threads):
        for pool in ("lq", "sq"):
            taken = await queue_capacity(env, tid, pool)
            want = expected_capacity(pool)
            env.log.info(f"{label}: thread {tid} took {taken} {pool.upper()} entries, rule gives {want}")
            if taken != want:
                failures.append(f"{label}: thread {tid} took {taken} {pool.upper()} entries, rule gives {want}")
    return failures


# Flush against a miss fill and the replay it wakes

async def directed_round(env, watch, tid, ops, place, what, hold=True):
    """Run one round whose hook picks the flush target and cycle. Commits wait for the flush when hold is
    set. Return the round's state."""
    state = {}

    def hook(now):
        place(now, state)
        target = state.get("target")
        if getattr(target, "removed_cycle", None) is not None and "flushed" not in state:
            state["flushed"] = now
            for op in ops:
                op.delay = 0 if op.delay == OPERAND_NEVER else op.delay
                op.data_delay = 0 if op.data_delay == OPERAND_NEVER else op.data_delay
            env.core.hold_commit[tid] = False

    env.core.hold_commit[tid] = hold
    watch.hooks.append(hook)
    env.core.load_program(tid, ops)
    await wait_until(env, lambda: "flushed" in state, what=what)
    env.core.hold_commit[tid] = False
    await finish_round(env)
    watch.hooks.remove(hook)
    return state


async def fill_round(env, watch, tid, index, offset, at_younger):
    line = region(tid, 1) + 64 * index
    env.l2.cfg.hold_lines.add(line_of(line))
    first = ProgOp("load", line, 8, delay=0, pc=0x9000 + 0x40 * index)
    second = ProgOp("load", line + 8, 4, delay=0, pc=0x9004 + 0x40 * index)
    store = ProgOp("store", line + 16, 8, data=0x5EED_0000 | index, addr_delay=0, data_delay=0, pc=0x9008)
    third = ProgOp("load", line + 16, 8, delay=2, pc=0x900C + 0x40 * index)

    # Release the line three cycles after its read is due, and flush at offset cycles from the release
    def place(now, state):
        requested = [req for req in env.l2.pending.values() if req[1] == line_of(line)]
        if "release" not in state and requested and now >= requested[0][2]:
            state["release"] = now + 3
        if "release" in state and now + 1 >= state["release"] and "released" not in state:
            env.l2.release(line_of(line))
            state["released"] = now
        target = live_slot(env, tid, second if at_younger else first)
        if "release" in state and target is not None and "target" not in state:
            watch.flush_at(tid, target, state["release"] + offset)
            state["target"] = target

    state = await directed_round(env, watch, tid, [first, second, store, third], place, "the flush at a fill")
    if "released" not in state:
        env.l2.release(line_of(line))
    fills = [cycle for cycle, filled in watch.deliveries if filled == line_of(line)]
    delivered = fills[0] if fills else None
    env.log.info(f"thread {tid} round {index}: line released in cycle {state.get('released')}, flush at the "
                 f"{'second' if at_younger else 'first'} load in cycle {state['target'].removed_cycle}, fill's last "
                 f"beat in cycle {delivered}")
    return None if delivered is None else state["target"].removed_cycle - delivered


@cocotb.test()
async def flush_fill_offsets(dut):
    """A load misses and waits for its fill while a younger load of the line waits with it. The thread is
    flushed at the first or the second load in every cycle from two before the fill's release to sixteen after,
    so the flush meets the fill, the wakeup of the waiting loads and their replays in every pipe stage."""
    env = bare_env(dut, seed_offset=3, operand_delay=(0, 0))
    watch = FlushWatch(env, offer_removed=True)
    await env.start()
    rounds = Rounds(env, "flush against a fill")
    seen = {}
    for tid in range(env.threads):
        index = 0
        for at_younger in (False, True):
            for offset in FILL_OFFSETS:
                achieved = await fill_round(env, watch, tid, index, offset, at_younger)
                rounds.count += 1
                index += 1
                if achieved is not None:
                    seen[achieved] = seen.get(achieved, 0) + 1
        env.log.info(f"thread {tid}: {index} rounds, flush minus last fill beat {dict(sorted(seen.items()))}")
    watch.report("flush against a fill")
    await env.finish()
    rounds.check()
    missing = [k for k in range(-1, 12) if k not in seen]
    assert not missing, f"no flush landed at {missing} cycles from the fill's last beat"


# Flush against a launch on a predicted address

@cocotb.test()
async def flush_launch_offsets(dut):
    """A steady stride load is dispatched with its issue late, so it is launched on its predicted address.
    The thread is flushed at the load, or at an older load, in every cycle from one to twelve after its
    dispatch, across the prediction, the launch, its pipe stages and the predicted result."""
    env = bare_env(dut, seed_offset=5, operand_delay=(0, 0))
    watch = FlushWatch(env, offer_removed=True)
    await env.start()
    rounds = Rounds(env, "flush against a launch")
    positions = {}
    launched = 0
    early = 0
    for tid in range(env.threads):
        base = region(tid, 8)
        await warm_lines(env, tid, [base + 64 * k for k in range(48)])
        pc = 0x9400 + 0x100 * tid
        address = await train(env, tid, pc, base, 8)
        for at_older in (False, True):
            for offset in LAUNCH_OFFSETS:
                older = ProgOp("load", base + 0x800 + 8 * offset, 8, delay=LAUNCH_ISSUE_DELAY, pc=0x9800 + 4 * offset)
                ops = [older] + stream(pc, address, 8, 3, LAUNCH_ISSUE_DELAY)
                probe = ops[2]
                address += 8 * 3

                def place(now, state, tid=tid, probe=probe, older=older, at_older=at_older, offset=offset):
                    slot = live_slot(env, tid, probe)
                    if slot is not None and "target" not in state:
                        target = live_slot(env, tid, older) if at_older else slot
                        watch.flush_at(tid, target, slot.dispatch_cycle + offset)
                        state["target"] = target
                        state["probe"] = slot

                state = await directed_round(env, watch, tid, ops, place, "the flush at a launch")
                rounds.count += 1
                slot = state["probe"]
                if slot.launch_cycle is None:
                    early += 1
                    continue
                launched += 1
                key = state["target"].removed_cycle - slot.launch_cycle
                positions[key] = positions.get(key, 0) + 1
        env.log.info(f"thread {tid}: flush minus launch cycle {dict(sorted(positions.items()))}")

        # Run the stream on after the flushes, so that its predictions come back
        await run_ops(env, tid, stream(pc, address, 8, 24, 4))
    watch.report("flush against a launch")
    env.log.info(f"{launched} flushed loads had been launched and {early} were flushed before a launch showed, "
                 f"{env.core.lap_stats['launches']} launches in all")
    await env.finish()
    rounds.check()
    assert launched >= 4 and early >= 4, f"{launched} flushed loads had been launched, {early} had not"
    assert min(positions) <= 2 and max(positions) >= 5, \
        f"flushes met launches only at {sorted(positions)} cycles after the launch"


# Issue against a launch

@cocotb.test()
async def issue_launch_offsets(dut):
    """Steady stride loads issued in every cycle from one to ten after their dispatch, so the issue meets the
    prediction's arrival, the launch pick, the launch in each pipe stage and its predicted result, on a
    matching and on a wrong predicted address. Every launch, match and replay is checked against the
    predictor model and every value against the reference model."""
    env = bare_env(dut, seed_offset=25, operand_delay=(0, 0))
    watch = FlushWatch(env)
    await env.start()
    outcomes = {}
    for tid in range(env.threads):
        base = region(tid, 12)
        await warm_lines(env, tid, [base + 64 * k for k in range(64)])
        pc = 0x9600 + 0x100 * tid
        address = await train(env, tid, pc, base, 8)
        for wrong in (False, True):
            for offset in range(1, 11):
                ops = stream(pc, address, 8, 3, offset - 1)
                address += 8 * 3
                if wrong:
                    ops[1].va += 0x40
                await run_ops(env, tid, ops)
                probe = ops[1]
                launched = bool(env.core.events(probe, "launch"))
                matched = bool(env.core.events(probe, "verified"))
                replays = [RPL_NAMES[cause] for _, cause in env.core.events(probe, "replay")]
                key = (offset, wrong)
                outcomes[key] = outcomes.get(key, []) + [(launched, matched, tuple(replays))]

                # Bring the stride back to the steady state after a wrong address
                if wrong:
                    address = await train(env, tid, pc, address, 8)
        env.log.info(f"thread {tid}: issue offset, wrong address -> (launched, matched, replays) "
                     f"{dict(sorted(outcomes.items()))}")
    watch.report("issue against a launch")
    await env.finish()
    launched = [key for key, runs in outcomes.items() if any(run[0] for run in runs)]
    quiet = [key for key, runs in outcomes.items() if not any(run[0] for run in runs)]
    assert launched and quiet, f"issues met launches only in {sorted(launched)}, never in {sorted(quiet)}"
    assert any(run[1] for key, runs in outcomes.items() if not key[1] for run in runs), \
        "no load issued on its predicted address completed from the launch"


# Flush against a store-data write

@cocotb.test()
async def flush_store_data_offsets(dut):
    """A store's data comes late and a younger load of its bytes waits for it. The thread is flushed at the
    store or at the load in every cycle from two before the data write to four after, and the removed ops are
    offered on the issue, store-address and store-data ports in the flush cycle, where the block must ignore
    them. The ops run again into the freed entries."""
    env = bare_env(dut, seed_offset=7, operand_delay=(0, 0))
    watch = FlushWatch(env, offer_removed=True)
    watch.rng = random.Random(SEED * 77)
    await env.start()
    rounds = Rounds(env, "flush against a store-data write")
    for tid in range(env.threads):
        base = region(tid, 2)
        await warm_lines(env, tid, [base + 64 * k for k in range(8)])
        for at_load in (False, True):
            for offset in DATA_OFFSETS:
                word = base + 64 * (offset % 8) + 8 * int(at_load)
                store = ProgOp("store", word, 8, data=0xD00D_0000_0000 | (tid << 16) | (offset & 0xFF),
                               addr_delay=0, data_delay=DATA_DELAY, pc=0x9A00)
                load = ProgOp("load", word, 8, delay=1, pc=0x9A04)
                after = ProgOp("store", word + 0x200, 8, data=offset & 0xFF, addr_delay=0, data_delay=0, pc=0x9A08)

                def place(now, state, tid=tid, store=store, load=load, at_load=at_load, offset=offset):
                    first = live_slot(env, tid, store)
                    younger = live_slot(env, tid, load)
                    if first is not None and younger is not None and "target" not in state:
                        watch.flush_at(tid, younger if at_load else first, first.data_at + offset)
                        state["target"] = younger if at_load else first
                        state["data_at"] = first.data_at

                state = await directed_round(env, watch, tid, [store, load, after], place, "the flush at a data write")
                rounds.count += 1
                env.log.info(f"thread {tid}: flush at the {'load' if at_load else 'store'} in cycle "
                             f"{state['target'].removed_cycle}, data due in cycle {state['data_at']}")
    watch.report("flush against a store-data write")
    await env.finish()
    rounds.check()
    assert watch.counts["offered_removed"] > 0, "no removed op was offered in its flush cycle"


# Flush against an atomic

@cocotb.test()
async def flush_atomic_offsets(dut):
    """An AMO on a word that younger loads and stores use. The younger ops are flushed in every cycle from
    one to twenty after the AMO's commit, while the AMO waits for the drain, runs and completes. Other
    AMOs are flushed before their commit in the cycles around its address and operand writes."""
    env = bare_env(dut, seed_offset=9, operand_delay=(0, 0))
    watch = FlushWatch(env, offer_removed=True)
    await env.start()
    rounds = Rounds(env, "flush against an atomic")
    for tid in range(env.threads):
        base = region(tid, 3)
        await warm_lines(env, tid, [base + 64 * k for k in range(8)])

        # Flush the younger ops after the AMO's commit. A store whose data waits keeps them uncommitted.
        for offset in AMO_OFFSETS:
            word = base + 64 * (offset % 8)
            amo = ProgOp("amo", word, 8, data=offset + 1, amo="add", addr_delay=0, data_delay=0, pc=0x9C04)
            blocker = ProgOp("store", word + 16, 8, data=0x7800 + offset, addr_delay=0, data_delay=OPERAND_NEVER,
                             pc=0x9C08)
            ops = [ProgOp("store", word + 8, 8, data=offset, addr_delay=0, data_delay=0, pc=0x9C00), amo, blocker,
                   ProgOp("load", word, 8, delay=0, pc=0x9C0C),
                   ProgOp("store", word, 4, data=0x7700 + offset, addr_delay=0, data_delay=1, pc=0x9C10),
                   ProgOp("load", word + 8, 8, delay=0, pc=0x9C14)]

            def place(now, state, tid=tid, amo=amo, blocker=blocker, offset=offset):
                atomic = live_slot(env, tid, amo)
                younger = live_slot(env, tid, blocker)
                cycle = getattr(atomic, "commit_cycle", None) if atomic is not None else None
                if cycle is not None and younger is not None and "target" not in state:
                    watch.flush_at(tid, younger, cycle + offset)
                    state["target"] = younger
                    state["commit"] = cycle

            state = await directed_round(env, watch, tid, ops, place, "the flush after an AMO's commit", hold=False)
            rounds.count += 1
            env.log.info(f"thread {tid}: AMO committed in cycle {state['commit']}, younger ops flushed in cycle "
                         f"{state['target'].removed_cycle}, AMO complete in {env.core.events(amo, 'completion')}")

        # Flush the AMO before its commit, around its address and operand writes
        for offset in range(0, 4):
            word = base + 0x400 + 64 * offset
            amo = ProgOp("amo", word, 8, data=0x100 + offset, amo="swap", addr_delay=offset % 2,
                         data_delay=1 - offset % 2, pc=0x9D00)
            ops = [amo, ProgOp("load", word, 8, delay=0, pc=0x9D04)]

            def place_amo(now, state, tid=tid, amo=amo, offset=offset):
                slot = live_slot(env, tid, amo)
                if slot is not None and "target" not in state:
                    watch.flush_at(tid, slot, slot.dispatch_cycle + 1 + offset)
                    state["target"] = slot

            await directed_round(env, watch, tid, ops, place_amo, "the flush of an AMO")
            rounds.count += 1
    watch.report("flush against an atomic")
    await env.finish()
    rounds.check()


# Commit in the cycle of a snoop or an eviction

def evict_line(tid, index, way):
    """A new line in the set of the round's line X, in a region no other round uses."""
    return FLUSH_PA + 0x400_0000 + tid * 0x100_0000 + 0x1000 * (8 * index + way) + 64 * index


def finding_events(env, watch, finder, x, since):
    """Cycles in which the L1 took a snoop of X's line, or sent the WriteBack of its eviction."""
    taken = watch.snoops_taken if finder == "snoop" else watch.writebacks
    return [cycle for cycle, line in taken if line == line_of(x) and cycle >= since]


async def commit_round(env, watch, rounds, tid, index, commit_at, finder, unread):
    """Loads A and C of line X have read data, B between them is held with its address unknown when unread is
    set. A's commit is released commit_at cycles after the round's start, the finding event starts three
    cycles after it, and B runs 20 cycles after both. C alone may be named, with cause load-load order, and
    only when B is unread. Return A's commit cycle minus the event's cycle."""
    core = env.core
    x = region(tid, 4) + 64 * index
    a = ProgOp("load", x, 8, delay=0, pc=0x9E00)
    b = ProgOp("load", region(tid, 5) + 64 * index, 8, delay=OPERAND_NEVER if unread else 0, pc=0x9E04)
    c = ProgOp("load", x + 8, 8, delay=0, pc=0x9E08)
    misses = []
    if finder == "eviction":
        misses = [ProgOp("load", evict_line(tid, index, way), 8, delay=OPERAND_NEVER, pc=0x9E10 + 4 * way)
                  for way in range(8)]
    core.hold_commit[tid] = True
    core.load_program(tid, [a, b, c] + misses)
    ran = (a, c) if unread else (a, b, c)
    await wait_until(env, lambda: all(s.result is not None for s in core.inflight[tid] if s.prog in ran)
                     and len(core.inflight[tid]) == 3 + len(misses), what="the loads of X")
    start = env.cycle
    state = {}

    def pump(now):
        # Start the finding event, then commit A at the planned cycle
        if now >= start + FINDER_AT and "finder" not in state:
            state["finder"] = now
            if finder == "snoop":
                env.l2.ext_update(line_of(x), lambda data: None)
        if now + 1 >= start + commit_at and "a" not in state:
            core.hold_commit[tid] = False
            state["a"] = live_slot(env, tid, a)

        # Let the misses issue with the finding event, and B once A is in and the event is seen
        for slot in core.inflight[tid]:
            if slot.issue_at >= OPERAND_NEVER and "finder" in state:
                if slot.prog is not b or now >= state.get("b_at", OPERAND_NEVER):
                    slot.issue_at = now + 1
        committed = getattr(state.get("a"), "commit_cycle", None) is not None
        seen = finding_events(env, watch, finder, x, start) or now > start + 400
        if committed and seen and "b_at" not in state:
            state["b_at"] = now + 20

    watch.hooks.append(pump)
    await wait_until(env, lambda: env.cycle > state.get("b_at", OPERAND_NEVER) + 2, what="A's commit and the event")
    watch.hooks.remove(pump)

    # Let every op issue at once from now on, including the ones that a replay dispatches again
    for op in [b] + misses:
        op.delay = 0
    for slot in core.inflight[tid]:
        slot.issue_at = min(slot.issue_at, env.cycle + 1)
    await finish_round(env)

    # Check the named loads against the rule
    rounds.count += 1
    committed = state["a"].commit_cycle
    events = finding_events(env, watch, finder, x, start)
    named = [cause for _, cause in core.events(c, "replay")]
    if core.events(a, "replay"):
        rounds.fail(f"thread {tid} round {index}: A was named after its commit")
    if not events:
        env.log.info(f"thread {tid} round {index}: the {finder} did not reach X")
        return None
    env.log.info(f"thread {tid} round {index}: A committed in cycle {committed}, {finder} of X in cycle {events[0]}, "
                 f"B {'unread' if unread else 'read'}, C named with {[RPL_NAMES[k] for k in named]}")
    if unread and RPL_LDLD not in named:
        rounds.fail(f"thread {tid} round {index} ({finder} in cycle {events[0]}, A committed in cycle {committed}): "
                    f"C has an older unread load of unknown address and was not named, replays "
                    f"{[RPL_NAMES[k] for k in named]}")
    if not unread and named:
        rounds.fail(f"thread {tid} round {index} ({finder} in cycle {events[0]}, A committed in cycle {committed}): "
                    f"C has no older unread load and was named with {[RPL_NAMES[k] for k in named]}")
    return committed - events[0]


async def commit_beside(dut, finder, seed_offset):
    # Fix the L2 latency, so that the eviction of each round comes at the same distance from its start
    l2_cfg = L2Config(seed=SEED + seed_offset, latency=(4, 4))
    env = bare_env(dut, seed_offset=seed_offset, operand_delay=(0, 0), l2_cfg=l2_cfg)
    watch = FlushWatch(env)
    await env.start()
    rounds = Rounds(env, f"commit beside a {finder}")
    seen = {}
    for tid in range(env.threads):
        count = 2 * len(COMMIT_OFFSETS) + 1
        x_lines = [region(tid, 4) + 64 * index for index in range(count)]
        await warm_lines(env, tid, x_lines)
        if finder == "eviction":
            # Make every X line dirty, so that its eviction sends a WriteBack
            await run_ops(env, tid, [ProgOp("store", line + 16, 8, data=line, addr_delay=0, data_delay=0)
                                     for line in x_lines])

        # Measure the event's distance from the round's start with A's commit held back
        distance = await commit_round(env, watch, rounds, tid, count - 1, 400, finder, True)
        distance = COMMIT_AT if distance is None else 400 - distance
        env.log.info(f"thread {tid}: the {finder} comes {distance} cycles after the round's start")
        index = 0
        for unread in (True, False):
            for offset in COMMIT_OFFSETS:
                achieved = await commit_round(env, watch, rounds, tid, index, distance + offset, finder, unread)
                index += 1
                if achieved is not None:
                    seen[achieved] = seen.get(achieved, 0) + 1
        env.log.info(f"thread {tid}: commit minus {finder} cycle {dict(sorted(seen.items()))}")
    watch.report(f"commit beside a {finder}")
    await env.finish()
    rounds.check()
    assert any(k < 0 for k in seen) and any(k > 0 for k in seen), \
        f"commits did not land on both sides of the {finder}: {sorted(seen)}"
    assert 0 in seen, f"no commit landed in the cycle of the {finder}: {sorted(seen)}"


@cocotb.test()
async def commit_beside_snoop(dut):
    """A load commits in each cycle from six before to four after the cycle in which the L1 takes a
    SnoopInvalidate of its line, as far as the commit can come before the snoop, while a younger load of the
    line has read data, with and without an older unread load of unknown address between them. Only the
    younger load may be named, with cause load-load order, and only when the unread load is there."""
    await commit_beside(dut, "snoop", 11)


@cocotb.test()
async def commit_beside_eviction(dut):
    """As commit_beside_snoop, with the eviction of the dirty line by eight younger misses to its set as the
    finding event."""
    await commit_beside(dut, "eviction", 13)


# Commit into a full LQ against a resolving store

async def finish_thread(env, tid, limit=ROUND_LIMIT):
    """Run one thread's program to its end while the other thread may hold ops."""
    program = env.core.programs[tid]
    if program and program[-1].kind != "fence":
        program.append(ProgOp("fence", index=len(program)))
    await wait_until(env, lambda: env.core.thread_done(tid), limit=limit, what=f"thread {tid} to finish")


@cocotb.test()
async def commit_full_lq_store_resolve(dut):
    """Load A commits while the LQ is full, the other thread holding its floor, so a younger load takes A's
    freed entry at once. A store of A's bytes, younger than A and older than the new load, resolves in each
    cycle from two before A's commit to five after. A is older than the store and the new load reads other
    bytes, so no order violation may be named."""
    env = bare_env(dut, seed_offset=15, operand_delay=(0, 0))
    watch = FlushWatch(env)
    await env.start()
    rounds = Rounds(env, "commit into a full LQ")
    capacity = expected_capacity("lq")
    same = 0
    for tid in range(env.threads):
        base = region(tid, 6)
        await warm_lines(env, tid, [base + 64 * k for k in range(16)])

        # Fill the other thread's floor with loads that wait for their commit
        other = 1 - tid
        if env.threads == 2:
            env.core.hold_commit[other] = True
            env.core.load_program(other, [ProgOp("load", region(other, 6) + 0x800 + 8 * k, 8, delay=0)
                                          for k in range(LQ_FLOOR)])
            await wait_until(env, lambda: len(env.core.inflight[other]) == LQ_FLOOR, what="the other thread's floor")
        for offset in range(-2, 6):
            word = base + 8 * (offset + 2)
            a = ProgOp("load", word, 8, delay=0, pc=0xA000)
            store = ProgOp("store", word, 8, data=0xF11_0000 | (tid << 8) | (offset & 0xFF),
                           addr_delay=OPERAND_NEVER, data_delay=0, pc=0xA004)
            fillers = [ProgOp("load", base + 0x200 + 8 * (k % 48), 8, delay=0, pc=0xA100 + 4 * k)
                       for k in range(capacity - 1)]
            reuse = ProgOp("load", base + 0x180 + 8 * (offset + 2), 8, delay=0, pc=0xA008)
            state = {}

            def plan(now, tid=tid, a=a, store=store, reuse=reuse, offset=offset, state=state):
                core = env.core
                first = live_slot(env, tid, a)
                loads = [s for s in core.inflight[tid] if s.prog.kind == "load"]
                if "commit" not in state and first is not None and first.result is not None and len(loads) >= capacity:
                    state["commit"] = now + 3
                    live_slot(env, tid, store).addr_at = now + 3 + offset
                    state["a"] = first
                if "commit" in state and now + 1 >= state["commit"]:
                    core.hold_commit[tid] = False
                new = live_slot(env, tid, reuse)
                if new is not None and "reuse" not in state:
                    state["reuse"] = (new.dispatch_cycle, new.lq_idx)

            env.core.hold_commit[tid] = True
            watch.hooks.append(plan)
            env.core.load_program(tid, [a, store] + fillers + [reuse])
            await wait_until(env, lambda: "reuse" in state and env.core.events(store, "sta"),
                             what="the reuse and the store address")
            watch.hooks.remove(plan)
            await finish_thread(env, tid)
            order = [cause for _, cause in env.core.events(reuse, "replay") + env.core.events(a, "replay")
                     if cause == RPL_ORDER]
            if order:
                rounds.fail(f"thread {tid} offset {offset}: an order violation named A or the load in its freed entry")
            first = state["a"]
            same += state["reuse"][1] == first.lq_idx
            env.log.info(f"thread {tid}: A (LQ {first.lq_idx}) committed in cycle {first.commit_cycle}, new load took "
                         f"LQ {state['reuse'][1]} in cycle {state['reuse'][0]}, store address written in cycle "
                         f"{env.core.events(store, 'sta')}")
            rounds.count += 1
        if env.threads == 2:
            env.core.hold_commit[other] = False
        await finish_round(env)
    watch.report("commit into a full LQ")
    await env.finish()
    rounds.check()
    assert same >= rounds.count // 2, f"the new load took A's entry in only {same} of {rounds.count} rounds"


# Oldest load behind a chain of store ownership misses

ALIAS_CHAIN_STORES = 7
ALIAS_CHAIN_LATENCY = 60
ALIAS_CHAIN_OFFSET = 0x40_0000


@cocotb.test()
async def oldest_load_behind_store_misses(dut):
    """Each thread commits seven stores to cold lines, so its CSB drains them one ownership miss at a time
    against an L2 that answers in 60 cycles. A load to a warm line, issued behind them, shares its VA bits 19:3
    with the last store, which lies 4 MiB away, so it waits on the page alias and then on that store's CSB entry. Its result must come
    within 256 cycles of the last fill of the lines its thread's stores need, and later than 256 cycles after
    its issue, which shows that it waited for the whole chain."""
    latency = (ALIAS_CHAIN_LATENCY, ALIAS_CHAIN_LATENCY)
    env = bare_env(dut, seed_offset=31, operand_delay=(0, 0), l2_cfg=L2Config(seed=SEED + 31, latency=latency))
    watch = FlushWatch(env, bound_oldest=True)
    await env.start()
    waits = []
    for tid in range(env.threads):
        page = region(tid, 24)
        target = page + 0xFC0 + 8 * tid
        await warm_lines(env, tid, [target])

        # Put every store on a line of its own in a page of its own, the last one at the load's VA bits 19:3
        stores = [ProgOp("store", page + 0x1000 * (1 + k) + 0x40 * k, 8, data=0x5A00 + 0x10 * tid + k,
                         pc=0xE000 + 4 * k, addr_delay=0, data_delay=0)
                  for k in range(ALIAS_CHAIN_STORES - 1)]
        stores.append(ProgOp("store", page + ALIAS_CHAIN_OFFSET + 0xFC0 + 8 * tid, 8, data=0x5AFF + tid,
                             pc=0xE040, addr_delay=0, data_delay=0))
        load = ProgOp("load", target, 8, pc=0xE080, delay=0)
        await run_ops(env, tid, stores + [load], max_cycles=4000)
        issue = env.core.events(load, "issue")
        result = env.core.events(load, "result")
        assert issue and result, f"thread {tid}: the load has no issue or no result"
        waits.append(result[-1][0] - issue[0])
        fill = max(watch.delivered.get(line_of(store.va), 0) for store in stores)
        env.log.info(f"thread {tid}: load issued in cycle {issue[0]}, result in cycle {result[-1][0]}, "
                     f"{waits[-1]} cycles after its issue and {result[-1][0] - fill} after the last store fill")
    watch.report("oldest load behind store misses")
    await env.finish()
    assert all(wait > OLDEST_BOUND for wait in waits), \
        f"a load waited only {min(waits)} cycles after its issue, so it did not wait for the drain chain"


# Full queues with commit and dispatch back to back

@cocotb.test()
async def queues_full_back_to_back(dut):
    """Both threads keep their LQ and SQ full: the core commits at a throttled rate, so every freed entry is
    taken again at once. Each thread alone takes its full share of both queues before and after the traffic,
    so no credit is lost, and no dispatch breaks the partition rule."""
    env = bare_env(dut, seed_offset=17, operand_delay=(0, 3), commit_rate=0.25,
                   l2_cfg=L2Config(seed=SEED + 17, latency=(3, 12), req_ready=0.8, gack_ready=0.8))
    watch = FlushWatch(env, bound_oldest=True)
    await env.start()
    failures = await check_capacity(env, "after reset")
    rng = random.Random(SEED * 401)
    programs = []
    for tid in range(env.threads):
        lines = [region(tid, 7) + 64 * k for k in range(24)]
        await warm_lines(env, tid, lines)
        ops = []
        for k in range(700):
            address = rng.choice(lines) + 8 * rng.randrange(8)
            if rng.random() < 0.6:
                ops.append(ProgOp("load", address, 8, signed=rng.random() < 0.3, pc=0xB000 + 4 * (k % 64)))
            else:
                ops.append(ProgOp("store", address, 8, data=rng.getrandbits(64), pc=0xB100 + 4 * (k % 64)))
        programs.append(ops)
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    env.core.append_fences()
    await env.run_until_done(max_cycles=40000)
    watch.report("full queues")
    failures += await check_capacity(env, "after the traffic")
    await env.finish()
    assert len(watch.credit_returns) >= 10, f"only {len(watch.credit_returns)} commits freed an entry of a full thread"
    assert not failures, failures[0]


# Pipe pressure

def pressure_issue(core, both):
    """Port 0 issues thread 0's oldest ready load in every cycle it has one. Port 1 takes thread 1's oldest ready
    load, or with both set, thread 0's next one."""

    def drive_issue(now, flushed):
        dut = core.dut
        ready = []
        for tid in range(2):
            ready.append([s for s in core.inflight[tid] if tid < core.threads and tid not in flushed
                          and s.prog.kind == "load" and s.issue_cycle is None and s.issue_at <= now
                          and s.dispatch_cycle < now] if tid < core.threads else [])
        chosen = [ready[0].pop(0) if ready[0] else None, None]
        if ready[1]:
            chosen[1] = ready[1].pop(0)
        elif both and ready[0]:
            chosen[1] = ready[0].pop(0)
        core._issue_slots = chosen
        core._issue_valid = sum(1 << port for port in range(2) if chosen[port] is not None)
        dut.s_ldis_lq_idx.value = pack([s.lq_idx if s else 0 for s in chosen], LQ_IDX_W)
        dut.s_ldis_base.value = pack([s.base if s else 0 for s in chosen], 64)
        dut.s_ldis_offset.value = pack([s.offset if s else 0 for s in chosen], 12)
        dut.s_ldis_tid.value = pack([s.tid if s else 0 for s in chosen], 1)
        dut.s_ldis_rob.value = pack([s.rob if s else 0 for s in chosen], ROB_W)
        dut.s_ldis_size.value = pack([SIZE_CODE[s.prog.size] if s else 0 for s in chosen], 2)
        dut.s_ldis_signed.value = pack([int(s.prog.signed) if s else 0 for s in chosen], 1)

    core._drive_issue = drive_issue


async def pipe_pressure(dut, both, seed_offset):
    env = bare_env(dut, seed_offset=seed_offset, max_cycles=80000, operand_delay=(0, 0),
                   l2_cfg=L2Config(seed=SEED + seed_offset, latency=(6, 20)))
    watch = FlushWatch(env, bound_oldest=True)
    await env.start()
    rng = random.Random(SEED * 503 + seed_offset)
    hot = [[region(tid, 9) + 64 * k for k in range(PRESSURE_LINES)] for tid in range(env.threads)]
    strided = []
    for tid in range(env.threads):
        await warm_lines(env, tid, hot[tid])
        base = region(tid, 10)
        await warm_lines(env, tid, [base + 64 * k for k in range(40)])
        pc = 0xC000 + 0x100 * tid
        strided.append((pc, await train(env, tid, pc, base, 8)))
    pressure_issue(env.core, both)

    # Mix hits issued at once, a stride stream issued late and misses to new lines of other sets
    programs = []
    misses = []
    for tid in range(env.threads):
        pc, address = strided[tid]
        ops = []
        for k in range(PRESSURE_LOADS):
            roll = k % 8
            if roll == 3:
                ops.append(ProgOp("load", address, 8, pc=pc, delay=16))
                address += 8
            elif roll == 6 and k % 16 == 6:
                miss = ProgOp("load", region(tid, 11) + 64 * (k // 16) + 0x1000 * (k // 1024), 8, pc=0xC800 + 4 * k,
                              delay=0)
                ops.append(miss)
                misses.append(miss)
            elif tid == 0 or roll in (0, 4):
                ops.append(ProgOp("load", rng.choice(hot[tid]) + 8 * rng.randrange(8), 8,
                                  pc=0xC400 + 4 * rng.randrange(64), delay=0))
        programs.append(ops)
    start = env.cycle
    launched_before = env.core.lap_stats["launches"]
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    env.core.append_fences()
    busy = [0, 0]
    cycles = 0

    async def count_busy():
        nonlocal cycles
        while not env.core.done():
            await env.wait_cycles(1)
            cycles += 1
            for port in range(2):
                busy[port] += (env.core._issue_valid >> port) & 1

    cocotb.start_soon(count_busy())
    await env.run_until_done(max_cycles=60000)
    elapsed = env.cycle - start
    launches = env.core.lap_stats["launches"] - launched_before

    # Check each miss's result against the pick bound, counted from its fill's last beat
    late = []
    for miss in misses:
        results = env.core.events(miss, "result")
        entry = env.core.events(miss, "entry")
        if not results or not entry:
            continue
        fills = [cycle for cycle, line in watch.deliveries if line == line_of(miss.va) and cycle >= entry[0]]
        if fills and results[-1][0] - fills[0] > FILL_PICK_BOUND:
            late.append((miss.va, fills[0], results[-1][0]))
    watch.report("pipe pressure")
    env.log.info(f"pipe pressure ({'both ports' if both else 'port 0'}): {elapsed} cycles, issue ports busy "
                 f"{busy[0]} and {busy[1]} of {cycles} cycles, {launches} launches, {len(misses)} misses, "
                 f"{len(late)} results later than {FILL_PICK_BOUND} cycles after their fill")
    for va, fill, result in late[:5]:
        env.log.error(f"miss at {va:#x}: fill delivered in cycle {fill}, result in cycle {result}")
    await env.finish()
    share = 0.4 if both else 0.7
    assert busy[0] >= share * cycles, f"port 0 issued in only {busy[0]} of {cycles} cycles"
    assert not late, f"{len(late)} loads waited longer than {FILL_PICK_BOUND} cycles after their fill"
    if not both:
        assert launches > 0, "no load was launched on a predicted address beside a busy issue port"


@cocotb.test()
async def pipe_pressure_one_port(dut):
    """The core issues a load of thread 0 on port 0 in every cycle while both threads' misses wait for their
    fills and their stride loads wait for a launch slot. Each waiting load gives its result within 32 cycles of
    its fill (fill written 8, woken, offered and picked 20, pipe 4), each thread's oldest load within 256 cycles,
    and launches use the pipe that the issues leave free."""
    await pipe_pressure(dut, both=False, seed_offset=19)


@cocotb.test()
async def pipe_pressure_both_ports(dut):
    """As pipe_pressure_one_port, with both issue ports busy in every cycle, so replays get their slots from the
    alternation between threads and the 16-cycle refusal rule, and launches may starve."""
    await pipe_pressure(dut, both=True, seed_offset=23)


# Random flush storms

def atomic_maker(private):
    def extra(rng, pc):
        address = rng.choice(private) + 8 * rng.randrange(8)
        roll = rng.random()
        if roll < 0.5:
            return ProgOp("amo", address, rng.choice((4, 8)), data=rng.getrandbits(64),
                          amo=rng.choice(("swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu")), pc=pc)
        if roll < 0.75:
            return ProgOp("lr", address, 8, pc=pc)
        return ProgOp("sc", address, 8, data=rng.getrandbits(64), pc=pc)
    return extra


async def flush_storm(dut, seed_offset, count, flush_rate):
    rng = random.Random(SEED * 613 + seed_offset)
    private = [private_addresses(region(tid, 16)) for tid in range(2)]
    shared = [region(0, 50) + 64 * k for k in range(8)]
    snoop_pa = private[0][:8] + private[1][:8] + shared
    l2_cfg = stress_l2(SEED + seed_offset, lines_of(snoop_pa), [])
    env = bare_env(dut, seed_offset=seed_offset, max_cycles=count * 300, l2_cfg=l2_cfg, flush_rate=flush_rate,
                   wrong_path_rate=0.02, flush_waits_for_offers=False, operand_delay=(0, 10))
    env.stall_limit = 2000
    watch = FlushWatch(env, offer_removed=True, bound_oldest=True)
    env.junk_gen = junk_maker(private)
    await env.start()
    failures = await check_capacity(env, "after reset")
    programs = []
    for tid in range(env.threads):
        ops = random_program(rng, tid, count, private[tid], shared=shared, extra=atomic_maker(private[tid]))

        # Put a stride load after every three random ops, so that launches meet the flushes
        strided = stream(0xD000 + 0x100 * tid, region(tid, 40), 8, count // 3, 6)
        mixed = []
        for index, op in enumerate(ops):
            mixed.append(op)
            if index % 3 == 2 and strided:
                mixed.append(strided.pop(0))
        programs.append(mixed)
    for tid in range(env.threads):
        env.core.load_program(tid, programs[tid])
    env.core.append_fences()
    await env.run_until_done(max_cycles=count * 250, report_every=2000)
    watch.report("flush storm")
    failures += await check_capacity(env, "after the storm")
    await env.finish()
    stats = env.core.stats
    env.log.info(f"flush storm: {stats}, launches {env.core.lap_stats['launches']}")
    assert watch.counts["flushes"] >= count // 10, f"only {watch.counts['flushes']} flushes"
    assert watch.counts["redispatched"] > 0, "no dispatch reused a flushed ROB index in the next cycle"
    assert not failures, failures[0]


@cocotb.test()
async def flush_storm_random(dut):
    """Random loads, stores, AMOs, LR/SC and fences with stride streams on both threads, flushed at a high rate
    with wrong-path ops, snoops and channel stalls, the removed ops offered in their flush cycle. Every result
    and completion is checked against the model and the flush rules, under a cycle watchdog."""
    await flush_storm(dut, 29, 600, 0.03)
