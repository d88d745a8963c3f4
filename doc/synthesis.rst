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
slang frontend and ABC with the flow's speed script. OpenSTA times the netlist at both corners with
``syn/orfs/timing.tcl`` and writes
``build/synth/reports/asap7/<unit>_<config>/base/synth_timing.rpt``.
``make synth-timing UNIT=...`` repeats the timing of a finished run. Cells
and area come from ``synth_stat.txt`` in the same folder.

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
cycles as in the behavioral model. No simulation needs the macro models, so
none are written. A gate-level simulation will need models that hold the
read data in the same way, because the platform's Verilog models of the
fakeram macros drive X on an idle cycle.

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
   * - column buffers (two)
     - ``pra_gram``
     - 32 x 1024
     - ``fakeregfile_32x46``
     - 23
   * - channel buffer
     - ``pra_whiten``
     - 48 x 1024
     - ``fakeregfile_64x64``
     - 16
   * - sample buffer
     - ``pra_whiten``
     - 96 x 1024
     - ``fakeregfile_128x64``
     - 16
   * - A buffer
     - ``pra_whiten``
     - 48 x 1152
     - ``fakeregfile_64x64``
     - 18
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
run once per instance. Paths into and out of a black box are not timed in the
parent, and the submodule's own run times them against the port budgets.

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
   * - ``pra_inline``
     - ``pra_engine``, ``pra_chol``
     - ``num_engines``, 1
   * - ``pra_inline_reduced``
     - ``pra_engine``, ``pra_chol``, ``pra_gram``, ``pra_whiten``,
       ``pra_precode``
     - 2, 1, 1, 1, 1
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

Constraints
-----------

* One clock ``clk_i`` at 2220 ps.
* Input and output delays of 666 ps (30 percent of the cycle) at the slow
  corner on every port except ``clk_i``.
* Minimum input delay of 20 ps on every input but ``rst_ni``, and minimum
  output delay of 0 ps, at the fast corner.
* Minimum input delay of 32 ps on ``rst_ni``. The reset comes from a reset
  synchronizer flop on ``clk_i``, and 32 ps is the fast-corner clock-to-output
  delay of ``DFFHQNx1`` at its lightest load. With 20 ps the removal check of
  ``DFFASRHQNx1`` failed by 5.8 ps.
* No false paths or multicycle paths.
* Corners ``WC`` (slow, used by synthesis) and ``BC`` (fast).

