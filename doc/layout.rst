Place and route
===============

We take blocks from the RTL to a routed layout with the stock OpenROAD flow
scripts on ASAP7, with the flow configuration (``syn/orfs/config.mk``) and the
constraints (``syn/orfs/constraints.sdc``) of synthesis, at 2220 ps. A layout
passes when every net is routed, the detailed router reports no DRC
violation, and no slack is negative at either corner on the extracted
parasitics. The platform gives the RAM macros one typical library (0.7 V,
25 C), so paths to and from the macros are timed with typical macro arcs at
both corners.

Running
-------

``make pnr UNIT=pra_asort`` lays out one block. ``make pnr`` runs the list
``PNR_UNITS`` one block after another, smallest first and then the two blocks
whose lanes are black boxes, and names the blocks that failed.
``CONFIG=reduced`` selects the wrapper ``<unit>_reduced`` as in synthesis,
and a run uses ``PNR_CORES`` (4) threads.

A block is laid out at the size that it has in the full build. Where its
module defaults differ from its instance there, ``make pnr`` synthesizes a
wrapper in ``syn/wrappers`` instead (``PNR_TOP_<unit>``). Only ``pra_csr``
has one, ``pra_csr_inline``, which sets the parameters of ``pra_inline`` and,
as the inline top does, ties the ring and DMA inputs to zero and leaves the
ring outputs open.

Only flat netlists can be placed. A unit with a black box list
(``SYNTH_BLACKBOXES_<unit>``, or ``SYNTH_BLACKBOXES_<unit>_reduced`` for
``CONFIG=reduced``) is refused, because its black boxes have no LEF. The
layout is always of a flat netlist, and the kept hierarchy of the
``pra_asort`` and ``pra_extend`` synthesis runs is not used.

Flow settings can be changed for one block or one run without editing
``config.mk``, with ``PNR_SETTINGS_<unit>`` or ``PNR_SETTINGS`` (for example
``PNR_SETTINGS="CORE_UTILIZATION=30"``). They go to the flow's command line
and take precedence over ``config.mk``.

.. list-table::
   :header-rows: 1

   * - target
     - action
   * - ``make pnr UNIT=...``
     - ``make pnr-synth`` and then ``make pnr-layout``
   * - ``make pnr-synth UNIT=...``
     - synthesis of the flat block, refused for a unit with black boxes
   * - ``make pnr-layout UNIT=...``
     - the layout on the netlist of the last synthesis, with the flow's layout
       steps cleaned first, because the flow does not track its settings
   * - ``make pnr-resume UNIT=...``
     - continues a stopped layout from its last finished step, with the
       netlist and settings of the steps already made, and runs the checks
   * - ``make pnr-check UNIT=...``
     - the checks of a finished layout again

Each run copies ``rtl/``, ``syn/wrappers`` and ``syn/asap7`` into
``build/pnr/src/<unit>_<config>`` and works in ``build/pnr`` with the folder
scheme of ``make synth``, so a layout never overwrites a synthesis result. The
flow log is ``build/pnr/<unit>_<config>.log``, and the checks are written to
``build/pnr/reports/asap7/<unit>_<config>/base/pnr_check.rpt``. The flow does
track the SDC, so a change of ``constraints.sdc`` makes the next run
synthesize the block again.

Flow
----

The run goes through the flow's own steps and stops at the final report
(``6_report.log``), because none of the checks needs the GDS merge.

#. Synthesis as in ``make synth``.
#. Floorplan, macro placement (``rtl_macro_placer``), tap cells and the
   platform's power grid, which connects the macros on M4 and M5.
#. Global placement without pins, pin placement on M4 and M5, global placement
   with the pins (timing and routability driven, density 0.60), buffering and
   resizing, and detailed placement.
#. Clock tree synthesis, then ``repair_timing`` for setup and hold.
#. Global routing with a second ``repair_design`` and ``repair_timing`` on the
   global route parasitics, then detailed routing and filler cells.
#. The final report, which extracts the parasitics with OpenRCX and the
   platform's rules and writes ``6_final.odb``, ``6_final.sdc`` and
   ``6_final.spef``.

Both corners are read in every step (``CORNERS = WC BC``), so both repairs
fix setup and hold at both corners. The hold repair is what clears the 50 ps
hold time of the macro pins (synthesis note, "Hold at the macro pins"). These
settings differ from the flow's or the platform's defaults, or have none:

======================================  ===========================================  ==================================================
variable                                value                                        reason
======================================  ===========================================  ==================================================
``CORE_UTILIZATION``                    40                                           the flow has no default. It leaves room for the
                                                                                     hold buffers and for routing around the macros.
