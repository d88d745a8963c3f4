Detection engine, reorder buffer and egress
===========================================

An engine (``pra_engine``) searches the tree of one whitened vector at a time
per depth stage. It contains an input queue of ``Cfg.engine_queue_depth``
vectors, four identical depth stages (``pra_stage``) connected in a ring, one
LLR unit (``pra_llr``) and the engine counters. A stage contains a sequencer
(``pra_stage_ctrl``), one ``pra_fetch`` that reads the previous stage's eight
sorters, one ``pra_extend`` and the eight ``pra_asort`` blocks that hold the
stage's own output banks. The four engines write their LLR records into
``pra_rob``, which returns them in dispatch order to ``pra_egress`` and the
256-bit LLR stream.

Stages are numbered 0 to 3 below (stage 0 is the first). Depths are numbered
from 0, as in the detection algorithm note.

Token
-----

A vector moves between stages as a token (``pra_engine_pkg::pra_token_t``).
The stage that holds the token owns the vector. Its paths lie in one bank of
the previous stage's sorters, except for a root, which has no paths yet.

==============  ==========  =============================================
field           width       meaning
==============  ==========  =============================================
``vec``         pra_vec_t   z, layer count, context slot, ROB tag, RE, seq
``depth``       4           next depth to extend (0 for a root)
``radius``      24          current radius, u8.16
``seg_step``    24          current segment step, u8.16
``radius0``     24          original radius of the group
``k``           7           K of the group
``segments``    5           segment count l
``nearest``     1           nearest-point mode
``bank``        1           bank of the previous stage that holds its paths
``attempts``    5           extra attempts so far (retries and fallbacks)
==============  ==========  =============================================

``radius``, ``seg_step``, ``radius0``, ``k`` and ``segments`` are filled from
the context at depth 0. After that the context is read only for the row of L
and the QAM order of each depth.

Normal operation
----------------

A vector of n layers enters at stage 4 - n when n is at most 4. A vector of 5
to 8 layers enters at stage 8 - n, makes its first pass to stage 3 and then
recirculates once into stage 0, so its last depth is always extended in
stage 3. A stage hands its token to the next stage, and stage 3 hands it
either to stage 0 (depth below n) or to the LLR unit (depth equal to n).

The queue admits its head vector into its entry stage when all of these hold:

* the entry stage can take a token this cycle,
* no token from the previous stage is waiting for that stage, so a
  recirculating or passing vector always goes first,
* fewer than ``Cfg.engine_max_vectors`` (7) vectors are in the stages.

A vector counts as in the stages from its admission until its LLR record is
written. Vectors are admitted in dispatch order, one per cycle at most.

``vec_ready_o`` is high when the queue has room. The queue is a flop FIFO, so
a vector can be admitted in the cycle after it was taken.

Stage sequencer
---------------

A stage holds at most two vectors, one per output bank pair slot (vid 0 and
1). Vids alternate from vector to vector. Each vector runs this sequence:

#. Take the token.
#. Request the context row (slot, depth) on the stage's own requester and
   wait for the grant. The response is taken two cycles after the grant.
   The vector then holds until the set-up ports are free.
#. Send the sorter configuration (vid, nearest, radius, step, segment count)
   to the eight sorters and the stage vector (vid, root, nearest, depth, QAM
   order, z of the depth, row of L, radius) to ``pra_extend``. Both must be
   accepted before the next step.
#. Start the attempt when the overlap rule below allows it. A root sends
   one survivor (metric 0, all symbols 0, last set) to ``pra_extend``. Any
   other vector starts ``pra_fetch`` on its input bank with its K.
#. Wait for the attempt report of ``pra_extend``. An attempt that stored a
   child ends the sequence of attempts.
#. Close the vid on the eight sorters. Once the bank is readable in all
   eight, offer the token to the next stage with ``depth`` + 1 and ``bank``
   = vid. Waiting for the close keeps a later vector of the same vid from
   taking the old open bank for its own first child.

The input bank is released on the previous stage's sorters in the first
cycle in which the vector has a stored child and its fetch has sent its last
survivor. It is never released earlier, because a retry reads it again.

Overlap
-------

