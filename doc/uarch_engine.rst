Detection engine, reorder buffer and egress
===========================================

An engine (``pra_engine``) searches the trees of its vectors in four depth
stages (``pra_stage``) connected in a ring. It contains an input queue of
``Cfg.engine_queue_depth`` vectors, the four stages, one LLR unit
(``pra_llr``) and the engine counters. A stage contains a sequencer
(``pra_stage_ctrl``) with ``Cfg.stage_contexts`` (4) vector contexts, one
``pra_fetch`` that reads the previous stage's eight sorters, one
``pra_extend`` and the eight ``pra_asort`` blocks that hold the stage's two
output banks. The four engines write their LLR records into ``pra_rob``,
which returns them in dispatch order to ``pra_egress`` and the 256-bit LLR
stream.

A stage can hold four vectors but has only two output banks, so the rate of
a stage is set by how long a vector keeps an output bank, not by how long it
keeps a context. A vector's children are written into a bank only once the
vector owns it, and they wait in the sorter input stage until then.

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
``vec``         pra_vec_t   K, z, layer count, context slot, ROB tag, RE, seq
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
* fewer than ``Cfg.engine_max_vectors`` (11) vectors are in the stages,
* fewer than ``Cfg.engine_loop_vectors`` (7) vectors are in the stages when
  the head vector or any vector in the stages has more than four layers,
* fewer than 3 vectors are in the stages when the loop limit applies and
  the head vector or any vector in the stages has K above 43.

A vector counts as in the stages from its admission until its LLR record is
written, and it keeps its layer count and its K for that whole time. The
whitening unit copies K from the job into every vector, because the context
is read only after admission. Vectors are admitted in dispatch order, one
per cycle at most. The deadlock section below derives the limits of 7 and 3.

``vec_ready_o`` is high when the queue has room. The queue is a flop FIFO
(``pra_fifo``), so a vector can be admitted in the cycle after it was taken.

Stage sequencer
---------------

The sequencer keeps four contexts, taken in turn, so the vectors of a stage
are ordered by age. Output banks are given out in the same order, and
context c always writes bank c mod 2. Each vector runs this sequence:

#. Take the token into the next context in turn, when that context is free
   and no context read of the stage is outstanding.
#. Request the context row (slot, depth) on the stage's own requester and
   wait for the grant. The response is taken two cycles after the grant.
#. Send the stage vector (context, root, nearest, depth, QAM order, z of the
   depth, row of L, radius) to ``pra_extend``, which forms the context's
   tables. Only one context sends at a time, the oldest first, and a
   vector on offer is held until ``pra_extend`` takes it.
#. Start the attempt when the start rule below allows it. In the start cycle
   the stage sends the sorter configuration (context, nearest, radius, step,
   segment count) to the eight sorters and the fetch start (input bank,
   context, K) to ``pra_fetch``. A root sends its one survivor (metric 0,
   all symbols 0, last set) instead of the fetch start. The attempt starts
   once every sorter has taken the configuration.
#. Wait for the attempt report of ``pra_extend``. An attempt with a child
   ends the sequence of attempts.
#. Close the context on the eight sorters. Once its bank is readable in all
   eight and owned by the context, and every older vector of the stage has
   left, offer the token to the next stage with ``depth`` + 1 and ``bank``.
   The context is then free.

Steps 2 and 3 do not wait for older vectors, so a younger vector has its
row and tables in place while the older ones run.

A point of an attempt has passed once a child of it leaves a PS block. The
input bank is released on the previous stage's sorters in the first cycle in
which the current attempt has passed a point and the fetch has sent its last
survivor. It is never released earlier, because a retry reads it again.

Start rule
----------

The fetch and the PC block serve one attempt at a time, and attempts of
different vectors follow each other without waiting for the older one to
store a child. A retry or fallback starts first, the oldest first. A first
attempt starts in stage order, and only when all of these hold:

* the previous attempt of the stage has sent its last survivor,
* no started vector of the stage still waits for its own output bank,
* the vector two places earlier in stage order, which writes the same bank,
  has left the stage or has passed a point in an attempt whose last
  survivor has been sent,
* no retry or fallback of an older vector waits to start.

The second rule keeps at most one attempt in the PS blocks whose children can
wait for a bank, and it is always the youngest there. Every older attempt
drains, because its vector owns its bank, so the waiting attempt has the
survivor slots and the PC pipeline to itself. They hold 43 survivors:

* 3 per PS block in its survivor slots, which stay taken while the merger
  waits. There is no queue in front of the slots, and the dealer fills the
  blocks in turn, so all 24 are used before it stops.
* 19 in the PC block, which stalls as a whole only with a survivor in its
  last stage. Bubbles in front of the attempt leave first, and an attempt's
  survivors follow each other without a gap, because the fetch sends one a
  cycle.

The eoa tokens of older attempts have left the slots by then, because those
attempts drain. With K at most 43 the fetch of the waiting attempt therefore
always ends, and its input bank is released even while its children wait.
With a larger K (up to ``Cfg.max_k``, 64) the fetch can stop with the slots
full, and the input bank then stays taken until the earlier owner of the
output bank is released. The deadlock section covers this case with a lower
admission limit. The third rule keeps every attempt of a bank's earlier
owner ahead of the children of its next owner in every PS block.

Tokens leave a stage in the order they entered it. A younger vector whose
report comes first waits for the older one and keeps its closed bank
meanwhile.

Output banks
------------

A sorter bank is owned by one vector at a time. Each bank keeps its owner
context and one next owner. The sorter configuration of a vector's first
attempt makes the vector the owner of its bank when the bank has no owner,
and its next owner otherwise. A configuration of the owner leaves the
ownership as it is. The start rule never sends a third context.

* A child is written when its context owns the bank and the bank is not
  closed, and it waits in S1 otherwise.
* A close request is kept per context until that context owns its bank and
  no beat of it is in S1 or S2. The bank is then readable, also when the
  vector wrote nothing into this sorter.
* The release of a readable bank clears its counts and hands the bank to
  the next owner in the same cycle. A waiting child of the new owner leaves
  S1 in the next cycle and is written in the cycle after that.
* A nearest-point child writes its radius into its context's configuration
  in its first cycle in S1 and its step in the 19th, also while it waits for
  the bank. The step is formed one bit a cycle, and sorter 0 takes no beat
  of any context meanwhile, so a nearest-point depth holds up the children
  and eoa beats dealt to PS block 0 behind it by up to 19 cycles.
* ``bank_owner_o`` and ``bank_owned_o`` give the owner of each bank. A token
  leaves a stage only once its bank is readable and owned by it, so the next
  stage's fetch and the LLR unit only see a bank that holds their vector.

The sorters keep the configuration of every context, and S1 places a child
with its own context's step, radius and segment count. The occupancy counter counts a bank as claimed from its
owner's first child write until its release.

The sequencer takes the owner of each bank from sorter 0 alone. This holds
because all eight sorters take every configuration, release and close in
the same cycle, which ``owners_agree_a`` in ``pra_stage`` checks.

A sorter takes a configuration only while no beat of its context is in S1
or S2 and no close of it is pending (``cfg_ready_o``), and the sequencer
never offers one earlier. A first attempt uses a context whose earlier
vector left the stage after its close. A retry or fallback is offered its
configuration at least 5 cycles after the sorters took the eoa beat of the
empty attempt (report queue, two report stages, stage vector, start), and
that beat has left S2 3 cycles after it was taken, because only a child
waits in S1. The margin is two cycles, and the attempt word of the redesign,
which would drop the stage vector cycle, still leaves one.
``sort_cfg_ready_a`` checks the rule in every run.

Retry and fallback
------------------

An attempt whose report shows no child is empty.

* After an empty first attempt the stage doubles ``radius`` and ``seg_step``
  (saturating at 2^24 - 1), counts a retry, sends the stage vector again and
  starts on the same input bank with a new sorter configuration. The doubled
  values stay with the token for the rest of the vector.
