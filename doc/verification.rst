Tokay-LSU verification
======================

Tokay-LSU is verified against one Python transaction-level reference model
(``dv/models/tky_ref_model.py``) written from ``doc/interface.rst``. The
testbenches use cocotb 2.1 on Verilator 5.052 with assertions on, fixed
seeds and a cycle watchdog. Every bound SystemVerilog checker in ``dv/sva``
is compiled into every simulation of the module it binds to. ``make test``
runs the unit and top-level tests, and ``make model`` runs the protocol
models, which are not part of CI.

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
     - Control pipe, MSHRs, write-back buffer and L2 interface through the load-pipe and drain interfaces, with the shared L2 model
   * - ``dv/unit/mem_smoke``
     - ``tky_l1_cache``
     - Short end-to-end checks of the memory side
   * - ``dv/unit/sqcsb``
     - ``tky_sq``, ``tky_csb``
     - Forwarding, coalescing, drain order, completion and flush, against a model of both
   * - ``dv/unit/st_path``
     - Store path
     - Store pipe, SQ and CSB under random traffic
   * - ``dv/unit/ld_pipe``
     - Arbiter and load pipes
     - Every record, wakeup, writeback, cancel and result against stand-ins for the neighbours
   * - ``dv/unit/lq``
     - ``tky_lq``
     - Parking, wake, replay order, flush, dependence predictions narrowing the older-store wait
   * - ``dv/unit/viol``
     - ``tky_lq_viol``, ``tky_rpl``
     - Violation search over the record, E3 and E2 loads with per-part forward exclusion and the oldest pick, and the replay request rule, against Python models
   * - ``dv/unit/alloc``
     - ``tky_alloc``
     - Credits, floors and caps, store-commit ready
   * - ``dv/unit/dtlb``
     - ``tky_dtlb``
     - Lookups, permissions, installs, SFENCE.VMA
   * - ``dv/unit/tlb_miss``
     - ``tky_tlb_miss``
     - Walk merging, two slots, cancel on SFENCE.VMA
   * - ``dv/unit/csr``
     - ``tky_csr``
     - Register map, refused writes, counters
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
Sv39 page tables per thread with superpages and A and D updates.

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
     - Snoops to a line under back-to-back AMOs wait at most 32 cycles, and
       behind LR windows 64 cycles, more than the worst unlocked snoop
       measured in the same run
   * - ``amo_wbb_and_fill``
     - AMO and LR on a line in the write-back buffer and on a line whose
       fill for the other thread is in flight. The test fails if either case
       did not occur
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
       a credit fails the run at once
   * - ``counters_exact``
     - Accesses run one at a time where the count depends on order, then
       back-to-back hits, forwards from held stores and snoops, with every
       counter of every thread against the counts of the reference model
   * - ``controls_effect``
     - An LQ cap bounds the entries a thread holds, partition writes under
       traffic are accepted or refused by the rules, SSBD holds loads behind
       unknown store addresses, and a context flush and a short clear
       interval make a learned alias violate again

The reference model's counts assume that the L2 grants ReadShared in S,
that a load joining no MSHR counts one miss, that a store drain to a line
not held in M counts one ownership request, and that a DTLB miss counts
once per access of a thread to a page not yet in the DTLB, stores included.
Every PC is used once, so no prediction forms, and the replay, prediction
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

Protocol models
---------------

Two Rumur models in ``dv/rumur`` were checked before the miss-handling RTL
was written, at the smallest sizes at which requests collide. Both check
that a line has one writer, that every load and every L2 grant returns the
latest value, that there is at most one request per line, and that the
system cannot deadlock.

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Model
     - Size
     - States
     - Result
   * - ``tky_l2_msg``
     - 2 lines in one 1-way set, 2 threads, 2 MSHRs, 1 write-back buffer entry, a second requester, channel depth 1 or 2
     - 753,103
     - No error
   * - ``tky_ctrl_pipe``
     - 1 set of 2 ways, 3 lines, 2 MSHRs, 2 LQ entries in two load pipes, one drain stream, one snoop at a time, hold limit 8
     - 1,255,836
     - No error

``make model`` checks the message model in about 41 s and the pipeline
model in about 69 s on two threads, including their liveness properties.

The message model treats every message as atomic and tracks one "latest"
bit per copy instead of bytes. It leaves out the control pipe and its
timing, PLRU, more than one way, MSHR credits, flush, drains of thread 1
and atomics. The pipeline model leaves out the data banks and bank
conflicts, the write-back buffer, bytes and masks, a second drain stream,
the CSB's kill of younger drains, flush, split loads and atomics. It uses a
grant-ack hold of 8 cycles, half the specified 16, so a pass is
conservative.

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
====  ===========================================  =================================  ==============================

Changed copies of the pipeline model show which rules matter. Without the E0
hold on a published write, a load reads a row in the cycle it is written.
Without the drain interlock, a drain writes a line that a snoop invalidated
between its C1 and C3. Removing the fill match for loads in E2 and E3 gives
no error, because a filled MSHR stays visible through its grant-ack hold, so
the RTL may rely on either mechanism. An interlock over C1 and C2 only also
gives no error, so the specified window is one cycle longer than needed.

Other decisions the models needed: the L2 serializes each line, so a request
for a line with an open snoop waits; a drain never joins a ReadShared MSHR of
its own thread and drains again after that fill; a miss that finds every
way of its set reserved answers FULL and waits for an MSHR to free; and a
victim stays valid and snoopable until a buffer entry frees for it.

Design review coverage
----------------------

``doc/design_review.rst`` names, for every finding, the test or run that
covers it.
