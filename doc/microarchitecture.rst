Tokay-LSU microarchitecture
===========================

Tokay-LSU is built from two halves that meet at the L1 arrays. The core side
takes dispatches, addresses and data from the core, holds them in the load
queue (LQ) and store queue (SQ), and runs two load pipes and one store pipe.
The memory side holds the L1 tags, data and state, and a cache control pipe
that serializes every change to them: fills, evictions, snoops and store
drains. Miss status holding registers (MSHRs), a write-back buffer (WBB) and
the L2 interface sit behind the control pipe.

.. code-block:: text

   dispatch --> tky_alloc --> tky_lq / tky_sq
   dispatch --> tky_mdp (slots from tky_ctx) --> wait masks --> tky_lq
   load issue x2 --> tky_agu x2 --> tky_pipe_arb --> tky_ld_pipe 0 --+--> load results
                       LQ replays -----------------> tky_ld_pipe 1 --+
                                                        |  E1 reads
                        tky_dtlb (3 ports)   tky_l1_tag x3, tky_l1_data x8, tky_l1_state
   store addr --> tky_st_pipe --> tky_sq --commit--> tky_csb --drain--> tky_l1_ctrl
   store data ------------------> tky_sq                               |
   tky_tlb_miss <--> walker                       tky_mshr, tky_wbb, tky_l2_if <--> L2
   APB --> tky_csr

Units
-----

==================  =========================================================
Module              Contents
==================  =========================================================
``tky_alloc``       LQ and SQ free pools, per-thread occupancy, floors and
                    caps, dispatch credits, MSHR credits, store-commit ready,
                    reclaim requests
``tky_lq_reclaim``  Reclaim search over the LQ entries
``tky_sq_reclaim``  Reclaim search over the uncommitted SQ entries
``tky_agu``         64-bit address add and the next word's address of an
                    issue port (two instances in ``tky_pipe_arb``)
``tky_pipe_arb``    Fills the two load pipes from the issue ports and LQ
                    replays, bank conflicts, control-pipe blocking
``tky_ld_pipe``     Load pipe E0 to E3 (two instances)
``tky_lq``          Load queue: parking, wake, replay pick, flush, commit,
                    issue rule (instances only)
``tky_lq_entry``    LQ entry states, parking, wake, flush and commit
``tky_lq_wait``     Older-store masks of the LQ entries, E1 issue rule
``tky_lq_pick``     LQ age matrix and replay pick
``tky_lq_addr``     Issued addresses of the LQ entries, replay offer fields
``tky_lq_exec``     Executed-load record for the violation search, two
                    instances of ``tky_lq_exec_half``
``tky_lq_viol``     Violation search on every resolving store address
``tky_rpl``         Replay request per thread
``tky_lap``         Load-address predictor: stride table, per-load
                    records, in-flight counts, training, recount
``tky_lap_table``   Training fields of the load-address predictor in
                    RAMs, write buffer and bypass
``tky_lq_pred``     Launches on predicted addresses and their verification
``tky_dtlb``        48-entry fully associative DTLB, three lookup ports
``tky_dtlb_table``  DTLB entries, install victim, overlap and SFENCE.VMA
                    invalidation
``tky_dtlb_port``   Tag compare, entry select and permission check of one
                    DTLB lookup port (three instances)
``tky_tlb_miss``    Two outstanding walks, merging, SFENCE.VMA cancel
``tky_st_pipe``     Store pipe S0 to S3
``tky_sq``          Store queue: forwarding search, completion, commit,
                    copy into the CSB (see `Store queue unit structure`_)
``tky_csb``         Committed store buffer: coalescing, in-order drain
``tky_csb_thread``  Entries, coalescing and drain of one thread (two
                    instances)
``tky_csb_merge``   Select of the CSB candidate of the load's thread, placed
                    in each ``tky_ld_pipe``
``tky_l1_cache``    The L1 arrays with the memory-side units below
``tky_l1_tag``      Three tag copies
``tky_l1_data``     Eight data banks
``tky_l1_state``    MESI and PLRU flops
``tky_l1_ctrl``     Cache control pipe C0 to C3
``tky_mshr``        MSHRs, victim reservation, fill wake
``tky_wbb``         Write-back buffer
``tky_l2_if``       L2 channels, beat assembly, grant acks
``tky_amo``         Atomic of each thread, its control-pipe passes,
                    reservations and the line lock
``tky_lq_order``    Load-load ordering search on snoops, evictions and the
                    other thread's writes
``tky_csr``         Registers, sticky errors, counters
``tky_ctx``         Context slots per thread, partition flush queue
``tky_mdp``         Dependence predictor, instances and wires only
``tky_mdp_lookup``  Lookup pipeline, clear timer, event pulses
``tky_mdp_table``   Store-set and alias RAM fields, read ports, training
                    merge and write buffer
``tky_mdp_bits``    Valid and alias bits, epochs and violation counts of
                    every table entry
``tky_mdp_conf``    Store distance and wait confidence of every table
                    entry
``tky_mdp_sq``      Store-set tags and sequence numbers of SQ entries,
                    wait masks
``tky_mdp_train``   Per-entry PC indices, the training read and the
                    learning from the load pipes
``tky_ram_1r1w``    RAM wrapper with a behavioural model and the ASAP7
                    macro mapping
==================  =========================================================

The sections below name the children of the units that are split for
layout.

Allocator and load queue
------------------------

``tky_alloc`` keeps a free mask for the LQ pool and one for the SQ pool, with
the owner of every entry. Each cycle it offers two LQ indices and one SQ
index from registers, so the dispatch ports see them at once, and publishes
registered per-thread credits. When a single LQ entry is free, both load
slots show its index and the credits allow one load, so either slot alone
can take it. A released entry is offered again two cycles after its
release. A thread takes an entry only while it is below its cap
and the pool keeps enough free entries for the other thread to reach its
floor. The same rule gives the MSHR credit that ``tky_mshr`` spends.

Because the credits are registered, the credits for the next cycle are
computed before the dispatches of the current cycle are known. Each thread's
count is therefore raised by its full current credit, and the other thread's
count only by what the dispatch slots leave over. Raising both counts by their
full credits would hide a floor deficit of the other thread, which is why the
pools bound the two counts separately for each thread.

An MSHR count is raised only by what its thread's requests of the current
cycle can take, the smaller of the credit and the thread's miss requests at
the MSHR (``mshr_req_count``, registered in ``tky_mshr``). A thread that
sends no miss therefore sees the same credit in every cycle. The MSHR
credits never sum to more than the free MSHRs. When both threads have room
for the last free MSHRs, the priority goes to a thread whose requests
exceeded its credit. It stays there until that thread takes an MSHR, or for
32 cycles, which is longer than a woken load needs to reach E3 again.

A miss refused for the credit parks with cause MSHR_FULL. The park is woken
by ``mshr_free_any`` and by its thread's ``mshr_credit_wake``, which the
allocator raises in the first cycle of a nonzero credit after a cycle
without one or after a refusal, so a floor or cap write that gives a credit
also wakes the park.

Each pool also registers, per thread, the shortfall it would have to give
back: the other thread's deficit below its floor minus the free entries,
when that is positive. ``tky_lq_reclaim`` and ``tky_sq_reclaim`` read each
entry's thread and ROB index from the queues (``lq_tid_vec``,
``lq_rob_vec``, ``sq_tid_vec`` and ``sq_rob_vec``), which register them at
dispatch. They keep only a valid bit per entry, each SQ entry's commit and
op kind, and the youngest ROB index dispatched per thread. Because the
search reads only entries that were valid before the current cycle, the
queue vectors are always written by the time the search reads them.
``tky_alloc_sva`` checks in every simulation that contains the allocator
that the queue vectors of every live entry match its dispatch. The count of
plain stores committed per thread (``store_cmt_count``) takes the thread
from the SQ pool's owner instead, so that the path from the committed
entry to the event counters crosses one unit boundary only.

For the thread with a shortfall, ``tky_alloc_reclaim`` counts its entries
within a distance of that youngest index and finds the smallest distance
that covers the shortfall by a binary search over the seven distance bits,
one bit every two cycles (mark, then count with an adder tree). The first
step counts every entry, so the request never asks for more than the thread
holds. A last cycle checks that the entry at the found distance is still
live and that the thread has dispatched nothing since the search started,
because a flush would also take the new entries. The request then names the
entry's ROB index, and otherwise the search runs again. The request reaches
``m_rpl_valid`` two registers after the check, so the candidate keeps the
entry it names and is withdrawn in the cycle it is offered if that entry
commits or leaves in that cycle, and the replay port drops it when the flush
of that cycle removes it. A request therefore names only an entry that is
uncommitted and live when it becomes visible. ``tky_alloc`` offers
the older of the LQ and SQ requests of a thread to the replay port. A flush
of the thread holds off the next search for six cycles, until the pool
counts have caught up, so one shortfall is not reclaimed twice.

``tky_lq`` holds, per entry, the thread, ROB index, size, sign, VA, state,
park cause and wait index, a stored fault and the older-store mask. The mask
is taken at dispatch from the SQ's valid entries of the thread, and a bit
clears when that store's address becomes known or its entry is released, or
when the dependence prediction drops it (see `Speculative disambiguation`_).
A load may enter a pipe when its mask and the SQ's blocking vector have no
bit in common. An age matrix orders the entries. The replay pick offers two
ready entries per cycle, oldest first within a thread, and the threads
alternate priority. A park that arrives in the cycle of its wake event, or
up to three cycles after it, is woken at once, so no wake is lost. A flush
compares every entry's ROB index with the flush index in one cycle.
A park on a walk is the exception. It takes only the walk answers of E3 and
later, because the slot holds the load's own walk only from the cycle that
the miss is accepted, and an earlier answer of the slot belongs to the walk
it held before.

You may issue a load in its dispatch cycle. Its issue record writes the VA
into the entry that the dispatch allocates in the same cycle, whatever the
entry's state, and the E1 check in the next cycle finds the entry waiting
with the mask taken at dispatch.

Load queue parts
~~~~~~~~~~~~~~~~

``tky_lq`` and ``tky_lq_exec`` are too large to be laid out as one unit, so
each holds only instances of its parts and the wires between them. Their
ports are unchanged. The parts are laid out one by one.

====================  ======================================================
Part                  Contents
====================  ======================================================
``tky_lq_entry``      State, thread, ROB index, size, sign, park cause, wait
                      index and fault of every entry, the wake event
                      history, flush and commit release with the
                      ``lq_freed`` register, the registered issue record
                      and writeback, and the size, sign and fault of each
                      replay offer
``tky_lq_wait``       Older-store mask of every entry with ``blocked_vec`` and
                      ``fenced_vec``, and ``look_blocked`` from its own copy of
                      the issue record
``tky_lq_pick``       Age matrix (``older_vec``), replay pick, two candidate
                      registers and the offer registers with the index,
                      thread and ROB index of each offer
``tky_lq_addr``       Issued VA and high-part flag of every entry, the
                      ``trn_va`` register, and the VA and fault address of
                      each replay offer
``tky_lq_exec_half``  Executed-load record of one half of the entries (two
                      instances, entries 0 to ``LQ_DEPTH/2 - 1`` and the rest)
====================  ======================================================

Every signal that leaves one part for another is driven from a flop, or ends
in a flop of the receiving part, so no path between registers crosses two
part boundaries. The other ports of ``tky_lq`` go straight to the parts
that use them.

``tid_vec`` and ``rob_vec`` cross whole, because the pick reads every entry
of them (the thread split of the pool and the age test of the offers).
``ready_vec`` has flops of its own, set from the next entry state, and
``free_vec`` is decoded from the state flops. Fields of one
entry cross only as an index (``cand_lq_idx``), and the part that holds the
array registers the entry it reads. The pick splits a replay into two steps:

1. Each cycle the pick takes up to two candidates from the ready entries
   that are neither offered nor candidates already, oldest first per thread
   with the two threads taking turns, as the offers were taken before. The
   candidate registers hold the index, thread and ROB index. A candidate
   that is not used stays a candidate.
2. In the next cycle a free offer slot is loaded from candidate 0, and the
   second free slot from candidate 1. ``tky_lq_entry`` and ``tky_lq_addr``
   read the fields of the candidate at ``cand_lq_idx`` and register them into
   their own offer registers in the same cycle as the pick loads the index.

All three parts load a slot under one rule: a slot keeps its offer while
``offer_hold`` is set and ``rpl_take`` is clear. The pick sets
``offer_hold`` for a valid offer, and clears it one cycle after it finds an
older entry of the offer's thread ready or a candidate, so that offer gives
way. The arbiter's take is therefore the only input of the cycle that
decides the load, and it crosses one boundary into each part.

An entry that becomes ready in cycle ``t`` is offered in ``t + 2`` at the
earliest, one cycle later than when the offer was filled straight from the
pick. The arbiter still sees offers in ROB age order within a thread, apart
from a short window: a younger entry can stand on offer for a few cycles
while an older one of its thread is still a candidate. The unit testbench
(``dv/unit/lq``) fails when such a pass lasts 8 cycles.

The pick leaves flushed entries in its pool to keep the flush off the pick
path. A candidate is dropped in the cycle after its pick when the flush of
either cycle removes it, and an offer kept over a flush is marked invalid
for the next cycle. ``rpl_valid`` comes straight from the offer register, so
an offer that the flush of the current cycle removes can still be shown.
The arbiter drops it, as it drops every candidate that the flush of its
cycle removes.

``tky_lq_addr`` keeps its own high-part flag per entry, written by every
parking writeback, because the fault address of an offer (``rpl_prefault_va``)
is formed from the VA before the offer register. The flag is read only with
a fault, and only a parking writeback of the same load sets a fault.
``tky_lq_wait`` clears the mask of an entry in the cycle after its release,
when ``tky_lq_entry`` shows it free. ``blocked_vec`` of a free entry can stay
set for that one cycle. Nothing reads it for a free entry, and allocation
loads a new mask.

Release and training outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry is freed in the cycle of its commit or flush, and the units outside
the LQ learn of it one cycle later, from a register. The VA of a committed
load appears on ``trn_va`` in that same later cycle. Both outputs come
straight from flops, so no path from the commit and flush ports leaves the
LQ.

