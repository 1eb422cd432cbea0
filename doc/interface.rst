Tokay-LSU interface
===================

``tky_lsu`` executes the loads, stores, atomics and fences of a two-thread
RV64 out-of-order core and holds its 32 KiB, 8-way L1 data cache. This guide
describes what you see at its ports and registers. It is written so that you
can build a core, an L2 and a testbench against it without reading the RTL.

The block has one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). The core side, the L2 side and the TLB-miss side are all
synchronous to ``clk``, so there is no clock crossing. The target clock is
400 MHz on ASAP7.

The block is timed with every input arriving 1,000 ps (40% of the cycle)
after the rising edge of ``clk`` and every output needed by your logic
1,000 ps before the next edge. An input must not change earlier than 30 ps
after the edge, and an output does not change earlier than 20 ps after the
edge.

Parameters
----------

======================  ===========  ===============  ==========================================
Parameter               Default      Tested range     Meaning
======================  ===========  ===============  ==========================================
``THREADS``             2            1, 2             Hardware threads served
``LQ_DEPTH``            64           32, 64           Load-queue entries shared by the threads
``SQ_DEPTH``            48           24, 48           Store-queue entries shared by the threads
``MSHR_COUNT``          16           8, 16            Miss status holding registers
======================  ===========  ===============  ==========================================

Index ports are sized for the widest build and do not change with the
parameters: LQ and SQ indices are 6 bits, MSHR identifiers 4 bits, thread
identifiers 1 bit. With ``THREADS`` = 1, every thread-1 input must be held at
zero and every thread-1 output reads zero.

Other sizes are fixed: 64-bit data, 56-bit physical addresses, Sv39 virtual
memory, 8-bit ROB indices, 48 DTLB entries, six committed store buffer (CSB)
entries per thread, four write-back buffer entries and at most eight
committed stores per thread waiting in the store queue. The predictors hold
1,024 store-set entries and 1,024 alias entries, with 32 store sets per
context slot, and a 256-entry load-address table, split evenly over four
context slots per thread.

Conventions
-----------

Buses that carry one field per port or per thread are flattened, with port 0
or thread 0 in the least significant bits. For example ``s_disp_ld_rob[15:8]``
is the ROB index of load slot 1.

A channel with a ``valid`` and a ``ready`` transfers in every cycle in which
both are high. Once ``valid`` is raised, the sender holds it and every
payload bit until the transfer. Ready never depends combinationally on the
same channel's valid. Because the reset is synchronous, every ready and
every valid of the block is low from the first rising edge of ``clk`` with
``rst_n`` low until ``rst_n`` rises.

Age inside a thread follows the ROB index. Index ``a`` is older than ``b``
when ``(a - b) mod 256`` is 128 or more. You must keep at most 128 operations
of one thread in flight between dispatch and commit. A store that you have
committed is older than every uncommitted operation of its thread, whatever
its ROB index, because it may wait in the store queue while its ROB index is
reused.

Access sizes are encoded as byte (0), half (1), word (2) and double (3).

Dispatch
--------

You dispatch up to two loads and one store-slot operation per cycle, in
program order within each thread. The store slot carries stores, AMOs, LR,
SC and fences.

======================  =====  ==========  ===============================================
Signal                  Dir    Width       Meaning
======================  =====  ==========  ===============================================
``s_disp_ld_valid``     in     2           Load slot valid
``s_disp_ld_tid``       in     2 x 1       Thread
``s_disp_ld_rob``       in     2 x 8       ROB index
``s_disp_ld_pc``        in     2 x 64      PC of the load
``s_disp_ld_size``      in     2 x 2       Access size
``s_disp_ld_signed``    in     2           Sign-extend the result
``s_disp_ld_lq_idx``    out    2 x 6       LQ index assigned to the slot
``s_disp_st_valid``     in     1           Store slot valid
``s_disp_st_tid``       in     1           Thread
``s_disp_st_rob``       in     8           ROB index
``s_disp_st_pc``        in     64          PC
``s_disp_st_size``      in     2           Access size
``s_disp_st_op``        in     3           Store (0), AMO (1), LR (2), SC (3), fence (4)
``s_disp_st_amo``       in     4           AMO function (swap, add, xor, and, or, min,
                                           max, minu, maxu as 0 to 8)
``s_disp_st_aqrl``      in     2           Acquire (bit 1) and release (bit 0) bits
``s_disp_st_sq_idx``    out    6           SQ index assigned to the store slot
``s_disp_ld_credit``    out    2 x 2       Loads thread t may dispatch this cycle (0 to 2)
``s_disp_st_credit``    out    2 x 1       Store-slot operations thread t may dispatch
======================  =====  ==========  ===============================================

The credits are the ready of the dispatch channel. They come from registers
and are valid for any mix of dispatches within them: in one cycle you may
send thread 0 on one load slot and thread 1 on the other as long as each
thread stays within its own load credit. The indices on ``s_disp_ld_lq_idx``
and ``s_disp_st_sq_idx`` are offered before you dispatch and belong to the
slot, not to the thread. An index is consumed only when its slot is valid.
When both slots carry one thread, slot 0 is the older load. When the store
slot and a load slot carry one thread in the same cycle, their ROB indices
give the order. While a credit is up, no index shown on a slot is held by
an operation in flight, and when a single LQ entry is free, both slots show
its index and the credits allow one load, on either slot. With every credit
zero the indices have no meaning. A credit offered in one cycle counts as
taken in the next, so a thread within two entries of its cap, or of what the
other thread's floor leaves, may see a credit only every other cycle.

Credits are zero during reset and in the first cycle after it. A thread below
its floor receives a credit within 64 cycles (see `Sharing between threads`_).

Load issue
----------

The core issues a dispatched load when its base register is ready.

=======================  =====  ========  ==========================================
Signal                   Dir    Width     Meaning
=======================  =====  ========  ==========================================
``s_ldis_valid``         in     2         Issue port valid
``s_ldis_ready``         out    2         High whenever the block is out of reset
``s_ldis_lq_idx``        in     2 x 6     LQ index of the load
``s_ldis_base``          in     2 x 64    Base register value
``s_ldis_offset``        in     2 x 12    Signed immediate offset
``s_ldis_tid``           in     2 x 1     Thread of the load
``s_ldis_rob``           in     2 x 8     ROB index of the load
``s_ldis_size``          in     2 x 2     Size code of the load
``s_ldis_signed``        in     2         Sign-extend the loaded value
=======================  =====  ========  ==========================================

You must drive ``s_ldis_tid``, ``s_ldis_rob``, ``s_ldis_size`` and
``s_ldis_signed`` with exactly the values you dispatched for the load at
``s_ldis_lq_idx``. The block does not read them back from its load queue
before the load enters a pipe, so a mismatch is not detected and gives wrong
results.

Each load is issued exactly once. A load that cannot enter a load pipe at
once, because an older store address of its thread is unknown, because it
lost arbitration or for any other reason, is kept in the load queue and
replayed from there without any further action from you.

Loads are disambiguated speculatively. A load may enter a pipe while older
store addresses of its thread are still unknown, and the violation search
catches any load that read its data too early (see `Replay request`_). A
load waits for older store addresses only in these cases:

* Until its dependence prediction arrives, at most two cycles after its
  dispatch, it waits for every older store address of its thread.
* When speculative store bypass is disabled for its thread and privilege
  (``SSBD`` bit ``4t + priv``, sampled at dispatch), it waits for every older
  store address of its thread.
* When its prediction names older stores (see `Memory dependence
  prediction`_), it waits for those stores' addresses.

A load returns no data while an older fence or atomic of its thread is
incomplete.

Load results
------------

Each load pipe has its own set of result signals. For a load that enters pipe
``p`` in cycle ``t`` (from an issue port or as a replay), the block drives:

==========================  =====  ========  ==========================================
Signal                      Dir    Width     Meaning
==========================  =====  ========  ==========================================
``m_ldwk_valid``            out    2         Speculative wakeup, cycle t+1
``m_ldwk_tid``              out    2 x 1     Thread of the woken load
``m_ldwk_rob``              out    2 x 8     ROB index of the woken load
``m_ldcan_valid``           out    2         Cancel, cycle t+3: no data follows in t+4
``m_ldres_valid``           out    2         Result, cycle t+4
``m_ldres_tid``             out    2 x 1     Thread
``m_ldres_rob``             out    2 x 8     ROB index
``m_ldres_lq_idx``          out    2 x 6     LQ index
``m_ldres_fault``           out    2 x 2     None (0), page (1), access (2), misaligned atomic (3)
``m_ldres_data``            out    2 x 64    Load value, or the faulting virtual address
``m_ldres_pred``            out    2         Result of a launch on a predicted address,
                                             not yet complete
