Sorter, fetch and LLR microarchitecture
=======================================

Every depth stage has 8 ``pra_asort`` blocks, one behind each PS block of its
``pra_extend``, and one ``pra_fetch`` that reads the 8 sorters of the stage
before it. Each engine has one ``pra_llr`` that reads the sorters of stage 4.
The fetch and the LLR unit share a read walker, ``pra_asort_walk``, which
produces the fetch order of the detection algorithm note. The LLR unit is
split into ``pra_llr_leaf``, ``pra_llr_table`` and ``pra_llr_scale``.

All three units run on ``clk_i`` with the asynchronous reset ``rst_ni``.
Reset clears every bank state, count, valid bit and pipeline stage but not
the bank RAMs. Until edge E of the interface note (Reset), every ready
output is low.

In the tables below N is ``Cfg.ps_blocks`` (8), a count is 7 bits
(``CountW``, 0 to 64) and a bank address or entry index is 6 bits
(``AddrW``).

Sorter
------

Bank pair
~~~~~~~~~

A sorter has two banks of 64 ``pra_path_t`` words (24-bit metric and 8
symbols of 8 bits, 88 bits), each a ``pra_ram_1p``. A child carries the
stage context (``vid``, 0 to 3) of its vector, and context c writes bank
c mod 2. A bank is in one of three states.

The sorter keeps its thresholds, mode and close request for each of
``Cfg.stage_contexts`` (4) contexts, the count that the stage sequencer
uses. The ``vid`` fields of the stage payloads are ``pra_pkg::StageCtxW``
(2) bits wide. Elaboration stops with an error in ``pra_asort`` when
``stage_contexts`` exceeds 2^``StageCtxW``, and in ``pra_stage_ctrl``
unless the two are equal, because its context ring wraps at that power of
two.

=========  ==========================================================
state      meaning
=========  ==========================================================
free       released by its reader, all segment counts zero
open       claimed by the first child of its owner
closed     readable, and being read until its reader releases it
=========  ==========================================================

Each bank has an owner context and at most one next owner, and only the
owner writes it. The engine note gives the order in which the stage hands
them out.

* A configuration of a context that owns the bank, while the bank is not
  closed, leaves the ownership as it is. A configuration of another context
  makes it the owner of a bank without one, and its next owner otherwise.
  A third context is an assertion failure.
* A bank goes from free to open when the first child of its owner leaves the
  input stage S1. This is the claim, and ``bank_open_o[b]`` is high while
  the bank is open.
* ``close_valid_i`` with ``close_vid_i`` = c sets a close request of context
  c. The request takes effect at the end of the first cycle in which c owns
  its bank, no beat of c (child or eoa) is in S1 or S2 and the bank is not
  closed. A bank that got no child is closed from free, with zero counts.
  ``bank_readable_o[b]`` is high from the next cycle until the release.
* A release on either read port takes a closed bank back to free, clears
  its 16 segment counts and makes the next owner the owner in the same
  cycle. A child of the new owner can leave S1 in the next cycle.
* A child of context c waits in S1, with ``child_ready_o`` low, while c does
  not own its bank and while the bank is closed. Apart from the nearest-point
  wait below, nothing else blocks a write.
* ``bank_owned_o[b]`` and ``bank_owner_o[b]`` give the owner of each bank.

The controller sends the close after the last eoa beat of the vector's last
attempt has been accepted, and sends it once per vector. A write to a closed
bank or by a context that does not own the bank, a read of a bank that is
not closed, a read at or above the segment's count, a release of a bank that
is not closed and a second close while one is pending are assertion
failures. Because a bank is written only when open and read only when
closed, its single RAM port never sees both in one cycle.

Attempt configuration
~~~~~~~~~~~~~~~~~~~~~

``pra_sort_cfg_t`` is taken per attempt on a valid/ready handshake and kept
for its context. ``cfg_ready_o`` is low while a beat of that context is in
S1 or S2 or its close request is pending, so a new configuration never
changes the thresholds under a child in flight. A beat of context c that
enters S1 together with a configuration of c is placed with that
configuration. A segment count outside 1 to 16 is an assertion failure.