============  ======  ==================  ===================================
Signal        Bits    From                Meaning
============  ======  ==================  ===================================
``lq_freed``  64      ``tky_lq_entry``    Bit i is high for one cycle in the
                                          cycle after entry i was committed
                                          or removed by a flush. The entry is
                                          free in that cycle.
``trn_va``    2 x 64  ``tky_lq_addr``     VA of the load committed on port k
                                          in the cycle before
============  ======  ==================  ===================================

``lq_freed`` goes to ``tky_alloc``, ``tky_lq_pred``, ``tky_mdp``,
``tky_lq_exec``, ``tky_lq_viol`` and ``tky_lq_order``, and ``trn_va`` to
``tky_lap``. In the ``lq_freed`` cycle a reader must not offer, report,
replay or train for the entry, because the load is gone, and an allocation
of the entry in that same cycle wins over ``lq_freed``. The allocator and
the launch units handle the extra cycle as follows:

* ``tky_alloc`` returns the entry to its pool and to its thread's count
  straight from ``lq_freed``, which already leaves a flop, so the LQ pool
  has no release register of its own (``REGISTER_RELEASE`` of
  ``tky_alloc_pool`` is 0). An entry committed or flushed in cycle t can
  be dispatched again in cycle t + 3 at the earliest, two cycles after its
  ``lq_freed`` cycle.
* The reclaim search of ``tky_alloc`` leaves out the loads that commit in
  the cycle of its check, which it reads from ``s_ldcmt_valid`` and
  ``s_ldcmt_lq_idx``, because ``lq_freed`` shows them a cycle later.
* ``tky_lq_pred_launch`` ends the launch state of every entry that the flush
  of its cycle removes, from the flush ports and its own thread and ROB
  index of each entry. Otherwise the entry would still be armed in the
  ``lq_freed`` cycle, when the arbiter no longer drops its offer. A load that
  commits has no launch state left, so the commit ports are not needed.
  ``tky_lq_pred_launch`` and ``tky_lq_pred_addr`` also take no prediction
  for an entry in its ``lq_freed`` cycle.
* ``tky_lq_pred_verify`` drops a resolve pick whose entry ``lq_freed`` shows
  or the flush of its own cycle removes, so no completion, replay candidate
  or re-run is reported for a removed load. A load that waits for its
  verification cannot commit, so the commit ports are not needed there.

``tky_lq_entry`` moves an entry from READY to FLIGHT when the arbiter's
``rpl_take`` meets the registered one-hot offer of that entry. The arbiter
takes only valid offers (``dv/sva/tky_lq_pick_sva.sv`` checks this, and that
every valid offer names a single ready entry with matching fields).

Speculative disambiguation
--------------------------

A load enters a pipe without waiting for older store addresses, and every
store address that resolves later checks the loads that have already read
data. Four modules do the work. ``tky_lq`` applies the issue rule,
``tky_lq_exec`` keeps what each load read, ``tky_lq_viol`` searches on every
resolving store, and ``tky_rpl`` holds the replay request per thread.

Issue rule
~~~~~~~~~~

At dispatch an LQ entry takes the mask of the older SQ entries of its thread
that still block it (an unknown address, or an incomplete fence or atomic).
The dependence prediction (``mdp_ld_valid``, ``mdp_ld_lq_idx``,
``mdp_ld_wait_mask``) arrives at most two cycles later and is ANDed into the
mask, except for the bits of fences and atomics (``sq_order_vec``), which
keep blocking. Until it arrives the entry waits for every older store
address. The entry may issue while its mask is empty, and ``blocked_vec``
exports the mask test for the predicted launch.

The issue ports carry the thread, ROB index, size and sign of the load, so
the arbiter and E0 never read the LQ entry. The LQ registers each issue
record and applies it in E1 (``rec_*_reg``). There it reads ``blocked_reg``
and the launch state of ``tky_lq_pred`` (``look_verify``, read through the
registered index ``look_lq_idx``) of the recorded entry. A blocked entry
parks with cause FENCE when a fence or atomic is among its mask bits
(``fenced_reg``) and with cause STORES otherwise. Both wake when the mask
empties. An entry whose launch is in flight or sent moves to VERIFY. ``look_blocked`` and ``look_verify`` also go to the pipes,
which cancel such a load in E3 and write nothing back for it.

The prediction comes from ``tky_mdp``, two cycles after the dispatch.

Executed-load record
~~~~~~~~~~~~~~~~~~~~

``tky_lq_exec`` holds, per LQ entry:

======================  ==========================================================
Field                   Contents
======================  ==========================================================
``exec_vec``            The load has read data from the cache or a forward
``exec_pa0/1``          Physical word address of each part (PA bits 55:3)
``exec_mask0/1``        Byte mask of each part
``exec_split``          The load has a high part
``exec_fwd0/1``         The part was forwarded from an SQ store not yet committed
``exec_fwd_rob0/1``     ROB index of that store
======================  ==========================================================

The record is written at the end of E3 from the writeback of a load that
completes without a fault. Pipe 0 brings the high part of a split load
through the peer hand-over. A part forwarded from the CSB, or from an SQ
store that has committed or commits in the write cycle, is recorded as not
forwarded, which makes its source older than every uncommitted operation.
Later, when the source SQ entry commits or is released, the part's
``exec_fwd`` bit is cleared. A committed source therefore never compares by
ROB index, however many younger operations commit while it waits.

The record of an entry is cleared in the cycle after its commit or flush,
when ``lq_freed`` shows the release. In the release cycle itself the record
still holds the load, and a writeback in that cycle may still set it. Every
reader therefore masks the entry with ``lq_freed`` in the next cycle, as the
violation and ordering searches below describe.

The record leaves ``tky_lq_exec`` whole, because the violation search and
the ordering search compare every entry. ``sq_rob_vec`` is read only at the
forward index of each writeback, but it crosses whole because the SQ holds
that array.

Violation search
~~~~~~~~~~~~~~~~

Every store address that leaves S2 without a fault or DTLB miss
(``srch_valid``) is searched. This covers a store that resolves after a walk,
and both words of a store that crosses a word boundary. A load is a violator
when it is of the store's thread, younger than the store, and one of its
parts overlaps one of the store's words in at least one byte, unless that
part was forwarded from an uncommitted store younger than the resolving one.

=====  ======================================================================
Stage  Work
=====  ======================================================================
S2     Compare the store with every record entry and with the loads in E3
       (stage exports ``stg_e3_*``), and with the loads in E2 for a retry.
       Keep only the hits that are in the record of the next cycle and
       that the flush of this cycle leaves
S3     Pick the oldest violator with a copy of the LQ age matrix, drive
       ``viol_cand_*`` and ``train_*``
=====  ======================================================================

Within a thread the LQ allocates in program order, so the age matrix picks
the violator nearest to the store by ROB distance without an 8-bit compare
per pair of entries.

``tky_lq_viol`` registers its own copy of the age matrix, one bit per pair
of entries (2,016 flops on the default build), and of ``rob_vec``, and the
S3 pick reads only these copies and its own S3 registers. The path from the
LQ's flops through the pick to ``tky_rpl`` would otherwise cross two unit
boundaries. The copy is one cycle old. A violator has been in the record or
in E3 by S2, so it was dispatched at least two cycles before S3, and its
row and ROB index in the copy are those of the LQ. The order of two
violators is therefore never stale.

The record of the next cycle is ``exec_vec`` with the writebacks of the S2
cycle set (``wb_valid`` with ``wb_exec``) and the entries that ``lq_freed``
shows in S2 cleared, which is exactly the record that ``tky_lq_exec`` shows
in S3. ``tky_lq_viol`` applies it to the S2 hits before they are
registered, so ``exec_vec`` ends in flops and does not reach
``viol_cand_rob`` through the pick. The request therefore reaches
``tky_rpl`` in S3, and the replay is not delayed.

A load released in the S2 cycle itself is still in the record in S3, and
``lq_freed`` shows it only then. A flush is the only such release that a
violator can meet, so ``tky_lq_viol`` compares the flush ROB index of the
store's thread (``s_flush_*``) with ``rob_vec`` in S2 and drops the hits
that the flush removes. Neither the request nor the training then names a
removed load. A violator cannot commit in S2 or S3, because it is younger
than the store, and the store completes two cycles after S2 at the
earliest and commits after that.

No load slips between the pipes and the record. A load whose E1 search ran
after the store's S2 cycle sees the store in the SQ, because the SQ entry
holds its address from the cycle after S2. Every other load that can have
read stale data is caught by exactly one of these rules:

#. A load that finished E3 before the S2 cycle is in the record.
#. A load in E3 in the S2 cycle is compared through the E3 stage export. The
   hit counts only if the load writes the record at the end of that cycle,
   so a load that parked in E3 is not named.
#. A load in E2 in the S2 cycle, or in E1 in the S2 cycle and therefore in E2
   one cycle later, is compared with the store of the same and of the
   previous cycle. The result is registered in ``tky_lq_viol`` and reaches
   the pipe in E3 (``e3_retry``). Its data is not sent yet, so it is parked
   in E3 with cause ``RETRY``, cancelled, and offered again from the LQ at
   once, without a replay request.

Replay port
~~~~~~~~~~~

``tky_rpl`` takes, per thread, the oldest candidate of each source
(``viol``, ``ldld``, ``addr``, ``recl``). The ``ldld`` candidate is formed
inside ``tky_rpl`` (``tky_rpl_ldld``) from the five registered picks of the
ordering search, the commit ports and ``lq_freed``, as that section
describes. Each cycle it drops the held request and every candidate that the
flush of that cycle removes, and keeps the oldest of what is left. A
candidate that the flush of the previous cycle removed is dropped as well,
because its source registered it before ``lq_freed`` could show that flush.
Every pair is compared in parallel, so the held request wins a tie, and
otherwise the lower cause. The result is registered and drives ``m_rpl_*``.
The module also exports ``rpl_evt``, with one pulse for every candidate that
becomes the request. The pulses are registered with the request.

A store's completion leaves the SQ from a register in the second cycle
after its address write at the earliest, and its violation candidate enters
``tky_rpl`` in S3, which is the cycle before. A replay request that a store
causes is therefore visible no later than the store's completion.

Translation
-----------

``tky_dtlb`` has 48 fully associative entries with the thread, ASID, global
bit, VPN, page size, PPN and PTE permission bits. Its three lookup ports
answer in the cycle of the lookup with exactly one of hit, miss or fault,
and the PPN already holds the VA bits of a superpage. A store to an entry
with D clear is a miss with write intent. An LR is looked up as a load, so it
needs R (or X with MXR) and never D. An install replaces any entry of
the same thread whose page overlaps, so a lookup never hits two entries.
Replacement takes the first invalid entry, else a round-robin pointer.

``tky_dtlb`` holds only instances and wires. ``tky_dtlb_table`` keeps the
entries and computes the install victim and the entries that an install
overlaps or an SFENCE.VMA names, and drives every entry field straight from
its register. Each of the three ``tky_dtlb_port`` instances compares the
tags, selects the matching entry and checks its permissions for one lookup
port. The entry vectors trade budget with the lookup ports (2,200 ps output
delay on the table, 800 ps input delay on the port). A lookup port has no
register, so its path from a pipe register back to a pipe register crosses
two unit boundaries, and three for a load, whose E1 registers sit in
``tky_pipe_arb``. Placing one ``tky_dtlb_port`` inside each load pipe would
bound a load's lookup by the E1 and E2 registers with one boundary. That
change is not made in this release.

``tky_tlb_miss`` registers the misses of the three ports and answers in the
next cycle with a walk slot or "full". A miss to a page that a walk of the
same thread already covers joins it, so a page has one walk at a time. A
miss without write intent (a load or LR) is answered "full" by a write-intent
walk of its page instead, because that walk's fault can be the walker's
refusal to set D. It translates again after a walk finishes. A write-intent
miss joins a walk without write intent, whose faults hold for every access,
and misses again on the replay if the installed entry has D clear. When a
walk returns, the entry is installed unless an SFENCE.VMA of that thread
arrived while it was in flight, and the walk-done broadcast carries any
fault to the waiting loads and stores. A miss holds its slot from the cycle
it is accepted until the slot's answer, so the first answer of that slot from
that cycle on is its own.

Registers
---------

``tky_csr`` decodes the APB address in the setup phase and registers the
response, so every access completes without a wait state. It holds the
partition floors and caps, the store-bypass-disable bits, the clear
interval, the sticky store error with its line address, the interrupt
enable and 64-bit event counters per thread. The event counts of a cycle,
three bits per event and thread, are registered before they are added, so
each counter has one 64-bit add per cycle. A low-word read latches the
counter's high word for the high-word read that follows.

Load pipes
----------

Two load pipes run the same four stages. ``tky_pipe_arb`` holds E0, the two
load AGUs and the E1 registers of both pipes, and each ``tky_ld_pipe`` holds
the E1 logic, E2, E3 and the result register. A load that enters a pipe never
stalls in it, so a load entering in cycle t is in E3 in cycle t+3 and gives
its result in t+4.

=====  ======================================================================
Stage  Work
=====  ======================================================================
E0     AGU add, pick of up to two loads, tag and data read addresses
E1     Wakeup, DTLB lookup, MESI sample, SQ compare on VA bits 19:3, CSB
       compare on VA bits 11:3
E2     Tag compare with the PPN, forward checks, miss, walk or hit report
E3     Way select, forward merge, align and extend, LQ writeback, cancel
=====  ======================================================================

The completion, miss and forward events of a load go to the counters from a
register in the cycle after E3, with the result. The flush of E3 then stays
inside the pipe and does not reach the counter adders in one cycle.
``LOAD_DONE`` adds the loads that complete on ``m_ldvf_*`` to these results.
``tky_lsu`` keeps a flag per LQ entry that the first miss of the load sets
and its dispatch clears, and ``LOAD_MISS`` counts only a miss of a load
without the flag, so a split load or a load that misses again after a
replay counts once. The flag is indexed by ``m_ldres_lq_idx``, whose
register is loaded in every cycle with the E3 load's index.

