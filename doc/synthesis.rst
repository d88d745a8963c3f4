Synthesis and timing
====================

We synthesize the design unit by unit with the stock OpenROAD flow scripts on
ASAP7 and time every netlist before placement with OpenSTA, setup at the slow
corner and hold at the fast corner. All runs share one flow configuration
(``syn/orfs/config.mk``) and one SDC (``syn/orfs/constraints.sdc``). A unit
is synthesized at its default parameters, which are those of the full build
(64 antennas, four engines). The reduced build (16 antennas, two engines)
goes through thin wrappers in ``syn/wrappers``.

The large units are not synthesized flat. Their blocks and lanes are
synthesized by runs of their own and left as black boxes in the parent, and
the parent is timed against the timing models or netlists of those runs. A
top is therefore timed with every path between its units in place, although
no run holds its whole netlist.

Running
-------

``make synth UNIT=pra_asort`` synthesizes and times one unit. ``make synth``
runs every unit of ``SYNTH_UNITS`` in turn and names the units that failed.
The list puts every block ahead of its parents, because a parent is timed
against the results of its blocks. ``make synth-timing UNIT=...`` times a
finished run again, for example after a block below it has been run again.
The flow is found through ``FLOW_HOME`` (``/opt/orfs/flow``).

===========================  =============================================================
variable                     use
===========================  =============================================================
``CONFIG=reduced``           synthesizes the wrapper ``<unit>_reduced`` (default ``full``)
``SYNTH_CORES``              cores of the flow and threads of OpenSTA (4)
``SYNTH_PARTIAL=1``          leaves a black box without a model or netlist open instead of
                             failing, names it in the summary and writes no model
``SYNTH_MODEL_ONLY=1``       writes the models of a timed unit without its reports
                             (``synth_model.rpt``)
``SYNTH_LINKED``             blocks whose parents read their netlist instead of a model
``SYNTH_BLACKBOXES_<unit>``  black boxes of a unit
===========================  =============================================================

Each run first copies ``rtl/``, ``syn/wrappers`` and ``syn/asap7`` into
``build/synth/src/<unit>_<config>`` and lists their timestamps beside the
copy, because the sources can change during a long run. The flow runs its
Yosys steps up to the netlist, and OpenSTA then runs ``syn/orfs/timing.tcl``
on it. The flow log is ``build/synth/<unit>_<config>.log``, and the results
are placed as follows:

==================================  ======================================  ======================================
file                                folder under ``build/synth``            contents
==================================  ======================================  ======================================
``1_2_yosys.v``                     ``results/asap7/<unit>_<config>/base``  netlist
``linked.v``                        ``results/asap7/<unit>_<config>/base``  netlist as timed, black boxes resolved
``model_WC.lib``, ``model_BC.lib``  ``results/asap7/<unit>_<config>/base``  timing models for the parents
``synth_stat.txt``                  ``reports/asap7/<unit>_<config>/base``  cells and area
``synth_timing.rpt``                ``reports/asap7/<unit>_<config>/base``  timing report
==================================  ======================================  ======================================

``make synth`` prints the area lines of ``synth_stat.txt`` and the summary of
the timing report. The summary gives the worst setup, register-to-register and
hold slack of each path group and ends in one line for the whole run
(``whole setup WC ... hold BC ... macro hold BC ...``). A run fails when the
timing does not finish, or when a black box has neither a model nor a netlist
and ``SYNTH_PARTIAL`` is not set.

We time with OpenSTA rather than with the flow's OpenROAD report, because
OpenROAD refuses a netlist that holds a module without a LEF, and every run
with black boxes has such modules.

Flow settings
-------------

==================================  ==========================  ==============================================================
variable                            value                       reason
==================================  ==========================  ==============================================================
``SYNTH_HDL_FRONTEND``              ``slang``                   reads the SystemVerilog of the RTL, type parameters included
``VERILOG_DEFINES``                 ``-D PRA_ASAP7_MACROS``     makes the RAM wrappers use the macro tiling of ``syn/asap7``
``SYNTH_ARGS``                      ``-noabc``                  Yosys leaves the mapping to the flow's own ABC step (speed
                                                                script), which takes ``clk_period`` of the SDC as its delay
                                                                target
``ADDER_MAP_FILE``                  empty                       no full adders are extracted into the platform's adder cells,
                                                                so ABC maps the arithmetic with the logic around it
``SYNTH_SLANG_ARGS``                ``--no-implicit-memories``  every unpacked array outside the RAM wrappers is built from
                                                                flops. Otherwise slang infers a memory with one port per
                                                                element, for example for the LLR metric table and the arrays
                                                                of ``pra_chol_matrix``, ``pra_chol_subst`` and ``pra_gram``.
``SYNTH_MOCK_LARGE_MEMORIES``       0                           mocking cuts every memory cell above the limit to one row,
                                                                constant tables included (it cut the ring tables of
                                                                ``pra_psk``)
``SYNTH_MEMORY_MAX_BITS``           12288                       Yosys keeps constant case tables as ROM cells until it maps
                                                                them to logic, and the flow checks every memory cell against
                                                                this limit. The largest, the reciprocal square root seed table
                                                                (256 x 48 bits), is above the default of 4,096.
``SYNTH_HIERARCHICAL``              1 or 0                      1 for ``pra_extend`` and ``pra_asort`` only, which keeps
                                                                modules above ``SYNTH_MINIMUM_KEEP_SIZE`` for the area by
                                                                submodule
