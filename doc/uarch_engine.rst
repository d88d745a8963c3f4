Detection engine, reorder buffer and egress
===========================================

An engine (``pra_engine``) searches the trees of its vectors in four depth
stages (``pra_stage``) connected in a ring. It contains an input queue of
``Cfg.engine_queue_depth`` vectors, the four stages, one LLR unit
(``pra_llr``) and the engine counters. A stage contains a sequencer
(``pra_stage_ctrl``) with ``Cfg.stage_contexts`` (4) vector contexts, a row
memory holding the context rows that the stage can need, one ``pra_fetch``
that reads the previous stage's eight sorters, one ``pra_extend`` and the
eight ``pra_asort`` blocks that hold the stage's two output banks. The four
engines write their LLR records into ``pra_rob``, which returns them in
dispatch order to ``pra_egress`` and the 256-bit LLR stream.

A stage can hold up to four vectors but has only two output banks, so the
rate of a stage is set by how long a vector keeps an output bank, not by how
long it keeps a context. A vector's children are written into a bank only
once the vector owns it, and they wait in the PS blocks until then.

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
``context``     2           context of the previous stage that owns that bank
``attempts``    5           extra attempts so far (retries and fallbacks)
==============  ==========  =============================================

``radius``, ``seg_step``, ``radius0``, ``k`` and ``segments`` are filled at
depth 0 from the group scalars in the stage's row memory. After that only
the row of L and the QAM order of each depth are read.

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
* fewer than ``Cfg.engine_max_vectors`` (11) vectors are in the stages,
* fewer than ``Cfg.engine_loop_vectors`` (7) vectors are in the stages when
  the head vector or any vector in the stages has more than four layers.

A vector counts as in the stages from its admission until its LLR record is
written, and it counts as having more than four layers for that whole time.
Vectors are admitted in dispatch order, one per cycle at most.

``vec_ready_o`` is high when the queue has room. The queue is a flop FIFO, so
a vector can be admitted in the cycle after it was taken.

Stage sequencer
---------------

The sequencer keeps four contexts, used in turn, and a stage order number
for every vector it takes. Output banks are given out in the same order, so
the vector with stage order m writes bank m mod 2. Each vector runs this
sequence:

#. Take the token into the next context in turn, when that context is free.
#. Read the row (slot, depth) from the stage's row memory, in the cycle the
   token is taken. The data is registered at the end of the next cycle.
#. Send the row part of the stage vector (context, root, depth, QAM order,
   z of the depth, row of L) to ``pra_extend``, which forms the context's
   tables. Only one context sends at a time, in stage order.
#. Start the first attempt when the start rule below allows it. In the start
   cycle the stage sends the attempt word (context, radius, nearest) to
   ``pra_extend``, the sorter configuration (context, bank, nearest, radius,
   step, segment count) to the eight sorters and the fetch start (input bank,
   its owner context, context, K, mode) to ``pra_fetch``. A root sends its
   one survivor (metric 0, all symbols 0, last set) instead of the fetch
   start.
#. Wait for the attempt report of ``pra_extend``. An attempt that passed any
   point ends the sequence of attempts.
#. Close the context on the eight sorters. Once its bank is readable in all
   eight, and every older vector of the stage has left, offer the token to the
   next stage with ``depth`` + 1, ``bank`` and ``context``. The context is
   then free.

Steps 2 and 3 do not wait for the fetch, so for a vector that arrives while
the stage is idle the row and the tables are in place before the first
survivor reaches the PC block. ``pra_extend`` takes a survivor when the row
part of its context is written, and the ring tables are ready before the
survivor needs them (see the extend note).

The input bank is released on the previous stage's sorters in the first
cycle in which the vector's current attempt has passed a point and its fetch
has sent its last survivor. ``pra_extend`` reports a pass per context in the
cycle after the compare, so the release does not wait for the child to reach
the sorter. It is never released earlier, because a retry reads it again.

Start rule
----------

