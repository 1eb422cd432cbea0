# Tokay-LSU

Tokay-LSU is the load-store unit and 32 KiB L1 data cache of a two-thread SMT
RV64 out-of-order core. It is written in Verilog-2005 for one 400 MHz clock
on ASAP7.

```
 dispatch ──> tky_alloc (floors, caps, reclaim) ──> tky_lq / tky_sq
          └─> tky_ctx ──> tky_mdp (store sets, alias bits), tky_lap (strides)
 load issue x2 ─> tky_agu ─> tky_pipe_arb ─> tky_ld_pipe 0 ─┐        ┌─> load data, wakeup, cancel
   tky_lq replays, tky_lq_pred launches ──> tky_ld_pipe 1 ─┤ L1 tag x3, data x8 banks ├─> faults
 store addr ─> tky_st_pipe ─> tky_sq ─ commit ─> tky_csb ─┐ │                          │
 store data ──────────────────> tky_sq                    └─> tky_l1_cache: tky_l1_ctrl, tky_amo ─> tky_mshr, tky_wbb ─> tky_l2_if ─> L2
 store pipe S2 ──────────────> tky_lq_viol ──┐
 snoops, evictions, drains ──> tky_lq_order ─┼─> tky_rpl ─> replay requests
 address mismatches, reclaim ────────────────┘
 tky_dtlb (3 ports) ─> tky_tlb_miss ─> L2 TLB / walker
 APB ─> tky_csr (controls, 20 event counters per thread)
```

## Features

- Two load pipes (E0 to E3) and one store pipe (S0 to S3) for a two-thread RV64 core.
  Speculative wakeup in t+1, cancel in t+3 and data in t+4 give a four-cycle
  load-to-use for an L1 hit and for a full store-to-load forward.
- Shared 64-entry load queue, 48-entry store queue and 16 MSHRs with per-thread
  floors and caps set through the APB registers, and dispatch credits valid for any
  mix of the two load slots and the store slot. The issue ports carry the load's
  thread, ROB index, size and sign, so the arbiter does not read the load queue.
- Speculative disambiguation: a load enters a pipe before older store addresses of
  its thread are known (unless SSBD applies), and every resolving store address
  searches the executed younger loads, with the forward source kept per part. The
  oldest violator is named on the replay port. Loads that cannot finish park in the
  load queue and replay on their wake event.
- Load-address prediction: a 256-entry stride table with init, transient and steady
  states, 32 entries per thread and context slot. Tags, committed addresses and
  strides sit in register-file macros behind a write buffer, and each entry's
  in-flight count, kept in flops, forms the next address of every instance in
  flight. After a flush the counts are rebuilt from the surviving loads before the
  thread predicts again. A steady-state load is launched on its predicted address in
  a pipe slot that no issue or replay takes, takes an MSHR when it misses, and
  completes without a second access when its issued address matches.
- Reclaim after a floor raise or a cap cut: the allocator finds the youngest
  uncommitted LQ or SQ entries of the thread that holds the other thread's floor
  reserve and asks the core to replay from the oldest of them.
- Twenty 64-bit event counters per thread that count every event of a cycle and
  read as one snapshot.
- Byte-mask forwarding from the youngest older store of the thread, searched in the
  store queue and then the committed store buffer (six line-granular entries per
  thread), with data-wait, partial-overlap and 4 KiB alias stalls.
- 48-entry DTLB tagged by thread, ASID and global bit, 4 KiB, 2 MiB and 1 GiB pages,
  Sv39 permission checks, two outstanding walks and SFENCE.VMA.
- 32 KiB, 8-way, virtually indexed and physically tagged L1 with three tag copies,
  eight data banks and MESI states, mapped onto the ASAP7 64 x 64 register-file macro.
- Cache control pipe (C0 to C3) serializing fills, evictions, snoops, atomics and store drains,
  a four-entry write-back buffer and the L2 protocol with grant acks and error
  responses.
- Memory dependence prediction: 1,024 PC-indexed store-set entries (32 sets per
  context slot) and 1,024 sticky alias entries with PC tags, held in register-file
  macros with their valid and alias bits in flops. A load with a store set waits only
  for the older stores of its set. The tables are split into one partition per thread
  and context slot (four slots per thread),
  with a one-cycle partition flush, a programmable clear interval and
  speculative-store-bypass disable per thread and privilege.
- AMO (swap, add, xor, and, or, min, max, minu, maxu on 32 and 64 bits), LR and SC
  executed in the control pipe under a line lock of at most 32 (AMO) or 64 (LR)
  cycles, with one reservation per thread. FENCE. Accesses that cross an 8-byte
  word, a line or a page.
- Load-load ordering search: snoops that take a line or its write permission,
  evictions and the other thread's drains replay a load that read the line
  while an older load of its thread to the same line, or with an unknown address,
  had not read data yet, or an older fence or atomic was incomplete. A launch on a
  predicted address that such an event finds before its address matched is
  discarded.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | Unit and top-level cocotb tests on Verilator, fixed seeds, assertions on, except the long runs |
| `make test-long` | The long runs kept out of `make test` (outside CI, listed below) |
| `make elab` | Yosys elaboration of the default build and the four lower parameter ends (the upper ends equal the default); fails on a latch, loop, undriven or multiply driven net |
| `make coverage` | Line and branch coverage of every RTL unit and the top-level cover bins, from the unit and top-level tests on coverage builds of their models (outside CI, see `doc/verification.rst`) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its catching test, except the rows listed as surviving |
| `make mutants-open` | The mutant rows listed as open, waived or proved equivalent (outside CI) |
| `make model` | Rumur protocol models (outside CI) |
| `make formal` | SymbiYosys proofs (outside CI) |
| `make synth DESIGN=<module>` | ASAP7 synthesis and pre-placement timing of a unit, or of `tky_lsu` unit by unit (outside CI, see Synthesis) |
| `make pnr DESIGN=<module>` | The OpenROAD flow to a routed block of one unit, or of every unit in `syn/units.mk` without `DESIGN` (outside CI) |
| `make pnr-report` | The layout table below, from the reports of the units laid out by `make pnr` |
| `make gates DESIGN=<module>` | Reset of the synthesized netlist from unknown values in Icarus, with the ASAP7 cell models and the macro models; fails on an unknown valid, ready or credit output after reset (outside CI) |
| `make gates-top TESTS=smoke` | Top-level cocotb tests of `dv/top` on the synthesized netlist of `tky_lsu` in Icarus (or Verilator with `GATES_SIM=verilator`), with the same models (outside CI) |