The thresholds of a bank come from its owner's configuration. They are t_i
= i * step for i < l and t_l = radius, with l = ``segments`` (1 to 16). The
products i * step are kept at 28 bits without saturation, so a comparison
with a 24-bit metric is exact. A child leaves S1 only when its context owns
the bank, so the pipeline takes step, radius and l from the configuration
of the child's own context. A segment holds floor(64 / l) entries, and
segment i (1-based) starts at address (i - 1) * floor(64 / l). The segment
count and size of a bank are latched from its owner's configuration at the
claim, or at the close of a bank that was never claimed, and stay until the
release.

Placement
~~~~~~~~~

A beat goes through two stages.

=======  =============================================================
stage    work
=======  =============================================================
S1       input register, high two bits of the quotient q
S2       low two bits of q, hand-over pick, count update, RAM write
=======  =============================================================

Because the thresholds below t_l are multiples of one step, the lowest
segment i with metric <= t_i follows from q, the number of k in 1 to 15 with
metric > k * step, and every comparison is strict. S1 compares the metric
with 4, 8 and 12 steps and registers the high two bits of q, whether the
metric is above 4 * step * (q >> 2), the remainder
metric - 4 * step * (q >> 2) - 1 and the comparison with the radius. When
the metric is above that multiple, S2 counts the k in 1 to 3 with
remainder >= k * step, so a metric of exactly k * step stays in segment k. Segment i < l reaches the child when q < i, and segments l and above
reach it when q < l - 1 or metric <= radius (segments counted from 1 as
above). An assertion compares this with the thresholds at every child. The
search takes six comparisons where a comparison per threshold took fifteen.

In S2 the target is the lowest segment i with metric <= t_i, or if that
segment is full, the lowest segment above it that is not full, up to l. The
write address is the segment start plus its count. The count is incremented
in the same cycle, so the next child in S2 already sees it. When no segment
qualifies the child is dropped and ``drop_o`` is high for that cycle. A
child whose metric is above the radius of its context breaks the extend
contract, and an assertion fires. Such a child is dropped and counted only
when its metric is also above (l - 1) * step. Otherwise it is stored in the
segment that its metric selects, because the step is rounded and
(l - 1) * step can exceed the radius.

The write address and data go from S2 to the bank without a further
register. An eoa beat goes through the same stages without a write, so that
the close can wait for it. A child taken in cycle c is written at the end of
cycle c + 2, and with its close already pending the bank is readable from
cycle c + 4. The sorter takes one beat a cycle while nothing waits, which
matches the one examination a cycle of its PS block.

Nearest-point mode
~~~~~~~~~~~~~~~~~~

A configuration with ``nearest`` set carries the original radius r. When the
child of that attempt reaches S1, it waits there for 19 cycles while the
sorter forms, from the child metric m:

#. radius = min(m + r, 2^24 - 1), written as the context's radius in the
   first cycle,
#. step = (radius * seg_recip(l) + 2^15) >> 16, one bit of seg_recip(l) a
   cycle from bit 0 to bit 16, with 2^15 added as the carry into bit 15,
#. the write of the step as the context's step in the 19th cycle.

S1 holds one beat, so the sorter takes no beat of any context during the
wait. Beats dealt to the same PS block behind the nearest-point child, of a
younger vector as well, wait up to 19 cycles.

The product is needed once per attempt at most, so a 24-bit adder and a
24-bit accumulator replace the 24 x 17 multiplier. The step is at most the
radius, so it needs no saturation. In the cycle after the write
``nearest_valid_o`` is high for one cycle with ``nearest_vid_o``,
``nearest_radius_o`` and ``nearest_step_o``, and the child can leave S1 in
the same cycle with the new thresholds. The three outputs are valid in that
cycle only, because they are taken from the child in S1 and its context.
The radius is formed even while the child waits for its bank. Only the
sorter of PS block 0 sees a nearest-mode child, but every sorter has the
logic. A second child in the same nearest-mode attempt is placed with the
thresholds already formed.

