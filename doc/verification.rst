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

The harness also checks the latency bounds B(v) and E(v) of the engine note
for every vector. It takes each vector's reservation from the vector
handshake at its engine and its admission from ``in_stages_o``, finds the
vector by its group number and RE, forms T(v) and the passes of E(v) from
the model's counts per depth and per PS block, and checks both latencies
when the engine writes the record.

The harness follows the admission limits of every engine through
``in_stages_o``. Vectors are admitted in dispatch order, so the vectors in the
stages are the oldest ones taken and not yet written, and the next one heads
the queue. A run fails when ``in_stages_o`` is above 11 or above the vectors
taken and not yet written. It also fails when ``in_stages_o`` is above 7 while
a vector of more than four layers is among those in the stages, or above 3
while, in addition, a vector with K above 43 is among them. The harness
counts the times an engine reaches each of these limits with the vectors in
the stages or at the head of the queue that the limit names. It also counts
how many groups have their first vector taken by an engine while every
engine still holds a vector of an older group, taken and not yet written.

The model starts with every flop and memory at a random value
(``+verilator+rand+reset+2``) and with assertions on. An assertion failure,
an LLR mismatch, a protocol error, an APB error, a missing record, a vector
over either latency bound, a reservation or write that cannot be matched to a
vector of the stream, a watchdog time without progress or the overall cycle
limit (200,000 cycles plus 400 per vector) each fail the run with exit code 1.

Progress is an input beat, an APB transfer, an output beat or a vector
completed by an engine. The watchdog is ``--watchdog`` when it is given.
Otherwise it is derived from the jobs, because a long vector can keep an
engine busy for longer than a fixed limit allows. While an engine writes no
record its stages only fill, so at most 11 vectors share its work, or 7 once
one of more than four layers is among them. The watchdog is therefore the
largest of 20,000 cycles, 11 times the largest T(v) of a vector of up to four
layers and 7 times the largest T(v) of a longer vector. It comes to about
30,000 cycles for ``make throughput`` and about 48,000 for eight 64-QAM
layers. For eight 256-QAM layers at K = 64 and alpha 2 it is about 1.3
million cycles, above the cycle limit of such a run, so there the cycle limit
ends a hang.

``make test`` passes ``--watchdog 20000`` to every top-level test ahead of
the test's own arguments, and the NumPy checks pass it to their runs, so the
tests keep the fixed limit they were written with. A test's own
``--watchdog`` comes later and wins. Each run prints the watchdog it used and
the longest stretch without progress that it saw.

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

With ``--first-write irq-enable`` the access in the first cycle after every
reset is a write of all ones to ``IRQ_ENABLE`` instead of the ``ID`` read. It
must be extended in the same way and complete without PSLVERR. Firmware then
reads ``IRQ_ENABLE`` back in place of its own write and expects 0x7FF, so the
unused bits must read zero, and the end-of-run check of ``irq_o`` uses the
value written in that cycle. No write in this build starts work, because a
job is pushed by a read.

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

The ``CNT_PRECODED`` check is switched on by ``--check-precoded``, which
every ``dl_`` and ``mix_`` test passes. An uplink run leaves it off.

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
of the batch is completed, as counted at ``vectors_o`` of the engines. For
each engine we print the window divided by its vectors (its average cycles
per vector), the longest interval between two of its completions and the
share of the window in which its input queue was full (``vec_ready_o`` of ``pra_engine``
low). The count of cycles in which the source had a beat refused shows
whether the ingress waited. The average over
the engines is compared with the target of 45 cycles per vector per engine
and printed as PASS or MISS. A miss fails the run only with
``--require-throughput``. The window includes the pipeline fill of one group,
under 1 percent of a 4,096-vector run.

The harness also prints the ROB high-water mark (``ROB_HWM``), the largest
dispatch-to-write latency (``rob_max_latency``) and, per stage, the survivors
and examined points per vector from the model and from the RTL
(``survivors_o``, ``examined_o``) and the bank-cycles per vector
(``occupancy_o``) against the 90-cycle budget of a bank pair. Stage s
holds depth d of an n-layer vector with s = (d + 4 - n) mod 4 for n up to 4
and s = (d + 8 - n) mod 4 above. For the latency bounds it prints the largest
latency over B(v), and for E(v) the largest latency from admission, the
largest latency over the bound and the most vectors ahead of one vector.

The harness finds each engine by its instance path
(``u_core.g_engine[e].u_engine``) at run time and reads the counts and the
handshakes at its ports. A netlist of the top names the engine instances with
the same path, so the same reads work there. ``rob_max_latency`` drives no
port, so a netlist of the top does not keep it, and the harness then prints
that the latency is not in the build.

With ``--dump FILE`` the harness also records the context rows, group
scalars and whitened vectors that each engine receives and writes them as
JSON lines. ``dv/py/test_top_factor.py`` checks them against NumPy.

Options
-------

==============================  ==================================================
option                          meaning
==============================  ==================================================
``--variant inline``            the streaming build. ``lookaside`` is handed to
                                ``pra_sim_lookaside``, see below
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
                                cycles, and of ``m_axis_dl`` unless
                                ``--dl-backpressure`` is given
``--gap N``                     0 to N idle cycles before each input beat
``--drop-tlast``                missing TLAST
``--spurious-tlast``            early TLAST in the ``channel`` or ``sample`` part
``--seq-gap``                   a pushed job whose group is never sent
``--stale-group``               a cut group resent with its old number
``--reset-mid``                 reset in mid-traffic, then a fresh batch
``--first-write irq-enable``    write ``IRQ_ENABLE`` in the first cycle after
                                each reset instead of reading ``ID``
``--register-map FILE``         the register check of FILE from reset, with
                                no traffic, see "Register map"
``--rank-deficient``            every third group has two equal columns
``--all-fail``                  alpha of 1/256, so whole depths fail the radius
``--agree``                     35 dB and K = 2 unless given
``--noise-free``                no noise, and any bit error fails the run
``--slow-group``                the first five groups are slow groups
``--full-queue``                rounds that fill the job queue and time a push
                                against the pop of a start marker, see "Full
                                queue rounds"
``--scribble-staging``          random values in every staging register after
                                each accepted push
``--require-throughput``        a throughput miss fails the run
``--require-full N``            fewer than N times an engine at its loop limit
                                (7 vectors in the stages with one of more than
                                four layers in the stages or next) fails the run
``--require-stage-full N``      fewer than N times an engine at its stage limit
                                of 11 vectors fails the run
``--watchdog N``                cycles without progress before the run fails,
                                derived from the jobs when not given
``--require-overlap N``         fewer than N groups whose first vector was
                                taken while every engine still held a vector
                                of an older group fails the run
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
``--symbol-scale S``            downlink symbol scale in place of the rule
                                above. Symbols beyond full scale are clamped
                                to s0.15 before the model sees them
``--min-rails N``               fewer than N output samples at the rails
                                (a part at 32767 or -32768) fails the run
==============================  ==================================================

The framing cases are placed on every third group from the second on, and
the last two groups of a run are always good.

Full queue rounds
~~~~~~~~~~~~~~~~~

The harness keeps the job queue below its depth, so on its own it never sees
a push into a full queue. With ``--full-queue`` it runs ten rounds of nine
jobs. Each round waits until every earlier group has been decoded, pushes
eight jobs with the stream held, checks that ``QUEUE`` reads ``LEVEL`` 8,
and stages the ninth job. It then offers the start marker of the first group
from cycle s on, with TREADY of ``m_axis_llr`` always high.

* A calibration round reads ``QUEUE`` back to back from cycle s or s + 1.
  The first read that shows ``LEVEL`` 7 places the pop between two offsets,
  and the rounds of both parities together give the first offset P at which
  the pop has been done, so the pop itself falls in cycle s + P - 1. The
  rounds must agree, and the last two rounds repeat the first two.
* A push round reads ``JOB_PUSH`` with its access phase at s + P - 2,
  s + P - 1, s + P or s + P + 1. The registers note judges a push against
  the level at the start of its cycle, so the first two must be refused with
  PSLVERR and cause 10 and the last two accepted with the next sequence
  number. ``QUEUE`` is read right after (``LEVEL`` 7 or 8, ``NEXT_SEQ``
  unchanged or advanced), and a refusal must leave cause 10 in
  ``PUSH_CAUSE``. A refused job is pushed again once the queue has room.

Two of the push rounds fall in the cycle of the pop. ``CNT_REFUSED`` and
``STATUS.PUSH_REFUSED`` at the end of the run then count the refusals, and
every group must still decode exactly.

Test plan
---------

The tests below run in ``make test`` as ``build/pra_sim --variant inline
--seed $(SEED) --watchdog 20000`` followed by the line in
``dv/top/tests/<name>.args``, and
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
   * - ``reset_mid_first_write``
     - ``reset_mid`` with ``--first-write irq-enable``
     - a write in the first cycle after both resets, taken once and in use
       for the rest of the run
   * - ``dl_reset_mid_first_write``
     - ``dl_reset_mid`` with ``--first-write irq-enable``
     - the same with downlink groups in flight at the reset
   * - ``register_map``
     - the register check, see "Register map"
     - every register from reset, the unmapped offsets, write strobes,
       write-one-to-clear and the side effects of ``JOB_PUSH``
   * - ``all_fail_clamped``
     - alpha = 1/256, clamped fill
     - every child of a depth fails, retries and fallbacks at every depth
       including the last (DR-03, DR-15, DR-18)
   * - ``all_fail_worst``
     - alpha = 1/256, worst-metric fill
     - the same in the paper's fill mode (DR-03)
   * - ``all_fail_k1``
     - four QPSK layers, K = 1, one segment, every child failing
     - a nearest-point depth at every depth within the latency bound, with
       the 19-cycle nearest-point wait of the sorter (SR-02)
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
       engine at its loop limit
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
   * - ``engine_bank_wait``
     - 512 vectors, groups of 16 by turns at K = 2 with alpha 0.25 and at
       K = 64 with alpha 1, 20 percent backpressure, watchdog 5,000
     - long vectors of large K behind short ones and the reverse, so that
       children wait for a bank held by an older vector, with the latency
       bound
   * - ``engine_eight_four_long``
     - 2,048 vectors at full input rate, groups of eight, four and four
       64-QAM layers by turns, 60 percent backpressure, watchdog 5,000, at
       least 200 times an engine at its loop limit
     - recirculating vectors at the admission limit mixed with four-layer
       ones for many thousand cycles, no deadlock, the latency bound
   * - ``engine_limits_long``
     - 2,048 vectors at full input rate in groups of 16, one group of eight
       64-QAM layers and five of four by turns, alpha 0.25 on the first two
       groups of six and 1 on the other four, 60 percent backpressure,
       watchdog 5,000, at least 200 times an engine at its loop limit and
       200 times at its stage limit
     - both admission limits filled many times in one run, four-layer
       vectors filling the stages to 11 between the recirculating ones, no
       deadlock, the latency bound
   * - ``engine_retry_overlap``
     - groups of 8 with alpha 1/256, 0.25, 0.03 and 0.25 by turns, 384
       vectors, 20 percent backpressure, watchdog 5,000
     - retries and fallbacks of a vector while the next vector of the stage
       has set up or fetches, retry and fallback counters from the model.
       The harness does not see the stages, so the overlap itself is not
       measured
   * - ``engine_group_overlap``
     - 512 vectors in groups of 16, four layers at K = 32 and eight layers
       at K = 64 by turns, 10 percent backpressure, at least 16 groups whose
       first vector is taken while every engine holds a vector of an older
       group
     - a new channel group while the previous one is in flight on every
       engine, context slots and dispatch across groups
   * - ``engine_reset_mid``
     - eight layers, and four layers at alpha 1/256, by turns, reset halfway
       through the last group of a first batch, 30 percent backpressure,
       then a fresh batch
     - reset with recirculating and retrying vectors in the stages, the
       access in the first cycle after reset, counters from 0
   * - ``engine_wide_drops``
     - 256 vectors of 64-QAM at K = 64, alpha 4 and 10 dB, groups of four
       with eight, eight, one and seven layers by turns, watchdog 30,000
     - recirculating vectors with K above 43 beside short ones under the
       admission limit of 3, and more than 15 dropped paths per cycle in
       an engine for thousands of cycles, with ``CNT_DROPPED`` from the
       model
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
   * - ``dl_saturation``
     - eight 256-QAM layers on 16 antennas at condition number 100 and
       60 dB, every third group with two equal columns, symbol scale 0.9,
       20 percent backpressure, at least 100 samples at the rails
     - the saturation and rounding rules of the precoder at full scale,
       including a rank-deficient group, bit-exact against the model
   * - ``dl_full_scale``
     - eight 256-QAM layers on 64 antennas at condition number 100 and
       60 dB, symbol scale 1.0, at least one sample at the rails
     - output saturation on a full-width RE beside exact samples, against
       the model
   * - ``layer_counts``
     - uplink groups of 4 REs with 1 to 8 16-QAM layers by turns
     - every layer count, entry at every stage and recirculation from 5
       layers on
   * - ``dl_rank_2``, ``_3``, ``_5``, ``_6``, ``_7``
     - 16 downlink REs in groups of 4 with that many layers, condition
       number 10, ``--min-sqnr 45``
     - the downlink ranks that no other test uses
   * - ``rob_full``
     - 192 vectors with ``m_axis_llr`` TREADY low in 95 percent of cycles
     - every ROB slot reserved (``ROB_HWM`` 64), dispatch held by the ROB
   * - ``queue_full_pop``
     - ``--full-queue`` with 90 groups of one RE
     - a push into a full queue refused, also in the cycle of a framer pop,
       and accepted from the next cycle on, with the queue and counters
       unchanged by a refusal
   * - ``staging_rewrite``
     - groups of 8 with 4, 8 and 2 layers and K of 32 and 8 by turns,
       random staging values after every push, 20 percent backpressure
     - staging writes while earlier jobs are queued or running leave those
       jobs as they were pushed

``dv/py/test_top_factor.py`` runs ``pra_sim`` three times with ``--dump``
(mixed orders at 64 antennas, eight layers with loading at 32 antennas, and
rank-deficient groups at 16 antennas). For every group the engines received
it checks the block exponent, radius, step, MMSE bias and LLR scale, the
V-BLAST order, L against NumPy's Cholesky within a relative Frobenius error
of 2^-10, and A through z = A y_s within the same bound. Groups with equal
columns must carry the rank-deficient flag.

``dv/py/test_precode_weights.py`` runs ``pra_sim`` eight times with
``--dl --unit-symbols --esn0 40 --dump-dl``:

* four layers on 64 antennas at condition number 2,
* eight layers on 32 antennas at condition number 3,
* one layer on 16 antennas with an i.i.d. channel,
* the one-layer example h = [1, j] of the interface note (DR-19),
* eight layers on 64 antennas at condition numbers 10 and 100, and at 100
  with 20 dB instead of 40,
* four layers on 16 antennas at condition number 100.

From the received samples it rebuilds W and checks with NumPy alone that W
is within a relative Frobenius error of 2^-10 of conj(H (H^H H + N0 I)^-1),
scaled to ||W||_F^2 = n_layers and formed from the same quantized H and N0.
In the first four runs the loading moves H^T W from the identity by about
10^-4, so these runs also check that

* H^T W is a multiple c of the identity within a relative Frobenius error
  of 10^-2,
* the phase of c is below 10^-2 rad,
* \|c\| is sqrt(n_layers) / ||H (H^H H + N0 I)^-1||_F within 1 percent,
  which follows from the power rule,
* ||W||_F^2 is n_layers within 1 percent.

At condition numbers 10 and 100 the loading moves H^T W too far from the
identity for these checks, and only the comparison with NumPy's W applies.
Unconjugated weights fail the gain check by more than an order of magnitude
in each of the first four runs, including the example channel, where they
cancel the signal.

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
in the first cycle after each reset. ``pra_llr`` and ``pra_fetch`` have no
testbench of their own and are checked through the engine testbench and the
top-level tests.

Results
-------

``make test VARIANT=inline SEED=3`` passed on this commit, 73 of 73 tests
(13 unit, 5 Python, the accuracy sweep and 54 top level), with zero LLR and
sample mismatches and every vector within both latency bounds. It took 39
minutes with ``JOBS=2`` on the shared machine at a load average of about
25, most of it in the unit builds. After the last change to the harness
every top-level test was run again through ``build/pra_sim`` with the
arguments of ``make test``, and each passed with the same figures. ``make
lint`` and ``make elab`` were not run on this design.

The table gives the two latencies of each test, from dispatch for B(v) and
from admission for E(v), with the largest ratio of latency to bound.

=========================  ==========  ======  ===========  ======  ===============
test                       latency     over    latency      over    limits of 11, 7
                           (dispatch)  B(v)    (admission)  E(v)    and 3 reached
=========================  ==========  ======  ===========  ======  ===============
``throughput_short``       504         0.177   457          0.299   291, 0, 0
``eight_layers``           1,153       0.019   845          0.042   0, 40, 0
``mixed_eight_four``       1,054       0.019   804          0.044   0, 744, 0
``overtake_five_layers``   15,134      0.038   9,196        0.099   0, 0, 243
``agree``                  256         0.332   255          0.331   0, 0, 0
=========================  ==========  ======  ===========  ======  ===============

In ``overtake_five_layers`` 112 vectors of four QPSK layers had a five-layer
vector reserved behind them before their own record, which is the case of
ER-01. None of them, and none of the 368 such vectors of
``mixed_eight_four``, would have exceeded a bound that charges later vectors
only when they are written first. The harness prints both counts.

The three tests added for the write in the first cycle after reset and for
the register map passed with seeds 1 to 5, run alone through
``build/pra_sim``. All 57 top-level tests of the plan and
``test_register_map`` then passed with ``make run-top-<name>
run-py-test_register_map VARIANT=inline SEED=3`` on the final harness.
``make test VARIANT=inline`` was not run as a whole after these additions.

Downlink results
~~~~~~~~~~~~~~~~

Every test of the plan above passed with ``SEED=3`` on the design with the
precoder, with zero LLR and sample mismatches, and so did
``test_precode_weights`` and ``test_top_factor``. The uplink tests alone
take about 85 seconds of one core, and the downlink and mixed tests add
about 90 seconds. ``CNT_PRECODED`` was checked in every downlink and mixed
test.

The precoder SQNR run of the requirements (``make precode-sqnr``, 2,048 REs
of eight layers on 64 antennas at condition number 100, seed 1) gives these
figures on commit be5194c.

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

In ``test_precode_weights`` (seed 3, commit be5194c) the worst distance of
H^T W from a scaled identity was 1.95e-4, the worst phase 1.5e-5 rad and the worst power
or gain error 1.4e-3, all against limits of 10^-2. The worst relative
Frobenius error of W against NumPy's weights in each run was as follows,
against the limit of 2^-10 (9.77e-4).

==============================================  ======  ==========
run                                             groups  W error
==============================================  ======  ==========
four layers, 64 antennas, condition 2           2       3.98e-4
eight layers, 32 antennas, condition 3          2       2.13e-4
one layer, 16 antennas, i.i.d.                  1       6.91e-4
h = [1, j]                                      1       4.87e-5
eight layers, 64 antennas, condition 10         2       2.79e-4
eight layers, 64 antennas, condition 100        2       2.71e-4
the same at 20 dB                               2       2.78e-4
four layers, 16 antennas, condition 100         2       1.43e-4
==============================================  ======  ==========

With seeds 1, 2 and 4, run directly with ``python3
dv/py/test_precode_weights.py --seed N``, the worst W error over the eight
runs was 3.06e-4, 3.84e-4 and 2.96e-4. The one-layer run of seed 3 is the
closest to the limit, at 71 percent of it.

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

Accuracy results
~~~~~~~~~~~~~~~~

The factors of the RTL meet the preprocessing limit of 2^-10 (9.77e-4) by
a wide margin. The three checks below ran with seed 3 on commit be5194c.
Each gives the worst relative Frobenius error.

======================  ==================================================  ==================
check                   compared                                            worst error
======================  ==================================================  ==================
``make unit-pra_chol``  L and M of ``pra_chol`` against a double-precision  L 4.11e-6,
                        factor of the same quantized Gram matrix in the     M 3.01e-6
                        same order, random channels at condition numbers
                        1 to 100 (601 checks)
``test_factor_rtl``     L and A of the ``pra_group`` testbench against      L 6.23e-6,
                        NumPy, 50 contexts with random channels at          A 3.19e-6
                        condition numbers 1 to 100 and the directed cases.
                        A is not at a port, so it is formed as
                        M^H P^T H_s^H from the dumped M and H
``test_top_factor``     L and the whitened samples z = A y of the 11        L 2.86e-6,
                        contexts that the engines of ``pra_inline``         A y 1.9e-5
                        receive, against NumPy, i.i.d. channels
======================  ==================================================  ==================

The detection accuracy target is checked with ``model/pra_ber``, which
runs the bit-exact detection model and a double-precision strict-sort
K-best with the same K and radius on the same channels, symbols and noise,
and interpolates each BER curve at 1e-3. The full sweep of the requirements
(``make ber``: K = 32, four 64-QAM layers on 64 antennas, 14 to 24 dB in
steps of 0.5 dB, 200,000 vectors a point, seed 1) ran on commit 1dbd5b8,
whose model is that of be5194c. It took 48 minutes at the lowest priority
on the shared machine. The points around the crossing are below.

=======  ==========  ==========
Es/N0    BER model   BER double
(dB)                 precision
=======  ==========  ==========
21.0     4.807e-3    4.807e-3
21.5     3.213e-3    3.209e-3
22.0     2.072e-3    2.068e-3
22.5     1.293e-3    1.293e-3
23.0     7.352e-4    7.346e-4
23.5     4.135e-4    4.125e-4
24.0     2.075e-4    2.065e-4
=======  ==========  ==========

BER 1e-3 is reached at 22.728 dB by the model and at 22.727 dB by the
reference, a gap of 0.000 dB as printed, against the target of 0.3 dB. At
every point from 14 dB up the two BERs differ by at most 0.5 percent.
The model made at most 12 retries and no fallback a point, and dropped
paths only at 22 dB and below.

The short sweep of ``make ber-quick``, which ``make test`` runs (20 to 24 dB
in steps of 1 dB, 20,000 vectors a point), gave model and reference
crossings of 22.709 and 22.708 dB on commit be5194c, again a gap of 0.000
dB.

Engine stress and saturation results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The seven ``engine_`` tests and the two saturation tests passed in the same
``make test`` run (seed 3), with zero LLR and sample mismatches and with the
retry, fallback, dropped-path and rank-deficient counters equal to the
model's.

============================  ========  ========  ======  ======  ===============  ============
test                          cycles    largest   over    over    limits of 11,    groups over
                                        latency   B(v)    E(v)    7 and 3 reached  every engine
============================  ========  ========  ======  ======  ===============  ============
``engine_bank_wait``          20,262    2,462     0.293   0.336   345, 0, 0        31
``engine_eight_four_long``    34,935    976       0.021   0.047   0, 1,969, 0      127
``engine_limits_long``        55,688    1,952     0.027   0.112   486, 1,184, 0    127
``engine_retry_overlap``      7,818     571       0.096   0.183   0, 0, 0          47
``engine_group_overlap``      23,320    1,868     0.178   0.299   0, 0, 476        31
``engine_reset_mid``          9,628     1,368     0.027   0.052   0, 272, 0        19
``engine_wide_drops``         74,801    8,303     0.025   0.062   0, 0, 248        63
============================  ========  ========  ======  ======  ===============  ============