The fetch and the PC block serve one attempt at a time, and attempts of
different vectors follow each other without waiting for the older one to
store a child. The first attempt of a vector with output bank b may start
when all of these hold:

* the previous attempt of the stage has sent its last survivor,
* no vector of the stage with a started attempt is still waiting for its own
  output bank (the earlier owner of that bank has not been released),
* the vector two places earlier in stage order, which also writes bank b, has
  left the stage or has passed a point in an attempt whose last survivor has
  been sent,
* no retry or fallback of an older vector is waiting to start.

The second rule keeps at most one attempt in the PS blocks whose children can
wait for a bank, and no first attempt enters behind it. Only a retry or
fallback of an older vector can follow it, and that vector already owns its
bank, because it was not waiting when the younger one started. Every older
attempt drains, so the waiting attempt has all of the PS queues, slots and
the PC pipeline to itself. They hold at least 67 survivors (19 in the PC block and
the dealer, six per PS block), which is more than K, so its fetch always
ends and its input bank is released even while its children wait. The third
rule keeps every attempt of a bank's earlier owner ahead of the children of
its next owner in every PS block.

Tokens leave a stage in the order they entered it. A younger vector whose
report comes first waits for the older one and keeps its closed bank
meanwhile.

Output banks
------------

A sorter bank is owned by one vector at a time. Each bank of a sorter keeps
its owner context and one next owner, in stage order. The sorter
configuration of a vector's first attempt makes the vector the owner of its
bank when the bank has no owner, and its next owner otherwise. The start
rule never sends a third one.

* A child carries its context, and the sorter finds its bank in the
  context's configuration. It is written when its context owns the bank and
  the bank is not closed, and it waits in S1 otherwise.
* The bank's thresholds are loaded from the owner's configuration when the
  ownership begins, and again when the owner sends a new configuration for a
  retry or a fallback. A child waits one cycle in S1 after each load.
* A close request is kept per context until that context owns its bank and
  no beat of it is in S1 to S3. The bank is then readable, also when the
  vector wrote nothing into this sorter.
* The release of a readable bank clears its counts and hands the bank to the
  next owner in the same cycle, so a waiting child is written two cycles
  later.
* A nearest-point child forms its radius and step into its context's
  configuration as soon as it reaches S1, also while it waits for the bank,
  and ``nearest_context_o`` names the context in the report.
* ``bank_owner_o[2]`` gives the owner context of each bank. The next stage's
  fetch, and the LLR unit, read a bank only when it is readable and its owner
  is the ``context`` of their token, in all eight sorters. A bank that is
  still readable for the vector before it is not read by mistake.

The sorters keep the configuration (radius, step, segment count, nearest)
of every context, 54 bits each, and the 16 thresholds of each bank as
before. The occupancy counter counts a bank as claimed from its owner's
first child write until its release.

Context rows
------------

Every stage has its own row memory, so no stage waits on the shared context
port. ``pra_ctx_store`` sends every row it loads (slot, depth, layer count,
row of L and QAM order) to all engines on ``row_valid_o`` and ``row_o``,
registered twice on the way. A row of depth d of an n-layer group goes to the
stage s = (d - n) mod 4, which is the stage that extends depth d of that
group. Stage s keeps it at address (slot, d div 4), so a row memory has
``Cfg.ctx_slots`` x 2 rows (8 rows of about 390 bits) in a
``pra_ram_1r1w``. The group scalars of a slot (radius0, step,
K, segment count), which come with the last row, go to every stage, because
any stage can be an entry stage.

Only the LLR unit still reads ``pra_ctx_store``, for the job, perm, bias,
scale and fill mode of depth 0, so the shared port has four requesters
instead of twenty. Its front register hides that read.

A slot is reloaded only when its reference count is zero, so no vector in an
engine uses the slot while its rows are written. The first vector of a group
reaches an engine many cycles after the last row is loaded, because its
z is whitened after the load, so the two broadcast registers are never
overtaken. A flag per row, cleared by the load of depth 0 of its slot and
set by its own write, lets an assertion check every read.

Retry and fallback
------------------