* After an empty second attempt the stage counts a fallback, sets
  ``nearest`` in the token, sends the stage vector again and sends the best
  path of its first two attempts to ``pra_extend`` as the one survivor, with
  the sorter configuration radius set to ``radius0``. ``pra_extend`` takes
  the mode from that stage vector, so the fallback always stores exactly one
  child and a third attempt never occurs.
* Whenever a vector in nearest-point mode stores its child, at any depth
  including the last, the sorter reports the child's radius (metric +
  ``radius0``, saturating) and step, and the stage writes both into the
  token. The LLR unit therefore sees the raised radius.

A retry or fallback starts as soon as the attempt under way has sent its
last survivor, ahead of any first attempt. That attempt can belong to the
next younger vector, which may have started after the older one's last
survivor. It can never be the vector after that, because the start rule
keeps it waiting until the older vector has passed a point. So at most one
younger attempt lies between two attempts of a vector in the PS blocks, and
its children go to the other bank.

The fetch's best path is overwritten by every normal attempt, so the
sequencer copies it into the context one cycle after the context's normal
attempt has sent its last survivor. The fallback survivor comes from that
copy and needs no fetch. A vector that arrives with ``nearest`` set makes one
attempt, fetching its single path in normal mode. In both nearest-point
cases the token leaves only after the sorter has reported the new radius. A
root that fails twice falls back on itself (metric 0). Each retry and each
fallback adds one to ``attempts``.

Deadlock
--------

A stage can stop a vector for one of these reasons:

* the next stage has no free context,
* its children wait for its output bank, whose earlier owner waits to be
  released by the next stage,
* the start rule holds its attempt behind an older vector of the same stage,
* its survivors wait in the PC block and the survivor slots behind the one
  attempt whose children wait for their bank,
* its token waits for an older token of the same stage.

A stage also takes no token while one of its context reads is outstanding,
but a read ends within the arbiter's round over the 20 requesters whatever
the vectors do, so it cannot be part of a cycle of waits. Vectors of up to
four layers never go from stage 3 back to stage 0, so for them every chain
of waits ends at the LLR unit, which never waits on the ROB, and no deadlock
is possible at any admission limit. A cycle of waits must therefore pass
from stage 3 into stage 0 through a recirculating vector, and it holds a
vector in every stage.

We count the vectors of such a cycle at the point where it enters a stage k.
There it meets a vector y of stage k that either keeps a bank of stage
k - 1, as the earlier owner of the bank that a vector of stage k - 1 waits
for, or cannot take a token because stage k is full.

* A full stage holds four vectors.
* A vector y that keeps its input bank has not yet both passed a point and
  sent its last survivor in its current attempt. With K at most 43 y is not
  the vector of stage k that waits for its own bank, because that vector
  sends all its survivors (the capacity argument of the start rule), passes
  a point once the older attempts ahead of it have drained and releases
  its input bank. An empty attempt is followed by a retry with the same K,
  and a fallback sends one survivor and always stores a child. So y waits
  on the start rule or behind the waiting attempt, and both are waits on a
  second vector of stage k (an older vector, or the waiting one).

Each stage on the cycle then holds at least two vectors, none counted twice,
so while every vector in the stages has K at most 43 a deadlock needs at
least eight vectors there.
The loop limit of 7 applies whenever a vector of more than four layers is in
the stages or is about to be admitted.

With K above 43 the capacity argument fails. The waiting vector of stage k
can stop its fetch after 43 survivors and keep its input bank while it waits
for its own bank, whose earlier owner sits in stage k + 1 in the same state.
One vector per stage is then enough. For example, four vectors of eight
layers and K = 64, one in each stage, each with its children waiting for the
bank that the vector one stage ahead of it still reads, hold each other in a
ring. So while a vector with K above 43 and a vector of more than four layers
are both in the stages, or one of them is about to be admitted, the engine
admits no more than three. A cycle needs a vector in every stage, so three
vectors cannot form one. The limit costs nothing at the K of the throughput
target.