``SYNTH_CANONICALIZE_TCL``          ``blackbox.tcl``            empties the black boxes after elaboration (see "Hierarchy")
``ADDITIONAL_LEFS``, ``_LIBS``      all fake macros             every ``fakeram`` and ``fakeregfile`` of the platform, for the
                                                                RAM wrappers to choose from
``CORNER``, ``CORNERS``             ``WC``, ``WC BC``           synthesis maps at the slow corner, and the timing uses both
``WC_LIB_FILES``, ``BC_LIB_FILES``  cells and macros            the macros are timed at both corners
``GDS_ALLOW_EMPTY``                 ``fake.*``                  the macros have no GDS
==================================  ==========================  ==============================================================

The floorplan, pin and repair settings of the same file serve only the
layouts, and the layout note gives their reasons.

Memories
--------

``pra_ram_1p`` and ``pra_ram_1r1w`` keep their behavioral model for
simulation, lint and elaboration. With ``PRA_ASAP7_MACROS`` defined, a wrapper
of more than 4,096 bits instantiates ``pra_ram_1p_asap7`` or
``pra_ram_1r1w_asap7`` instead. These tile the array from the fakeram macros
(one port, no write mask) or the fakeregfile macros (one read and one write
port, mask tied high), and each picks the macro that gives the smallest total
macro area. The read data is taken from the row of the last read, so it holds
across writes and idle cycles as long as the macros hold theirs. Every RAM
user takes its read data in the cycle after the read, so the design does not
rely on this (verification note, "Read data timing").

=============================  =====================  ===============  ========================  ================
array                          unit                   words x bits     macro                     macros per array
=============================  =====================  ===============  ========================  ================
sorter bank (two)              ``pra_asort``          64 x 88          ``fakeram_64x22``         4
ROB bank (four)                ``pra_rob``            16 x 532         ``fakeregfile_32x46``     12
column buffer slices (four)    ``pra_gram``           32 x 512         ``fakeregfile_32x46``     12
channel buffer slices (two)    ``pra_whiten``         48 x 512         ``fakeregfile_64x64``     8
sample buffer slices (two)     ``pra_whiten``         96 x 512         ``fakeregfile_128x64``    8
A buffer slices (three)        ``pra_whiten``         48 x 384         ``fakeregfile_64x64``     6
context rows                   ``pra_ctx_store``      32 x 386         ``fakeregfile_32x46``     9
channel store                  ``pra_precode``        48 x 1024        ``fakeregfile_64x64``     16
symbol store                   ``pra_precode``        48 x 256         ``fakeregfile_64x64``     4
factor store banks (15)        ``pra_precode``        32 x 276         ``fakeregfile_32x46``     6
weight buffers (two)           ``pra_precode``        16 x 1152        ``fakeregfile_32x46``     26
B store                        ``pra_precode_form``   16 x 1152        ``fakeregfile_32x46``     26
read buffer                    ``pra_dma``            128 x 512        ``fakeregfile_128x64``    8
=============================  =====================  ===============  ========================  ================

The full build has 256 sorter banks, so 1,024 ``fakeram_64x22``. A factor
store bank is declared 32 words deep, the depth of the macro, so that the
wrapper maps it to macros, and uses three words. Every other array is built
from flops.

Hierarchy
---------

yosys-slang gives every instance a module of its own, even where two
instances have the same parameters, so the flow's hierarchical mode does not
map identical instances once. We get that effect with black boxes. A unit
listed below is synthesized with the named blocks left as black boxes, each
block is synthesized by its own run, and the unit's totals add each run once
per instance. yosys-slang refuses a black box with type parameters, which
every unit has, so ``syn/orfs/blackbox.tcl`` empties the listed modules after
elaboration through the flow's ``SYNTH_CANONICALIZE_TCL`` hook. A unit with
black boxes is synthesized flat around them, because the hierarchical mode
needs a size for every black box. The black boxes of the factorization are
its pivot, column, matrix, substitution, row and scalar blocks, and the
reduced precoder parts have 16 lanes each.

=====================  =================================================  ==========================================================
unit                   black boxes (instances)                            reason
=====================  =================================================  ==========================================================
``pra_engine``         extend (4), sorter (32), LLR unit                  identical instances are mapped once
``pra_inline``         engines, factorization, Gram, whitening, precoder  the reduced top did not get through the Yosys coarse
                                                                          passes with these units flat (5.6 GB and rising after 3
                                                                          minutes), and both sizes take the same list
``pra_lookaside``      engines, factorization, Gram, whitening            as ``pra_inline``
``pra_chol``           its six blocks                                     a flat run did not leave the Yosys coarse passes in 76
                                                                          minutes
``pra_llr``            table, scaling                                     a flat run (272,326 generic gates) did not finish ABC in
                                                                          an hour
``pra_gram``           ``pra_gram_lane`` (32)                             lanes keep each ABC run small (390,241 generic gates flat)
``pra_chol_rows``      ``pra_chol_rows_lane`` (8)                         as ``pra_gram``
``pra_chol_subst``     ``pra_chol_subst_lane`` (7)                        as ``pra_gram`` (469,692 generic gates flat)
``pra_whiten``         context store, MAC array                           the MAC array did not get through ABC in a flat run
``pra_whiten_mac``     ``pra_whiten_lane`` (32)                           as ``pra_gram`` (799,489 generic gates flat)
``pra_precode``        former, apply                                      a flat run was killed at 6.3 GB before the macro mapping
``pra_precode_apply``  ``pra_precode_lane`` (64)                          as ``pra_gram`` (741,395 generic gates flat)
``pra_precode_form``   ``pra_precode_form_lane`` (32)                     as ``pra_gram`` (1,102,770 generic gates flat)
=====================  =================================================  ==========================================================

