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

``make pnr UNIT=pra_asort`` runs one unit or block, and ``make pnr`` runs
the list in ``PNR_UNITS`` one after another, smallest first, and names the
units that failed. ``CONFIG=reduced`` selects the wrapper
``<unit>_reduced`` as in synthesis. A run uses ``PNR_CORES`` (4) threads.
On this machine we ran two layouts at a time with ``PNR_CORES=2``.

A block is laid out at the size that it has in the full build. Where the
module defaults differ from the parameters of its instance, ``make pnr``
synthesizes a wrapper in ``syn/wrappers`` instead (``PNR_TOP_<unit>``).
This is the case for ``pra_csr`` only, whose wrapper ``pra_csr_inline``
sets the parameters of ``pra_inline`` and, as the inline top does, ties the
ring and DMA inputs to zero and leaves the ring outputs open. Every other block in the list has the
parameters of its instance as defaults.

Settings of the flow can be changed for one unit or for one run without
editing ``config.mk``, with ``PNR_SETTINGS_<unit>`` or ``PNR_SETTINGS``
(for example ``PNR_SETTINGS="CORE_UTILIZATION=30"``). They go to the flow's
command line and take precedence, so a second attempt at a failing unit
does not change the settings of the others.

Each run copies ``rtl/``, ``syn/wrappers/`` and ``syn/asap7/`` into
``build/pnr/src/<unit>_<config>/`` and works in ``build/pnr/`` with the
folder scheme of ``make synth``, so a layout never overwrites a synthesis
result. The flow log is ``build/pnr/<unit>_<config>.log``, and the checks
are written to ``build/pnr/reports/asap7/<unit>_<config>/base/pnr_check.rpt``.
``make pnr`` is ``make pnr-synth`` followed by ``make pnr-layout``.
``make pnr-layout UNIT=...`` repeats the layout on the netlist of the last
synthesis, after a change of the place and route settings, and cleans the
flow's layout steps first because the flow does not track its settings.
Note that the flow does track the SDC, so a change of ``constraints.sdc``
makes the next run synthesize the unit again.
``make pnr-resume UNIT=...`` continues a layout that stopped, from its last
finished step, and then runs the checks. The steps already made keep their
netlist and settings, so a resumed layout is of the commit of its netlist.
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
after clock tree synthesis and after global routing fixes setup and hold at
both corners. The hold repair is what clears the 50 ps hold requirement of
the macro pins described in the synthesis note.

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

Port constraints
----------------

Every port has a maximum delay of 666 ps (30 percent of the cycle), and a
minimum delay of 20 ps on inputs, 32 ps on ``rst_ni`` and 0 ps on outputs.
These delays count from the clock pin of one flop of the unit, which the
SDC gives to ``set_input_delay`` and ``set_output_delay`` as
``-reference_pin``. It takes the first clock pin of a ``DFF*`` cell in name
order when it is read, and the flow writes that pin by name into the SDC of
every later step.

In the parent, the flops that drive and capture a unit's ports sit on the
same clock tree as the unit's own flops. Before the tree is built the
reference pin is at the ideal edge, so synthesis, floorplan and placement
see the same budgets as with delays from the clock edge. Once the tree is
built, the ports follow the insertion delay of the reference flop at each
corner, and a path from a port into a flop is timed against the skew of
the tree and not against its whole insertion delay. A unit without a
``DFF*`` cell keeps the ideal edge.

Three blocks have smaller maximum delays at the ports that their parent
drives or captures from a flop: ``diag_i`` of ``pra_chol_pivot``, ``x_o``
of ``pra_chol_rows_lane``, and ``diff_set_i``, ``scale_i`` and ``diff_i``
of ``pra_llr_scale``. Each is the parent's delay outside the block plus
150 ps of wire, as given under "Block port budgets" in the synthesis note.
The SDC picks them by the name of the design that the flow links, so they
hold in every step of these three layouts and in no other run. Their
minimum delays and reference pin are those of every other port. We read
the SDC with OpenROAD on the netlist of ``make synth UNIT=pra_chol_pivot``
on commit c84bd15 and wrote it back with ``write_sdc``, as the flow does
after synthesis. All 384 bits of ``diag_i`` had the 252 ps maximum, the
20 ps minimum and the reference pin of the other ports.