``m_ldvf_valid``            out    2         A load launched on a predicted address has
                                             matched its issued address and is complete
``m_ldvf_tid``              out    2 x 1     Thread
``m_ldvf_rob``              out    2 x 8     ROB index
``m_ldvf_lq_idx``           out    2 x 6     LQ index
==========================  =====  ========  ==========================================

A wakeup in cycle t+1 is followed by exactly one of a cancel in t+3 or a
result in t+4 on the same pipe. A cancelled load comes back later as a
replay, with a new wakeup. A load issued while it still has to wait (for older
store addresses, for an older fence, AMO, LR or SC of its thread to complete,
or for the check of its launch on a predicted address) may enter a pipe, wake
in t+1 and cancel in t+3. An L1 hit and a load forwarded in full from one
older store both give the result in t+4, which is a load-to-use of four
cycles.

A load that crosses an aligned 8-byte boundary runs as two parts in the same
cycle, its low part in pipe 0 and its high part in pipe 1. It gives one
wakeup and one result, both on pipe 0. When only the second part faults, the
faulting address is the first byte of the second part.

A load result is final unless the thread is flushed before the load commits.
You commit loads in program order with ``s_ldcmt_*``.

Loads launched on a predicted address
-------------------------------------

The load-address predictor is the stride predictor of the load-speculation
study (section 3.2), with its init, transient and steady confidence states.
It predicts the virtual address of a load at dispatch. A load whose
prediction is trusted is launched from the LQ on that address before you
issue it, into a load-pipe slot that no issue and no replay claims. When you
issue the load, its real address is compared with the prediction. A load
launched on a predicted address is complete only once that comparison has
matched. Nothing that a launch on a predicted address does changes
architectural state, reports a fault or sends a walk. A launch that misses
the L1 requests its line as a load does.

Table
~~~~~

The table has 256 entries. It is split into 8 partitions of 32 entries, one
per thread and context slot, so an entry is named by its number
``n = 128 t + 32 s + k`` for thread ``t``, context slot ``s`` (``ctx_slot`` of
the thread in the cycle of the dispatch) and set ``k``. A load with PC ``pc``
uses set ``k = pc[5:1] ^ pc[10:6]`` and tag ``pc[17:6]``, so two loads share an
entry and a tag only when ``pc[17:1]`` is equal. A dispatch and a training
update reach only their own partition, so no prediction crosses threads,
privileges or ASIDs.

==================  ======  ====================================================
Entry field         Bits    Meaning
==================  ======  ====================================================
valid               1       Entry holds a PC (cleared by reset and by a context
                            flush of its partition)
tag                 12      ``pc[17:6]`` of that PC
last                64      Last committed address
stride              16      Signed stride, sign-extended to 64 bits when used
state               2       Init (0), transient (1) or steady (2)
synced              1       ``count`` is known to cover every instance in flight
count               7       Counted instances in flight
==================  ======  ====================================================

Every dispatched load is an instance with a record kept in its LQ entry until
it commits or is flushed. A counted record is included in its entry's
``count``, so ``count`` always equals the number of counted records of the
entry, including committed ones that have not trained yet.

==================  ======  ====================================================
Instance field      Bits    Meaning
==================  ======  ====================================================
entry, tag          8, 12   Entry number and tag computed at dispatch
trainable           1       The commit of this instance trains the table
counted             1       The instance is included in its entry's ``count``
recount             1       The instance waits to be counted again after a flush
==================  ======  ====================================================

Dispatch
~~~~~~~~

A load dispatched in cycle d is looked up in cycle d+1 against the table as
it stands at the start of cycle d+1, that is after every update of cycle d,
and its prediction reaches its LQ entry in cycle d+2. The lookup hits when
the entry is valid, its tag matches, and in cycle d the thread's ``ctx_ready``
was high and no context flush cleared the partition. A hit is counted unless
a flush removes the load or a context flush clears its partition in cycle
d+1. A counted load takes the address

    ``last + stride x (count + 1)``

and its record becomes counted. When both dispatch slots of one cycle carry
the same entry and tag, slot 1 takes one stride more, ``last + stride x
(count + 2)``, so the two get consecutive addresses, and both are counted.

A counted load is predicted when its entry is steady and synced, its thread
has no record waiting for a recount, and you did not issue the load in cycle
d or d+1. The LQ entry of a load that is not predicted receives nothing.

Training
~~~~~~~~

Loads train the table in commit order, one cycle after their commit, slot 0
before slot 1 when both commit in one cycle. Only trainable records train.
``A`` is the address that you issued the load with. For a record of entry
``n``:

#. If ``n`` is invalid or its tag differs, the entry is allocated: valid set,
   tag written, ``last = A``, stride 0, init. The entry is cleared (below).
#. Otherwise ``d = A - last`` and ``last`` becomes ``A``. If ``d`` fits in 16
   signed bits and equals the stride, the state steps from init to transient
   or from transient to steady, and steady stays steady. If the record is
   counted, ``count`` drops by one and the entry becomes synced.
#. If ``d`` does not equal the stride, the stride becomes ``d``, or 0 when
   ``d`` does not fit in 16 signed bits, the state goes to init and the
   entry is cleared.

Clearing an entry sets ``count`` to 0 and makes it not synced, and every
record of the entry, including the other training of the cycle, stops being
counted and stops waiting for a recount. Because an entry becomes synced only
when a counted record trains, and every load dispatched since then has been
counted, a synced entry's ``count`` covers every instance in flight, and the
address of the next instance follows from ``last``.

Updates in one cycle apply in this order: the recount step, the trainings,
the counting of the loads looked up in the cycle, the mismatches reported by
address verification, a flush, then a context flush. A mismatch on a record
that was counted at the start of the cycle sets its entry to init. A context
flush of partition ``(t, s)`` clears the valid bits and counts of its 32
entries and clears trainable, counted and recount in every record of those
entries, so loads of a flushed context never train it.

Flush and recount
~~~~~~~~~~~~~~~~~

A flush of thread ``t`` removes records like any LQ entry. A load dispatched
in the cycle of the flush is not removed by it, so you must not dispatch in
that cycle a load that the flush would remove. The flush sets ``count`` to 0
in all 128 entries of thread ``t``, and every surviving record of the thread
that is counted or waits for a recount stops being counted and waits for a
recount. In every cycle the recount step takes the two records with the
lowest LQ indices that wait, counts them and adds them to their entries'
``count``. Loads dispatched during the recount are counted as usual.

Thread ``t`` gets no prediction while any of its records waits for a recount,
so its predictions stop for at most ``LQ_DEPTH / 2`` cycles after a flush (32
on the default build), and the entries come back synced with an exact count.

Launch
~~~~~~

A predicted load is armed for a launch when its prediction arrives while the
load is dispatched and not yet issued, and not in the cycle of its issue. A
prediction whose access would cross an aligned 8-byte boundary is not
armed. It is offered to the pipe arbiter only while it may enter a pipe
under the issue rule of its thread, which covers the dependence prediction,
speculative store bypass disable and an older incomplete fence, AMO or LR
(with or without ``aq``). A load held by that rule is offered as soon as the
rule lets it go. The arbiter gives a launch only a pipe slot that no issue
and no replay takes. An offer that loses stays on offer in the next cycle
while the load may still launch, so a launch takes the first free slot.
Launches do not take part in the 16-cycle starvation count. Among launches
the order is free.

A launch that enters pipe ``p`` in cycle ``t`` drives the wakeup in t+1 with
the load's thread and ROB index. If the launch hits the L1 or forwards in
full from one older store, the result comes in t+4 with ``m_ldres_pred``
set. A launch that misses the L1 requests its line through an MSHR, under
its thread's cap and the other thread's floor, as a load miss does.
It cancels in t+3, waits for the fill, and is launched again when the fill
arrives. In every other case the launch is dropped: it cancels in t+3, sends
no walk, reports no fault, and is not launched again. These cases are a DTLB
miss, a translation that would fault, a miss that may take no MSHR, an error
on the fill, and a partial-overlap, data-wait, page alias or CSB stall. A
flush that removes the load removes its launch like any load in a pipe.

Issue against a launch
~~~~~~~~~~~~~~~~~~~~~~