Segment state and invariants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 16 counts of each bank sit in flops, so neither placement nor reading
searches a RAM. Segment i exists only for l >= i, so its count never
exceeds floor(64 / i) and is kept at that width (7 bits for segment 1 down
to 3 bits for segments 9 to 16). One incrementer in S2 serves every count.
The paper's range switch is implicit in the pick. The current range of a segment j that is not full is (t_k, t_j],
where k is the highest segment below j that is not full, or [0, t_j] when
there is none. A full segment has an empty range. The sorter asserts at every
write that the metric is at most the radius of its context and lies in the
current range of the target segment.

Sorter ports
~~~~~~~~~~~~

Parameters are ``Cfg``, ``path_t`` (``pra_path_t``), ``child_t``
(``pra_child_t``) and ``sort_cfg_t`` (``pra_sort_cfg_t``). Read port 0
serves the next stage's fetch and read port 1 the LLR unit, so stage 4 can
serve both at once from its two banks. The two ports never read one bank in
the same cycle.

==============================  ======  ======================================
port                            dir     use
==============================  ======  ======================================
``cfg_valid_i``                 in      attempt configuration valid
``cfg_ready_o``                 out     configuration taken
``cfg_i``                       in      ``sort_cfg_t``
``child_valid_i``               in      child or eoa beat valid
``child_ready_o``               out     beat taken
``child_i``                     in      ``child_t``
``close_valid_i``               in      close request, one cycle
``close_vid_i``                 in      context to close (2 bits)
``bank_open_o[2]``              out     bank claimed and not yet closed
``bank_readable_o[2]``          out     bank closed and not released
``bank_owned_o[2]``             out     bank has an owner
``bank_owner_o[2]``             out     owner context of the bank
``bank_segments_o[2]``          out     segment count l of the bank (5 bits)
``seg_count_o[2][16]``          out     paths in each segment of the bank
``rd_req_i[2]``                 in      read request per port
``rd_bank_i[2]``                in      bank to read
``rd_seg_i[2]``                 in      segment, 0-based (4 bits)
``rd_index_i[2]``               in      entry within the segment
``rd_data_o[2]``                out     ``path_t``, one cycle after the request
``release_valid_i[2]``          in      release per port, one cycle
``release_bank_i[2]``           in      bank released
``drop_o``                      out     one path dropped this cycle
``nearest_valid_o``             out     nearest-mode radius formed
``nearest_vid_o``               out     its context
``nearest_radius_o``            out     child metric plus original radius
``nearest_step_o``              out     step of that radius
==============================  ======  ======================================

``rd_data_o[p]`` holds the word of the last read of port p until its next
read.

Read order and walker
---------------------

``pra_asort_walk`` walks the counts of one bank in all N sorters in the order
of the algorithm note: segment by segment, and within a segment entry 0 of
every sorter that has one (sorters 0 to N - 1), then entry 1, and so on. It
stops after K paths or when every segment is exhausted. Empty segments cost
no cycle. It picks up to ``Lanes`` paths a cycle (1 for the fetch, 2 for the
LLR unit), always from one row (segment and entry), so the two reads of a
cycle always go to two different sorters. A row with an odd number of paths
costs the LLR unit one half-used cycle. The walker flags the last pick of the
walk, so no end marker costs a cycle.

The walker keeps the counts of its current segment in a register, loaded on
entry to the segment, and forms the non-empty segments from the sorters'
count flops, which do not change while a bank is closed. A walk that starts
on a bank with no path in any sorter, or with K = 0, reports empty at once.

Fetch
-----

``pra_fetch`` serves one attempt at a time. A start handshake gives the input
bank, the context, K and the mode.

