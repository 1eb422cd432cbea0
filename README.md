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

- Two load pipes (E0 to E3) and one store pipe (S0 to S3). Speculative wakeup
  in t+1, cancel in t+3 and data in t+4 give a four-cycle load-to-use for an L1
  hit and for a full store-to-load forward.
- Shared 64-entry load queue, 48-entry store queue and 16 MSHRs with per-thread
  floors and caps that the APB registers change while both threads run, and a
  reclaim replay that frees entries for a thread below its floor.
- Speculative disambiguation: a load enters a pipe before older store addresses
  of its thread are known (unless SSBD applies), and every resolving store
  address searches the executed younger loads and names the oldest violator.
- Memory dependence prediction: 1,024 PC-indexed store-set entries and 1,024
  alias entries with PC tags, partitioned per thread and context slot. Each
  store-set entry carries a store distance, a wait confidence and a sticky
  violation count, so a load waits only for the stores of its set at the
  learned distance, and only while its set has recently aliased.
- Load-address prediction: a 256-entry stride table with init, transient and
  steady states. A steady-state load is launched on its predicted address in a
  pipe slot that no issue or replay takes, and completes without a second
  access when its issued address matches.
- Byte-mask forwarding from the youngest older store of the thread, from the
  store queue and the committed store buffer (six line-granular entries per
  thread), with data-wait, partial-overlap and 4 KiB alias stalls.
- 48-entry DTLB tagged by thread, ASID and global bit, 4 KiB, 2 MiB and 1 GiB
  pages, Sv39 permission checks, two outstanding walks and SFENCE.VMA.
- 32 KiB, 8-way, virtually indexed and physically tagged L1 with three tag
  copies, eight data banks and MESI states on the ASAP7 64 x 64 register-file
  macro, a cache control pipe for fills, evictions, snoops, atomics and drains,
  a four-entry write-back buffer and the L2 protocol with grant acks and error
  responses.
- AMO, LR and SC in the control pipe under a bounded line lock, FENCE, and
  accesses that cross an 8-byte word, a line or a page.
- Load-load ordering search on snoops, evictions and the other thread's writes.
- Twenty 64-bit event counters per thread, read as one snapshot.

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | Unit and top-level cocotb tests on Verilator, fixed seeds, assertions on, except the long runs below; writes the coverage data |
| `make elab` | Yosys elaboration of the default build and the lower parameter ends; fails on a latch, loop, undriven or multiply driven net |
| `make coverage` | Merges and checks the line, branch and cover-bin data of `make test` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its catching test |
| `make test-long`, `make mutants-open` | The long runs and the surviving mutant rows (outside CI) |
| `make model` | Rumur protocol models (outside CI) |
| `make mdp-study` | The dependence predictor study on the aliasing traces (outside CI) |
| `make synth`, `make pnr`, `make pnr-report`, `make gates`, `make gates-top` | Synthesis, layout and gate-level checks on ASAP7 (outside CI, see `doc/implementation.rst`) |

CI runs `.ci/run`, which installs the Debian and Python packages it needs
and runs `make lint test elab coverage formal mutants`. `doc/verification.rst`
describes how the steps share the machine. These runs stay out of `make test`:

| Run | Target | Reason |
|---|---|---|
| `dv/top` `alias_traces`, default and small builds | `make test-long` | The early-issue figure over the nine trace programs, an expected failure that takes over three minutes per build |
| `dv/top` `amo_retry_flood`, default build | `make test-long` | An expected failure that floods fills and snoops around 64 atomics for over a minute |
| Mutant rows of `dv/mutants/open.tsv`, `waivers.tsv` and `equivalent.tsv` | `make mutants-open` | They run the whole catching test or a proof, and their survival cannot fail CI |

The file lists are in `rtl/`. `tky_lsu.f` is the default build, and
`tky_lsu_lq32.f`, `tky_lsu_lq64.f`, `tky_lsu_sq24.f`, `tky_lsu_sq48.f`,
`tky_lsu_mshr8.f`, `tky_lsu_mshr16.f`, `tky_lsu_t1.f` and `tky_lsu_t2.f` set
each parameter to one end of its range. Software sees the block through
`tky_lsu_regs.h`.

QEMU's user-mode emulator (`qemu-riscv64`) stands in for Spike, which no
registry these machines reach serves. It supplies each load's address and
value for the RV64 programs in `dv/tests/cases`.

## Documents

- `doc/interface.rst`: ports, registers, protocol rules and bounds
- `doc/microarchitecture.rst`: units, pipelines, arrays and the predictor study
- `doc/verification.rst`: testbenches, coverage, proofs, mutants and CI
- `doc/design_review.rst`: design review findings and the tests that cover them
- `doc/implementation.rst`: synthesis, layout and gate-level checks