An attempt whose report shows no child is empty.

* After an empty first attempt the stage doubles ``radius`` and ``seg_step``
  (saturating at 2^24 - 1), counts a retry and starts again on the same input
  bank with the new attempt word and sorter configuration. The doubled values
  stay with the token for the rest of the vector.
* After an empty second attempt the stage counts a fallback, sets
  ``nearest`` in the token and in the attempt word, and sends the best path
  of its first two attempts to ``pra_extend`` as the one survivor, with the
  sorter configuration radius set to ``radius0``. ``pra_extend`` takes the
  mode from the attempt word, so the fallback always stores exactly one
  child and a third attempt never occurs.
* Whenever a vector in nearest-point mode stores its child, at any depth
  including the last, the sorter reports the child's radius (metric +
  ``radius0``, saturating) and step, and the stage writes both into the
  token. The LLR unit therefore sees the raised radius.

A retry or fallback starts as soon as the fetch has sent the last survivor
of the attempt under way, ahead of any first attempt. That attempt can belong
to the next younger vector, which may have started after the older one's
last survivor. It can never be the vector after that, because the start rule
keeps it waiting until the older vector has passed a point. So at most one
younger attempt lies between two attempts of a vector in the PS blocks, and
its children go to the other bank. Retries and fallbacks of different
vectors start in stage order.

The fetch's best path is overwritten by every normal attempt, so the
sequencer copies it into the context when the context's normal attempt sends
its last survivor. The fallback survivor comes from that copy and needs no
fetch. A vector that arrives with ``nearest`` set makes one attempt, with
``nearest`` in its attempt word, and fetches its single path in normal mode. In both nearest-point cases the token leaves
only after the sorter has reported the new radius. A root that fails twice
falls back on itself (metric 0). Each retry and each fallback adds one to
``attempts``.

Deadlock
--------

A stage can stop a vector for one of these reasons:

* the next stage has no free context,
* its children wait for its output bank, whose earlier owner waits to be
  released by the next stage,
* the start rule holds its attempt behind an older vector of the same stage,
* the survivors of its retry or fallback wait in the PS blocks behind the
  one younger attempt whose children wait for their bank,
* its token waits for an older token of the same stage.

A wait inside a stage is on an older vector or on the one waiting attempt,
whose own wait is on the next stage. Every other wait is on the next stage.
Vectors of up to four layers never go from stage 3 back to stage 0, so for
them every chain of waits ends at the LLR unit, which never waits on the ROB,
and no deadlock is possible at any admission limit.

A cycle of waits must therefore pass from stage 3 into stage 0, through a
recirculating vector, and it must hold every stage. Take a stage k on the
cycle. It holds a vector x that either waits for its output bank or has its
token waiting for a context of stage k + 1.

* In the first case the earlier owner of x's bank is a second vector, in
  stage k + 1 or with its token still in stage k. It is not the vector of
  stage k + 1 that waits for its own bank there, because that vector has
  passed a point and, having the PS blocks to itself, has sent its last
  survivor, so it has already released x's bank.
* In the second case stage k + 1 is full, with four vectors.

Either way the cycle holds at least two vectors per stage, none of them
counted twice, so a deadlock needs at least eight vectors in the stages. The
loop limit of seven applies whenever a vector of more than four layers is in
the stages or is about to be admitted. The output stream does not reach the
engine, so backpressure on the output cannot close the loop.

The limit of 11 for shorter vectors comes from the ROB. A bank of
``Cfg.rob_depth`` (16) slots holds the 4 queued vectors, the 11 in the
stages and the record being written.

Cycle budget
------------

The throughput case has four 64-QAM layers, K = 32, l = 16 and alpha = 0.25
at 20 dB. Per vector, the stages fetch 1.00, 4.59, 10.54 and 18.48
survivors and examine 14.9, 45.4, 89.4 and 144.6 points (``make
throughput``). A stage turns a vector only as fast as the slowest of its
fetch, its PS blocks and its two output banks. The bank is the binding one,
so we budget the time a vector keeps a bank, from its owner's first child
write to its release by the next stage.

