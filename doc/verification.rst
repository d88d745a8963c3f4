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

The harness also checks the latency bound B(v) of the engine note for every
vector. It takes each vector's reservation from the vector handshake at its
engine, finds the vector by its group number and RE, forms T(v) from the
model's counts per depth, and checks the latency when the engine writes the
record. It also counts how often an engine reaches its limit of 7 vectors in
the stages.

The model starts with every flop and memory at a random value
(``+verilator+rand+reset+2``) and with assertions on. An assertion failure,
an LLR mismatch, a protocol error, an APB error, a missing record, a vector
over its latency bound, a reservation or write that cannot be matched to a
vector of the stream, 20,000 cycles without progress or the overall cycle
limit each fail the run with exit code 1.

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
``--rx``                        antennas (64)
``--layers``                    layers (4)
``--qam``                       QAM order per layer, for example ``64,64,64,64``.
                                Sets separated by ``/`` are used by turns, one per
                                group
``--k``, ``--segments``         K and l (32 and 16)
``--alpha``                     radius constant (0.25)
``--layers``, ``--k``,          values separated by ``/`` are used by turns,
``--segments``, ``--alpha``     one per group, for example ``--layers 8/4``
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
``--require-full N``            fewer than N times an engine at its limit of
                                vectors in the stages fails the run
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
   * - ``mixed_eight_four``
     - 768 vectors at full input rate, groups of eight and of four 64-QAM
       layers by turns, 40 percent output backpressure, at least 20 times an
       engine at its stage limit
     - the admission limit filled many times with recirculating and
       four-layer vectors mixed, no deadlock within the watchdog, the
       latency bound under both
   * - ``overtake_five_layers``
     - groups of 8 REs by turns with four QPSK layers at K = 1 and l = 1,
       and with five 256-QAM layers at K = 64, l = 16 and alpha = 2
     - the dispatch sequence of ER-01, five-layer vectors entering at stage
       3 ahead of older four-layer vectors, with the latency bound check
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

Every top-level test of the plan above passed with ``SEED=3``
(``make run-top-<name>``), with zero LLR mismatches and every vector within
its latency bound. ``unit-pra_extend``, ``unit-pra_asort``,
``unit-pra_engine`` and ``test_top_factor`` passed as well, and ``make
lint`` and ``make elab`` are clean. The other unit and Python tests were not
rerun after the PC block was shortened.

=========================  ===============  =============  ==================
test                       largest latency  latency over   stage limit
                           (cycles)         bound, worst   reached (times)
=========================  ===============  =============  ==================
``throughput_short``       530              0.188          not printed
``eight_layers``           1,107            0.020          40
``mixed_eight_four``       806              0.027          205
``overtake_five_layers``   11,676           0.026          57
``agree``                  281              0.349          0
=========================  ===============  =============  ==================

In ``overtake_five_layers`` 102 vectors of four QPSK layers had a
five-layer vector reserved behind them before their own record, which is the
case of ER-01. None of them, and none of the 163 such vectors of
``mixed_eight_four``, would have exceeded a bound that charges later vectors
only when they are written first. The harness prints both counts.

Deliberate test bug
~~~~~~~~~~~~~~~~~~~

To show that the bound check catches a starved vector, we applied one bug
to a copy of the RTL, built ``pra_sim`` from the copy and ran it once. The
product RTL has no such switch.

==================================  ======================================
item                                value
==================================  ======================================
bug                                 ``pra_stage_ctrl`` holds ``tok_valid_o``
                                    low for 5,000 cycles for the token of
                                    group 2, RE 5 leaving the stage of
                                    depth 1
run                                 ``--vectors 64 --gap 60``, seed 3
result                              FAIL, group 2 RE 5 on engine 1 written
                                    after 5,342 cycles against its bound of
                                    3,767
other checks                        0 LLR mismatches, no other failure
==================================  ======================================

The input gaps keep the engines lightly loaded, so few older vectors are in
C(v). Under full load C(v) holds up to 10 vectors and the bound of a
four-layer 64-QAM vector reaches about 20,000 cycles, so a starve of a few
thousand cycles is caught only at light load.

The throughput run (``make throughput``, 4,096 vectors, seed 11) gives these
figures on the design as it stands, with the PC block of 19 stages.

======================================  ===========================
figure                                  value
======================================  ===========================
LLR mismatches                          0 of 4,096 records
hard-decision BER                       9.70e-3 (model 9.56e-3)
cycles per vector per engine, average   49.40 against 45 (MISS)
cycles per vector, all engines          12.35
input beats refused (TREADY low)        39,421 cycles for 10,240 beats
engine input queue full                 about 70 percent of the window
ROB high-water mark                     48
largest dispatch-to-write latency       605 cycles
largest latency over its bound B(v)     0.225
engine at its limit of 7 vectors        4,072 times
======================================  ===========================

The input queue of every engine was full most of the time, so the engines
set the rate and the ingress waited on them. With the PC block of 22 stages
the same run gave 51.23 cycles per vector per engine and 73.3, 77.3, 84.2
and 56.0 bank-cycles per vector in stages 0 to 3. The three stages saved
about 3.5 bank-cycles in each of the first three stages. The banks stay
within the 90-cycle budget in every stage, so the rate is still set by the
time a vector keeps one of the two vids of its stage.

==========  ==================  ==================  ================================
stage       survivors (model,   examined (model,    bank-cycles per vector
            RTL)                RTL)                (budget 90)
==========  ==================  ==================  ================================
0           1.00, 1.00          14.92, 14.92        69.7
1           4.59, 4.59          45.37, 45.37        74.3
2           10.54, 10.54        89.39, 89.39        81.2
3           18.48, 18.48        144.64, 144.64      56.1
==========  ==================  ==================  ================================

At smaller groups (256 vectors, seed 11, measured with the PC block of 22
stages and not rerun since) the factorization sets the rate, as the
group-pipeline note predicts.

==========  ======================  ===============================
group size  cycles per vector       cycles per vector per engine
==========  ======================  ===============================
1           148.65                  594.6
4           38.62                   154.5
16          14.78                   59.1
==========  ======================  ===============================
