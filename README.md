# Tokay-LSU

Tokay-LSU is the load-store unit and 32 KiB L1 data cache of a two-thread SMT
RV64 out-of-order core. It is written in Verilog-2005 for one 400 MHz clock
on ASAP7.

```
 dispatch ──> tky_alloc (floors, caps, reclaim) ──> tky_lq / tky_sq
          └─> tky_ctx ──> tky_mdp (store sets, distances, alias bits), tky_lap (strides)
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

- Two load pipes (E0 to E3) and one store pipe (S0 to S3). Wakeup in t+1,
  cancel in t+3 and data in t+4 give a four-cycle load-to-use for an L1 hit
  and for a full store-to-load forward.
- A 64-entry load queue, 48-entry store queue and 16 MSHRs shared by both
  threads, with per-thread floors and caps that can be changed while both
  threads run, and a reclaim replay that frees entries for a thread below
  its floor.
- Speculative disambiguation. Every resolving store address searches the
  executed younger loads of its thread and names the oldest violator.
- Memory dependence prediction with 1,024 store-set and 1,024 alias entries,
  PC-tagged and partitioned per thread and context slot. A store distance, a
  wait confidence and a sticky alias bit let a load wait only for the stores
  of its set that it has recently aliased.
- A 256-entry stride predictor with init, transient and steady states. A
  steady load is launched on its predicted address in a free pipe slot and
  completes without a second access when its issued address matches.
- Byte-mask forwarding from the youngest older store of the thread, from the
  store queue and a committed store buffer of six line entries per thread.
- A 48-entry DTLB tagged by thread and ASID, 4 KiB, 2 MiB and 1 GiB pages,
  Sv39 permissions, two outstanding walks and SFENCE.VMA.
- A 32 KiB, 8-way, virtually indexed and physically tagged MESI cache with
  three tag copies and eight data banks on the ASAP7 register-file macro, a
  cache control pipe, a four-entry write-back buffer and an L2 protocol with
  grant acks and error responses.
- AMO, LR and SC under a bounded line lock, FENCE, and accesses that cross a
  word, a line or a page.
- A load-load ordering search on snoops, evictions and the other thread's
  writes.
- Twenty 64-bit event counters per thread. Software sees the block through
  `tky_lsu_regs.h`.

## Building and testing

You need Verilator 5.052, slang, Yosys with SymbiYosys, Icarus Verilog and
the Python packages of `requirements.txt` (cocotb 2.1, cocotb-coverage). The
RV64 programs need `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf`
and `qemu-user`, and `make model` needs `rumur`. CI runs `.ci/run`, which
installs these packages, builds the traces and runs the tests as below.

```sh
make traces
TKY_MAKE_JOBS=2 make test TEST_JOBS=$(nproc) JOBS=2
make coverage
```

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | Unit and top-level cocotb tests on fixed seeds with assertions on, which also write the coverage data |
| `make elab` | Yosys elaboration of the default build and the lower parameter ends, failing on a latch, loop, undriven or multiply driven net |
| `make coverage` | Line, branch and cover-bin goals on the data of `make test` |
| `make formal` | SymbiYosys proofs of `dv/formal` |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its fastest catching test, or proved by its proof. Prints the killed, proved, waived and not-killed counts and fails on any survivor that is not waived |
| `make test-long`, `make mutants-open` | The long runs, and the waived, proved and open mutant rows alone (outside CI) |
| `make model` | Rumur protocol models (outside CI) |
| `make mdp-study` | The dependence predictor study on the aliasing traces (outside CI) |
| `make synth`, `make pnr`, `make pnr-report`, `make gates`, `make gates-top` | Synthesis, layout and gate-level checks on ASAP7 (outside CI) |

The block is past the 40,000 cells of one routed run, so `make pnr` lays
it out unit by unit from one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`), and `make synth` maps the units alone and times
them joined (`doc/implementation.rst`).

`rtl/tky_lsu.f` is the default build. `tky_lsu_lq32.f`, `tky_lsu_lq64.f`,
`tky_lsu_sq24.f`, `tky_lsu_sq48.f`, `tky_lsu_mshr8.f`, `tky_lsu_mshr16.f`,
`tky_lsu_t1.f` and `tky_lsu_t2.f` set one parameter to one end of its
range. The small top-level build has one thread, 32 LQ and 24 SQ entries and
8 MSHRs.

QEMU's user-mode emulator (`qemu-riscv64`) stands in for Spike, which no
registry these machines reach serves. It supplies each load's address and
value for the RV64 programs in `dv/tests/cases`.

## Documents

- `doc/interface.rst`: ports, registers, protocol rules and bounds
- `doc/microarchitecture.rst`: units, pipelines, arrays and the predictor study
- `doc/verification.rst`: testbenches, coverage, proofs and mutants
- `doc/design_review.rst`: design review findings and the tests that cover them
- `doc/implementation.rst`: synthesis, layout, gate-level checks and CI