========================================================  ==========
item                                                      cycles
========================================================  ==========
write span, first to last child (W)                       stage dependent
last child to readable (eoa, report, close, placement)    7
token to the next stage and taken                         1
fetch start in the next stage                             1 + wait
fetch start to first survivor                             5
first survivor to the pass of its first child             30
pass and last survivor to the release at the sorters      2
ownership hand-over to the next owner                     2
========================================================  ==========

That is W + 48 cycles plus the wait for the next stage's fetch. The PC block
is 19 cycles (the extend note), so the first survivor reaches its first
compare 29 cycles after it was taken, and the pass is registered one cycle
later.

We estimate W as the survivors of the stage plus the work of its busiest PS
block on its last survivors. The wait for the fetch of the next stage is its
busy share times half its busy time per vector.

=====  ===========  ==========  ===========  ================  ============
stage  survivors    W           fetch busy   wait for the      bank-cycles
       fetched                  per vector   next fetch        per vector
=====  ===========  ==========  ===========  ================  ============
0      1.0          8           2 (root)     2                 58
1      4.6          15          11           3                 66
2      10.5         23          17           8                 79
3      18.5         33          25           see below         64
=====  ===========  ==========  ===========  ================  ============

Stage 3's banks are read by the LLR unit, which releases in the cycle after
its last read data. Its walk takes one cycle per row of at most two paths of
one segment, so a segment of c paths costs ceil(c / 2) rows and the walk is
longer than K / 2. With 18.5 leaves over 16 segments it takes at most (18.5
+ 16) / 2, about 18 rows. The line is W + 7 + 1 + 3 + 18 + 2 cycles, with
the read latency in the 3. It is an estimate until the harness's stage 3
occupancy replaces it. The worst stage is stage 2 at 79 bank-cycles, which
is 39.5 cycles per vector for two banks, a margin of 5.5 cycles (12 percent)
on 45. The fetch of stage 3 is busy 25 cycles per vector and its PS blocks
about 24 (2.3 survivors per block at 7.8 points), so neither is close. The
table formation of ``pra_extend`` (9 cycles per vector) is not either.

These figures are derived from the documented latencies and the measured
survivor and examination counts, and they have not been simulated. For
comparison, the current design measures 84.2 bank-cycles in stage 2, which
includes a context read of 3 to 22 cycles, the set-up handshakes and the
wait for the stage's own previous vector, all of which are gone.

A vector needs about 350 cycles from admission to its record (about 60, 65,
75 and 85 cycles in stages 0 to 3, 30 in the LLR unit and some waiting for
banks). At 39.5 cycles per vector an engine must hold about 9 vectors, so
the limit of 11 leaves a margin. Each stage holds about two of them, well
within its four contexts.

Latency bound
-------------

The bound runs from dispatch (the ROB allocation) to the ROB write. The LLR
unit never waits on the ROB, so no output stall cycle falls inside it.

For one attempt j of a vector at depth t, with QAM order q_t (P points and
R rings, P = 4, 16, 64 or 256 and R = 1, 3, 9 or 32), let f_j be the
survivors fetched (1 for a root and a fallback) and, for PS block p, let
E(j, p) be the sum of 2 e + R + 2 over the survivors dealt to block p, where
e is the points examined for that survivor. A root is charged 2 P + R + 2 in
one block. Then

* A(j) = f_j + max over p of E(j, p) + 64 is the attempt,
* T(v) = sum of A(j) over every attempt of v at every depth, plus K + n + 48
  for the LLR unit, is the vector's own time,
* B(v) = T(v) + sum of T(u) over every u in C(v) is the bound.

C(v) holds the other vectors of v's engine that can hold v up:

* every vector whose ROB slot was reserved before v's and was not yet
  written when v's slot was reserved (at most 14, because the engine holds
  at most 15 vectors, 4 queued and 11 in the stages),
* every vector whose slot was reserved after v's and was written before v's
  record,
