Ingress microarchitecture
=========================

``pra_ingress`` takes the 1024-bit AXI4-Stream of channel columns, uplink
samples and downlink symbols, pairs each group with its job from the queue in
``pra_csr`` and hands the beats to the gram, whiten and precode units. It is a
two-beat skid buffer in front of ``pra_framer`` and a router with one output
register per consumer. We keep the framing in its own module because the lookaside DMA
feeds its memory beats through the same framer.

Stream format
-------------

A beat holds 32 lanes, lane i in TDATA bits [32i+31:32i], with the 16-bit I
in the low half and the 16-bit Q in the high half. TUSER[0] is the start
marker and TUSER[4:1] the group sequence number, which is read only on a beat
with the start marker. TLAST marks the last beat of a group.

With B = ceil(N_RX/32) blocks per antenna vector, a group carries:

* the channel columns, layer 0 first, each in B beats (antennas 0 to 31 in
  block 0, antennas 32 to 63 in block 1),
* for an uplink job, ``GROUP_SIZE`` REs of B beats each,
* for a downlink job, ``GROUP_SIZE`` REs of one beat each, with the symbol of
  layer j in lane j for j below ``N_LAYERS``.

So an uplink group has (N_LAYERS + GROUP_SIZE) x B beats, and a downlink group
N_LAYERS x B + GROUP_SIZE beats.

Framing
-------

The framer has three states.

========  ================================================================
state     behaviour
========  ================================================================
IDLE      between groups, waits for a beat with the start marker
GROUP     counts the beats of the current group and forwards them
CLOSE     hands over the close beat of the group that just ended
========  ================================================================

In IDLE a beat with the start marker and number S is compared with the
sequence numbers of every valid job in the queue at once. Queue entries hold
consecutive numbers, so at most one matches.

* When entry i matches, the beat is taken as the first channel beat of the
  group, jobs 0 to i are popped in that cycle (pop count i + 1), and the
  group runs with job i. Each skipped job (entries 0 to i - 1) raises a
  framing error with its own number.
* When no valid entry matches, the beat is taken and discarded, one framing
  error is raised with number S, and the framer discards beats up to the
  next start marker. The queue is left unchanged.
* While the queue is empty, the framer holds the beat until a job has been
  pushed. The skid buffer still takes the start beat and the one after it
  before TREADY falls.

A beat without the start marker in IDLE is taken and discarded. The first
beat of such a run raises one framing error with the number of the last group
that started (0 after reset), and the rest of the run is discarded silently.
A run that follows a start marker without a match belongs to the discarded
group and raises no further error. The end of every group starts a new run,
so an early TLAST followed by the rest of its group gives two framing errors,
one for the cut and one for the stray beats.

In GROUP every beat without the start marker is taken and forwarded. The
group ends when one of these occurs:

* The expected last beat is taken. With TLAST set this is the normal end.
  Without TLAST a framing error is raised, but the group is complete.
* A beat before the expected last one has TLAST set. The beat is forwarded,
  and the group is cut after it with a framing error.
* A beat with the start marker reaches the framer. The framer does not take
  it in that cycle. The
  close beat is handed over instead, with a framing error, and the framer
  returns to IDLE, where the start beat is matched in the next cycle.
* ``abort_i`` is high (used by the DMA on a bus error). This closes the group
  in the same way as an early start marker, but raises no framing error.

After an end by beat count or TLAST the framer goes to CLOSE, where it takes
no beat and the close beat is handed over. Then it returns to IDLE.

Close beat
----------

Every group ends with one close beat to each consumer that got its channel
beats (gram and whiten for uplink, gram and precode for downlink). Its
``job`` is the group's job and ``kind`` is ``BeatClose``. ``re_count`` is the
number of complete REs received, where an RE is complete once its last block
has been taken. When ``re_count`` is 0 (a cut in the channel part or in the
first RE), ``drop`` is 1 and the consumers discard the group without loading
a context. Otherwise ``drop`` is 0, and the consumers keep REs 0 to
``re_count`` - 1 and discard the beats of an incomplete RE. A group that runs
to its count has ``re_count`` = ``GROUP_SIZE``.

