Synthesis and timing
====================

We synthesize the design unit by unit with the stock OpenROAD flow scripts on
ASAP7 and time each netlist before placement. Every unit uses the same flow
configuration (``syn/orfs/config.mk``) and the same constraints
(``syn/orfs/constraints.sdc``). A unit is synthesized with its default
parameters, which are the full configuration. A reduced configuration goes
through a thin wrapper in ``syn/wrappers/``, for example
``pra_inline_reduced``.

Running
-------

``make synth UNIT=pra_asort`` runs one unit, and ``make synth`` runs the list
in ``SYNTH_UNITS`` one unit after another. ``CONFIG=reduced`` selects the
wrapper ``<unit>_reduced``. The flow is found through ``FLOW_HOME`` (default
``/opt/orfs/flow``) and uses at most ``SYNTH_CORES`` (4) cores.

Each run copies ``rtl/``, ``syn/wrappers/`` and ``syn/asap7/`` into
``build/synth/src/<unit>_<config>/`` first, because the sources can change
while the flow runs, and lists the timestamps of the copies beside it. The
flow runs its Yosys steps up to the netlist (``1_2_yosys.v``), with the
slang frontend and ABC with the flow's speed script. OpenSTA then times the
netlist at both corners with ``syn/orfs/timing.tcl``, with the timing models
of its black boxes in place (see "Timing models"), and writes
``build/synth/reports/asap7/<unit>_<config>/base/synth_timing.rpt``. The
report ends in a summary of the worst slack of each path group, which
``make synth`` prints. ``make synth-timing UNIT=...`` repeats the timing of
a finished run. Cells and area come from ``synth_stat.txt`` in the same
folder.

We use OpenSTA rather than the flow's OpenROAD report because OpenROAD
refuses a netlist with a module that has no LEF, which every run with black
boxes has.

Memories
--------

``pra_ram_1p`` and ``pra_ram_1r1w`` keep their behavioral model for
simulation, lint and elaboration. The flow defines ``PRA_ASAP7_MACROS``, and
then a wrapper of more than 4,096 bits instantiates ``pra_ram_1p_asap7`` or
``pra_ram_1r1w_asap7`` from ``syn/asap7/``. These build the array from the
fakeram macros (one port, no write mask) or the fakeregfile macros (one read
and one write port, mask tied high). Each picks the macro that gives the
smallest total macro area and tiles it in width and depth. The read data is
taken from the row of the last read, so it holds across writes and idle
cycles as long as the macros hold theirs. The design does not need this,
because every RAM user takes the read data in the cycle after the read
(verification note, "Read data timing"). The gate-level runs use our own
macro models (verification note, "Macro models").

.. list-table::
   :header-rows: 1

   * - array
     - unit
     - words x bits
     - macro
     - macros per array
   * - sorter bank
     - ``pra_asort``
     - 64 x 88
     - ``fakeram_64x22``
     - 4
   * - ROB bank
     - ``pra_rob``
     - 16 x 532
     - ``fakeregfile_32x46``
     - 12
   * - column buffer slices (four)
     - ``pra_gram``
     - 32 x 512
     - ``fakeregfile_32x46``
     - 12
   * - channel buffer slices (two)
     - ``pra_whiten``
     - 48 x 512
     - ``fakeregfile_64x64``
     - 8
   * - sample buffer slices (two)
     - ``pra_whiten``
     - 96 x 512
     - ``fakeregfile_128x64``
     - 8
   * - A buffer slices (three)
     - ``pra_whiten``
     - 48 x 384
     - ``fakeregfile_64x64``
     - 6
   * - context rows
     - ``pra_ctx_store``
     - 32 x 386
     - ``fakeregfile_32x46``
     - 9
   * - channel store
     - ``pra_precode``
     - 48 x 1024
     - ``fakeregfile_64x64``
     - 16
   * - symbol store
     - ``pra_precode``
     - 48 x 256
     - ``fakeregfile_64x64``
     - 4
   * - factor store (15 banks)
     - ``pra_precode``
     - 32 x 276, three words used
     - ``fakeregfile_32x46``
     - 6 per bank
   * - weight buffers (two)
     - ``pra_precode``
     - 16 x 1152
     - ``fakeregfile_32x46``
     - 26
   * - B store
     - ``pra_precode_form``
     - 16 x 1152
     - ``fakeregfile_32x46``
     - 26
   * - read buffer
     - ``pra_dma``
     - 128 x 512
     - ``fakeregfile_128x64``
     - 8

The full build has 256 sorter banks, so 1,024 ``fakeram_64x22`` macros.

Every other array is built from flops. The flow passes
``--no-implicit-memories`` to slang, so no unpacked array of the RTL is
inferred as a memory and nothing is mocked. Without it, slang infers the LLR
metric table (``u_table.cell_q``, 2 x 2,432 bits) and the large arrays of
``pra_chol_matrix``, ``pra_chol_subst`` and ``pra_gram`` as memories with one
port per element. Yosys keeps constant case tables as ROM cells until it maps
them to logic, and the largest of them, the reciprocal square root seed table
(256 x 48 bits), is above 4,096 bits. ``SYNTH_MEMORY_MAX_BITS`` is therefore
raised to 12,288 bits, which the flow checks against every memory cell.

Note that these ROM cells are still memory cells when the flow's mocking
runs (we checked this on the seed tables of ``pra_chol_pivot``), and mocking
cuts every memory cell above the limit to one row. The earlier ``pra_extend``
run had mocking on, so its figures (349,228 cells, -163.5 ps) left out most
of the ring tables of ``pra_psk`` (128 x 42 bits).

Hierarchy
---------

yosys-slang gives every instance its own module, even where two instances
have the same parameters, so the flow's hierarchical mode does not map
identical instances once. We get that effect with black boxes instead. A unit
listed below is synthesized with the named submodules left as black boxes,
and each of those is synthesized by its own run. The unit's totals add each
run once per instance. The parent is timed against the timing models of the
submodules' runs, so those runs must come first, and ``SYNTH_UNITS`` lists
every block ahead of its parents.