Arbitration
~~~~~~~~~~~

Each cycle the arbiter sees up to six candidates: the two issue ports, the
two replay slots and the two launch offers. A replay slot holds the LQ's
replay offer, or a replay that the arbiter took earlier and has not yet sent
down a pipe. Launches come after the other four and take only what issues
and replays leave. The candidates of the leading thread come first, each
thread in ROB age order. The lead alternates between the threads on every
cycle that grants a load. A thread that has had a ready load refused for 16
cycles in a row leads the next cycle, whatever the alternation says.

The first pick goes to pipe 0. A second pick goes to pipe 1 when it is not
split, the first is not split, and the two do not need one data bank in
different sets. An issue-port load that is not picked is recorded in the LQ
as parked, with one of these causes:

=========  ===================================================================
Cause      Condition
=========  ===================================================================
BANK       Its bank or set is held by the control pipe, or it lost a bank
           conflict to the first pick
ARB        No pipe was left for it
=========  ===================================================================

The E1 check of the LQ (see `Issue rule`_) overrides either cause, and parks
a picked load too, with FENCE or STORES while its mask blocks it and VERIFY
when the load's launch on a predicted address decides the outcome. A picked
load parked this way uses its pipe slot, wakes in E1 and cancels in E3.

Takes and holding registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbiter takes every replay offer that finds the holding register of its
port free, so ``rpl_take`` is the offer's valid ANDed with a flop and never
waits for the pick, the issue ports or the flush. A take still means that the
offer is taken at that clock edge, and the LQ needs nothing else.

A taken replay goes to E1 in the same cycle when it wins a pipe, so replay
latency is unchanged while a pipe is free. A replay that loses waits in the
holding register and competes in the next cycles as a candidate with its own
thread and age, in place of the LQ's next offer on that port.

A launch is not held. Its take cycle is its E0 cycle, because an issue that
arrives after the take must find the launch already in a pipe (see the
interface guide on issues against a launch). ``lch_take`` is therefore
granted by the pick of the same cycle, and a launch whose load you issue in
that cycle is withdrawn and not taken.

A flush removes a held replay inside the arbiter in the cycle it is
presented, as it removes an offer. The pick itself does not look at the
flush. A killed load can therefore win a pipe, which then stays empty for
that cycle, and its E1 valid stays low.

Read addresses
~~~~~~~~~~~~~~

The tag and data read addresses of an issue-port load, its bank and its
split come from a 12-bit add of the low bits of the base and the offset, and
those of its high part from a 12-bit add with 8 more, apart from the 64-bit
AGU add. The full VA reaches the LQ (``rec_va``) and the E1 registers from
the AGU.

The issue valids arrive last, so the arbiter forms the pick for each of the
four patterns of the two valids and selects the picks and the read addresses
with the valids at the end.

The control pipe announces its bank reads and set writes one cycle ahead,
and the arbiter registers both. A load is kept off a bank in the cycle the
control pipe reads it, and off a written set in the cycle of the write. A set
write names the data banks it holds. Fills, evictions and snoops hold all
eight. A drain holds only the banks its bytes fall in, because it changes no
tag and its MESI write only turns E into M, which a load may sample either
way. Loads to the other banks of the set go ahead. A RAM
read in the write cycle would return the old row while the MESI flops
sampled a cycle later already hold the new state. A load one cycle earlier
is safe, because it reads the row and samples MESI before the write, and a
drained CSB entry stays searchable through that load's E2.

Split loads
~~~~~~~~~~~

A load that crosses an aligned 8-byte boundary takes both pipes in one
cycle. Its low part runs in pipe 0 and its high part, at the next word
address, in pipe 1. Each part is translated and looked up on its own. In E3
pipe 1 hands its part's word and outcome to pipe 0, which merges them. Only
pipe 0 wakes, writes back and reports. The merged outcome is chosen in this
order:

#. a fault of the low part, with the load's address,
#. a park of the low part,
#. a fault of the high part, with the address of the high part's first byte,
#. a park of the high part,
#. the merged data.

Pipe 1 hands over its park flag from a register, without the violation
retry of its part. Pipe 0 reads that retry (``viol_retry[1]``) from the
violation search itself, so the cancel of a split load depends only on
registers of both pipes and of the search.

Outcomes
~~~~~~~~

Each part is classified in E2 from the DTLB answer, the SQ and CSB
candidates and the tag compare. The pipe compares each candidate's PPN with
its own beside the tag compare. The SQ candidate wins over the CSB one, and
either wins over the cache.

=================================  ==========================================
Case                               Outcome
=================================  ==========================================
Fault carried by the replay        Fault, no lookup
DTLB fault                         Fault with the part's address
DTLB miss                          Walk request; park TLB, or WALK_FULL
SQ candidate covers, data present  Data from the store
SQ candidate, data missing         Park FWD_DATA on the SQ entry
SQ candidate covers part only      Park PARTIAL on the SQ entry
SQ store of another VA page whose  Park ALIAS on that SQ entry
low PPN bits equal the load's
SQ candidate, other page           Park ALIAS on the SQ entry
CSB candidate covers               Data from the CSB entry
CSB candidate, partial or alias    Park CSB on the entry
Tag hit in a valid way             Data from the way, PLRU touched in E3
Otherwise                          Miss request; park MISS (allocate or
                                   join), ARB (retry) or MSHR_FULL
=================================  ==========================================

A load that would give data parks with cause RETRY instead when the
violation search flagged it in E2 (see `Speculative disambiguation`_). Each
pipe exports its E2 and E3 loads once their physical address is known
(``stg_e2_*``, ``stg_e3_*``), and its writeback carries the word address,
mask and forward source of each part.

A wakeup in E1 is followed by a cancel in E3 when the load parks, and by a
result in the next cycle otherwise. A flush kills a load in any stage. The
stage registers, the result register and the event registers take the flush
in the cycle it is presented, so a killed load sends no result and counts no
event. Every other output of the pipe (the DTLB lookup, the forward search,
the E2 requests, the stage exports, the writeback, the PLRU touch, the
wakeup and the cancel) is driven without the flush of its own cycle, because
the flush input would otherwise cross the pipe into a second unit in one
cycle. A load killed in E2 or E3 can therefore still send its E2 request or
write back in that cycle. The LQ releases the killed entry in the same
cycle, and its release wins over the writeback. A miss request of a load
killed in its E2 cycle is withdrawn with ``miss_kill`` in the next cycle. A
miss request of a load killed in E3 stays, and its fill serves no load, as
after a flush of a parked load.

Boundaries and timing
~~~~~~~~~~~~~~~~~~~~~

Every signal that crosses the boundary of ``tky_pipe_arb`` towards the pipes
and the LQ leaves a flop, except the read addresses, ``lch_take`` and the
issue record (``rec_*``). From pipe 1 to pipe 0 the peer hand-over leaves
the E3 registers, except its park cause, wait index and word.

Four groups of port paths still miss their budgets. The issue record (``rec_*``) is formed
from the issue ports and the flush in the same cycle, so it closes only with
a register at one end, which moves the LQ's use of it by a cycle. A launch
must enter E0 in the cycle of its take, so ``lch_take`` waits for the pick
of that cycle, and the late launch offers also reach the read addresses
through the pick. The base and offset reach ``rd_set`` through the 12-bit
add, the control pipe's bank and set check, the bank conflict check and the
pick. Taking the issue loads' bank checks off that path leaves pipe 1 empty
whenever a picked issue load conflicts. A build that did so launched no load
in ``lap_stride_steady``, so it is not done. In ``tky_ld_pipe`` the
MSHR and walk responses reach the park cause and wait index of the writeback
(``wb_cause``, ``wb_wait``, ``peer_out_cause``, ``peer_out_wait``), the SQ
and CSB candidates reach the E2 hit and miss reports, and ``ctx_asid``
reaches ``walk_req_asid`` in the same cycle.

Load-address prediction
-----------------------

``tky_lap`` holds the stride table and one record per LQ index, and
``tky_lq_pred`` runs the launches. The rules they follow, and every case
where your issue meets a launch, are given in the interface guide, section
Loads launched on a predicted address.

Predictor
~~~~~~~~~

``tky_lap`` keeps in flops only the state that dispatch, verification or a
flush writes: the valid bit, state, synced bit and in-flight count of each of
the 256 entries, and one record per LQ index. The fields that only training
writes (tag, ``last``, stride, and three times the stride) form a 110-bit row
in ``tky_lap_table``, which holds them in ``tky_ram_1r1w`` instances.

The table has four read ports (two dispatch slots, two training slots) and
two write ports (two training slots). Each write port has its own set of
copies, one copy per read port, so eight 256 x 110 RAMs are placed, and a
256-bit table of flops names the set that holds the newest copy of each row.
A training result is registered in the write buffer and written in the next
cycle, and the buffer keeps it for one more cycle after the write. A read
takes its row from the buffer when the row is there, newest first, because a
RAM read returns the old row in the cycle of a write to it. A read in the
cycle after a training therefore sees the trained row. When both trainings of
a cycle name one entry, only the younger is written.

=============  ==============================================================
Stage          Work
=============  ==============================================================
Dispatch (d)   Entry and tag from thread, context slot and PC, table read,
               record write, same-PC check of the two slots
Lookup (d+1)   Tag compare, ``count`` read from flops, ``last + stride x
               (count + 1)`` (one more stride for slot 1 of a same-PC
               pair), count update, prediction registered for the LQ
Commit         Record entry selects the training read, issued address captured
Training       ``A = last + stride`` check, state and stride update, count
               decrement or clear, write-buffer load, uncounting of the
               entry's records
Recount        Two records per cycle after a flush, each adding one to its
               entry's ``count``
=============  ==============================================================

The product ``stride x (count + 1)`` is formed from two-bit digits of the
multiplier, each selecting 0, 1, 2 or 3 strides, so the lookup adds four
shifted multiples and the low 24 bits of ``last``, then steps the high 40
bits by the carry and the sign. Training writes three times the stride into
the row, so no multiple needs an adder in the lookup.

A flush sets the counts of the thread to 0 and marks its surviving counted
records for a recount, and the thread predicts nothing until the last of them
is counted. No search runs over the table, and the recount takes at most
``LQ_DEPTH / 2`` cycles.

The RAMs are 8 x 2 x 2 = 32 ``fakeregfile_128x64`` macros.

Launch and verification
~~~~~~~~~~~~~~~~~~~~~~~

``tky_lq_pred`` keeps a launch state per LQ entry.

=========  ==================================================================
State      Meaning
=========  ==================================================================
NONE       No launch, or the launch was withdrawn by your issue
ARMED      Prediction received before the issue, may be offered
FLIGHT     In a load pipe
SENT       Result sent with ``m_ldres_pred``
DROPPED    Ended without data (walk, fault, no MSHR, fill error or any stall)
FILL       Missed the L1 and waits for the fill of its MSHR
=========  ==================================================================

Two offer registers hold the launches on offer. A register whose offer the
arbiter took, whose entry is no longer armed, or whose entry you issue in
that cycle, is refilled for the next cycle from the armed entries that are
free to issue. An offer is driven while its entry is armed, read from the
launch state flops of ``tky_lq_pred_launch``. The pick does not look at the
release or the issue of its own cycle, because either ends the armed state
in the next cycle. The issue rule is
read at the pick only, because the issue rule of an armed entry only ever
lets it go (its older-store mask only loses bits after dispatch). The arbiter drops an offer that the flush of its cycle
removes, as it does for every candidate. An entry released in the cycle of
its pick, or issued in that cycle, is offered as not valid for one cycle. When both registers refill and both
threads have such entries, each thread gets the register of its lowest
entry, otherwise the two lowest entries are taken. A single register refills
with the lowest entry of the thread that the other register does not offer,
if it has one. A refused offer stays in its register, so it meets every free
slot. The
arbiter treats the offers as two more candidates that always come after the
issue ports and replays, so a launch only fills a pipe slot that would
otherwise stay empty, and an issue of the same entry in the same cycle
withdraws the offer. A launch carries a predicted flag through E1 to E3. The
flag suppresses the walk request, the grant-ack use report and the load
events, and turns a fault into a cancel. A launch that misses sends its miss
request like any load, and its writeback, which goes to ``tky_lq_pred``
only, brings the park cause and the MSHR index. An entry in FILL compares
its MSHR index with every fill and with the fills of the two cycles before
its writeback, and goes back to ARMED on a fill without error. The fills of
the two cycles before come from the wake history of ``tky_lq_entry``, which
also wakes the loads parked on a miss, so the history is kept in one place.

=====================  ======  ==================  ======================
Signal                 Bits    From                To
=====================  ======  ==================  ======================
``fill_hist_valid``    2       ``tky_lq_entry``    ``tky_lq_pred_launch``
``fill_hist_idx``      2 x 4   ``tky_lq_entry``    ``tky_lq_pred_launch``
``fill_hist_error``    2       ``tky_lq_entry``    ``tky_lq_pred_launch``
=====================  ======  ==================  ======================

Index 0 of each holds the fill of the cycle before, index 1 the fill of the
cycle before that. All three come straight from the flops of the wake
history.

Entries found by the load-load ordering search while in FLIGHT or SENT are
marked stale. A stale entry never completes. It resolves like a mismatch.

When you issue a load whose launch is in FLIGHT or SENT, ``tky_lq`` finds it
in E1 through ``look_verify`` and the entry waits in its VERIFY state.
``tky_lq_pred_verify`` registers ``look_verify`` at the issue record, from
the launch state of the recorded entry, rather than reading its verify bits
at the E1 index. A load is issued once, so its entry has no compare pending,
and the two give the same answer. The issued address is compared with the
prediction one cycle later. Up to two waiting entries resolve per cycle: a match completes the entry and
drives ``m_ldvf_*``, a mismatch or a stale entry with data sent raises the
address-mispredict replay candidate of its thread and re-runs the load, and a
dropped launch or one in FILL re-runs the load.

``pred_unread_vec`` marks a launched entry from its take until it matches or,
after a withdrawal, a drop or a re-run, until a run with its real address
writes back data (``wbx_valid``). ``pred_open_vec`` marks the entries in
FLIGHT, SENT, DROPPED and FILL, whose launch has not been resolved.

