Top-level verification
======================

We verify the inline build end to end with ``build/pra_sim``, a C++ Verilator
harness around ``pra_inline``. It plays firmware on the APB4 port, a source
on ``s_axis_rx`` and a sink on ``m_axis_llr``, and it compares every LLR
bit-exactly with the group-pipeline and detection models in RE order. The
models and the harness are written from the interface, register and algorithm
notes, never from the RTL. Unit testbenches cover the units on their own and
are not described here.

Harness
-------

A run draws its groups first. Each group gets one i.i.d. channel with entries
CN(0, 1/N_r), unit-energy symbols with the Gray mapping, and noise of variance
N0 = 10^(-Es/N0 / 10). H and y are quantized to s0.15 with one scale, which is
0.5 at four layers and 64 antennas and shrinks with the square root of
layers over antennas. The job gets N0 in that scale squared. Stream lanes at
or above ``n_rx`` carry random values, which the block must ignore. The
models then give the context, the whitened vectors and the expected LLR
record of every RE that the framer keeps.

Every cycle the harness sets its inputs, lets the model settle, samples the
outputs and takes the rising edge.

* The APB master runs setup and access phases one transfer at a time. A job
  is pushed by writing the staging registers that changed since the last
  push and reading ``JOB_PUSH``. The read must return ``ACCEPTED`` and the
  sequence number that the harness predicts, without PSLVERR. At most 7 jobs
  are outstanding.
* The source sends a group only after its job has been accepted, and it
  inserts random idle cycles between beats when ``--gap`` is given.
* The sink drops TREADY in a random share of cycles (``--backpressure``). It
  cuts the stream into records by the expected bit count, checks TKEEP and
  TLAST on every beat, and checks that a beat held under backpressure does
  not change.
* ``m_axis_dl`` must stay idle.

The model starts with every flop and memory at a random value
(``+verilator+rand+reset+2``) and with assertions on. An assertion failure,
an LLR mismatch, a protocol error, an APB error, a missing record, 20,000
cycles without progress or the overall cycle limit each fail the run with exit
code 1.

Reset
~~~~~

Every run starts with a reset of 4 cycles. The harness checks that TREADY,
PREADY and the LLR TVALID are low in every reset cycle and in the first cycle
after it. It drives the setup phase of an ``ID`` read in the last reset cycle,
so the access phase falls in the first cycle after reset. That access must be
extended by one cycle and then return 0x5052_0100. A read of ``BUILD`` must
then return 0x0040_8440.

With ``--reset-mid`` the run resets the block halfway through the last group
of a first batch, while earlier groups are still in the engines and the ROB.
Records of the first batch that arrived before the reset are checked, and the
rest are dropped. A second batch of fresh jobs then runs with sequence
numbers from 0 and is checked in full, including every counter.

End-of-run checks
~~~~~~~~~~~~~~~~~

After the last record the harness reads the registers below and compares
them with values it derives from the stimulus and the models.

=====================  ========================================================
register               expected
=====================  ========================================================
``CNT_VECTORS``        records of the batch
``CNT_FRAMING``        framing errors of the injected cases, see below
``FRAMING_SEQ``        sequence number of the last framing case
``CNT_RANK_DEF``       groups the model flags as rank deficient
``CNT_RETRY``          retries in the model
``CNT_FALLBACK``       fallbacks in the model
``CNT_DROPPED``        dropped paths in the model
``CNT_REFUSED``        0
``CNT_BUS_ERROR``      0
``QUEUE.LEVEL``        0
``STATUS``             exactly the bits of the events above
``irq_o``              high exactly when ``STATUS`` is nonzero, every bit enabled
=====================  ========================================================

The framing errors of each case follow the framing table of the interface
note:

=====================================  =======  ================================
case                                   errors   LLRs expected
=====================================  =======  ================================
missing TLAST on the last beat         1        every RE
TLAST in the channel part, rest sent   2        none
TLAST in the sample part, rest sent    2        the complete REs, TLAST on the
                                                last of them