The lanes are modules of their own in the RTL for this reason only. A lane
holds the products of one lane of the datapath and the registers behind them,
and the adder trees that combine the lanes stay in the parent. Every lane has
the same parameters in every instance.

A ``CONFIG=reduced`` run takes ``SYNTH_BLACKBOXES_<unit>_reduced`` where one
is defined and the unit's own list otherwise. Under a reduced parent, a black
box takes the run of its reduced wrapper where it has one and its full-size
run otherwise.

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

``ReducedCfg`` differs from ``FullCfg`` in ``max_rx`` (16) and
``num_engines`` (2). These blocks change with them, and each has a wrapper in
``syn/wrappers``:

* ``pra_gram`` has one antenna block, so its column buffers hold 16 words,
  which still take a full macro depth. Its 32 lanes are unchanged.
* ``pra_whiten`` has one antenna block, so its buffers have half the words,
  and its dispatch serves two engines.
* ``pra_ctx_store`` serves two engines, with 10 requesters instead of 20.
* ``pra_precode``, ``pra_precode_form`` and ``pra_precode_apply`` are sized
  by ``max_rx`` (precoder note, "Build size"), with 16 former lanes and 16
  apply lanes.
* ``pra_rob`` has two banks. It is part of the top's own run.
* ``pra_inline_reduced`` is the top.

``pra_chol`` uses only ``max_layers``, and nothing in ``pra_engine`` or in
``pra_whiten_mac`` uses either field, so the other blocks are the same at
both sizes.

Constraints
-----------

* One clock ``clk_i`` at 2220 ps, set as ``clk_period``, which the flow also
  hands to ABC as its delay target.
* A maximum delay of 666 ps (30 percent of the cycle) on every input and
  output except ``clk_i``, apart from the five block ports under "Block port
  budgets".
* A minimum delay of 20 ps on every input but ``rst_ni``, and of 0 ps on
  outputs. The flop that drives an input adds at least 20 ps after its clock
  edge, and the flop that captures an output needs no margin after its own.
* A minimum delay of 32 ps on ``rst_ni``, which comes from a reset
  synchronizer flop on ``clk_i``. This is the fast-corner clock-to-output
  delay of ``DFFHQNx1`` at its lightest load. With 20 ps the removal check of
  ``DFFASRHQNx1`` failed by 5.8 ps.
* Every port delay counts from the clock pin of one flop of the unit
  (``-reference_pin``, the first ``DFF*`` clock pin in name order). Before
  the clock tree that pin is at the ideal edge, so synthesis sees the budgets
  unchanged. The reason is given in the layout note, "Port constraints". A
  unit without flops keeps the ideal edge.
* No false paths and no multicycle paths.

The netlist has ideal clocks and no wires, so every slack here is an upper
bound. ``rst_ni`` is not buffered before placement and drives every flop of
a unit, so setup and hold are given for the data pins, and the reset pins
(recovery and removal) are timed apart. Every run in "Results" passes the
removal check at the fast corner (at least 6.2 ps). The lanes hold only data
registers and have no reset.

Block port budgets
~~~~~~~~~~~~~~~~~~

Three blocks failed the 666 ps budget at ports that their parent drives or
captures straight from a flop. These ports take the budget that the parent
leaves them instead, and they are the only timing exceptions. The SDC selects
them by the name of the linked design, which is the block in its own
synthesis, timing and layout. In the parent the same ports are internal pins
and have no budget. Only the maximum delay changes, so their minimum delays
still count from the reference pin.

The budget is the delay outside the block in the parent, rounded up to the
next ps, plus 150 ps for the wire between the parent's flop and the block.
The 150 ps is about what the worst setup slack lost between synthesis and the
layouts (142.0 ps in ``pra_gram_lane``, 149.6 ps in ``pra_ingress`` after
placement). For ``pra_llr_scale`` the delay outside is the latest arrival at
the pins of ``u_scale`` in the timing of ``pra_llr``. For the factorization
blocks it is 666 ps plus the block's slack in its own run minus the slack of
the same path in the whole-unit timing of ``pra_chol``, because that report
gives the slack of the whole path and not the arrival at the block pin.

======================  ==============  ===================================  =======  ======  =========  ===============
block                   port            driven or captured in the parent by  outside  budget  own slack  slack in parent
======================  ==============  ===================================  =======  ======  =========  ===============
``pra_chol_pivot``      ``diag_i``      ``x_q`` of ``pra_chol_matrix``       101.8    252     453.5      530.0
``pra_chol_rows_lane``  ``x_o``         ``x_q`` of ``pra_chol_matrix``       277.0    427     234.6      384.6
``pra_llr_scale``       ``diff_set_i``  ``out_set_o`` of ``pra_llr_table``   106.0    256     264.9      415.2
``pra_llr_scale``       ``scale_i``     ``set_scale_q`` of ``pra_llr``       109.7    260     298.9      464.7
``pra_llr_scale``       ``diff_i``      ``diff_o`` of ``pra_llr_table``      109.4    260     376.4      539.2
======================  ==============  ===================================  =======  ======  =========  ===============