An issue in the dispatch cycle marks the entry issued after the dispatch
has cleared it, so a prediction that arrives later arms nothing, and the
load runs as issued. The dispatch still clears the launch and verify state
of that cycle, because what the issue finds there belongs to the previous
occupant.

The context slot and partition flushes come from ``tky_ctx``.

Unit split
~~~~~~~~~~

Both modules are split into units that are synthesized and laid out one by
one. ``tky_lap`` and ``tky_lq_pred`` keep their ports and hold only the units
and the wires between them.

=========================  ====================================================
Unit                       Contents
=========================  ====================================================
``tky_lap_record``         One record per LQ index, the flush removal check,
                           the recount pick, the commit stage and the
                           mismatch read
``tky_lap_lookup``         ``tky_lap_table``, the valid bits of the 256
                           entries, record tags, the lookup, the training
                           check and the prediction registers
``tky_lap_count``          State, synced bit and in-flight count of the 128
                           entries of one thread (one instance per thread)
``tky_lq_pred_addr``       Predicted addresses, the issue compare and the
                           mismatch report
``tky_lq_pred_launch``     Launch state, offers, writebacks and fills
``tky_lq_pred_offer``      Offer registers and the launch pick, placed in both
                           ``tky_lq_pred_launch`` and ``tky_lq_pred_addr``
``tky_lq_pred_pick``       Pick of the two lowest requests, the resolve pick
                           of both ``tky_lq_pred_launch`` and
                           ``tky_lq_pred_verify``
``tky_lq_pred_verify``     Verify, known and match bits, the resolve pick and
                           the verification reports
=========================  ====================================================

``cmp_match`` is the compare of the registered issue address with the
prediction at the registered index, and ``tky_lq_pred_verify`` registers it
in its match bits. The launch state bits (``armed``, ``launched``,
``settled``, ``sent``) are flops decoded from the next launch state, so each
equals the decode of the state register and leaves the unit straight from a
flop. ``entry_tid`` and ``entry_rob`` are read at the two resolve picks, in
both units.

A few small pieces of logic are kept twice, so that the paths between the new
units cross one boundary. The lookup holds its own copy of the entry number
and tag of every record and takes the training valid bits from the record
unit's commit stage (see Boundaries below). The
resolve pick (``tky_lq_pred_pick``) runs in both ``tky_lq_pred_launch`` and
``tky_lq_pred_verify`` from the same state bits, and leaves out ``lq_freed``
and the flush. A picked entry that ``lq_freed`` shows, or that the flush of
the pick cycle removes, reports nothing (no ``vf_done_vec``,
``vf_rerun_vec``, ``m_ldvf_*`` or replay candidate), and ``lq_freed`` clears
its state as it would anyway. ``tky_lq_pred_addr`` holds its own
``tky_lq_pred_offer``, fed with the armed bits of ``tky_lq_pred_launch``, so
the offered address is read with indices from its own flops. It also keeps
the issued bits and the thread of each entry.

The count unit registers the count and steady state of each dispatched entry
from the next state of its counts. That value equals what the lookup would
read a cycle later, including the step of a same-PC pair, so the address add
of the lookup starts from flops (``look_inflight``, with a budget trade in
``syn/port_budgets.csv``). A looked-up load is counted without the flush
removal check, because a flush of its thread sets every count of the thread to
0 in that cycle and the record unit clears the record. Only the prediction
output still carries the check.

The training check does not subtract. ``A = last + stride`` holds exactly when
every carry into a bit that the sum implies equals the carry out of the bit
below, which is one gate level and an AND tree. Whether ``A - last`` fits a
stride is read from the carry out of the low 15 bits and three compares of
the high bits. The younger slot of a pair on one entry checks each of the
three strides the older slot can leave in the same way. The table finds its
write-buffer hits and the newest set of each row while the read address is
presented. Each write set is held as two halves of 128 rows, split by the
top entry bit, so a half fills one row of macros and the RAM wrapper needs no
row select. The table registers one select per copy (two sets by two
halves) for every bit of the row, all of them equal to the buffered value
when the write buffer holds the row. The read cycle then merges each bit in
two gate levels, and no select drives a whole row, which before placement
cost a buffer chain of about 800 ps.

The address array of ``tky_lq_pred_addr`` sits in eight ``tky_ram_1r1w``
copies with ``MACRO`` set (one per read port for each of the two write
ports, with a bit per entry naming the copy set written last). This works
because the offer index is known a cycle before the offer and the compare
index is registered from the issue record.

``trn_match`` and ``trn_pair_match`` miss their budget. The training address
arrives as ``trn_va`` from the flops of ``tky_lq_addr`` (650 ps input delay
after the trade in ``syn/port_budgets.csv``), the compare with the row takes
the rest of the lookup's share, and the count and record units use the
result in the same cycle, so the path crosses two unit boundaries. Closing it needs the count and record units
to apply the training match one cycle later, with the state they read in
that cycle corrected as is done for mismatches, or the training moved one
cycle later in the interface guide.

Boundaries
~~~~~~~~~~

The lookup keeps its own copy of the entry
number of every record, written at dispatch like the record tags, and
reads it at the commit index for the training read. It also keeps the
newest write set of every record's entry and compares every record's entry
with the write buffer in advance, so the commit index only selects
registered results on its way into the table. The record unit registers the
live bit of each dispatched record for the lookup (``look_live``) and sends
the registered training valid bits (``trn_valid``). The lookup sends each
slot's match against its own row (``trn_match``) and the younger slot's
match after an older slot on the same entry (``trn_pair_match``). The
record and count units choose between the two and derive the training clear
from their own ``trn_valid`` and ``trn_entry``, so no valid bit passes
through the lookup to them.

A mismatch acts on the record as it stands at the start of its cycle. The
record unit reads the live and counted bits and the entry at each mismatch
index and registers them (``mis_known``, ``mis_entry``), and the count unit
of the entry's thread sets the entry to init one cycle later. The state that
the count unit reads in that cycle, for a training or for the next-state
read of a dispatch, already takes the mismatch as applied, and the lookup
drops the steady state of a looked-up entry that ``mis_entry`` names. The
predictions are therefore those of a mismatch applied in its own cycle, and
no whole record array crosses into the count units.

The training address comes from ``tky_lq_addr`` as ``trn_va``, registered
there in the commit cycle, so the lookup keeps no copy of it. The match of a
training slot drives only ``trn_match`` and ``trn_pair_match``. The trained
stride is the difference of the address and ``last`` whenever that fits,
which equals the row's stride when the slot matches, so the match does not
select the write data.

Store path
----------

A store takes two routes through the block. Its address runs down the store
pipe (``tky_st_pipe``) into its store queue entry, and its data arrives on
the store-data port straight into the same entry, in either order. Once the
core commits the store, the entry is copied into the thread's part of the
committed store buffer (``tky_csb``), which drains it to the cache through
the control pipe. Loads search both structures for forwarding.

Store pipe
~~~~~~~~~~

=====  ======================================================================
Stage  Work
=====  ======================================================================
S0     Store AGU (or a replay from the SQ), SQ lookup of thread and ROB index
S1     DTLB lookup on port 2, one cycle per part
S2     SQ address write, resolving-store outputs for the LQ, walk request
S3     Walk answer passed to the SQ entry
=====  ======================================================================

The store AGU adds the offset to the low 12 bits only. The page number and
its two neighbours are formed beside that add, and the carry and the sign of
the offset select one of them, so no 64-bit carry chain runs into S1.

A store that crosses an aligned 8-byte boundary stays in S1 for two cycles,
low part first, and ``s_sta_ready`` is low in the second. Its entry gets two
word addresses. The outcome is chosen in this order: a misaligned atomic,
a fault of the low part, a miss of the low part, a fault of the high part,
a miss of the high part. A fault of the high part reports the address of
its first byte. A miss sends a walk and parks the entry. The walk has write
intent unless the operation is an LR, which is looked up and walked as a
load.
The entry is offered again on the replay port when its walk finishes, or
when a walk slot frees after a full answer. The offer comes from registers:
``tky_sq_state`` picks the entry one-hot a cycle ahead and registers its
fields, and ``tky_sq_addr`` reads that entry's VA into a register in the
same cycle. An offer stays until the
store pipe takes it. A taken entry leaves the replay state in the next
cycle, which withdraws the offer, and the next entry is offered one cycle
later. The S3 stage also catches the answer of a walk that finishes in the
S3 cycle. An answer of the slot in S2 belongs to the walk that the slot held
before and is not taken. If the walk faulted and the same part
misses again on the replay, the store takes the walker's fault. A replay
wins S0 over a new store address. A flush kills a store-address operation
in any stage.

Store queue
~~~~~~~~~~~

Each of the ``SQ_DEPTH`` entries holds:

=================  ===========================================================
Field              Contents
=================  ===========================================================
Op                 Thread, ROB index, size, store or fence or atomic
Address            VA, PPN and byte mask of each word, two-word flag, state
                   (unknown, walk pending, waiting for a walk slot, replay,
                   known, faulted), fault cause, prefault
Data               64 bits as sent by the core, and a valid bit
Progress           Committed, completed, staged for copy, copied, hold count
=================  ===========================================================

An age matrix orders the entries. A new entry is younger than every live
entry, and only pairs of one thread are ever compared. Because stores are
dispatched and committed in program order, a committed entry is older than
every uncommitted operation of its thread, whatever its ROB index.

A store completes once its address is known and its data is present, and a
faulted store completes with its fault at once. One completion leaves per
cycle, from a register, so it comes at least two cycles after the address
write. An answered atomic goes first, so that stores of the other thread
cannot delay an LR's completion past the bound of its window. The pick is
one lowest-index pick over the answered atomics when there are any, and over
every ready entry otherwise. It reads only flops of ``tky_sq_state``, so a
fence's own check (no older entry of its thread, CSB empty) is registered,
and a fence completes a cycle after it becomes ready. The pick also leaves
out the flush of its cycle. A completion whose entry that flush removes is
dropped, and the next ready entry completes a cycle later. The value on
``m_stc_data`` (the VA of a fault, or an atomic's result) is registered in
``tky_sq_addr``, which reads the VA by index and takes the result from
``tky_sq_state``. That part keeps the result of each thread's atomic until
its entry completes.

The committed entries of each thread are counted in a register
(``sq_cmt_count_t0``, ``sq_cmt_count_t1``) that steps up by the commits of
the cycle and down by the releases of committed entries. Each release source
(a copy leaving its hold, a completed fence or answered atomic, a faulted
atomic) frees at most one committed entry of a thread per cycle, and the
checker compares the register with a count of the entries every cycle. A committed fence completes once no older entry of its thread is
left in the SQ and the thread's CSB is empty. Until then it blocks the
thread's younger loads through ``sq_blocking_vec``.

Forwarding
~~~~~~~~~~

In E1 every entry compares its word offsets (VA bits 11:3) and byte masks
with the load's, and checks that it is of the load's thread, older than the
load and has a known address. Such a store is a candidate when its VA bits
19:12 also equal the load's, and the age matrix picks the youngest
candidate. The high word of a store that crosses into the next page matches
only a load in that page's first double word, and it is a candidate there
whatever its VA bits 19:12, because the entry keeps the page bits of its
first word only.
``tky_sq_fwd`` then selects that candidate's PPN and byte mask for the word
it matched on, its data, offset and index, and registers them with two
flags: the candidate covers every byte of the load, and its data is
present. Store data that the core sends for the candidate in the E1 cycle
is taken at once, as a read in E2 would see it. In E2 the load pipe
compares the registered PPN with its own PA bits 55:12, beside its tag
compare, and classifies the load:

==========  ==================================================================
Result      Condition
==========  ==================================================================
Alias       The PA bits 55:12 differ (alias stall)
Partial     Same PA, the store misses some load bytes
Wait        Same PA, every byte covered, data not yet present
Hit         Same PA, every byte covered, data present
==========  ==================================================================

A store that matches on VA bits 11:3 but not on bits 19:12 is passed over,
so a load does not wait for an unrelated store of another page with the
same page offset. Two VAs can name one physical page (a synonym), so such a
store may still write the load's bytes. In E1 ``tky_sq_fwd`` compares the
PPN bits 7:0 of the entries it passed over with those of the load from the
DTLB, and registers whether one of them is equal. In that case the load
parks ALIAS in E2 on the lowest-numbered entry that was passed over,
whatever the SQ candidate says. Every older store to the load's bytes is then either a
candidate, and the youngest candidate decides, or it parks the
load, so the forwarding stays exact under synonyms. A store of another page
whose PPN bits 7:0 happen to equal the load's also parks the load until it
leaves, which is rare.

The CSB does the same over the thread's six entries, without the wait case
and on VA bits 11:3 only. A load whose youngest CSB candidate lies on
another page parks CSB until that entry is written to the cache, which
takes a few cycles.
Each thread's buffer searches only for loads of its own thread and
registers its pick. In E2 it selects the picked entry's PPN, coverage, data
and index from its own registers, and the load pipe takes the candidate of
the load's thread through ``tky_csb_merge``. The load pipe takes the SQ
result when the SQ has a candidate, else the CSB result. A candidate whose
two-cycle hold after its copy ends in the E1 cycle is dropped at E2,
because it is already in the CSB and the CSB search of that load found it.

Commit, copy and hold
~~~~~~~~~~~~~~~~~~~~~

For each thread a copy stage takes the oldest committed store that is not
yet staged and presents it to the CSB as one line with a 16-byte window,
two lines one after the other for a store whose words lie in different
lines. A fence at the head holds the copy of every younger store. After the
copy the SQ entry stays searchable for two more cycles and is then
released, so a load between E1 and E2 always finds the store in the SQ, the
CSB or both. The copy stage sustains one store per cycle per thread.

The units outside the SQ learn of a release from ``sq_freed``, whose bit
for an entry is high for one cycle in the cycle after the entry left,
whatever the cause (a flush, the end of the hold, a completed fence or
answered atomic, an atomic fault). The entry is free by then, and the
allocator cannot offer it again before the next cycle, so no reader sees
a release and a new allocation of one entry in the same cycle. The
register keeps the flush, which arrives late in the cycle, inside
``tky_sq_state``.

Store queue unit structure
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tky_sq`` contains only child units and the wires between them, so that
each child can be laid out alone. ``tky_sq_state`` keeps the entry state and
every pick of the queue but the atomic ones. The age matrix, the address
fields and the data are registers in units of their own, each with its write
decode and its reads by index, and every field they export is driven
straight from a flop. The units that read those
fields take them with 800 ps of input delay, traded against 2,200 ps of
output delay at the source in ``syn/port_budgets.csv``.

==================  ========================================================
Unit                Contents
==================  ========================================================
``tky_sq_state``    Valid, thread, ROB index, op, address state, commit,
                    completion and copy progress of every entry; dispatch,
                    flush, completion pick, replay pick, store-pipe lookup,
                    committed count and release; each thread's atomic offer
                    and result
``tky_sq_age``      Age matrix, written at dispatch
``tky_sq_addr``     VA, PPN, byte mask and two-word flag of each word,
                    written by the address write; registers of the replay
                    offer's VA, each thread's atomic PA and the completion
                    value
``tky_sq_data``     Store data; registers of each thread's atomic operand
``tky_sq_fwd``      Forward search of one load pipe and its E2 candidate
                    registers (two instances)
``tky_sq_copy``     Copy stage of one thread into the CSB (two instances)
``tky_amo_sq``      Registered picks of each thread's committed atomic and
                    oldest incomplete fence, AMO or LR
==================  ========================================================

The size, op, function, fault, prefault, walk slot and high-part miss fields
of an entry are stored without reset, like the address and the data. Each is
written at dispatch, by the address write, by the walk result or by the
atomic result before any reader that the entry state lets through.

An atomic is handed to the cache in three registered steps. ``tky_amo_sq``
picks each thread's ready atomic and its oldest incomplete fence, AMO or LR
and registers both picks one-hot (``atomic_hot``, ``order_hot``). In the
next cycle ``tky_sq_state`` registers the op, function and width of the
atomic pick and the ROB index of the ordering pick, ``tky_sq_addr`` the PA
and ``tky_sq_data`` the operand, and these registers drive ``m_amo_*`` and
``sq_atomic_*``. The offer of an entry that is taken in that cycle is not
registered again.

Every path between two children of ``tky_sq`` starts or ends at a flop.
Toward the load pipes ``tky_sq_fwd`` takes the E1 request straight from the
pipe's E1 registers and drives its E2 candidate (``fwd_cand``, ``fwd_ppn``,
``fwd_covers``, ``fwd_data_valid``, ``fwd_data``, ``fwd_sq_idx``, 119 bits
per pipe) from its own registers. Only the AND of the candidate's valid and
live flags and the rotation of the data by the store's offset sit between
those registers and the port. Toward the store pipe the replay offer leaves
``tky_sq_state`` and ``tky_sq_addr`` from registers.