sequence gap (group never sent)        1        none for the skipped job
stale group resent                     1 + 1    none for the cut group nor the
                                                resend
slow group                             1        5 REs, TLAST on RE 4
=====================================  =======  ================================

Figures
~~~~~~~

Each run prints the LLR mismatch count (the first mismatches as cases with
group, RE, bit, expected and seen value), the hard-decision BER of the
received LLRs next to the model's best-leaf BER, and the throughput. The
window runs from the first input beat to the cycle in which the last vector
of the batch is completed, as counted by ``engine_vectors``. For each engine
we print the window divided by its vectors (its average cycles per vector),
the longest interval between two of its completions and the share of the
window in which its input queue was full (``vec_ready_o`` of ``pra_engine``
low). The count of cycles in which the source had a beat refused shows
whether the ingress waited. The average over
the engines is compared with the target of 45 cycles per vector per engine
and printed as PASS or MISS. A miss fails the run only with
``--require-throughput``. The window includes the pipeline fill of one group,
under 1 percent of a 4,096-vector run.

The harness also prints the ROB high-water mark (``ROB_HWM``), the largest
dispatch-to-write latency (``rob_max_latency``) and, per stage, the survivors
and examined points per vector from the model and from the RTL
(``engine_survivors``, ``engine_examined``) and the bank-cycles per vector
(``engine_occupancy``) against the 90-cycle budget of a bank pair. Stage s
holds depth d of an n-layer vector with s = (d + 4 - n) mod 4 for n up to 4
and s = (d + 8 - n) mod 4 above.

With ``--dump FILE`` the harness also records the context rows, group
scalars and whitened vectors that each engine receives and writes them as
JSON lines. ``dv/py/test_top_factor.py`` checks them against NumPy.

Options
-------

==============================  ==================================================
option                          meaning
==============================  ==================================================
``--variant inline``            the only build so far, ``lookaside`` and ``--dl``
                                exit with code 2
``--rx``, ``--layers``          antennas and layers (64 and 4)
``--qam``                       QAM order per layer, for example ``64,64,64,64``.
                                Sets separated by ``/`` are used by turns, one per
                                group
``--k``, ``--segments``         K and l (32 and 16)
``--alpha``                     radius constant (0.25)
``--esn0``                      Es/N0 in dB (20)
``--vectors``, ``--group``      REs in all and per group (64 and 16)
``--seed``                      stimulus and random initial state
``--mmse``, ``--fill``          loading, ``clamped`` or ``worst`` fill
``--backpressure P``            TREADY of ``m_axis_llr`` low in P percent of
                                cycles
``--gap N``                     0 to N idle cycles before each input beat
``--drop-tlast``                missing TLAST
``--spurious-tlast``            early TLAST in the ``channel`` or ``sample`` part
``--seq-gap``                   a pushed job whose group is never sent
``--stale-group``               a cut group resent with its old number
``--reset-mid``                 reset in mid-traffic, then a fresh batch
``--rank-deficient``            every third group has two equal columns
``--all-fail``                  alpha of 1/256, so whole depths fail the radius
``--agree``                     35 dB and K = 2 unless given
``--noise-free``                no noise, and any bit error fails the run
``--slow-group``                the first five groups are slow groups
``--require-throughput``        a throughput miss fails the run
``--dump FILE``                 context dump for the NumPy check
==============================  ==================================================

The framing cases are placed on every third group from the second on, and
the last two groups of a run are always good.

Test plan
---------

