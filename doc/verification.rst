Top-level verification
======================

We verify the inline build end to end with ``build/pra_sim``, a C++ Verilator
harness around ``pra_inline``. It plays firmware on the APB4 port, a source
on ``s_axis_rx`` and sinks on ``m_axis_llr`` and ``m_axis_dl``. It compares
every LLR bit-exactly with the group-pipeline and detection models, and every
precoded sample with the precoder model, in RE order. The models and the
harness are written from the interface, register, algorithm and precoder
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
* The sink of ``m_axis_dl`` drops TREADY in its own random share of cycles
  and checks its beats as the downlink section below describes. In an
  uplink run it must stay idle.

The model starts with every flop and memory at a random value
(``+verilator+rand+reset+2``) and with assertions on. An assertion failure,
an LLR mismatch, a protocol error, an APB error, a missing record, 20,000
cycles without progress or the overall cycle limit each fail the run with exit
code 1.

Downlink
~~~~~~~~

With ``--dl`` every group is a downlink group, and with ``--mix`` uplink and
downlink groups alternate, starting with an uplink group. A downlink group
has ``--tx`` antennas, which defaults to ``--rx``.

* The channel is H = U S V^H with random unitary U and V and singular values
  spread evenly in dB from 1 down to 1/``--cond``, normalized so that a
  column has unit norm on average. Without ``--cond`` the entries are i.i.d.
  CN(0, 1/N_r).
* H is quantized to s0.15 with the scale rule of the uplink, and the job
  gets N0 = 10^(-Es/N0 / 10) in that scale squared.
* Each RE carries a random QAM symbol per layer, times its constellation
  scale and a symbol scale of min(0.5, 0.125 sqrt(n_tx / n_layers)). This
  puts the output RMS near 1/8 of full scale. Symbol lanes at or above
  ``n_layers`` carry random values.
* The job leaves its MMSE bit clear unless ``--mmse`` is given, so the
  tests also show that a downlink group is loaded whatever that bit says.

The precoder model (``model/pra_precode_model.cpp``) follows the steps of
the precoder note. It takes M and the exponent from the group-pipeline
model, run with the loading on and without pivoting, and forms B, the norm,
the scaled factor, W and every output sample. A double-precision reference
computes W = conj(H (H^H H + N0 I)^-1), scaled to ||W||_F^2 = n_layers, and
the outputs from the same quantized H, N0 and symbols. The model also gives
the rank-deficient flag of a downlink group. We take the loading to apply to
the flag as well, so a singular downlink channel is flagged whatever its MMSE
bit.

The sink cuts ``m_axis_dl`` into REs of ceil(n_tx / 32) beats and checks
every beat:

* lanes at or above ``n_tx`` are zero,
* TLAST is set on the last beat of the last complete RE of a group and on
  no other beat,
* a beat held under backpressure does not change,
* every sample equals the model's.

The two output streams are checked separately, each in its own order,
because the interface lets the LLRs of an uplink group and the samples of a
later downlink group leave in either order. ``--dl-backpressure`` sets the
share of cycles with TREADY low on ``m_axis_dl`` and defaults to the value
of ``--backpressure``.

A downlink run prints the sample mismatches, the SQNR of the received
samples against the double-precision reference with the model's own SQNR
beside it, the samples at the rails, and the downlink rate. The rate is the
window from the first input beat to the last ``m_axis_dl`` beat, divided by
the groups and by the REs. ``--min-sqnr`` makes the SQNR a pass criterion.

``--unit-symbols`` puts 1/2 on layer r mod ``n_layers`` of RE r and zero on
the other layers, so that each RE shows one column of W. ``--dump-dl FILE``
writes every downlink group whose REs all arrived as a JSON line with the
job, H, the symbols and the received samples.

Reset
~~~~~

Every run starts with a reset of 4 cycles. The harness checks that TREADY,
PREADY and the TVALID of both output streams are low in every reset cycle
and in the first cycle after it. It drives the setup phase of an ``ID`` read
in the last reset cycle, so the access phase falls in the first cycle after
reset. That access must be extended by one cycle and then return
0x5052_0100. A read of ``BUILD`` must
then return 0x0040_8440.

With ``--reset-mid`` the run resets the block halfway through the last group
of a first batch, while earlier groups are still in the engines and the ROB.
Records and downlink REs of the first batch that arrived before the reset
are checked, and the rest are dropped. A second batch of fresh jobs then
runs with sequence numbers from 0 and is checked in full, including every
counter.

End-of-run checks
~~~~~~~~~~~~~~~~~

After the last record the harness reads the registers below and compares
them with values it derives from the stimulus and the models.

=====================  ========================================================
register               expected
=====================  ========================================================
``CNT_VECTORS``        LLR records of the batch
``CNT_FRAMING``        framing errors of the injected cases, see below
``FRAMING_SEQ``        sequence number of the last framing case
``CNT_RANK_DEF``       uplink and downlink groups the model flags as rank
                       deficient