The flush reaches no output of ``tky_sq_state``, because the release
leaves on ``sq_freed`` from a register, a cycle after the entry left. Two
paths from the core through ``tky_sq_state`` to another unit still miss
their budgets: the store-data port to the wake pulse ``sq_data_valid`` and
``sq_data_idx`` of the LQ, and the store-address index, which
``tky_st_pipe`` passes on, to the S0 lookup ``look_tid``, ``look_rob``,
``look_size`` and ``look_op``. The first needs the LQ to take the wake a
cycle later, and the second needs the lookup registered with the store
pipe's use of its fields moved out of S0.

One child still selects one entry from other children's arrays in the same
cycle: ``tky_sq_copy`` selects the staged store's PPNs, VA offset, masks and
data into its copy stage. Reading them by index in ``tky_sq_addr`` would add
two 48-way selects of 126 bits to a unit that is close to the 40,000-cell
limit, so this waits for the address fields to be split into two
children.

Committed store buffer
~~~~~~~~~~~~~~~~~~~~~~

Each thread has six line-granular entries, each with a line address, a
64-byte mask and 512 data bits, ordered by their own age matrix. A copy
merges into the thread's youngest entry when the line matches and that
entry is neither offered nor sent to the control pipe. Otherwise it takes a
free entry.

The oldest unsent entry is offered on the thread's drain port. On a retry
the entry and every younger sent entry become unsent again, because the
control pipe drops the younger ones. When the retry names an MSHR, the
entry waits for that MSHR's fill without error. An errored fill comes with
a drain error, and the entry is dropped without a write. A written or
dropped entry stays searchable for one more cycle and is then freed, which
the load queue sees on ``csb_free_valid``. With the control pipe writing
three cycles after a take, a single thread drains one store per cycle to
distinct lines.

``tky_csb`` holds only instances and wires. Each thread's entries, merge,
forward search and drain sit in one ``tky_csb_thread`` instance, and the two
threads exchange no signal. Each thread compares the thread of the loads in
E1 and of the drain results with its own, so that no strobe passes another
unit on its way in. Its E2 candidate goes to both load pipes, and each pipe
selects the one of its load's thread through ``tky_csb_merge``, which is
placed inside ``tky_ld_pipe``. The candidate therefore crosses one unit
boundary, from the thread's E2 select to the pipe's page compare.

A copy writes only its own bytes into the data array, whether it merges
into the youngest entry or takes a new one, so both share one write path
per data bit. The bytes of a new entry outside its mask keep old values,
which no reader uses, because the forward search takes only bytes under the
mask and the drain writes under its mask.

Dependence prediction and context slots
---------------------------------------

``tky_ctx`` keeps, for each thread, four slot tags (privilege, a translation
bit and the ASID), a recency rank per slot and the current slot. The inputs
are compared with the four tags every cycle, and the chosen slot is
registered, so ``ctx_slot`` shows in cycle c+1 the context presented in cycle
c. A slot that is taken over by a new context is queued for a partition
flush. The queue holds one bit per partition and serves one per cycle,
round-robin, together with the ``CTX_FLUSH`` pulses from ``tky_csr``. The
pulse ``pflush_valid`` with ``pflush_tid`` and ``pflush_slot`` goes to every
predictor, whose valid bits are flops, so a partition is empty at the end of
that cycle. ``ctx_ready`` is low while the current slot of the thread waits
in the queue, and the predictors then neither predict nor tag for that
thread.

``tky_mdp`` runs three lookups per cycle (two loads and one store) in three
steps. In the dispatch cycle each op reads its table row, addressed by thread
and PC index, and ``tky_mdp_conf`` registers the distances and confidences
of the four slots of each load's row. In the cycle after, the slot field of
each row is picked with the thread's current slot, the PC tags are compared
with the valid and alias flops of the entry, SSBD and ``ctx_ready`` are
checked, the set's dispatch count is read and the wait rule is decided. In
the cycle after that, ``tky_mdp_sq`` compares the set and the distance with the tags and
sequence numbers of all SQ entries, driving ``mdp_ld_valid``,
``mdp_ld_lq_idx`` and ``mdp_ld_wait_mask`` to the LQ two cycles after
dispatch. A store's second step writes the tag and sequence number of its
SQ entry. ``tky_mdp_conf`` reads its rows from the next-state values of its
flops, so the lookup sees the distances and confidences as they stand at
the start of its second step, like the RAM fields with their bypass.

Distance and confidence
~~~~~~~~~~~~~~~~~~~~~~~

A set number alone makes a load wait for every store of its set, so a
read-modify-write or overlapping-copy loop whose load aliases a store of an
earlier iteration waits in every iteration. Each store-set entry therefore
also holds a store distance and a wait confidence, and each alias entry a
violation count. The widths and steps are defines of ``tky_lsu_defs.vh``.

=====================  ======  =====================================
Define                 Value   Use
=====================  ======  =====================================
``TKY_MDP_SEQ_W``      6       Dispatch counts and sequence numbers
``TKY_MDP_DIST_W``     3       Store distance, 0 while unknown
``TKY_MDP_CONF_W``     2       Wait confidence
``TKY_MDP_CONF_UP``    3       Raise step of a violation (to the top)
``TKY_MDP_CONF_DOWN``  1       Lowering step
``TKY_MDP_CONF_WAIT``  2       Confidence at which a load waits
``TKY_MDP_STICKY``     2       Violations that set the alias bit
``TKY_MDP_VIOL_W``     2       Width of the violation count
=====================  ======  =====================================

The lookup keeps a six-bit dispatch count for each thread and set number (64
counts). A store that joins a set in its second step takes the count as its
sequence number, which ``tky_mdp_sq`` keeps beside the set tag of its SQ
entry, and steps the count. A load records the count of its set in the same
step, plus one when the store dispatched in its own cycle is older (by ROB
index) and joins the same set. The distance back to an older store of the
set is then one six-bit subtraction per SQ entry in the compare of the third
step. With at most 48 stores in flight the six bits never wrap within the
stores that the SQ holds, except after a flush, which can leave a count
ahead of the surviving stores.

The interface guide (section Memory dependence prediction) gives the wait
rule and every update of the distance, the confidence and the violation
count. A fresh violation of a load whose alias bit is already set freezes
its distance at unknown until the clear, because a loop whose aliasing
distance keeps shrinking would otherwise record a new, too long distance
after each violation and never stop violating. A recorded distance otherwise
stands until the next violation, and only the first held instance after a
violation records one.

A violation is fresh when its load was looked up with its own valid
store-set entry in the entry's current epoch. The epoch is one flop per
entry in ``tky_mdp_bits``. It flips with the first violation of its PC in
an interval and with every fresh violation, and the clear and a flush of
the partition set it to zero. The instances of a copy loop that were
already in flight when its first violations trained the entry are stale,
so they cannot freeze the distance on the loop's first encounter (DR-27).

Learning from the load pipes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The load pipes already tell the LQ which store each load forwarded from
(``wb_fwd0``, ``wb_fwd_idx0`` and the peer part's ``wb_fwd1``,
``wb_fwd_idx1``) and which store a parked load waits for (``wb_wait`` with
the partial-overlap or data-wait cause). ``tky_mdp_train`` takes the same E3
signals and runs them through three registered stages:

=====  ======================================================================
Stage  Work
=====  ======================================================================
L1     Register the outcome and the SQ index of the store met. ``tky_mdp_sq``
       reads that entry's set tag and sequence number into registers.
L2     Read the LQ entry's record (held mark, set tag, count, distance and
       PC index) and clear the held mark.
L3     Compare the store's set and distance with the record and register a
       distance record or a lowering for ``tky_mdp_conf``.
=====  ======================================================================

The records are written from registers of the lookup one cycle after each
prediction is delivered. The lookup also registers whether each load
found its own valid set entry and that entry's epoch (``ld2_trained``,
``ld2_epoch``), and ``tky_mdp_train`` records both for the LQ entry. A
violation of the load reads them with its PC index and passes them to the
table merge, where ``tky_mdp_table`` compares the epoch with the entry's
current one. An SQ entry read in L1 cannot be reused yet,
because the allocator offers a released entry again only two cycles after
its release. A learning update applies only while the load's store-set
entry still holds its PC. ``tky_mdp_train`` alone follows this with an
owned mark per LQ entry, which starts from ``ld2_trained``. A clear, a
flush of the partition and a training write of another PC take it away,
and a training write of the same PC gives it back. Because ``ld2_trained``
comes a cycle after the lookup, ``tky_mdp_train`` keeps the table updates
of each cycle in registers for one more cycle and applies those of the
lookup cycle as well.

``tky_mdp_conf`` keeps the distances, confidences and frozen marks in flops
(6,144 bits),
like the valid and alias bits, because the load pipes change them as well as
training does (DR-29). It applies the clear and the flush first, then the
learning updates, then the violation's raise, so a raise wins over a
lowering of the same entry in the same cycle. Learning updates are dropped
in a clear cycle and in a flush of their partition, and a lowering is
dropped when the same cycle's training hands the entry to another PC.

Wait masks and the resolving store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tky_mdp_sq`` registers the resolving store address (``srch_valid``,
``srch_sq_idx``) and drops that store's tag in the next cycle, which keeps
the store pipe off the path to ``mdp_ld_wait_mask``. A load looked up in the
cycle of the resolution therefore still waits for the store, and the LQ
drops the store from the load's wait one cycle later, when
``sq_blocking_vec`` clears. Released stores are dropped by the LQ in the
same cycle. Note that this costs such a load one cycle against the store's
resolution. Dropping the store in ``tky_lq_wait`` from ``srch_sq_idx``
beside the prediction removes that cycle without a long path, but it is not
in this release.

The LQ shows a released entry in ``lq_freed`` in the cycle after the
release, when the entry is already free, and may allocate it again in that
cycle. The lookup drops a load whose entry ``lq_freed`` shows in its lookup
or delivery cycle. ``mdp_ld_valid`` comes from a register, so a prediction
for an entry that ``lq_freed`` shows in its delivery cycle is still
delivered, and ``tky_lq_wait`` ignores it because the entry is free. A load
released in its delivery cycle shows in ``lq_freed`` one cycle later, when
``tky_mdp_train`` drops its record and the lookup drops its hold event. No
input of ``tky_mdp_lookup`` reaches an output in the same cycle.

Table organization
~~~~~~~~~~~~~~~~~~

The tables have 1,024 entries each, eight partitions of 128, one per thread
and slot. A static split makes sure that training in one context never
replaces another context's entries (DR-16). The 32 store sets of a slot are
numbered inside its partition. A new set takes the next number from a
five-bit counter of the partition, so a number comes back only after 32 new
sets. An old set that still holds entries then shares the number with the
new one, which costs only waits.

Valid and alias bits, epochs and violation counts (5,120 flops in all) and
the distances, confidences and frozen marks (6,144 flops) are flops, so a partition flush or
an interval clear takes one cycle. Set numbers and PC tags are written only
by training and sit in RAM. A RAM row holds the four slots of one thread and
PC index, so the row address is known in the dispatch cycle, and the slot
that ``tky_ctx`` shows one cycle later only selects a field.

=================  ====================  ======  ========================
RAM                Rows x bits (fields)  Copies  Read by
=================  ====================  ======  ========================
Store-set table    256 x 52 (set, tag)   3       Load slot 0, load slot 1,
                                                 store slot
