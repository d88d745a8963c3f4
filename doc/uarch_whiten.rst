Whitening, context store and dispatch
=====================================

``pra_whiten`` takes the framed channel and sample beats of each uplink group
and the factorization of that group from ``pra_chol``. It forms the whitening
matrix A, applies it to every complete RE, keeps the group's context for the
engines and hands each whitened vector z to an engine. It contains three helper
blocks, ``pra_ctx_store`` (slots, reference counts and the arbitrated read
port), ``pra_dispatch`` (engine choice and ROB tags) and
``pra_whiten_buffers`` (the channel, sample and A buffers), and the datapath
``pra_whiten_mac``.

Raw values and the sX.Y notation follow the detection algorithm note. Every
rounding below is half up (add half an LSB, then shift right arithmetically)
and every narrowing saturates to the signed range of its format.

Group flow
----------

We keep three group banks, used in turn. A group bank holds one group's
samples and A matrix. The channel columns sit in three channel banks of
their own, which are freed as soon as A is formed. A group uses the channel
bank with the index of its group bank, so group n of the stream has group
bank and channel bank n mod 3. The next group's channel
part can therefore reach the factorization while the previous group is
still being whitened, which hides the factorization latency. Every stage
below takes the groups in arrival order.

A group holds its bank from its first beat until its last RE is whitened,
which at four layers and 64 antennas is about 350 cycles (about 190 until
its factorization arrives and 148 of multiplier time). With two banks the
stream could deliver a group only every 175 cycles or so, and a throughput
run of that design took about 196 cycles per group, above the 180 cycles that
a four-layer group may take. The third bank lets two groups wait for their
factorizations while a third is whitened, so the factorization (147 cycles)
and the multipliers (148) set the rate.

#. Channel beats are written by layer (``col``) and antenna block into the
   group's channel bank, which must be free. Sample beats are written by RE
   and block into the group bank, which must be free as well. The close beat
   ends the group. ``beat_ready_o`` thus depends on ``beat_i.kind``.
#. Once the group is closed with ``drop`` clear and its factorization is at
   the input, A is formed. The factorization is held at the input (not yet
   acknowledged) while A is formed and the context is loaded. The channel
   bank is free again after the last row block of A is written.
#. When A is complete and a context slot is free, the context is loaded and
   the factorization is acknowledged.
#. The complete REs are whitened in RE order and dispatched. The group bank
   is free again once the last RE has read its samples.

The special cases are handled as follows.

* A close beat with ``drop`` set frees its channel bank at once and marks
  its group bank to be skipped. The forming and whitening pointers pass the
  skipped bank in turn, and it is free again once the whitening pointer has
  passed it. No factorization is expected for it, and none is consumed.
* A close beat with ``re_count`` = 0 and ``drop`` clear waits for its
  factorization, which is acknowledged and discarded. No A is formed, no
  context is loaded and its group and channel banks are freed.
* Sample beats of REs at or above ``re_count`` are stored but never read.
* Symbol beats are accepted and ignored.
* Lanes at or above ``n_rx`` (antenna 32 * block + lane) are read as zero,
  both in the channel columns and in the samples.
* The factorization must belong to the oldest closed group that was not
  dropped. An assertion compares its ``grp.job.seq`` with the group's.

Because the load waits for the close beat, the reference count and the
position of ``last`` are known from the complete REs when the slot is taken.
A group cut after a long pause therefore loads with its true RE count and
cannot leave a slot referenced.

Forming A
---------

With H the received channel (``n_rx`` by ``n_layers``, s0.15 raw integers),
M the inverse factor from ``pra_chol`` (s8.23, lower triangular, ``m[j][t]``
used only for j >= t), the permutation ``perm`` and the block exponent e of
the factorization, the unit forms

.. math::

   S_{t,a} = \sum_{j=t}^{n_{layers}-1} m_{j,t} \, h_{a,\mathrm{perm}[j]}

for every depth t < ``n_layers`` and antenna a < ``n_rx``. Products and sums
are exact complex integers at 38 fraction bits, so their order does not
matter. A = M^H P^T H_s^H is then the conjugate of S scaled by 2^(e/2), and it
is rounded once to s1.16 with the shift

.. math::

   sh = 22 - e/2 \qquad (7 \le sh \le 38 \text{ for every even } e)

* ``a.re = sat18((S.re + 2^(sh-1)) >> sh)``
* ``a.im = sat18((-S.im + 2^(sh-1)) >> sh)``

The conjugate is taken before the rounding. Entries for t >= ``n_layers`` or
a >= ``n_rx`` are zero. The constellation scale never enters A.

The 32 complex MACs work on one antenna block at a time. For each block, each
depth t and each j from t upward, one cycle multiplies the broadcast
``m[j][t]`` by the 32 lanes of column ``perm[j]`` and adds the result to the
lane accumulators. Forming A therefore takes ``n_blocks * n_layers *
(n_layers + 1) / 2`` issue cycles, where ``n_blocks`` = ceil(``n_rx`` / 32).
That is 20 cycles at four layers and 64 antennas and 72 at eight layers.

