Detection algorithm and number formats
======================================

This note fixes the arithmetic that every unit and the bit-exact model share.
Unit notes add their own pipelines and internal formats, but where they touch a
value defined here they follow it exactly. A raw value is the integer held in
the register, and a format sX.Y or uX.Y has Y fraction bits. Rounding is half
up (add half an LSB, then shift right arithmetically) and every narrowing
saturates, unless a rule says otherwise.

Symbols
-------

Layer j carries QPSK, 16-QAM, 64-QAM or 256-QAM (QAM code 0 to 3) with the
Gray mapping of 3GPP TS 38.211, section 5.1. Inside the block a symbol is a
point x of the odd-integer grid, with coordinates from -M to M (M = 1, 3, 7, 15).
A symbol is stored as 8 bits, the I index in bits 7:4 and the Q index in bits
3:0, and a coordinate is 2 * index - 15 for every order. The transmitted
symbol is c_j x with c = 1/sqrt(2), 1/sqrt(10), 1/sqrt(42) and 1/sqrt(170).

A ring is the set of points with one value of ``|x|^2``. The orders have 1, 3, 9
and 32 rings with at most 4, 8, 12 and 16 points. Rings are numbered by
increasing ``|x|^2``, and the points of a ring are numbered counter-clockwise by
angle, starting at the smallest angle in [0, 2 pi).

Bit b of a layer follows TS 38.211 directly. Bit 0 is the sign of I (0 for
positive), bit 1 the sign of Q, and the even and odd bits above them select
the I and Q amplitudes.

Channel, factor and whitening
-----------------------------

H (n_rx by n_layers) and y arrive as s0.15 samples, and the job gives N0 in
the same units squared (n0, u0.32). The group pipeline works on

* G' = H^H H, plus N0 I when the job asks for MMSE loading,
* one even block exponent e per group such that the largest diagonal of
  2^e G' lies in [1/4, 1), so that H_s = 2^(e/2) H, y_s = 2^(e/2) y,
  N0_s = 2^e N0 and G = H_s^H H_s (+ N0_s I),
* a layer order P that puts at depth t the original layer perm[t],
* a lower triangular L' with a positive real diagonal and
  P^T G P = L'^H L', and its inverse M = L'^-1,
* the factor the engines use, L = L' D_p, whose column j is column j of L'
  times c of layer perm[j],
* the whitening matrix A = M^H P^T H_s^H and z = A y_s.

Then ``||y_s - H_s D x||^2 = ||z - L x'||^2 + const``, where x' is x in depth
order, and depth t contributes ``|z_t - sum_{j<=t} l_tj x'_j|^2``. The constellation
scale D never enters G, so mixed QAM orders do not worsen its condition.

The order is V-BLAST. Depth 0 takes the layer with the smallest diagonal of
G_D^-1 = D^-1 G^-1 D^-1, and each later depth applies the same rule to the
layers that remain. The factorization gets it as a min-diagonal pivoted
Cholesky of G^-1 in which each candidate pivot is weighted by 1/c_j^2 before
the comparison. Ties go to the lower original layer index. Downlink groups
are not pivoted.

The pivot floor, the formats of G, L', M and A, and the reciprocal square
root are given in the group-pipeline note. L enters the contexts as s1.22
(pra_pkg LW), M as s8.23, z as s4.19.

Per-group scalars
-----------------

The context of a group holds these values, all in the scaled domain. The
metric format is u8.16 (24 bits).

* N0_s raw in metric units: n0 * 2^(e - 16), rounded.
* Radius r = alpha * n_rx * N0_s. With P = alpha_raw * n_rx * n0_raw and
  s = 24 - e, r_raw = (P + 2^(s-1)) >> s for s > 0 and P << -s otherwise,
  saturated to 2^24 - 1.
* Segment step: (r_raw * seg_recip(l) + 2^15) >> 16, where seg_recip(l) is
  round(2^16 / l) from the constant table in pra_pkg.
* Threshold i of l: t_i = i * step for i < l, and t_l = r exactly.
* MMSE bias of depth t: zero without loading, otherwise
  (N0_s_raw * c2(perm[t]) + 2^19) >> 20 with c2 = 524288, 104858, 24966 and
  6168 for QPSK to 256-QAM (c^2 as u0.20).
* LLR scale S = gain / N0_s per raw metric unit, held as a 16-bit mantissa
  in [2^15, 2^16) and a signed exponent, value = mant * 2^(exp - 15).
  It is formed with the factorization's reciprocal square root, as the
  group-pipeline note describes, within 2^-12 relative of the exact value.

Path metric
-----------

The engine keeps every metric as u8.16 and every addition saturates at
2^24 - 1. For a survivor with metric Gamma at depth t:

#. P_c = z_t - sum_{j<t} l_tj x_j is formed exactly (the products are shifts
   and adds of odd integers) at 22 fraction bits, then rounded to s5.18
   (24 bits). This is Pc.
#. q = l_tt * Pc, rounded to 18 fraction bits (two 32-bit signed parts).
#. pc2 = Pc.re^2 + Pc.im^2, rounded to 16 fraction bits.
#. For each reached ring k with ``|x|^2`` = rho2_k, ring_k = l2 * rho2_k rounded
   to 16 fraction bits, where l2 = l_tt^2 rounded to 20 fraction bits.