* Normal mode. The fetch waits until the bank is readable in all N sorters
  and then walks it. A pick is registered as the read request, and its data
  goes into a four-entry FIFO in the cycle after the request. A pick is made
  only while the FIFO entries and the two registered stages number fewer
  than four, so ``surv_ready_i`` never reaches the RAM address. The
  survivors leave as ``pra_surv_t`` with ``last`` on the final one. With the
  bank readable and ``surv_ready_i`` high, the first survivor is offered 5
  cycles after the start handshake and one follows every cycle.
* Best path. During a normal attempt the fetch keeps the first survivor with
  the lowest metric, in output order, in ``best_o``. A normal start clears
  it.
* Retry. Another normal start on the same bank walks it again from the
  start, in the same order.
* Best-only mode. The fetch sends ``best_o`` alone, with ``last`` set, 2
  cycles after the start handshake, without reading the bank. The best
  register keeps its value.

``start_ready_o`` is high once the previous attempt has handed over its last
survivor. The controller releases the input bank through
``release_valid_i``, which is passed to port 0 of all N sorters one cycle
later. The fetch asserts that every attempt reads in strictly increasing
(segment, entry, sorter) order, so every stored path is fetched at most once
per attempt and segments are taken in order. A normal start on a bank with
no path is an assertion failure, because a closed bank always holds its
vector's first child.

==============================  ======  ======================================
port                            dir     use
==============================  ======  ======================================
``start_valid_i``               in      attempt start
``start_ready_o``               out     start taken
``start_bank_i``                in      input bank of the previous stage
``start_vid_i``                 in      context written into every survivor
``start_k_i``                   in      K, 1 to 64
``start_best_only_i``           in      send only the best survivor
``surv_valid_o``                out     survivor valid
``surv_ready_i``                in      survivor taken
``surv_o``                      out     ``pra_surv_t``
``best_valid_o``                out     ``best_o`` holds a survivor
``best_o``                      out     best fetched path
``release_valid_i``             in      release the input bank
``release_bank_i``              in      bank to release
``bank_readable_i[N][2]``       in      from the sorters
``seg_count_i[N][2][16]``       in      from the sorters
``rd_req_o[N]``                 out     read request per sorter (port 0)
``rd_bank_o``                   out     bank read
``rd_seg_o``                    out     segment read
``rd_index_o``                  out     entry read
``rd_data_i[N]``                in      read data per sorter
``release_valid_o``             out     release to all N sorters
``release_bank_o``              out     bank released
==============================  ======  ======================================

Parameters are ``Cfg``, ``path_t`` (``pra_path_t``) and ``surv_t``
(``pra_surv_t``).

LLR unit
--------

``pra_llr`` takes a final vector from the controller of stage 4 with its
bank, its current radius (after any nearest-point update) and the
``pra_vec_t`` header. It reads the context row of depth 0 of the vector's
slot, which carries the job, perm, bias, LLR scale and fill mode, and takes
the response whenever it comes. This front register holds the next vector
and its context while the previous one is still being read, so the context
read is hidden. A walk then copies the vector's parameters into one of two
sets, which stays allocated until the vector's record leaves.

Leaf pipeline
~~~~~~~~~~~~~

The walker picks two leaves a cycle, up to K = ``job.k``. Nothing stalls
after a pick. A leaf picked in cycle c is requested in c + 1, its data
arrives in c + 2 and is registered, and then it passes these stages.

=======  ===================================================================
cycle    work
=======  ===================================================================
c + 3    bits of every depth, and bias_t * abs(x_t)^2 for each depth t
c + 4    two sums of four products
c + 5    Gamma' = Gamma - bias term (38-bit signed)
c + 6    comparison of the two leaves of the cycle
c + 7    metric table update
=======  ===================================================================

abs(x)^2 = x.re^2 + x.im^2 of the odd coordinates, at most 450, and the bias
term is exact, at most 36 bits. Depths at or above ``n_layers`` add nothing.
The bias values are used as the context gives them, so they must be zero
when the job has no MMSE loading.