These assertions check the limits that the argument relies on:

* ``loop_limit_a``, ``wide_loop_limit_a`` and ``vector_limit_a`` in
  ``pra_engine`` (7, 3 and 11 vectors),
* ``vector_k_a`` in ``pra_engine``, because the count of wide vectors is
  taken from the vector's K and given back with the K of its context,
* ``one_waiting_vector_a`` and ``first_start_rule_a`` in
  ``pra_stage_ctrl``,
* ``a_slot_no_overwrite`` in ``pra_ps`` and ``a_push_has_room`` in
  ``pra_pc`` for the three survivor slots, whose count (``SurvSlots``) and
  the PC depth (``PcStages``) come from ``pra_extend_pkg`` and set the 43,
* ``a_report_no_overflow`` in ``pra_ps`` for the report queue of four. Each
  context has at most one attempt in flight, and its next attempt starts
  only after its report has left all eight queues.

The output stream does not reach the engine, so backpressure on the output
cannot close the loop.

The limit of 11 for shorter vectors comes from the ROB. A bank of
``Cfg.rob_depth`` (16) slots holds the 4 queued vectors, the 11 in the
stages and the record being written.

Cycle budget and occupancy
--------------------------

A stage turns a vector only as fast as the slowest of its fetch, its PS
blocks and its two output banks. With four contexts the bank is the binding
one, so we budget the time a vector keeps a bank, from its owner's first
child write to its release by the next stage (or the LLR unit). Two banks
turn a vector every 45 cycles when this time stays within 90 cycles.

=====================================================================  ===============
item                                                                   cycles
=====================================================================  ===============
write span, first to last child (W)                                    stage dependent
last child to readable (eoa, report, close, placement)                 7
token to the next stage, once no context read is outstanding there     1 to 23
context read in the next stage, grant to response                      3 to 22
stage vector and tables in ``pra_pc``, behind another set-up            10 to 20
fetch start to first survivor                                          5
first survivor to its first child at the PS output, with its S0 wait   31 to 35
later of pass and last survivor to the release at the sorters          2
ownership hand-over to the next owner                                  1
nearest-point step, nearest-point depth only                           0 to 19
=====================================================================  ===============

At K = 32 the last survivor enters the PC block before the first child
leaves a PS block, but at K = 64 it comes about 30 cycles later and delays
the release. The eoa token of an attempt is dealt only in a cycle in which
all eight blocks have a free slot, and the PC block stalls until then,
which is not in the table. The fixed part thus runs from about 60 to 115
cycles plus the write span, and a nearest-point depth adds up to 19 cycles. The table is an estimate, and the measured
occupancy below is the figure we go by.

The throughput run (``make throughput``, 4,096 vectors, seed 11) measures
the banks of each stage. Each stage has the budget of 90 bank-cycles per
vector, which two banks need for 45 cycles per vector. The estimate column
is the one of the first review, made with the older PC block and without
the context read.

=====  ==========  ==========  ============  ===========  ======================
stage  survivors   examined    budget,       estimate,    measured,
       per vector  per vector  bank-cycles   bank-cycles  bank-cycles per vector
=====  ==========  ==========  ============  ===========  ======================
0      1.00        14.92       90            58           74.13
1      4.59        45.37       90            66           72.83
2      10.54       89.39       90            79           72.83
3      18.48       144.64      90            64           56.40
=====  ==========  ==========  ============  ===========  ======================

Every stage stays within its budget. The worst keeps a bank for 74.13
cycles per vector, so the banks allow about 37 cycles per vector per engine.

The same run gives 39.02 cycles per vector per engine against the target of
45, with 0 LLR mismatches, and the engine input queues are never full. That
is about 156 cycles per group of 16. With four QPSK layers, K = 1 and l = 1,
where the engines have almost no work, the rate is 37.47, or 150 cycles per
group (``build/pra_sim --qam 4,4,4,4 --k 1 --segments 1`` with the other
options of ``make throughput``). The whitening multipliers need 148 cycles
per group, so the group pipeline sets the rate, and the engines add about 6
cycles per group at 64-QAM.

