Verification
============

The design is checked against bit-exact C++ models in ``model/``: the
group pipeline (Gram matrix, factorization, whitening and group scalars),
the detector (tree search, sort, retries and LLRs) and the precoder.
``model/pra_ber`` adds a double-precision strict-sort K-best for the
accuracy target. The models, the harnesses and the tests are written from
the interface, register, algorithm and microarchitecture notes, not from the
RTL. Where a model and the RTL disagree, the notes decide which one is
fixed. Expected values come from a model or from an independent reference,
never from the design.

We check at three levels:

* two C++ harnesses around the Verilator models of ``pra_inline`` and
  ``pra_lookaside``;
* unit testbenches for the hardest units;
* Python checks that compare the models and the RTL with NumPy.

Proofs, mutants, coverage, lint, elaboration and gate-level runs complete
the picture. Every figure is in "Results" at the end.

Method
------

Inline harness
~~~~~~~~~~~~~~

``build/pra_sim`` (``make sim``, sources in ``dv/top``) plays firmware on the
APB4 port, a source on ``s_axis_rx`` and sinks on ``m_axis_llr`` and
``m_axis_dl``. A run draws its groups first. An uplink group gets an i.i.d.
channel with entries CN(0, 1/N_r), unit-energy Gray-mapped symbols and noise
of variance N0 = 10^(-Es/N0 / 10). H and y are quantized to s0.15 with the
scale 0.5 min(1, sqrt(N_r / 16 n_layers)), and the job gets N0 in that scale
squared. Stream lanes at or above ``n_rx`` carry random values, which the
block must ignore. A downlink group gets H = U S V^H with singular values
spread evenly in dB down to 1/``--cond`` (i.i.d. without it), and random QAM
symbols scaled for an output RMS near 1/8 of full scale.

Every cycle the harness sets its inputs, lets the model settle, samples the
outputs and takes the rising edge.

* Firmware pushes a job by writing the staging registers that changed and
  reading ``JOB_PUSH``, which must accept it with the predicted sequence
  number. At most 7 jobs are outstanding.
* The source sends a group only after its job is accepted, with random idle
  cycles between beats under ``--gap``.
* Each sink drops TREADY in a random share of cycles. It cuts its stream
  into records or REs, checks TKEEP, TLAST and zero lanes on every beat and
  that a beat held under backpressure does not change, and compares every
  LLR and every precoded sample bit-exactly with the models. The two streams
  are checked apart, because the interface lets them leave in either order.
