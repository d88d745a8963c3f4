Synthesis and timing
====================

We synthesize the large units one by one with the stock OpenROAD flow
scripts on ASAP7 and time the netlist before placement. Every unit uses the
same flow configuration (``syn/orfs/config.mk``) and the same constraints
(``syn/orfs/constraints.sdc``). A unit is synthesized with its default
parameters, which are the full configuration. A reduced configuration goes
through a thin wrapper in ``syn/wrappers/`` that fixes ``Cfg``, for example
``pra_inline_reduced``.

Running
-------

``make synth UNIT=pra_extend`` runs one unit, and ``make synth`` runs the
list in ``SYNTH_UNITS`` one unit after another. ``CONFIG=reduced`` selects the
wrapper ``<unit>_reduced``. The flow is found through ``FLOW_HOME``
(default ``/opt/orfs/flow``) and uses at most ``SYNTH_CORES`` (4) cores.

Each run starts by copying ``rtl/`` and the wrappers into
``build/synth/src/<unit>_<config>/``, because the sources can change while
the flow runs. The timestamps of the copied files are listed in
``build/synth/src/<unit>_<config>.stamp``. The flow then runs Yosys with the
slang frontend, ABC with the flow's speed script, and the flow's
post-synthesis timing report. Results go to ``build/synth/`` in the flow's
usual ``results``, ``reports`` and ``logs`` folders.

The main settings are:

* one clock ``clk_i`` at 2220 ps,
* input and output delays of 666 ps (30 percent of the cycle) at the slow
  corner, and a minimum input delay of 20 ps and minimum output delay of 0 ps
  at the fast corner, on every port except ``clk_i``,
* no false paths or multicycle paths,
* corners ``WC`` (slow, used by synthesis) and ``BC`` (fast),
* the ASAP7 fakeram LEF and Liberty files, referenced where the platform
  keeps them.

Memories
--------

``pra_ram_1p`` and ``pra_ram_1r1w`` are behavioral, so Yosys infers a memory
from them and no array reaches a fakeram macro. The flow refuses any
inferred memory larger than ``SYNTH_MEMORY_MAX_BITS`` (4096 bits). By
default we set ``SYNTH_MOCK_RAMS = 1``, which cuts such a memory to one row
and lists it in ``reports/asap7/<unit>_<config>/base/synth_mocked_memories.txt``.
The logic around the memory is then timed, but the memory itself is missing
from the area and its read path is a single flop row. The sorter banks must
become macros before the area and the bank read timing mean anything.

The flow's mocking fails inside Yosys (``mem.cc`` assertion in
``memory_map``) on a two-entry array, so ``pra_llr`` is run with
``SYNTH_MOCK_RAMS=0 SYNTH_MEMORY_MAX_BITS=4864``. Its only array above 4096
bits is the metric table ``u_table.cell_q`` (2 x 2432 bits), which is flops
in any case.

Timing before placement
-----------------------

The netlist has ideal clocks and no wires, so the slack below is an upper
bound. ``rst_ni`` is unbuffered at this stage and drives more than a
thousand flops, so we give the slack of the ``clk_i`` path group (data pins)
and list the asynchronous group (recovery and removal at the reset pins)
apart.

Results
-------

Setup slack is at the slow corner and hold slack at the fast corner, both in
ps for the ``clk_i`` path group. Cells and area are from the Yosys report
(area in square micrometres, without mocked memories).

.. list-table::
   :header-rows: 1

   * - unit
     - configuration
     - cells
     - area
     - setup slack
     - hold slack
     - make target
   * - ``pra_extend``
     - full
     - 349,228
     - 47,375
     - -163.5
     - 29.9
     - ``make synth UNIT=pra_extend``
   * - ``pra_asort``
     - full
     - 19,748
     - 2,537
     - 602.0
     - 22.9
     - ``make synth UNIT=pra_asort``
   * - ``pra_dma``
     - full
     - 36,730
     - 5,362
     - 715.4
     - 12.5
     - ``make synth UNIT=pra_dma SYNTH_CORES=2``

``pra_dma`` is read through ``rtl/pra_lookaside.f``. Its hold figure is the
worst minimum-delay check of the ``clk_i`` group that the flow reports over
both corners, and that check lies at the slow corner.

Paths
-----

``pra_extend``:

* The worst setup path (-163.5 ps) starts at the input ``rst_ni`` and ends at
  ``u_pc.u_cordic.y_q[1][59]``. ``rst_ni`` enters the data logic through
  ``token_room_o`` of ``pra_ps``, which gates the token room with the
  reset.
  From there the path runs through the dealer and the ``advance`` enable of
  the PC pipeline and a ripple chain of ``MAJx2`` carry cells, about 40 cells
  after the 666 ps input delay. Every failing endpoint (4.3 ns total negative
  slack) is a ``u_pc.u_cordic`` register reached this way.
