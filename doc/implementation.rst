Tokay-LSU implementation
========================

Tokay-LSU is implemented on ASAP7 at 400 MHz with the OpenROAD flow scripts
(ORFS) in ``$FLOW_HOME``. The whole block is too large for one synthesis or
one routed run on the project's machines, so it is synthesized and laid out
unit by unit. Each unit is a module meant to stay within 40,000 cells
that is mapped and placed alone against port budgets that leave room for the unit on the
other side of every boundary. The unit netlists are then joined into one
netlist of ``tky_lsu``, which is timed as a whole and simulated at gate level.

Every figure in this guide names the make target that measured it and the
commit of the RTL it was measured on.

Units
-----

``syn/units.mk`` holds three lists.

=================  ============================================================
List               Contents
=================  ============================================================
``SYNTH_UNITS``    Modules mapped alone by ``make synth`` of the whole block,
                   largest first so that two at a time finish together
``SYNTH_PARENTS``  Modules that hold only unit instances and wires. They are
                   mapped with the top, the units standing in as blackboxes.
``PNR_UNITS``      Modules laid out alone by ``make pnr``, smallest first, and
                   a comment naming each module that is not laid out alone
                   with its reason
=================  ============================================================

When you split a unit, move it from ``SYNTH_UNITS`` to ``SYNTH_PARENTS`` and
add its children to ``SYNTH_UNITS`` and ``PNR_UNITS``. A split is cut at
pipeline registers, so every path between two children starts or ends at a
flop.

Every RAM is an instance of ``tky_ram_1r1w``. When ``TKY_ASAP7_MACROS`` is
defined, as ``syn/config.mk`` does, the wrapper builds an array of more than
4,096 bits from ``fakeregfile_128x64`` tiles when its depth is a multiple of
128, and from ``fakeregfile_64x64`` tiles otherwise. A smaller array stays in
flops unless the instance sets the parameter ``MACRO`` to 1, which maps it to
tiles as well. ``tky_lq_pred_addr`` uses this for its 64 x 64-bit address
copies. Simulation models of both macros are in ``syn/asap7``.

Constraints
-----------

``syn/constraints.sdc`` clocks ``clk`` at 2,500 ps with 50 ps of setup and
20 ps of hold uncertainty. The block itself keeps the interface guide's
budgets, 40% of the cycle (1,000 ps) on every port. A unit port gets 60% of
the cycle (1,500 ps) as its input or output delay, so the two units of a
boundary keep 1,000 ps each and the wire between them 500 ps. A combinational
path may cross at most one unit boundary.

The minimum output delay is -20 ps. The minimum input delay of a unit port is
65 ps, the 30 ps clock-to-output delay of a partner flop after the shortest
clock insertion delay of a unit tree at the BC corner, 35 ps. That figure is
measured on the routed ``tky_rpl``, the smallest unit, whose flops see the
clock 35 to 39 ps after the clock port at BC and 68 to 74 ps at WC. One
minimum delay serves both corners, so it is taken at BC, where hold is
tightest, and at WC it is pessimistic. Three tables change these defaults.

=========================  ====================================================
Table                      Rows
=========================  ====================================================
``syn/port_budgets.csv``   A flop-driven output and the input it feeds, which
                           trade budget. The two delays must add up to
                           3,000 ps, and each row gives its reason.
``syn/macro_ports.csv``    An input driven straight from a RAM macro through
                           wires only. Its minimum delay is the insertion
                           delay plus the macro's clock-to-output delay,
                           which the SDC reads from the macro's Liberty file
                           (218 ps), so 253 ps.
``edge_ports.txt``         Written per unit by ``syn/scripts/edge_ports.py``
                           at every run: the unit ports wired to a port of the
                           block, and the number of receivers of each output
=========================  ====================================================

A port that a macro drives through logic stays out of ``macro_ports.csv``
and keeps the flop default. ``data_rd_row`` of ``tky_ld_pipe`` is such a
port, because ``tky_l1_data`` steers each pipe's row through the bank it
registered in ``pipe_bank_reg``.

A unit port wired to a block port, ``rst_n`` included, gets the block's
minimum input delay of 30 ps, because its launch does not follow the unit's
clock tree. When it is the only load of a block input, or the only driver
of a block output, the block's pin is placed against the unit and the port
gets the interface guide's 1,000 ps. A port whose block net also reaches
another unit keeps 1,500 ps. Such a port cannot trade budget, because its
partner is outside the block. The SDC stops with an error when a trade row
does not add up, names a port the unit lacks, names a port wired to the
block, or gives one port two different delays. A row may name a bit range
(``rd_set[11:0]``) when only part of a bus comes from the partner.