The test command is `make lint test elab mutants`. `.ci/run` installs the
Debian and Python packages it needs, builds the reference traces, and runs
`make test` with `make lint`, `make elab` and `make mutants` beside it at a
lower priority, so that they fill the cores the tests leave idle. It prints
the number of cores, the load average and the time of each step. Each
simulation model is built once and shared by the runs that use it, and each
top-level test runs in a simulation of its own on the model of its build, so
the tests spread over all cores. Verilator's object files go through ccache,
which gives every model the run-time library objects built by the first,
and each model build compiles with two jobs (`TKY_MAKE_JOBS`) to keep the
builds that run side by side within memory. The mutants run on half the
cores, and `make elab` elaborates two builds at a time, because each takes
about 4 GB.

A killed mutant row runs only its fastest catching test, which
`dv/mutants/cases.tsv` names as a pytest item within the row's catching test
and the cocotb tests to run in it (`pytest --cases=<names>`). A row without
an entry runs its whole catching test, so a new row needs no entry. A named
test that no longer exists fails `make mutants`. The rows listed in
`dv/mutants/open.tsv`, `waivers.tsv` and `equivalent.tsv` run in `make
mutants-open`, because their survival cannot fail `make mutants`. `make
mutants` compiles its models with `-O0` (`TKY_OPT`), because a mutant's run
is short and its compile is not. Compiled side by side on the loaded
machine, the `dv/unit/mem` model took 418 s at `-O0` and 681 s at the
default `-Os`. Later rows of a unit reuse the unchanged objects of the
first through ccache: on the loaded machine `python3 scripts/mutants.py run
--id M05` took 58 s of CPU with the model compiled fresh, and M17 and M42 of
the same unit 15 s and 23 s, where a whole `dv/unit/mem` run took 163 s.
Every killed row was killed again by its named test on this branch (the
last 35 rows together in 212 s with two jobs and 397 s of CPU, `python3
scripts/mutants.py run --id ... --jobs 2` with `TKY_OPT=-O0`).

`make test` runs every test of `dv/models`, `dv/tests`, `dv/unit` and
`dv/top` except the long runs in the table below, which `make test-long`
runs. You mark a run as long by adding its pytest node and reason to
`LONG_RUNS` in `dv/conftest.py`; a listed node that no longer exists stops
the collection.

| Run | Target | Reason |
|---|---|---|
| `dv/top` `alias_traces`, default and small builds | `make test-long` | The early-issue figure over the nine trace programs, an expected failure that takes over three minutes per build |
| `dv/top` `amo_retry_flood`, default build | `make test-long` | An expected failure that floods fills and snoops around 64 atomics for over a minute |
| Mutant rows of `open.tsv`, `waivers.tsv` and `equivalent.tsv` | `make mutants-open` | They run the whole catching test and, for `equivalent.tsv`, an eqy proof, and their survival cannot fail CI |

The RTL file lists are in `rtl/`: `tky_lsu.f` is the default build, and
`tky_lsu_lq32.f`, `tky_lsu_lq64.f`, `tky_lsu_sq24.f`, `tky_lsu_sq48.f`,
`tky_lsu_mshr8.f`, `tky_lsu_mshr16.f`, `tky_lsu_t1.f` and `tky_lsu_t2.f` set
each parameter to one end of its range. Software sees the block through
`tky_lsu_regs.h`.

## Documents

- `doc/interface.rst`: ports, registers, protocol rules and bounds
- `doc/microarchitecture.rst`: units, pipelines and arrays
- `doc/design_review.rst`: design review findings and the tests that cover them
- `doc/verification.rst`: testbenches, protocol models and what they leave out

## Measured results