Whitening an RE
---------------

For each complete RE with samples y (s0.15) the unit forms, with the A values
above,

.. math::

   Z_t = \sum_{a=0}^{n_{rx}-1} a_{t,a} \, y_a

exactly at 31 fraction bits. Because y_s = 2^(e/2) y, z_t = 2^(e/2) Z_t, and it
is rounded once to s4.19 (``ZW`` = 24) with

.. math::

   s = 12 - e/2

* for s > 0, ``z.re = sat24((Z.re + 2^(s-1)) >> s)``, and likewise for the
  imaginary part,
* for s <= 0, ``z.re = sat24(Z.re << -s)``.

Entries of the vector at depths at or above ``n_layers`` are zero. One cycle
multiplies one row block of A (32 lanes) by the matching 32 samples and sums
the 32 products in an adder tree, so an RE takes ``n_layers * n_blocks``
cycles (8 at four layers and 64 antennas). The blocks of a row are summed
before the rounding.

Forming A and whitening share the 32 multipliers, and forming A has priority.
At four layers and 64 antennas a group of 16 REs therefore needs 20 + 16 * 8
= 148 multiplier cycles, within the 180-cycle group budget. A vector leaves
through a four-entry output buffer. An entry is reserved when the first
operation of its RE issues, so the multiplier pipeline never stalls.

Each of the 32 lanes is a ``pra_whiten_lane`` instance inside
``pra_whiten_mac``. A lane holds its operand register, its four real
products, its A accumulator and the rounding of A. The z adder tree, the
block sum and the rounding of z stay in ``pra_whiten_mac``, because they
combine the lanes. The lane is a module of its own so that synthesis maps it
once.

For s > 0 the rounding constant 2^(s-1) of z is added with the first block
of a row, and the shift s is formed when the row enters the adder tree. Only
the shift and the saturation then follow the last sum register, which feeds
the output buffer directly. The sums have at least three bits of headroom in
44 bits, so the early addition gives the same z.

Buffer slices
-------------

The channel, sample and A buffers sit in ``pra_whiten_buffers``, together
with the copies described below. ``pra_whiten`` keeps the bank states and
the counters and passes the buffers the next state of every pointer and
counter, one flag per bank for each state they test, and the beat and A
write fields. Each buffer is built from several ``pra_ram_1r1w`` instances
that split the word by bit position:

* the channel buffer and the sample buffer from two slices of 512 bits,
* the A buffer from three slices of 384 bits.

On ASAP7 a slice maps to eight register-file macros (six for an A slice).
Every slice forms its read and write addresses from its own copy of the bank
pointers and counters, and its enables from the same copies. No flop or gate
of the unit therefore drives the pins of more than eight macros. A copy
takes the same next state as the register it copies, so every slice sees
the addresses and enables of an undivided buffer, and assertions check this
in every cycle (the assertions sit in ``pra_whiten``, which holds the
registers being copied). ``pra_whiten_mac`` keeps one copy of the A write enable and
address for each A slice.

The copies carry the ``keep`` attribute, because Yosys merges flops that
share their next state.

Precision of A
--------------

Without loading, A A^H = I, so every entry of A lies within the unit circle
and s1.16 leaves a factor of two of headroom. With loading the rows only get
shorter. The unit adds one rounding to the M it receives, at most 2^-17 per
real part. Over ``n_layers * n_rx`` entries this bounds the added relative
Frobenius error by sqrt(``n_rx``) * 2^-16.5, which is 2^-13.5 at 64 antennas,
and the rms value is about 2^-15.3. The 2^-10 target thus leaves at least
3.5 bits, and nearly all of the error budget, to the factorization.

The unit testbench compares A, formed from M rounded to s8.23, with A formed
in double precision from the unrounded M of a double-precision factor. At
condition numbers from 1 to 100 and 1 to 64 antennas the worst relative
Frobenius error over all its groups is 2^-14.2.

Context store
-------------

``pra_ctx_store`` has ``Cfg.ctx_slots`` (4) slots. A slot holds the
factorization's ``pra_ctx_grp_t`` as received, the rows of L and the QAM order
of each depth (``job.qam[perm[depth]]``). Row ``d`` holds ``l[d][0..d]`` as
received, and its entries above the diagonal are stored as zero. Scalars sit
in flops and rows in a ``pra_ram_1r1w`` of ``ctx_slots * max_layers`` words.

A load takes the lowest free slot and writes one row per cycle, depth 0 first,
for ``n_layers`` cycles. In the last of these cycles the scalars are written,
the count is set to ``re_count`` and the factorization is acknowledged. The
first vector of the group can be dispatched no earlier than the next cycle.
A slot is free when its count is zero, and only the loader writes a free
slot.