Delays and slacks are in ps at the slow corner. The own slack is the worst
path from or to the port in the block's own run with its budget, and the
slack in the parent is that of the same path in ``pra_llr`` or in the
whole-unit timing of ``pra_chol``. Every budget is above the delay outside,
and every slack in the parent exceeds the 150 ps of wire, so the budget and
the path inside the block fit the cycle in the parent as well.

Hold at the macro pins
----------------------

The fakeram and fakeregfile Liberty files give every input pin of a macro a
flat hold time of 50 ps, whatever the slews. At the fast corner a flop
switches about 32 ps after the clock and an input port has a minimum delay of
20 ps, so a macro pin driven straight from a flop or a port fails hold by 18
to 30 ps on the ideal clock. Any gate on the path reduces the failure.

We leave these paths to the hold repair of the layouts, which runs after
clock tree synthesis and again after global routing and treats the macro pins
like any other hold check, so the hold of the macro pins is given apart from
that of the data pins. ``pra_rob`` registers its bank writes
(``write_rec_q``), because with 2,128 macro data pins taken straight from
``wr_rec_i`` the repair reached the flow's limit on inserted buffers. The
layouts of ``pra_rob`` and ``pra_ctx_store`` still miss hold at these pins
(layout note, "Results").

Timing models
-------------

Every unit that is a black box of another run writes an OpenSTA timing model
of itself for each corner (``write_timing_model``). A model is one Liberty
cell with the ports of the unit. It holds a setup and a hold check from each
input to ``clk_i``, a clock-to-output delay for each registered output and a
delay for each path from an input straight to an output. The port delays of
the SDC are not part of a model, so a parent sees only the unit's own share
of each path.

A parent reads the models of its black boxes at both corners and renames
every black box reference in a copy of its netlist (``linked.v``) to the model
cell, because slang names each instance's module ``<module>$<instance path>``.
The model that the parent writes in turn includes those of its blocks, so a
top is timed against its units with every path between them in place, down to
the lanes. Paths inside a unit are timed by the unit's own run only.

A block named in ``SYNTH_LINKED`` writes no model. Its parent reads the
netlist of the block's run instead, with the block's own black boxes resolved
in the same way, and every instance of the block shares that netlist. These
are ``pra_llr``, the pivot, column, matrix, substitution and row blocks of
``pra_chol``, and ``pra_precode`` with its former and apply. Writing a model
takes one timing search per input bit and edge, and after each search OpenSTA
visits every endpoint of the unit. ``pra_llr`` (3,748 input bits) had no
model after 1,231 s, and ``pra_llr_scale`` (592 input bits) took 1,075 s,
while the factorization and precoder blocks have up to 13,201 input bits.
``pra_engine`` and ``pra_chol`` are timed with their blocks linked and write
models of the result, so a top reads two models in place of about 1.4 million
cells.

The report gives these path groups apart:

================  ====================================================================
group             endpoints
================  ====================================================================
``clk_i``         flops and output ports of the run's netlist and of its linked blocks
``unit_inputs``   data inputs of the black boxes
``macro_pins``    data inputs of the RAM macros
``unit_resets``   ``rst_ni`` pins of the black boxes
``asynchronous``  reset pins of the flops (recovery and removal)
================  ====================================================================

After the path groups, the report lists every block module (``TIMING block
ports``) with the worst setup slack into its inputs, the worst hold slack at
them and the worst setup slack from its outputs, over all its instances. A
block that fails at its own ports against the 666 ps budget is judged by
these figures in its parent.

Note the limits of a model:

* It keeps one delay per arc, that of the longest path at its corner, so hold
  at the fast corner from a unit output uses the longest clock-to-output path
  of that output. The receiving unit's own run checks the hold of its inputs
  against an arrival of 20 ps, below the fast-corner clock-to-output delay of
  every flop here, so only an input that fails hold in its own run can fail
  in place.
* Its setup and hold checks are single values whatever the input slew, and
  its input capacitance is the load of the input net.
* Each unit was mapped by ABC against its own port budgets, so a unit
  synthesized in place could differ.

Whole-unit and whole-top timing
-------------------------------

A unit with linked blocks is timed whole, down to the models of its lanes and
leaf blocks. ``pra_engine``, ``pra_chol`` and ``pra_precode`` are timed this
way. A top is timed whole by its own run (``make synth UNIT=pra_inline``, or
``make synth-timing`` on a finished run), with its units in place as follows:

===============  ==========  =================================================
unit             in the top  its blocks
===============  ==========  =================================================
``pra_engine``   model       ``pra_llr`` linked, extend, sorter, LLR table and
                             scaling as models
``pra_chol``     model       pivot, column, matrix, substitution and rows
                             linked, their lanes and the scalars as models
``pra_gram``     model       lanes as models
``pra_whiten``   model       context store and MAC array as models, the latter
                             with its lanes as models
``pra_precode``  linked      former and apply linked, their lanes as models
===============  ==========  =================================================

The whole-run line of the summary gives the top's figures. A top's
unconstrained endpoints must each be traced. In the runs under "Results"
every one is fed by a unit output that the unit's netlist ties low
(``TIELOx1``): the depth bits of each engine's LLR context request, bit 4,096
of ``gram_o`` into ``pra_chol``, and register file flops (``u_csr.increment``)
whose sum comes from tied event bits of the engines. We listed them with
``check_setup -verbose -unconstrained_endpoints`` and traced each kind to its
tie cell with ``report_checks -unconstrained`` on ``linked.v``.