A vector needed at most 518 cycles from dispatch to its record in that run,
and the engines reached their limit of 11 vectors in the stages 2,255 times.
The whitening unit waited for a free context slot in 15,297 cycles of an
earlier run of the same command, which we read from ``stall_cycles_o`` in a
copy of the design that printed it at the end of the run. A slot is held until the last vector of its group
has its record, so at this rate the four slots are often the wait, although
the rate stays within 8 cycles per group of the multiplier time.

Latency bound
-------------

A latency runs to the ROB write, from dispatch (the ROB allocation) or from
admission into the stages. The LLR unit never waits on the ROB, so no output
stall cycle falls inside it. There are three bounds. Both harnesses check B(v) and the stage bound E(v) for
every vector of every top-level run. The ROB checks a coarse one as a hang
detector.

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
  when v's slot was reserved (at most 14, up to 3 in the queue and 11 in
  the stages),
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
window. With a retry or fallback of v the one younger attempt that can lie
ahead of it is charged by the same rule. Each cycle of v's latency is thus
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

Stage bound
~~~~~~~~~~~

B(v) charges each vector of C(v) with its whole time, although the stages
work on several vectors at once. Under full load C(v) holds up to 14
vectors, so B(v) of a four-layer 64-QAM vector reaches about 20,000 cycles
while the latency stays near 500. The stage bound E(v) runs from v's
admission into the stages to its record and charges each vector ahead of v
with single passes instead.

A pass is the time a vector takes for one depth in its stage once nothing
else holds it up. For depth t with attempts i = 1 to a_t

* p_t = the sum over the attempts of K + l + 128 + r_i * w_i,
* w_i = the largest over the PS blocks b of 2 * e_ib + (f_ib + 1) *
  (R_t + 2),
* r_i = ceil(f_i / 24),

where f_i is the number of survivors of attempt i, and f_ib and e_ib are
the survivors dealt to PS block b and the points examined there. The LLR
unit adds a last pass of K + 64. Survivor j of an attempt goes to block j
mod 8, the root to every block and a nearest-point survivor to block 0, so
the model gives f_ib and e_ib. w_i is the walk of the busiest block with
the end markers of its survivors and its eoa beat. The survivor slots take
24 survivors, and up to that many the dealer never waits. Past that it can
wait on a full block while the others idle, and every further 24 survivors
add at most one more busiest walk, hence r_i. The 128 cycles cover the
fixed part of the cycle budget, up to 115 cycles, and K + l covers the
fetch. A nearest-point step adds up to 19 cycles, which the 13 spare cycles,
the walk of its one survivor (at least 8 cycles) and its fetch (at least 2)
cover.

A(v) holds the vectors that can be ahead of v in a stage:

* the vectors in the stages when v is admitted (at most 10),
* every vector admitted after v and written before v,
* every vector admitted after v and before v's record, under the third
  rule of C(v).

When v and every vector of A(v) have at most four layers and v made no extra
attempt, E(v) is the sum of the N + 5 largest passes of v and of A(v), where
N is the number of vectors in A(v). Otherwise E(v) is the sum of all their
passes.

For the first case we follow the chain of waits back from v's record. In a
stage a vector waits only for

* the vector before it in the stage (start rule, fetch, PC block, token
  order),
* the vector two places before it, which owns the bank it writes until the
  next stage releases it, so the wait is on that vector's pass in the next
  stage,
* a free context in the next stage, which is a wait on the vector four
  places before it there.

Vectors of up to four layers that share two stages pass them in the same
order, so the chain only moves forward through A(v) and never comes back
to a vector it has left. A link within a stage moves at least one place ahead, a link into the
next stage at least two places ahead, and a link to the previous pass of the
same vector one stage back. The chain starts in the LLR unit and cannot go
back past stage 0, so it has at most four more links back than links into a
next stage. The places ahead add up to at most N, so the chain covers at
most N + 5 passes, none twice, and lasts at most the sum of the N + 5
largest. A vector of more than four layers, or an extra attempt of v, breaks
the order (the case of ER-01, and the one younger attempt between two
attempts of v), and then every pass is charged once, as in B(v). Like B(v),
this is an argument and not a proof, and the check in every run backs it.