The second vid can take a new token as soon as the first vid has its
context. The younger vector then reads its own context and sends its sorter
configuration and stage vector while the older one runs, but it starts its
fetch (or its root) only when the older vector has a stored child and its
last survivor has entered ``pra_extend``. From then on the older vector
cannot retry, so the two attempts never interleave in the fetch or the PC
block. A stored child is seen as the vid's bank being open in any of the
eight sorters. Children of both vectors reach the sorters in survivor
order, and a PS block holds a child while its target bank is still being
read. Tokens leave a stage in the order they entered it.

Only one vector sets up at a time. A retry of the older vector that finds
the younger one in set-up waits for it, which costs a few cycles and at most
the 12-cycle table time of ``pra_extend``. When both wait to start, the older
one goes first.

Retry and fallback
------------------

An attempt whose report shows no stored child is empty.

* After an empty first attempt the stage doubles ``radius`` and ``seg_step``
  (saturating at 2^24 - 1), counts a retry and runs steps 3 to 5 again on the
  same input bank, without a new context read. The doubled values stay with
  the token for the rest of the vector.
* After an empty second attempt the stage counts a fallback, sets
  ``nearest`` and runs steps 3 to 5 once more, with the sorter configuration
  radius set to ``radius0`` and the fetch in best-only mode, so that the one
  survivor extended is the best one fetched.
* Whenever a vector in nearest-point mode stores its child, at any depth
  including the last, the sorter reports the child's radius (metric +
  ``radius0``, saturating) and step, and the stage writes both into the
  token. The LLR unit therefore sees the raised radius.

A vector that arrives with ``nearest`` set makes one attempt, fetching its
single path in normal mode. In both nearest-point cases the token leaves only
after the sorter has reported the new radius. A root that fails twice falls
back on itself (metric 0). Each retry and each fallback adds one to
``attempts``.

Deadlock
--------

The four inter-stage bank pairs form a loop of 8 slots. A vector waiting in a
bank needs the next stage's output bank to move on, so the loop can only
deadlock when all 8 slots hold waiting vectors. The admission limit keeps at
most 7 vectors in the stages, so at least one slot is free and some vector can
always advance. The LLR unit never waits on the ROB, and the output stream
does not reach the engine, so backpressure on the output cannot close the
loop. A stream of eight-layer vectors at full rate fills the loop to the
limit.

Bank-pair occupancy
-------------------

A bank of stage s is claimed by the first child write of a vector and freed
when stage s + 1 (or the LLR unit) has taken its last survivor from it and
stored a child of its own. For four 64-QAM layers at K = 32 and r = 16 N0 the
span adds up from the sort and extend notes as follows.

==================================================  ============
item                                                cycles
==================================================  ============
write span, first to last child                     about 33
placement and close until readable                  4
token hand-over to the next stage                   2
context read, grant to response                     3 to 22
attempt set-up and fetch start to first survivor    5
first survivor to first child in ``pra_extend``     34
release after the first child                       1
==================================================  ============

That is about 82 cycles when the context port grants at once, against the
budget of 90 for two banks in 45 cycles per vector. The next stage's fetch
of 32 survivors ends before its first child, so K does not add here. A
context grant delayed by more than 5 cycles puts the pair over the budget.

The sum leaves out the time a stage waits for its own previous vector. The
throughput run (``make throughput``, 4,096 vectors, seed 11) measures 49.44
cycles per vector per engine, with the banks of stages 0 to 3 claimed for
69.7, 74.4, 81.3 and 56.1 cycles per vector, all within the budget. The rate
is therefore set by the time a vector holds its vid, which is about 100
cycles in the busiest stage:

