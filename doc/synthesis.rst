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
``WC_LIB_FILES``, ``BC_LIB_FILES``  cells and macros            the platform gives the macros one typical library (0.7 V, 25 C),
                                                                which both corners use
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
* The SDC sets no clock uncertainty, input transition, driving cell or output
  load, so every slack is against an ideal clock and ideal ports.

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
the path inside the block fit the cycle in the parent as well. The delays
and slacks of this table were measured when the budgets were set, on earlier
commits. The present worst slack of each block with its budgets is its row
under "Results".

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
instances, from the runs of "Results".

======================================================  =========  ========
part                                                    instances  area
======================================================  =========  ========
PC block and dealer (``pra_pc`` without its CORDIC)     1          11,648.2
CORDIC (``pra_cordic``)                                 1          1,422.0
PS blocks (survivor slots, merger, attempt reports)     8          5,330.9
PSK units (ring setup and tables, queues, walk)         16         18,169.4
attempt report sums                                     1          180.3
``pra_extend``                                                     36,750.8
sorter logic                                            1          806.4
sorter banks (4 ``fakeram_64x22`` each)                 2          473.0
``pra_asort``                                                      1,279.4
engine logic (``pra_engine`` run)                       1          20,320.2
``pra_extend``                                          4          147,003.2
``pra_asort``                                           32         40,940.8
``pra_llr`` with its table and scaling                  1          19,105.4
engine                                                             227,369.6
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
* ``pra_chol_matrix`` runs from ``swept_i`` through the conjugate, a
  saturating negation, into ``x_q``. It had 62.4 ps in an earlier run and
  has 423.4 ps in the run of "Results" with the same logic, so its mapping
  varies widely between runs. In ``pra_chol`` the input comes from the
  ``swept_q`` flops.
* ``pra_csr`` (402.5 ps) and ``pra_lookaside`` (181.3 ps) are limited by the
  APB path from ``apb_req_i`` through the decode, the ring write checks and
  the restart terms to ``apb_rsp_o``, which has 888 ps between an input and
  an output. The same path is 278.5 ps slower in the lookaside top than in
  the unit run at its default parameters. It is the path most likely to fail
  in a layout of the lookaside top's own logic.
* ``pra_precode`` timed whole (97.9 ps) is limited by ``w_bank_o`` of the
  former, which feeds back to itself through an inverter that drives 53
  loads before placement. The
  first adder levels behind the lanes of ``pra_gram``, ``pra_whiten_mac`` and
  ``pra_precode_form`` are timed in their parents, through the lane
  models.

Results
-------

Every figure below is of the RTL of commit 3f74e44. The units that did not
change between commits 5c02a09 and 3f74e44 were synthesized on 5c02a09.
Between the two commits only ``pra_csr``, the DMA, ``pra_engine``, its
stage control and fetch unit, ``pra_rob``, the tops, the new modules
``pra_fifo`` and ``pra_event_queue``, the file lists and the wrapper
``pra_csr_inline`` changed (``git diff --stat 5c02a09 3f74e44 -- rtl syn``),
and none of these is inside the hierarchy of a unit run on 5c02a09, so those
runs read the same design. ``pra_engine``, ``pra_rob``, ``pra_dma``,
``pra_csr``, ``pra_psk``, ``pra_egress`` and the three tops ran on 3f74e44,
each after the runs of its black boxes.

Slacks are in ps. Setup is the worst slack at the slow corner over the
``clk_i``, ``unit_inputs`` and ``macro_pins`` groups, with its
register-to-register part beside it. Hold is the worst slack at the fast
corner over ``clk_i`` and ``unit_inputs``, and the hold of ``macro_pins`` is
given apart. Area is in square micrometres and includes the macros. A unit
with black boxes counts only its own logic, and each black box as one cell of
no area. No run has an unconstrained endpoint other than those of the tops,
and every run meets recovery and removal at the reset pins.

Units
~~~~~