Each figure comes from the make target named beside it, on the default
build unless the row says otherwise.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Load-to-use, L1 hit, thread 0 and thread 1 | 4 cycles | 4 cycles | `make test` (`dv/top`, `load_to_use`) |
| Load-to-use, full store-to-load forward, thread 0 and thread 1 | 4 cycles | 4 cycles | `make test` (`dv/top`, `load_to_use`) |
| Loads per cycle, single-thread L1-resident stream | at least 1.8 | 1.86 | `make test` (`dv/top`, `throughput`) |
| Stores per cycle, same stream | at least 0.9 | 0.93 | `make test` (`dv/top`, `throughput`) |
| Stores per cycle, two interleaved non-coalescing store streams, both threads together | at least 0.9 | 1.00 (3,000 stores in 3,006 cycles) | `make test` (`dv/top`, `store_throughput_two_threads`) |
| End-of-test L1 flush after random partition changes, cycles per line the L2 records | at most 6 | 5.15 (1,140 lines in 5,869 cycles) | `make test` (`dv/top`, `reclaim_random`) |
| Victim load throughput beside an adversary, share of its solo figure, with both predictors and reclaim, reset partition | at least 40% | 44% (0.870 of 1.976 loads per cycle) | `make test` (`dv/top`, `victim_throughput`) |
| The same with the adversary's LQ cap at 56 | at least 40% | 44% (0.860 of 1.976 loads per cycle) | `make test` (`dv/top`, `victim_throughput_capped`) |
| Wait of a thread below its LQ or SQ floor after a floor or cap change | at most 64 cycles | 32 cycles (LQ) with random changes, 30 (LQ) and 34 (SQ) after a raise | `make test` (`dv/top`, `partition_floor_latency`, `partition_floor_raise`) |
| Loads completed from a predicted address, stride streams with the core issuing 12 cycles after dispatch | none set | 0.6% (thread 0) and 0.6% (thread 1) of 480 loads each; 30.4% on the small build | `make test` (`dv/top`, `lap_stride_steady`) |
| The same, victim thread of the cross-context test | none set | 102 of 240 loads, none on a wrong address | `make test` (`dv/top`, `lap_cross_context`) |
| Early issue of non-aliasing loads on the aliasing trace set | at least 85% | 73.8% (missed, see known issues) on the split dependence predictor (commit 8de6114); before the split 75.1% of 14,661 loads, and 76.7% of 15,121 on the small build, measured before the core model's entry rule changed | `make test-long` (`dv/top`, `alias_traces`) |
| Violation replays per 1,000 loads after warm-up | at most 2 | 1.33; 0.99 on the small build, measured before the entry rule changed | `make test-long` (`dv/top`, `alias_traces`) |
| Steady-state loads of a dependent stride loop (one issue every three cycles per thread) with data from a launch before their issue | none set | 100% of 272 per thread over L1-resident lines, 87.5% and 91.2% over cold lines | `make test` (`dv/top`, `lap_dependent_loop`) |
| Mean cycles from issue to data in the same loop, launched and other loads | none set | resident lines: data 135 and 31 cycles before the issue (threads 0 and 1), no other loads; cold lines: 78 and 41 cycles before the issue launched, 4.0 cycles for the others | `make test` (`dv/top`, `lap_dependent_loop`) |
| Load-load order replays per 1,000 committed loads on the RV64 trace replay | none set | 0.00 of 29,531 loads, as before the same-line rule (0.00 on commit 53b0882) | `make test` (`dv/top`, `trace_replay`) |
| Line and branch coverage of every RTL unit, unit and top-level tests on both builds (RTL of commit 53b0882) | at least 90% of lines and of branches in each unit | met by every unit, lowest 94.4% (`tky_alloc_reclaim.v` branches); 863 of 865 line and 1,128 of 1,134 branch points, no exclusion | `make coverage` |
| Top-level cover bins: the five corner cases, replay causes, fault kinds and park causes of both threads, floor and cap changes (RTL of commit 53b0882) | every bin hit | 51 of 53 (fails, see known issues) | `make coverage` |
| Rumur message model | no error | no error, 753,103 states, about 41 s | `make model` |
| Rumur control-pipe model | no error | no error, 1,255,836 states, about 69 s | `make model` |
| SQ forwarding proof, 4 entries, two threads | proved | proved, k-induction depth 3, 29-111 s | `make formal` (`tky_sq_fwd`) |
| CSB forwarding per byte, 6 entries per thread, never from the other thread | proved | proved, k-induction depth 1 on `tky_csb_thread` (`prove`) and on the thread split of `tky_csb` (`threads`), 199 s and 38 s of CPU | `make formal` (`tky_csb_fwd`) |
| Violation search and executed-load record, LQ 4, SQ 4, two threads | proved | proved, k-induction depth 2, 10-21 s and 19-29 s | `make formal` (`tky_lq_viol`) |
| Allocator safety proof, LQ 2, SQ 9, MSHR 2 | proved | proved, k-induction depth 3, 16-21 s | `make formal` (`tky_alloc_bound`) |
| Reclaim search proof, 3 entries | proved | proved, k-induction depth 4, 3-4 s | `make formal` (`tky_alloc_reclaim`) |
| Reclaim request steps (start once settled, request after a calm search), 3 entries | proved | proved, k-induction depth 4, 6-8 s | `make formal` (`tky_alloc_reclaim`) |
| Credit within 6 cycles for a thread below its floor with enough free entries, LQ 2, SQ 9, MSHR 2 | proved | proved, k-induction depth 8, 26-42 s | `make formal` (`tky_alloc_bound`) |
| Shortfall seen as a reclaim need within 3 cycles, LQ 2, SQ 9, MSHR 2 | proved | proved, k-induction depth 4, 20-23 s | `make formal` (`tky_alloc_bound`) |
| Floor bound composed from the proved steps and the 16-cycle flush response | at most 64 cycles | 62 cycles | `make formal` (`dv/formal/README.rst`) |
| `tky_l1_tag` setup slack at 400 MHz, WC corner | at least 0 | +1,232 ps (18 macros) | `make synth DESIGN=tky_l1_tag` |
| `tky_l1_data` setup slack at 400 MHz, WC corner | at least 0 | +916 ps (64 macros) | `make synth DESIGN=tky_l1_data` |
| Whole block register-to-register setup slack at 400 MHz, WC corner, before placement, units mapped one at a time | at least 0 | -309 ps (missed, 997,680 cells) | `make synth` |
| Units laid out alone, each under 40,000 cells | every unit | 43 of 44 (`tky_lq_pred_addr` 57,216) | `make synth DESIGN=<unit>` |
| Units routed with no DRC and no negative slack at WC and BC | every unit | 1 of 44 (`tky_rpl`), the others not laid out | `make pnr`, `make pnr-report` |
| `.ci/run` on 8 cores | under 10 minutes | 24.5 minutes (missed) | `.ci/run` |

Every unit past 40,000 cells was split into units that are laid out alone,
and its module now holds only their instances and wires. Each unit below was
synthesized alone with `make synth DESIGN=<unit>` and timed at the WC corner
before placement (wire delay not included). The last column is the worst
register-to-register path, from the report's register-to-register section,
and the commit is that of the RTL synthesized.