Each engine has a release port (``ctx_release_valid_i[e]`` with
``ctx_release_slot_i[e]``). In one cycle the count of a slot falls by the
number of engines that release it, so several releases of one slot in one
cycle are all counted. A load and releases in the same cycle never meet on
one slot, because a load only takes a slot whose count is already zero, so
the two updates are applied independently. A slot whose count reaches zero
can be loaded from the next cycle on. The following are assertion failures:

* a release of a free slot (it is ignored in synthesis),
* more releases of a slot in one cycle than its count (the count saturates
  at zero),
* a load of a slot whose count is not zero.

Read port
---------

The ``Cfg.num_engines * 5`` requesters (requester ``5 * e + k``, k = 0 to 3
for the depth stages and 4 for the LLR unit of engine e) share one read port.
A round-robin arbiter grants one request per cycle by asserting
``ctx_req_ready_o[r]`` in the same cycle. The search starts at the requester
after the one granted last. The response comes exactly two cycles after the
grant, with ``ctx_rsp_valid_o[r]`` high for that cycle and ``ctx_rsp_o``
holding the group scalars, row ``depth`` of L and its QAM order. There is no
backpressure on responses. A request for a slot that is free is an
assertion failure.

A granted read reads the slot as it is at the end of the grant cycle, so a
release in the grant cycle does not affect it.

Dispatch
--------

Vectors leave in group order and, within a group, in RE order. A vector can
go to engine e when ``vec_ready_i[e]`` and ``rob_free_i[e]`` are both high.
Among those engines the choice is round-robin, starting after the engine
chosen last. ``vec_valid_o[e]`` is raised only in a cycle where the engine can
take the vector, so every handshake completes in the cycle it starts, and
``rob_alloc_o[e]`` is pulsed in that cycle. At most one vector leaves per
cycle. Neither ``vec_ready_i`` nor ``rob_free_i`` may depend combinationally
on ``vec_valid_o`` or ``rob_alloc_o``. Every ``vec_o[e]`` carries the vector
at the head of the output buffer with ``tag`` = ``rob_tag_i[e]``, and it is
meaningful only while ``vec_valid_o[e]`` is high.

The vector carries these fields:

=============  ==========================================================
field          value
=============  ==========================================================
``z``          z by depth, zero at and above ``n_layers``
``n_layers``   ``job.n_layers``
``slot``       the context slot of the group
``tag``        ``rob_tag_i[e]`` of the chosen engine
``re``         RE index within the group
``seq``        ``job.seq``
``last``       set on RE ``re_count - 1``
=============  ==========================================================

Timing
------

============================================  ==============================================
item                                          cycles
============================================  ==============================================
forming A                                     ``n_blocks * n_layers * (n_layers + 1) / 2``
                                              issue cycles, plus 4 to the last A write
context load                                  ``n_layers``
whitening one RE                              ``n_layers * n_blocks``
last operation of an RE to ``vec_valid_o``    7 with a free engine
context read, grant to response               2
============================================  ==============================================

``beat_ready_o`` and ``fact_ready_o`` are low during reset and in the first
cycle after it, and no read request is granted then.

``stall_cycles_o`` counts the cycles in which a group has its A formed and
its close beat received but finds no free slot. It wraps and is cleared by
reset.

Measured rates
--------------

The unit testbench runs 24 groups of four layers, 64 antennas and 16 REs
with the engines and the ROB always ready and releases 200 cycles after
dispatch. It measures the interval between groups 4 and 20.

==============================================  =============
case                                            cycles
==============================================  =============
per group, factorization ready at once          148
per group, factorization 150 cycles after its
channel part                                    148
per RE, including forming A                     9.25
slot stalls                                     0
==============================================  =============

Ports
-----

==========================  ======  ==========================================
port                        dir     use
==========================  ======  ==========================================
``clk_i``, ``rst_ni``       in      clock, asynchronous active-low reset
``beat_valid_i``            in      framed beat valid
``beat_i``                  in      ``pra_beat_t``
``beat_ready_o``            out     beat accepted
``fact_valid_i``            in      factorization valid
``fact_i``                  in      ``pra_fact_t``
``fact_ready_o``            out     factorization acknowledged at context load
``vec_valid_o[e]``          out     vector for engine e
``vec_o[e]``                out     ``pra_vec_t``
``vec_ready_i[e]``          in      engine e can take a vector
``rob_free_i[e]``           in      a ROB slot is free in the bank of engine e
``rob_tag_i[e]``            in      index of that ROB slot
``rob_alloc_o[e]``          out     the ROB slot is taken
``ctx_req_valid_i[r]``      in      context read request
``ctx_req_i[r]``            in      ``pra_ctx_req_t`` (slot, depth)
``ctx_req_ready_o[r]``      out     request granted
``ctx_rsp_valid_o[r]``      out     response for requester r
``ctx_rsp_o``               out     ``pra_ctx_rsp_t``, shared
``ctx_release_valid_i[e]``  in      engine e releases one reference
``ctx_release_slot_i[e]``   in      the slot released
``stall_cycles_o``          out     32-bit count of slot stalls
==========================  ======  ==========================================
