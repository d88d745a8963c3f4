Downlink precoder
=================

``pra_precode`` turns the factor of a downlink group and the group's stored
channel columns into a weight matrix W (n_rx by n_layers), normalizes it and
applies it to every RE of the group. It is built from three parts:

* an input store with three group slots, each holding the channel columns
  and the symbol beats of one group,
* a former (``pra_precode_form``) that computes W from the factor with one
  wide complex MAC per lane of an antenna block, finds its Frobenius norm
  and scales it,
* an applier (``pra_precode_apply``) with one complex MAC per antenna that
  takes one layer column across all antennas per cycle and drives
  ``m_axis_dl``.

W is double buffered, so the weights of the next group are formed while the
REs of the current one are precoded.

Build size
----------

The unit is sized by ``Cfg.max_rx``. An antenna block has
L = min(``max_rx``, 32) lanes, and a channel column takes
b = ceil(``max_rx`` / 32) blocks (``pra_pkg::ant_lanes`` and
``pra_pkg::ant_blocks``).

.. list-table::
   :header-rows: 1

   * - item
     - full build (64 antennas)
     - reduced build (16 antennas)
   * - former MACs (L)
     - 32
     - 16
   * - applier MACs (L b)
     - 64
     - 16
   * - channel store, words per slot (8 b) and width (L lanes)
     - 16 of 1024 bits
     - 8 of 512 bits
   * - B store and W buffers (b RAMs), words
     - 16, and 2 of 16
     - 8, and 1 of 16
   * - beats per RE on ``m_axis_dl``
     - ceil(``n_rx`` / 32)
     - 1

The stream keeps the 1024-bit format of the interface specification in
both builds. In the reduced build lanes 16 to 31 of every beat are zero, as
the lanes at or above ``n_rx`` are in the full build. Every beat must
have ``n_rx`` at most ``max_rx`` and a block index below b. The job check
and the framer guarantee this, and an assertion checks it.

Ports
-----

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
     - framed beat handshake from the ingress
   * - ``beat_i``
     - in
     - ``beat_t`` (``pra_beat_t``)
     - channel, symbol and close beats of downlink groups
   * - ``fact_valid_i``, ``fact_ready_o``
     - in, out
     - logic
     - factorization handshake
   * - ``fact_i``
     - in
     - ``fact_t`` (``pra_fact_t``)
     - M, exponent and job of a downlink group
   * - ``dl_req_o``, ``dl_rsp_i``
     - out, in
     - ``axis_req_t``, ``axis_rsp_t``
     - ``m_axis_dl``
   * - ``event_o``
     - out
     - ``event_t`` (``pra_event_t``)
     - ``re_precoded`` pulse, all other fields zero

``beat_ready_o`` and ``fact_ready_o`` are low in reset and in the first cycle
after it, and ``dl_req_o.tvalid`` is low in reset.

Weights
-------

We follow the interface specification: W = conj(H D G^-1 D) with
G = D (H^H H + N0 I) D, scaled so that ||W||_F^2 = n_layers. The
constellation scales cancel, because D G^-1 D = (H^H H + N0 I)^-1, so the
job's QAM orders do not affect the precoder. The Gram unit always loads a
downlink group with ``n0``, and the factorization does not pivot it, so
``perm`` is the identity and depth equals layer.

The factorization delivers M = L'^-1, lower triangular, with
G_s = L'^H L' and therefore G_s^-1 = M M^H, where
G_s = 2^e (H^H H + N0 I) is the block-scaled Gram matrix of the group
note. With the scaled channel H_s = 2^(e/2) H we have

  H_s G_s^-1 = 2^(-e/2) H (H^H H + N0 I)^-1,

which differs from the unnormalized weights only by a positive scalar that
the normalization removes. We form it in two products:

* B = H_s M. Its columns are nearly orthonormal, because
  B^H B = I - N0_s M^H M, so every entry of B is below 1 in magnitude.