The netlist has ideal clocks and no wires, so the slack below is an upper
bound. ``rst_ni`` is unbuffered at this stage and drives every flop of a unit,
so setup and hold are given for the ``clk_i`` path group (data pins), and the
reset pins (recovery and removal) are listed apart.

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
     - make target
   * - ``pra_asort``
     - 13,445
     - 2,123
     - 425.7
     - 762.8
     - 1.4
     - ``make synth UNIT=pra_asort``
   * - ``pra_extend``
     - 361,813
     - 47,228
     - 204.3
     - 204.3
     - 22.9
     - ``make synth UNIT=pra_extend``
   * - ``pra_psk``
     - 13,334
     - 1,677
     - 173.5
     - 668.3
     - 17.8
     - ``make synth UNIT=pra_psk``
   * - ``pra_gram``, without its lanes
     - 104,522
     - 17,789
     - -10.3
     - 55.6
     - -30.0
     - ``make synth UNIT=pra_gram``
   * - ``pra_gram_lane``, one lane
     - 7,126
     - 863
     - 194.6
     - no path
     - 43.2
     - ``make synth UNIT=pra_gram_lane``
   * - ``pra_chol_pivot``
     - 65,173
     - 7,707
     - -34.2
     - 535.7
     - 12.1
     - ``make synth UNIT=pra_chol_pivot``
   * - ``pra_chol_column``
     - 238,964
     - 29,669
     - -381.8
     - 269.6
     - 21.6
     - ``make synth UNIT=pra_chol_column``
   * - ``pra_chol``, without its six blocks
     - 82,946
     - 11,162
     - 580.4
     - 580.4
     - 24.9
     - ``make synth UNIT=pra_chol``
   * - ``pra_chol_matrix``
     - 73,015
     - 8,792
     - 62.4
     - 611.5
     - 10.0
     - ``make synth UNIT=pra_chol_matrix``
   * - ``pra_chol_subst``, without its lanes
     - 130,537
     - 16,056
     - -228.1
     - 370.0
     - 10.0
     - ``make synth UNIT=pra_chol_subst``
   * - ``pra_chol_subst_lane``, one lane
     - 36,763
     - 4,513
     - 143.7
     - 727.8
     - 32.8
     - ``make synth UNIT=pra_chol_subst_lane``
   * - ``pra_chol_rows_lane``, one lane
     - 50,052
     - 6,140
     - -4.4
     - 673.2
     - 12.1
     - ``make synth UNIT=pra_chol_rows_lane``
   * - ``pra_chol_rows``, without its lanes
     - 17
     - 2
     - 1,452.3
     - 2,081.3
     - 10.0
     - ``make synth UNIT=pra_chol_rows``
   * - ``pra_chol_scalars``
     - 21,543
     - 2,641
     - 290.8
     - 827.3
     - 10.0
     - ``make synth UNIT=pra_chol_scalars``
   * - ``pra_ctx_store``
     - 14,144
     - 2,682
     - 185.6
     - 1,009.2
     - -11.8
     - ``make synth UNIT=pra_ctx_store``
   * - ``pra_whiten``, without its context store and multipliers
     - 19,967
     - 14,405
     - -546.8
     - -546.8
     - -30.0
     - ``make synth UNIT=pra_whiten``
   * - ``pra_whiten_mac``, without its lanes
     - 38,239
     - 4,920
     - -215.8
     - 232.1
     - 10.0
     - ``make synth UNIT=pra_whiten_mac``
   * - ``pra_whiten_lane``, one lane
     - 17,343
     - 2,073
     - 429.9
     - 429.9
     - 35.7
     - ``make synth UNIT=pra_whiten_lane``
   * - ``pra_precode_lane``, one lane
     - 9,048
     - 1,102
     - 183.0
     - 793.8
     - 43.6
     - ``make synth UNIT=pra_precode_lane``
   * - ``pra_precode_apply``, without its lanes
     - 50,460
     - 7,677
     - 789.4
     - 1,711.7
     - 12.1
     - ``make synth UNIT=pra_precode_apply``
   * - ``pra_precode_form_lane``, one lane
     - 24,870
     - 2,985
     - 416.4
     - 416.4
     - 12.1
     - ``make synth UNIT=pra_precode_form_lane``
   * - ``pra_precode_form``, without its lanes
     - 113,094
     - 16,660
     - 260.3
     - 260.3
     - 30.1
     - ``make synth UNIT=pra_precode_form``
   * - ``pra_precode``, without its former and apply
     - 2,078
     - 16,525
     - 851.6
     - 1,016.4
     - -30.0
     - ``make synth UNIT=pra_precode``
   * - ``pra_precode`` with its former and apply, without their lanes
     - 170,204
     - 41,017
     - 282.3
     - 282.3
     - -30.0
     - ``make synth UNIT=pra_precode CONFIG=boundary
       SYNTH_BLACKBOXES_pra_precode="pra_precode_form_lane
       pra_precode_lane"``
   * - ``pra_llr``, without its table and scaling
     - 42,764
     - 5,130
     - 279.4
     - 279.4
     - 21.0
     - ``make synth UNIT=pra_llr``
   * - ``pra_llr_table``
     - 66,430
     - 8,224
     - 576.8
     - 756.5
     - 10.0
     - ``make synth UNIT=pra_llr_table``
   * - ``pra_llr_scale``
     - 47,349
     - 5,724
     - -253.3
     - 485.5
     - 10.0
     - ``make synth UNIT=pra_llr_scale``
   * - ``pra_ingress``
     - 22,800
     - 3,568
     - 193.1
     - 1,331.1
     - 15.7
     - ``make synth UNIT=pra_ingress``
   * - ``pra_rob``
     - 29,083
     - 7,811
     - 185.9
     - 527.6
     - -30.0
     - ``make synth UNIT=pra_rob``
   * - ``pra_engine``, without its black boxes
     - 163,593
     - 20,246
     - 1,007.7
     - 1,007.7
     - 36.2
     - ``make synth UNIT=pra_engine``
   * - ``pra_dma``
     - 33,309
     - 6,977
     - 699.0
     - 976.4
     - -30.0
     - ``make synth UNIT=pra_dma``
   * - ``pra_inline_reduced``, without engines, factorization, Gram,
       whitening and precoder
     - 78,199
     - 14,018
     - 408.8
     - 874.6
     - 22.9
     - ``make synth UNIT=pra_inline CONFIG=reduced``