``CNT_RETRY``          retries in the model
``CNT_FALLBACK``       fallbacks in the model
``CNT_DROPPED``        dropped paths in the model
``CNT_REFUSED``        0
``CNT_BUS_ERROR``      0
``CNT_PRECODED``       downlink REs of the batch, with ``--check-precoded``
``QUEUE.LEVEL``        0
``STATUS``             exactly the bits of the events above
``irq_o``              high exactly when ``STATUS`` is nonzero, every bit enabled
=====================  ========================================================

``CNT_PRECODED`` is specified, but the register block of this branch does
not have it yet and answers its offset with PSLVERR. Its check is therefore
switched off unless ``--check-precoded`` is given, and no test passes that
option. When the counter is in the register block, the option belongs on
every ``dl_`` and ``mix_`` test line.

The framing errors of each case follow the framing table of the interface
note. The same cases apply to downlink groups, where the sample part is the
symbol part:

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
``--variant inline``            the only build so far, ``lookaside`` exits with
                                code 2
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
                                cycles, and of ``m_axis_dl`` unless
                                ``--dl-backpressure`` is given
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
``--dl``                        every group is a downlink group
``--mix``                       uplink and downlink groups by turns
``--tx``                        antennas of downlink groups (``--rx``)
``--cond C``                    condition number of downlink channels, i.i.d.
                                when not given
``--dl-backpressure P``         TREADY of ``m_axis_dl`` low in P percent of
                                cycles
``--unit-symbols``              one layer at 1/2 per downlink RE, in turn
``--example-channel``           every downlink channel is h = [1, j] (scaled),
                                with ``--tx 2 --layers 1``
``--min-sqnr DB``               an SQNR below DB fails the run
``--check-precoded``            read and check ``CNT_PRECODED``
``--dump-dl FILE``              downlink groups and received samples for the
                                NumPy check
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
   * - ``dl_sqnr_cond1``, ``dl_sqnr_cond10``, ``dl_sqnr_cond100``
     - downlink, 64 antennas, eight layers, condition numbers 1, 10 and 100,
       128 to 256 REs, ``--min-sqnr 45``
     - samples bit-exact, SQNR of at least 45 dB against double precision
   * - ``dl_one_layer``
     - one layer on 40 antennas, 20 percent backpressure
     - a second beat with lanes 8 to 31 zero, held beats
   * - ``dl_four_layers``
     - four layers on 64 antennas, condition number 10
     - SQNR and samples at four layers
   * - ``dl_16_antennas``
     - four layers on 16 antennas, condition number 10
     - one beat per RE with lanes 16 to 31 zero
   * - ``dl_example_channel``
     - the one-layer channel h = [1, j] on two antennas
     - DR-19 case against the model and the double-precision reference
   * - ``dl_group_size_1``
     - downlink groups of one RE
     - TLAST on every RE, rate at group size 1
   * - ``mix_back_to_back``
     - uplink and downlink groups of 16 by turns at full input rate
     - a downlink group entering the Gram unit while the vectors of the
       uplink group before it are in the engines, and the reverse, with both
       outputs checked
   * - ``mix_backpressure``
     - uplink and downlink groups of 8 by turns, 30 percent backpressure on
       both output streams, input gaps of 0 to 1
     - one output stream stalled while the other runs
   * - ``dl_reset_mid``
     - uplink and downlink groups by turns, reset halfway through a downlink
       group, 20 percent backpressure, then a fresh batch
     - reset in mid-downlink traffic and the access in the first cycle after
       it
   * - ``dl_cut_channel``
     - downlink groups of 8 with an early TLAST in the channel part
     - the cut group produces nothing, later groups are exact
   * - ``dl_cut_symbols``
     - downlink groups of 8 with an early TLAST in the symbol part
     - the complete REs leave, TLAST on the last of them
   * - ``dl_rank_deficient``
     - every third downlink group with two equal columns
     - samples still exact, flag and ``CNT_RANK_DEF`` from the model

``dv/py/test_top_factor.py`` runs ``pra_sim`` three times with ``--dump``
(mixed orders at 64 antennas, eight layers with loading at 32 antennas, and
rank-deficient groups at 16 antennas). For every group the engines received
it checks the block exponent, radius, step, MMSE bias and LLR scale, the
V-BLAST order, L against NumPy's Cholesky within a relative Frobenius error
of 2^-10, and A through z = A y_s within the same bound. Groups with equal
columns must carry the rank-deficient flag.

``dv/py/test_precode_weights.py`` runs ``pra_sim`` four times with
``--dl --unit-symbols --esn0 40 --dump-dl``: four layers on 64 antennas at
condition number 2, eight layers on 32 antennas at condition number 3, one
layer on 16 antennas with an i.i.d. channel, and the one-layer example
h = [1, j] of the interface note (DR-19). From the received samples
it rebuilds W and checks with NumPy alone that