* every vector whose slot was reserved after v's and before v's record was
  written, when v has more than four layers, when v made an extra attempt,
  or when any vector of more than four layers was reserved in that window.

The 64 cycles of A cover the fetch start, the PC block and PS pipelines,
placement, close, hand-over and ownership hand-over. The 48 cycles of the
LLR unit cover its context read behind the three other engines. A PSK unit
never takes more than two cycles per examined point and one select cycle per
ring.

In every cycle in which v does not work it waits, and the chain of waits of
the deadlock section ends at a vector that works. That vector is ahead of v
in the order of a stage, of the queue or of the LLR unit. A younger vector
of up to four layers that gets ahead of v, by entering at a later stage,
stays ahead of it in every later stage and in the LLR unit, so it is written
before v. A younger vector of 5 to 7 layers also enters at stage 8 - n,
ahead of older vectors still upstream, but it then recirculates and can be
written after v while it holds a stage that v needs. Take v with four QPSK
layers, K = 1 and l = 1, followed on its engine by six vectors of five
256-QAM layers at K = 64. The first four hold stage 0, the next two take
stage 3 contexts ahead of v, and v leaves stage 3 only after them, although
all six are written after v. That is why every later vector is charged
whenever one of more than four layers is reserved in v's window. With a
retry or fallback of v the one younger attempt that can lie ahead of it is
charged as well. Each cycle of v's latency is thus charged to one working
cycle of v or of a vector of C(v), which gives B(v).

The harness computes B(v) for every record of every top-level run from the
model's per-survivor examination counts, fetch counts and attempts, and from
the allocations (``rob_alloc_i``) and writes (``wr_valid_i``) it sees at
``pra_rob``. A latency above B(v) fails the run. In the throughput case all
vectors have four layers and few retry, so C(v) holds at most 14 vectors, T
is about 570 cycles and B about 8,500, against a largest latency of about
620 cycles measured on the current design.

The ROB keeps its own coarse check as a hang detector. For a vector with K
survivors, l segments, n layers and a extra attempts,

* S(K, l) = 576 * ceil(K / 8) + K + l + 128 is one attempt at one depth,
* L(K) = K + 64 is the LLR unit,
* T(K, l, n, a) = (n + a) * S(K, l) + L(K),
* W = (``Cfg.rob_depth`` + 16) * T(``Cfg.max_k``, ``Cfg.max_segments``,
  ``Cfg.max_layers``, 2 * ``Cfg.max_layers``),
* the coarse bound is T(K, l, n, a) + W, 3,702,784 + T cycles in the full
  build.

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