=============================  =======  ======  ======  ==========  =====  ==========  =======  ==========================================
unit                           cells    area    setup   reg to reg  hold   macro hold  commit   make target
=============================  =======  ======  ======  ==========  =====  ==========  =======  ==========================================
``pra_gram_lane``              7,126    863     194.6   none        43.2   no macros   5c02a09  ``make synth UNIT=pra_gram_lane``
``pra_gram``                   104,907  18,286  527.2   527.2       12.1   1.1         5c02a09  ``make synth UNIT=pra_gram``
``pra_chol_pivot``             65,780   7,770   250.6   564.5       12.1   no macros   5c02a09  ``make synth UNIT=pra_chol_pivot``
``pra_chol_column``            239,830  29,707  -395.2  242.4       21.6   no macros   5c02a09  ``make synth UNIT=pra_chol_column``
``pra_chol_matrix``            73,422   8,836   423.4   869.6       10.0   no macros   5c02a09  ``make synth UNIT=pra_chol_matrix``
``pra_chol_subst_lane``        36,763   4,513   143.7   727.8       32.8   no macros   5c02a09  ``make synth UNIT=pra_chol_subst_lane``
``pra_chol_subst``             130,537  16,056  -228.1  370.0       10.0   no macros   5c02a09  ``make synth UNIT=pra_chol_subst``
``pra_chol_rows_lane``         50,052   6,140   50.5    673.2       12.1   no macros   5c02a09  ``make synth UNIT=pra_chol_rows_lane``
``pra_chol_rows``              57       13      -4.4    2,081.3     10.0   no macros   5c02a09  ``make synth UNIT=pra_chol_rows``
``pra_chol_scalars``           21,543   2,641   290.8   827.3       10.0   no macros   5c02a09  ``make synth UNIT=pra_chol_scalars``
``pra_chol``                   83,010   11,163  119.3   119.3       21.9   no macros   5c02a09  ``make synth UNIT=pra_chol``
``pra_whiten_lane``            17,343   2,073   429.9   429.9       35.7   no macros   5c02a09  ``make synth UNIT=pra_whiten_lane``
``pra_whiten_mac``             36,204   4,761   457.1   764.0       10.0   no macros   5c02a09  ``make synth UNIT=pra_whiten_mac``
``pra_ctx_store``              14,144   2,682   185.6   1,104.9     22.9   -11.8       5c02a09  ``make synth UNIT=pra_ctx_store``
``pra_whiten``                 20,413   14,477  359.8   1,010.2     -11.8  -30.0       5c02a09  ``make synth UNIT=pra_whiten``
``pra_extend``                 278,321  36,751  160.8   160.8       30.8   no macros   5c02a09  ``make synth UNIT=pra_extend``
``pra_psk``                    8,988    1,170   307.7   943.5       17.8   no macros   3f74e44  ``make synth UNIT=pra_psk``
``pra_asort``                  6,397    1,279   534.5   972.0       14.4   1.1         5c02a09  ``make synth UNIT=pra_asort``
``pra_llr_table``              66,508   8,415   604.5   804.6       10.0   no macros   5c02a09  ``make synth UNIT=pra_llr_table``
``pra_llr_scale``              47,358   5,714   264.9   679.7       10.0   no macros   5c02a09  ``make synth UNIT=pra_llr_scale``
``pra_llr``                    40,983   4,977   172.1   332.1       21.0   no macros   5c02a09  ``make synth UNIT=pra_llr``
``pra_engine``                 163,975  20,320  325.3   325.3       21.0   no macros   3f74e44  ``make synth UNIT=pra_engine``
``pra_precode_lane``           9,048    1,102   183.0   793.8       43.6   no macros   5c02a09  ``make synth UNIT=pra_precode_lane``
``pra_precode_apply``          49,937   7,675   309.1   860.3       12.1   no macros   5c02a09  ``make synth UNIT=pra_precode_apply``
``pra_precode_form_lane``      24,870   2,985   416.4   416.4       12.1   no macros   5c02a09  ``make synth UNIT=pra_precode_form_lane``
``pra_precode_form``           112,866  16,637  338.4   338.4       24.6   43.2        5c02a09  ``make synth UNIT=pra_precode_form``
``pra_precode``                2,069    16,508  97.9    97.9        25.3   -30.0       5c02a09  ``make synth UNIT=pra_precode``
``pra_ingress``                22,767   3,566   159.1   1,258.2     26.7   no macros   5c02a09  ``make synth UNIT=pra_ingress``
``pra_rob``                    36,214   9,199   188.3   446.1       10.0   -1.9        3f74e44  ``make synth UNIT=pra_rob``
``pra_egress``                 2,678    406     825.3   1,745.8     23.0   no macros   3f74e44  ``make synth UNIT=pra_egress``
``pra_dma``                    33,627   7,000   678.5   923.6       22.9   -30.0       3dcf6a7  ``make synth UNIT=pra_dma``
``pra_csr``                    12,641   1,688   402.5   1,358.5     10.0   no macros   3f74e44  ``make synth UNIT=pra_csr``
``pra_gram_reduced``           106,911  18,451  571.3   571.3       21.1   1.1         5c02a09  ``make synth UNIT=pra_gram CONFIG=reduced``
``pra_ctx_store_reduced``      13,876   2,641   501.4   1,184.8     20.9   -11.8       5c02a09  ``make synth UNIT=pra_ctx_store CONFIG=reduced``
``pra_whiten_reduced``         19,654   10,095  501.4   1,010.2     -11.8  -30.0       5c02a09  ``make synth UNIT=pra_whiten CONFIG=reduced``
``pra_precode_apply_reduced``  14,118   2,063   654.1   1,678.2     12.1   no macros   5c02a09  ``make synth UNIT=pra_precode_apply CONFIG=reduced``
``pra_precode_form_reduced``   108,134  14,856  457.6   457.6       24.6   43.2        5c02a09  ``make synth UNIT=pra_precode_form CONFIG=reduced``
``pra_precode_reduced``        1,433    10,564  457.6   457.6       25.3   -30.0       5c02a09  ``make synth UNIT=pra_precode CONFIG=reduced``
=============================  =======  ======  ======  ==========  =====  ==========  =======  ==========================================