Beat routing
------------

The framer emits ``pra_beat_t`` beats with the fields below. Fields that do
not apply to a kind are zero.

============  ============  ====================  =================================
kind          ``col``       ``re``                ``block``
============  ============  ====================  =================================
channel       layer         0                     antenna block
sample        0             RE index              antenna block
symbol        0             RE index              0
close         0             0                     0 (``drop``, ``re_count`` set)
============  ============  ====================  =================================

``drop`` and ``re_count`` are zero except on the close beat, and ``data``
is zero on the close beat.

============  ==================  ==================
kind          uplink job          downlink job
============  ==================  ==================
channel       gram, whiten        gram, precode
sample        whiten
symbol                            precode
close         gram, whiten        gram, precode
============  ==================  ==================

Each consumer has one output register, held in ``pra_beat_route``, which
the lookaside top uses for its two consumers as well. A beat moves from the
framer only in a cycle where every one of its consumers has a free register
or is taking its present beat, so a channel beat is written to both
registers in the same cycle.

Errors
------

=============================  ============================  ==============================
case                           framing error number          effect
=============================  ============================  ==============================
sequence gap (entry i > 0)     each skipped job              pop i + 1, group runs
no queued job matches          received number               queue unchanged, discard
missing TLAST on last beat     group job                     group complete
early TLAST                    group job                     cut, then discard
early start marker             group job                     cut, next group starts
beat without start in IDLE     last group job                discard up to a start marker
reset in mid-group             none                          no close beat
=============================  ============================  ==============================

A reset clears the framer, the router and every consumer together, so a group
cut by reset gets no close beat.

Each framing error is one entry of ``events_o`` with ``framing_error`` set
and ``framing_seq`` holding the number. Several errors in one cycle occur
only for skipped jobs, which take entries 0 to i - 1 in queue order. The
error of a group end is reported in the cycle its close beat leaves the
framer, the others in the cycle the beat is taken. Only the
``framing_error`` and ``framing_seq`` fields of ``events_o`` are used, and an
entry without an error is all zero.

Latency and rate
----------------

TREADY is low until edge E of the interface note (Reset), and the first
beat can be taken at edge E + 1. TREADY is a flop output. It is high
while the spare entry of the skid buffer is empty, so it never depends on
TVALID, TUSER or the queue view in the same cycle. A beat taken in cycle t
reaches the framer in cycle t + 1 and its output register in cycle t + 2.
The framer takes one beat per cycle while the consumers are ready, and the
close beat costs one cycle per group. An early start marker also costs one
cycle. The skid buffer absorbs such a stall in its spare entry and drops
TREADY for one cycle after it, so the port keeps the framer's rate.

Ports
-----

``pra_ingress``:

=================  =========  ================================================
port               direction  use
=================  =========  ================================================
``clk_i``          in         clock
``rst_ni``         in         asynchronous reset, active low
``s_axis_req_i``   in         stream request (``pra_axis_rx_req_t``)
``s_axis_rsp_o``   out        TREADY (``pra_axis_rsp_t``)
``jobq_view_i``    in         job queue from ``pra_csr``, head at index 0
``jobq_pop_o``     out        jobs popped this cycle, 0 to 8
``events_o``       out        8 event structs, framing errors only
``gram_*``         out/in     ``gram_beat_o``, ``gram_valid_o``, ``gram_ready_i``
``whiten_*``       out/in     ``whiten_beat_o``, ``whiten_valid_o``, ``whiten_ready_i``
``precode_*``      out/in     ``precode_beat_o``, ``precode_valid_o``,
                              ``precode_ready_i``
=================  =========  ================================================

``pra_framer`` has the same clock, reset, queue and event ports, an input
beat handshake (``in_valid_i``, ``in_ready_o``, ``in_start_i``, ``in_seq_i``,
``in_last_i``, ``in_data_i``), ``abort_i``, and one output handshake
(``out_valid_o``, ``out_ready_i``, ``out_beat_o``).
