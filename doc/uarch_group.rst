Gram matrix and factorization
=============================

``pra_gram`` turns the channel beats of a group into the block-scaled Gram
matrix G, and ``pra_chol`` turns G into the ordered factor L, its inverse M
and the per-group scalars of the context. Both take one group at a time on
their input and output handshakes, and neither looks at a job register.

Raw values, the sX.Y notation and the rules for the context scalars follow the
detection algorithm note. In this note rnd(v, s) is (v + 2^(s-1)) >> s with an
arithmetic shift for s > 0 and v << -s for s <= 0, and sat_w(v) clamps v to
the two's complement range [-2^(w-1), 2^(w-1) - 1]. Every intermediate value
is an exact integer unless a rule rounds it.

Gram matrix
-----------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous active-low reset
   * - ``beat_valid_i``, ``beat_ready_o``
     - in, out
     - logic
     - framed beat handshake
   * - ``beat_i``
     - in
     - ``beat_t`` (``pra_beat_t``)
     - channel and close beats of a group
   * - ``gram_valid_o``, ``gram_ready_i``
     - out, in
     - logic
     - Gram matrix handshake
   * - ``gram_o``
     - out
     - ``gram_t`` (``pra_gram_t``)
     - job, exponent and upper triangle of G

Beats of any kind other than ``BeatChannel`` and ``BeatClose`` are accepted
and ignored. The unit is parameterized by ``Cfg`` and uses ``max_rx`` and
``max_layers`` from it.

Storage and schedule
~~~~~~~~~~~~~~~~~~~~

We keep two channel buffers, each with one 1024-bit word per layer and antenna
block. Every buffer is held twice (two ``pra_ram_1r1w`` instances written with
the same word) so that two columns can be read in one cycle. A channel beat
is written to the buffer being filled at address (``col``, ``block``), and
lanes whose antenna 32 * ``block`` + lane is at or above ``n_rx`` are written
as zero. The close beat ends the fill. With ``drop`` set the buffer is
reopened for the next group and nothing is produced. Otherwise the buffer is
queued for the MAC and filling moves to the other buffer.

``beat_ready_o`` is high while the buffer being filled is not waiting for the
MAC, so the next group streams in while the current one is computed. It is
low until edge E of the interface note (Reset), and both buffers are free
after reset.

Each of the two RAMs is cut by lane into two slices, and every slice takes its
enables and addresses from register copies of its own, so that no cell drives
the pins of all the macros (synthesis note, "Timing in the RTL"). The channel
write is registered on its way, so it reaches the RAMs one cycle after its
beat, which is still before the close beat can start the MAC. The read copies
are loaded from the next state of the MAC sequencer, so the reads keep their
cycle.

The MAC takes one column pair (i, j) with i <= j < ``n_layers`` and one
antenna block per cycle, with 32 complex products. Pairs go in row order
(0,0), (0,1) ... (0,n-1), (1,1) and so on, and within a pair the blocks go in
order. A group has one block per column when ``n_rx`` <= 32 and two
otherwise. The MAC therefore issues n(n+1)/2 cycles per block, which is 20
cycles at four layers and 64 antennas and 72 at eight layers.

Arithmetic
~~~~~~~~~~

All of H^H H is exact. With h_i[a] the raw s0.15 sample of layer i at antenna
a (zero at or above ``n_rx``), the unit forms for i <= j

* S_re(i, j) = sum over a of (h_i.re h_j.re + h_i.im h_j.im),
* S_im(i, j) = sum over a of (h_i.re h_j.im - h_i.im h_j.re),

which is conj(h_i) h_j at 30 fraction bits. It then moves to 32 fraction bits
and adds the loading, C(i, j) = 4 S(i, j), plus ``n0`` on the real part of
the diagonal when ``mmse`` is set. The values fit 42 signed bits.

The exponent comes from the largest diagonal entry D = max_i C_re(i, i). With
p the index of the leading one of D, e = 30 - 2 floor(p / 2), and e = 30 when
D = 0. This puts the largest diagonal of G in [1/4, 1) and keeps e in [-8, 30].
Every entry is then rounded to s1.30 with

  g = rnd(C, 2 - e)

separately for the real and imaginary parts. No saturation is needed, because
no entry exceeds the largest diagonal in magnitude.

The output holds ``job`` and ``exp`` = e from the close beat and g[row][col]
for row <= col < ``n_layers``. Every other entry of ``g`` is zero.

Pipeline
~~~~~~~~