The tests below run in ``make test`` as ``build/pra_sim --variant inline
--seed $(SEED)`` followed by the line in ``dv/top/tests/<name>.args``, and
pass when ``pra_sim`` exits with 0. Unless a line says otherwise they use 64
antennas, four 64-QAM layers, K = 32, 16 segments, alpha = 0.25 and 20 dB.

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - Test
     - Stimulus
     - Shows
   * - ``random_backpressure``
     - 96 vectors, 30 percent output backpressure, input gaps of 0 to 2
     - random traffic under backpressure, TKEEP, TLAST, held beats
   * - ``back_to_back``
     - 128 vectors in groups of 16 at full input rate
     - a new group arriving while vectors of the previous one are in
       flight, context slots in use by several groups (DR-01)
   * - ``framing_missing_tlast``
     - groups of 8, missing TLAST on two groups, 10 percent backpressure
     - DR-12, the complete group still runs
   * - ``framing_tlast_channel``
     - early TLAST in the channel part, rest of the group sent
     - DR-12, group dropped whole, later groups decode
   * - ``framing_tlast_sample``
     - early TLAST in the sample part, rest of the group sent
     - DR-12, complete REs kept with TLAST on the last
   * - ``framing_seq_gap``
     - a pushed job whose group is never sent
     - DR-12, skipped job popped and counted
   * - ``stale_group``
     - a group cut in its channel part and resent with its old number once
       three later jobs are queued
     - DR-20, only the resent group is lost
   * - ``reset_mid``
     - reset halfway through a group with earlier groups in the engines,
       backpressure 20 percent, then 96 fresh vectors
     - reset under traffic, first-cycle access after reset, counters and
       sequence numbers restart
   * - ``all_fail_clamped``
     - alpha = 1/256, clamped fill
     - every child of a depth fails, retries and fallbacks at every depth
       including the last (DR-03, DR-15, DR-18)
   * - ``all_fail_worst``
     - alpha = 1/256, worst-metric fill
     - the same in the paper's fill mode (DR-03)
   * - ``agree``
     - 35 dB, K = 2, worst-metric fill
     - all survivors agree on most bits, so the fill rule sets the LLRs
   * - ``rank_deficient``
     - every third group with two equal columns
     - DR-16, flag and counter read back, LLRs still produced
   * - ``rank_deficient_mmse``
     - the same with MMSE loading
     - DR-16 under loading
   * - ``mixed_qpsk_256``
     - QPSK and 256-QAM layers in one vector at 24 dB
     - DR-02 and DR-21, mixed constellation scales
   * - ``noise_free_orders``
     - no noise, groups of 4 taking all-QPSK, all-16, all-64, all-256 and
       QPSK mixed with 256-QAM by turns
     - DR-02, zero bit errors at every order
   * - ``mmse``
     - MMSE loading
     - DR-05, bias removal before the metric table
   * - ``eight_layers``
     - eight 64-QAM layers, 64 vectors at full rate
     - recirculation and the admission limit that keeps the stage loop free
       of deadlock
   * - ``group_size_1``
     - groups of one RE
     - DR-08, rate at group size 1
   * - ``group_size_4``
     - groups of four REs
     - DR-08, rate at group size 4
   * - ``slow_group``
     - five groups that pause 600 cycles after 5 REs and end with a TLAST
       inside RE 5, then three good groups
     - DR-17, no context slot leaks and later groups still run
   * - ``throughput_short``
     - 512 vectors at the throughput operating point
     - rate at group size 16 (DR-08), survivors, examinations and occupancy
       per stage (DR-06, DR-07)

``dv/py/test_top_factor.py`` runs ``pra_sim`` three times with ``--dump``
(mixed orders at 64 antennas, eight layers with loading at 32 antennas, and
rank-deficient groups at 16 antennas). For every group the engines received
it checks the block exponent, radius, step, MMSE bias and LLR scale, the
V-BLAST order, L against NumPy's Cholesky within a relative Frobenius error
of 2^-10, and A through z = A y_s within the same bound. Groups with equal
columns must carry the rank-deficient flag.

The throughput measurement of the requirements is ``make throughput``. It
runs 4,096 vectors at 20 dB with seed 11 and is kept out of ``make test`` for
its run time.

Below the top level
-------------------

