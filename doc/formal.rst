Formal proofs
=============

We prove the ordering, ownership and progress rules of eight units with
SymbiYosys, each at the smallest size where requests collide. Every proof
runs the unit as it is in ``rtl/`` inside a harness (``dv/formal/pra_*_formal.sv``)
that drives free inputs, assumes the contract of the neighbouring units and
keeps ghost state for the checks. The harness reads internal signals by
hierarchical name where a property is about a unit's own state.

Yosys takes immediate assertions only, so the harness states each property
as an immediate assertion. Every run starts with reset asserted in the first
step, and reset can be asserted again in any later step. The harnesses of
the ``pra_rob`` order proof, the sorter, the walker and both DMA units also
hold the strengthening invariants that make the k-induction close. They are
immediate assertions like the properties, so a wrong invariant fails the run.

Every property also has a concurrent twin that Verilator runs. Where the
unit can state the property from its own signals, the twin sits in the
unit's assertion section and runs in every test that contains the unit.
Where the property needs state that the unit does not keep (a payload
recorded at the push, a count of grants passed over, a record of the bursts
in AR order), the twin sits in a checker under ``dv/formal/sva`` that is
bound into the unit with ``bind`` and keeps that state itself. The checkers
read internal signals through the bind ports, in the same way as the
harnesses, so the RTL carries no code for them. The invariants of the DMA
read path are concurrent assertions in the RTL too. Those that tie the read
unit, the pairing unit and the outstanding count together sit in
``pra_dma``, which holds all three.

``make formal`` runs every proof with ``sby`` and writes to ``build/formal/``.
A proof passes only if sby reports PASS within ``FORMAL_TIMEOUT`` (1,800
seconds), so a failed, undecided or broken run fails the target. The limit
leaves room for a loaded machine, where a DMA read task has taken more than
900 seconds.

Sizes
-----

=====================  ===========================================================
Unit                   Size
=====================  ===========================================================
``pra_rob``            2 engines, ``rob_depth`` 2, 3-bit dispatch serial in the record
``pra_jobq``           ``job_queue_depth`` 3, pop of 0 to 3 entries per cycle
``pra_ctx_store``      2 engines (10 read requesters), 2 slots, ``max_layers`` 2
``pra_whiten_rr_arb``  4 requesters
``pra_asort``          ``bank_depth`` 8, ``max_segments`` 4, attempts of 1 to 4 segments
``pra_asort_walk``     3 sorters, ``bank_depth`` 4, ``max_segments`` 3, 2 lanes or 1 lane
``pra_dma_read``       ``axi_max_bursts`` 2 (an 8-beat read buffer), 8 job slots and up
                       to 8 descriptor reads, with ``pra_dma_pair`` and ``pra_dma_count``
``pra_dma_write``      ``MaxWrites`` 4, 8 job slots
=====================  ===========================================================

Note that ``pra_rob`` rejects a ``rob_depth`` below
``engine_queue_depth + engine_max_vectors + 1``, so the harness sets those to
0 and 1.

The sorter takes its bank depth and segment count from ``Cfg.bank_depth``
and ``Cfg.max_segments``, the walker likewise, and ``pra_dma_write`` has the
parameter ``MaxWrites``. The tag FIFO of ``pra_dma_read`` is sized from
``axi_max_bursts``. Every build keeps the full sizes (64 entries, 16
segments, 32 writes, 64 tags). The sorter path carries a 24-bit metric and
two symbol bits, because the symbols play no part in placement. The walker
needs three sorters for a row that takes more than one cycle with two
lanes.

Environment
-----------

The harnesses assume the following:

* ``pra_rob``: at most one allocation per cycle and only into a bank with
  ``rob_free_o`` high. An engine writes only a slot it was given and has not
  written yet, in any order within its bank.
* ``pra_jobq``: a pop never exceeds ``level_o``.
* ``pra_ctx_store``: releases of a slot in one cycle never exceed loads
  minus earlier releases of it, slot and depth numbers are in range,
  ``re_count`` and ``n_layers`` are not zero, and the load inputs are held
  while a load is in progress.