| Parent | Unit | Commit | Cells | Flops | Macros | Register-to-register slack at 400 MHz |
|---|---|---|---|---|---|---|
| `tky_sq` | `tky_sq_state` (`ABC_AREA=1`) | 557075f | 37,276 | 1,962 | 0 | +705 ps, into the committed count |
| `tky_sq` | `tky_sq_addr` | 557075f | 28,646 | 8,544 | 0 | +2,270 ps |
| `tky_sq` | `tky_sq_data` | 557075f | 18,586 | 3,072 | 0 | +2,259 ps |
| `tky_sq` | `tky_sq_age` | 557075f | 10,557 | 2,256 | 0 | +2,243 ps |
| `tky_sq` | `tky_sq_fwd` (two) | d845094 | 12,730 | 58 | 0 | no register path |
| `tky_sq` | `tky_sq_copy` (two) | d845094 | 11,652 | 192 | 0 | +1,887 ps |
| `tky_sq` | `tky_amo_sq` | 557075f | 30,061 | 0 | 0 | no register path |
| `tky_lq` | `tky_lq_entry` | 738b9bf | 30,985 | 2,073 | 0 | +1,614 ps |
| `tky_lq` | `tky_lq_wait` | 738b9bf | 33,053 | 3,214 | 0 | +1,894 ps |
| `tky_lq` | `tky_lq_pick` | 738b9bf | 27,630 | 2,195 | 0 | +1,275 ps |
| `tky_lq` | `tky_lq_addr` | 738b9bf | 28,865 | 4,236 | 0 | +2,111 ps |
| `tky_lq_exec` | `tky_lq_exec_half` (two) | 6fb56ff | 34,985 | 4,928 | 0 | +1,835 ps |
| `tky_lap` | `tky_lap_record` | cee8237 | 18,851 | 1,372 | 0 | +1,445 ps |
| `tky_lap` | `tky_lap_lookup` | cee8237 | 30,448 | 2,153 | 32 | +917 ps |
| `tky_lap` | `tky_lap_count` (two) | cee8237 | 25,357 | 1,296 | 0 | +1,545 ps |
| `tky_lq_pred` | `tky_lq_pred_addr` | cee8237 | 57,216 | 4,444 | 0 | +1,460 ps |
| `tky_lq_pred` | `tky_lq_pred_launch` | cee8237 | 19,986 | 1,374 | 0 | +1,279 ps |
| `tky_lq_pred` | `tky_lq_pred_verify` | cee8237 | 6,194 | 370 | 0 | +1,152 ps |
| `tky_lq_order` | `tky_lq_order_half` (two) | ca74453 | 29,120 | 1,434 | 0 | +1,723 ps |
| `tky_lq_order` | `tky_lq_order_pick` | ca74453 | 22,231 | 90 | 0 | no register path |
| `tky_mdp` | `tky_mdp_lookup` | 4ae1a7d | 27,722 | 752 | 10 | +1,591 ps |
| `tky_mdp` | `tky_mdp_bits` | 4ae1a7d | 17,470 | 3,104 | 0 | +1,593 ps |
| `tky_mdp` | `tky_mdp_train` | 4ae1a7d | 10,478 | 2,053 | 0 | +1,937 ps |
| `tky_csb` | `tky_csb_thread` (two) | d845094 | 36,441 | 3,873 | 0 | +1,557 ps |
| `tky_csb` | `tky_csb_merge` | da5e023 | 157 | 0 | 0 | no register path |
| `tky_dtlb` | `tky_dtlb_table` | da5e023 | 23,423 | 4,758 | 0 | +1,502 ps |
| `tky_dtlb` | `tky_dtlb_port` (three) | da5e023 | 5,640 | 0 | 0 | no register path |
| | `tky_alloc` | a33ee96 | 14,848 | 909 | 0 | +1,263 ps |
| | `tky_pipe_arb` | 738b9bf | 6,182 | 34 | 0 | +1,449 ps |
| | `tky_lq_viol` (before the S2 mask) | df16f19 | 32,436 | 206 | 0 | +1,860 ps |

`tky_lq_pred_addr` is past the 40,000-cell limit (see known issues), and
`tky_sq_state` and `tky_csb_thread` are past the 35,000 cells aimed at. The
speed-mapped synthesis of `tky_sq_state` did not finish on the loaded machine,
so its row is area-mapped. The split made the ordering search larger (80,471
cells and 2,958 flops in all, against 56,817 and 1,588), because each half
keeps its own copy of the search registers and line keys, while the
dependence predictor stayed about the same (55,670 against 54,510). The
reclaim change of the allocator removed 1,008 flops (`tky_alloc` had 19,432
cells and 1,917 flops at commit d845094).

Before the unit-by-unit flow of the Synthesis section, the whole block was
synthesized in one hierarchical run, and the report added a buffer tree to
every net above 16 loads before timing. With ABC speed mapping on the RTL of commit 14e5ec7 it
has 585,840 cells, 65,605 flops and 82 macros in 95,675 um2 (895 buffers
added). Every register-to-register path meets 2,500 ps at the WC corner
before placement, and the worst runs from an MSHR state register into an
MSHR occupancy count (+191 ps). With `ABC_AREA=1` on the RTL of commit
985af7e, which adds the dependence predictor, it has 701,139 cells, 68,421
flops and 82 macros in 106,999 um2 (393 buffers added), and register paths
miss, as the known issues say. The path groups of `doc/microarchitecture.rst`
gave these worst register-to-register slacks at 400 MHz:

| Path group | Speed mapping, 14e5ec7 | Area mapping, 985af7e |
|---|---|---|
| LQ replay offer through `tky_pipe_arb` into the load pipes (`lq_offer_to_e1`) | +913 ps | +935 ps |
| Load pipe E1 into the SQ and CSB forward search (`sq_csb_search_e1`) | +860 ps | +1,309 ps |
| SQ and CSB search into the load pipes (`sq_csb_search_e2`) | at least +191 ps | at least +935 ps |
| Violation search S2 into `tky_lq_viol` (`viol_s2`) | +1,517 ps | +1,509 ps |
| Violation pick S3 into `tky_rpl` (`viol_s3_to_rpl`) | +1,214 ps | +1,281 ps |
| Any path into the dependence predictor (`mdp_lookup`) | not in the RTL | +684 ps |
| Load-address predictor and ordering search | not in the RTL | not in the RTL |
| Cache control pipe C1 to C3 (`l1_ctrl_pipe`) | at least +191 ps | at least +864 ps |

A figure given as at least is the worst slack into the group's end
registers, because no path from its start registers was among the worst
paths searched.

QEMU's user-mode emulator (`qemu-riscv64`) stands in for Spike, which no
registry these machines reach serves. It supplies each load's address and
value for the RV64 programs in `dv/tests/cases`. Spike and its proxy kernel,
built once outside the repository, gave the same address and value for every
access of all eleven programs (`doc/verification.rst` names the revisions).

## Synthesis

`make synth` (`DESIGN=tky_lsu`, the default) maps the block unit by unit,
because one hierarchical run of the whole block spent hours in ABC. The
units are `SYNTH_UNITS` of `syn/units.mk`, and the modules that hold only
unit instances and wires are `SYNTH_PARENTS`. When you split a unit, move it
from the first list to the second and add its children to the first. The
target runs these steps:

1. `syn/scripts/unit_params.py` elaborates `tky_lsu` with every unit as a
   blackbox and fails if a module other than the top and a listed parent is
   left, if a unit is not instantiated, or if a unit instance differs from
   its module defaults in anything but header parameters.
2. Each unit is mapped alone by the flow with its module defaults, two at a
   time (`SYNTH_JOBS`, at most two because of memory), and `tky_lsu` is mapped with the units as blackboxes
   (`SYNTH_BLACKBOXES`), which flattens the parents into the top.
3. `syn/scripts/stitch_units.py` joins the netlists into `tky_lsu_units.v`,
   fails on a module defined twice or an instance of a module that is neither
   defined nor a library cell, and counts cells, flops and macros per unit.
4. `syn/scripts/block_timing.tcl` times the joined netlist in OpenROAD at
   the WC corner with the block's SDC, after the same fanout buffering as
   `make synth DESIGN=<unit>`. It reports the worst register-to-register path
   of the block and of each unit instance, then the block's port paths at the
   interface guide's budgets.