Each unit test runs as ``make unit-<name>`` and is listed by the folders of
``dv/unit``. The sorter and extension testbenches compare every child and
every fetched path with the detection model. The engine testbench
(``unit-pra_engine``) drives one ``pra_engine`` with contexts and whitened
vectors from the group model, answers its context reads with random grant
delays, and compares every LLR record and counter bit-exactly with the
detection model. Its phases cover every QAM order noise-free, QPSK mixed with
256-QAM (DR-02), loading (DR-05), children that fail twice with a fallback at
the first and at the last depth in both fill modes (DR-03 and DR-18), a ring
inside a large radius (DR-14), retries and best-survivor fallbacks (DR-15),
eight-layer vectors at full rate up to the 7-vector limit, every layer count
sharing the engine, K = 1 and l = 1, and resets under traffic with an offer
in the first cycle after each reset.

Planned for units not yet built
-------------------------------

* Precoder (DR-19): for a well-conditioned complex channel with small N0,
  H^T W must be a scaled identity within the SQNR target, and the one-layer
  case h = [1, j] must give a received amplitude of 2 (conjugated weights).
  SQNR against double precision at condition number 100 with
  ``--dl --tx 64 --layers 8 --cond 100 --vectors 2048``.
* Lookaside DMA (DR-13, DR-22): a descriptor with K = 0, one with group size
  0 and one with a reserved QAM code, each followed by good descriptors. The
  bad descriptor must issue no data read, get an error status with its cause
  and raise the interrupt, and the ring must go on. Bus errors injected in
  the channel part, the sample part and an LLR write, each followed by jobs
  that must complete.

Results
-------

Every test of the plan above passed with ``SEED=3``, with zero LLR
mismatches. The list takes about 85 seconds of one core.

The throughput run (``make throughput``, 4,096 vectors, seed 11) gives these
figures on the design as it stands.

======================================  ===========================
figure                                  value
======================================  ===========================
LLR mismatches                          0 of 4,096 records
hard-decision BER                       9.70e-3 (model 9.56e-3)
cycles per vector per engine, average   51.23 against 45 (MISS)
cycles per vector, all engines          12.81
input beats refused (TREADY low)        41,277 cycles for 10,240 beats
engine input queue full                 about 88 percent of the window
ROB high-water mark                     48
largest dispatch-to-write latency       623 cycles
======================================  ===========================

The input queue of every engine was full most of the time, so the engines
set the rate and the ingress waited on them.

==========  ==================  ==================  ================================
stage       survivors (model,   examined (model,    bank-cycles per vector
            RTL)                RTL)                (budget 90)
==========  ==================  ==================  ================================
0           1.00, 1.00          14.92, 14.92        73.3
1           4.59, 4.59          45.37, 45.37        77.3
2           10.54, 10.54        89.39, 89.39        84.2
3           18.48, 18.48        144.64, 144.64      56.0
==========  ==================  ==================  ================================

At smaller groups (256 vectors, seed 11) the factorization sets the rate, as
the group-pipeline note predicts.

==========  ======================  ===============================
group size  cycles per vector       cycles per vector per engine
==========  ======================  ===============================
1           148.65                  594.6
4           38.62                   154.5
16          14.78                   59.1
==========  ======================  ===============================

CI time
-------

Most of the time of ``.ci/run`` went into the Verilator build of the
four-engine top. Verilator schedules the code of every concurrent assertion
per instance, so the flat model carried sixteen copies of the depth stage and
128 of the sorter, about 242 MB of C++. We now verilate ``pra_stage`` once
with ``--lib-create`` (``dv/stage_lib.mk``) and link it into ``pra_sim`` and
the engine testbench, where the DPI wrapper that Verilator writes takes the
place of ``rtl/pra_stage.sv``. The top model shrinks to 26 MB of C++ and the
library to 14 MB. The harness still reads the engine ports by name, because
``pra_engine`` stays in the top model.