## Measured results

Each figure comes from the make target or test beside it, on the default
build unless the row says otherwise. The rows of `make test` and
`make test-long` were measured on commit 8cdc9c4, whose RTL differs from
this release's only in the replay port's merge (d23978d). The rows of
`make test` match those of commit b664c6e, before the last change to the SQ
forward pick. The coverage, proof, mutant and two-core CI rows come from
`.ci/run` on commit 8cdc9c4. The rows of `make test` and `make test-long`
and the coverage, mutant and two-core CI rows give figures of that commit,
not of the present RTL, in which `tky_rpl.v` and `tky_rpl_ldld.v` changed
and mutants M331 and M335 moved to new lines; the proof tasks read neither
file. The eight-core CI row names its own, earlier commit. The
other rows name their commit or come from the implementation and
verification guides.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Load-to-use, L1 hit and full store-to-load forward, thread 0 and thread 1 | 4 cycles | 4 cycles on both threads | `make test` (`load_to_use`) |
| Loads and stores per cycle, single-thread L1-resident stream without aliasing | at least 1.8 and 0.9 | 1.87 and 0.93 | `make test` (`throughput`) |
| The same, loads and stores on three pages each, sharing page offsets | at least 1.8 and 0.9 | 1.85 and 0.93 (6,200 loads and 3,100 stores in 3,350 cycles) | `make test` (`throughput_other_pages`) |
| Stores per cycle, two non-coalescing store streams, both threads | at least 0.9 | 1.00 (3,000 stores in 3,006 cycles) | `make test` (`store_throughput_two_threads`) |
| Loads without a true older alias that issue before all older store addresses are known, aliasing traces | at least 85% | missed: 78.1%, small build 80.1%, best default figure 79.1% (commit 8e91df0) | `make test-long` (`alias_traces`) |
| Violation replays per 1,000 loads after warm-up, same runs | at most 2 | 2.00, small build 1.90 | `make test-long` (`alias_traces`) |
| The same two figures in the predictor study's model, kept setting | at least 85%, at most 2 | missed: 80.9% and 1.66, small build 82.3% and 1.49, against 98.1% for a perfect predictor | `make mdp-study` |
| Victim load throughput beside an adversary that floods misses and unresolved stores, share of its solo figure | at least 40% | 40% (0.797 of 1.971 loads per cycle), and 41% (0.810) with the adversary's LQ cap at 56 | `make test` (`victim_throughput`, `victim_throughput_capped`) |
| Wait of a thread below its LQ or SQ floor for an entry | at most 64 cycles | 18 (LQ) with random floor and cap changes, 27 (LQ) and 19 (SQ) after a raise | `make test` (`partition_floor_latency`, `partition_floor_raise`) |
| Read request of a thread below a raised MSHR floor, from the last Data beat that frees an MSHR | at most 64 cycles | 26 (25 to 26 over six freed MSHRs) | `make test` (`mshr_floor_pending`) |
| Floor bound composed from the proved steps and the 16-cycle flush response | at most 64 cycles | 63 cycles | `make formal` (`dv/formal/README.rst`) |
| Oldest load's wait without a result once the L2 has answered, same-set miss stream | at most 256 cycles | 191 cycles | `make test` (`miss_stream_oldest_load`) |
| Oldest load behind seven store ownership misses at an L2 latency of 60 cycles, from the last store fill | at most 256 cycles | 16 cycles on both threads (544 cycles from its issue) | `make test` (`oldest_load_behind_store_misses`) |
| Units routed with every net routed, no DRC violation and no negative setup or hold slack at WC and BC, 400 MHz | every unit | missed: 2 of 44, `tky_rpl` (5,020 cells, setup +185 ps and hold +6 ps at WC, +603 and +4 ps at BC) and `tky_ctx`. `tky_amo`, `tky_st_pipe`, `tky_l1_state`, `tky_wbb`, `tky_alloc` and `tky_pipe_arb` miss setup at WC on port paths by 681, 1,006, 1,158, 1,286, 1,317 and 1,390 ps (best figures 680, 1,001, 1,131, 1,284, 1,303 and 1,390 ps, the first five from commit 9cef88c with the earlier flow settings). `tky_l1_tag`, `tky_ld_pipe`, `tky_tlb_miss` and `tky_l2_if` (at 20% utilization) stop in clock tree synthesis on hold, `tky_amo_sq` in I/O placement. These 13 units were laid out on commit d23978d with the present flow settings; the other 31 have not been laid out | `make pnr`, `make pnr-report` |
| Units under 40,000 cells for layout | every unit | missed: `tky_mdp_conf` (73,041 cells), `tky_lq_wait` (40,306) and `tky_csb_thread` (40,159) are over | `make synth DESIGN=<unit>` |
| Whole block synthesized, register to register at WC before placement | at least 0 ps | not run on this RTL, -309 ps on commit cc97c64 | `make synth` |
| Joined netlist from X in Icarus: control outputs known after reset, one top-level test | pass | not run on a complete netlist, pass on commit 2969d20 with 23 and 21 units as RTL | `make gates`, `make gates-top TESTS=smoke` |
| Line and branch coverage of every RTL unit | at least 90% each | met, lowest 94.7% (`tky_alloc_reclaim.v` lines), 1,205 of 1,206 lines and 1,425 of 1,428 branches, no exclusion | `make coverage` |
| Cover bins: corner cases, replay causes, faults, park causes, partition changes, flush events, review findings | every bin hit | 99 of 99 | `make coverage` |
| Proofs of forwarding, violation search, allocator bound and reclaim | proved | 15 of 15 tasks: 10 proofs by k-induction at depths 1 to 8, 5 covers at depths 8 to 24 | `make formal` |
| Rumur message and control-pipe models | no error, under 5 minutes each | no error (3,324,970 and 3,625,756 states, 110 to 230 s) | `make model` |
| Mutant rows killed, proved equivalent or waived (at most two waived) | every row | 165 of 172 killed, 6 proved equivalent (M25, M26, M27, M314, M327, M378), 1 waived (M10), none left, every row in CI | `make mutants` |
| `.ci/run` on 8 cores | at most 30 minutes | missed: 38.9 minutes (2,334 s, elaboration the longest step at 1,386 s) on commit e4e71f0, with two other simulations beside it for its first 13 minutes. Not run on eight cores since | `.ci/run` |
| `.ci/run` on 2 cores (`taskset -c 0,1`) | at most 100 minutes | 60.5 minutes (3,628 s, `make test` the longest step at 3,343 s), with a layout run on three of the other six cores | `.ci/run` |