* ``pra_whiten_rr_arb``: none.
* ``pra_asort``: segment counts of 1 to 4, and no close of a context whose
  close is pending. A child leaves S1 only after the configuration of its
  context and only inside that radius, which is the contract of the extend
  unit. Reads and releases go to closed banks, a read index lies below its
  segment count, and the two read ports never share a bank.
* ``pra_asort_walk``: a start only while idle, counts held while the walk is
  active, and the counts of one sorter sum to at most the bank depth.
* ``pra_dma_read``: the memory answers bursts in AR order with exactly
  ARLEN + 1 beats, with any RRESP on any beat, and sends R only while a burst
  is outstanding. ARREADY, RVALID and the framer ready are free. A model of
  the descriptor fetch takes a slot with each request, fills it when the
  descriptor beat returns (with a read error if that beat failed) and
  retires a job at any time after delivery. As in ``pra_dma_fetch``, every
  free slot can have its descriptor read in flight, so up to 8 descriptor
  reads and 2 data bursts are outstanding and the tag FIFO holds up to 10
  entries. Descriptors hold field values that pass the job check and
  beat-aligned addresses.
* ``pra_dma_write``: B comes in order, only once both AW and W of a write are
  taken, with any BRESP. Jobs arrive with at most 16 records, a job that read
  nothing has no records and no abort, and records come in order. A runnable
  job has a 64-byte aligned ``LLR_ADDR``, because the fetch refuses any other
  with cause 11. ``STATUS_ADDR`` is free, so runnable and refused jobs both
  reach the skip of a misaligned one.

Properties
----------

``pra_rob``. The harness puts the dispatch serial of each allocation into
the record that the engine writes, and it tracks every slot as free,
reserved or written.

* An allocation takes a free slot, and a release takes a written one.
* For every slot, the unit's own view of reserved and unwritten (the window
  from ``release_ptr_q`` of length ``count_q``, less ``full_q``) equals the
  harness view, so the unit accepts a write exactly when it is legal.
* Records leave in dispatch order, once each. The serial of every popped
  record is the next one expected, its record was written, and a serial is
  never reused while in flight.
* ``out_rec_o`` is held while ``out_valid_o`` is high and ``out_ready_i`` is
  low.
* With ``out_ready_i`` high, the oldest record is popped no later than 3
  cycles after the cycle in which it is written. Inside the unit, a written
  head that cannot issue because the output buffer is full issues in the
  next cycle if ``out_ready_i`` stays high.

``pra_jobq``. The payload of each push is kept by sequence number.

* ``level_o`` equals pushes minus pops and never exceeds the depth, and
  ``full_o`` is high exactly at the depth.
* Entry i is valid exactly when i is below the level, holds sequence number
  pops + i (mod 16) and carries the payload pushed with that number.
* ``next_seq_o`` equals the number of accepted pushes mod 16.

``pra_ctx_store``. The harness counts loads minus releases per slot from the
ports alone.

* A row is written only into a slot whose count is zero.
* ``count_q`` of every slot equals loads minus releases.
* ``rsp_valid_o`` equals ``req_ready_o`` of two cycles earlier.

``pra_whiten_rr_arb``.

* A grant goes only to a requester, and there is a grant whenever any
  request is up.
* While a requester waits, at most 3 grants used by others pass it.

``pra_asort``. The harness counts the paths taken, stored and dropped, and
the paths stored in each bank since its release.

* A stored path lies at or below the radius of its context.
* A stored path lies in the current range of its segment, (t_k, t_j], where
  k is the highest segment below j that is not full, so hand-over is
  covered.
* The reach of S2 equals the reach taken straight from the thresholds, and a
  drop happens only when no segment that reaches the child has room.
* A write goes to an open bank owned by the child's context.
* Paths taken equal paths stored plus paths dropped plus paths in S1 and S2,
  and the segment counts of a bank equal the paths stored in it. No count
  exceeds the segment size of its bank.

``pra_asort_walk``. The harness keeps a map of the paths read in the current
walk.

* A lane reads a stored path not read before in this walk, and two lanes
  never read one path.