When you issue a predicted load whose prediction reached its LQ entry before
the issue, the issued address is compared with the prediction in the cycle
after the issue. A mismatch sets the entry's state to init if the record is
still counted.

=========================================  ==========================================
Your issue arrives                         Outcome
=========================================  ==========================================
Before the prediction reaches the LQ       No launch. The load runs as issued.
entry, or in the same cycle
While armed and not yet launched,          The launch is withdrawn. The load runs as
including the cycle of its launch pick     issued and takes a pipe slot.
While the launch waits for its fill        The launch is withdrawn. The load runs as
                                           issued, takes a pipe slot and joins the
                                           launch's MSHR if it misses on that line.
After a launch that was dropped            The load runs as issued.
While the launch is in E0 to E3            The issue is recorded. It may take a pipe
                                           slot, then wakes and cancels. The outcome
                                           waits for the launch, as in the rows below.
After the launch sent its data, address    ``m_ldvf_*`` reports the load complete. No
matches                                    second access is made.
After the launch sent its data, address    A replay request with cause address
differs                                    mispredict (2) names the load, and the load
                                           runs again with its real address.
Launch in flight is dropped or misses      The load runs again with its real address.
afterwards                                 No replay request.
After the launch sent its data, and the    A replay request with cause address
load-load ordering search found it before  mispredict (2) names the load, and the load
its address matched                        runs again with its real address.
=========================================  ==========================================

The completion on ``m_ldvf_*`` comes at the earliest in the second cycle after
the issue, and at most two loads complete per cycle. You may commit a load
that had a result with ``m_ldres_pred`` set only after its ``m_ldvf_*``
report. A result with ``m_ldres_pred`` clear after a mismatch is the load's
real result, subject to the replay request that you must honour first.

A load launched on a predicted address counts as not having read data for
the load-load ordering search from its launch until its address matches. If
the launch is withdrawn, dropped or not trusted, the load counts as unread
until a run of it with its real address reads data. It takes part in the
violation search like any load that has read data. Two events per
thread are counted for the counters: a launch, and an address mismatch of a
predicted load. A load launched again after a fill
counts as a second launch.

Store address and store data
----------------------------

=======================  =====  ========  ==========================================
Signal                   Dir    Width     Meaning
=======================  =====  ========  ==========================================
``s_sta_valid``          in     1         Store address valid
``s_sta_ready``          out    1         Store pipe can take an address
``s_sta_sq_idx``         in     6         SQ index
``s_sta_base``           in     64        Base register value
``s_sta_offset``         in     12        Signed immediate offset
``s_std_valid``          in     1         Store data valid
``s_std_ready``          out    1         High whenever the block is out of reset
``s_std_sq_idx``         in     6         SQ index
``s_std_data``           in     64        Store data, right aligned
=======================  =====  ========  ==========================================

You may send a store's address and data from the cycle after its dispatch,
in either order. AMO and SC operands come on
the data port. A store that crosses an aligned 8-byte boundary holds the
store pipe for two cycles, so ``s_sta_ready`` is low in its second cycle.

Store completion
----------------

=======================  =====  ========  ==========================================
Signal                   Dir    Width     Meaning
=======================  =====  ========  ==========================================
``m_stc_valid``          out    1         Completion valid
``m_stc_tid``            out    1         Thread
``m_stc_rob``            out    8         ROB index
``m_stc_sq_idx``         out    6         SQ index
``m_stc_fault``          out    2         None, page, access or misaligned atomic
``m_stc_data``           out    64        Result of an AMO, LR or SC (SC: 0 success, 1
                                          failure), or the faulting virtual address
=======================  =====  ========  ==========================================

A store is complete when its address and data are both present and its
address did not fault. S0 is the cycle in which ``s_sta`` transfers, and
with a DTLB hit the address is written in S2. The completion is reported no
earlier than the second cycle after the store address was written into the
store queue, which is the cycle after its violation pick, and never before a
replay request that the store causes is visible on ``m_rpl_*``. A completion and the replay request
that its store causes may appear in the same cycle. You must not commit at
or past an operation named by a pending replay request.

Atomics and fences complete only after you commit them, unless their address
faults (see below).

Commit
------

===========================  =====  ========  ==========================================
Signal                       Dir    Width     Meaning
===========================  =====  ========  ==========================================
``s_ldcmt_valid``            in     2         Load commit
``s_ldcmt_lq_idx``           in     2 x 6     LQ index
``s_stcmt_valid``            in     2         Store commit
``s_stcmt_sq_idx``           in     2 x 6     SQ index
``s_stcmt_ready``            out    2 x 1     Thread t may commit up to two stores this cycle
===========================  =====  ========  ==========================================

Commits are in program order within a thread and have no ready of their own
for loads. A load may be committed once its result has been reported. When both load
commit ports carry one thread, port 0 carries the older load. A store
may be committed once it has completed, and only while ``s_stcmt_ready`` of
its thread is high. That ready is registered and is low while the thread has
more than six committed stores waiting in the store queue, so at most eight
ever wait. The two store commit ports are independent. You may commit on
port 1 alone, and the index on a port whose valid is low is ignored.

For an AMO, LR, SC or fence, a commit means that the operation is no longer
speculative and may execute. The block executes it once the thread's
committed stores have drained and then reports its completion. You retire it
after that completion. Until it completes, younger loads of its thread
return no data.

Atomics and fences
------------------

A committed AMO, LR or SC goes to the L1 once every older store of its
thread has been written to the cache. It runs in the cache control pipe on a
line that the L1 holds in E or M, and asks the L2 for ownership (ReadUnique,
or Upgrade from S) when it does not. No younger store of the thread leaves
the store queue and no younger load returns data until the atomic has
completed. Every atomic therefore behaves as if both ``aq`` and ``rl`` were
set, and ``s_disp_st_aqrl`` does not change its execution. A FENCE completes
once the thread's older stores have drained and holds younger loads the same
way, which orders every predecessor set against every successor set.

The completion carries the result on ``m_stc_data``:

=========  =====================================================================
Operation  ``m_stc_data``
=========  =====================================================================
AMO        Memory value before the operation (sign-extended from bit 31 for .W)
LR         Memory value (sign-extended from bit 31 for .W)
SC         0 when the store was written, 1 when it failed
FENCE      0
=========  =====================================================================

An AMO, LR or SC whose address is misaligned or faults in translation
completes with that fault as soon as it is known, which can be before you
commit it. You then take the fault without committing it. A misaligned
atomic completes with the misaligned-atomic fault without reaching the
cache. You may commit an atomic
as soon as its address and operand have been accepted, before that fault can
be reported. A committed atomic that faults leaves the store queue with its
completion, and you then take the fault. When the L2 answers an
atomic's ownership request with the error flag, the atomic completes with an
access fault and the faulting virtual address, memory is not changed and the
sticky store error is not set.

The AMO functions are computed on the access width, so a .W operation
changes only its four bytes. MIN and MAX compare as signed numbers, MINU and
MAXU as unsigned.

Line lock and reservation
~~~~~~~~~~~~~~~~~~~~~~~~~

An AMO reads its line, then writes it in a second pass through the control
pipe. Between the two passes the line is locked. An LR locks its line for a
window that its SC normally ends. While a line is locked:

* A snoop to the line waits, at most 32 cycles behind an AMO and at most 64
  cycles behind an LR, counted from the cycle the snoop reaches the L1.
* The other thread's store drains to the line and the other thread's atomics
  wait.
* The locked way is never chosen as a victim, like a way reserved for a fill.
* The lock is never renewed while a snoop to the line waits, so the snoop
  always gets the line within the bound.

The block holds one lock at a time. An LR or AMO that reads its line while a
snoop to that line waits completes without the lock (LR) or reads again
after the snoop (AMO). An AMO whose lock ran out before its write pass also
reads again, so its write is always atomic. A locked line is marked M, so a
line that an LR obtained by Upgrade is answered as M to a later snoop.

An AMO that has read again for that reason goes ahead of snoops, store
drains and evictions in the cache control pipe until it completes, and while
it waits no snoop, eviction or drain to its set enters the pipe. Only fills
already requested for that set can then hold it back, and at most seven can
be outstanding. Unless a snoop or an eviction takes its line, an AMO
therefore reads its line at most three times.

Each thread has one reservation. LR sets it on its line. It is cleared by
the thread's SC, by a snoop that finds the line (SnoopShared included), by
an eviction of the line, and by a drain, AMO or successful SC of the other
thread to the line. An SC succeeds only with a live reservation on its own
line. A snoop that waits on the LR window never holds off the SC.