A unit instance that overrides a parameter of its module header (one half of
a pair of identical halves, for example) is mapped again as a variant with
those values and a name that carries them (`tky_lq_exec_half__FIRST_32`), and
the joined netlist instantiates the variant. A unit is mapped again only when
the hash of what its synthesis reads changes (`syn/scripts/unit_hash.py`):
its RTL files and those of every module below it with their includes,
`syn/config.mk`, the synthesis scripts, the clock period, its parameters and
the Yosys version. The hash is kept beside the netlist as `source_hash.txt`.

`make gates` and `make gates-top` take the joined netlist. `make gates-top
GATES_SIM=verilator` runs the netlist in Verilator, whose registers start
from random values rather than unknown ones.

`make synth` on the RTL of commit cc97c64 joined 49 module netlists into one
netlist of `tky_lsu` with every instance resolved: 997,680 cells, 90,455
flops and 124 macros. The memory-side units were reused from a run on commit
d845094, whose sources hash the same. The cells, flops and macros below are
those of one instance of each module, and the total counts every instance.
The units were mapped with ABC speed mapping, so `tky_sq_state` has fewer
cells here than in its area-mapped row above.

| Module | Instances | Cells | Flops | Macros |
|---|---|---|---|---|
| `tky_sq_state` | 1 | 29,359 | 1,962 | 0 |
| `tky_lq_entry` | 1 | 30,985 | 2,073 | 0 |
| `tky_csb_thread` | 2 | 36,441 | 3,873 | 0 |
| `tky_lap_lookup` | 1 | 30,448 | 2,153 | 32 |
| `tky_lq_pred_launch` | 1 | 19,986 | 1,374 | 0 |
| `tky_mdp_lookup` | 1 | 27,722 | 752 | 10 |
| `tky_lq_exec_half` | 1 | 34,985 | 4,928 | 0 |
| `tky_lq_order_half` | 1 | 29,120 | 1,434 | 0 |
| `tky_dtlb_table` | 1 | 23,423 | 4,758 | 0 |
| `tky_dtlb_port` | 3 | 5,640 | 0 | 0 |
| `tky_sq_fwd` | 2 | 12,730 | 58 | 0 |
| `tky_sq_copy` | 1 | 11,652 | 192 | 0 |
| `tky_sq_addr` | 1 | 28,646 | 8,544 | 0 |
| `tky_sq_data` | 1 | 18,586 | 3,072 | 0 |
| `tky_sq_age` | 1 | 10,557 | 2,256 | 0 |
| `tky_amo_sq` | 1 | 30,061 | 0 | 0 |
| `tky_lq_wait` | 1 | 33,053 | 3,214 | 0 |
| `tky_lq_pick` | 1 | 27,630 | 2,195 | 0 |
| `tky_lq_addr` | 1 | 28,865 | 4,236 | 0 |
| `tky_csb_merge` | 1 | 157 | 0 | 0 |
| `tky_lap_record` | 1 | 18,851 | 1,372 | 0 |
| `tky_lap_count` | 1 | 25,357 | 1,296 | 0 |
| `tky_lq_pred_addr` | 1 | 57,216 | 4,444 | 0 |
| `tky_lq_pred_verify` | 1 | 6,194 | 370 | 0 |
| `tky_mdp_bits` | 1 | 17,470 | 3,104 | 0 |
| `tky_mdp_train` | 1 | 10,478 | 2,053 | 0 |
| `tky_lq_order_pick` | 1 | 22,231 | 90 | 0 |
| `tky_lq_viol` | 1 | 33,096 | 206 | 0 |
| `tky_l1_data` | 1 | 13,961 | 6 | 64 |
| `tky_l1_ctrl` | 1 | 28,522 | 2,078 | 0 |
| `tky_mshr` | 1 | 29,323 | 1,688 | 0 |
| `tky_pipe_arb` | 1 | 6,182 | 34 | 0 |
| `tky_alloc` | 1 | 14,848 | 909 | 0 |
| `tky_ld_pipe` | 2 | 4,686 | 1,955 | 0 |
| `tky_l1_tag` | 1 | 20 | 0 | 18 |
| `tky_st_pipe` | 1 | 3,117 | 518 | 0 |
| `tky_wbb` | 1 | 12,014 | 2,256 | 0 |
| `tky_amo` | 1 | 7,561 | 636 | 0 |
| `tky_l2_if` | 1 | 6,359 | 1,721 | 0 |
| `tky_l1_state` | 1 | 15,959 | 1,472 | 0 |
| `tky_tlb_miss` | 1 | 1,894 | 297 | 0 |
| `tky_csr` | 1 | 18,372 | 2,895 | 0 |
| `tky_ctx` | 1 | 1,835 | 191 | 0 |
| `tky_rpl` | 1 | 1,418 | 30 | 0 |
| `tky_lap_count__THREAD_1` | 1 | 25,502 | 1,296 | 0 |
| `tky_lq_exec_half__FIRST_32` | 1 | 34,730 | 4,928 | 0 |
| `tky_lq_order_half__BASE_32` | 1 | 29,128 | 1,434 | 0 |
| `tky_sq_copy__THREAD_1` | 1 | 13,577 | 192 | 0 |
| tky_lsu (own) | 1 | 2,596 | 24 | 0 |
| tky_lsu (total) | 1 | 997,680 | 90,455 | 124 |

Timed at the WC corner with the block's SDC after 2,953 fanout buffers were
added, the worst register-to-register path of the block misses 2,500 ps by
309 ps. It runs from the LQ entry's thread vector (`u_lq.u_entry`) through
the launch unit of the load-address predictor (`u_lq_pred.u_launch`), the
arbiter (`u_pipe_arb`) and the LQ pick (`u_lq.u_pick`) into the replay offer
registers of `u_lq.u_addr`, so it crosses four unit boundaries, which DR-23
forbids. The worst register paths into the two load pipes meet with +747
and +561 ps, and into the top's own registers with +562 ps.

## Layout

`make pnr` takes each unit of `syn/units.mk` alone through the stock OpenROAD
flow on ASAP7, from the one configuration `syn/config.mk` and the one SDC
`syn/constraints.sdc`. `make pnr DESIGN=<unit>` lays out one unit.
`syn/units.mk` also lists the modules that are not laid out alone, each with
its reason. The whole block (about 600,000 cells) is too large for a routed
run on these machines.