* A read comes after every stored path of the lower segments and of the
  lower rows of its segment, so segments are taken in order.
* A walk reads at most K paths, and its last read brings the count to the
  smaller of K and the paths stored.

``pra_dma_read``. The harness keeps the kind of every burst the memory owes
in AR order, and the data bursts, with their slot, length and place in that
order, in a queue of their own.

* R is ready in every cycle after reset, and a beat written to the read
  buffer always finds room.
* Free buffer space plus the beats in the buffer plus the beats owed to data
  bursts (including one waiting for ARREADY) equals the buffer depth.
* ``rd_out_o`` and the tag FIFO occupancy equal the ARs issued less the last
  beats received. The data burst count equals the data bursts issued and not
  complete.
* Every beat is routed to the kind and slot of its burst.
* After an error, later beats of the job are taken and dropped, no burst of
  the job is issued, and its slot starts a new job only when no data burst
  of the old one is left.
* The pairing unit sees a beat of the next job at the buffer head only after
  an abort or once its own job has every half.

The harness also counts the beats written to the buffer for each slot since
its job started and gives every buffered beat its index within its job. The
invariants fall into these groups:

* Stages. The retire, deliver, start, fill and fetch pointers are in order
  within the 8 slots. The tag FIFO matches the harness order of bursts, the
  descriptor reads in flight (in the FIFO, in the AR register and in the
  fetch request) equal the fetches not yet filled, and every data burst of
  the queue sits at its place in that order.
* Table. The jobs from deliver to fill hold descriptors that passed the
  checks.
* Issue. The read unit works on the job just before the start pointer,
  which is runnable, with beats left and the sample count of its
  descriptor.
* Pairing. Halves read equal twice the beats formed plus the low half held
  plus the half in flight, never more than the job has. The last flag is set
  at the job's last beat only, and the pipeline is empty between jobs.
* Job beats, per slot. For each job from deliver to start, the beats
  written, the beats owed and the beats not yet issued add up to its length,
  or to less once it is aborted. The pairing unit has read no more than was
  written, and a job with unread beats has one in the buffer. Any other slot
  has none of these, except beats owed to an aborted job.
* Buffer, per entry. Buffered beats belong to the jobs from deliver to start
  and run from older to newer jobs. The beats of a job are consecutive with
  their indices in order, the head's index equals the halves the pairing
  unit has read, and the last one of a job is the last beat written for it.
* Order. Data bursts go from older to newer jobs, none older than the newest
  buffered beat. A descriptor read ahead of a data burst is for a job that
  cannot take the burst's slot before the burst is in, which is what keeps a
  slot from restarting under its own beats. While the read unit issues,
  fewer than 8 jobs lie between the start pointer and the newest fetch.

Every group is also a concurrent assertion in the RTL, as listed below, with
two exceptions. The table group is about the harness model of the fetch
unit, and the parts of the stage group that compare the tag FIFO with the
harness memory model have no counterpart outside the harness.

``pra_dma_write``. The harness keeps the writes in flight by kind and slot,
the LLR writes of each slot still without a response, and the slots whose
status write has been issued.

* The status word of a job is issued only when every LLR write of the job
  has its B response, and no LLR write of the job follows its status word.
* The unit's count of open LLR writes per slot equals the harness count.
* Each B response matches the kind and slot of its write, and BREADY is high
  in every cycle after reset.
* No WSTRB bit of a write lies below the lane of its address (AMBA AXI
  protocol specification, A3.4.3). A job in flight with records has an
  aligned ``LLR_ADDR``, which closes the induction.

Concurrent assertions
---------------------

The table pairs every property with its twin. A twin marked "unit" is in
the assertion section of the unit, and one marked "checker" is in the
unit's checker in ``dv/formal/sva``. The bind files of the checkers are in
the file lists of the unit tests named in the last column. The walker
checker is bound into the stage library, which holds the one-lane walker of
the fetch unit, and into the ``pra_engine`` unit test, which also holds the
two-lane walker of the LLR unit. The top-level harness runs it on the fetch
walkers only, where the lane check has nothing to compare.