yosys-slang refuses a black box with type parameters, which every unit has,
so ``syn/orfs/blackbox.tcl`` empties the listed modules after elaboration
(the flow's ``SYNTH_CANONICALIZE_TCL`` hook). A unit with black boxes is
synthesized flat around them, because the flow's hierarchical mode needs a
size for every black box. A ``CONFIG=reduced`` run takes the list
``SYNTH_BLACKBOXES_<unit>_reduced`` where one is defined and the unit's own
list otherwise, so the full-size runs keep their lists.

.. list-table::
   :header-rows: 1

   * - unit
     - black boxes
     - instances
   * - ``pra_engine``
     - ``pra_extend``, ``pra_asort``, ``pra_llr``
     - 4, 32, 1
   * - ``pra_inline``, both sizes
     - ``pra_engine``, ``pra_chol``, ``pra_gram``, ``pra_whiten``,
       ``pra_precode``
     - ``num_engines``, 1, 1, 1, 1
   * - ``pra_lookaside``
     - ``pra_engine``, ``pra_chol``, ``pra_gram``, ``pra_whiten``
     - 4, 1, 1, 1
   * - ``pra_chol``
     - ``pra_chol_pivot``, ``pra_chol_column``, ``pra_chol_matrix``,
       ``pra_chol_subst``, ``pra_chol_rows``, ``pra_chol_scalars``
     - 1 each
   * - ``pra_gram``
     - ``pra_gram_lane``
     - 32
   * - ``pra_chol_rows``
     - ``pra_chol_rows_lane``
     - 8
   * - ``pra_chol_subst``
     - ``pra_chol_subst_lane``
     - 7
   * - ``pra_llr``
     - ``pra_llr_table``, ``pra_llr_scale``
     - 1 each
   * - ``pra_whiten``
     - ``pra_ctx_store``, ``pra_whiten_mac``
     - 1 each
   * - ``pra_whiten_mac``
     - ``pra_whiten_lane``
     - 32
   * - ``pra_precode``
     - ``pra_precode_form``, ``pra_precode_apply``
     - 1 each
   * - ``pra_precode_apply``
     - ``pra_precode_lane``
     - 64
   * - ``pra_precode_form``
     - ``pra_precode_form_lane``
     - 32

``pra_extend`` and ``pra_asort`` keep their hierarchy above the platform's
``SYNTH_MINIMUM_KEEP_SIZE``, so their ``synth_stat.txt`` gives the area by
submodule.

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

``ReducedCfg`` differs from ``FullCfg`` in two fields only, 16 antennas
(``max_rx``) and two engines (``num_engines``). We searched the RTL for every
use of these two fields to find the blocks that change with them:

* ``pra_gram`` has one antenna block instead of two, so its column buffers
  hold 16 words instead of 32. Its 32 product lanes are the same.
* ``pra_whiten`` has one antenna block, so its channel, sample and A buffers
  have half the words, and its dispatch serves two engines.
* ``pra_ctx_store`` serves two engines, with 10 requesters instead of 20.
* ``pra_rob`` has two banks. It is part of the top's own run.
* ``pra_precode``, ``pra_precode_form`` and ``pra_precode_apply`` are sized
  by ``max_rx`` (precoder note). At 16 antennas the former has 16 lanes and
  the applier 16, and each of the three has a reduced wrapper.

Every other black box is the same at both sizes. ``pra_chol`` uses only
``max_layers``, and nothing in ``pra_engine`` uses either field.
``pra_whiten_mac`` and its lanes are sized by ``mac_lanes``. The reduced
runs are ``make synth UNIT=pra_gram CONFIG=reduced``, ``make synth
UNIT=pra_whiten CONFIG=reduced`` and ``make synth UNIT=pra_ctx_store
CONFIG=reduced``, each through its wrapper in
``syn/wrappers/``. The first two keep the black boxes of their full-size
runs, because the lanes, the context store and the multiplier array have
the same names at both sizes.

The precoder parts were run at both sizes on the RTL of commit 544d466,
with ``make synth UNIT=<part> CONFIG=full|reduced SYNTH_CORES=2``. Their
lanes are the same modules at both sizes and keep their runs.

==========================  =======  ========  ========  ====================  ==========
part                        config     cells      area   setup slack           hold slack
==========================  =======  ========  ========  ====================  ==========
``pra_precode``             full        2,067  16,508.4  +815.2 (+1,176.0)     -30.0
``pra_precode``             reduced     1,431  10,563.7  +982.0 (+1,405.0)     -30.0
``pra_precode_form``        full      112,958  16,647.1  +306.2 (+306.2)       +30.1
``pra_precode_form``        reduced   107,604  14,797.9  +307.2 (+307.2)       +30.1
``pra_precode_apply``       full       50,781   7,664.4  +771.7 (+1,705.8)     +12.1
``pra_precode_apply``       reduced    14,364   2,064.8  +777.6 (+1,734.6)     +12.1
==========================  =======  ========  ========  ====================  ==========

Slacks are in ps, with the register-to-register setup slack in
parentheses. The hold failures of ``pra_precode`` are at macro pins driven
from ports, as in the other units with macros. The totals table below still
holds the earlier precoder runs, and its reduced top counts the full-size
precoder.

Constraints
-----------

* One clock ``clk_i`` at 2220 ps. The period is set as ``clk_period``,
  which the flow also hands to ABC as its delay target.
* Input and output delays of 666 ps (30 percent of the cycle) at the slow
  corner on every port except ``clk_i``, apart from five ports of three
  blocks under "Block port budgets".
* Minimum input delay of 20 ps on every input but ``rst_ni``, and minimum
  output delay of 0 ps, at the fast corner.
* Minimum input delay of 32 ps on ``rst_ni``. The reset comes from a reset
  synchronizer flop on ``clk_i``, and 32 ps is the fast-corner clock-to-output
  delay of ``DFFHQNx1`` at its lightest load. With 20 ps the removal check of
  ``DFFASRHQNx1`` failed by 5.8 ps.
* No false paths or multicycle paths.
* Every port delay counts from the clock pin of one flop of the unit
  (``-reference_pin``), so that after the clock tree the ports see the
  unit's own insertion delay. Before placement that pin is at the ideal
  edge, so synthesis sees the budgets above unchanged. A unit without flops
  keeps the ideal edge.
* Corners ``WC`` (slow, used by synthesis) and ``BC`` (fast).

The netlist has ideal clocks and no wires, so the slack below is an upper
bound. ``rst_ni`` is unbuffered at this stage and drives every flop of a unit,
so setup and hold are given for the data pins, and the reset pins (recovery
and removal) are listed apart. The path groups are described under "Timing
models".

Block port budgets
~~~~~~~~~~~~~~~~~~

Three blocks failed the 666 ps budget at ports that their parent drives or
captures straight from a flop. These ports take the budget that the parent
leaves them instead. The SDC selects them by the name of the linked design
(``current_design``), which is the block in its own synthesis, timing and
layout. In the parent the same ports are internal pins and have no
budget. Only the maximum delay changes, so the minimum delays of these
ports still count from the reference pin.

The budget is the delay outside the block in the parent, rounded up to the
next ps, plus 150 ps for the wire between the parent's flop and the block.
The 150 ps is about what the worst setup slack lost between synthesis and
the layouts made with these constraints: 142.0 ps in the routed
``pra_gram_lane`` (194.6 to 52.6 ps) and 149.6 ps in ``pra_ingress``
after placement (159.1 to 9.5 ps).

The delay outside the block is taken from the parent's timing in one of
two ways:

* For ``pra_llr_scale`` it is the latest arrival at the pins of
  ``u_scale`` in the timing of ``pra_llr``, which has the models of the
  table and the scaling in place. Every one of these ports is driven by a
  flop, ``set_scale_q`` in ``pra_llr`` or a registered output of
  ``pra_llr_table``. We read the arrivals with OpenSTA on the netlist of
  ``make synth UNIT=pra_llr SYNTH_CORES=2`` on commit c84bd15, after
  ``make synth UNIT=pra_llr_table SYNTH_CORES=2`` and the first run of the
  scaling on the same commit had written their models.
* ``pra_chol`` is timed whole only with its large blocks linked, which took
  38 minutes and 3.4 GB and was not repeated. Its report gives the slack
  of the whole path and not the arrival at the block pin. The block's own
  run times the block's cells from the port with 666 ps outside, and the
  parent times the same cells from the real flop, so the delay outside is
  666 ps plus the slack in the block's run minus the slack in the parent.
  For ``diag_i`` this is the clock-to-output delay of the ``x_q`` flops of
  ``pra_chol_matrix`` under their load. For ``x_o`` it is the write
  multiplexers of ``pra_chol_matrix`` and the setup time of its ``x_q``
  flops. The slacks in the parent are those of the whole-unit timing of
  ``pra_chol`` on these two paths (530.0 and 384.6 ps), and the own slacks
  are those at 666 ps under "Blocks in their parents".

.. list-table::
   :header-rows: 1

   * - block
     - port
     - driven or captured in the parent by
     - delay outside
     - budget
   * - ``pra_chol_pivot``
     - ``diag_i``
     - ``x_q`` of ``pra_chol_matrix``
     - 101.8 (666 - 34.2 - 530.0)
     - 252
   * - ``pra_chol_rows_lane``
     - ``x_o``
     - ``x_q`` of ``pra_chol_matrix``, through its write multiplexers
     - 277.0 (666 - 4.4 - 384.6)
     - 427
   * - ``pra_llr_scale``
     - ``diff_set_i``
     - ``out_set_o`` of ``pra_llr_table``
     - 106.0
     - 256
   * - ``pra_llr_scale``
     - ``scale_i``
     - ``set_scale_q`` of ``pra_llr``
     - 109.7
     - 260
   * - ``pra_llr_scale``
     - ``diff_i``
     - ``diff_o`` of ``pra_llr_table``
     - 109.4
     - 260

Delays are in ps at the slow corner. For ``diff_set_i`` the slack
formula of the second way gives 105.7 ps (666 - 145.1 - 415.2), so the two
ways agree within 0.3 ps.

The budgets are consistent with the parents. Every budget is above the
parent's delay outside the block, and in every case below the parent's
slack is more than the 150 ps of wire, so the budget and the path inside
the block fit the cycle in the parent as well. The parent's slacks of the
scaling are from the run of ``pra_llr`` above, and those of the
factorization blocks from the whole-unit timing of ``pra_chol``. The own
slack is the worst path from or to the port in the block's run with its
budgets (see "Results").

.. list-table::
   :header-rows: 1

   * - block
     - port
     - slack in the parent
     - own slack with the budget
   * - ``pra_chol_pivot``
     - ``diag_i``
     - 530.0
     - 453.5
   * - ``pra_chol_rows_lane``
     - ``x_o``
     - 384.6
     - 234.6
   * - ``pra_llr_scale``
     - ``diff_set_i``
     - 415.2
     - 264.9
   * - ``pra_llr_scale``
     - ``scale_i``
     - 464.7
     - 298.9
   * - ``pra_llr_scale``
     - ``diff_i``
     - 539.2
     - 376.4

The own slack is the parent's slack less 150 ps for ``x_o`` and
``diff_set_i``, and up to 16 ps below it for ``scale_i`` and ``diff_i``,
whose latest arrival is not on the bit with the least slack. For
``diag_i`` it is 73.5 ps above, because the pivot netlist of commit c84bd15
is faster on this path than the one that ``pra_chol`` was timed with (see
"Results").

Results
-------

Setup slack is at the slow corner and hold slack at the fast corner, both in
ps for the ``clk_i`` path group. Area is in square micrometres and includes
the macros.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - setup slack
     - register to register
     - hold slack
     - commit
     - make target
   * - ``pra_asort``
     - 6,397
     - 1,279
     - 534.5
     - 972.0
     - 14.4
     - 1dbd5b8
     - ``make synth UNIT=pra_asort SYNTH_CORES=2``
   * - ``pra_extend``
     - 278,321
     - 36,751
     - 160.8
     - 160.8
     - 30.8
     - 1dbd5b8
     - ``make synth UNIT=pra_extend SYNTH_CORES=2``
   * - ``pra_psk``
     - 8,988
     - 1,169
     - 307.7
     - 943.5
     - 17.8
     - aecb20a
     - ``make synth UNIT=pra_psk``
   * - ``pra_gram``, without its lanes
     - 104,907
     - 18,287
     - 527.2
     - 527.2
     - 1.1
     - 53cac4c
     - ``make synth UNIT=pra_gram``
   * - ``pra_gram_lane``, one lane
     - 7,126
     - 863
     - 194.6
     - no path
     - 43.2
     - 1dbd5b8
     - ``make synth UNIT=pra_gram_lane SYNTH_CORES=2``
   * - ``pra_chol_pivot``
     - 65,780
     - 7,770
     - 250.6
     - 564.5
     - 12.1
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_pivot SYNTH_CORES=2``
   * - ``pra_chol_column``
     - 239,830
     - 29,707
     - -395.2
     - 242.4
     - 21.6
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_column SYNTH_CORES=2``
   * - ``pra_chol``, without its six blocks
     - 83,386
     - 11,211
     - 793.7
     - 793.7
     - 24.9
     - 02f5db0
     - ``make synth UNIT=pra_chol``
   * - ``pra_chol_matrix``
     - 73,015
     - 8,792
     - 62.4
     - 611.5
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_matrix SYNTH_CORES=2``
   * - ``pra_chol_subst``, without its lanes
     - 130,537
     - 16,056
     - -228.1
     - 370.0
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_subst SYNTH_CORES=2``
   * - ``pra_chol_subst_lane``, one lane
     - 36,763
     - 4,513
     - 143.7
     - 727.8
     - 32.8
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_subst_lane SYNTH_CORES=2``
   * - ``pra_chol_rows_lane``, one lane
     - 50,052
     - 6,140
     - 50.5
     - 673.2
     - 12.1
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_rows_lane SYNTH_CORES=2``
   * - ``pra_chol_rows``, without its lanes
     - 57
     - 13
     - -4.4
     - 2,081.3
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_rows SYNTH_CORES=2``
   * - ``pra_chol_scalars``
     - 21,543
     - 2,641
     - 290.8
     - 827.3
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_chol_scalars SYNTH_CORES=2``
   * - ``pra_ctx_store``
     - 14,144
     - 2,682
     - 185.6
     - 1,104.9
     - 22.9
     - 1dbd5b8
     - ``make synth UNIT=pra_ctx_store SYNTH_CORES=2``
   * - ``pra_whiten``, without its context store and multipliers
     - 20,413
     - 14,477
     - 359.8
     - 1,010.2
     - -11.8
     - 1dbd5b8
     - ``make synth UNIT=pra_whiten SYNTH_CORES=2``
   * - ``pra_whiten_mac``, without its lanes
     - 36,204
     - 4,761
     - 457.1
     - 764.0
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_whiten_mac SYNTH_CORES=2``
   * - ``pra_whiten_lane``, one lane
     - 17,343
     - 2,073
     - 429.9
     - 429.9
     - 35.7
     - 1dbd5b8
     - ``make synth UNIT=pra_whiten_lane SYNTH_CORES=2``
   * - ``pra_precode_lane``, one lane
     - 9,048
     - 1,102
     - 183.0
     - 793.8
     - 43.6
     - 1dbd5b8
     - ``make synth UNIT=pra_precode_lane SYNTH_CORES=2``
   * - ``pra_precode_apply``, without its lanes
     - 49,937
     - 7,675
     - 309.1
     - 860.3
     - 12.1
     - 1dbd5b8
     - ``make synth UNIT=pra_precode_apply SYNTH_CORES=2``
   * - ``pra_precode_form_lane``, one lane
     - 24,870
     - 2,985
     - 416.4
     - 416.4
     - 12.1
     - 1dbd5b8
     - ``make synth UNIT=pra_precode_form_lane SYNTH_CORES=2``
   * - ``pra_precode_form``, without its lanes
     - 112,866
     - 16,637
     - 338.4
     - 338.4
     - 24.6
     - 1dbd5b8
     - ``make synth UNIT=pra_precode_form SYNTH_CORES=2``
   * - ``pra_precode``, without its former and apply
     - 2,078
     - 16,525
     - 851.6
     - 1,016.4
     - -30.0
     - 86b33bb
     - ``make synth UNIT=pra_precode``
   * - ``pra_precode`` with its former and apply, without their lanes
     - 170,204
     - 41,017
     - 282.3
     - 282.3
     - -30.0
     - 86b33bb
     - ``make synth UNIT=pra_precode CONFIG=boundary
       SYNTH_BLACKBOXES_pra_precode="pra_precode_form_lane
       pra_precode_lane"``
   * - ``pra_llr``, without its table and scaling
     - 40,983
     - 4,977
     - 172.1
     - 332.1
     - 21.0
     - 53cac4c
     - ``make synth UNIT=pra_llr``
   * - ``pra_llr_table``
     - 66,508
     - 8,415
     - 604.5
     - 804.6
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_llr_table SYNTH_CORES=2``
   * - ``pra_llr_scale``
     - 47,358
     - 5,714
     - 264.9
     - 679.7
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_llr_scale SYNTH_CORES=2``
   * - ``pra_ingress``
     - 22,767
     - 3,566
     - 159.1
     - 1,258.2
     - 26.7
     - f681b1d
     - ``make synth UNIT=pra_ingress``
   * - ``pra_rob``
     - 35,897
     - 9,172
     - 127.7
     - 471.8
     - 10.0
     - 1dbd5b8
     - ``make synth UNIT=pra_rob SYNTH_CORES=2``
   * - ``pra_engine``, without its black boxes
     - 163,860
     - 20,256
     - 967.8
     - 967.8
     - 36.2
     - f681b1d
     - ``make synth UNIT=pra_engine``
   * - ``pra_dma``
     - 33,315
     - 6,978
     - 699.0
     - 976.4
     - 15.7
     - 1dbd5b8
     - ``make synth UNIT=pra_dma SYNTH_CORES=2``
   * - ``pra_csr``, at its default parameters
     - 12,749
     - 1,647
     - 378.3
     - 1,400.2
     - 10.0
     - 04a7698
     - ``make synth UNIT=pra_csr``
   * - ``pra_inline``, own logic, with the Gram model only
     - 90,452
     - 17,446
     - 393.4
     - 514.6
     - 22.9
     - 53cac4c
     - ``make synth UNIT=pra_inline``
   * - ``pra_lookaside``, own logic, with the Gram model only
     - 73,616
     - 16,618
     - 423.1
     - 470.5
     - -30.0
     - 53cac4c
     - ``make synth UNIT=pra_lookaside``
   * - ``pra_inline_reduced``, without engines, factorization, Gram,
       whitening and precoder
     - 78,293
     - 14,009
     - 395.1
     - 768.7
     - 22.9
     - 8e777a8
     - ``make synth UNIT=pra_inline CONFIG=reduced``
   * - ``pra_gram_reduced``, without its lanes
     - 106,911
     - 18,451
     - 571.3
     - 571.3
     - 1.1
     - 523e558
     - ``make synth UNIT=pra_gram CONFIG=reduced``
   * - ``pra_whiten_reduced``, without its context store and multipliers
     - 19,654
     - 10,095
     - 501.4
     - 1,057.3
     - -30.0
     - 523e558
     - ``make synth UNIT=pra_whiten CONFIG=reduced``
   * - ``pra_ctx_store_reduced``
     - 13,876
     - 2,641
     - 501.4
     - 1,184.8
     - -11.8
     - 523e558
     - ``make synth UNIT=pra_ctx_store CONFIG=reduced``

The commit column names the commit of each run. Every run had the ABC
delay target. The rows of other commits are of earlier runs, whose build
folders were lost. The runs of commit 53cac4c were made for the timing
models, with the models of their blocks in place, and the runs of commit
523e558 are of the reduced units. Of the earlier rows, the ``pra_precode``
rows predate its sizing by ``Cfg.max_rx``, and ``pra_engine`` predates the
sizing of the stage contexts from the configuration.

The rows of commit 1dbd5b8 are of runs made again after the build folders
of the earlier runs were lost, so that the tops could be timed on the
current RTL. Each run was started by the make target of its row, at most
two at a time, on a machine shared with two layouts and other builds (load
average 9 to 29 on 8 cores). In these rows the hold column gives the data
pins (the ``clk_i`` and ``unit_inputs`` groups). Hold at the macro pins is
-1.9 ps for ``pra_rob``, -11.8 ps for ``pra_ctx_store`` and -30.0 ps for
``pra_whiten`` and ``pra_dma``. Against their earlier rows these runs
differ as follows:

* ``pra_whiten_mac`` has 1,282 cells and 119 square micrometres less than
  at commit 53cac4c, after the reset of its write and ``z`` sideband. Its
  worst setup path (457.1 ps) runs from ``sum_shift_q`` to the output
  ``z_o``, and its register-to-register path (764.0 ps) from a lane model
  into ``pair_q``.
* ``pra_extend`` has the 278,321 cells of the earlier run of commit
  f0df057, which resets ``group_vid_q`` and ``report_vid_o``, with 11
  square micrometres more than at commit d4017dc and the same slack.
* ``pra_rob`` has the figures of its run of commit b0cf8c8, which
  registers the bank writes.
* ``pra_precode_form`` has 228 cells fewer and 78.1 ps more setup slack
  than at commit a899a8e, which predates the sizing by ``Cfg.max_rx`` and
  the resets of its bank and lane control. Its worst path (338.4 ps) runs
  from ``quad_q`` into ``group_q``.
* ``pra_precode_apply`` has 523 cells fewer than at commit 86b33bb, which
  predates the sizing by ``Cfg.max_rx`` and the gating of the downlink
  TLAST. Its worst setup path (309.1 ps) runs from ``x_q`` into a lane
  model, and its register-to-register path (860.3 ps) from ``valid_q[3]``
  into ``valid_q[4]``. The report of the earlier run is lost, so we have
  not compared the paths.
* ``pra_chol_rows`` now fails setup by 4.4 ps, from a row lane model
  (``gen_lane[1].u_lane``) to the output ``x_o[102]``. This is the lane
  path from ``product_q`` to ``x_o``, which has 234.6 ps in the lane's own
  run against its 427 ps output budget and misses the flat 666 ps budget
  of the same port of ``pra_chol_rows`` by 4.4 ps. In ``pra_chol`` it had
  385.1 ps (see "Blocks in their parents"). We have not looked into why
  the run of commit 0c12403 gave 1,432.0 ps here.
* ``pra_whiten`` now has -11.8 ps of hold on the data pins, from the input
  ``fact_i`` into ``load_l_i`` of the context store model. This is the
  hold that the context store misses at its macro pins in its own run
  against the 20 ps input budget. In the reduced top the same pins are
  driven from ``whiten_fact_q`` and had 12.4 ps (see "Whole-top timing").
  The earlier row gave hold at the macro pins only. Register to register
  (1,010.2 ps) now runs from the new ``pra_whiten_mac`` model into
  ``out_q``.
* The earlier rows of ``pra_ctx_store`` and ``pra_asort`` gave the
  register-to-register and hold figures of the macro pins, which are
  unchanged (1,009.2 ps and -11.8 ps, 819.4 ps and 1.1 ps).
  ``pra_asort`` has the 6,397 cells of its run of commit 53cac4c, 8 more
  than at commit 523e558, although its RTL has not changed since. We have
  not looked into the difference.
* The other rows of commit 1dbd5b8 have the cells, area and slack of
  their earlier runs. The worst setup paths of ``pra_chol_column`` and
  ``pra_chol_subst`` are at their ports and are judged in the parent (see
  "Blocks in their parents").

``pra_chol`` was run on commit 1dbd5b8 with ``SYNTH_MODEL_ONLY=1`` (999 s,
3.1 GB), so that its parents have models of the current factorization. It
gave the cells and area of its row, but no report of its own paths, so its
row keeps the slack of commit 02f5db0.

Every run above passes the removal check at the reset pins at the fast
corner (6.2 ps for ``pra_asort``, ``pra_extend``, ``pra_engine``,
``pra_dma``, ``pra_llr``, ``pra_chol``, ``pra_precode_form``, the three tops
and ``pra_gram_reduced``, 15.1 ps for the others). The lane blocks (``pra_chol_rows_lane``,
``pra_chol_subst_lane``, ``pra_precode_lane``, ``pra_precode_form_lane``,
``pra_gram_lane`` and ``pra_whiten_lane``) hold only data registers and have
no reset.

The totals of the units with black boxes are under "Top totals", and the
units timed whole with their blocks are under "Whole-unit timing".

The area of ``pra_asort`` splits into 806.4 of logic and 473.0 for its two
banks (4 ``fakeram_64x22`` each, 236.5 a bank). ``pra_rob`` holds 48
``fakeregfile_32x46`` (3,956 of its area). ``pra_extend`` and ``pra_asort``
are split by submodule under "Engine area" below. ``pra_psk`` is one PSK
unit run on its own, so the cost of a change inside it can be seen in a few
minutes. Its 307.7 ps of setup slack is at an input, and inside
``pra_extend`` those inputs come from the survivor slot flops.

The ``pra_engine`` row counts the engine's own logic (four stage controls,
four fetch units and the engine control) and the 37 black boxes as cells of
no area. The engine total is under "Engine area".