* Every vector must meet the latency bound B(v) from dispatch and the stage
  bound E(v) from admission (engine note, "Latency bound" and "Stage
  bound"). Reservations, admissions and completions are read at the engine
  ports by instance path (``u_core.g_engine[e].u_engine``).
* ``in_stages_o`` of an engine must stay at or below 11, at or below 7 while
  it holds a vector of more than four layers, and at or below 3 while one of
  those also has K above 43. ``--require-full``, ``--require-stage-full`` and
  ``--require-overlap`` make the number of times a limit is reached, or of
  groups started while every engine holds an older group, a pass mark.
* ``--require-retry-overlap`` makes a pass mark of the retries made beside
  another vector. A retry counts when ``in_stages_o`` of its engine stays at
  2 or more from the admission of its vector to the record, because the
  retry falls in between. The harness reads no retry at the engine ports, so
  the retries of each vector are taken from the model, and ``CNT_RETRY``
  must match their sum.
* After the last record the harness reads the counters, ``QUEUE``,
  ``STATUS`` and ``irq_o`` and compares them with values derived from the
  stimulus and the models.
* Every uplink run prints the average cycles per vector per engine, taken
  over the window from the first input beat to the last vector.
  ``--max-cycles-per-vector C`` makes C its pass mark, and the run fails
  when the average is above C or no vector reached an engine. The option
  needs uplink groups, so it is refused with ``--dl`` and
  ``--register-map``.

Every run starts with a reset of 4 cycles. TREADY, PREADY and both TVALIDs
must be low in reset and in the first cycle after it. The setup phase of an
``ID`` read (or of an ``IRQ_ENABLE`` write with ``--first-write irq-enable``)
is driven in the last reset cycle, so its access phase falls in the first
cycle after reset, and it must be extended by one cycle. With
``--reset-mid`` the block is reset halfway through the last group of a first
batch, and a second batch of fresh jobs is checked in full, with sequence
numbers and counters from 0.

A run fails with exit code 1 on an assertion, a mismatch, a protocol or APB
error, a missing record, a latency over either bound, a missed pass mark,
a watchdog time without progress, or the cycle limit of 200,000 plus 400
per vector.
Progress is an input beat, an APB transfer, an output beat or a completed
vector. The watchdog is ``--watchdog`` when given, and otherwise the largest
of 20,000 cycles and, over the vectors of the run, 11 times the vector time
T(v) of a vector of up to four layers or 7 times that of a longer one,
because an engine that writes no record holds at most that many vectors.

``build/pra_sim`` prints its options when it is given a wrong one. Two of
them need a word:

* ``--full-queue`` runs ten rounds of nine jobs. Each round fills the queue
  to 8, stages a ninth job and offers a start marker. Calibration rounds
  find the cycle of the framer's pop by reading ``QUEUE``, and push rounds
  place the ``JOB_PUSH`` read from the cycle before the pop to two cycles
  after it. A push up to the cycle of the pop must be refused with cause 10,
  and a later one accepted.
* ``--register-map FILE`` runs the register check of
  ``dv/tests/cases/register_map.tsv`` from reset, with no traffic: every
  reset value, the RW fields with patterns and single byte lanes, writes to
  read-only registers, all 989 unmapped word offsets (each with PSLVERR),
  the ``STATUS`` and ``irq_o`` rules, the push refusal, two accepted pushes
  (inline) and the ring write rules.

Lookaside harness
~~~~~~~~~~~~~~~~~

``build/pra_sim_lookaside`` (``make sim-lookaside``, sources in
``dv/lookaside``) drives ``pra_lookaside``. ``build/pra_sim --variant
lookaside`` runs it with the same arguments, and exits with code 2 naming
``make sim-lookaside`` when it is missing. It draws its groups with the
stimulus of the inline harness and shares its APB master, job encoding and
record comparison.

The AXI4 port is answered by a sparse memory model. Each channel stalls in
``--backpressure`` percent of cycles, the first R beat of a burst returns
``--mem-latency`` cycles after its AR, bursts return in order and W may
arrive ahead of AW. The model is reset with the block and forgets every
transaction in flight. Each descriptor gets a 64 KB window with its channel
part, sample part, LLR records and status word at random 64-byte offsets,
or just below a 4 KB boundary with ``--near-4k``.

Firmware reads ``BUILD``, enables every interrupt, tries one push (refused
with cause 12), programs the ring and advances ``RING_TAIL`` in batches while
it polls ``RING_HEAD``, so the ring wraps while the DMA runs. By default one
bus error (SLVERR at odd seeds, DECERR at even ones) hits the middle
descriptor of the last batch. ``--bus-errors N`` draws N errors of any kind
on drawn descriptors and beats, ``--bad-descriptor`` adds descriptors that
fail their checks, and ``--reset-at PHASE`` resets the block and the memory
in one phase of a drawn job, after which firmware rebuilds the ring from
index 0. The other options drive the interrupt, clear, enable, doorbell and
ring write rules as the test plan describes.

Every cycle the harness checks the AXI4 master:

* valids and readies low in reset and in the first cycle after it, and
  RREADY and BREADY high otherwise;
* stable payloads, and INCR bursts of 64-byte beats on ID 0 of at most 256
  bytes with no 4 KB crossing;
* no access outside the ring and the buffers of its descriptors, at most 8
  descriptors held and 32 data bursts in flight;
* data read in job order and each word of a good job once, LLR records in
  RE order with their WSTRB, and no read or LLR write of a job issued later
  than the cycle after its error response;
* each status word once, in ring order, after the B of every LLR write of
  its job, and ``RING_HEAD`` never past an unanswered status write;
* no request in the 300 cycles after the ring drains.

The latency bounds and the throughput pass mark are checked as in the inline
harness, with the throughput window running from the first AR to the last
status write. At the end the counters, ``RING_HEAD``, the DMA counts,
``STATUS`` and ``irq_o`` are compared with values derived from the injected
faults and the models. The watchdog is that of the inline harness plus the
memory latency.

Initial state, seeds and limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every model is built with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``. The harnesses set Verilator's random reset and seed
from ``--seed``, and ``make`` passes ``+verilator+rand+reset+2
+verilator+seed+$(SEED)`` to every unit testbench, so every flop and memory
starts at a value drawn from the seed. ``SEED`` defaults to 3. The stimulus
is drawn from the same seed, so a test repeats exactly.

Every testbench holds ``rst_ni`` low from time 0, before the first clock
edge, so no assertion sees a clock edge out of reset. The SystemVerilog
benches of ``dv/unit`` and ``dv/gls`` drive it low at time 0. The C++
benches evaluate the model once with the clock low and then drive
``rst_ni`` low at the same time 0. The formal harnesses assume reset in
their first step.

Each unit testbench has its own cycle watchdog, and ``dv/run_one.sh`` stops
any test after ``TEST_TIMEOUT`` seconds (900 by default), which fails it.

Known failures
~~~~~~~~~~~~~~

``dv/known_failures.txt`` lists, one name a line, the tests that may fail
without failing ``make test``. ``dv/summary.sh`` reports each of them on a
line of its own and names any listed test that passed. A listed test also
has a line in the README's known issues. The list is empty.

Test plan
---------

``make test VARIANT=inline SEED=3`` runs every top-level test of
``dv/top/tests``, every unit testbench, the Python checks and ``make
ber-quick``. ``make test VARIANT=lookaside`` runs the tests of
``dv/lookaside/tests`` instead of the inline ones and adds ``make
lookaside-memory-test``. A top-level test is ``build/pra_sim --variant
<build> --seed $(SEED) --watchdog 20000`` followed by the line in
``<name>.args``, so a test's own ``--watchdog`` comes later and wins. It
passes when the harness exits with 0. Unless its line says otherwise, a test
runs 64 antennas, four 64-QAM layers, K = 32, 16 segments, alpha = 0.25, 20
dB and groups of 16.

The runs of the throughput and precoder targets are make targets outside
the lists. ``make throughput`` and ``make throughput-lookaside`` run 4,096
vectors at seed 11 with ``--max-cycles-per-vector 45``, and ``make
precode-sqnr`` runs with ``--min-sqnr 45``. Each fails when its figure
misses the target. In the inline list ``throughput_short`` holds 512
vectors to the same throughput mark. The lookaside list has no run of the
target case, because its tests stall the bus, inject errors or run a few
jobs, so only ``make throughput-lookaside`` checks the mark through the DMA.

Inline tests
~~~~~~~~~~~~

Traffic, framing, the job queue, resets and registers:

==============================  ================================================  ==============================================
Test                            Drives                                            Shows
==============================  ================================================  ==============================================
``random_backpressure``         96 vectors, 30 % output backpressure and input    TKEEP, TLAST and held beats
                                gaps
``back_to_back``                128 vectors at full input rate                    a new group while the previous one is in
                                                                                  flight (DR-01)
``group_size_1``                groups of one RE                                  rate and records at the smallest group (DR-08)
``group_size_4``                groups of four REs                                the same at four REs (DR-08)
``throughput_short``            512 vectors with ``--max-cycles-per-vector 45``   survivors, examined points and bank occupancy
                                                                                  per stage (DR-06, DR-07), and the throughput
                                                                                  target over a window that includes the
                                                                                  pipeline fill
``rob_full``                    ``m_axis_llr`` stalled in 95 % of cycles          every ROB slot reserved, dispatch held
``framing_missing_tlast``       groups of 8 with a missing TLAST                  the group still runs, ``CNT_FRAMING`` (DR-12)
``framing_tlast_channel``       an early TLAST in the channel part                the group dropped whole (DR-12)
``framing_tlast_sample``        an early TLAST in the sample part                 the complete REs kept (DR-12)
``framing_seq_gap``             a pushed job whose group is never sent            the job popped and counted (DR-12)
``stale_group``                 a cut group resent with its old number            only the resent group lost (DR-20)
``slow_group``                  five groups that pause 600 cycles and end early   no context slot leaks (DR-17)
``queue_full_pop``              ``--full-queue``                                  a push into a full queue refused, also in the
                                                                                  cycle of a pop
``staging_rewrite``             random staging writes after every push            queued and running jobs run as pushed
``reset_mid``                   reset with older groups in flight, then 96        sequence numbers and counters from 0
                                vectors
``reset_mid_first_write``       ``reset_mid`` with ``--first-write irq-enable``   a write in the first cycle after each reset
``engine_reset_mid``            eight layers, and four at alpha 1/256, by turns   reset with recirculating and retrying vectors
``register_map``                the register check from reset                     every register, unmapped offsets, strobes,
                                                                                  ``JOB_PUSH``
==============================  ================================================  ==============================================

Detection corners and engine stress:

==============================  ================================================  ==============================================
Test                            Drives                                            Shows
==============================  ================================================  ==============================================
``all_fail_clamped``            alpha = 1/256                                     every child of a depth fails, retries and
                                                                                  fallbacks at every depth (DR-03, DR-15, DR-18)
``all_fail_worst``              the same in the worst-metric fill                 the other fill mode (DR-03)
``all_fail_k1``                 four QPSK layers, K = 1, one segment              nearest-point depths within the bounds (SR-02)
``agree``                       35 dB, K = 2, worst-metric fill                   survivors that agree, so the fill rule sets
                                                                                  the LLR
``rank_deficient``              every third group with two equal columns          flag and counter, LLRs exact (DR-16)
``rank_deficient_mmse``         the same with loading                             the flag under loading (DR-16)
``mixed_qpsk_256``              QPSK and 256-QAM layers in one vector at 24 dB    mixed constellation scales (DR-02, DR-21)
``noise_free_orders``           every order and QPSK with 256-QAM without noise   zero bit errors (DR-02)
``mmse``                        loading                                           bias removed before the metric table (DR-05)
``layer_counts``                1 to 8 16-QAM layers by turns                     every entry stage, recirculation from 5 layers
``eight_layers``                eight layers at full rate                         recirculation under the loop limit
``mixed_eight_four``            eight and four layers, 40 % backpressure          the loop limit reached 20 times or more
``overtake_five_layers``        four QPSK layers at K = 1 and five 256-QAM        later vectors entering ahead (ER-01)
                                layers at K = 64 by turns
``engine_bank_wait``            K = 2 and K = 64, alpha 0.25 and 1 by turns,      records and counters only, not the bank wait
                                20 % backpressure                                 (known issues)
``engine_eight_four_long``      2,048 vectors of eight, four and four layers      the loop limit reached 200 times or more
``engine_limits_long``          2,048 vectors, one eight-layer group to five of   loop and stage limits each reached 200 times
                                four                                              or more
``engine_retry_overlap``        alpha 1/256, 0.25, 0.03 and 0.25 by turns         200 or more retries beside other vectors
``engine_group_overlap``        four layers at K = 32 and eight at K = 64 by      16 or more groups started while every engine
                                turns                                             holds an older one
``engine_wide_drops``           K = 64, alpha 4, 10 dB                            the limit of 3 (ER-04), dropped paths counted
==============================  ================================================  ==============================================

Downlink, where every test also checks ``CNT_PRECODED``:

==============================  ================================================  ==============================================
Test                            Drives                                            Shows
==============================  ================================================  ==============================================
``dl_sqnr_cond1``               eight layers on 64 antennas, condition number 1   SQNR of at least 45 dB
``dl_sqnr_cond10``              the same at condition number 10                   the same
``dl_sqnr_cond100``             the same at condition number 100                  the same
``dl_four_layers``              four layers on 64 antennas, condition number 10   SQNR and samples at four layers
``dl_16_antennas``              four layers on 16 antennas                        one beat per RE with lanes 16 to 31 zero
``dl_one_layer``                one layer on 40 antennas, 20 % backpressure       a second beat with lanes 8 to 31 zero
``dl_rank_2``                   16 REs of two layers, condition number 10         a rank that no other test uses
``dl_rank_3``                   the same with three layers                        the same
``dl_rank_5``                   the same with five layers                         the same
``dl_rank_6``                   the same with six layers                          the same
``dl_rank_7``                   the same with seven layers                        the same
``dl_example_channel``          h = [1, j] on two antennas                        the DR-19 case against the model
``dl_group_size_1``             groups of one RE                                  TLAST on every RE
``dl_cut_channel``              an early TLAST in the channel part                nothing from the cut group
``dl_cut_symbols``              an early TLAST in the symbol part                 the complete REs
``dl_rank_deficient``           every third group with two equal columns          exact samples, flag and counter
``dl_saturation``               eight 256-QAM layers on 16 antennas at 60 dB,     100 or more samples at the rails
                                symbol scale 0.9
``dl_full_scale``               the same on 64 antennas at symbol scale 1.0       saturation on full-width REs
``dl_reset_mid``                uplink and downlink groups by turns, reset in a   reset with downlink REs in flight
                                downlink group
``dl_reset_mid_first_write``    ``dl_reset_mid`` with                             the write after each reset
                                ``--first-write irq-enable``
``mix_back_to_back``            uplink and downlink groups by turns at full rate  a downlink group in the Gram unit beside
                                                                                  uplink vectors
``mix_backpressure``            the same with 30 % backpressure on both streams   one stream stalled while the other runs
==============================  ================================================  ==============================================

Lookaside tests
~~~~~~~~~~~~~~~

Descriptors, ring and data path, and the ring write refusals. Each refusal
test runs 8 descriptors in a ring of 8 and expects PSLVERR for every refused
write, the register unchanged, ``STATUS.RING_REFUSED`` and no read of a slot
that was not handed over.

==============================  ================================================  ==============================================
Test                            Drives                                            Shows
==============================  ================================================  ==============================================
``client_command``              ``--ring 256 --jobs 40``, 30 % stalls, one bus    the lookaside command of the requirements
                                error
``random_stalls``               50 % stalls, memory latency 5, one drawn bus      holds under stalls
                                error
``ring_wrap``                   a ring of 4 slots                                 wrap and refill with at most 3 outstanding
``ring_empty_refill``           the ring empty for 300 cycles between batches     the DMA idles and resumes
``near_4k``                     data parts just below 4 KB boundaries             bursts split at 4 KB
``bursts_in_flight``            memory latency 400                                32 read bursts in flight, ``DMA_RD_HWM``
``eight_layer_jobs``            eight 64-QAM layers                               long channel parts
``rx16_mixed``                  16 antennas and mixed orders                      lanes 16 to 31 ignored, a 20-LLR record
``all_fail``                    alpha = 1/256                                     fallback records written
``bad_descriptors``             field, alignment and downlink descriptors         causes 3, 11, 9, no data read (DR-22)
``bad_fields``                  seven refused among 14 good descriptors           causes 3, 5, 8 and 11 (DR-22)
``bad_status_address``          four misaligned ``STATUS_ADDR`` among good ones   no write in their lines, head passes, error count only
``bad_status_address_field``    misaligned ``STATUS_ADDR`` with a field cause     as above, with the field cause, 20 % backpressure
``ring_disable_mid``            ``ENABLE`` cleared four times, ``IDLE`` polled    read descriptors finish, the rest wait, at
                                                                                  most two descriptor reads after each clear
``ring_restart``                a drain, ``IDLE`` polled, ``RESTART``              jobs from index 0 with sequence numbers from 0
``ring_restart_resize``         the same, with the ring moved and shrunk to 4     a size write before the restart refused
``ring_restart_busy``           ``RESTART`` while enabled, while setting          each refused with PSLVERR and
                                ``ENABLE`` and in every busy state of a drain     ``RING_REFUSED``, then accepted when idle
``ring_restart_idle``           a restart with memory latency 2                   head, tail and ``RING_STATUS`` in the first
                                                                                  access after it (RR-13)
``ring_restart_bus_error``      a sample read error, then ``RESTART``             the abort, ``IDLE``, more jobs after it
``ring_restart_abort_reads``    a channel read error with one job at a time       ``IDLE`` held at 0 by the aborted job's
                                                                                  open reads
``doorbell_full``               the tail rewritten while the ring is full         no descriptor read
``register_map``                the register check from reset                     every register of the lookaside build, no AXI
                                                                                  request
``ring_refusal_tail_size``      a tail at the size and at 0xFFFF                  refused (RR-01)
``ring_refusal_tail_back``      a tail moved back, and behind the fetch index     refused (RR-01)
``ring_refusal_size_enabled``   size and base writes while enabled                refused (RR-05, RR-08)
``ring_refusal_size_busy``      a size write after ``ENABLE`` is cleared          refused, then a resize of the drained ring
``ring_refusal_size_small``     sizes of 1 and 0                                  refused
``ring_refusal_strobe``         sizes and tails written with PSTRB 0x1, 0x2 or    refused (RR-02)
                                0xE
``ring_refusal_enable_small``   ``ENABLE`` and a tail before the size             refused (RR-09)
``ring_refusal_base_low``       a base with bits 5:0 set                          read back aligned
==============================  ================================================  ==============================================

Bus errors, interrupts and resets. A reset test must see no access to a
buffer of the first batch after the reset, and a first-write test must find
its write taken and in use for the rest of the run.

========================================  ================================================  ==============================================
Test                                      Drives                                            Shows
========================================  ================================================  ==============================================
``bus_error_columns``                     an error in the channel part                      the group dropped whole (DR-13)
``bus_error_samples``                     an error in the sample part                       the exact RE count (DR-13)
``bus_error_decerr``                      ``bus_error_samples`` with DECERR at every seed   the other response (DR-13)
``bus_error_write``                       an error on an LLR write                          ``RECORDS`` of the status word
``bus_error_descriptor``                  an error on a descriptor read                     skipped, ``RING_HEAD`` past it
``bus_error_status``                      an error on a status write                        counted only
``bus_errors_drawn``                      5 drawn errors                                    counters and ``STATUS`` summed
``bus_errors_samples_4k``                 4 sample-part errors, parts below 4 KB            exact RE counts at split bursts
                                          boundaries
``bus_errors_ring_wrap``                  4 drawn errors and a field error in a ring of 4   skips and aborts while the ring wraps
``bus_errors_in_flight``                  4 sample-part errors, memory latency 400          the data of later bursts dropped
``bus_errors_interrupt``                  6 drawn errors                                    ``irq_o`` two cycles after each
``bus_errors_descriptor_reads``           4 descriptor read errors                          several skips per pass, interrupt timing
``bus_errors_status_writes``              4 status write errors                             counted only, interrupt timing
``bus_errors_status_after_write_abort``   4 LLR write errors, each with a status write      the second error counted and timed
                                          error
``bus_errors_status_after_read_abort``    the same after sample-part errors                 the same
``abort_reaction_reads``                  memory latency 2                                  no AR of an aborted job after its limit
``abort_reaction_writes``                 70 % stalls                                       no LLR AW of an aborted job after its limit
``collide_status_clear``                  ``STATUS.BUS_ERROR`` cleared one or two cycles    a set wins over a clear
                                          after each error
``collide_counter_clear``                 the same for ``CNT_BUS_ERROR``                    the counter keeps its increment
``reset_mid_job``                         reset while the last job reads its samples        the ring rebuilt from 0
``bus_errors_reset_mid``                  the same, then 3 drawn errors                     error handling after a reset
``reset_descriptor_read``                 memory latency 200                                reset with a descriptor read outstanding
``reset_channel_read``                    a drawn job                                       reset after a drawn number of its channel
                                                                                            words
``reset_sample_read``                     a drawn job                                       reset after a drawn number of its sample words
``reset_llr_writes``                      a drawn job                                       reset after a drawn number of its LLR writes
``reset_status_write``                    a drawn job                                       reset between the AW and B of its status write
``reset_abort_drain``                     a read error on a drawn job                       reset while its data drains
``reset_status_bus_errors``               reset in a status write, then 4 drawn errors      interrupt timing after the reset
``reset_descriptor_read_first_write``     ``reset_descriptor_read`` with                    the write taken
                                          ``--first-write irq-enable``
``reset_abort_drain_first_write``         ``reset_abort_drain`` with the same option        the same
``reset_llr_writes_first_write``          ``reset_llr_writes`` with                         the base used by every read
                                          ``--first-write ring-base``
``reset_status_write_first_write``        ``reset_status_write`` with the same option       the same
``reset_ring_drain``                      reset alone in the drain after ``ENABLE`` is      an ``ID`` read after reset, then a normal
                                          cleared                                           run
``reset_ring_drain_first_restart``        the same, with ``RESTART`` in the first cycle     accepted with no effect
                                          after reset
========================================  ================================================  ==============================================

Unit tests
~~~~~~~~~~

A unit testbench lives in ``dv/unit/<unit>`` with its ``files.f`` and runs
as ``make unit-<unit>``. Those with a ``main.cpp`` are driven from C++ and
compare with the models of ``model/``. The others are self-checking
SystemVerilog with a model written from the unit's note. Every unit
testbench also resets its unit in mid-traffic and goes on with
new traffic, and most offer an input in the first cycle after reset.
``pra_llr`` and ``pra_fetch`` have no testbench of their own. The engine
testbench and the top-level tests cover them.

==============================  ==========================================================================================
Test                            Drives, and the reference
==============================  ==========================================================================================
``unit-pra_csr``                every register with random strobes, pushes until full, each refusal cause, set and clear
                                in one cycle, counter saturation, the ring rules with a random head, every outcome of
                                ``RING_CTRL.RESTART``, ``RING_STATUS``, the tail at a + 1 and the restart in the first
                                cycle after reset, against a register model (RR-01 to RR-13)
``unit-pra_ingress``            groups at full rate and with backpressure, every framing fault, a group closed by
                                ``abort_i``, against a framer model (DR-12, DR-20)
``unit-pra_gram``               random groups, against an integer model of the Gram unit
``unit-pra_chol``               the greedy sorted-QR trap, equal columns, QPSK beside 256-QAM at norms 1 and 0.02, random
                                groups to condition number 100, against the group model and double precision, with the
                                cycle count per layer count (DR-04, DR-16, DR-21)
``unit-pra_whiten``             cut, empty and dropped groups, five groups against four slots, simultaneous releases, a
                                slow group, against an integer model (DR-01, DR-17)
``unit-pra_group``              the Gram, factorization and whitening chain with cut groups and every slot held, against
                                the group model
``unit-pra_extend``             every order, root dealing, rings inside the radius, nearest-point mode, against the
                                detection model, with the 9-cycle table set-up (DR-14). At the saturated radius every
                                examined point must pass, and the examined count must lie within the points of the
                                rings that r - Gamma reaches, from a double-precision reach estimate with a margin of
                                2^-8
``unit-pra_asort``              every segment count, hand-over chains, drops, nearest mode, retries, against the detection
                                model
``unit-pra_engine``             every order noise-free, mixed orders, loading, failing children in both fill modes,
                                crafted fallbacks and retries, eight layers to the loop limit, every layer count, K = 1,
                                against the detection model (DR-02, DR-03, DR-05, DR-14, DR-15, DR-18, ER-04)
``unit-pra_rob``                four engines finishing in one cycle, every bank full, random finish order, against a queue
                                model (DR-11)
``unit-pra_egress``             back-to-back records, backpressure and sparse input, against a beat model
``unit-pra_dma``                the tail moved in random steps, read and LLR write errors, refused descriptors, 4 KB
                                boundaries, a misaligned ``STATUS_ADDR`` alone and with a field cause (no write in its
                                line, retired in ring order, not counted as done), three drains that check ``IDLE`` (after
                                a drain, a full ring dropped unread and restarted at index 0, a lone job aborted on its
                                first beat with its reads still open), against memory and core models, with every WSTRB
                                checked against the lane of its address (DR-13, DR-22, RR-06, RR-09)
``unit-pra_precode``            directed shapes, one RE per group, random groups with gaps and backpressure, against the
                                precoder model
``unit-pra_precode_reduced``    the same at the reduced configuration
``unit-pra_fifo``               random push and pop with backpressure at depths 1, 3, 4 and 64, eight resets in
                                mid-traffic with a push in the first cycle after each, against a queue model
``unit-pra_event_queue``        the worst burst of the engine's backlog bound (4 events a cycle for 3 cycles, a backlog
                                of 10) and random bursts within it, with a reset in mid-traffic, against a count model