``engine_eight_four_long`` never reached the stage limit. Dispatch is
round-robin over the ready engines, so an engine gets about eight four-layer
vectors between two eight-layer ones, and an eight-layer vector is nearly
always in its stages or queue. ``engine_limits_long`` has five four-layer
groups between the eight-layer ones, four of them at alpha 1, and reaches
both limits. In ``engine_group_overlap`` the eight-layer groups run at K =
64, so the limit of 3 applies there instead of the loop limit.
``engine_retry_overlap`` made 255 retries and 97 fallbacks, and
``engine_reset_mid`` 172 and 119 after its reset, which dropped 96 records of
the first batch. ``dl_saturation`` put 221 of 3,072 samples at the rails and
``dl_full_scale`` 18 of 8,192, with SQNRs of 14.51 dB and 35.40 dB that equal
the model's own, so the rails set the error there and the 45 dB target does
not apply.

The seven ``engine_`` tests, ``overtake_five_layers`` and
``throughput_short`` also passed with seeds 1, 2, 4 and 5, run directly
through ``build/pra_sim`` with ``--watchdog 20000`` and the arguments of
``make test``, with zero LLR mismatches and both bounds checked.
``engine_limits_long`` reached the stage limit 496 to 503 times and the loop
limit 1,184 times with each seed. The worst latency over B(v) in these 36
runs was 0.301 and over E(v) 0.335, both in ``engine_bank_wait`` with seed
1.

Seed soak
~~~~~~~~~

Outside CI we ran every top-level case of both builds on commit 92cdb6b
with ten seeds other than the CI seed (1, 2, 5, 7, 13, 21, 42, 97, 1009 and
31337), exactly as ``dv/test.mk`` runs them, with ``--watchdog 20000``. All
570 inline and 420 lookaside runs passed. We also ran ``build/pra_sim``
directly with 50 chosen settings (1 to 64 antennas, 1 to 8 layers, QPSK to
256-QAM and mixed orders, K = 1 and 64, 1 and 16 segments, alpha 0.0039 to
255, MMSE and worst-metric fill, group sizes 1 and 3, resets in mid-traffic,
rank-deficient and all-fail cases, downlink and mixed runs, and eight
lookaside runs with memory latencies up to 1,000 cycles and bus errors) and
with 12 drawn inline job mixes with up to 80 percent backpressure. All 62
passed, and the largest latency over its bound in them was 0.41.

* The longest stretch without progress in any case run was 4,842 cycles
  (``overtake_five_layers``, seed 1009).
* The throughput command at seed 12 gave 38.96 cycles per vector per engine
  with 0 LLR mismatches and a ROB high-water mark of 53, and the client's
  lookaside command at seed 141 gave 43.09 cycles and ``DMA_RD_HWM`` 32.
* ``bus_error_decerr`` then set ``--seed 4`` in its arguments, which
  overrode the seed of the runner, so its runs at every seed were one run.
  Seeds 6 and 10, which also draw DECERR, passed when run directly. The
  case now names the response with ``--error-response decerr`` and takes
  the seed of the runner.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The bugs in this table are deliberate test bugs. Each was applied to a copy
under ``build/``, never to the product RTL or netlist, which has no such
switch. The second and third were applied to copies of the ``pra_rob`` and
``pra_egress`` netlists (see "Gate-level simulation"). Each command below was
run on the copy as given.

For the first, ``pra_sim`` was built in a copy of the tree, with the
harness that added E(v), by ``make sim``, after the generated stage wrapper ``build/stage_lib/pra_stage.sv`` of
the copy had been renamed and wrapped once more. The outer wrapper masks
``tok_valid_o`` and ``tok_ready_i`` of the stage for 5,000 cycles from the
first cycle in which the stage offers the token of group number 2, RE 5 with
depth 2, which is the token leaving the stage of depth 1. Only the first
such token after cycle N of the run is held, with N from the plusarg
``+plant_arm=N`` (0 when not given), and it is held once in the whole model.
An earlier form of this bug held ``tok_valid_o`` inside ``pra_stage_ctrl``
and failed the light-load command at cycle 9,877.

=====================================  ==========================================
item                                   value
=====================================  ==========================================
bug                                    the token of group 2, RE 5 held for
                                       5,000 cycles as it leaves the stage of
                                       depth 1
command, light load                    ``build/pra_sim --variant inline --seed 3
                                       --vectors 64 --gap 60``
result with the bug                    FAIL at cycle 9,878. Group 2 RE 5 on
                                       engine 1 was written 5,314 cycles after
                                       its dispatch against its B(v) of 3,767,
                                       and 5,313 cycles after its admission,
                                       with 1 vector ahead, against its E(v)
                                       of 1,498. 0 LLR mismatches
result without the bug                 PASS, largest latency 364 cycles, largest
                                       latency over B(v) 0.196 and over E(v)
                                       0.301
command, full load                     ``make throughput`` in the copy (4,096
                                       vectors, seed 11)
result with the bug                    FAIL, make stops with an error. The
                                       run ends at cycle 45,029. The token of
                                       group 2 was held from cycle 749. Group 2
                                       RE 5 on engine 1 took 5,293 cycles from
                                       admission, with 8 vectors ahead, against
                                       its E(v) of 3,578, and the vectors
                                       behind it failed E(v) as well. B(v) was
                                       met (largest latency over it 0.352). 0
                                       LLR mismatches, 43.73 cycles per vector
                                       per engine
command, full load, mid-run            the command of ``make throughput``
                                       with ``+plant_arm=20000``
result with the bug                    FAIL at cycle 44,997. The token of
                                       group 130 was held from cycle 20,336 and
                                       took 5,353 cycles from admission, with 8
                                       vectors ahead, against its E(v) of
                                       3,524. B(v) was met (0.342). 0 LLR
                                       mismatches, 43.70 cycles per vector per
                                       engine
result without the bug                 PASS (``make throughput`` below), largest
                                       latency over E(v) 0.301
bug                                    the reset pin (``RESETN``) of the flop
                                       ``out_count_q[0]`` in the ``pra_rob``
                                       netlist tied to 1'b1, so the flop keeps
                                       its X through reset
command                                ``make gls UNIT=pra_rob
                                       NETLIST=build/gls/planted/pra_rob.v``
result with the bug                    FAIL, 143 errors. ``out_valid_o`` is X
                                       from the first reset cycle, and the
                                       records read later carry X fields
result without the bug                 PASS, 266 cycles
bug                                    input A of the cell ``_3775_``
                                       (``AND2x2``) that drives TLAST of the
                                       ``pra_egress`` netlist tied to 1'b0, so
                                       TLAST never rises
command                                ``make gls-top UNIT=pra_egress
                                       GLS_TOP_NAME=planted_egress
                                       NETLIST=build/gls_top/planted/pra_egress.v``
result with the bug                    FAIL, 8 LLR stream protocol errors, the
                                       first at cycle 1,205 (group 8, RE 7,
                                       TLAST expected 1, seen 0). 0 LLR
                                       mismatches
result without the bug                 PASS, 3,487 cycles
=====================================  ==========================================

Under full load B(v) of a four-layer 64-QAM vector reaches about 20,000
cycles, so it misses the held token, while E(v) stays between about 3,300
and 4,400 cycles with 8 to 10 vectors ahead, so a hold shorter than about
4,000 cycles can still pass at full load. The throughput target is met with
the bug, so the bound is the only check that sees it.

The throughput run (``make throughput``, 4,096 vectors, seed 11) gives these
figures on commit be5194c, with four vector contexts per stage and three
group banks in ``pra_whiten``. The run took 1.4 minutes of wall time.

======================================  ===========================
figure                                  value
======================================  ===========================
LLR mismatches                          0 of 4,096 records
hard-decision BER                       9.70e-3 (model 9.56e-3)
cycles per vector per engine, average   39.02 against 45 (PASS)
cycles per vector per engine, worst     39.02
cycles per vector, all engines          9.76
input beats refused (TREADY low)        28,844 cycles for 10,240 beats
engine input queue full                 0 percent of the window
stage limit reached                     2,255 times over the engines
ROB high-water mark                     53
largest dispatch-to-write latency       518 cycles
largest latency over its bound B(v)     0.213
largest latency from admission          476 cycles
largest latency over its bound E(v)     0.301, with up to 10 vectors ahead
======================================  ===========================

The engine input queues were never full, so the engines did not set the
rate. The same run with four QPSK layers, K = 1 and l = 1
(``build/pra_sim --qam 4,4,4,4 --k 1 --segments 1`` with the other options
of ``make throughput``) gives 37.47 cycles per vector per engine, which puts
the limit of the group pipeline at about 150 cycles per group of 16. The
64-QAM run is 4 percent slower than that limit.

The per-stage figures of the same run follow. The estimate is the one of
the engine note's cycle budget, and the budget is 90 bank-cycles per vector
for a pair of banks at 45 cycles per vector.

==========  ==================  ==================  ==========  ==================
stage       survivors (model,   examined (model,    estimate    bank-cycles per
            RTL)                RTL)                            vector (budget 90)
==========  ==================  ==================  ==========  ==================
0           1.00, 1.00          14.92, 14.92        58          74.13
1           4.59, 4.59          45.37, 45.37        66          72.83
2           10.54, 10.54        89.39, 89.39        79          72.83
3           18.48, 18.48        144.64, 144.64      64          56.40
==========  ==================  ==================  ==========  ==================

At smaller groups the factorization sets the rate, as the group-pipeline
note predicts. We measured it with 256 vectors at seed 11 and the other
options of ``make throughput`` (``build/pra_sim ... --vectors 256 --group
N``) on commit be5194c.

==========  ======================  ===============================
group size  cycles per vector       cycles per vector per engine
==========  ======================  ===============================
1           148.54                  594.17
4           38.52                   154.08
16          11.66                   46.64
==========  ======================  ===============================

A run of eight 256-QAM layers at K = 64 and alpha 2 shows how far a long
job gets from the fixed watchdog of 20,000 cycles. We ran ``build/pra_sim
--variant inline --seed 3 --layers 8 --qam 256 --k 64 --alpha 2 --vectors
128`` with the watchdog derived from the jobs.

=====  ================  ================  ================  ================
seed   limit of 3        longest interval  longest stretch   derived
       reached           of one engine     without progress  watchdog
=====  ================  ================  ================  ================
3      120               7,966             7,922             1,284,542
11     120               8,712             7,373             1,296,246
=====  ================  ================  ================  ================

The fixed 20,000 cycles of the tests leave a margin of about 2.5 on this job.
Before the limit of three vectors was added, the same run with seed 3 went
16,384 cycles without progress. The derived watchdog is far above what the
runs show, because T(v) adds up the examined points of every PS block of a
depth. It is also above the cycle limit of the run (251,200), so the cycle
limit is what would stop a hang in this job.

Register map
------------

The registers note, ``include/pra_regs.h`` and the register block are
checked against each other in two steps.

``dv/py/test_register_map.py`` runs in ``make test`` of both builds. It reads
the register map, the status bits and the cause codes of the registers note,
the descriptor and status word tables of the interface note, and every line
of ``pra_regs.h``. It compares each offset, the position and width of each
field, the status bits, the cause, QAM and fill codes, the queue depth, the
descriptor offsets and the status word fields. A line of either file that it
cannot parse fails the test, as do a field without its macros and a macro
that matches nothing in the notes. Registers of one 32-bit field (the
counters and ``RING_BASE_LO`` and ``RING_BASE_HI``) need no field macro, and
the ring pointer and DMA burst masks serve every register that uses them.

The same test reads the RTL that fixes what software sees. From ``pra_csr``
it takes each register's offset, its access (from the write case, the
clearing writes and the push read), its writable bits, the bits that the read
mux returns, its reset value (zero when every flop behind the read is cleared
by reset, or an input), the status bit and counter indices, the ``BUILD``
concatenation and the slices that place the job fields in the staging
registers. It takes the cause codes from ``pra_job_check``, ``pra_csr`` and
``pra_dma_pkg``, the descriptor words and job fields from ``pra_dma_fetch``,
the status word from ``pra_dma_write`` and the configurations behind the two
``BUILD`` values from ``pra_pkg``, and compares all of them with the notes. A
pattern that it cannot find fails the test. The reset value of ``JOB_PUSH``
is not compared, because the register holds no value and every read makes a
push, and the test prints that it skipped it.

``dv/py/regmap.py --write`` writes what it parsed to
``dv/tests/cases/register_map.tsv``, one line per register with its offset,
access and reset value and one line per field. The test fails when the
committed table differs from the note. The top-level test ``register_map``
of each build gives that table to ``pra_sim --register-map``, which makes
the accesses below from reset, with no stream or AXI traffic.

==============  ===============================================================
registers       accesses and expected results
==============  ===============================================================
reset values    a read of each register but ``JOB_PUSH`` returns its reset
                value without PSLVERR. ``BUILD`` reads the value of the build,
                and the registers that show an input read 0, because nothing
                has run since reset
``ID``          a read at byte offsets 1, 2 and 3 returns the same value
RO, RO/WC       a write of all ones completes without PSLVERR, and the
                register still reads its reset value
RW              all ones reads back as the fields alone, then zero,
                0xA5A5_A5A5 within the fields, all ones in each byte lane
                alone on top of it, and zero again
unmapped        each of the 989 word offsets outside the map reads zero with
                PSLVERR, and a write to one completes with PSLVERR
``STATUS``      the first unmapped access sets ``APB_ERROR`` alone and a one
                clears it. After the others, a write of zero and a write of
                ones in the byte lanes without the bit leave it set.
                ``irq_o`` is low until ``IRQ_ENABLE.APB_ERROR`` is set and high
                at the next access, and low again after the bit is cleared
``JOB_PUSH``    a write pushes nothing. A read with the staging registers at
                reset is refused with PSLVERR and cause 1 (inline) or 12
                (lookaside), ``PUSH_CAUSE``, ``STATUS.PUSH_REFUSED`` and
                ``CNT_REFUSED`` follow, and a write clears the counter
``QUEUE``       a job of one antenna, one layer, one RE, K = 1, one segment
                and alpha and N0 of 1, placed by the field positions of the
                table, is accepted twice in the inline build with ``SEQ`` 0
                and 1, and ``QUEUE`` reads ``LEVEL`` and ``NEXT_SEQ`` of 1 and
                then 2. The lookaside build refuses it with cause 12
ring            from reset, ``ENABLE``, a tail of 0, a size of 1 and sizes
                written by byte are refused with PSLVERR and leave their
                register at 0. Sizes of all ones, 0xA5A5 and 2 are taken and
                0 is refused, a tail at the size or by byte is refused and 0
                is taken. With the ring enabled a size and a base write are
                refused, ``RING_CTRL`` takes writes by byte, and after it is
                cleared a tail of 1 is taken and a move back to 0 refused.
                ``STATUS.RING_REFUSED`` is set after each group and cleared
==============  ===============================================================

The RW loop leaves out ``RING_SIZE``, ``RING_TAIL`` and ``RING_CTRL``, which
follow the ring rules of the interface note (Lookaside descriptors) and are
checked after it. ``RING_HEAD`` stays 0, and the tail can only move forward,
so the tail of 1 is written last, with the ring disabled. The lookaside
harness fails the run on any AXI request during the check. A table line
that the harness cannot read fails the run before any access.

Lookaside harness
-----------------

The lookaside build is verified with ``build/pra_sim_lookaside``, a second
Verilator harness around ``pra_lookaside`` in ``dv/lookaside``. The client's
command ``build/pra_sim --variant lookaside ...`` runs it: ``pra_sim`` execs
``pra_sim_lookaside`` from its own folder with the same arguments, and exits
with code 2 and a message naming ``make sim-lookaside`` when it is missing.
The harness draws its groups with the stimulus of the inline harness, so the
same options give the same channels, samples, jobs and model results. It
shares the APB master, the job encoding and the record comparison as well.

Memory and layout
~~~~~~~~~~~~~~~~~

The AXI4 port is answered by a sparse memory model. Each of the five channels
stalls in P percent of cycles (``--backpressure P``): AWREADY, WREADY and
ARREADY drop at random, and RVALID and BVALID are held back. A response once
shown stays until it is taken. The first R beat of a burst is returned
``--mem-latency`` cycles after its AR, bursts return in order, W may arrive
ahead of its AW, and a write answered with an error leaves the memory
unchanged. The model is reset with the block and forgets every transaction
in flight, as the interface note requires of the memory system. In the first
cycle after a reset it holds ARREADY, AWREADY and WREADY high, so that a
valid raised in that cycle would be a transfer.

The ring is placed at a random 64-byte offset. Every descriptor gets a 64 KB
window of its own, with its channel and sample parts, LLR records and status
word each at a random 64-byte offset. With ``--near-4k`` the channel and
sample parts start one to three beats below a 4 KB boundary instead, so
their reads must be split there. The channel and sample parts hold the beats
that the inline harness would stream, with random values in the lanes at or
above ``n_rx``. The LLR and status buffers and the reserved descriptor bytes
start with random values.

Firmware
~~~~~~~~

After reset the harness reads ``BUILD`` (0x0140_8440), enables every
interrupt, reads ``JOB_PUSH`` once (it must be refused with PSLVERR and cause
12), programs ``RING_BASE`` and ``RING_SIZE``, writes a tail of 0, checks
that ``RING_HEAD`` reads 0 and sets ``RING_CTRL.ENABLE``. It then writes
descriptors into memory through the backdoor and advances ``RING_TAIL`` by
the batch (``--batch``, by default as many as the ring takes, at most
``RING_SIZE`` - 1 outstanding). ``RING_HEAD`` is polled every 8 cycles, and
freed slots are refilled, so the ring wraps while the DMA runs. With
``--starve N`` firmware waits for the ring to run empty and then for N idle
cycles before every refill.

With ``--first-write`` the access in the first cycle after every reset is a
write instead of the ``ID`` read, of ``IRQ_ENABLE`` (``irq-enable``, the
enable bits of the run with every unused bit set) or of ``RING_BASE_LO``
(``ring-base``, the low word of the ring base). It must be extended by one
cycle and complete without PSLVERR. Firmware then reads that register back
in place of its own write and expects the enable bits alone or the ring
base, which every descriptor read of the batch then uses.

Injected faults
~~~~~~~~~~~~~~~

One bus error is injected per run unless ``--bus-error none`` is given. It
hits the good descriptor in the middle of the last batch, and its kind is
drawn from the seed (``columns``, ``samples`` or ``write``) unless
``--bus-error`` names it.

==============  ===================================================  ==================================
kind            injection                                            expected
==============  ===================================================  ==================================
``columns``     error response on a random R beat of the channel     no RE, no LLR write, status with
                part                                                 ``BUS_ERROR`` and 0 records
``samples``     error response on a random R beat of the sample      exactly the REs whose beats all
                part                                                 precede it reach the core, no LLR
                                                                     write, status with ``BUS_ERROR``
``write``       error response on the B of a random LLR record       no LLR write issued after it,
                                                                     ``RECORDS`` counts the OKAY writes
``descriptor``  error response on the R beat of the descriptor read  no data read, no LLR write and no
                                                                     status write, ``RING_HEAD`` passes
                                                                     it, status buffer unchanged
``status``      error response on the B of the status write          job complete, status buffer
                                                                     unchanged, ``RING_HEAD`` passes it
==============  ===================================================  ==================================

The response is SLVERR on odd seeds and DECERR on even ones.

With ``--bus-errors N`` the run instead injects N errors in the last batch,
each on its own good descriptor drawn at random, with a kind drawn from all
five unless ``--bus-error`` names one, and SLVERR or DECERR drawn per error.
A read error falls on the first, the last or a random beat of a burst drawn
from the bursts of its part, and the harness fixes the beat when that burst is
issued, so it follows the DMA's own burst split. A write error falls on the
first, the last or a random record. These draws use a generator of their
own, so the rest of the stimulus is the same as without the option.

The end-of-run registers follow from the errors that were injected. Each
error counts one in ``CNT_BUS_ERROR``. An aborted job (``columns``,
``samples``, ``write``) and a skipped descriptor count in
``CNT_DESC_ERROR``, while a status write error does not, because its status
word has neither a cause nor ``BUS_ERROR``. A skipped descriptor has no
status write and does not count in ``CNT_DESC_DONE``. ``STATUS.BUS_ERROR``
is expected with any error and ``STATUS.DESC_ERROR`` with any aborted,
skipped or refused descriptor. Every error that was planned must have been
injected.

With ``--status-error-after-abort`` every job that a ``columns``, ``samples``
or ``write`` error aborts also gets an error response on its status write.
The interface note counts it as any status write error, so it adds one to
the expected ``CNT_BUS_ERROR`` and is timed by ``--irq-bus-error`` like the
first error, while the job counts once in ``CNT_DESC_ERROR``. The status
word must still carry ``BUS_ERROR`` and the records of the abort, and the
status buffer must keep its old contents.

Every
``--bad-descriptor`` option adds one refused descriptor after the first,
third, fifth and later good descriptors of the last batch. A refused
descriptor must issue no data read and no LLR write, and only its status
word is written.

=============  ==================================================  =======
option         variants, by turns                                  cause
=============  ==================================================  =======
``field``      K of 0, group size of 0, QAM code 5 on layer 0,     3, 5,
               K and group size both 0 (lowest cause wins)         8, 3
``align``      ``H_ADDR`` + 32, ``Y_ADDR`` + 16, ``LLR_ADDR`` + 8  11
``downlink``   ``DOWNLINK`` set                                    9
=============  ==================================================  =======

With ``--reset-mid`` the block and the memory are reset once half of the
sample words of the last descriptor of a first batch have been read. Firmware
then rebuilds the ring from index 0 for a second batch, which is checked in
full. Any read or write that touches a buffer of the first batch after the
reset fails the run.

``--reset-at`` places that reset in one phase of a job instead. The job is
drawn from the middle third of the first batch, so that other jobs run before
and after it, and the point inside the phase is drawn as well.
Both draws use a generator of their own.

===============  ==============================================================
phase            reset
===============  ==============================================================
``descriptor``   0 to latency - 1 cycles after the AR of the job's descriptor
                 read, before its R beat
``columns``      after 1 to all but one of the channel words have arrived
``samples``      after 1 to all but one of the sample words have arrived
``llr``          after the AW of 1 to all but one of the job's LLR writes
``status``       in the cycle after the AW of the status write, before its B
``abort``        0 to latency - 1 cycles after a read error that the harness
                 places on a drawn beat of the job's channel or sample part,
                 before the status write of the aborted job
===============  ==============================================================

The harness fails the run if the reset falls outside its phase, and it
prints the job, the descriptors finished and the bursts in flight at the
reset. Every reset of a run ends with an APB read whose access phase falls in
the first cycle after it.

With ``--irq-bus-error`` firmware enables only ``BUS_ERROR`` in
``IRQ_ENABLE``, and after every rise of ``irq_o`` it clears the status bit and
reads ``CNT_BUS_ERROR``. Each error response that counts must then find
``irq_o`` high exactly two cycles after its handshake, ``irq_o`` may rise in
no other cycle, and the counter must hold the error responses taken at least
two cycles before the access cycle of the read.

Checks
~~~~~~

On every cycle the harness checks the AXI4 master:

* ARVALID, AWVALID and WVALID low, and RREADY and BREADY low, in reset and in
  the first cycle after it, and PREADY low in the same cycles. The ``ID``
  read (or the write of ``--first-write``) whose access phase falls in the
  first cycle after reset must be extended by one cycle.
* RREADY and BREADY high in every other cycle.
* A valid held until its ready, with a stable payload on AR, AW and W.
* Every burst INCR with a size of 64 bytes, ID 0, a 64-byte aligned address,
  at most 256 bytes, and no 4 KB crossing. Writes and descriptor reads are
  one beat long, and WLAST marks the last beat.
* No read outside the ring and the channel and sample parts, and no write
  outside the LLR records and status words.
* A descriptor read only for a slot that firmware has handed over, and at
  most 8 descriptors held between their read and their status write.
* At most 32 data bursts in flight. Data of a job read after its descriptor,
  channel part before sample part, each in address order, and never before
  the data of an earlier job. Every word of a good job read exactly once.
* LLR records written in RE order, each once, with WSTRB on bytes 0 to
  bits - 1, and compared bit-exactly with the model.
* No ARVALID of a job's data read and no AWVALID of its LLR write rises
  later than the cycle after the error response of that job (the limit of
  the interface note, with no slack). The run prints the latest rise seen
  after an error response, and how many aborts came while the job still had
  reads or LLR writes to issue, which are the aborts that test the limit.
* With ``--irq-bus-error``, ``irq_o`` high two cycles after every error
  response and rising at no other time, and ``CNT_BUS_ERROR`` counting the
  error responses up to two cycles before each read of it.
* The status word written once per descriptor, in ring order, with WSTRB 0xF,
  only after every LLR write of the job has its B response, and equal to the
  expected ``CAUSE``, ``BUS_ERROR``, ``RECORDS``, ``SEQ`` (ring index modulo
  16) and ``DONE``.
* ``RING_HEAD`` never passes a descriptor whose status write lacks its B
  response, and never passes the tail.
* No AXI request in the 300 cycles after the ring has drained.
* Every vector within its latency bounds B(v) and E(v), taken from the
  engine ports as in the inline harness. The group of a vector is found
  by the sequence number of its descriptor, registered when the descriptor
  is read.

A run fails on an assertion in the RTL, any check above, an LLR mismatch, a
watchdog time without an AXI handshake or the overall cycle limit. The
watchdog is ``--watchdog`` when given, and otherwise the one the inline
harness derives from the jobs plus the memory latency. After the last status
write the harness reads the registers below.

=====================  ========================================================
register               expected
=====================  ========================================================
``CNT_VECTORS``        REs that reached the core, from the injected faults
``CNT_RETRY``,         totals of the model over the same REs
``CNT_FALLBACK``,
``CNT_DROPPED``,
``CNT_RANK_DEF``
``CNT_FRAMING``        0, because an abort is never a framing error
``CNT_REFUSED``        1, the push that firmware tries after reset
``CNT_BUS_ERROR``      the error responses that count, from the injected faults
``CNT_DESC_DONE``      descriptors of the batch
``CNT_DESC_ERROR``     refused descriptors plus the aborted one
``PUSH_CAUSE``         12
``RING_HEAD``          the tail
``DMA_RD_OUT``,        0
``DMA_WR_OUT``
``DMA_RD_HWM``         the high-water mark of read bursts in flight seen by the
                       harness, descriptor reads included
``STATUS``             exactly the bits of the events above, with
                       ``DESC_DONE`` and ``PUSH_REFUSED`` always set, and with
                       ``--irq-bus-error`` ``BUS_ERROR`` equal to ``irq_o``
``irq_o``              high exactly when ``STATUS`` has a bit of
                       ``IRQ_ENABLE`` set
=====================  ========================================================

Each run prints the LLR mismatch count, the hard-decision BER against the
model's, the descriptors written, refused and aborted, the read bursts in
flight (harness mark and ``DMA_RD_HWM``), and the cycles per vector per
engine. That figure is the window from the first AR to the last status write,
times 4 engines, over the vectors of good jobs. The harness also prints each
engine's own count and rate, read at ``vectors_o`` of the engine as in the
inline harness.

The memory model and its checks are also tested on their own, without the
RTL, by ``make lookaside-memory-test``. It covers in-order data under stalls,
the latency, 40 bursts in flight, write strobes, W ahead of AW, an error
response, and that the hold, ready, reset, burst length and 4 KB checks fire.

Options
~~~~~~~

The operating-point options of the inline harness (``--rx`` to ``--gain``,
``--seed``, ``--mmse``, ``--fill``, ``--watchdog``) keep their meaning.
``--vectors`` is replaced by ``--jobs`` times ``--group``.

================================  ===================================================
option                            meaning
================================  ===================================================
``--ring N``                      ring size in descriptors (16)
``--jobs N``                      descriptors per batch, refused ones included (8)
``--backpressure P``              stalls on every AXI channel, percent of cycles
``--mem-latency N``               cycles from AR to the first R beat (20)
``--bus-error KIND``              ``columns``, ``samples``, ``write``, ``descriptor``,
                                  ``status`` or ``none``
``--bus-errors N``                N errors on drawn descriptors, bursts and beats
``--error-response R``            ``slverr`` or ``decerr`` for the one injected error
                                  (by default SLVERR at an odd seed, DECERR at an even one)
``--bad-descriptor KIND``         ``field``, ``align`` or ``downlink``, repeatable
``--batch N``                     descriptors per tail write
``--starve N``                    let the ring run empty, then idle N cycles
``--near-4k``                     data parts just below 4 KB boundaries
``--min-in-flight N``             fail when fewer read bursts were ever in flight
``--reset-mid``                   reset in mid-job, then a fresh batch
``--reset-at PHASE``              reset in ``descriptor``, ``columns``, ``samples``,
                                  ``llr``, ``status`` or ``abort`` of a drawn job
``--irq-bus-error``               interrupt on ``BUS_ERROR`` only, cleared after
                                  each rise, with exact timing
``--status-error-after-abort``    an error on the status write of every aborted job
                                  as well
``--first-write REG``             ``irq-enable`` or ``ring-base``, written in the
                                  first cycle after each reset instead of the ``ID``
                                  read
``--register-map FILE``           the register check of FILE from reset, with no AXI
                                  traffic
``--collide REG``                 ``status`` or ``counter``, a clear of
                                  ``STATUS.BUS_ERROR`` or ``CNT_BUS_ERROR`` timed
                                  one or two cycles after each error response, with
                                  ``--irq-bus-error``
``--disable-mid N``               clear ``RING_CTRL.ENABLE`` N times in mid-traffic
``--doorbell-full``               rewrite ``RING_TAIL`` with its own value whenever
                                  firmware finds the ring full
================================  ===================================================

With ``--collide`` the harness keeps ``STATUS.BUS_ERROR`` and
``CNT_BUS_ERROR`` as the interface note gives them. The edge that ends cycle
t + 1 sets the bit and counts each error response of cycle t, a set wins
over a write-one-to-clear in the same cycle, and a counter cleared in that
cycle keeps the increment. Firmware's own clears after each interrupt enter
the same model. ``irq_o`` must equal the bit in every cycle, and every read
of ``CNT_BUS_ERROR`` must return the model's count. The harness sees an
error response in the cycle it is shown, because RREADY and BREADY are
always high, and puts the setup phase of the clear in that cycle or the
next, so its access phase falls in cycle t + 1 or t + 2 by turns. A clear
that would have to wait for an APB transfer under way is skipped and
counted, and a run with fewer than two clears at either offset fails. Each
clear is followed by a read of what it cleared.

With ``--disable-mid`` firmware clears ``ENABLE`` once a descriptor has
finished and at least two that it has handed over are still unread, and
again after every three more have finished. After every other clear it sets
the bit again at once. The others wait for a descriptor read in flight, and
after them firmware waits until every descriptor
already read has its status write and the bus has been idle for 300
cycles. At least one descriptor handed over must still be unread then, and
``RING_HEAD`` must read the slot after the last descriptor read. It then
sets ``ENABLE`` again, and the batch must finish as usual. The interface
note gives no latency for the stop, so the harness prints the descriptor
reads taken after the clearing write, and the latest rise of their ARVALID,
without judging them.

Test plan
~~~~~~~~~

``make test VARIANT=lookaside`` runs the tests below as ``build/pra_sim
--variant lookaside --seed $(SEED) --watchdog 20000`` followed by the line in
``dv/lookaside/tests/<name>.args``, together with the unit tests, the Python
checks and the memory model test. Unless a line says otherwise they use 64
antennas, four 64-QAM layers, K = 32, 16 segments, alpha = 0.25, 20 dB, groups
of 16 and a memory latency of 20 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Test
     - Stimulus
     - Shows
   * - ``bus_error_columns``
     - 6 descriptors, error on R in the channel part, 10 percent stalls
     - DR-13, group dropped whole, later jobs run
   * - ``bus_error_samples``
     - the same with the error in the sample part
     - DR-13, exact RE count after an abort
   * - ``bus_error_write``
     - the same with the error on the B of an LLR write
     - ``RECORDS`` after a write error
   * - ``bad_descriptors``
     - 6 good descriptors and one each of a field error, an alignment error
       and a downlink descriptor
     - DR-22, causes 3, 11 and 9, no data read, the ring goes on
   * - ``bad_fields``
     - 14 good descriptors in groups of 4, four field errors and three
       alignment errors
     - DR-22, causes 3, 5 and 8, lowest cause, every misaligned address
   * - ``ring_wrap``
     - a ring of 4 slots and 12 descriptors in groups of 8
     - wrap and refill with at most 3 outstanding
   * - ``ring_empty_refill``
     - 8 descriptors in batches of 2, 300 idle cycles with the ring empty
     - a DMA that idles on an empty ring and resumes on a tail write
   * - ``near_4k``
     - channel and sample parts just below 4 KB boundaries, 20 percent stalls
     - bursts split at 4 KB, read order across the split
   * - ``bursts_in_flight``
     - a memory latency of 400 cycles, 8 descriptors
     - at least 32 read bursts in flight, ``DMA_RD_HWM`` against the harness
   * - ``reset_mid_job``
     - reset while the last job of a first batch reads its samples,
       20 percent stalls, then a fresh batch
     - reset under traffic, first-cycle access, ring rebuilt from 0
   * - ``random_stalls``
     - 10 descriptors in groups of 8, 50 percent stalls, latency 5, one
       bus error of a kind drawn from the seed
     - random traffic, holds under stalls
   * - ``eight_layer_jobs``
     - eight 64-QAM layers, 4 descriptors
     - longer channel parts, recirculation behind the DMA
   * - ``rx16_mixed``
     - 16 antennas, QPSK, 256, 16 and 64-QAM layers at 24 dB
     - one beat per column with lanes 16 to 31 ignored, a 20-LLR record
       and its WSTRB
   * - ``client_command``
     - ``--ring 256 --jobs 40 --backpressure 30``
     - the client's command, with one bus error
   * - ``bus_error_descriptor``
     - 8 descriptors, error on the R beat of the middle descriptor, 10
       percent stalls
     - skipped descriptor without status write, ``RING_HEAD`` passes it,
       ``CNT_DESC_DONE`` one short, later jobs run
   * - ``bus_error_status``
     - the same with the error on the B of the status write
     - counted only, job complete, ``CNT_DESC_ERROR`` unchanged
   * - ``bus_errors_drawn``
     - 16 descriptors in groups of 8, 5 errors of drawn kinds on drawn
       descriptors and beats, 20 percent stalls
     - errors at any place of the ring and of a job, several per run,
       counters and ``STATUS`` summed over them
   * - ``bus_errors_samples_4k``
     - 12 descriptors, 4 sample-part errors on drawn bursts and beats, parts
       below 4 KB boundaries, 30 percent stalls
     - exact RE counts with the error at the ends of bursts split at 4 KB
   * - ``bus_errors_ring_wrap``
     - a ring of 4 slots, 12 descriptors in tail writes of 2, 4 drawn
       errors and a field error
     - skips and aborts while the ring wraps with few slots
   * - ``bus_errors_reset_mid``
     - reset in mid-job as in ``reset_mid_job``, then a batch of 10
       descriptors in groups of 8 with 3 drawn errors
     - error handling after a reset, counters and ``STATUS`` from 0
   * - ``bus_errors_in_flight``
     - eight layers, 12 descriptors, memory latency 400, 4 sample-part
       errors on drawn bursts and beats, 20 percent stalls, at least 32
       read bursts in flight
     - aborts with the read buffer full of later bursts, whose data must be
       dropped, exact RE counts
   * - ``all_fail``
     - 6 descriptors at alpha = 1/256
     - retries and nearest-point fallbacks behind the DMA, their records
       written
   * - ``bus_error_decerr``
     - ``bus_error_samples`` with ``--error-response decerr``, so that the
       memory answers DECERR at every seed
     - DR-13 with the other error response
   * - ``reset_descriptor_read``
     - ring of 4 slots, 20 descriptors of 4 REs, memory latency 200, reset
       while a drawn job's descriptor read is outstanding
     - reset in the descriptor fetch, 10 read bursts and an LLR write in
       flight at seed 3, ring rebuilt from 0
   * - ``reset_channel_read``
     - 16 descriptors in groups of 8, reset after a drawn number of a drawn
       job's channel words
     - reset in the channel read, 31 read bursts in flight at seed 3
   * - ``reset_sample_read``
     - the same with the reset in the sample read
     - reset in the sample read at a drawn word
   * - ``reset_llr_writes``
     - 32 descriptors in groups of 8, reset after a drawn number of a drawn
       job's LLR writes
     - reset in the LLR writes, 5 read bursts of later jobs in flight at
       seed 3
   * - ``reset_status_write``
     - 16 descriptors in groups of 8, reset between the AW and the B of a
       drawn job's status write
     - reset with the status write outstanding
   * - ``reset_abort_drain``
     - 16 descriptors in groups of 8, memory latency 50, reset while a
       drawn job of the first batch drains after a read error
     - reset while aborted data is still being dropped, 32 read bursts in
       flight at seed 3
   * - ``reset_status_bus_errors``
     - reset in a status write, then 12 descriptors with 4 drawn errors,
       interrupt on bus errors only
     - error handling and the interrupt timing after that reset
   * - ``bus_errors_interrupt``
     - 16 descriptors in groups of 8, 6 errors of drawn kinds, interrupt on
       bus errors only
     - ``irq_o`` two cycles after each error response, cleared and raised
       again
   * - ``bus_errors_descriptor_reads``
     - ring of 8 slots, 12 descriptors of 4 REs, 4 descriptor read errors on
       drawn descriptors
     - several skipped descriptors per ring pass, their interrupt timing
   * - ``bus_errors_status_writes``
     - the same with 4 status write errors
     - status write errors counted only, their interrupt timing
   * - ``abort_reaction_reads``
     - 12 descriptors of 16 REs, 5 channel-part errors on drawn bursts and
       beats, memory latency 2, so that the job still has bursts to issue
     - no AR of the job after cycle t + 1
   * - ``abort_reaction_writes``
     - 12 descriptors of 16 REs, 5 LLR write errors, 70 percent stalls, so
       that records wait for AW
     - no LLR AW of the job after cycle t + 1
   * - ``bus_errors_status_after_write_abort``
     - 12 descriptors in groups of 8, 4 LLR write errors on drawn
       descriptors, each followed by an error on the status write of the
       same job, interrupt on bus errors only, 20 percent stalls
     - the status write error of an aborted job counted and timed as a
       second error (8 in ``CNT_BUS_ERROR``, 4 in ``CNT_DESC_ERROR``)
   * - ``bus_errors_status_after_read_abort``
     - the same with 4 sample-part read errors
     - the same after read aborts
   * - ``reset_descriptor_read_first_write``, ``reset_abort_drain_first_write``
     - ``reset_descriptor_read`` and ``reset_abort_drain`` with
       ``--first-write irq-enable``
     - ``IRQ_ENABLE`` written in the first cycle after both resets and in
       use for the rest of the run, with the interrupt timing of
       ``--irq-bus-error`` in the second
   * - ``reset_llr_writes_first_write``, ``reset_status_write_first_write``
     - ``reset_llr_writes`` and ``reset_status_write`` with
       ``--first-write ring-base``
     - ``RING_BASE_LO`` written in the first cycle after both resets and
       used by every descriptor read of the batch
   * - ``register_map``
     - the register check, see "Register map"
     - every register from reset in the lookaside build, no AXI request
   * - ``collide_status_clear``
     - 24 descriptors of 4 REs, 12 drawn bus errors, interrupt on bus
       errors only, ``--collide status``, 20 percent stalls
     - a write-one-to-clear of ``STATUS.BUS_ERROR`` in the cycle that sets
       it leaves it set, one a cycle later clears it, and ``irq_o`` follows
       the bit in every cycle
   * - ``collide_counter_clear``
     - the same with ``--collide counter``
     - a clear of ``CNT_BUS_ERROR`` in the cycle of its increment leaves the
       increment, one a cycle later leaves 0
   * - ``ring_disable_mid``
     - 40 descriptors of 4 REs in a ring of 16, memory latency 100,
       ``ENABLE`` cleared four times, 20 percent stalls
     - descriptors already read finish, the rest stay unread while the ring
       is disabled, and the batch finishes after it is enabled again
   * - ``doorbell_full``
     - 24 descriptors of 4 REs in a ring of 8, memory latency 100, tail
       rewritten while the ring is full, 20 percent stalls
     - a doorbell that hands over nothing starts no descriptor read
   * - ``ring_refusal_tail_size``, ``_tail_back``, ``_size_enabled``,
       ``_size_busy``
     - a ring of 8 and 8 descriptors in groups of 8. Right after the first
       tail write, a tail at the size and at 0xFFFF, a tail moved back to
       the old tail and by one (and, once three descriptors are read, to one
       slot past the old tail, behind the fetch index), a size and base
       writes while enabled, or ``ENABLE`` cleared, a size write and
       ``ENABLE`` set again
     - RR-01, RR-05, PSLVERR and the register unchanged for each, then
       ``STATUS.RING_REFUSED``, and no descriptor read of a slot that was
       not handed over. ``_size_busy`` also resizes the drained ring
   * - ``ring_refusal_size_small``, ``_strobe``, ``_enable_small``,
       ``_base_low``
     - the same ring, with sizes of 1 and 0, sizes and tails written with
       PSTRB 0x1, 0x2 or 0xE, ``ENABLE`` and a tail before the size, or a
       base with bits 5:0 set
     - RR-02, RR-08, RR-09, the same checks. The base reads back aligned,
       and every descriptor read falls on a 64-byte slot

The throughput case of the requirements runs through the DMA as ``make
throughput-lookaside``: 4,096 vectors in 256 descriptors of 16 REs at 20 dB,
seed 11, a ring of 256 and a memory latency of 100 cycles (222 ns at 450
MHz), without a bus error. It prints the cycles per vector per engine against
the target of 45 and is kept out of ``make test`` for its run time.

Results
~~~~~~~

``make test VARIANT=lookaside SEED=3`` passed 43 of 43 tests (13 unit, 5
Python, the accuracy sweep, ``lookaside-memory-test`` and 23 top level) with
zero LLR mismatches, with the stage bound in place and before the reset-phase,
interrupt and reaction tests were added. Every vector of those top-level tests
met both latency bounds, with a largest latency over B(v) of 0.274 and over
E(v) of 0.303 (``ring_wrap``). The 35 top-level tests of the plan with the new
tests, and ``lookaside-memory-test``, passed with ``make run-top-<name>
VARIANT=lookaside SEED=3`` before the stage bound was added to the lookaside
harness. On an earlier four-engine design every test of the plan except
``client_command`` also passed with seeds 1, 2 and 4, run through
``pra_sim_lookaside`` directly, and those seeds were not repeated. Read
bursts in flight peaked at 32 in every run of that design, at a memory
latency of 20 cycles as well as at 400, and ``DMA_RD_HWM`` agreed with the
harness each time.

With the ring write rules, ``make test VARIANT=lookaside SEED=3`` passed 76
of 76 tests (14 unit, 6 Python, the accuracy sweep,
``lookaside-memory-test`` and 54 top level, the eight ``ring_refusal_``
tests among them), and ``make test VARIANT=inline SEED=3`` passed 80 of 80
on the same tree. Every write that the refusal tests expected to be
refused was refused, 17 in all, and ``ring_refusal_base_low`` read its base
back aligned. On a copy of the RTL whose tail check accepted any new tail
while the tail was at or above the head, ``ring_refusal_tail_back`` failed: the three writes went
through without PSLVERR, and the DMA then read ring slot 7, which had not
been handed over, and ran descriptor 0 a second time.

The throughput case (the command of ``make throughput-lookaside``, 4,096
vectors, seed 11, memory latency 100 cycles) gave these figures on commit
be5194c.

======================================  ===========================
figure                                  value
======================================  ===========================
LLR mismatches                          0 of 4,096 records
hard-decision BER                       9.70e-3 (model 9.56e-3)
cycles per vector per engine            39.26 against 45 (PASS)
vectors per engine                      1,024 each
window, first AR to last status write   40,202 cycles
read bursts in flight, high-water mark  33 (``DMA_RD_HWM`` 33)
high-water mark of data reads alone     32
largest latency over B(v) and E(v)      0.213 and 0.301
======================================  ===========================

The rate is within 1 percent of the 39.02 of the inline build, so the DMA
adds little. The first high-water mark counts descriptor reads as well. Data
reads alone reached the 32 that the DMA allows, and the harness fails a run
in which they exceed it.

The seven bus error tests (``bus_error_descriptor``, ``bus_error_status`` and
the five ``bus_errors_`` tests) passed with ``make run-top-<name>
VARIANT=lookaside`` (seed 3). Each also passed with seeds 1, 2 and 4, and
``bus_errors_drawn`` with seeds 5 to 9 as well, all run directly through
``build/pra_sim_lookaside``. Over the nine runs of ``bus_errors_drawn`` the 45 drawn errors fell 10 times on
a descriptor read, 9 times on a status write, 11 times on an LLR write, 8
times in a channel part and 7 times in a sample part, with both responses.
``--bus-errors`` puts one error on each drawn descriptor, so it never
places an error on the status write of an aborted job. The two
``bus_errors_status_after_`` tests cover that case.

The seven tests added for that case, for the write in the first cycle after
reset and for the register map passed with seeds 1 to 5, run alone through
``build/pra_sim`` with the arguments of ``make test``. In both status write
tests each status write error of an aborted job counted in
``CNT_BUS_ERROR`` and raised ``irq_o`` two cycles after its response, so at
seed 3 the counter read 8 after 4 aborts while ``CNT_DESC_ERROR`` read 4.
The register check made 1,294 accesses in 2,588 cycles, 989 of them to
unmapped offsets. All 42 top-level tests of the plan and
``test_register_map`` then passed with ``make run-top-<name>
run-py-test_register_map VARIANT=lookaside SEED=3`` on the final harness,
and the seven unit tests whose mains changed (``unit-pra_asort``,
``_chol``, ``_group``, ``_precode``, ``_precode_reduced``, ``_extend`` and
``_engine``) passed with ``make unit-<name> SEED=3``. ``make test
VARIANT=lookaside`` was not run as a whole.