Two other ways were considered and not used:

* A source latency on ``clk_i`` is added to the port delays and to the
  clock pins alike, so it changes nothing after the tree is built.
* A virtual clock for the ports with the expected insertion delay as its
  source latency. It holds only at one corner, because the latency is one
  number for both, and the paths into outputs then end in a path group of
  their own. We saw both effects of the virtual clock in OpenSTA on a
  two-flop netlist.

Checks
------

``syn/orfs/pnr_check.tcl`` reads ``6_final.odb`` with the libraries of
both corners, the SDC of the fill step and the extracted SPEF, and sets the
clocks propagated. It prints one line per check, starting with ``PNR``, and
``PNR PASS`` only when every check is met. A check that cannot be read
(a missing metric or step log, a path group with no path) fails the run.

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
   * - setup WC, setup BC
     - worst slack of the ``clk_i`` group at each corner, and apart from it
       the worst register-to-register slack at the slow corner
     - at least 0
   * - hold BC, hold WC
     - worst hold slack of the ``clk_i`` group at each corner
     - at least 0
   * - recovery WC, removal BC
     - worst slack of the ``asynchronous`` group (the reset pins)
     - at least 0

The report also gives the cell count, core area, utilisation and the
largest peak memory of the layout steps (from the flow's step logs), and it
ends with the worst paths of each check, the clock skew and the clock
latency at both corners. After placement ``rst_ni`` is buffered like any
other net, and its recovery and removal checks are timed with the clock
tree in place.

OpenROAD warns (STA-1111) that the fast-corner library has timing groups of
the XOR, XNOR and half adder cells that the slow-corner library lacks. We
checked with ``report_dcalc`` on an ``XOR2x2`` of the ``pra_asort`` layout
that both of its arcs are timed with the fast-corner tables at BC, so we
take the warning to concern only the unmatched groups.

Units
-----

``PNR_UNITS`` holds every flat unit and block of the full build that this
machine can route, smallest first, and then the two blocks whose lanes are
black boxes. The cell counts are those of the synthesis runs in the
synthesis note (``make synth UNIT=<block>``). ``pra_egress`` and
``pra_csr`` have no run of their own there, and their counts are those of
``make pnr-synth`` on commit 523e558, as is the count of ``pra_asort``,
whose RTL has changed since its synthesis run.

.. list-table::
   :header-rows: 1

   * - block
     - parent
     - cells in synthesis
     - macros
   * - ``pra_egress``
     - ``pra_inline``
     - 2,678
     -
   * - ``pra_asort``
     - ``pra_engine``
     - 6,425
     - 8 ``fakeram_64x22``
   * - ``pra_gram_lane``
     - ``pra_gram``
     - 7,126
     -
   * - ``pra_psk``
     - ``pra_ps``
     - 8,988
     -
   * - ``pra_precode_lane``
     - ``pra_precode_apply``
     - 9,048
     -
   * - ``pra_csr``
     - top
     - 13,510
     -
   * - ``pra_ctx_store``
     - ``pra_whiten``
     - 14,144
     - 9 ``fakeregfile_32x46``
   * - ``pra_whiten_lane``
     - ``pra_whiten_mac``
     - 17,343
     -
   * - ``pra_chol_scalars``
     - ``pra_chol``
     - 21,543
     -
   * - ``pra_ingress``
     - ``pra_inline``
     - 22,767
     -
   * - ``pra_precode_form_lane``
     - ``pra_precode_form``
     - 24,870
     -
   * - ``pra_rob``
     - ``pra_core``
     - 29,083
     - 48 ``fakeregfile_32x46``
   * - ``pra_dma``
     - ``pra_lookaside``
     - 33,315
     - 8 ``fakeregfile_128x64``
   * - ``pra_chol_subst_lane``
     - ``pra_chol_subst``
     - 36,763
     -
   * - ``pra_llr_scale``
     - ``pra_llr``
     - 47,358
     -
   * - ``pra_chol_rows_lane``
     - ``pra_chol_rows``
     - 50,052
     -
   * - ``pra_chol_pivot``
     - ``pra_chol``
     - 65,780
     -
   * - ``pra_llr_table``
     - ``pra_llr``
     - 66,508
     -
   * - ``pra_whiten_mac``
     - ``pra_whiten``
     - 592,462 with its 32 lanes
     -
   * - ``pra_precode_apply``
     - ``pra_precode``
     - 629,532 with its 64 lanes
     -

A layout of a block times its own logic against the port budgets. It does
not time the paths between the block and its parent. ``pra_whiten_mac`` and
``pra_precode_apply`` have their lanes as black boxes, so ``make pnr``
refuses them and ``make pnr`` as a whole fails on them. Flat, each is ten
times the size that routes here. The lanes of both are laid out as blocks.

Results
-------

Slacks are in ps for the ``clk_i`` path group, from the routed design with
its extracted parasitics. Cells after placement are standard cells after
detailed placement, tap cells included and macros not. Core area is in
square micrometres, and utilisation is the area of the cells and macros
after routing, without fillers and tap cells, over the core area. Run time
is the layout from floorplan to final report, without synthesis, and peak
memory is the largest of the layout steps. The load average of the machine
was 16 to 28 on 8 cores during the first two runs and 5 to 45 during the
other four, because other builds shared it. The run time of the last four
is the sum of the step times in the flow's logs.

.. list-table::
   :header-rows: 1

   * - unit
     - cells after placement
     - core area
     - utilisation
     - setup WC
     - hold BC
     - hold WC
     - DRC count
     - run time
     - peak memory
     - make target
     - commit
   * - ``pra_gram_lane``
     - 7,573
     - 2,141.6
     - 40.9 %
     - 52.6
     - 36.7
     - 66.2
     - 0
     - 83 min
     - 2.6 GB
     - ``make pnr UNIT=pra_gram_lane``
     - cebadf3
   * - ``pra_csr``
     - 15,259
     - 4,283.4
     - 43.1 %
     - 201.7
     - 18.1
     - 17.6
     - 0
     - 121 min
     - 5.1 GB
     - ``make pnr UNIT=pra_csr PNR_CORES=3``
     - 92cdb6b
   * - ``pra_egress``
     - 3,553
     - 1,003.0
     - 46.1 %
     - 749.7
     - 27.1
     - 36.1
     - 0
     - 28 min
     - 2.1 GB
     - ``make pnr UNIT=pra_egress``
     - 0a0985c
   * - ``pra_asort``
     - 7,210
     - 3,319.8
     - 42.0 %
     - 448.7
     - 9.8
     - 46.0
     - 0
     - 58 min
     - 3.2 GB
     - ``make pnr UNIT=pra_asort``
     - 0a0985c
   * - ``pra_psk``
     - 9,660
     - 2,901.4
     - 41.6 %
     - 157.8
     - 23.4
     - 25.1
     - 0
     - 35 min
     - 6.3 GB
     - ``make pnr UNIT=pra_psk``
     - 0a0985c
   * - ``pra_precode_lane``
     - 9,555
     - 2,732.3
     - 40.5 %
     - 45.9
     - 47.6
     - 81.4
     - 0
     - 31 min
     - 3.2 GB
     - ``make pnr UNIT=pra_precode_lane``
     - 0a0985c

``pra_gram_lane`` passes every check (``PNR PASS``). Its checks were read
again with ``make pnr-check UNIT=pra_gram_lane`` after the check of the
register-to-register slack was changed to accept a unit without such a
path. Detailed routing took 62 of its 83 minutes.

``pra_csr`` passes every check on the netlist of its current wrapper
(13,510 cells in synthesis), at 939.1 ps register to register, 1,130.0 ps
recovery and 35.6 ps removal. Detailed routing took 96 of its 121 minutes,
at a load average of 9 to 30 on 8 cores. Its RTL is that of commit
92cdb6b. The ring write checks of commit db45e59 changed ``rtl/pra_csr.sv``
since, and the block has not been laid out again. An earlier layout of the
wrapper of commit 5c7deaa, which left the ring and DMA inputs open, passed
as well (15,235 cells, 167.2 ps setup, 10.2 ps hold).

``pra_egress``, ``pra_asort``, ``pra_psk`` and ``pra_precode_lane`` pass
every check (``PNR PASS``) on the RTL and constraints of commit 0a0985c,
each from ``make pnr`` with ``PNR_CORES=3``. None of their RTL has changed
since. Neither hold repair found a violation in ``pra_egress``,
``pra_psk`` or ``pra_precode_lane``. In ``pra_asort`` the repair after the
clock tree inserted 176 hold buffers and the one after global routing 77,
at the data pins of the bank macros. The ``pra_asort`` layout replaces
that of commit f681b1d under "Earlier runs".

The other layouts have not finished. Their progress is given under
"Runs not finished", and the failing first attempt at ``pra_rob`` under
"Failed runs".

Paths
-----

``pra_gram_lane`` has one register stage, the four products, so it has no
register-to-register path.

* The worst setup path (52.6 ps) runs from the input ``col_i[1]``, after its
  666 ps budget, through the multiplier into ``rr_o[30]``.
* The worst hold path (36.7 ps) runs from ``row_i[0]`` into ``ri_o[0]``.
  The reference pin got the clock at 52.1 ps and the capturing flop at
  63.8 ps at the fast corner.
* The clock tree reaches the flops between 51.9 and 64.2 ps at the fast
  corner and between 92.3 and 109.5 ps at the slow corner. Neither the
  repair after the clock tree nor the one after global routing found a
  hold violation, and no hold buffer was inserted.

``pra_csr`` (through ``pra_csr_inline``) has no register-to-register
path near the limit. The reference pin of its port delays is
``u_csr.alive_q``.

* The worst setup path (201.7 ps) runs from the input ``apb_req_i[45]``,
  after its 666 ps budget, through the read multiplexer into
  ``apb_rsp_o[11]``. It carries both port budgets. In the layout of commit
  5c7deaa the same kind of path had 167.2 ps.
* The worst hold path (18.1 ps at the fast corner, 17.6 ps at the slow one)
  runs from ``rob_late_i`` into ``u_csr.rob_late_q``.
  The reference pin got the clock at 89.3 ps and the capturing flop at
  98.2 ps at the fast corner.
* The clock tree reaches the flops between 87.9 and 103.8 ps at the fast
  corner and between 156.7 and 180.4 ps at the slow corner.

``pra_egress``, ``pra_asort``, ``pra_psk`` and ``pra_precode_lane``:

* ``pra_egress`` has its worst setup path (749.7 ps) from ``axis_rsp_i``
  to ``rec_ready_o`` and its worst register-to-register path (1,307.5 ps)
  from ``n_bits_q`` through a 54-load select into ``llr_q``. Hold is
  tightest from ``rec_i`` into ``llr_q`` (27.1 ps at the fast corner).
* ``pra_asort`` has its worst setup path (448.7 ps) from ``cfg_i`` to
  ``cfg_ready_o``, and its worst register-to-register path (478.4 ps) from
  ``s2_bank`` into a bank macro. Its tightest hold path (9.8 ps at the fast
  corner) runs from ``s2_q`` into the data pins of a ``fakeram_64x22``,
  within the 10 ps margin of the hold repair.
* ``pra_psk`` has its worst setup path (157.8 ps) from ``setup_i`` into
  ``desc_q``, with both the 666 ps budget and the descriptor logic, and
  its tightest hold path (23.4 ps) on the same ports.
* ``pra_precode_lane`` has its worst setup path (45.9 ps) from the weight
  input ``w_i`` through the multiplier into ``prod_q``. Its tightest hold
  path (47.6 ps) runs from ``acc_first_i`` into ``acc_im_o``.

Failed runs
-----------

The first attempt at ``pra_rob`` (``make pnr UNIT=pra_rob PNR_CORES=2``
on commit cebadf3) stopped in the clock tree step. Its core is 21,844.2
square micrometres with its 48 ``fakeregfile_32x46`` macros, and it had
35,014 cells after global placement. After the clock tree, 2,180 endpoints
failed hold, all of them write data pins of the bank macros (the worst
-114.1 ps at
``gen_bank[2].u_bank.gen_macro.u_macro.gen_row[0].gen_column[10].gen_32x46.u_ram/wdata_in[38]``).
The repair inserted 7,124 hold buffers, reached the flow's limit
(RSZ-0060) with -42.0 ps and -23.9 ns in total left, and stopped the run.
With the delays from the ideal edge the same step had left -343.5 ps.

The failing pins were driven from the ports with no gate in between.
``pra_rob`` wrote ``wr_rec_i`` (532 bits per engine) straight into the
``wdata_i`` of its four bank RAMs, each 12 macros wide, so 2,128 macro data
pins took a port bit directly, each with the flat 50 ps hold time of the
fakeregfile Liberty file. The flow has no setting for its limit on
inserted buffers, so this was fixed in the RTL. ``pra_rob`` now registers
the bank writes (``write_rec_q``) and forwards a head read in the cycle
after its write. In the netlist of ``make pnr-synth UNIT=pra_rob`` on
commit 1641216 (35,897 cells) every ``wdata_in`` pin of the 48 macros is
driven by a ``write_rec_q`` flop and none by a port. The second attempt
on this netlist was started at 10:44 UTC (see "Runs not finished").

``pra_ctx_store`` (``make pnr UNIT=pra_ctx_store PNR_CORES=3`` on commit
92cdb6b) routed every net with no DRC violation and met setup (107.1 ps
at the slow corner), but failed hold at the fast corner by 10.0 ps. It had
17,757 cells after placement and its 9 ``fakeregfile_32x46`` macros, in a
core of 7,114.6 square micrometres at 46.0 percent. The layout took 166
minutes at a load average of 9 to 30 on 8 cores, and its peak memory was
6.4 GB.

* After the clock tree, 367 endpoints failed hold, and the repair inserted
  1,385 buffers. After global routing, 114 endpoints failed again, the
  worst by 22.9 ps, all at ``wdata_in`` pins of the row macros
  (``u_rows``), and the repair inserted 377 buffers and met hold with
  10.1 ps on the global route parasitics.
* With the extracted parasitics the worst hold path runs from the port
  ``load_l_i[3007]`` through three gates into
  ``u_rows.gen_macro.u_macro.gen_row[0].gen_column[6].gen_32x46.u_ram/wdata_in[45]``
  with -10.0 ps. The macro's clock arrives 84 ps after the reference flop
  of the port delays, and the 50 ps hold time of the macro does the rest.
* The 10 ps margin of the hold repair is therefore about 20 ps short at
  these pins. A second attempt with a larger margin for this unit alone
  (``PNR_SETTINGS_pra_ctx_store="HOLD_SLACK_MARGIN=30"``) has not been
  run. The ``pra_rob`` miss above is of the same kind.

Runs not finished
-----------------

The resumed ``pra_ingress`` layout (detailed routing from the global
routes of its second attempt, started at 08:25 UTC) and the second attempt
at ``pra_rob`` (in detailed placement) stopped when the machine was shut
down, and their build folders were lost. Their figures up to that point:

* ``pra_ingress`` had 27,904 cells after detailed placement, in a core of
  8,889.5 square micrometres at 43.8 percent. After the clock tree the
  repair found no hold violation, where 3,190 endpoints had failed with the
  delays from the ideal edge, and the worst slacks on placement parasitics
  were 9.5 ps setup and 10.7 ps hold. After global routing the repair found
  no hold violation (16.5 ps), and seven endpoints of ``events_o`` that
  failed setup by up to 23.9 ps were repaired to 10.3 ps. The router's pin
  access took 39 minutes, and its first pass about 95 minutes, leaving
  7,119 violations. The second pass was 80 percent done with 2,352
  violations at 9.5 GB when we last looked.
* The setup margin of ``pra_ingress`` is thin on one path. ``events_o`` is
  combinational from ``jobq_view_i`` through the job match, so the path
  carries both port budgets and has 888 ps for its logic. It had 159.1 ps
  in synthesis, and it is the path most likely to fail after detailed
  routing.

``pra_ingress`` has not been started again, because its routing alone took
more than two hours.

The second attempt at ``pra_rob`` was started again with ``make pnr
UNIT=pra_rob PNR_CORES=3`` on commit 0a0985c, whose ``pra_rob`` RTL is
that of commit 1641216. Each write data pin of a macro now takes a
``write_rec_q`` flop.

* The core is 25,239.0 square micrometres with the 48 macros, against
  21,844.2 in the first attempt, and the design was at 41 percent after
  placement and 44 percent after the clock tree.
* After the clock tree, 3,166 endpoints failed hold, the worst by 66.8 ps
  at ``wdata_in`` pins of the bank macros. The repair inserted 7,578 hold
  buffers and met hold with the 10 ps margin, below the flow's limit on
  inserted buffers that stopped the first attempt.
* Global routing took 11 minutes. On its parasitics, 34 endpoints of the
  latency statistics (``max_latency_o``, ``latency_q``) failed setup by up
  to 75.4 ps, and the repair brought them to +1.2 ps. Then 192 endpoints
  failed hold, the worst by 106.6 ps at ``wdata_in`` pins of the bank
  macros. The repair inserted 123 hold buffers and stopped with -76.6 ps
  left (RSZ-0064, unable to repair all hold checks within the margin).
* The incremental global routing after that repair had been running for
  two hours, since 13:14 UTC, when this was written.

The hold left after global routing makes ``pra_rob`` fail its hold check
unless detailed routing and the extraction give back more than 76.6 ps,
so we count the second attempt as a miss of the layout sign-off, with
-76.6 ps of hold, as the repair reported it, as its best figure. We have not traced
why pins that met hold after the clock tree failed again on the global
route parasitics, or why the second repair stopped short.

Not run
-------

Of the list, ``pra_whiten_lane``, ``pra_chol_scalars``,
``pra_precode_form_lane``, ``pra_dma`` and ``pra_chol_subst_lane`` have
no finished layout, because only two layouts run at a time and each took
two to three hours on the shared machine. ``pra_dma`` (``make pnr
UNIT=pra_dma PNR_CORES=3`` on commit 92cdb6b) was stopped in the pin
access of detailed routing. It was at 43 percent after global routing
(7,526 square micrometres of cells and macros). After the clock tree 396
endpoints had failed hold and the repair inserted 842 buffers, and after
global routing 11 endpoints failed and 11 buffers cleared them. No setup
violation was found in either repair. ``pra_whiten_lane`` was stopped in
synthesis. The flow tracks the SDC, and
``constraints.sdc`` has changed since commit 0a0985c, so the next layout of
every unit will synthesize it again first, although the constraints of
these units are unchanged.

Four blocks need more memory than this machine has beside another layout.
``pra_chol_pivot`` (65,780 cells) and ``pra_llr_table`` (66,508 cells)
would need about 20 GB, and ``pra_llr_scale`` (47,358 cells) and
``pra_chol_rows_lane`` (50,052 cells) 14 to 15 GB, so each can only run
alone on an idle machine. None of them has been laid out.

Three of them failed setup at their own ports in synthesis against the flat
666 ps budget, although their parents give these paths a positive slack.
With the budgets from their parents (see "Port constraints") every path of
their synthesis runs passes, as given under "Blocks in their parents" in
the synthesis note, with the make target and commit of each run under
"Results". Whether the layouts meet setup at these ports after routing is
not known until they are run. Each budget keeps 150 ps for the wire
outside the block.

Units not laid out
------------------

A layout of 60,000 ASAP7 cells peaks at about 18 GB, and this machine has
23 GB. Flat, every unit below is larger than that, so none of them can be
routed here, and we have not split them. Each is a miss of the
requirements' ``make pnr`` build. The cell counts are from the synthesis
note, for one instance.

.. list-table::
   :header-rows: 1

   * - unit
     - cells of its own logic
     - cells flat, with its blocks and lanes
   * - ``pra_extend``
     - 278,208
     - 278,208
   * - ``pra_chol_column``
     - 238,964
     - 238,964
   * - ``pra_chol_matrix``
     - 73,015
     - 73,015
   * - ``pra_chol_subst``
     - 130,537
     - 387,878
   * - ``pra_precode_form``
     - 113,094
     - 908,934
   * - ``pra_gram``
     - 104,522
     - 332,522
   * - ``pra_llr``
     - 40,983
     - 154,760
   * - ``pra_whiten_mac``
     - 37,486
     - 592,462
   * - ``pra_precode_apply``
     - 50,460
     - 629,532
   * - ``pra_whiten``
     - 20,421
     - 626,993
   * - ``pra_chol``
     - 83,386
     - 1,270,411
   * - ``pra_precode``
     - 2,078
     - 1,540,446
   * - ``pra_engine``
     - 163,860
     - 1,636,119
   * - ``pra_inline_reduced`` (16 antennas, two engines)
     - 78,293
     - 7,103,813
   * - ``pra_lookaside``
     - 73,612
     - 8,847,331
   * - ``pra_inline``
     - 89,641
     - 10,403,805

The requirements' ``make pnr`` build is the reduced top at 16 antennas and
two engines. At about 7.1 million cells it is more than a hundred times the
largest layout this machine can hold, so it has no layout. Its synthesis
also leaves five units as black boxes, which ``make pnr`` refuses.

Earlier runs
------------

Before the port delays counted from a flop of the unit, they counted from
the ideal clock edge. With those constraints ``pra_asort`` passed every
check on the RTL of commit f681b1d (``make pnr-layout UNIT=pra_asort``,
14,583 cells after placement, 5,489.0 square micrometres at 43.6 percent,
355.0 ps setup and 13.4 ps hold, 44 minutes). Its RTL has changed since in
three commits, so that layout no longer stands for the tree.

``pra_ingress`` and ``pra_rob`` stopped in the clock tree step with those
constraints. After the clock tree, 3,190 endpoints of ``pra_ingress``
failed hold at the fast corner, most of them the data pins of the skid
buffer entry ``spare_q``, which takes the 1,031 bits of ``s_axis_req_i``
straight from the ports (-213.7 ps). The path started at the ideal edge and
arrived at 60.5 ps, while the clock reached the flop at 170.9 ps. The hold
repair inserted 5,704 buffers, reached the flow's limit on inserted buffers
(RSZ-0060) and stopped the run. ``pra_rob`` failed in the same way at the
write data pins of its bank macros, which take ``wr_rec_i`` straight from
the ports (-491.6 ps, 7,124 buffers).

The pin placement of ``pra_ingress`` needs the spacing of one track. Its
core at 40 percent is 94.3 x 94.2 um, and the pin placer found 8,080 slots
at one track for its 5,589 pins, against about 4,040 at the default two.