Engine area
-----------

An engine holds four ``pra_extend`` and 32 ``pra_asort``, which set most of
its area. Both keep their hierarchy in the netlist (``SYNTH_HIERARCHICAL``),
and we take the area of each kept module from ``synth_stat.txt``. The dealer
is part of ``pra_pc``, and the ring tables are functions inside ``pra_psk``
and ``pra_pc``, so neither has a row of its own. The engine total adds the
engine's own run, four extend runs, 32 sorter runs and the LLR unit with its
table and scaling. Areas are in square micrometres, summed over the
instances, from the runs listed under "Top totals".

======================================================  =========  ========
part                                                    instances  area
======================================================  =========  ========
PC block and dealer (``pra_pc`` without its CORDIC)     1          11,648.2
CORDIC (``pra_cordic``)                                 1          1,422.0
PS blocks (survivor slots, merger, attempt reports)     8          5,330.9
PSK units (ring setup and tables, queues, walk)         16         18,169.4
attempt report sums                                     1          169.4
``pra_extend``                                                     36,739.9
sorter logic                                            1          806.4
sorter banks (4 ``fakeram_64x22`` each)                 2          473.0
``pra_asort``                                                      1,279.4
engine logic (``pra_engine`` run)                       1          20,256.2
``pra_extend``                                          4          146,959.6
``pra_asort``                                           32         40,940.8
``pra_llr`` with its table and scaling                  1          19,105.4
engine                                                             227,262.0
======================================================  =========  ========

The PSK units and the PC block are 81 percent of ``pra_extend``. The PC
block keeps the 32 ring radii of each of its four contexts (2,304 flops), and
the survivor path (88 bits) is carried through its 19 stages and held in
every survivor slot.

Timing in the RTL
-----------------

These features of the RTL exist for timing, and the unit notes describe them:

* TREADY of ``s_axis_rx`` is a flop output behind a two-beat skid buffer
  (ingress note).
* The RAMs of ``pra_gram`` and ``pra_whiten`` and the factor store of
  ``pra_precode`` are cut into slices or banks of 6 to 12 macros, and each
  takes its addresses and enables from register copies of its own, loaded
  from the next state of the register they copy and checked against it by
  assertions. ``pra_precode`` also reads its symbol store and weight buffers
  through copies, so its combinational issue strobe drives no macro pin.
* Yosys merges flops with a common next state, so the copies in ``pra_gram``
  and ``pra_whiten`` are elements of unpacked arrays with ``(* keep *)`` on
  their ``always_ff`` and on that of the register they copy, and
  ``pra_precode_copy`` carries ``keep_hierarchy``. With Yosys 0.69 and
  ``read_slang``, the attribute on a declaration or on one packed vector did
  not prevent the merge.
* ``pra_whiten_mac`` registers its operands after the RAM read, and only the
  shift and the saturation of z follow its last sum register.
* ``pra_pc`` registers the context row in S1 and the vector values of S17 at
  S16, and keeps the ready bit of S0 in a flop of its own, because the selects
  by ``vid_q`` sit behind long buffer chains (extend note).
* ``pra_chol`` drives the substitution's row start, row and layer from flops
  with no other load (group note).
* ``pra_rob`` registers its bank writes (see "Hold at the macro pins").

Paths near the limit
--------------------

* ``pra_extend`` (160.8 ps) runs from the QAM order of the vector tables
  through the lookup of sqrt(rho2_k) and the ring radius product into
  ``u_pc.setup_product_q``. In the stages that carry the most logic, q in S17
  has 263.9 ps, the partial sums of S2 277.9 ps and the nearest point
  307.2 ps. The products of the table setup (this one and
  l^2) are the tightest paths of the PC block and have moved by about 200 ps
  between runs of nearly the same logic (-2.1 ps in one earlier run). The ring
  radius product looks up sqrt(rho2_k) by ``table_qam_q[setup_vid_q]`` in the
  same cycle, and only l comes from a register (``setup_l_q``).
* ``pra_ingress`` (159.1 ps) runs from ``jobq_view_i`` through the job match
  to ``events_o``. The path is combinational, so it carries both port budgets
  and has 888 ps for its logic. It is the path most likely to fail in a
  layout.
* ``pra_gram_lane`` (194.6 ps) and ``pra_precode_lane`` (183.0 ps) run from
  an input through a 16 x 16 product. In their parents the operands come from
  flops or from macro read data, well inside the 666 ps budget.
* ``pra_chol_rows_lane`` (50.5 ps) runs from ``b_i`` through a partial
  product into ``rr_q``. In ``pra_chol`` these inputs have at least 340.1 ps.
* ``pra_chol_matrix`` (62.4 ps) runs from ``swept_i`` through the conjugate, a
  saturating negation mapped as a chain of ``OR5x1``, into ``x_q``. In
  ``pra_chol`` the input comes from the ``swept_q`` flops.
* ``pra_csr`` (378.3 ps) runs from PSTRB through the ring write checks to
  ``pslverr``, which takes 509.7 ps of the 888 ps between an input and an
  output.
