"""Loads beside older stores of other pages: throughput and synonyms"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tky_ref_model import PRIV_U
from tky_top_env import CoreConfig, ProgOp, TopEnv
from tky_top_tests import PRIVATE_PA, SEED, THREADS, bare_setup

# Target of the requirements on one thread
LOADS_PER_CYCLE = 1.8
STORES_PER_CYCLE = 0.9
MIN_CYCLES = 3000

PAGE = 0x1000
LINES_PER_PAGE = PAGE // 64

# Two VAs of one physical page whose VA bits 19:12 differ
SYNONYM_VA = (0x0050_0000, 0x0050_5000)
SYNONYM_PA_OFFSET = 0x40000

# Park cause of tky_lsu_defs.vh
PARK_ALIAS = 10


@cocotb.test()
async def throughput_other_pages(dut):
    """Two loads and one store per cycle, the loads on three pages and the stores on three others, so that many
    loads share a page offset with an older store of another page."""
    core_cfg = CoreConfig(seed=SEED + 31, operand_delay=(0, 0), max_inflight=120)
    env = TopEnv(dut, threads=THREADS, seed=SEED + 31, core_cfg=core_cfg, max_cycles=40000)
    bare_setup(env)
    await env.start()

    # Bring the six pages into the L1, the store pages owned
    base = PRIVATE_PA[0] + 0x10000
    load_pages = [base + PAGE * page for page in range(3)]
    store_pages = [base + PAGE * page for page in range(3, 6)]
    warm = [ProgOp("store", page + 64 * line, 8, data=line) for page in store_pages
            for line in range(LINES_PER_PAGE)]
    warm += [ProgOp("load", page + 64 * line, 8) for page in load_pages for line in range(LINES_PER_PAGE)]
    env.core.load_program(0, warm)
    env.core.append_fences()
    await env.run_until_done(max_cycles=8000)
    env.log.info(f"other pages: {len(load_pages) + len(store_pages)} pages warm at cycle {env.cycle}")

    # Draw every access from a random double word of its pages
    rng = random.Random(SEED + 31)
    groups = MIN_CYCLES + 100
    stream = []
    for index in range(groups):
        for _ in range(2):
            stream.append(ProgOp("load", rng.choice(load_pages) + 8 * rng.randrange(PAGE // 8), 8, delay=0))
        stream.append(ProgOp("store", rng.choice(store_pages) + 8 * rng.randrange(PAGE // 8), 8,
                             data=index, addr_delay=0, data_delay=0))
    loads_before = len(env.core.result_log)
    stores_before = len(env.core.stc_log)
    start = env.cycle
    env.core.load_program(0, stream)
    await env.run_until_done(max_cycles=30000)
    cycles = env.cycle - start
    loads = len(env.core.result_log) - loads_before
    stores = len(env.core.stc_log) - stores_before
    env.log.info(f"other pages: {loads} loads and {stores} stores in {cycles} cycles, "
                 f"{loads / cycles:.3f} loads and {stores / cycles:.3f} stores per cycle")

    # Check the results at commit and the memory image against the reference model
    env.core.append_fences()
    await env.run_until_done(max_cycles=8000)
    await env.finish()
    assert loads == 2 * groups and stores == groups, f"{loads} loads and {stores} stores completed"
    assert cycles >= MIN_CYCLES, f"stream took {cycles} cycles, fewer than {MIN_CYCLES}"
    assert loads / cycles >= LOADS_PER_CYCLE, f"load throughput {loads / cycles:.3f} below {LOADS_PER_CYCLE} per cycle"
    assert stores / cycles >= STORES_PER_CYCLE, \
        f"store throughput {stores / cycles:.3f} below {STORES_PER_CYCLE} per cycle"


async def count_parks(dut, cause, counts, stop):
    """Count the loads that either pipe writes back parked with one cause."""
    while not stop:
        await RisingEdge(dut.clk)
        await ReadOnly()
        for pipe in range(2):
            ld_pipe = dut.g_ld_pipe[pipe].u_ld_pipe
            if int(ld_pipe.wb_valid.value) and int(ld_pipe.wb_park.value) and int(ld_pipe.wb_cause.value) == cause:
                counts[0] += 1


@cocotb.test()
async def forward_synonym(dut):
    """Loads through one VA of a page beside older stores through another VA of it, on the same double words,
    read the stores' bytes although the forward pick passes over stores of other VA bits 19:12."""
    core_cfg = CoreConfig(seed=SEED + 37, operand_delay=(0, 0), max_inflight=120)
    env = TopEnv(dut, threads=THREADS, seed=SEED + 37, core_cfg=core_cfg, max_cycles=30000)
    for tid in range(env.threads):
        for va in SYNONYM_VA:
            env.ref.pages[tid].map(va, PRIVATE_PA[tid] + SYNONYM_PA_OFFSET, perm="rwuad")
        env.set_context(tid, priv=PRIV_U, sv39=True, asid=3)
        env.load_pages(tid)
    await env.start()

    # Translate both VAs and bring the eight lines in
    store_va, load_va = SYNONYM_VA
    for tid in range(env.threads):
        env.core.load_program(tid, [ProgOp("store", store_va + 64 * line, 8, data=line) for line in range(8)] +
                              [ProgOp("load", load_va + 64 * line + 8, 8) for line in range(8)])
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    env.log.info(f"synonym: pages mapped twice and warm at cycle {env.cycle}")

    # Store through one VA and load the same double word through the other a few cycles later
    rng = random.Random(SEED + 37)
    for tid in range(env.threads):
        program = []
        for index in range(300):
            offset = 8 * rng.randrange(64)
            program.append(ProgOp("store", store_va + offset, 8, data=(tid << 32) | index, addr_delay=0,
                                  data_delay=0))
            program.append(ProgOp("load", load_va + offset, 8, delay=rng.choice((2, 4, 8))))
        env.core.load_program(tid, program)
    counts = [0]
    stop = []
    cocotb.start_soon(count_parks(dut, PARK_ALIAS, counts, stop))
    start = env.cycle
    await env.run_until_done(max_cycles=20000)
    stop.append(True)
    env.log.info(f"synonym: 300 store and load pairs per thread in {env.cycle - start} cycles, "
                 f"{counts[0]} parks on a store of the other VA")

    # Check every load at commit and the memory image against the reference model
    env.core.append_fences()
    await env.run_until_done(max_cycles=6000)
    await env.finish()
    assert counts[0] > 0, "no load parked on a store of the other VA, so the synonym check was not reached"