===================================  =====================  =========================================================================  =======  ========================================
Property                             Proof                  Twin                                                                       In       Runs in
===================================  =====================  =========================================================================  =======  ========================================
allocation into a free slot          ``pra_rob``            ``alloc_free_slot_a``                                                      checker  ``pra_rob``
release of a written slot            ``pra_rob``            ``release_written_slot_a``                                                 checker  ``pra_rob``
unit view of reserved and written    ``pra_rob``            ``slot_view_a``, ``pointers_a``                                            checker  ``pra_rob``
serial free at allocation            ``pra_rob_order``      ``serial_free_a``                                                          checker  ``pra_rob``
records leave in order, once each    ``pra_rob_order``      ``pop_in_order_a``, ``release_order_a``                                    both     ``pra_rob``
output held under backpressure       ``pra_rob_order``      ``out_stable_a``                                                           unit     ``pra_rob``, top level
written head leaves within 3 cycles  ``pra_rob_order``      ``head_progress_a``                                                        checker  ``pra_rob``
stuck head issues in the next cycle  ``pra_rob_order``      ``head_issue_a``                                                           unit     ``pra_rob``, top level
records in flight (invariants)       ``pra_rob_order``      ``in_flight_a``, ``list_serials_a``, ``out_records_a``, ``read_record_a``  checker  ``pra_rob``
level is pushes less pops            ``pra_jobq``           ``level_is_count_a``                                                       checker  ``pra_csr``
level within the depth               ``pra_jobq``           ``level_in_range_a``                                                       unit     ``pra_csr``, top level
full exactly at the depth            ``pra_jobq``           ``full_at_depth_a``                                                        checker  ``pra_csr``
entry valid below the level          ``pra_jobq``           ``valid_matches_level_a``                                                  unit     ``pra_csr``, top level
entry sequence numbers               ``pra_jobq``           ``entry_seq_a``, ``seq_order_a``, ``seq_tail_a``                           both     ``pra_csr``
entry payloads                       ``pra_jobq``           ``entry_payload_a``                                                        checker  ``pra_csr``
next sequence number                 ``pra_jobq``           ``next_seq_counts_pushes_a``                                               checker  ``pra_csr``
rows written only into a free slot   ``pra_ctx_store``      ``load_free_slot_a``, ``load_into_free_slot_a``                            both     ``pra_whiten``, ``pra_group``
count is loads less releases         ``pra_ctx_store``      ``count_is_reference_a``                                                   checker  ``pra_whiten``, ``pra_group``
response two cycles after the grant  ``pra_ctx_store``      ``rsp_latency_a``                                                          unit     ``pra_whiten``, ``pra_group``, top level
grant only to a requester            ``pra_whiten_rr_arb``  ``grant_is_request_a``                                                     unit     ``pra_whiten``, ``pra_group``, top level
grant whenever a request is up       ``pra_whiten_rr_arb``  ``grant_when_request_a``                                                   checker  ``pra_whiten``, ``pra_group``
at most N - 1 grants pass a waiter   ``pra_whiten_rr_arb``  ``passed_bound_a``                                                         checker  ``pra_whiten``, ``pra_group``
stored below the radius, in range    ``pra_asort``          ``stored_below_radius_a``, ``stored_in_range_a``                           unit     ``pra_asort``, ``pra_engine``, top level
reach from the thresholds            ``pra_asort``          ``reach_exact_a``                                                          unit     ``pra_asort``, ``pra_engine``, top level
drop only when full                  ``pra_asort``          ``drop_only_when_full_a``, ``store_or_drop_a``                             unit     ``pra_asort``, ``pra_engine``, top level
write to an open bank of the owner   ``pra_asort``          ``no_write_closed_a``, ``write_by_owner_a``                                unit     ``pra_asort``, ``pra_engine``, top level
paths taken, stored and dropped      ``pra_asort``          ``nothing_lost_a``                                                         checker  ``pra_asort``
bank counts equal the paths stored   ``pra_asort``          ``bank_count_a``                                                           checker  ``pra_asort``
counts within the segment size       ``pra_asort``          ``count_in_size_a``, ``count_in_width_a``                                  unit     ``pra_asort``, ``pra_engine``, top level
read of a stored path                ``pra_asort_walk``     ``read_stored_a``                                                          unit     ``pra_engine``, top level
read once, segments in order         ``pra_asort_walk``     ``read_once_a``, ``read_in_order_a``                                       unit     ``pra_engine``, top level
two lanes never read one path        ``pra_asort_walk``     ``lanes_apart_a``                                                          checker  ``pra_engine``, top level
at most K reads                      ``pra_asort_walk``     ``reads_within_k_a``                                                       checker  ``pra_engine``, top level
last read completes the walk         ``pra_asort_walk``     ``read_all_a``                                                             unit     ``pra_engine``, top level
reads only while active              ``pra_asort_walk``     ``read_only_active_a``                                                     checker  ``pra_engine``, top level
R never held                         ``pra_dma_read``       ``r_never_stalled_a``                                                      unit     ``pra_dma``, lookaside top level
read buffer never overflows          ``pra_dma_read``       ``buffer_no_overflow_a``                                                   unit     ``pra_dma``, lookaside top level
space reserved before each AR        ``pra_dma_read``       ``space_reserved_a``, ``buffer_space_exact_a``, ``beat_owed_a``            unit     ``pra_dma``, lookaside top level
reads outstanding                    ``pra_dma_read``       ``reads_match_tags_a``, ``tags_outstanding_a``                             both     ``pra_dma``
data bursts outstanding              ``pra_dma_read``       ``bursts_counted_a``, ``tags_in_range_a``                                  unit     ``pra_dma``, lookaside top level
beat routed to its burst             ``pra_dma_read``       ``beat_routed_a``                                                          checker  ``pra_dma``
rest of an aborted job dropped       ``pra_dma_read``       ``aborted_dropped_a``                                                      unit     ``pra_dma``, lookaside top level
no burst issued after an abort       ``pra_dma_read``       ``no_issue_after_abort_a``                                                 checker  ``pra_dma``
slot restarts with no burst left     ``pra_dma_read``       ``restart_after_bursts_a``                                                 unit     ``pra_dma``, lookaside top level
next job behind the current one      ``pra_dma_read``       ``foreign_head_only_after_abort_a``                                        unit     ``pra_dma``, lookaside top level
issue and tag order (invariants)     ``pra_dma_read``       ``ar_len_in_range_a``, ``issue_state_a``, ``tags_in_job_order_a``          unit     ``pra_dma``, lookaside top level
pairing and buffer (invariants)      ``pra_dma_read``       ``halves_counted_a``, ``idle_pipeline_empty_a``, ``last_flag_a``,          unit     ``pra_dma``, lookaside top level
                                                            ``job_from_table_a``, ``buffer_in_job_order_a``, ``buffer_runs_a``