PC block
--------

``pra_pc`` is no longer run on its own. Its earlier run (95,060 cells and
-176.8 ps with every array mocked, ``make synth UNIT=pra_pc``) failed at the
input ``token_room_i[1]``, after the 666 ps input delay, through the dealer
and the ``advance`` enable into ``u_cordic.x_q[3]``. Inside ``pra_extend``
``token_room_i`` comes from the survivor slot flops of the PS blocks, so that
path is a register-to-register path there, and the ``pra_extend`` run gives
its slack. We timed it with OpenSTA on the netlist of the run, with the
libraries and constraints of ``syn/orfs/timing.tcl`` and
``report_checks -through [get_pins u_pc/token_room_i*]``.

The PC block's figures below come from the ``pra_extend`` runs of commit
bd39f28 and of commit f6b92e1.

.. list-table::
   :header-rows: 1

   * - path
     - bd39f28
     - f6b92e1
   * - slot flops of a PS block through ``token_room_i``, the dealer and
       ``advance`` into ``u_cordic.x_q``
     - 1,213.9
     - 1,187.0
   * - worst register-to-register path of the PC block
     - 194.4
     - 204.3
   * - worst path to the output ``surv_ready_o``
     - -343.6
     - 942.5
   * - input ``vec_i`` to the nearest-point multiples of l
     - -90.1
     - no such path

The dealer path is short, and the enable ``advance`` reaches every stage of
the PC block in time. The worst register-to-register paths of the PC block
are the products of the table setup. In the run of commit bd39f28 it is the
ring radius product (l times the table's sqrt(rho2_k), from
``table_qam_q`` to ``setup_product_q``), and in the run of commit f6b92e1
it is l^2 (``setup_vid_q`` to ``setup_square_q``, 204.3 ps), with the ring
radius product at 218.6 ps. The ring radius product had -2.1 ps in the run
of commit 2f85430, so these products are the PC block's tightest paths and
move by about 200 ps between runs. Registering ``table_l_q[setup_vid_q]``
and the table value before the products would settle them. The two RTL
changes behind the last two rows are listed under "RTL changes for timing".

Paths
-----

``pra_engine``:

* The worst path (967.8 ps) runs from ``u_ctrl.state_q`` of stage 0 to
  the registered output ``retries_o``. Paths into and out of the black
  boxes are not timed in this run.
* The worst hold path (36.2 ps) runs from ``u_ctrl.released_q`` of stage 0
  back to itself.

``pra_dma`` (read through ``rtl/pra_lookaside.f``):

* The worst setup path (699.0 ps) runs from the B handshake
  (``axi_rsp_i[521]``, ``bvalid``) through the write unit's event logic to
  ``events_o``, which is combinational. The worst register-to-register path
  (976.4 ps) runs from the read pointer of the beat pairing,
  ``u_pair.read_ptr_q``, to the count of free buffer entries,
  ``u_read.free_q``.
* Hold fails by 30.0 ps at all 512 write data pins of the read buffer, which
  take the R data straight from ``axi_rsp_i`` (see below).

``pra_inline`` (64 antennas, four engines):

* The netlist holds the register file, the ingress, the egress, the ROB with
  its 48 ``fakeregfile_32x46`` and the glue of ``pra_core``. The run is of
  commit 53cac4c. Yosys took 8 minutes (1.0 GB peak) on the shared machine.
* The row above is the partial timing of this netlist with the model of
  ``pra_gram`` in place (``make synth-timing UNIT=pra_inline
  SYNTH_PARTIAL=1``). With the whitening model as well, the hold figure
  becomes 1.4 ps (see "Whole-top timing").
* The worst setup path (393.4 ps) runs from the APB address in
  ``apb_req_i`` through the register read select to ``apb_rsp_o``, which is
  combinational. The worst register-to-register path (514.6 ps) runs from
  ``u_rob.release_ptr_q[0]`` to ``u_rob.release_ptr_q[1]``.
* The worst hold path (22.9 ps) runs from the APB write data to
  ``u_csr.ring_size_q``. The ROB macros pass hold with 84.7 ps. Their
  write data comes from the engines, which are open in this timing, so
  those pins are not timed.

``pra_csr``:

* The run is of the register block alone at its default parameters, so
  ``ring_head_i`` is a port and the ring write checks are timed from it.
  It took 3 minutes 22 seconds of timing on the shared machine.
* The worst setup path (378.3 ps) runs from PSTRB bit 1 in ``apb_req_i``
  through the strobe merge of the new tail or size, the ring compares and
  the refusal select to ``pslverr``. It takes 509.7 ps of the 888 ps that
  the constraints leave between an input and an output, and the read data
  paths follow with 431.1 ps of slack. The tops were not timed again after
  the ring checks were added.

``pra_lookaside``:

* The netlist holds the register file, the DMA with its read buffer
  (8 ``fakeregfile_128x64``), the framer, the beat routing, the ROB with its
  48 ``fakeregfile_32x46`` and the glue of ``pra_core``. The run is of
  commit 53cac4c, and Yosys took 4 minutes 51 seconds for the synthesis
  after elaboration (1.0 GB peak) on the shared machine. The row above is
  its partial timing with the Gram model (``make synth-timing
  UNIT=pra_lookaside SYNTH_PARTIAL=1``). With the whitening model as well,
  the hold figure outside the macros becomes 1.4 ps (see "Whole-top
  timing").
* The worst setup path (423.1 ps) runs from the APB address in
  ``apb_req_i`` through the register decode to a counter of the register
  file (``u_csr.count_q``). The worst register-to-register path (470.5 ps)
  runs from ``u_rob.release_ptr_q`` to ``u_rob.count_q``.
* Hold fails by 30.0 ps at the write data pins of the read buffer macros,
  which take the R data straight from ``axi_rsp_i``, as in the
  ``pra_dma`` run. The worst hold path elsewhere (22.9 ps) runs from the APB
  write data to ``u_csr.alpha_q``.

``pra_inline_reduced`` (16 antennas, two engines):

* The netlist holds the register file, the ingress, the egress, the ROB with
  its 24 ``fakeregfile_32x46`` (1,978 of the area) and the glue of
  ``pra_core``. The run is of commit b75684c and gave the same figures as
  an earlier run of commit 39f225e. A run of commit 523e558, used for the
  whole-top timing, has the same cells and area. It took 1 minute 23 seconds to
  elaborate (961 MB peak) and 1 minute 41 seconds for the Yosys synthesis
  with ABC (620 MB peak).
* The worst setup path (395.1 ps) runs from the APB address in
  ``apb_req_i`` through the register read select to ``apb_rsp_o``, which is
  combinational. The worst register-to-register path (768.7 ps) runs from
  ``u_rob.release_ptr_q`` to ``u_rob.count_q``, the same pair as in the ROB
  run.
* The worst hold path (22.9 ps) runs from the APB write data to
  ``u_csr.dim_q``.
* Paths into and out of the black boxes are not timed in this run. The
  whole-top run times them (see "Whole-top timing").

``pra_ingress``:

* The worst setup path (159.1 ps) runs from the input ``jobq_view_i`` through
  the job match to the output ``events_o``. The worst register-to-register
  path (1,258.2 ps) runs from the skid buffer entry ``main_q`` to the spare
  entry ``spare_q``.
* ``s_axis_rsp_o`` (TREADY) starts at ``spare_valid_q`` and has no path from
  an input.

``pra_gram``, without its lanes:

* The run is of commit 53cac4c. With its 32 lanes the unit comes to 332,939
  cells. The 48 ``fakeregfile_32x46`` of the four column buffer slices take
  3,956 of the area.
* The worst setup path (527.2 ps) runs from ``exp_q`` through the output
  scaling into ``gram_o``. Every input path and every path into the macros
  has more slack. The write enables and addresses reach the macros from
  their copies with 1,694.7 ps to spare, and the lane inputs are met with
  642.6 ps (the ``unit_inputs`` group, through the models of the lanes).
* The worst hold path (12.1 ps) runs from ``beat_i`` into the write
  address copies, and the macro pins pass hold with 1.1 ps, because no macro
  pin is driven straight from a port any more.

``pra_gram_lane``:

* The worst setup path (194.6 ps) runs from the input ``row_i`` through a
  16 x 16 product into ``ri_o``. Inside ``pra_gram`` the operands come
  straight from the read data of the column buffer macros, whose output
  delay is well below the 666 ps input budget.
* Every register of the lane drives an output, so the lane has no
  register-to-register path. The first level of the adder tree, which adds
  the products of two lanes, starts at the lane outputs and is therefore
  timed by neither run.
* The 32 lanes of ``pra_gram`` come to 228,032 cells and 27,611 square
  micrometres. The run took 34 seconds, and the lane has no reset.

``pra_gram_reduced``, without its lanes:

* The run is of commit 523e558, with the write registers and register
  copies of ``pra_gram``, and is timed with the lane model. It took
  809.5 s in Yosys and ABC and 137 s for the timing and the models.
* The column buffers are still 46 ``fakeregfile_32x46``, because 16 words
  need a full macro as much as 32 do, so only the logic shrinks.
* No setup path fails. The worst (571.3 ps) is the first level of the
  adder tree, from a lane output into ``tree1_re_q``. Into the lanes setup
  has 642.6 ps, and the macro pins have 1,694.7 ps.
* The worst hold path (21.1 ps) runs from ``beat_i`` into the write word
  register ``write_word_q``, and the macro pins pass hold with 1.1 ps.
  The -10.3 ps of setup and -5.7 ps of hold at ``beat_i`` of the earlier
  run of commit b75684c are gone, because ``beat_i`` no longer reaches a
  macro pin.

``pra_ctx_store``:

* The worst setup path (185.6 ps) runs from the input ``enable_i`` to the
  output ``load_ready_o``. The worst register-to-register path (1,009.2 ps)
  runs from the arbiter's ``start_q`` through the grant and the row address
  into the row macros.
* Hold fails by 11.8 ps where the input ``load_l_i`` drives the row macros,
  for the reason given under ``pra_rob``.

``pra_ctx_store_reduced`` (two engines):

* The worst setup path (501.4 ps) runs from the input ``req_valid_i``
  through the arbiter to the output ``req_ready_o``. The worst
  register-to-register path (1,184.8 ps) runs from ``count_q`` into
  ``grp_q``.
* Hold fails by 11.8 ps where ``load_l_i`` drives the row macros, as in the
  full-size run. The run took 52 seconds.

``pra_rob``:

* The worst setup path (185.9 ps) runs from the input ``wr_rec_i`` to
  ``latency_q``. The worst register-to-register path (527.6 ps) runs from
  ``release_ptr_q`` to ``count_q``.
* Hold fails by 30.0 ps at the write address of the bank macros, which are
  driven straight from ``wr_rec_i`` (see below).

``pra_asort``:

* The worst setup path (534.5 ps) runs from the context of the child in S1
  (``s1_q.vid``, which the netlist names after ``nearest_vid_o``) through a
  buffer chain of its fanout to the output ``child_ready_o``.
* The worst register-to-register path (819.4 ps) runs from the remainder
  ``s2_rem_q`` through the comparison with the step, the pick and the write
  address into the bank macros.
* S1 has 977.5 ps into ``s2_rem_q``, the serial nearest-point step 972.6 ps
  into ``near_acc_q`` and the count update 972.0 ps. The read address from
  the input ``rd_seg_i`` into the bank macros has 736.4 ps, and ``drop_o``
  has 777.2 ps. We timed these with OpenSTA on the run's netlist, with the
  libraries and constraints of ``syn/orfs/timing.tcl`` (``report_checks
  -to`` the named flops and ports, ``-from [get_ports rd_seg_i*]``).
* The worst hold path (1.1 ps) ends at a data pin of a bank macro, which S2
  drives straight from ``s2_q``.

``pra_extend``:

* The worst setup path is also the worst register-to-register path
  (160.8 ps). It runs from the QAM order of the vector tables (flops that
  the netlist names after ``ctx_o``) through the lookup of sqrt(rho2_k) and
  the ring radius product into ``u_pc.setup_product_q``.
* The paths that the second attempt changed have this slack: q in S17
  (``q_re_q``) 263.9 ps, the S2 partial sums 277.9 ps, the nearest point
  307.2 ps, pc2 316.0 ps, the sum of the partials in S3 419.6 ps, the
  reached interval 476.9 ps and the CORDIC 764.7 ps. We timed these with
  OpenSTA on the run's netlist (``report_checks -to`` the named flops).
* ``surv_ready_o`` has 890.7 ps, and no input or output path fails.
* The worst hold path (30.8 ps) runs from ``group_valid_q`` to
  ``report_valid_o``.
* An earlier run of the second attempt (commit dfd3969, 35,826.7 square
  micrometres) failed by up to 2,916.2 ps. Its squarer added each row under
  a condition, which made a chain of adders, and the selects of the context
  in S1 and S17 sat behind the buffer chains of ``vid_q[0]`` (27 cells on
  the worst path) and ``vid_q[16]``. The squarer now gates its rows, S1 registers the row of
  the context, and S16 registers the vector values of S17 (see "RTL changes
  for timing").

``pra_chol_scalars``:

* The worst setup path (290.8 ps) runs from the input ``square_i`` to
  ``gain_part_q``. The worst register-to-register path (827.3 ps) runs from
  ``alpha_rx_q`` to ``product_part_q``, so the scalar steps fit the cycle.

``pra_chol_pivot``:

* The run is of commit c84bd15, with the budget of 252 ps on ``diag_i``
  (see "Block port budgets"). It has 65,780 cells against 65,173 before,
  because the Newton steps now reset their tag. Every path passes.
* The worst setup path (250.6 ps) runs from the input ``select_i`` through
  the selection to the combinational output ``pivot_o``, with 666 ps on
  both ports. ``diag_i`` into ``key_q``, which weighs the diagonal by 1/c^2
  with shifts and adds, has 453.5 ps. We timed the ports with OpenSTA on
  the run's netlist (``report_checks -from`` each input).
* Inside the block that path now takes 1,507.1 ps, 73.7 ps less than in
  the run of commit 523e558, so on this netlist it would also pass the flat
  666 ps budget, by 39.5 ps. The RTL of the weighing is unchanged, and the
  difference comes from the mapping. Inside ``pra_chol`` the diagonal
  comes straight from the ``x_q`` flops of ``pra_chol_matrix``.
* Every register-to-register path has at least 564.5 ps, the V-BLAST pivot
  choice (key comparison, selection and the multiplexers into the Newton
  steps) among them. The worst is inside the Newton steps, from
  ``newton_square_q`` to ``u_newton.b0_q``.
* We tried two changes to the key and took both back, because each made the
  block's own run worse. Summing the terms of the key in two levels of adds
  gave -177.2 ps on the same input path against the flat budget (65,303
  cells). ABC does not see the input delay and built the adds as a ripple
  of ``MAJx2`` cells. Those runs also gave ABC no clock period, which the
  constraints now pass as ``clk_period``. Registering the diagonal ahead of
  the weighing moved the adds behind a flop but put them in front of the
  comparison, and the path from ``diag_q`` to the combinational output
  ``pivot_o`` then failed by 370.7 ps against the output budget (75,302
  cells, 154.8 ps register to register).

``pra_chol``, without its six blocks:

* The worst setup path (793.7 ps) is register to register, from ``pivot_q``
  into ``mdep_q``, the copy of M by depth. ``pivot_q`` no longer drives the
  substitution ports, and its buffer chain on this path fell from 22 to 12
  buffers (580.4 ps in the run of commit f681b1d).
* The row start, row and layer of the substitution are driven by the flops
  ``row_start_q``, ``row_q`` and ``row_layer_q``, which have no other load.
* The run took 5 minutes 4 seconds, 2 minutes of it in ABC, against
  823,801 generic gates and no result while the row lanes were still part
  of it.

``pra_chol_column``:

* Setup fails on input paths only (-228,540.6 ps in total). The worst
  (-381.8 ps) runs from the step token ``subst_i`` through the operand
  select of the scale lanes into their partial products
  (``u_scale.part_q``). Inside ``pra_chol`` the tokens come from the
  ``tok_q`` flops, and ``pra_chol`` timed with the netlists of its blocks
  linked gave the path 180.6 ps.
* The worst register-to-register path (269.6 ps) runs from
  ``u_scale.negate_q`` into ``u_scale.sum_q``. The run took 16 minutes
  30 seconds.

``pra_chol_matrix``:

* The worst setup path (62.4 ps) runs from the input ``swept_i`` through the
  conjugate (a negation with saturation, mapped as a chain of ``OR5x1``
  cells) into ``x_q``. Inside ``pra_chol`` the input comes from the
  ``swept_q`` flops.
* The worst register-to-register path (611.5 ps) is the negation of an entry
  of the first copy, from ``x_q`` back into the same entry.

``pra_chol_subst``:

* With its seven lanes the substitution block comes to 387,878 cells and
  47,649 square micrometres.
* Setup fails on input paths only. The worst (-228.1 ps) runs from
  ``qam_i`` through the layer permutation and the choice of the scale
  constant into the partial products of the conversion to L
  (``conv_part_q``). The row address ``conv_row_i`` into the same partials
  gives -226.7 ps, and the term operands ``mlay_i`` into ``m_sum_q`` give
  -179.8 ps. Inside ``pra_chol`` these inputs come from flops (``job_q``,
  ``perm_q``, the step tokens and the registered ``mlay_o`` of
  ``pra_chol_column``), some of them through the step token logic.
  ``pra_chol`` timed with the netlists of its blocks linked gave these ports
  319.5 ps, 171.8 ps and 553.9 ps.
* The worst register-to-register path (370.0 ps) runs from ``term_q``
  through the read of the L' rows into ``l_sum_q``.

``pra_chol_subst_lane``:

* The worst setup path (143.7 ps) runs from the input ``m_i`` through a
  partial product into ``part_q``. Inside ``pra_chol_subst`` the input comes
  from the ``m_q`` flops.
* The worst register-to-register path (727.8 ps) runs from ``acc_q`` through
  the rounding and saturation into ``v_o``.
* The lane has no reset, so no recovery or removal check applies.

``pra_chol_rows``, without its lanes:

* The run uses the 14-bit row tag of the instance in ``pra_chol``, which is
  now the default of ``tag_t``. The earlier run had a 1-bit tag (17 cells).
* The block holds only the valid, square and tag pipeline. The worst setup
  path (1,432.0 ps) runs from the last tag register to ``tag_o``, and the
  worst register-to-register path (2,081.3 ps) is ``valid_q[0]`` into
  ``valid_q[1]``.

``pra_chol_rows_lane``:

* The run is of commit c84bd15, with the budget of 427 ps on ``x_o`` (see
  "Block port budgets"). It has the cells and area of the run of commit
  f681b1d, and every path passes.
* The worst setup path (50.5 ps) runs from the input ``b_i`` through a
  partial product into ``rr_q``, after the 666 ps input budget. ``a_i``
  has 56.0 ps on the same kind of path. Inside ``pra_chol`` these inputs
  have at least 340.1 ps (see "Whole-unit timing").
* ``x_o`` has 234.6 ps, on the path from ``product_q`` through the
  subtraction, the shift and the saturation. Inside ``pra_chol`` the output
  goes through the write multiplexers of ``pra_chol_matrix`` into ``x_q``.
  We timed the ports with OpenSTA on the run's netlist (``report_checks
  -to`` each output).
* The worst register-to-register path (673.2 ps) runs from ``rr_q`` through
  the five-term sum into ``product_q``.
* Combining the three products into one subtrahend per part in the product
  stage took a subtraction off the output path but gave -24.2 ps against
  the flat budget in the block's own run (52,936 cells), so the change was
  taken back.

``pra_whiten``, without its context store and multipliers:

* The run is of commit 53cac4c, with the buffers in
  ``pra_whiten_buffers``, and is timed with the models of the context store
  and the multiplier array. Every setup path passes. The worst (359.8 ps)
  runs from the input ``ctx_req_valid_i`` to ``ctx_req_ready_o``, which is
  combinational. The paths into the two blocks have 486.8 ps, and the worst
  register-to-register path (1,021.4 ps) ends at a block input. Hold at the
  block inputs is -11.8 ps, the hold failure of the context store's own
  macros seen through its model.
* The earlier run of commit 9ad46a1 had 604.2 ps, from the input
  ``vec_ready_i`` through the dispatch choice to ``vec_valid_o``, with the
  paths into and out of the blocks untimed.
* Before the buffers were sliced, the run of commit f681b1d (with the delay
  target) failed by 3.7 ps at the write enables of the 16 sample buffer
  macros, -58.9 ps in total and no other failing endpoint. The path ran from
  ``wr_bank_q`` through one ``INVx1`` with 36 loads (1,056.0 ps), which also
  drove the write address of all 32 channel and sample macros, and through
  the bank state select and ``beat_ready_o`` into one ``AND3x1`` that drove
  the 16 write enables (551.1 ps). The -546.8 ps of the first run, from
  ``whiten_bank_q`` through the A buffer read address into ``out_q``, came
  from the same kind of net and was measured without the delay target.
* In the netlist every address bit and enable of a buffer slice drives 8
  macro pins (6 for an A slice). We counted the macro pins on each net of
  ``1_2_yosys.v``, and every flop copy is in place (for example 4 flops of
  ``chan_wr_bank_q`` and 18 of ``a_rd_q``).
* The write address fields of ``beat_i`` (``col``, ``block`` and ``re``)
  still reach 16 to 32 macro pins each from the port. Inside
  ``pra_inline`` they come from the whitening beat register of
  ``pra_beat_route``, so one flop drives them, and no run times that net
  whole.
* Hold fails by 30.0 ps where the input ``beat_i`` drives the write address
  of the channel buffer macros (see below). The read addresses from the
  slice copies pass hold by 59.8 ps or more (``report_checks -path_delay
  min -from`` the copies on the run's netlist).
* The run took 44 seconds. The macros (16 ``fakeregfile_128x64`` for the
  samples, 34 ``fakeregfile_64x64`` for the channel and A buffers) take
  about 12,200 of the area.

``pra_whiten_reduced``, without its context store and multipliers:

* The run is of commit 523e558, with the buffers in ``pra_whiten_buffers``,
  and is timed with the models of the reduced context store and of the
  multiplier array. The channel and A buffers are 49 ``fakeregfile_32x46``
  and the sample buffer is 16 ``fakeregfile_64x64``.
* No setup path fails. The worst (501.4 ps) runs from the input
  ``ctx_req_valid_i`` to ``ctx_req_ready_o``, which is combinational. The
  worst register-to-register path (1,057.3 ps) runs from the multiplier
  array into ``out_q``.
* Hold at the context store inputs is -11.8 ps, the hold failure of its own
  macros seen through its model, as at full size. Hold fails by 30.0 ps
  where ``beat_i`` drives the write data of the channel buffer macros.

``pra_whiten_mac``, without its lanes:

* The run uses the parameters of the instance in ``pra_whiten`` (``BankW``
  of 2 and three A write copies), which are now the defaults. The netlist
  holds all three copies of the A write enable and address (3, 6, 9 and 3
  flops of ``a_wr_valid_o``, ``a_wr_bank_o``, ``a_wr_depth_o`` and
  ``a_wr_block_o``).
* No setup path fails. The worst (499.4 ps) runs from ``sum_shift_q``
  through the shift and the saturation of z to the output ``z_o``, which is
  combinational. Inside ``pra_whiten`` the value is written straight into
  the output buffer ``out_q``.
* Before the change the path to ``z_o`` failed by 215.8 ps (-9,367.2 ps in
  total). It started at ``sum_exp_q`` and held the whole rounding of z: the
  shift amount formed from the exponent, the addition of the rounding
  constant on 44 bits, the shift and the saturation. The run of that RTL
  with the delay target (commit f681b1d) gave the same figures as the first
  run without it (38,239 cells, 232.1 ps register to register). The constant is now
  added with the first block of a row and the shift amount is formed at the
  first level of the adder tree, so only the shift and the saturation
  follow ``sum_q``.
* The worst register-to-register path (873.8 ps) runs from the rounding
  shift in ``block_ctrl_q`` through the choice of the rounding constant and
  the 44-bit add into ``sum_q``.
* The first level of the tree, from the product flops of two lanes into
  ``pair_q``, is timed by neither run, because its start points are black
  box pins here and lane outputs in the lane run. It adds four terms of the
  same width as the level from ``pair_q`` into ``quad_q``.
* The worst hold path (10.0 ps) runs from the input ``op_valid_i`` to
  ``opnd_valid_q``. The run took 2 minutes 20 seconds in Yosys and ABC.

``pra_whiten_lane``:

* The worst setup path is also the worst register-to-register path
  (429.9 ps). It runs from the product ``prod_ir_o`` through the term sum
  into the A accumulator ``acc_im_q``.
* The products have 441.7 ps into ``prod_rr_o`` and the rounding of A has
  445.4 ps into ``a_o``. We timed these with OpenSTA on the run's netlist
  (``report_checks -to`` the ``prod_*`` and ``a_o*`` flops).
* The worst hold path (35.7 ps) runs from the input ``acc_exp_i`` to the
  lane's copy of the exponent. The run took 1 minute 19 seconds.

``pra_precode``, without its former and apply:

* The unit is mostly macros (142 ``fakeregfile_32x46`` and 20
  ``fakeregfile_64x64`` for the channel, symbol, factor and weight stores)
  and 2,078 cells of logic. The netlist keeps the 18 register copies
  (``pra_precode_copy``, 95 flops in all) as modules of their own, so the
  area in the table is the total over the hierarchy (``Chip area for top
  module`` in ``synth_stat.txt``). The run is of commit 86b33bb.
* The worst setup path (851.6 ps) runs from the input ``beat_valid_i``
  through the channel write enable, one ``INVx1`` with 16 loads, into the
  channel store macros. The worst register-to-register path (1,016.4 ps)
  runs from ``fill_ptr_q`` through the next state of the slot flags into
  ``fact_ready_o``.
* The copies give the factor store address and enable pins 1,995.5 ps,
  the weight buffer read enable and bank address 1,782.8 ps (one copy per
  26 macros) and the symbol store read enable 2,016.8 ps. The factor store
  write enables, ``fact_valid_i`` gated by the copies, have 1,292.4 ps
  after the 666 ps input budget. We timed these with OpenSTA on the run's
  netlist (``report_checks -to`` the ``ren_in``, ``wen_in`` and address
  pins of each RAM).
* Hold fails by 30.0 ps where the input ``fact_i`` drives the write data of
  the factor store macros (see "Hold at the macro pins").
* The paths between this netlist and the former and apply are timed by the
  run below, not by this one.

``pra_precode_apply``, without its lanes:

* The worst setup path (789.4 ps) runs from the input ``dl_rsp_i`` (TREADY)
  to the output ``re_done_o``. The worst register-to-register path
  (1,711.7 ps) runs from ``read_ptr_q`` to ``reserved_q``.
* The two copies of the column counter (``g_col``) are kept as modules of
  their own, so cells and area are totals over the hierarchy.
* With its 64 lanes the apply comes to 629,532 cells and 78,227 square
  micrometres. The run is of commit 86b33bb and took 2 minutes 59 seconds.

``pra_precode_lane``:

* The worst setup path (183.0 ps) runs from the input ``w_i`` through a
  product into ``prod_q``. Inside ``pra_precode_apply`` the weights come
  from the ``w_q`` flops. The worst register-to-register path (793.8 ps)
  runs from ``prod_q`` into the accumulator.
* The 64 lanes of the apply come to 579,072 cells and 70,550 square
  micrometres. The run is of commit a899a8e and gives the same figures as
  the earlier run without the ABC delay target. It took 2 minutes
  10 seconds on the loaded machine.

``pra_precode_form_lane``:

* The worst setup path (416.4 ps) is register to register, from the
  partial products ``parts_q`` through the shifted complex sum into
  ``sum_q``. The accumulator has 418.7 ps and the rounding into ``out_o``
  has 453.4 ps. No input or output path fails, because the lane registers
  its M operand and rounding shift on entry.
* The worst hold path (12.1 ps) runs from the input ``m_i`` straight into
  the lane's copy of M. Inside ``pra_precode_form`` it is driven by the
  ``operand_m_q`` flop.
* The 32 lanes of the former come to 795,840 cells and 95,525 square
  micrometres. The run is of commit a899a8e and gives the same figures as
  the earlier run of commit bce2af0, which had no ABC delay target. It
  took 2 minutes 12 seconds in Yosys and ABC.

``pra_precode_form``, without its lanes:

* The worst setup path (260.3 ps) is register to register, from
  ``quad_q`` through the four-term add of the norm sum into ``group_q``.
  The next are the last level of that sum (``total_q``, 286.9 ps) and the
  clamp of N2 / n into ``x_q`` (303.1 ps).
* The worst hold path (30.1 ps) runs from the input ``n_layers_i`` to
  ``last_col_q``. The B store is 26 ``fakeregfile_32x46`` macros (2,140 of
  the area), and its write data comes from the lane outputs, so those
  macro pins are not timed in this run. For the same reason the first
  level of the norm sum, from the lane squares into ``quad_q``, is timed by
  no run.
* With its 32 lanes the former comes to 908,934 cells and 112,185 square
  micrometres. The run is of commit a899a8e and gives the same figures as
  the earlier run of commit bce2af0, which had no ABC delay target. It took
  6 minutes 57 seconds on the loaded machine (4 minutes 11 seconds in the
  earlier run), against 1,102,770 generic gates and no result as one flat
  run.

``pra_precode`` with its former and apply, without their lanes:

* This run times the paths between the rest of the unit, the former and the
  apply, which the three runs above leave at black box pins. It is a check
  and not part of any total. ``CONFIG=boundary`` only names the run folder
  (``pra_precode_boundary``), and the black box list on the command line
  replaces the unit's own. The run is of commit 86b33bb and took 7 minutes
  25 seconds (943 MB peak).
* No setup path fails. The worst (282.3 ps) is register to register inside
  the former, from ``scale_part_q`` through the sum of the scaled factor
  into ``scale_sum_q``.
* Between the parts, the weight buffer write enables from the former have
  925.3 ps and their write addresses 1,440.9 ps, the channel store read
  address from the former 699.7 ps, and the weight buffer read enables and
  addresses, now from copies, 1,782.8 ps. We timed these with OpenSTA on
  the run's netlist (``report_checks -to`` the pins of each RAM).
* On commit a899a8e this run failed register to register by 598.9 ps and
  on commit 0a6f77c by 140.0 ps (see "RTL changes for timing").
* Hold fails by 30.0 ps at the factor store write data, as in the run of the
  rest of the unit.

``pra_llr``, without its table and scaling:

* The worst setup path (172.1 ps) runs from the input ``bank_readable_i``
  to ``u_walk.seg_count_q``. The worst register-to-register path (332.1 ps)
  runs from the survivor read ``r_path_q`` through the bit labels and the
  bias product of the first leaf stage into ``b1_product_q``.

``pra_llr_scale``:

* The run is of commit 3587dd6, with the budgets of "Block port budgets"
  on ``diff_set_i``, ``scale_i`` and ``diff_i``. It has the cells and area
  of the run of commit d4017dc, and every path passes.
* The worst setup path (264.9 ps) runs from ``diff_set_i`` through the
  choice of ``scale_i`` and the low partial product of the noise scaling
  into ``m1_low_q``. ``scale_i`` into the same partial products has
  298.9 ps and ``diff_i`` 376.4 ps. We timed the ports with OpenSTA on the
  run's netlist (the worst path from each input).
* A first run on commit c84bd15, with a budget on ``diff_set_i`` only,
  still failed at the other two inputs of the partial products, by
  107.1 ps from ``scale_i`` and by 29.6 ps from ``diff_i`` against the
  666 ps budget (-3,618.9 ps in total). Inside ``pra_llr`` both come
  straight from flops, so they took budgets from the parent as well.
* The worst register-to-register path (679.7 ps) runs from ``m2_set_q``
  into the rounded value ``m3_rounded_q``.
* ``best_bits_i`` has no timed path. Its flops feed only the sign
  assertion, so synthesis removes them.

``pra_llr_table``:

* The worst setup path (604.5 ps) runs from the input ``radius_i`` to
  ``t_clamp_q``. The worst register-to-register path (804.6 ps) runs from
  ``m_depth_q`` through the depth select of the table read into the first
  level of the fill tree (``m1_entry_q``).
* The metric table is 4,864 flops (2 x 64 entries of 38 bits) and no memory
  cell.
* ``make synth UNIT=pra_llr_table SYNTH_CORES=2`` on commit c84bd15 gave
  the figures of the row above. Its model is the one that the timing of
  ``pra_llr`` under "Block port budgets" used.

Hold at the macro pins
----------------------

The fakeram and fakeregfile Liberty files give every input pin of a macro
(addresses, data, enables and mask) a flat hold time of 50 ps, whatever the
slews. At the fast corner a flop switches about 32 ps after the clock, and an
input port has a minimum delay of 20 ps, so a macro pin driven straight from
a flop or a port fails hold by 18 to 30 ps on the ideal clock. Any gate on
the path reduces the failure, and most macro pins have at least an address
sum or a write enable in front of them.

We leave these paths to the flow and change no RTL for them:

* The flow's CTS step (``cts.tcl``) runs ``repair_timing`` after clock tree
  synthesis and detailed placement unless ``SKIP_CTS_REPAIR_TIMING`` is set,
  and the global route step runs it again with the routing parasitics.
* Without ``-setup`` or ``-hold``, ``repair_timing`` repairs both (we read
  this in ``info body repair_timing`` of the installed OpenROAD). Hold repair
  takes every endpoint with a hold check, and the ``hold_rising`` arcs of
  the macro pins are such checks, so buffers are inserted in front of them up
  to ``HOLD_SLACK_MARGIN``.
* ``syn/orfs/config.mk`` leaves the repair on and sets a hold margin of
  10 ps for the layouts (``doc/layout.rst``).

Note that the clock tree also moves these figures, because the clock pins of
the macros and of the flops get different insertion delays. The cost is a few
buffers on each failing bit, which matters on the 1,024-bit write data of the
channel and sample buffers if those fail. ``make pnr UNIT=pra_asort`` ran the
repair and passes hold at every macro pin after routing. In the layouts of
``pra_ingress`` and ``pra_rob`` the repair stopped at the flow's buffer
limit, because the minimum port delays are taken from the ideal clock edge
(``doc/layout.rst``).

RTL changes for timing
----------------------

* ``s_axis_rx`` TREADY is driven from flops through a two-beat skid buffer
  in ``pra_ingress`` (see the interface specification). ``make
  unit-pra_ingress`` passes at full rate.
* The context arbiter (``pra_whiten_rr_arb``, 20 requesters in the context
  store) finds its grant with two find-first-set steps on masked request
  vectors instead of a 20-step search chain. The grant order is unchanged.
  ``make unit-pra_whiten``, ``make formal-pra_whiten_rr_arb`` and ``make
  formal-pra_ctx_store`` pass, and ``pra_ctx_store`` has 1,009.2 ps of slack
  from the arbiter to the row macros.
* ``pra_whiten_mac`` registers its operands after the RAM read, the operand
  select and the lane mask, so the 32 x 16 products start from flops. By
  estimate, the 218 ps output delay of the fakeregfile macros, the select
  and a 32 x 16 product would not fit one cycle at the slow corner. This
  adds one cycle to the whitening latency and none to its rate.
  ``make unit-pra_whiten`` and ``make unit-pra_group`` pass. The
  ``pra_whiten_lane`` run gives the products 441.7 ps of slack from these
  flops.
* The product lanes of ``pra_chol_rows`` and ``pra_chol_subst`` are modules
  of their own (``pra_chol_rows_lane``, ``pra_chol_subst_lane``), so that a
  lane is synthesized once and counted once per instance. The logic is
  unchanged, and the latency of ``pra_chol`` stays at 147 cycles for four
  layers, within the 150-cycle budget. ``make unit-pra_chol`` passes.
* The 32 MAC lanes of ``pra_whiten_mac`` are a module of their own
  (``pra_whiten_lane``) for the same reason. A lane holds its operand
  register, products, A accumulator and A rounding, and the z adder tree
  stays in ``pra_whiten_mac``. Each lane keeps its own copy of the A
  exponent. In the first lane run the exponent was an input, and the path
  from it through the rounding failed by 265.3 ps against the 666 ps input
  budget, while in ``pra_whiten_mac`` one flop would have driven all 64
  rounding shifters. The latency and every value are unchanged. ``make
  unit-pra_whiten`` and ``make unit-pra_group`` print the same cycle counts
  as before, ``make throughput`` gives the same 39.02 cycles per vector per
  engine, and the top-level tests of both builds (``make run-top-<test>``),
  ``make lint``, ``make elab-pra_inline`` and ``make elab-pra_lookaside
  VARIANT=lookaside`` pass. The engine and stage runs of ``make elab`` were
  not repeated, because neither contains the whitening unit.
* The 64 MAC lanes of ``pra_precode_apply`` are a module of their own
  (``pra_precode_lane``) for the same reason. ``make unit-pra_precode``
  passes.
* The 32 product lanes of ``pra_precode_form`` are a module of their own
  (``pra_precode_form_lane``) for the same reason. A lane holds the operand
  select of H or conj(B), the eight partial products, the complex sum, the
  accumulator, the rounding and the two squares of the norm sum. The adder
  tree of the norm, the reciprocal square root and the scaling of M stay in
  the former. Each lane keeps its own copy of the M operand and of the
  rounding shift, one stage earlier than before in the former. In the first
  lane run both were inputs used in the same cycle, and the paths from them
  failed by 102.8 ps (through a product) and 107.9 ps (through the rounding)
  against the 666 ps input budget. The latency and every value are
  unchanged. ``make unit-pra_precode`` prints the same cycles per factor as
  before (54.8, 117.2 and 298.4 for one, four and eight layers) and passes,
  and so do the top-level tests ``dl_four_layers``, ``dl_sqnr_cond100`` and
  ``dl_rank_deficient`` (``make run-top-<test>``), ``make lint``, ``make
  elab-pra_inline`` and the mutant of the former (``dv/mutants/run.sh M33``,
  killed). The other runs of ``make elab`` were not repeated, because
  neither the engine nor the stage contains the precoder.
* The factor store of ``pra_precode`` is 15 banks of six
  ``fakeregfile_32x46`` instead of one array of 90 macros, and each bank
  takes its read enable, read slot, write permission and write slot from a
  copy of those registers of its own (``pra_precode_copy``). With the
  single array, the run of commit f681b1d failed register to register by
  5,169.4 ps. ``form_ptr_q`` drove the read address of all 90 macros
  through one ``INVx1`` (2,897.8 ps), and the launch condition of the
  former, which was also the read enable, drove the 90 ``ren_in`` pins
  through one ``AND3x1`` (2,912.0 ps) into ``form_start_q``. The read
  enable now comes from flops. The factor of the next slot is read as soon
  as it has been written and stays at the macro outputs until the former
  takes it, and the former is launched only once it has been read.
  ``fact_ready_o`` and the write permission are registered from the next
  state of the slot flags. A bank is declared 32 words deep, the depth of
  the macro, so that the wrapper still maps it to macros.
* Yosys merges identical flops (``opt_merge``), so ``pra_precode_copy``
  carries the ``keep_hierarchy`` attribute. On a small module read with
  ``read_slang`` and synthesized with ``synth -flatten``, four identical
  flops came out as one, with a ``keep`` attribute on their wire as well,
  and four copies in kept modules stayed four. The ``pra_precode`` netlist
  of commit a899a8e holds the 15 copies with six flops each, and that of
  commit 86b33bb holds 18 copies with 95 flops, and the apply two more
  with three flops each. The cycles are unchanged.
  ``make unit-pra_precode`` prints the same cycles per factor (54.8, 117.2
  and 298.4 for one, four and eight layers) and passes. The 19 ``dl_*``
  top-level tests, ``mix_back_to_back`` and ``mix_backpressure`` (``make
  run-top-<test> VARIANT=inline SEED=3``), ``make lint-verilator-inline``,
  ``make lint-slang-inline``, ``make elab-pra_inline`` and the mutant of
  the precoder (``dv/mutants/run.sh M34``, killed) pass, and so does
  ``make test VARIANT=inline SEED=3`` (72 of 72). The top-level downlink
  rates under "Rates" in the precoder note (148.3, 150.8 and 308.5 cycles
  per group) and ``make precode-sqnr`` (75.26 dB, 304.2 cycles per group)
  are unchanged. These checks were run on commit a899a8e and repeated on
  commit 86b33bb (see the next item).
* The symbol store and the weight buffers of ``pra_precode`` take their
  read enables from three register copies of ``bank_full_q[apply_bank_q]``
  and read in every cycle after one in which the apply owns a full weight
  bank, and the weight buffers take the bank bit of their read address from
  copies of ``apply_bank_q``. Before, the issue strobe of the apply, which
  is combinational, was their read enable. The run with the former and the
  apply in the netlist (see "Paths") then failed register to register by
  598.9 ps, from ``u_apply.col_o`` through the issue logic to one
  ``AOI21x1`` with 61 loads (1,806.4 ps) and on through ``group_done_o``
  and the next state of the slot flags into ``fact_ready_o``. A run of
  ``make synth UNIT=pra_precode`` on RTL with only the read enables moved
  to copies (not committed) failed by 113.4 ps from ``apply_bank_q``, which drove the bank address of the 52 weight
  buffer macros through one ``INVx1`` (1,688.1 ps), so the bank bit was
  given copies as well. The run with the former and the apply of that
  commit (0a6f77c) failed by 140.0 ps from ``u_apply.col_o``, the column
  counter of the apply, which drove the column address of the same 52
  macros and its own increment through one ``INVx1`` with 55 loads
  (1,696.0 ps). ``pra_precode_apply`` therefore keeps one copy of the
  counter per weight buffer RAM (``col_o`` is now one column per antenna
  block), registered from the counter's next state, and the counter
  itself steers only the issue logic. On commit 86b33bb ``make
  unit-pra_precode`` prints the same cycles per factor and passes, ``make
  test VARIANT=inline SEED=3`` passes (72 of 72), the downlink rates and
  ``make precode-sqnr`` give the figures above with no sample mismatch,
  and ``make lint-verilator-inline``, ``make lint-slang-inline``, ``make
  elab-pra_inline`` and ``dv/mutants/run.sh M34`` (killed) pass.
* The 32 product lanes of ``pra_gram`` are a module of their own
  (``pra_gram_lane``) for the same reason. A lane holds the four real
  products of conj(h_row) h_col and their registers. The sums stay in the
  first level of the adder tree, which adds four products of two lanes in
  one stage as before, so the values and the latency are unchanged.
  ``make unit-pra_gram``, ``make unit-pra_group`` and the top-level tests
  ``back_to_back``, ``eight_layers`` and ``dl_four_layers`` (``make
  run-top-<test> VARIANT=inline SEED=3``) pass, and so do ``make lint`` and
  ``make elab`` for both builds. Both runs above are of
  commit 00fa475, and only a comment of ``pra_gram_lane`` has changed
  since.
* ``pra_pc`` keeps the table ready bit of the survivor in S0 in a flop of its
  own (``s0_ready_q``). It was selected by ``vid_q[0]``, which also selects
  the S1 tables, and the synthesized buffer chain of that net put about
  1.6 ns in front of ``surv_ready_o`` (-343.6 ps at the output). The bit
  follows the table ready flags each cycle, so no survivor waits longer,
  and an assertion checks it against the flags.
* ``pra_pc`` registers the row of the context in S1 and forms the partial
  sums of Pc in S2, and it registers l, 3 l, 5 l, 7 l and the QAM order for
  S17 at S16 by ``vid_q[15]``. The selects by ``vid_q[0]`` and
  ``vid_q[16]`` sit behind long buffer chains in the unplaced netlist, and
  with the carry-save partial sums and the products of S17 behind them the
  paths failed by up to 779.8 ps. The table setup takes l from a register
  of its own instead of the table. The values and the cycles are unchanged,
  and the run of commit aecb20a meets setup (see ``pra_extend`` under
  "Paths").
* ``pra_pc`` forms 3 l, 5 l and 7 l in the first round of the table setup
  instead of forming the bounds 2 l to 14 l from the input ``vec_i``. The
  adders sat behind the 666 ps input delay (-90.1 ps at ``table_near_q``).
  The setup takes 9 cycles and the survivors of a context wait for it, so
  the values are ready in time.
* The channel, sample and A buffers of ``pra_whiten`` are cut by bit
  position into two, two and three ``pra_ram_1r1w`` slices of at most eight
  macros each, and every slice takes its addresses and enables from its own
  copies of the bank pointers and counters. ``pra_whiten_mac`` keeps one
  copy of the A write enable and address per A slice. The macro count is
  unchanged. The copies carry ``(* keep *)`` on their ``always_ff``, and so
  do the registers they copy, because Yosys merges flops that share their
  next state. We checked this on a small case with Yosys 0.69 and
  ``read_slang``. Two flops with one next state came out as one, the
  attribute on the variable declaration did not change that, and with the
  attribute on the ``always_ff`` of both they stayed two through
  ``dfflibmap``. The copies must also be elements of an unpacked array,
  because the bits of one packed vector with a common next state were
  merged to one flop even with the attribute. Assertions check in every
  cycle that each slice has the addresses and enables of the undivided
  buffer.
* ``pra_whiten_mac`` adds the rounding constant of z with the first block of
  a row and forms the rounding shift at the first level of the z adder tree,
  so that only the shift and the saturation remain behind ``sum_q`` on the
  way to ``z_o``. The latency is unchanged, and so is every z, because the
  44-bit sums keep at least three bits of headroom.
* For both changes, ``make unit-pra_whiten`` and ``make unit-pra_group``
  print the same cycle counts, error figures and check counts as before.
  ``make throughput`` gives the same 39.02 cycles per vector per engine with
  no LLR mismatch, and ``make test VARIANT=inline SEED=3`` (72 tests) and
  ``make lint`` pass, and so do ``make test VARIANT=lookaside SEED=3`` (43
  tests), ``make elab-pra_inline`` and ``make elab-pra_lookaside
  VARIANT=lookaside``. The engine and stage runs of ``make elab`` were not
  repeated, because neither contains the whitening unit. The three mutants
  on ``pra_whiten`` (M06, M32 and M38) are still killed at their new lines
  (``dv/mutants/run.sh --one <id>``).
* ``pra_gram`` registers the channel write on its way to the column
  buffers, and each buffer is cut by lane into two slices of 12 macros.
  Every slice takes its write enable and address, and its read enable and
  address, from register copies of its own. The read copies are loaded from
  the next state of the MAC sequencer, so the reads keep their cycle.
  ``beat_ready_o`` comes from a flop loaded from the next state of the
  buffer flags. Before, one ``AND3x1`` drove the write enables of all 46
  macros from ``beat_i`` (-10.3 ps) and one ``INVx1`` their read enables from
  ``mac_state_q`` (55.6 ps). A channel write now reaches its buffer one cycle
  after its beat, which is still before the close beat can start the MAC,
  and the latency from the close beat to the result is unchanged. The slices
  take 48 macros instead of 46. Assertions check in every cycle that each
  copy carries the enables and addresses of the undivided buffer.
  ``make unit-pra_gram`` passes (400 groups, 360 checks), and so do the
  top-level tests ``back_to_back``, ``eight_layers``, ``dl_four_layers``,
  ``reset_mid``, ``random_backpressure``, ``mix_backpressure`` and
  ``throughput_short`` (``make run-top-<test> VARIANT=inline SEED=3``),
  ``make lint-verilator-inline`` and ``make lint-slang-inline``, all on
  commit c22536e.
* ``pra_chol`` registers the row start, row and layer of the substitution
  one cycle ahead in flops that drive only ``pra_chol_subst``
  (``row_start_q``, ``row_q`` and ``row_layer_q``). Before, the start came
  from the step token logic and the layer from ``pivot_q``, which also
  selects the copy of M by depth and drives ``pra_chol_column``. The start
  of the last depth has no slack to give, because its terms must be done by
  the operand tap, so it is taken from the step before it, exactly 18
  cycles earlier. Assertions check the flops against the step tokens and
  ``pivot_q`` at every row start. ``make unit-pra_chol`` prints the same 147
  and 291 cycles for four and eight layers and passes, and so do ``make
  unit-pra_group``, ``make lint`` and ``make test VARIANT=inline SEED=3``
  (73 tests, with ``test_factor_rtl``). The two mutants on ``pra_chol``
  (M21 and M22) are still killed at their new lines.

Engine area
-----------

An engine holds four ``pra_extend`` and 32 ``pra_asort``, so these two units
set most of its area. Both keep their hierarchy in the netlist, and the
tables below take the area of each kept module from ``synth_stat.txt``. The
dealer is part of ``pra_pc``, and the ring tables are functions inside
``pra_psk`` and ``pra_pc``, so neither has a row of its own. Every column is
one run of the named RTL with every table in place. Areas are in square
micrometres.

``pra_extend`` (``make synth UNIT=pra_extend``):

.. list-table::
   :header-rows: 1

   * - part
     - instances
     - before the area work
     - slots and queues cut
     - first attempt
     - walk products
     - second attempt
   * - PC block and dealer (``pra_pc`` without its CORDIC)
     - 1
     - 12,603.7
     - 12,508.1
     - 12,381.0
     - 12,211.1
     - 11,648.2
   * - CORDIC (``pra_cordic``)
     - 1
     - 1,701.7
     - 1,701.7
     - 1,701.7
     - 1,701.7
     - 1,422.0
   * - PS blocks (survivor slots, merger, attempt reports)
     - 8
     - 24,010.2
     - 5,984.2
     - 6,027.8
     - 5,730.6
     - 5,330.9
   * - PSK units (ring setup and tables, descriptor queue, walk, result
       queue)
     - 16
     - 29,119.9
     - 27,153.7
     - 26,947.8
     - 18,710.6
     - 18,169.4
   * - attempt report sums (``pra_extend``)
     - 1
     - 169.4
     - 169.4
     - 169.4
     - 169.4
     - 169.4
   * - total
     -
     - 67,605.0
     - 47,517.1
     - 47,227.7
     - 38,523.5
     - 36,739.9
   * - cells
     -
     - 520,344
     - 360,859
     - 361,813
     - 289,585
     - 278,208

The columns are the RTL before the area work (commit 2f85430), the RTL with
the merged area work (commit bd39f28), the RTL with the first attempt's cuts
(commit f6b92e1), and two runs of the second attempt. Commit 497b087 has
the first three cuts of the second list below and an earlier form of the
fourth (Pc carried to S15, q, pc2 and the nearest point formed at S16 and
S17), and commit aecb20a has all of them. The runs of the second attempt
give ABC the clock period (commit f681b1d), and the earlier runs did not. A
``make synth UNIT=pra_psk`` run of commit f681b1d, whose PSK unit is that of
f6b92e1, gave the same 13,334 cells, 1,677.3 square micrometres and slacks
as the run without the period, so the change of flow moves these figures
little. A run of commit 65f7d7f, whose logic is the same as that of f6b92e1,
gave 47,027.4 (PSK units 26,765.5, PS blocks 5,991.8, PC block
12,399.0), so two runs of the same logic differ by about 200 and the small
changes below are of that order. The earlier figure of 47,375 square
micrometres came from a run with the ring tables mocked and is not
comparable.

The merged area work made these cuts, and the PS blocks fell to a quarter:

* A PS block has three survivor slots and no token queue in front of them,
  so the dealer writes a survivor straight into a slot.
* A PSK unit forms the odd multiples of q at ring load, once per unit and
  not once per slot, looks up the ring's points at load instead of carrying
  them in the descriptors, and keeps six result entries. q is 25 bits wide.
* The PC block forms the survivor margin again at S18 instead of carrying
  it beside the square root.

In the first attempt we made these cuts. Each keeps the child order and
every value, and ``make unit-pra_extend`` runs the same 96,726 cycles as
before.

* A ring is symmetric about the diagonal, so a PSK unit keeps four
  multiples per part, a_j * q, indexed by point rather than by coordinate,
  and looks up only the real parts of the ring's points. The imaginary parts
  are the real parts in reverse order. This trades 232 flops per unit for
  eight small products at ring load. The sequential area of the 16 units
  fell from 8,112.0 to 7,105.2, but the whole unit fell only by 12.9 (0.8
  percent), because the products cost almost what the flops did.
* The PC block keeps 3 l, 5 l and 7 l per context and takes the seven
  nearest-point bounds 2 l to 14 l from them and from l by shifts. With
  the two changes under "RTL changes for timing", the PC block fell by
  127.1.

In the second attempt we made these cuts. Each keeps the child order, every
value and every cycle. ``make unit-pra_extend`` runs the same 96,726 cycles,
``make unit-pra_engine`` prints the same cycle count for each of its tests,
and ``make throughput`` gives the same 39.02 cycles per vector per engine.

* A PSK unit keeps q and multiplies each part by the magnitude of the
  point's coordinate in the select cycle, instead of keeping the four
  multiples per part of the first attempt. This removes 232 flops and six
  products per unit. A ``pra_psk`` run of this cut alone, on RTL that was
  not committed by itself, gave 9,317 cells and 1,223.8 against 1,677.3.
* The walk takes 2 energy - S for the metric from its compare sum and
  1 + 2D, and the side limits from the ring's quarter count, so the energy
  is not kept in the walk and the limits not in the descriptors.
* The reached rings of a survivor are an interval (two ring numbers of 6
  bits) in the token and in the 24 slots, instead of a 32-bit mask.
* The PC block carries Pc (48 bits) to S16 and forms q, pc2 and the nearest
  point in S17, instead of carrying those (86 bits) from S6. pc2 comes from
  a squarer that takes each cross product once.
* A slot reads the values of its stage vector (root, nearest, the
  saturated radius, depth, QAM order and l2) from the PC block tables by
  its vid, and the nearest symbol travels in theta, so a slot is 39 bits
  narrower and the token too.
* The merger adds Gamma to the increment once per PS block, so the PSK units
  have no Gamma select and adder. The increment is clamped at 2^24 - 1,
  which gives the same metric.
* The square root clears the remainder bits that its bound keeps at zero.
* S2 forms the eight partial sums of Pc as carry-save trees with one adder
  each, instead of registering 28 terms (812 flops) in S1 that each took two
  adders. S1 now registers the row of the context (336 flops).
* The CORDIC sums its angle once from the rotation directions, instead of
  carrying z through ten adders.
* A PSK unit forms the ring energy in G3 from one product and one adder.
* The table setup forms l^2 on its first ring multiplier after the last
  round, which removes a 23 x 23 multiplier.
* A PS block writes the attempt counts into its report queue when it forms
  the eoa beat, and keeps no pending copy.

From the first attempt to the second, the PSK units fell by 32.6 percent,
the PS blocks by 11.6, the PC block by 5.9 and the CORDIC by 16.4.

``pra_asort`` (``make synth UNIT=pra_asort``):

.. list-table::
   :header-rows: 1

   * - part
     - instances
     - before
     - stored thresholds cut
     - now
   * - sorter logic
     - 1
     - 2,478.5
     - 1,650.1
     - 806.4
   * - bank (4 ``fakeram_64x22``)
     - 2
     - 236.5
     - 236.5
     - 236.5
   * - total
     -
     - 2,951.4
     - 2,123.1
     - 1,279.4
   * - cells
     -
     - 19,527
     - 13,445
     - 6,397

The columns are commit bd39f28, commit b3e4c7c and commit 381808b. A run
of commit f681b1d, whose sorter is that of b3e4c7c, gave the same figures
and slacks with the delay target for ABC. The sorter is now at 43.3 percent
of its area before the area work (32.5 percent for its logic), so the aim
of halving it is met.

The first two cuts leave the sorter's outputs the same in every cycle:

* A bank kept 16 thresholds of 28 bits, formed by 16 products whenever its
  owner changed. It now keeps the owner's step, radius and segment count,
  taken in the same cycle, and S1 forms (i + 1) * step where it compares.
  This removes 896 flops and 16 of the 32 products. The sorter came to
  2,199.7 (1,726.8 of logic) with this cut alone (commit 76e1c56).
* A bank kept the first entry of each of its 16 segments. The base is now
  the segment times the segment size, formed at the write and read
  addresses, which removes 192 flops.

The sequential area fell from 691.3 to 395.3.

The next cuts keep the order, the values, the drops and the segment counts
of every child, and change the cycle behaviour as stated.

* A bank kept a copy of its owner's step, radius and segment count (106
  flops), loaded in a cycle in which a waiting child was held. A child
  leaves S1 only when its context owns the bank, so S1 now takes them from
  the configuration of the child's own context. The hold cycle after a
  configuration, a release and a nearest-point update is gone.
* The write register S3 (98 flops) is gone. S2 drives the bank address and
  data, so a child is written one cycle earlier.
* Segment i (counted from 1) exists only for l >= i, so it holds at most
  floor(64 / i) paths. The counts take 63 flops a bank instead of 112, and
  one incrementer serves all 32 of them.
* The nearest-point step is formed one bit of seg_recip(l) a cycle with a
  24-bit adder instead of a 24 x 17 product, and the new radius is written
  into its context at once. This removes the product, its 41-bit register,
  the radius register, the 68 reciprocal flops and 50 output flops. The
  nearest-point child now waits 19 cycles in S1 instead of 4.
* Placement needs the number q of multiples k * step (k from 1 to 15) below
  the metric. S1 compares with 4, 8 and 12 steps and registers the high two
  bits of q with the remainder, and S2 compares the remainder with 1, 2 and
  3 steps. This takes 6 comparisons and 2 adders instead of 15 and 7.

Commit 352b63e, with the first three cuts and the serial step, came to
1,148.0 of logic. Of its 907.7 of combinational logic, 463.7 fed the
threshold comparisons, which we found by giving each cell of the netlist to
the flops and macro pins that it feeds (shared evenly where it feeds
several). The quotient and the radius write took the logic to 806.4. The
sequential area is now 255.3, because S2 carries 82 flops of the quotient
(the high bits, the remainder, the step, three steps, the last segment and
the radius comparison) in place of 16 comparison results.

``make unit-pra_asort`` passes, and an assertion checks at every child that
the quotient gives the same segments as the thresholds. ``make
unit-pra_engine`` passes and takes 53,212 cycles instead of 53,107. The
two phases in which every child fails, with a fallback for each vector,
take 64 and 77 cycles more, the phase with retries and fallbacks 19 fewer,
and every other phase is within 12 cycles of its earlier count. ``make
throughput`` stays at 39.02 cycles per vector per engine, because that run
has no fallback, and ``make test VARIANT=inline SEED=3`` passes all 72
tests. ``make lint`` and ``make elab-pra_stage``, the one
elaboration that holds the sorter, pass. The sorter mutant whose line went
with S3 (M18) was replaced by a new draw (M39), which ``make
unit-pra_asort`` kills, and M19, M20 and M31 are still killed
(``dv/mutants/run.sh``). M18 later came back as M57 on the bank hit of the
write in S2 (``doc/verification.rst``, "Mutants").

Engine total
~~~~~~~~~~~~

=======================================  =========  ===========
part                                     instances  area
=======================================  =========  ===========
engine logic (``pra_engine`` row)        1          20,256.2
``pra_extend``                           4          146,959.8
``pra_asort``                            32         40,939.7
``pra_llr`` with its table and scaling    1          18,925.2
total                                               227,080.9
=======================================  =========  ===========

The aim was to halve both units. ``pra_extend`` is at 54.3 percent of its
area before the area work (36,739.9 of 67,605.0 square micrometres), so its
aim is not met. ``pra_asort`` is at 43.3 percent (32.5 percent for its
logic), so its aim is met. We see these further candidates for
``pra_extend`` and have not tried them:

* The PC block keeps the 32 ring radii of each of its four contexts (2,304
  flops) and selects a context for the 96 compares of S17.
* A PSK unit keeps six result entries of 43 bits and four descriptors of
  50 bits. Fewer entries change the cycles. With five result entries, a
  copy of the tree ran ``make unit-pra_extend`` in 97,535 cycles instead of
  96,726.
* The survivor's path (88 bits) is carried through the 19 stages of the PC
  block and held in every slot.
* The PSK units still read the survivor slots through 3-to-1 selects (about
  150 bits). Copying the fields at survivor start costs more flops than the
  selects.

Timing models
-------------

Every unit that is a black box of another run writes an OpenSTA timing model
of itself for each corner (``write_timing_model``), ``model_WC.lib`` and
``model_BC.lib`` beside its netlist. A model is one Liberty cell with the
ports of the unit. It holds a setup and a hold check from each input to
``clk_i``, a clock-to-output delay for each registered output and a delay
for each path from an input straight to an output. The port delays of the
constraints are not part of a model, so a parent sees only the unit's own
share of each path.

A run with black boxes reads the models of their runs at both corners and
renames every black box reference in a copy of its netlist (``linked.v``) to
the model cell, because slang gives each instance a module of its own
(``<module>$<instance path>``). It is then timed with the same libraries and
constraints as any other run. The model that such a unit writes in turn
includes the models of its own blocks, so a top is timed against its units
with every path between them in place, down to the lanes. Paths that stay
inside a unit are timed by the unit's own run only. A black box without a
model stops the timing. Under a reduced parent a black box takes the model
of its reduced run where it has a wrapper, and of its full-size run
otherwise.

A block named in ``SYNTH_LINKED`` (``syn/synth.mk``) writes no model.
Its parent reads the netlist of the block's run instead, with the block's
own black boxes resolved in the same way, and every instance of the block
shares that one netlist. Paths into and out of a linked block are then timed
through its own cells, and the paths inside it are timed again in the
parent. We link ``pra_llr``, five factorization blocks (pivot, column,
matrix, substitution and rows) and the three parts of the precoder, because
their models would take too long to write (see the limits below).
``pra_engine`` and ``pra_chol`` are timed with these blocks
linked and write models of the result, so that a top reads two models in
place of about 1.4 million cells.

After the path groups, the report lists every block module (``TIMING block
ports``) with the worst setup slack into its inputs, the worst hold slack at
them and the worst setup slack from its outputs, over all its instances. A
block that fails at its own ports against the 666 ps budget is judged by
these figures in its parent.

The report gives each of these path groups apart:

.. list-table::
   :header-rows: 1

   * - group
     - endpoints
   * - ``clk_i``
     - the flops and output ports of the run's own netlist and of its linked
       blocks
   * - ``unit_inputs``
     - the data inputs of the black boxes
   * - ``macro_pins``
     - the data inputs of the RAM macros
   * - ``unit_resets``
     - the ``rst_ni`` pins of the black boxes
   * - ``asynchronous``
     - the reset pins of the flops (recovery and removal)

The figures of a run are taken from these groups as follows:

* Setup is the worst slack at the slow corner over ``clk_i``,
  ``unit_inputs`` and ``macro_pins``.
* Hold is the worst slack at the fast corner over ``clk_i`` and
  ``unit_inputs``. Hold at ``macro_pins`` is given apart, because the macros
  have a flat hold time of 50 ps which the layout repairs (see "Hold at the
  macro pins").
* The reset pins of the black boxes and of the flops are given apart,
  because ``rst_ni`` is not buffered before placement.

Note the following limits:

* A model keeps one delay per arc, that of the longest path at its corner.
  Hold at the fast corner from a unit output therefore uses the longest
  clock-to-output path of that output, and a shorter one is not seen. The
  receiving unit's own run checks the hold of its inputs against an arrival
  of 20 ps, and every flop here has a larger clock-to-output delay at the
  fast corner (32 ps for ``DFFHQNx1`` at its lightest load), so only an
  input that fails hold in its own run can fail in place.
* The setup and hold checks of a model are single values, whatever the slew
  at the input, and its input capacitance is the load of the input net.
* Each unit was mapped by ABC against its own port budgets, so a unit
  synthesized in place could differ.
* As for every run, the clocks are ideal and the netlist has no wires and no
  buffer trees.
* Writing a model takes one timing search per input bit and edge, and
  after each search OpenSTA visits every endpoint of the unit, so its time
  grows with the inputs, their fan-out cones and the size of the unit.
  ``make synth-timing`` took 55 s for ``pra_whiten_lane``, 127 s for
  ``pra_llr_table``, 279 s for ``pra_chol_rows_lane``, 410 s for
  ``pra_extend`` and 1,075 s for ``pra_llr_scale`` (592 input bits) on the
  shared machine, and it was stopped after 1,231 s for ``pra_llr`` (3,748
  input bits) without a model. ``pra_llr`` is therefore linked into
  ``pra_engine``, whose own 1,219 input bits reach mostly short cones, and
  the engine's models then took about one minute per corner. The models of
  ``pra_chol`` (4,221 input bits, with about 591,000 cells of its blocks
  linked) took about three to four minutes per corner.

Whole-unit timing
-----------------

The units below have blocks that are linked, so each run times the unit
whole, down to the models of its lanes and leaf blocks. The timing runs are
of commit 0bc39f6 and use the netlists of "Results", with ``pra_engine``
from its run of commit 53cac4c, whose engine logic is that of this tree.
Some netlists were made in other work folders on the same RTL and copied:
``pra_precode`` and ``pra_precode_form`` at both sizes from runs of commit
544d466, ``pra_precode_apply`` at full size from a run of commit 523e558,
the reduced top from a run of commit 523e558, and ``pra_chol_rows_lane``
and ``pra_chol_scalars`` from runs whose factorization RTL is that of this
tree. The precoder figures under "Results" are of the earlier runs of
commits 86b33bb and a899a8e.

.. list-table::
   :header-rows: 1

   * - unit
     - linked
     - models
     - setup WC
     - hold BC
     - unconstrained endpoints
     - peak memory
     - time
     - make target
   * - ``pra_engine``
     - ``pra_llr``
     - ``pra_extend``, ``pra_asort``, ``pra_llr_table``, ``pra_llr_scale``
     - 332.1
     - 21.0
     - 0
     - 1.5 GB
     - 341 s
     - ``make synth-timing UNIT=pra_engine``
   * - ``pra_chol``
     - pivot, column, matrix, substitution, rows
     - ``pra_chol_subst_lane``, ``pra_chol_rows_lane``, ``pra_chol_scalars``
     - 140.8
     - 24.9
     - 0
     - 3.4 GB
     - 2,299 s
     - ``make synth UNIT=pra_chol``
   * - ``pra_precode``
     - ``pra_precode_form``, ``pra_precode_apply``
     - ``pra_precode_lane``, ``pra_precode_form_lane``
     - 296.4
     - 25.3 (-30.0 at macro pins)
     - 0
     - 1.3 GB
     - 949 s
     - ``make synth-timing UNIT=pra_precode``

Peak memory and time are those of OpenSTA on the shared machine. They
include the block port report, and for ``pra_engine`` the writing of its
models. The ``pra_chol`` run was stopped in its summary, after every figure
above had been reported, because each register-to-register search took
about five minutes at this size. Its models were then written by ``make
synth-timing UNIT=pra_chol SYNTH_MODEL_ONLY=1`` in 473 s (3.1 GB).

``pra_engine``:

* The worst setup path (332.1 ps) is the register-to-register path of the
  LLR unit, from the survivor read ``r_path_q`` into ``b1_product_q``, as
  in the run of ``pra_llr``. The worst path into a model is from
  ``u_table`` into ``diff_set_i`` of ``u_scale`` (415.2 ps).
* The worst hold path (21.0 ps) runs from the input ``ctx_req_ready_i`` to
  ``u_llr/front_state_q``.
* Into the 32 sorters setup has 776.0 ps and hold 66.0 ps, and out of them
  setup has 343.9 ps. Into the four extend units setup has 482.3 ps and
  hold 80.2 ps.
* The model of ``pra_extend`` is that of its run of commit d4017dc. Since
  then the extend unit resets ``group_vid_q`` and ``report_vid_o``, which
  changes the flop type of these two registers and nothing else.

``pra_chol``:

* The worst setup path (140.8 ps) runs from the step token ``tok_q``
  through ``subst_i`` of ``pra_chol_column`` and the operand select of its
  scale lanes into ``u_scale.part_q``. In the column's own run this input
  path fails by 381.8 ps against the 666 ps budget.
* The worst hold path (24.9 ps) runs from the input ``gram_i`` to
  ``active_q``.
* The worst path into a model runs from ``tok_q`` into a row lane
  (340.1 ps).

``pra_precode``:

* The worst setup path (296.4 ps) is the first level of the norm sum, from
  the square outputs of a former lane into ``quad_q``. No earlier run timed
  it, because it starts at a black box pin in the former's run and at a lane
  output in the lane's run.
* Hold is 25.3 ps on the data pins of the flops and models. At the macro
  pins it is -30.0 ps, where the input ``fact_i`` drives the write data of
  the factor store (see "Hold at the macro pins").
* The weight buffer, the channel store and the lanes are met from the former
  and the apply with 309.1 ps or more.

Blocks in their parents
~~~~~~~~~~~~~~~~~~~~~~~

Five blocks failed setup at their own ports against the 666 ps budget. Each
is timed in its parent from the real start and end points, and passes there.
The slack in the parent is the worst setup path through the block's inputs
or, for ``pra_chol_rows_lane``, from its outputs, over every instance
(``TIMING block ports`` in the parent's report). Three of the blocks now
have budgets from their parents at these ports (see "Block port budgets"),
and their own runs with these budgets pass.

===========================  ==========  ============  =============  ===============
block                        own run at  own run with  in the parent  parent run
                             666 ps      its budgets
===========================  ==========  ============  =============  ===============
``pra_chol_column``              -381.8                        140.8  ``pra_chol``
``pra_chol_subst``               -228.1                        171.8  ``pra_chol``
``pra_llr_scale``                -145.1         264.9          415.2  ``pra_engine``
``pra_chol_pivot``                -34.2         250.6          193.0  ``pra_chol``
``pra_chol_rows_lane``             -4.4          50.5          385.1  ``pra_chol``
===========================  ==========  ============  =============  ===============

The own runs at 666 ps of the substitution, the pivot and the row lane were
timed on commit 523e558. The column figure is that of its run of commit
f681b1d. Its runs of commits 1b930f9 and 1dbd5b8 (see "Results") have
-395.2 ps at the same port, and the parent was not timed again with them. That
of the scaling is of commit d4017dc, whose RTL is the same. The runs with
budgets are those of "Results". The worst path of the pivot and of the row
lane with budgets is no longer at the budgeted port but at an input with
the flat budget (``select_i`` and ``b_i``). ``make synth UNIT=pra_llr
SYNTH_CORES=2`` on commit c84bd15 gave ``pra_llr`` the figures of its row
under "Results" and again 415.2 ps into ``u_scale``.

Whole-top timing
----------------

``make synth UNIT=pra_inline`` (and likewise ``pra_lookaside`` and
``pra_inline CONFIG=reduced``) times the top's own netlist with every unit
in place, and the last line of its summary (``whole setup WC ... hold BC
...``) gives the whole-top figure. ``make synth-timing`` repeats the timing
of a finished run. Setup is taken at the slow corner and hold at the fast
corner, before placement, with the constraints of every other run.

The units are in place as follows. A model is written by the unit's own
run, with its linked blocks and the models of its leaf blocks in place, so
every path between the top and a unit, and between the blocks of a unit, is
timed by one of the runs.

.. list-table::
   :header-rows: 1

   * - unit
     - in the top
     - blocks
   * - ``pra_engine``
     - model
     - ``pra_llr`` linked, ``pra_extend``, ``pra_asort``, ``pra_llr_table``
       and ``pra_llr_scale`` as models
   * - ``pra_chol``
     - model
     - pivot, column, matrix, substitution and rows linked, their lanes and
       ``pra_chol_scalars`` as models
   * - ``pra_gram``
     - model
     - lanes as models
   * - ``pra_whiten``
     - model
     - ``pra_ctx_store`` and ``pra_whiten_mac`` as models, the latter with
       its lanes as models
   * - ``pra_precode``
     - linked
     - ``pra_precode_form`` and ``pra_precode_apply`` linked, their lanes as
       models

No hold repair runs before layout. The hold figure is therefore counted on
the data pins of the flops and of the unit models (the ``clk_i`` and
``unit_inputs`` groups), and the macro pins, whose flat 50 ps hold time the
layouts' repair clears, are given apart (see "Hold at the macro pins").

.. list-table::
   :header-rows: 1

   * - top
     - setup WC
     - hold BC, data pins
     - hold BC, macro pins
     - unconstrained endpoints
     - peak memory
     - time
     - make target
   * - ``pra_inline``
     - 296.4
     - 1.4
     - -1.6
     - 22
     - 2.1 GB
     - 236 s
     - ``make synth-timing UNIT=pra_inline``
   * - ``pra_lookaside``
     - 423.1
     - 1.4
     - -30.0
     - 16
     - 0.9 GB
     - 81 s
     - ``make synth-timing UNIT=pra_lookaside``
   * - ``pra_inline_reduced``
     - 307.2
     - 1.4
     - -1.6
     - 13
     - 1.7 GB
     - 166 s
     - ``make synth-timing UNIT=pra_inline CONFIG=reduced``

Slacks are in ps. The timing runs are of commit cd6a6ac, on the netlists
of the unit runs made before it, with the lookaside top run again on commit
523e558 (same cells and area as before, although the DMA RTL had changed
since 53cac4c) and the reduced top run on commit 523e558. No path between
units failed setup or hold on the data pins, so no RTL was changed for the
whole-top timing.

The tops have not been timed on commit 1dbd5b8. Since commit cd6a6ac the
RTL of ``pra_rob``, ``pra_extend``, ``pra_whiten_mac``, ``pra_chol_newton``
(in the pivot), ``pra_precode_form``, ``pra_precode_apply``,
``pra_chol_column``, ``pra_whiten`` and ``pra_dma`` has changed, so the
figures below are of the earlier RTL. Every unit was to be run again on
commit 1dbd5b8, in the order of its black boxes, but on the shared machine
``pra_chol_column`` took 103 minutes and ``pra_extend`` 62 minutes. When
we stopped starting runs, ``pra_llr``, ``pra_engine``, ``pra_gram``,
``pra_precode``, ``pra_ingress`` and all the reduced units had no finished
run on that commit, so every top still lacks the model or
netlist of at least one unit. The runs that finished are the rows of
commit 1dbd5b8 under "Results", and ``pra_chol`` has its models. After
commit 1dbd5b8, ``pra_precode`` changed its factor store reads (commit
3ea4da1) and ``pra_csr`` gained its ring write checks (commit 04a7698),
so the next timing of the tops needs these two again. The ``pra_csr`` row
under "Results" is of its own run at its default parameters.

The worst paths between the top and each unit, from the ``TIMING block
ports`` table of each run (setup into the unit, hold into it, setup out of
it):

=================  ========================  ========================
unit               ``pra_inline``            ``pra_lookaside``
=================  ========================  ========================
``pra_engine``     874.0 / 97.8 / 644.3      874.0 / 97.8 / 644.3
``pra_chol``       843.4 / 76.7 / 1,557.7    843.4 / 96.1 / 1,433.9
``pra_gram``       1,557.7 / 38.2 / 843.4    1,557.7 / 38.2 / 843.4
``pra_whiten``     644.3 / 1.4 / 849.4       644.3 / 1.4 / 855.8
``pra_precode``    1,205.4 / -1.6 / 1,077.9  none
=================  ========================  ========================

``pra_inline``:

* The worst setup path (296.4 ps) is inside the precoder, the first level
  of the norm sum (see "Whole-unit timing"). The worst path into a macro
  runs from ``u_rob.release_ptr_q`` into the ROB bank macros (647.4 ps).
* The worst hold path (1.4 ps) runs from the ``pra_beat_route`` flop
  ``beat_o[1155]`` into ``beat_i`` of ``pra_whiten``, whose beat data goes
  straight to the buffer macros. The model keeps the largest hold margin of
  each input bit, so the figure errs on the safe side.
* Hold at the macro pins is -1.6 ps, from the beat register ``beat_o[2310]``
  of ``pra_beat_route`` into the write data of the precoder's symbol
  store. The -1.6 ps into ``pra_precode`` in the table above is this path.
  Hold into the apply and the former has 32.0 ps and 69.9 ps.
* From ``pra_beat_route`` into ``beat_i`` of ``pra_gram`` setup has
  1,557.7 ps and hold 38.2 ps, so the Gram input and the beat flop that
  feeds it pass with margin.
* The 22 unconstrained endpoints are all fed by unit outputs that the
  units' netlists tie low (``TIELOx1``), so no signal reaches them. They are
  the depth field of the LLR unit's context request in each engine (three
  bits of ``ctx_req_i`` of ``pra_whiten`` per engine), bit 4,096 of
  ``gram_o`` into ``pra_chol``, and nine register file flops
  (``u_csr.increment``) whose sum comes from tied event bits of the
  engines. We listed them with ``check_setup -verbose
  -unconstrained_endpoints`` and traced each kind to its tie cell with
  ``report_checks -unconstrained`` on the run's ``linked.v``.

``pra_lookaside``:

* The worst setup path (423.1 ps) runs from the APB address to a counter of
  the register file (``u_csr.count_q``), as in the partial run. The worst
  hold path is the one into ``pra_whiten`` described above (1.4 ps).
* Hold at the macro pins fails by 30.0 ps at the write data of the DMA read
  buffer, which takes the R data straight from ``axi_rsp_i``.
* The 16 unconstrained endpoints are of the same kinds as in ``pra_inline``,
  with three register file flops in place of nine.

``pra_inline_reduced``:

* The worst setup path (307.2 ps) is inside the reduced precoder, the clamp
  of N2 / n from ``x_part_q`` into ``x_q``. Setup into the engines has
  1,036.8 ps and into the factorization 843.3 ps.
* The worst hold path (1.4 ps) is the one into ``beat_i`` of the whitening
  unit, as in ``pra_inline``. A run with the reduced whitening unit linked
  instead of its model (``pra_whiten`` added to ``SYNTH_LINKED``) gave the
  same setup and 12.4 ps of hold on the data pins, from the factor register
  ``whiten_fact_q`` into the reduced context store, whose own run fails
  hold there by 11.8 ps against the 20 ps input budget. The beat path then
  ends at the buffer macros with 1.4 ps.
* Hold at the macro pins is -1.6 ps, on the same path into the precoder's
  symbol store as in ``pra_inline``.
* The 13 unconstrained endpoints are of the same kinds as in
  ``pra_inline``. We listed them on the run with the whitening unit linked,
  where they are the tied depth bits of two engines, bit 4,096 of the Gram
  output and six register file flops.

Top totals
----------

A top's total adds its own run and the runs of all its black boxes, each
once per instance, down to the lanes. Cells and area come from the
``synth_stat.txt`` of each run, and the area includes the macros. Each
figure comes from ``make synth UNIT=<part>``, with ``CONFIG=reduced`` for
the parts whose name ends in ``_reduced``. The table gives the figures of
one instance, the instance count in each top and the commit of the run.
``full`` is ``pra_inline`` at 64 antennas and four engines, ``reduced`` is
``pra_inline`` with ``ReducedCfg`` and ``lookaside`` is ``pra_lookaside``.
Every run had the ABC delay target. The parts whose RTL has changed since
their run are named under "Results".

=========================  =======  ========  ====  =======  =========  =======
part                         cells      area  full  reduced  lookaside  run
=========================  =======  ========  ====  =======  =========  =======
``pra_inline``              90,452  17,446.1     1                      53cac4c
``pra_inline_reduced``      78,293  14,009.4              1             8e777a8
``pra_lookaside``           73,616  16,617.5                         1  53cac4c
``pra_engine``             163,860  20,256.2     4        2          4  f681b1d
``pra_extend``             278,208  36,739.9    16        8         16  d4017dc
``pra_asort``                6,389   1,279.4   128       64        128  523e558
``pra_llr``                 40,983   4,976.8     4        2          4  53cac4c
``pra_llr_table``           66,508   8,415.0     4        2          4  d4017dc
``pra_llr_scale``           47,358   5,713.6     4        2          4  d4017dc
``pra_chol``                83,386  11,211.0     1        1          1  02f5db0
``pra_chol_pivot``          65,173   7,707.0     1        1          1  f681b1d
``pra_chol_column``        238,964  29,669.1     1        1          1  f681b1d
``pra_chol_matrix``         73,015   8,792.3     1        1          1  f681b1d
``pra_chol_subst``         130,537  16,056.3     1        1          1  f681b1d
``pra_chol_subst_lane``     36,763   4,513.3     7        7          7  30425f5
``pra_chol_rows``               57      13.0     1        1          1  0c12403
``pra_chol_rows_lane``      50,052   6,140.4     8        8          8  f681b1d
``pra_chol_scalars``        21,543   2,641.0     1        1          1  f681b1d
``pra_gram``               104,907  18,286.5     1                   1  53cac4c
``pra_gram_reduced``        88,788  15,577.6              1             b75684c
``pra_gram_lane``            7,126     862.8    32       32         32  53cac4c
``pra_whiten``              20,413  14,476.8     1                   1  53cac4c
``pra_whiten_reduced``      19,677  10,096.8              1             8e777a8
``pra_ctx_store``           14,144   2,681.7     1                   1  53cac4c
``pra_ctx_store_reduced``   13,876   2,640.8              1             b75684c
``pra_whiten_mac``          37,486   4,880.2     1        1          1  53cac4c
``pra_whiten_lane``         17,343   2,073.0    32       32         32  d4017dc
``pra_precode``              2,078  16,524.9     1        1             86b33bb
``pra_precode_form``       113,094  16,659.9     1        1             a899a8e
``pra_precode_form_lane``   24,870   2,985.2    32       32             a899a8e
``pra_precode_apply``       50,460   7,676.7     1        1             86b33bb
``pra_precode_lane``         9,048   1,102.4    64       64             a899a8e
=========================  =======  ========  ====  =======  =========  =======

The totals leave out the black boxes, which each parent run counts as one
cell of no area.

======================  ==========  ===========
top                          cells         area
======================  ==========  ===========
``pra_inline``          10,405,350  1,424,509.1
``pra_inline_reduced``   7,104,082    959,421.9
``pra_lookaside``        8,847,970  1,216,739.0
======================  ==========  ===========

Area by unit, in square micrometres and in percent of the top:

=============  ================  ================  ================
unit                       full           reduced         lookaside
=============  ================  ================  ================
top logic        17,446.1 (1.2)    14,009.4 (1.5)    16,617.5 (1.4)
engines        909,048.0 (63.8)  454,524.0 (47.4)  909,048.0 (74.7)
factorization  156,806.0 (11.0)  156,806.0 (16.3)  156,806.0 (12.9)
Gram             45,896.1 (3.2)    43,187.2 (4.5)    45,896.1 (3.8)
whitening        88,371.4 (6.2)    83,953.8 (8.8)    88,371.4 (7.3)
precoder       206,941.5 (14.5)  206,941.5 (21.6)              none
=============  ================  ================  ================

Note the following about these totals:

* The reduced Gram and whitening runs of commit 523e558 (see "Results") are
  not in these totals yet. The new Gram run adds 18,123 cells and 2,873.4
  square micrometres to the reduced top.

* No timing is added up here. The paths between a top and its units are
  timed through the models (see "Whole-top timing").
* The reduced top has half the engines, but its factorization, engine and
  precoder units are the full-size ones, so it has 67 percent of the
  full-size area. The precoder is now sized by ``Cfg.max_rx``, but no run
  of the reduced precoder is in these totals. The Gram and whitening units
  shrink little, because the Gram column buffers need a full macro depth at
  both sizes and the multiplier lanes of the whitening unit do not scale
  with the antennas.
* Of the 15 units that were run again with the delay target on commit
  f681b1d, 12 came out with the same cells and area as in their earlier
  runs. ``pra_chol`` gained 2 cells, ``pra_engine`` gained 267 and
  ``pra_llr`` lost 1,781. The RTL of the last two had changed since their
  earlier runs, and we have not looked into the differences further.

Not run
-------

Place and route is in ``doc/layout.rst``. The machine was shared with other
builds during these runs (load average 22 to 26 on 8 cores), so the flat runs below
took far longer than on an idle machine.

* The model of ``pra_llr`` was not written to the end. The earlier run was
  stopped after 1,231 s, and a model-only run (``SYNTH_MODEL_ONLY=1``) was
  stopped after 17 minutes without the slow-corner model, so its writing
  time is still unknown. ``pra_engine`` links the unit instead (see "Timing
  models").
* ``pra_extend`` was synthesized again on commit 1dbd5b8, but
  ``pra_engine`` was not, so no engine model holds the current extend
  model.
* The tops were not timed on commit 1dbd5b8, because several of their
  units had no finished run on it (see "Whole-top timing").
* ``pra_chol`` as one flat run did not finish. It was stopped after 76
  minutes (58 CPU-minutes) in the Yosys coarse passes, with mocking on. It is
  now split: ``SYNTH_BLACKBOXES_pra_chol`` leaves its pivot, column, matrix,
  substitution, row and scalar blocks as black boxes, and each block is a
  unit of its own. Every block now has a result, and ``pra_chol`` totals
  1,269,952 cells and 156,746 square micrometres with the earlier pivot
  and scalar runs.
* ``pra_chol_subst`` as one flat run came to 469,692 generic gates after the
  change to three real products, and was stopped after 40 minutes, 34 of
  them in ABC, to leave the synthesis slot to the lane split. Its lanes now
  have a run of their own and the rest took 10 minutes.
* ``pra_llr`` as one flat run was stopped after 61 minutes, still in ABC
  with 272,326 generic gates. The metric table and the scaling are now split
  off (``SYNTH_BLACKBOXES_pra_llr``). Both parts and the rest of the unit
  have results, and the unit totals 156,543 cells and 19,078 square
  micrometres.
* The reduced top (``make synth UNIT=pra_inline CONFIG=reduced``) was first
  stopped after 3 minutes of Yosys, in the coarse passes, at 5.6 GB and
  rising, with only ``pra_engine`` and ``pra_chol`` as black boxes. With the
  Gram, whitening and precoder units also left as black boxes it has a
  result, and both full-size tops now take the same list. The paths into
  and out of the black boxes of a top are timed by no run, and no top has
  been synthesized flat.
* ``pra_pc`` was not run on its own again (see "PC block").
* ``pra_gram`` as one flat run came to 390,241 generic gates and was
  stopped after 16 minutes, 14 of them in ABC. Its product lanes now have a
  run of their own (``pra_gram_lane``), and the rest of the unit took
  5 minutes.
* ``pra_whiten_mac`` as one flat run came to 799,489 generic gates and was
  stopped after 5 minutes, shortly after it entered ABC, because ABC had not
  finished the flat ``pra_chol_subst`` (469,692) or ``pra_precode_apply``
  (741,395) in half an hour. Its lanes are now split off
  (``SYNTH_BLACKBOXES_pra_whiten_mac``), and both the lane and the rest of
  the unit have results.
* ``pra_precode`` has no flat result. A run with mocking stopped on a Yosys
  assertion in ``memory_map`` and a run with every store as flops was killed
  by the operating system at 6.3 GB, both before the macro mapping. It is now
  split into ``pra_precode_form``, ``pra_precode_apply`` and the rest.
  ``pra_precode_apply`` as one flat run came to 741,395 generic gates and
  was stopped after 28 minutes, 23 of them in ABC. With its lanes split off
  it has a result, and so has the rest of ``pra_precode``.
  ``pra_precode_form`` came to 1,102,770 generic gates and was stopped after
  7 minutes, as it entered ABC. Its 32 product lanes are now split off
  (``SYNTH_BLACKBOXES_pra_precode_form``), and both the lane and the rest of
  the former have results. With the former, the apply and their lanes,
  ``pra_precode`` comes to 1,540,544 cells and 206,937 square
  micrometres. All five runs had the ABC delay target. The runs of the rest
  of the unit and of the apply are of commit 86b33bb, and the other three
  are of commit a899a8e, whose former and lanes are the same as in
  86b33bb.