The LR window lasts 60 cycles from the LR's read of the line and ends at
most 57 cycles after the LR's completion appears on ``m_stc_valid``. A
committed SC whose address and data are known, with no committed store of
its thread waiting, reaches the line about 7 cycles after its commit, later
only when fills or snoops to other lines take the control pipe first. An SC
that you commit within 48 cycles of its LR's completion therefore reaches
the line inside the window. It succeeds unless the other thread wrote the
line after the LR, whatever the other thread misses to the same set and
whatever snoops arrive for the line, so a constrained LR/SC loop that you
commit this quickly always makes progress. After the window an SC still
succeeds if nothing has cleared the reservation.

Flush
-----

=======================  =====  ========  ==========================================
Signal                   Dir    Width     Meaning
=======================  =====  ========  ==========================================
``s_flush_valid``        in     2 x 1     Flush thread t
``s_flush_rob``          in     2 x 8     Oldest ROB index to remove
=======================  =====  ========  ==========================================

A flush removes, in the cycle it is presented, every uncommitted load and
store of the thread whose ROB index is equal to or younger than
``s_flush_rob``, including operations in the pipes. No result, wakeup, cancel
or completion is reported for a removed operation from the next cycle on.
Wakeups and cancels do not look at the flush of their own cycle: a load
removed in cycle f can still show its wakeup or its cancel in cycle f, and a
load removed in cycle t+3 gives no result in t+4, and its cancel in t+3 is
shown only if the load would have cancelled without the flush.
Committed stores are never removed. A flush also withdraws offers: on the
load-issue, store-address and store-data ports you may drop ``valid`` in the
cycle after a flush that removed the offered operation, even if the offer
was never accepted. A load miss that has already been sent to
the L2 completes there and its line is installed, but no removed load is
woken by it. You may dispatch into the flushed thread again in the next
cycle, within the credits.

Thread context and SFENCE.VMA
-----------------------------

========================  =====  ========  =============================================
Signal                    Dir    Width     Meaning
========================  =====  ========  =============================================
``ctx_priv``              in     2 x 2     Effective data privilege (U 0, S 1, M 3)
``ctx_sv39``              in     2 x 1     satp selects Sv39 (0 selects Bare)
``ctx_asid``              in     2 x 16    satp ASID
``ctx_sum``               in     2 x 1     mstatus.SUM
``ctx_mxr``               in     2 x 1     mstatus.MXR
``s_sfence_valid``        in     1         SFENCE.VMA request
``s_sfence_ready``        out    1         High whenever the block is out of reset
``s_sfence_tid``          in     1         Thread that executed the fence
``s_sfence_va_valid``     in     1         Only entries that map ``s_sfence_va``
``s_sfence_va``           in     64        Virtual address
``s_sfence_asid_valid``   in     1         Only entries of ``s_sfence_asid`` (global entries are kept)
``s_sfence_asid``         in     16        ASID
========================  =====  ========  =============================================

The context inputs are levels. You may change a thread's context only while
that thread has no uncommitted load or store in the block. Translation is
off when ``ctx_sv39`` is low or the effective privilege is M. The physical
address is then bits 55:0 of the virtual address, and an address with any of
bits 63:56 set takes an access fault.

DTLB entries and page walks carry the thread. A lookup hits only an entry of
its own thread with a matching ASID or the global bit, so two threads may use
the same ASID for different page tables. SFENCE.VMA acts on its own thread's
entries only, global entries included. It also cancels the install of every
walk in flight for that thread. The operations that wait for such a walk are
woken and translate again.

Context slots
-------------

Each thread has four context slots, and every predictor table is split into
one partition per thread and slot. A context is the pair of effective
privilege and ASID. The ASID counts only while translation is on
(``ctx_sv39`` high and privilege not M). With translation off the ASID reads
as zero, so M mode is one context whatever ``satp`` holds, and Bare S mode is
a different context from Sv39 S mode with ASID 0.

The context presented on ``ctx_priv``, ``ctx_sv39`` and ``ctx_asid`` in cycle
c selects the thread's slot for cycle c+1:

- a slot that already holds the context is used again;
- otherwise the context takes the lowest-numbered slot that has held no
  context since reset;
- otherwise it takes the least recently selected slot, and that slot's
  partition is flushed in every predictor before it is used.

A slot becomes the most recently selected when the thread moves to it. A
slot is never flushed when it is first used after reset, because its
partitions are still empty.

Partition flushes come from slot reuse and from ``CTX_FLUSH``. Each flush
empties one partition in every predictor in one cycle, because the valid
bits are flops. Pending flushes are served one per cycle in round-robin order
of the bit number 4t+s, starting after the last one served, so a flush is
served at most eight cycles after it becomes pending. A ``CTX_FLUSH`` write
whose access phase is in cycle a makes its partitions pending in cycle a+2,
and they are empty from cycle a+3 when nothing else is pending, and from
cycle a+10 at the latest.

While the partition of a thread's current slot waits for its flush, every
load of that thread looked up in that time waits for all older store
addresses, and its stores are not added to any store set. A flush during
traffic has these effects:

- predictions already delivered to the LQ stay in force;
- a load looked up after the flush finds the partition empty and issues at
  once until the partition is trained again;
- a training update that reaches the partition in its flush cycle is
  dropped, and earlier updates are erased;
- stores already tagged with a store set keep their tag until their address
  is known.

Memory dependence prediction
----------------------------

Each partition holds 128 store-set entries and 128 alias entries. A load or
store with PC ``pc`` uses entry ``k = pc[7:1] ^ pc[14:8]`` of the
partition, so its table entry is ``512 t + 128 s + k`` for thread t and slot
s, and its tag is ``{pc[15] ^ pc[23], pc[14:8] ^ pc[22:16]}``. An entry
whose tag differs from the PC's tag reads as empty. Store sets are numbered
per partition, which gives 32 per context slot.

===================  ==========  ===========================================
Field                Width       Meaning
===================  ==========  ===========================================
Valid, set, tag      1, 5, 8     Store-set entry of a load or store PC
Store distance       3           0 while unknown, else 1 to 7 stores back
Wait confidence      2           0 to 3
Frozen mark          1           The distance stays unknown until the clear
Epoch                1           Flips with the violations that count as fresh
Alias bit, tag       1, 8        Sticky alias entry of a load PC
Violation count      2           Violations of the alias entry's PC, 0 to 2
Dispatch count       6 per set   Stores of each set dispatched per thread
===================  ==========  ===========================================

The rule uses four constants of ``tky_lsu_defs.vh``: a load waits by its set
while its confidence is at least 2 (``TKY_MDP_CONF_WAIT``), a violation
raises the confidence to 3 (``TKY_MDP_CONF_UP``), a held load that meets no
store of its set lowers it by 1 (``TKY_MDP_CONF_DOWN``), and the alias bit is
set by the second violation of its PC in one clear interval
(``TKY_MDP_STICKY``).

Sequence numbers
~~~~~~~~~~~~~~~~

Each thread keeps a dispatch count for each of the 32 set numbers, zero
after reset and never cleared. A store (``TKY_SOP_STORE``, not an atomic or
a fence) dispatched in cycle d joins set j if in cycle d+1 its own store-set
entry has its tag and is valid with set j. It then takes the count of its
thread and set j as its sequence number, and the count steps by one modulo
64. A load whose store-set entry is valid with set j records the count of
its thread and set j in cycle d+1, counting a store of the same cycle d that
is older than the load and joins set j. The distance of an older store of
set j is the load's count minus the store's sequence number, modulo 64, so
the youngest older store of the set is at distance 1. A flush may leave a
count ahead of the stores that survive it, which only lengthens the
distances measured across the flush. A flush of 64 or more stores of the
set can also shorten a distance, which costs at most a violation replay.

Prediction
~~~~~~~~~~

A load dispatched in cycle d is looked up in cycle d+1, in the partition of
its thread's slot in cycle d+1 and against the tables as they stand at the
start of that cycle. Its prediction reaches its LQ entry in cycle d+2, and
until then the load waits for every older store address of its thread. A
load whose LQ entry is released before cycle d+2 gets none. The prediction
tells the load which older stores of its thread it must wait for. The load
waits for the first case below that applies.

================================================  ======================================
Case at lookup                                    The load waits for
================================================  ======================================
SSBD bit 4t+p is set, for thread t and the        Every older store address
privilege p in effect at dispatch
The partition of the slot waits for a flush       Every older store address
A training read took the load's read port in      Every older store address
cycle d (see below)
The load's store-set entry has its tag and is     Every older store of set j at the
valid with set j, and its confidence is at        recorded distance or further back
least 2 or its alias entry has its tag and the    whose address is still unknown in
alias bit set                                     cycle d+2, or every older store of
                                                  set j while the distance is unknown