read path (invariants)               ``pra_dma_read``       ``descriptor_reads_counted_a``, ``issue_ahead_of_fetch_a``,                unit     ``pra_dma``, lookaside top level
                                                            ``data_behind_buffer_a``, ``job_beats_a``
status after the LLR responses       ``pra_dma_write``      ``status_after_llr_a``, ``status_after_llr_responses_a``,                  both     ``pra_dma``
                                                            ``status_after_llr_b_a``
no LLR write after the status word   ``pra_dma_write``      ``no_llr_after_status_a``                                                  checker  ``pra_dma``
open LLR writes per slot             ``pra_dma_write``      ``pending_exact_a``                                                        checker  ``pra_dma``
B matches the kind and slot          ``pra_dma_write``      ``b_in_order_a``, ``writes_in_flight_a``                                   checker  ``pra_dma``
BREADY high after reset              ``pra_dma_write``      ``b_never_stalled_a``                                                      unit     ``pra_dma``, lookaside top level
strobes from the address lane up     ``pra_dma_write``      ``w_strb_in_lanes_a``                                                      unit     ``pra_dma``, lookaside top level
===================================  =====================  =========================================================================  =======  ========================================

Three parts of the proofs have no twin. The ``pra_rob`` invariant on the
bank word of every written slot is checked only when the word is read
(``read_record_a``), because the bank sits behind the RAM wrapper. The table
group of the DMA read path is about the harness model of the fetch unit,
and the sorter, walker and DMA invariants that only close the induction
(the S2 register and ownership invariants, the map of paths read) are left
to the proofs.

