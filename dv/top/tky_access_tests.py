# Access outcome tests

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tky_l2_model import REQ_NAMES, REQ_WRITEBACK, SNP_INVAL, SNP_SHARED, SRSP_ACK, L2Config
from tky_ref_model import FAULT_NONE, MASK64, PRIV_M, PRIV_S
from tky_top_env import ROB_W, CoreConfig, ProgOp, TopEnv, bits
from tky_walker_model import WalkerConfig

SEED = int(os.environ.get("TKY_SEED", "1"))
THREADS = int(os.environ.get("TKY_THREADS", "2"))
LQ_DEPTH = int(os.environ.get("TKY_LQ_DEPTH", "64"))
SQ_DEPTH = int(os.environ.get("TKY_SQ_DEPTH", "48"))
MSHR_COUNT = int(os.environ.get("TKY_MSHR_COUNT", "16"))

# Physical regions
ISSUE_PA = 0x8800_0000
WALK_PA = 0x9000_0000
LR_PA = 0x9800_0000
WBB_PA = 0x8A00_0000
LOCK_PA = (0x8C00_0000, 0x8E00_0000)

# Virtual layout of the walk tests, one region per page kind
HOME_VA = 0x0080_0000
KIND_VA = {"good": 0x0100_0000, "clean": 0x0200_0000, "access": 0x0300_0000, "unmapped": 0x0400_0000}
KIND_PAGES = 160
WALK_ASID = 7

# A virtual address whose bits 63:39 differ from bit 38 faults without a walk
NONCANONICAL_VA = 0x0000_0080_0000_0000

# Page offset of L1 set 8
SET8 = 8 * 64
SETS = 64

# Encodings of tky_mem_defs.vh and tky_lsu_defs.vh
MSHR_EVICT = 1
MSHR_EVICTING = 2
MESI_M = 3

# An SC committed this many cycles after its LR completed reaches the line inside the LR window
SC_WINDOW = 48


def vpn_of(va):
    return (va >> 12) & ((1 << 27) - 1)


class PortMonitor:
    """Record walks, L2 requests and snoops at the ports, and check every load result and store-slot
    completion against the translation of its own access."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.walk_requests = []
        self.walk_responses = []
        self.l2_requests = []
        self.snoops = []
        self.snoop_answers = []
        self.mismatches = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            self._sample_walks()
            self._sample_l2()
            self._check_results()
            self._check_completion()

    def _sample_walks(self):
        dut = self.dut
        now = self.env.cycle
        if int(dut.m_tlb_req_valid.value) and int(dut.m_tlb_req_ready.value):
            self.walk_requests.append((now, int(dut.m_tlb_req_id.value), int(dut.m_tlb_req_tid.value),
                                       int(dut.m_tlb_req_vpn.value), int(dut.m_tlb_req_write.value)))
        if int(dut.s_tlb_rsp_valid.value) and int(dut.s_tlb_rsp_ready.value):
            self.walk_responses.append((now, int(dut.s_tlb_rsp_id.value), int(dut.s_tlb_rsp_fault.value)))

    def _sample_l2(self):
        dut = self.dut
        now = self.env.cycle
        if int(dut.m_l2_req_valid.value) and int(dut.m_l2_req_ready.value) and int(dut.m_l2_req_last.value):
            self.l2_requests.append((now, int(dut.m_l2_req_op.value), int(dut.m_l2_req_addr.value)))
        if int(dut.s_l2_snp_valid.value) and int(dut.s_l2_snp_ready.value):
            self.snoops.append((now, int(dut.s_l2_snp_op.value), int(dut.s_l2_snp_addr.value)))
        if int(dut.m_l2_srsp_valid.value) and int(dut.m_l2_srsp_ready.value) and int(dut.m_l2_srsp_last.value):
            self.snoop_answers.append((now, int(dut.m_l2_srsp_op.value), int(dut.m_l2_srsp_state.value),
                                       int(dut.m_l2_srsp_addr.value)))

    def _expect(self, slot, fault, data, where):
        """A fault must be the one of the op's own page and access type, with its own address."""
        want = slot.ref.fault
        want_fault = want.fault if want is not None else FAULT_NONE
        if fault == want_fault and (fault == FAULT_NONE or (data & MASK64) == want.value):
            return
        seen = f"fault {fault}" + (f" at {data & MASK64:#x}" if fault else "")
        text = (f"{where} thread {slot.tid} ROB {slot.rob} {slot.prog.kind} va "
                f"{slot.va:#x}: {seen}, its own translation gives "
                f"{'no fault' if want is None else f'fault {want.fault} at {want.value:#x}'}")
        self.mismatches.append(text)
        self.env.error(text)

    def _check_results(self):
        dut = self.dut
        core = self.env.core
        valid = int(dut.m_ldres_valid.value)
        pred = int(dut.m_ldres_pred.value)
        for pipe in range(2):
            if not (valid >> pipe) & 1 or (pred >> pipe) & 1:
                continue
            tid = bits(int(dut.m_ldres_tid.value), pipe, 1)
            rob = bits(int(dut.m_ldres_rob.value), pipe, ROB_W)
            slot = core.lq_owner.get(bits(int(dut.m_ldres_lq_idx.value), pipe, 6))
            if slot is None or slot.tid != tid or slot.rob != rob:
                continue
            self._expect(slot, bits(int(dut.m_ldres_fault.value), pipe, 2),
                         bits(int(dut.m_ldres_data.value), pipe, 64), f"pipe {pipe} result of")

    def _check_completion(self):
        dut = self.dut
        if not int(dut.m_stc_valid.value):
            return
        slot = self.env.core.sq_owner.get(int(dut.m_stc_sq_idx.value))
        if slot is None or slot.tid != int(dut.m_stc_tid.value) or slot.rob != int(dut.m_stc_rob.value):
            return
        if slot.prog.kind == "fence":
            return
        self._expect(slot, int(dut.m_stc_fault.value), int(dut.m_stc_data.value), "completion of")

    # Walk queries

    def walk(self, tid, va, write, after=0):
        """Return (request cycle, slot, response cycle, fault) of the first walk of va's page from cycle
        after on, with the response None while it is out."""
        for cycle, ident, thread, vpn, intent in self.walk_requests:
            if cycle < after or thread != tid or vpn != vpn_of(va) or (write is not None and intent != write):
                continue
            for answered, slot, fault in self.walk_responses:
                if slot == ident and answered > cycle:
                    return cycle, ident, answered, fault
            return cycle, ident, None, None
        return None