#. For a point x, cross = 2 * (q.re * x.re + q.im * x.im), exact at 18
   fraction bits from shifts and adds, then rounded to 16 fraction bits.
#. delta = pc2 + ring_k - cross, taken as 0 if negative, and the child metric
   is Gamma + delta.

A child passes when its metric is at most the current radius. The nearest
point of a survivor is found per coordinate by comparing Pc with l_tt times
the even integers between -M and M, exactly. A value on a boundary goes to
the upper point.

Tree search
-----------

The order in which children reach the sorters depends only on the data,
never on stalls, so the bit-exact model can follow it without cycle timing.
The CORDIC that gives ``|Pc|`` and its angle, and the ring reach test built on
it, are given bit-exactly in the extend note. The rules that shape the result
are:

* Survivors of one attempt are dealt in fetch order to the PS blocks in turn,
  survivor n to block n mod 8. A PS block extends one survivor at a time.
* A PS block has two PSK units, A (outward) and B (inward). Let k0 be the
  lowest ring whose radius l_tt * sqrt(rho2_k) is at least ``|Pc|``, or the
  number of rings if there is none. Unit A takes rings k0, k0 + 1, ... and
  unit B takes rings k0 - 1, k0 - 2, ... Each unit stops at its first ring
  that fails the reach test, ``(|Pc| - l_tt sqrt(rho2_k))^2 <= r - Gamma`` as the
  extend note computes it.
* On a ring of n points a unit starts at the point nearest in angle to Pc
  (point p0), then examines p0 + 1, p0 - 1, p0 + 2, p0 - 2 and so on
  (indices mod n). The plus side takes at most n / 2 points and the minus
  side at most n / 2 - 1, so every point is examined once. A side stops
  after its first point that fails the radius, and p0 failing does not stop
  either side. When one side has stopped the other goes on alone.
* The block emits its children in the order A1, B1, A2, B2, ..., where An is
  unit A's n-th examined point, skipping points that fail. When one unit has
  finished, the other's points follow alone. Every child of one survivor
  leaves before any child of the next survivor of the block.
* At the entry stage the root (metric 0, Pc = z_t) is the only survivor and
  ring k goes to PSK unit k mod 16, which is unit A of PS block (k mod 16) / 2
  for even k mod 16 and unit B for odd. A unit with two rings (256-QAM) takes
  the lower ring first. The reach test still applies to every ring, and a
  unit skips a ring that fails it.
* Each PS block writes only its own sorter, one child a cycle at most.
* In nearest-point mode the stage's one survivor goes to PS block 0, which
  stores its nearest point only.

Approximate sort
----------------

A sorter bank has l segments of floor(64 / l) entries. A child goes to the
lowest segment i with metric <= t_i (metric 0 goes to segment 1). If that
segment is full it goes to the first segment above i that is not full. If
there is none it is dropped and counted. Within a segment, entries keep
their write order.

The next stage, or the LLR unit, fetches segment by segment. Within segment
i it takes entry 0 of banks 0 to 7 (each bank that holds one), then entry 1
of banks 0 to 7, and so on, and stops when it has K paths. This fetch order
numbers the survivors of the next depth.

Empty depth, retry and fallback
-------------------------------

An attempt is empty when no child of any survivor passes the radius. The
stage then doubles the vector's radius and step (saturating) for the rest of
its tree, counts a retry and fetches the same survivors again in the same
order. If the second attempt is also empty, the stage counts a fallback and
stores one child, the nearest point of the best fetched survivor (lowest
metric, first in fetch order on a tie), whatever its metric. The vector is
then in nearest-point mode. Each later depth extends its single path by the
nearest point only. Whenever a nearest point is stored, at any depth
including the last, the vector's radius becomes that child's metric plus the
original radius r (saturating), and the step is recomputed from it with
seg_recip, before the sorter places the child or the LLR unit uses the
radius.

LLRs
----

The LLR unit reads the final banks in fetch order, at most K leaves. For each
leaf it forms Gamma' = Gamma - sum_t bias_t * ``|x_t|^2`` as a signed value. It
keeps the best Gamma' (first in order on a tie) and, for every bit, the best
Gamma' with that bit at 0 and at 1. A hypothesis that no leaf shows is filled
by the job's mode:

* clamped: the vector's current radius minus the bias term of the best leaf,
  so the fill is never below the best leaf;
* worst: the largest Gamma' held anywhere in the table, as in the reference
  paper (Breadth-First Tree Search MIMO Signal Detector Design and VLSI
  Implementation, section III-B), so a single leaf gives zero LLRs.

For bit b, d = Gamma'_b1 - Gamma'_b0 and p = d * mant. With sh = 15 - exp,
the LLR is (p + 2^(sh-1)) >> sh for sh > 0 and p << -sh otherwise, then
saturated to [-127, 127]. A positive LLR means bit 0. LLRs leave in original
layer order, layer by layer, bits b0 upward, packed without gaps.