``CORE_ASPECT_RATIO``, ``CORE_MARGIN``  1, 2 um                                      a square core with a small margin for the pins
``MACRO_PLACE_HALO``                    2 2 (platform 10 10)                         a 10 um halo would make a ``fakeram_64x22`` (5.9 x
                                                                                     11.2 um) take more than ten times its own area. 2
                                                                                     um matches the halo of the platform's macro power
                                                                                     grid.
``PLACE_PINS_ARGS``                     ``-min_distance 1 -min_distance_in_tracks``  ``pra_ingress`` has 5,589 port bits. Its core at
                                                                                     40 percent is 94.3 x 94.2 um, which gives the pin
                                                                                     placer 8,080 slots at one track and about 4,040 at
                                                                                     the default of two.
``HOLD_SLACK_MARGIN``                   10 ps (default 0)                            hold is repaired on the global route parasitics,
                                                                                     and with the extracted parasitics a data pin of a
                                                                                     ``pra_asort`` bank macro then failed hold by 1.0
                                                                                     ps
======================================  ===========================================  ==================================================

Every other setting of place and route is the platform's.

Port constraints
----------------

Every port has a maximum delay of 666 ps (30 percent of the cycle), and a
minimum delay of 20 ps on inputs, 32 ps on ``rst_ni`` and 0 ps on outputs.
These delays count from the clock pin of one flop of the unit, which the SDC
gives to ``set_input_delay`` and ``set_output_delay`` as ``-reference_pin``.
It takes the first clock pin of a ``DFF*`` cell in name order when it is
read, and the flow writes that pin by name into the SDC of every later step.

In the parent, the flops that drive and capture a block's ports sit on the
same clock tree as the block's own flops. Before the tree is built the
reference pin is at the ideal edge, so synthesis and placement see the
budgets unchanged. Once it is built, the ports follow the insertion delay of
the reference flop at each corner, and a path from a port into a flop is
timed against the skew of the tree rather than its whole insertion delay.
Taken from the ideal edge, every input that goes straight into a flop failed
hold by about the insertion delay (170 ps at the fast corner in
``pra_ingress``), and the hold repair reached the flow's limit on inserted
buffers. A block without a ``DFF*`` cell keeps the ideal edge.

A source latency on ``clk_i`` would move the port delays and the clock pins
alike and change nothing after the tree is built. A virtual clock with the
expected insertion delay as its latency would hold at one corner only,
because the latency is one number for both, and it would put the paths into
outputs in a path group of their own. We saw both effects in OpenSTA on a
two-flop netlist.