def access_env(dut, seed_offset, walker_latency=(3, 12), l2_cfg=None, max_cycles=60000, redispatch_delay=0):
    core_cfg = CoreConfig(seed=SEED + seed_offset, operand_delay=(0, 4), redispatch_delay=redispatch_delay)
    walker_cfg = WalkerConfig(seed=SEED + seed_offset, latency=walker_latency)
    env = TopEnv(dut, threads=THREADS, seed=SEED, core_cfg=core_cfg, walker_cfg=walker_cfg,
                 l2_cfg=l2_cfg or L2Config(seed=SEED + seed_offset, latency=(4, 16)), max_cycles=max_cycles)
    return env


def bare_setup(env):
    for tid in range(env.threads):
        env.set_context(tid, priv=PRIV_M, sv39=False)


def walk_setup(env):
    """S mode, Sv39, a home page and pages of each kind at the same VAs in every thread."""
    for tid in range(env.threads):
        pages = env.ref.pages[tid]
        base = WALK_PA + tid * 0x0100_0000
        pages.map(HOME_VA, base, perm="rwad")
        for index in range(KIND_PAGES):
            offset = (index + 1) * 0x1000
            pages.map(KIND_VA["good"] + offset, base + 0x0010_0000 + offset, perm="rwad")
            pages.map(KIND_VA["clean"] + offset, base + 0x0020_0000 + offset, perm="rwa", refuse_d=True)
            pages.map(KIND_VA["access"] + offset, base + 0x0030_0000 + offset, perm="rwad", access_fault=True)
        env.set_context(tid, priv=PRIV_S, sv39=True, asid=WALK_ASID)
        env.load_pages(tid)


class PagePool:
    """Hand out each page once, so that every access misses the DTLB."""

    def __init__(self):
        self.next = {kind: 1 for kind in KIND_VA}

    def take(self, kind):
        index = self.next[kind]
        assert index <= KIND_PAGES, f"out of {kind} pages"
        self.next[kind] += 1
        return KIND_VA[kind] + index * 0x1000


async def run_round(env, tid, ops, max_cycles=4000):
    env.core.load_program(tid, ops)
    env.core.append_fences()
    await env.run_until_done(max_cycles=max_cycles)