For four 64-QAM layers at K = 32 a pass takes about 200 to 300 cycles, so a
vector with 10 vectors ahead has an E(v) of about 4,000 cycles.

The harness takes the admission from ``in_stages_o``, which counts a vector
from its admission to its record. Admission is in dispatch order, so the
admissions up to a clock edge are ``in_stages_o`` after it plus the records
written before it. A count that falls below the admissions already seen, or
rises above the vectors taken, fails the run.

Reorder buffer
--------------

``pra_rob`` has one bank of ``Cfg.rob_depth`` (16) records per engine in a
``pra_ram_1r1w``. An engine's vectors leave in the order of their dispatch,
so each bank is used as a ring, with an allocation pointer and a release
pointer. A slot is reserved at dispatch (``rob_alloc_i[e]``) and the ROB tag
handed to the engine is the slot index. A separate dispatch-order list holds
the engine index of every reserved slot, ``Cfg.num_engines`` x
``Cfg.rob_depth`` entries in a flop FIFO (``pra_fifo``).

* ``rob_free_o[e]`` is high when bank e has a free slot, and ``rob_tag_o[e]``
  is its allocation pointer. At most one allocation is made per cycle.
* An LLR record of engine e marks slot ``rec.tag`` of bank e full in the
  cycle it arrives. The record is registered and written into the bank in
  the next cycle, so every macro data pin is driven by a flop of
  ``pra_rob``. Four engines can write in the same cycle, because every bank
  has its own write port and its own write register.
* When the engine at the head of the list has its release slot full and the
  three-entry output buffer has room for it, counting a read still under
  way, the slot is read, freed and popped from the list. The record reaches
  the output buffer one cycle later.
* A head slot can be read in the cycle after its record arrived, while the
  bank is still being written and returns the old word. That read takes the
  record from the write register instead. One forwarding register serves
  all banks, because at most one slot is read per cycle.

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

Reset clears the queue, the stage sequencers with their contexts and start
state, the state, counts, owner, next owner and close request of every
sorter bank, the mode, nearest-done flag and segment count of every sorter
context, the counters, the ROB pointers, list, full bits and write-register
valid bits, and the egress state. RAM contents are kept. Until edge E of the
interface note (Reset) ``vec_ready_o``, ``rob_free_o``, ``rec_ready_o``,
every ``tok_ready_o`` and the sorter ready outputs are low and ``tvalid`` is
low.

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
drops of the previous cycle (0 to 32). Retries or fallbacks that meet in one
cycle are queued and given out one per cycle. The other event fields are
zero.

Event backlog
~~~~~~~~~~~~~

Retries and fallbacks each have a counter (``pra_event_queue``) that takes
the pulses of the four stages and gives out one per cycle while it is not
zero. The counters are sized for the largest backlog that can build up,
which we bound as follows.

* A stage raises at most one retry or fallback per cycle, because only one
  of its contexts takes an attempt report in a cycle. So at most 4 events
  arrive in a cycle, and one leaves while any is pending.
* An event comes from an empty attempt, after which the vector makes at
  least one more attempt. That attempt starts after the report and reports
  no earlier than G = 19 cycles after its start (``PcStages``, the depth of
  the PC block), in the same stage or the next. Two events of one vector
  are therefore more than G cycles apart, and the vector stays in the
  stages for more than G cycles after each of its events.
* We charge each event with the G cycles that follow it. These cycles
  belong to the event's vector, they do not overlap for one vector, and at
  most V = ``Cfg.engine_max_vectors`` (11) vectors are in the stages in any
  cycle. Over any n consecutive cycles at most
  A(n) = min(4n, floor(V * (n + G - 1) / G)) events arrive.