Every run above passes the removal check at the reset pins at the fast
corner (6.2 ps for ``pra_asort``, ``pra_engine``, ``pra_dma``, ``pra_llr``,
``pra_precode_form`` and the reduced top, 15.1 ps for the others). The lane
blocks (``pra_chol_rows_lane``, ``pra_chol_subst_lane``, ``pra_precode_lane``,
``pra_precode_form_lane``, ``pra_gram_lane`` and ``pra_whiten_lane``) hold
only data registers and have no reset.
The factorization, LLR and whitening blocks above have the same RTL now as
in their runs. The ``pra_chol_pivot`` and ``pra_chol_scalars`` rows come
from earlier runs, and ``pra_pkg`` has changed since.

With each block counted once per instance, ``pra_chol`` comes to 1,269,952
cells and 156,746 square micrometres (the row lanes are 400,416 cells of
it and the substitution with its lanes 387,878), and ``pra_llr`` comes to
156,543 cells and 19,078 square micrometres.

The ``pra_whiten_mac`` and ``pra_whiten_lane`` rows come from the RTL of
commit 5e36f32. ``pra_whiten_lane`` has no reset. With
its 32 lanes ``pra_whiten_mac`` comes to 593,215 cells and 71,256 square
micrometres, and with its context store ``pra_whiten`` comes to 627,326
cells and 88,343 square micrometres.

The area of ``pra_asort`` splits into 1,650.1 of logic and 473.0 for its two
banks (4 ``fakeram_64x22`` each, 236.5 a bank). ``pra_rob`` holds 48
``fakeregfile_32x46`` (3,956 of its area). ``pra_extend`` and ``pra_asort``
are split by submodule under "Engine area" below. ``pra_psk`` is one PSK
unit run on its own, so the cost of a change inside it can be seen in a few
minutes. Its 173.5 ps of setup slack is at an input, and inside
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
715f13e and of commit 5e7dfae.

.. list-table::
   :header-rows: 1

   * - path
     - 715f13e
     - 5e7dfae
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
are the products of the table setup. In the run of commit 715f13e it is the
ring radius product (l times the table's sqrt(rho2_k), from
``table_qam_q`` to ``setup_product_q``), and in the run of commit 5e7dfae
it is l^2 (``setup_vid_q`` to ``setup_square_q``, 204.3 ps), with the ring
radius product at 218.6 ps. The ring radius product had -2.1 ps in the run
of commit 4144077, so these products are the PC block's tightest paths and
move by about 200 ps between runs. Registering ``table_l_q[setup_vid_q]``
and the table value before the products would settle them. The two RTL
changes behind the last two rows are listed under "RTL changes for timing".

Paths
-----

``pra_engine``:

* The worst path (1,007.7 ps) runs from ``u_ctrl.state_q`` of stage 0 to
  the registered output ``fallbacks_o``. Paths into and out of the black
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

``pra_inline_reduced`` (16 antennas, two engines):

* The netlist holds the register file, the ingress, the egress, the ROB with
  its 24 ``fakeregfile_32x46`` (1,978 of the area) and the glue of
  ``pra_core``. The run is of the RTL of commit 39f225e. It took 1 minute
  2 seconds to elaborate (955 MB peak) and 1 minute 19 seconds for the
  Yosys synthesis with ABC (642 MB peak).
* The worst setup path (408.8 ps) runs from the APB address in
  ``apb_req_i`` through the register read select to ``apb_rsp_o``, which is
  combinational. The worst register-to-register path (874.6 ps) runs from
  ``u_rob.release_ptr_q`` to ``u_rob.count_q``, the same pair as in the ROB
  run.
* The worst hold path (22.9 ps) runs from the APB write data to
  ``u_csr.dim_q``.