An input from another unit is driven by ``BUFx2_ASAP7_75t_R``, the buffer
that the flow puts on each output port of the partner, so it arrives one
buffer delay after its input delay (12 ps at BC into one wire). An input
wired to a block port changes at its pin, as the interface guide states, so
it gets that buffer's slew (74 ps at WC, 26 ps at BC) and no delay. Every
output is loaded with 9.2 fF per receiver, the 0.58 fF of the buffer on the
receiving port and 50 um of wire at the flow's 0.173 fF/um, and every input
with the same 8.65 fF of wire. ``edge_ports.py`` counts the receivers of
each output in the block elaborated with every unit as a blackbox. Each unit
instance and each block port that reads the output counts once, and the
top's own gates count once together. The count is the largest over the bits
of the port and the instances of the unit (12 for ``lq_freed`` of
``tky_lq_entry``, which reaches eleven units and one half of the LQ
execution check), and an output that nothing reads gets no load.

Hold is checked only inside each unit layout, at both corners, with the
unit's own clock tree and extracted wires. A path across a unit boundary is
checked in the unit that captures it, against the minimum input delay above.
These cases are not checked:

- Skew between the clock ports of the units. The block is not laid out
  whole, so every unit takes its own clock port as time zero, and a unit
  whose clock arrives earlier than a partner's by more than the hold margin
  is not covered.
- A path that enters the block at a port and reaches a unit input through
  another unit's logic without a flop. It is credited as if a partner flop
  launched it, 65 ps after the edge and one buffer later, where the block
  pin may change at 30 ps, so the logic of the unit between must make up
  the difference.
- A partner whose output port buffer was sized up by the flow. It is a few
  ps faster at BC than the ``BUFx2`` the capturing unit is credited with.
- The joined netlist. ``syn/scripts/block_timing.tcl`` times setup only.

Synthesis
---------

``make synth DESIGN=<unit>`` maps one unit with its module defaults into
``build/syn/<unit>``, counts its cells, flops and macros, and times it at the
WC corner before placement with its own port budgets
(``syn/scripts/synth_report.tcl``). Resets are left out of the timing, because
they are not buffered until placement, and every net above 16 loads gets a
buffer tree first (``syn/scripts/fanout_buffers.tcl``).

``make synth`` without ``DESIGN`` maps the whole block unit by unit in these
steps:

1. ``syn/scripts/unit_params.py`` elaborates ``tky_lsu`` with every unit as a
   blackbox. It fails if a module other than the top and a listed parent is
   left, if a unit is not instantiated, or if a unit instance differs from its
   module defaults in anything but header parameters. An instance that
   overrides a header parameter (one half of a pair of halves, for example)
   becomes a variant with a name that carries the value
   (``tky_lq_exec_half__FIRST_32``).
2. Each unit and variant is mapped alone, two at a time (``SYNTH_JOBS``), and
   ``tky_lsu`` is mapped with the units as blackboxes, which flattens the
   parents into the top.
3. ``syn/scripts/stitch_units.py`` joins the netlists into
   ``build/syn/tky_lsu/results/asap7/tky_lsu/base/tky_lsu_units.v``. It fails
   on a module defined twice or an instance of a module that is neither
   defined nor a library cell.
4. ``syn/scripts/block_timing.tcl`` times the joined netlist at the WC corner
   with the block's SDC. It reports the worst register-to-register path of
   the block and of each unit instance, and lists the worst register paths
   that cross a unit boundary with the net on each side of every boundary
   they cross. Then it reports the block's port paths.
5. ``syn/scripts/unit_timing.tcl`` times each unit netlist alone at the WC
   corner with the unit's own budgets, two at a time, and
   ``syn/scripts/timing_table.py`` writes the block timing table to
   ``build/syn/tky_lsu/unit_timing.md``. The table fails on a missing report,
   a missing commit or a line it cannot parse.

Both timing scripts read and count a netlist through the procedures of
``syn/scripts/mapped_netlist.tcl``, which fail on an instance that has no
library cell.

The run can be stopped and started again. A unit is mapped again only when
the hash of what its synthesis reads changes (``syn/scripts/unit_hash.py``):
its RTL files and those of every module below it with their includes,
``syn/config.mk``, the synthesis scripts, the clock period, its parameters
and the Yosys version. The hash is kept beside the netlist as
``source_hash.txt``. A unit timing report is kept while the netlist hash, the
SDC, the unit's trade and macro rows, its ``edge_ports.txt`` and the timing
scripts hash the same (``timing_hash.txt``).

