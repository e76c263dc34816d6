Detection
=========

This chapter fixes what every RE's LLRs must be, bit for bit. The search is the
two-stage modified repeated tree search of the thesis "Low-Complexity
Soft-Output Sphere Decoding with Modified Repeated Tree Search Strategy"
(chapter 3), with a hard node budget per RE. The QR unit and the rotation turn
each RE into a triangular problem, the engines search it, and the LLR unit
turns the search result into bytes. The QR arithmetic itself is in the QR
chapter; this chapter starts from the values it delivers.

Levels and symbols
------------------

An RE with NT layers is searched over NT levels. Level 0 is the leaf and level
NT-1 is the root. The QR unit decides which original layer sits at each level
(``perm[k]``), so the level's modulation is that layer's modulation.

Each coordinate of a symbol is an odd integer on a grid of side L (2, 4, 8 or
16 for QPSK, 16-QAM, 64-QAM and 256-QAM). The axis index ``a`` from 0 to L-1
stands for the value ``v(a) = 2a - L + 1``. The modulation's power
normalisation is folded into the channel by the QR unit, so the search never
sees it.

The label of a symbol follows TS 38.211 section 5.1. With n = log2(L) bits per
axis, the I axis carries label bits b0, b2, b4, b6 and the Q axis b1, b3, b5,
b7, the first of each being the sign. For axis bits g0 (sign) to g(n-1), the
axis value is ``(1 - 2 g0) * m`` with

====== =====================================================================
n      m
====== =====================================================================
1      1
2      2 - (1 - 2 g1)
3      4 - (1 - 2 g1) (2 - (1 - 2 g2))
4      8 - (1 - 2 g1) (4 - (1 - 2 g2) (2 - (1 - 2 g3)))
====== =====================================================================

For example the 16-QAM label b0 b1 b2 b3 = 1 0 1 0 is the point (-3, +1).

Inputs to the search
--------------------

Per RE the dispatcher hands an engine the values below. All are integers; a
"Q5.10" value is the integer divided by 2^10.

============ ============================== =================================================
Value        Format                         Meaning
============ ============================== =================================================
ȳ_k          complex, signed Q5.10          Rotated and row-scaled sample of level k
R̄_kj         complex, signed Q5.10          Row-scaled triangle, k < j (``rbar_index``)
w_k          unsigned Q9.7                  Level weight r_kk² / σ², in noise units
f_k          unsigned Q5.11                 Level factor r_kk² / (r_kk² - σ²α²), for the
                                            child order only
T1           8 bits                         Stage-1 cap
b_i          4 bits each                    Counter paths at level i from the root
cap          9 bits                         T1 + T2
Lmax         unsigned Q10.6                 Clip, in LLR units
============ ============================== =================================================

Because w already divides by σ², a path metric is in LLR units, with 6
fraction bits and 24 bits in all. Every metric sum saturates at 2^24 - 1.
This is why Lmax is used unchanged for pruning and clipping on every PRB,
whatever its noise.

Node metric
-----------

The search minimises the ML metric ‖y - Hs‖² / σ², not the regularized one.
The triangle comes from the regularized channel [H; σI], and with it
‖Q1ᴴy - Rx‖² equals ‖y - Hs‖² + σ²‖s‖² up to a constant, so the regularized
metric alone pulls every level of 16-QAM and above towards its inner points.
We take the term back out level by level. In symbol units (s_k = α·x_k for
the grid point x_k), each level adds ``E_max - |s_k|²`` in LLR units, where
E_max is the largest symbol energy of the level's modulation. The term is
never negative and adds the same constant to every complete path, so metrics
stay monotone, radius pruning stays valid and the minimum is the ML point.

A node visit is one evaluation of the formula below and counts one against the
RE's cap, whichever stage issues it.

Centre. For level k below a path x_j (j > k, odd integer coordinates),

``acc = ȳ_k - Σ_{j>k} R̄_kj x_j``

computed exactly with the complex product ``(Rr + jRi)(xr + jxi)``, and each
component is clamped to [-(L+8)·2^10, (L+8)·2^10 - 1] to give the centre c_k
(units 2^-10). The clamp lies four spacings outside the grid's edge points, so
a centre outside the grid keeps its true distance to them unless the point is
already far from every candidate.