Every run was made with ``SYNTH_CORES=2``. ``pra_psk`` is one PSK unit on its
own, so the cost of a change inside it can be seen in a few minutes.
``pra_csr`` is the register block at its default parameters, where
``ring_head_i`` and ``ring_idle_i`` are ports. The reduced rows run through
the wrappers of the same name. The longest runs were ``pra_chol_column`` (56
minutes), ``pra_chol`` (30 minutes), ``pra_extend`` (28 minutes),
``pra_chol_subst`` (23 minutes) and ``pra_engine`` (21 minutes), with at
most 3.4 GB in one process, on a machine shared with other builds.

``pra_whiten`` misses hold on its data pins by 11.8 ps, from the input
``fact_i`` into ``load_l_i`` of the context store model. This is the hold
that the context store misses at its own macro pins against the 20 ps input
budget. ``pra_precode_form`` writes its B store from the lane outputs, so
those macro pins are timed in the whole-unit timing of ``pra_precode``.

Blocks in their parents
~~~~~~~~~~~~~~~~~~~~~~~

Three blocks fail setup at their own ports against the flat 666 ps budget.
Each passes in ``pra_chol``, timed from the real start and end points
(``TIMING block ports`` of the parent). Three more blocks pass their own runs
only with the budgets of "Block port budgets", and pass in their parents.

======================  =================  ================  =============  ==============
block                   own run at 666 ps  with its budgets  in the parent  parent
======================  =================  ================  =============  ==============
``pra_chol_column``     -395.2             no budget         119.3          ``pra_chol``
``pra_chol_subst``      -228.1             no budget         195.5          ``pra_chol``
``pra_chol_rows``       -4.4               no budget         377.5          ``pra_chol``
``pra_chol_rows_lane``  not run            50.5              325.1          ``pra_chol``
``pra_chol_pivot``      not run            250.6             198.3          ``pra_chol``
``pra_llr_scale``       not run            264.9             415.2          ``pra_engine``
======================  =================  ================  =============  ==============