* ``pra_precode`` timed whole (296.4 ps) is limited by the first level of the
  norm sum, from the square outputs of a former lane into ``quad_q``. The
  first adder levels behind the lanes of ``pra_gram``, ``pra_whiten_mac`` and
  ``pra_precode_form`` are timed in their parents, through the lane
  models.

Results
-------

The tables hold the latest figures of each run, so their rows are of
different commits, and they will be replaced by the figures of one commit.
The RTL has changed since the run for these rows: ``pra_llr`` and
``pra_engine`` (sorter and walker sizing from the configuration),
``pra_precode`` at both sizes (factor store reads), ``pra_precode_form`` and
``pra_precode_apply`` reduced (resets), ``pra_whiten_reduced``, and the own
logic of the three tops (ROB bank writes, DMA and register file). The
factorization has taken its saturating helpers from one package since commit
1dbd5b8, with the same logic.

Slacks are in ps. Setup is the worst slack at the slow corner over the
``clk_i``, ``unit_inputs`` and ``macro_pins`` groups, with its
register-to-register part beside it. Hold is the worst slack at the fast
corner over ``clk_i`` and ``unit_inputs``, and the hold of ``macro_pins`` is
given apart. Area is in square micrometres and includes the macros. A unit
with black boxes counts only its own logic, and each black box as one cell of
no area.

Units
~~~~~

=============================  =======  ======  ======  ==========  =========  ==========  =======  ==================================================================
unit                           cells    area    setup   reg to reg  hold       macro hold  commit   make target
=============================  =======  ======  ======  ==========  =========  ==========  =======  ==================================================================
``pra_gram_lane``              7,126    863     194.6   none        43.2       no macros   1dbd5b8  ``make synth UNIT=pra_gram_lane SYNTH_CORES=2``
``pra_gram``                   104,907  18,287  527.2   527.2       12.1       1.1         53cac4c  ``make synth UNIT=pra_gram``
``pra_chol_pivot``             65,780   7,770   250.6   564.5       12.1       no macros   1dbd5b8  ``make synth UNIT=pra_chol_pivot SYNTH_CORES=2``
``pra_chol_column``            239,830  29,707  -395.2  242.4       21.6       no macros   1dbd5b8  ``make synth UNIT=pra_chol_column SYNTH_CORES=2``
``pra_chol_matrix``            73,015   8,792   62.4    611.5       10.0       no macros   1dbd5b8  ``make synth UNIT=pra_chol_matrix SYNTH_CORES=2``
``pra_chol_subst_lane``        36,763   4,513   143.7   727.8       32.8       no macros   1dbd5b8  ``make synth UNIT=pra_chol_subst_lane SYNTH_CORES=2``
``pra_chol_subst``             130,537  16,056  -228.1  370.0       10.0       no macros   1dbd5b8  ``make synth UNIT=pra_chol_subst SYNTH_CORES=2``
``pra_chol_rows_lane``         50,052   6,140   50.5    673.2       12.1       no macros   1dbd5b8  ``make synth UNIT=pra_chol_rows_lane SYNTH_CORES=2``
``pra_chol_rows``              57       13      -4.4    2,081.3     10.0       no macros   1dbd5b8  ``make synth UNIT=pra_chol_rows SYNTH_CORES=2``
``pra_chol_scalars``           21,543   2,641   290.8   827.3       10.0       no macros   1dbd5b8  ``make synth UNIT=pra_chol_scalars SYNTH_CORES=2``
``pra_chol``                   83,386   11,211  793.7   793.7       24.9       no macros   02f5db0  ``make synth UNIT=pra_chol``
``pra_whiten_lane``            17,343   2,073   429.9   429.9       35.7       no macros   1dbd5b8  ``make synth UNIT=pra_whiten_lane SYNTH_CORES=2``
``pra_whiten_mac``             36,204   4,761   457.1   764.0       10.0       no macros   1dbd5b8  ``make synth UNIT=pra_whiten_mac SYNTH_CORES=2``
``pra_ctx_store``              14,144   2,682   185.6   1,104.9     22.9       -11.8       1dbd5b8  ``make synth UNIT=pra_ctx_store SYNTH_CORES=2``
``pra_whiten``                 20,413   14,477  359.8   1,010.2     -11.8      -30.0       1dbd5b8  ``make synth UNIT=pra_whiten SYNTH_CORES=2``
``pra_extend``                 278,321  36,751  160.8   160.8       30.8       no macros   1dbd5b8  ``make synth UNIT=pra_extend SYNTH_CORES=2``
``pra_psk``                    8,988    1,169   307.7   943.5       17.8       no macros   aecb20a  ``make synth UNIT=pra_psk``
``pra_asort``                  6,397    1,279   534.5   972.0       14.4       1.1         1dbd5b8  ``make synth UNIT=pra_asort SYNTH_CORES=2``
``pra_llr_table``              66,508   8,415   604.5   804.6       10.0       no macros   1dbd5b8  ``make synth UNIT=pra_llr_table SYNTH_CORES=2``
``pra_llr_scale``              47,358   5,714   264.9   679.7       10.0       no macros   1dbd5b8  ``make synth UNIT=pra_llr_scale SYNTH_CORES=2``
``pra_llr``                    40,983   4,977   172.1   332.1       21.0       no macros   53cac4c  ``make synth UNIT=pra_llr``
``pra_engine``                 163,860  20,256  967.8   967.8       36.2       no macros   f681b1d  ``make synth UNIT=pra_engine``
``pra_precode_lane``           9,048    1,102   183.0   793.8       43.6       no macros   1dbd5b8  ``make synth UNIT=pra_precode_lane SYNTH_CORES=2``
``pra_precode_apply``          49,937   7,675   309.1   860.3       12.1       no macros   1dbd5b8  ``make synth UNIT=pra_precode_apply SYNTH_CORES=2``
``pra_precode_form_lane``      24,870   2,985   416.4   416.4       12.1       no macros   1dbd5b8  ``make synth UNIT=pra_precode_form_lane SYNTH_CORES=2``
``pra_precode_form``           112,866  16,637  338.4   338.4       24.6       not timed   1dbd5b8  ``make synth UNIT=pra_precode_form SYNTH_CORES=2``
``pra_precode``                2,067    16,508  815.2   1,176.0     not given  -30.0       544d466  ``make synth UNIT=pra_precode SYNTH_CORES=2``
``pra_ingress``                22,767   3,566   159.1   1,258.2     26.7       no macros   f681b1d  ``make synth UNIT=pra_ingress``
``pra_rob``                    35,897   9,172   127.7   471.8       10.0       -1.9        1dbd5b8  ``make synth UNIT=pra_rob SYNTH_CORES=2``
``pra_dma``                    33,315   6,978   699.0   976.4       15.7       -30.0       1dbd5b8  ``make synth UNIT=pra_dma SYNTH_CORES=2``
``pra_csr``                    12,749   1,647   378.3   1,400.2     10.0       no macros   04a7698  ``make synth UNIT=pra_csr``
``pra_gram_reduced``           106,911  18,451  571.3   571.3       21.1       1.1         523e558  ``make synth UNIT=pra_gram CONFIG=reduced``
``pra_ctx_store_reduced``      13,876   2,641   501.4   1,184.8     not given  -11.8       523e558  ``make synth UNIT=pra_ctx_store CONFIG=reduced``
``pra_whiten_reduced``         19,654   10,095  501.4   1,057.3     -11.8      -30.0       523e558  ``make synth UNIT=pra_whiten CONFIG=reduced``
``pra_precode_apply_reduced``  14,364   2,065   777.6   1,734.6     12.1       no macros   544d466  ``make synth UNIT=pra_precode_apply CONFIG=reduced SYNTH_CORES=2``
``pra_precode_form_reduced``   107,604  14,798  307.2   307.2       30.1       not timed   544d466  ``make synth UNIT=pra_precode_form CONFIG=reduced SYNTH_CORES=2``
``pra_precode_reduced``        1,431    10,564  982.0   1,405.0     not given  -30.0       544d466  ``make synth UNIT=pra_precode CONFIG=reduced SYNTH_CORES=2``
=============================  =======  ======  ======  ==========  =========  ==========  =======  ==================================================================