The twelve tests added for resets in each phase, interrupt timing and the
reaction to an error response also passed with seeds 1, 2, 4 and 5, run
directly through ``build/pra_sim_lookaside``. Every reset fell inside its
drawn phase, and no request of an aborted job rose later than cycle t + 1.
The table gives what the two reaction tests and the interrupt test saw over
seeds 1 to 5.

=========================  ==================  ====================  ===============
test                       aborts with         runs with a request   ``irq_o`` timed
                           requests due        in cycle t + 1        at t + 2
=========================  ==================  ====================  ===============
``abort_reaction_reads``   11 on reads         5 of 5                25 of 25
``abort_reaction_writes``  20 on LLR writes    2 of 5                25 of 25
``bus_errors_interrupt``   6 on LLR writes     1 of 5                30 of 30
=========================  ==================  ====================  ===============

``CNT_BUS_ERROR`` matched in all 78 reads after a rise of ``irq_o``. The
same 15 runs gave the same counts again on commit be5194c.

In the older bus error tests the job had almost always issued all its reads
before the error response arrived, so their reaction check rarely had a
request left to hold back. ``abort_reaction_reads`` reads with a memory
latency of 2 cycles for that reason.

CI time
-------

``.ci/run`` installs the packages it uses and then runs every check of CI.
Each check writes its own log, and any failure fails the run. The checks
run side by side as follows:

* lint, the elaboration of both builds and the proofs start at once in the
  background. The inline elaboration runs before the lookaside one, because
  the run of each top takes 8 to 9 GB;
* ``make test-build`` compiles both harnesses, the stage libraries, every
  unit testbench and the model tools in one parallel make;
* the mutants start next in the background, on a warm compiler cache, and
  ``make coverage`` beside them in ``build/cov``. Both run at a lower
  priority (``nice``), because the elaboration of the two tops is the
  longest path of the run;
* ``make test VARIANT=inline SEED=3`` and then ``VARIANT=lookaside`` run.
  They run one after the other because both run the unit and Python tests,
  which write into the same build folders;
* every status is collected, and the logs are printed with the wall time
  and exit status of each check (``build-times.log``).

Each test list keeps its results in ``build/results_<variant>``, and the
top-level tests come first in the list so that ``make test`` alone also
starts the harness build before the unit builds.

C++ builds
~~~~~~~~~~

Verilator schedules the code of every concurrent assertion per instance, so
a flat model of the four-engine top carried sixteen copies of the depth
stage and 128 of the sorter, about 242 MB of C++. We verilate ``pra_stage``
once with ``--lib-create`` (``dv/stage_lib.mk``) and link it into
``pra_sim`` and the engine testbench, where the DPI wrapper that Verilator
writes takes the place of ``rtl/pra_stage.sv``. The top model is now 29.5
MB of C++ in 32 files, and its verilation takes 22 seconds. The harness
still reads the engine ports by name, because ``pra_engine`` stays in the
top model. The top-level tests printed the same output, byte for byte, as
the flat build when the library was introduced.

Verilator's own hierarchical mode (``--hierarchical`` with ``hier_block``)
stops with an internal error in version 5.052 as soon as a hierarchical
block has a struct type parameter, and every block of the engine has one.
The wrapper checks at elaboration that the top gives the stage a
configuration that differs from ``FullCfg`` only in the fields that
``derive_cfg`` sets, which the stage does not read. Any other configuration
fails the build. We did not make the engine a library as well, because the
top harness now builds in about 3 minutes at ``-j3`` on the loaded machine
and no longer sets the length of the run.

The other build settings:

* generated code is compiled at -O1 and its constructors at -O0;
* Verilator's default ``--output-split`` already splits the models into
  files of about 1 MB, which the nested makes compile in parallel;
* ccache keeps the Verilator runtime and unchanged model files once for
  every unit, coverage and mutant build of the tree;
* a nested build (``verilator --build`` of a unit testbench, the make of a
  harness or stage library) takes its jobs from the job server of the make
  that starts it, so ``make -jN`` keeps to N compiles in all. Run alone, a
  build starts ``JOBS`` compiles of its own. ``make test-build`` used to
  build one target after the other, which left most cores idle during the
  verilation of each unit.

Elaboration
~~~~~~~~~~~

``make elab`` must show that Yosys reads the whole design and finds no
unintended latch, combinational loop, undriven or multiply driven net. A
flat run of a one-engine wrapper of the top took 15 to 20 CPU minutes at
about 7 GB. Every pass grows with the flat size of the design, and more than
half of it is the 32 copies of ``pra_asort`` and 64 of ``pra_psk`` in the
four stages of the engine. ``check`` was also slow for a second reason, which
``perf`` showed on a run of ``pra_llr`` alone: more than 90 % of its time
went into ``SigSpec::unpack``. ``check`` copies the whole port for every
edge it adds to its loop graph, and slang turns every indexed array into a
memory whose asynchronous read ports are up to thousands of bits wide, so
the cost grew with the square of the port width. Read with
``--no-implicit-memories``, the same run took 3 CPU seconds instead of more
than 42.

The checks stay as they were. What changed is how much of the design each
Yosys run holds and how arrays are read (``syn/elab.tcl``):

* Each run reads its top with ``read_slang --keep-hierarchy --no-proc
  --no-implicit-memories`` at the shipped configuration (four engines) and
  turns the units listed for it into black boxes before ``proc``. slang
  refuses a black box with type parameters, so the bodies are still read,
  but nothing else is done with them. Arrays become registers and
  multiplexers, which ``check`` follows bit by bit. The run of
  ``pra_stage`` keeps slang's memories (``ELAB_MEMORIES``), because its
  arrays are mostly the sorter banks, and as registers they tripled its
  memory and doubled its time.
* The rest of the run is flattened and lowered with ``proc``. The run then
  asserts that no ``$dlatch``, ``$adlatch`` or ``$dlatchsr`` cell is left,
  splits ``$demux``, ``$bmux`` and the simple cells into gates
  (``demuxmap``, ``bmuxmap``, ``simplemap``, which keep every connection)
  and runs ``check -assert`` (undriven bits, multiple drivers, combinational
  loops). Connections to a black box are checked in the parent, where its
  port directions are known.
* ``pra_inline`` and ``pra_lookaside`` are checked with their four engines
  emptied, ``pra_engine`` with its four stages emptied, and ``pra_stage``
  in full (eight sorters, eight PS blocks and the PC block). The engines are
  identical instances from the generate loop of ``pra_core``, and so are the
  stages of an engine. Each emptied unit is therefore checked once, by its
  own run at its default parameters, which are the ones its parent passes in
  the inline build. The engines of the lookaside build get
  ``FullLookasideCfg``, which differs from ``FullCfg`` only in ``variant``,
  and only ``pra_csr`` reads that field.
* The loop check cannot see through a black box. The run of an emptied unit
  therefore asserts that no output is reached from an input (other than
  ``clk_i`` and ``rst_ni``, which no logic drives) through combinational
  cells alone, except the outputs listed in ``ELAB_PATHS``. The parent
  asserts that the combinational fan-out of those listed outputs reaches no
  input of an emptied unit and, when the parent is emptied in turn, none of
  its own outputs. No loop can then pass through an emptied unit. The only
  listed outputs are ``retry_o`` and ``fallback_o`` of ``pra_stage``, which
  feed the engine's counters.
* Yosys ``select`` does not count an asynchronous array read as
  combinational. The fan-out is therefore also taken through
  ``$memrd_v2`` cells, in up to four rounds, and the run fails if a fifth
  round would still add to it. slang reads every array with asynchronous
  read ports and separate registers, so a synchronous read is never crossed.
* ``opt_clean`` is not run, so ``check`` also looks at logic that nothing
  reads.
* A run that fails, crashes or leaves no status fails ``make elab``, and an
  emptied unit without a run of its own stops the Makefile.

A variable that is never assigned is read by slang as its default value, so
``check`` sees a constant driver and does not report it. Verilator's
``UNDRIVEN`` warning in ``make lint`` covers it. An undriven net (``wire``)
is reported by ``check``.

The path rule works per wire, not per bit, so it can reject a design with
no loop. It passes on the present design. A unit that is emptied at a
parameter set other than its defaults would be checked at the wrong
configuration, so a new entry in ``ELAB_EMPTY_<top>`` needs the same
argument as above. We also tried emptying the large units of the top
(``pra_precode``, ``pra_chol``, ``pra_whiten``, ``pra_csr``, ``pra_ingress``
and ``pra_egress``). Each has outputs that follow an input within the cycle,
so each would need its own list of paths, and we kept them in the top runs.

To show that every run still finds each kind of fault, we planted faults in
copies of the tree and ran the one run that holds each of them. These are
deliberate test faults and are not part of the repository. Every planted
fault failed its run:

=====================================  ================  ==============================
fault and place                        run               reported as
=====================================  ================  ==============================
latch (``always @*`` with an ``if``)   ``pra_stage``     ``$dlatch`` left after
in ``pra_psk``                                           ``proc``
latch in ``pra_engine``                ``pra_engine``    the same
loop of two gates in ``pra_asort``     ``pra_stage``     logic loop
loop of two gates in ``pra_engine``    ``pra_engine``    logic loop
loop through an array read in          ``pra_stage``     logic loop
``pra_asort`` (memories kept)
loop through an array read in          ``pra_engine``    logic loop
``pra_engine``
undriven ``wire`` read by a gate in    ``pra_stage``     used but has no driver
``pra_stage_ctrl``
undriven ``wire`` in ``pra_engine``    ``pra_engine``    used but has no driver
net with two drivers in ``pra_fetch``  ``pra_stage``     multiple conflicting drivers
net with two drivers in ``pra_llr``    ``pra_engine``    multiple conflicting drivers
``examined_valid_o`` of the stage      ``pra_stage``     path assertion
also driven by ``tok_ready_i``
the same path through an array read    ``pra_stage``     path assertion
``retries_o`` of the engine also       ``pra_engine``    path assertion
driven by the ``retry_o`` of a stage
=====================================  ================  ==============================

Before the last two rules were added, the array read path and the
``retry_o`` path both passed. No fault was planted in the runs of the two
tops, which take 8 to 9 GB each. They use the same script and the same
checks.

Measurements
~~~~~~~~~~~~

The figures come from one 8-core machine that other builds shared during
every run (load average 12 to 20), so wall times are longer than on an idle
machine, and CPU minutes (user plus system) are the better guide. Every
command ran with ``JOBS=3``, some of them beside each other.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Command
     - Wall
     - CPU
     - Peak memory
   * - ``make lint``
     - 7.1 min
     - 4.2 min
     - 1.5 GB a run
   * - ``make elab VARIANT=inline``
     - 7.9 min
     - 3.8 min
     - 8.7 GB
   * - ``make elab VARIANT=lookaside``
     - 8.6 min
     - 3.2 min
     - 7.8 GB
   * - ``make test-build``, before it ran in parallel
     - 15.0 min
     - 15.0 min
     - 0.6 GB a compile
   * - ``make test VARIANT=inline SEED=3``, built
     - 5.3 min
     - 4.1 min
     - 0.3 GB
   * - ``make test VARIANT=lookaside SEED=3``, built
     - 1.5 min
     - 1.2 min
     - 0.1 GB
   * - ``make coverage``
     - 15.9 min
     - 24.8 min
     - 0.5 GB a compile

The elaboration runs, one by one:

=================  ==============  =======  ===========  =======
run                emptied         CPU      peak memory  wall
=================  ==============  =======  ===========  =======
``pra_inline``     ``pra_engine``  3.0 min  8.7 GB       7.9 min
``pra_lookaside``  ``pra_engine``  3.2 min  7.8 GB       8.6 min
``pra_engine``     ``pra_stage``   0.2 min  0.5 GB       0.4 min
``pra_stage``      none            0.6 min  1.9 GB       1.3 min
=================  ==============  =======  ===========  =======

CI runs
~~~~~~~

We timed ``.ci/run`` on clean clones with ``CI=true``, an empty ``HOME``
and no standard input. The first three runs were on an earlier tree, before
the engine fixes and the block splits of the synthesis work were merged,
and the fourth before the register copies, the stitched timing and the
gate-level simulation. The run of 3e0c39c followed the verification
closure, and the run of e7dc330 is on the tree as it stands. Other
builds and syntheses shared the machine during the first four runs (load
average 13 to 35 in the first, 5 to 25 in the second and third, 3 to 8 in
the fourth), so the times are longer than on a machine of its own. During
the last run the machine had little other work, and the 5- and 15-minute
load averages read 4.6 and 6.6 just after it. Each figure is the wall time of one check
from ``build-times.log``, and the checks overlap as described above.

.. list-table::
   :header-rows: 1
   :widths: 28 9 9 9 9 9 9 9 9

   * - Check
     - First run
     - Second run
     - Third run
     - Fourth run
     - Fifth run
     - Run of 3e0c39c
     - Run of e7dc330
     - Run of a6b4d2b
   * - ``make lint``
     - 10.3 min
     - 5.0 min
     - 3.9 min
     - 1.7 min
     - 2.1 min
     - 4.7 min
     - 10.8 min
     - 17.4 min
   * - ``make elab VARIANT=inline``
     - 20.3 min
     - 7.6 min
     - 5.3 min
     - 2.9 min
     - 3.7 min
     - 7.8 min
     - 17.0 min
     - 26.2 min
   * - ``make elab VARIANT=lookaside``, after the inline one
     - 5.3 min
     - 2.8 min
     - 2.4 min
     - 1.9 min
     - 2.0 min
     - 3.8 min
     - 4.3 min
     - 6.0 min
   * - ``make formal``
     - 4.4 min
     - 2.2 min
     - 1.5 min
     - 0.7 min
     - 0.8 min
     - 8.1 min
     - 9.8 min
     - 15.9 min
   * - ``make test-build``
     - 10.0 min
     - 4.9 min
     - 3.6 min
     - 1.7 min
     - 1.9 min
     - 5.9 min
     - 13.1 min
     - 21.5 min
   * - ``make test VARIANT=inline SEED=3``
     - 8.7 min
     - 2.1 min
     - 1.1 min
     - 1.0 min
     - 1.2 min
     - 2.3 min
     - 4.5 min
     - 6.3 min
   * - ``make test VARIANT=lookaside SEED=3``
     - 0.9 min
     - 0.4 min
     - 0.4 min
     - 0.2 min
     - 0.2 min
     - 0.5 min
     - 1.3 min
     - 2.3 min
   * - ``make mutants``
     - 11.2 min, failed
     - 9.6 min
     - 6.8 min
     - 3.3 min
     - 3.8 min
     - 15.3 min
     - 33.1 min
     - 26.6 min
   * - ``make coverage``
     - 15.1 min
     - 11.6 min
     - 8.4 min
     - 4.8 min
     - 5.7 min
     - 13.9 min
     - 31.7 min
     - 24.7 min
   * - ``.ci/run`` in all
     - 25.7 min, failed
     - 16.5 min, passed
     - 12.0 min, passed
     - 6.6 min, passed
     - 7.6 min, passed
     - 21.2 min, passed
     - 46.2 min, passed
     - 48.5 min, passed

The first run failed in ``make mutants`` alone. M08 and M27 had lost their
lines when the whitening unit got three group banks and the stage sequencer
was rewritten, and a row whose line is gone fails the target. Both rows
were replaced by new draws (M38 and M37), which their unit tests kill
(``dv/mutants/run.sh "M37 M38"``). Both later came back as M55 and M58 on
the lines that now do their jobs ("Mutants"). The second and third runs passed, with
``top-engine_reset_mid`` as the one known failure of that tree.

The fifth run passed every check in 7.6 minutes: 73 inline and 43 lookaside
tests passed with no known failure, both elaborations and the six proofs
passed, 29 mutants were killed with 2 waived and 3 open, and coverage was
98.7 % of lines (2,696 of 2,732), 97.7 % of branches (1,928 of 1,974) and
66 of 66 cover points. The mutants and the coverage build, which run at a
lower priority, were the last to finish.

The run of commit 3e0c39c followed the proofs, mutants and tests of the
verification closure. It passed in 21.2 minutes: 74 inline and 56 lookaside
tests passed with no known failure, both elaborations and the 12 proofs
passed, 40 mutants were killed, 3 proved equivalent, 2 waived and 3 open,
and coverage was 98.7 % of lines, 97.7 % of branches and 66 of 66 cover
points. The mutants took longest, mostly in the equivalence proofs. Two
throughput runs shared the machine during its first 10 minutes.

The run of commit e7dc330 passed in 46.2 minutes: 78 inline and 64
lookaside tests passed with no known failure, both elaborations and the 33
proofs passed, 41 mutants were killed, 5 proved equivalent, 2 waived and
none open, and coverage was 98.7 % of lines, 97.7 % of branches and 66 of
66 cover points. Two layouts, a netlist library verilation and other
builds shared the machine throughout (load average about 17 to 28), so
every check took two to three times as long as in the run of 3e0c39c. Two
earlier runs on the same machine failed in ``make coverage``, because each
unit testbench was built inside the 900 s limit of its test. The limit
stopped 12 of the 14 unit builds in a run of commit 0a0985c at a load
average of about 35, and the ``pra_engine`` build in a run of commit
785b76c. Since commit e7dc330 the testbench is built before the limit
starts. The first of the two runs also failed in ``make formal``, where the
``slot2`` task of the DMA read proof ran past its limit, then 900 s.

The run of commit a6b4d2b passed in 48.5 minutes: 80 inline and 76
lookaside tests passed with no known failure, both elaborations and the 33
proofs passed, 46 of the 53 mutants were killed, 5 proved equivalent, 2
waived and none open, and coverage was 98.7 % of lines, 97.7 % of branches
and 66 of 66 cover points. Syntheses of the units shared the machine
throughout, and two layouts its first 33 minutes (load average about 13 to
29).

The CPU time of the CI runs was not measured. The CPU minutes of the
Measurements table come from separate runs on the loaded machine, so they
do not add up to the wall time of a CI run.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.sh``. Each row of
``dv/mutants/mutants.tsv`` is applied to its own copy of the tree under
``build/mutants``, and the row's unit test is built and run in that copy.
The row's line is looked up by its text nearest to the recorded line
number, so a row follows its line when the file is edited. A row is killed
when its test fails, including by the testbench's cycle watchdog. A row that
does not build or whose line is gone fails the target.

A row that survives its test is counted as follows:

* waived, when it is listed in ``dv/mutants/waivers.tsv`` with a reason (M02
  and M13, the two waivers allowed);
* open, when it is listed in ``dv/mutants/open.tsv`` with a reason. Open rows
  are known issues and do not fail the target;
* equivalent, when its proof in ``dv/mutants/equiv`` passes within
  ``EQUIV_TIMEOUT`` seconds (1,800 by default);
* survived otherwise, which fails the target.

``dv/mutants/run.sh "M10 M23"`` runs some rows only, and
``dv/mutants/run.sh --prove M42`` runs the proof of one row without its
test.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.sh UNIT COUNT SEED TEST FILE...`` shuffles the lines of
the files with ``shuf``, seeded from SEED, and applies one fault from
``dv/mutants/operators.txt`` to each line it takes. Comments, declarations,
assertions and lines already in the table are skipped. A line is a control
line when it names a handshake, state, counter, pointer, enable or similar
signal (the pattern is in the script), and a data line otherwise. A draw
takes half of its lines from each class, or every line from one class with
``CLASS=control`` or ``CLASS=data``. New rows are committed before they are
run.