The SDC clocks `clk` at 2,500 ps with 50 ps of setup and 20 ps of hold
uncertainty. Every port of a unit gets 60% of the cycle (1,500 ps) as input or
output delay, so the units on either side of a boundary keep 1,000 ps each and
the wire 500 ps. The minimum output delay is -20 ps. The minimum input delay
is 180 ps, the 30 ps clock-to-output of a partner flop after an estimated
clock insertion delay of 150 ps, because the flops inside the unit see its own
insertion delay after clock tree synthesis. A port driven straight from a
flop, or feeding straight into one, may give budget to its partner port. Each
such pair is one row of `syn/port_budgets.csv` with its reason, and the SDC
refuses a row whose two delays do not add up to 3,000 ps or that names a port
the unit lacks. `tky_lsu` itself keeps the 40% budgets of the interface guide.

Two kinds of unit input get another minimum delay:

| Input | Minimum delay | Where it is listed |
|---|---|---|
| Driven straight from a RAM macro | 368 ps, the insertion delay plus the 218 ps clock-to-output delay that the SDC reads from the macro's Liberty | `syn/macro_ports.csv`, one row per port with its reason |
| Wired straight to an input of the block | 30 ps, the block's own minimum | found by `syn/scripts/edge_ports.py` at each run |

A unit port wired to a port of the block has the interface guide's budget
at the block's pin. When the unit port is the only load of a block input, or
the only load of the block output that it drives, the block's pin is placed
against the unit and the port gets the interface guide's 40% (1,000 ps). A
port whose block net also reaches another unit or another instance keeps 60%,
which holds the 40% outside the block and the 20% wire allowance from the pin.
The launch of a block input does not follow the unit's clock tree, so it gets
no insertion credit for hold. Such a port cannot trade budget, because its
partner is outside the block, and the SDC refuses a `syn/port_budgets.csv`
row that names one. A trade row may name a bit range (`rd_set[11:0]`) where
only part of a bus comes from the partner, and the SDC refuses two rows that
give one port different delays. `make pnr` and `make synth
DESIGN=<unit>` write the list of these ports to `edge_ports.txt` in the unit's
build folder before the flow reads the SDC.

`make pnr-report` (`syn/scripts/pnr_table.py`) reads the reports of each laid
out unit and fails, naming the file, when a report or a figure in it is
missing. Slacks are taken from the extracted parasitics of the routed block at
each corner (`6_corners.rpt`) and include port paths. The last column is the
worst path between registers. The commit is the last commit that changed
`rtl/` in the checkout the run was made from.

| Unit | Commit | Cells | Macros | Area (um2) | Utilization | DRC | Unrouted | Setup WC | Hold WC | Setup BC | Hold BC | Register setup WC |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `tky_agu` | d845094 | 2,460 | 0 | 227 | 60% | 0 | 0 | -1,201 | +219 | -860 | +179 | none |
| `tky_rpl` | d845094 | 1,562 | 0 | 166 | 41% | 0 | 0 | +370 | +117 | +694 | +45 | +1,722 |

Both rows were laid out with `make pnr` from a copy of commit d845094, whose
SDC gave every unit input a 180 ps minimum delay and had no table of
macro-driven or block-edge ports. `tky_rpl` routes with every net connected
and no violation left, and meets setup and hold at both corners. `tky_agu`
has no registers, so every path crosses both of its boundaries, and with 60%
on each side the budgets leave -500 ps before any logic. Its add (`base` to
`canonical_ok`) takes about 650 ps at WC. The AGU is not a boundary of the
assembled block, which registers around `tky_pipe_arb`, so this row only
gives the delay of the add.

`tky_ld_pipe` (RTL of commit d845094, SDC of commit e27259f) passed clock tree
synthesis this time. With the 368 ps minimum delay of `tag_rd_tags` and
`data_rd_row`, the flow repaired the 260 hold violations with 421 buffers,
where both earlier runs stopped at the limit of 1,440. After clock tree
synthesis it has 7,634 instances, and timed with placement parasitics, hold
is met at both corners (+0.3 ps at WC, +1.5 ps at BC) and the registers meet
with +1,413 ps at WC. Setup misses at 122 output endpoints, by 1,007 ps at WC
and 772 ps at BC, because the flush input reaches the writeback outputs in
the same cycle (`flush_rob` to `wb_exec`, also `walk_req_valid` and
`dtlb_valid`). That path crosses the block edge and the boundary to the load
queue, so it needs a register on the flush or on the writeback kill. After
global routing it had 7,636 cells, no routing violation or antenna fault, hold
met (+5.7 ps) and the same setup miss (-1,017 ps, 122 endpoints). The run was
stopped by the 90-minute limit of the layout loop as detailed routing began,
so it has no row in the table.

Earlier runs, on the RTL of commit 2d0676f: `tky_pipe_arb` was placed and
globally routed with 9,556 cells in 903 um2 at 53% utilization. Timed with
placement parasitics its worst setup slack was -1,570 ps at WC, from the issue
operands through the AGU add to the L1 read set (`s_ldis_base` to `rd_set`),
while its registers met with +1,360 ps. `tky_mdp_sq` (2,726 cells) had its
search inputs reach its mask outputs in the same cycle (`srch_sq_idx` to
`look_mask`) with -820 ps at WC, while its registers met with +2,249 ps.

## Known issues

Expected failures, each listed with its reason in `dv/top/test_top.py`:

- `alias_traces` on both builds (`make test-long`) misses the early-issue
  target (below).

Features not built:

- A raised MSHR floor that misses in flight leave no room for is only shown
  in `STATUS` until room appears, so the 64-cycle floor bound does not cover
  MSHRs.

- No event counter counts dependence predictions as such; counter 12
  counts launches on a predicted address and counter 13 address
  mismatches.

Targets and checks not met:

- `make coverage` failed on its two `fence` park-cause bins on the RTL of
  commit 53b0882, where a load held back by an incomplete fence or atomic was
  recorded with cause `STORES`. Such a load now parks with cause `FENCE`, but
  coverage has not been measured again, so the line and branch figures and
  the bins are those of commit 53b0882. The cover bins of the design review
  findings DR-1 to DR-25 and of AMO passes read again have not been through
  `make coverage` yet; `doc/verification.rst` lists the bins that single
  test runs hit.
- `lap_snoop_wrong_address` does not reach its case: no load is launched
  in it (8 addresses predicted by the model, no launch at the ports), so
  DR-21 is covered only by the unit test of the ordering search.