The ROB checker compares records by value where the proof compares dispatch
serials, because the unit test writes its own record type. The unit test
gives each record random LLRs, so two records in flight are never equal in
practice. The walker checker costs a few flops for each walker, and its
assertions, like the walker's own, follow the row and the sorters read in it
instead of a map of every path. The sorter checker is bound only in the
``pra_asort`` unit test, because the stage holds 8 sorters and Verilator
repeats the scheduled code of every concurrent assertion for each instance.

The cover properties of the checkers show that the unit tests reach the
antecedents. A coverage build (``COVERAGE=1``) of each unit test hit every
one of them: a requester passed over (both arbiters, in ``pra_whiten`` and
``pra_group``), a slot freed and loaded again, a full job queue, a head held
for two cycles, a forwarded bank read, a drop, a descriptor beat right after
a data beat, a status word that waited for LLR responses, the skip of a
descriptor with a misaligned ``STATUS_ADDR``, and both lanes of the LLR
walker in one cycle. The job queue of the lookaside instance in the
``pra_csr`` test never fills, because that build refuses every push. The
report of ``make coverage`` counts only the cover points in
``dv/coverage``, so these covers are read from the coverage data by hand.

Results
-------

Every proof passed in the CI run of commit 3f74e44 (verification note,
"Results"). The run times in the table are those of ``make formal JOBS=2`` at
commit d2a2ec5 on the shared 8-core machine while other jobs ran, so an idle
machine is faster. A k-induction result holds at every depth at the size
given.

The ``pra_rob`` ordering and progress properties close by k-induction with
invariants that tie every record in flight to its serial. The output buffer,
the bank read under way and the dispatch list hold consecutive serials from
the next one to pop, each list entry names the bank slot that holds its
record, and the bank word of every written slot carries the serial of its
allocation. For a slot written in the cycle before, that word is the write
register, and a read under way that was forwarded takes the forwarding
register in place of the bank output. The cover run at depth 14 shows that the environment reaches
both banks full, a full output buffer, a pop after the 3-bit serial
wraps and a record that waits the whole progress bound.

The DMA read path closes by 1-induction. It is split into tasks, one for
each group of invariants. Each group is one assertion, with
one per job slot for the job beats and one per buffer entry. Each task of
``pra_dma_read.sby`` checks one of them, and Yosys turns all the others
into assumptions on the cycle before (``chformal -delay 1``, then
``-assert2assume``). Together the 22 tasks show that all groups and
properties hold after any cycle in which they all held. They hold after
reset, so the properties hold at every depth. The ``properties`` task
checks every assertion that is not an ``inv_`` group or in ``gen_slot`` or
``gen_entry``, so a new property cannot be left unchecked. A new group
needs a task of its own.

The cover run shows that 20 cycles reach both data bursts in flight (at
cycle 8), a dropped beat of an aborted job with more beats owed (9), an
abort finish in the pairing unit (9), a descriptor read in flight for every
slot (9), a second job delivered (15) and a full read buffer (19).

=====================  ===========================  ======================  =====  ======  ========
Unit                   Properties                   Proof                   Depth  Result  Run time
=====================  ===========================  ======================  =====  ======  ========
``pra_rob``            slot ownership, write check  k-induction (yices)     8      PASS    4 s
``pra_rob``            order, once, stable, bound   k-induction (bitwuzla)  2      PASS    13 s
``pra_rob``            reach of the base case       cover (bitwuzla)        14     PASS    18 s
``pra_jobq``           all                          k-induction (yices)     8      PASS    4 s
``pra_ctx_store``      all                          k-induction (yices)     8      PASS    3 s
``pra_whiten_rr_arb``  all                          k-induction (yices)     8      PASS    3 s
``pra_asort``          all                          k-induction (yices)     8      PASS    51 s
``pra_asort_walk``     all, 2 lanes                 k-induction (bitwuzla)  3      PASS    48 s
``pra_asort_walk``     all, 1 lane                  k-induction (bitwuzla)  3      PASS    33 s
``pra_dma_read``       all, in 22 tasks             k-induction (bitwuzla)  1      PASS    945 s
``pra_dma_read``       reach of the environment     cover (yices)           20     PASS    42 s
``pra_dma_write``      all                          k-induction (yices)     2      PASS    9 s
=====================  ===========================  ======================  =====  ======  ========