The block timing table has one row per unit netlist. Its commit is the last
one that changed the unit's RTL, written to ``commit.txt`` when the unit is
timed, with "(changed)" added when the checkout differed from it. The slack
columns give the worst setup slack at the WC corner.

=======================  ======================================================
Column                   Paths
=======================  ======================================================
Register to register     Between two flops or macros of the unit
Input to register        From a unit input, with its input delay
Register to output       To a unit output, with its output delay
Input to output          Through the unit from input to output, with both
=======================  ======================================================

Layout
------

``make pnr`` takes every unit of ``PNR_UNITS`` alone through the flow to a
routed block, from the one configuration ``syn/config.mk`` and the one SDC.
It goes on after a unit fails, prints the table of ``make pnr-report``, and
fails unless every unit is met.
``make pnr DESIGN=<unit>`` lays out one unit. Units run two at a time
(``PNR_JOBS``), because a unit of 40,000 cells takes up to 18 GB. The results
stay in ``build/pnr/<unit>``, outside the repository.

The flow runs ``synth`` and then the ``do-floorplan``, ``do-place``,
``do-cts``, ``do-route`` and ``do-finish`` targets of ORFS, one make run each.
The ``do-`` targets skip the flow's timestamp checks, which would synthesize
the unit again whenever any RTL file of the block is touched during a run.
After the flow, ``syn/scripts/pnr_corners.tcl`` times the routed block with
its extracted parasitics at both corners and writes ``6_corners.rpt``.

A unit is laid out again only when the hash of what its layout reads changes
(``syn/scripts/pnr_hash.py``): its RTL files and includes, the settings that
``syn/config.mk`` gives that unit, the SDC and the synthesis script, the
trade and macro rows that name the unit, its ``edge_ports.txt`` with the
receiver counts, the flow's scripts and platform settings, and the Yosys and OpenROAD versions. The hash is kept
as ``pnr_hash.txt``. The corner report runs again on its own whenever
``pnr_corners.tcl`` changes.

You can take the layouts of another build folder, such as one made by a long
layout run on another checkout, with ``PNR_IMPORT``. A unit that has no
layout of its own with a matching hash takes the other folder's layout when
that layout is finished and its hash matches. The hash is read from the other
folder's ``pnr_hash.txt``, or computed from the checkout you name with
``PNR_IMPORT_REPO`` when the other run kept none.

.. code-block:: sh

   make pnr PNR_IMPORT=/path/to/build/pnr PNR_IMPORT_REPO=/path/to/checkout

``make pnr-report`` (``syn/scripts/pnr_table.py``) writes one row per unit of
``PNR_UNITS`` with one of these results.

======================  ======================================================
Result                  Meaning
======================  ======================================================
met                     Every net is routed, the router leaves no violation,
                        the RTL matched its commit, and setup and hold slack
                        are not negative at either corner
missed                  The reports are complete and one of those figures
                        fails
failed                  A report, metric or section is missing. The script
                        names it and the last log the flow wrote.
not run                 The unit has no ``commit.txt``
not run (in progress)   A process of the flow still works in the unit's
                        folder
======================  ======================================================

The commit column adds "(RTL now <commit>)" when this checkout holds newer
RTL of the unit than the layout was made from. The target fails unless every
unit is met. It only reads the build folder, so you can point it at a layout
run in progress in another checkout.

.. code-block:: sh

   make pnr-report BUILD=/path/to/build

=====================  ========================================================
Column                 Source
=====================  ========================================================
Commit                 Last commit that changed ``rtl/`` in the checkout the
                       unit was laid out from (``commit.txt``)
Cells, macros          Global route metrics (``5_1_grt.json``)
Area                   Standard cells and macros (``6_report.json``)
DRC                    Violations left by the detailed router
                       (``5_2_route.json``)
Unrouted               Signal nets of two or more pins without a wire
Setup, hold            Worst slack per corner, with port paths
TNS                    Sum of the negative slacks of the failing endpoints
Register setup WC      Worst path between two registers at the WC corner
=====================  ========================================================

Gate-level checks
-----------------

``make gates DESIGN=<module>`` resets a synthesized netlist from unknown
values in Icarus with the ASAP7 cell models and the macro models
(``syn/scripts/gate_check.py``). Every data input is held at zero, reset is
held for 16 cycles, and the check fails when a valid, ready, credit or
interrupt output is unknown in any of the 64 cycles after reset. With
``DESIGN`` left out it takes the joined netlist of ``tky_lsu``.

Each Icarus step of ``make gates`` and ``make gates-top`` runs with its
address space capped at ``GATES_MEMORY_GB`` (10 GB by default), because a
netlist of the whole block can need more memory than the machine has left
beside a layout run. A step that reaches the cap fails the target, and both
scripts print the peak memory of their steps.