Alias tag table    256 x 32 (tag)        2       Load slot 0, load slot 1
=================  ====================  ======  ========================

Each copy holds more than 4,096 bits, so ``tky_ram_1r1w`` maps it onto
register-file macros: four ``fakeregfile_64x64`` tiles per copy, 20 in all,
or two 128-row tiles per copy once the wrapper uses ``fakeregfile_128x64``.

Training runs in three stages. The first reads the PC index, PC tag and
partition that ``tky_mdp_train`` recorded for the LQ and SQ entries of the
violating pair. The second reads the rows of the load and the store through
the read ports of load slots 0 and 1, which is why loads dispatched in that
cycle get a conservative prediction. Violations are rare (about one per
1,000 loads on the trace set), so a third set of copies would cost more area
than the waits it saves. Store lookups keep their own copy, because a
store has no conservative answer. The third stage merges the sets, updates
the flops at once and queues the load's row and the store's row in a
two-entry write buffer. The buffer writes one row per cycle into every copy
with a write mask for the slot's field, so the tables accept one update
every other cycle. A merge in a clear cycle treats both entries as empty,
as they are after the clear, so it opens a new set.

A lookup or a merge takes each field from the newest source that holds the
entry: the write buffer, then the row written in the previous cycle (which
a read in that cycle missed), then the RAM. This makes every read see the
tables as they stand at the start of its lookup cycle, exactly as with flop
tables, and a clear or flush that lands while rows are queued only has to
drop the valid bits. Because all flops of a merge change in one cycle, a
clear that lands while its rows are still queued drops the whole merge, and
a clear in the update cycle keeps the whole merge (DR-30).

Each store-set entry and each alias entry also holds an 8-bit PC tag. With
the 7-bit index it tells apart any two PCs of one aligned 64 KiB block. A PC
whose tag differs reads the entry as empty (DR-28). The last PC trained at
an index owns its store-set entry. The two tables have separate PC tags so
that a store trained at a load's index takes only the store-set entry and
leaves the load's alias bit in place.

There is no separate last-store table. Its one job, knowing which stores of
a set are still unresolved, is done by the SQ tags, which see every older
store of the set and not only the youngest one. With a last-store pointer a
load whose set held two stores waited for the younger store only and kept
violating against the older one (DR-20).

Events and unit split
~~~~~~~~~~~~~~~~~~~~~

The event pulse for the counters is registered. ``evt_hold`` with
``evt_hold_tid`` comes two cycles after the delivery of a prediction whose
mask is not zero, one per dispatch slot.

``tky_mdp`` holds only instances and wires, so that each child can be laid
out alone. ``tky_mdp_lookup`` holds the lookup pipeline and contains
``tky_mdp_table`` and ``tky_mdp_sq``, because its stage-2 registers drive
the SQ tag compare and the wait masks in the same cycle. ``tky_mdp_bits``
holds the valid and alias flops, the epochs and the violation counts and
drives them straight to the lookup, whose read selects and training merge
use them, and the epochs also to ``tky_mdp_train``.
``tky_mdp_conf`` holds the distances and confidences and registers the two
dispatched rows itself, so that neither its 6,144 flops nor a 1,024-to-1
select of them cross into the lookup. ``tky_mdp_train`` records the PC index, tag and
partition of every LQ and SQ entry, reads the violating pair and runs the
learning stages. Each path between two children starts or ends at a flop on
one side. ``tky_mdp_bits``, ``tky_mdp_conf`` and ``tky_mdp_train`` each keep
their own copy of the clear timer, because ``clear_interval`` may cross only
one unit boundary on its way to their flops, and the copies count in step
with the one in the lookup.

The lookup registers the own-entry bit and the epoch that
``tky_mdp_train`` records, because sending the own-entry bit straight from
the table read missed its budget. ``tky_lq_wait`` forms its masks as sums of
products to stay within the cell limit. The 1,024-to-1 selects of the
distance and confidence are in ``tky_mdp_conf`` rather than the lookup,
because in the lookup they took it past 40,000 cells.

``tky_mdp_conf`` is past the 40,000-cell limit of a unit and misses its
port budget. Its dispatch rows are read from the next-state
values, so the flush, the learning updates and the raise all lie on the
path from ``flush_part`` into ``ld1_conf_row``. Splitting it per thread
and reading the rows from the flops with a bypass of the updating entries
would bring both within their limits, but it is not done in this release.

Measured on the trace set
~~~~~~~~~~~~~~~~~~~~~~~~~

``alias_traces`` (``make test-long``, ``dv/top``) runs every trace with store
addresses delayed by 6 to 24 cycles and reports each program run. The share
counts loads without a true older alias that met an unknown older store
address and entered a pipe before every older store address was known. Both
figures skip the first 1,000 committed loads. On the default build two
programs run side by side, one per thread, and ``callee_saved`` runs twice to
fill the last pair.

On the RTL of commit 8cdc9c4 the default build gives 78.1% early issue and
2.00 replays per 1,000 loads, and the small build 80.1% and 1.90. These
totals are taken over 14,642 of the 28,531 loads counted on the default
build and over 15,181 of 27,299 on the small build. On commit 989f287 the
figures were 74.4% and 1.96, and 80.9% and 1.79, and the per-program
figures of that commit are in the table of the rule study below. The best
default figure, 79.1% with 1.51 replays per 1,000 loads, was measured on
commit 8e91df0, before the epoch and with the resolving-store bypass in
``tky_lq_wait``.

The early-issue target of 85% is missed on both builds, while the replays
stay within 2 per 1,000 loads. Most of the loads still held belong to
``histogram``, ``linked_list`` and ``memmove_short``, whose loads alias a
store of an earlier iteration at a distance that changes from iteration to
iteration. ``linked_list`` gives 58.7% on thread 1 of the default build and
70.0% on the small build on commit 8cdc9c4, against 68.6% in the predictor
model (see below). No cause was found in the predictor. A likely cause, not checked by a run, is that
``linked_list`` follows ``histogram`` on the same thread and context, and
every trace program is linked at the same base address, so its loads may
find the store-set entries and alias bits that ``histogram`` trained at the
same PCs.

Rule study
~~~~~~~~~~

The widths, steps, threshold and sticky count of the dependence predictor
were chosen with ``make mdp-study``. The target replays the aliasing trace set
through a timing model of load speculation (``dv/models/tky_mdp_timing.py``)
that calls the same rule model as the unit testbench
(``dv/models/tky_mdp_model.py``). The operand delays are drawn exactly as in
``alias_traces``, and the early share and the replays per 1,000 loads are
counted as that test counts them, after the first 1,000 committed loads. The
study runs outside CI and takes about ten minutes with ``JOBS=2``. It writes
its tables to ``build/mdp_study``.

The timing model abstracts the pipe as follows:

- Dispatch is in program order per thread, at most two loads and one store
  per cycle over both threads, within the LQ and SQ depth of the build and at
  most 96 operations per thread. A load's prediction is taken from the rule
  model at dispatch.
- A load issues when its operand is ready. If a store it must wait for has an
  unknown address, it is parked at E1, and it wakes two cycles after the last
  such address is known. Issues, parked loads and wake-ups share two load
  pipes, oldest first with the threads in turn, and a load that loses asks
  again in the next cycle.
- A store address is known two cycles after the port takes it. At its access
  a load takes the youngest older store of its thread with a known
  overlapping address. It forwards when that store covers it and has data,
  waits for the data otherwise, and waits for the store to drain on a
  partial overlap. The first access to a page waits for a walk and the first
  access to a line waits for a fill, because every program runs on fresh
  pages.
- When a store address becomes known, the oldest younger load of its thread
  that has read data, overlaps it and did not forward from a younger store is
  picked one cycle later. The predictor is trained two cycles after the
  pick. The core flushes from the load 1 to 16 cycles after the request, and
  the request moves only to an older load until then.

Bank conflicts, alias stalls, split stores, the MSHR limit and L2
stalls are not modelled.

Check against the RTL
^^^^^^^^^^^^^^^^^^^^^

Against the kept setting with seed 1 (the per-program table below), the RTL
of commit 989f287 is 6.9 points below the model on the default build (74.4%
against 81.3%) with 0.28 more replays per 1,000 loads, and 0.8 points below
it on the small build (80.9% against 81.7%). Apart from ``linked_list`` (36.6% against 68.6%) and ``callee_saved`` on
thread 0 (75.8% against 87.2%) on the default build, every program is
within 6 points of the model. The rule of the RTL before the study (commit d6310d4) gave
73.8% in the RTL and 75.2% in the model on the default build, and 76.2%
and 78.3% on the small build. Without the sharing of the load pipes the
model gave 81.2% early for that rule, so pipe contention is a part of the
model that matters.

Results
^^^^^^^

=========================================================  ==============  =====================  ===========================  ============  ===================  =========================
Rule                                                       Early, default  Replays/1,000 default  Lost to contention, default  Early, small  Replays/1,000 small  Lost to contention, small
=========================================================  ==============  =====================  ===========================  ============  ===================  =========================
Perfect predictor                                          98.1%           0.00                   1.9%                         99.8%         0.00                 0.2%
Rule before the study                                      75.2%           1.30                   3.0%                         78.3%         1.03                 0.8%
Distance only                                              81.4%           3.47                   3.4%                         84.2%         2.93                 0.7%
Confidence only                                            84.0%           17.38                  1.8%                         85.7%         16.70                0.2%
Confidence and sticky bit                                  76.1%           1.51                   3.7%                         77.2%         1.14                 0.8%
All three                                                  80.9%           2.10                   3.7%                         83.2%         2.01                 0.7%
All three, distance frozen after any sticky violation      80.8%           1.51                   3.7%                         81.9%         1.25                 0.6%
All three, distance frozen after a fresh sticky violation  81.3%           1.68                   3.2%                         81.7%         1.47                 0.5%
=========================================================  ==============  =====================  ===========================  ============  ===================  =========================

The distance alone brings most of the gain, mainly in ``linked_list``, but a
loop whose aliasing distance keeps shrinking (``memmove_short``) violates
again at every shorter distance, and every instance in flight with the old
distance violates with it. The confidence alone lets every rarely aliasing
load decay to no wait, which is where the replays of the confidence rows
come from. The sticky bit bounds those, but not the distance replays.

For this reason the study keeps the distance of a sticky load unknown after
a further violation, until the next clear. Only a fresh violation counts
for this, that is one of an instance looked up with a valid store-set entry
in the entry's current epoch. The epoch is one bit that flips with the first
violation of an interval and with every fresh one, so the instances of one
burst that were already in flight do not freeze the distance. Without the
epoch the first encounter of a copy loop can freeze it at once.

A step and a threshold act only through the number of held instances
without overlap that bring a raised confidence below the threshold, so the
sweep covers 1, 2, 3, 7 and 15 such instances, each with the narrowest
confidence that gives it. It also covers distances of 2 to 4 bits, sticky
counts of 1 to 3, and the frozen distance on and off, 66 settings in all.
The best setting of each width pair is:

=============  ===============  =====================================  ==============  =====================  ============  ===================
Distance bits  Confidence bits  Best setting                           Early, default  Replays/1,000 default  Early, small  Replays/1,000 small
=============  ===============  =====================================  ==============  =====================  ============  ===================
2              2                step 1, threshold 2, sticky 2, frozen  80.9%           1.79                   81.7%         1.47
2              3                step 1, threshold 1, sticky 3, frozen  81.1%           2.03                   82.4%         1.79
2              4                step 1, threshold 1, sticky 3, frozen  80.6%           2.00                   82.5%         1.83
3              2                step 1, threshold 2, sticky 2, frozen  81.3%           1.68                   81.7%         1.47
3              3                step 1, threshold 1, sticky 3, frozen  80.8%           2.03                   82.3%         1.83
3              4                step 1, threshold 1, sticky 2, frozen  80.6%           1.58                   82.0%         1.65
4              2                step 1, threshold 2, sticky 2, frozen  81.3%           1.68                   81.8%         1.47
4              3                step 1, threshold 1, sticky 2, frozen  80.3%           1.65                   81.8%         1.54
4              4                step 1, threshold 1, sticky 3, frozen  80.3%           1.96                   81.9%         1.69
=============  ===============  =====================================  ==============  =====================  ============  ===================

The perfect predictor row waits exactly for the truly aliasing older stores.
The contention columns give the share of candidate loads that no prediction
held and that still reached a pipe only after every older store address was
known, so pipe contention alone costs about 2 points on the default build. No setting of the
rule reaches 85% early in the model. The kept setting is the one with the
highest early share within the replay target, taken as the mean of four
seeds because one seed varies by about a point and 0.4 replays:

================================================  ==============  =====================  ============  ===================
Rule                                              Early, default  Replays/1,000 default  Early, small  Replays/1,000 small
================================================  ==============  =====================  ============  ===================
Kept (d3 c2 step1 t2 s2 freeze), mean of 4 seeds  80.9%           1.66                   82.3%         1.49
================================================  ==============  =====================  ============  ===================

The kept setting is a 3-bit distance, a 2-bit confidence that is raised to 3
and lowered by 1, a threshold of 2, a sticky count of 2 and the frozen
distance. A 2-bit distance costs half a point, and a 4-bit one gains
nothing. Each program under the kept setting with seed 1, beside the RTL
of commit 989f287 (``alias_traces``, ``make test-long``):

================================  ============  =======  =============  =======  ==========  =======  ===========  =======
Program                           RTL, default  Replays  Kept, default  Replays  RTL, small  Replays  Kept, small  Replays
================================  ============  =======  =============  =======  ==========  =======  ===========  =======
``callee_saved``, thread 0        75.8%         9.19     87.2%          1.39     95.9%       0.00     100.0%       0.00
``histogram``, thread 1           66.4%         1.05     69.3%          0.88     64.2%       1.47     67.6%        1.47
``known_values``, thread 0        none met      0.00     none met       0.00     none met    0.00     none met     0.00
``linked_list``, thread 1         36.6%         1.12     68.6%          1.12     78.4%       1.31     69.1%        0.93
``memcpy_overlap``, thread 0      95.1%         0.42     96.1%          0.42     96.0%       0.42     96.8%        0.84
``memmove_short``, thread 1       46.0%         1.82     50.3%          1.65     54.7%       3.31     54.7%        1.82
``misaligned_records``, thread 0  97.4%         0.00     100.0%         0.00     99.7%       0.00     100.0%       0.00
``pointer_chase``, thread 1       98.0%         1.76     97.5%          1.76     96.8%       1.10     96.8%        1.54
``stack_spill``, thread 0         77.2%         4.93     78.6%          7.40     95.7%       8.63     97.1%        7.40
``callee_saved``, thread 1        82.2%         11.36    87.5%          8.93
================================  ============  =======  =============  =======  ==========  =======  ===========  =======