* A backlog that started from zero n cycles ago holds at most
  A(n) - (n - 1) events. With V = 11 and G = 19 this is largest at n = 3,
  where A(3) = 12, so at most 10 events of both kinds together are pending.

``pra_engine_pkg::event_backlog`` computes the bound from the stage count,
V and G, and the counters take its width (4 bits in the full build). The
bound needs V below G, and elaboration stops with an error otherwise.
``report_gap_a`` in ``pra_stage_ctrl`` checks the start-to-report gap of
every attempt, and ``pending_bound_a`` in ``pra_engine`` checks the bound in
every run. The unit test of ``pra_event_queue`` drives the worst burst (four
events in each of three cycles, then as many as A(n) allows) and random
bursts within A(n), and checks that the backlog reaches 10 and that no
event is lost.

Ports
-----

``pra_engine`` takes ``Cfg`` and the payload types as parameters with their
``pra_pkg`` defaults. The stages and the fetch size their sorter ports from
``Cfg.max_segments`` and ``Cfg.bank_depth``, but ``pra_llr`` sizes its own
from the package constants ``MaxSegments`` and ``BankDepth``, so
``pra_engine`` stops elaboration with an error for a ``Cfg`` whose sizes
differ from them. ``make lint`` elaborates one engine off each size in
``dv/lint/pra_engine_size_check.sv`` and passes only when slang reports
exactly those two errors. R = 5 is the requester count, 0 to 3 for the stages and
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
  yet full, and the bank write a cycle later goes into a slot that is
  marked full.
* ``pra_engine``: at most ``Cfg.engine_max_vectors`` vectors are in the
  stages, at most ``Cfg.engine_loop_vectors`` while one of them has more than
  four layers, and at most 3 while there is also one with K above 43. The K
  of a vector agrees with the K of its context, the drops of a cycle fit the
  event field, the contexts in use over the four stages never exceed the
  vectors in the stages, and the retries and fallbacks pending stay within
  the event backlog bound.
* ``pra_stage_ctrl``: contexts are taken in turn, at most one started vector
  waits for its bank, a first attempt starts only when the start rule holds,
  a fetch starts only on a readable bank, the input bank is released after a
  pass and the last survivor of the same attempt and only once, a fallback
  starts only after its best path was copied, a nearest-point attempt
  reports exactly one child, and an attempt reports more than 19 cycles after
  its start. Every sorter is ready whenever its stage offers
  it a configuration (``sort_cfg_ready_a``).
* ``pra_asort``: a child is written only by the owner of its bank, a bank
  never gets a third owner context, and a next owner exists only beside an
  owner.
* ``pra_stage``: the eight sorters agree on the owner of every bank.
* ``pra_fifo`` (input queue, fetch FIFO, ROB dispatch-order list and output
  buffer): no push when full, no pop when empty, the level stays within the
  depth and agrees with the pointers, and entries leave in the order they
  were pushed.
* Payloads are stable while valid is high and ready is low, on the token
  ports, the stage vector, the ROB output and the stream.

Simpler forms as built
----------------------

The stage is built in simpler forms than the reviewed redesign in the four
points below. None of them changes the context store or the interface
between the stage and ``pra_extend``, and the design meets the throughput
target as built.

* Rows through the shared port. A stage has no row memory of its own. It
  reads its row through the shared context port, with 20 requesters over
  four engines, and takes no new token while one of its reads is
  outstanding. Row memories in the stages
  would take the context read (3 to 22 cycles) and the intake wait out of
  the time a vector keeps a bank.
* No attempt word. The stage vector is sent with every attempt, so a retry
  sets up the tables again (about 10 cycles). Without the stage vector
  cycle the sorter configuration keeps a margin of one cycle (output banks
  section).
* Pass after the compare. A pass is taken when a child of the attempt is
  at a PS block output, about five cycles after the compare.
* No owner in the token. Context c always writes bank c mod 2, and the
  sorters learn the owner from the configuration, so the token carries no
  owner field.
