Place and route
===============

We take units from the RTL to a routed layout with the stock OpenROAD flow
scripts on ASAP7, with the flow configuration (``syn/orfs/config.mk``) and
the constraints (``syn/orfs/constraints.sdc``) of synthesis. The clock stays
at 2220 ps. A unit passes when every net is routed, the detailed router
reports no DRC violation, and no slack is negative at either corner, with
the routed parasitics.

Running
-------

``make pnr UNIT=pra_asort`` runs one unit, and ``make pnr`` runs the list
in ``PNR_UNITS`` one unit after another. ``CONFIG=reduced`` selects the
wrapper ``<unit>_reduced`` as in synthesis. A run uses ``PNR_CORES`` (4)
threads.

Each run copies ``rtl/``, ``syn/wrappers/`` and ``syn/asap7/`` into
``build/pnr/src/<unit>_<config>/`` and works in ``build/pnr/`` with the
folder scheme of ``make synth``, so a layout never overwrites a synthesis
result. The flow log is ``build/pnr/<unit>_<config>.log``, and the checks
are written to ``build/pnr/reports/asap7/<unit>_<config>/base/pnr_check.rpt``.
``make pnr`` is ``make pnr-synth`` followed by ``make pnr-layout``.
``make pnr-layout UNIT=...`` repeats the layout on the netlist of the last
synthesis, after a change of the place and route settings, and cleans the
flow's layout steps first because the flow does not track its settings.
``make pnr-check UNIT=...`` repeats the checks of a finished run.

Only flat units can be placed. A unit with a black box list
(``SYNTH_BLACKBOXES_<unit>``, or ``SYNTH_BLACKBOXES_<unit>_reduced`` for
``CONFIG=reduced``) is refused, because its black boxes have no LEF. The
netlist is always synthesized flat for a layout, and the kept hierarchy of
the ``pra_asort`` and ``pra_extend`` synthesis runs is not used.

Flow
----

The run goes through the flow's own steps and stops at the final report
(``6_report.log``). The GDS merge is not run, because none of the checks
needs it.

#. Synthesis as in ``make synth`` (slang, ABC with the 2220 ps target).
#. Floorplan at 40 percent utilisation, aspect ratio 1 and a 2 um core
   margin, then macro placement (``rtl_macro_placer``), tap cells and the
   platform's power grid, which connects the macros on M4 and M5.
#. Global placement without pins, pin placement on M4 and M5, global
   placement with the pins (timing and routability driven, density 0.60),
   buffering and resizing, and detailed placement.
#. Clock tree synthesis, then ``repair_timing`` for setup and hold.
#. Global routing with a second round of ``repair_design`` and
   ``repair_timing`` on the global route parasitics, then detailed routing
   and filler cells.
#. The final report extracts the parasitics with OpenRCX and the platform's
   rules and writes ``6_final.odb``, ``6_final.sdc`` and ``6_final.spef``.

Both corners are read in every step (``CORNERS = WC BC``), so the repair
after clock tree synthesis and after global routing fixes setup at the slow
corner and hold at the fast corner. The hold repair is what clears the
50 ps hold requirement of the macro pins described in the synthesis note.

The settings below differ from the flow's or the platform's defaults, or
have no default. Every other place and route setting is the platform's.

.. list-table::
   :header-rows: 1

   * - variable
     - value
     - reason
   * - ``CORE_UTILIZATION``
     - 40
     - The flow has no default. It leaves room for the hold buffers and
       for routing around the macros.
   * - ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 1, 2 um
     - A square core with a small margin for the pins.
   * - ``MACRO_PLACE_HALO``
     - 2 2 (platform 10 10)
     - A 10 um halo would make a ``fakeram_64x22`` (5.9 x 11.2 um) take
       more than ten times its own area. 2 um matches the halo of the
       platform's macro power grid.
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks`` (default 2 tracks)
     - ``pra_ingress`` has 5,589 port bits, more than the edge of its die
       holds at two tracks.
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps (default 0)
     - Hold is repaired on the global route parasitics. With the extracted
       parasitics the first ``pra_asort`` layout failed hold by 1.0 ps at a
       data pin of a bank macro.

Checks
------

``syn/orfs/pnr_check.tcl`` reads ``6_final.odb`` with the libraries of
both corners, the SDC of the fill step and the extracted SPEF, and sets the clocks
propagated. It prints one line per check, starting with ``PNR``, and
``PNR PASS`` only when every check is met. A check that cannot be read
(a missing metric, a path group with no path) fails the run.