def committed_value(env, prog):
    for _, _, done, value, _ in reversed(env.core.commit_log):
        if done is prog:
            return value
    return None


def check_clean(env, monitor):
    assert not monitor.mismatches, monitor.mismatches[0]
    assert not env.errors, env.errors[0]


# Issue in the dispatch cycle

async def same_cycle_pair(env, tid, address, data, addr_delay):
    """Dispatch store and load to one address in one cycle, issue the load in that cycle, and return the
    load with its dispatch and issue cycles."""
    store = ProgOp("store", address, 8, data=data, addr_delay=addr_delay, data_delay=0, pc=0x2000)
    load = ProgOp("load", address, 8, delay=-1, pc=0x2004)
    await run_round(env, tid, [store, load])
    dispatched = env.core.events(load, "dispatch")
    issued = env.core.events(load, "issue")
    return load, dispatched, issued


@cocotb.test()
async def issue_in_dispatch_cycle(dut):
    """A store and a load of its address dispatched in one cycle, the load issued in that cycle and the store
    address sent a few cycles later: the load returns the store's data, also when the LQ entry last held a
    load of another address."""
    env = access_env(dut, 401)
    bare_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    rng = random.Random(SEED * 100 + 401)
    lines = [ISSUE_PA + 0x40 * k for k in range(32)]
    others = [ISSUE_PA + 0x4000 + 0x40 * k for k in range(32)]

    # Bring the lines into the L1 with stores, so that the first pairs find LQ entries never used
    for tid in range(env.threads):
        await run_round(env, tid, [ProgOp("store", line + 8 * tid, 8, data=rng.getrandbits(64), addr_delay=0,
                                          data_delay=0) for line in lines + others])
    env.log.info(f"cycle {env.cycle}: {len(lines + others)} lines in the L1")

    same_cycle = 0
    for round_index in range(24):
        tid = round_index % env.threads
        address = rng.choice(lines) + 8 * rng.randrange(8)
        data = rng.getrandbits(64)

        # Give every LQ entry a load of another address first, from the second half on
        if round_index >= 12:
            filler = [ProgOp("load", rng.choice(others) + 8 * rng.randrange(8), 8, delay=0)
                      for _ in range(LQ_DEPTH // 4)]
            await run_round(env, tid, filler)
        addr_delay = 1 + round_index % 5
        load, dispatched, issued = await same_cycle_pair(env, tid, address, data, addr_delay)
        value = committed_value(env, load)
        env.log.info(f"round {round_index} thread {tid}: load of {address:#x} dispatched {dispatched} issued "
                     f"{issued}, store address {addr_delay + 1} cycles after dispatch, value "
                     f"{value if value is None else hex(value)}")
        same_cycle += bool(dispatched and issued and issued[0] == dispatched[0])
        assert value == data, f"round {round_index}: load returned {value}, the store wrote {data:#x}"
    check_clean(env, monitor)
    await env.finish()
    assert same_cycle == 24, f"only {same_cycle} of 24 loads were issued in their dispatch cycle"


# Walks

@cocotb.test()
async def walk_write_intent_join(dut):
    """A load that waits for a store's write-intent walk of its page, which the walker refuses because it
    does not set D, completes with data; the store takes the page fault."""
    env = access_env(dut, 411, walker_latency=(16, 16))
    walk_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    pool = PagePool()
    joined = 0
    for round_index in range(24):
        tid = round_index % env.threads
        page = pool.take("clean")
        gap = 1 + (round_index // 2) % 10
        store = ProgOp("store", page + 0x10, 8, data=0x5A00 + round_index, addr_delay=0, data_delay=0)
        load = ProgOp("load", page + 0x18, 8, delay=gap)
        blocker = ProgOp("load", HOME_VA + 8 * (round_index % 8), 8, delay=40)

        # Place the load before the store in even rounds and after it in odd rounds
        ops = [blocker, load, store] if round_index % 2 == 0 else [blocker, store, load]
        await run_round(env, tid, ops)
        walk = monitor.walk(tid, page, 1)
        issued = env.core.events(load, "issue")
        value = committed_value(env, load)
        env.log.info(f"round {round_index} thread {tid}: write-intent walk {walk}, load issued {issued}, "
                     f"value {value if value is None else hex(value)}, store completions "
                     f"{env.core.events(store, 'completion')}")
        if walk is not None and walk[2] is not None and issued and walk[0] <= issued[0] < walk[2] - 2:
            joined += 1
        assert value is not None, f"round {round_index}: the load did not commit"
    check_clean(env, monitor)
    await env.finish()
    assert joined >= 4, f"only {joined} loads were issued while the store's write-intent walk was out"


async def slot_reuse_round(env, monitor, tid, first_kind, pool, gap, first_older, round_index):
    """Two stores whose walks follow each other: the first to a page of first_kind, the second to a good page
    with its address gap cycles later; return whether the second walk took the first walk's slot after its
    answer."""
    first_page = pool.take(first_kind)
    second_page = pool.take("good")
    first = ProgOp("store", first_page + 0x20, 8, data=0x1100 + round_index, addr_delay=0, data_delay=0)
    second = ProgOp("store", second_page + 0x28, 8, data=0x2200 + round_index, addr_delay=gap, data_delay=0)
    blocker = ProgOp("load", HOME_VA + 8 * (round_index % 8), 8, delay=60)
    ops = [blocker, first, second] if first_older else [blocker, second, first]
    start = env.cycle
    await run_round(env, tid, ops)
    walk_first = monitor.walk(tid, first_page, None, start)
    walk_second = monitor.walk(tid, second_page, None, start)
    env.log.info(f"round {round_index} thread {tid} {first_kind} {'older' if first_older else 'younger'} gap "
                 f"{gap}: first walk {walk_first}, second walk {walk_second}, second store completions "
                 f"{env.core.events(second, 'completion')}")
    return (walk_first is not None and walk_second is not None and walk_first[2] is not None
            and walk_second[1] == walk_first[1] and walk_second[0] >= walk_first[2])


@cocotb.test()
async def walk_slot_reuse(dut):
    """Two stores of one thread whose walks use one walk slot one after the other: the second takes the
    outcome of its own good page, not the fault of the first walk."""
    env = access_env(dut, 421, walker_latency=(10, 10))
    walk_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    pool = PagePool()
    reused = 0
    round_index = 0
    for first_kind in ("access", "clean", "unmapped"):
        for first_older in (True, False):
            for gap in range(2, 24, 3):
                reused += await slot_reuse_round(env, monitor, round_index % env.threads, first_kind, pool, gap,
                                                 first_older, round_index)
                round_index += 1
    check_clean(env, monitor)
    await env.finish()
    assert reused >= 6, f"only {reused} rounds put the second walk in the first walk's slot after its answer"


@cocotb.test()
async def walk_slot_after_wrong_path(dut):
    """A store whose walk goes out just after the walk of a flushed wrong-path load was answered with a fault
    in the same slot completes with the outcome of its own page."""
    env = access_env(dut, 431, walker_latency=(20, 20))
    walk_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    pool = PagePool()
    followed = 0
    round_index = 0
    for bad_kind in ("access", "unmapped"):
        for gap in range(0, 24):
            tid = round_index % env.threads
            bad_page = pool.take(bad_kind)
            good_page = pool.take("good")
            blocker = ProgOp("load", HOME_VA + 8 * (round_index % 8), 8, delay=80)
            junk = ProgOp("load", bad_page + 0x30, 8, delay=0)
            store = ProgOp("store", good_page + 0x38, 8, data=0x3300 + round_index, addr_delay=gap, data_delay=0)
            start = env.cycle
            env.core.load_program(tid, [blocker, junk, store])
            env.core.append_fences()

            # Put the load on a wrong path once dispatched, and flush it two cycles after its walk went out
            for _ in range(200):
                await env.wait_cycles(1)
                wrong = [s for s in env.core.inflight[tid] if s.prog is junk]
                if not wrong:
                    continue
                wrong[0].wrong_path = True
                if monitor.walk(tid, bad_page, None, start) is None:
                    env.core.wrong_flush[tid] = (env.cycle + 100, wrong[0].rob)
                    continue
                env.core.wrong_flush[tid] = (env.cycle + 2, wrong[0].rob)
                break
            await env.run_until_done(max_cycles=4000)
            walk_junk = monitor.walk(tid, bad_page, None, start)
            walk_store = monitor.walk(tid, good_page, None, start)
            flushed = [cycle for cycle, thread, _, reason in env.flushes if thread == tid and cycle >= start
                       and reason == "wrong path"]
            env.log.info(f"round {round_index} thread {tid} {bad_kind} gap {gap}: wrong-path walk {walk_junk}, "
                         f"flushed {flushed}, store walk {walk_store}, store completions "
                         f"{env.core.events(store, 'completion')}")
            if (walk_junk is not None and walk_store is not None and walk_junk[2] is not None and flushed
                    and flushed[0] < walk_junk[2] and walk_store[1] == walk_junk[1]
                    and walk_junk[2] <= walk_store[0] <= walk_junk[2] + 6):
                followed += 1
            round_index += 1
    check_clean(env, monitor)
    await env.finish()
    assert followed >= 2, (f"only {followed} rounds sent the store's walk in the wrong-path load's slot just after "
                           "its answer")


@cocotb.test()
async def walk_flushed_store(dut):
    """A trap flushes a store whose walk of an access-fault page is out; the store, dispatched again to another
    page, completes with that page's outcome, also when its new walk goes out in the old walk's slot just after
    the old answer."""
    env = access_env(dut, 441, walker_latency=(40, 40), redispatch_delay=2)
    walk_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    pool = PagePool()
    followed = 0
    round_index = 0
    for second_kind in ("unmapped", "good"):
        for addr_delay in range(20, 44):
            tid = round_index % env.threads
            old_page = pool.take("access")
            new_page = pool.take(second_kind)
            trap = ProgOp("load", NONCANONICAL_VA + 8 * round_index, 8, delay=4)
            store = ProgOp("store", old_page + 0x40, 8, data=0x4400 + round_index, addr_delay=0, data_delay=0)
            start = env.cycle
            first_flush = len(env.flushes)
            env.core.load_program(tid, [trap, store])
            env.core.append_fences()

            # Once the trap has flushed the store, send it again to the new page
            moved = None
            for _ in range(200):
                await env.wait_cycles(1)
                if any(thread == tid and reason == "load fault" for _, thread, _, reason in env.flushes[first_flush:]):
                    store.va = new_page + 0x40
                    store.addr_delay = addr_delay
                    moved = env.cycle
                    break
            assert moved is not None, f"round {round_index}: the trap did not flush"
            await env.run_until_done(max_cycles=4000)
            walk_old = monitor.walk(tid, old_page, None, start)
            walk_new = monitor.walk(tid, new_page, None, start)
            redispatch = [cycle for cycle in env.core.events(store, "dispatch") if cycle >= moved]
            env.log.info(f"round {round_index} thread {tid} {second_kind} address delay {addr_delay}: old walk "
                         f"{walk_old}, store dispatched again {redispatch}, new walk {walk_new}, completions "
                         f"{env.core.events(store, 'completion')}")
            if (walk_old is not None and walk_old[2] is not None and walk_new is not None and redispatch
                    and redispatch[0] < walk_old[2] and walk_new[1] == walk_old[1]
                    and walk_old[2] <= walk_new[0] <= walk_old[2] + 6):
                followed += 1
            round_index += 1
    check_clean(env, monitor)
    await env.finish()
    assert followed >= 2, f"only {followed} rounds sent the new walk in the old walk's slot just after its answer"


# LR of a page without W

@cocotb.test()
async def lr_read_only_page(dut):
    """LR of a page with R and without W completes with the memory value and sets its reservation, which an SC
    through a writable alias of the same physical page uses; an SC to the read-only page faults."""
    env = access_env(dut, 451)
    monitor = PortMonitor(env)
    for tid in range(env.threads):
        pages = env.ref.pages[tid]
        base = LR_PA + tid * 0x0010_0000
        pages.map(0x0100_0000, base, perm="ra")
        pages.map(0x0100_1000, base + 0x1000, perm="rxa")
        pages.map(0x0200_0000, base, perm="rwad")
        pages.map(0x0200_1000, base + 0x1000, perm="rwad")
        env.set_context(tid, priv=PRIV_S, sv39=True, asid=3)
        env.load_pages(tid)
    await env.start()
    successes = []
    for tid in range(env.threads):
        for page, label in ((0x0000, "V R A"), (0x1000, "V R X A")):
            for size in (8, 4):
                offset = 0x80 + 0x40 * (size // 4)
                read_only = 0x0100_0000 + page + offset
                alias = 0x0200_0000 + page + offset
                lr = ProgOp("lr", read_only, size)
                load = ProgOp("load", read_only, size)
                sc = ProgOp("sc", alias, size, data=0x600D_0000 + size, addr_delay=0, data_delay=0)
                await run_round(env, tid, [lr, load, sc])
                lr_value = committed_value(env, lr)
                sc_value = committed_value(env, sc)
                env.log.info(f"thread {tid} {label} LR.{'D' if size == 8 else 'W'} of {read_only:#x}: completions "
                             f"{env.core.events(lr, 'completion')}, value {lr_value}, SC through the alias "
                             f"{sc_value}")
                successes.append(sc_value == 0)
                check_clean(env, monitor)

                # Send an SC to the read-only page itself, which takes a page fault
                lr = ProgOp("lr", read_only + 0x10, size)
                sc = ProgOp("sc", read_only + 0x10, size, data=0xBAD, addr_delay=0, data_delay=0)
                await run_round(env, tid, [lr, sc])
                check_clean(env, monitor)
                assert committed_value(env, sc) is None, "an SC to a page without W retired"
    check_clean(env, monitor)
    await env.finish()
    assert all(successes), f"SCs through the writable alias after the LR: {successes}, all must succeed"


# Snoops against the write-back buffer

@cocotb.test()
async def wbb_snoop_shared_then_invalidate(dut):
    """A dirty victim waits in the write-back buffer behind a held request channel; a SnoopShared of it is
    answered with its data, and a later SnoopInvalidate of it with Ack."""
    env = access_env(dut, 461)
    bare_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    lines = [WBB_PA + SET8 + 0x1000 * k for k in range(8)]

    # Make eight lines of set 8 dirty
    await run_round(env, 0, [ProgOp("store", line + 8, 8, data=0xD000 + k, addr_delay=0, data_delay=0)
                             for k, line in enumerate(lines)])

    # Miss to a ninth line of the set while the L2 holds the request channel
    env.l2.cfg.req_ready = 0.0
    miss = ProgOp("load", WBB_PA + SET8 + 0x8000, 8, delay=0)
    env.core.load_program(0, [miss])
    await env.wait_cycles(60)
    assert int(dut.m_l2_req_valid.value), "no request waits on the held channel"
    held = len(monitor.l2_requests)

    # Snoop every line of the set with SnoopShared, then with SnoopInvalidate
    first_snoop = len(monitor.snoops)
    for op in (SNP_SHARED, SNP_INVAL):
        for line in lines:
            env.l2.snoop_queue.append((op, line // 64, False))
        for _ in range(400):
            await env.wait_cycles(1)
            if not any(env.l2.snoop_open(line // 64) for line in lines):
                break
    snooped_until = env.cycle
    env.l2.cfg.req_ready = 1.0
    env.core.append_fences()
    await env.run_until_done(max_cycles=4000)
    env.log.info(f"snoops {monitor.snoops[first_snoop:]}")
    env.log.info(f"answers {monitor.snoop_answers}")
    late = [(cycle, op, line) for cycle, op, line in monitor.l2_requests[held:]
            if op == REQ_WRITEBACK and line * 64 in lines and cycle > snooped_until]
    env.log.info(f"write-backs of the set after the snoops {late}")
    answers = {}
    for cycle, op, state, line in monitor.snoop_answers:
        answers.setdefault(line, []).append((op, state))
    failures = []
    for line in lines:
        seen = answers.get(line // 64, [])
        if len(seen) != 2:
            failures.append(f"line {line:#x}: {len(seen)} snoop answers")
        elif seen[1][0] != SRSP_ACK:
            failures.append(f"line {line:#x}: SnoopInvalidate after the SnoopShared answered AckData with state "
                            f"{seen[1][1]}, should be Ack")
    for text in failures:
        env.log.error(text)
    assert not failures, failures[0]
    assert late, "no dirty line of the set waited in the write-back buffer through the snoops"
    check_clean(env, monitor)
    await env.finish()


# Victim search beside a locked way

@cocotb.test()
async def evict_beside_locked_way(dut):
    """Thread 0's LR holds the lock of a line of set 8 while thread 1 misses to eight other lines of the set;
    the eighth miss waits for the lock and the SC succeeds."""
    assert THREADS == 2, "needs the two-thread build"
    env = access_env(dut, 471, l2_cfg=L2Config(seed=SEED + 471, latency=(60, 60)))
    bare_setup(env)
    monitor = PortMonitor(env)
    await env.start()
    target = LOCK_PA[0] + SET8 + 0x10
    lr = ProgOp("lr", target, 8)
    sc = ProgOp("sc", target, 8, data=0x5C5C_0001, addr_delay=0, data_delay=0)
    env.core.commit_held.add(id(sc))
    env.core.load_program(0, [lr, sc])
    for _ in range(2000):
        await env.wait_cycles(1)
        if committed_value(env, lr) is not None:
            break
    assert committed_value(env, lr) is not None, "the LR did not complete"
    lr_done = env.cycle
    env.log.info(f"cycle {lr_done}: LR complete")

    # Miss on thread 1 to eight other lines of set 8
    misses = [ProgOp("load", LOCK_PA[1] + SET8 + 0x1000 * k + 8, 8, delay=0) for k in range(8)]
    env.core.load_program(1, misses)
    await env.wait_cycles(30)
    env.core.commit_held.discard(id(sc))
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    sc_value = committed_value(env, sc)
    requests = [(cycle, REQ_NAMES[op], hex(line * 64)) for cycle, op, line in monitor.l2_requests
                if cycle >= lr_done and (line * 64) & 0xFFF == SET8]
    env.log.info(f"SC result {sc_value}, SC completion {env.core.events(sc, 'completion')}, requests of set 8 "
                 f"after the LR {requests}")
    check_clean(env, monitor)
    await env.finish()
    assert sc_value == 0, f"the SC failed ({sc_value}) though it was committed 31 cycles after its LR"


class EvictWaitWatch:
    """Record the cycles in which an eviction sits in C2 of the control pipe without a victim, with the victim
    state register, the ways that C1 saw locked and not reserved, and the sets of the MSHRs waiting to evict.
    No port shows them, so they are read inside (u_l1_cache.u_ctrl and u_l1_cache.u_mshr)."""

    def __init__(self, env):
        self.env = env
        self.ctrl = env.dut.u_l1_cache.u_ctrl
        self.mshr = env.dut.u_l1_cache.u_mshr
        self.waits = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        locked_free = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                locked_free = 0
                continue
            ctrl = self.ctrl
            if int(ctrl.c2_is_evict.value) and not int(ctrl.c2_victim_ok_reg.value):
                sets = sorted({int(self.mshr.line_reg[index].value) % SETS for index in range(MSHR_COUNT)
                               if int(self.mshr.state_reg[index].value) in (MSHR_EVICT, MSHR_EVICTING)})
                wait = (self.env.cycle, int(ctrl.c2_victim_state_reg.value), locked_free, sets)

                # Log the first cycle of each wait, so a stopped simulation still shows it
                if not self.waits or self.waits[-1][0] != wait[0] - 1:
                    self.env.log.info(f"cycle {wait[0]}: eviction in C2 without a victim, victim state register "
                                      f"{wait[1]}, ways locked and not reserved in C1 {locked_free:#04x}, MSHRs "
                                      f"waiting to evict in sets {sets}")
                self.waits.append(wait)

            # Keep the C1 view of the lock for the op that enters C2 next
            locked_free = int(ctrl.lock_ways.value) & ~int(ctrl.resv_ways.value) & 0xFF

    def since(self, cycle, set_index):
        return [wait for wait in self.waits if wait[0] >= cycle and set_index in wait[3]]


async def evict_wait_round(env, monitor, watch, rng, round_index, set_index, hold, target_first):
    """One round of evict_waits_for_lock on set_index; return the cycles from the LR's completion to the SC's
    commit, the SC result and the evictions of the set that waited in C2 without a victim."""
    offset = set_index * 64
    lines = [LOCK_PA[1] + 0x1000 * k + offset for k in range(32)]
    rng.shuffle(lines)
    dirty_count = rng.randint(2, 4)
    clean_count = rng.randint(0, 7 - dirty_count)
    dirty = lines[:dirty_count]
    clean = lines[dirty_count:dirty_count + clean_count]
    misses = lines[16:28]
    target = LOCK_PA[0] + 0x1000 * round_index + offset + 8 * rng.randrange(8)

    # Bring line A in first in some rounds, so that it takes a low way of the set
    if target_first:
        await run_round(env, 0, [ProgOp("load", target, 8, delay=0)])

    # Make lines of the set dirty and clean on thread 1
    setup = [ProgOp("store", line + 8 * rng.randrange(8), 8, data=rng.getrandbits(64), addr_delay=0,
                    data_delay=0) for line in dirty]
    setup += [ProgOp("load", line + 8 * rng.randrange(8), 8, delay=0) for line in clean]
    rng.shuffle(setup)
    await run_round(env, 1, setup)

    # Send LR and SC of line A on thread 0 and hold the SC's commit
    lr = ProgOp("lr", target, 8)
    sc = ProgOp("sc", target, 8, data=rng.getrandbits(64), addr_delay=0, data_delay=0)
    env.core.commit_held.add(id(sc))
    env.core.load_program(0, [lr, sc])
    for _ in range(2000):
        await env.wait_cycles(1)
        if env.core.events(lr, "completion"):
            break
    assert env.core.events(lr, "completion"), f"round {round_index}: the LR did not complete"
    lr_done = env.core.events(lr, "completion")[0]
    env.log.info(f"cycle {lr_done}: round {round_index} LR of {target:#x} complete, SC held {hold} cycles")

    # Miss on thread 1 to twelve other lines of the set, two loads a cycle
    env.core.load_program(1, [ProgOp("load", line + 8 * rng.randrange(8), 8, delay=-1) for line in misses])

    # Let the SC commit once the hold ends
    while env.cycle < lr_done + hold:
        await env.wait_cycles(1)
    env.core.commit_held.discard(id(sc))
    committed = None
    for _ in range(2000):
        slot = next((s for s in env.core.inflight[0] if s.prog is sc), None)
        if slot is None or slot.commit_sent:
            committed = env.cycle
            break
        await env.wait_cycles(1)
    assert committed is not None, f"round {round_index}: the SC was not committed"
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    sc_value = committed_value(env, sc)
    waits = watch.since(lr_done, set_index)
    requests = [(cycle - lr_done, REQ_NAMES[op]) for cycle, op, line in monitor.l2_requests
                if cycle >= lr_done and line % SETS == set_index]
    env.log.info(f"round {round_index} set {set_index}: line A {'before' if target_first else 'after'} "
                 f"{dirty_count} dirty and {clean_count} clean lines, LR complete at cycle {lr_done}, SC held "
                 f"{hold} cycles and committed {committed - lr_done} cycles after it with result {sc_value}, "
                 f"evictions without a victim {[(cycle - lr_done, state) for cycle, state, _, _ in waits]} "
                 f"(cycle after the LR, victim state register), requests of the set after the LR {requests}")
    check_clean(env, monitor)
    return committed - lr_done, sc_value, waits


@cocotb.test()
async def evict_waits_for_lock(dut):
    """Thread 0's LR holds the lock of line A of a set with dirty and clean lines of thread 1, which then misses
    to twelve more lines of the set; the fills reserve the seven other ways and one more miss waits in C2 for
    the lock with no victim. Every load, SC and the final memory against the model, and an SC committed inside
    the LR window must succeed."""
    assert THREADS == 2, "needs the two-thread build"
    env = access_env(dut, 481, l2_cfg=L2Config(seed=SEED + 481, latency=(40, 70)))
    bare_setup(env)
    monitor = PortMonitor(env)
    watch = EvictWaitWatch(env)
    await env.start()
    rng = random.Random(SEED * 100 + 481)
    rounds = 16
    sets = rng.sample(range(SETS), rounds)
    results = []
    for round_index in range(rounds):
        # Hold the SC past the last reservation in most rounds, and release it early in every fourth
        hold = rng.randint(0, 33) if round_index % 4 == 3 else rng.randint(34, 42)
        results.append(await evict_wait_round(env, monitor, watch, rng, round_index, sets[round_index], hold,
                                              round_index % 2 == 0))
    check_clean(env, monitor)
    await env.finish()
    failed = [(index, delay) for index, (delay, value, _) in enumerate(results) if delay <= SC_WINDOW and value != 0]
    waited = [index for index, (_, _, waits) in enumerate(results) if any(wait[2] for wait in waits)]
    other_state = [index for index, (_, _, waits) in enumerate(results)
                 if any(wait[2] and wait[1] != MESI_M for wait in waits)]
    env.log.info(f"rounds with an eviction waiting for the lock without a victim {waited}, of them with a victim "
                 f"state register other than M {other_state}")
    assert not failed, f"SCs committed inside the LR window failed (round, cycles after the LR): {failed}"
    assert waited, "no eviction of the LR's set waited for the lock in C2, so the case was not reached"
    assert other_state, "no eviction waited with a victim state register other than M, so the case was not reached"