``make gates-top TESTS=<tests>`` runs top-level cocotb tests of ``dv/top``
on the joined netlist against the reference model, in Icarus by default or
in Verilator with ``GATES_SIM=verilator``, whose registers start from random
values rather than unknown ones. ``GATES_SOURCE=rtl`` runs the same tests on
the RTL in Icarus, where every register also starts unknown.

``GATES_RTL_UNITS`` names units of the block to run as RTL in both targets,
or ``all`` for every unit. The targets then join the unit netlists again
without those units (``make gates-join``), so a unit whose netlist is
missing can run as RTL. The RTL files are built with ``TKY_ASAP7_MACROS``
and the macro models, so the RAMs of every unit are the same tiles that the
netlist holds, and a variant instance gets its unit back with the variant's
parameters. Use it when the whole netlist does not fit in memory or is not
complete, and name the units left as RTL with the result.

.. code-block:: sh

   make gates GATES_RTL_UNITS="tky_sq_state tky_lq_entry"

Continuous integration
----------------------

``.ci/run`` runs CI in a clean clone. It installs the Debian packages
(``rumur``, ``gcc-riscv64-unknown-elf``, ``picolibc-riscv64-unknown-elf``,
``qemu-user``, ``ccache`` and ``time``) and the Python packages of
``requirements.txt``, checks that Verilator, slang, Yosys and the
SymbiYosys tools of the machine image are on the path, and builds the
reference traces. It then runs six make targets.

=================  ============================================================
Target             How CI runs it
=================  ============================================================
``make test``      In the foreground, one simulation per core (``TEST_JOBS``)
``make coverage``  After ``make test`` on the data it wrote, also after a
                   failing test
``make lint``      Beside the tests at ``nice -n 10``, every build at once
``make elab``      After ``make lint``, two builds at a time, because each
                   takes about 4 GB
``make formal``    After ``make elab``, two tasks at a time
``make mutants``   Beside the tests at ``nice -n 10``, on half the cores
=================  ============================================================

CI fails when any of the six fails. Every model build compiles with two
jobs (``TKY_MAKE_JOBS``) so that the builds that run side by side fit in
memory, and Verilator's object files go through ccache in
``build/ccache``. The script prints the number of cores and the load
average at its start and end, the time at which each step ended, and the
wall-clock and CPU seconds of every step, which ``/usr/bin/time`` keeps in
``build/ci_<step>.time``. The CPU seconds change little with the number of
cores, so you can predict the time on fewer cores from them.

These runs stay out of CI, and ``dv/conftest.py`` marks them as long.

=============================================  ======================  ==================================
Run                                            Target                  Reason
=============================================  ======================  ==================================
``alias_traces`` of ``dv/top``, default and    ``make test-long``      The early-issue figure over the
small builds                                                           nine trace programs, an expected
                                                                       failure of over three minutes per
                                                                       build
``amo_retry_flood`` of ``dv/top``, default     ``make test-long``      An expected failure that floods
build                                                                  fills and snoops around 64 atomics
                                                                       for over a minute
=============================================  ======================  ==================================

``make mutants`` runs every row of the mutant table, and proves the rows
listed as equivalent through their proofs. It compiles its models without
optimization (``TKY_OPT=-O0``), because a mutant's compile takes far longer
than its short run. ``make mutants-open`` runs only the waived, proved and
open rows. The verification guide (section Mutants) gives the table, the
verdicts and the rules for survivors.

You measure CI in a clean clone with an empty home folder, the second
command confined to two cores:

.. code-block:: console

   $ env -i PATH=$PATH HOME=$(mktemp -d) FLOW_HOME=$FLOW_HOME .ci/run
   $ env -i PATH=$PATH HOME=$(mktemp -d) FLOW_HOME=$FLOW_HOME taskset -c 0,1 .ci/run

CI aims at 30 minutes on eight cores and must finish within 100 minutes on
two.

Results
-------

Unit port budgets
~~~~~~~~~~~~~~~~~

The port paths below still miss their budgets in ``make synth
DESIGN=<unit>`` at the WC corner before placement, on the RTL of the commit
in the last column.

=====================  ================================================  ==============  =======
Unit                   Path                                              Slack (ps)      Commit
=====================  ================================================  ==============  =======
``tky_pipe_arb``       Issue record (``rec_cause``, ``rec_park``,        -1,382 to -571  c5a660f
                       ``rec_valid``, ``rec_va``, ``rec_lq_idx``),
                       formed from the issue ports and flush in the
                       same cycle
