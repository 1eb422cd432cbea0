Tokay-LSU implementation
========================

Tokay-LSU is implemented on ASAP7 at 400 MHz with the OpenROAD flow scripts
(ORFS) in ``$FLOW_HOME``. The whole block is too large for one synthesis or
one routed run on the project's machines, so it is synthesized and laid out
unit by unit. Each unit is a module of at most 40,000 cells that is mapped
and placed alone against port budgets that leave room for the unit on the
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
180 ps, the 30 ps clock-to-output delay of a partner flop after an estimated
clock insertion delay of 150 ps, because the unit's own flops see their
insertion delay after clock tree synthesis. Three tables change these
defaults.

=========================  ====================================================
Table                      Rows
=========================  ====================================================
``syn/port_budgets.csv``   A flop-driven output and the input it feeds, which
                           trade budget. The two delays must add up to
                           3,000 ps, and each row gives its reason.
``syn/macro_ports.csv``    An input driven straight from a RAM macro. Its
                           minimum delay is the insertion delay plus the
                           macro's clock-to-output delay, which the SDC reads
                           from the macro's Liberty file (218 ps).
``edge_ports.txt``         Written per unit by ``syn/scripts/edge_ports.py``
                           at every run: the unit ports wired to a port of the
                           block
=========================  ====================================================

A unit port wired to a block port gets the block's minimum input delay of
30 ps, because its launch does not follow the unit's clock tree. When it is
the only load of a block input, or the only driver of a block output, the
block's pin is placed against the unit and the port gets the interface
guide's 1,000 ps. A port whose block net also reaches another unit keeps
1,500 ps. Such a port cannot trade budget, because its partner is outside
the block. The SDC stops with an error when a trade row does not add up,
names a port the unit lacks, names a port wired to the block, or gives one
port two different delays. A row may name a bit range (``rd_set[11:0]``)
when only part of a bus comes from the partner.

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
   the block and of each unit instance, then the block's port paths.
5. ``syn/scripts/unit_timing.tcl`` times each unit netlist alone at the WC
   corner with the unit's own budgets, two at a time, and
   ``syn/scripts/timing_table.py`` writes the block timing table to
   ``build/syn/tky_lsu/unit_timing.md``. The table fails on a missing report
   or a line it cannot parse.

The run can be stopped and started again. A unit is mapped again only when
the hash of what its synthesis reads changes (``syn/scripts/unit_hash.py``):
its RTL files and those of every module below it with their includes,
``syn/config.mk``, the synthesis scripts, the clock period, its parameters
and the Yosys version. The hash is kept beside the netlist as
``source_hash.txt``. A unit timing report is kept while the netlist hash, the
SDC, the unit's trade and macro rows, its edge ports and the timing scripts
hash the same (``timing_hash.txt``).

The block timing table has one row per unit netlist.

=======================  ======================================================
Column                   Worst setup slack at the WC corner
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
trade and macro rows that name the unit, its edge ports, the flow's scripts
and platform settings, and the Yosys and OpenROAD versions. The hash is kept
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
``PNR_UNITS``. A unit without a ``commit.txt`` is shown as not run, and a
unit with a missing report, metric or section as failed. A unit is met when
every net is routed, the router leaves no violation, its RTL matched its
commit, and setup and hold slack are not negative at either corner. The
target fails unless every unit is met.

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
held for 16 cycles, and the check fails when a valid, ready or credit output
is unknown in any of the 64 cycles after reset. With ``DESIGN`` left out it
takes the joined netlist of ``tky_lsu``.

``make gates-top TESTS=<tests>`` runs top-level cocotb tests of ``dv/top``
on the joined netlist against the reference model, in Icarus by default or
in Verilator with ``GATES_SIM=verilator``, whose registers start from random
values rather than unknown ones. ``GATES_SOURCE=rtl`` runs the same tests on
the RTL in Icarus, where every register also starts unknown.