* the fetch of up to K survivors, about 38 cycles at K = 32,
* last survivor to the attempt report, about 49 cycles (19 in the PC block,
  the rest in the PS blocks' backlog and tail),
* report, close, token hand-over, context read and attempt start, about 11
  cycles.

These spans come from a directed engine run on the PC block of 22 stages,
less its three stages, and were not measured again. Two vids share the span,
so a stage gives about 49 cycles per vector, which misses the 45-cycle
target. The redesign described at the end of this note lets a stage hold
more vectors than it has output banks, so that the banks set the rate.

Latency bound
-------------

The bound runs from dispatch (the ROB allocation) to the ROB write. The LLR
unit never waits on the ROB, so no output stall cycle falls inside it. There
are two bounds. The harness checks the tight one, B(v), for every vector of
every top-level run. The ROB checks a coarse one as a hang detector.

For a vector v with K survivors, l segments and n layers, let a_t be its
attempts at depth t (one plus its retries and fallbacks there), f_t the
survivors sent to ``pra_extend`` over those attempts, e_t the points they
examined, failing points included, and R_t the rings of the QAM order of
depth t (1, 3, 9 or 32). Then

* D_t = a_t * (K + l + 128) + 2 * e_t + (f_t + a_t) * (R_t + 2) is depth t,
* T(v) = D_0 + ... + D_{n-1} + K + 64 is the vector's own time,
* B(v) = T(v) + the sum of T(u) over every u in C(v).

An attempt fetches at most K paths from l segments, and a fallback reads
them all in best-only mode. A PSK unit never takes more than two cycles per
examined point and one select cycle per ring, and a survivor adds its end
markers, so 2 e + R + 2 bounds one survivor in its PS block. We sum this
over every survivor of the depth instead of taking the busiest PS block,
because the model gives the counts per depth. The 128 cycles cover the
context read behind all 20 requesters, the extend set-up and pipeline, the
fetch start, placement, close and token hand-over. K + 64 is the LLR unit's
walk at one leaf a cycle, its context read and its pipeline.

C(v) holds the other vectors of v's engine that can hold v up:

* every vector whose slot was reserved before v's and was not yet written
  when v's slot was reserved (at most 10, up to 3 in the queue and 7 in the
  stages),
* every vector whose slot was reserved after v's and was written before v's
  record,
* every vector whose slot was reserved after v's and before v's record was
  written, when v has more than four layers, when v made an extra attempt,
  or when any vector of more than four layers was reserved in that window.

In every cycle in which v does not work it waits, and the chain of waits
ends at a vector that works and is ahead of v in the order of a stage, of
the queue or of the LLR unit. A younger vector of up to four layers that
gets ahead of v, by entering at a later stage, stays ahead of it in every
later stage and in the LLR unit, so it is written before v. A younger vector
of 5 to 7 layers also enters ahead of older vectors still upstream, at stage
8 - n, but it then recirculates and can be written after v while it holds a
stage that v needs. For example, v with four QPSK layers, K = 1 and l = 1 is
followed on its engine by six vectors of five 256-QAM layers at K = 64. They
enter at stage 3, the first of them hold stage 0 for hundreds of cycles, and
the next take stage 3 ahead of v, so v leaves stage 3 only after them
although all six are written after it. That is why the third rule charges
every later vector when one of more than four layers is reserved in v's
window. With a retry or fallback of v the vector set up behind it can run
ahead, and it is charged by the same rule. Each cycle of v's latency is thus
charged to one working cycle of v or of a vector of C(v). The argument is
not a proof, and the check in every run is what backs it.

The harness forms T(v) from the model's per-depth counts (fetched, examined,
retries and fallbacks) and takes the reservations and writes from the
engines' vector handshakes and record outputs, which are the ROB's
``rob_alloc_i`` and ``wr_valid_i``. A latency above B(v) fails the run, and
so does a write or a reservation that it cannot match to a vector of the
stream. For four 64-QAM layers at K = 32 and l = 16, T is about 1,800
cycles.

The coarse bound of the ROB uses worst-case counts. For a vector with K
survivors, l segments, n layers and a extra attempts

* S(K, l) = 576 * ceil(K / 8) + K + l + 128 is one attempt at one depth,
* L(K) = K + 64 is the LLR unit,
* T(K, l, n, a) = (n + a) * S(K, l) + L(K) is the vector's own time,
* W = (``Cfg.rob_depth`` + 16) * T(``Cfg.max_k``, ``Cfg.max_segments``,
  ``Cfg.max_layers``, 2 * ``Cfg.max_layers``) covers waiting behind other
  vectors,
* the coarse bound is T(K, l, n, a) + W.

S takes 576 cycles per survivor in a PS block, because a survivor examines at
most every point of its constellation (256) at one point every two cycles in
one PSK unit, plus its end markers. W charges every vector that can share
the engine with this one with a full eight-depth vector at the largest K and
l and two extra attempts per depth, which is the most a depth can take (one
retry and one fallback). With the full build W is 3,702,784 cycles.