.. list-table::
   :header-rows: 1

   * - check
     - source
     - passes when
   * - unrouted nets
     - every signal net with two or more pins has wires in the database
     - none
   * - DRC count
     - ``detailedroute__route__drc_errors`` in the router's metrics
       (``5_2_route.json``)
     - 0
   * - setup WC
     - worst slack of the ``clk_i`` group at the slow corner, and apart
       from it the worst register-to-register slack
     - at least 0
   * - hold BC
     - worst hold slack of the ``clk_i`` group at the fast corner
     - at least 0
   * - recovery WC, removal BC
     - worst slack of the ``asynchronous`` group (the reset pins)
     - at least 0

The constraints are those of synthesis, with maximum and minimum delays on
every port. After placement ``rst_ni`` is buffered like any other net, and
its recovery and removal checks are timed with the clock tree in place.

OpenROAD warns (STA-1111) that the fast-corner library has timing groups of
the XOR, XNOR and half adder cells that the slow-corner library lacks. We
checked with ``report_dcalc`` on an ``XOR2x2`` of the ``pra_asort`` layout
that both of its arcs are timed with the fast-corner tables at BC, so we
take the warning to concern only the unmatched groups.

Units
-----

The units in ``PNR_UNITS`` are flat and below 40,000 cells, so each is
placed whole at the full configuration. The cell counts below are those of
their synthesis runs in the synthesis note.

* ``pra_asort`` (13,445 cells, eight ``fakeram_64x22``)
* ``pra_ingress`` (22,800 cells)
* ``pra_rob`` (29,083 cells, 48 ``fakeregfile_32x46``)
* ``pra_dma`` (33,309 cells, eight ``fakeregfile_128x64``)

Every other unit is not placed by ``make pnr`` yet:

* ``pra_engine``, ``pra_chol``, ``pra_llr``, ``pra_gram``, ``pra_whiten``,
  ``pra_whiten_mac``, ``pra_precode``, ``pra_precode_apply``,
  ``pra_precode_form``, ``pra_chol_rows``, ``pra_chol_subst`` and the
  reduced top have black box lists, so ``make pnr`` refuses them.
* ``pra_extend`` (361,813 cells), the blocks of ``pra_chol`` and the
  lanes are flat but well above 40,000 cells or only parts of a unit. On
  this machine the layout of ``pra_asort`` alone took 44 to 56 minutes.

Results
-------

Setup slack is at the slow corner and hold slack at the fast corner, in ps
for the ``clk_i`` path group, from the routed design with its extracted
parasitics. Cells after placement are standard cells after detailed
placement, tap cells included and macros not. Core area is in square
micrometres, and utilisation is the area of the cells and macros after
routing, without fillers and tap cells, over the core area. Run time is the
layout from floorplan to final report, without synthesis.

.. list-table::
   :header-rows: 1

   * - unit
     - cells after placement
     - core area
     - utilisation
     - routed nets
     - DRC count
     - setup WC
     - hold BC
     - run time
     - make target
   * - ``pra_asort``, first run
     - 14,574
     - 5,489.0
     - 43.5 %
     - 15,990 of 15,990
     - 0
     - 361.6
     - -1.0
     - 56 min
     - ``make pnr UNIT=pra_asort``
   * - ``pra_asort``
     - 14,583
     - 5,489.0
     - 43.6 %
     - 16,037 of 16,037
     - 0
     - 355.0
     - 13.4
     - 44 min
     - ``make pnr-layout UNIT=pra_asort``

The second run passes every check (``PNR PASS``). The flat synthesis of
the layout runs gave 13,594 cells, against 13,445 in the synthesis run,
which keeps the hierarchy. The recovery and removal
checks at the reset pins passed in both runs, with 1,299.5 ps and 32.4 ps
in the first and 1,208.2 ps and 49.5 ps in the second. The die is 78.3 x
78.3 um, and the eight ``fakeram_64x22`` take 527.7 square micrometres of
it. Detailed routing took 47 and 31 minutes of the two runs, with 4,123 and
3,774 violations after its first iteration, and peaked at 5.8 GB and
5.5 GB.