The first draws gave the odd row of each unit to control. Five rows were
later replaced by draws of one row each, which the script takes from control
lines, so three data rows gave way to control rows (see "Rows that came
back" below). This left 24 control and 10 data rows. We then drew 14 data
rows with seed 5, as many for each unit as it had control rows over data
rows:

.. code-block:: sh

   export CLASS=data
   dv/mutants/draw.sh whiten 3 5 pra_whiten rtl/pra_ctx_store.sv rtl/pra_dispatch.sv
   dv/mutants/draw.sh engine 3 5 pra_engine rtl/pra_engine.sv rtl/pra_stage.sv
   dv/mutants/draw.sh extend 2 5 pra_extend rtl/pra_extend.sv rtl/pra_ps.sv \
     rtl/pra_pc.sv rtl/pra_psk.sv rtl/pra_cordic.sv
   dv/mutants/draw.sh chol 2 5 pra_chol rtl/pra_chol*.sv
   dv/mutants/draw.sh egress 1 5 pra_egress rtl/pra_egress.sv
   dv/mutants/draw.sh fetch 1 5 pra_engine rtl/pra_fetch.sv
   dv/mutants/draw.sh ingress 1 5 pra_ingress rtl/pra_framer.sv rtl/pra_ingress.sv
   dv/mutants/draw.sh llr 1 5 pra_engine rtl/pra_llr.sv rtl/pra_llr_leaf.sv \
     rtl/pra_llr_scale.sv rtl/pra_llr_table.sv

``pra_asort.sv``, ``pra_stage_ctrl.sv`` and the ``pra_whiten*.sv`` files
were left out of this draw because their lines were being rewritten at the
time. The sorter has no other file, so its row went to the factorization,
the largest of the other units. The generated tables
(``pra_ring_table.sv``, ``pra_rsqrt_table.sv``) are not drawn from.

A row leaves the table only if it does not build or its line is gone. A
line that is rewritten while its job stays in the design is not gone. The
row then moves to the line that does the job now, with the same fault. The
table holds 53 rows, 26 control and 27 data.

Rows that came back
~~~~~~~~~~~~~~~~~~~

Five rows left the table when their lines were rewritten, and each was
replaced by a new draw. The fault of a row was never changed. We compared
every committed version of the table, and only recorded line numbers
moved. None of the five was ever listed as open or waived, but whether each
was killed before it left was not recorded. We therefore added all five
back as extra rows, each with its original fault on the line that now does
the same job, and kept the draws that had replaced them.

=====  ====  ===================================  ===========  ============================  ==================================
row    was   left when                            replaced by  line today                    result
=====  ====  ===================================  ===========  ============================  ==================================
M54    M07   the context arbiter was rewritten    M32          ``rtl/pra_whiten_rr_arb.sv``  killed, assertion
             with two find-first-set steps                     26                            ``grant_is_request_a``
             (48c8576)
M55    M08   the whitening unit got three group   M38          ``rtl/pra_whiten.sv`` 337     killed, watchdog of
             banks (c52aaf7)                                                                 ``unit-pra_whiten``
M56    M16   the PSK walk was rewritten for the   M24          ``rtl/pra_psk.sv`` 531        killed, first report after reset
             two-chain walk (439a077)
M57    M18   the sorter's write stage S3 was      M39          ``rtl/pra_asort.sv`` 536      killed, first read after reset
             removed (352b63e)
M58    M27   the stage sequencer got four vector  M37          ``rtl/pra_stage_ctrl.sv``     killed, watchdog of
             contexts (3d6ce22)                                459                           ``unit-pra_engine``
=====  ====  ===================================  ===========  ============================  ==================================

The old line and the fault of each row:

* M54. The old search loop took the first request from ``start_q`` on,
  under ``!grant_valid_o && req_i[index]``, and the fault made the ``&&``
  an ``||``. The search is now two find-first-set steps, and a request
  enters it through the mask ``upper``, so the same fault goes on the
  ``&&`` of ``upper[index] = req_i[index] && (index >= 32'(start_q))``.
* M55. The old one-bit write bank toggled with ``wr_bank_q <=
  !wr_bank_q``, and the fault dropped the negation. The write bank now
  steps through three banks, so the fault drops the step and leaves
  ``wr_bank_d = wr_bank_q``.
* M56. The old line ``if (side_q == SidePlus)`` chose the side whose count
  and limit advance after a compare, and the fault made it ``!=``. A side
  now advances its count and tests its limit when its point is selected,
  under ``if (side == SidePlus)``, and that line takes the fault. The other
  half of the old block, turning a side off when its point fails the
  compare, is now driven by ``plus_pending`` (line 379), which has no row.
* M57. The write moved from S3 to S2, and its bank hit moved with it
  (``wr_hit = s2_write && (s2_bank == 1'(b))``). The fault makes the
  ``==`` a ``!=`` as before.
* M58. The old sequencer had two entries, and ``out_vid`` chose the entry
  on offer at the output. The fault swapped the constant ``1'b1`` for
  ``1'b0``, so the offer stayed on entry 0. The four contexts now leave in
  order and ``head_q`` chooses the context on offer (``tok_valid_o`` and
  ``tok_o``). The same swap on its advance (``head_q <= head_q + 1'b1``)
  keeps the offer on context 0.

Each row keeps the class of its first draw. By the pattern of the draw
script the line of M57 would now be a data line, and the other four lines
are of the class of their old lines.

Proofs
~~~~~~

A proof reads the tree as ``gold`` and the mutated copy as ``gate``. Every
proof matches the registers and outputs of the two designs by name and
shows that equal registers and inputs give equal outputs and next states,
so the two designs stay equal from any common start state, reset or not.

=====  ========================  ===========================  ==============================  ======
row    module and configuration  tool                         assumption                      result
=====  ========================  ===========================  ==============================  ======
M10    ``pra_gram``, full        Yosys miter and SAT          none                            PASS
       configuration, RAMs and
       MAC lanes cut
M23    ``pra_chol_matrix``,      eqy, SAT strategy, depth 2   none                            PASS
       ``Layers`` = 1
M25    ``pra_stage_ctrl``,       Yosys equivalence passes     every offered configuration     PASS
       full configuration                                     is accepted
M42    ``pra_ctx_store``,        Yosys equivalence passes     ``load_slot_o`` is read only    PASS
       full configuration                                     with ``load_ready_o``, checked
                                                              by ``slot_only_on_load_a``
M53    ``pra_llr_scale``         eqy, SAT then ABC PDR,       none                            PASS
                                 depth 2
=====  ========================  ===========================  ==============================  ======

Notes on the proofs:

* M10 holds only because ``max_layers`` equals ``MaxLayers``. With fewer
  layers the entries of ``gram_o`` above ``max_layers`` would keep the
  default of ``gram_d``, which the mutant sets to ones. No configuration in
  ``pra_pkg`` or in a testbench builds ``pra_gram`` with fewer layers, so
  no test can kill the row. ``pra_gram`` reads only ``max_layers`` and
  ``max_rx`` of its configuration, and both builds give it 8 layers and 64
  antennas, so the proof reads it at ``FullCfg``.
* ``dv/mutants/equiv/M10.ys`` keeps the channel RAMs and the MAC lanes as
  black boxes. In each copy it then turns every flip-flop, memory and
  instance into a current-state input and a next-state output (``expose
  -evert -evert-dff``), and asserts that no state is left. The miter of
  the two copies is combinational. ``opt`` merges the logic they share, and
  SAT shows that no inputs and state make an output, a next state or a
  wire of the two copies differ. The script took 2.9 minutes and 1.1 GB
  on its own, and ``dv/mutants/run.sh --prove M10`` took 6.2 minutes on
  the loaded machine.
* The same script fails, as it should, on a copy of the mutant that also
  drops the line ``gram_d.exp = exp_q``, so that the ones of the default
  reach ``gram_o``.
* Earlier attempts at M10 matched the registers and left every point to a
  SAT call of its own. Two eqy runs were stopped after 7 and 38 minutes, and
  ``equiv_simple`` proved about 60 of 22,979 points a minute. Neither
  finished.
* M23 changes ``sat_x``, a function whose result does not depend on
  ``Layers``, and one layer is the smallest configuration that uses it.
  The same eqy run with ``sat_x`` returning ``WideMin`` at the top instead
  fails, as it should.
* M25 uses the condition of the assertion ``sort_cfg_ready_a`` as an
  assumption (``dv/mutants/equiv/pra_sort_cfg_assume.sv``, bound into
  ``pra_stage_ctrl``), and that assertion runs in every engine and
  top-level run. ``cfg_accept`` and ``cfg_all`` are left out of the
  matching, because they differ while no configuration is on offer, where
  nothing reads them. Without the assumption the same script fails on
  ``fetch_valid_o`` and ``root_valid_o``.
* M42 compares ``load_slot_o`` only in cycles with ``load_ready_o``
  (``dv/mutants/equiv/pra_ctx_store_slot_view.sv``). In ``pra_whiten``
  only ``slot_q`` takes ``load_slot_o``, and the assertion
  ``slot_only_on_load_a`` at the end of ``pra_whiten`` checks that no bank
  of ``slot_q`` changes after a cycle without an accepted load
  (``load_valid`` and ``load_ready``). It runs in the unit tests of
  ``pra_whiten`` and ``pra_group`` and in every top-level run of both
  builds. The assertion
  compares values, so it cannot see a write of the slot a bank already
  holds. That case rests on ``slot_q`` having one write in the RTL.
* On a copy of ``pra_whiten`` that stores the slot whenever ``load_valid``
  is high, ``slot_only_on_load_a`` fails in the first group of
  ``unit-pra_whiten``.
* M53 saturates a value of exactly 127 to 127. Partitions with a
  multiplier go to ABC's PDR after 3 seconds of SAT, because SAT does not
  finish on two copies of a multiplier and ABC merges them.
* An eqy run of M25 with the assumption bound in failed on
  ``fetch_valid_o``, ``root_valid_o`` and ``cfg_done_q``, which are equal
  only under the assumption, so eqy does not apply it within a partition.
  M25 and M42 therefore use the Yosys equivalence passes (``equiv_make``,
  ``equiv_simple``, ``equiv_induct -set-assumes``) on the whole module.

Results
~~~~~~~

The rows drawn from data lines, each run against its unit test:

=====  =================================  ==========================================
row    line                               result
=====  =================================  ==========================================
M40    ``rtl/pra_ctx_store.sv`` 61        killed, watchdog of ``unit-pra_whiten``
M41    ``rtl/pra_ctx_store.sv`` 58        killed, fourth group never dispatched
M42    ``rtl/pra_ctx_store.sv`` 57        survived, proved equivalent
M43    ``rtl/pra_engine.sv`` 131          killed, eight layers at full rate
M44    ``rtl/pra_engine.sv`` 60           killed, first cycle after reset
M45    ``rtl/pra_engine.sv`` 387          killed, first cycle after reset
M46    ``rtl/pra_ps.sv`` 205              killed, every order
M47    ``rtl/pra_pc.sv`` 117              killed, table set-up time
M48    ``rtl/pra_chol.sv`` 170            killed, 4-layer timing case
M49    ``rtl/pra_chol_matrix.sv`` 123     killed, 4-layer timing case
M50    ``rtl/pra_egress.sv`` 34           killed, first record
M51    ``rtl/pra_fetch.sv`` 201           killed, assertion ``a_surv_held``
M52    ``rtl/pra_framer.sv`` 59           killed, full rate
M53    ``rtl/pra_llr_scale.sv`` 138       survived, proved equivalent
=====  =================================  ==========================================

M47 starts the set-up round counter of ``pra_pc`` at all ones, so the table
set-up takes 9 rounds instead of 8 and writes the same tables.
``dv/unit/pra_extend/tb_pra_extend_setup.sv``, bound into the extend
testbench, measures ``vec_ready_o`` after every accepted vector and fails
unless it is low for exactly the 9 cycles that the extend note gives. It
measured 1,757 set-ups at seed 3 and stops the mutant at its first vector.

``make mutants JOBS=2`` passed on commit c159b4b, the first with the five
rows that came back, in 85.1 minutes: 46 rows killed, 5 proved equivalent
(M10, M23, M25, M42, M53), 2 waived (M02, M13) and none open. Two layouts,
two syntheses and other builds shared the machine (load average 17 to 30).
It printed ``mutants: 46 killed, 0 survived, 5 proved equivalent, 2 waived,
0 open (known issues), 0 not built or line gone``. No test or proof was
added for the five rows, because their unit tests kill them.

Before the five rows came back, ``make mutants JOBS=3`` passed on commit
14f6b83 in 22.9 minutes: 41 rows
killed, 5 proved equivalent (M10, M23, M25, M42, M53), 2 waived (M02, M13)
and none open, while other builds shared the machine. An earlier run on
commit 2cb1edc, with M10 still listed as open, took 46.1 minutes and gave
the same result for every other row. The run before M10, M42 and M47 were
settled passed in 30.9 minutes at a load average of 9 to 14. The other runs:

=============================================  ===========  ==========
run                                            jobs         wall time
=============================================  ===========  ==========
rows M54 to M58                                2            5.0 min
rows M40 to M53, without a proof               3            50.5 min
rows M23 and M25 with their proofs             1            13.3 min
row M53 with its proof                         1            11.3 min
row M10 with its proof                         1            11.1 min
row M42 with its proof                         1            5.4 min
row M47                                        1            2.6 min
proof of M23 (eqy)                             1            49 s
proof of M25 (Yosys passes)                    1            113 s
proof of M10 (Yosys miter), alone              1            2.9 min
proof of M53 (eqy), alone                      1            12.4 min
=============================================  ===========  ==========

The proof of M53 runs inside the job of its engine test, so it lengthens
the longest job of ``make mutants`` by about its own time.

Coverage
--------

``make coverage`` measures how much of the RTL the tests of ``make test``
reach. It builds the inline and lookaside harnesses and every unit testbench
again with ``COVERAGE=1``, which puts them in ``build/cov`` and adds
Verilator's line coverage (``--coverage-line``) and user coverage
(``--coverage-user``). The normal builds are not touched. It then runs every
unit testbench and the top-level tests of both builds with seed 3
(``COVERAGE_SEED``), merges the data files with ``verilator_coverage`` and
prints the figures with ``dv/coverage/report.py``.

* A line counts when a Verilator line point covers it, and it is hit when
  any instance of its module hits it.
* A branch is an arm of an ``if`` (with the implied ``else``), of a ``?:``
  or of a ``case``.
* Only files under ``rtl/`` are counted. The report names the RTL files that
  have no line points (the packages and the ring table).
* The Python checks and the model sweep are not run, because their RTL runs
  repeat configurations of the top-level tests.

The targets are 90 percent of lines, 90 percent of branches and every cover
point hit. A missed target prints MISS and leaves the exit code at 0. A
failing test, a missing data file, a failing ``verilator_coverage`` run, an
exclusion without a reason or a data line that cannot be parsed fails the
target. ``build/cov/annotated`` holds the annotated sources after a run.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists one RTL line a row with its reason, and
the report prints the text of each excluded line, so a row that has drifted
from its line after an RTL change is seen in the output. Two lines are
excluded:

======================  ==========================================================
line                    reason
======================  ==========================================================
``pra_chol.sv:602``     default arm of a 2-bit state enum with three named
                        states, which is reset and only assigned named states
``pra_gram.sv:158``     the same for the MAC sequencer of the Gram unit
======================  ==========================================================

Assertions are not instrumented by ``--coverage-line``, so they need no
exclusion.

Cover points
~~~~~~~~~~~~

The cover points are SV ``cover property`` statements in
``dv/coverage/pra_cover_inline.sv`` and ``pra_cover_lookaside.sv``, bound to
the tops and built only with ``COVERAGE=1``. They see the top-level ports
only. They keep a copy of the staging registers written over APB, so an
accepted ``JOB_PUSH`` read shows the job's fields, and they follow the
receive stream with the beat counts of the interface note. Events inside the
engines are seen through the counters that the harness reads at the end of
a run. The report prints every point with its hits.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Cover point
     - Seen at the ports
     - Hit by
   * - ``all_children_fail``
     - a nonzero ``CNT_RETRY`` read, which counts depths whose children all
       failed the radius check
     - ``all_fail_clamped``, ``all_fail_worst``, lookaside ``all_fail``
   * - ``fallback``
     - a nonzero ``CNT_FALLBACK`` read
     - the same
   * - ``paths_dropped``
     - a nonzero ``CNT_DROPPED`` read
     - ``eight_layers``, ``rank_deficient``, lookaside ``eight_layer_jobs``
   * - ``survivors_agree_k1``
     - an accepted uplink job with K = 1, where the one survivor sets every
       bit. Agreement at larger K is not visible at the ports
     - ``overtake_five_layers``
   * - ``rank_deficient``
     - a nonzero ``CNT_RANK_DEF`` read
     - ``rank_deficient``, ``rank_deficient_mmse``, ``dl_rank_deficient``
   * - ``qpsk_256_mixed``
     - an accepted uplink job with QPSK and 256-QAM layers
     - ``mixed_qpsk_256``, ``noise_free_orders``
   * - ``new_group_in_flight``
     - a start marker of an uplink group while an earlier uplink group still
       owes its last LLR record
     - ``back_to_back`` and most others
   * - ``uplink_qpsk`` to ``uplink_qam256``
     - an accepted uplink job with a layer of that order
     - ``noise_free_orders``, ``layer_counts``
   * - ``uplink_layers_1`` to ``_8``
     - an accepted uplink job with that many layers
     - ``layer_counts``
   * - ``downlink_rank_1`` to ``_8``
     - an accepted downlink job with that many layers
     - ``dl_one_layer``, ``dl_rank_2`` to ``dl_rank_7``, ``dl_four_layers``,
       ``dl_sqnr_cond1``
   * - ``k_64``, ``segments_1``, ``segments_16``
     - an accepted uplink job with that K or segment count
     - ``overtake_five_layers``, ``back_to_back``
   * - ``group_size_1``, ``group_size_16``
     - an accepted job with that group size
     - ``group_size_1``, ``dl_group_size_1``, ``back_to_back``
   * - ``fill_worst``, ``mmse_uplink``
     - an accepted uplink job in the worst-metric fill or with loading
     - ``agree``, ``mmse``
   * - ``framing_missing_tlast``
     - a start marker inside a group
     - ``framing_missing_tlast``
   * - ``framing_tlast_channel``, ``framing_tlast_sample``
     - TLAST before the end of the channel part, or inside the sample part
     - ``framing_tlast_channel``, ``framing_tlast_sample``, ``slow_group``,
       ``dl_cut_channel``, ``dl_cut_symbols``
   * - ``framing_seq_mismatch``
     - a start marker whose number does not follow the previous one
     - ``framing_seq_gap``, ``stale_group``
   * - ``framing_counted``
     - a nonzero ``CNT_FRAMING`` read
     - every framing test
   * - ``rob_full``
     - a ``ROB_HWM`` read of 64, every slot of the four banks reserved
     - ``rob_full``
   * - ``rx_backpressure``, ``llr_backpressure``, ``dl_backpressure``
     - TVALID high with TREADY low on each stream
     - ``random_backpressure``, ``mix_backpressure``
   * - ``reset_mid_uplink``, ``reset_mid_downlink``, ``reset_mid_input_group``
     - reset asserted while LLR records or downlink REs are owed, or inside
       an input group
     - ``reset_mid``, ``dl_reset_mid``
   * - ``apb_first_cycle_after_reset``
     - PSEL in the first cycle after reset (both builds)
     - every test
   * - ``irq_raised``
     - ``irq_o`` high (both builds)
     - every test with an error or event bit
   * - ``read_slverr``, ``read_decerr``, ``write_bus_error``
     - an error response on R, by kind, and on B
     - ``bus_error_columns``, ``bus_error_samples``, ``bus_error_decerr``,
       ``bus_error_write``
   * - ``bus_error_counted``, ``descriptor_error``, ``descriptor_done``
     - nonzero ``CNT_BUS_ERROR``, ``CNT_DESC_ERROR`` and ``CNT_DESC_DONE``
       reads
     - the bus error tests, ``bad_descriptors``, ``bad_fields``
   * - ``reset_mid_job``
     - reset asserted with AXI reads or writes outstanding
     - ``reset_mid_job``
   * - ``reads_in_flight_32``, ``read_hwm_32``
     - 32 read bursts outstanding, and a ``DMA_RD_HWM`` read of 32
     - ``bursts_in_flight`` and most others
   * - ``burst_split_at_4k``
     - a read burst shorter than 256 bytes that ends on a 4 KB boundary
     - ``near_4k``
   * - ``read_stall``, ``write_backpressure``
     - no R beat with reads outstanding, and WVALID held with WREADY low
     - ``random_stalls``
   * - ``ring_wrap``
     - a ``RING_TAIL`` write below the previous one
     - ``ring_wrap``, ``ring_empty_refill``

Results
~~~~~~~

``make coverage`` (seed 3), as run by the last CI run of the CI time
section, gave these figures against the targets:

=================  ======  ================  ======
figure             target  measured          result
=================  ======  ================  ======
lines              90 %    98.7 % (2,584 of  met
                           2,619)
branches           90 %    97.7 % (1,893 of  met
                           1,938)
cover points       all     66 of 66          met
=================  ======  ================  ======

The same figures came from ``make coverage JOBS=3`` alone on an earlier
tree, in 15.9 minutes of wall time and 24.8 CPU minutes on the shared
machine. The files below 90 % in either figure are in the
factorization and the whitening lane:

==========================  ==========  ==========
file                        lines       branches
==========================  ==========  ==========
``pra_chol_pivot.sv``       89.7 %      77.8 %
``pra_chol_rows_lane.sv``   100.0 %     75.0 %
``pra_chol_scalars.sv``     92.7 %      85.7 %
``pra_chol_subst.sv``       91.9 %      81.6 %
``pra_chol_subst_lane.sv``  94.6 %      75.0 %
``pra_whiten_lane.sv``      83.3 %      94.4 %
==========================  ==========  ==========

Coverage runs in CI beside the mutants and the test lists. It builds and
runs every test a second time, and we kept it apart from ``make test`` so
that the README's test command runs on the same build that users get.

Gate-level simulation
---------------------

We simulate synthesized netlists in Icarus Verilog with the platform's ASAP7
cell models, to show that each unit leaves reset with its control outputs
known when every flop and RAM word starts at X. ``make gls UNIT=<unit>``
compiles ``dv/gls/tb_<unit>.sv`` with ``iverilog -g2012`` together with the
netlist of ``make synth UNIT=<unit>``
(``build/synth/results/asap7/<unit>_full/base/1_2_yosys.v``), the five cell
libraries in ``$(FLOW_HOME)/platforms/asap7/verilog/stdcell`` and the macro
models in ``dv/gls/macros``, and runs it with ``vvp``. ``CONFIG=reduced``
selects the reduced top, ``NETLIST=<file>`` takes another netlist of the same
module, and ``GLS_ARGS`` passes plusargs to the run. The run is zero-delay.
Icarus does not time the cells, so it prints three "sorry" lines for the
``ifnone`` paths of the SEQ library, which the target hides.

Every testbench runs the same reset sequence from ``dv/gls/gls_bench.svh``:

* Nothing is initialized. The clock runs two edges with ``rst_ni`` high, so
  the state is X.
* ``rst_ni`` is low for 5 cycles with the inputs idle. Valid inputs are low,
  ready inputs high (low for the ROB output) and payload inputs zero.
* ``rst_ni`` rises 1 ns after a rising edge, as it would from the reset
  synchronizer flop, and the inputs stay idle for 100 cycles. A testbench
  with a transaction test runs it after that.
* Outputs are sampled at every falling edge. Every output of the table below
  must be 0 or 1 in every cycle from the first cycle after the release to
  the end of the run. The outputs that the notes require low in reset and in
  the first cycle after it are checked for 0 in those cycles.

The target fails when the netlist, the testbench or the cell models are
missing, when the netlist does not compile (this covers a macro or module
with no model), when a port width differs from the testbench, when the run
reports an error, and when it prints no PASS line.

``make gls-top UNIT=<unit>`` runs a top-level test with the unit's netlists
in place of its RTL, in Verilator (see "Netlists in the top-level test").

Macro models
~~~~~~~~~~~~

The platform's Verilog models of the fakeram and fakeregfile macros drive X
in a cycle without a read, and the fakeram model ORs the new data into the
word. We use our own models, one generic model per kind
(``pra_gls_fakeram``, ``pra_gls_fakeregfile``) and one module per macro that
a netlist instantiates. The pins are those of the platform's LEF files.

* A read returns the addressed word and holds it until the next read. A
  fakeram write leaves ``rd_out`` unchanged, as the RAM wrappers in
  ``syn/asap7`` assume.
* A word that was never written reads X.
* A fakeregfile write takes the bits under ``wmask_in``.
* A fakeregfile read of the word written in the same cycle returns X, because
  the Liberty files give no read-during-write behaviour.
* An unknown enable or address turns every word it might have written to X,
  and an unknown read enable or read address gives X read data.

``make gls-macros`` runs a directed test of these rules. Note that the
platform's fakeram model also updates ``rd_out`` in a write cycle, and the
Liberty files say nothing of the read data in a write or idle cycle. The
design does not need the hold (see "Read data timing").

==========================  ==========================================
macro                       netlists run (instances)
==========================  ==========================================
``fakeram_64x22``           ``pra_asort`` (8)
``fakeregfile_32x46``       ``pra_rob`` (48), ``pra_inline_reduced`` (24),
                            ``pra_ctx_store`` (9), ``pra_gram`` (48),
                            ``pra_precode`` (142), ``pra_inline`` (48),
                            ``pra_lookaside`` (48)
``fakeregfile_128x64``      ``pra_dma`` (8), ``pra_whiten`` (16),
                            ``pra_lookaside`` (8)
``fakeregfile_64x64``       ``pra_whiten`` (34), ``pra_precode`` (20)
==========================  ==========================================

Read data timing
~~~~~~~~~~~~~~~~

Every user of ``pra_ram_1p`` and ``pra_ram_1r1w`` takes the read data in the
cycle after the read, so the data is the same whether or not a macro holds
it across later write or idle cycles.

* ``pra_fetch`` and ``pra_llr`` register the sorter bank data one cycle after
  ``rd_req_o``, with no stall between request and data. A bank is written
  only while it is not closed and read only while it is closed.
* ``pra_rob``, ``pra_ctx_store``, ``pra_dma_pair``, ``pra_gram`` and
  ``pra_whiten`` register the read data in the cycle after the read enable.
  A ``pra_rob`` read of the word being written takes the record from the
  write stage instead.
* The channel, symbol and W stores of ``pra_precode`` and the B store of
  ``pra_precode_form`` are read in the cycle before their data is used. The
  factor store is read in every cycle while the former waits, and
  ``factor_fresh_a`` checks that the former takes the factor in the cycle
  after a read of its slot.

We checked this by simulation with copies of the two behavioral models that
replace the read data with noise after a write cycle (the write copy) or
after a cycle without a read (the idle copy). For ``pra_ram_1r1w`` the write
copy acts on a write in a cycle without a read or with a read of the word
being written. The copies are not kept in the repository, and no CI target
runs them. Before the factor store was read while the former waits, both
copies failed ``unit-pra_precode`` on the factor store alone, and the idle
copy also failed ``top-dl_one_layer`` and ``top-dl_sqnr_cond100``. The runs
below are of the current RTL at seed 3.

A first idle copy drew its noise from the simulator's random generator. With
its noise on the ``pra_ctx_store`` row RAM alone, ``unit-pra_whiten`` failed
the reference count check of its slow-group phase, while the same draws
without the noise passed. Every context response of that run matched. The
count was already 0 because the fifth release of the group came within two
cycles of the fourth, which the check does not allow for. We have not found
how the noise changed the release timing.

.. list-table::
   :header-rows: 1

   * - runs
     - copies
     - result
   * - ``unit-pra_asort``, ``unit-pra_engine``, ``unit-pra_rob``,
       ``unit-pra_gram``, ``unit-pra_group``, ``unit-pra_whiten``,
       ``unit-pra_dma``
     - idle and write, one build each
     - passed
   * - ``unit-pra_precode``, ``unit-pra_precode_reduced``
     - idle and write together
     - passed
   * - ``top-back_to_back``, ``top-dl_four_layers``, ``top-dl_one_layer``,
       ``top-dl_reset_mid``, ``top-dl_saturation``, ``top-dl_sqnr_cond100``,
       ``top-engine_group_overlap``, ``top-mix_backpressure``
     - idle and write together
     - passed
   * - lookaside ``top-random_stalls``, ``top-ring_wrap``, ``top-rx16_mixed``,
       ``top-eight_layer_jobs``, ``top-client_command``
     - idle and write together
     - passed

Checked outputs
~~~~~~~~~~~~~~~

Counters, pointers and status that a note says reset clears are checked with
the control outputs. Data outputs (beats, records, read data) may be X while
their valid is low. The ports of ``pra_llr_table`` and ``pra_llr_scale`` are
in no note, so their lists come from the netlist, and we count a sideband
field that steers the consumer of a valid (set, depth, last) as control.

======================  ==============================================  ===============================
unit                    known from the first cycle after reset          low in reset and the cycle
                                                                        after
======================  ==============================================  ===============================
``pra_ingress``         TREADY, ``jobq_pop_o``, ``events_o``,           TREADY, ``jobq_pop_o``, the
                        ``gram_valid_o``, ``whiten_valid_o``,           three valids
                        ``precode_valid_o``
``pra_rob``             ``rob_free_o``, ``rob_tag_o``,                  ``rob_free_o``, ``out_valid_o``
                        ``out_valid_o``, ``high_water_o``,
                        ``max_latency_o``, ``late_o``
``pra_asort``           ``cfg_ready_o``, ``child_ready_o``,             ``cfg_ready_o``,
                        ``bank_owner_o``, ``bank_owned_o``,             ``child_ready_o``
                        ``bank_open_o``, ``bank_readable_o``,
                        ``bank_segments_o``, ``seg_count_o``,
                        ``drop_o``, ``nearest_valid_o``
``pra_dma``             AWVALID, WVALID, WLAST, BREADY, ARVALID,        AWVALID, WVALID, BREADY,
                        RREADY, ``ring_head_o``, ``rd_out_o``,          ARVALID, RREADY,
                        ``wr_out_o``, ``events_o``, ``beat_valid_o``,   ``beat_valid_o``
                        ``beat_start_o``, ``beat_last_o``,
                        ``abort_o``, valid bits of ``jobq_view_o``,
                        ``rec_ready_o``
``pra_llr_table``       ``out_valid_o``, ``out_set_o``,                 ``out_valid_o``
                        ``out_depth_o``, ``out_last_o``
``pra_llr_scale``       ``rec_valid_o``, ``rec_set_o``                  ``rec_valid_o``
``pra_llr``             ``vec_ready_o``, ``ctx_req_valid_o``,           ``vec_ready_o``
                        ``rd_req_o``, ``release_valid_o``,
                        ``rec_valid_o``, ``ctx_release_valid_o``
``pra_engine``          ``vec_ready_o``, ``ctx_req_valid_o``,           ``vec_ready_o``
                        ``ctx_release_valid_o``, ``llr_valid_o``,
                        ``event_o``, the seven counters,
                        ``in_stages_o``
``pra_inline_reduced``  PREADY, PSLVERR, TREADY of ``s_axis_rx``,       PREADY, TREADY, both TVALID
                        TVALID and TLAST of ``m_axis_llr`` and
                        ``m_axis_dl``, ``irq_o``
``pra_inline``          as ``pra_inline_reduced``                       as ``pra_inline_reduced``
``pra_lookaside``       PREADY, PSLVERR, AWVALID, WVALID, WLAST,        PREADY, AWVALID, WVALID,
                        BREADY, ARVALID, RREADY, ``irq_o``              BREADY, ARVALID, RREADY
``pra_egress``          ``rec_ready_o``, TVALID, TLAST                  ``rec_ready_o``, TVALID
``pra_csr_inline``      PREADY, PSLVERR, valid bits of                  PREADY, valid bits of
                        ``jobq_view_o``, ``irq_o``                      ``jobq_view_o``, ``irq_o``
``pra_extend``          ``vec_ready_o``, ``surv_ready_o``,              ``vec_ready_o``,
                        ``child_valid_o``, ``report_valid_o``,          ``surv_ready_o``,
                        ``report_vid_o``                                ``child_valid_o``,
                                                                        ``report_valid_o``
``pra_psk``             ``setup_done_o``, ``setup_slot_o``,             ``setup_done_o``,
                        ``result_valid_o``                              ``result_valid_o``
``pra_chol_scalars``    ``done_o``                                      ``done_o``
``pra_ctx_store``       ``load_ready_o``, ``load_slot_o``,              ``load_ready_o``,
                        ``stall_o``, ``req_ready_o``,                   ``req_ready_o``,
                        ``rsp_valid_o``                                 ``rsp_valid_o``
``pra_chol``            ``gram_ready_o``, ``fact_valid_o``,             ``gram_ready_o``,
                        ``event_o``                                     ``fact_valid_o``, ``event_o``
``pra_chol_pivot``      ``select_o``, ``index_o``, ``floored_o``,       ``select_o``, ``root_valid_o``
                        ``root_valid_o``, ``root_scalar_o``
``pra_chol_column``     ``swept_valid_o``, ``swept_copy_o``,            ``swept_valid_o``,
                        ``swept_transfer_o``, ``swept_pivot_o``,        ``subst_write_o``
                        ``subst_write_o``, ``subst_row_o``,
                        ``subst_mask_o``
``pra_chol_rows``       ``valid_o``, ``tag_o``                          ``valid_o``
``pra_whiten``          ``beat_ready_o``, ``fact_ready_o``,             ``beat_ready_o``,
                        ``vec_valid_o``, ``rob_alloc_o``,               ``fact_ready_o``,
                        ``ctx_req_ready_o``, ``ctx_rsp_valid_o``,       ``vec_valid_o``,
                        ``stall_cycles_o``                              ``rob_alloc_o``,
                                                                        ``ctx_req_ready_o``,
                                                                        ``stall_cycles_o``
``pra_whiten_mac``      ``a_wr_valid_o``, ``a_wr_bank_o``,              ``a_wr_valid_o``, ``z_valid_o``
                        ``a_wr_depth_o``, ``a_wr_block_o``,
                        ``z_valid_o``, ``z_depth_o``, ``z_end_o``
``pra_precode``         ``beat_ready_o``, ``fact_ready_o``, TVALID      ``beat_ready_o``,
                        and TLAST of ``dl_req_o``, ``event_o``          ``fact_ready_o``, TVALID
``pra_precode_form``    ``start_ready_o``, ``h_read_o``, ``h_col_o``,   ``h_read_o``, ``w_write_o``,
                        ``h_block_o``, ``w_write_o``, ``w_bank_o``,     ``done_o``
                        ``w_col_o``, ``w_block_o``, ``done_o``
``pra_precode_apply``   ``group_done_o``, ``read_o``, ``col_o``,        ``group_done_o``, ``read_o``,
                        ``re_o``, TVALID and TLAST of ``dl_req_o``,     TVALID, ``re_done_o``
                        ``re_done_o``
======================  ==============================================  ===============================

The ports of ``pra_extend``, ``pra_psk``, ``pra_chol_scalars`` and
``pra_ctx_store`` are in no note either, so their lists follow the same
rule. ``pra_ctx_store`` gets ``enable_i`` low in the first cycle after
reset, as from its parent. The report counts of
``pra_extend`` are data of ``report_valid_o`` and are not checked.

``pra_csr_inline`` is ``pra_csr`` at the parameters of the full inline top
(``syn/wrappers/pra_csr_inline.sv``), because the defaults of ``pra_csr``
match neither top.

The product lanes (``pra_gram_lane``, ``pra_precode_lane``,
``pra_whiten_lane``, ``pra_precode_form_lane``, ``pra_chol_rows_lane``,
``pra_chol_subst_lane``) have no reset and no control output. Their
testbenches run the reset sequence with the inputs at zero and then check
every output for known values once the pipeline has been loaded from known
inputs, as described under "Transaction tests".

The ports of the factorization blocks, the whitening unit and its MAC array
and the precoder blocks are in no note either, so their lists follow the
same rule. The address of a read or write (column, block, bank, row, mask)
counts as control, and so do the copy, transfer and pivot flags of a swept
column and the scalar flag of a root. ``start_ready_o`` of
``pra_precode_form`` is high in reset, because the former idles there, so it
is only checked for known values.

A few checked outputs of a unit come straight from a black box and are
therefore 0 in its run: the request ready and response valid of
``pra_whiten`` (from the context store) and the stream of ``pra_precode``
(from the apply block). Their checks say nothing in these runs.

``pra_chol_matrix`` and ``pra_chol_subst`` have no control output. Their
testbenches load known values and then check every output:

* ``pra_chol_matrix`` loads a group of random Gram entries with all eight
  layers and MMSE loading, then takes random square, swept-column and row
  writes for 400 cycles. ``x_o`` must be known from the second cycle after
  the load.
* ``pra_chol_subst`` writes all eight rows of L' with their diagonals and
  converts every row, then takes random terms, rows and conversions for 400
  cycles. ``v_o`` and ``l_o`` must be known from the eighth cycle after the
  last conversion.

Black boxes
~~~~~~~~~~~

A unit synthesized around black boxes (``SYNTH_BLACKBOXES_<top>`` in
``syn/synth.mk``) leaves their modules undefined in its netlist.
``dv/gls/tie_off.py`` writes a stub for every instance of a listed module,
with the ports and widths of its connections in the netlist, and ties every
output (suffix ``_o``) to 0. A module that is missing from the netlist and
not in the list still fails the compile.

Transaction tests
~~~~~~~~~~~~~~~~~

Five testbenches drive traffic after the idle window. The expected values
were worked by hand from the notes.

``pra_rob`` follows the reorder buffer section of the engine note:

* Slots are reserved on engines 0, 1, 0 and 2 and written in reverse order.
  No record may leave before the head slot is written. The head record must
  be offered 3 cycles after its write, and the four must leave in
  reservation order with their records unchanged.
* With the output stalled, two slots of engine 1 and all 16 of engine 3 are
  reserved, and ``rob_free_o[3]`` must fall. The slots are written out of
  order, twice with two engines in one cycle. Three records then move to the
  output buffer, so slot 0 of engine 3 must be free again with
  ``rob_tag_o[3]`` at 0. It is reserved and written again.
* The output is then taken with ``out_ready_i`` low every third cycle. The 19
  records must leave in order and stay unchanged while stalled.
* At the end ``high_water_o`` must be 18 (the 18 slots reserved before the
  first read), ``max_latency_o`` the largest write cycle less reservation
  cycle (34), ``late_o`` 0, every bank free and ``out_valid_o`` low.
  ``rob_tag_o`` is checked at every reservation.
* Reset is then applied with two slots reserved, one of them written, and
  the output stalled. After it every bank must be free with its tag at 0,
  and ``high_water_o`` and ``max_latency_o`` must read 0. A slot reserved
  in the second cycle after the reset must be written and leave, and
  ``high_water_o`` must then read 1.

``pra_ingress`` follows the ingress note:

* The queue view holds an uplink job (number 0, two layers, three REs on 32
  antennas) and a downlink job (number 1, one layer, two REs). The uplink
  group is sent with the whitening output stalled every third cycle, then a
  group with number 5, which matches no job, then the downlink group.
* Every beat at the three outputs is compared field by field (kind, column,
  RE, block, drop, RE count and data), and the job is compared on close
  beats. Gram and whitening must get the two channel beats and a close beat
  with 3 complete REs, and whitening the three samples in between. The
  number-5 group must give exactly one framing error with number 5 and no
  pop. Gram and precoder must get the downlink channel beat, the precoder its
  two symbols, and both a close beat with 2 REs.
* Two jobs must be popped in all, and the first beat must reach its output
  register 2 cycles after it is taken.
* Reset is then applied 1 ns after the start beat of a third group is
  taken. No beat of that group may reach a consumer and no framing error
  may be raised. A new job 0 of one layer and one RE is offered from the
  first cycle after the reset. Its start beat must be taken in the second
  cycle, and its beats and close beats must arrive as before, with one pop.

``pra_asort`` follows the sorter section of the sort note and is the one run
that reads ``fakeram`` words back through a netlist:

* Context 0 is configured with two segments, step 500 and radius 1000, and
  takes bank 0. Children with metrics 100, 700, 300, 900 and 500 and an end
  of attempt are sent, and the bank is closed.
* Bank 0 must then be readable and owned by context 0 with 2 segments, and
  its counts must be 3 and 2. Segment 0 must hold 100, 300 and 500 and
  segment 1 700 and 900, in arrival order, with their symbols. Each read
  data must appear one cycle after its request and hold for two more
  cycles, on both ports.
* A release on port 1 must free the bank and clear its counts, and no path
  may be dropped.

``pra_dma`` follows the lookaside sections of the interface specification
with two descriptors that fail their checks, so no data is read:

* The ring is at 0x1000 with 4 entries and a tail of 2. Descriptor 0 has
  K = 0 (cause 3) and descriptor 1 a sample address 32 bytes off the 64-byte
  grid (cause 11). The memory model keeps every ready high and answers in
  order.
* There must be exactly two reads, one 64-byte INCR beat on ID 0 at 0x1000
  and one at 0x1040, and two status writes of one beat with WSTRB 0xF and
  WLAST. The words must be 0x8000_0003 at 0x4_0000 and 0x8001_000B at
  0x4_0040 (``DONE``, ``SEQ`` and ``CAUSE``).
* ``RING_HEAD`` must end at 2 and both outstanding counts at 0, with two
  ``desc_done`` and two ``desc_error`` events, no ``bus_error`` event and no
  framer beat.
* The tail then moves to 4, and reset falls 1 ns after the first of the two
  new descriptor reads is accepted, with its R beat not yet returned. The
  memory model is cleared with the block. ``RING_HEAD`` and both counts must
  read 0, and the ring, set up again, must give the same reads and status
  words as before (sequence numbers 0 and 1).

``pra_inline_reduced`` follows the register note. Its black boxes are tied
off, so only the top's own logic (registers and job queue, ingress, ROB,
egress and the routing between the units) is exercised:

* An ``ID`` read with its access phase in the first cycle after reset must
  be extended by one cycle and return 0x5052_0100.
* ``BUILD`` must read 0x0040_8210 (16 antennas, 2 engines), and ``STATUS``,
  ``QUEUE``, ``ROB_HWM`` and ``CNT_REFUSED`` 0.
* A push of the staging registers at their reset values must be refused for
  ``N_RX`` (0x100 with PSLVERR), then ``PUSH_CAUSE`` must read 1,
  ``CNT_REFUSED`` 1 and ``STATUS`` ``PUSH_REFUSED``, with ``irq_o`` low.
* Enabling every interrupt must raise ``irq_o``, clearing ``PUSH_REFUSED``
  must drop it, and a read of the unmapped offset 0xFFC must return 0 with
  PSLVERR, set ``APB_ERROR`` and raise ``irq_o`` again.

``pra_inline`` runs the same sequence on the own logic of the full inline
top, with ``BUILD`` at 0x0040_8440 (64 antennas, 4 engines). Both testbenches
include ``dv/gls/gls_inline.svh``.

``pra_lookaside`` runs the register sequence of the lookaside top and then
the descriptor test of ``pra_dma`` through its registers. Its engines,
factorization, Gram and whitening units are tied off, so the own logic
(registers, DMA, framer, beat routing, ROB and the glue of ``pra_core``) is
exercised:

* The ``ID`` read in the first cycle after reset, ``BUILD`` (0x0140_8440),
  and ``STATUS``, ``QUEUE``, ``ROB_HWM``, ``DMA_RD_HWM`` and
  ``CNT_REFUSED`` at 0, as above.
* A push must be refused with ``NO_QUEUE`` (0xC00 with PSLVERR), and then
  ``PUSH_CAUSE`` must read 12, ``CNT_REFUSED`` 1 and ``STATUS``
  ``PUSH_REFUSED``. The interrupt sequence follows as above.
* The ring of the ``pra_dma`` test is set up through ``RING_BASE_LO``,
  ``RING_BASE_HI``, ``RING_SIZE``, ``RING_TAIL`` and ``RING_CTRL``, with
  the same two descriptors, memory model and expected reads and status
  words, which both testbenches include from ``dv/gls/gls_ring_memory.svh``. ``RING_HEAD`` must then read 2, ``DMA_RD_OUT`` and ``DMA_WR_OUT``
  0, and ``CNT_DESC_DONE`` and ``CNT_DESC_ERROR`` 2.
* The tail then moves on by two to index 0 of the ring of four, and reset
  falls after the first new descriptor read is accepted, as in the
  ``pra_dma`` test. The tail was 4 before the ring write rules, which now
  refuse a tail at the size. This changed step has not been run, because
  there is no netlist of the lookaside top on this machine. ``RING_CTRL`` and
  ``CNT_DESC_DONE`` must read 0 after it, and the ring, set up again, must
  give the same reads, status words and counts.

``pra_csr_inline`` runs the same register sequence on the register block
alone, with idle event inputs, and expects ``BUILD`` to read 0x0040_8440
(64 antennas, 4 engines).

The lanes are checked for known outputs and, where the lane is small enough
to restate, for exact values:

* ``pra_gram_lane`` gets four full-scale operand pairs and 196 random ones,
  one per cycle. Each of the four products must equal the 32-bit signed
  product of its operands one cycle later.
* ``pra_precode_lane`` forms 40 sums of 1 to 8 layers from random weights
  and samples. The operands are X in every cycle in which the product
  register does not need them, and each sum must equal the restated sum of
  the complex products.
* ``pra_whiten_lane``, ``pra_precode_form_lane``, ``pra_chol_rows_lane`` and
  ``pra_chol_subst_lane`` get random operands for 408 cycles. In the first 8
  every load, step, valid and first input is high, and afterwards they are
  random. Every output must be known from the ninth cycle on.

Results
~~~~~~~

The first netlists were made by ``make synth UNIT=<unit>`` (``CONFIG=reduced``
for the top) from the RTL of commit f681b1d. After the three failures below,
the record sideband flops of ``pra_llr_table`` and ``pra_llr_scale`` and the
last flag of ``pra_egress`` got a reset, and the sorter was reworked, so
those four netlists were made again from commit 8e777a8 and run again. The
table gives the runs of the final netlists.
All but the engine and the LLR unit were synthesized in this tree. Those two
came from a separate run of the same commands at the same commit and were
passed with ``NETLIST=``. That run also gave the netlists of ``pra_rob``,
``pra_ingress``, ``pra_dma``, ``pra_llr_table`` and ``pra_llr_scale``, which
differ from ours only in their source attributes and give the same results.
Compile and run are the wall time and peak memory of ``iverilog`` and ``vvp``
as ``make gls`` prints them, from one run of the other eight and a later run
of ``pra_llr``, on the shared machine at a load average of about 16 on 8
cores.

======================  =======  ===========================  ===================  ===================
unit                    cells    result                       compile              run
======================  =======  ===========================  ===================  ===================
``pra_ingress``         22,767   PASS, with framing test      2.4 s, 0.25 GB       2.1 s, 0.08 GB
``pra_rob``             29,083   PASS, with traffic test      2.5 s, 0.33 GB       3.1 s, 0.11 GB
``pra_asort``            6,389   PASS, with placement test    0.6 s, 0.09 GB       0.7 s, 0.03 GB
``pra_dma``             33,315   PASS, with descriptor test   5.3 s, 0.38 GB       8.9 s, 0.13 GB
``pra_llr_table``       66,508   PASS                         4.7 s, 0.71 GB       5.7 s, 0.26 GB
``pra_llr_scale``       47,358   PASS                         4.2 s, 0.50 GB       3.2 s, 0.18 GB
``pra_inline_reduced``  78,293   PASS, with register test     8.4 s, 0.94 GB       9.4 s, 0.30 GB
``pra_llr``             40,983   PASS, black boxes tied off   3.8 s, 0.45 GB       3.4 s, 0.16 GB
``pra_engine``          163,860  PASS, black boxes tied off   14.2 s, 1.70 GB      14.3 s, 0.56 GB
======================  =======  ===========================  ===================  ===================

The units below were added later. Their netlists come from ``make synth``
on the RTL of commit d4017dc, in this tree unless the table names the tree
of the parallel synthesis runs, whose RTL files were those of d4017dc when
it synthesized ``pra_extend``. The runs
were made on the shared machine at a load average of about 20 to 24 on 8
cores, so their times are several times those above. The netlists of
``pra_rob``, ``pra_ingress``, ``pra_asort``, ``pra_dma``, ``pra_llr``,
``pra_llr_table`` and ``pra_llr_scale`` from the same commit passed again.

=========================  =======  ======================  ===========================  ================  ================
unit                       cells    netlist                 result                       compile           run
=========================  =======  ======================  ===========================  ================  ================
``pra_egress``             2,678    this tree               PASS                         1.0 s, 0.05 GB    1.0 s, 0.02 GB
``pra_csr_inline``         13,510   this tree               PASS, with register test     8.0 s, 0.18 GB    5.6 s, 0.06 GB
``pra_gram_lane``          7,126    this tree               PASS, with product test      5.7 s, 0.10 GB    25.9 s, 0.04 GB
``pra_precode_lane``       9,048    this tree               PASS, with sum test          4.3 s, 0.12 GB    48.9 s, 0.04 GB
``pra_whiten_lane``        17,343   this tree               PASS                         8.5 s, 0.20 GB    35.0 s, 0.07 GB
``pra_precode_form_lane``  24,870   this tree               PASS                         15.3 s, 0.28 GB   175.7 s, 0.10 GB
``pra_chol_rows_lane``     50,052   this tree               PASS                         31.2 s, 0.55 GB   432.7 s, 0.20 GB
``pra_chol_subst_lane``    36,763   this tree               PASS                         16.9 s, 0.41 GB   209.4 s, 0.15 GB
``pra_chol_scalars``       21,543   this tree               PASS                         11.4 s, 0.24 GB   9.0 s, 0.09 GB
``pra_ctx_store``          14,144   this tree               PASS                         6.0 s, 0.17 GB    5.7 s, 0.06 GB
``pra_gram``               104,907  synthesis runs          PASS, lanes tied off         25.9 s, 1.14 GB   17.3 s, 0.40 GB
``pra_extend``             278,208  synthesis runs          FAIL, ``report_vid_o`` is X  137.1 s, 2.89 GB  161.4 s, 1.03 GB
``pra_psk``                9,019    ``pra_extend`` netlist  PASS                         23.7 s, 0.59 GB   5.5 s, 0.04 GB
=========================  =======  ======================  ===========================  ================  ================

The ``pra_gram`` netlist is not of commit d4017dc. It comes from the
synthesis tree after that tree had changed the unit, and its
``pra_gram.sv`` is that of commit c22536e on the branch of the timing work
(registered column RAM writes). Its 32 lanes are tied off as black boxes,
and its 48 ``fakeregfile_32x46`` macros run on our model.

``pra_psk`` is unit A of PS block 0, the module
``pra_psk$pra_extend.gen_ps[0].u_ps.u_psk_a`` of the hierarchical
``pra_extend`` netlist. ``make gls UNIT=pra_psk`` takes that netlist
(``GLS_FROM_pra_psk`` in ``dv/gls/gls.mk``).

The ``pra_extend`` netlist of this table fails on ``report_vid_o`` alone
(see below for the netlists that followed). It is X in every cycle after
reset while ``report_valid_o`` is low, because ``report_vid_o`` and the
``group_vid_q`` flop before it have no reset, and the vid of the first PS
block that feeds them is X until the first report. Every other output
passes. The vid names the vector context of a report, so it is a sideband
field of ``report_valid_o`` in the sense used above. The stage reads it
only with the valid, so no wrong result follows, but the check stays as it
is until the two flops get a reset.

The runs below cover the factorization, whitening and precoder blocks and
repeat the two runs whose netlists were of other RTL. The netlist column
gives the commit of the RTL that was synthesized and the tree that ran
``make synth`` (this tree, or the parallel synthesis runs). In each case the
files of the unit are the same at f2046b7, except for the first
``pra_precode_apply`` netlist (see below). The netlists of other trees were passed with ``NETLIST=``.
Compile and run are as above, at a load average of about 19 to 23 on 8
cores.

=====================  =======  =======================  ===============================  ==================  ==================
unit                   cells    netlist                  result                           compile             run
=====================  =======  =======================  ===============================  ==================  ==================
``pra_gram``           104,907  30425f5, synthesis runs  PASS, lanes tied off             108.6 s, 1.14 GB    69.8 s, 0.40 GB
``pra_whiten``         20,413   30425f5, synthesis runs  PASS, blocks tied off            5.9 s, 0.25 GB      5.3 s, 0.08 GB
``pra_whiten_mac``     37,486   30425f5, synthesis runs  FAIL, write and z sideband is X  13.9 s, 0.44 GB     12.6 s, 0.16 GB
``pra_precode``        1,859    523e558, this tree       PASS, blocks tied off            2.9 s, 0.12 GB      1.6 s, 0.03 GB
``pra_precode_apply``  50,767   523e558, this tree       FAIL, TLAST is X                 37.9 s, 0.56 GB     52.1 s, 0.19 GB
``pra_precode_apply``  49,923   f2046b7, this tree       PASS, lanes tied off             15.5 s, 0.56 GB     13.0 s, 0.19 GB
``pra_precode_form``   112,958  f2046b7, this tree       FAIL, ``w_bank_o`` is X          18.1 s, 1.20 GB     17.0 s, 0.42 GB
``pra_chol_rows``      57       523e558, this tree       PASS, lanes tied off             0.4 s, 0.02 GB      0.0 s, 0.01 GB
``pra_chol_pivot``     65,173   523e558, synthesis runs  FAIL, ``root_scalar_o`` is X     40.9 s, 0.69 GB     43.5 s, 0.25 GB
``pra_chol_matrix``    73,015   523e558, synthesis runs  FAIL, ``x_o`` has X bits         1,111.3 s, 0.75 GB  2,219.8 s, 0.26 GB
``pra_chol``           83,386   523e558, synthesis runs  PASS, blocks tied off            246.1 s, 0.92 GB    35.3 s, 0.31 GB
``pra_chol_subst``     130,537  523e558, synthesis runs  PASS, lanes tied off             36.4 s, 1.36 GB     346.9 s, 0.48 GB
``pra_extend``         278,316  523e558, this tree       FAIL, ``report_vid_o`` is X      127.1 s, 2.89 GB    122.5 s, 1.03 GB
``pra_psk``            9,019    ``pra_extend`` netlist   PASS                             12.4 s, 0.59 GB     1.9 s, 0.04 GB
``pra_extend``         278,321  f0df057, this tree       PASS                             47.6 s, 2.89 GB     50.2 s, 1.03 GB
``pra_psk``            9,019    f0df057, ``pra_extend``  PASS                             7.2 s, 0.59 GB      0.7 s, 0.04 GB
``pra_llr``            40,983   f2046b7, this tree       PASS, blocks tied off            9.0 s, 0.45 GB      9.7 s, 0.16 GB
``pra_chol_column``    238,964  f0df057, this tree       FAIL, swept sideband is X        45.8 s, 2.49 GB     33.2 s, 0.92 GB
``pra_chol_column``    239,830  1b930f9, this tree       PASS                             76.5 s, 2.50 GB     33.1 s, 0.93 GB
=====================  =======  =======================  ===============================  ==================  ==================

The ``pra_gram`` and ``pra_whiten`` runs leave the lanes, the context store
and the MAC array to their own runs, as in the synthesis. ``pra_gram`` now
passes on a netlist of the RTL of this tree. ``pra_whiten`` runs its 34
``fakeregfile_64x64`` and 16 ``fakeregfile_128x64`` macros on our models,
and ``pra_precode`` its 142 ``fakeregfile_32x46`` and 20
``fakeregfile_64x64``.

The ``pra_chol_column`` netlists come from ``make synth UNIT=pra_chol_column
SYNTH_CORES=2`` in this tree. For commit f0df057, at a load average of about
30 to 40, Yosys took 39.5 minutes (1.12 GB peak, 31 minutes of it in ABC)
and the timing 18 minutes (1.71 GB). The cells, the area, the worst setup
slack (-381.8 ps at the ports) and the worst register-to-register slack
(269.6 ps) are those of the run of commit f681b1d in the synthesis note, and
hold at the fast corner is +21.6 ps.

Commit 1b930f9 gives the copy, transfer and pivot flags of a swept column a
reset. On that commit ``make unit-pra_chol SEED=3`` passed (601 checks) and
``make lint`` was clean. At a load average of about 5 to 30, Yosys took 35.0
minutes (1.12 GB peak, 32 minutes of it in ABC) and the timing 15.9 minutes
(1.70 GB), 51.3 minutes for the whole target. The netlist has 239,830 cells
and 29,707.3 µm². Its worst setup slack is -395.2 ps at the ports, on the
path of the synthesis note (``subst_i`` into ``u_scale.part_q``), the worst
register-to-register slack is 242.4 ps and hold at the fast corner is
+21.6 ps. The "Results" table of the synthesis note gives this run.

The Icarus runs of both netlists took a copy without the lines that hold
only the ``src`` attribute of a flop (``sed '/^\s*(\*.*\*)\s*$/d'``,
passed with ``NETLIST=``). The attributes do not change the logic. The runs
were limited in address space, because the machine was shared:

* f0df057: with the full netlist the compile stopped at 2.5 GB (``ulimit -v
  2500000``) after 50 s (``std::bad_alloc``). The copy without its 23,371
  attribute lines compiled just under that limit.
* 1b930f9: the copy without its 23,386 attribute lines stopped at 2.5 GB
  after 71 s (``strdup() ran out of memory`` in the code generator of
  Icarus). It was compiled again with a limit of 4 GB, while no other large
  job ran, and peaked at 2.50 GB of resident memory. The load average was
  about 28.

With ``GLS_ARGS=+x_payload`` the f0df057 run fails on the same three
outputs and on no other. This probe was not repeated on 1b930f9.

The ``pra_whiten`` netlist of commit f0df057 (20,413 cells, made for the
top-level test) passed again, with a compile of 20.4 s and 0.25 GB and a run
of 18.6 s and 0.08 GB. So did the ``pra_engine`` netlist of the same commit
(164,181 cells, its 37 black boxes tied off), with a compile of 48.6 s and
1.72 GB and a run of 35.8 s and 0.57 GB.

The failures of these netlists, each after the reset sequence with idle inputs:

* ``pra_whiten_mac``: ``a_wr_bank_o``, ``a_wr_depth_o``, ``a_wr_block_o``,
  ``z_depth_o`` and ``z_end_o`` are X in every cycle after reset while
  ``a_wr_valid_o`` and ``z_valid_o`` are low. Their flops (``wr_bank_q``,
  ``wr_depth_q``, ``wr_block_q``, ``sum_depth_q``, ``sum_end_q``) have no
  reset and load only with a valid. The whitening unit reads them only with
  the valid, so no wrong result follows, but the check fails until they get
  a reset.
* ``pra_precode_apply``: TLAST of ``dl_req_o`` is X in every cycle after
  reset while TVALID is low, because it is read from the head entry of the
  output queue, which has no reset. It reaches ``m_axis_dl`` of the inline
  top. Commit f2046b7 gates TLAST with TVALID, and its netlist passes.
* ``pra_chol_pivot``: ``root_scalar_o`` is X in the first four cycles after
  reset. It is the tag of the root pipeline (``newton_scalar_q`` and the
  ten stages of ``pra_chol_newton``), whose flops have no reset and shift
  every cycle. The X of power-up leaves only after eleven edges, which is
  four cycles after the release in this sequence. A reset in mid-traffic
  leaves known values in the pipeline.
* ``pra_precode_form``: ``w_bank_o`` is X in every cycle after reset while
  ``w_write_o`` is low, and ``w_col_o`` and ``w_block_o`` in the first cycle
  after it. The bank is ``bank_q``, which has no reset and loads only when a
  group starts, and the column and block come from the lane control
  pipeline. The precoder writes the weight store only with ``w_write_o``.
* ``pra_chol_matrix``: after the group load, ``x_o`` has X in a few bits of
  some entries of the first copy, mostly in the upper bits of imaginary
  parts, from the first checked cycle, and in 83 of the 400 checked cycles
  in all. The inputs are known in every one of those cycles. The cause is X
  pessimism of the gate-level run (see "X pessimism in the matrix store"
  below).
* ``pra_chol_column``: in the netlist of commit f0df057, ``swept_copy_o``,
  ``swept_transfer_o`` and ``swept_pivot_o`` are X in every cycle after
  reset while ``swept_valid_o`` is low, 303 errors in 101 checked cycles. Their flops had no reset and
  loaded only when a swept column left the scale lanes. The matrix store
  takes them only with ``swept_valid_o``, so no wrong result followed.
  Commit 1b930f9 gives the three flops a reset, and its netlist passes
  (107 cycles). ``swept_valid_o`` and ``subst_write_o`` are low in reset and
  in the cycle after it, and ``subst_row_o`` and ``subst_mask_o`` are known
  throughout.

The ``pra_extend`` netlist of commit 523e558 still failed on
``report_vid_o`` after commit 4b781a9 gave ``group_vid_q`` and
``report_vid_o`` a reset. The output is 0 in the first two cycles after
reset and X from the third to the end of the run, because ``group_vid_q``
loaded the vid of PS block 0 in every cycle, and that vid is read from the
report queue of ``pra_ps`` (``report_vid_q``), which has no reset and holds X
until the first report. Commit f0df057 loads ``group_vid_q`` only with
``block_report_pop``, and its netlist passes, with every checked output
known from the first cycle after reset to the end of the run. That netlist
was made by ``make synth UNIT=pra_extend`` in this tree at commit f0df057,
in 30.7 minutes with a peak of 1.73 GB (1.11 GB in Yosys, the rest in
OpenSTA) on the shared machine. The ``pra_psk`` row below it is unit A of
PS block 0 of the same netlist. The two f0df057 rows ran at a load average
of about 8 to 16 on 8 cores.

Commit f0df057 also gave a reset to the flops named in the other failures:
``wr_bank_q``, ``wr_depth_q``, ``wr_block_q``, ``sum_depth_q`` and
``sum_end_q`` of ``pra_whiten_mac``, the tag stages of ``pra_chol_newton``
and ``bank_q`` of ``pra_precode_form``. Commit c87eb60 resets the lane
control stages of ``pra_precode_form`` (``lane_ctl_q``), which give
``w_col_o`` and ``w_block_o``. Each of these flops still loads only when it
did before, so the reset changes no value that is read with a valid.
``newton_scalar_q`` of ``pra_chol_pivot`` has no reset, but it loads
``scalar_i`` at every edge, so it is known after the first edge in reset.

We made these netlists again with ``make synth UNIT=<unit> SYNTH_CORES=2
SYNTH_PARTIAL=1`` in this tree from the RTL of commit c87eb60, one at a
time, and ran ``make gls`` on each. ``SYNTH_PARTIAL=1`` leaves the paths
into the lanes of ``pra_whiten_mac`` and ``pra_precode_form`` untimed,
because the lane runs were not repeated. It does not change the netlist.
Synthesis gives the wall time of ``make synth`` and the peak resident
memory of its process tree, sampled every 3 s. Compile and run are as
``make gls`` prints them. The machine was at a load average of about 33 to
43 on 8 cores.

====================  =======  ================  ===============================  ================  =================
unit                  cells    synthesis         result                           compile           run
====================  =======  ================  ===============================  ================  =================
``pra_whiten_mac``    36,204   456 s, 1.23 GB    PASS, lanes tied off             8.4 s, 0.43 GB    6.6 s, 0.16 GB
``pra_chol_pivot``    65,780   675 s, 1.70 GB    PASS                             28.6 s, 0.70 GB   26.8 s, 0.25 GB
``pra_chol_matrix``   73,015   487 s, 2.02 GB    FAIL, ``x_o`` has X bits         332.2 s, 0.75 GB  1,711.0 s, 0.26 GB
``pra_precode_form``  112,866  852 s, 0.85 GB    PASS, lanes tied off             20.8 s, 1.21 GB   22.1 s, 0.43 GB
====================  =======  ================  ===============================  ================  =================

The ``pra_chol_matrix`` run fails in 83 of its 400 checked cycles, from the
first (cycle 111), as on the netlist of commit 523e558. The runs of
``pra_extend`` and ``pra_chol_column`` on the RTL of commit c87eb60 are not
part of this table.

The first ``pra_precode_form`` synthesis passed 2.4 GB of resident memory
in its process tree, so we stopped it and ran it again under the machine's
lock for large runs. Its memory in the table is that of its largest single
process, as ``/usr/bin/time`` gives it, and not of the tree. Its 32 lanes
are tied off. We did not repeat its top-level run on this netlist.

The own logic of the two full tops was synthesized by ``make synth
UNIT=pra_inline`` and ``make synth UNIT=pra_lookaside`` from the RTL of
commit f0df057 in this tree, with the units of ``SYNTH_BLACKBOXES_<top>``
tied off. The reduced top was synthesized again from the same RTL (``make
synth UNIT=pra_inline CONFIG=reduced``) and run again, because its
testbench now shares its sequence with that of the full inline top. The
testbenches are those of commit bee8123. The runs were made at a load
average of about 20 to 35 on 8 cores.

======================  =======  ==========================================  ==================  ==================
unit                    cells    result                                      compile             run
======================  =======  ==========================================  ==================  ==================
``pra_inline``          96,853   PASS, with register test                    89.2 s, 1.13 GB     54.3 s, 0.37 GB
``pra_lookaside``       80,487   PASS, with register and descriptor test     126.1 s, 0.98 GB    269.9 s, 0.33 GB
``pra_inline_reduced``  82,151   PASS, with register test                    14.6 s, 0.98 GB     17.9 s, 0.32 GB
======================  =======  ==========================================  ==================  ==================

Icarus loads the reduced top, with its black boxes tied off, in 8.4 s and
under 1 GB, and the engine (163,860 cells and 37 black boxes) in 14 s and
1.7 GB, so netlists of this size are no obstacle. The five cell
libraries compile on their own as well (``iverilog -g2012`` on the five
files, 202 cell modules, each elaborated as a root).

The first netlists failed in three places, with the stimulus of every one
being the reset sequence with idle inputs:

* ``pra_llr_table``: ``out_set_o``, ``out_depth_o`` and ``out_last_o`` are X
  in every cycle after reset while ``out_valid_o`` is low. No table pass ran,
  so they stay X to the end. They are sideband fields of ``out_valid_o``.
* ``pra_llr_scale``: ``rec_set_o`` is X in every cycle after reset while
  ``rec_valid_o`` is low.
* ``pra_inline_reduced``: TLAST of ``m_axis_llr`` is X in every cycle after
  reset while TVALID is low. In the netlist it is ``u_egress.last_q``, a
  flop without reset, ANDed with a beat compare. Every other output and
  every register read passes.

We count these fields as control outputs, so their flops now have a reset
(``pra_llr_table``, ``pra_llr_scale``, ``pra_egress``), and the netlists of
commit 8e777a8 pass.

With ``GLS_ARGS=+x_payload`` the payload inputs are X instead of zero while
their valid is low, and configuration inputs stay known. This is a probe and
not part of the reset check. ``pra_rob``, ``pra_ingress``, ``pra_dma``,
``pra_llr`` and ``pra_engine`` pass, and so do the netlists of commit
8e777a8 of ``pra_llr_table``, ``pra_llr_scale`` and the reduced top.
``pra_asort`` fails, on the netlist of commit 8e777a8 as on the first one. ``cfg_ready_o`` is X in every
idle cycle, because it depends on the context in ``cfg_i`` while
``cfg_valid_i`` is low (the sort note has it low while a beat of that context
is in S1 or S2).

A copy of the ``pra_rob`` netlist with the reset of one control flop tied
off is listed under "Deliberate test bugs". In the copy, the line
``.RESETN(rst_ni),`` of the instance ``\out_count_q[0]$_DFF_PN0_`` (a
``DFFASRHQNx1`` that drives ``out_valid_o`` through one NAND) reads
``.RESETN(1'b1),``. The check fails from the first reset cycle.

X pessimism in the matrix store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The X bits of ``pra_chol_matrix`` come from the simulation, not from the
design. In the run of the table, 16 flops of ``x_q`` in the first copy (15
imaginary bits between 18 and 46 and one real bit 46) keep their power-up
X through the load edge, and each keeps it until a later write replaces
it. Every one of them is a bit whose D input the netlist forms from the
flop's own output twice. For ``x_o[862]`` (row 1, column 0, imaginary bit 46) the cone
in the load cycle is:

* an ``OA211x2`` with the flop output on B, the OR of the lower bits of
  the entry on A2 and 1 on A1 and C, then an ``INVx1``, which gives the
  inverted output;
* an ``AO21x1`` with the flop output on B, the same OR on A2 and 0 on A1,
  which gives the direct output;
* an ``AO221x1`` that ANDs the two on B1 and B2 and ORs in the loaded bit on
  C, with 0 on A1 and A2. Its output is the D input.

This is the hold and negate logic of the entry, which synthesis merged with
the load. The AND of a signal and its inverse is 0, so D is the loaded bit
for either value of the flop. With the flop at X, as it is from power-up,
each cell model passes the X on, and D is X wherever the loaded bit is 0.

We found this in three steps:

* The RTL, read by Yosys (``read_slang``, ``proc``) and written as a
  netlist of word-level operators, passes the same testbench in Icarus from
  the same all-X start.
* The RTL with ``Layers`` = 3, synthesized through a wrapper by the flow of
  ``make synth``, fails the same way in one bit. A dump of every net and
  cell pin of that run shows no cell whose inputs are known and whose output
  is X. The X flop holds X, and its D input is X in the load cycle through
  a cone of the form above.
* For the netlist of the table, we dumped the nets of the module from just
  before the load to the first checked cycle and evaluated the D cone of
  each of the 16 flops in the load cycle, with the functions of its cells
  from the Liberty files and the known nets at their dumped values. Every
  cone is X in three-valued logic. With its X leaves (the flop and other
  bits of its entry) drawn at random 64 times, every cone gives a single
  value, and that value is the bit that the RTL loads (the real part of the
  Gram entry, or the negated imaginary part).

The scripts of the last two steps were written for this search and are not
part of the project. ``make gls-reconverge`` runs the four cells of the
``x_o[862]`` cone in Icarus with the platform's cell models, for the flop
output and the lower-bit input at 0, 1 and X and the loaded bit at 0 and 1.
D is the loaded bit whenever the flop output is known, and X when it is X
and the loaded bit is 0. The run passes with exactly these values.

The reset check of ``pra_chol_matrix`` stays as it is and fails. A reset of
the store (6,912 flops) would make it pass without changing a value that
the design reads, so we did not add one. The top-level run of this unit, in
which every flop starts at a random two-state value, passes on the netlist
of the table above as it did on that of commit 523e558 (see "Netlists in the
top-level test").

Netlists in the top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-top UNIT=<unit>`` builds the inline harness of ``make sim`` with
every instance of the unit taken from its netlist, and runs one top-level
test on it with the arguments that ``make test`` gives (seed 3, watchdog
20,000 cycles). The test is ``top-dl_reset_mid`` unless ``GLS_TOP_TEST``
names another. It alternates uplink and downlink groups, holds TREADY low on
both output streams in 20 percent of cycles, resets the block halfway
through the last group and starts an ``ID`` read whose access phase falls in
the first cycle after the reset. Every LLR and every precoded sample is
checked against the models exactly as in the RTL run, which passes in 3,487
cycles.

``pra_dma`` and the own logic of ``pra_lookaside`` run in the lookaside
harness instead, with ``lookaside-bus_errors_reset_mid``: a ring of 16 with
10 descriptors, three bus errors on drawn descriptors, 20 percent stalls on
every AXI4 channel and a reset in mid-job, with the ``ID`` read in the first
cycle after it.

The build differs from ``make sim`` in these points:

* The RTL file of the unit is left out, and so is the RTL file of every other
  module that the netlist defines. The netlist is read with the platform's
  AO, INVBUF, OA and SIMPLE libraries and with ``dv/gls/top/asap7_seq.v``,
  which restates the flops, latches and clock gates of the SEQ library in
  two-state form, because Verilator does not read UDP tables. The macro
  models are those of ``make gls``, and their X values become random values
  in Verilator.
* The netlist starts from random state. The harness starts every flop and
  memory of the model at a random value, and ``asap7_seq.v`` draws the first
  value of every flop and latch from ``$urandom``. Without that, Verilator
  starts the output reg of an inlined cell at 0 whatever the random reset
  asks for. We saw this in the ``pra_gram_lane`` library, whose outputs read
  0 before the first edge with seeds 1 and 2 and differ between them with
  the change, so the runs made before commit 9f296f6 most likely started
  their netlist flops at 0. With the change, ``make gls-top
  UNIT=pra_gram_lane`` (netlist of commit f0df057) again printed the output
  of the RTL run line for line, in 3,487 cycles. The runs of
  ``pra_chol_column`` and ``pra_engine`` below were made on trees that hold
  that commit, so they start from random state too. The other units have
  not been run again.
* The parameter overrides of the RTL instances are dropped, because a
  netlist module has no parameters. Width warnings on port connections are
  turned on, and the target fails on any, so a netlist synthesized at other
  parameters than its instances cannot be connected.
* A unit below ``pra_stage`` is built into a stage library of its own from
  the same file list.
* ``pra_csr`` is taken from the ``pra_csr_inline`` netlist through the shim
  ``dv/gls/top/pra_csr.sv``, which stops the elaboration if the parameters
  differ from those of the full inline top.
* ``pra_ctx_store`` has an unpacked array port (``req_i``), which is a
  vector in the netlist, and Verilator does not connect one to the other.
  The shim ``dv/gls/top/pra_ctx_store.sv`` packs the array with element 0
  at the top, the order of a bit-stream cast, and places the netlist, which
  the build renames to ``pra_ctx_store_netlist`` in its copy.
* ``pra_whiten`` has two unpacked array ports (``vec_o`` and
  ``ctx_req_i``). The shim ``dv/gls/top/pra_whiten.sv`` packs both in the
  same order and places the netlist as ``pra_whiten_netlist``. The context
  store inside the unit runs from its own netlist
  (``GLS_TOP_PARTS_pra_whiten``), because the whitening netlist connects
  the request array of the store as one vector, which the RTL port does not
  take. The MAC array and its lanes run as RTL.
* A block that the unit's run left as a black box runs as RTL. The build
  renames the black box instance in a copy of the netlist
  (``pra_chol_rows_lane$pra_chol_rows.gen_lane[0].u_lane`` becomes
  ``pra_chol_rows_lane``). ``GLS_TOP_PARTS_<unit>`` can list blocks whose
  own netlists are read instead, as the earlier ``pra_llr`` attempt did with
  its table and scaling unit. The copy also breaks every line of more
  than 20,000 characters after each comma, because the connections of a
  black box can give one line more tokens than the Verilator preprocessor
  takes (40,000).
* The lanes, ``pra_llr_table``, ``pra_llr_scale``, ``pra_chol_pivot``,
  ``pra_chol_column`` and ``pra_chol_matrix`` are verilated once into a
  library of their own (``--lib-create``), as the stage is, and the harness
  places the library wrapper under the unit's name, once per RTL instance.
  Verilator otherwise holds the cells of a netlist once per instance. A
  test top of eight ``pra_precode_lane`` netlists (9,048 cells each) took
  0.97 GB to verilate, about 13 kB per cell and instance, so the 64 lanes of
  the precoder would have needed about 8 GB.
* ``pra_extend`` is verilated into a library of its own in the same way,
  and the stage library of the run places its wrapper. With one instance
  per stage library this holds no fewer cells, but the stage library is
  then built from RTL and the wrapper only, and the netlist step runs and
  is measured alone. We checked the placement with the RTL of the unit in
  the library (``make gls-top UNIT=pra_extend NETLIST=<file>``, the file
  being the unit's RTL files and packages joined, with ``SYNTHESIS``
  defined to leave the assertions out). That run printed the output of the
  RTL run line for line. With the assertions in, it stopped in cycle 7 on
  assertions of the PC block, PS blocks and PSK units inside the library.
  We did not look into this further, because the netlist has no
  assertions.
* ``dv/gls/top/gls_top.vlt`` keeps ``pra_engine`` from being inlined. With a
  netlist in the design Verilator inlined it, and the harness reads the
  engine ports through their scopes.
* ``pra_engine`` is a library unit too, with its sorters, extend units and
  LLR unit inside the library as RTL (the netlist copy names their modules,
  and the library reads the RTL file list of the build). The harness then
  places the library wrapper under the name ``pra_engine`` in each engine
  slot. The wrapper has the ports of the RTL engine with the same names and
  widths, and ``gls_top.vlt`` keeps it from being inlined, so the scopes
  that the harness reads still exist and ``public_flat_rd`` of
  ``dv/top/pra_sim.vlt`` applies to its ports.
* The model is compiled at -O0, because the run is short.
* ``UNIT=pra_inline`` and ``UNIT=pra_lookaside`` take the own logic of the
  top from its netlist, and its units (``SYNTH_BLACKBOXES_<top>``) run as
  RTL. ``pra_lookaside`` runs in the lookaside harness. A netlist module has
  no parameters, so an RTL unit that it places would get its module
  defaults. ``pra_core`` passes each unit the top's ``Cfg`` and nothing
  else, and ``pra_inline`` passes the precoder the default stream types, so
  the copy of the netlist gives every black box instance the ``Cfg`` of the
  top (``pra_pkg::FullCfg`` or ``pra_pkg::FullLookasideCfg``). The build
  fails if an instance did not get it, and a generated bind file places
  ``pra_gls_cfg_check`` in every instance of those units, which stops the
  elaboration when its ``Cfg`` differs from that of the top. The check is
  needed because ``FullLookasideCfg`` differs from the default only in
  ``variant``, which changes no port width. Type parameters that differed
  would change a port width and fail the width check.
* The netlist connects the unpacked array ports of ``pra_whiten``
  (``vec_o``, ``ctx_req_i``) as flat vectors, which Verilator does not take.
  A top netlist therefore places the shim ``dv/gls/top/pra_whiten_flat.sv``,
  which unpacks them with element 0 at the top of the vector (the order that
  the engine connections of the same netlist show) and places the RTL of
  the unit.

We ran ``make gls-top UNIT=<unit>`` once for each unit below, on the
netlists of the Icarus runs. The figures are wall time and peak memory of
the largest process, as the target prints them, on the shared machine at a
load average of about 13 to 24 on 8 cores. The C++ build ran 2 compile jobs
for ``pra_rob``, ``pra_dma`` and ``pra_ctx_store`` and 1 for the others. The builds of
``pra_rob``, ``pra_ingress`` and ``pra_asort`` used the optimization levels
of ``make sim``, the later ones -O0.

====================  ==================================  =========  ==================  ==============  ================  ===============
unit                  netlists in place of the RTL        instances  result              verilate        C++ build         run
====================  ==================================  =========  ==================  ==============  ================  ===============
``pra_rob``           ``pra_rob``, 29,083 cells           1          PASS, 3,487 cycles  143 s, 0.63 GB  535 s, 0.45 GB    9.5 s, 0.01 GB
``pra_ingress``       ``pra_ingress``, 22,767 cells       1          PASS, 3,487 cycles  197 s, 0.51 GB  1,194 s, 0.48 GB  9.8 s, 0.01 GB
``pra_asort``         ``pra_asort``, 6,389 cells          128        PASS, 3,487 cycles  77 s, 0.36 GB   950 s, 0.51 GB    33.1 s, 0.01 GB
``pra_egress``        ``pra_egress``, 2,678 cells         1          PASS, 3,487 cycles  95 s, 0.35 GB   526 s, 0.56 GB    45.4 s, 0.01 GB
``pra_csr``           ``pra_csr_inline``, 13,510 cells    1          PASS, 3,487 cycles  132 s, 0.42 GB  685 s, 0.52 GB    24.2 s, 0.01 GB
``pra_dma``           ``pra_dma``, 33,315 cells           1          PASS, 2,765 cycles  264 s, 0.67 GB  182 s, 0.48 GB    11.3 s, 0.01 GB
``pra_chol_scalars``  ``pra_chol_scalars``, 21,543 cells  1          PASS, 3,487 cycles  65 s, 0.54 GB   192 s, 0.56 GB    7.7 s, 0.02 GB
``pra_ctx_store``     ``pra_ctx_store``, 14,144 cells     1          PASS, 3,487 cycles  40 s, 0.41 GB   132 s, 0.54 GB    10.5 s, 0.01 GB
====================  ==================================  =========  ==================  ==============  ================  ===============

The ``pra_asort`` run also built its own stage library, which took about 14
minutes (4 to verilate and 10 to compile, from the file times).

Every run of the inline harness that passed printed the same output as the
RTL run, line for line, with 0 LLR and 0 sample mismatches, the same
statistics and the same register reads. The ``pra_dma`` run passed with 0
LLR mismatches in 73 records and the three injected errors, and was not
compared with an RTL run of the lookaside harness line by line. A copy of
the ``pra_egress`` netlist with a planted fault is listed under "Deliberate
test bugs".

The runs below came later, on the tree of commit f2046b7 for every module
other than the unit. The lanes, ``pra_llr_table``, ``pra_llr_scale``,
``pra_chol_pivot`` and ``pra_chol_matrix`` ran from their libraries, and
``pra_chol_rows``, ``pra_precode``, ``pra_chol_subst``,
``pra_precode_apply``, ``pra_chol``, ``pra_llr``, ``pra_whiten_mac``,
``pra_gram`` and ``pra_precode_form`` with their netlists in the harness and their black boxes as RTL. The library
build is the verilation and compile of the library, and the harness build
those of the harness, each given as the summed wall time and the larger peak
memory. The runs were made on the shared machine at a load average of about
19 to 23 on 8 cores, with 2 compile jobs (1 for ``pra_chol_rows``,
``pra_precode``, ``pra_gram`` and ``pra_precode_form``).


=========================  =======  =======  =========  ======  ==============  ================  ================
unit                       cells    netlist  instances  result  library build   harness build     run
=========================  =======  =======  =========  ======  ==============  ================  ================
``pra_gram_lane``          7,126    30425f5  32         PASS    169 s, 0.30 GB  424 s, 0.56 GB    43.3 s, 0.01 GB
``pra_precode_lane``       9,048    d4017dc  64         PASS    149 s, 0.30 GB  402 s, 0.56 GB    58.9 s, 0.02 GB
``pra_whiten_lane``        17,343   d4017dc  32         PASS    242 s, 0.39 GB  305 s, 0.56 GB    62.2 s, 0.02 GB
``pra_precode_form_lane``  24,870   d4017dc  32         PASS    366 s, 0.54 GB  364 s, 0.55 GB    103.2 s, 0.02 GB
``pra_chol_subst_lane``    36,763   d4017dc  7          PASS    423 s, 0.78 GB  305 s, 0.53 GB    20.2 s, 0.02 GB
``pra_chol_rows_lane``     50,052   d4017dc  8          PASS    546 s, 1.05 GB  207 s, 0.56 GB    38.7 s, 0.02 GB
``pra_llr_scale``          47,358   d4017dc  4          PASS    512 s, 0.95 GB  266 s, 0.55 GB    46.5 s, 0.02 GB
``pra_llr_table``          66,508   d4017dc  4          PASS    740 s, 1.30 GB  194 s, 0.55 GB    48.4 s, 0.02 GB
``pra_chol_pivot``         65,173   523e558  1          PASS    505 s, 1.32 GB  200 s, 0.56 GB    35.9 s, 0.02 GB
``pra_chol_matrix``        73,015   523e558  1          PASS    653 s, 1.44 GB  158 s, 0.55 GB    29.3 s, 0.02 GB
``pra_chol_rows``          57       523e558  1          PASS                    524 s, 0.55 GB    52.9 s, 0.01 GB
``pra_precode``            1,859    523e558  1          PASS                    686 s, 0.49 GB    20.1 s, 0.01 GB
``pra_chol_subst``         130,537  523e558  1          PASS                    1,274 s, 2.56 GB  25.5 s, 0.02 GB
``pra_precode_apply``      49,923   f2046b7  1          PASS                    310 s, 1.00 GB    12.8 s, 0.02 GB
``pra_chol``               83,386   523e558  1          PASS                    632 s, 1.67 GB    13.5 s, 0.02 GB
``pra_llr``                40,983   f2046b7  4          PASS                    374 s, 2.21 GB    15.9 s, 0.02 GB
``pra_whiten_mac``         37,486   30425f5  1          PASS                    183 s, 0.90 GB    9.4 s, 0.02 GB
``pra_gram``               104,907  30425f5  1          PASS                    541 s, 2.07 GB    13.2 s, 0.02 GB
``pra_precode_form``       112,958  f2046b7  1          PASS                    552 s, 2.19 GB    13.1 s, 0.02 GB
=========================  =======  =======  =========  ======  ==============  ================  ================

The netlist column gives the commit of the RTL that was synthesized. The
``pra_gram_lane``, ``pra_chol_pivot``, ``pra_chol_matrix``,
``pra_chol_subst``, ``pra_chol``, ``pra_whiten_mac`` and ``pra_gram``
netlists come from the parallel synthesis runs, and the others from
``make synth`` in this tree. In each case the files of the unit are the same at f2046b7. Every run
printed the same output as the RTL run of f2046b7 (``make sim``, then
``build/pra_sim`` with the arguments that ``make test`` gives
``top-dl_reset_mid``), line for line, in 3,487 cycles.


The whitening unit ran later, on the tree of commit f0df057, with its
netlist and that of its context store both synthesized in this tree from
that commit (``make synth UNIT=pra_whiten`` and ``UNIT=pra_ctx_store``,
59 s and 0.20 GB and 30 s and 0.18 GB of Yosys).
The harness build ran 2 compile jobs at a load average of about 30 on 8
cores. The run printed the same output as the RTL run of f0df057, line for
line, in 3,487 cycles.

==============  ======  ============================  =========  ======  ================  ===============
unit            cells   netlists                      instances  result  harness build     run
==============  ======  ============================  =========  ======  ================  ===============
``pra_whiten``  20,413  ``pra_whiten``,               1          PASS    222 s, 0.74 GB    13.4 s, 0.02 GB
                        ``pra_ctx_store`` (14,144)
==============  ======  ============================  =========  ======  ================  ===============

A copy of the shim that packs both arrays with element 0 at the bottom
fails the same test after 289 cycles, when an assertion of ``pra_asort``
in engine 1 sees a segment count of 22 in the first vector it gets. The
packing order of the shim is therefore the one that the netlist uses.

A library build rose from 0.30 GB for ``pra_gram_lane`` to 1.44 GB for
``pra_chol_matrix``, about 20 kB per cell at the top of that range.

The own logic of the two full tops ran last (``make gls-top
UNIT=pra_inline`` and ``make gls-top UNIT=pra_lookaside``, on the tree of
commit bee8123, whose RTL is that of f0df057), from the netlists of the
gate-level "Results" (``make synth UNIT=pra_inline`` and ``make synth
UNIT=pra_lookaside`` on the RTL of commit f0df057). Each synthesis took about 26 to 28 minutes of wall time at a peak of
1.6 GB, most of it in elaboration, at a load average of about 20 to 35 on 8
cores. The units of ``SYNTH_BLACKBOXES_<top>`` ran as RTL at the ``Cfg`` of
the top, with the bind check in place, and no port width differed. The C++
build ran 2 compile jobs. The inline top ran ``top-dl_reset_mid`` and the
lookaside top ``lookaside-bus_errors_reset_mid``.

=================  =======  =======  ==================  ================  ==============  ===============
top                cells    netlist  result              verilate          C++ build       run
=================  =======  =======  ==================  ================  ==============  ===============
``pra_inline``     96,853   f0df057  PASS, 3,487 cycles  1,714 s, 1.81 GB  247 s, 0.54 GB  20.5 s, 0.02 GB
``pra_lookaside``  80,487   f0df057  PASS, 2,765 cycles  687 s, 1.57 GB    224 s, 0.54 GB  13.8 s, 0.02 GB
=================  =======  =======  ==================  ================  ==============  ===============

The whole ``make gls-top`` took 34 minutes for the inline top and 18 for
the lookaside top, including the copy of the netlist. Every LLR and every
precoded sample was checked against the models as in the RTL run, with 0
LLR mismatches in 64 records and 0 sample mismatches in 72 REs (inline), and
0 LLR mismatches in 73 records with the three injected bus errors
(lookaside).

* The lookaside run printed exactly the output of the RTL run
  (``make sim-lookaside`` on the same tree), 49 lines.
* The inline run printed the output of the RTL run (``make sim``) except in
  one line. The RTL run gives ``ROB high-water mark: 12 (ROB_HWM), largest
  dispatch-to-write latency 324 cycles``, and the netlist run prints
  ``not in this build`` in place of the latency, because
  ``rob_max_latency`` drives no port and synthesis removes it. Every other
  statistic is read at the engine ports, which are RTL in this run.

The harnesses used to read the statistics from nets of the top
(``engine_vectors`` and the others), which the netlist keeps only as single
bits, so both now read them at the engine ports by instance path (see
"Figures"). Every test of both top-level lists (57 inline and 42
lookaside tests, seed 3, on the RTL) printed the same output, line for line,
with the harness of commit f0df057 and with the new one, and every one
passed.

We also checked that the ``Cfg`` check fires. A copy of the lookaside
netlist with the override taken off the four engine instances stops the
elaboration (``verilator --lint-only`` on the file list of the run) with
the message of ``pra_gls_cfg_check`` in ``g_engine[3]``.

We ran ``make gls-top UNIT=<unit> JOBS=2`` again on the netlists of commit
c87eb60 of the table in "Results", one at a time, for ``pra_whiten_mac``
and ``pra_chol_pivot``, whose RTL changed in commit f0df057, and for
``pra_chol_matrix``. The columns are as above, at a load average of
about 33 to 43 on 8 cores. The ``pra_whiten_mac`` run also built the stage
library, which is not in its figures.

======================  =======  =========  ===========================  ================  ================  ===============
unit                    cells    instances  result                       library build     harness build     run
======================  =======  =========  ===========================  ================  ================  ===============
``pra_whiten_mac``      36,204   1          PASS, 3,487 cycles                             401 s, 0.88 GB    26.4 s, 0.02 GB
``pra_chol_pivot``      65,780   1          PASS, 3,487 cycles           242 s, 1.33 GB    172 s, 0.56 GB    14.7 s, 0.02 GB
``pra_chol_matrix``     73,015   1          PASS, 3,487 cycles           251 s, 1.45 GB    90 s, 0.55 GB     13.8 s, 0.02 GB
======================  =======  =========  ===========================  ================  ================  ===============

Each printed ``pra_sim: PASS`` with 0 LLR and 0 sample mismatches in 3,487
cycles, the cycle count of the RTL run above, and the runs printed the same
output as each other, line for line. We did not compare them with a new RTL
run.

``pra_extend`` ran later, on the tree of commit ad6af96, whose RTL is that
of f0df057, with the netlist of the Icarus run (278,321 cells, 16
instances). Its library is placed in a stage library of the run, as
described above. The steps below are those that ``make gls-top`` runs, at
a load average of about 8 to 25 on 8 cores with 2 compile jobs.

=====================  ===============  ============
step                   wall time        peak memory
=====================  ===============  ============
library, verilation    2,617 s          5.24 GB
library, C++ build     289 s            0.57 GB
stage library          49 s             not recorded
harness, verilation    20 s             0.32 GB
harness, C++ build     11 s             0.21 GB
run                    221 s            0.04 GB
=====================  ===============  ============

It passed and printed the same output as the RTL run of f0df057 (``make
sim``, then ``build/pra_sim`` with the arguments that ``make test`` gives
``top-dl_reset_mid``), line for line, with 0 LLR and 0 sample mismatches
in 3,487 cycles. The whole target took 53 minutes with a peak of 5.24 GB.
The stage library and the harness built in about a minute because their
objects were in the compiler cache from the RTL run in the library
described above. The stage library time is taken from its file times.

Of the 2,598 s that the ``--stats`` report of the verilation counts,
2,222 s went to Verilator's inlining pass (``033_inline``), which folds the
cell models into the netlist modules. Its memory was 3.2 GB after that pass
and rose to 5.24 GB in the passes after it. The time of that pass grows much faster
than the cells. We verilated single blocks of the same netlist by hand,
with the flags of the library and without a make target. PS block 0 with
its two PSK units (21,448 cells) spent 2.8 s in the pass and the PC block
with its CORDIC (91,860 cells) 138 s, and a profile of the PC block run
showed the same loop as that of the whole unit. Keeping the PSK units as
modules of their own (``no_inline``) did not change the time of PS block
0, and ``-fno-inline`` moved the cost of the PC block into the scope and
link passes, so that it took 599 s in all. We expect a unit of this size
to verilate faster as several libraries, one per block, but did not try
it.

``make gls-top UNIT=pra_chol_column`` ran on the netlist of commit 1b930f9
(239,830 cells, 1 instance), passed with ``NETLIST=`` as the copy without
``src`` attributes of the Icarus run, alone among the large jobs at a load
average of about 8 to 28. The library took 920 s and 4.89 GB to verilate and
296 s and 0.56 GB to compile with 2 jobs, and the harness 21 s and 0.31 GB
to verilate and 66 s and 0.55 GB to compile. The test passed in 3,487
cycles (30.4 s, 0.04 GB) and printed line for line the output of the RTL
run of ``top-dl_reset_mid`` made earlier in this tree on the RTL before
commit 1b930f9.

``pra_engine`` ran last, on the tree of commit 9060fed, whose engine and
black box RTL is that of f0df057, with the netlist of ``make synth
UNIT=pra_engine SYNTH_PARTIAL=1`` on commit f0df057 (164,181 cells of its
own, 37 black boxes, 4 instances). The four engines share one library with
the netlist and the RTL of the 32 sorters, 4 extend units and the LLR unit
that it leaves as black boxes. The library took 1,493 s and 3.13 GB to
verilate and 120 s and 0.54 GB to compile with 2 jobs, and the harness 8 s
to verilate and 36 s to compile, at a load average of about 17 to 28 on 8
cores. Three earlier attempts at the verilation were stopped, two when
they passed 2.9 GB of their whole process tree (after 8 and 9 minutes, the
second with ``-fno-dfg``) and one for time after 20 minutes. The test
passed in 3,487 cycles (24.7 s) and printed the output of the RTL run of
``top-dl_reset_mid`` made on commit ffb79e7, whose RTL and harness are
the same, line for line, statistics included, so the harness reads the engine ports of the library wrapper by
their scope names as it does in the RTL.

The units below did not run in the top-level test:

* The whole reduced top, which adds up to about 7.1 million cells in the
  top totals of the synthesis note (see "Not run" below).

Not run
~~~~~~~

* The requirements ask that the synthesized netlist passes one top-level
  test. No complete top netlist exists, because ``pra_inline`` is
  synthesized around its engines and factorization and the reduced top
  around five units. The reduced top ran the reset and register test above
  with its black boxes tied off. Its ``m_axis_dl`` outputs come straight
  from the tied-off precoder, so their check says nothing. The own logic
  of the full inline and lookaside tops passed the same kind of reset
  check, and one top-level test each with their units as RTL. The units
  ran one at a time in the top-level test (see above).
* A top stitched from the unit netlists would not fit this machine. With
  each block counted once per instance, the unit netlists that the reduced
  top needs, all synthesized at the full configuration, come to about 8.2
  million cells (two engines of 2.2 million, factorization
  1.27 million, precoder 1.54 million, whitening 0.63 million, Gram 0.33
  million). Icarus took 10 to 12 kB of compile memory per cell in the runs
  above, so that top would need roughly 80 to 100 GB against the 23 GB of
  the machine. In the top-level runs Verilator took from about 19 kB per
  netlist cell (the ``pra_extend`` library) to more than 40 kB (``pra_llr``
  with its table and scaling), so it would not fit either.
* The engine ran its own logic only, with its sorters, extend units and
  LLR unit tied off, and the LLR unit without its table and scaling. The
  factorization, whitening and precoder units likewise ran their own logic
  with their blocks tied off, and each block ran alone.
* The top-level run of the ``pra_precode_form`` netlist of commit c87eb60
  did not run.
* The runs are zero-delay with no SDF, so no setup, hold, recovery or
  removal check is made. The cell models are UDPs, which can be more or less
  pessimistic about X than the silicon.
* The transaction tests are a few transfers each and do not replace the unit
  testbenches. None of the ``make gls`` and ``make gls-top`` runs is in
  CI.