The ROB measures each latency with a free-running 32-bit cycle counter taken
at the allocation and at the write. For a write in cycle t the comparison
with the coarse bound is made in cycle t + 2, and a violation pulses
``late_o`` in cycle t + 3 and fires an assertion.

Reorder buffer
--------------

``pra_rob`` has one bank of ``Cfg.rob_depth`` (16) records per engine in a
``pra_ram_1r1w``. An engine's vectors leave in the order of their dispatch,
so each bank is used as a ring, with an allocation pointer and a release
pointer. A slot is reserved at dispatch (``rob_alloc_i[e]``) and the ROB tag
handed to the engine is the slot index. A separate dispatch-order list holds
the engine index of every reserved slot, ``Cfg.num_engines`` x
``Cfg.rob_depth`` entries in flops.

* ``rob_free_o[e]`` is high when bank e has a free slot, and ``rob_tag_o[e]``
  is its allocation pointer. At most one allocation is made per cycle.
* An LLR record of engine e is written into slot ``rec.tag`` of bank e in the
  cycle it arrives and marks the slot full. Four engines can write in the
  same cycle, because every bank has its own write port.
* When the engine at the head of the list has its release slot full and the
  three-entry output buffer has room for it, counting a read still under
  way, the slot is read, freed and popped from the list. The record reaches
  the output buffer one cycle later.

A record written into the head slot in cycle t, with the output buffer empty,
is therefore offered on the output from cycle t + 3. The ROB delivers one
record per cycle at most.

A bank holds every vector its engine can have (4 in the queue, 7 in the
stages and the record being written), so dispatch waits on the ROB only when
records wait for the output, either because the stream is stalled or because
an older vector of another engine holds the head.

``high_water_o`` is the largest number of entries in the dispatch-order list
seen since reset, which is the number of slots reserved and not yet read.
``max_latency_o`` is the largest dispatch-to-write latency seen since reset.

Egress
------

``pra_egress`` takes one record at a time and sends ceil(``n_bits`` / 32)
beats. LLR i of the record is byte i mod 32 of beat i / 32, LLR 0 in the low
byte. ``tkeep`` is all ones on every beat but the last, where it marks bytes
0 to ``n_bits`` - 32 * beat - 1. Bytes outside ``tkeep`` are zero. ``tlast``
is set on the last beat of a record whose ``last`` is set. A beat is held
unchanged until it is taken. A new record is taken in the cycle its
predecessor's last beat is taken, so back-to-back records leave without a gap.

Reset
-----

Reset clears the queue, the stage sequencers, the counters, the ROB pointers,
list and full bits, and the egress state. RAM contents are kept. During reset
and in the first cycle after it ``vec_ready_o``, ``rob_free_o`` and
``rec_ready_o`` are low and ``tvalid`` is low.

Counters and events
-------------------

Every counter is 32 bits, wraps and is cleared by reset.

======================  ============================================
counter                 counts
======================  ============================================
``retries_o``           retries of the engine
``fallbacks_o``         fallbacks of the engine
``dropped_o``           paths dropped by the engine's sorters
``survivors_o[s]``      survivors sent to ``pra_extend`` of stage s
``examined_o[s]``       points examined in stage s
``occupancy_o[s]``      cycles times banks claimed in stage s
``vectors_o``           LLR records written
======================  ============================================

``event_o`` (``pra_event_t``) carries ``vector_done`` with each record,
``retry`` and ``fallback`` once per occurrence and ``paths_dropped`` as the
drops of the cycle. Occurrences that meet in one cycle are queued and given
out one per cycle, and ``paths_dropped`` gives at most 15 per cycle and keeps
the rest for later cycles. The other event fields are zero.

Ports
-----

``pra_engine`` takes ``Cfg`` and the payload types as parameters with their
``pra_pkg`` defaults. R = 5 is the requester count, 0 to 3 for the stages and
4 for the LLR unit.