A bank holds every vector its engine can have (4 in the queue, 11 in the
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

Reset clears the queue, the stage sequencers with their contexts, stage
order numbers and start state, the owner, next owner, close request and
threshold state of every sorter bank, the row flags of the row memories,
the counters, the ROB pointers, list and full bits, and the egress state.
RAM contents are kept, the row memories included. During reset and in the
first cycle after it ``vec_ready_o``, ``rob_free_o``, ``rec_ready_o``, every
``tok_ready_o`` and the sorter ready outputs are low and ``tvalid`` is low.

The engine, ``pra_ctx_store`` and the ROB share ``rst_ni``, so a reset in
mid-traffic drops every vector in flight and frees every context slot
together. A load that is under way when reset is asserted is lost, and its
rows are reloaded with the group. A row broadcast still in its two registers
is dropped with them. Because reset clears the row flags, a vector dispatched
after reset can only read rows loaded after reset, and the assertion on the
flags checks this.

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
``pra_pkg`` defaults. The context port serves the LLR unit only.

==========================  ===  ===========================================
port                        dir  meaning
==========================  ===  ===========================================
``clk_i``, ``rst_ni``       in   clock, asynchronous active-low reset
``vec_valid_i``             in   vector from dispatch
``vec_i``                   in   ``pra_vec_t``
``vec_ready_o``             out  queue has room
``ctx_req_valid_o``         out  context read request of the LLR unit
``ctx_req_o``               out  ``pra_ctx_req_t`` (slot, depth 0)
``ctx_req_ready_i``         in   request granted
``ctx_rsp_valid_i``         in   response, 2 cycles after the grant
``ctx_rsp_i``               in   ``pra_ctx_rsp_t``, shared
``row_valid_i``             in   row broadcast from ``pra_ctx_store``
``row_i``                   in   ``pra_ctx_row_t`` (slot, depth, n_layers,
                                 row of L, QAM order, group scalars)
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
``in_stages_o``             out  vectors in the stages (0 to 11)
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
``row_valid_i``             in   row broadcast, after the engine's registers
``row_i``                   in   ``pra_ctx_row_t``
``prev_readable_i[N][2]``   in   previous stage's banks readable
``prev_owner_i[N][2]``      in   their owner contexts
``prev_seg_count_i``        in   their segment counts, [N][2][16]
``prev_rd_req_o[N]``        out  read request per previous sorter
``prev_rd_bank_o``          out  bank read
``prev_rd_seg_o``           out  segment read
``prev_rd_index_o``         out  entry read
``prev_rd_data_i[N]``       in   read data
``prev_release_valid_o``    out  input bank released
``prev_release_bank_o``     out  bank released
``readable_o[N][2]``        out  own banks readable
``owner_o[N][2]``           out  owner context of each own bank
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
``contexts_o``              out  contexts in use (0 to 4)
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

Each rule below is checked by a concurrent assertion in the unit named.

* ``pra_rob``: every reserved slot leaves once, in dispatch order, and its
  write meets the coarse bound. An LLR write hits a reserved slot that is not
  yet full.
* ``pra_engine``: at most ``Cfg.engine_max_vectors`` vectors are in the
  stages, and at most ``Cfg.engine_loop_vectors`` while one of them has more
  than four layers.
* ``pra_stage_ctrl``: contexts are taken in turn and tokens leave in stage
  order. A first attempt starts only when the start rule holds, and at most
  one started vector of the stage waits for its bank. Between two attempts
  of a vector at most one attempt of another vector starts, and it belongs to
  the next younger vector. The input bank is released once per vector, after
  a pass and the last survivor of the same attempt. The fallback survivor is
  the best path copied for its context.
* ``pra_asort``: a bank never has more than an owner and one next owner. A
  child is written only into a bank its context owns. A close takes effect
  only for the owner, and a release only on a readable bank.
* ``pra_fetch`` and ``pra_llr``: a bank is read only while it is readable and
  owned by the context of the token, in all eight sorters.
* ``pra_stage``: a row is read only when its flag shows a write since the
  last load of its slot.
* ``pra_extend``: a pass is reported only for an attempt whose report has
  children, and a nearest-point attempt stores exactly one child.
* Payloads are stable while valid is high and ready is low, on the token
  ports, the ROB output and the stream.

Open points
-----------

These are not settled and must be before the RTL is written.

* The deadlock count of eight vectors should be worked through for the case
  in which a stage is full of vectors that all wait for their banks.
* The 67-survivor capacity counts the PC block as full. ``pra_pc`` stalls
  as a whole, so a bubble stays in it, and the count holds only because the
  fetch sends the survivors of one attempt back to back. The eoa tokens of
  older attempts in the PS queues must be counted too.
* With 11 vectors in the stages and 4 in each queue, up to 60 vectors can be
  in flight, which spans about four groups at group size 16. The four context
  slots may then stall the whitening unit, and the slot count should be
  rechecked with the throughput run.
* The write spans W and the fetch waits of the cycle budget are estimates.
  They must be replaced by the harness's per-stage occupancy once the design
  is built.
* The row memories add about 50 kbit of flops over four engines, and the PC
  tables grow from two to four sets (about 2.4 kbit per stage).
* The sort note still describes banks tied to two vids, and its fetch and
  LLR sections a start without an owner context. They must follow the
  output banks section above when the RTL is written.
* The harness check of the latency bound needs the model to give, per
  vector, the survivors fetched in each attempt and the points examined per
  survivor. The model counts only totals per stage today.