The table has 64 slots, slot 8t + b for bit b of depth t. A slot is valid
for b below the bit count of depth t. Each slot holds the lowest Gamma' with
the bit at 0 and at 1, with a defined flag for each. The unit also keeps the
lowest Gamma' over all leaves, the bias term of that leaf and its bits. A
leaf replaces a value only when it is strictly lower, and of the two leaves
of a cycle the earlier in fetch order wins a tie, so every value is the first
lowest in fetch order. The first leaf of a vector treats every value as
undefined, so the table needs no clearing cycle.

The bit labels follow TS 38.211. Bit 0 is the sign of I and bit 1 the sign
of Q. For an axis with m bits (1 to 4) and a = abs(coordinate), level k = 1
to m - 1 gives the bit (a > 2^(m - k)) and then a = abs(a - 2^(m - k)). The
I levels are bits 2, 4 and 6 and the Q levels bits 3, 5 and 7.

Fill and differences
~~~~~~~~~~~~~~~~~~~~

After the last table update of a vector (cycle T) the table is read one
depth (16 values) a cycle, depth 0 first. Pass D forms the differences. In
the worst mode pass M runs first to find the fill value. Both passes use one
read multiplexer, because they never overlap. With n = n_layers and k from 0
to n - 1:

===================  =========================================================
cycle                work
===================  =========================================================
T + 1 + k            pass M reads depth k, largest defined value, 16 to 4
T + 2 + k            4 to 1
T + 3 + k            largest value so far
D + k                pass D reads depth k, d = Gamma'_1 - Gamma'_0 per valid
                     slot, a missing value = fill
===================  =========================================================

Pass D starts in D = T + 1 in the clamped mode and in D = T + n + 3 in the
worst mode. The reductions are balanced pairwise trees. The clamped fill is
the vector's radius minus the best leaf's bias term. The table input stage
forms radius minus bias term for both leaves of a beat, and the table keeps
it with the best leaf, so the fill is a register when pass D starts. The
worst fill is the largest defined value of the valid slots, or 0 when there
is none. Pass D registers the 8 differences of a depth (39-bit signed, 0 for
a slot that is not valid) and the best leaf's bits of that depth, and hands
them to the scale stages in the next cycle.

We read the table depth by depth instead of reducing all 128 values and
forming all 64 differences at once, because the flat trees kept the unit
from finishing synthesis. The passes need 16 comparators and 8 subtractors
instead of 127 and 64.

A walk starts no earlier than a spacing S after the last pick of the vector
before it, with S = max(2, n) in the clamped mode and S = 2n + 2 in the
worst mode, where n and the mode are those of the earlier vector. Its first
leaf then updates the table no earlier than the cycle in which pass D reads
the earlier vector's last depth.

Scale and output
~~~~~~~~~~~~~~~~

The scale stages take the depths of pass D as they come, one depth (8 slots)
a cycle from D + 1. A depth goes through four stages.

=======  ===================================================================
stage    work
=======  ===================================================================
M1       d * mant as two partial products (d split at bit 20)
M2       p = d * mant, 56-bit signed
M3       p + 2^(sh - 1) when sh > 0
M4       shift, saturation to [-127, 127], write to the record
=======  ===================================================================

With sh = 15 - exp, the LLR is (p + 2^(sh - 1)) >> sh (arithmetic) for
sh > 0 and p << -sh otherwise, saturated to [-127, 127], as the algorithm
note states. A right shift of 56 or more gives 0 and a left shift of 8 or
more saturates any non-zero p, so the shifter is cut at those values. M4
moves p up by 8 bits and shifts it right by 8 + sh, which gives both
directions with one arithmetic shifter per lane.

M4 writes the LLRs of depth t at the record offset of layer perm[t], which is
the sum of the bit counts of the original layers below it. LLR entries at or
above ``n_bits`` are zero. ``rec_valid_o`` is high for one cycle in D + n_layers
+ 4, together with ``ctx_release_valid_o`` and the slot. ``rec_o``
holds the record until the next one. The bank is released on port 1 in the
cycle after the vector's last read data arrives. The unit asserts that no
LLR has the opposite sign of the best leaf's bit (0 is allowed).