The load's alias entry has its tag and the alias  Every older store address
bit set
None of the above                                 Nothing, the load may issue at once
================================================  ======================================

A load whose store-set entry is valid but whose confidence is below 2 and
whose alias bit is clear issues at once. The alias bit alone holds only a
load whose store-set entry was never trained or has been taken by another
PC.

A store joins its set as described above, and it stays in the set until its
address is known without a TLB miss or a fault, or until its SQ entry is
released, so a store whose address faults stays in its set until its entry
is released.

Learning from the load pipes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load is held by its set when its prediction in cycle d+2 makes it wait for
at least one store of set j whose address is still unknown. The first outcome of a held load on a load pipe
in cycle w trains its store-set entry in cycle w+3. An outcome is a result
written back in E3 or a park on a store that the load partly overlaps or
whose data is missing. When that store (the forward source of either part,
or the store parked on) joined set j and its distance is at least the
recorded distance, or the distance is unknown, the outcome changes no
confidence. It records the store's distance, saturated at 7, if the entry's
distance is unknown in cycle w+3 and the entry is not frozen, so the first
held instance after a violation or a clear sets the distance and later ones
keep it. Any other outcome lowers the confidence by 1, down to 0. Other parks keep the load held. Launches on a predicted
address do not train. The update is dropped when the entry no longer holds
the load's tag or is not valid in cycle w+3, in a clear cycle, and in a
flush of the partition. Two lowerings of one entry in one cycle lower it
twice.

Training by violations
~~~~~~~~~~~~~~~~~~~~~~

Each violation trains the partition of its load. The load and the store must
belong to the same thread and have been looked up in the same partition,
otherwise the violation trains nothing. Any other violation picked in cycle
p is accepted unless one was accepted in cycle p-1. Because each update
writes two entries, this leaves the tables one update every other cycle. An
accepted violation reads both tables in cycle p+1 and updates them in cycle
p+2, so loads dispatched in cycle p+2 or later see the update. The read in
cycle p+1 takes the read ports of both load dispatch slots, so loads
dispatched in that cycle wait for every older store address. A store dispatched in that
cycle keeps its port, because a store left out of its set would let the
loads of the set pass it.

In the update cycle the store-set entries of the load and the store take the
merged set and the tag of their own PC. A store-set entry that holds another
PC's tag is replaced, and when the load and the store use the same
store-set entry, it takes the store's tag. The load's entry gets an unknown
distance and a confidence of 3, unless the load and the store use the same
entry. The merged set is the lower of the two set numbers when both
store-set entries are valid and have their tags, and the set of the one that
does when one does. When neither does, the pair opens a new set with the
number held by the partition's set counter, which is zero after reset and
steps by one, modulo 32, for every set opened. Other members of a
merged-away set keep their number. An update in a clear cycle finds both
entries empty.

The alias entry of the load counts the violations of one PC. When its bit is
clear or its tag is the load's, the load takes it: the entry takes the
load's tag, the count starts again from zero if the tag was another PC's,
and the count steps by one, up to 2. The bit is set when the count reaches
2. An alias entry whose bit is set with another PC's tag is left as it is
until the clear.

A violation is fresh when the load, at its lookup in cycle d+1, found its
store-set entry valid with its tag (and its read port not lost to
training), and the entry's epoch then equals its epoch at the start of the
update cycle. In the update cycle the entry's epoch flips when the
violation is fresh, when the alias entry's count was zero before it (after
a clear, or when the load takes the entry from another PC), or when
another PC's alias bit holds the entry. The clear and a flush of the
partition set every epoch to zero. When the load's own alias bit was
already set before a fresh violation, its store-set entry is also frozen:
the distance stays unknown, so the load waits for its whole set, until the
clear or a flush of the partition. A violation that is not fresh freezes
nothing. A raise and a lowering of one entry in one cycle leave the
confidence at 3 and the distance unknown.

Both tables of every partition, with their distances, confidences and
violation counts, are cleared every ``CLEAR_INTERVAL`` cycles.
A counter starts at zero after reset and counts every cycle. A clear happens
in the cycle in which the count plus one reaches ``CLEAR_INTERVAL``, and the
count then starts again from zero. A new interval takes effect from the
cycle after the write's access phase and does not restart the count, so an
interval no greater than the count plus one clears in the first cycle in
which it is in effect. With
``CLEAR_INTERVAL`` zero nothing is cleared and the count stays at zero. After
reset the first clear is in cycle 50,000. A training update written in a
clear cycle is applied after the clear and survives it.

``SSBD`` applies to loads dispatched in the access phase of the write or
later. Loads dispatched earlier keep their predictions. Because the SSBD
prediction makes a load wait for every older store address, it also holds a
load launched on a predicted address.

Replay request
--------------

=======================  =====  ========  ==========================================
Signal                   Dir    Width     Meaning
=======================  =====  ========  ==========================================
``m_rpl_valid``          out    2 x 1     Replay request of thread t
``m_rpl_rob``            out    2 x 8     Oldest operation to re-execute
``m_rpl_cause``          out    2 x 2     Order violation (0), load-load order (1),
                                          address mispredict (2), reclaim (3)
=======================  =====  ========  ==========================================

The request is a level. It stays up, and moves only to an older operation,
until you flush the thread at or before ``m_rpl_rob``. You must respond with
a flush of the thread from that operation, inclusive, at most 16 cycles
after the request first appears or moves to an older operation, and you
must commit nothing at or past the operation it names while it is pending.
The 64-cycle floor bound of `Sharing between threads`_ assumes this response
time. The request is still visible in the cycle of your flush and is gone
from the next cycle, unless a new cause has named an operation that the
flush did not remove. A request names only operations that are uncommitted
when it becomes visible, and a request visible in the cycle of a flush may
name an operation that the flush removes.

An order violation (cause 0) is raised when a store address resolves and a
younger load of the same thread has already read bytes that the store
writes. ``m_rpl_rob`` then names the oldest such load, two cycles after the
store's address write (S2), and the store's completion comes no earlier.
A load is not a violator when every overlapping part of it took its bytes
from a store that is younger than the resolving store. A part forwarded from
a committed store, or from the committed store buffer, counts as older than
every uncommitted operation. An address mispredict (cause 2) is raised as
`Loads launched on a predicted address`_ describes, and a reclaim (cause 3)
as `Sharing between threads`_ describes.

When several causes name operations of one thread, the request names the
oldest of them. Between causes that name the same operation, the held
request is kept, and otherwise the lower cause number is reported.

Load-load order
~~~~~~~~~~~~~~~

The block raises a replay with cause load-load order (1) to keep two loads of
one thread to overlapping bytes in coherence order. The search runs when a
64-byte line may change under loads that have already read it:

* a SnoopInvalidate that hits the line, or a SnoopShared that finds it in E
  or M,
* an eviction of the line,
* a write of the line by the other thread (a store drained from its CSB, an
  AMO or a successful SC). A thread's own writes start no search.

The search finds every load of the affected threads that has read data of the
line from the cache or from a forward, including loads still in a load pipe.
A load found is named by a request when an older operation of its thread
counts as unread. These operations count:

* a load that has not read data, unless its line is known and is not the
  searched line,
* a load launched on a predicted address, as `Loads launched on a predicted
  address`_ describes,
* a FENCE, AMO or LR that has not completed.

A load's line is known once a run of it has been translated in a load pipe.
The search compares the set index and the low ten page-number bits (physical
address bits 21:6), so a load on another line that shares these bits still
counts. A load over two lines counts until it has read data. When a snoop
and a write search one cycle together, a load on either line counts for
both. ``m_rpl_rob`` names the oldest load found in that search, unless an
older request is already held. The request is visible no later than the
cycle before any older load that reads the changed line returns its result,
so you see it before you could commit the younger load.

A found load that was launched on a predicted address and has not matched is
discarded, whatever is older. It never completes from that launch. When you
issue it, it runs again with its real address, and if its launch had sent
data, a replay request with cause address mispredict (2) names it. This
keeps address-dependency order, because the older load that produces its
address may be unread on another line. A discarded load is also named with
cause load-load order (1) when the rule above names it.