* Paths into and out of the black boxes are not timed. Between the units
  that stay in the netlist (the register file, ingress, egress and ROB) the
  paths are timed. OpenSTA finds 2,244
  unconstrained endpoints: 1,184 data pins of the ROB bank macros (written
  from the engines), the 1,026 bits of ``dl_req_o`` (driven by the
  precoder), 32 register file flops and 2 ROB flops. We counted them with
  ``check_setup -verbose -unconstrained_endpoints`` on the run's netlist,
  with the libraries and constraints of ``syn/orfs/timing.tcl``. The hold
  failure at the ROB macro pins of the ROB run therefore does not show here.

``pra_ingress``:

* The worst setup path (193.1 ps) runs from the input ``jobq_view_i`` through
  the job match to the output ``events_o``. The worst register-to-register
  path (1,331.1 ps) runs from the skid buffer entry ``main_q`` to
  ``u_framer.end_error_q``.
* ``s_axis_rsp_o`` (TREADY) starts at ``spare_valid_q`` and has no path from
  an input.

``pra_gram``, without its lanes:

* With its 32 lanes the unit comes to 332,554 cells and 45,400 square
  micrometres. The 46 ``fakeregfile_32x46`` of the two column buffers take
  3,790 of the area. The run took 5 minutes 5 seconds, 3 minutes
  51 seconds of them in ABC.
* Setup fails on input paths only (-475.6 ps in total). The worst
  (-10.3 ps) runs from the beat kind in ``beat_i`` through the write enable
  ``channel_fire`` into the ``wen_in`` pins of the column buffer macros. A
  single ``AND3x1`` drives all 46 pins and takes 1,503.4 ps, so the failure
  is the missing buffer tree of the unplaced netlist, as in ``pra_whiten``.
* The worst register-to-register path (55.6 ps) runs from ``mac_state_q``
  into ``read_q``. Its first net is driven by one ``INVx1`` with 50 loads
  and takes 1,502.1 ps, for the same reason.
* Hold fails by 30.0 ps where the antenna block of ``beat_i`` drives the
  write address of the column buffer macros (see below).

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

``pra_ctx_store``:

* The worst setup path (185.6 ps) runs from the input ``enable_i`` to the
  output ``load_ready_o``. The worst register-to-register path (1,009.2 ps)
  runs from the arbiter's ``start_q`` through the grant and the row address
  into the row macros.
* Hold fails by 11.8 ps where the input ``load_l_i`` drives the row macros,
  for the reason given under ``pra_rob``.

``pra_rob``:

* The worst setup path (185.9 ps) runs from the input ``wr_rec_i`` to
  ``latency_q``. The worst register-to-register path (527.6 ps) runs from
  ``release_ptr_q`` to ``count_q``.
* Hold fails by 30.0 ps at the write address of the bank macros, which are
  driven straight from ``wr_rec_i`` (see below).

``pra_asort``:

* The worst setup path (425.7 ps) runs from ``s1_vid`` through a buffer
  chain of its fanout to the output ``child_ready_o``.
* The worst register-to-register path (762.8 ps) runs from ``s1_vid`` to
  ``near_product_q``.
* The threshold compare of S1, which now forms (i + 1) * step itself, has
  788.5 ps into ``s2_le_q``. The segment base is now a product of the
  segment and its size, and the write address into ``s3_addr_q`` has
  885.9 ps and the read address from the input ``rd_seg_i`` into the bank
  macros 783.4 ps. We timed these with OpenSTA on the run's netlist
  (``report_checks -to [get_pins s2_le_q*/D]``, ``-to [get_pins
  s3_addr_q*/D]`` and ``-from [get_ports rd_seg_i*]``).
* The worst hold path (1.4 ps) ends at a data pin of a bank macro.

``pra_extend``:

* The worst setup path is also the worst register-to-register path
  (204.3 ps). It runs from ``u_pc.setup_vid_q`` through the selection of l
  and the product l^2 to ``u_pc.setup_square_q`` (see "PC block").
* ``surv_ready_o`` has 942.5 ps, and no input or output path fails.
* The worst hold path (22.9 ps) runs from the input ``vec_i`` to
  ``u_pc.setup_vid_q``.

``pra_chol_scalars``:

* The worst setup path (290.8 ps) runs from the input ``square_i`` to
  ``gain_part_q``. The worst register-to-register path (827.3 ps) runs from
  ``alpha_rx_q`` to ``product_part_q``, so the scalar steps fit the cycle.