The ``histogram`` loss is inherent to a PC-indexed predictor. Its loads read
bins that recur at random distances, so they must wait for their set, and
no rule of this kind can tell the iterations apart.

The RTL builds the kept setting with the epoch, and the unit testbench
runs the same rule model and compares every distance, confidence, frozen
mark and epoch with it in each cycle.

``mdp_distance_change`` (DR-27) is still an expected failure on both
builds. Its first call sets the alias bit, because the stale instances of
the first burst count towards the sticky count. The second call (distance
4) then violates in the RTL, where the model's timing issues its loads late
enough not to, and since that violation is fresh and the load is already
sticky, the distance freezes and the later calls wait for the whole set.

Violations of ``callee_saved`` and ``stack_spill``
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Nearly every violation of these two programs after the warm-up is the
first encounter of its load and store pair in the thread's own partition.
In the model with the rule before the study, 36 of the 37 violations after
the warm-up of the default build are first encounters. On the RTL of commit
989f287, ``callee_saved`` violated once at each of 6 load PCs on thread 0
and once at each of 14 load PCs (the restores of its callee-saved
registers) on thread 1. On the default build ``callee_saved`` runs on
thread 1 only in the last round, and its pairs were trained on thread 0 in
the first round. Partitions are separate per thread by design, so that
training does not help thread 1, and the few loads that the program runs
after the warm-up make each first encounter weigh about 0.8 replays per
1,000 of its loads. ``stack_spill`` violated at 3 load PCs on the default build
and at 4 on the small build. Nothing in the rule causes these first
encounters, and the rule is not changed for them.

L1 arrays and macro mapping
---------------------------

The L1 data cache keeps its tags and data in RAM and its MESI and PLRU bits in
flops. Every RAM is an instance of ``tky_ram_1r1w``, which is a behavioral
model in simulation and a tiling of the ASAP7 ``fakeregfile_64x64`` and
``fakeregfile_128x64`` register files in the layout build. The table gives the arrays of the default build.

================ =============================== ======= ===============
Module           Organization                    Storage ASAP7 macros
================ =============================== ======= ===============
``tky_l1_tag``   3 copies of 64 x 352 bits       RAM     18 (6 per copy)
``tky_l1_data``  8 banks of 64 x 512 bits        RAM     64 (8 per bank)
``tky_l1_state`` 64 x 8 x 2 MESI, 64 x 7 PLRU    flops   none
================ =============================== ======= ===============

RAM wrapper
~~~~~~~~~~~

``tky_ram_1r1w`` has one synchronous read port and one write port with a bit
write mask. A read presented in cycle *c* returns its row in cycle *c+1*, and
``rd_data`` keeps that value until the next read. A read and a write of the
same row in one cycle return the old row. Writes are ignored while ``rst_n``
is low, and ``rd_data`` is undefined from reset until the first read after
it. The contents are never reset, so you must not rely on a row that has not
been written since power-up.

============ ========= ============== ==========================================
Port         Direction Width          Meaning
============ ========= ============== ==========================================
``rd_en``    in        1              Read the row at ``rd_addr``
``rd_addr``  in        ``ADDR_W``     Read row
``rd_data``  out       ``WIDTH``      Row read in the previous cycle
``wr_en``    in        1              Write the row at ``wr_addr``
``wr_addr``  in        ``ADDR_W``     Write row
``wr_mask``  in        ``WIDTH``      Bits to write (1 writes the bit)
``wr_data``  in        ``WIDTH``      Write data
============ ========= ============== ==========================================

The parameters are ``DEPTH`` and ``WIDTH``. ``ADDR_W`` follows from ``DEPTH``.

Macro build
^^^^^^^^^^^

You select the macro build by defining ``TKY_ASAP7_MACROS``. An array of more
than 4,096 bits is then built from 128 x 64 tiles when its depth is a
multiple of 128, and from 64 x 64 tiles otherwise. Column tiles of 64 bits
share the address and enables, and the wrapper pads the last column with
masked-off bits, so a 352-bit tag row uses six tiles and leaves 32 bits of the
last one unused. A deeper array adds row tiles. Only the addressed row tile is
enabled, and the read data is selected by the row-tile number registered with
the read. Arrays of 4,096 bits or less stay in flops in both builds, unless
the instance sets ``MACRO`` to 1, which maps a 64 x 64 array onto one
macro.

The ports of the two macros are listed below. They differ only in the row
address, which is 7 bits wide on ``fakeregfile_128x64``. Both clocks are tied
to ``clk``.

============= ========= ===== ==========================================
Pin           Direction Width Meaning
============= ========= ===== ==========================================
``rclk``      in        1     Read clock
``ren_in``    in        1     Read enable, active high
``raddr_in``  in        6, 7  Read row
``rdata_out`` out       64    Read data, 218 ps after ``rclk``
``wclk``      in        1     Write clock
``wen_in``    in        1     Write enable, active high
``waddr_in``  in        6, 7  Write row
``wmask_in``  in        64    Bit write mask, active high
``wdata_in``  in        64    Write data
============= ========= ===== ==========================================

The PDK supplies no simulation model of the macros, so the project keeps its
own in ``syn/asap7/fakeregfile_64x64_model.v`` and
``syn/asap7/fakeregfile_128x64_model.v``. They are compiled only for
simulations of the macro build and are never given to synthesis, which takes
the macros from their Liberty views.

Tag array
~~~~~~~~~

``tky_l1_tag`` holds one copy of the tags for each reader: load pipe 0, load
pipe 1 and the cache control pipe. Every write goes to the same row and ways
of all three copies, so the copies never differ. Way *w* of a row sits at bits
44\ *w*\ +43 to 44\ *w*.

================ ========= ===== ==================================================
Port             Direction Width Meaning
================ ========= ===== ==================================================
``rd_en``        in        3     Read enable per reader (load pipe 0 in bit 0)
``rd_set``       in        18    Set per reader, 6 bits each
``rd_tags``      out       1056  Row per reader, 352 bits each, one cycle later
``wr_en``        in        1     Write the tag into the selected ways
``wr_set``       in        6     Set to write
``wr_way_mask``  in        8     Ways to write
``wr_tag``       in        44    Tag written into every selected way
================ ========= ===== ==================================================

Data array
~~~~~~~~~~

``tky_l1_data`` has eight banks selected by VA[5:3]. A bank row holds the same
8-byte word of all eight ways, with way *w* at bits 64\ *w*\ +63 to 64\ *w*. A
load pipe reads one bank and gets its row on ``pipe_rd_data`` in the next
cycle. The control pipe can read any set of banks in one cycle, all at
``ctrl_rd_set``, and gets every bank's row on ``ctrl_rd_data``. The write port
writes one set in any set of banks with a bit mask per bank.

==================== ========= ===== ===============================================
Port                 Direction Width Meaning
==================== ========= ===== ===============================================
``rd_en``            in        2     Read enable per load pipe
``rd_bank``          in        6     Bank per load pipe, 3 bits each
``rd_set``           in        12    Set per load pipe, 6 bits each
``pipe_rd_data``     out       1024  Bank row per load pipe, one cycle later
``ctrl_rd_en_banks`` in        8     Banks the control pipe reads
``ctrl_rd_set``      in        6     Set the control pipe reads
``ctrl_rd_data``     out       4096  Row of every bank, one cycle later
``wr_en``            in        8     Banks to write
``wr_set``           in        6     Set to write
``wr_mask``          in        4096  Bit mask per bank
``wr_data``          in        4096  Data per bank
==================== ========= ===== ===============================================

A bank has one read port, so the callers must keep three rules, which the
bound checker asserts:

* Two load pipes that read one bank in one cycle read the same set.
* A load pipe never reads a bank that the control pipe reads in that cycle.
  The wrapper gives the bank to the control pipe, so a broken rule returns
  the wrong row to the load.
* A load pipe never reads a row that is written in the same cycle. The tag
  array has the same rule for the two load-pipe copies. The control pipe may
  read a row that is being written and gets the old contents.

Because ``ctrl_rd_data`` is the raw output of every bank, a bank that only a
load pipe read also shows its row there. Only the banks in
``ctrl_rd_en_banks`` are meaningful to the control pipe.

State array
~~~~~~~~~~~

``tky_l1_state`` holds the MESI state of every line and a 7-bit tree PLRU per
set in flops. Reset sets every line to Invalid (0) and every PLRU to 0. The
read ports are combinational from the flops, so a load pipe samples MESI in
E1 with the tag and data read. A MESI write changes one way of one set.

==================== ========= ===== ================================================
Port                 Direction Width Meaning
==================== ========= ===== ================================================
``ld_set``           in        12    Set per load pipe
``ld_mesi``          out       32    MESI of all ways per load pipe, 2 bits per way
``ctrl_set``         in        6     Set the control pipe reads
``ctrl_mesi``        out       16    MESI of all ways of ``ctrl_set``
``ctrl_plru``        out       7     PLRU bits of ``ctrl_set``
``mesi_wr_en``       in        1     Write one way's MESI state
``mesi_wr_set``      in        6     Set to write
``mesi_wr_way``      in        3     Way to write
``mesi_wr_state``    in        2     New state
``ld_touch_valid``   in        2     Load hit touches, one per pipe
``ld_touch_set``     in        12    Set per touch
``ld_touch_way``     in        6     Way per touch
``ctrl_touch_valid`` in        1     Control pipe touch (fill install)
``ctrl_touch_set``   in        6     Set of the touch
``ctrl_touch_way``   in        3     Way of the touch
==================== ========= ===== ================================================

The PLRU bits form a tree in heap order. Node 0 is the root, and node *n* has
children 2\ *n*\ +1 (the lower ways) and 2\ *n*\ +2. Nodes 3 to 6 choose
within the way pairs 0-1, 2-3, 4-5 and 6-7. A node value of 1 points the next
victim at its upper child. A touch of way *w* sets every node on the path to
*w* to point away from it. Touches to one set in the same cycle are applied in
the order load pipe 0, load pipe 1, control pipe. For example, touching ways 0
to 7 in order leaves all bits 0 and way 0 as victim, and touching way 0 again
gives 0x0B and way 4.

Timing
~~~~~~

The load pipes and the control pipe present RAM addresses in E0, straight to
the macro pins. The 218 ps macro access and, for the data array, the 8:1 bank
select fall in E1. The control pipe's bank read wins the bank in E0, so its
own address mux adds one 3:1 mux level in front of the macro.

Miss handling and the cache control pipe
----------------------------------------

The memory side serializes every change to the L1 state in one cache control pipe and tracks
misses in up to 16 MSHRs. Dirty victims leave through a four-entry write-back buffer, and one
interface module turns requests, responses, snoops and grant acks into the L2 channels.

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``tky_l1_ctrl``
     - Control pipe stages C1 to C3, victim choice, snoop and drain decisions, array writes
   * - ``tky_l1_ctrl_arb``
     - C0 arbitration, the set interlock and the drain rules
   * - ``tky_mshr``
     - ``MSHR_COUNT`` entries, miss matching, way reservation, request, fill and grant-ack order
   * - ``tky_wbb``
     - Four dirty victims until their WriteBackAck, snoop lookup
   * - ``tky_l2_if``
     - Request, response, snoop, snoop-response and grant-ack channels
   * - ``tky_amo``
     - Atomic of each thread, its passes through the control pipe, reservations, the line lock
   * - ``tky_amo_alu``
     - AMO arithmetic on 32 and 64 bits

Control pipe
~~~~~~~~~~~~

One op enters C0 per cycle. C0 picks the op and presents the control tag copy's read address.
C1 compares the tag row with the line and reads MESI and PLRU from flops, and chooses a victim for
an eviction. C2 reads all eight data banks when a dirty victim or a snoop on an M line needs the
line, and decides what the op writes. C3 writes tags, data and MESI, updates the PLRU on a fill,
hands victims to the write-back buffer and answers the MSHRs, the snoop channel and the CSB.

.. list-table::
   :header-rows: 1

   * - Op
     - C3 result
   * - Fill
     - Tag, all eight banks and the granted state written into the reserved way; an UpgradeAck
       writes only the state E
   * - Eviction
     - Victim set to I, dirty data into the write-back buffer, way reserved in the MSHR
   * - Snoop
     - State lowered to S or I, Ack with the prior state or AckData with the line
   * - Drain
     - Bytes written under the mask and the state set to M, or a retry with an ownership request
   * - Atomic
     - Old value from the banks and the lock (read pass), the new word and the state M (write pass
       or SC), or a retry with an ownership request

The ops are chosen in this order: fill, snoop, atomic, eviction, drain. Drains alternate between
the threads.

Two kinds of drain are placed ahead of snoops and evictions, though never
ahead of a fill. The first is the drain that a thread offers again after the
fill it asked ownership for, whose line's grant ack is held for it. Without
this rule a stream of snoops to other lines of the set could hold the drain
back until the hold ran out and the L2 took the line away. The second is any
drain once drains have been offered and refused for 15 cycles in a row,
whatever the reason for the refusal. An atomic whose ownership fill has
landed ranks with these drains, and the two go in the order their fills
landed, because both lines' grant acks wait for their users.

A fill, snoop, atomic or eviction waits while any op to its set is in C1 to C3, because it reads
state that the op ahead may still change. A drain waits only for those ops there. No drain is taken
to a set that a waiting fill, snoop, atomic or eviction names, so a drain stream cannot starve
them. After seven back-to-back drains to one set, the next one waits until the set has left C3.
This gives the load pipes two write-free cycles to read that set.