==============================  ==========================================================================================

Python and model checks
~~~~~~~~~~~~~~~~~~~~~~~

The Python checks in ``dv/py`` run the model tools, the harness or a unit
testbench and compare the results with NumPy.

==========================  ==============================================================================================
Check                       Runs, and the reference
==========================  ==============================================================================================
``test_exhaustive``         the detection model on four-layer 16-QAM, noise-free and fallback cases, against exhaustive
                            max-log detection
``test_factor_model``       the group model on directed cases and 320 random contexts, against NumPy within 2^-10
``test_factor_rtl``         the contexts of ``unit-pra_group``, L and A against NumPy within 2^-10
``test_top_factor``         ``pra_sim --dump`` with mixed orders, loading and equal columns, L and z = A y against NumPy
                            within 2^-10
``test_precode_weights``    ``pra_sim --dl --unit-symbols`` in eight runs up to condition number 100, W against NumPy
                            within 2^-10, and up to condition number 3 also H^T W against a scaled identity within 10^-2
                            (DR-19)
``test_register_map``       the registers and interface notes, ``pra_regs.h``, the RTL and ``register_map.tsv`` against
                            each other
``ber-quick``               ``pra_ber`` from 20 to 24 dB with 20,000 vectors a point, the gap at BER 1e-3 to the
                            double-precision strict sort within 0.3 dB
