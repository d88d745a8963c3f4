Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan against the requirements added the cases from DR-17 on. Each row gives
the failing case, its severity, the fix now in the design or the reason for
none, and the test or run that covers it. The status column says what ran
on the design as it stands and whether it passed, or that nothing ran and
why. A status that names a ``make test`` test refers to the run of
``make test VARIANT=inline SEED=3`` or ``VARIANT=lookaside`` in the
verification note ("Results"), which also gives every figure.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 24 16 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-01
     - With two reference-counted contexts, group g+2 can load only when the
       last RE of group g leaves its LLR unit, about 400 cycles after g
       starts, while g+2 is due at 360. Whiten stalls about 67 cycles every
       second group.
     - high
     - Four context slots, each counted from load until the LLR of its last
       RE is done, with the slot count derived from the latency bound.
     - ``pra_whiten`` unit test with a group arriving while three older
       groups hold slots; top-level throughput run.
     - passed: ``unit-pra_whiten`` (fifth group waits for a slot) and
       ``unit-pra_group``. ``make throughput`` meets the rate target, but
       the whitening unit still waits for a free slot (ER-07, and "Cycle
       budget and occupancy" in the engine note)
   * - DR-02
     - The metric ignored the constellation scale, so a noise-free 64-QAM
       corner point was decided as an inner point, and QPSK and 256-QAM
       could not share one scale.
     - high
     - L carries c of each layer, symbols stay on the odd-integer grid.
     - Noise-free cases of every order and QPSK mixed with 256-QAM, against
       the model and the exhaustive detector.
     - passed: ``test_exhaustive`` noise-free cases, ``top-noise_free_orders``, ``top-mixed_qpsk_256``
   * - DR-03
     - A nearest-point fallback leaf lies above 2r, so a clamped fill at the
       current radius gives every LLR the wrong sign.
     - high
     - In nearest-point mode the radius is the path metric plus the original
       radius, and the clamped fill uses the current radius.
     - Engine case where every child fails twice, in both fill modes, with
       the LLR sign assertion ``llr_sign_a`` on.
     - passed: ``top-all_fail_clamped``, ``top-all_fail_worst``, fallback cases of ``test_exhaustive``
   * - DR-04
     - Greedy sorted-QR ordering with h_a = e1, h_b = 10 e2 and
       h_c = 10 e2 + 0.1 e3 puts the most reliable layer deepest.
     - medium
     - V-BLAST order from a min-diagonal pivoted Cholesky of G^-1.
     - Python ordering check on this case and random channels; factor cycle
       counts at four and eight layers.
     - passed: ``unit-pra_chol`` directed case, ``test_factor_model``; 147 and 291 cycles
   * - DR-05
     - MMSE loading adds N0 ||D x||^2 to every metric and biases the LLRs.
     - medium
     - The LLR unit subtracts N0 sum c_t^2 ``|x_t|^2`` from each leaf first.
     - Loading-on cases against the model and the Python max-log reference.
     - passed: ``top-mmse``, loading cases of ``test_exhaustive``
   * - DR-06
     - Claiming the output bank at the start of the fetch keeps a bank pair
       about 95 cycles per vector, over the 90-cycle budget.
     - high
     - Claim the bank at the first child write, and hold children in the PS
       blocks while it is still read.
     - Bank occupancy printed per stage by the harness; throughput run.
     - passed: ``make throughput``, every stage within the 90 bank-cycles
       per vector of the budget
   * - DR-07
     - The budget had no examination rate, and with alpha = 1 a stage needs
       about 96 cycles per vector.
     - high
     - Examinations in the budget, and alpha = 0.25 at 64 antennas from the
       1e-4 tail criterion.
     - Throughput run with survivors and examinations printed per stage.
     - passed: ``make throughput``, survivors and examinations of model
       and RTL equal in every stage (printed, not a pass criterion)
   * - DR-08
     - At group size 1 the factorization sets the rate, about 13 times short
       of the per-RE target, and the target named no group size.
     - high
     - Target stated at group size 16 with one i.i.d. H per group, and the
       rate tabled for every group size.
     - Harness runs at group sizes 1, 4 and 16.
     - passed: ``top-group_size_1``, ``top-group_size_4``. The rates at
       group sizes 1, 4 and 16 are tabled in the README
   * - DR-09
     - A PSK step loop with squares in it needs about 4.5 ns, over two
       cycles.
     - medium
     - Expand the metric, form ``|P_c|^2`` and l_tt P_c once per survivor, and
       keep shifts and adds in the loop.
     - Synthesis timing of ``pra_extend`` at 450 MHz, slow corner.
     - passed: ``make synth UNIT=pra_extend`` at commit 1dbd5b8 meets setup
       at the slow corner before placement (synthesis note, "Results")
   * - DR-10
     - The reduced layout build is about 350,000 cells, far over the
       40,000-cell line.
     - medium
     - The configuration also scales PS blocks, MAC lanes, K and layer
       maxima, and the large units are laid out one by one.
     - ``make pnr`` and ``make synth`` reports.
     - partly passed: ``pra_egress``, ``pra_asort``, ``pra_gram_lane``,
       ``pra_precode_lane``, ``pra_psk`` and ``pra_csr`` (older wrapper
       netlist) route clean (layout note, "Results"). ``pra_rob`` and
       ``pra_ctx_store`` miss hold, ``pra_ingress`` has not finished, and
       the other blocks and units have no layout (README known issues)
   * - DR-11
     - One ROB RAM takes writes from four LLR units at once, so a write can
       wait.
     - medium
     - ROB banked by engine with a dispatch-order list.
     - ``pra_rob`` unit test with four engines finishing in one cycle and
       the ordering assertion ``release_order_a`` on.
     - passed: ``unit-pra_rob``
   * - DR-12
     - A dropped TLAST makes the framer discard the next group and pair every
       later group with the wrong job, silently.
     - high
     - Start marker and 4-bit sequence number in TUSER; the framer
       resynchronizes on start markers and flags skipped jobs.
     - ``pra_ingress`` unit test: missing TLAST, spurious TLAST in each part
       and a sequence gap, each followed by good groups.
     - passed: ``unit-pra_ingress``, ``top-framing_*``
   * - DR-13
     - A lookaside bus error mid-job leaves REs waiting in whiten, so the DMA
       hangs or the next job fills the old group.
     - high
     - On abort the shared framer closes the group, the DMA suppresses the
       delivered REs and goes on after they drain.
     - ``top-bus_error_columns``, ``top-bus_error_samples`` and
       ``top-bus_error_write`` with ``VARIANT=lookaside``, and
       ``unit-pra_dma`` (read errors at a random beat of either part and LLR
       write errors, each followed by jobs that must complete).
       ``top-bus_errors_status_after_write_abort`` and
       ``top-bus_errors_status_after_read_abort`` add an error on the status
       write of each aborted job, which the interface note counts as a
       second error.
     - passed: ``unit-pra_dma`` and the five named tests in ``make test
       VARIANT=lookaside SEED=3``
   * - DR-14
     - A ring wholly inside the radius makes the PSK walk cycle or store
       duplicate children.
     - high
     - Each side is bounded by half the ring's points.
     - Duplicate-child check; ``pra_extend`` cases with a large radius and
       QPSK at low SNR.
     - passed: the large-radius cases of ``unit-pra_extend``, whose
       testbench fails on a duplicate child. The RTL has no assertion for it
   * - DR-15
     - The retry re-reads the bank, and the fallback used the first fetched
       survivor instead of the best.
     - high
     - The best fetched survivor is kept in a register, and the fetch
       invariant holds per attempt.
     - Retry case with the per-attempt fetch assertion ``fetch_order_a``;
       fallback case checking the survivor used.
     - passed: ``fetch_order_a`` in every top-level run, and
       the fallback survivor checked bit-exactly by ``top-all_fail_clamped``,
       ``top-all_fail_worst`` and ``top-all_fail_k1``
   * - DR-16
     - Rank deficiency that rounds to a small positive pivot escapes the flag
       and saturates L^-1 and A.
     - medium
     - Pivots below a floor under the smallest pivot of condition number 100
       are floored and flagged.
     - Two identical columns, with and without loading, flag every time.
     - passed: ``unit-pra_chol``, ``top-rank_deficient``, ``top-rank_deficient_mmse``
   * - DR-17
     - A group cut after its context has loaded (channel and 5 REs, a long
       pause, then an early TLAST) leaves 11 references that are never
       released, and four such groups hang dispatch.
     - high
     - The context loads and dispatch starts only after the framer closes
       the group, with the count and the TLAST position taken from the
       complete REs.
     - ``pra_whiten`` slow-group case.
     - passed: ``unit-pra_whiten`` slow group, ``top-slow_group``
   * - DR-18
     - A nearest-point fallback at the last depth leaves the radius below the
       leaf, so the clamped fill inverts every LLR of the vector.
     - high
     - Whenever a nearest point is stored, at any depth including the last,
       the radius becomes its metric plus the original radius.
     - Engine fallback case at the last depth with ``llr_sign_a``.
     - passed: ``top-all_fail_clamped``, fallback cases of ``test_exhaustive``
   * - DR-19
     - The precoder weights W = H D G^-1 D invert H^H, not the reciprocal
       downlink channel H^T, so a two-antenna case cancels the signal.
     - high
     - Downlink defined as r = H^T W x with W = conj(H D G^-1 D).
     - H^T W close to a scaled identity on RTL weights, including the
       one-layer channel h = [1, j], and W against NumPy's weights up to
       condition number 100.
     - passed: ``test_precode_weights`` (W within 2^-10 of NumPy's),
       ``top-dl_example_channel``
   * - DR-20
     - A resent or stale group number pops every queued job, and the stream
       stays behind the queue for good.
     - high
     - Skipped jobs are popped only when the number matches a queued job;
       otherwise the group is discarded and the queue is unchanged. The
       queue holds 8 jobs.
     - ``pra_ingress`` resent-group case with three jobs queued.
     - passed: ``unit-pra_ingress``, ``top-stale_group``
   * - DR-21
     - Mixed QAM orders make G = D H^H H D up to 85 times worse conditioned,
       so the pivot floor flags a valid 256-QAM layer.
     - high
     - G is factored without D, the pivot comparison is weighted by
       1/c_j^2, and L's columns are multiplied by c_j afterwards.
     - Factor check with orthogonal QPSK and 256-QAM columns of norm 1 and
       0.02.
     - passed: ``unit-pra_chol`` mixed-order case
   * - DR-22
     - Lookaside descriptors bypass the job field checks, and K = 0 hangs an
       engine.
     - high
     - The job checker is shared, and every fetched descriptor is checked
       before any data read.
     - ``top-bad_descriptors`` and ``top-bad_fields`` with
       ``VARIANT=lookaside``, and ``unit-pra_dma`` (K of 0, group size 0,
       downlink and misaligned descriptors issue no data read).
     - passed: ``unit-pra_dma`` and the named top-level tests (seed 3)

Engine redesign review
----------------------

The engine redesign (four vector contexts per stage, bank owners, stage row
memories and the shorter PC block) was reviewed in the same way, against the
requirements and the engine, extend and sort notes. The three faults that
could be shown with a case are listed below. The shorter PC block and the
four vector contexts per stage with bank owners are built. The stage row
memories are not, and the engine note says which other parts are built in
a simpler form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 24 16 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - ER-01
     - The latency bound is not a bound. On an idle engine, v (last RE of a
       group of four QPSK layers, K = 1, l = 1) is followed by u1 to u6
       (first REs of a group of five 256-QAM layers, K = 64, large alpha).
       They enter at stage 3, ahead of v, u1 to u4 hold stage 0 for hundreds
       of cycles and u5 and u6 take stage 3 ahead of v. All six are written
       after v, so none of them is in C(v), and v runs hundreds of cycles
       over B(v) = 357.
     - high
     - Every vector reserved after v and before v's record is charged to v
       whenever one of them has more than four layers, as well as when v
       has more than four layers or an extra attempt. The harness checks
       B(v) for every vector of every top-level run.
     - ``top-overtake_five_layers`` (this dispatch sequence, bound check on)
       and the bound check in every top-level run.
     - passed: every top-level test of both builds within B(v) and within
       the stage bound E(v), which charges every pass of A(v) in this case.
       The case occurs in ``top-overtake_five_layers``, but none of its
       vectors would have exceeded even the bound without the fix, so the
       runs do not show the fault on the built design
   * - ER-02
     - A fallback is not a nearest-point attempt. Nearest-point mode was
       selected by the stage vector, which is sent once per vector, so a
       fallback survivor is walked as a normal survivor against the
       original radius, can come out empty again and leaves the vector with
       no next step.
     - medium
     - ``pra_extend`` selects nearest-point mode per attempt from the
       attempt word (dealing to block 0, the nearest search, the single
       child and ``pass_o``), and asserts that such an attempt reports
       exactly one child.
     - Fallback cases of ``top-all_fail_clamped`` and
       ``top-all_fail_worst`` with ``a_nearest_one_child`` on.
     - passed: ``top-all_fail_clamped`` and ``top-all_fail_worst`` with
       ``a_nearest_one_child`` (``pra_extend``) and
       ``nearest_single_child_a`` (``pra_stage_ctrl``) on. The attempt word is not
       built, and the four-context stage still sends a stage vector, which
       carries the mode, with every attempt
   * - ER-03
     - The stage 3 line of the cycle budget charged the LLR walk as
       ceil(K / 2) = 10 rows. A row holds at most two paths of one segment,
       so the walk is longer, and the line understated stage 3 by 6 cycles
       or more.
     - low
     - The line charges ceil(c / 2) rows per segment of c paths, and it is
       replaced by the measured stage 3 occupancy.
     - ``make throughput`` occupancy per stage.
     - passed: ``make throughput``, stage 3 within the budget of 90
       bank-cycles per vector. The engine note's budget table gives the
       measured occupancy of every stage

Merged engine review
--------------------

The engine as built departs from the reviewed redesign (see the engine
note's "Simpler forms as built" section), and the extend area work cut the survivor
slots of a PS block to three with no queue in front of them. The merged
design was reviewed again in the same way, against the notes and the RTL,
without simulation. The rows below are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 24 16 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - ER-04
     - Deadlock within the loop limit. The slots and the PC block hold only
       43 survivors of an attempt whose children wait for their bank, so at
       K = 64 its fetch stops and its input bank is never released. Four
       eight-layer vectors of K = 64, one per stage, each waiting for the
       bank that the vector one stage ahead still reads, hold each other,
       with seven vectors in the stages.
     - high
     - While a vector with K above 43 and a vector of more than four layers
       are in the stages or at the head of the queue, at most three vectors
       are admitted, so no cycle can hold a vector in every stage. K is
       carried in the vector for this. Waiting for bank ownership before
       the start, as proposed, was not taken, because a vector that has not
       started keeps its input bank as well, so the same ring of four
       remains.
     - ``wide_loop_limit_a`` and ``vector_k_a`` in every run,
       ``top-engine_wide_drops``, ``top-engine_group_overlap``,
       ``unit-pra_engine`` (K up to 64, up to 8 layers)
     - passed: the named tests (seed 3). Eight runs at K = 64 with eight,
       seven, five and one layers on a copy without the limit of 3 did not
       hang, so no run shows the ring
   * - ER-05
     - The deadlock count of two vectors per stage rested on a vector that
       can leave through the LLR unit.
     - low
     - The argument now counts, in every stage, the vector where the cycle
       enters and the vector that holds it, and ties that count to K of at
       most 43.
     - none, the fault is in the argument
     - not run, no test applies. The engine note was rewritten
   * - ER-06
     - The cycle budget left out the intake wait behind another context
       read, the table set-up of every attempt, the S0 wait and the later
       release at K = 64, so it ran 61 to 116 cycles plus the write span
       against 54 to 73.
     - low
     - The table gives those items and is labelled an estimate. The
       measured occupancy stands.
     - ``make throughput`` occupancy per stage
     - passed: ``make throughput``, every stage within 90 bank-cycles per
       vector
   * - ER-07
     - The rate figures predate the three group banks of ``pra_whiten``, and
       the context slots were not checked at the faster group rate.
     - low
     - ``make throughput`` was run again, and the slot stalls were read from
       a copy that printed ``stall_cycles_o``.
     - ``make throughput``
     - passed: ``make throughput`` meets the rate target with 0
       mismatches. The slot stall cycles of the engine note come from the
       copy that printed ``stall_cycles_o`` and were not measured again
   * - ER-08
     - Notes disagreed with the RTL: the capacity list of the start rule,
       the not-built section of the extend note, the dropped group of the
       whitening note and the intake wait of the deadlock section.
     - low
     - All four corrected.
     - none, the faults are in the notes
     - not run, no test applies. The notes were corrected
   * - ER-09
     - Decisions left to the implementer: the capacity as a rule with its
       parameters, the eoa dealing, the one-cycle margin of a retry
       configuration, the owner taken from sorter 0 and the pairing of
       channel and group banks in ``pra_whiten``.
     - low
     - Each is stated in the engine, extend or whitening note. The capacity
       comes from ``SurvSlots`` and ``PcStages`` of ``pra_extend_pkg``.
     - ``sort_cfg_ready_a`` and ``owners_agree_a`` in every run
     - passed: both assertions held in every test of ``make test``. The
       notes were corrected

Sorter area review
------------------

The sorter area work (serial nearest-point step, two-stage placement, no
write stage, no threshold copies, narrow segment counts) was reviewed after
its RTL was written, by a reviewer who had no part in it. The reviewer
worked the cases against the sort, engine and algorithm notes, checked the
placement rule and the serial step against their formulas in small scripts
(323,022 and about 400,000 cases, no mismatch) and ran the sorter alone
before and after the change with the same stimulus. No case corrupted,
lost or duplicated a path or hung the engine. The rows below are the faults
of the notes that the review showed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 24 16 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - SR-01
     - The sort note's bank budget counted 3 cycles from the last child to
       a readable bank. The close comes after the attempt report, so the
       time is 7 cycles, before and after the change (close in cycle 67,
       readable in 69, for a last child in 62).
     - low
     - The sort note's budget uses 7 from the last child, as the engine
       note does. The hand-over is one cycle shorter instead.
     - none, the fault is in the notes
     - not run, no test applies. The notes were corrected
   * - SR-02
     - A nearest-point child holds S1 of sorter 0 for 19 cycles, so a
       child of another context dealt to PS block 0 behind it waits (taken
       in cycle 28 instead of 9). The notes said the sorter never stalls a
       child of an open bank.
     - low
     - The wait is stated in the sort and engine notes and in the cycle
       budget. At the throughput target there is no fallback, so the rate
       is unchanged. A one-entry side register would let other contexts
       pass and is not built.
     - ``make throughput``, ``unit-pra_engine``, ``top-all_fail_k1``
       (latency bound of every vector with a nearest-point depth at K = 1
       and one segment)
     - passed: ``make throughput`` meets the rate target, and
       ``unit-pra_engine`` and ``top-all_fail_k1`` stay within both latency
       bounds
   * - SR-03
     - The sort note did not say that the comparisons of the two-stage
       placement are strict. Read as "at least", a metric of 126 at step
       63 and 16 segments goes to segment 3 instead of 2. The RTL is
       right.
     - low
     - The note gives the strict rule and the remainder as the RTL forms
       it.
     - ``reach_exact_a`` in ``pra_asort``, which compares the placement
       with the thresholds at every child, in every run
     - passed: ``reach_exact_a`` held in every test of ``make test``. The
       notes were corrected
   * - SR-04
     - Thirteen sentences of the engine note and one of the verification
       note still described the three-stage sorter with threshold copies.
     - low
     - All corrected, among them the configuration margin (now two
       cycles), the hand-over (one cycle) and the reset list.
     - none, the fault is in the notes
     - not run, no test applies. The notes were corrected

Ring register review
--------------------

The ring registers of ``pra_csr`` enforced none of the ring rules, so a
driver slip made the DMA run stray descriptors. The proposed refusals were
reviewed before their RTL was written, against the requirements, the
interface and register notes and the RTL of ``pra_csr`` and the DMA. Every
case was worked by hand, without simulation. The rows below are its findings and the outcome in the design.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 24 16 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - RR-01
     - Size 16, tail 12, eight descriptors in flight and ``ENABLE``
       cleared. A tail of 0 and then a size of 4 are accepted, because
       head and tail agree. The fetch index of 8 is then above the size
       and counts to 0xFFFF before it wraps, 65,529 fetches beyond the
       ring.
     - high
     - A tail write is accepted only if it moves the tail forward over
       free slots, judged on the ``RING_HEAD`` of the access cycle, and
       below the size. Head equal to tail then means that nothing is in
       flight.
     - ``unit-pra_csr`` (tail past 0, onto the head, pulled back),
       ``ring_refusal_tail_back``
     - passed: ``unit-pra_csr`` and ``ring_refusal_tail_back`` (seed 3)
   * - RR-02
     - Size 512 and the tail at 0x00FF. A tail of 0x0100 written as two
       byte writes passes through 0x0000 or 0x01FF, and the DMA fetches
       past the descriptors handed over, 511 stale ones in the end.
     - medium
     - ``RING_TAIL`` and ``RING_SIZE`` writes without PSTRB[1:0] set are
       refused.
     - ``unit-pra_csr``, ``ring_refusal_strobe``, ``register_map``
     - passed: all three (seed 3, both builds for ``register_map``)
   * - RR-03
     - PSLVERR now depends on PWDATA, PSTRB, the ring flops and
       ``RING_HEAD``, which the combinational-paths table did not list and
       the 888 ps port-to-port budget had not timed.
     - medium
     - The interface note lists PWDATA and PSTRB for ``pslverr`` and the
       register note names the ring refusals in its bus behaviour.
     - ``make synth UNIT=pra_csr``
     - passed: the worst setup path, PSTRB to PSLVERR, fits the 888 ps
       budget at commit 04a7698 (synthesis note, "Results"). The tops were
       not timed again
   * - RR-04
     - A posting bridge drops PSLVERR, so a refused ``TAIL = SIZE`` leaves
       the ring stalled with nothing in ``STATUS``, the counters or
       ``irq_o``.
     - medium
     - A refused ring write sets ``STATUS.RING_REFUSED`` (bit 11, with its
       ``IRQ_ENABLE`` bit), timed like ``APB_ERROR``.
     - ``unit-pra_csr`` (bit and ``irq_o``), the ``ring_refusal_`` tests,
       ``register_map``
     - passed: all of them (seed 3)
   * - RR-05
     - The proposal refused base writes only while enabled, while the
       note demanded disabled and empty. A base written while disabled
       with descriptors in flight is safe, because the DMA latches each
       address when its fetch starts.
     - low
     - Base writes are refused only while ``ENABLE`` is 1, and the note
       says that the new base applies from the next fetch.
     - ``unit-pra_csr`` (base while disabled and while enabled),
       ``ring_refusal_size_enabled``
     - passed: both (seed 3)
   * - RR-06
     - ``ENABLE`` cleared with descriptors still to fetch leaves
       ``RING_HEAD`` at the fetch index, which firmware cannot read, so it
       cannot tell when the DMA has drained.
     - low
     - ``RING_STATUS.IDLE`` shows that the DMA has drained (interface
       note, "Ring idle and restart"), and the drain sequence waits on it.
     - ``ring_disable_mid``, ``ring_restart``, ``ring_restart_abort_reads``,
       ``unit-pra_dma``
     - passed: all four (seed 3)
   * - RR-07
     - The proposal gave no outcome for a size or tail write in a
       retirement cycle, an ``ENABLE`` clear as a fetch starts, or a
       refused write as a fetch starts.
     - low
     - The concurrency table of the interface note has the four rows.
     - ``unit-pra_csr`` (head of the access cycle, with a random head in
       every cycle)
     - passed: ``unit-pra_csr`` (seed 3). The retirement-cycle rows are
       not hit at the top level
   * - RR-08
     - The meaning of "a write that sets ``ENABLE``" with PSTRB[0] clear,
       and of a base or size write with PSTRB 0 while enabled, was open,
       and so was the programming order from reset.
     - low
     - The new ``ENABLE`` bit is the merged one, both strobe cases are
       given, and the order base, size, tail, ``ENABLE`` is stated.
     - ``unit-pra_csr``, ``register_map``, ``ring_refusal_size_enabled``
     - passed: all three (seed 3)
   * - RR-09
     - After reset the size is 0, so a tail write and ``ENABLE`` are
       refused until the size is written. A ring that must restart at
       index 0, or shrink to ``RING_HEAD`` or below, needs a block reset.
     - low
     - The note states the reset values and the refusals after them.
       ``RING_CTRL.RESTART`` returns the head, tail and fetch index of a
       disabled, idle ring to 0 without a reset (interface note, "Ring idle
       and restart").
     - ``ring_refusal_enable_small``, ``register_map``, the
       ``--first-write ring-base`` tests, ``ring_restart``,
       ``ring_restart_resize``, ``ring_restart_bus_error``
     - passed: all of them (seed 3)
   * - RR-10
     - ``register_map`` of both builds, the ``pra_csr`` unit test and the
       lookaside GLS bench write ring values that the rules refuse, so
       they would fail.
     - high
     - All three follow the rules. The GLS bench wraps its tail to 0
       instead of writing 4.
     - ``register_map``, ``unit-pra_csr``, ``make gls
       UNIT=pra_lookaside``
     - passed: ``register_map`` and ``unit-pra_csr``. The GLS bench has not
       run on a netlist since the change (verification note, "Results")

Ring idle and restart review
----------------------------

The ring idle bit (``RING_STATUS.IDLE``) and the ring restart
(``RING_CTRL.RESTART``) were reviewed after their specification and before
their RTL, against the requirements, the interface, register, DMA and
synthesis notes and the RTL of ``pra_csr``, ``pra_dma`` and its units. Every
case was worked by hand through the present pipeline. The bound of two
descriptor reads after the write that clears ``ENABLE`` holds (one in the AR
register and one in the fetch register). A data burst of an aborted job can
still be on AR or outstanding after the job retires, and the bus terms of
IDLE cover it. The read buffer is empty whenever every slot is free and
``DMA_RD_OUT`` is 0. An accepted restart meets no fetch, response,
retirement or other ring write. The sequence numbers from 0 after it
confuse neither the framer nor the write unit. In this build they use
them only to match the one job in view and to check record order. The rows below are the faults that could be
shown.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 24 16 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - RR-11
     - ``test_register_map`` fails on the specification alone, with
       ``RING_STATUS`` in the note only, ``RING_CTRL`` fields of 0x3 in the
       note against writable bits of 0x1 in ``pra_csr``, and
       ``register_map.tsv`` differing from the note. It passes on the
       commit before. With the RTL written as specified it still fails,
       because ``RESTART`` has no storage, so the writable bits stay 0x1,
       and because ``RING_STATUS`` is read from a DMA input, which
       ``regmap.py`` takes as the reset value "input" where the note gives
       0x0000_0001.
     - high
     - The notes, the table and the RTL land together, and until then the
       test is listed in ``dv/known_failures.txt``. ``regmap.py`` is told
       that ``RESTART`` has no storage and reads 0, as it is for
       ``JOB_PUSH``, and takes the note's reset value for a register read
       from an input. The table is written again with ``regmap.py
       --write``.
     - ``test_register_map``, ``register_map`` of both builds
     - passed: ``test_register_map`` and ``register_map`` of both builds
       (seed 3)
   * - RR-12
     - ``register_map`` of both builds sets size 2 and tail 0, then writes
       0xFFFF_FFFF to ``RING_CTRL`` with PSTRB 0xF and expects it to be
       accepted with ``ENABLE`` at 1. Bit 1 of that write is now
       ``RESTART`` with the new ``ENABLE`` at 1, so it is refused and
       ``ENABLE`` stays 0. The writes that follow and expect a refusal
       while enabled are then accepted (a size of 4, a base of 0x40). The
       unmapped sweep also expects PSLVERR at 0x0D8 until the table holds
       ``RING_STATUS``.
     - high
     - The step writes ``ENABLE`` alone, and the all-ones write is kept
       as a refused restart while enabled. The ``pra_csr`` unit testbench
       model gets ``RESTART``, the IDLE input and the offset 0x0D8.
     - ``register_map`` of both builds, ``unit-pra_csr``,
       ``ring_restart_busy`` (restart refused while enabled, with IDLE at
       0 in each bus state and while setting ``ENABLE``)
     - passed: all four (seed 3)
   * - RR-13
     - The note had ``RING_HEAD`` and the fetch index at 0 from cycle
       a + 1 after a restart in cycle a, so the clear would reach the
       flops of ``pra_dma_fetch`` and ``pra_dma_write`` at the edge that
       ends cycle a, from PSEL, PENABLE, PWRITE, PADDR, PWDATA and PSTRB
       through the decode of ``pra_csr``. The path crosses two units that
       are synthesized and laid out alone with 666 ps outside every port.
       Their runs allow 888 ps in ``pra_csr`` and about 1,554 ps less
       setup in ``pra_dma``, which with the 666 ps input delay add up to
       more than the 2,220 ps cycle, so passing unit runs do not bound the
       path. No access can tell a clear at the edge ending cycle a from
       one at the edge ending a + 1, because ``ENABLE`` is 0 and the next
       access phase comes in cycle a + 2 at the earliest.
     - low
     - ``pra_csr`` registers the accepted restart and the DMA clears
       ``RING_HEAD`` and the fetch index at the edge that ends cycle
       a + 1. The interface note (Ring idle and restart) was changed to
       give ``RING_TAIL`` at 0 from cycle a + 1 and ``RING_HEAD`` and the
       fetch index from cycle a + 2.
     - ``ring_restart_idle`` (``RING_HEAD``, ``RING_TAIL`` and
       ``RING_STATUS`` read in the first access after a restart, then
       descriptors from index 0 with sequence numbers from 0), ``make
       synth UNIT=pra_csr`` and ``make synth UNIT=pra_dma``
     - passed: ``ring_restart_idle`` (seed 3), and on 3f74e44 ``make synth
       UNIT=pra_csr`` (+402.5 ps), ``make synth UNIT=pra_dma`` (+669.2 ps)
       and the lookaside top (+124.0 ps, synthesis note, "Results")
