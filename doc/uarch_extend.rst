Path extension microarchitecture
================================

``pra_extend`` extends the survivors of one depth stage. It contains one PC
block (``pra_pc``), a dealer and ``Cfg.ps_blocks`` (8) PS blocks
(``pra_ps``), each with two PSK units (``pra_psk``), unit A walking outward
and unit B walking inward. Each PS block writes its own sorter. The
arithmetic and the child order follow the detection algorithm note, and this
note fixes the parts that it leaves to us: the CORDIC, the ring reach test,
the start point on a ring, the nearest-point search and the attempt report.
The RTL produces children in exactly the order of the algorithm note, so a
model needs no cycle timing.

Ports
-----

Parameters are ``Cfg`` (``pra_cfg_t``), ``vec_t`` (``pra_stage_vec_t``),
``surv_t`` (``pra_surv_t``) and ``child_t`` (``pra_child_t``). P is
``Cfg.ps_blocks``, and ``Cfg.psk_per_ps`` must be 2. ``CountW`` (16) is in
``pra_extend_pkg``.

=====================  ===  ==================  ===================================
port                   dir  type                meaning
=====================  ===  ==================  ===================================
``clk_i``              in   logic               clock
``rst_ni``             in   logic               asynchronous reset, active low
``vec_valid_i``        in   logic               stage vector of one attempt
``vec_i``              in   ``vec_t``
``vec_ready_o``        out  logic
``surv_valid_i``       in   logic               survivor, ``last`` on the final one
``surv_i``             in   ``surv_t``
``surv_ready_o``       out  logic
``child_valid_o``      out  logic [P-1:0]       child or eoa beat, per PS block
``child_o``            out  child_t [P-1:0]
``child_ready_i``      in   logic [P-1:0]
``report_valid_o``     out  logic               attempt report, one cycle, no ready
``report_vid_o``       out  logic               vid of the attempt
``report_children_o``  out  logic [CountW-1:0]  children passed in the attempt
``report_examined_o``  out  logic [CountW-1:0]  points examined in the attempt
=====================  ===  ==================  ===================================

The stage vector of an attempt must be accepted before its first survivor.
It is held per vid, the stage context of the vector (0 to 3), so the next
vectors can be sent while the current one is still being extended. A vector for vid v must not be sent between the first
survivor of an attempt of v and that attempt's report (an assertion checks
this). ``vec_ready_o`` is low for 9 cycles after each accepted vector while
the per-vector tables are formed, and a survivor of v waits at the input
until the tables of v are ready. All ready outputs are low until edge E of
the interface note (Reset).

Survivors of one attempt arrive in fetch order and end with ``last``. The
root of an entry stage is one survivor with ``last`` set. Children leave with
the parent symbols, the new symbol at index ``depth`` and the new metric.
Each PS block ends every attempt with one eoa beat (``eoa`` set, the vid, a
zero path), after its last child of that attempt. The report follows the
last eoa beat of the attempt to be accepted by two cycles (an eoa beat taken
at edge e gives ``report_valid_o`` high after edge e + 2).

Formats
-------

Raw values follow the algorithm note. These are added here.

==============  ===========  ====================================================
value           format       rule
==============  ===========  ====================================================
``l``           u1.22        ``row[depth].re``, taken as 0 when negative (``row[depth].im`` is not used)
``l2``          u2.20        (l * l + 2^23) >> 24
``Pc``          s5.18        as the algorithm note
``q``           s6.18        (l * Pc + 2^21) >> 22 per part, held in 25 bits
``pc2``         u12.16       (Pc.re^2 + Pc.im^2 + 2^19) >> 20, never saturated
``ring_k``      u11.16       (l2 * rho2_k + 8) >> 4
``mag``         u7.12        CORDIC magnitude of Pc
``theta``       u0.16 turn   CORDIC angle of Pc, 2^16 units per turn
``R_k``         u7.12        (l * S_k + 2^25) >> 26, S_k = round(sqrt(rho2_k) * 2^16)
``D``           s8.16        r - Gamma
==============  ===========  ====================================================

The constants S_k, the ring points and the sector bounds are in
``pra_ring_table``, which ``syn/gen_ring_table.py`` generates.

The algorithm note gives q two 32-bit parts. Because l < 2 and
``|Pc|`` <= 32, ``|q|`` < 64 always holds, so we keep q in 25 bits
without saturation and lose no value (an assertion in the PC block checks
it). The same bound sets the walk widths. The odd multiples up to 15q fit
29 bits, S fits 30 bits, and S plus the loop bias fits 32 bits.

CORDIC
------

The CORDIC runs in vectoring mode on the first quadrant and has 12
iterations. The pipeline takes iterations 0 and 1 together and the others
one per stage, with the results defined by these steps.