- `amo_retry_flood` has never made an AMO write pass come back after its
  lock ran out (`top.amo_retry` stays empty), so the retry bound of the
  atomic unit is checked only by `a_amo_retry_bound` in `tky_amo_sva`.
- `make coverage` is not part of CI, because it compiles every simulation
  model a second time. One run took about an hour on the 8-core machine
  shared with other jobs, most of it compiling the two top-level models.
- CI (`.ci/run`) took 1,471 s (24.5 minutes) on a clean clone with an
  empty HOME on the 8-core machine, against ten minutes: `make test` 1,128 s
  (241 passed, the top-level tests each in a simulation of their own), `make
  mutants` 716 s beside it (144 rows killed), and `make lint` and `make
  elab` beside both. The block synthesis ran on two other cores at a lower
  priority during that run. Before the rework CI took 2,446 to 2,722 s. This
  is the second attempt at the CI time, so the miss stands with 1,471 s as
  its best figure. The time on two cores (`taskset -c 0,1`, target 45
  minutes) was not measured: the run started for it stopped when the disk
  of the shared machine filled. You measure CI with `env -i PATH=$PATH
  HOME=$(mktemp -d) FLOW_HOME=$FLOW_HOME .ci/run` in a clean clone, and with
  `taskset -c 0,1` in front for two cores.

- On the aliasing traces only 73.8% of the loads without a true older alias
  issued early on the default build, as measured on the dependence
  predictor's split (commit 8de6114, `alias_traces`, `make test-long`),
  before this release merged the other units. The split registers the
  resolving store's search in `tky_mdp_sq`, so a load looked up in the cycle
  its store resolves keeps that store in its wait mask for one cycle more,
  which may account for the drop. The figures before the split follow.
  Only 75.1% (default build) and 76.7% (small build,
  measured before the core model took a load's first access with a result as
  its entry) of the loads without a true older alias issue before all older
  store addresses are known, against at least 85%, while violation replays
  stay at 1.33 and 0.99 per 1,000 loads (`alias_traces` is an expected failure on
  both builds, `make test-long`; it logs the figures of every program). A load
  with a store set now ignores its alias bit, and the tables hold 1,024
  entries. Most loads still held are in `histogram`, `linked_list` and
  `memmove_short` (40% to 69% early), whose loops alias the store of an
  earlier iteration in only some iterations, which a PC-indexed store set
  cannot tell apart. A second design, measured but not kept, gave each
  store-set entry a confidence count that the load pipe lowers when a load
  waited on its set without meeting an overlapping store. It reached 82.1%
  (default) and 83.5% (small) but with 2.70 and 2.27 replays per 1,000
  loads, over the limit, and 76.3% and 77.2% within the limit once a load
  that violated after a skipped wait kept its count. Both attempts missed,
  and the second gained 0.3 points within the limit for 5,120 more flops,
  so the simpler first design is kept.
- The 64-cycle floor bound is composed from proved steps in `make formal`
  (62 cycles), not proved in one piece. The composition assumes that the
  thread holding the entries commits nothing and is flushed only by the
  reclaim while the shortfall lasts, and that the floors and caps do not
  change again. The allocator proofs hold only at two LQ, nine SQ and two
  MSHR entries, the SQ forwarding proof only at four entries and the
  violation proof at four LQ and four SQ entries with a model of the E2 and
  E3 pipe registers. The CSB proof leaves out an error reported for a
  waiting CSB entry while older entries of its thread are unwritten, and no
  proof covers the choice in E2 between an SQ and a CSB candidate.
- Port budgets of DR-23 still missed by the units synthesized alone, each
  before placement at the WC corner with the SDC of this release (`make
  synth DESIGN=<unit>`, commits as in the unit table above). Paths that run
  from an input to an output of one unit: `tky_pipe_arb` from the issue
  operand `s_ldis_base` through the 12-bit add, the bank check and the pick
  to `rd_set` (1,043 ps inside the arbiter, about -390 ps with the traded
  budgets, so the bank check and pick must be ready from registered state
  before the issue arrives), `tky_dtlb_port` from `lookup_tid` to
  `lookup_hit` (-1,240 ps, a 690 ps tag compare between the pipe registers),
  `tky_lq_pred_launch` `lch_valid` (-1,100 ps), `tky_lq_pred_verify`
  `look_verify` (-881 ps), `tky_lq_order_pick` from `s_ldcmt_*` to
  `ldld_cand_*` (-963 ps), `tky_mdp_lookup` from `lq_release` to
  `mdp_ld_valid` (-810 ps), `tky_lq_entry` from `lq_release` (-1,137 ps) and
  `tky_lq_addr` from `cmt_va` (-1,092 ps). Paths that cross two unit
  boundaries, which DR-23 forbids: the LQ entry state through the pick into
  the offer registers of `tky_lq_addr` (-1,499 ps on the pick), the LQ's
  `rob_vec` and `older_vec` through the S3 pick of `tky_lq_viol` into
  `tky_rpl`, the SQ entry flops through `tky_sq_fwd` into the load pipe
  (`ent_ppn1` to `fwd_hit`, -1,088 ps before the trade rows), `rpl_va` from
  `tky_sq_addr` through the replay select of `tky_sq_state`, the CSB forward
  result through `tky_csb_merge` into the load pipe (`tky_csb_thread`
  `fwd_e2_pa` to `fwd_hit` -822 ps, `tky_csb_merge` -579 ps), and in the
  load-address predictor `trn_match` and `trn_clear` (-535 ps) and
  `look_hit` (-460 ps) of `tky_lap_lookup`, used by the count and record
  units in the same cycle. Smaller misses: the commit index into the table
  bypass of `tky_lap_lookup` (-306 ps), the pick of `tky_lq_order_pick`
  from `tid_vec` (-291 ps, a trade row with the LQ's flop-driven
  `lq_tid_vec` can cover it), the launch pick (-107 ps) and `pick_entry` of
  `tky_lap_record` (-29 ps). The flush input of `tky_ld_pipe` reaches its
  writeback outputs in the same cycle (-1,017 ps after global routing, see
  Layout).
- `tky_lq_pred_addr` has 57,216 cells, past the 40,000-cell limit for a unit
  laid out alone, because its 64 x 64-bit address array is read by four
  ports through flop selects. Its reads know their index a cycle ahead, so
  the array can move into four copies of `tky_ram_1r1w`, but a 64 x 64 copy
  is exactly 4,096 bits, which the wrapper keeps in flops. That has not been
  done. `tky_sq_state` (37,276 cells with area mapping) and
  `tky_csb_thread` (36,441) are under the limit but past the 35,000 cells
  aimed at.