The strobe property of ``pra_dma_write`` and its invariant were not in that
run. With them the proof passes alone (``make formal-pra_dma_write``) by
k-induction at depth 2 in about 1 s.

The whole target took 10.0 minutes with two proofs at a time. The time of
the DMA read path is the sum of its 22 tasks, which take 17 to 162 seconds
each and about four fifths of the solver time.

The harnesses of the ROB, the job queue, the context store and the arbiter
were each run once against a one-line fault in their unit (or, for the
arbiter, a bound one lower in the harness), and each was caught. The sorter,
walker and DMA harnesses were run against these faults:

* ``pra_asort``: a full segment still counted as free. The induction step
  fails, and the base case at depth 8 does not reach the fault.
* ``pra_asort_walk``: the sorters taken in a row kept only from the last
  cycle. The one-lane proof fails in the induction step. The two-lane proof
  passes, because with three sorters and two lanes a row never takes a third
  cycle.
* ``pra_dma_read``: beats of an aborted job written to the buffer. The
  ``properties`` task fails in the induction step on the drop check, and
  the base case at depth 1 does not reach the fault.
* ``pra_dma_write``: a status word without the wait for pending LLR
  responses. BMC fails at step 3.
* ``pra_dma_write``: the status write skipped only after a descriptor read
  error, so a misaligned ``STATUS_ADDR`` is written with WSTRB 0xF. The
  induction step fails on the strobe property, and BMC at depth 8 fails at
  step 4. In a copy of the unit with the same fault, ``unit-pra_dma`` stops
  on ``aw_single_beat_a`` of ``pra_dma``, and with that assertion relaxed
  on ``w_strb_in_lanes_a``.

The ``pra_rob`` order harness with its invariants was run against a read
issued when the output buffer and the read under way already fill its three
entries, and against the write stage without its forwarding register. In
both the induction step fails, and the base case at depth 2 does not reach
the fault.

Each checker was run once against a one-line fault in a copy of its unit,
with the unit test that binds it. Every fault fired the checker assertion
named below. In ``pra_whiten`` the testbench models the grant order of both
arbiters and stops at the first wrong grant, before a waiting requester can
be passed over a fourth time, so the arbiter fault was run in ``pra_group``.

=========================  ===============================================================  ==============  =========================
Checker                    Fault                                                            Test            Assertion
=========================  ===============================================================  ==============  =========================
``pra_jobq_sva``           a push keeps the old payload of its entry                        ``pra_csr``     ``entry_payload_a``
``pra_whiten_rr_arb_sva``  the search pointer held after every grant                        ``pra_group``   ``passed_bound_a``
``pra_ctx_store_sva``      a load sets the count one above ``load_count_i``                 ``pra_whiten``  ``count_is_reference_a``
``pra_rob_sva``            the forwarding register never set                                ``pra_rob``     ``read_record_a``
``pra_asort_sva``          S2 loses a child that directly follows another one               ``pra_asort``   ``nothing_lost_a``
``pra_asort_walk_sva``     a second lane picks the sorter of the first                      ``pra_engine``  ``lanes_apart_a``
``pra_dma_read_sva``       the tag FIFO records the slot after the one of the burst         ``pra_dma``     ``beat_routed_a``
``pra_dma_write_sva``      the B response of an LLR write leaves the count of its slot      ``pra_dma``     ``pending_exact_a``
=========================  ===============================================================  ==============  =========================