* H^T W is a multiple c of the identity within a relative Frobenius error
  of 10^-2,
* the phase of c is below 10^-2 rad,
* \|c\| is sqrt(n_layers) / ||H (H^H H + N0 I)^-1||_F within 1 percent,
  which follows from the power rule,
* ||W||_F^2 is n_layers within 1 percent.

Unconjugated weights fail the gain check by more than an order of magnitude
on every run, including the example channel, where they cancel the signal.

The precoder SQNR of the requirements is ``make precode-sqnr``. It runs
``--dl --tx 64 --layers 8 --cond 100 --vectors 2048`` with ``--min-sqnr
45``, so the 45 dB target is its pass mark.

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

* Lookaside DMA (DR-13, DR-22): a descriptor with K = 0, one with group size
  0 and one with a reserved QAM code, each followed by good descriptors. The
  bad descriptor must issue no data read, get an error status with its cause
  and raise the interrupt, and the ring must go on. Bus errors injected in
  the channel part, the sample part and an LLR write, each followed by jobs
  that must complete.

Results
-------

Every test of the plan above passed with ``SEED=3`` on the design with the
precoder, with zero LLR and sample mismatches, and so did
``test_precode_weights`` and ``test_top_factor``. The uplink tests alone
take about 85 seconds of one core, and the downlink and mixed tests add
about 90 seconds. ``CNT_PRECODED`` was not checked, as explained above.

The precoder SQNR run of the requirements (``make precode-sqnr``, 2,048 REs
of eight layers on 64 antennas at condition number 100, seed 1) gives these
figures.

======================================  ===========================
figure                                  value
======================================  ===========================
sample mismatches                       0 of 2,048 REs
SQNR against double precision           75.26 dB against 45 (PASS)
model SQNR                              75.26 dB
samples at the rails                    0
downlink rate                           304.2 cycles per group,
                                        19.01 cycles per RE
======================================  ===========================

The SQNR of the tests with ``SEED=3`` stays within a few dB of that figure.

=======================  ============================  ==========
test                     channel                       SQNR (dB)
=======================  ============================  ==========
``dl_sqnr_cond1``        8 layers, 64 antennas         74.49
``dl_sqnr_cond10``       8 layers, 64 antennas         75.16
``dl_sqnr_cond100``      8 layers, 64 antennas         75.18
``dl_four_layers``       4 layers, 64 antennas         75.55
``dl_16_antennas``       4 layers, 16 antennas         77.96
``dl_one_layer``         1 layer, 40 antennas          65.39
``dl_example_channel``   h = [1, j]                    82.69
=======================  ============================  ==========

In ``test_precode_weights`` the worst distance of H^T W from a scaled
identity was 1.95e-4, the worst phase 1.5e-5 rad and the worst power or gain
error 1.4e-3, all against limits of 10^-2.

The downlink rate depends on the layers and the group size, because the
factorization sets it, as the group-pipeline note predicts. We measured it
with ``build/pra_sim --variant inline --dl --tx 64 --seed 8`` and i.i.d.
channels, except for the last row, which is the ``make precode-sqnr`` run.

=========  ==========  ================  ==============
layers     group size  cycles per group  cycles per RE
=========  ==========  ================  ==============
4          1           149.6             149.6
4          16          162.2             10.14
8          1           312.7             312.7
8          16          304.2             19.01
=========  ==========  ================  ==============


The throughput run (``make throughput``, 4,096 vectors, seed 11) gives these
figures on the design as it stands.

======================================  ===========================
figure                                  value
======================================  ===========================
LLR mismatches                          0 of 4,096 records
hard-decision BER                       9.70e-3 (model 9.56e-3)
cycles per vector per engine, average   51.27 against 45 (MISS)
cycles per vector, all engines          12.82
input beats refused (TREADY low)        41,297 cycles for 10,240 beats
engine input queue full                 about 87 percent of the window
ROB high-water mark                     49
largest dispatch-to-write latency       636 cycles
======================================  ===========================

The input queue of every engine was full most of the time, so the engines
set the rate and the ingress waited on them.

==========  ==================  ==================  ================================
stage       survivors (model,   examined (model,    bank-cycles per vector
            RTL)                RTL)                (budget 90)
==========  ==================  ==================  ================================
0           1.00, 1.00          14.92, 14.92        73.4
1           4.59, 4.59          45.37, 45.37        77.4
2           10.54, 10.54        89.39, 89.39        84.2
3           18.48, 18.48        144.64, 144.64      56.0
==========  ==================  ==================  ================================

At smaller groups (256 vectors, seed 11) the factorization sets the rate, as
the group-pipeline note predicts.

==========  ======================  ===============================
group size  cycles per vector       cycles per vector per engine
==========  ======================  ===============================
1           148.65                  594.6
4           38.63                   154.5
16          14.78                   59.1
==========  ======================  ===============================