``pra_chol_pivot``:

* The only failing path (-34.2 ps) runs from the input ``diag_i`` to
  ``key_q``, which weighs the diagonal by 1/c^2 with shifts and adds after
  the 666 ps input budget. Inside ``pra_chol`` the diagonal comes straight
  from the ``x_q`` flops of ``pra_chol_matrix``, so the path has about 600 ps
  to spare there.
* Every register-to-register path has at least 535.7 ps, the V-BLAST pivot
  choice (key comparison, selection and the multiplexers into the Newton
  steps) among them. The worst is inside the Newton steps, from
  ``newton_square_q`` to ``u_newton.b0_q``.
* We tried two changes to the key and took both back, because each made the
  block's own run worse. Summing the terms of the key in two levels of adds
  gave -177.2 ps on the same input path (65,303 cells). ABC does not see
  the input delay and built the adds as a ripple of ``MAJx2`` cells. Note
  that ABC gets no clock period either. The flow reads it from a ``set
  clk_period`` line or a numeric ``-period``, the constraints have neither,
  and ``clock_period.txt`` in the results folder is empty.
  Registering the diagonal ahead of the weighing moved the adds behind a
  flop but put them in front of the comparison, and the path from
  ``diag_q`` to the combinational output ``pivot_o`` then failed by
  370.7 ps against the output budget (75,302 cells, 154.8 ps register to
  register). The row above is the earlier run of the unchanged RTL.

``pra_chol``, without its six blocks:

* The worst setup path (580.4 ps) is register to register, from ``pivot_q``
  into ``mdep_q``, the copy of M by depth. The run took 3 minutes 11
  seconds, against 823,801 generic gates and no result while the row lanes
  were still part of it.

``pra_chol_column``:

* Setup fails on input paths only (-228,540.6 ps in total). The worst
  (-381.8 ps) runs from the step token ``subst_i`` through the operand
  select of the scale lanes into their partial products
  (``u_scale.part_q``). Inside ``pra_chol`` the tokens come from the
  ``tok_q`` flops, so the 666 ps input budget is pessimistic here, but no
  run times the path whole.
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
  ``pra_chol_column``), some of them through the step token logic. The
  666 ps input budget is therefore pessimistic here, but no run times these
  paths whole.
* The worst register-to-register path (370.0 ps) runs from ``term_q``
  through the read of the L' rows into ``l_sum_q``.

``pra_chol_subst_lane``:

* The worst setup path (143.7 ps) runs from the input ``m_i`` through a
  partial product into ``part_q``. Inside ``pra_chol_subst`` the input comes
  from the ``m_q`` flops.
* The worst register-to-register path (727.8 ps) runs from ``acc_q`` through
  the rounding and saturation into ``v_o``.
* The lane has no reset, so no recovery or removal check applies.

``pra_chol_rows_lane``:

* The only failing path (-4.4 ps) runs from ``product_q`` through the
  subtraction, the shift and the saturation to the combinational output
  ``x_o``, against the 666 ps output budget. Inside ``pra_chol`` the output
  goes through the write multiplexers of ``pra_chol_matrix`` into ``x_q``,
  and no run times that path whole.
* The worst register-to-register path (673.2 ps) runs from ``rr_q`` through
  the five-term sum into ``product_q``.
* Combining the three products into one subtrahend per part in the product
  stage took a subtraction off the output path but gave -24.2 ps in the
  block's own run (52,936 cells), so the change was taken back.

``pra_whiten``, without its context store and multipliers:

* Setup fails register to register by up to 546.8 ps, with -829,142.5 ps
  in total. The worst path runs from ``whiten_bank_q`` through the read
  address ``a_raddr``, which drives the address pins of the 18 A buffer
  macros, into the output buffer ``out_q``. Two of its nets are driven by
  single ``INVx1`` and ``INVx2`` cells with 35 and 37 loads and take
  1,116.6 ps and 564.1 ps, so most of the failure is the missing buffer
  tree of the unplaced netlist. The flow's ``repair_design`` after
  floorplanning would buffer these nets, but no run has done it.
* Hold fails by 30.0 ps where the input ``beat_i`` drives the write data of
  the channel buffer macros (see below).