* W_s = B M^H, so that W = conj(W_s) sqrt(n_layers) / ||W_s||_F.

B keeps the wide dynamic range of M out of the stored intermediate, which is
why we do not form G^-1 first.

Arithmetic
----------

The notation follows the group pipeline note: rnd(v, s) rounds half up by an
arithmetic shift of s bits, and sat_w(v) clamps to the w-bit two's complement
range. We add ssat_w(v), which clamps to [-(2^(w-1) - 1), 2^(w-1) - 1] so
that a negation cannot overflow. Complex values are rounded and saturated
part by part. Every sum below is exact before its single rounding. We index
layers by j, k, l from 0 to n - 1 (n = ``n_layers``) and antennas by a
from 0 to ``max_rx`` - 1.

Inputs:

* h[a][j], the raw s0.15 channel sample of layer j at antenna a, zero for
  a >= ``n_rx``,
* m[j][k] = ``fact.m[j][k]``, raw s8.23 (32 bits), zero for j < k,
* e = ``fact.grp.exp``, even, in [-8, 30],
* x[r][k], the raw s0.15 symbol of layer k in RE r (lane k of the RE's
  symbol beat).

Steps, all on raw integers:

#. B. For every antenna and k < n,
   acc = sum over j from k to n - 1 of h[a][j] m[j][k] (38 fraction bits),
   and b[a][k] = ssat_18(rnd(acc, 22 - e/2)). B is s1.16. The shift lies in
   [7, 26].
#. Norm. For every antenna and k < n,
   acc = sum over l from 0 to k of conj(b[a][l]) m[k][l] (39 fraction bits)
   and v[a][k] = sat_18(rnd(acc, 30)), which is conj(W_s) as s8.9. Then
   N2 = sum over a and k of (v.re^2 + v.im^2), exact, at 18 fraction bits.
#. Reciprocal square root. x = rnd(N2 ``seg_recip(n)``, 4), clamped to
   [1, 2^48 - 1], where ``seg_recip`` is the round(2^16 / n) table of
   ``pra_pkg``. This is N2 / n at 30 fraction bits. The reciprocal square
   root of the group note (seed table and two Newton steps, section
   "Reciprocal square root") gives (y, a) with
   1/sqrt(x 2^-30) = y 2^-30 2^(14 - a).
#. Scaled factor. For every j <= k < n,
   m'[k][j] = sat_32(rnd(m[k][j] y, 16 + a)), still s8.23. This is the
   group note's scale(v) applied to M, so m' = sqrt(n) M / ||W_s||_F.
#. Weights. For every antenna and k < n,
   acc = sum over l from 0 to k of conj(b[a][l]) m'[k][l] (39 fraction
   bits) and w[a][k] = sat_18(rnd(acc, 24)). W is s2.15.
#. Precoding. For RE r and every antenna,
   acc = sum over k < n of w[a][k] x[r][k] (30 fraction bits) and the output
   sample is t[r][a] = sat_16(rnd(acc, 15)), s0.15.

The conjugate is taken on b as ssat_18 allows, so v and w are already the
conjugated weights. Lanes at or above ``n_rx`` come out as zero, because h
and therefore b and w are zero there. A channel of all zeros gives N2 = 0,
x = 1 and zero outputs.

Precision
---------

The SQNR of a group is the energy of the double-precision output t_ref over
the energy of t - t_ref, summed over every output sample of the group, in
sample units. Here t_ref applies W computed in double precision from the
same H and N0 (normalized to ||W||_F^2 = n) to the same s0.15 symbols.

At the antennas the error comes mainly from the rounding of W to s2.15 and
of t to s0.15. An entry of W has an rms of about 1/8, so its rounding alone
allows about 80 dB, and the output rounding costs a few dB more for symbols
of rms 0.3. The unit testbench measures 74 dB at condition number 100 (see
the table below).