The cells and area of ``pra_chol`` are also those of its model-only run of
commit 1dbd5b8 (``SYNTH_MODEL_ONLY=1``, 999 s, 3.1 GB), which wrote the models
that its parents read but no report of its paths. ``pra_psk`` is one PSK unit
on its own, so the cost of a change inside it can be seen in a few minutes.
``pra_csr`` is the register block at its default parameters, where
``ring_head_i`` is a port. The reduced rows run through the wrappers of the
same name.

``pra_whiten`` misses hold on its data pins by 11.8 ps, from the input
``fact_i`` into ``load_l_i`` of the context store model. This is the hold that
the context store misses at its own macro pins against the 20 ps input
budget. In the reduced top the same pins are driven from ``whiten_fact_q``
and have 12.4 ps. ``pra_precode_form`` writes its B store from the lane
outputs, so those macro pins are timed only in the whole-unit timing of
``pra_precode``.

Blocks in their parents
~~~~~~~~~~~~~~~~~~~~~~~

Six blocks fail setup at their own ports against the flat 666 ps budget.
Each passes in its parent, timed from the real start and end points (``TIMING
block ports`` of the parent, over every instance), and three of them pass
their own runs with the budgets of "Block port budgets".

======================  =================  ================  =============  ==============
block                   own run at 666 ps  with its budgets  in the parent  parent
======================  =================  ================  =============  ==============
``pra_chol_column``     -395.2             no budget         140.8          ``pra_chol``
``pra_chol_subst``      -228.1             no budget         171.8          ``pra_chol``
``pra_llr_scale``       -145.1             264.9             415.2          ``pra_engine``
``pra_chol_pivot``      -34.2              250.6             193.0          ``pra_chol``
``pra_chol_rows_lane``  -4.4               50.5              385.1          ``pra_chol``
``pra_chol_rows``       -4.4               no budget         385.1          ``pra_chol``
======================  =================  ================  =============  ==============

``pra_chol_column`` fails from the step token ``subst_i`` through the
operand select of its scale lanes, and ``pra_chol_subst`` from ``qam_i``
through the layer permutation into the conversion to L. In ``pra_chol`` both
inputs come from flops. ``pra_chol_rows`` fails at ``x_o``, which its lanes
drive under the 427 ps budget that ``pra_chol`` gives them.

The column figure at 666 ps is of its runs of commits 1b930f9 and 1dbd5b8,
and its figure in the parent is of the whole-unit timing with the column of
commit f681b1d (-381.8 ps on its own). At 666 ps the substitution, pivot and
row lane were run on commit 523e558, the scaling on d4017dc and
``pra_chol_rows`` on 1dbd5b8. The figures with budgets are the rows under
"Units".