The MAC issues one RAM read a cycle. Behind it are the product register, two
levels of four-input adders, a final four-input adder, the accumulator, the
loading register, the diagonal maximum, the exponent and the shift into the
output register. Every product has a register behind it. The four products
of a lane and their registers are placed in ``pra_gram_lane``, one instance
per lane, so that synthesis maps a lane once.

The MAC takes one group at a time. It starts one cycle after a buffer is
queued and is free again once its result has entered the output register, so
a stalled output holds the MAC but not the input. With P = n(n+1)/2 times the
block count, the result is valid P + 11 cycles after the close beat is
accepted, and back-to-back groups leave every P + 11 cycles.

Factorization
-------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous active-low reset
   * - ``gram_valid_i``, ``gram_ready_o``
     - in, out
     - logic
     - Gram matrix handshake
   * - ``gram_i``
     - in
     - ``gram_t`` (``pra_gram_t``)
     - job, exponent and upper triangle of G
   * - ``fact_valid_o``, ``fact_ready_i``
     - out, in
     - logic
     - factorization handshake
   * - ``fact_o``
     - out
     - ``fact_t`` (``pra_fact_t``)
     - L, M and the group scalars
   * - ``event_o``
     - out
     - ``event_t`` (``pra_event_t``)
     - ``rank_deficient`` pulse, all other fields zero

``event_o.rank_deficient`` is asserted for one cycle when a flagged group
leaves on the output handshake. ``gram_ready_o`` is high while no group is
being factored. It is low until edge E of the interface note (Reset).

Method
~~~~~~

We work with n = ``n_layers`` and index layers and depths from 0. The
factorization runs in three phases on an 8 by 8 working matrix that holds
only its lower triangle. An entry above the diagonal is read as the conjugate
of its mirror, X(i, j) = conj(X(j, i)) for i < j, and only entries with
i >= j are ever written. Wherever this note takes a conjugate of a working
value, the negated imaginary part is saturated with sat_48, so the conjugate
of -2^47 has +2^47 - 1. Rows and columns at or above n are zero and stay
zero.

#. The working matrix is swept on pivots 0 to n-1 in order, which leaves
   -G^-1 in it. A second copy, G minus the loading, is swept alongside only
   to find rank deficiency.
#. W = G^-1 is factored by a pivoted Cholesky in V-BLAST order, which gives
   the layer order ``perm`` and the columns of M.
#. L' = M^-1 is formed by substitution, row by row, and L = L' D_p follows.

Each pivot of phases 1 and 2 uses the reciprocal square root once. The
scalars of the context are formed alongside.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - value
     - format
     - width
   * - working matrix X, pivot row u, M before output
     - s17.30
     - 48
   * - reciprocal square root mantissa y
     - u2.30
     - 32
   * - L' before output
     - s2.30
     - 33
   * - M at the output (``pra_fact_t.m``)
     - s8.23
     - 32
   * - L at the output (``pra_fact_t.l``)
     - s1.22
     - 24
   * - pivot floor F
     - raw 24576 at 30 fraction bits (about 2.29e-5)
     - 48

Every write to X, u and M is saturated with sat_48, and every write to L' with
sat_33.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

The input x is a 48-bit unsigned integer read at 30 fraction bits, and x is
never zero. The unit returns a mantissa y and a shift a with
1/sqrt(x 2^-30) = y 2^-30 2^(14 - a).

#. p is the index of the leading one of x, and a = floor(p / 2).
#. m = x << (46 - 2a), a 48-bit value whose top two bits are not both zero.
#. The table index is m[47:40] (64 to 255), and the table holds
   T[i] = round(2^15 / sqrt((i + 0.5) / 256)), 16 bits. The starting value is
   y = T[i] << 15, and m32 = m >> 16 (truncated).
#. Two Newton steps follow, each computing
   sq = rnd(y y, 30), b = rnd(m32 sq, 32), c = 3 2^30 - b and
   y = rnd(y c, 31).

The result is within 2^-29.8 of the exact value over every 48-bit input. The
table is generated by ``syn/gen_rsqrt_table.py``.

With the result (y, a) of a pivot, two scalings are used:

* scale(v) = rnd(v y, 16 + a), which multiplies a value at 30 fraction bits
  by 1/sqrt of the pivot and keeps 30 fraction bits. A complex value is
  scaled part by part, and each part is saturated with sat_48.
* square = rnd(y y, 2 + 2a), which is 1/pivot at 30 fraction bits.

Pivot floor
~~~~~~~~~~~

A pivot d is the real part of the diagonal entry X(k, k) when it is chosen. A
pivot below F (including zero and negative values) is replaced by F, and the
group is flagged as rank deficient. This applies to every pivot of both
copies in phase 1 and of phase 2.