The search works on whole lines and does not know which value the older load
will read, so you can see this cause for loads that would have kept a legal
value, and for loads of other bytes of the line. Each such replay is legal.
What you never see is two committed loads of one thread to one address whose
values are in the opposite order of the writes to that address.

Faults
------

=========================================================  ===================
Case                                                       Result
=========================================================  ===================
Sv39 address whose bits 63:39 differ from bit 38           Page fault
Invalid PTE, permission failure, A clear                   Page fault
Store to a page with D clear and the walker refuses        Page fault
Walker access fault                                        Access fault
Error response on a load's fill                            Access fault
Bare address with any of bits 63:56 set                    Access fault
Misaligned AMO, LR or SC                                   Misaligned atomic
Error on an atomic's ownership request                     Access fault
Error on a committed store's ownership request             Sticky store error
=========================================================  ===================

A load or LR needs R, or X with MXR. A store, SC or AMO needs W. A user page accessed from S
needs SUM, and a supervisor page accessed from U faults. A store that finds
D clear asks the walker again with write intent, and the walker returns the
updated entry or a fault. A load's fault is reported on its result port, a
store's on the completion port, with the faulting virtual address in both
cases. A committed store whose ownership request returns an error is not
written. The block sets the sticky store error with the line address and
raises ``err_irq`` when enabled.

L2 interface
------------

The L1 talks to a private, inclusive L2 over five channels with 64-byte lines
and 32-byte beats. Lines are named by physical address bits 55:6. Requests
and their responses are tagged: a read or upgrade by the MSHR number, a
write-back by the write-back buffer entry number.

Request (L1 to L2)
~~~~~~~~~~~~~~~~~~

=======================  =====  ==========================================
Signal                   Width  Meaning
=======================  =====  ==========================================
``m_l2_req_valid``       1      Request beat valid
``m_l2_req_ready``       1      L2 accepts the beat
``m_l2_req_op``          2      ReadShared (0), ReadUnique (1), Upgrade (2), WriteBack (3)
``m_l2_req_id``          4      MSHR number, or buffer entry for WriteBack
``m_l2_req_addr``        50     Line address
``m_l2_req_data``        256    WriteBack data beat, lower half of the line first
``m_l2_req_last``        1      Last beat (always high for a read or upgrade)
=======================  =====  ==========================================

A WriteBack sends two beats back to back with the same header, the second
with ``m_l2_req_last`` high. No other request is placed between them.

Response (L2 to L1)
~~~~~~~~~~~~~~~~~~~

=======================  =====  ==========================================
Signal                   Width  Meaning
=======================  =====  ==========================================
``s_l2_rsp_valid``       1      Response beat valid
``s_l2_rsp_ready``       1      L1 accepts the beat
``s_l2_rsp_op``          2      Data (0), UpgradeAck (1), WriteBackAck (2)
``s_l2_rsp_id``          4      Identifier of the request
``s_l2_rsp_state``       2      Granted state for Data (S 1, E 2, M 3)
``s_l2_rsp_error``       1      The request failed
``s_l2_rsp_data``        256    Data beat, lower half of the line first
``s_l2_rsp_last``        1      Last beat
=======================  =====  ==========================================

Data has two beats. UpgradeAck and WriteBackAck have one. The beats of one
Data response are consecutive on the channel. A response to ReadShared grants
S or E, to ReadUnique E or M. Out of reset the L1 holds ``s_l2_rsp_ready``
low for at most 4 cycles in a row, whatever the state of the request and
snoop channels, and the ready never depends on ``s_l2_rsp_valid``.