Units timed whole
~~~~~~~~~~~~~~~~~

===============  =====  ====  ==================  ===========  =======  =======  ======================================
unit             setup  hold  hold at macro pins  peak memory  time     commit   make target
===============  =====  ====  ==================  ===========  =======  =======  ======================================
``pra_engine``   332.1  21.0  no macros           1.5 GB       341 s    0bc39f6  ``make synth-timing UNIT=pra_engine``
``pra_chol``     140.8  24.9  no macros           3.4 GB       2,299 s  0bc39f6  ``make synth UNIT=pra_chol``
``pra_precode``  296.4  25.3  -30.0               1.3 GB       949 s    0bc39f6  ``make synth-timing UNIT=pra_precode``
===============  =====  ====  ==================  ===========  =======  =======  ======================================

Peak memory and time are those of OpenSTA. The ``pra_chol`` run was
stopped in its summary after every figure above had been reported, and its
models were written by ``make synth-timing UNIT=pra_chol SYNTH_MODEL_ONLY=1``
(473 s, 3.1 GB). These runs used the unit netlists made before commit
0bc39f6, which predate the rows of commit 1dbd5b8. The model of
``pra_extend`` in the engine is of commit d4017dc, which lacks only the resets
of ``group_vid_q`` and ``report_vid_o``.

``pra_engine`` is limited by the LLR unit, from the survivor read
``r_path_q`` through the bit labels and the bias product into
``b1_product_q``. ``pra_chol`` is limited by the step token path into the
column's scale lanes, and ``pra_precode`` misses hold at the macro pins where
the input ``fact_i`` drives the factor store write data.

Tops
~~~~

======================  ==================  =====  ====  ==================  =======================  =========================  ====================================================
top                     cells of own logic  setup  hold  hold at macro pins  unconstrained endpoints  commit                     make target
======================  ==================  =====  ====  ==================  =======================  =========================  ====================================================
``pra_inline``          90,452              296.4  1.4   -1.6                22                       cd6a6ac (netlist 53cac4c)  ``make synth-timing UNIT=pra_inline``
``pra_lookaside``       73,616              423.1  1.4   -30.0               16                       cd6a6ac (netlist 523e558)  ``make synth-timing UNIT=pra_lookaside``
``pra_inline_reduced``  78,293              307.2  1.4   -1.6                13                       cd6a6ac (netlist 523e558)  ``make synth-timing UNIT=pra_inline CONFIG=reduced``
======================  ==================  =====  ====  ==================  =======================  =========================  ====================================================

The tops were timed on commit cd6a6ac with the models and netlists of the
unit runs made before it, and have not been timed on the present RTL. No
path between units failed setup or hold on the data pins.

* ``pra_inline`` is limited by the first level of the norm sum in the
  precoder, and ``pra_inline_reduced`` by the clamp of N2 / n in the reduced
  precoder. In both the thinnest hold (1.4 ps) runs from the beat register
  ``beat_o[1155]`` of ``pra_beat_route`` into ``beat_i`` of ``pra_whiten``,
  and the macro pins miss hold by 1.6 ps from the same register into the
  write data of the precoder's symbol store.
* ``pra_lookaside`` is limited by the APB address through the register
  decode into a counter of the register file. Its macro pins miss hold by
  30.0 ps at the write data of the DMA read buffer, which takes the R data
  straight from ``axi_rsp_i``.

Top totals
~~~~~~~~~~

A top's total adds its own run and the runs of all its black boxes, each once
per instance, down to the lanes. The table gives one instance of each part,
its instances in each top and the commit of its run. ``full`` is
``pra_inline`` at 64 antennas and four engines, ``reduced`` is
``pra_inline_reduced`` and ``lookaside`` is ``pra_lookaside``. These runs
are earlier than some rows of "Units".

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

======================  ==========  ===========
top                          cells         area
======================  ==========  ===========
``pra_inline``          10,405,342  1,424,512.4
``pra_inline_reduced``   7,104,082    959,421.9
``pra_lookaside``        8,847,962  1,216,742.3
======================  ==========  ===========

The reduced total counts the full-size precoder and the Gram unit of commit
b75684c. With the 16-antenna precoder runs of "Units" in their place the
reduced top comes to about 6.2 million cells and 845,308 square micrometres,
and the Gram unit of commit 523e558 adds 18,123 cells and 2,873.4 square
micrometres.

Area by unit, in square micrometres and in percent of the top:

=============  ================  ================  ================
unit                       full           reduced         lookaside
=============  ================  ================  ================
top logic        17,446.1 (1.2)    14,009.4 (1.5)    16,617.5 (1.4)
engines        909,048.0 (63.8)  454,524.0 (47.4)  909,048.0 (74.7)
factorization  156,806.0 (11.0)  156,806.0 (16.3)  156,806.0 (12.9)
Gram             45,896.1 (3.2)    43,187.2 (4.5)    45,896.1 (3.8)
whitening        88,374.7 (6.2)    83,953.8 (8.8)    88,374.7 (7.3)
precoder       206,941.5 (14.5)  206,941.5 (21.6)              none
=============  ================  ================  ================

No timing is added up in these totals. The reduced top has half the engines,
but its factorization and engines are the same units as at full size, and the
Gram and whitening units shrink little, because the Gram column buffers need
a full macro depth at both sizes and the whitening lanes do not scale with
the antennas.