``lookaside-memory-test``   the AXI memory model of the lookaside harness alone, its order, latency, 40 bursts in flight,
                            strobes, errors and its own checks
==========================  ==============================================================================================

Reduced build
~~~~~~~~~~~~~

``make test VARIANT=inline CONFIG=reduced SEED=3`` builds the inline harness
around ``pra_inline_reduced`` (16 antennas, two engines) as
``build/pra_sim_reduced`` and runs the 11 tests of ``dv/top/tests_reduced``
only, since the unit and Python checks run in the full list. The harness
finds the engines in the model, reads ``BUILD`` after the first reset and
fails when its engine count differs, when an option exceeds ``MAX_RX``,
``MAX_LAYERS`` or ``MAX_K``, or, under ``--expect-build``, when ``BUILD``
differs from the register note's value. Each test compares with the models
as the full-size tests do.

=========================  ====================================================  ==========================================
Test                       Drives                                                Shows
=========================  ====================================================  ==========================================
``four_layers_mixed``      4 layers of QPSK to 256-QAM, 16 antennas, 24 dB        LLRs equal to the model
``eight_layers_mixed``     8 layers of QPSK to 256-QAM, 16 antennas, 24 dB        the same with recirculation
``layer_counts``           12 antennas, 1 to 8 layers, QPSK and 256-QAM           every layer count at the reduced size
``rank_deficient``         equal channel columns                                 the rank-deficient flag and the LLRs
``group_overlap``          4 and 8 layers, K of 32 and 64, 10 % backpressure     groups overlapping in flight
``llr_backpressure``       60 % backpressure on the LLR stream, gaps at input    held beats unchanged
``reset_mid``              resets in mid-traffic with the first beat held in     the beat taken after reset
                           the first cycle after each, 30 % backpressure
``mix_reset_mid``          uplink and downlink mixed, resets in mid-traffic,     the access and the beat after reset,
                           an ``IRQ_ENABLE`` write and a held beat in the        precoded samples equal to the model
                           first cycle after each
``dl_sqnr_cond100``        downlink, 16 antennas, 8 layers, condition 100        SQNR at least 45 dB (``--min-sqnr 45``)
``refused_antennas``       jobs of 17, 32, 64 and 127 antennas among good jobs   ``JOB_PUSH`` 0x100 with PSLVERR,
                                                                                 ``PUSH_CAUSE`` 1, the sequence kept,
                                                                                 ``CNT_REFUSED`` and ``PUSH_REFUSED``
``register_map``           the register check                                    ``BUILD`` 0x0040_8210
=========================  ====================================================  ==========================================

The full-size list has a ``refused_antennas`` test of its own (jobs of 65,
127 and 100 antennas).

Corner cases
~~~~~~~~~~~~

==========================  ================================================================================
Corner case                 Covered by
==========================  ================================================================================
every child fails           ``all_fail_clamped``, ``all_fail_worst``, ``all_fail_k1``,
                            ``engine_retry_overlap``, lookaside ``all_fail``, the failing phases of
                            ``unit-pra_engine``, the fallback cases of ``test_exhaustive``
survivors agree on a bit    ``agree`` (K = 2 at 35 dB), the K = 1 runs of ``all_fail_k1`` and
                            ``overtake_five_layers``, the noise-free phases of ``unit-pra_engine``,
                            ``test_exhaustive``
rank-deficient group        ``rank_deficient``, ``rank_deficient_mmse``, ``dl_rank_deficient``,
                            ``dl_saturation``, the equal columns of ``unit-pra_chol``, ``test_top_factor``
QPSK with 256-QAM           ``mixed_qpsk_256``, ``noise_free_orders``, lookaside ``rx16_mixed``,
                            ``unit-pra_engine``, ``unit-pra_chol``, ``test_exhaustive``
new group in flight         ``back_to_back``, ``engine_group_overlap``, ``mix_back_to_back``,
                            ``unit-pra_whiten``, ``unit-pra_group``
==========================  ================================================================================

Invariants
~~~~~~~~~~

Each invariant of the requirements is a concurrent assertion in the RTL,
which runs in every unit and top-level test that holds the unit, and is
also checked by a proof or a testbench.

==============================================  ======================================  ==================================
Invariant                                       Assertions                              Also checked by
==============================================  ======================================  ==================================
paths below the radius, in their segment        ``stored_below_radius_a``,              proof of ``pra_asort``,
                                                ``stored_in_range_a``,                  ``unit-pra_asort``
                                                ``reach_exact_a``, ``store_or_drop_a``
                                                (``pra_asort``)
each path fetched once, in segment order        ``read_stored_a``, ``read_once_a``,     proofs of ``pra_asort_walk``,
                                                ``read_in_order_a``, ``read_all_a``     ``unit-pra_engine``
                                                (``pra_asort_walk``),
                                                ``fetch_order_a`` (``pra_fetch``),
                                                ``read_order_a`` (``pra_llr``)
LLR signs follow the best survivor              ``llr_sign_a`` (``pra_llr_scale``)      ``unit-pra_engine``,
                                                                                        ``test_exhaustive``, the exact
                                                                                        records of every top-level test
vectors leave the ROB once, in order, in time   ``release_order_a``, ``out_stable_a``,  proofs of ``pra_rob``,
                                                ``latency_a``, ``write_reserved_a``     ``unit-pra_rob``, record order,
                                                (``pra_rob``)                           missing records and B(v) and E(v)
                                                                                        in both harnesses
==============================================  ======================================  ==================================

Coverage
~~~~~~~~

``make coverage`` rebuilds every unit testbench and both harnesses with
``COVERAGE=1`` in ``build/cov`` (``--coverage-line`` and
``--coverage-user``), runs the unit tests and the top-level tests of both
builds with seed 3, and merges the data with ``dv/coverage/report.py``. The
lookaside tests run as ``top-lookaside-NAME``, because both builds have a
``register_map`` test. A line counts when any instance of its module hits
it. A branch is an arm of an ``if``, a ``?:`` or a ``case``. Only files
under ``rtl/`` count. The Python checks and the model sweep exercise no RTL
of their own and are left out.

The report gives four verdicts, and the target fails when any of them is
MISS:

* line coverage of at least 90 % (``COVERAGE_TARGET``);
* branch coverage of at least 90 %;
* every cover point declared in the two bind files hit at least once. A
  point that is missing from the data counts as not hit;