The error seen by the users, in H^T t, is stricter, because W then meets
the channel it inverts. We estimate it against the ideal
H_s^H W_s = I - N0_s G_s^-1, whose Frobenius norm is about sqrt(n). M is
exact to 2^-24 per part (group note) and has a norm of at most
1/sqrt(lambda_min(G_s)), about 2^7.7 at condition number 100.

* M. An error dM moves H_s^H B M^H by about ||G_s|| ||dM|| ||M||, which is
  8 * 6 * 2^-24 * 2^7.7 = 2^-10.7 at eight layers, or 2^-12.2 relative
  (73 dB).
* B. Rounding at 16 fraction bits gives about 2^-17.8 per entry, and
  ||H_s^H dB M^H|| is about 2^7.7 times that over the n by n result, about
  2^-10 relative (60 dB).
* Norm. v at 9 fraction bits moves N2 by about 2^-9.8 relative for
  ||W_s||_F >= 1, which holds at small N0 because the eigenvalues of G_s
  are at most n. The gain then errs by about 2^-10.8 (65 dB).
* W and t. With singular values spread evenly in dB over a factor of 100,
  the signal per layer is about n sigma_min^2 / 1.4, and the rounding of W
  and t reaches a layer at about 64 dB and 68 dB.

Together these give about 57 dB at the users at condition number 100,
against the 45 dB target. This figure is an estimate and was not measured.

.. list-table::
   :header-rows: 1

   * - channels (64 antennas, 16 REs, symbols uniform in +-0.5)
     - worst SQNR at the antennas
   * - i.i.d., 4 and 8 layers, and 4 layers on 16 antennas
     - 74.0 dB
   * - condition number 100, 4 and 8 layers, N0 60 dB below the mean
       column energy, 12 groups
     - 74.4 dB

Both rows come from ``make unit-pra_precode`` (seed 3), in which the RTL
matches the bit-exact model on every sample. ``make
unit-pra_precode_reduced`` runs the same cases on the reduced build, with
every group cut to 16 antennas and the 32 and 33 antenna groups left out.
It matches the model on every sample, and its worst SQNR is 71.8 dB over
all its SQNR groups and 80.6 dB at condition number 100 (seed 3). The SQNR
of the top-level run is given in the verification note, "Downlink results".

Outputs saturate when the symbols are too large for the weights. Each
antenna carries about n / 64 of the symbol power, so symbols up to an rms of
about 0.5 leave at least 6 dB of headroom at eight layers.

Storage and order
-----------------

The input store has three slots, each with 8 b words of L lanes for the
channel columns (address col b + block) and 16 words of 256 bits for the
symbol beats (lanes 0 to 7 of each RE). Channel lanes at or above ``n_rx``
are written as zero. A slot is taken by the first beat of a group and held
until its last RE has been issued to the MACs. ``beat_ready_o`` is high
while the slot being filled is free. A close beat ends the fill:

* with ``drop`` set the group was cut in its channel part or has no
  complete RE, the slot is reopened for the next group, and the Gram unit
  drops it as well, so no factor comes for it;
* otherwise the slot is closed with ``re_count`` complete REs (at least
  one), and only those are precoded.

Factors of downlink groups arrive in stream order and pair with the closed
slots in order. A factor is taken as soon as its slot is closed and is
written, with its exponent, into a factor store of one word per slot, so the
precoder never holds the factorization output. The factor of the oldest
slot not yet formed is read from the store in every cycle from one cycle
after the factor is taken or two cycles after the previous launch of the
former, whichever is later, until the launch. The former starts on that slot
in a cycle in which the store reads its factor, once the former is idle and
the W buffer it will write is free. The read is repeated because we do not
know that the register-file macro holds its read data while its read port is
idle, and the platform's model of it does not. When a factor arrives while
the former is idle, the former therefore starts two cycles after the factor
is taken. It then runs the
steps above in this order:
B (n(n+1)/2 cycles per antenna block), the norm pass (the same count), the
norm sum, the reciprocal square root, the scaled factor (one entry a cycle),
and the weight pass (the same count again). The W buffer then passes to the
applier, and the former is free for the next factor.