==========================  ===  ===========================================
port                        dir  meaning
==========================  ===  ===========================================
``clk_i``, ``rst_ni``       in   clock, asynchronous active-low reset
``vec_valid_i``             in   vector from dispatch
``vec_i``                   in   ``pra_vec_t``
``vec_ready_o``             out  queue has room
``ctx_req_valid_o[R]``      out  context read request
``ctx_req_o[R]``            out  ``pra_ctx_req_t`` (slot, depth)
``ctx_req_ready_i[R]``      in   request granted
``ctx_rsp_valid_i[R]``      in   response for requester r, 2 cycles after
                                 the grant
``ctx_rsp_i``               in   ``pra_ctx_rsp_t``, shared
``ctx_release_valid_o``     out  one context reference released
``ctx_release_slot_o``      out  its slot
``llr_valid_o``             out  LLR record, valid only
``llr_rec_o``               out  ``pra_llr_rec_t``
``llr_info_o``              out  ``pra_rob_info_t`` (k, segments, n_layers,
                                 attempts) of the record
``event_o``                 out  ``pra_event_t``
``retries_o``               out  counter
``fallbacks_o``             out  counter
``dropped_o``               out  counter
``vectors_o``               out  counter
``survivors_o[4]``          out  counter per stage
``examined_o[4]``           out  counter per stage
``occupancy_o[4]``          out  counter per stage
``in_stages_o``             out  vectors in the stages (0 to 7)
==========================  ===  ===========================================

``pra_stage`` connects its token ports to its neighbours. Its fetch reads
port 0 of the previous stage's sorters, and its own sorters' two read ports
are brought out for the next stage's fetch (port 0) and the LLR unit (port 1,
used in stage 3 only). N is ``Cfg.ps_blocks`` and the sorter signals follow
the sort note.

==========================  ===  ===========================================
port                        dir  meaning
==========================  ===  ===========================================
``tok_valid_i``             in   token offered to the stage
``tok_i``                   in   ``pra_token_t``
``tok_ready_o``             out  token taken
``tok_valid_o``             out  token for the next stage or the LLR unit
``tok_o``                   out  ``pra_token_t``
``tok_ready_i``             in   next stage takes it
``ctx_req_valid_o``         out  context read request
``ctx_req_o``               out  ``pra_ctx_req_t``
``ctx_req_ready_i``         in   granted
``ctx_rsp_valid_i``         in   response for this stage
``ctx_rsp_i``               in   ``pra_ctx_rsp_t``
``prev_readable_i[N][2]``   in   previous stage's banks readable
``prev_seg_count_i``        in   their segment counts, [N][2][16]
``prev_rd_req_o[N]``        out  read request per previous sorter
``prev_rd_bank_o``          out  bank read
``prev_rd_seg_o``           out  segment read
``prev_rd_index_o``         out  entry read
``prev_rd_data_i[N]``       in   read data
``prev_release_valid_o``    out  input bank released
``prev_release_bank_o``     out  bank released
``readable_o[N][2]``        out  own banks readable
``seg_count_o``             out  own segment counts, [N][2][16]
``rd_req_i[2][N]``          in   read request per port and sorter
``rd_bank_i[2]``            in   bank read per port
``rd_seg_i[2]``             in   segment per port
``rd_index_i[2]``           in   entry per port
``rd_data_o[2][N]``         out  read data per port and sorter
``release_valid_i[2]``      in   release per port
``release_bank_i[2]``       in   bank released per port
``retry_o``                 out  one-cycle pulse
``fallback_o``              out  one-cycle pulse
``dropped_o``               out  paths dropped this cycle (0 to N)
``survivor_o``              out  a survivor entered ``pra_extend``
``examined_valid_o``        out  attempt report of ``pra_extend``
``examined_o``              out  points examined in that attempt
``claimed_o``               out  own banks claimed (0 to 2)
==========================  ===  ===========================================

``pra_rob`` takes ``Cfg``, ``rec_t`` (``pra_llr_rec_t``) and ``info_t``
(``pra_rob_info_t``). E is ``Cfg.num_engines``.