#. x_0 = abs(Pc.re) << 2 and y_0 = abs(Pc.im) << 2 (20 fraction bits, signed 30
   bits), z_0 = 0 (signed, 2^20 units per turn).
#. For i = 0 to 11: when y_i >= 0, x_{i+1} = x_i + (y_i >>> i),
   y_{i+1} = y_i - (x_i >>> i), z_{i+1} = z_i + A_i. Otherwise the signs of
   the three updates are reversed. The shifts are arithmetic, so they round
   toward minus infinity.
#. A_i = round(2^20 * atan(2^-i) / (2 pi)), which is 131072, 77376, 40884,
   20753, 10417, 5213, 2607, 1304, 652, 326, 163 and 81.
#. The angle is placed in its quadrant, with Pc.re < 0 and Pc.im < 0 as the
   sign tests: t = z_12 for re >= 0 and im >= 0, 2^19 - z_12 for re < 0 and
   im >= 0, 2^19 + z_12 for re < 0 and im < 0, and 2^20 - z_12 otherwise,
   all modulo 2^20. Then theta = ((t + 8) >> 4) mod 2^16.
#. The gain is removed with one product. mag = (x_12 * 39797 + 2^23) >> 24,
   where 39797 is round(2^16 * prod 1/sqrt(1 + 2^-2i)) over the 12
   iterations.

Pc = 0 gives a defined angle through the same steps.

The pipeline does not carry z. Each stage keeps its direction bit (y_i >= 0,
and b >= a for iteration 1), and the last stage forms z_12 = A_0 - (A_1 +
... + A_11) + 2 (the sum of A_i over the directions that were taken up),
which is the same value.

Iterations 0 and 1 need no shifted remainder, so they are formed in one
stage without changing any result. With a = abs(Pc.re) and b = abs(Pc.im),
y_0 >= 0 always, so x_1 = 4 (a + b) and y_1 = 4 (b - a) are even and both
shifts of iteration 1 are exact. When b >= a, x_2 = 2 a + 6 b,
y_2 = 2 b - 6 a and z_2 = A_0 + A_1. Otherwise x_2 = 6 a + 2 b,
y_2 = 6 b - 2 a and z_2 = A_0 - A_1. The stage forms both pairs from the
absolute values and the compare b >= a selects one.

Ring reach test and k0
----------------------

For a survivor with D = r - Gamma, ring k is reached when D >= 0 and
(mag - R_k)^2 <= D * 2^8, in exact integers. The hardware forms
s = floor(sqrt(D * 2^8)) once per survivor and tests
mag - s <= R_k <= mag + s, which is the same test. Because R_k never
decreases with k, the reached rings form an interval, and the PC block hands
a slot its two ends (the first reached ring and one past the last) instead of
a mask of 32 bits. An assertion compares the interval with the mask of the
test above.

The test also applies at the saturated radius 2^24 - 1. Every point of a
reached ring then passes, because its metric is clamped to the radius, but a
ring outside the interval is not walked. A point of such a ring has an
unclamped metric above the radius, so the attempt can examine fewer points
than the survivors have in the constellation.

The restoring square root keeps 32 bits of remainder only in its first step.
After step i the remainder is below 2^(32 - i), which we checked for every
D from 0 to 2^24 - 1, so the upper bits are cleared and dropped by synthesis.

k0 is the number of rings of the order with R_k < mag. Because R_k never
decreases with k, this is the lowest ring with R_k >= mag, or the number of
rings when there is none. Unit A takes rings k0, k0 + 1, ... and stops at the
first ring that is not reached or at the last ring. Unit B takes rings
k0 - 1, k0 - 2, ... and stops at the first ring that is not reached or after
ring 0.

Start point
-----------