``tky_pipe_arb``       ``lch_take``, because a launch enters E0 in its   -1,413          c5a660f
                       take cycle
``tky_pipe_arb``       ``rd_set`` (-394 ps from ``s_ldis_base``)         -743            c5a660f
``tky_ld_pipe``        Park cause and wait outputs                       about -739      c5a660f
``tky_ld_pipe``        ``hit_valid`` and ``miss_valid``                  -682            c5a660f
``tky_ld_pipe``        ``walk_req_asid``                                 -602            c5a660f
``tky_ld_pipe``        ``wb_pred_sent``                                  -26             c5a660f
``tky_dtlb_port``      ``lookup_tid`` to ``lookup_hit``                  -1,240          da5e023
``tky_sq_state``       ``s_std_*`` to ``sq_data_valid``                  -1,043          b21d66c
``tky_sq_state``       ``s_sta_sq_idx`` to the ``look_*`` outputs        -940            b21d66c
``tky_alloc``          ``store_cmt_count`` from ``tky_sq_reclaim``       -1,087          1000b72
``tky_alloc``          ``sq_alloc`` and ``lq_alloc`` from the dispatch   down to -904    1000b72
                       valids
``tky_lap_lookup``     ``trn_match`` and ``trn_pair_match``, from the    -228, -718      949fae1
                       ``trn_va`` flops through the lookup
``tky_lq_order_pick``  ``hit_tid`` into the fifth pick                   -209            949fae1
``tky_mdp_conf``       ``flush_part`` into ``ld1_conf_row``              -60             dcbdac6
``tky_rpl``            ``s_ldcmt_lq_idx`` to ``m_rpl_rob``               -20             25fd934
=====================  ================================================  ==============  =======

The issue record of ``tky_pipe_arb`` needs a register in the arbiter, read a
cycle later by the LQ, and ``tky_dtlb_port`` needs one lookup port inside
each load pipe. ``tky_amo`` meets its budgets only with three trade rows on
outputs of ``tky_l1_ctrl``, which ``make synth DESIGN=tky_l1_ctrl`` has not
checked. Three boundaries still carry a whole array where one entry is
used: ``tky_sq_copy`` selects the staged store's fields from the
``tky_sq_addr`` and ``tky_sq_data`` arrays in the same cycle, ``tky_lq_exec``
takes the whole ``sq_rob_vec``, and ``tky_lq_viol`` reads ``sq_rob_vec`` and
``sq_cmt_vec`` at its E3 forward index.

``tky_mdp_conf`` has 73,041 cells, past the 40,000-cell limit for a unit
laid out alone, and needs a split per thread. ``tky_sq_addr`` has 39,502
cells, close to the limit.

Layout
~~~~~~

The layout run of commit 7cb07b3 lays the units out one at a time with
``make pnr DESIGN=<unit>`` on the constraints above. The table is the output
of ``make pnr-report`` on that run. The commit column is the last commit
that changed each unit's RTL. Units of ``PNR_UNITS`` that are not in the
table have no layout on these constraints. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Result
     - Cells
     - Macros
     - Area (um2)
     - DRC
     - Unrouted
     - Setup WC
     - TNS WC
     - Hold WC
     - Hold TNS WC
     - Setup BC
     - TNS BC
     - Hold BC
     - Hold TNS BC
     - Register setup WC
   * - ``tky_ctx``
     - e697e83
     - met
     - 2,008
     - 0
     - 237
     - 0
     - 0
     - +33
     - 0
     - +6
     - 0
     - +528
     - 0
     - +8
     - 0
     - +1,640
   * - ``tky_pipe_arb``
     - 262f477
     - missed
     - 10,962
     - 0
     - 1,221
     - 0
     - 0
     - -1,396
     - -148,798
     - +12
     - 0
     - -943
     - -71,619
     - +17
     - 0
     - +928
   * - ``tky_l1_tag``
     - e697e83
     - failed
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - ``tky_l1_state``
     - e697e83
     - missed
     - 16,081
     - 0
     - 1,907
     - 0
     - 0
     - -1,131
     - -61,184
     - +50
     - 0
     - -848
     - -45,348
     - +29
     - 0
     - +2,153
   * - ``tky_l2_if``
     - e697e83
     - failed
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -

``tky_ctx`` meets every figure. ``tky_pipe_arb`` routes clean and meets
hold, but misses setup at both corners on paths from its inputs to its
outputs, the worst from ``lch_size`` to ``lch_take`` (-1,396 ps at WC),
while its register-to-register paths meet with 928 ps to spare.
``tky_l1_state`` routes clean and meets hold, but misses setup at both
corners on its read paths from set to state (``ld_set`` to ``ld_mesi``,
-1,131 ps at WC), with 2,153 ps to spare between registers.
In this run, at the default utilization of 40%, ``tky_l2_if`` stops in I/O
placement, because its 2,735 pins need a die perimeter of 263 um and 40%
gives 212 um. ``syn/config.mk`` now gives ``tky_l2_if`` 20% (300 um). Laid
out at 20% by ``make pnr`` on commit d23978d, it passes I/O placement and
stops in clock tree synthesis: hold repair finds 1,720 endpoints, the worst
at -158 ps, inserts 1,838 buffers that bring it to -125 ps, and then stops
at the flow's buffer limit (``RSZ-0060``).
``tky_l1_tag`` stops in clock tree synthesis. The tree reaches the clock
pins of its tag tiles 209 to 375 ps after the clock port at BC (259 to
439 ps at WC), while its inputs may change 65 ps after the edge, so the
paths from ``rd_set`` and the write ports into ``raddr_in`` and ``wdata_in``
miss hold by up to 304 ps at 1,874 endpoints. Hold repair inserts 617
buffers and then stops at the flow's buffer limit (``RSZ-0060``).

The worst hold slack of each routed unit, by the start of the path, shows
where the constraints above bind. ``rst_n`` and block inputs start at 30 ps,
inputs from other units at 65 ps plus the driving buffer.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``rst_n``, BC
     - Block inputs, BC
     - Unit inputs, BC
     - Registers, BC
     - Hold buffers
   * - ``tky_ctx``
     - +10
     - +8
     - +36
     - +30
     - 18
   * - ``tky_pipe_arb``
     - +22
     - +18
     - +17
     - +34
     - 277
   * - ``tky_l1_state``
     - +32
     - none
     - +29
     - +40
     - 24

Block synthesis
~~~~~~~~~~~~~~~

``make synth`` of ``tky_lsu`` on commit 2969d20 did not reach a joined
netlist, because ``tky_mdp_bits`` does not map. Yosys spent 36 minutes in
the technology mapping that follows the memory mapping of that unit and
grew to 10 GB, still growing by about 20 MB a second, and the run was
stopped there to keep the shared machine alive. The likely cause is the
flush loop of ``tky_mdp_bits``, which clears the violation counts at a
variable base for every local entry. On commit cc97c64, before the counts
were added, the unit mapped to 17,470 cells. On the merged tree of commit
2923b02, where the training indices are decoded per entry, the netlist step
of ``make synth`` maps it in 8 minutes with a peak of 0.41 GB, to 30,416
cells and 5,152 flops.

Since then ``tky_mdp_bits`` maps, but ``tky_mdp_conf`` takes about 1.5
hours on this machine, and a block run on the merged RTL did not finish.
The last joined figure is -309 ps between registers at the WC corner, on
commit cc97c64.

The other units of commit 2969d20 mapped. The run started with ``SYNTH_JOBS`` at 2 on a
machine shared with seven other builds and a layout run, at a load average
near 30 on eight cores. After 60 minutes the variants, the top and the
smaller units were mapped by further ``make -C syn netlist-<unit>`` runs
beside it, so at most four units were mapped at a time.

==================================================  ======================
Figure                                              Commit 2969d20
==================================================  ======================
Units and variants mapped when the run was stopped  37 of 49
Wall time until it was stopped                      2 h 2 min
Yosys time of one unit (``1_2_yosys.log``)          22 s to 14 min 24 s
Yosys peak memory of one unit, other than           380 MB
``tky_mdp_bits``
Peak memory of ``tky_mdp_bits`` when stopped        10 GB
Peak memory of the whole run                        11.9 GB
==================================================  ======================

The peak memory of the run is the sum of the resident memory of its
processes, sampled every 5 s, and nearly all of it is ``tky_mdp_bits``. The
twelve units left unmapped are ``tky_mdp_bits``, ``tky_mdp_conf`` (stopped
after 80 minutes in ABC), ``tky_lq_order_pick``, ``tky_lq_viol``,
``tky_l1_data``, ``tky_l1_ctrl``, ``tky_mshr``, ``tky_pipe_arb``,
``tky_alloc``, ``tky_ld_pipe``, ``tky_l1_tag`` and ``tky_st_pipe``.

