Tokay-LSU verification
======================

Tokay-LSU is verified against one Python transaction-level reference model
(``dv/models/tky_ref_model.py``) written from ``doc/interface.rst``. The
testbenches use cocotb 2.1 on Verilator 5.052 with assertions on, fixed
seeds and a cycle watchdog. Every bound SystemVerilog checker in ``dv/sva``
is compiled into every simulation of the module it binds to. ``make test``
runs the unit and top-level tests, ``make coverage`` judges their line,
branch and functional coverage, and ``make formal`` runs the proofs. ``make
model`` runs the protocol models, which are not part of CI.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Folder
     - Device under test
     - What it checks
   * - ``dv/top``
     - ``tky_lsu``
     - Core model with in-order dispatch and commit and out-of-order issue on both threads, every committed load against the reference model, QEMU trace replay, directed cases, throughput and load-to-use
   * - ``dv/unit/mem``
     - ``tky_l1_cache``
     - Control pipe, MSHRs, write-back buffer, atomic unit and L2 interface through the load-pipe, drain and atomic interfaces, with the shared L2 model. AMO results are checked against the testbench's own computation on a byte-level memory image
   * - ``dv/unit/mem_smoke``
     - ``tky_l1_cache``
     - Short end-to-end checks of the memory side
   * - ``dv/unit/sqcsb``
     - ``tky_sq``, ``tky_csb``
     - Forwarding, coalescing, drain order, completion and flush, against a model of both
   * - ``dv/unit/st_path``
     - Store path
     - Store pipe, SQ and CSB under random traffic, the lookup kind and walk intent of each store-slot operation, and the walk answers a miss may take
   * - ``dv/unit/ld_pipe``
     - Arbiter and load pipes
     - Every record, wakeup, writeback, cancel and result against stand-ins for the neighbours
   * - ``dv/unit/lq``
     - ``tky_lq``
     - Parking, wake, replay order, flush, dependence predictions narrowing the older-store wait, loads issued in their dispatch cycle, MSHR_FULL parks woken by their thread's credit wake
   * - ``dv/unit/viol``
     - ``tky_lq_viol``, ``tky_rpl``, ``tky_lq_exec``
     - Violation search over the record, E3 and E2 loads with per-part forward exclusion and the oldest pick, the replay request rule, and the executed-load record with its forward sources ageing as stores commit or leave, against Python models
   * - ``dv/unit/mdp``
     - ``tky_ctx``, ``tky_mdp``
     - Context slots and their flushes, store-set and alias training, store distances, wait confidence and clears, every prediction against the predictor model
   * - ``dv/unit/lap``
     - ``tky_lap``
     - Load-address predictions with many instances in flight, two same-PC dispatches per cycle, flush repair and partitions, against the predictor model
   * - ``dv/unit/lq_pred``
     - ``tky_lq_pred``
     - Offers, launches, fills, address checks and discarded launches against a model of the launch unit, with loads issued in their dispatch cycle ahead of their prediction
   * - ``dv/unit/lq_order``
     - ``tky_lq_order``
     - Load-load ordering candidates cycle by cycle against a model of the replay rule, with commits and flushes in the offer cycle
   * - ``dv/unit/alloc``
     - ``tky_alloc``
     - Credits, floors and caps, store-commit ready, reclaim requests answered by a flush after 1 to 16 cycles, reclaim candidates against the commits of their offer cycle, the 64-cycle floor bound, MSHR credits at one below a cap, beside the other thread's floor and for the last shared MSHR, single loads on slot 1 alone
   * - ``dv/unit/dtlb``
     - ``tky_dtlb``
     - Lookups, permissions, installs, SFENCE.VMA
   * - ``dv/unit/tlb_miss``
     - ``tky_tlb_miss``
     - Walk merging, a miss without write intent refused by a write-intent walk of its page, two slots, cancel on SFENCE.VMA
   * - ``dv/unit/csr``
     - ``tky_csr``
     - Register map, refused writes, counters with up to seven events per cycle, carry and wrap from preset values, the low-then-high read snapshot, and the offsets and ID value of ``tky_lsu_regs.h`` against the register map
   * - ``dv/unit/l1_arrays``
     - Tag, data and state arrays
     - Both RAM builds against array models
   * - ``dv/unit/ram``
     - ``tky_ram_1r1w``
     - Flop and macro builds against one model
   * - ``dv/models``
     - Reference model
     - Self-tests, including every QEMU trace
   * - ``dv/tests``
     - Trace extraction
     - A hand-worked program against QEMU

The L2 model (``dv/models/tky_l2_model.py``) is shared by the top-level and
memory-side testbenches. It has programmable latency, random stalls on every
channel, a second requester that reads and writes lines and so sends snoops,
and error injection. It checks the protocol rules of ``doc/interface.rst``
and logs every line that reaches memory, so the testbench can check that each
store arrives exactly once and in program order. The walker model builds
Sv39 page tables per thread with superpages and A and D updates. A page can
be mapped so that its walks return an access fault, or so that a
write-intent walk of it is refused with a page fault while D is clear.

Unit testbenches
----------------

The unit testbenches of the hardest units run them against Python models of
their rules, with the bound checkers of the units compiled in.

Violation search and replay port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench in ``dv/unit/viol`` checks ``tky_rpl`` and
``tky_lq_viol`` against Python models of the request and search rules.

================================  ============================================
Test                              Stimulus
================================  ============================================
test_rpl, test_rpl_one_thread     Random candidates of all four sources and
                                  random flushes inside a moving window of
                                  ROB indices, directed hold, move, tie and
                                  flush cases
test_lq_viol,                     Random stores against a changing queue with
test_lq_viol_small_one_thread     split and forwarded loads in the record,
                                  loads in E3 that complete or park, and
                                  loads in E2. Record writes are driven on
                                  ``wb_*``, commits and flushes reach the
                                  record and ``lq_freed`` one cycle later,
                                  and flushes drive ``s_flush_*``
================================  ============================================

The bound checker ``dv/sva/tky_lq_viol_sva.sv`` runs at the top level. It
checks that every executed load that overlaps a resolving store, or an
older one, is named in the next cycle, that a load which met a resolving
store in E2 does not reach the record from that pass, that every load
result is in the record, and that no store completes before the cycle
after its violation pick. ``dv/sva/tky_rpl_sva.sv`` checks that the request
is held until a flush at or before it, moves only to older operations, and
takes every candidate that the flush leaves.

Load pipes
~~~~~~~~~~

The unit testbench in ``dv/unit/ld_pipe`` drives the arbiter and both pipes
against Python stand-ins for the DTLB, the arrays, the SQ, the CSB, the MSHRs
and the walker, and acts as the LQ. It checks every record, wakeup,
request, writeback, cancel and result against a reference outcome computed
from the stand-ins' state. It runs with one and with two threads. A taken
replay counts as entered when it shows in the arbiter's E1 registers, and
the test counts the replays that went straight to E1 and those that waited
in a holding register.

===============  =============================================================
Test             Stimulus
===============  =============================================================
test_hits        L1-resident loads of every size and alignment
test_mixed       Misses, walks, faults, forwards, store waits, bank and set
                 blocks, fill errors and walk faults carried by replays
test_flush       Random flushes against loads in every stage
test_reset       Reset with loads in flight, loads issued in the first cycle
                 after it
test_starvation  One thread refused until its refusal counter wins
===============  =============================================================

Load-address prediction
~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench in ``dv/unit/lap`` runs ``tky_lap`` against the cycle
model in ``dv/models/tky_lap_model.py``, written from the interface guide,
and compares every prediction, its address and the event pulse. It checks
every predicted address against the load's real address as well, which the
model does not supply.

==============================  ===============================================
Test                            Stimulus
==============================  ===============================================
test_random_against_model       Random dispatch, commit, flush, mismatch,
                                context flush and context-slot traffic
test_deep_loops_against_model   48 instances in flight, rare stride changes,
                                frequent flushes
test_same_pc_pairs_and_flush    One strided load dispatched twice per cycle,
                                back to back, 40 instances in flight and four
                                flushes with survivors, the thread dispatching
                                again in the cycle after each: every prediction
                                must be the real address, a load dispatched
                                after each recount must be predicted, and the
                                write-buffer bypass must be taken
test_partitions                 One PC with other strides on the other thread
                                and on another context slot: every prediction
                                must be the real address, and the first
                                context must predict at once on its return
==============================  ===============================================

The random tests also issue loads in the cycle of their dispatch and in the
next one, which withdraws their prediction. The checker counts the records
of every entry in every cycle and compares the sum with ``count``. Another
checker trains both slots again by full subtraction and compares the match
of each with the lookup's carry-free check.

The unit testbench in ``dv/unit/lq_pred`` runs ``tky_lq_pred`` against a
cycle model of the launch rules in ``dv/unit/lq_pred/lq_pred_model.py``. The bench plays the
arbiter, the load pipes, the MSHR fills and the ordering search, and compares
the offers, the issue lookup, the compares, the completions, the re-runs, the
replay candidates and both marks every cycle. It runs with 64 and 32 entries.

=====================  ======================================================
Test                   Stimulus
=====================  ======================================================
random_launches        Launches, issues, mismatches and resolutions in random
                       order, and loads issued in their dispatch cycle
misses_and_fills       Most launches miss and wait for a fill, and some issues
                       meet a launch in FILL
discarded_launches     The ordering search discards launches, with no address
                       mismatch
idle_offers            The arbiter refuses most offers
=====================  ======================================================

L1 arrays
~~~~~~~~~

The testbench in ``dv/unit/ram`` runs the same random sequence of masked
reads and writes, resets and same-row collisions on the flop build and on the
macro build of three shapes (64 x 352, 200 x 70 and 16 x 40). Each run is
checked against a Python model that tracks which bits are known, and the two
builds must return identical read data. The testbench in ``dv/unit/l1_arrays``
checks the tag and data arrays on both builds and the state array on one,
each against its own model, including a hand-worked PLRU sequence.

Memory side
~~~~~~~~~~~

The testbenches ``dv/unit/mem`` and ``dv/unit/mem_smoke`` drive
``tky_l1_cache`` through its load-pipe, drain and atomic interfaces with
the shared L2 model and a byte-level memory image. The bound checkers below
run in every simulation of the memory side.

.. list-table::
   :header-rows: 1

   * - Checked property
     - Where
   * - One op taken per cycle, set interlock, writes and bank reads published a cycle ahead, an
       unreserved way for every eviction, which finds no way only behind the LR or AMO lock
     - ``tky_l1_ctrl_sva``
   * - Snoop wait behind the lock, no read pass taken while a snoop to its line waits, one lock
       owner, reservations cleared by snoops, evictions, the other thread's writes and the SC
     - ``tky_amo_sva``
   * - One owner and one request per line, one reservation per way, grant-ack hold bound
     - ``tky_mshr_sva``
   * - One buffer entry per line, room for every victim, acks only for sent entries, a buffered
       copy answering a snoop either dirty or shared
     - ``tky_wbb_sva``
   * - Stable offers on every channel, two-beat WriteBacks, response ready low at most four cycles
     - ``tky_l2_if_sva``

An eviction whose set has no usable way waits for the lock on the last way.
The tests below build that case in ``dv/unit/mem``, where the other
thread's misses reserve the set's other seven ways, and check every result
against the memory image. An AMO's write pass ranks above an eviction in
C0, so in ``evict_waits_for_amo_lock`` the eviction waits in C0 and reaches
C1 only after the lock ends. Only the LR tests reach C2 with no usable way.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``evict_waits_for_lr_lock``
     - An LR holds a line of set 8 while eight misses go to the set at L2
       latency 60. The eighth read request must wait for the SC, and the SC
       must succeed
   * - ``evict_waits_for_lr_lock_other_state``
     - As above, with the fills held in the L2 model. In set 10 the walk
       with no usable way lands on a reserved way in I, and in set 11 on a
       filled way in E or S whose grant ack is held. Each state must be seen
       in C2 of an eviction that found no way
   * - ``evict_waits_for_amo_lock``
     - An AMO on a line of sets 32 to 35 in M while seven held fills reserve
       the other ways, and the eighth miss enters the load pipe 0 to 3 cycles
       after the AMO is offered. Each round must offer that miss's eviction
       under the AMO lock, and its read request must follow the AMO

Load-load ordering search
~~~~~~~~~~~~~~~~~~~~~~~~~