* line points in the merged data for every ``rtl/*.sv`` file, or a row for
  the file in the exclusions. A file that no coverage build compiles has no
  points at all and would otherwise drop out of the totals unseen.

The target also fails with ERROR on a failing test, a missing data file, a
data line that cannot be parsed (in each input as well as in the merged
file, because ``verilator_coverage`` skips such lines), a failing
``verilator_coverage``, an exclusion without a reason or whose file or line
is gone, a file listed as without line points that has some, and a cover
point in the data that no bind file declares. Only a test listed in
``dv/known_failures.txt`` may leave no data.

``dv/coverage/exclusions.txt`` holds a row for each excluded RTL line
(``file:line``) and for each RTL file without line points (``file``), each
with its reason. The report prints the text of each excluded line, so a row
that has drifted from its line is seen. Verilator gives a package no line or
branch points, so the functions of the six packages are not measured by
these figures.

=========================  ==================================================
Line or file               Reason
=========================  ==================================================
``pra_chol.sv:607``        default arm of a 2-bit state enum with three named
                           states, which is reset and only assigned named
                           states
``pra_gram.sv:191``        the same for the MAC sequencer state
``pra_pkg.sv``             package of types, constants and functions, which
                           Verilator gives no line or branch points
``pra_chol_pkg.sv``        the same
``pra_dma_pkg.sv``         the same
``pra_engine_pkg.sv``      the same
``pra_extend_pkg.sv``      the same
``pra_ring_table.sv``      generated package of constant table functions,
                           which Verilator gives no line or branch points
=========================  ==================================================

The 48 inline and 18 lookaside cover points are ``cover property``
statements in ``dv/coverage/pra_cover_inline.sv`` and
``pra_cover_lookaside.sv``, bound to the tops in the coverage builds only.
They see the top-level ports. They keep a copy of the staging registers, so
an accepted push shows the job, and they see events inside the engines
through the counter reads at the end of a run. The first five are in both
builds.

======================================  ==================================================================================
Cover point                             Seen at the ports, and the test aimed at it
======================================  ==================================================================================
``all_children_fail``                   a nonzero ``CNT_RETRY`` read (``all_fail_clamped``, lookaside ``all_fail``)
``fallback``                            a nonzero ``CNT_FALLBACK`` read (the same)
``paths_dropped``                       a nonzero ``CNT_DROPPED`` read (``eight_layers``, lookaside ``eight_layer_jobs``)
``irq_raised``                          ``irq_o`` high (every test with an event)
``apb_first_cycle_after_reset``         PSEL in the first cycle after reset (every test)
``rank_deficient``                      a nonzero ``CNT_RANK_DEF`` read (``rank_deficient``)
``framing_counted``                     a nonzero ``CNT_FRAMING`` read (the framing tests)
``survivors_agree_k1``                  an uplink job with K = 1, whose one survivor sets every bit
                                        (``overtake_five_layers``)
``qpsk_256_mixed``                      an uplink job with QPSK and 256-QAM layers (``mixed_qpsk_256``)
``new_group_in_flight``                 a start marker while an older uplink group owes a record (``back_to_back``)
``uplink_qpsk`` to ``_qam256``          an uplink job with a layer of each order (``noise_free_orders``)
``uplink_layers_1`` to ``_8``           an uplink job of each layer count (``layer_counts``)
``downlink_rank_1`` to ``_8``           a downlink job of each rank (the ``dl_`` tests)
``k_64``, ``segments_1``, ``_16``       an uplink job with that setting (``overtake_five_layers``)
``group_size_1``, ``_16``               a job of that group size (``group_size_1``, ``back_to_back``)
``fill_worst``, ``mmse_uplink``         an uplink job in worst-metric fill or with loading (``agree``, ``mmse``)
``framing_missing_tlast``               a start marker inside a group (``framing_missing_tlast``)
``framing_tlast_channel``               TLAST before the end of the channel part (``framing_tlast_channel``)
``framing_tlast_sample``                TLAST inside the sample part (``framing_tlast_sample``)
``framing_seq_mismatch``                a start marker out of sequence (``framing_seq_gap``, ``stale_group``)
``rob_full``                            a ``ROB_HWM`` read of 64 (``rob_full``)
``rx_backpressure`` and 2 more          TVALID high with TREADY low on each stream (``mix_backpressure``)
``reset_mid_uplink`` and 2 more         reset with records or REs owed, or in an input group (``reset_mid``,
                                        ``dl_reset_mid``)
``read_slverr``, ``read_decerr``        an error response on R of each kind (``bus_error_samples``, ``bus_error_decerr``)
``write_bus_error``                     an error response on B (``bus_error_write``)
``bus_error_counted``                   a nonzero ``CNT_BUS_ERROR`` read (the bus error tests)
``descriptor_error``                    a nonzero ``CNT_DESC_ERROR`` read (``bad_descriptors``)
``descriptor_done``                     a nonzero ``CNT_DESC_DONE`` read (every lookaside test)
``reset_mid_job``                       reset with AXI requests outstanding (``reset_mid_job``)
``reads_in_flight_32``                  32 read bursts outstanding (``bursts_in_flight``)
``read_hwm_32``                         a ``DMA_RD_HWM`` read of 32 (``bursts_in_flight``)
``burst_split_at_4k``                   a short read burst ending on a 4 KB boundary (``near_4k``)
``read_stall``, ``write_backpressure``  no R beat with reads outstanding, WVALID held (``random_stalls``)
``ring_wrap``                           a ``RING_TAIL`` write below the previous one (``ring_wrap``)
======================================  ==================================================================================

Proofs
------

``make formal`` runs 33 SymbiYosys proofs of eight units at small sizes:
ordering and progress of ``pra_rob``, the job queue, context slot ownership,
the whitening arbiter, path placement in the sorter, the fetch walk, the DMA
read path and the DMA write ordering. A proof passes only if sby reports
PASS within ``FORMAL_TIMEOUT`` seconds (1,800 by default). The sizes,
assumptions, properties and depths, and the faults that each harness was
shown to catch, are in the formal note ("Sizes", "Environment",
"Properties" and "Results"). Every property that a proof checks also runs as a
concurrent assertion in Verilator, either in the unit's assertion section
or in a checker under ``dv/formal/sva`` bound into the unit tests of
``pra_csr``, ``pra_whiten``, ``pra_group``, ``pra_rob``, ``pra_asort``,
``pra_engine`` and ``pra_dma`` and into the stage library (formal note,
"Concurrent assertions"). Three parts of the proofs have no twin, and that
section names them.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.sh``. Each row of
``dv/mutants/mutants.tsv`` is applied to its own copy of the tree under
``build/mutants``, and the row's unit test is built and run there with seed
3. The row's text is looked up nearest to its recorded line number, so a row
follows its line as the file is edited. A row is killed when its test
fails, including by a watchdog. A row that survives is:

* waived, when ``dv/mutants/waivers.tsv`` lists it with a reason (two rows
  at most);
* open, when ``dv/mutants/open.tsv`` lists it with a reason. Open rows are
  known issues and do not fail the target;
* equivalent, when its proof in ``dv/mutants/equiv`` passes within
  ``EQUIV_TIMEOUT`` seconds (1,800 by default);
* survived otherwise, which fails the target, as does a row that does not
  build or whose line is gone.

``dv/mutants/run.sh "M10 M23"`` runs some rows, and ``dv/mutants/run.sh
--prove M23`` runs one row's proof alone.

``dv/mutants/draw.sh UNIT COUNT SEED TEST FILE...`` shuffles the lines of
the files with ``shuf`` from SEED, skips comments, declarations, assertions,
the generated tables and lines already drawn, and applies one fault of
``dv/mutants/operators.txt`` to each line it takes, half of them on control
lines (handshakes, states, counters, pointers, enables) unless ``CLASS``
names one class. New rows are committed before they are run.

A row leaves the table only when it does not build or its line is gone, and
later draws only add rows. A line rewritten while its job stays in the
design is not gone, so its row moves to the line that does the job now,
with the same fault. M07, M08, M16, M18 and M27 left the table when their
lines were rewritten, and M54 to M58 carry their faults on the lines that
now do those jobs. The table holds 53 rows, 26 control and 27 data. The
result column names the test that kills the row, its proof, or its waiver.

====  ========  ========  =========================  ==========================================  ====================
Row   Unit      Class     File                       Fault                                       Result
====  ========  ========  =========================  ==========================================  ====================
M01   csr       control   ``pra_csr.sv``             ``&`` to ``|`` in ``irq_o``                 ``unit-pra_csr``
M02   csr       data      ``pra_csr.sv``             default of ``framing_seq_d`` to ``'1``      waived
M03   ingress   control   ``pra_framer.sv``          ``==`` to ``!=`` in the job hit             ``unit-pra_ingress``
M04   ingress   control   ``pra_framer.sv``          first ``&&`` to ``||`` in the close         ``unit-pra_ingress``
M05   ingress   data      ``pra_framer.sv``          idle ``block`` to ``'1``                    ``unit-pra_ingress``
M06   whiten    control   ``pra_whiten.sv``          ``>=`` to ``>`` in ``whiten_block_last``    ``unit-pra_whiten``
M09   gram      control   ``pra_gram.sv``            ``!`` dropped in ``out_load``               ``unit-pra_gram``
M10   gram      data      ``pra_gram.sv``            default of ``gram_d`` to ``'1``             proved, ``M10.ys``
M11   rob       control   ``pra_rob.sv``             ``bound_valid_q`` cleared to ``1'b1``       ``unit-pra_rob``
M12   rob       data      ``pra_rob.sv``             ``!`` dropped in ``!rst_ni``                ``unit-pra_rob``
M13   egress    control   ``pra_egress.sv``          ``+`` to ``-`` in ``last_beat``             waived
M14   extend    control   ``pra_ps.sv``              first ``&&`` to ``||`` in ``both_done``     ``unit-pra_extend``
M15   extend    control   ``pra_ps.sv``              ``&&`` to ``||`` in ``pop_a``               ``unit-pra_extend``
M17   extend    data      ``pra_extend.sv``          ``+`` to ``-`` in ``group_children``        ``unit-pra_extend``
M19   asort     control   ``pra_asort.sv``           first ``&&`` to ``||`` in ``s1_near_wait``  ``unit-pra_asort``
M20   asort     data      ``pra_asort.sv``           ``s2_found`` set to ``1'b0``                ``unit-pra_asort``
M21   chol      control   ``pra_chol.sv``            ``&&`` to ``||`` in ``token.last``          ``unit-pra_chol``
M22   chol      control   ``pra_chol.sv``            first ``&&`` to ``||`` at the root tap      ``unit-pra_chol``
M23   chol      data      ``pra_chol_pkg.sv``        ``>`` to ``>=`` in ``sat_x``                proved, ``M23.eqy``
M24   extend    control   ``pra_pc.sv``              ``setup_busy_q`` set to ``1'b0``            ``unit-pra_extend``
M25   engine    control   ``pra_stage_ctrl.sv``      ``&`` to ``|`` in ``cfg_accept``            proved, ``M25.ys``
M26   engine    control   ``pra_stage_ctrl.sv``      ``==`` to ``!=`` in the first attempt       ``unit-pra_engine``
M28   llr       control   ``pra_llr.sv``             ``meta_valid_q`` cleared to ``'1``          ``unit-pra_engine``
M29   llr       control   ``pra_llr_leaf.sv``        ``+ 1`` to ``- 1`` in ``axis_bits_count``   ``unit-pra_engine``
M30   llr       data      ``pra_llr_scale.sv``       ``m3_depth_q == '0`` to ``'1``              ``unit-pra_engine``
M31   fetch     control   ``pra_asort_walk.sv``      ``pick_count`` start to ``'1``              ``unit-pra_engine``
M32   whiten    control   ``pra_whiten.sv``          ``&&`` to ``||`` in ``out_pop``             ``unit-pra_whiten``
M33   precode   control   ``pra_precode_form.sv``    first ``!`` dropped in ``pipe_empty``       ``unit-pra_precode``
M34   precode   data      ``pra_precode.sv``         ``apply_bank_q`` to ``1'b1``                ``unit-pra_precode``
M35   dma       control   ``pra_dma_pair.sv``        ``==`` to ``!=`` in ``buffer_empty``        ``unit-pra_dma``
M36   dma       data      ``pra_dma_write.sv``       ``b_wr_q`` step of ``1'b0``                 ``unit-pra_dma``
M37   engine    control   ``pra_stage_ctrl.sv``      ``||`` to ``&&`` in the context read test   ``unit-pra_engine``
M38   whiten    control   ``pra_whiten.sv``          ``&&`` to ``||`` in ``z_valid && z_end``    ``unit-pra_whiten``
M39   asort     control   ``pra_asort.sv``           ``==`` to ``!=`` at ``NearProduct``         ``unit-pra_asort``
M40   whiten    data      ``pra_ctx_store.sv``       ``any_free`` set to ``1'b0``                ``unit-pra_whiten``
M41   whiten    data      ``pra_ctx_store.sv``       ``>=`` to ``>`` in the slot loop            ``unit-pra_whiten``
M42   whiten    data      ``pra_ctx_store.sv``       default of ``lowest_free`` to ``'1``        proved, ``M42.ys``
M43   engine    data      ``pra_engine.sv``          ``wide_q != '0`` to ``'1``                  ``unit-pra_engine``
M44   engine    data      ``pra_engine.sv``          ``open_q`` reset to ``1'b1``                ``unit-pra_engine``
M45   engine    data      ``pra_engine.sv``          ``!`` dropped in ``!rst_ni``                ``unit-pra_engine``
M46   extend    data      ``pra_ps.sv``              ``examined_q`` cleared to ``'1``            ``unit-pra_extend``
M47   extend    data      ``pra_pc.sv``              ``setup_round_q`` start to ``'1``           ``unit-pra_extend``
M48   chol      data      ``pra_chol.sv``            ``- 1'b1`` to ``- 1'b0`` in the last step   ``unit-pra_chol``
M49   chol      data      ``pra_chol_matrix.sv``     ``row == col`` to ``!=``                    ``unit-pra_chol``
M50   egress    data      ``pra_egress.sv``          ``open_q`` set to ``1'b0``                  ``unit-pra_egress``
M51   fetch     data      ``pra_fetch.sv``           ``+`` to ``-`` for ``fifo_head_q``          ``unit-pra_engine``
M52   ingress   data      ``pra_framer.sv``          ``>=`` to ``>`` in the job loop             ``unit-pra_ingress``
M53   llr       data      ``pra_llr_scale.sv``       ``>`` to ``>=`` at 127                      proved, ``M53.eqy``
M54   whiten    control   ``pra_whiten_rr_arb.sv``   ``&&`` to ``||`` in ``upper``               ``unit-pra_whiten``
M55   whiten    data      ``pra_whiten.sv``          ``next_bank`` step dropped                  ``unit-pra_whiten``
M56   extend    data      ``pra_psk.sv``             ``==`` to ``!=`` at ``SidePlus``            ``unit-pra_extend``
M57   asort     control   ``pra_asort.sv``           ``==`` to ``!=`` in ``wr_hit``              ``unit-pra_asort``
M58   engine    data      ``pra_stage_ctrl.sv``      ``head_q`` step of ``1'b0``                 ``unit-pra_engine``
====  ========  ========  =========================  ==========================================  ====================

M47 makes the table set-up of ``pra_pc`` one round longer with the same
tables, so the set-up time check that ``tb_pra_extend_setup.sv`` binds into
the extend testbench kills it.

The two waivers, with the reasons of ``waivers.tsv``:

* M02 sets the default of ``framing_seq_d``, which reaches ``last_seq_q``
  only in a cycle with a framing error, where the loop has overwritten it.
* M13 changes the last beat of a record in a 1-bit counter. For every record
  size that the LLR units produce (1 to 64 bits) the low bit is the same.

A proof reads the tree as ``gold`` and the mutated copy as ``gate``, matches
registers and outputs by name, and shows that equal registers and inputs
give equal outputs and next states, so the two stay equal from any common
state.

* M10 (``M10.ys``). ``pra_gram`` at the full configuration, RAMs and MAC
  lanes as black boxes, every state cut into inputs and outputs, a miter and
  SAT. The ones of the default reach only entries above ``max_layers``,
  which equals ``MaxLayers`` in every build, so no test can kill the row.
* M23 (``M23.eqy``). eqy with the SAT strategy at depth 1 on the view module
  ``dv/mutants/equiv/pra_chol_sat_view.sv``, which holds ``sat_x`` and
  ``conj`` of ``rtl/pra_chol_pkg.sv`` alone. The mutant saturates a value of
  exactly ``WideMax`` to ``WideMax``. ``pra_chol``, ``pra_chol_column`` and
  ``pra_chol_matrix`` use only these two functions of the package, so the
  proof covers all three users.
* M25 (``M25.ys``). ``pra_stage_ctrl`` with ``equiv_make``,
  ``equiv_simple`` and ``equiv_induct -set-assumes``, assuming that every
  offered configuration is accepted (``pra_sort_cfg_assume.sv``), which the
  assertion ``sort_cfg_ready_a`` checks in every run. ``cfg_accept`` and
  ``cfg_all`` differ only while nothing is on offer and are not matched.
* M42 (``M42.ys``). ``pra_ctx_store`` with the same passes, comparing
  ``load_slot_o`` only with ``load_ready_o`` (``pra_ctx_store_slot_view.sv``).
  ``slot_only_on_load_a`` in ``pra_whiten`` checks that the slot is taken
  only then. It compares values, so a slot rewritten with its own value is
  not seen.
* M53 (``M53.eqy``). ``pra_llr_scale`` with eqy, SAT and then ABC PDR for the
  partitions with a multiplier, at depth 2. The mutant saturates a value of
  exactly 127 to 127.

Each proof fails on a copy with a real difference: M23 when ``sat_x``
returns ``WideMin`` above the top, M10 when ``gram_d.exp = exp_q`` is also
dropped, and M25 without its assumption.

Gate-level simulation
---------------------

``make gls UNIT=<unit>`` runs ``dv/gls/tb_<unit>.sv`` in Icarus Verilog,
zero-delay, on the netlist of ``make synth UNIT=<unit>`` (or ``NETLIST=``)
with the platform's ASAP7 cell models and the macro models of
``dv/gls/macros``. Black boxes of the synthesis get stubs that drive 0
(``dv/gls/tie_off.py``). The target fails when a file or cell model is
missing, the netlist does not compile, a port width differs, the run reports
an error or it prints no PASS line.

Every testbench runs the sequence of ``dv/gls/gls_bench.svh``. Nothing is
initialized, so the state is X. ``rst_ni`` is low for 5 cycles with idle
inputs and rises 1 ns after a rising edge, and the inputs stay idle for 100
cycles. Every control output (valids, readies, counters, pointers, status,
RAM addresses and the sideband that steers the consumer of a valid) must be
0 or 1 from the first cycle after reset, and the outputs that the notes
require low in reset and in the cycle after it must be 0 there. Each
testbench lists its outputs. Units without control outputs load known
inputs and then check every output. ``pra_rob``, ``pra_ingress``,
``pra_asort``, ``pra_dma``, ``pra_csr_inline`` and the three tops then run a
transaction test worked by hand from the notes.

``make gls-top UNIT=<unit>`` builds the inline harness with every instance of
the unit taken from its netlist and runs ``top-dl_reset_mid`` (or
``GLS_TOP_TEST``) with the arguments of ``make test``. ``pra_dma`` and
``pra_lookaside`` run ``lookaside-bus_errors_reset_mid`` in the lookaside
harness. The netlist is read with the platform's cell libraries and
``dv/gls/top/asap7_seq.v``, which restates the sequential cells in two-state
form with random first values. Netlists of units with many instances are
built once into a Verilator library, shims in ``dv/gls/top`` connect the
unpacked array ports of ``pra_ctx_store`` and ``pra_whiten``, and
``pra_gls_cfg_check`` stops the build when a top netlist would give an RTL
unit another ``Cfg`` than the top's. Every LLR and sample is checked against
the models as in the RTL run.

A unit placed inside the stage library (``pra_extend`` only) is wrapped in a
copy whose clock and reset processes trigger on edges alone. Verilator runs
an ``always @(clk_i or rst_ni)`` process once at start-up, while the
library's clock and reset inputs still hold random values, which gave the
unit a clock edge with ``rst_ni`` high and fired the assertions of the PC,
PS and PSK blocks at time 0. With the edge-only copy, ``make gls-top
UNIT=pra_extend`` with the RTL of the unit in place of its netlist and the
assertions in prints the output of the RTL run line for line. The build
fails if the line to rewrite is not found.

Macro models
~~~~~~~~~~~~

The platform's fakeram and fakeregfile models drive X in a cycle without a
read, so the runs use our own (``pra_gls_fakeram``, ``pra_gls_fakeregfile``
and one module per macro, with the pins of the platform's LEF files):

* a read returns the addressed word and holds it until the next read, and a
  fakeram write leaves the read data unchanged;
* a word never written reads X;
* a fakeregfile write takes the bits under ``wmask_in``, and a read of the
  word written in the same cycle returns X;
* an unknown enable or address makes every word it might write X, and an
  unknown read enable or address gives X read data.

``make gls-macros`` checks these rules with a directed test.

Read data timing
~~~~~~~~~~~~~~~~

The Liberty files say nothing of the read data of a macro in a write or idle
cycle, so no user of ``pra_ram_1p`` or ``pra_ram_1r1w`` relies on it. Every
user takes its read data in the cycle after the read:

* ``pra_fetch`` and ``pra_llr`` register the sorter bank data one cycle
  after ``rd_req_o``. A bank is written only while open and read only while
  closed.
* ``pra_rob``, ``pra_ctx_store``, ``pra_dma_pair``, ``pra_gram`` and
  ``pra_whiten`` register the data in the cycle after the read enable. A
  ``pra_rob`` read of the word being written takes the record from the
  write stage.
* The stores of ``pra_precode`` and ``pra_precode_form`` are read in the
  cycle before their data is used. The factor store is read in every cycle
  while the former waits, and ``factor_fresh_a`` checks the factor taken.

We checked this by simulating copies of the two behavioral RAM models that
replace the read data with noise after a write cycle or after a cycle
without a read. The copies are not in the repository, and no target runs
them. The runs are listed in "Results".

X pessimism
~~~~~~~~~~~

The reset check of ``pra_chol_matrix`` fails. Synthesis merged the hold and
negate logic of each store entry with its load, so the D input of some flops
ANDs the flop output with its own inverse. That AND is 0 for either value,
so D is the loaded bit, but the cell models pass the X of power-up on, and a
few bits of ``x_o`` stay X until a later write. ``make gls-reconverge`` runs
the four cells of one such cone and passes when D is the loaded bit for a
known flop output and X for an X output with a loaded 0. We did not add a
reset to the 6,912 flops of the store, because it would change no value
that the design reads. The top-level run of the unit, which starts every
flop at a random known value, passes.

Other checks
------------

Lint and elaboration
~~~~~~~~~~~~~~~~~~~~

``make lint`` runs Verilator ``--lint-only -Wall`` with the waivers of
``syn/lint/verilator.vlt``, and slang with ``-Werror``, on the inline,
lookaside and reduced builds.

``make elab`` checks with Yosys (``syn/elab.tcl``) that the design has no
latch, combinational loop, undriven or multiply driven net. Each run reads
its top at the shipped configuration, empties the units listed for it,
flattens the rest, fails on any latch cell and runs ``check -assert``.
``VARIANT=inline`` runs ``pra_inline`` with its engines emptied,
``pra_engine`` with its stages emptied and ``pra_stage`` in full, and
``VARIANT=lookaside`` runs ``pra_lookaside`` with its engines emptied. The
loop check cannot see through an emptied unit, so its own run asserts that
no output follows an input without a register, except ``retry_o`` and
``fallback_o`` of ``pra_stage`` (``ELAB_PATHS``), and the parent's run
asserts that those reach no input of an emptied unit. A variable that is
never assigned reads as a constant in slang, which ``check`` accepts, so
Verilator's ``UNDRIVEN`` warning in ``make lint`` covers it.

``VARIANT=inline`` also runs ``pra_inline_reduced`` (the wrapper of the
reduced build) with its engines emptied, and ``pra_engine`` and
``pra_stage`` again with ``-G Cfg=pra_pkg::ReducedCfg``, because the reduced
top passes its ``Cfg`` down. The whole tops of a build run one after
another, because each takes up to 9 GB.

``make lint`` also runs ``lint-size-check``. ``pra_engine`` stops
elaboration with ``$error`` when ``Cfg.max_segments`` or ``Cfg.bank_depth``
differ from ``MaxSegments`` and ``BankDepth``, which ``pra_llr`` still uses.
The check elaborates ``dv/lint/pra_engine_size_check.sv``, one engine off
each size, and passes only when slang reports exactly those two errors.

Latches, loops, undriven nets, double drivers and input-to-output paths
planted in copies of ``pra_psk``, ``pra_asort``, ``pra_stage_ctrl``,
``pra_fetch``, ``pra_llr``, ``pra_stage`` and ``pra_engine`` each failed the
run that holds them. No fault was planted in the runs of the two tops, which
use the same script.

Planted faults in the checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These deliberate faults were applied to copies under ``build/`` to show that
a check fires. None is in the product RTL or in the repository.

============================  ==================================================  ==================================
Check                         Fault planted in a copy                             Result
============================  ==================================================  ==================================
latency bounds                the token of group 2, RE 5 held 5,000 cycles on     both fail on E(v), the light-load
                              leaving depth 1, in a wrapper of the stage          run on B(v) as well, with 0 LLR
                              library, run by ``make throughput`` and by          mismatches and the throughput
                              ``build/pra_sim --seed 3 --vectors 64 --gap 60``    target met
``make gls`` reset check      the reset pin of ``out_count_q[0]`` in the          FAIL, ``out_valid_o`` X from the
                              ``pra_rob`` netlist of d4017dc tied high            first reset cycle
``make gls-top``              TLAST of the ``pra_egress`` netlist tied low        FAIL, 8 LLR stream protocol errors
ring write rules              the tail check of ``pra_csr`` taking any tail at    FAIL, a slot not handed over read
                              or above the head, run by lookaside                 and a descriptor run twice
                              ``ring_refusal_tail_back``
============================  ==================================================  ==================================

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` runs lint, both elaborations and the proofs in the background,
builds both harnesses and every unit testbench in one parallel make, starts
the mutants and ``make coverage`` at a lower priority and then runs the two
test lists one after the other, because both write the unit and Python
results. Any failure fails the run, and ``build-times.log`` holds the wall
time and exit status of each check. ``pra_stage`` is verilated once as a
library (``dv/stage_lib.mk``) and linked into ``pra_sim`` and the engine
testbench, because a flat top holds sixteen stages.

Results
-------

Each row gives the figure of a check, the commit it ran on and the command
that gives it. The runs were made on a shared 8-core machine, so wall times
are longer than on an idle one. Commit 3f74e44 holds the release RTL, and
the later commits change the notes and one harness fold (``enter_phase`` of
the lookaside bench), after which the lookaside list passed again.

======================================  ============  ============================  ========  ===========================================
Figure                                  Target        Measured                      Commit    Command
======================================  ============  ============================  ========  ===========================================
inline test list                        all pass      83 of 83                      3f74e44   ``make test VARIANT=inline SEED=3``
lookaside test list                     all pass      86 of 86                      3f74e44   ``make test VARIANT=lookaside SEED=3``
reduced test list                       all pass      11 of 11                      3f74e44   ``make test VARIANT=inline CONFIG=reduced``
lint of three builds and size check     clean         clean                         3f74e44   ``make lint``
elaboration runs                        all pass      7 of 7                        3f74e44   ``make elab`` of both variants
proofs                                  all pass      33 of 33                      3f74e44   ``make formal``
mutants                                 no survivor   46 killed, 5 proved, 2        3f74e44   ``make mutants``
                                                      waived, 0 open
line coverage                           90 %          99.0 %                        3f74e44   ``make coverage``
branch coverage                         90 %          98.1 %                        3f74e44   ``make coverage``
cover points                            all hit       66 of 66                      3f74e44   ``make coverage``
CI wall time                            30 min        32.3 min                      3f74e44   ``.ci/run``
======================================  ============  ============================  ========  ===========================================

The wall time of each check in the ``.ci/run`` of 3f74e44 on a clean clone
with ``CI=true`` and an empty ``HOME``, where every check exited with 0. The
run shared the machine with the synthesis of the tops.

==============================================  ============
Check                                           Wall time
==============================================  ============
``make lint``                                   10.2 min
``make elab VARIANT=inline``                    18.0 min
``make elab VARIANT=lookaside``                 3.3 min
``make formal``                                 7.9 min
``make test-build``                             12.5 min
``make test VARIANT=inline SEED=3``             3.3 min
``make test VARIANT=lookaside SEED=3``          1.4 min
``make test VARIANT=inline CONFIG=reduced``     0.3 min
``make mutants``                                19.6 min
``make coverage``                               18.8 min
==============================================  ============

Targets of the requirements:

======================================  ============  ============================  ========  ======================================
Figure                                  Target        Measured                      Commit    Command
======================================  ============  ============================  ========  ======================================
cycles per vector per engine, inline    at most 45    39.02 average and worst, 0    3f74e44   ``make throughput``
                                                      LLR mismatches in 4,096
                                                      records
the same through the DMA                at most 45    39.26, 0 LLR mismatches       3f74e44   ``make throughput-lookaside``
hard-decision BER at 20 dB              none          9.70e-3 (model 9.56e-3)       3f74e44   ``make throughput``
ROB high-water mark                     at most 64    53                            3f74e44   ``make throughput``
largest latency over B(v), E(v)         at most 1     0.213, 0.301                  3f74e44   ``make throughput``
data read bursts in flight              at least 32   32 (``DMA_RD_HWM`` 33 with    3f74e44   ``make throughput-lookaside``
                                                      descriptor reads)
BER gap to strict sort at 1e-3          0.3 dB        0.000 dB (22.728 and 22.727   1dbd5b8   ``make ber``
                                                      dB)
the same, short sweep                   0.3 dB        0.000 dB (22.709 and 22.708   3f74e44   ``make ber-quick``
                                                      dB)
L and M against double precision        2^-10         L 4.11e-6, M 3.01e-6          3f74e44   ``make unit-pra_chol SEED=3``
L and A of the RTL against NumPy        2^-10         L 6.23e-6, A 3.19e-6          3f74e44   ``test_factor_rtl``
L and z at the engines against NumPy    2^-10         L 2.86e-6, z 1.9e-5           3f74e44   ``test_top_factor``
precoder SQNR, condition number 100     45 dB         75.26 dB, 0 sample            3f74e44   ``make precode-sqnr``
                                                      mismatches in 2,048 REs
W against NumPy, worst run              2^-10         6.91e-4 (one layer, 16        3f74e44   ``test_precode_weights``
                                                      antennas)
H^T W identity, phase, gain and power   10^-2         1.95e-4, 1.5e-5 rad, 1.4e-3   3f74e44   ``test_precode_weights``
======================================  ============  ============================  ========  ======================================

The full accuracy sweep ran on 1dbd5b8. It runs only ``model/pra_ber``, and
no file of ``model/`` has changed since that commit.

The engine input queues of the ``make throughput`` run of 3f74e44 were
never full, so the engines did not set the rate. The per-stage figures of
that run follow, against 90 bank-cycles per vector for a bank pair at 45
cycles per vector.

=====  ==================  ==================  ====================
Stage  Survivors per       Examined per        Bank-cycles per
       vector (model,      vector (model,      vector
       RTL)                RTL)
=====  ==================  ==================  ====================
0      1.00, 1.00          14.92, 14.92        74.13
1      4.59, 4.59          45.37, 45.37        72.83
2      10.54, 10.54        89.39, 89.39        72.83
3      18.48, 18.48        144.64, 144.64      56.40
=====  ==================  ==================  ====================

At smaller groups the factorization sets the rate, as the group-pipeline
note predicts. The uplink rows are ``build/pra_sim --seed 11 --vectors 256
--group N`` with the other options of ``make throughput``, on be5194c.

==========  ==================  ============================
Group size  Cycles per vector   Cycles per vector per engine
==========  ==================  ============================
1           148.54              594.17
4           38.52               154.08
16          11.66               46.64
==========  ==================  ============================

The downlink rows are ``build/pra_sim --dl --tx 64 --seed 8`` with i.i.d.
channels, except the last, which is ``make precode-sqnr``, all on be5194c.

======  ==========  ================  =============
Layers  Group size  Cycles per group  Cycles per RE
======  ==========  ================  =============
4       1           149.6             149.6
4       16          162.2             10.14
8       1           312.7             312.7
8       16          304.2             19.01
======  ==========  ================  =============

Other results:

* Seed soak. Every top-level test of both builds ran with ten seeds other
  than 3 (1, 2, 5, 7, 13, 21, 42, 97, 1009 and 31337) on commit 92cdb6b,
  with the arguments of ``make test``, and all 570 inline and 420 lookaside
  runs passed. The largest latency over its bound was 0.41. The soak has not
  been repeated on later commits.
* Read data timing. With both noise copies of the RAM models, the unit
  tests of every RAM user, eight inline tests (``back_to_back``,
  ``dl_four_layers``, ``dl_one_layer``, ``dl_reset_mid``, ``dl_saturation``,
  ``dl_sqnr_cond100``, ``engine_group_overlap``, ``mix_backpressure``) and
  five lookaside tests (``random_stalls``, ``ring_wrap``, ``rx16_mixed``,
  ``eight_layer_jobs``, ``client_command``) passed at seed 3 on the RTL that
  reads the factor store while the former waits. With noise from the
  simulator's generator on the ``pra_ctx_store`` row RAM alone,
  ``unit-pra_whiten`` once failed its slow-group reference count check,
  because a release came within the two cycles that the check allows. The
  cause of the changed timing was not found.
* ``make gls-macros`` and ``make gls-reconverge`` passed on 5c02a09.

The gate-level runs follow. ``make gls`` ran on the netlists of the release
RTL (commit 3f74e44, or 5c02a09 for the units that 3f74e44 does not change,
synthesis note, "Results"). A ``make gls-top`` result marked "on" a commit is
an earlier run on the netlist of that commit. "Tied" means the unit's blocks
or lanes were black boxes tied to 0, which its own run leaves unchecked.

=========================  ===============================  ================  =======
Unit                       ``make gls``                     ``make gls-top``  Netlist
=========================  ===============================  ================  =======
``pra_ingress``            PASS, framing test               PASS on f681b1d   5c02a09
``pra_rob``                PASS, traffic test               PASS              3f74e44
``pra_asort``              PASS, placement test             PASS on 8e777a8   5c02a09
``pra_dma``                PASS, descriptor test            PASS              3f74e44
``pra_egress``             PASS                             PASS on d4017dc   3f74e44
``pra_csr_inline``         PASS, register test              PASS              3f74e44
``pra_ctx_store``          PASS                             PASS on d4017dc   5c02a09
``pra_chol_scalars``       PASS                             PASS on d4017dc   5c02a09
``pra_llr_table``          PASS                             PASS on d4017dc   5c02a09
``pra_llr_scale``          PASS                             PASS on d4017dc   5c02a09
``pra_llr``                PASS, tied                       PASS on f2046b7   5c02a09
``pra_engine``             PASS, tied                       PASS              3f74e44
``pra_extend``             PASS                             PASS on f0df057   5c02a09
``pra_psk``                PASS, from ``pra_extend``        not run           5c02a09
``pra_gram_lane``          PASS, product test               PASS on f0df057   5c02a09
``pra_precode_lane``       PASS, sum test                   PASS on d4017dc   5c02a09
``pra_whiten_lane``        PASS                             PASS on d4017dc   5c02a09
``pra_precode_form_lane``  PASS                             PASS on d4017dc   5c02a09
``pra_chol_rows_lane``     PASS                             PASS on d4017dc   5c02a09
``pra_chol_subst_lane``    PASS                             PASS on d4017dc   5c02a09
``pra_gram``               PASS, tied                       PASS on 30425f5   5c02a09
``pra_whiten``             PASS, tied                       PASS on f0df057   5c02a09
``pra_whiten_mac``         PASS, tied                       PASS on c87eb60   5c02a09
``pra_precode``            PASS, tied                       PASS on 523e558   5c02a09
``pra_precode_apply``      PASS, tied                       PASS on f2046b7   5c02a09
``pra_precode_form``       PASS, tied                       PASS on f2046b7   5c02a09
``pra_chol``               PASS, tied                       PASS on 523e558   5c02a09
``pra_chol_rows``          PASS, tied                       PASS on 523e558   5c02a09
``pra_chol_subst``         PASS, tied                       PASS on 523e558   5c02a09
``pra_chol_pivot``         PASS                             PASS on c87eb60   5c02a09
``pra_chol_column``        PASS                             PASS on 1b930f9   5c02a09
``pra_chol_matrix``        FAIL, X pessimism of ``x_o``     PASS on c87eb60   5c02a09
``pra_inline``             PASS, register test, tied        PASS              3f74e44
``pra_lookaside``          PASS, register and descriptor    PASS              3f74e44
                           tests, tied
``pra_inline_reduced``     PASS, register test, tied        not run           3f74e44
=========================  ===============================  ================  =======

The register block ran from the netlist of ``make pnr UNIT=pra_csr``
(through ``pra_csr_inline``), because ``make synth UNIT=pra_csr`` maps the
module at its defaults. ``pra_psk`` ran from its place in the ``pra_extend``
netlist. The ``make gls-top`` runs were judged by pass or fail, not compared
line by line with the RTL run. Run with ``+x_payload``, which drives every
payload X while its valid is low, 26 of 28 units kept their control outputs
known. ``cfg_ready_o`` of ``pra_asort`` and ``beat_ready_o`` of
``pra_whiten`` went X, because both read a field of the payload
(``beat_i.kind`` in ``pra_whiten``) while its valid is low.

Not run:

* No complete top netlist ran a test. The unit netlists of the reduced top
  come to about 8.2 million cells, which would need roughly 80 to 100 GB in
  Icarus or Verilator against the 23 GB of the machine. The units and the
  own logic of the two full tops ran one at a time.
* The gate-level runs are zero-delay with no SDF, so they make no timing
  check, and none of them is in CI.
* The transaction tests of ``make gls`` are a few transfers each.