==========================  ===  ===========================================
port                        dir  meaning
==========================  ===  ===========================================
``clk_i``, ``rst_ni``       in   clock, asynchronous active-low reset
``rob_free_o[E]``           out  bank e has a free slot
``rob_tag_o[E]``            out  that slot
``rob_alloc_i[E]``          in   slot reserved (at most one per cycle)
``wr_valid_i[E]``           in   LLR record of engine e, never waits
``wr_rec_i[E]``             in   the record, slot = ``tag``
``wr_info_i[E]``            in   its bound parameters
``out_valid_o``             out  record in dispatch order
``out_rec_o``               out  the record
``out_ready_i``             in   egress takes it
``high_water_o``            out  largest reserved count since reset
``max_latency_o``           out  largest latency since reset, cycles
``late_o``                  out  a vector broke its latency bound
==========================  ===  ===========================================

``pra_egress`` takes ``rec_t``, ``axis_req_t`` (``pra_axis_llr_req_t``) and
``axis_rsp_t`` (``pra_axis_rsp_t``).

==========================  ===  ===========================================
port                        dir  meaning
==========================  ===  ===========================================
``clk_i``, ``rst_ni``       in   clock, asynchronous active-low reset
``rec_valid_i``             in   record from the ROB
``rec_i``                   in   ``pra_llr_rec_t``
``rec_ready_o``             out  record taken
``axis_req_o``              out  TVALID, TDATA, TKEEP, TLAST
``axis_rsp_i``              in   TREADY
==========================  ===  ===========================================

Assertions
----------

* Every reserved slot leaves the ROB once, in dispatch order, and its write
  meets the coarse latency bound.
* An LLR write hits a reserved slot that is not yet full.
* An engine holds at most ``Cfg.engine_max_vectors`` vectors in its stages.
* Payloads are stable while valid is high and ready is low, on the token
  ports, the ROB output and the stream.
* A nearest-point attempt stores exactly one child.
* Every sorter is ready whenever its stage offers it a configuration. A
  set-up of a vid starts at least one cycle after the last beat of that vid
  has left the sorter pipeline, and no close is pending for a vid in set-up.

Not built yet
-------------

The engine redesign below is specified and reviewed but not in the RTL. Of
its parts only the shorter PC block (19 stages, see the extend note) is
built. It aims at the 45-cycle target by letting a stage hold more vectors
than it has output banks, so that the banks set the rate.

* Each stage has ``Cfg.stage_contexts`` (4) vector contexts, taken in turn,
  and tokens leave a stage in the order they entered it. Output banks are
  given out in the same order, and each sorter bank keeps one owner context
  and one next owner. A child is written only into a bank its context owns
  and waits in S1 otherwise.
* A first attempt starts only when the previous attempt of the stage has
  sent its last survivor, no started vector of the stage still waits for its
  own bank, the vector two places earlier (which writes the same bank) has
  left or passed a point, and no retry or fallback of an older vector waits.
  A retry or fallback goes ahead of every first attempt, so at most one
  younger attempt lies between two attempts of a vector.
* The input bank is released on the first passing point of the attempt
  (``pass_o`` of ``pra_extend``) once the fetch has sent its last survivor.
* ``pra_ctx_store`` broadcasts every row it loads, and each stage keeps the
  rows it can need in its own row memory (8 rows of about 390 bits), so
  only the LLR units still use the shared context port.
* The queue admits at most 11 vectors into the stages, and at most 7 while
  the head vector or any vector in the stages has more than four layers. A
  cycle of waits must hold two vectors in every stage, so 7 keeps the loop
  free of deadlock, and 11 comes from the ROB bank of 16.
* The fallback survivor is the best path of the first two attempts, copied
  into the context, and nearest-point mode travels in the attempt word.
* The harness bound B(v) above covers it as well. Its fixed parts only get
  shorter, and up to 14 older vectors can then be in C(v).

From the measured survivor and examination counts we estimate stage 2 at 79
bank-cycles per vector and stage 3 at 64, about 39.5 cycles per vector per
engine. These points are still open:

* the deadlock count of eight vectors for a stage full of vectors that all
  wait for their banks,
* the 67-survivor capacity of the PC block and PS queues, which must also
  count the eoa tokens of older attempts and the bubbles of a stalled PC
  pipeline,
* whether four context slots suffice with up to 60 vectors in flight,
* the area of the row memories (about 50 kbit of flops over four engines)
  and of the four PC table sets,
* the per-stage occupancy, which only the built design can measure.