The bound checker ``tky_lq_order_sva`` registers the events itself, decides
by ROB index which loads need a replay, and asserts that each such load has
the first pick of its thread at or before it two cycles later. It also
asserts that every pick names a live load of its thread, or one that
``lq_freed`` shows, and that the picks of a thread are in age order. The
unit testbench in ``dv/unit/lq_order`` runs the search with the replay
port's candidate logic (``tky_lq_order_harness.v``), drives random LQ
contents, records, stage exports, commits, flushes and events, and compares
the candidates cycle by cycle with a Python model of the rule. It runs with
two threads and 64 entries and with one thread and 32 entries.

==========================  ===============================================
Test                        Stimulus
==========================  ===============================================
random_searches             Snoops, evictions, drains and AMO writes
                            against loads of both threads
predicted_and_atomic_waits  Older loads on predicted addresses and older
                            fences or atomics as the unread op
commit_race                 Fast in-order commits that release the first
                            picks in the cycle they are offered
commit_burst                Loads that commit in the cycle their record
                            first shows, so that up to four picks leave
                            before the offer
other_line_loads            Older unread loads whose line is known from E3
                            and is not the searched line
discarded_launches          Found launches that have not matched, with and
                            without an older unread load
==========================  ===============================================

RV64 programs
-------------

The programs in ``dv/tests/cases`` are the project's own: stack spills and
reloads, overlapping memcpy, linked lists and misaligned records. They are
compiled with ``riscv64-unknown-elf-gcc``. Spike is not packaged for the
build machines, so QEMU's user-mode emulator stands in for it.
``dv/scripts/qemu_trace.py`` runs a program under
``qemu-riscv64 -one-insn-per-tb -d in_asm,cpu`` and extracts every load's
and store's address, size and value. The top-level test replays the traces
on both threads at once, out of order with random operand delays, and
checks every committed load against the trace.

Cross-check of the traces with Spike
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The QEMU traces were compared once with Spike's ``--log-commits`` output, to
show that the trace path gives the addresses and values that Spike gives.
Spike (riscv-isa-sim, revision ``55b4658dbf574ba0b714083ec436ce2cb5be1998``)
and its proxy kernel (riscv-pk, revision
``9c61d29846d8521d9487a57739330f9682d5b542``) were built outside the
repository, and nothing of them is kept here. Each program was run as
``spike --isa=rv64imac_zicclsm --log-commits pk <program>``. The ``zicclsm``
extension lets Spike perform misaligned accesses in hardware, as the LSU
does, instead of trapping to the proxy kernel. The proxy kernel faults when it
loads a segment that has no file bytes, so each program's ``.bss`` was
marked as loaded with ``objcopy --set-section-flags
.bss=alloc,load,contents`` before the run, which changes no address. The
user-level commits that access memory were then compared in program order
with the trace records: the PC and address of every access, the value of
every load, store and LR, the old value of every AMO and the result of every
SC. A first attempt that faulted on a page and was executed again counts
once.

=========================  ========  =======  =====================  ===========
Program                    Loads     Stores   AMO, LR, SC            Differences
=========================  ========  =======  =====================  ===========
``callee_saved``           1,232     1,328    none                   0
``histogram``              6,140     5,185    none                   0
``known_values``           13        4        none                   0
``linked_list``            5,350     749      none                   0
``memcpy_overlap``         2,369     7,031    none                   0
``memmove_short``          6,043     6,043    none                   0
``misaligned_records``     1,800     1,408    none                   0
``pointer_chase``          4,541     3,169    none                   0
``stack_spill``            811       811      none                   0
``atomic_counters``        147       16       408 AMO                0
``spinlock``               155       288      98 LR, 97 SC           0
=========================  ========  =======  =====================  ===========

Every access of every program matched, and each program made as many
accesses under Spike as in its trace. This comparison is not part of
``make test``, because no registry that the build machines reach serves
Spike.

Core, memory and sharing tests
------------------------------