* The worst register-to-register path has 64.1 ps of slack and ends at
  ``u_pc.setup_product_q``.
* The two-cycle PSK walk closes at the slow corner. Its loop runs from
  ``term_re_q`` and ``term_im_q`` through the carry-save compare, the pass
  decision, ``ring_done`` and ``load_ring`` to the enable of ``walk_ring_q``,
  with 78.9 ps of slack. The other loop registers have 72 ps
  (``desc_count_q``), 91 ps (``minus_on_q``, ``plus_on_q``) and 140 ps
  (``walk_q``).
* The worst input path other than ``rst_ni`` has 16.7 ps of slack, from
  ``vec_i`` to ``u_pc.table_near_q``.
* ``surv_ready_o`` is combinational from ``u_pc.vid_q[0]`` and has 22.9 ps of
  slack. Most of its 1531 ps is a chain of 26 buffers that ABC puts on the
  high-fanout ``vid_q[0]`` net.

``pra_asort``:

* The worst setup path ends at the output ``child_ready_o`` (602.0 ps), and
  the worst register-to-register path has 714.6 ps, ending at
  ``near_product_q``.
* Both sorter banks (64 x 88 bits each) are mocked.

``pra_dma``:

* The worst setup path (715.4 ps) runs from the B response at
  ``axi_rsp_i`` through the write unit's event logic to ``events_o``,
  which is combinational. Its clock minimum period is 1504.6 ps.
* The read buffer (128 x 512 bits) is mocked.
* The removal check at the reset pins fails by 22.8 ps, for the same reason
  as in the units above.

In ``pra_extend`` and ``pra_asort`` the removal check at the reset pins fails by 5.8 ps at the fast
corner, because the 20 ps minimum input delay on ``rst_ni`` is shorter than
the removal time of ``DFFASRHQNx1``.

Not run
-------

The ``pra_extend`` figures above are from the PC block of 22 stages. The
block now has 19 stages (the CORDIC takes iterations 0 and 1 in one stage,
mag leaves the gain product in the same stage, and the square root forms
two bits in its first stage). ``pra_extend`` has not been synthesized since.
``make synth UNIT=pra_pc`` ran the PC block alone.

================  ============  ==========  =================
unit              cells         area        worst setup slack
================  ============  ==========  =================
``pra_pc``        95,060        12,403      -176.8
================  ============  ==========  =================

The worst setup path starts at the input ``token_room_i[1]`` after its 666
ps input delay, runs through the dealer and the ``advance`` enable and then
down a ``MAJx2`` carry chain into ``u_cordic.x_q[3]``. It is the same
input-to-register path through ``advance`` as the worst path of
``pra_extend`` above. The report gives only the worst path of each group, so
the register-to-register slack of S5, S16 and S17 is still not known.

Place and route was not started. ``pra_llr`` passed the memory check and
the Yosys passes, but ABC had not finished mapping its 272,000 generic gates
after 20 minutes, so it has no result yet. ``pra_chol``, ``pra_gram`` and
``pra_whiten`` have not been synthesized. A unit takes 10 to 40 minutes on
the shared machine, and ``pra_chol`` was stopped in the Yosys coarse passes
to give ``pra_llr`` the time.

``pra_engine`` and ``pra_inline`` (full, and reduced through
``pra_inline_reduced``) cannot run with the current memories. Both contain
``pra_asort`` and ``pra_llr``. With mocking, Yosys fails on the metric table
of ``pra_llr``, and without it the flow refuses the 5,632-bit sorter banks.
They can run once the banks map to fakeram macros or the metric table is no
longer inferred as a memory. Their size is also a limit, since
``pra_extend`` alone is about 350,000 cells and took 37 minutes to
synthesize, and an engine holds four of them.

``pra_precode`` has no result. Its first run with the default mocking
(``make synth UNIT=pra_precode SYNTH_CORES=2``) stopped on the same
``mem.cc`` assertion in ``memory_map``. A run of ``pra_precode_apply``
alone showed the cause: the unpacked output queue (4 x 2050 bits) was
inferred as a memory and mocked. The queue is now a packed array. The next
run of the whole unit was refused by the memory check, because the factor
store word (M and the exponent, 4102 bits) stays above 4096 bits after
mocking, and the exponent now sits in flops beside the store. A run without
mocking, with every store as flops, was killed by the operating system after
16 minutes at 6.3 GB. The runs of the corrected RTL, of ``pra_precode`` and
of ``pra_precode_apply``, were still in ABC when we stopped, so there are no
cell, area or slack figures. With mocking, the channel, symbol, B, weight
and factor stores and the 256-entry seed table of the reciprocal square
root are cut to one row, so even a finished run would time only the logic
around them.