The table below is the output of ``syn/scripts/timing_table.py`` for the 19
units that ``syn/scripts/unit_timing.tcl`` timed on this run, each at the WC
corner before placement with the unit's own budgets. ``make synth`` itself
fails at ``tky_mdp_bits`` before this step, and the table script fails on
the missing reports when it is given the whole unit list. Slacks are in ps,
and none means that the unit has no path of that kind.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Flops
     - Macros
     - Register to register
     - Input to register
     - Register to output
     - Input to output
   * - ``tky_lap_lookup``
     - 2987e1a
     - 34,278
     - 4,243
     - 32
     - +977
     - +92
     - -46
     - none
   * - ``tky_sq_state``
     - 2987e1a
     - 28,269
     - 2,034
     - 0
     - +1,051
     - -336
     - -274
     - -1,638
   * - ``tky_lq_pred_verify``
     - 2987e1a
     - 5,614
     - 372
     - 0
     - +1,104
     - +327
     - +144
     - none
   * - ``tky_lq_pick``
     - 2987e1a
     - 28,271
     - 2,357
     - 0
     - +1,250
     - +171
     - +128
     - none
   * - ``tky_lq_pred_launch``
     - 2987e1a
     - 20,036
     - 1,694
     - 0
     - +1,407
     - +123
     - +132
     - none
   * - ``tky_lq_pred_addr``
     - 2987e1a
     - 7,327
     - 560
     - 8
     - +1,487
     - +197
     - +107
     - none
   * - ``tky_lq_entry``
     - 2987e1a
     - 31,871
     - 2,081
     - 0
     - +1,495
     - +212
     - +142
     - -1,169
   * - ``tky_lap_record``
     - 2987e1a
     - 18,595
     - 1,374
     - 0
     - +1,500
     - +233
     - +24
     - none
   * - ``tky_dtlb_table``
     - 6a32d67
     - 23,423
     - 4,758
     - 0
     - +1,502
     - +64
     - +120
     - none
   * - ``tky_lap_count``
     - 2987e1a
     - 26,094
     - 1,296
     - 0
     - +1,562
     - +35
     - +252
     - none
   * - ``tky_csb_thread``
     - 2987e1a
     - 40,159
     - 3,873
     - 0
     - +1,580
     - +242
     - +258
     - none
   * - ``tky_lq_addr``
     - 2987e1a
     - 36,823
     - 4,434
     - 0
     - +1,693
     - +537
     - +149
     - -1,241
   * - ``tky_lq_order_half``
     - 2987e1a
     - 29,068
     - 1,466
     - 0
     - +1,748
     - +355
     - +152
     - none
   * - ``tky_lq_exec_half``
     - 2987e1a
     - 35,485
     - 4,928
     - 0
     - +1,895
     - +390
     - +826
     - none
   * - ``tky_lq_wait``
     - 8d3a040
     - 40,306
     - 3,214
     - 0
     - +1,945
     - +275
     - +370
     - none
   * - ``tky_sq_data``
     - 6a32d67
     - 18,586
     - 3,072
     - 0
     - +2,259
     - +588
     - +151
     - none
   * - ``tky_amo_sq``
     - 6a32d67
     - 30,061
     - 0
     - 0
     - none
     - none
     - none
     - -1,339
   * - ``tky_dtlb_port``
     - 6a32d67
     - 5,640
     - 0
     - 0
     - none
     - none
     - none
     - -1,240
   * - ``tky_sq_fwd``
     - 2987e1a
     - 17,230
     - 121
     - 0
     - none
     - +178
     - +531
     - none

Every unit timed meets between registers. Five input-to-output paths miss
by more than 1,000 ps, each through a unit that has no register on the way:
the flush (``s_flush_rob``) into the release outputs of ``tky_sq_state`` and
``tky_lq_entry``, the commit index (``s_ldcmt_lq_idx``) into ``cmt_va`` of
``tky_lq_addr``, and the purely combinational ``tky_amo_sq`` (``csb_empty``
to ``m_amo_pa``) and ``tky_dtlb_port`` (``lookup_tid`` to ``lookup_hit``).
``tky_lq_wait`` (40,306 cells) and ``tky_csb_thread`` (40,159 cells) are
past the 40,000-cell limit for a unit laid out alone. The other port paths that miss are
those of ``tky_sq_state`` into and out of its registers, and the output of
``tky_lap_lookup`` that starts at a macro read (``trn_match``).

Gate-level checks
~~~~~~~~~~~~~~~~~

No joined netlist of commit 2969d20 exists, because ``tky_mdp_bits`` does not
map, so ``make gates`` and ``make gates-top`` without ``GATES_RTL_UNITS`` fail
on the missing netlist. The runs below took the units that had no netlist
yet as RTL with the macro models, and the rest of the block at gate level.
Each ran in Icarus from unknown values, with ``GATES_MEMORY_GB`` at 10.

