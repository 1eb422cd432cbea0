Design review
=============

The microarchitecture was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan, recomputed its budgets and reported only faults they could show. A
second reading of the plan against the requirements added DR-11 to DR-16,
a review of the later units before their design added DR-17 to DR-21, and a
review of the changes for production strength (store sets ahead of the
alias bit, server-sized predictor tables, fills for predicted launches,
same-line load-load ordering and unit-by-unit layout budgets) added DR-22 to
DR-25. A review of the dependence predictor's store distance and wait
confidence added DR-26 to DR-30.
Every fault below was fixed in the plan or in the specification before the
affected unit was built. The last column names the test or run that covers
it and says where that has not been run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A store commits while a younger load to the same bytes is between E1
       and E2. The SQ entry leaves the search and the CSB copy was not part of
       the load's E1 match, so the load reads stale cache data. A CSB drain in
       the cycle a load reads the same row opens the same hole.
     - Data corruption
     - A committed store stays searchable in the SQ for two cycles after its
       copy into the CSB. A CSB entry is freed only after its cache write, and
       no load reads a written bank row in the cycle the control pipe writes
       it (the whole set when a tag or MESI valid state changes).
     - Top-level tests ``store_commit_load_e1``, ``drain_same_row`` and
       ``drain_sweep`` on both threads, and the SQ and CSB unit test
       ``commit_hold_search``. All pass.
   * - DR-2
     - With a line interlock, a fill read MESI and PLRU while a drain to
       another line of the set was in C3, chose that line as a clean victim and
       lost its store. Two fills to one set chose the same way and wrote one
       victim back twice.
     - Data corruption
     - Fills, evictions, snoops and atomics wait while any operation to the
       same set is in C1 to C3. Drains wait only for those. Victims are chosen
       when the MSHR is allocated and their ways are reserved.
     - Memory-side test ``dr2_fill_drain_same_set`` and the Rumur pipeline
       model. Both pass.
   * - DR-3
     - Tags and data were read in E1 but MESI in E2. A fill reusing an
       invalidated way in the cycle a load read the old line gave old tag and
       data with the new valid state, so the load hit on stale data.
     - Data corruption
     - MESI is sampled in E1 with the RAM read, and no load reads a row in the
       cycle it is written. A drain publishes only the banks it writes, because
       its only MESI change (E to M) leaves a load's hit, tag and data
       unchanged. Every other write blocks the whole set.
     - Memory-side test ``dr3_snooped_line_way_reuse`` and the top-level
       RVWMO message-passing test ``litmus_message_passing_snooped``, in
       which the L2 snoops the flag and data lines away while the reader's
       loads are in the load pipes and its misses refill them. Both pass.
   * - DR-4
     - A fill installed while a load to the line was in E2 or E3. The load
       joined the MSHR after the wake and waited forever, or asked again for a
       line the L1 held. Two pipes missing on one new line in one cycle sent
       two requests.
     - Hang, duplicate request
     - Fill completions and MSHR allocations are matched against loads in E1
       to E3, and a load joining a finished MSHR replays at once. The two
       pipes' misses are compared in E2.
     - Memory-side tests ``dr4_fill_during_e2_e3`` and
       ``dr4_two_pipes_one_line``, the cycle watchdog, and the L2 model's
       one-request-per-line check in every test. All pass.
   * - DR-5
     - The grant ack left at install, so a writing core could snoop the line
       away before the woken loads replayed, forever. UpgradeAck had no grant
       ack. Data with the error flag hung the line or installed poisoned data.
     - Livelock, hang, corruption
     - A grant ack follows every Data and UpgradeAck and is held until the
       oldest waiter has used the line, for at most 16 cycles. Errored data is
       not installed and its loads take access faults.
     - Memory-side tests ``dr5_snoop_storm_oldest_load``,
       ``dr5_error_responses``, ``dr5_upgrade_then_snoop``,
       ``grant_ack_hold_bound``, ``grant_ack_bound_ready_low`` and
       ``held_drain_vs_snoop_storm``, the top-level ``l2_error_responses``
       and the Rumur message model. All pass.
   * - DR-6
     - E2 held the PPN fan-out, a 44-bit compare, a 48-entry age-matrix pick,
       a one-hot select and the coverage check in series, about 28 gate levels
       against 2.5 ns.
     - Timing failure
     - The youngest older candidate is picked in E1 on VA bits 19:3 (CSB on
       bits 11:3), and E2 checks only its upper address, beside the tag
       compare. A mismatch is a page alias stall. Older stores of other VA
       pages whose PPN bits 7:0 match the load's also stall it, from an E1
       compare.
     - The page alias case of the SQ and CSB unit test ``forward_sweep``
       and the top-level ``forward_synonym`` pass. The port paths of the load pipe and SQ that still miss their
       budgets are listed in the implementation guide (section Unit port
       budgets).
   * - DR-7
     - Interleaved store streams took a new CSB entry per store and a line
       interlock added bubbles, giving 0.67 stores per cycle. Four CSB entries
       per thread capped non-coalescing streams at 0.8.
     - Target missed (0.9 stores per cycle)
     - Drains do not interlock with drains, and the CSB has six entries per
       thread.
     - The top-level ``throughput`` test measures 0.93 stores per cycle on a
       single-thread stream, and ``store_throughput_two_threads`` 1.00 on two
       interleaved non-coalescing streams together.
   * - DR-8
     - With every line dirty and the L2 stalling requests, a fill could not
       install without a write-back buffer entry, so a response waited on a
       request.
     - Hang
     - Victims are evicted when the MSHR is allocated, and the read request
       waits for a buffer entry. Only a dirty victim needs one.
     - Memory-side tests ``dr8_dirty_cache_stalled_requests`` and
       ``clean_victim_full_buffer`` and the memory smoke test
       ``dirty_set_stalled_requests``. All pass.
   * - DR-9
     - A thread's SQ entries could all be committed stores stuck behind an
       ownership miss, so a reclaim freed nothing and a floor raise waited on
       the L2. MSHRs in flight behave the same way.
     - Invariant missed (64-cycle floor bound)
     - A thread holds at most eight committed SQ entries, store commit has a
       per-thread ready, and SQ floors are at most ``SQ_DEPTH`` - 8. An MSHR
       floor raise without room is shown in ``STATUS``, and each MSHR that
       frees goes to the thread below its floor within the bound of the
       interface guide.
     - Allocator unit test with an adversary thread, top-level tests
       ``partition_floor_latency``, ``partition_floor_raise`` and
       ``mshr_floor_pending``, and the formal proof of the allocator bound
       (``make formal``). See the README for their state.
   * - DR-10
     - The load-address predictor kept only the last committed address, so
       every loop instance in flight but the first was mispredicted and each
       miss flushed the core.
     - Performance (1.8 loads per cycle)
     - A speculative next address advances with each prediction and is
       repaired on flush. Predicted loads take only idle pipe slots, and a
       mismatch reruns the load with a replay only if data was already sent.
     - Unit tests ``test_deep_loops_against_model`` and
       ``test_same_pc_pairs_and_flush`` of ``dv/unit/lap`` (many instances in
       flight and flushes, every prediction checked against the model), which
       pass, and ``throughput``
       with the predictor on, which passes. The top-level tests
       ``lap_stride_steady`` and ``lap_flush_repair`` pass on both builds.
   * - DR-11
     - The DTLB had no thread tag. Thread 0 with ASID 5 installed VA 0x10000.
       Thread 1, also ASID 5 but with its own page table, hit that entry and
       reached the other tenant's page.
     - Isolation breach
     - Every DTLB entry and walk carries the thread, which lookup, install and
       SFENCE.VMA compare, global pages included.
     - Top-level test ``same_asid_two_tables``, which passes.
   * - DR-12
     - Only snoops and evictions searched the LQ for load-load order. A store
       drained by the other thread that hits in M changed a line between two
       same-address loads of one thread, and the younger load kept the old
       value.
     - RVWMO violation
     - Every drain, AMO and successful SC write searches the other thread's
       LQ and pipes for the line, with the snoop-invalidation replay rule.
       The search (``tky_lq_order``) runs in the cycle after the control
       pipe's C3 and covers loads in E2, E3 and the record, which are all
       the loads that read the line before the write.
     - Unit testbench ``dv/unit/lq_order`` against a model of the rule and
       the bound checker ``tky_lq_order_sva``, which pass. The top-level
       ``litmus_same_address_loads`` passes on both builds, and with the
       drain search removed from a copy of the RTL it shows the forbidden
       outcome in 5 of 25 rounds. The directed test of a snoop between a
       younger load's data and its commit
       (``ldld_snoop_between_return_and_commit``) passes. AMO and successful
       SC writes reach the same search through the control pipe's C3
       (``xwr_valid``), which ``random_searches`` of ``dv/unit/lq_order``
       drives and no top-level directed test isolates.
   * - DR-13
     - A drain to a set entered the control pipe at least every third cycle.
       A snoop or fill waiting for that set never found it free, because
       drains pass a waiting operation. The other core hung.
     - Hang
     - While a fill, snoop, atomic or eviction waits for a set, no new drain
       to that set is admitted until the waiting operation has entered C1.
     - Memory-side tests ``drain_starvation_snoop_bound`` and
       ``drain_stream_starves_set``, and the memory smoke test
       ``drain_storm_admits_snoop_and_fill``. All pass.
   * - DR-14
     - A committed store waiting behind a full CSB kept its ROB index while
       the core committed 130 more operations. A load at index 140 then saw it
       as younger and missed the forward, and a flush to index 140 removed it.
     - Data corruption, lost store
     - A committed SQ entry is older than every uncommitted operation of its
       thread whatever its ROB index, and a flush never removes it.
     - Top-level test ``committed_store_rob_wrap`` and the SQ and CSB unit
       test of the same name. Both pass.
   * - DR-15
     - A store's completion could be reported in the cycle after its S2 while
       the replay for a younger violating load came a cycle later, so the core
       committed the wrong load.
     - Data corruption
     - Completion is reported only after the violation search and any replay
       request it causes. The core must not commit at or past a pending
       replay, and must flush within 16 cycles of the request.
     - Top-level test ``violation_completion_order`` and the bound checker
       ``tky_lq_viol_sva`` (no completion before the cycle after the
       violation pick) in every top-level run. Both pass.
   * - DR-16
     - Shared PC-indexed predictor entries held one context tag. The other
       thread retrained an entry at the same index, the victim's lookup then
       missed, and its load bypassed an unresolved older store.
     - Isolation breach
     - Each context slot has its own partition of every predictor table, so
       training replaces only that context's entries.
     - Unit tests of the predictor (``adversary_retraining``,
       ``train_and_predict``, ``flush_and_context``) with the bound
       checkers that every table update and every store-set wait stays in
       the load's own partition, and the context-slot unit tests
       (``slot_reuse_and_flush``,
       ``flush_storm``), which check that a reused slot is flushed before
       it predicts. All pass. The top-level ``mdp_cross_context``,
       ``mdp_context_switch`` and ``mdp_context_flush`` pass on both
       builds.
   * - DR-17
     - A load launched on its predicted address while an older FENCE, AMO.aq
       or LR.aq of its thread waited for the CSB kept its stale value after a
       remote store snooped the line, because no older load was unread.
     - Ordering violation
     - Predicted launches obey the fence and atomic block. The ordering
       search counts the oldest incomplete fence, AMO or LR of the thread as
       an unread older load.
     - Every atomic and fence holds younger loads until it completes through
       the SQ's blocking vector, and the SQ exports the oldest incomplete
       fence, AMO or LR per thread (``sq_atomic_pending``,
       ``sq_atomic_rob``). The search part passes the unit test
       ``predicted_and_atomic_waits`` of ``dv/unit/lq_order``. A predicted
       launch is offered only while its entry is free of that block. The
       top-level ``lap_fence_block`` passes on both builds.
   * - DR-18
     - The LQ kept one forwarded-from age per load. A split load took its low
       word from a store younger than the resolving store and its high word
       from the cache, and was excluded from the violation although the high
       word overlapped. A committed source store held past a ROB-index wrap
       looked younger than the resolving store.
     - Data corruption
     - The executed-load record keeps the forward source per part. A source
       that is committed or in the CSB is recorded as older than every
       uncommitted operation, and an SQ source is aged in the record when it
       commits or is released, never compared by ROB index after that.
     - Top-level tests ``violation_split_forward``,
       ``violation_committed_source_wrap`` and ``violation_younger_source``,
       the unit test ``test_lq_viol`` (per-part exclusion) and the bound
       checker ``tky_lq_viol_sva`` in every top-level run. All pass, and
       ``violation_split_forward`` passes on both builds. The top-level
       ``violation_e3_young_source`` resolves a store while a load forwarded
       in full from a younger store is in E3, and checks that only the
       younger load that read the store's bytes is named. It passes on both
       builds.
   * - DR-19
     - Thread 0 spun in an LR/SC loop while thread 1 missed to the same set.
       Thread 1's fills chose the reserved line as the PLRU victim, the
       eviction cleared the reservation, and every SC failed.
     - Livelock across threads
     - The locked way of an LR window is excluded from victim choice like a
       fill-reserved way. A snoop waiting on the lock cannot hold off the SC,
       and no lock is renewed while a snoop to its line waits.
     - Memory-side tests ``dr19_lr_sc_against_same_set_misses`` (40 LR/SC
       pairs against a same-set miss stream and snoops, every SC must
       succeed), ``lr_sc_with_intervening_snoop`` and
       ``lock_holds_snoop_within_bound``, the ``tky_amo_sva`` checker, and
       the Rumur pipeline model ``dv/rumur/tky_ctrl_pipe.m``. All pass. The top-level
       ``lrsc_loop_vs_miss_stream`` passes on the default build, where 56
       of 60 SCs succeeded at the first try and 4 at the second.
   * - DR-20
     - A store set held a load, its true alias S_a with a late address, and
       S_b that joined once. The last-store table named S_b only, so the
       load waited for S_b and violated against S_a every iteration, and the
       store-set table was never cleared.
     - Target missed (2 replays per 1,000 loads)
     - SQ entries carry their store set, and a load waits for every older
       store of its set in its thread that has no address yet. Both tables
       are cleared on the clear interval.
     - Unit tests ``every_store_of_the_set`` (a load waits for the older
       store of its set after the younger one resolved) and
       ``clear_meets_training`` (tables compared with the model in every
       cycle across clears), and the top-level ``mdp_two_stores_one_set``
       and ``mdp_clear_with_update``. All pass on both builds. The
       top-level ``alias_traces`` stays within 2 replays per 1,000 loads but
       misses the early-issue target, see the README.
   * - DR-21
     - An older load launched on a wrong predicted address counted as having
       read data. A snoop to the younger load's line kept the younger load,
       the older one mismatched, re-ran and read the newer value.
     - Ordering violation
     - A load launched on a predicted address counts as unread for the
       ordering search until its address has matched.
     - The search part passes the unit test ``predicted_and_atomic_waits``
       of ``dv/unit/lq_order``. The launch side
       drives ``pred_unread_vec`` into the search. The top-level
       ``lap_snoop_wrong_address`` trains the older load's PC, launches it on
       a wrong address and snoops the line once the younger load has its
       data. It fails when no round reaches that case, and passes.
   * - DR-22
     - A load launched on a predicted address read stale data while the older
       load that produced its address missed on another line. A drain of the
       other thread found it, but under the same-line rule nothing older
       counted, so it was kept, matched later and broke address-dependency
       order.
     - Ordering violation
     - A found launch that has not matched is discarded whatever is older,
       and runs again at issue, with an address-mispredict replay if its
       data was sent.
     - ``tky_lq_order`` registers the found launches as ``discard_vec``,
       checked against its model by the unit test ``discarded_launches`` of
       ``dv/unit/lq_order`` and by ``tky_lq_order_sva``. ``tky_lq_pred``
       never completes a discarded launch, checked by ``discarded_launches``
       of ``dv/unit/lq_pred``. The top-level pointer tests
       ``lap_pointer_mp_drain`` (default build), ``lap_pointer_mp_snoop``
       and ``lap_pointer_mp_eviction`` (both builds) check every outcome
       against RVWMO with the address dependency, and pass.
   * - DR-23
     - Unit constraints gave 40% input and 40% output delay, so each side of
       a boundary could use 60% of the cycle. The SQ's forward select and the
       load pipe's coverage check each closed alone at 1.5 ns, and the joined
       path needed 3.0 ns plus wire.
     - Timing failure found only at the end
     - Every unit port gets 60% of the cycle as input or output delay, so
       the two sides of a boundary keep 40% each and the wire 20%. A
       flop-bounded port may trade with its partner, listed in
       ``syn/port_budgets.csv``. No combinational path crosses two unit
       boundaries.
     - ``syn/constraints.sdc`` applies the rule to every unit and checks
       each trade row. ``make pnr`` has routed ``tky_ctx`` and ``tky_rpl``
       with no DRC violation and no negative slack at the WC and BC
       corners, and both have changed since their layout. The port
       paths that still miss their budgets in ``make synth`` are listed in
       the implementation guide (section Unit port budgets), and the whole
       block's last timing in the README's known issues.
   * - DR-24
     - A loop load dispatched in two successive cycles read the speculative
       next address from a 1R1W RAM while the first instance wrote it back,
       so the second launched on the first one's address and every
       iteration replayed.
     - Performance (replay storm)
     - Each entry keeps its in-flight count in flops with a same-cycle step
       for two dispatches of one PC. Only training writes the RAM, through a
       write buffer that lookups bypass. A thread gets no address
       prediction until the count repair after a flush is done.
     - Unit tests ``test_same_pc_pairs_and_flush``,
       ``test_random_against_model`` and ``test_deep_loops_against_model``
       of ``dv/unit/lap`` (two same-PC dispatches per cycle, back to back
       and across flushes, both bypass paths required), the
       ``tky_lap_sva`` count check, and the top-level ``lap_flush_repair``
       and ``lap_dependent_loop``. All pass.
   * - DR-25
     - The plan's parameter list still gave 256-entry store-set and alias
       tables and a 64-entry load-address predictor, a quarter of the
       prediction section's minimum.
     - Target at risk
     - The tables hold 1,024 store-set entries, 1,024 alias entries and a
       256-entry load-address predictor, with 32 store sets per context
       slot.
     - ``dv/top/test_table_sizes.py`` checks the sizes stated in the
       interface guide against the definitions file and the per-slot
       minimum. The aliasing-trace measurement ``alias_traces`` runs on
       both builds, and the README gives its figures. Violations in
       ``violation_e3_young_source`` train entries that the old table size
       did not have.
   * - DR-26
     - A load aliased a slow store once in every 20 instances. After each
       violation its wait confidence fell below the threshold within a few
       held instances, so the next aliasing instance violated again. That
       gave 2.5 replays per 1,000 loads from this load alone, and its alias
       bit was never read because its store-set entry was valid.
     - Target missed (2 replays per 1,000 loads)
     - A load entry that violates again within one clear interval sets its
       sticky alias bit. A load whose alias bit is set waits at its recorded
       distance, whatever its confidence, until the clear.
     - Top-level test ``mdp_rare_alias``, a loop whose load reads the word
       of a late store in one iteration of twenty, and the aliasing-trace
       measurement ``alias_traces``. ``mdp_rare_alias`` passes on both
       builds (violations in iterations 19 and 59 on the default build, as
       the predictor model gives).
   * - DR-27
     - Just after a clear, ``a[i] = a[i-2] + c`` violated with neither PC in
       a set, so the first violation had no store distance to record. The
       shortest distance would hold the load behind its whole set for the
       interval, and a long one would let later instances violate.
     - Target missed (85% early issue)
     - A violation marks the distance unknown and the load waits for its
       whole set. The first held instance that forwards from, or partly
       overlaps, an awaited store of its set records that store's distance.
     - Top-level test ``mdp_distance_change``, a copy loop whose aliasing
       distance changes between calls, with at most one violation per call.
       It is an expected failure on both builds. The RTL keeps the rule of
       the predictor model with a one-bit epoch per entry and matches the
       model cycle by cycle in ``dv/unit/mdp``. In this test the first
       call's burst makes the load sticky, and the second call (distance 4)
       violates where the model's timing issues its loads late enough not
       to. That violation is fresh, so the distance freezes and the later
       calls wait for the whole set.
   * - DR-28
     - Loads A and B shared an alias entry. A violated and followed its set
       from then on, while B never aliased but read A's alias bit and waited
       for every older store until the clear.
     - Target missed (85% early issue)
     - Alias entries carry PC tags like store-set entries, and a PC that
       finds another PC's tag reads the entry as empty.
     - Unit test ``alias_tag_two_pcs`` of ``dv/unit/mdp`` (two load PCs of
       one index), which passes, and the aliasing-trace measurement
       ``alias_traces``.
   * - DR-29
     - With the confidence in a 1R1W macro, a held load lowered the value it
       had read at dispatch and overwrote a raise that an older instance's
       violation wrote in between, so the next instance waited for nothing
       and violated. Two lowerings and a merge in one cycle also needed four
       writes on one port.
     - Target missed (2 replays per 1,000 loads)
     - The distance and the confidence are kept in flops beside the valid
       and alias bits, and a raise wins over a lowering of the same entry in
       the same cycle.
     - Unit test ``raise_and_lower_one_cycle`` of ``dv/unit/mdp``, which
       passes.
   * - DR-30
     - A merge wrote the load's and the store's entries through one write
       port over two cycles. A clear between the two writes left the load
       with its alias bit and no set entry, so it waited for every older
       store for the whole next interval and was never trained again.
     - Corner case with no single outcome (predictor clear coinciding with a
       violation update)
     - The clear waits while a merge is half written, so a merge survives or
       is dropped whole.
     - Top-level test ``mdp_clear_in_merge``, a predictor clear in every
       cycle from 10 before to 13 after a violation request, which passes on
       both builds.