Results
-------

Register-file copies of the predicted addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tky_lq_pred_addr`` held its 64 x 64-bit address array in flops, read by
four ports through 64-to-1 selects, and had 57,216 cells. The array now sits
in eight ``tky_ram_1r1w`` copies of 64 x 64 bits with ``MACRO`` set, one per
read port for each of the two write ports, and a live-value bit per entry
names the write port that wrote the entry last. Each read is made a cycle
ahead, from the next offer index of the offer copy and from the issue record
that loads the compare index, so the unit keeps its behaviour cycle for
cycle. A write in the cycle of the read is forwarded from a register. The
``dv/unit/lq_pred`` tests at both LQ depths and the ``lap_*`` tests of
``dv/top`` on the default build pass on it.

=======================  ===============  ===============
Figure                   Commit cee8237   Commit 7685587
=======================  ===============  ===============
Cells                    57,216           7,134
Flops                    4,444            560
Macros                   0                8
Register to register     +1,460 ps        +1,330 ps
Worst input path         +58 ps           -71 ps
Worst output path        +58 ps           +134 ps
=======================  ===============  ===============

Both columns come from ``make synth DESIGN=tky_lq_pred_addr`` at the WC
corner before placement. Commit cee8237 gave one worst port slack for both
directions. The input path that misses starts at ``rec_lq_idx``, which is
the block's issue port passed through
``tky_pipe_arb`` without a register, and runs through the offer copy's keep
decision into the next offer index. It misses by 69 ps into the offer copy's
own index register as well, so the macro read adds 3 ps to it.

Layout
~~~~~~

The table is the output of ``make pnr-report DESIGN="tky_rpl tky_ctx"`` for
the two units that ``make pnr`` finished in this release on the flow branch.
The commit is the last one that changed each unit's RTL, and slacks are in
ps. The other units of ``PNR_UNITS`` were not reached, and ``make
pnr-report`` without ``DESIGN`` shows them as not run.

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
   * - ``tky_rpl``
     - 0b5e3a2
     - met
     - 1,562
     - 0
     - 166
     - 0
     - 0
     - +370
     - 0
     - +109
     - 0
     - +694
     - 0
     - +45
     - 0
     - +1,722
   * - ``tky_ctx``
     - 0c95afa
     - met
     - 2,012
     - 0
     - 237
     - 0
     - 0
     - +109
     - 0
     - +13
     - 0
     - +568
     - 0
     - +7
     - 0
     - +1,657

Both units route with every net connected and no violation left, and meet
setup and hold at both corners. The layout run started from main in the same
release reached no routed unit, because its single make run of the whole
flow stopped at the missing floorplan SDC of every unit. The staged flow
above does not depend on those files.

Block timing
~~~~~~~~~~~~