The applier takes groups in order. For each RE it issues one layer a cycle,
reading one column of W for all antennas and the layer's symbol, and
after the last layer it rounds the L b sums into the output queue. An RE is
issued only when the queue has room for it, so backpressure on
``m_axis_dl`` stalls the applier and never loses a sum. When the last RE of
a group has been issued, its slot and its W buffer are released.

An RE leaves as ceil(n_rx / 32) beats, antennas 0 to 31 first. ``tlast``
is set on the last beat of RE ``re_count`` - 1. ``event_o.re_precoded`` is
asserted in the cycle in which the last beat of an RE is taken.

The factor store is split into 15 banks of 276 bits (the last has 232),
each six register-file macros wide in the synthesized netlist. Every bank
has its own copy (``pra_precode_copy``) of the read enable, the read slot,
the write permission and the write slot, so that no register drives the
address or enable pins of more than six macros. The copies are registered
from the next state of the slot flags and pointers, and ``fact_ready_o`` is
registered from the same next state, so they agree with the slot flags in
every cycle. A bank is declared 32 words deep, the depth of the macro, and
uses the first three words. The write enable of a bank is ``fact_valid_i``
gated by its write permission.

The symbol store and the W buffer RAMs (one per antenna block) are read in every cycle that
follows a cycle in which the applier owns a full W buffer, and not only in
the cycles in which the applier issues. The applier issues only in such
cycles, so every issue finds its read enabled, and the data of the other
reads is not used. Each of these RAMs takes its read enable from a copy
of its own. Each W buffer RAM takes the bank bit of its read address from a
copy of ``apply_bank_q`` and the layer column from a copy of the applier's
column counter, so that the issue strobe, ``apply_bank_q`` and the counter
itself drive no macro pins.

Sharing with the uplink
-----------------------

The ingress, the Gram unit and the factorization take uplink and downlink
groups in stream order. After the factorization, ``pra_core`` sends each
factor to the whitening unit or to the precoder by ``job.downlink``, in
order. An uplink factor goes through a one-entry register in front of the
whitening unit, and a downlink factor goes straight into the precoder's
factor store. The cases are:

* an uplink factor that the whitening unit cannot take (its contexts are
  held by vectors in the engines) waits in the register, and the
  factorization goes on with the next group;
* a second uplink factor then waits in the factorization output, which is
  the shared unit's own limit;
* a downlink factor is always taken at once, so a stalled downlink stream
  holds only the precoder's slots and, through them, the ingress.

A downlink group can still wait for an uplink group ahead of it in the
ingress, the Gram unit or the factorization, and the reverse, because those
units take one group at a time in stream order.

Rates
-----

With n layers, b antenna blocks (1 for ``n_rx`` <= 32, else 2) and g REs,
the three MAC passes issue b n(n+1)/2 cycles each. With the drains between
them, the reciprocal square root and the scaled factor, the former takes
one factor in about 3 b n(n+1)/2 + n(n+1)/2 + 47 cycles. The applier takes
max(n, b) cycles per RE while the stream is ready.

The unit testbench (``make unit-pra_precode``) measures the former with
every factor ready at once and one RE per group:

.. list-table::
   :header-rows: 1

   * - layers
     - 1
     - 4
     - 8
   * - cycles per factor, 64 antennas
     - 54.8
     - 117.2
     - 298.4
   * - cycles per factor, 16 antennas (``make unit-pra_precode_reduced``)
     - 52.0
     - 88.0
     - 192.0

At four layers the factorization (147 cycles a group) sets the downlink
rate. At eight layers the former needs about 298 cycles against the
factorization's 291, so the former sets the rate there.

The downlink rates measured at the top level, by layers and group size, are
given in the verification note, "Downlink results".