The 21 top-level tests print the same output, byte for byte, as the flat
build of the same commit, and the engine testbench prints the same records.
The top-level tests also run faster, because the smaller model fits the
caches better.

Verilator's own hierarchical mode (``--hierarchical`` with ``hier_block``)
was tried first. In version 5.052 it stops with an internal error as soon as
a hierarchical block has a struct type parameter, and every block of the
engine has one. The wrapper checks at elaboration that the top gives the
stage a configuration that differs from ``FullCfg`` only in the fields that
``derive_cfg`` sets, which the stage does not read. Any other configuration
fails the build.

The other changes are smaller:

* generated code is compiled at -O1 and its constructors at -O0;
* unit testbenches are built with ``--build-jobs`` and through ccache, which
  keeps the Verilator runtime and unchanged model files once for every unit
  and mutant build of the tree;
* ``make formal`` runs its proofs ``JOBS`` at a time.

Every check of CI still runs and still fails the run when it fails.

Measurements
~~~~~~~~~~~~

The figures below come from one 8-core machine that other builds shared
during the runs (load average 15 to 28), so wall times are longer than on an
idle machine and CPU minutes (user plus system) are the better guide. The
before column is the commit this work starts from.

.. list-table::
   :header-rows: 1
   :widths: 24 30 23 23

   * - Part
     - Command
     - Before (wall, CPU)
     - After (wall, CPU)
   * - lint
     - ``make lint``
     - not measured
     - 5.7 min, 2.0 min
   * - top harness build
     - ``make sim``
     - 14.9 min, 43.7 min (``JOBS=6``)
     - 24.3 min, 7.3 min (``JOBS=2``)
   * - top-level tests (21)
     - ``make -j2 run-top-<name>...``
     - 4.6 min, 1.8 min
     - 0.9 min, 0.7 min
   * - unit testbench builds (11)
     - ``make -j2 build/unit/<name>/Vtb...``
     - 22.5 min, 15.2 min
     - 21.3 min, 11.8 min
   * - unit test runs (11)
     - ``make unit-<name>``, two at a time
     - 0.3 min CPU
     - 0.3 min CPU
   * - elaboration
     - ``make elab JOBS=2``
     - 74.3 min, 32.3 min
     - unchanged
   * - proofs (6)
     - ``make formal JOBS=2``
     - not measured
     - 3.0 min, see below
   * - mutants (30)
     - ``make mutants JOBS=2``
     - not measured
     - 56.2 min, 28.3 min

Notes on the table:

* The after build of the top ran at a load average near 25. An earlier
  build of the same model, at a load near 18, took 5.2 min and 4.8 CPU
  minutes.
* The after unit builds started from an empty compiler cache, as in a fresh
  clone. A second build of ``pra_csr`` from a warm cache took 0.05 CPU
  minutes instead of 0.7.
* The engine testbench build went from 5.1 to 2.4 CPU minutes, including
  its own stage library.
* ``pra_rob_order`` reached its 180-second limit under this load, so the
  proof run failed. It takes 53 seconds on an idle machine (see the formal
  note), so it passes there, but a loaded two-core machine can fail it.
* Elaboration was not changed. The runs of ``pra_chol`` and of the
  one-engine wrapper spent most of their time in the Yosys ``check`` pass.
  They run beside the tests.
* The mutant run started with a warm cache for ``pra_csr`` only, and its two
  ``pra_csr`` mutants took about 20 seconds each. In CI the unit builds of
  ``make test`` fill the cache before the mutants run. All 30 mutants gave
  the known results (25 killed, 2 waived, 3 open).
* The Python checks and ``ber-quick`` were not timed.

The after figures add up to about 84 CPU minutes without the Python checks.
A two-core machine therefore needs roughly 45 minutes, well inside the CI
limit of 120 minutes. On eight cores the elaboration of the one-engine
wrapper, a single Yosys process of more than 15 CPU minutes, now sets the
length of the run, so the ten-minute aim is not reached yet.