A ring with n points has m = n / 4 points in the first quadrant, with angles
phi_0 < ... < phi_{m-1} in (0, pi/2). Point j of quadrant Q (Q = 0 to 3, by
the points' quarter turns) is ring point Q * m + j, so the numbering matches
the algorithm note. The ring is symmetric about every quadrant's diagonal,
so the sector of point j within its quadrant is bounded by the mid angles
b_j = round(2^14 * (phi_j + phi_{j+1}) / pi) for j < m - 1, with 2^14
units per quarter turn, rounded half up (no bound lies near a tie).

With Q = theta[15:14] and a = theta[13:0], the start point is p0 = Q * m +
j0, where j0 counts the bounds b_j with a >= b_j. A value on a bound thus
goes to the counter-clockwise point.

Walk
----

A unit walks each of its rings as the algorithm note says: p0, then p0 + 1,
p0 - 1, p0 + 2, ... with at most n / 2 points on the plus side and n / 2 - 1
on the minus side, each side stopping after its first failing point. With
S = q.re * x.re + q.im * x.im at 18 fraction bits, cross = (S + 1) >> 1
(the algorithm note's rounding), delta = max(0, pc2 + ring_k - cross) and
metric = min(Gamma + delta, 2^24 - 1). A point passes when metric <= r. The
loop tests this as S + bias >= 0 with bias = 1 - 2 * (pc2 + ring_k - D) and
D >= 0, or passes every point when r = 2^24 - 1, which is the same test.

Root
----

When the stage vector has ``root`` set, the root survivor goes to every PS
block. Ring k is walked by PSK unit k mod 2P, which is unit A of block
(k mod 2P) / 2 when k mod 2P is even and unit B otherwise. A unit walks its
rings in increasing order and skips, without stopping, a ring that is not
reached. k0 is not used.

Nearest-point mode
------------------

When the stage vector has ``nearest`` set, the one survivor goes to PS block
0, whether ``root`` is set or not. Per coordinate c, with M the largest coordinate, x_c = -M + 2 n_c, where
n_c counts the even integers e in -(M - 1), ..., M - 1 with
Pc.c * 2^4 >= l * e (exact, 22 fraction bits). The child gets the metric of
the walk formula with rho2 = x.re^2 + x.im^2, without a radius check. The
attempt counts one examined point and one child, and every other PS block
sends only its eoa beat.

Attempt report
--------------

Each PS block counts, per attempt, the points it examined (failing points
included) and the children it sent. A block's counts are taken when its eoa
beat is accepted, and the report carries the sums over all P blocks.
``report_children_o`` is 0 exactly when the attempt is empty.

Pipelines
---------

The PC block takes one survivor a cycle.

=========  =======================================================
stage      work
=========  =======================================================
S0         input register, vector tables of the vid
S1         row of the context, D
S2         four partial sums per part, each of two depths
S3         Pc at 22 fraction bits plus the rounding term
S4         Pc shifted and saturated to s5.18
S5         CORDIC iterations 0 and 1
S6 to S15  CORDIC iterations 2 to 11
S16        angle from the directions, mag as one product with the
           rounding term, l, 3 l, 5 l, 7 l and the QAM order for S17
S17        q, pc2, nearest point, mag - s, mag + s, the R_k compares
           and the reached interval
S18        k0 and D again, token to the dealer
=========  =======================================================

S2 forms each term l_tj x_j with x_j = +-(2k + 1) as the row u and the rows
2u, 4u and 8u gated by the bits of k, with u = l_tj for a positive product
and u = ~l_tj otherwise, plus 2k + 1 for a negative product (so that
-l (2k + 1) = ~l (2k + 1) + 2k + 1). A partial sum is then one carry-save tree and
one adder, and S2 registers 8 partial sums instead of 28 terms. S1
registers the row of the context first, because the select of the context
sits behind the fanout of ``vid_q[0]``, and S16 registers the vector values
that S17 needs for the same reason. Pc is
carried from S4 to S16, which takes 48 bits a stage where q, pc2 and the
nearest point took 86. pc2 comes from a squarer that takes every cross
product once, with x^2 = a^2 + s (2a + 1) for the sign s and a = x ^ s.

S16 adds 2^23 as one more partial product of the gain multiply, so mag
leaves the product's final adder. The integer square root runs beside the
CORDIC. It forms its first two result bits together in S2, where the
partial remainder is still narrow, and one bit a stage from S3 to S16. D is
formed again in S18 from the vector's radius and the survivor's metric, so
it is not carried beside the square root. The
arithmetic of every value is the one defined above, so the children and
their order do not depend on the pipeline depth. S2, S16 and S17 carry the
most logic (see the synthesis note for their slack).

The dealer writes survivor n of an attempt into the next survivor slot of
block n mod P and waits while that slot is taken, so stalls never change the
dealing. A PS block has three slots and no queue in front of them. After the
last survivor the dealer places an eoa token in every block, in a cycle when
all of them have a free slot. A root survivor and the eoa token go to every
block at once, and a nearest-mode survivor to block 0.

A slot holds the survivor's setup values, its path, its vid and q. The
values of the stage vector (root, nearest, the saturated radius, depth, QAM
order and l2) are not copied into the slot. The PC block offers its tables of
all four contexts, and a slot reads them by its vid. No vector can replace
them while a survivor of its vid is in a slot, because the next vector of a
vid waits for the report of the attempt. The table setup forms l^2 on its
first ring multiplier in the cycle after the last round, and l2 is written
one cycle after the tables are marked ready. A survivor is dealt at least 19
cycles after it is accepted, and an assertion checks that l2 is written by
then. In nearest mode the nearest symbol is sent in the top byte of theta,
which that mode does not use.

A slot is freed when the merger has taken both end markers of its survivor,
so each unit can run up to two survivors ahead of the merger. Each PSK unit
has a ring setup pipeline of four stages (ring choice, sector bounds and
start point, the ring energy, the queue write) that runs ahead of its walk
into a four-entry descriptor queue. The energy pc2 + ((l2 * rho2 + 8) >> 4)
is formed as (16 pc2 + l2 * rho2 + 8) >> 4, which is the same value from one
product and one adder. A descriptor carries the ring number rather than its
points. When the walk loads a descriptor it looks up the ring's points and
forms the loop bias from the slot's margin, and it copies the slot's q.

A ring is symmetric about the diagonal, so its first-quadrant points
(a_0, b_0), ..., (a_{m-1}, b_{m-1}) have b_j = a_{m-1-j}. The table holds
only the a_j. A point of an odd quadrant swaps its parts, so it reads index
m - 1 - j for the real part and j for the imaginary part, and a point of an
even quadrant the other way round. The nearest point is a ring of one point
in its own quadrant. ``syn/gen_ring_table.py`` stops when a ring is not
symmetric.

The walk has a select cycle and a compare cycle. The select cycle picks the
point and multiplies each part of q by the magnitude of the point's
coordinate (an odd number up to 15), inverting the product for a negative
coordinate. The compare cycle adds the two terms to the ring bias in one
carry-save level and one adder and tests the sign. The plus and minus sides
of a ring are independent chains, so we select a point of one side while the
previous point, of the other side, is in its compare cycle. A side is never
selected while its own last point is being compared, so each side still
closes its loop in two cycles. The select waits one cycle when the next
point depends on the compare in flight, which happens when one side has
stopped and at the end of a ring. The order of the examined points is the
one of the algorithm note in every case. Two more stages form the
increment, clamped at 2^24 - 1, which is written into the result queue.
Because Gamma is never negative, this clamp gives the same saturated metric
as a clamp at 2^24. The compare sum already holds S + 1 - 2 energy + 2D, so
the first of the two stages takes 2 energy - S from it and from 1 + 2D,
which the walk keeps beside the bias. The merger adds Gamma
to the increment with saturation, once per PS block.

A unit writes only its passing points into its result queue (six
entries), each with its point number n within the survivor (1 for the first
examined point), followed by one end marker per survivor that carries the
number of points examined. Failing points are counted and dropped. The
merger takes one entry a cycle, or both end markers together. While both
units are still on a survivor, it takes A's child when its n is not larger
than B's, and B's child otherwise, which restores the order A1, B1, A2, B2,
... of the examined points. Once one unit's end marker is taken the other
unit's children follow alone. The merger waits while the child it needs is
not yet queued. Passing children go to the child output register, and the
examined counts of the end markers are summed into the attempt report.

Latency and throughput
----------------------

=====================================================  ==================
item                                                   value
=====================================================  ==================
survivor accepted to token dealt                       19 cycles
token dealt to its first point selected                7 cycles
point selected to child valid at the output            5 cycles
survivor accepted to first child valid, idle stage     31 cycles
survivors taken by the PC block                        1 a cycle
points examined by one PSK unit, both sides open       up to 1 a cycle
points examined by one PSK unit, one side open         1 every 2 cycles
children and end markers taken by the merger           1 a cycle
=====================================================  ==================

Cycle counts run from the accepting clock edge to the edge after which the
output is valid, with the vector tables ready and no backpressure. A ring
switch costs one select cycle, in which the last compare of the ring
decides that the ring is done and the next descriptor is loaded. Failing
points never reach the merger, so a PS block is limited by its busier unit
and by its number of children, not by the points it examines. A unit never
takes more than two cycles per examined point, so the worst case of one
point every two cycles still bounds a survivor.

Assertions
----------

* No survivor gets a duplicate child, in a PS block and, for the root, over
  all PS blocks.
* Every child outside nearest-point mode has a metric at most the radius of
  its attempt.
* Child beats are stable while valid and not ready, and so must be the stage
  vector and survivor inputs.
* Points examined per survivor never exceed the constellation size.
* No queue overflows or underflows, and no stage vector overwrites a vid in
  use.

Not built yet
-------------

The parts of the engine redesign below are specified but not in the RTL.
The tables of four contexts are built, and so is the report queue of four in
every PS block, one per context, because a block that is quick with its eoa
beats can run that far ahead of the slowest one.

* The stage vector is sent once per vector, and an attempt word (context,
  radius, nearest) comes with the start of every attempt, without a ready.
* Nearest-point mode is selected per attempt from the attempt word, because
  a fallback turns it on between two attempts of one context. A
  nearest-point attempt then reports exactly one child and one examined
  point, and an assertion checks it.
* ``pass_o[c]`` is high in the cycle after a compare in which a point of an
  attempt of context c passed, so the stage can release its input bank
  before the child reaches the sorter.
* A survivor of context c waits only 4 cycles after its stage vector,
  because the ring radii are needed no earlier than S17.