## Measured results

Each figure comes from the make target named beside it, on the default build
unless the row says otherwise.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Load-to-use, L1 hit and full store-to-load forward, both threads | 4 cycles | 4 cycles | `make test` (`load_to_use`) |
| Loads and stores per cycle, single-thread L1-resident stream | at least 1.8 and 0.9 | 1.87 and 0.93 | `make test` (`throughput`) |
| Stores per cycle, two non-coalescing store streams, both threads | at least 0.9 | 1.00 (3,000 stores in 3,006 cycles) | `make test` (`store_throughput_two_threads`) |
| Victim load throughput beside an adversary, share of its solo figure | at least 40% | 41% (0.809 of 1.971 loads per cycle), 41% with the adversary's LQ cap at 56 (0.814) | `make test` (`victim_throughput`, `victim_throughput_capped`) |
| Wait of a thread below its LQ or SQ floor after a floor or cap change | at most 64 cycles | 24 cycles (LQ) with random changes, 30 (LQ) and 24 (SQ) after a raise | `make test` (`partition_floor_latency`, `partition_floor_raise`) |
| Read request of a thread below a raised MSHR floor, from the last beat of the Data response that frees an MSHR | at most 64 cycles | 34 cycles (26 to 34 over six freed MSHRs) | `make test` (`mshr_floor_pending`) |
| Oldest load's wait without a result under a same-set miss stream, L2 owing nothing it needs | at most 256 cycles | 166 cycles | `make test` (`miss_stream_oldest_load`) |
| Early issue of loads without a true older alias, aliasing traces | at least 85% | 74.4% on this RTL, small build 80.9%; best default figure 79.1% (commit 8e91df0) (missed) | `make test-long` (`alias_traces`) |
| Violation replays per 1,000 loads after warm-up, same runs | at most 2 | 1.96 on this RTL, small build 1.79 | `make test-long` (`alias_traces`) |
| The same two figures in the predictor study's model, kept setting | at least 85%, at most 2 | 80.9% and 1.66, small build 82.3% and 1.49; a perfect predictor 98.1% | `make mdp-study` |
| Line and branch coverage of every RTL unit | at least 90% each | met by every unit, lowest 94.4% (`tky_alloc_reclaim.v` branches), no exclusion (commit df3f14e) | `make coverage` |
| Cover bins: corner cases, replay causes, fault kinds, park causes on both threads, partition changes, review findings DR-1 to DR-30, AMO retry | every bin hit | 99 of 99 | `make coverage` |
| Proofs: SQ and CSB forwarding, violation search, allocator bound and reclaim | proved | all 15 tasks passed: 10 proofs by k-induction at depths 1 to 8, 5 bounded cover tasks at depths 8 to 24 | `make formal` |
| Floor bound composed from the proved steps and the 16-cycle flush response | at most 64 cycles | 63 cycles | `make formal` (`dv/formal/README.rst`) |
| Rumur message and control-pipe models | no error | no error (3,324,970 and 3,625,756 states) | `make model` |
| Mutants killed, proved equivalent or waived | every row | 151 of 158 rows killed in CI, 5 proved equivalent (M25, M26, M27, M314, M327), 1 waived (M10), 1 open (M378) | `make mutants`, `make mutants-open` |
| Units under 40,000 cells for layout | every unit | every unit but `tky_mdp_conf` (73,041 cells) | `make synth DESIGN=<unit>` |
| Units routed with no DRC violation and no negative slack at WC and BC, 400 MHz | every unit | 2 of 44: `tky_ctx` and `tky_rpl`, on RTL that has changed since; `tky_ld_pipe` and `tky_pipe_arb` miss setup at WC by 858 and 1,324 ps (commit 2969d20); 40 not laid out | `make pnr`, `make pnr-report` |
| Whole block, register to register at WC before placement | at least 0 ps | not run on this RTL (the block run did not finish); -309 ps on commit cc97c64 | `make synth` |
| `.ci/run` on 8 cores | at most 30 minutes | 37.3 minutes (2,237 s, commit df3f14e, 12,047 s of CPU, started at a load average of 15.7 beside a layout run) (missed) | `.ci/run` |
| `.ci/run` on 2 cores (`taskset -c 0,1`) | at most 100 minutes | not measured on this RTL; its 12,047 s of CPU need at least 100 minutes on two cores; 74 minutes on commit 3eebc5a | `.ci/run` |

## Known issues

Expected failures, each with its reason in `dv/top/test_top.py`:

- `alias_traces` on both builds (`make test-long`) misses the early-issue
  target of 85%, with the replay target met. On this RTL the default build
  gives 74.4% and 1.96 violation replays per 1,000 loads, and the small
  build 80.9% and 1.79. This is the third design measured against the
  target. The predictor study (`doc/microarchitecture.rst`, `make
  mdp-study`) swept 66 settings of the store distance, wait confidence and
  sticky count, and none reached 85% in the model. A perfect predictor
  reaches 98.1%, so the gap is the PC-indexed rule itself, above all the
  loads of `histogram`, which alias at random distances. The miss stands
  with 79.1% as the best default figure (commit 8e91df0) and 80.9% as the
  best small-build figure (this RTL). The study's best setting is the kept
  one (distance 3 bits, confidence 2 bits raised to 3 and lowered by 1,
  threshold 2, sticky after 2 violations, the distance frozen on a fresh
  violation).
- `mdp_distance_change` (DR-27) on both builds. The RTL builds the kept
  rule with a one-bit epoch per entry and matches the model cycle by cycle
  in `dv/unit/mdp`. In this test the first call's burst makes the load
  sticky, because stale violations still count towards the sticky bit. The
  second call (distance 4) then violates where the model's timing issues its
  loads late enough not to, and that violation is fresh, so the distance
  freezes and the later calls wait for the whole set. Counting only fresh
  violations towards the sticky bit would change the study's rule and has
  not been evaluated.
- `amo_retry_flood` (`make test-long`) never makes an AMO write pass come
  back after its lock ran out. `amo_lock_runs_out` reaches that retry on
  both threads by timing seven fills to the AMO's set, and passes.

Targets and checks not met (figures from `make synth DESIGN=<unit>` at the
WC corner before placement, commits in `doc/microarchitecture.rst`):

- Port paths that still miss their budgets. `tky_pipe_arb`: the issue
  record `rec_cause`, `rec_park`, `rec_valid`, `rec_va` and `rec_lq_idx`
  (-1,382 to -571 ps), formed from the core's issue ports and flush in the
  same cycle, which needs the record registered in the arbiter and read a
  cycle later by the LQ; `lch_take` (-1,413 ps), because a launch must
  enter E0 in its take cycle; `rd_set` (-743 ps, -394 ps from
  `s_ldis_base`). `tky_ld_pipe`: the park cause and wait outputs (about
  -739 ps), `hit_valid` and `miss_valid` (-682 ps), `walk_req_asid`
  (-602 ps) and `wb_pred_sent` (-26 ps). `tky_dtlb_port`: `lookup_tid` to
  `lookup_hit` (-1,240 ps), which needs one lookup port inside each load
  pipe. `tky_sq_state`: `s_std_*` to `sq_data_valid` (-1,043 ps) and
  `s_sta_sq_idx` to the `look_*` outputs (-940 ps). `tky_alloc`:
  `store_cmt_count` from `tky_sq_reclaim` (-1,087 ps), and `sq_alloc` and
  `lq_alloc` from the dispatch valids (up to -904 ps). `tky_lap_lookup`:
  `trn_match` and `trn_pair_match` (-228 and -718 ps), a path from the
  `trn_va` flops through the lookup into the record and count units.
  `tky_lq_order_pick`: `hit_tid` into the fifth pick (-209 ps).
  `tky_mdp_conf`: `flush_part` into `ld1_conf_row` (-60 ps). `tky_rpl`:
  `s_ldcmt_lq_idx` to `m_rpl_rob` (-20 ps). `tky_amo` meets its budgets
  only with three traded rows on `tky_l1_ctrl` outputs, which `make synth
  DESIGN=tky_l1_ctrl` has not checked.
- Boundaries that still carry a whole array where one entry is used:
  `tky_sq_copy` selects the staged store's fields from the `tky_sq_addr`
  and `tky_sq_data` arrays in the same cycle, `tky_lq_exec` takes the whole
  `sq_rob_vec`, and `tky_lq_viol` reads `sq_rob_vec` and `sq_cmt_vec` at
  its E3 forward index.
- `tky_mdp_conf` has 73,041 cells, past the 40,000-cell limit for a unit
  laid out alone. It needs a split per thread.
- The whole block has not been synthesized on this RTL. `make synth` on
  commit 2969d20 stopped after two hours with 37 of 49 unit netlists,
  because `tky_mdp_bits` of that commit did not map (Yosys passed 10 GB).
  The unit now maps, but `tky_mdp_conf` takes about 1.5 hours on this
  machine, and the block run on the merged RTL did not finish. The last
  joined figure is -309 ps between registers on commit cc97c64.