Both ``pra_asort`` runs are of the RTL of commit f681b1d, which is
unchanged since. The first run placed its pins at the default spacing of
two tracks and repaired hold with no margin. It failed hold at four
endpoints (-2.2 ps in total), and the flow's own final report gives the
same worst slack. Its checks were read with ``make pnr-check`` after the
SDC name in ``pnr_check.tcl`` was corrected. The second run is the layout
of the same netlist with the settings of the table above (``make
pnr-layout UNIT=pra_asort`` after the first run's synthesis).

Paths
-----

``pra_asort``:

* The worst setup path (355.0 ps) is register to register, from ``s1_vid``
  through the threshold compare of S1 into ``s2_le_q``. In the first run
  it ran from ``s1_vid`` into ``near_product_q`` (361.6 ps), the worst
  register-to-register path of the synthesis run as well.
* The worst hold path (13.4 ps) runs from ``s3_path_q`` through one hold
  buffer into a write data pin of a bank macro. The clock reaches the
  macros about 15 ps after the flops that drive them, which adds to the
  macro's 50 ps hold time. In the first run the same kind of path failed
  by 1.0 ps.
* The clock tree synthesis step inserted 701 hold buffers (1,716 in the
  first run), and the repair after global routing inserted none (28 in the
  first run).

Ingress and ROB layouts
-----------------------

``pra_ingress`` was synthesized (22,767 cells, ``make pnr-synth
UNIT=pra_ingress``) and first taken through floorplan and pin placement
alone, to check the pin spacing (the flow's ``3_2_place_iop`` target with
the variables of ``make pnr``). Its core is 94.3 x 94.2 um (8,889 square
micrometres), and the pin placer found 8,080 slots at one track for the
5,589 pins. At two tracks there are about 4,040 slots, so the default
spacing cannot place it.

Its layout (``make pnr-layout UNIT=pra_ingress``) placed 27,904 cells and
then stopped in the clock tree step. After the clock tree, 3,190 endpoints
failed hold at the fast corner (-386.2 ns in total). The worst was the
removal check of ``u_route.valid_o`` at -231.3 ps, and most of the others
were the data pins of the skid buffer entry ``spare_q``, which takes the
1,031 bits of ``s_axis_req_i`` straight from the ports (-213.7 ps). The hold
repair inserted 5,704 buffers, reached the flow's limit on inserted buffers
with -172.3 ps left at ``spare_q``, and stopped the run (RSZ-0060).

The cause is in the port budgets, not in the placement. The minimum input
delays (20 ps, 32 ps on ``rst_ni``) are taken from the ideal clock edge,
while the flops of the unit get the clock through its tree, so every path
from an input straight into a flop must be delayed by about the insertion
delay. We repeated the clock tree step without the repair
(``SKIP_CTS_REPAIR_TIMING=1``) and timed ``s_axis_req_i[602]`` into
``spare_q[602]`` on placement parasitics. The path starts at the ideal edge
and arrives at 60.5 ps, while the clock reaches the flop at 170.9 ps at the
fast corner. In the parent the driving flops sit on the same tree, so these
failures would not be there. ``pra_asort`` has few such paths, and its hold
buffers covered them. We have not changed the constraints, because they are
shared with synthesis. A unit like ``pra_ingress`` can only pass once the
port budgets model the clock latency of the flops that drive them in the
parent, and ``make pnr`` has been run again.

The ROB layout (``make pnr-synth UNIT=pra_rob`` and ``make pnr-layout
UNIT=pra_rob``, 29,083 cells in synthesis, 35,030 after placement, die
152.0 x 152.0 um with its 48 macros) stopped in the clock tree step in the
same way. 5,144 endpoints failed hold (-1,101.7 ns in total), the worst by
491.6 ps at the write data pins of the bank macros, which take
``wr_rec_i`` straight from the ports. The repair inserted 7,124 buffers and
stopped at the limit with -343.5 ps left.

Not run
-------

The machine was shared with other builds during these runs (load average
4 to 19 on 8 cores), and detailed routing took most of each ``pra_asort``
run.

* ``pra_dma`` was not run, because its layout would not have finished in
  the time left. Its read buffer macros take the R data straight from
  ``axi_rsp_i``, so the hold failure above is expected there too.
* No other unit was run. The flat units below 40,000 cells that are parts
  of a larger unit (``pra_psk``, ``pra_ctx_store``, ``pra_chol_scalars``
  and the lane blocks) could be placed by ``make pnr`` as they are, but a
  layout of a part does not time the paths to its parent.
* No layout of the reduced top (16 antennas, two engines) exists. Its
  synthesis leaves five units as black boxes, so ``make pnr`` refuses it.