The block synthesis of this release did not finish on the shared machine, so
the table below is not the output of ``make synth``. It was written by
``syn/scripts/timing_table.py`` from the reports of the 20 units that
``syn/scripts/unit_timing.tcl`` had timed, each at the WC corner before
placement with the unit's own budgets. Each unit was mapped from the commit
given, the last one that changed its RTL. Slacks are in ps, and none means
that the unit has no path of that kind.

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
     - 6028355
     - 30,448
     - 2,153
     - 32
     - +917
     - -306
     - -535
     - none
   * - ``tky_sq_state``
     - 557075f
     - 29,359
     - 1,962
     - 0
     - +1,056
     - -331
     - -311
     - -1,668
   * - ``tky_alloc``
     - a33ee96
     - 14,848
     - 909
     - 0
     - +1,263
     - -31
     - +386
     - -1,119
   * - ``tky_dtlb_table``
     - da5e023
     - 23,423
     - 4,758
     - 0
     - +1,502
     - +64
     - +120
     - none
   * - ``tky_csb_thread``
     - 0c95afa
     - 36,441
     - 3,873
     - 0
     - +1,557
     - +261
     - +276
     - -822
   * - ``tky_mdp_lookup``
     - 6028355
     - 27,722
     - 752
     - 10
     - +1,591
     - +255
     - +319
     - -810
   * - ``tky_lq_entry``
     - 738b9bf
     - 30,985
     - 2,073
     - 0
     - +1,614
     - +279
     - +322
     - -1,137
   * - ``tky_tlb_miss``
     - 6ac3e3f
     - 1,894
     - 297
     - 0
     - +1,645
     - +787
     - +308
     - -664
   * - ``tky_csr``
     - 0c95afa
     - 18,372
     - 2,895
     - 0
     - +1,705
     - +208
     - +846
     - none
   * - ``tky_ctx``
     - 0c95afa
     - 1,835
     - 191
     - 0
     - +1,708
     - +250
     - +345
     - none
   * - ``tky_amo``
     - 6ac3e3f
     - 7,561
     - 636
     - 0
     - +1,712
     - +309
     - -83
     - -1,483
   * - ``tky_lq_order_half``
     - ca74453
     - 29,120
     - 1,434
     - 0
     - +1,723
     - +318
     - +152
     - none
   * - ``tky_rpl``
     - 0b5e3a2
     - 1,418
     - 30
     - 0
     - +1,833
     - +426
     - +813
     - none
   * - ``tky_lq_exec_half``
     - 6fb56ff
     - 34,985
     - 4,928
     - 0
     - +1,835
     - +360
     - +826
     - none
   * - ``tky_sq_copy``
     - 0c95afa
     - 11,652
     - 192
     - 0
     - +1,887
     - +529
     - +514
     - -913
   * - ``tky_l2_if``
     - 2d94931
     - 5,848
     - 1,721
     - 0
     - +2,004
     - +606
     - +606
     - -792
   * - ``tky_sq_age``
     - 557075f
     - 10,557
     - 2,256
     - 0
     - +2,243
     - +608
     - +151
     - none
   * - ``tky_sq_data``
     - 557075f
     - 18,586
     - 3,072
     - 0
     - +2,259
     - +588
     - +151
     - none
   * - ``tky_sq_addr``
     - 557075f
     - 28,646
     - 8,544
     - 0
     - +2,270
     - +578
     - +151
     - none
   * - ``tky_sq_fwd``
     - 0c95afa
     - 12,730
     - 58
     - 0
     - none
     - +170
     - +235
     - -817

Every unit meets between registers. The input-to-output paths that miss are
those listed among the port budgets still missed in the known issues, such as
the flush that reaches the release outputs of ``tky_sq_state`` and
``tky_lq_entry`` in the same cycle.

Gate-level checks
~~~~~~~~~~~~~~~~~

The joined netlist of this release was not reached, so ``make gates`` and
``make gates-top`` have not run on it. ``make gates DESIGN=<unit>`` passed on
the unit netlists of ``tky_l2_if`` (9 control outputs, commit 2d94931),
``tky_wbb`` (2), ``tky_amo`` (5), ``tky_st_pipe`` (6), ``tky_tlb_miss`` (5),
``tky_ctx`` (2) and ``tky_rpl`` (1), each compiled in under 10 s. It fails on
``tky_l1_tag``, which has no valid, ready or credit output to check.

Run on the RTL in Icarus, ``smoke`` read an unknown snoop response payload at
1,335 ns. The snoop answered a line held in S with an Ack, and the control
pipe passed the write-back buffer's first entry as the data, which no
eviction had written yet. ``tky_l2_if`` now sends zero data with every Ack,
and ``a_srsp_ack_zero`` in ``dv/sva/tky_l2_if_sva.sv`` checks it. On the RTL
before the fix that assertion failed in ``dv/unit/mem`` at 1,115 ns. ``make
gates-top GATES_SOURCE=rtl TESTS=smoke`` passes on commit 4d65b85.