- `make gates` and `make gates-top` have not run on a complete joined
  netlist. On commit 2969d20, with the unmapped units taken as RTL
  (`GATES_RTL_UNITS`), `make gates` passes with 606,722 cells at gate level
  and `make gates-top TESTS=smoke` with 686,885. A joined netlist of about
  1,000,000 cells would need about 10 GB in Icarus (an estimate).
- Layout (`make pnr`, `make pnr-report`): `tky_rpl` and `tky_ctx` are routed
  with every figure met, on RTL that has changed since. `tky_ld_pipe` and
  `tky_pipe_arb` are routed with no DRC violation but miss setup at WC by
  858 and 1,324 ps on commit 2969d20, on input-to-output paths that this
  RTL has since reworked. The other 40 units have not been laid out. The
  loop lays out about one unit an hour beside other work.
- Mutant M378 (the reset value of the E3 walk flag of `tky_ld_pipe`)
  survives and is listed in `dv/mutants/open.tsv`. It reaches only park
  outputs that no reader takes while E3 is empty, and needs a reset miter
  that compares them under their valid.
- The RTL has 21,481 lines in `rtl/*.v` and `rtl/*.vh`, past the
  16,000 to 20,000 lines of the requirements.
- CI took 2,237 s (37.3 minutes) on 8 cores on commit df3f14e, over the
  30-minute aim, and needs 12,047 s of CPU (7,530 s of it in `make test`),
  so two cores need at least 100 minutes, the limit. The run started at a
  load average of 15.7 beside a layout run. The two-core time has not been
  measured on this RTL (74 minutes on commit 3eebc5a). In that run `make
  coverage` failed on one empty bin (DR-20), because the second store of
  `mdp_two_stores_one_set` no longer joined the load's set. Its address
  delay was raised from 30 to 60 cycles, and that test on both builds and
  `make coverage` were then run again on the run's data (99 of 99 bins);
  the whole CI has not been run again. You measure CI with `env -i
  PATH=$PATH HOME=$(mktemp -d) FLOW_HOME=$FLOW_HOME .ci/run` in a clean
  clone, with `taskset -c 0,1` in front for two cores.
- The 64-cycle floor bound is composed from proved steps (63 cycles), not
  proved in one piece, and the proofs hold only at the small sizes of
  `dv/formal` (`dv/formal/README.rst` gives every assumption).

Weaknesses found:

- A replay offer comes two cycles after its entry becomes ready, one more
  than before the pick was registered, and a younger offer can pass an
  older ready entry of its thread for a few cycles (5 seen, the LQ testbench
  fails at 8). Victim throughput fell from 43% to 41%.
- In one run of `miss_stream_oldest_load` before the rotating eviction pick,
  a thread's oldest load waited 280 cycles parked on cause CSB. That count
  stopped only while the L2 owed the load's own line, so it is not a
  confirmed breach of the 256-cycle bound, but it has not been explained.
- `victim_throughput` and `victim_throughput_capped` pass with 41% against
  40%, close to the limit.
- Few loads complete from a predicted address (0.8% and 0.2% of the stride
  streams of the two threads in `lap_stride_steady` on the default build),
  because a launch takes only a pipe slot that no issue or replay claims.
- A launch that misses the DTLB is dropped without a walk, a new PC predicts
  only after one of its instances commits, and a thread gets no address
  prediction for up to 32 cycles after a flush.
- Each thread running one context uses a quarter of its predictor entries,
  because the partitions are static.
- A reclaim request can name an operation that commits in the two cycles
  before it reaches the port, so the flush takes more than the shortfall.
- A one-set drain stream is paused after seven drains so that loads to that
  set get in, which limits it to about 0.63 drains per cycle.
- The load-load ordering search finds loads by line, so a write to other
  bytes of the line also replays a younger load. Its cost has not been
  measured.
- No event counter counts the dependence predictor's periodic clears.
- The atomic hand-over from the SQ to the cache now reads its fields by
  index in the SQ parts that hold them, so it comes three cycles after the
  commit instead of one, and an SC reaches its line about 7 cycles after its
  commit. A fence completes a cycle after it becomes ready.
- `mdp_context_flush` depends on load-pipe timing: a flushed thread's first
  untrained loads violate only if they reach a pipe within the store's
  24-cycle address delay. It failed on an intermediate merge with a correct
  predictor (no training survived the flush), and it fails with
  `TKY_SEED=2` on the default build in the same way, so its address delay
  should grow.
- `tky_sq_addr` has 39,502 cells, close to the 40,000-cell limit.