The pipe publishes its bank reads and set writes one cycle ahead
(``ctrl_bank_busy_next``, ``ctrl_set_wr_next_valid`` and ``ctrl_set_wr_next_set``). The load-pipe
arbiter keeps loads off those banks and off the written set, so no load samples a row in the
cycle it changes.

Misses
~~~~~~

A load miss is registered at the end of E2 and answered in E3. The answer is one of these:

.. list-table::
   :header-rows: 1

   * - Answer
     - When
   * - ``ALLOC``
     - No MSHR holds the line, and the thread has a credit; a new entry starts
   * - ``JOIN``
     - An MSHR of the same thread holds the line and its fill has not been written
   * - ``RETRY``
     - The line was installed since the load read the tags, the fill is written in this cycle, or
       the other pipe missed on the line for the other thread in the same cycle
   * - ``FULL``
     - The thread has no credit or no entry is free

A miss to a line that the other thread has in flight allocates a shadow entry. It sends nothing and
broadcasts its own fill in the cycle after the owner's fill, so its loads replay and hit. Misses are
never merged across threads. The drain port uses the same matching, with ReadUnique for a miss and
Upgrade, on the line's own reserved way, for a line found in S.

A new entry first sends an eviction through the control pipe. The victim is an invalid way if
there is one, otherwise the PLRU way, and never a way that another MSHR has reserved. A clean
victim is dropped at once, whatever the write-back buffer holds. A dirty victim needs a buffer
entry, so C2 gives the eviction up when the buffer has none left for it, and the MSHR offers the
eviction again only once an entry is free. The read request leaves only after its victim is out,
so no response ever waits for a buffer entry. A miss to a line in the write-back buffer sends its
request after that line's WriteBackAck.

A miss to a set whose eight ways are all reserved, counting allocations still choosing their
victim, answers FULL and waits for an MSHR to free, so every eviction finds a way that no fill
has reserved. The way that an LR or AMO lock holds is not counted, so the last way of a set can
be locked when an eviction looks for it. C2 then gives the eviction up and the MSHR offers it
again, so the miss waits until the lock ends. The MSHR marks every eviction that C2 gave up as
dirty, so an eviction that waited for the lock is also offered again only when the buffer has an
entry free, even if the victim it then finds is clean. A way stays
reserved until the grant ack of its fill is sent, so a line in its hold window is never a victim.
MSHR allocation is serialized in one cycle in the order pipe 0, pipe 1, drain, and a drain never
joins a ReadShared MSHR of its own thread. It waits behind it and drains again after that fill.

Fills and grant acks
~~~~~~~~~~~~~~~~~~~~

Data arrives in two beats into a one-line response buffer and goes to the control pipe as a fill.
The fill broadcast (``mshr_fill_valid``) comes in C3, and a load that reads the set one cycle later
sees the line. The entry then holds the grant ack until a hit of its thread on the line, at least
2 cycles and no more than 16 cycles after the install. An MSHR is freed when its grant ack enters
the output register, so a new request with the same MSHR number waits until the L2 has taken that
ack. An errored Data or UpgradeAck is not written. Its broadcast carries the
error flag, a waiting drain is dropped with the sticky store error, and the grant ack is released
at once. Every install and errored broadcast also enters a 16-entry queue of MSHR numbers, and
only the entry at its head may hand its ack to the output register. A younger ack that the L2
stalls on the port therefore never holds an older one past its bound. The response ready is low
for at most four cycles in a row.

Snoops
~~~~~~

A snoop is answered from the cache's state when it reaches C3, whatever MSHRs are in flight. A
line in M answers with AckData, and a line that is only in the write-back buffer answers with the
buffer's data and prior state M. The WriteBack is still sent later. The buffer marks a copy that a
snoop has taken, so a later snoop of the line is answered with Ack, with prior state S after a
SnoopShared and I after a SnoopInvalidate. An Upgrade whose S copy a snoop
took away is answered with Data by the L2, which the fill writes into the reserved way.

Atomics
~~~~~~~

``tky_amo`` takes one committed atomic per thread from the SQ and keeps its operand, address and
function. It offers one pass at a time to the control pipe, so at most one atomic is in C1 to C3.

.. list-table::
   :header-rows: 1

   * - Pass
     - Used by
     - C2 decision
     - C3 result
   * - Read
     - LR, AMO
     - Line in E or M: read its bank. Otherwise an ownership request on the drain port of the
       MSHRs, tagged with CSB index 7.
     - Old value, lock and (LR) reservation, state M. LR completes here.
   * - Write
     - AMO
     - Lock of this thread still held on the line: the ALU combines the old value and the operand
       and the word is written. Otherwise read again.
     - New word and completion with the old value
   * - SC
     - SC
     - Reservation of this thread live on the line: the operand is written
     - Completion with 0 or 1, reservation and LR lock cleared

The lock register holds the line, its way, its owner and a count. It runs out 28 cycles (AMO) or
60 cycles (LR) after the read pass and is cleared earlier by the owner's write or SC. The lock
holds back snoops to the line and the other thread's drains to it in C0, and removes its way from
victim choice in C1. A read pass is not offered while a snoop to its line waited in the cycle
before, and one that meets such a snoop in C3 takes no lock, which also covers a snoop that
arrives in the cycle of the take. The 4 cycles between the lock length and the bounds at
the ports cover a write decided in C2 under the lock, which completes before the held snoop can
enter C1.

An atomic that waits for an MSHR wakes on that MSHR's fill broadcast. One whose ownership request
is answered full waits until any MSHR frees, because offered again at once it would keep its set
busy in C1 to C3 and hold off the evictions that free a way of the set. An errored broadcast
completes it with an access fault, which ``tky_l1_cache`` keeps out of the drain error and the
sticky store error. In the SQ a committed atomic is handed over once it is the thread's oldest
entry, its address and data are known and the thread's CSB is empty. The hand-over is registered
twice, in ``tky_amo_sq`` and in the SQ parts that read the atomic's fields, so it comes three
cycles after the commit. ``tky_sq_state`` keeps the result of each thread's atomic until the
entry completes on ``m_stc``, and the entry is then freed like a fence.

Only the C2 valid and hit of the control pipe reach an output of ``tky_amo``. The word of the
next write pass (the ALU result or the SC operand) and its byte mask are computed for the atomic
on offer and held in registers while it is in the pipe, so ``c2_wdata`` and ``c2_wmask`` leave
flops. Because at most one atomic is in C1 to C3, the thread in the pipe names the C2 op, and
``c2_write`` and ``c2_miss`` gate a check of its lock or reservation, made from flops of
``tky_amo``, with ``atom_c2_valid`` and ``atom_c2_owned``, which ``tky_l1_ctrl`` decodes from
its C2 flops. The lock's way is kept one-hot for ``lock_ways``, and the C3 exports below leave
registers loaded from the C2 outcome.

The SQ exports ``sq_atomic_pending`` and ``sq_atomic_rob``, the oldest incomplete fence, AMO or LR
of each thread, and ``tky_amo`` exports each AMO and successful SC write from C3 on ``xwr_valid``,
``xwr_tid`` and ``xwr_line``, for the load-load ordering search. Its event pulses count AMOs and
failed SCs per thread.

Load-load ordering search
-------------------------

``tky_lq_order`` keeps two loads of one thread to one address in coherence
order. It searches the LQ and both load pipes whenever a line may change
under loads that have already read it, and asks for a replay of a load that
read the line before the change while an older load of its thread has not
read data yet.

These control-pipe operations start a search in the cycle after their C3:

.. list-table::
   :header-rows: 1

   * - Operation
     - Source
     - Loads searched
   * - SnoopInvalidate that hits, SnoopShared on an E or M line, eviction of a valid line
     - ``ldord_valid``, ``ldord_line``
     - Both threads
   * - Drain write
     - ``drain_done_valid``, ``drain_done_tid``, ``drain_done_line``
     - The other thread
   * - AMO or successful SC write
     - ``xwr_valid``, ``xwr_tid``, ``xwr_line``
     - The other thread

The control pipe finishes at most one operation per cycle, but the search has
one port for coherence events and one for writes of a thread, so it keeps up
with one of each in every cycle. A thread's own drains and atomics need no
search, because its loads are ordered against its own stores by the SQ and
the CSB.

Stages
~~~~~~

======  ====================================================================
Cycle   Work
======  ====================================================================
C3      The control pipe writes the set and presents the event
S0      Compare the line with the executed-load record (both parts of a
        split load) and with E2, E3 and the previous cycle's E3 of both
        pipes. Keep the loads of the searched threads that have an older
        unread load, fence or atomic of their thread. Register the hits,
        and register the found launches that have not matched as
        ``discard_vec`` for ``tky_lq_pred``.
S1      Drop the hits that ``lq_freed`` shows, pick the five oldest of
        each thread with the LQ age matrix and register them
S2      ``tky_rpl`` takes the oldest pick that neither commits in this
        cycle nor is shown by ``lq_freed`` as the thread's ldld candidate
S2+1    ``m_rpl_*`` shows the request, if no older one is held
======  ====================================================================

The search learns of a release one cycle late, from ``lq_freed``. S0 drops
the entries that ``lq_freed`` shows in S0 from the hits, from the unread
loads and from ``discard_vec``, so a record that is still visible in that
cycle is never taken for the load of a newly allocated entry. A load
released in S0 itself may still reach ``hit_vec`` and ``discard_vec``, and
the pick and ``tky_lq_pred`` drop it with ``lq_freed`` in S1.

A load counts as unread while its LQ entry is allocated, it has not read data
(``exec_vec`` clear) and its line may be the searched line, or while it was
launched on a predicted address and its data is not yet trusted
(``pred_unread_vec``). Each entry keeps a 16-bit line key (physical address
bits 21:6) and a known bit, written at E3 of every translated run of the
load and cleared at dispatch. A split load whose parts lie on two lines, or
whose high part was not translated, stays unknown. An unknown load, or one
whose key equals the key of either search in that cycle, may be on the
searched line. The oldest incomplete fence,
AMO or LR of each thread (``sq_atomic_pending``, ``sq_atomic_rob``) counts
as an unread load at its ROB index. Older is taken from the LQ age matrix,
which orders a thread's entries by dispatch and so by ROB index.

Loads that read before the write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load reads the RAM row at the end of E0 and samples MESI in E1. The
arbiter keeps every load off a set in the cycle the control pipe writes it
(only off the written banks for a drain), so no load is in E0 on the changed
line in C3. A load that read the line before the write was therefore in E0
in C2 or earlier, and in S0 (C3+1) it is in E2 or E3, was in E3 one cycle
before, or has its executed-load record. S0 compares all four, so the search
does not depend on the cycle in which the record is written. A load in E1 in
S0 was kept off the written banks in its E0, and a load that enters E0 in S0
or later reads the new line or misses. A load found in E2 or E3 that then
misses is replayed needlessly at worst.

The request reaches ``m_rpl_*`` in C3+4. An older load that reads the new
value enters E0 in C3+1 at the earliest and gives its result in C3+5, so the
request is visible before the core can see the older load's data and commit
the younger one.

The pick in S1 sees the releases of S0 only, so the core may commit up to
four loads of a thread after the search before S2 offers a pick, two in S1
and two in S2. A pick can commit only once its own older unread load has
read data before the write, so that pick was a false alarm, but a younger
hit may still need its replay. Commits take the oldest loads of a thread,
so the committed picks are always the first ones, and S2 offers the first
pick that neither commits in S2 nor is shown by ``lq_freed`` as released in
S1. Four commits can never take all five picks. S2 runs in ``tky_rpl``
(``tky_rpl_ldld``), which reads ``lq_freed`` at each pick index and keeps
the three oldest picks that it does not show. Only these three meet the
commit ports, which arrive late, because two commits can take at most two
of them. The commit ports are inputs
of the block and ``lq_freed`` leaves ``tky_lq_entry`` from flops, so each
path crosses only the boundary of ``tky_rpl``. A pick flushed in S2 is still
offered, and ``tky_rpl`` drops it.

Fences and atomics
~~~~~~~~~~~~~~~~~~

Every input is driven at the top level. A load enters a pipe only after
every older fence and atomic of its thread has completed, and so does a
launch, so the fence and atomic term guards the rule rather than firing in
normal operation.

Ordering search unit structure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tky_lq_order`` holds only instances and wires, so that each child can be
laid out alone. Two instances of ``tky_lq_order_half`` (``BASE`` 0 and
``LQ_DEPTH``/2) each run S0 for both searches over half of the entries and
register the hits and the ``discard_vec`` bits of those entries. The parent
joins the two halves of ``discard_vec`` by concatenation, so the vector
reaches ``tky_lq_pred`` straight from flops. Each half also registers the
thread of each of its entries with the hits (``hit_tid``), which the pick
reads instead of the LQ's ``tid_vec``. ``tky_lq_order_pick`` takes the
registered hits of both halves, runs S1 and drives its registered picks to
``tky_rpl``.

The split is by entries rather than by search port because a found launch
is discarded when either search finds it. With one child per port, the OR
of the two discard vectors would sit outside both children, and the parent
may not hold logic. The wait term of an entry looks at the unread loads of
the whole queue, so each half keeps its own copy of the search registers,
the late E3 stage, the live bits and the line keys of all entries.

Every signal between the children is registered on one side, so no path
crosses two boundaries. The whole arrays that enter the search
(``rob_vec``, ``older_mat`` and the record) are compared for every entry,
so none of them can be read by index. ``hit_vec`` and ``hit_tid`` come from
flops of the halves, and ``older_mat`` from the age matrix flops of
``tky_lq_pick`` through one inverter, so each trades to 800 ps in
``syn/port_budgets.csv``. The picks leave from flops and trade with
``tky_rpl``.

``lq_freed`` masks the hits ahead of the rounds from the flops of
``tky_lq_entry`` (800 ps input delay after the trade), which removes the
path from the commit and flush ports through the LQ into the pick. The five
rounds do not fit the cycle, so the fourth and fifth picks miss their
registers. Closing it needs the last two rounds moved into S2, or the
rounds replaced by a count of the older hits of each entry.