* The run took 25 seconds. The macros (16 ``fakeregfile_128x64`` for the
  samples, 34 ``fakeregfile_64x64`` for the channel and A buffers) take
  about 12,200 of the area.

``pra_whiten_mac``, without its lanes:

* Setup fails on output paths only (-9,367.2 ps in total). The worst
  (-215.8 ps) runs from ``sum_exp_q`` through the rounding of z to the
  output ``z_o``, which is combinational. Inside ``pra_whiten`` the value is
  written straight into the output buffer ``out_q``, so the 666 ps output
  budget is pessimistic there, but no run times the path whole.
* The worst register-to-register path (232.1 ps) runs from ``pair_q`` into
  ``quad_q``, the four-input sum of the z adder tree.
* The first level of the tree, from the product flops of two lanes into
  ``pair_q``, is timed by neither run, because its start points are black
  box pins here and lane outputs in the lane run. It adds four terms of the
  same width as the level timed above.
* The worst hold path (10.0 ps) runs from the input ``op_valid_i`` to
  ``opnd_valid_q``. The run took 2 minutes 8 seconds in Yosys and ABC.

``pra_whiten_lane``:

* The worst setup path is also the worst register-to-register path
  (429.9 ps). It runs from the product ``prod_ir_o`` through the term sum
  into the A accumulator ``acc_im_q``.
* The products have 441.7 ps into ``prod_rr_o`` and the rounding of A has
  445.4 ps into ``a_o``. We timed these with OpenSTA on the run's netlist
  (``report_checks -to`` the ``prod_*`` and ``a_o*`` flops).
* The worst hold path (35.7 ps) runs from the input ``acc_exp_i`` to the
  lane's copy of the exponent. The run took 1 minute 25 seconds.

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
  the earlier run of commit 6cc43e3, which had no ABC delay target. It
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
  the earlier run of commit 6cc43e3, which had no ABC delay target. It took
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

* The worst setup path (279.4 ps) is register to register, from the survivor
  read ``r_path_q`` through the bit labels and the bias product of the first
  leaf stage into ``b1_product_q``. The run took 2 minutes 33 seconds.

``pra_llr_scale``:

* Setup fails on input paths only. The worst (-253.3 ps) runs from the
  input ``scale_i``, chosen by ``diff_set_i``, through the low partial
  product of the noise scaling into ``m1_low_q``. Inside ``pra_llr`` both
  inputs come from flops (``set_scale_q`` and the registered outputs of
  ``pra_llr_table``), so the 666 ps input budget is pessimistic there, but
  no run times the path whole.
* The worst register-to-register path (485.5 ps) runs from ``m2_set_q``
  into the rounded value ``m3_rounded_q``.

``pra_llr_table``:

* The worst setup path (576.8 ps) runs from the input ``radius_i`` to
  ``t_clamp_q``. The worst register-to-register path (756.5 ps) runs from
  ``d_valid_q`` through the depth select of the table read into the first
  level of the fill tree (``m1_entry_q``).
* The metric table is 4,864 flops (2 x 64 entries of 38 bits) and no memory
  cell. The run took 5 minutes 40 seconds in Yosys and ABC.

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
* ``syn/orfs/config.mk`` sets neither variable, so the defaults (repair on,
  margin 0) apply.

Note that the clock tree also moves these figures, because the clock pins of
the macros and of the flops get different insertion delays. The cost is a few
buffers on each failing bit, which matters on the 1,024-bit write data of the
channel and sample buffers if those fail. We have read the flow scripts but
not run CTS on any unit, so the repair has not been seen in a run.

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
  commit 3f99011, and only a comment of ``pra_gram_lane`` has changed
  since.
* ``pra_pc`` keeps the table ready bit of the survivor in S0 in a flop of its
  own (``s0_ready_q``). It was selected by ``vid_q[0]``, which also selects
  the S1 tables, and the synthesized buffer chain of that net put about
  1.6 ns in front of ``surv_ready_o`` (-343.6 ps at the output). The bit
  follows the table ready flags each cycle, so no survivor waits longer,
  and an assertion checks it against the flags.