Snoop (L2 to L1) and snoop response (L1 to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  =====  ==========================================
Signal                     Width  Meaning
=========================  =====  ==========================================
``s_l2_snp_valid``         1      Snoop valid
``s_l2_snp_ready``         1      L1 accepts the snoop
``s_l2_snp_op``            1      SnoopShared (0), SnoopInvalidate (1)
``s_l2_snp_addr``          50     Line address
``m_l2_srsp_valid``        1      Snoop response beat valid
``m_l2_srsp_ready``        1      L2 accepts the beat
``m_l2_srsp_op``           1      Ack (0), AckData (1)
``m_l2_srsp_state``        2      State the L1 held before the snoop: I 0,
                                         S 1, E 2, M 3. A line found only in the
                                         write-back buffer is reported as M, or
                                         as S or I once a SnoopShared or a
                                         SnoopInvalidate has taken it
``m_l2_srsp_addr``         50     Line address of the snoop answered
``m_l2_srsp_data``         256    Data beat of AckData, lower half first (zero with Ack)
``m_l2_srsp_last``         1      Last beat
=========================  =====  ==========================================

SnoopShared leaves the line in S at most. SnoopInvalidate leaves it Invalid.
The L1 answers with AckData (two beats) when it held the line in M, or when
the line sits dirty in the write-back buffer and no earlier snoop has taken
it, and with Ack otherwise. Snoop responses come in the order of the
snoops.

Grant ack (L1 to L2)
~~~~~~~~~~~~~~~~~~~~

=========================  =====  ==========================================
Signal                     Width  Meaning
=========================  =====  ==========================================
``m_l2_gack_valid``        1      Grant ack valid
``m_l2_gack_ready``        1      L2 accepts it
``m_l2_gack_id``           4      MSHR number of the Data or UpgradeAck
=========================  =====  ==========================================

Protocol rules
~~~~~~~~~~~~~~

These rules bind both sides. The testbench's L2 model checks the L1 side.

* At most one read or upgrade per line is outstanding from the L1. A read is
  not sent for a line while its write-back is outstanding.
* A grant ack follows every Data and every UpgradeAck, including those with
  the error flag, exactly once.
* The L2 sends no snoop for a line between its Data or UpgradeAck and the
  matching grant ack, and keeps at most one snoop per line outstanding.
* The L1 holds a grant ack until a load or store drain of the MSHR's thread
  has used the line, and for at most 16 cycles after the install. A line
  that other cores keep writing therefore still serves its waiter.
* Grant acks are offered in the order of the installs and errored responses
  they answer. An ack is offered no later than 16 cycles after its install,
  or, when the L2 has not yet taken an older ack by then, in the cycle after
  it takes the last of them. This holds however long you hold
  ``m_l2_gack_ready`` low.
* A snoop that finds the line only in the write-back buffer is answered with
  the buffer's data. The L2 treats the WriteBack of that line that follows as
  stale and drops its data, and still answers it with WriteBackAck.
* Data with the error flag is never installed. Its loads take access faults,
  and a store drain waiting on it sets the sticky store error.
* An Upgrade whose shared copy was snooped away before the L2 ordered the
  Upgrade is answered with Data.
* The L1 never makes a response wait on a request or on a snoop.
* The L1 handles one snoop at a time. While the cache control pipe has no
  other work, no lock holds the line and ``m_l2_srsp_ready`` is high, it
  takes each snoop no later than 6 cycles after the one before. Flushing
  every line that you record for the L1 therefore takes at most 6 cycles a
  line.
* A clean line is evicted without a message. The L2 therefore treats a
  ReadShared or ReadUnique from the requester it records as owner as a
  dropped clean copy, recalls nothing and answers from its own data, which
  is current because a dirty victim always leaves through a WriteBack.
* A WriteBack is stale when the L2 no longer records the L1 as owner of the
  line. A SnoopShared answered from the write-back buffer leaves the buffered
  copy shared, so a later SnoopInvalidate of that line is answered with Ack.
* The L2 serializes each line. It answers no request for a line while a
  snoop of that line is open and holds such a request back. Because the L1
  answers snoops and sends grant acks without waiting for its requests, this
  cannot deadlock.
* UpgradeAck grants E. The store drain or atomic that asked for it then makes
  the line M without a further message. An Upgrade answered with an error
  leaves the shared copy in place.

TLB miss port
-------------

=========================  =====  ==========================================
Signal                     Width  Meaning
=========================  =====  ==========================================
``m_tlb_req_valid``        1      Walk request valid
``m_tlb_req_ready``        1      Walker accepts it
``m_tlb_req_id``           1      Walk slot (0 or 1)
``m_tlb_req_tid``          1      Thread, which selects that thread's satp
``m_tlb_req_vpn``          27     Virtual page number (VA bits 38:12)
``m_tlb_req_asid``         16     ASID
``m_tlb_req_write``        1      Write intent: set D if the page is writable
``s_tlb_rsp_valid``        1      Walk response valid
``s_tlb_rsp_ready``        1      High whenever the block is out of reset
``s_tlb_rsp_id``           1      Walk slot
``s_tlb_rsp_fault``        2      None (0), page fault (1), access fault (2)
``s_tlb_rsp_ppn``          44     PPN of the leaf
``s_tlb_rsp_size``         2      4 KiB (0), 2 MiB (1), 1 GiB (2)
``s_tlb_rsp_perm``         8      Leaf PTE bits 7:0 (V R W X U G A D)
=========================  =====  ==========================================

At most two walks are outstanding, one per slot, and a slot is reused only
after its response. Responses may return in any order. The walker sets A on
every walk and D on a walk with write intent to a writable page. A miss to a
page that is already being walked for the same thread waits for that walk
instead of sending a new one. A load or LR that misses on a page being
walked with write intent waits for that walk to finish and then translates
again, so it never takes that walk's fault.

Register port
-------------

The register port is APB with a 12-bit address and 32-bit data. PREADY is
high whenever the block is out of reset, so every access takes two cycles.
A write that names no register, writes a read-only register, or breaks a
partition rule is refused: PSLVERR is high and the register keeps its value.
A read of an unknown address returns zero with PSLVERR. An address with bit
1 or 0 set is unknown.

=======================  =====  ========  ==========================================
Signal                   Dir    Width     Meaning
=======================  =====  ========  ==========================================
``s_apb_psel``           in     1         PSEL
``s_apb_penable``        in     1         PENABLE
``s_apb_pwrite``         in     1         PWRITE
``s_apb_paddr``          in     12        PADDR, byte address of a 32-bit register
``s_apb_pwdata``         in     32        PWDATA
``s_apb_pready``         out    1         PREADY, high whenever ``rst_n`` is high
``s_apb_prdata``         out    32        PRDATA
``s_apb_pslverr``        out    1         PSLVERR
``err_irq``              out    1         Store error interrupt, a level
=======================  =====  ========  ==========================================

With ``THREADS`` = 1, an access to a thread-1 partition register or
counter is refused and reads zero, and the thread-1 bits of ``SSBD`` and
``CTX_FLUSH`` are ignored and read zero.

=========  ====================  ======  ============================================
Offset     Name                  Access  Contents
=========  ====================  ======  ============================================
0x000      ``ID``                RO      0x544B0100: bits 31:16 hold 0x544B ("TK"),
                                         bits 15:8 the major version (1) and bits
                                         7:0 the minor version (0)
0x004      ``CTRL``              RW      Bit 0: store error interrupt enable
0x008      ``STATUS``            RO      Bits 1:0: MSHR floor pending, per thread
0x00C      ``SSBD``              RW      Bit 4t+p: store-bypass disable, thread t,
                                         privilege p (U 0, S 1, M 3). Bits 4t+2
                                         read zero
0x010      ``CLEAR_INTERVAL``    RW      Predictor table clear interval in cycles,
                                         32 bits (reset 50,000, zero disables)
0x014      ``CTX_FLUSH``         WO      Bit 4t+s: flush context slot s of thread t,
                                         reads zero
0x018      ``ERR_STATUS``        RW1C    Bit 0: sticky store error. Bit 1 keeps the
                                         thread of the last captured error
0x01C      ``ERR_ADDR_LO``       RO      Line address of the store error, bits 31:6
                                         of the physical address in bits 31:6
0x020      ``ERR_ADDR_HI``       RO      Physical address bits 55:32
0x024      ``IRQ_ENABLE``        RW      Bit 0: raise ``err_irq`` on a store error
0x040      ``T0_LQ_PART``        RW      Thread 0 LQ floor (bits 6:0), cap (bits
                                         22:16). Other bits of every partition
                                         register read zero and are ignored
0x044      ``T0_SQ_PART``        RW      Thread 0 SQ floor and cap
0x048      ``T0_MSHR_PART``      RW      Thread 0 MSHR floor and cap
0x050      ``T1_LQ_PART``        RW      Thread 1 LQ floor and cap
0x054      ``T1_SQ_PART``        RW      Thread 1 SQ floor and cap
0x058      ``T1_MSHR_PART``      RW      Thread 1 MSHR floor and cap
0x100      ``T0_COUNTERS``       RO      Twenty 64-bit event counters of thread 0
0x200      ``T1_COUNTERS``       RO      Twenty 64-bit event counters of thread 1
=========  ====================  ======  ============================================

``err_irq`` is high while ``ERR_STATUS`` bit 0 and ``IRQ_ENABLE`` bit 0 are
both set. ``CTRL`` bit 0 is an alias of ``IRQ_ENABLE`` bit 0.

Partition registers reset to these values:

=========  ===========  =====================
Pool       Floor        Cap
=========  ===========  =====================
LQ         8            ``LQ_DEPTH``
SQ         8            ``SQ_DEPTH`` - 8
MSHR       2            ``MSHR_COUNT``
=========  ===========  =====================

A partition write is refused when the new floor exceeds the new cap, when the
two threads' floors together exceed the pool, when an SQ floor exceeds
``SQ_DEPTH`` - 8, or when a cap exceeds the pool.

Event counters
--------------

Counter ``n`` of thread ``t`` sits at ``0x100 + 0x100 t + 8 n``, low word
first. Each counter is 64 bits wide, wraps to zero after 2^64 - 1, and is
cleared by reset only. Writes are refused. Every event of a cycle is
counted, so two loads of one thread that complete in one cycle add two. An
event reaches its counter two cycles after the cycle in which it happens.

Reading the low word latches the high word of the same counter. A read of
that counter's high word then returns the latched value, so a low-word read
followed by a high-word read gives the 64-bit value of one cycle, even when
other accesses come between them. The latch holds one counter, the one whose
low word was read last. A high-word read of any other counter returns its
current high word. ``tky_read_counter()`` in ``tky_lsu_regs.h`` reads in
this order.

==  ========================  ==============================================
n   Name                      Counts
==  ========================  ==============================================
0   ``LOAD_DONE``             Loads completed with data
1   ``STORE_CMT``             Stores committed, not counting fences and
                              atomics
2   ``LOAD_MISS``             Loads that missed in the L1
3   ``STORE_MISS``            Store drains that needed ownership
4   ``RPL_ORDER``             Replays for an order violation
5   ``RPL_LDLD``              Replays for load-load order
6   ``FWD``                   Loads forwarded from a store
7   ``DTLB_MISS``             DTLB misses that started or joined a walk
8   ``RPL_ADDR``              Replays for an address misprediction
9   ``RPL_RECLAIM``           Replays for a reclaim
10  ``LOAD_EARLY``            Loads issued before every older store address
                              of the thread was known
11  ``LOAD_HELD``             Loads whose prediction in cycle d+2 makes
                              them wait for at least one older store of
                              the thread whose address is still unknown:
                              a store of the load's set, or any older
                              store (SSBD, context slot not ready, alias
                              bit without a set, or a prediction read
                              lost to training)
12  ``PRED_LAUNCH``           Loads launched on a predicted address
13  ``ADDR_MISPRED``          Predicted addresses that did not match
14  ``SNOOP``                 Snoops taken from the L2, counted in the
                              counters of both threads
15  ``AMO``                   AMOs executed
16  ``SC_FAIL``               SC instructions that failed
17  ``RECLAIM_REQ``           Reclaim requests raised against the thread
                              (see `Sharing between threads`_)
18  ``LQ_NO_CREDIT``          Cycles in which the thread had no load
                              credit, from the second cycle after reset
19  ``SQ_NO_CREDIT``          Cycles in which the thread had no store
                              credit, from the second cycle after reset
==  ========================  ==============================================

``RPL_RECLAIM`` counts the reclaim replays that reach the replay port, and
``RECLAIM_REQ`` every request that the allocator raises. A request that
names an operation which is already pending, or that loses to an older
replay, is counted by ``RECLAIM_REQ`` only. ``LOAD_EARLY`` counts a load (a split load once) in
the cycle after it enters a load pipe, from an issue port, a replay or a
launch on a predicted address, when in that cycle an uncommitted store of
its thread that is older than the load still has an unknown address. An
issued load that the LQ holds in E1 on its issue rule is not counted.

Sharing between threads
-----------------------

The LQ, SQ and MSHRs are shared pools. Each thread has a floor and a cap per
pool. A thread may take an entry only while it is below its cap and the pool
keeps enough free entries for the other thread to reach its floor. An MSHR
credit offered in one cycle counts as taken in the next only for the misses
of its thread that reached the MSHRs in that cycle, so a thread that sends
no miss sees the same MSHR credit in every cycle. When both threads may take
the last free MSHRs, a thread whose miss was refused keeps the priority
until it takes an MSHR, for at most 32 cycles. A floor or cap write takes
effect for new allocations from the second cycle after the write's access
phase.

A thread below its floor gets a credit within 64 cycles, counted from the
floor or cap write, or from the commit or flush that leaves the thread below
its floor. A floor
raise or a cap cut can leave the other thread holding entries that the
thread below its floor needs. The allocator then raises a replay request
with cause reclaim for the holding thread's youngest uncommitted LQ or SQ
entries, exactly enough of them to cover the shortfall, and the thread below
its floor gets its credit once you flush them. The bound assumes the flush
response time of `Replay request`_ (16 cycles), and the steps add up as
follows.

=============================================  ======================
Step                                           Cycles, at most
=============================================  ======================
Shortfall seen by the allocator                3
Search for the youngest entries to reclaim     18
Request registered on ``m_rpl_valid``          1
Your flush                                     16
Entries released and counted free              5
Credit registered                              2
Total                                          45
=============================================  ======================

The table gives the path of one shortfall. When a second write raises the
shortfall while the search for the first is under way, the second search
starts when the first ends, which adds up to 18 cycles, and the whole stays
within 64. A search runs on through a flush of the holding thread, so a search that
such a flush meets may still name the shortfall counted when it started,
which frees more entries than needed. A new
search starts only six cycles after such a flush, once the freed entries are
counted, so a flush that frees fewer entries than asked for is followed by a
new request. A search during which the holding thread dispatched is dropped
and repeated, because a flush would also take the new entries. The holding
thread can only dispatch once the shortfall is gone. Every LQ entry is
uncommitted. A thread holds
at most eight committed SQ entries, which is why an SQ floor may be at most
``SQ_DEPTH`` - 8, and why a reclaim can always free an SQ entry.

An MSHR cannot be taken back from the L2, so a raised MSHR floor is met as
the other thread's misses complete. ``STATUS`` bit t is set while thread t
holds fewer MSHRs than its floor and fewer MSHRs are free than it lacks.
From the second cycle after the write's access phase, the other thread
takes no MSHR that the thread below its floor needs, so each MSHR that frees
goes to that thread.
A miss of the thread below its floor that waits for an MSHR is sent as a
read request no later than 64 cycles after the last beat of the Data
response that frees an MSHR. The bound holds while the L2 takes grant acks
and requests in the cycle they are offered and sends no snoop, and while the
miss has a clean or invalid victim. It is made up of the figures given
elsewhere in this guide and in the microarchitecture guide.

=============================================  ======================
Step                                           Cycles, at most
=============================================  ======================
Fill written, from the last Data beat          8
Grant ack offered, which frees the MSHR        16
MSHR counted free and its credit registered    7
Waiting load woken, offered and picked         20
Load from E0 to its MSHR in E3                 3
Victim eviction and read request               6
Total                                          60
=============================================  ======================

The fill waits at most four cycles for the response buffer to reach the
control pipe and then passes C0 to C3. The pick includes the 16-cycle
starvation rule of the load pipes.

Once the L2 has delivered the responses it needs, each thread's oldest
uncommitted load completes, faults or is named by a replay request within
256 cycles, provided you keep committing that thread's completed operations. For a
load held by a page alias or a CSB stall, these responses include the
ownership fills of its thread's committed stores up to the one it waits on,
because each thread's CSB drains in order.

Where requests meet
-------------------

This section gives the outcome wherever two requests can meet on one address
or one resource. Where it says the order is free, either outcome is legal and
a testbench must accept both.

===============================================  ===================================================
Case                                             Outcome
===============================================  ===================================================
Store address resolves while a younger load of   An overlapping load in E1 or E2 is sent back to
the thread is in a pipe or has read data         the LQ with a cancel and runs again at once, so
                                                 it gives no result from that pass. A load in E3
                                                 or later that read bytes the store writes is
                                                 named by an order-violation replay request,
                                                 unless its overlapping parts came from younger
                                                 stores.
Store commit while a younger load of the thread  The load sees the store. The committed store stays
reads the same bytes (load in E1 or E2)          searchable in the SQ for two cycles after it is
                                                 copied into the CSB.
CSB drain writes the cache while a load reads    The load sees the store, either from the CSB or
the same bytes                                   from the cache. No load reads a set in the cycle
                                                 the control pipe writes it, and the CSB entry is
                                                 freed only after its write.
Fill and load to one set                         The load reads either before or after the fill's
                                                 write, never in its cycle. A load that missed on
                                                 the line just filled replays at once.
Two pipes miss on one line in one cycle          One request. Both loads wait on the same MSHR when
                                                 they belong to one thread. Across threads, the
                                                 second thread takes its own MSHR, which sends
                                                 nothing until the first fill lands.
Two threads on one line                          No forwarding and no miss merging across threads.
                                                 Each thread's stores reach the cache in its own
                                                 program order. The interleaving of the two
                                                 threads is free.
Snoop against an MSHR in flight                  The snoop is answered from the cache's current
                                                 state. The MSHR's response installs afterwards.
Snoop against the write-back buffer              The first snoop is answered with the buffer's
                                                 data (AckData, prior state M), and later snoops
                                                 of the line with Ack. The later WriteBack is
                                                 stale at the L2.
Snoop against an AMO lock or LR window           The snoop waits, at most 32 cycles behind an AMO
                                                 and 64 behind an LR. It then finds the line in
                                                 M. A snoop that finds the line clears the
                                                 reservation.
SC while a snoop to its line waits on the LR     The SC goes first and succeeds. The snoop then
window                                           sees the SC's data.
Drain of one thread to a line the other thread   The drain waits for the lock to end. A drain
has locked or reserved                           that writes a reserved line clears the
                                                 reservation.
Atomics of both threads                          One lock at a time. The other thread's atomic
                                                 waits until the lock ends, and the threads
                                                 alternate when both are ready.
Miss to the set of a locked line                 The locked way is not a victim. A miss whose
                                                 set has no other usable way waits for the lock
                                                 to end.
Snoop, fill or eviction waiting while drains     No new drain to that set enters the control pipe
keep coming to the same set                      until the waiting operation has entered it. Two
                                                 drains may still pass a waiting snoop or eviction,
                                                 never a fill: the drain whose ownership fill has
                                                 just landed, and a drain refused 15 cycles in a
                                                 row.
Drain, AMO or SC by one thread on a line that    Specified rule: executed loads of the other thread
the other thread has loaded                      to that line are searched like a snoop
                                                 invalidation.
Flush against loads in the pipes                 Removed loads produce no result and no LQ update.
                                                 A miss already sent completes and installs.
Flush against a committed store                  The store is kept.
Flush against store data or address arriving     An operation for a removed SQ entry that arrives
for a removed entry                              in the flush cycle or later is ignored. You must
                                                 not send one after the flush.
Floor or cap write while both threads run        Takes effect for the next allocation. Entries
                                                 already held are kept. A raised MSHR floor may be
                                                 pending.
Predictor clear in the cycle of a violation      The update is written two cycles after the
update                                           violation pick. If a clear falls in that cycle,
                                                 the update is applied after the clear and
                                                 survives it.
Context flush in the cycle of a violation        The update to that partition is dropped.
update
Context flush while loads of the context wait    Delivered predictions stay in force. Loads
                                                 looked up while the flush is pending wait for
                                                 every older store address.
Reset in mid-traffic                             Every queue, MSHR and buffer entry is dropped.
                                                 The L2 and TLB models are reset with the block.
                                                 The first access after reset is accepted.
===============================================  ===================================================

Reset
-----

``rst_n`` resets the whole block in one clock domain. From the first rising
edge of ``clk`` with ``rst_n`` low, every ready and every valid output is low
and every queue is empty. Before that edge the outputs are undefined. Reset
clears every control flop, the MESI and PLRU bits, the DTLB valid bits, the
registers (to the values above) and the counters. RAM contents are not
reset, because the MESI bits mark every line Invalid. The L2 and TLB sides
share ``clk`` and ``rst_n`` and must be reset with the block. An access
presented in the first cycle after ``rst_n`` rises is accepted within the
credits, which are valid from the second cycle.

Limits of this release
----------------------

This release disambiguates speculatively with the memory dependence
predictor and launches steady-state loads on predicted addresses. The
violation search raises order-violation replays, the load-load ordering
search raises load-load order replays on snoops, evictions and the other
thread's drains, the allocator raises reclaim replays, and address
verification raises address-mispredict replays. The README lists every
limit.