.. list-table::
   :header-rows: 1

   * - Run
     - Gate-level cells
     - Units as RTL
     - Compile
     - Run
     - Peak memory
     - Result
   * - ``make gates GATES_RTL_UNITS=all``
     - 2,662
     - 44
     - 12 s
     - 12 s
     - 0.3 GB
     - pass, 22 control outputs known
   * - ``make gates-top TESTS=smoke GATES_RTL_UNITS=all``
     - 2,662
     - 44
     - 15 s
     - 34 s
     - 0.3 GB
     - pass, 145 cycles
   * - ``make gates GATES_RTL_UNITS="<23 units>"``
     - 606,722
     - 23
     - 366 s
     - 157 s
     - 6.3 GB
     - pass, 22 control outputs known
   * - ``make gates-top TESTS=smoke GATES_RTL_UNITS="<21 units>"``
     - 686,885
     - 21
     - 685 s
     - 293 s
     - 7.1 GB
     - pass, 145 cycles

The third run took as RTL the twelve units that were not mapped, with
``tky_csb_thread``, ``tky_lap_count``, ``tky_mdp_train``, ``tky_wbb``,
``tky_amo``, ``tky_l2_if``, ``tky_l1_state``, ``tky_tlb_miss``, ``tky_csr``,
``tky_ctx`` and ``tky_rpl``, whose netlists were not ready when it started.
The fourth took the same list without ``tky_lap_count`` and
``tky_mdp_train``. The first two runs hold only the glue logic of the top at
gate level, so they check the RAM wrapper on the macro models and the reset
of the RTL from unknown values, not the mapping.

The measured compile memory of Icarus is about 10 kB per gate-level cell
(6.3 GB for 606,722 cells), so a joined netlist of the size reached on
commit cc97c64 (997,680 cells) would need about 10 GB to compile, at the
default cap. Beside a layout run of up to 18 GB, this machine cannot give
it that. Raise ``GATES_MEMORY_GB`` only when the machine has the memory
free.

``make gates DESIGN=<unit>`` passed on the unit netlists of ``tky_l2_if`` (9
control outputs, commit 2d94931), ``tky_wbb`` (2), ``tky_amo`` (5),
``tky_st_pipe`` (6), ``tky_tlb_miss`` (5), ``tky_ctx`` (2) and ``tky_rpl`` (1),
each compiled in under 10 s, and on ``tky_sq_state`` (6, commit 2969d20, 0.3
GB). It fails on ``tky_l1_tag``, which has no valid, ready, credit or
interrupt output to check.

Run on the RTL in Icarus, ``smoke`` read an unknown snoop response payload at
1,335 ns. The snoop answered a line held in S with an Ack, and the control
pipe passed the write-back buffer's first entry as the data, which no
eviction had written yet. ``tky_l2_if`` now sends zero data with every Ack,
and ``a_srsp_ack_zero`` in ``dv/sva/tky_l2_if_sva.sv`` checks it. On the RTL
before the fix that assertion failed in ``dv/unit/mem`` at 1,115 ns. ``make
gates-top GATES_SOURCE=rtl TESTS=smoke`` passes on commit 4d65b85.

CI times
~~~~~~~~

The release was checked by one run of ``.ci/run`` on a clean clone with an
empty HOME, confined to two cores (``taskset -c 0,1``) of an eight-core
machine while a layout run used three of the other six cores. It passed
every step in 3,628 s (60.5 minutes). This release was not run on eight
cores. The previous release took 2,334 s (38.9 minutes) there. ``make
lint``, ``make elab``, ``make formal`` and ``make mutants`` run in the
background beside ``make test`` at a lower priority, so their wall times
overlap.

==================  ==================
Step                2 cores, wall, CPU
==================  ==================
traces              8 s, 8 s
``make lint``       1,803 s, 195 s
``make elab``       1,726 s, 691 s
``make formal``     91 s, 173 s
``make test``       3,343 s, 4,269 s
``make coverage``   6 s, 6 s
``make mutants``    1,798 s, 1,806 s
Total               3,628 s, 7,148 s
==================  ==================

Three changes brought the CPU total down from 12,047 s on the earlier RTL.
Every Verilator model is built with ``--output-split-cfuncs 1000``, because
gcc takes superlinear time on the very long functions of Verilator's
default split. This cut the build of the default top-level model from
1,513 to 281 CPU seconds at -Os without slowing its simulation. The cover
tasks of ``tky_csb_fwd.sby`` and ``tky_sq_fwd.sby`` run on yices, which
reaches every cover at the same depth in seconds. ``make mutants`` runs
each row against its fastest catching case from ``dv/mutants/cases.tsv``.