``pra_chol_column`` fails from the step token ``subst_i`` through the
operand select of its scale lanes into ``u_scale.part_q``, and
``pra_chol_subst`` from ``qam_i`` through the layer permutation into the
conversion to L (``conv_part_q``). In ``pra_chol`` both inputs come from
flops. ``pra_chol_rows`` fails at ``x_o``, which its lanes drive under the
427 ps budget that ``pra_chol`` gives them. The column path is also the
worst path of ``pra_chol`` (119.3 ps, from ``tok_q``).

Units timed whole
~~~~~~~~~~~~~~~~~

A unit timed whole links the netlists of its blocks (``SYNTH_LINKED``) or
their models, so its row under "Units" is already the whole-unit timing.

===============  =====  ====  ==================  =======  ========================================
unit             setup  hold  hold at macro pins  commit   make target
===============  =====  ====  ==================  =======  ========================================
``pra_engine``   325.3  21.0  no macros           3f74e44  ``make synth UNIT=pra_engine``
``pra_chol``     119.3  21.9  no macros           5c02a09  ``make synth UNIT=pra_chol``
``pra_precode``  97.9   25.3  -30.0               5c02a09  ``make synth-timing UNIT=pra_precode``
===============  =====  ====  ==================  =======  ========================================

``pra_engine`` is limited by the LLR unit, from the survivor read
``r_path_q`` through the bit labels and the bias product. ``pra_chol`` is
limited by the step token path into the column's scale lanes.
``pra_precode`` is limited by ``w_bank_o`` of the former, which feeds back to
itself through an unbuffered inverter with 53 loads before placement. It
misses hold at the macro pins where the input ``fact_i`` drives the factor
store write data.

Tops
~~~~

======================  ==================  =====  ====  ==================  =======================  =======  ==================================================
top                     cells of own logic  setup  hold  hold at macro pins  unconstrained endpoints  commit   make target
======================  ==================  =====  ====  ==================  =======================  =======  ==================================================
``pra_inline``          96,484              97.9   1.4   -2.3                22                       3f74e44  ``make synth UNIT=pra_inline``
``pra_lookaside``       80,111              181.3  1.4   -30.0               16                       3dcf6a7  ``make synth UNIT=pra_lookaside``
``pra_inline_reduced``  82,800              112.8  1.4   -2.3                13                       3f74e44  ``make synth UNIT=pra_inline CONFIG=reduced``
======================  ==================  =====  ====  ==================  =======================  =======  ==================================================

The worst setup path of ``pra_inline`` is the ``w_bank_o`` loop of
``pra_precode``, whose netlist it links. That of ``pra_lookaside`` and of the
reduced top is the APB path from ``apb_req_i`` to ``apb_rsp_o`` through the
register decode, with 666 ps outside each port. Register to register, the
reduced top is limited by the Newton step of the former's reciprocal square
root (457.6 ps). The thinnest hold on data pins is +1.4 ps, into
``pra_whiten`` in all three tops (``TIMING block ports``). The worst hold
at macro pins of the inline tops is -2.3 ps, from the write register of
``pra_rob`` into its bank macros, and hold into ``pra_precode`` is -1.6 ps.
These are among the macro pin failures that only the layout's hold repair
clears ("Hold at the macro pins"). The unconstrained endpoints are
fed by unit outputs that the netlists tie low. The timing took 153 s and
2.1 GB (``pra_inline``), 53 s and 1.0 GB (``pra_lookaside``) and 116 s and
1.7 GB (reduced) in OpenSTA.

Top totals
~~~~~~~~~~