The tests of ordinary operation are in ``dv/top/tky_top_tests.py``, the
directed cases written for single findings in
``dv/top/tky_directed_tests.py``, and the oldest-load monitor in
``dv/top/tky_hang_tests.py``. Unless the row says otherwise, every
committed load is checked against the reference model and every store
against the L2 model's record of the lines that reach memory.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``smoke``
     - A few loads and stores on thread 0 in bare mode
   * - ``random_bare``, ``random_no_stall``
     - Random loads, stores and fences on both threads, with flushes,
       snoops and channel stalls, and once without stalls or flushes
   * - ``random_sv39``
     - Random traffic under Sv39 with per-thread page tables, superpages
       and faults
   * - ``load_to_use``
     - An L1 hit and a full store-to-load forward on each thread must give
       the result four cycles after the issue
   * - ``page_cross_second_fault``
     - A load that crosses into an unmapped page faults with the address of
       its second part
   * - ``dtlb_miss_walks_busy``, ``sfence_walks_in_flight``
     - Loads to many new pages while both walks are busy behind a slow
       walker, and a page remapped and fenced while walks for it are in
       flight, after which only the new mapping may be used
   * - ``same_asid_two_tables``
     - Both threads run ASID 5 on the same virtual addresses, and each must
       see only its own physical pages
   * - ``committed_store_rob_wrap``
     - A committed store held behind ownership misses must still forward
       after the ROB index has moved on by 128, and must survive a flush
   * - ``flush_while_other_drains``
     - Thread 1 is flushed again and again while thread 0 streams stores
   * - ``store_commit_load_e1``, ``drain_same_row``, ``drain_sweep``
     - A store commits in the cycle a younger same-address load is in E1 or
       E2, drains meet loads to the same sets in every cycle, and a load of
       a just-committed store's bytes is issued 1 to 16 cycles after the
       commit, on both threads
   * - ``reset_mid_traffic``
     - Reset in the middle of random traffic, then an access in the first
       cycle after reset
   * - ``trace_replay``
     - Every RV64 trace, two at a time on the two threads
   * - ``throughput``, ``store_throughput_two_threads``
     - Loads and stores completed per cycle on one thread with an
       L1-resident stream, at least 1.8 and 0.9. Then both threads step
       through sixteen owned lines each, so no store coalesces, and
       together they must complete at least 0.9 stores per cycle
   * - ``throughput_other_pages``
     - The same targets over at least 3,000 cycles on one thread, with the
       loads on three pages and the stores on three others, so that most
       loads share a page offset with an older store of another page
   * - ``forward_synonym``
     - One physical page mapped at two VAs with different bits 19:12:
       loads through one VA return the bytes of older stores through the
       other, and some of them park ALIAS on such a store
   * - ``l2_error_responses``, ``sticky_store_error``
     - Data with the error flag gives a load an access fault and a drain the
       sticky store error, with its thread and line in ``ERR_STATUS`` and
       ``ERR_ADDR``, and ``err_irq`` follows ``IRQ_ENABLE``
   * - ``litmus_message_passing``, ``litmus_message_passing_fenced``,
       ``litmus_store_buffering``, ``litmus_store_buffering_fenced``
     - Message passing and store buffering between the threads, without
       and with fences, each outcome against RVWMO
   * - ``litmus_same_address_loads``, ``same_address_loads_current``
     - Same-address loads of one thread keep coherence order while the
       second requester and the other thread's drains write the line, and
       no load returns a value older than a write the second requester
       made before the load issued
   * - ``registers_reset``, ``registers_refused``
     - Every register reads its reset value and an unknown address reads
       zero with an error. Refused writes raise PSLVERR and keep the
       register, and legal writes take effect
   * - ``partition_floor_latency``, ``partition_floor_raise``
     - Floors and caps change while thread 1 floods misses and late stores,
       and a floor of thread 0 is raised to 8 while thread 1 fills the LQ
       or SQ. A thread below its floor must get a credit within 64 cycles
   * - ``victim_throughput``, ``victim_throughput_capped``
     - Thread 0 must keep at least 40% of its solo load throughput beside
       an adversary on reset partitions, and again with the adversary's LQ
       cap at ``LQ_DEPTH`` - 8
   * - ``mshr_floor_pending``
     - Thread 0 holds every MSHR the floors leave it, with misses the L2
       keeps, then thread 1's MSHR floor is raised to 8. ``STATUS`` must
       show the raise as pending, and each freed MSHR must go to thread 1
       within the bound of ``doc/interface.rst``
   * - ``arbiter_two_threads_one_slot``
     - Both threads offer split loads, so one load enters the pipes per
       cycle. The lead must change on every granting cycle, and no thread
       may be refused more than 16 cycles in a row
   * - ``park_fence_beside_stores``, ``park_stores_next_cycle``
     - Loads held by older store addresses park with cause ``stores`` and
       loads held by an older FENCE with cause ``fence``, also when the
       load issues in the cycle after its dispatch
   * - ``violation_e3_young_source``, ``violation_over_parked_load``
     - A load in E3 forwarded in full from a store younger than the
       resolving one is not named, while the younger load that read the
       resolving store's bytes is. A store that resolves while an
       overlapping load parks in E3 or waits without data names no load
   * - ``litmus_message_passing_snooped``
     - Message passing while the L2 snoops the flag and data lines away and
       the reader's misses refill them, each outcome against RVWMO
   * - ``amo_lock_runs_out``
     - Seven fills to an AMO's set delay its write pass past the end of the
       lock, so it reads the line again. The threads swap roles each round,
       and every result is checked against the model
   * - ``miss_stream_oldest_load``
     - The stimulus of ``lrsc_loop_vs_miss_stream`` with a monitor of each
       thread's oldest load, described under `Eviction wait under a
       same-set miss stream`_

Flush, commit and pipe-pressure tests
-------------------------------------

The tests of ``dv/top/tky_flush_tests.py`` place a flush, a commit or a
full queue in every cycle position around one event, and check every result
and completion against the reference model and the flush rules of
``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``flush_fill_offsets``
     - A load waits for its fill with a younger load of the line. The
       thread is flushed at either load in every cycle from two before the
       fill's release to sixteen after, so the flush meets the fill, the
       wakeups and the replays in every pipe stage
   * - ``flush_launch_offsets``
     - A steady stride load issued late is launched on its predicted
       address, and the thread is flushed at that load or an older one in
       every cycle from one to twelve after its dispatch
   * - ``issue_launch_offsets``
     - A steady stride load is issued in every cycle from one to ten
       after its dispatch, on a matching and on a wrong predicted
       address, so that the issue meets its own launch in every stage
   * - ``flush_store_data_offsets``
     - A store's data comes late and a younger load of its bytes waits for
       it. The thread is flushed at either op in every cycle from two
       before the data write to four after, and the removed ops are offered
       on the issue, store-address and store-data ports in the flush cycle,
       where the block must ignore them
   * - ``flush_atomic_offsets``
     - Younger ops of an AMO are flushed in every cycle from one to twenty
       after its commit, and the AMO itself before its commit around its
       address and operand writes
   * - ``commit_beside_snoop``, ``commit_beside_eviction``
     - A load commits in each cycle from three before to six after a
       SnoopInvalidate or a dirty eviction of its line, while a younger load
       of the line has read data. Only the younger load may be named, with
       cause load-load order, and only when an older unread load of unknown
       address lies between them
   * - ``commit_full_lq_store_resolve``
     - A load commits while the LQ is full and a younger load takes its
       entry at once, while an overlapping younger store resolves in each
       cycle from two before the commit to five after. No order violation
       may be named
   * - ``queues_full_back_to_back``
     - Both threads keep their LQ and SQ full under a throttled commit
       rate. Each thread must take its full share of both queues before and
       after the traffic
   * - ``pipe_pressure_one_port``, ``pipe_pressure_both_ports``
     - One or both issue ports busy in every cycle while misses wait for
       their fills and stride loads wait for a launch slot. Each waiting
       load gives its result within 32 cycles of its fill and each thread's
       oldest load within 256 cycles
   * - ``flush_storm_random``
     - Random loads, stores, atomics and fences with stride streams on both
       threads, flushed at a high rate with wrong-path ops, snoops and
       channel stalls. Each thread's oldest load must give its result
       within 256 cycles of the later of its issue and the last fill of its
       own lines or of the last 22 lines that its thread's committed stores
       wrote (six CSB entries, and eight committed SQ entries of up to two
       lines each), because a load held by a page alias or a CSB stall waits for the
       in-order drain of every CSB entry ahead of the one it waits on
   * - ``oldest_load_behind_store_misses``
     - Each thread commits seven stores to cold lines and then issues a
       load to a warm line at the VA bits 19:3 of the last store, which
       lies on another page 4 MiB away. The L2
       answers in 60 cycles, so the CSB drains the stores one ownership
       miss at a time. The load must give its result within 256 cycles of
       the last store fill, and more than 256 cycles after its issue, which
       shows that the chain was reached

Credit, reclaim and load-counter tests
--------------------------------------

The tests of ``dv/top/tky_credit_tests.py`` drive the MSHR partition, a
lone load on dispatch slot 1, commits and flushes beside a reclaim, and the
load counters. The core model can dispatch a load on slot 1 with slot 0
idle, either for one op or for a share of the lone loads of random traffic.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``mshr_cap_one_miss_retry``
     - Thread 0's MSHR cap is 1 for four loads to three missing lines, then
       2 for twelve loads to twelve lines, with an L2 latency of 20. Every
       load completes with the model's data, the oldest issued load gives
       its result within 256 cycles of the L2's last response, and no more
       reads are outstanding than the cap
   * - ``mshr_other_floor_retry``
     - Thread 0 takes 14 of the 16 MSHRs on misses answered after 400
       cycles. Thread 1, below its floor of 2 with two MSHRs free, issues
       two misses 0 to 22 cycles later and must send both reads within 64
       cycles of their issue
   * - ``dispatch_slot_one_alone``
     - With one LQ entry free and a load credit of 1, one load is
       dispatched on slot 1 alone, then random traffic with long misses
       puts half the lone loads on slot 1. While a thread has a load
       credit, no slot may offer an index held by a load in flight, and the
       two slots must differ when two loads may go
   * - ``reclaim_beside_commits``, ``reclaim_beside_flush``
     - Thread 1's LQ floor is raised beside thread 0's held loads, and 14
       to 26 cycles after the write the core commits thread 0's loads two a
       cycle or flushes its youngest loads. No reclaim request may name a
       committed or removed operation
   * - ``counters_launch_done``, ``counters_split_miss``
     - ``LOAD_DONE`` must count each load of a dependent stride loop once,
       also those completed on ``m_ldvf``, and an 8-byte load over two lines
       must add 1 to ``LOAD_MISS`` when either or both lines are absent

Access outcome tests
--------------------

The tests of ``dv/top/tky_access_tests.py`` check that every access takes
the outcome of its own address, page and access type. A port monitor
compares each load result and each store-slot completion with the
translation of the op's own access as soon as it appears, so a fault taken
from another access fails the test even when a later flush removes the op.
The walk tests run Sv39 in S mode on pages used once, so every access
misses the DTLB, and sweep the timing over each case.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``issue_in_dispatch_cycle``
     - A store and a load of its address are dispatched in one cycle, the
       load is issued in that cycle and the store address follows one to
       five cycles later. The load must return the store's data, also when
       its LQ entry last held a load of another address
   * - ``walk_write_intent_join``
     - A store to a page whose walker refuses D sends a write-intent walk,
       and a load of the page, older or younger, is issued while it is out.
       The store takes the page fault and the load returns data
   * - ``walk_slot_reuse``
     - Two stores of one thread whose walks follow each other, the first
       to an access-fault, refused or unmapped page and the second to a
       good page with its address 2 to 23 cycles later. The second store
       completes without a fault
   * - ``walk_slot_after_wrong_path``
     - A wrong-path load of a faulting page is flushed with its walk out,
       and a store's walk of a good page follows the answer in the same
       slot. The store completes without a fault
   * - ``walk_flushed_store``
     - A trap flushes a store whose walk of an access-fault page is out,
       and the store is dispatched again to an unmapped or a good page with
       its address 20 to 43 cycles later. It takes the outcome of the new
       page
   * - ``lr_read_only_page``
     - LR.D and LR.W of pages with R and without W complete with the
       memory value, an SC through a writable alias of the same physical
       page succeeds, and an SC to the read-only page takes a page fault
   * - ``wbb_snoop_shared_then_invalidate``
     - A dirty victim waits in the write-back buffer behind a held request
       channel while its set is snooped with SnoopShared and then
       SnoopInvalidate. Every SnoopInvalidate is answered with Ack, and the
       stale WriteBack follows the snoops
   * - ``evict_beside_locked_way``
     - An LR holds the lock of a line of set 8 while the other thread
       misses to eight other lines of the set at L2 latency 60. The run
       completes with the bound checkers on and the SC succeeds
   * - ``evict_waits_for_lock``
     - Sixteen rounds on sets with two to four dirty and some clean lines
       of the other thread, at L2 latency 40 to 70. An LR of line A, its
       SC held 34 to 42 cycles (0 to 33 in every fourth round), and twelve
       misses to other lines of the set, so fills reserve the seven other
       ways and one more eviction waits in C2 for the lock with no victim.
       Every load and the final memory must match the model, and an SC
       committed within 48 cycles of its LR's completion must succeed. The
       test reads the wait from ``u_l1_cache.u_ctrl`` and fails unless
       one eviction waited with a victim state register other than M

Evictions beside a locked way
-----------------------------

The tests of ``dv/top/tky_lock_evict_tests.py`` hold an LR or AMO lock on
one line of a set while the other thread's misses reserve the set's other
seven ways and one more miss of the set arrives. That miss's eviction
reaches C2 of the control pipe without a victim and waits for the lock to
end. No port shows the wait, so a monitor reads the C2 flops of
``u_l1_cache.u_ctrl`` (``c2_is_evict`` and ``c2_victim_ok_reg``), and every
variant must reach it at least once. Every load, LR, SC and AMO is checked
against the reference model and the final memory against the L2 model. You
can narrow ``lock_evict_lr`` to some of its variants with
``TKY_LOCK_VARIANTS`` (for example ``swapped,two_locks``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``lock_evict_lr``
     - An LR whose SC's commit is held, then twelve misses of the other
       thread to the set, two a cycle, at L2 latency 40 to 70 (16 to 30 in
       half of the ``two_locks`` rounds). The variants swap the thread
       roles (``swapped``, whose last two rounds hold the SC past the LR
       window), bring the set's other lines in clean or dirty (``clean``,
       ``dirty``), snoop lines of the set while the eviction waits
       (``snooped``), fill the write-back buffer with dirty victims of
       another set first (``buffer_full``), and let both threads LR their
       own line of the set (``two_locks``). A miss must wait behind thread
       1's lock in ``swapped``, with a snoop of the set taken or the buffer
       full in the two variants that ask for it, and behind the first and
       the second lock in ``two_locks``
   * - ``lock_evict_amo``
     - One to three AMOs with random aq and rl bits, dispatched 4 cycles
       after to 13 cycles before the other thread's later misses issue,
       while seven earlier misses hold the set's other ways with their
       fills held at the L2, at short, middle and long L2 latency. Once the
       lock is taken, the fills are released and snoops of the set are
       sent, which holds off the write pass. An eviction offered to the set
       then enters the control pipe only after the write pass, so no
       eviction has waited for an AMO lock yet, and the test is a known
       issue

Atomics, ordering, sharing and counters
---------------------------------------

You find the top-level tests of atomics, memory ordering, reclaim and the
event counters in ``dv/top/tky_top_shared_tests.py``. The core model
dispatches AMO, LR and SC in the store slot with their aq and rl bits,
sends the address and the AMO or SC operand on the store ports, commits
them once the ports have taken both (an LR has no operand), and retires
them when their completion arrives. The reference model then checks the
completion value. An AMO or LR must return the current
value of its word, or, on bytes that another agent wrote, a value those
bytes held. An SC may report success only with a reservation of its line
that no SC of the thread has used since the LR. The model keeps one
reservation per thread at line granularity and marks it doubtful when
another thread or the L2's second requester writes the line, because the
model sees those writes in commit order and not in the order the cache
performed them. The memory effect of an AMO or SC then follows the value
that the block reported.

Shared-memory tests with atomics are checked by the RVWMO checker of the
reference model. An AMO is one event that reads and writes, follows the
write it read from directly in coherence order, is ordered before every
later event of its thread when it has the aq bit, and after every earlier
event when it has the rl bit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``amo_all_ops``
     - Every AMO function at both widths, LR/SC pairs, fences and
       misaligned atomics on each thread, every result against the model
   * - ``amo_counter_two_threads``
     - 64-bit and 32-bit counters incremented by both threads and by the L2
       second requester. The final values and the chain of old values show
       that no update was lost or applied twice
   * - ``amo_snoop_lock_bound``
     - Snoops sent while one of back-to-back AMOs executes wait at most 32
       cycles more than the worst unlocked snoop of the same run, and snoops
       sent after an LR completed, with its SC held for up to 80 cycles, at
       most 64 more
   * - ``amo_wbb_and_fill``
     - AMO and LR on a line in the write-back buffer and on a line whose
       fill for the other thread is in flight. The test fails if either case
       did not occur
   * - ``amo_retry_flood``
     - AMOs of every function and width, eight per round on one line per
       thread, while the other thread misses on 24 lines of that line's set
       and the L2 snoops the AMO lines and four other lines of each AMO set.
       Up to four rounds run until a write pass of each thread has come
       back to read its line again, which the test counts from the atomic
       unit's C3 result (``u_l1_cache.u_amo.c3_again``) because no port
       shows it. Every result is checked against the model. The test takes
       more than a minute, so it is marked ``long`` and is not part of
       ``make test``. No write pass has come back yet, so it is a known
       issue
   * - ``amo_reset_mid``
     - Reset during an AMO. The word then holds one whole value it had
       before or after the AMO, and the programs finish after reset
   * - ``lrsc_snoop``
     - SnoopInvalidate, or SnoopShared that ends write permission, between
       LR and SC fails the SC, a snoop of another line does not, and an SC
       racing a remote write may succeed only if that write comes after it
   * - ``sc_no_reservation``, ``sc_other_line``
     - SC without an LR, a second SC, an SC after reset and an SC to
       another line all fail and write nothing
   * - ``sc_after_other_thread_write``
     - The other thread's drained store to the reserved line fails the SC;
       a store to another line does not
   * - ``lrsc_loop_vs_miss_stream``
     - LR/SC loop on thread 0, same-set misses and dirty evictions on
       thread 1 and remote snoops of the line. Every SC succeeds within four
       tries
   * - ``litmus_mp_acq_rel``, ``litmus_sb_amo``
     - Message passing with AMO.rl and AMO.aq or LR.aq, store buffering with
       AMO swaps, each round against RVWMO
   * - ``trace_atomics``
     - The spinlock and atomic-counter programs, traced under QEMU, replayed
       on every thread, with every load, AMO, LR and SC against the trace
   * - ``ldld_snoop_between_return_and_commit``
     - A younger load returns data, the second requester rewrites the word,
       then the older same-address load issues; both must read the new value
   * - ``reclaim_random``
     - Random legal floors and caps written every 150 to 400 cycles while
       both threads run misses, late store addresses and stores behind held
       ownership misses. A thread below its floor that waits 65 cycles for
       a credit fails the run at once. The L1 is then flushed with one
       SnoopInvalidate for each line the L2 records, within 6 cycles a line
   * - ``counters_exact``
     - Accesses run one at a time where the count depends on order, then
       back-to-back hits, forwards from held stores, early loads behind
       late store addresses and snoops, with every counter of every thread
       against the counts of the reference model
   * - ``counters_order_replay``
     - Loads issued at once behind a store to the same word whose address
       comes late, with commits held. Each load is early, is replayed for the
       order violation and forwards when it runs again, and every counter is
       compared with the reference model
   * - ``counters_ldld_replay``
     - A younger load returns its data, a SnoopInvalidate rewrites the line,
       then the older load to the same word issues. Each younger load is
       replayed for load-load order, and every counter is compared with the
       reference model
   * - ``controls_effect``
     - An LQ cap bounds the entries a thread holds, partition writes under
       traffic are accepted or refused by the rules, SSBD holds loads behind
       unknown store addresses, and a context flush and a short clear
       interval make a learned alias violate again

The reference model's counts assume that the L2 grants ReadShared in S,
that a load joining no MSHR counts one miss, that a store drain to a line
not held in M counts one ownership request, and that a DTLB miss counts
once per access of a thread to a page not yet in the DTLB, stores included.
Every PC is used once, so no prediction forms before a violation. A load
issued while an older store of its thread has no address counts once as
early, and a load run again after its replay counts a second completion.
A load run again after a load-load replay counts the same way, and of the
runs after the snoop only the first misses. The address-replay, prediction
and reclaim counters must stay at zero. The cycles without a load or store
credit are counted at the credit ports, and a counter must equal that count
as it stood in one of the four cycles before its low word was read. AMOs
and failed SCs are counted last, after the other counters are compared,
because they need the atomics.

The programs ``spinlock.c`` and ``atomic_counters.c`` are built by the
``atomic_traces`` target of ``dv/tests/traces.mk`` into an ``atomics``
folder of their own, so the plain trace replay does not read them.
``qemu_trace.py`` writes an AMO as an ``A`` record with its function, aq
and rl bits, operand and old value, an LR as ``R`` and an SC as ``C`` with
its data and result, and checks each against QEMU's register file.

Violations, prediction and replay
---------------------------------

The top-level tests of the violation search, both predictors and the
replay response sit in ``dv/top/tky_spec_tests.py``, and those of launches
against fences and of load-load order in ``dv/top/tky_order_tests.py``. The core model answers
a replay request after a random delay of 1 to 16 cycles, drawn again when
the request moves to an older operation, by flushing the thread from the
named operation and dispatching it again. It commits nothing at or past a
pending request, and it fails the run when a request moves to a younger
operation, names an operation that is not in flight or is committed, or
when a commit lands at or past a pending request. An offer of a removed
operation stays up in the cycle of the replay flush and is withdrawn in
the next.

A wakeup of a load that the core has not issued yet is taken as a launch on
a predicted address. The reference model keeps the load-address predictor
of ``doc/interface.rst`` cycle by cycle from the dispatch, commit, issue and
flush events at the ports, so it knows which loads are armed and on which
address. A launch that it does not arm, a launch under SSBD ahead of an
older store address or past an incomplete fence or atomic, an
``m_ldvf_*`` match on an address that the model predicts wrongly, a launch
after its predicted data was sent, and an address-mispredict replay of a
load that sent no predicted data or was not issued all fail the run. A
launch that waits for its fill enters a pipe again before the issue and
counts once. A result with ``m_ldres_pred`` set is committed only after its
match, and a load whose predicted data was sent and never matched must be
replayed before it commits, which also covers a launch that the ordering
search discarded.

The core model can hold a load's base until an older op produces it: a
fixed number of cycles after the producer's issue (a loop's address
chain), or the producer's loaded value plus a displacement (a pointer
load). The reference model translates such a load again when its address
becomes known, and the litmus checker takes an address dependency between
two loads as preserved program order.

For every committed load the core model records whether an older store of
its thread in flight overlapped it, whether it met an older store address
that was not yet in the SQ (two cycles after the store-address port took
it), and whether it entered a pipe before that address was known. A load
that the LQ parks in E1 on its issue rule wakes and cancels without reading
anything, and the ports do not tell that cancel from the others. The core
model therefore counts a load as entering a pipe in the cycle of its first
access that gives a result (four cycles before the result), for the
speculation figures only. The core model drives the issue
fields (``s_ldis_tid``, ``s_ldis_rob``, ``s_ldis_size``, ``s_ldis_signed``)
from the dispatch of the load, and a checker compares them with what was
dispatched into the LQ index. The
early-issue share is the share of loads without a true older alias that
met an unknown older store address and still entered a pipe first.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``violation_e1``, ``violation_e2``, ``violation_e3``, ``violation_wb``, ``violation_lq``
     - An L1-hit load issued so that an older overlapping store address
       reaches the SQ while the load is in E1, E2, E3, the writeback
       register or the LQ; the stage is measured from the wakeup, a load
       that sent stale data must be named by an order-violation replay
   * - ``violation_split_forward``
     - A split load forwards one part from a younger store and overlaps the
       resolving store on the other part
   * - ``violation_committed_source_wrap``
     - A load forwards from a committed store held in the SQ past 128
       younger commits, and an older uncommitted store resolves on it
   * - ``violation_after_walk``
     - A store whose page walks resolves after a younger load to the same
       physical bytes through another mapping has run
   * - ``violation_younger_source``
     - A load forwarded in full from a store younger than the resolving
       one must not be replayed
   * - ``violation_completion_order``
     - The core commits in the cycle after a store completes with only the
       requests visible at the completion
   * - ``random_speculative``
     - Random traffic with late store addresses, flushes and wrong-path
       operations on both threads
   * - ``alias_traces``
     - Every RV64 trace with store addresses delayed 6 to 24 cycles; the
       early-issue share (at least 85%) and order-violation replays per
       1,000 loads (at most 2), both after the first 1,000 committed loads,
       logged for each program run and in total
   * - ``mdp_ssbd``
     - SSBD for each thread and privilege: no load of that thread and
       privilege runs before an older store address, the other thread does
   * - ``mdp_two_stores_one_set``
     - A load that aliases a late store while a second store joins its set
       once; no violation in the second half of 200 iterations
   * - ``mdp_clear_with_update``
     - No violation returns while clearing is disabled; clear intervals of
       17 to 48 cycles meet violation updates and violations return
   * - ``mdp_context_flush``, ``mdp_context_switch``
     - A context flush in mid-traffic drops only that thread's training; a
       context switch keeps each context's training
   * - ``mdp_cross_context``
     - Another thread and another ASID train aliasing at the victim's PCs;
       every non-aliasing victim load still runs early
   * - ``mdp_rare_alias``
     - A loop load that aliases a late store in one iteration of twenty
       costs at most the sticky count of violations per clear interval
   * - ``mdp_distance_change``
     - A copy loop whose aliasing distance changes between calls takes at
       most one violation per change. An expected failure, see the README
   * - ``mdp_clear_in_merge``
     - A table clear in each cycle around the merge of one violating pair.
       The merge survives or is dropped whole, and the load never keeps an
       alias bit without its set
   * - ``lap_stride_steady``
     - Stride streams of three PCs per thread; reports the share of loads
       completed from a predicted address
   * - ``lap_mismatch_sent``, ``lap_mismatch_unsent``
     - A steady stream jumps; with the predicted line in the L1 the wrong
       data is sent and an address-mispredict replay must follow. With the
       predicted line missing and its fill held in the L2 until the issue,
       the launch is dropped and no replay may follow
   * - ``counters_address_prediction``
     - Three steady stride streams per thread, each ending in a load that
       jumps to another warm line and is issued late, so that its launch
       sends wrong data. ``PRED_LAUNCH`` must equal the launches seen at the
       ports, ``ADDR_MISPRED`` the predictions that the predictor model
       finds wrong at issue, and ``RPL_ADDR`` the wrong predictions whose
       data was sent. Each count must be above zero
   * - ``lap_flush_repair``
     - Random flushes in loops with many instances in flight
   * - ``lap_cross_context``
     - One PC trained with other strides by the other thread and by another
       ASID; no victim load is launched on a wrong address
   * - ``lap_fence_block``
     - A steady-state load behind a FENCE, AMO.aq or LR.aq whose commit is
       held 60 cycles; no launch before the blocker completes, a launch
       after it and ahead of the issue. Then fenced store-buffering and
       message-passing rounds whose loads follow a stride across rounds
   * - ``lap_dependent_loop``
     - A stride stream per thread whose first base arrives 40 cycles late
       and each later base 3 cycles after the one before, over L1-resident
       and over cold lines. More than half of the resident stream's loads
       after the first 128 must have predicted data before their issue. The
       share and the mean issue-to-data cycles are reported for both
   * - ``lap_pointer_mp_drain``, ``lap_pointer_mp_snoop``, ``lap_pointer_mp_eviction``
     - ``ld r1,0(P)`` then ``ld r2,0(r1)``, the second on a steady PC that
       predicts &X and sends the old X while the first waits. The writer
       stores X, fences and stores &X to P: the other thread (its drain of
       X finds the second load; the first load waits behind an older store
       to the same page offset of another page) or the L2's second
       requester (after a snoop of X, or after younger misses evict X's
       dirty line; P's fill is held meanwhile). Each round against RVWMO
       with the address dependency
   * - ``ldld_other_line_miss``
     - A remote write to line A after a younger load of A read it, while
       the only older unread load misses on line B (held in the L2); no
       load-load replay may follow
   * - ``ldld_unknown_address``
     - The same with the older load not yet issued, on line A or B; the
       younger load must be named with cause load-load order
   * - ``lap_snoop_wrong_address``
     - An older load whose launch on a wrong address is dropped and a
       younger same-address load, with a remote write to the word; each
       round against RVWMO

The clear-interval test cannot place a clear in the exact cycle of a
violation update from the ports, so it relies on many short intervals and
checks correctness and the return of violations only. The MDP tests judge
whether a load waited from its pipe entry against older store addresses,
not from the predictor's own state.

Protocol models
---------------

Two Rumur models in ``dv/rumur`` were checked before the miss-handling RTL
was written, at the smallest sizes at which requests collide, and extended
with the line lock and the reservations before the atomics were written.
Both check that a line has one writer, that every load and every L2 grant
returns the latest value, that there is at most one request per line, and
that the system cannot deadlock. They also check that a reservation and a
lock always sit on a line the L1 holds in E or M, that nothing writes an AMO
line between the AMO's read and its write, and that every atomic completes.

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Model
     - Size
     - States
     - Result
   * - ``tky_l2_msg``
     - 2 lines in one 1-way set, 2 threads, 2 MSHRs, 1 write-back buffer entry, a second requester, channel depth 1 or 2, AMO, LR and SC of thread 0
     - 3,324,970
     - No error
   * - ``tky_ctrl_pipe``
     - 1 set of 2 ways, 3 lines, 2 MSHRs, 2 LQ entries in two load pipes, one drain stream, one snoop at a time, hold limit 8, in a third start state one atomic of thread 1 against one load, lock lengths 2 (AMO) and 5 (LR)
     - 3,625,756
     - No error

``make model`` checks the message model in 110 to 220 s and the pipeline
model in 160 to 230 s on two threads, depending on the load of the
machine, including their liveness properties.

The message model treats every message as atomic and tracks one "latest"
bit per copy instead of bytes. It leaves out the control pipe and its
timing, PLRU, more than one way, MSHR credits, flush, drains and atomics of
thread 1, and the lock lengths: a lock may run out at any step. The
pipeline model leaves out the data banks and bank conflicts, the
write-back buffer, bytes and masks, a second drain stream, the CSB's kill of
younger drains, flush, split loads, atomics on more than one line or of
both threads, errors on an atomic's ownership request, and the RTL's check
that a read pass meeting a waiting snoop in C3 takes no lock. It uses a
grant-ack hold of 8 cycles, half the specified 16, so a pass is
conservative. Rumur's liveness properties only say that the goal can
always still be reached, so neither model shows the snoop-wait bound or
that a lock is never renewed while a snoop waits. The ``tky_amo_sva``
checker asserts both in every simulation.

The models found these cases. Each is a directed test of the memory-side
testbench, and each decision is part of ``doc/interface.rst`` or
``doc/microarchitecture.rst``.

====  ===========================================  =================================  ==============================
Case  Failing sequence                             Decision                           Test
====  ===========================================  =================================  ==============================
M-1   A freshly filled line whose grant ack is     The way stays reserved until the   ``held_line_not_victim``
      held is chosen as a victim before its        grant ack is sent
      waiter uses it
M-2   A clean victim is dropped silently, so the   The L2 treats such a read as a     ``clean_victim_rerequest``
      L2 receives a read from the requester it     dropped clean copy
      records as owner
M-3   A WriteBack that a snoop of the write-back   The L2 drops a stale WriteBack     ``stale_writeback``
      buffer made stale would overwrite a later
      write
P-1   A drain miss and a load miss to one line in  MSHR allocation is serialized in   ``drain_and_load_miss_same_cycle``
      one cycle allocate two MSHRs                 the order pipe 0, pipe 1, drain
P-2   Snoops to other lines of a set starve a      A drain to a line whose grant ack  ``held_drain_vs_snoop_storm``
      drain whose grant ack is held, so the hold   is held goes ahead of snoops
      expires and the line is lost
P-3   A drain stream to one set keeps loads off    After seven back-to-back drains    ``drain_stream_starves_set``
      that set (found by analysis)                 to one set, the next waits until
                                                   the set has left C3
P-4   An AMO's write pass passes its C2 check in   A write decided in C2 under the    ``lock_holds_snoop_within_bound``
      the last cycle of the lock and writes in C3  lock completes. The held snoop     and the ``tky_amo_sva`` bound,
      after the lock has run out                   enters C1 only after it, and the   no test forces the exact cycle
                                                   lock ends 4 cycles before the
                                                   bound at the ports
P-5   An atomic and a drain both wait on filled    Held atomics and held drains go    ``held_atomic_and_drain_vs_snoop_storm``
      lines. Whichever is ranked first delays the  in the order their fills landed
      other past its grant-ack hold
R-1   An LR that upgraded an S copy locks the      A locked line is marked M          ``lr_after_upgrade_then_snoop``,
      line in E. The L2 records an Upgrade as a                                       first seen in
      write, so a later snoop answered with E is                                      ``atomics_random_with_snoops``
      a protocol error (found by the random test)
====  ===========================================  =================================  ==============================

Changed copies of the pipeline model show which rules matter. Without the E0
hold on a published write, a load reads a row in the cycle it is written.
Without the drain interlock, a drain writes a line that a snoop invalidated
between its C1 and C3. Removing the fill match for loads in E2 and E3 gives
no error, because a filled MSHR stays visible through its grant-ack hold, so
the RTL may rely on either mechanism. An interlock over C1 and C2 only also
gives no error, so the specified window is one cycle longer than needed.

Changed copies of the RTL show that the atomic tests catch the rules they
are written for. With the locked way left in victim choice,
``dr19_lr_sc_against_same_set_misses`` fails at its first SC, and without
marking a locked line M, ``lr_after_upgrade_then_snoop`` fails on the L2
model's snoop-state check.

Other decisions the models needed: the L2 serializes each line, so a request
for a line with an open snoop waits; a drain never joins a ReadShared MSHR of
its own thread and drains again after that fill; a miss that finds every
way of its set reserved answers FULL and waits for an MSHR to free; and a
victim stays valid and snoopable until a buffer entry frees for it. For the
atomics: a locked way is never a victim, so in a one-way set a miss waits for
the lock; a held snoop is not eligible in C0, so an SC passes it instead of
waiting behind it; an AMO whose lock has run out reads again before it
writes; an atomic uses the drain's ownership path and waits on the MSHR's
fill like a drain; and an errored ownership fill ends the atomic without a
lock.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``dv/formal``, which
``dv/formal/README.rst`` describes. Each property is also a concurrent
assertion in the bound checker of its module, and the unit tests of that
module in ``make test`` compile the checker, so the property is checked in
simulation as well. ``dv/formal/README.rst`` lists the checkers and the
tests that run them.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Task
     - Sizes
     - Kind
   * - ``tky_sq_fwd`` prove
     - 4 SQ entries
     - Unbounded, k-induction at depth 3, smtbmc bitwuzla
   * - ``tky_csb_fwd`` prove and threads
     - 6 CSB entries per thread
     - Unbounded, k-induction at depth 1, smtbmc bitwuzla
   * - ``tky_lq_viol`` record and pick
     - 4 LQ and 4 SQ entries
     - Unbounded, k-induction at depth 2, smtbmc bitwuzla
   * - ``tky_alloc_reclaim`` prove
     - 3 entries
     - Unbounded, k-induction at depth 4, smtbmc bitwuzla
   * - ``tky_alloc_reclaim`` request
     - 3 entries
     - Unbounded, k-induction at depth 4, smtbmc bitwuzla
   * - ``tky_alloc_bound`` safety
     - 2 LQ, 9 SQ, 2 MSHR entries
     - Unbounded, k-induction at depth 3, smtbmc bitwuzla
   * - ``tky_alloc_bound`` credit
     - 2 LQ, 9 SQ, 2 MSHR entries
     - Unbounded, k-induction at depth 8, smtbmc bitwuzla
   * - ``tky_alloc_bound`` seen
     - 2 LQ, 9 SQ, 2 MSHR entries
     - Unbounded, k-induction at depth 4, smtbmc bitwuzla
   * - ``cover`` of each file
     - As the file's proofs
     - Bounded cover at depth 8 (``tky_csb_fwd``), 10 (``tky_sq_fwd``,
       ``tky_lq_viol``), 12 (``tky_alloc_bound``) and 24
       (``tky_alloc_reclaim``), smtbmc yices for the allocator files,
       bitwuzla for the others

Every task runs with two threads and has thirty minutes. A task that fails,
times out or ends undecided fails ``make formal``. ``dv/formal/formal.mk``
takes every task of every ``.sby`` file in ``dv/formal``, so a new task runs
without an edit of the makefile, and prints the depth of each task as it
starts. ``make -j 2 formal`` took 211 s and 235 s of CPU for all 15 tasks,
the cover tasks included (RTL of commit d6310d4).

The forwarding proofs cover the SQ and the CSB parts of the forward search
for both threads. A load hitting in the CSB gets its thread's last copied
value of every byte, and nothing from the other thread, in every reachable
state. The SQ proof also checks the stores of other VA pages that the pick
passes over: the E2 flag is raised exactly when one of them has the load's
PPN bits 7:0, and the entry it names is one of them. The choice in E2 between an SQ and a CSB candidate is
checked only in simulation. The violation proof runs the executed-load record and the
violation search with a model of the core and of the E2 and E3 pipe
registers, and ``dv/formal/README.rst`` states what that model leaves out.

The 64-cycle floor bound is not proved in one piece. It is composed from the
proved steps (shortfall seen, search started, request raised, credit given)
and the flush response time of the specification, which add up to 63
cycles. The composition assumes that the holding thread commits nothing and
is flushed only by the reclaim while the shortfall lasts, and that the
floors and caps do not change again. ``dv/formal/README.rst`` gives the
steps and every assumption. In simulation, ``a_lq_floor_bound`` and
``a_sq_floor_bound`` of ``tky_alloc_sva`` fail any run in which a thread
below its LQ or SQ floor goes 65 cycles without a credit, and the allocator
unit tests answer every reclaim request with a flush after a random 1 to 16
cycles.

Coverage
--------

The simulation models of ``make test`` are built with Verilator's line
coverage (``--coverage-line``) and with assertions on, and each model is
built once for all of its runs. Every simulation writes its own coverage
file to ``build/coverage/data`` and the hit counts of its cover bins to
``build/coverage/bins``. ``make test`` empties both folders when it starts,
and ``make test-long`` adds its runs to them.

``make coverage`` judges what the last test run wrote. ``verilator_coverage``
merges the coverage files into ``build/coverage/report/merged.dat`` and
writes the annotated sources to ``build/coverage/report/annotated``, and
``scripts/coverage_report.py`` prints the figures of every file in ``rtl/``
and every cover bin with its hit count. Both tables are also written to
``build/coverage/report/report.rst``. When ``build/coverage/data`` holds no
coverage file, ``make coverage`` runs ``make test`` first. The target fails
when a test it ran fails, when the data lacks either top-level build, when
a unit misses its goal, when a cover bin is empty and when a sampled signal
is missing from the model. Note that the figures follow the last ``make
test``, so after an RTL change you run ``make test`` again before ``make
coverage``. The mutant models of ``make mutants`` are built without
coverage and add nothing to the data.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

Verilator counts a line point for every procedural block, ``case`` item
and ``if`` arm, and a branch point for each arm of every ``if`` and
``?:``, including the conditional operators of continuous assignments.
Plain continuous assignments carry no point. The report adds up each
point over instances, parameter sets and testbenches, so a point is hit
when any test on any build reaches it. Every unit must reach 90% of its
lines and 90% of its branches.

A point that no test can reach may be left out of its unit's figure only
by a row of ``dv/coverage/exclusions.tsv``, which names the file, the line,
the kind and Verilator's comment for the point (``if``, ``else``,
``block``, ``cond_then`` and so on) and gives the reason. A row without a
reason stops the report, and a row that no longer matches an uncovered
point is printed so that you can remove it. The uncovered points of the
last run are listed in ``build/coverage/report/uncovered.txt``.

Functional coverage
~~~~~~~~~~~~~~~~~~~

When ``TKY_BINS_DIR`` is set, the top-level testbench samples the cover
points below once a cycle with cocotb-coverage, after the core model has
taken the outputs, and writes the hit counts to that folder. Most points
are sampled at the ports. Park causes, the predictor clear and the CSB
drains are not visible there, so those points read the LQ record and
writeback inputs (``u_lq``), ``u_mdp.clear_now`` and ``u_mdp.train_valid``,
and ``drain_valid`` of the top. A load that the E1 check of the LQ parks
leaves no record, so the causes ``stores``, ``fence`` and ``verify`` are
taken from ``look_blocked``, ``look_verify`` and ``look_lq_idx`` of
``u_lq`` with the wakeup of the pipe, and the cause is ``fence`` when the
entry's ``fenced_vec`` bit was set in the cycle before. Sampling never
drives a signal. ``make
test`` sets ``TKY_BINS_DIR``, so every top-level run samples the points.
Every bin must be hit at least once in the runs of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Cover point
     - Bins
     - Sampled when
   * - ``top.corner``
     - ``page_cross_second_fault``
     - A load that crosses a page returns a fault whose address lies in
       its second page
   * -
     - ``snoop_between_return_and_commit``
     - A SnoopInvalidate is taken for a line that a load of a thread has
       read but not committed while an older load of that thread to the
       same line has no result yet
   * -
     - ``flush_while_other_drains``
     - One thread is flushed in a cycle in which the CSB of the other
       thread offers a drain
   * -
     - ``clear_with_violation_update``
     - The dependence predictor's periodic clear and a violation update
       fall in one cycle
   * -
     - ``lrsc_intervening_snoop``
     - An SC completes after a snoop of the line of its thread's LR was
       taken since that LR completed
   * - ``top.replay``
     - Thread (0, 1) and cause (``order``, ``ldld``, ``addr``,
       ``reclaim``)
     - A new request appears on ``m_rpl_*``
   * - ``top.fault``
     - Thread and kind (``page``, ``access``, ``misaligned``)
     - A load result or a store-slot completion carries a fault
   * - ``top.park``
     - Thread and each of the 14 park causes
     - The arbiter's issue record or an E3 writeback parks a load in the
       LQ, or the E1 check of the LQ holds a woken load
   * - ``top.partition_change``
     - Pool (``lq``, ``sq``, ``mshr``) and field (``floor``, ``cap``)
     - An accepted partition write changes the field while both threads
       have operations in flight
   * - ``top.amo_retry``
     - Thread (0, 1)
     - The atomic unit's C3 sends an AMO pass back to read its line again
       (``u_l1_cache.u_amo.c3_again``)
   * - ``top.flush_event``
     - Thread (0, 1) and event (``issue_of_removed_load``,
       ``store_address_of_removed_store``, ``store_data_of_removed_store``,
       ``launch_in_pipe``, ``redispatch_next_cycle``,
       ``load_commit_with_snoop``, ``lq_reuse_within_three_cycles``)
     - An op that a flush of the cycle removes is offered on a port, a
       launch is in a pipe when its load is removed, a flushed ROB index is
       dispatched again in the next cycle, a load commits in the cycle a
       snoop of its line is taken, or an LQ entry is taken again within
       three cycles of its commit
   * - ``review.finding``
     - ``DR-1`` to ``DR-30``
     - The case of the design review finding occurs in one of the tests
       that ``doc/design_review.rst`` names for it, as listed below

Each ``review.finding`` bin counts only in the tests named for it, which
the sampler takes from the name of the running cocotb test. The
memory-side findings are sampled by the memory testbench
(``dv/unit/mem``), which writes its bins to the same folder. DR-6 names
the SQ and CSB unit test and DR-23 a synthesis run, and neither writes
bins, so DR-6 counts in every top-level test and DR-23 in
``load_to_use``.

.. list-table::
   :header-rows: 1
   :widths: 8 56 36

   * - Bin
     - Case sampled
     - Tests
   * - DR-1
     - A store commits while a younger load of its thread to overlapping
       bytes woke in that cycle or the cycle before
     - ``store_commit_load_e1``, ``drain_same_row``, ``drain_sweep``
   * - DR-2
     - A fill and a drain, or two fills, to one set within four cycles
     - ``dr2_fill_drain_same_set``
   * - DR-3
     - A load of a line that a SnoopInvalidate took is in E0 to E2 in the
       cycle a fill lands in its set (memory testbench), or a
       SnoopInvalidate is taken for a line that a load woken in the last
       three cycles reads before its result (top level)
     - ``dr3_snooped_line_way_reuse``, ``litmus_message_passing_snooped``
   * - DR-4
     - A fill lands while a load of its line is in E2 or E3, or both pipes
       miss on one line in one cycle
     - ``dr4_fill_during_e2_e3``, ``dr4_two_pipes_one_line``
   * - DR-5
     - An L2 response with the error flag is accepted
     - ``l2_error_responses``
   * - DR-6
     - A load parks with cause ``alias`` (page alias)
     - Every top-level test
   * - DR-7
     - Stores to two different lines complete in consecutive cycles
     - ``throughput``, ``store_throughput_two_threads``
   * - DR-8
     - A read request is offered while all four write-back buffer entries
       are in use
     - ``dr8_dirty_cache_stalled_requests``, ``clean_victim_full_buffer``
   * - DR-9
     - A replay request with cause reclaim appears
     - ``partition_floor_latency``, ``partition_floor_raise``
   * - DR-10
     - A load is launched on a predicted address while an unmatched launch
       of another instance of its PC is in flight
     - ``lap_stride_steady``, ``lap_flush_repair``
   * - DR-11
     - Loads of both threads with the same ASID and virtual page reach
       different physical pages
     - ``same_asid_two_tables``
   * - DR-12
     - A store commits to a line that a returned, uncommitted load of the
       other thread has read
     - ``litmus_same_address_loads``,
       ``ldld_snoop_between_return_and_commit``
   * - DR-13
     - A drain is taken to a set while a snoop of a line in that set waits
       for its response
     - ``drain_starvation_snoop_bound``, ``drain_stream_starves_set``
   * - DR-14
     - A load returns bytes of a store of its thread that committed in the
       last 400 cycles and whose ROB index compares as younger than the
       load's
     - ``committed_store_rob_wrap``
   * - DR-15
     - An order-violation replay request appears within two cycles of the
       completion of an older store of its thread
     - ``violation_completion_order``
   * - DR-16
     - A load is dispatched at a PC at which an order violation trained
       another thread, privilege or ASID
     - ``mdp_cross_context``, ``mdp_context_switch``,
       ``mdp_context_flush``
   * - DR-17
     - A load dispatched before an older fence, AMO or LR of its thread
       completed is launched on a predicted address after that completion
     - ``lap_fence_block``
   * - DR-18
     - An order-violation replay names a load that crosses an aligned
       8-byte boundary
     - ``violation_split_forward``,
       ``violation_committed_source_wrap``, ``violation_younger_source``
   * - DR-19
     - An SC succeeds after a miss to another line of its set was sent
       between its LR's completion and the SC
     - ``lrsc_loop_vs_miss_stream``
   * - DR-20
     - A load is dispatched while two older in-flight stores of its
       thread, with different PCs, have both overlapped an order-violating
       load of its PC
     - ``mdp_two_stores_one_set``, ``mdp_clear_with_update``
   * - DR-21
     - A snoop is taken for a line that a returned load reads while an
       older load of that line, launched on a predicted address, has not
       matched
     - ``lap_snoop_wrong_address``
   * - DR-22
     - A snoop, a WriteBack or the other thread's store commit meets a line
       from which an unmatched launch has sent data
     - ``lap_pointer_mp_drain``, ``lap_pointer_mp_snoop``,
       ``lap_pointer_mp_eviction``
   * - DR-23
     - A load covered by an older in-flight store of its thread gives its
       result four cycles after its issue
     - ``load_to_use``
   * - DR-24
     - A load is launched on a predicted address while an instance of its
       PC dispatched in the same or the previous cycle is in flight
     - ``lap_flush_repair``, ``lap_dependent_loop``
   * - DR-25
     - An order violation trains the store-set and alias entry
       ``pc[7:1] ^ pc[14:8]`` at 32 or above, which the old 256-entry
       tables would not hold
     - ``alias_traces``, ``violation_e3_young_source``
   * - DR-26
     - An order violation names a load PC that violated before in the
       test
     - ``mdp_rare_alias``
   * - DR-27
     - The same at another store distance, or a later instance of that PC
       takes its data from an older store still in flight
     - ``mdp_distance_change``
   * - DR-28
     - Marked by the unit testbench of ``dv/unit/mdp``
       (``UnitReviewCover``)
     - ``alias_tag_two_pcs``
   * - DR-29
     - Marked by the unit testbench of ``dv/unit/mdp``
       (``UnitReviewCover``)
     - ``raise_and_lower_one_cycle``
   * - DR-30
     - A predictor clear in the cycle of a violation update or the cycle
       after it
     - ``mdp_clear_in_merge``

Results
~~~~~~~

The figures below come from ``make coverage`` in the CI run of commit
8cdc9c4, on the data of ``make test`` (both top-level builds and every unit
testbench, without the long runs). Every unit reaches 90% of its lines and
of its branches without an exclusion. Over all units, 1,205 of 1,206 line
points and 1,425 of 1,428 branch points are hit. The files that show no
points contain no procedural code that the simulator counts.

====================  =====  ======  ========  ========  ========  =========
Unit                  Lines  Line %  Branches  Branch %  Excluded  Verdict
====================  =====  ======  ========  ========  ========  =========
tky_agu.v             0/0    0.0%    0/0       none      0         no points
tky_alloc.v           14/14  100.0%  20/20     100.0%    0         met
tky_alloc_credit.v    6/6    100.0%  23/24     95.8%     0         met
tky_alloc_pool.v      21/21  100.0%  44/44     100.0%    0         met
tky_alloc_reclaim.v   18/19  94.7%   18/18     100.0%    0         met
tky_amo.v             29/29  100.0%  60/60     100.0%    0         met
tky_amo_alu.v         11/11  100.0%  14/14     100.0%    0         met
tky_amo_sq.v          5/5    100.0%  2/2       100.0%    0         met
tky_csb.v             0/0    0.0%    0/0       none      0         no points
tky_csb_merge.v       0/0    0.0%    0/0       none      0         no points
tky_csb_thread.v      33/33  100.0%  42/42     100.0%    0         met
tky_csr.v             40/40  100.0%  42/42     100.0%    0         met
tky_ctx.v             18/18  100.0%  26/26     100.0%    0         met
tky_dtlb.v            0/0    0.0%    0/0       none      0         no points
tky_dtlb_port.v       6/6    100.0%  18/18     100.0%    0         met
tky_dtlb_table.v      10/10  100.0%  20/20     100.0%    0         met
tky_index_select.v    2/2    100.0%  2/2       100.0%    0         met
tky_l1_cache.v        0/0    0.0%    0/0       none      0         no points
tky_l1_ctrl.v         29/29  100.0%  74/74     100.0%    0         met
tky_l1_ctrl_arb.v     19/19  100.0%  36/36     100.0%    0         met
tky_l1_data.v         2/2    100.0%  6/6       100.0%    0         met
tky_l1_state.v        6/6    100.0%  12/12     100.0%    0         met
tky_l1_tag.v          0/0    0.0%    0/0       none      0         no points
tky_l2_if.v           19/19  100.0%  38/38     100.0%    0         met
tky_lap.v             0/0    0.0%    0/0       none      0         no points
tky_lap_count.v       21/21  100.0%  30/30     100.0%    0         met
tky_lap_lookup.v      49/49  100.0%  32/32     100.0%    0         met
tky_lap_match.v       0/0    0.0%    0/0       none      0         no points
tky_lap_record.v      37/37  100.0%  26/26     100.0%    0         met
tky_lap_table.v       18/18  100.0%  12/12     100.0%    0         met
tky_ld_pipe.v         40/40  100.0%  26/26     100.0%    0         met
tky_lq.v              0/0    0.0%    0/0       none      0         no points
tky_lq_addr.v         16/16  100.0%  18/18     100.0%    0         met
tky_lq_entry.v        64/64  100.0%  56/56     100.0%    0         met
tky_lq_exec.v         0/0    0.0%    0/0       none      0         no points
tky_lq_exec_half.v    11/11  100.0%  12/12     100.0%    0         met
tky_lq_order.v        0/0    0.0%    0/0       none      0         no points
tky_lq_order_half.v   23/23  100.0%  28/28     100.0%    0         met
tky_lq_order_pick.v   7/7    100.0%  6/6       100.0%    0         met
tky_lq_pick.v         33/33  100.0%  22/22     100.0%    0         met
tky_lq_pred.v         0/0    0.0%    0/0       none      0         no points
tky_lq_pred_addr.v    25/25  100.0%  14/14     100.0%    0         met
tky_lq_pred_launch.v  36/36  100.0%  39/40     97.5%     0         met
tky_lq_pred_offer.v   15/15  100.0%  20/20     100.0%    0         met
tky_lq_pred_pick.v    2/2    100.0%  2/2       100.0%    0         met
tky_lq_pred_verify.v  14/14  100.0%  20/20     100.0%    0         met
tky_lq_reclaim.v      10/10  100.0%  8/8       100.0%    0         met
tky_lq_viol.v         25/25  100.0%  12/12     100.0%    0         met
tky_lq_wait.v         19/19  100.0%  12/12     100.0%    0         met
tky_lsu.v             13/13  100.0%  12/12     100.0%    0         met
tky_mdp.v             0/0    0.0%    0/0       none      0         no points
tky_mdp_bits.v        7/7    100.0%  10/10     100.0%    0         met
tky_mdp_conf.v        14/14  100.0%  26/26     100.0%    0         met
tky_mdp_lookup.v      17/17  100.0%  18/18     100.0%    0         met
tky_mdp_sq.v          13/13  100.0%  10/10     100.0%    0         met
tky_mdp_table.v       17/17  100.0%  27/28     96.4%     0         met
tky_mdp_train.v       41/41  100.0%  42/42     100.0%    0         met
tky_mshr.v            66/66  100.0%  96/96     100.0%    0         met
tky_pipe_arb.v        48/48  100.0%  46/46     100.0%    0         met
tky_ram_1r1w.v        4/4    100.0%  8/8       100.0%    0         met
tky_rpl.v             9/9    100.0%  14/14     100.0%    0         met
tky_rpl_ldld.v        12/12  100.0%  6/6       100.0%    0         met
tky_sq.v              0/0    0.0%    0/0       none      0         no points
tky_sq_addr.v         14/14  100.0%  8/8       100.0%    0         met
tky_sq_age.v          6/6    100.0%  4/4       100.0%    0         met
tky_sq_copy.v         12/12  100.0%  18/18     100.0%    0         met
tky_sq_data.v         8/8    100.0%  4/4       100.0%    0         met
tky_sq_fwd.v          15/15  100.0%  10/10     100.0%    0         met
tky_sq_reclaim.v      10/10  100.0%  10/10     100.0%    0         met
tky_sq_state.v        60/60  100.0%  62/62     100.0%    0         met
tky_st_pipe.v         39/39  100.0%  44/44     100.0%    0         met
tky_tlb_miss.v        20/20  100.0%  40/40     100.0%    0         met
tky_wbb.v             7/7    100.0%  18/18     100.0%    0         met
====================  =====  ======  ========  ========  ========  =========

The points below were not reached. None of them is excluded, because none
has been shown to be out of reach of every legal input.

====================  ====  ======  =========  =============================================
Unit                  Line  Kind    Comment    What reaches it
====================  ====  ======  =========  =============================================
tky_alloc_credit.v    63    branch  if         A credit bounded by the free offers of the
                                               pool rather than by the cap or the floor room
tky_alloc_reclaim.v   177   line    elsif      A reclaim search that finds no uncommitted
                                               entry of the holding thread at its last step
tky_lq_pred_launch.v  346   branch  if         A launch that ends without data in the cycle
                                               in which its load issues
tky_mdp_table.v       209   branch  cond_then  A lookup that hits the older entry of the
                                               write buffer while it holds an alias write
====================  ====  ======  =========  =============================================

All 99 cover bins are hit, among them the 14 bins of ``top.flush_event``,
the park causes of both threads, the AMO retry of both threads
(``amo_lock_runs_out``), DR-21 (``lap_snoop_wrong_address``), DR-25
(``violation_e3_young_source``) and DR-26 to DR-30.

Mutants
-------

A mutant is a one-line fault planted in a copy of ``rtl/`` to show that a
test would catch it. These are deliberate test bugs and never reach the
product RTL. ``dv/mutants/mutants.tsv`` holds one row per mutant with its
unit, its kind (control or data), its file and line, the old and the new
text of the line, and the test that must catch it.

Drawing
~~~~~~~

``scripts/mutants.py`` lists every line of a unit's files that one of its
fault operators applies to, leaving out declarations and loop headers. The
operators swap ``==`` and ``!=``, ``&&`` and ``||``, ``&`` and ``|``,
``+`` and ``-``, ``<`` and ``>=``, flip a one-bit constant, or drop an
inversion, and the first that fits the line is used. A line is control
logic when it holds an ``if`` or a ``case`` or a handshake, state or
arbitration name (``valid``, ``ready``, ``state``, ``grant`` and similar),
and data logic otherwise. The control and the data lines are each shuffled
by ``shuf`` from a fixed random source, and half of the rows come from
each.

The first 30 rows were drawn once across the units of the first release.
A unit added later gets four rows of its own, drawn once in the landing in
which its own tests first pass on main:

.. code-block:: console

   $ python3 scripts/mutants.py draw --unit mdp --count 4

The script refuses to draw again for a unit that already has rows. The
table is committed before any of its rows is run, and later draws only add
rows. A row leaves the table only when it does not build or its line is
gone, and the commit that removes it says so. When a change removes a
row's line but keeps the logic that the row faults, the same fault is put
on the line that now does that job, and where the old row was dropped it
comes back as a new row.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Unit
     - Files
     - Catching test
   * - ``alloc``
     - ``tky_alloc``, ``tky_alloc_pool``, ``tky_alloc_credit``
     - ``dv/unit/alloc/test_alloc.py::test_alloc``
   * - ``lq``
     - ``tky_lq_entry``, ``tky_lq_wait``, ``tky_lq_addr``, ``tky_lq_pick``
     - ``dv/unit/lq/test_lq.py::test_lq``
   * - ``ld_pipe``
     - ``tky_agu``, ``tky_pipe_arb``, ``tky_ld_pipe``
     - ``dv/unit/ld_pipe/test_ld_pipe.py::test_ld_pipe[2]``
   * - ``dtlb``
     - ``tky_dtlb_table``, ``tky_dtlb_port``
     - ``dv/unit/dtlb/test_dtlb.py::test_dtlb``
   * - ``tlb_miss``
     - ``tky_tlb_miss``
     - ``dv/unit/tlb_miss/test_tlb_miss.py::test_tlb_miss``
   * - ``csr``
     - ``tky_csr``
     - ``dv/unit/csr/test_csr.py::test_csr``
   * - ``st_pipe``
     - ``tky_st_pipe``
     - ``dv/unit/st_path/test_st_path.py::test_st_pipe``
   * - ``sq_csb``
     - ``tky_sq_state``, ``tky_sq_addr``, ``tky_sq_data``, ``tky_sq_age``, ``tky_sq_fwd``, ``tky_sq_copy``, ``tky_csb_merge``, ``tky_csb_thread``
     - ``dv/unit/sqcsb/test_sqcsb.py::test_sqcsb[2-24-42]``
   * - ``l1_arrays``
     - ``tky_l1_tag``, ``tky_l1_data``, ``tky_l1_state``, ``tky_ram_1r1w``
     - ``dv/unit/l1_arrays/test_l1_arrays.py``
   * - ``mem``
     - ``tky_l1_ctrl``, ``tky_l1_ctrl_arb``, ``tky_mshr``, ``tky_wbb``, ``tky_l2_if``
     - ``dv/unit/mem/test_mem.py::test_mem``
   * - ``viol``
     - ``tky_lq_viol``, ``tky_rpl``, ``tky_lq_exec_half``, ``tky_index_select``
     - ``dv/unit/viol``
   * - ``mdp``
     - ``tky_mdp_*``, ``tky_ctx``
     - ``dv/unit/mdp``
   * - ``lap``
     - ``tky_lap_*``, ``tky_lq_pred_*``
     - ``dv/unit/lap``
   * - ``order``
     - ``tky_lq_order_half``, ``tky_lq_order_pick``, ``tky_rpl_ldld``
     - ``dv/unit/lq_order``
   * - ``amo``
     - ``tky_amo*``
     - ``dv/unit/mem/test_mem.py::test_mem`` and ``dv/unit/sqcsb/test_sqcsb.py::test_sqcsb[2-24-42]``
   * - ``reclaim``
     - ``tky_alloc_reclaim``, ``tky_lq_reclaim``, ``tky_sq_reclaim``
     - ``dv/unit/alloc``

Running
~~~~~~~

``make mutants`` runs every row of the table, and CI runs it. You can also
run one unit, one row, or only the rows listed as waived, proved or open:

.. code-block:: console

   $ python3 scripts/mutants.py run --unit viol --jobs 2
   $ python3 scripts/mutants.py run --id M31
   $ make mutants-open

Each row is applied to its own copy in ``build/mutants/<id>``. When edits
above a row have moved its line, the run follows the unchanged text. Text
that occurs more than once is told apart by its rank in the latest
committed version of the file that still held the text at the row's line
number.
``python3 scripts/mutants.py follow`` writes the new line numbers into the
table.

A row listed in ``dv/mutants/equivalent.tsv`` goes straight to its proof,
because no test can kill an equivalent mutant. Every other row runs its
catching test on its copy through ``TKY_RTL_DIR``. Where
``dv/mutants/cases.tsv`` names a pytest item of the catching test and the
cocotb tests that kill the row, only those run. pytest stops at the first
failing item, and an assertion of a bound checker stops the simulation at
once. The models of mutant runs are compiled with ``-O0``, and their object
files go through ccache where ``OBJCACHE=ccache`` is set, as CI does, so
the files of unchanged modules are compiled once per run.

============  ================================================================
Verdict       Meaning
============  ================================================================
killed        A cocotb test of the catching test fails in its simulation,
              which includes a stop by an assertion or by the testbench's
              cycle watchdog
equivalent    The row's proof passes (eqy at the default parameters, or one of
              the proofs of ``scripts/reset_equiv.py`` described below)
waived        The catching test passes and the row is listed in
              ``dv/mutants/waivers.tsv``
survived      The test passes and the row is neither proved nor waived, or its
              proof fails, times out or is undecided
build error   The mutated copy does not build, which is not a kill
runner error  The catching test fails before any cocotb test has failed in a
              simulation (a runner error or a missing results file), which is
              not a kill
time-out      The test ran for more than 30 minutes of wall-clock time, which
              is not a kill
line gone     The row's text is no longer in its file
============  ================================================================

At the end the run prints one line with the counts, for example
``mutants: 170 killed, 6 proved equivalent, 1 waived, 0 not killed, 1234 s
of CPU in the rows``, and then each waived and each failing row with its
verdict. The run fails on any row that is neither killed nor proved
equivalent unless it is waived, on a waived or open row that a test now
kills, and on more than two waivers.

A survivor gets a new test in its unit's testbench, with expected values
from a model and never from the design, or a proof by a tool.
``dv/mutants/equivalent.tsv`` lists the proved rows with the reason and the
proof, and every run proves them again, so a stale entry fails. At most two
survivors of the whole table are waived, each with its reason in
``dv/mutants/waivers.tsv``. A survivor that has neither a test nor a proof
yet is listed with its reason in ``dv/mutants/open.tsv``, and it fails
``make mutants`` like any other survivor.

The cases of ``dv/mutants/cases.tsv`` are the fastest cocotb test that
failed when the row ran against its whole catching test.
``python3 scripts/mutants.py run --record FILE`` writes, for every killed
row, its CPU seconds and each cocotb test that failed after it had started,
with its wall-clock seconds, fastest first.

Results
~~~~~~~

The table holds 172 rows: the first 30, four each for ``viol``, ``mdp``,
``amo``, ``order``, ``lap`` and ``reclaim``, the rows drawn for the units
that the splits for layout created (M100 to M187 and M300 to M311), rows
added with ``python3 scripts/mutants.py draw --top-up`` until every unit of
the table holds at least four (M312 to M331), the rows of the changes for
timing (M332 to M338, M360 to M367 and M370 to M379), and the rows M380 to
M393, which put back faults whose rows had left while their logic stayed in
the design. Rows whose catching unit test does not reach their line run
against top-level tests instead, which the row's test column names: M124
(fence ordering in the LQ wait masks), M126 (committed address of the
predictor training), M133 (executed bit of the violation record), M375 and
M383 to M385 (atomic results) against the top-level tests that use them,
and M312 and M315 (the row select of the RAM wrapper's macro mapping)
against ``dv/unit/ram``.

========================  =====  =====================================================
Verdict                   Count  Rows
========================  =====  =====================================================
Killed                    165    Every row not listed below
Proved equivalent         6      M25, M26, M27, M314, M327, M378
Waived                    1      M10
Not killed                0
========================  =====  =====================================================

These are the verdicts of ``make mutants`` on commit 2c2e7c1, which exited
with 0. Every killed row failed in a simulation, by the cocotb summary of
its log. The step took 2,379 s of CPU (user and system time of
``/usr/bin/time``) and 13 minutes of wall-clock time with ``TEST_JOBS=3``,
``JOBS=2``, ``TKY_MAKE_JOBS=2`` and an empty ccache, on a shared machine at a
load average of 20 to 28. The rows report 2,365 s of CPU between them: 631 s
for the seven rows against top-level tests, 192 s for the six proofs, 61 s
for the waived M10 against the whole of ``dv/unit/lq``, and 1,481 s for the
other 158 rows, about 9 s each. The run of commit e2d55de, on which M383 ran
against ``amo_all_ops`` instead of ``amo_counter_two_threads``, gave the same
verdicts with 2,775 s of CPU. An earlier run of 165 rows, with cases named
for only 52 of them and the earlier proofs of M26 (eqy, 205 s) and M314 (a
width of 72, 384 s), took 4,310 s of CPU. It recorded the fastest failing
case of every killed row, which ``dv/mutants/cases.tsv`` now names.

Before this release, ``make mutants`` ran with ``--listed skip`` and left
out the rows of ``waivers.tsv``, ``equivalent.tsv`` and ``open.tsv``, so CI
printed ``151 killed, 0 proved equivalent, 0 not killed`` for a table of 158
rows, and the seven listed rows (M10, M25, M26, M27, M314, M327 and M378)
ran only under ``make mutants-open``. Of those, M378 was open.

History of the table
^^^^^^^^^^^^^^^^^^^^

The table below lists every row that left the table or whose line or fault
was changed by hand, taken from the history of ``dv/mutants/*.tsv``. A row
whose text only moved to another line or file is left out, unless it
survived at some time. Rows that ever
stood in ``waivers.tsv``, ``equivalent.tsv`` or ``open.tsv``, or that a run
found surviving, come first. For those, the logic that the row faults was
traced to today's RTL. For the other rows that left, it was traced where
the table says so.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Change
     - Today
   * - M10
     - Waived. Moved with its text to ``tky_lq_entry`` when the LQ was split
       (3415a7c).
     - Still waived, and run against the whole of ``dv/unit/lq``.
   * - M16
     - Waived (default SQ lookup for an index past the last entry). Its line
       was replaced by the shared record select of ``tky_sq_state``
       (b21d66c), and the row and its waiver were dropped (c1fcb69,
       fbf2118).
     - The lookup's default is now the zero seed of the AND-OR select
       ``pick_entry``. The same fault is back as M380.
   * - M23, M28
     - Open (reset values in the control pipe). M28 followed the renaming of
       ``sv_reg`` to ``stage_valid_reg`` (e761ff2) with the same fault.
     - Killed by ``first_cycle_after_reset_set_zero``.
   * - M24, M29
     - Open (reset values of the SQ size and fault fields). The fields lost
       their reset in the SQ split (557075f), and the rows were dropped.
     - Left with their logic, because these fields are no longer reset.
   * - M25, M26, M27, M314, M327
     - Open, then proved. M26 was proved by eqy and M314 at a width of 72
       until this release.
     - Proved again by every run, M26 by one induction step and M314 at a
       width of 40 (below).
   * - M31
     - Surviving, then killed by the executed-load record test. Its line was
       replaced by ``tky_index_select`` (0dcf1ce), and the row was dropped
       (080aa06).
     - M329 carries the same fault on the select loop of
       ``tky_index_select``, so it was not added again.
   * - M33
     - Open, then killed by a directed test (5077de0). Its line, the default
       of the SQ ROB select, was replaced by ``tky_index_select`` (0dcf1ce),
       and the row was dropped (080aa06).
     - The default is now the zero seed of ``tky_index_select``. The same
       fault is back as M381.
   * - M37, M38
     - Open. Moved with their text to ``tky_mdp_train`` (b714249).
     - Killed by ``dv/unit/mdp``.
   * - M40
     - Found surviving.
     - Killed by ``no_completion_across_reset``.
   * - M48
     - Open, then killed by ``dv/unit/lq_pred``. Rewritten (5d6a4ad) from the
       default of ``pick_resolve_valid`` onto the default of
       ``first_valid`` in ``tky_lq_pred_pick``, which now drives
       ``pick_resolve_valid``.
     - The same fault on the line that does the job, so the row stands.
   * - M49
     - Open, with a stopped eqy proof (default of the LAP repair index). The
       repair pick left the RTL when the predictor grew to 256 entries
       (677338e), and 506745a redrew the row onto the reset of
       ``count_reg`` without saying so.
     - The recount pick of ``tky_lap_record`` now picks the records to
       repair, with a zero seed for the picked entry. The original fault is
       back on that seed as M382, and the redrawn M49 stays.
   * - M50
     - Open (reset value of the launch unit's match bits). The bits lost
       their reset when the launch unit was split (cb0efdb), and the row was
       dropped.
     - Left with its logic.
   * - M109, M110, M111
     - Drawn as M68 to M70 on the SQ split and renumbered (02098d0). Open,
       then killed by ``amo_all_ops`` (f8b604b). The atomic result match and
       write moved to ``tky_sq_state`` (b21d66c), and the rows were dropped
       (c1fcb69).
     - The same faults are back as M383 (answered bit of the match), M384
       (thread compare) and M385 (the store data in place of the atomic
       result, on the port that feeds the result register).
   * - M124
     - Open, then killed by ``park_fence_beside_stores``. Its line was
       recoded twice (8d3a040, b26e6fc), and the row followed with the same
       fault.
     - Killed.
   * - M133, M323
     - Open.
     - Killed by ``violation_over_parked_load`` and
       ``test_arb_refusal``.
   * - M378
     - Drawn as M333 on the load-pipe branch and renumbered in its merge
       (071dba2). Open.
     - Proved from reset with qualified outputs (below).
   * - M03
     - Its line left ``tky_ld_pipe`` when the E1 registers moved into
       ``tky_pipe_arb`` (c5a660f), and the row was dropped.
     - The same fault on the E1 valid reset of ``tky_pipe_arb`` is back as
       M386.
   * - M151, M153, M155, M167, M180, M185, M186
     - Dropped when their lines were recoded (080aa06, a592fe1, e228ab2).
     - The logic stays, so the same faults are back as M387 (LAP entry
       valid on training), M388 (launch address compare), M389 (launch
       address of the second offer), M390 (store lookup of the dependence
       predictor), M391 (armed check of a launch offer), M392 (blocked check
       of a launchable entry) and M393 (take check of a kept offer).
   * - M05, M22, M55
     - Redrawn onto other faults when their lines were recoded (ddb419a,
       df16f19, 5124c54).
     - Stand as redrawn. The original logic was not traced.
   * - M18
     - Dropped when the LQ replay fields were read by index (fba4d4d).
     - The read's default (``cand_va`` in ``tky_lq_addr``) is overwritten
       for every index of the default build. It was not put back.
   * - M44, M58, M127, M128, M150, M184, M308 to M311, M322
     - Dropped when their lines left the RTL (080aa06, a592fe1, e228ab2,
       d2a8194).
     - The logic was not traced.
   * - M59 to M86
     - Numbers used on parallel branches before their merges and renumbered
       as M100 to M118, M140 to M159, M160 to M170 and M180 to M187
       (02098d0, 201e2a5, bc36a39).
     - As their new rows.

Four rows (M27, M314, M327, M378) change values that no legal input reads.
eqy compares flops by name, so it
cannot prove a changed reset value. A changed reset value is proved instead
by ``scripts/reset_equiv.py``, which ``scripts/mutants.py`` runs for a row
whose ``proof`` column in ``dv/mutants/equivalent.tsv`` reads ``reset``. It
places the original and the mutated module side by side on the same inputs,
holds the reset low in the first cycle, starts every flop of both copies at
zero and asserts that every output is equal in every cycle. SymbiYosys
checks this first to depth 12 with smtbmc and then proves it with ``abc
pdr``. An ``OUTPUT=VALID`` item after ``reset`` compares that output only
while the original drives its valid high, which is the rule of every valid
and payload pair. M25 is proved this way for ``tky_st_pipe`` with 22 s of
CPU, with ``aw_miss`` and ``aw_miss_high`` qualified by ``aw_valid``.
The same miter of ``tky_mshr`` for M27 reached a depth of seven cycles
without a difference in 20 minutes and was stopped, so M27 is proved by one
induction step instead.

M23 and M28 are killed by ``first_cycle_after_reset_set_zero`` in
``dv/unit/mem``. It resets the cache for one to four cycles in the middle of
traffic to set 0 and then offers a drain and two loads to set 0 in the first
cycle after reset. With M28 the control pipe holds the drain for two cycles
behind stage valid bits that reset to one, although no operation is in the
pipe. With M23 a one-cycle reset leaves the C3 data write enabled, and the
data array is written in the first cycle after reset without the one-cycle
notice that ``tky_l1_ctrl_sva`` requires (``a_banks_published``).

M37 and M38, the partition defaults of the training read, are killed by
``dv/unit/mdp`` since the read moved to ``tky_mdp_train``: it selects the
records with one-hot AND-OR trees seeded with zero, so a changed seed enters
every training read. The restored rows M380 to M382 change such a seed
too. M48 is killed by ``dv/unit/lq_pred``, M31 (whose fault M329 now carries) by
the executed-load record test in ``dv/unit/viol`` and M40 by ``no_completion_across_reset`` in
``dv/unit/mem``.

Last survivors
~~~~~~~~~~~~~~

M323 sets the refusal count of a thread in the load-pipe arbiter to all ones
when the thread is granted or offers nothing. Both counts then stay at the
starving value, so the lead simply alternates and the 16-cycle rule is lost.
At the top level the alternating lead keeps refusal runs to one or two
cycles, so no top-level test sees it. ``dv/unit/ld_pipe/test_arb_refusal.py``
tests ``tky_pipe_arb`` alone. It keeps the bank of a thread 1 load busy
through ``ctrl_bank_busy_next`` for 16, 17, 18 and 19 cycles while thread 0
offers a split load, which takes both pipes whenever it leads. In the cycle
after the bank is freed, thread 1 must take pipe 0 and the split load must
park, whichever thread the round-robin would have picked. M323 fails the
first run (16 cycles) and is killed with ``python3 scripts/mutants.py run
--id M323 --jobs 1`` and ``TKY_OPT=-O0``.

M327 changes the default of the walk index that ``tky_tlb_miss`` gives a new
miss. The index is read only for a port that allocates a walk in the same
cycle, which also sets it. eqy matches the index vector by name in both
copies and fails on it (264 of 267 partitions proved, ``alloc_id`` not), so
the row is proved from reset by ``scripts/reset_equiv.py`` with every output
compared. The bounded check to depth 12 took 80 s and the ``abc pdr`` proof
7 s on the loaded machine, and every run of ``make mutants`` proves it
again.

M314 writes the mask bits of the last column tile above the array width in
the macro mapping of ``tky_ram_1r1w``. Only those macro bits change, and
``rd_data`` never returns them. The line is used only with
``TKY_ASAP7_MACROS``, in an array mapped to macros whose width is not a
multiple of 64, so a proof at the default parameters would compare two
identical netlists. The proof reads the macro simulation models of
``syn/asap7`` with that define, maps both copies to single-bit gates and
nets, which removes every macro bit that reaches no output, and then proves
every pair of same-named signals equal by induction (``scripts/reset_equiv.py
--engine equiv``, yosys ``equiv_induct``). The copies are assumed to start
equal, which reset gives the flops and which holds for the arrays when both
hold the same data. The proof runs at a depth of 64 and a width of 40 with
``MACRO`` set, where the only tile is the partial one that the line masks.
There the 2,641 matched signals were proved in 84 s of CPU. The same proof
fails, with 2,560 unproven signals, on a copy that inverts the used mask
bits of that line. At a width of 72 (one full and one partial tile) it
passed in 384 s of CPU. A proof at the widths of the tag array (352) and the
stride table (110, depth 256) was not finished.

M26 gives a one-hot vector of ``tky_mshr`` an all-ones default, which the
loop below it overwrites bit by bit. The change is combinational, so it is
proved by one induction step of ``scripts/reset_equiv.py --engine step``
with no exception: from every state that both copies share, they drive
equal outputs and equal next values of all 249 flops. The step took 14 s of
CPU, where eqy had needed 205 s, and it fails on a copy whose one-hot
decode ORs the valid bit in.

M27 resets the write-back wait mask of every MSHR to all ones. The mask is
read only by an entry in the REQ state, and every allocation writes it
before the entry leaves FREE, so the two copies can differ only in the mask
of a FREE entry. Neither the miter from reset nor ABC ``dprove`` on the same
miter written as AIGER (3,049 latches, no verdict in 20 minutes) finds that
relation alone, so you give it to the step engine of
``scripts/reset_equiv.py`` (``--engine=step
--except=wbb_wait_reg=state_reg:0``). The engine turns every flop of both
copies into an input for its present value and an output for its next
value. Both copies read the same inputs and present values, except the
masks of the mutated copy, which are free in every entry whose
``state_reg`` is FREE. The yosys SAT solver then proves every output and
every next value equal, except the next mask of an entry that will be FREE.
This is one induction step over the relation, and two copies that start
from the same state satisfy it, so they stay equal from every common start
state. Flattening merges the identical logic of the two copies, which
leaves the solver little more than the cone of the masks. The step over 249
flops (16 of them excepted) takes about 25 s, and the same step fails
without the exception or with the guard value set to 1.
Every run of ``make mutants`` proves the row again. A k-induction of the
sequential miter with every flop compared (smtbmc with yices, depth 2) passed its base case but had not
finished the first induction step after 10 minutes, and it was stopped.

M378 resets the E3 walk flag of ``tky_ld_pipe`` to one. E2 writes the flag
in every cycle after reset, so the two copies differ only in the first
cycle, while E3 holds no load. The flag is read only where the park cause
and wait of E3 are formed. Those reach the write-back outputs only behind
the park flag, which resets to zero, and they leave to pipe 0 as the high
part's ``peer_out_cause`` and ``peer_out_wait``, which pipe 0 reads only
with ``peer_out_valid``. The row is proved from reset with those two outputs
qualified by ``peer_out_valid`` and every other output compared in every
cycle. The proof took 17 s of CPU (bounded check and ``abc pdr``), and the
same miter without the qualifiers fails in the first cycle on
``peer_out_cause``, as it should.

Eviction wait under a same-set miss stream
------------------------------------------

An MSHR that needs a victim waits in the EVICT state until the control pipe
takes its eviction. ``tky_l1_ctrl_arb`` takes the offered eviction only when
no operation to the same set is in C1 to C3 and no fill, priority drain,
atomic or snoop is picked. ``tky_mshr`` offers the first waiting MSHR after
the one whose eviction was taken last, in index order with wrap-around
(block ``entry_pick``). An MSHR that can evict (a clean victim, or room in
the write-back buffer) is therefore taken before 16 evictions of other
MSHRs have passed it, and ``a_evict_wait_bound`` in
``dv/sva/tky_mshr_sva.sv`` checks this in every simulation of ``tky_mshr``.
An earlier pick that always offered the lowest-numbered waiting MSHR had no
such bound. Under the miss stream of ``lrsc_loop_vs_miss_stream`` one MSHR
then waited in EVICT for over 6,000 cycles while MSHRs 0 to 6 of the same
set kept taking the evictions, and the oldest load parked on it until the
watchdog stopped the test.

``miss_stream_oldest_load`` in ``dv/top/tky_hang_tests.py`` runs the
stimulus of ``lrsc_loop_vs_miss_stream`` with a monitor of each thread's
oldest uncommitted load. It counts the cycles in which that load has issued
and has no result while the L2 owes nothing it may wait for, that is no
read of its line pending or queued and no write-back waiting for its ack (a
dirty victim needs room in the write-back buffer). The test fails when the
count passes the 256 cycles of ``doc/interface.rst``, and names the LQ
state of the load and the state of its MSHR. It also counts the evictions
taken while a higher-numbered MSHR waits to evict, and fails if there are
none, because the case was then not reached. Note that the count stops
while the L2 owes the load's line or a write-back ack, so the test does not
check the bound for a load whose own line is slow.

Continuous integration
----------------------

CI runs ``make lint``, ``make test``, ``make elab``, ``make coverage``,
``make formal`` and ``make mutants`` through ``.ci/run``. The
implementation guide (section Continuous integration) describes how the
steps share the machine, which runs stay out of CI and how you measure its
time.

Design review coverage
----------------------

``doc/design_review.rst`` names, for every finding, the test or run that
covers it.