A walk that finds no path, which the stage contract rules out and an
assertion flags, still sends one empty closing beat. The vector then gets a
record of zero LLRs, and its bank and context are released.

==============================  ======  ======================================
port                            dir     use
==============================  ======  ======================================
``vec_valid_i``                 in      final vector valid
``vec_ready_o``                 out     vector taken
``vec_i``                       in      ``pra_vec_t`` (slot, tag, seq, re,
                                        last, n_layers)
``vec_bank_i``                  in      stage 4 bank of the vector
``vec_radius_i``                in      current radius of the vector
``ctx_req_valid_o``             out     context read request
``ctx_req_o``                   out     ``pra_ctx_req_t``, depth 0
``ctx_req_ready_i``             in      request granted
``ctx_rsp_valid_i``             in      response for this unit
``ctx_rsp_i``                   in      ``pra_ctx_rsp_t``
``bank_readable_i[N][2]``       in      from the sorters
``seg_count_i[N][2][16]``       in      from the sorters
``rd_req_o[N]``                 out     read request per sorter (port 1)
``rd_bank_o``                   out     bank read
``rd_seg_o``                    out     segment read
``rd_index_o``                  out     entry read
``rd_data_i[N]``                in      read data per sorter
``release_valid_o``             out     release to all N sorters
``release_bank_o``              out     bank released
``rec_valid_o``                 out     record valid, one cycle, no ready
``rec_o``                       out     ``pra_llr_rec_t``
``ctx_release_valid_o``         out     context reference released
``ctx_release_slot_o``          out     its slot
==============================  ======  ======================================

Parameters are ``Cfg``, ``path_t``, ``vec_t``, ``ctx_req_t``, ``ctx_rsp_t``
and ``rec_t``, with the ``pra_pkg`` types as defaults. The record carries
``llr`` in original layer order, layer 0 first and bit 0 upward without
gaps, ``n_bits`` as the sum of the layers' bit counts, and ``tag``, ``seq``,
``re`` and ``last`` from the vector.

Latencies and budgets
---------------------

======================================================  =================================
path                                                    cycles
======================================================  =================================
child taken to RAM write                                2 (19 more in nearest-point mode)
last child to readable (eoa, report, close, placement)  7
fetch start to first survivor                           5, then 1 per survivor
best-only start to survivor                             2
LLR pick to table update                                7
LLR last table update to record                         n_layers + 5 (clamped),
                                                        2 * n_layers + 7 (worst)
======================================================  =================================

For the LLR unit a vector occupies the walk for its row cycles (about K / 2
when the sorters are evenly filled) plus the spacing S. At K = 32 with 8
sorters and four layers that is about 16 + 4 = 20 cycles per vector in the
clamped mode and 16 + 10 = 26 in the worst mode, well inside the 45 cycles
per vector of an engine.

A bank is occupied from its claim to its release, and the two banks of a
pair must turn a vector every 45 cycles, so

  write span + 7 + hand-over + 5 + first child of the next stage <= 90

where the write span runs from the first to the last child of the vector in
that sorter, 7 runs from the last child through the eoa, the attempt
report and the close to the readable bank (engine note), the hand-over is the stage
controller's time from readable to the next fetch start (token and context
read), 5 is the fetch start to its first survivor, and the last term is the
next stage's time from its first survivor to its first stored child, after
which the controller releases. The next fetch itself adds nothing as long as
its last survivor leaves before that first child, which holds at K = 32
because the fetch gives one survivor a cycle. The write span is the stage's
examinations per PS block (survivors times points examined, divided by 8),
because the sorter takes one child a cycle and never stalls a child of an
open bank outside nearest-point mode. In nearest-point mode the write span
is a lower bound, since the wait above can hold later beats.