Axis term. For an axis value v, ``e = c - v·2^10`` and
``t = min(floor(e² / 2^14), 2^16 - 1)``.

Distance. For a point with axis terms t_re and t_im,
``D = min(t_re + t_im, 2^16 - 1)`` in units of 2^-6.

Energy term. For a point with axis indices a_re and a_im,
``E = ε(a_re) + ε(a_im)`` in units of 2^-6 (LLR units), with
``ε(a) = round(2^6 · α² · ((L-1)² - v(a)²))`` taken from the table below
(α is the modulation's normalisation, 1/√2, 1/√10, 1/√42 and 1/√170).

======== =================================================================
|v(a)|   ε for QPSK, 16-QAM, 64-QAM, 256-QAM
======== =================================================================
1        0, 51, 73, 84
3        -, 0, 61, 81
5        -, -, 37, 75
7        -, -, 0, 66
9        -, -, -, 54
11       -, -, -, 39
13       -, -, -, 21
15       -, -, -, 0
======== =================================================================

Metric. ``inc = ((D · w) >> 7) + E`` and the child metric is
``m = min(PM_parent + inc, 2^24 - 1)``. The root's parent metric is 0. The
increment is computed as it stands, so it is never negative and nothing
cancels.

Child order
-----------

Because of the energy term, the increments of a level are ordered by their
distance from the shifted centre ``c' = c · r_kk² / (r_kk² - σ²α²)``, which
lies further out than c. c' is used only to order the children, and the
metric above is always taken from c. Per component,

``c' = min(max((c · f) >> 11, -2^19), 2^19 - 1)``

with f the level factor from the QR unit (the product is exact and the shift
is a floor). The order is then the Schnorr-Euchner order around c' over a
bounded set. On each axis, with shifted centre component c':

1. ``a0 = min(max(floor((c' + L·2^10) / 2^11), 0), L - 1)`` is the nearest
   index.
2. If ``c' >= v(a0)·2^10`` the zigzag goes up first, otherwise down first. Step
   s = 1, 2, ... then gives a0+s and a0-s in that order, and an index outside
   0 to L-1 is skipped.
3. The first K = min(L, 4) indices of this sequence are the axis candidates
   A[0] to A[K-1]. Their order terms ``t' = min(floor(e'² / 2^16), 2^22 - 1)``
   with ``e' = c' - v·2^10`` never decrease.

The children are the K×K cells (i, j) with I index A_re[i] and Q index
A_im[j], and the order distance of cell (i, j) is
``D'(i, j) = t'_re(i) + t'_im(j)``. Each level keeps a pointer n_i per row i,
all 0 when the level is entered. Row i is eligible when n_i < K and either
i = 0 or n_(i-1) > n_i. The next child is the eligible row with the smallest
D'(i, n_i), the lower i on a tie, and taking it increments n_i. With no
eligible row the level is exhausted. This is the exact order of the K×K set by
D'. Points outside the set are never visited by stage 1.

The order matches the order of the increments up to the rounding of f, t' and
the energy table. Where f saturates (a factor of 32 or more, only possible
when ILL_COND is below 1/31) or c' is clamped, the order is an approximation,
and stage 1 may leave a level one child early. The metrics are exact in every
case.

Stage 1
-------

Stage 1 is a depth-first search with radius reduction. It stops after
min(T1, cap) visits or when the search space is exhausted, and returns the
best leaf so far. Let ``PM[NT] = 0``.

::

  k = NT-1, enter level k, visits = 0, have_leaf = 0
  while visits < min(T1, cap):
      take the next child of level k
      if level k is exhausted:
          if k == NT-1: stop
          k = k+1, continue
      visits += 1, m = child metric
      if have_leaf and m >= radius:
          if k == NT-1: stop
          k = k+1, continue
      if k == 0:
          radius = m, have_leaf = 1, record the path as the best
          if NT == 1: stop
          k = 1, continue
      x_k = child, PM[k] = m, k = k-1, enter level k

Entering a level computes its centre from the current path and resets its
pointers. Because T1 >= NT, the first descent always reaches a leaf, so a
best path exists. With T1 = NT the result is that first leaf, the sorted-QR
SIC point.

The result is the path x̂ with its labels, ``d_ML = radius``, and for every
level k the best path's metric ``P̂_k`` after level k (``P̂_NT = 0``) and its
centre ĉ_k. ``s1_cap_hit`` is set when stage 1 stopped on its cap.

Stage 2
-------

Stage 2 has the threshold ``thr = min(d_ML + Lmax, 2^24 - 1)`` and a minimum
``μ[k][q]``, untouched at the start, for every bit q of every level k. It
visits levels from the root down, i = 1 to NT with k = NT - i:

1. Ranking (no visit). Each of the Q bits of level k gives a candidate: flip
   bit q of x̂_k's label, which moves one axis. Its score is the order distance
   ``t'_re + t'_im`` of that point from the shifted centre ĉ'_k of ĉ_k. The
   min(b_i, Q) candidates with the smallest (score, q) are kept, in that order.
2. Each kept candidate, in order, starts a counter path: level k takes the
   candidate and the levels above keep x̂. Its first visit gives
   ``m = min(P̂_(k+1) + inc, 2^24 - 1)``, with inc from the node metric of
   that point at ĉ_k. Then every level below takes its nearest point, the cell
   (A_re[0], A_im[0]) around its own shifted centre, one visit each, with the
   metric from its own centre.
3. A path is abandoned at the first visit whose metric reaches ``thr``
   (``m >= thr``). A path that reaches level 0 is finished: for every level
   and bit where its label differs from x̂'s, μ is lowered to the path's metric
   if that is smaller (or set, if untouched).

Before every visit stage 2 checks the budget. When the RE's visits have
reached cap, stage 2 stops (``s2_cap_hit``) and the unfinished path changes
nothing. Since each kept candidate at level i costs at most NT + 1 - i visits,
stage 2 never uses more than T2 = Σ b_i (NT + 1 - i) visits.

Per bit, the LLR magnitude before scaling is

* Lmax when μ[k][q] is untouched, and
* ``max(μ[k][q] - d_ML, 0)`` otherwise, which is below Lmax because finished
  paths stay below ``thr``.

A finished path below d_ML is possible when stage 1 stopped on its cap. The
engine flags it (``counter_beat_ml``), and the LLR keeps the stage-1 sign.

Engine result
-------------

The engine returns, per RE, the stage-1 labels, the magnitudes above (16 bits,
Q10.6), the total visit count, ``s1_cap_hit``, ``s2_cap_hit``,
``counter_beat_ml`` and the number of abandoned counter paths. Labels and
magnitudes of levels at or above NT, and of bits beyond a level's modulation,
are 0. ``s1_cap_hit`` is set when stage 1 ended because its visits reached
min(T1, cap), even if the tree would have been exhausted at the next step.
``counter_beat_ml`` is set when a finished counter path is strictly below
d_ML. The abandoned paths are those that reached ``thr``, and a path cut by
the budget is not counted.

LLR bytes
---------

For every bit with magnitude Δ (Q10.6) and output scale S (Q4.4):

``mag = min((Δ·S + 2^9) >> 10, 127)``, then 1 if that is 0.

The byte is ``+mag`` when the stage-1 bit is 0 and ``-mag`` when it is 1.
Bytes of levels at or above NT and of bits beyond a level's modulation are 0. A
magnitude that was cut to 127 counts as an LLR saturation. The LLR unit writes
the bytes in level order; the reorder buffer puts them back in original layer
order through ``perm``.

Erased REs do not enter the engines. Their bytes are all 0 with the erasure
flag set.

Interference mode
-----------------

Interference mode is not built yet, and descriptors with NI > 0 are rejected.
The rules it will follow are fixed here so that the model can be written
ahead of it.

* Only the first N REs of a classification group (its vote window, erasures
  abstaining) are searched with the extended alphabet. The group's later REs
  wait in the RE store until the group's decision and then run with the decided
  alphabet. An RE's LLRs therefore depend only on the input, never on stall
  timing.
* The interferer levels are at the root (modified ordering), and only desired
  levels are counter levels in stage 2.
* At an interferer level the energy term and the level factor use the largest
  symbol energy over the union of the candidate modulations, so that every
  candidate gets the same constant.
* The decision for two candidates is V_I + V_bias against V_II, with I the
  lower order. On a tie, V_I + V_bias = V_II, the lower order is chosen. With
  more candidates, every higher-order candidate is compared with the lowest
  order one in the same way, and the highest-order candidate that beats it
  wins. A window with no votes decides the lowest order.