A top's total adds its own run and the runs of all its black boxes, each once
per instance, down to the lanes. The table gives one instance of each part
and its instances in each top. ``full`` is ``pra_inline`` at 64 antennas and
four engines, ``reduced`` is ``pra_inline_reduced`` with the reduced runs of
the Gram, whitening and precoder units, and ``lookaside`` is
``pra_lookaside``.

=============================  =======  ========  ====  =======  =========
part                             cells      area  full  reduced  lookaside
=============================  =======  ========  ====  =======  =========
``pra_inline``                  96,484  18,790.2     1                    
``pra_inline_reduced``          82,800  14,822.9              1           
``pra_lookaside``               80,111  17,975.9                         1
``pra_engine``                 163,975  20,320.2     4        2          4
``pra_extend``                 278,321  36,750.8    16        8         16
``pra_asort``                    6,397   1,279.4   128       64        128
``pra_llr``                     40,983   4,976.8     4        2          4
``pra_llr_table``               66,508   8,415.0     4        2          4
``pra_llr_scale``               47,358   5,713.6     4        2          4
``pra_chol``                    83,010  11,163.4     1        1          1
``pra_chol_pivot``              65,780   7,770.1     1        1          1
``pra_chol_column``            239,830  29,707.3     1        1          1
``pra_chol_matrix``             73,422   8,835.6     1        1          1
``pra_chol_subst``             130,537  16,056.3     1        1          1
``pra_chol_subst_lane``         36,763   4,513.3     7        7          7
``pra_chol_rows``                   57      12.9     1        1          1
``pra_chol_rows_lane``          50,052   6,140.4     8        8          8
``pra_chol_scalars``            21,543   2,641.0     1        1          1
``pra_gram``                   104,907  18,286.5     1                   1
``pra_gram_reduced``           106,911  18,451.0              1           
``pra_gram_lane``                7,126     862.8    32       32         32
``pra_whiten``                  20,413  14,476.8     1                   1
``pra_whiten_reduced``          19,654  10,094.8              1           
``pra_ctx_store``               14,144   2,681.7     1                   1
``pra_ctx_store_reduced``       13,876   2,640.8              1           
``pra_whiten_mac``              36,204   4,761.4     1        1          1
``pra_whiten_lane``             17,343   2,073.0    32       32         32
``pra_precode``                  2,069  16,508.2     1                    
``pra_precode_reduced``          1,433  10,564.3              1           
``pra_precode_form``           112,866  16,636.7     1                    
``pra_precode_form_reduced``   108,134  14,855.9              1           
``pra_precode_form_lane``       24,870   2,985.2    32       16           
``pra_precode_apply``           49,937   7,674.8     1                    
``pra_precode_apply_reduced``   14,118   2,062.8              1           
``pra_precode_lane``             9,048   1,102.4    64       16           
=============================  =======  ========  ====  =======  =========

======================  ==========  ===========
top                          cells         area
======================  ==========  ===========
``pra_inline``          10,414,128  1,426,223.3
``pra_inline_reduced``   6,254,386    849,243.3
``pra_lookaside``        8,857,971  1,218,509.3
======================  ==========  ===========

Area by unit, in square micrometres and in percent of the top:

=============  ================  ================  ================
unit                       full           reduced         lookaside
=============  ================  ================  ================
top logic        18,790.2 (1.3)    14,822.9 (1.7)    18,004.3 (1.5)
engines        909,478.5 (63.8)  454,739.3 (53.5)  909,478.5 (74.6)
factorization  156,902.9 (11.0)  156,902.9 (18.5)  156,902.9 (12.9)
Gram             45,896.1 (3.2)    46,060.6 (5.4)    45,896.1 (3.8)
whitening        88,255.9 (6.2)    83,833.0 (9.9)    88,255.9 (7.2)
precoder       206,899.7 (14.5)   92,884.6 (10.9)              none
=============  ================  ================  ================

No timing is added up in these totals. The reduced top has half the engines,
but its factorization and engines are the same units as at full size, and the
Gram and whitening units shrink little, because the Gram column buffers need
a full macro depth at both sizes and the whitening lanes do not scale with
the antennas.