Five ports of three blocks have smaller maximum delays, ``diag_i`` of
``pra_chol_pivot``, ``x_o`` of ``pra_chol_rows_lane``, and ``diff_set_i``,
``scale_i`` and ``diff_i`` of ``pra_llr_scale`` (synthesis note, "Block port
budgets"). The SDC picks them by the name of the design that the flow links,
so they hold in every step of these layouts and in no other. Their minimum
delays and reference pin are those of every other port. We read the SDC with
OpenROAD on the ``pra_chol_pivot`` netlist of commit c84bd15 and wrote it
back with ``write_sdc``, as the flow does after synthesis, and all 384 bits
of ``diag_i`` had the 252 ps maximum, the 20 ps minimum and the reference
pin.

Checks
------

``syn/orfs/pnr_check.tcl`` reads ``6_final.odb`` with the libraries of both
corners, the SDC of the fill step and the extracted SPEF, and sets the clocks
propagated. It prints one line per check, starting with ``PNR``, and ``PNR
PASS`` only when every check is met. A check that cannot be read (a missing
metric or step log, a path group with no path) fails the run. A block with a
single register stage (``pra_gram_lane``) has no register-to-register path
and passes that check.

=======================  ===========  ======================================================
check                    passes when  source
=======================  ===========  ======================================================
unrouted nets            none         signal nets with two or more pins and no wires in the
                                      database
DRC count                0            ``detailedroute__route__drc_errors`` of
                                      ``5_2_route.json``
setup WC, setup BC       at least 0   worst slack of the ``clk_i`` group at each corner, and
                                      apart from it the register-to-register slack at WC
hold BC, hold WC         at least 0   worst hold slack of the ``clk_i`` group at each corner
recovery WC, removal BC  at least 0   worst slack of the ``asynchronous`` group (reset pins)
=======================  ===========  ======================================================

The report also gives the cells after placement, the cells and macros after
routing, the core area, the utilization and the largest peak memory of the
layout steps, and it ends with the worst paths of each check, the clock skew
and the clock latency at both corners. After placement ``rst_ni`` is
buffered like any other net, so recovery and removal are timed with the
clock tree in place.

OpenROAD warns (STA-1111) that the fast-corner library has timing groups of
the XOR, XNOR and half adder cells that the slow-corner library lacks. With
``report_dcalc`` on an ``XOR2x2`` of the ``pra_asort`` layout, both of its
arcs were timed with the fast-corner tables at BC, so we take the warning to
concern only the unmatched groups.

Results
-------

Slacks are in ps for the ``clk_i`` group, on the routed design with its
extracted parasitics. Cells after placement are the standard cells after
detailed placement, tap cells included and macros not. Core area is in
square micrometres, and utilization is the area of the cells and macros
after routing, without fillers and tap cells, over the core area. Wall time
is the layout from floorplan to final report, without synthesis, on a machine
shared with other builds (load average 5 to 45 on 8 cores), and for the
blocks of commit 0a0985c it is the sum of the step times in the flow's logs.

====================  =====================  =========  ===========  ========  =======  =========  ===  =========  ===========  =======  ==============================================
unit                  cells after placement  core area  utilization  setup WC  hold BC  hold WC    DRC  wall time  peak memory  commit   make target
====================  =====================  =========  ===========  ========  =======  =========  ===  =========  ===========  =======  ==============================================
``pra_egress``        3,553                  1,003.0    46.1 %       749.7     27.1     36.1       0    28 min     2.1 GB       0a0985c  ``make pnr UNIT=pra_egress PNR_CORES=3``
``pra_asort``         7,210                  3,319.8    42.0 %       448.7     9.8      46.0       0    58 min     3.2 GB       0a0985c  ``make pnr UNIT=pra_asort PNR_CORES=3``
``pra_gram_lane``     7,573                  2,141.6    40.9 %       52.6      36.7     66.2       0    83 min     2.6 GB       cebadf3  ``make pnr UNIT=pra_gram_lane``
``pra_psk``           9,660                  2,901.4    41.6 %       157.8     23.4     25.1       0    35 min     6.3 GB       0a0985c  ``make pnr UNIT=pra_psk PNR_CORES=3``
``pra_precode_lane``  9,555                  2,732.3    40.5 %       45.9      47.6     81.4       0    31 min     3.2 GB       0a0985c  ``make pnr UNIT=pra_precode_lane PNR_CORES=3``
``pra_csr``           15,759                 4,426.0    43.0 %       149.6     24.7     39.0       0    32 min     5.4 GB       3f74e44  ``make pnr UNIT=pra_csr PNR_CORES=4``
``pra_whiten_lane``   17,839                 5,165.9    40.1 %       167.8     38.3     62.8       0    29 min     5.8 GB       3f74e44  ``make pnr UNIT=pra_whiten_lane PNR_CORES=4``
``pra_ctx_store``     17,757                 7,114.6    46.0 %       107.1     -10.0    not given  0    166 min    6.4 GB       92cdb6b  ``make pnr UNIT=pra_ctx_store PNR_CORES=3``
====================  =====================  =========  ===========  ========  =======  =========  ===  =========  ===========  =======  ==============================================

* ``pra_egress``, ``pra_asort``, ``pra_gram_lane``, ``pra_psk``,
  ``pra_precode_lane`` and ``pra_whiten_lane`` pass every check (``PNR
  PASS``), and none of their modules has changed since their commits.
* ``pra_csr`` passes every check on the release RTL, through its wrapper
  ``pra_csr_inline`` as the inline top places it, at 786.3 ps register to
  register, 1,112.3 ps recovery and 26.0 ps removal. Its worst setup path is
  the APB path from an input to an output port, which has both port budgets.
* ``pra_ctx_store`` routed every net without a DRC violation and met setup,
  but misses hold at the fast corner by 10.0 ps. The worst path runs from the
  port ``load_l_i[3007]`` through three gates into a ``wdata_in`` pin of a row
  macro. The macro's clock arrives 84 ps after the reference flop of the port
  delays, and the 50 ps hold time of the macro does the rest. After global
  routing the repair had met hold with 10.1 ps on the global route
  parasitics, so the 10 ps margin is about 20 ps short at these pins. A
  second attempt on commit 3f74e44 with
  ``PNR_SETTINGS="HOLD_SLACK_MARGIN=30"`` was stopped in detailed routing,
  with 22 violations left in its optimization passes, before it finished,
  so its hold is not known.

In ``pra_asort`` the repairs inserted 176 hold buffers after the clock tree
and 77 after global routing, at the data pins of the bank macros, and its
tightest hold path (9.8 ps) ends at such a pin. In ``pra_egress``, ``pra_psk``,
``pra_gram_lane`` and ``pra_precode_lane`` neither repair found a hold
violation. The setup figures of ``pra_gram_lane`` and ``pra_precode_lane`` are
paths from an input, after its 666 ps budget, through a multiplier into the
product registers.

Blocks without a layout
-----------------------

Of ``PNR_UNITS``, these blocks have no passing layout:

=========================  ==================  ========================================================
block                      cells in synthesis  state
=========================  ==================  ========================================================
``pra_rob``                35,897              not finished. After global routing the hold repair
                                               stopped (RSZ-0064) with -76.6 ps at the write data pins
                                               of the bank macros, so the layout misses hold.
``pra_ingress``            22,767              not finished. Its build folder was lost in detailed
                                               routing. After global routing, setup had 10.3 ps at
                                               ``events_o`` and hold 16.5 ps.
``pra_dma``                33,315              stopped in the pin access of detailed routing. Both hold
                                               repairs had cleared every violation, and no setup
                                               violation was found.
``pra_chol_scalars``       21,543              started on commit 3f74e44 and stopped in global routing
                                               before it finished
``pra_precode_form_lane``  24,870              not run, as ``pra_chol_scalars``
``pra_chol_subst_lane``    36,763              not run, as ``pra_chol_scalars``
``pra_llr_scale``          47,358              not run, needs about 14 GB, so only alone on an idle
                                               machine
``pra_chol_rows_lane``     50,052              not run, needs about 15 GB, as ``pra_llr_scale``
``pra_chol_pivot``         65,780              not run, needs about 20 GB, as ``pra_llr_scale``
``pra_llr_table``          66,508              not run, needs about 20 GB, as ``pra_llr_scale``
``pra_whiten_mac``         591,180 with lanes  refused, because its lanes are black boxes
``pra_precode_apply``      629,009 with lanes  refused, as ``pra_whiten_mac``
=========================  ==================  ========================================================

``pra_rob`` registers its bank writes, so every write data pin of its 48
macros takes a ``write_rec_q`` flop (commit 0a0985c). After the clock tree
3,166 endpoints failed hold, the worst by 66.8 ps at those pins, and the
repair met hold with 7,578 buffers. After global routing, 192 endpoints failed
again, the worst by 106.6 ps, and the repair inserted 123 buffers before it
stopped. We have not traced why pins that met hold after the clock tree failed
again on the global route parasitics. ``pra_dma`` ran on commit 92cdb6b.
Neither the constraints nor the RTL of these three blocks have changed since
their runs.

The three blocks with port budgets fail setup at those ports in synthesis
against the flat 666 ps budget and pass with the budgets. Whether their
layouts meet setup at these ports is not known until they are run.

Units too large for this machine
--------------------------------

A layout of about 60,000 ASAP7 cells peaks at about 18 GB, and this machine
has 23 GB. Every unit below is larger than that flat, so none of them can be
routed here, and none has been split for a layout. The cells are those of the
synthesis note ("Units" and "Top totals").

======================  ======================  =====================================
unit                    cells of its own logic  cells flat, with its blocks and lanes
======================  ======================  =====================================
``pra_chol_matrix``     73,422                  73,422
``pra_llr``             40,983                  154,849
``pra_chol_column``     239,830                 239,830
``pra_extend``          278,321                 278,321
``pra_gram``            104,907                 332,939
``pra_chol_subst``      130,537                 387,878
``pra_chol_rows``       57                      400,473
``pra_whiten``          20,413                  625,737
``pra_precode_form``    112,866                 908,706
``pra_chol``            83,010                  1,271,936
``pra_precode``         2,069                   1,539,784
``pra_engine``          163,975                 1,636,812
``pra_inline_reduced``  82,800                  6,254,386
``pra_lookaside``       80,835                  8,858,695
``pra_inline``          96,484                  10,414,128
======================  ======================  =====================================

The requirements' ``make pnr`` build, the inline top at 16 antennas and two
engines (``pra_inline_reduced``), comes to about 6.3 million cells by the
synthesis totals. That is more than a hundred times the largest layout this
machine can hold, so the build has no layout, and this is a miss of the
release sign-off. Its synthesis also leaves five units as black boxes, which
``make pnr`` refuses.