* ``pra_pc`` forms 3 l, 5 l and 7 l in the first round of the table setup
  instead of forming the bounds 2 l to 14 l from the input ``vec_i``. The
  adders sat behind the 666 ps input delay (-90.1 ps at ``table_near_q``).
  The setup takes 9 cycles and the survivors of a context wait for it, so
  the values are ready in time.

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
     - now
   * - PC block and dealer (``pra_pc`` without its CORDIC)
     - 1
     - 12,603.7
     - 12,508.1
     - 12,381.0
   * - CORDIC (``pra_cordic``)
     - 1
     - 1,701.7
     - 1,701.7
     - 1,701.7
   * - PS blocks (survivor slots, merger, attempt reports)
     - 8
     - 24,010.2
     - 5,984.2
     - 6,027.8
   * - PSK units (ring setup and tables, descriptor queue, walk and
       multiples, result queue)
     - 16
     - 29,119.9
     - 27,153.7
     - 26,947.8
   * - attempt report sums (``pra_extend``)
     - 1
     - 169.4
     - 169.4
     - 169.4
   * - total
     -
     - 67,605.0
     - 47,517.1
     - 47,227.7
   * - cells
     -
     - 520,344
     - 360,859
     - 361,813

The columns are the RTL before the area work (commit 4144077), the RTL with
the merged area work (commit 715f13e) and the RTL with the cuts below
(commit 5e7dfae). A run of commit 21dfcaf, whose logic is the same as that
of 5e7dfae, gave 47,027.4 (PSK units 26,765.5, PS blocks 5,991.8, PC block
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

We then made these cuts. Each keeps the child order and every value, and
``make unit-pra_extend`` runs the same 96,726 cycles as before.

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

``pra_asort`` (``make synth UNIT=pra_asort``):

.. list-table::
   :header-rows: 1

   * - part
     - instances
     - before
     - now
   * - sorter logic
     - 1
     - 2,478.5
     - 1,650.1
   * - bank (4 ``fakeram_64x22``)
     - 2
     - 236.5
     - 236.5
   * - total
     -
     - 2,951.4
     - 2,123.1
   * - cells
     -
     - 19,527
     - 13,445

The columns are commit 715f13e and commit 70681f1. We made two cuts, and
each leaves the sorter's outputs the same in every cycle:

* A bank kept 16 thresholds of 28 bits, formed by 16 products whenever its
  owner changed. It now keeps the owner's step, radius and segment count,
  taken in the same cycle, and S1 forms (i + 1) * step where it compares.
  This removes 896 flops and 16 of the 32 products. The sorter came to
  2,199.7 (1,726.8 of logic) with this cut alone (commit d1c7d53).
* A bank kept the first entry of each of its 16 segments. The base is now
  the segment times the segment size, formed at the write and read
  addresses, which removes 192 flops.

The sequential area fell from 691.3 to 395.3.

Engine total
~~~~~~~~~~~~

=======================================  =========  ===========
part                                     instances  area
=======================================  =========  ===========
engine logic (``pra_engine`` row)        1          20,245.6
``pra_extend``                           4          188,910.8
``pra_asort``                            32         67,939.2
``pra_llr``                              1          no result
total without ``pra_llr``                           277,095.6
=======================================  =========  ===========

The aim was to halve both units. ``pra_extend`` is at 69.9 percent of its
area before the area work, and ``pra_asort`` at 71.9 percent (66.6 percent
for its logic), so neither aim is met. We see these further candidates and
have not tried them:

* The PSK units read the survivor slots with five 3-to-1 selects of about
  250 bits in all (by ``seq_slot_q``, the setup stages and the descriptor's
  slot). A unit could copy the few fields it needs at survivor start.
* The PC block carries q, pc2 and the nearest symbol from S6 to S17 (86
  bits a stage). Forming them at S16 and S17 from Pc would carry 48 bits.
* The nearest-point radius of a sorter uses a 24 x 17 product that is
  needed at most once per attempt. A serial product would change the
  four-cycle wait of the nearest-point child in the sort note.

Not run
-------

Place and route was not started. The machine was shared with other builds
during these runs (load average 22 to 26 on 8 cores), so the flat runs below
took far longer than on an idle machine.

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
  Gram, whitening and precoder units also left as black boxes
  (``SYNTH_BLACKBOXES_pra_inline_reduced``) it has a result. It has no total,
  because none of its black boxes has been run at the reduced configuration,
  and the paths into and out of them are timed by no run.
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