## Known issues

Expected failures, each with its reason in `dv/top/test_top.py`:

- `alias_traces` on both builds (`make test-long`) misses the 85%
  early-issue target (78.1% default, 80.1% small) with the replay target
  met. The PC-indexed rule holds loads that alias at random distances
  (`histogram`), and none of the 66 settings of the predictor study reached
  85%, while a perfect predictor reaches 98.1%.
- `mdp_distance_change` (DR-27) on both builds. The second call violates
  where the model's timing does not, and because that violation is fresh
  and the load already sticky, the distance freezes and later calls wait
  for the whole set.
- `amo_retry_flood` (`make test-long`) never brings an AMO write pass back
  after its lock ran out. `amo_lock_runs_out` reaches that retry on both
  threads and passes.
- `lock_evict_amo` never brings an eviction to C2 without a victim while
  an AMO lock holds the last way of the set. An eviction was offered to
  the set in that state, but it entered the control pipe only after the
  AMO's write pass, so the wait that the LR tests reach has not been seen
  behind an AMO lock. `evict_waits_for_amo_lock` of `dv/unit/mem` checks
  that such an eviction waits for the AMO and passes.

Targets and checks not met:

- Layout: 2 of 44 units routed with every figure met on commit d23978d
  (`tky_rpl` and `tky_ctx`). Six units miss setup on port paths, from
  681 ps (`tky_amo`) to 1,390 ps (`tky_pipe_arb`), while their
  register-to-register paths meet; the smaller misses of five of them,
  given in the results row, come from commit 9cef88c with the earlier flow
  settings, which repaired only the worst 5% of the failing endpoints and
  skipped last-gasp repair. `tky_l1_tag`, `tky_ld_pipe`, `tky_tlb_miss`
  and `tky_l2_if` stop in clock tree synthesis because hold repair reaches
  the flow's buffer limit (`tky_l2_if` at the 20% utilization it now has;
  at the default it stopped in I/O placement), and `tky_amo_sq` stops in
  I/O placement for want of die edge. These 13 units were laid out with the
  present flow settings; the other 31 units have not been laid out.
- Port paths of 9 units miss their budgets in `make synth DESIGN=<unit>`,
  and three boundaries carry a whole array where one entry is used
  (`doc/implementation.rst`, section Unit port budgets).
- `tky_mdp_conf` has 73,041 cells, past the 40,000-cell limit for a unit
  laid out alone, because it is not split per thread. `tky_lq_wait`
  (40,306) and `tky_csb_thread` (40,159) are just past it.
- The unit layouts check hold at each unit's ports against the credits of
  `syn/constraints.sdc`, not across joined units: clock skew between units,
  block inputs that reach a unit through another unit's logic, and the
  joined netlist are not timed for hold (`doc/implementation.rst`).
- The whole block has not been synthesized on this RTL, because the block
  run did not finish beside other work (last figure -309 ps, commit
  cc97c64).