For G = H_s^H H_s with a condition number of at most 100 on H, the condition
number of G is at most 10^4, and its largest eigenvalue is at least its
largest diagonal, which is at least 1/4. Every Cholesky pivot of G, in any
order, is at least the smallest eigenvalue, so it is at least
1/4 * 10^-4 = 2.5e-5. F lies 8 percent below that, which is about 2,270 LSBs
at 30 fraction bits and far above the rounding error of the sweep. With MMSE
loading the pivots of G are larger still, so the loaded copy never trips the
floor for a valid channel. Because the constellation scales are not in G,
mixed QAM orders do not lower the pivots either. Orthogonal columns of norm 1
and 0.02 (QPSK and 256-QAM, a condition number of 50) give a smallest pivot
of about 3.9e-4, 17 times F, and no flag.

Two identical columns make G singular without loading, so a pivot of the
first copy falls to the rounding level and is floored. With loading G itself
is not singular, because every pivot is at least N0_s, and no test on G alone
can tell a singular channel under loading from a valid one. That is why the
second copy, G_u = G - nl I, is swept in phase 1. Here
nl = sat_48(rnd(``n0``, 2 - e)) when ``mmse`` is set and 0 otherwise, and it
is subtracted from the real part of the diagonal entries 0 to n-1. G_u is
H_s^H H_s to within one LSB, so a singular channel floors one of its pivots
whatever the loading. Only the flag is taken from G_u.

Phase 1, sweep
~~~~~~~~~~~~~~

Both copies start from X(i, j) = conj(g[j][i]) for i >= j, and the second
copy has nl subtracted as above. For k = 0 to n-1, and for each copy, with d
the floored pivot and (y, a) its reciprocal square root:

#. u_i = scale(X(i, k)) for every i other than k.
#. X(i, j) = sat_48(X(i, j) - rnd(u_i conj(u_j), 30)) for every i >= j with
   i and j other than k. The product is exact, so its real part is
   u_i.re u_j.re + u_i.im u_j.im and its imaginary part is
   u_i.im u_j.re - u_i.re u_j.im, each rounded once.
#. X(i, k) = scale(u_i) for i > k, and X(k, i) = conj(scale(u_i)) for i < k.
#. X(k, k) = sat_48(-square) with a zero imaginary part.

After the last pivot the first copy holds -G^-1, and phase 2 starts from
W(i, j) = sat_48(-X(i, j)), part by part.

Phase 2, ordered factor of G^-1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every layer below n starts as active. For depth t = 0 to n-1:

#. The pivot layer k is the active layer with the smallest key
   W_re(k, k) * w(k), where w is 2, 10, 42 or 170 for the QAM code of layer
   k (this is 1/c_k^2). Ties go to the lower layer. Downlink groups take
   k = t. Then ``perm[t]`` = k.
#. d is W_re(k, k), floored, and (y, a) its reciprocal square root. The pair
   (y_t, a_t) is kept for depth t.
#. u_i = scale(W(i, k)) for every i other than k, and u_k = scale(d) with a
   zero imaginary part. Column t of M in layer order is Mlay(i, t) = u_i for
   all i. Layers already taken have u_i = 0.
#. W(i, j) = sat_48(W(i, j) - rnd(u_i conj(u_j), 30)) for every i >= j with i
   and j other than k.
#. Row k and column k of W are set to zero, and k is no longer active.

M in depth order is M(s, t) = Mlay(perm[s], t), which is lower triangular.

Phase 3, substitution
~~~~~~~~~~~~~~~~~~~~~

For each depth i from 0 to n-1, L'(i, i) = sat_33(scale(2^30)) with (y_i,
a_i) and a zero imaginary part. For each j < i,

#. acc = sum over k from j to i-1 of M(i, k) L'(k, j), exact,
#. v = sat_48(rnd(acc, 30)), part by part,
#. L'(i, j) = sat_33(-scale(v)) with (y_i, a_i), part by part.

Outputs
~~~~~~~

For depths s and t below n:

* ``m[s][t]`` = sat_32(rnd(M(s, t), 7)), part by part, so s8.23.
* ``l[s][t]`` = sat_24(rnd(L'(s, t) c24(perm[t]), 32)), part by part, for
  t <= s, where c24 is 11863283, 5305422, 2588781 and 1286754 for QPSK to
  256-QAM (round(2^24 c)).
* ``perm[t]`` as chosen, and ``perm[t]`` = t for t >= n.

Every other entry of ``l`` and ``m`` is zero.

Group scalars
~~~~~~~~~~~~~

``grp.job`` and ``grp.exp`` are copied from the input, and
``grp.rank_deficient`` is set when any pivot was floored. The radius, step
and bias follow the detection algorithm note, with N0_s raw =
min(rnd(``n0``, 16 - e), 2^24 - 1), ``bias[t]`` for t < n and zero above.

The LLR scale is formed from the reciprocal square root of x = ``n0`` (as a
48-bit input), which gives (y, a):

#. q = rnd(y y, 30) and P = ``gain`` q.
#. b is the index of the leading one of P and ``mant`` = rnd(P, b - 15). If
   this rounds up to 2^16, ``mant`` = 2^15 and b is increased by one.
#. ``exp`` = b - 28 - 2a - e.

The value ``mant`` 2^(``exp`` - 15) is then gain / N0_s per raw metric unit.
``n0`` = 0 gives ``mant`` = 65535 and ``exp`` = 127, and ``gain`` = 0 gives
``mant`` = 0 and ``exp`` = 0.

Pipeline
~~~~~~~~

The datapath is a few pipelined units under a static schedule, and the
arithmetic above does not depend on its timing. Every product is split into
partial products of at most 17 by 17 bits (17 by 18 for the mixed product of
the substitution), and each partial product has a register behind it. A
stage adds at most five terms plus a rounding constant.

A complex product in the row lanes and in the substitution takes three real
products instead of four. For a conj(b) in the row lanes these are
rr = a.re b.re, ii = a.im b.im and the mixed product
(a.re + a.im)(b.re - b.im), and the imaginary part is the mixed product
minus rr plus ii. For m l in the substitution the mixed product is
(m.re + m.im)(l.re + l.im), and the imaginary part is the mixed product minus
rr and ii. The products are exact, so the results are the same as with four
products. The operand sums are formed a cycle ahead in registers (``u``
minus its imaginary part for every lane, and the sum of the pivot row as it
is latched), because an add in front of the partial products would not fit
the cycle. The diagonal tap needs no mixed product, because its imaginary
part is kept.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - stages
     - contents
   * - seeds
     - ``pra_chol_seed``, one per diagonal and one spare
     - 2
     - floor and leading pair, then the shift and the table of T and T^2
   * - Newton steps
     - ``pra_chol_newton``
     - 10
     - five products (b and y of step 1, then y^2, b and y of step 2), each as
       a partial-product stage and a sum stage. The first square is T^2 from
       the table.
   * - scale lanes
     - ``pra_chol_scale``
     - 3
     - 8 complex-by-real products, then the sum with the rounding constant,
       then the shift and saturation
   * - row lanes
     - ``pra_chol_rows``, one ``pra_chol_rows_lane`` per lane
     - 3
     - 8 complex products of three real products each, then the sum of each
       real product, then X 2^30 with the rounding minus the products, shift
       and saturation
   * - substitution
     - ``pra_chol_subst``, one ``pra_chol_subst_lane`` per lane
     - 4 per term, then 1
     - operands with their sums, partial products, the three real products
       and the accumulators, then rnd(acc, 30) with saturation. Seven lanes,
       because lane j only serves rows below j.
   * - conversion to L
     - ``pra_chol_subst``
     - 3
     - L' c24 in partial products, the rounded sum, saturation
   * - group scalars
     - ``pra_chol_scalars``
     - up to 6
     - radius, step, N0_s, one bias product a cycle and the LLR scale

``pra_rsqrt`` is one seed and the Newton steps, so its result is valid 12
cycles after its input. Inside ``pra_chol`` every diagonal of the first copy
has its own seed. In phase 2 the keys and the pivot choice therefore take the
same two cycles as the seed, and the chosen seed goes straight to the Newton
steps.

A pivot step of either phase takes 18 cycles. The table gives its actions by
cycle from the start of the step.

.. list-table::
   :header-rows: 1

   * - cycle
     - action
   * - 0
     - diagonal read, floored, keys formed
   * - 1
     - seed table, pivot chosen (phase 2), flag and order updated
   * - 2 to 11
     - Newton steps. The pivot column is fetched at 10 and conjugated at 11.
   * - 12
     - root ready. The pivot column enters the scale lanes, and the root is
       squared for X(k, k).
   * - 13
     - substitution row of this depth enters the scale lanes (phase 2)
   * - 15
     - u ready. Every diagonal enters the row lanes, and the swept column
       enters the scale lanes (phase 1).
   * - 16 to 22
     - off-diagonal rows 1 to 7, one a cycle, skipping masked rows
   * - 18
     - new diagonals written, which is cycle 0 of the next step

With the input handshake in cycle 0, the steps start at these cycles:

* the first copy of phase 1 at 1 + 18k for pivot k,
* the second copy at 10 + 18k, so both copies share every unit without a
  conflict,
* phase 2 at 18n + 2 + 18t for depth t.

The extra cycle before phase 2 is the one in which the last writes of the
first copy are negated into W. Row i of the substitution issues its terms from
cycle 2 of depth i, one term a cycle, and its L' row is written at cycle 16.
The last depth issues its terms from cycle 0, because its layer is known one
step earlier. At the last depth the scale lanes take the substitution row and
the last column of M together at cycle 12, L is converted at cycles 15 to 17,
and the result enters the output register at cycle 18 if the output is free.

The row start, the row and the layer of the substitution come from flops in
``pra_chol`` that drive nothing else, set one cycle ahead. For depth i they
are taken at the pivot choice in cycle 1. For the last depth they are taken at
cycle 17 of the depth before it, because phase 2 steps are exactly 18 cycles
apart. The layer selects every term operand of the substitution, and the
shared ``pivot_q`` reached that select only through a long buffer chain.

Row t of M in depth order is copied from the row of its pivot layer at cycle
17 of depth t and rounded to the output format as it is copied. Its later
columns are written as zero, which is what the pivot layer holds by then.

The unit holds 5 products in the Newton steps, 1 for the square of the root,
16 wide products in the scale lanes, 24 in the row lanes, 21 in the
substitution, 16 in the conversion and 5 in the group scalars, which is 88.

Latency
~~~~~~~

The factorization takes one group at a time. The result is valid 36n + 3
cycles after the input handshake, for every group of n layers, and the next
group is accepted in the cycle after the result enters the output register. A
group that arrives while the output is still stalled waits for it.

.. list-table::
   :header-rows: 1

   * - layers
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - cycles
     - 39
     - 75
     - 111
     - 147
     - 183
     - 219
     - 255
     - 291

Precision
---------

The Gram matrix is exact before its single rounding, so G differs from
H_s^H H_s (+ N0_s I) by at most half an LSB at 30 fraction bits per part.
The condition number of G is at most 10^4 (about 2^13.3), so this rounding
moves G^-1 by about 2^13.3 * 2^-31 * n relative, which is 2^-14.7 at eight
layers. The sweep and the ordered factor round every product once at 30
fraction bits, 7 bits below the LSB of M at the output. Their 17 integer bits
hold the largest entry of G^-1 for a valid channel (at most 1/2.5e-5, about
2^15.3). The reciprocal square root adds 2^-29.8 per pivot.

The output formats set the rest. M at s8.23 has a rounding error of at most
2^-24 per part against a diagonal of at least 1. L at s1.22 has at most 2^-23
per part, and its Frobenius norm is at least c sqrt(trace G) >= 0.5 c, about
0.038 when every layer is 256-QAM. Over 36 complex entries that is at most
2^-15.2 relative, and 2^-16.2 when every layer is 64-QAM.

We checked the arithmetic of this note with a Python model against NumPy
(cholesky and inv in double precision) on random channels with 1 to 8
layers, 1 to 64 antennas, condition numbers of 10 and 100, with and without
loading, and mixed QAM orders. Over 1,100 channels the worst relative
Frobenius error was 2^-17.7 for L and 2^-17.1 for A (formed from M and H_s
in double precision), a margin of more than 2^7 over the 2^-10 target. The
order matched the double-precision V-BLAST order on every channel. Over 300
groups with two identical columns, with and without loading and with ``n0``
from 1 to 2^31, every group was flagged and no output saturated.

Rates
-----

Gram and factorization do not depend on the group size, so a group costs
them the same at every size. The table gives their cycles per group at four
layers and the resulting cycles per RE from these two units. At 64 antennas
the Gram matrix takes 31 cycles per group (83 at eight layers), and at 32
antennas or fewer it takes 21 (47 at eight layers).

.. list-table::
   :header-rows: 1

   * - group size
     - 1
     - 2
     - 4
     - 8
     - 16
   * - factorization, cycles per group
     - 147
     - 147
     - 147
     - 147
     - 147
   * - cycles per RE
     - 147
     - 73.5
     - 36.8
     - 18.4
     - 9.2

At group size 16 the factorization needs 147 of the 180 cycles a
four-layer, 64-antenna group may take. At eight layers it needs 291 cycles,
so eight-layer groups of size 16 run at about 18.2 cycles per RE.