- Only `tky_rpl` is routed with every figure met (`make pnr`, RTL of commit
  d845094, with the SDC before this release's minimum delays). `tky_ld_pipe`
  reached detailed routing with hold met and setup missed, and no other unit
  of `syn/units.mk` was laid out in this release. Second attempt at the
  layout: every unit is split below 40,000 cells but one, and the layout of
  the units was not reached for want of machine time.
- With the E1 issue check alone (commit df16f19, before the predicted-launch
  changes were merged with it) `lap_stride_steady` and
  `lrsc_loop_vs_miss_stream` failed on the default build. In the second the
  oldest load of the missing thread got no result after cycle 1,004. Both
  pass on the merged RTL, but the cause of the hang was not isolated, so it
  may come back. A load parked behind a fence or atomic with cause STORES is
  not the cause, because both causes wake on the same release of the block.
- The whole block, synthesized unit by unit and joined (`make synth`,
  commit cc97c64), misses 2,500 ps between registers by 309 ps at the WC
  corner before placement, on the path from the LQ entry state through the
  predicted-launch unit, the arbiter and the LQ pick into the replay offer
  registers (see Synthesis). It has 997,680 cells and 90,455 flops, far above
  the architecture's estimate of about 600,000 cells and 62,000 flops.
- No synthesized netlist of the whole block has been checked by `make gates`
  or `make gates-top`: the joined netlist was ready only at the end of the
  release, and its Icarus compile was estimated at about 30 minutes from
  `tky_l1_ctrl` (28,522 cells, 90 s to compile and 20 s to simulate, commit
  d845094). The netlists of `tky_rpl`, `tky_ld_pipe`, `tky_pipe_arb` and
  `tky_l1_ctrl` pass `make gates`. Run on the RTL in Icarus, whose registers
  start unknown, `smoke` fails at 1,335 ns because the L2 model reads an
  unknown snoop response payload while `m_l2_srsp_valid` is high.
- Of the 155 mutant rows, seven survive and are listed in
  `dv/mutants/open.tsv` with their reasons, two are waived
  (`dv/mutants/waivers.tsv`, M10 and M16) and two are proved equivalent
  (`dv/mutants/equivalent.tsv`, M26 by eqy and M25 by the reset miter of
  `scripts/reset_equiv.py`). The others are killed, each by the test its row
  names (`make mutants`, and `python3 scripts/mutants.py run --id` for the
  rows added in this release). The survivors: M27 and M314 and M327 change
  values that no legal input reads (a reset value written at allocation,
  padding bits of a macro write mask, a default overwritten at allocation),
  and none is proved equivalent yet; M33, M124, M133 and M323 need directed
  tests,
  because the violation testbench no longer reaches an E3 violator excluded
  by a young forward source (M33), no test makes a load wait behind an older
  fence while unrelated older stores resolve (M124), and no test resolves a
  store over a parked younger load (M133), and no test measures the
  starvation bound of two threads on one load pipe (M323). The rows of
  `open.tsv` run in
  `make mutants-open`, outside CI.

Weaknesses found:

- Counters 4 (order replays), 5 (load-load replays) and 10 (early loads)
  are checked at non-zero counts against the event model by
  `counters_order_replay`, `counters_ldld_replay` and `counters_exact`.
  Counters 8, 12 and 13 are checked at non-zero counts by
  `counters_address_prediction` (three each per thread): the mispredictions
  against the predictor model, the address replays against the mispredicted
  launches whose data was sent, and the launches against those seen at the
  ports, because the model arms a launch but cannot tell whether a free pipe
  slot comes before the issue.

- Few loads complete from a predicted address. A launch takes only a pipe
  slot that no issue or replay claims, and a core that issues close to two
  loads per cycle leaves few such slots: 6 of 960 stride-stream loads in
  `lap_stride_steady` on the default build. An issue that the LQ holds in
  E1 (blocked, or waiting for its launch) still takes the slot it was given
  in E0, because the arbiter no longer reads the LQ entry at issue.
- A launch that misses the DTLB is dropped for good, without a walk, so
  launches that run far ahead of their issue after an SFENCE.VMA gain
  nothing. A launch that misses the L1 waits for its fill, but an issue that
  comes before the fill withdraws it, so over cold lines a launch mostly
  acts as an early miss request.
- A new PC predicts only after one of its counted instances commits, which
  makes its in-flight count exact. A short stream whose loads are all
  dispatched before its first commit is never predicted.
- A thread gets no address prediction while its records are recounted after
  a flush, for up to 32 cycles on the default build.
- Each thread running one context uses a quarter of its predictor entries,
  because the partitions are static.
- A reclaim request reaches `m_rpl_valid` two cycles after its search last
  saw the named entry live. If the core commits that load or store in those
  two cycles, the request names an operation that has already left, and the
  flush takes more of the thread's operations than the shortfall needs.
- One search runs per pool at a time, so a shortfall that appears while a
  search for an earlier one runs waits up to 18 cycles for it. The bound in
  `doc/interface.rst` allows for one such wait, and relies on the credit
  that the earlier request frees to end the wait before a third search.
- A one-set drain stream is paused after seven drains so that loads to that
  set get in, which limits it to about 0.63 drains per cycle.
- The other thread's atomics wait for any lock to end, up to 64 cycles each
  time.
- Grant acks leave in install order, so a line whose waiter has used it
  keeps its MSHR until the older installs have sent their acks, up to 16
  cycles more.
- A dirty victim that finds the write-back buffer full takes one pass
  through the control pipe before its MSHR waits for a free entry.
- No event counter counts the dependence predictor's periodic clears, so its
  clear pulse stays waived in `rtl/lint_waivers.vlt`.
- The bound of three reads per AMO is checked by an assertion, but the flood
  of fills and snoops in `amo_retry_bound_flood` (`make test`, `dv/unit/mem`)
  never delayed a write pass past its lock, so no retry was seen there.
- The pipeline protocol model runs atomics on one line only, and neither
  protocol model can show the snoop-wait bound. That bound rests on the
  `tky_amo_sva` checker in simulation.
- The load-load ordering search finds loads by line, so a write to other
  bytes of the line, or a snoop after which the older load still reads the
  old value, also replays the younger load. An eviction made for an older
  load's own miss replays the thread's younger loads that had read the
  victim line, so conflict misses in one set cost extra replays. Neither
  cost has been measured.