- `make gates` and `make gates-top` have not run on a complete joined
  netlist, which would need about 10 GB in Icarus.
- `.ci/run` took 38.9 minutes on eight cores on commit e4e71f0, past the
  30-minute aim, in a run that had two other simulations beside it for its
  first 13 minutes. This release was run only on two cores (60.5 minutes).
- Mutant M10 (the reset value of the SQ data wake history of
  `tky_lq_entry`) survives and is waived. It wakes a load parked in the
  first three cycles after reset once too early, which costs one replay.
- The 64-cycle floor bound is composed from proved steps, not proved in one
  piece, and the proofs hold only at the small sizes of `dv/formal`.
- The RTL has 21,421 lines in `rtl/*.v` and `rtl/*.vh`, past the 16,000
  to 20,000 lines of the requirements.

Weaknesses found:

- Victim throughput passes with 40.4% against 40% (41.0% on the previous
  release), at the limit, partly because a replay offer comes two cycles
  after its entry is ready. The cause of the drop has not been traced.
- A younger replay offer can pass an older ready entry of its thread for a
  few cycles (5 seen, the LQ testbench fails at 8).
- In `alias_traces`, `linked_list` issues 58.7% of its loads early on
  thread 1 of the default build, against 70.0% on the small build and
  68.6% in the predictor model. A likely cause, not checked by a run, is that it follows
  `histogram` on the same thread and context, and every trace program is
  linked at the same base address, so its loads may find `histogram`'s
  trained store-set entries and alias bits at the same PCs.
- Few loads complete from a predicted address (0.8% and 0.2% in
  `lap_stride_steady`), because a launch takes only a pipe slot that no
  issue or replay claims.
- A launch that misses the DTLB is dropped without a walk, a new PC
  predicts only after one of its instances commits, and a thread gets no
  address prediction for up to 32 cycles after a flush.
- A thread running one context uses a quarter of its predictor entries,
  because the partitions are static.
- A one-set drain stream pauses after seven drains so that loads reach the
  set, which limits it to about 0.63 drains per cycle.
- The load-load ordering search compares lines, so a write to other bytes
  of the line also replays a younger load. The cost has not been measured.
- No event counter counts the dependence predictor's periodic clears.
- A miss that was refused an MSHR hands the MSHR priority to its thread
  for up to 32 cycles, so when that load is flushed the other thread can
  wait up to 32 cycles for the last free MSHR. The MSHR credit counts every
  miss request of the cycle as taken, also one that then joins an MSHR or
  retries, so a credit can be understated for one cycle.
- With one LQ or SQ entry left to a thread, its dispatch credit is offered
  only every other cycle, which costs dispatch bandwidth near a cap.
- A load or store miss whose page's walk answered between its DTLB lookup
  and its miss request sends a walk of its own instead of replaying at once.
- An atomic reaches the cache three cycles after its commit and an SC its
  line about 7 cycles after, because its fields are read by index in the SQ
  parts that hold them.
- A load parked on cause CSB, or on a page alias with a committed store,
  waits until every CSB entry of its thread ahead of that store has
  drained, and each of them may need an ownership fill that is requested
  only at the head of the drain. This is the likely cause of the 280-cycle
  wait that one run of `miss_stream_oldest_load` saw before the rotating
  eviction pick, which has not been run again.
- `tky_sq_addr` has 39,502 cells, close to the 40,000-cell limit.
- The CSB forward pick still compares VA bits 11:3 only, so a load parks on
  a committed store of another page at its page offset (50 parks in 6,200
  loads of `throughput_other_pages`). The SQ's synonym check parks a load
  on the lowest-numbered store of another VA page that it passed over,
  which may not be the store that matched, and also on a store whose PPN
  bits 7:0 match by chance. Both cost only replays.
- The SQ's synonym check uses about 400 ps after the DTLB's PPN arrives in
  E1. `tky_sq_fwd` meets its budgets alone (+152 ps), but `tky_dtlb_port`
  already misses its lookup budget, and fixing that miss must now meet
  this path too. The reclaim candidate's check against the commits of its
  offer cycle, on the way to the replay register, has not been synthesized.
- The control-pipe model of `make model` has two ways, two MSHRs and two
  lines, so it never reaches an eviction that finds no usable way behind a
  lock. That case is reached only in simulation (`evict_waits_for_lock`,
  `lock_evict_lr` and the lock-wait tests of `dv/unit/mem`).
- The unit testbenches start their clocks without first driving `clk` and
  `rst_n` low, and fourteen bound checkers (for example those of the
  allocator, the LQ and the predictor) check from any edge with `rst_n`
  high, even before a first reset. They pass on the fixed seeds of the unit
  tests, which have not been swept. The top-level testbench drives both low
  before the first evaluation, and `make test` runs `smoke` from eleven
  more seeds on both builds.
