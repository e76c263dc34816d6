QR unit
=======

The QR unit turns the channel of one group (NR = 4 or 8 receive antennas by up
to four layers) into the triangular problem that the search and the rotation
need. We fold each layer's power normalisation into its channel column, build
the Gram matrix of the regularized channel ``[H'; σI]``, and take its LDL
decomposition with sorting, ``G(perm) = Uᴴ D U``. The results are the level
order ``perm``, the row-scaled triangle ``R̄ = U``, the level weights
``w_k = r_kk² / σ²`` and the filter ``F = D⁻¹ U⁻ᴴ Pᵀ H'ᴴ`` that the rotation
applies to every RE of the group, so that ``ȳ = F y`` is Q1ᴴy with row k
scaled by 1/r_kk. No step divides. Every reciprocal comes from a reciprocal
square root by digit recurrence, squared.

Everything below is integer arithmetic and is exact to the bit. Every
intermediate value fits in a signed 64-bit integer, and no right shift is
longer than 46 bits. The one exception is the left shift of step 18, which
can be long when a mantissa saturates, so a model should saturate before it
shifts there.

Inputs and outputs
------------------

=============== ============================== ====================================================
Value           Format                         Source or destination
=============== ============================== ====================================================
NR              4 or 8                         8 when ``group.nr8`` is set, 4 otherwise
h[r][l]         complex, signed 16-bit         ``group.h``, antenna r, original layer l
σ²              unsigned 32-bit                ``group.sigma2``, squared input LSBs
NT, NS          3 bits each                    ``jp_cfg[group.slot].nt``, ``.ns``
mod[l]          ``mod_e``                      ``jp_cfg[group.slot].mod[l]``
order_modified  1 bit                          ``jp_cfg[group.slot].order_modified``
ILL             unsigned Q8.8                  ILL_COND register
perm[k]         2 bits                         original layer at level k, level 0 is the leaf
filt[k][r]      complex, signed 16-bit         F, mantissa of row k, antenna r
filt_exp[k]     6 bits                         s_k, right shift of row k in the rotation
rbar[i]         complex, signed Q5.10          R̄_kj, k < j, i = ``rbar_index(k, j)``
weight[k]       unsigned Q9.7                  w_k
factor[k]       unsigned Q5.11                 f_k, the level factor of the child order
erase           6 bits                         input bits, plus ERASE_ILL_COND and ERASE_NUMERIC
=============== ============================== ====================================================

``slot``, ``last``, ``nr8``, ``symbol``, ``prb`` and ``sub`` are copied from
the group. Below, n = NT (1 to 4, as the field check guarantees), and only
layers l < n and levels k < n are "in use". Every antenna index r runs from 0
to NR - 1. Entries of ``h`` for layers l ≥ n or antennas r ≥ NR are ignored,
and ``filt[k][r]`` is 0 for r ≥ NR. At NR = 4 every step is the one of the
four-antenna unit, so a group at NR = 4 gives the same results bit for bit.

Notation
--------

All values are mathematical integers. The widths given are large enough, and no
value wraps.

* ``x >> s`` is floor(x / 2^s) and ``x << s`` is x · 2^s, for any sign of x.
* ``rnd(x, s)`` is ``(x + 2^(s-1)) >> s`` when s > 0, x when s = 0, and
  ``x << -s`` when s < 0.
* ``sat(x, W)`` clamps x to [-2^(W-1), 2^(W-1) - 1]. A value "saturates" when
  the clamp changes it.
* ``bitlen(x)`` for x ≥ 0 is the number of bits of x (0 for 0, 1 for 1, 16 for
  32768).
* Complex operations act on the real and imaginary parts separately, except
  products, which are exact: ``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``.
  conj negates the imaginary part.

Two helpers are used several times.

``norm(x)`` for an integer x ≥ 1 gives a 16-bit mantissa and an exponent: with
L = bitlen(x), ``m = x << (16 - L)`` when L ≤ 16 and ``m = x >> (L - 16)``
otherwise, and ``e = L - 16``. Then 2^15 ≤ m < 2^16 and x ≈ m · 2^e.

``recip(m)`` for 2^15 ≤ m < 2^16 is the reciprocal through the reciprocal
square root. ρ is the largest integer with ``ρ² · m ≤ 2^46`` (equivalently the
integer square root of floor(2^46 / m)), so 32768 ≤ ρ ≤ 46340. The result is
``q = (ρ · ρ) >> 15``, with 2^15 ≤ q < 2^16, and 1/x ≈ q · 2^(-31 - e). In
hardware ρ comes from a digit recurrence: bit 15 of ρ is always 1, and bits 14
down to 0 are each kept when the trial value still satisfies ``ρ² · m ≤ 2^46``.

Constants
---------

Each modulation's normalisation α is split into a mantissa ā and a power of two
e, with ``ā = round(2^(16+e) · α)`` and ``β = round(2^(16+2e) · α²)``.

=========== ======= === ======= =======
Modulation  α       e   ā       β
=========== ======= === ======= =======
QPSK        1/√2    0   46341   32768
16-QAM      1/√10   1   41449   26214
64-QAM      1/√42   2   40450   24966
256-QAM     1/√170  3   40211   24672
=========== ======= === ======= =======

Below, e_l, ā_l and β_l are those of ``mod[l]``.

Scaled channel
--------------

1. Block shift. For a 16-bit component x let ``nb(x) = 15 - bitlen(x)`` when
   x ≥ 0 and ``15 - bitlen(-x - 1)`` when x < 0 (the redundant sign bits).
   b is the minimum of nb over the real and imaginary parts of every h[r][l]
   with r < NR and l < n, so 0 ≤ b ≤ 15 (b = 15 for an all-zero channel).
2. Grid shift. ``k0 = min(e_l)`` over l < n, and ``c = b + k0``.
3. Scaled channel. For r < NR and l < n,
   ``h'[r][l] = rnd((h[r][l] << b) · ā_l, 16 + e_l - k0)`` per component.
   Every component fits in 16 signed bits (its magnitude is at most 23170),
   and h' is the channel in grid units times 2^c: ``h' ≈ h · α_l · 2^c``.

Regularized Gram matrix
-----------------------

4. Gram. For l ≤ m < n, ``A[l][m] = Σ_{r<NR} conj(h'[r][l]) · h'[r][m]``
   exactly. Each antenna adds less than 2^30 to the real diagonal, so the
   diagonal is below 2^32 at NR = 4 and below 2^33 at NR = 8, and every
   off-diagonal component is below 2^32 and 2^33 in magnitude. The sum of eight
   rows takes one bit more than the sum of four, and the rules below do not
   change with NR because they are relative to the largest diagonal.
5. Noise. For l < n, ``v[l] = (σ² · β_l) << (2c - 2e_l - 16)`` (a right shift,
   so a floor, when the amount is negative). This is σ² α_l² in the units of A,
   below 2^63.
6. Block normalisation. ``Lg = bitlen(max over l < n of (A[l][l] + v[l]))``,
   which is at least 1 (with an all-zero channel, b = 15 makes v positive).
   With ``z = 30 - Lg``:

   * ``g[l][l] = (A[l][l] + v[l]) << z``,
   * ``g[l][m] = A[l][m] << z`` for l < m, per component,
   * ``v̂[l] = v[l] << z``,

   where a negative z is a right shift (floor). Now 2^29 ≤ max g[l][l] < 2^30,
   and every off-diagonal component is below 2^30 in magnitude. Only the upper
   triangle is stored. The element at row a and column b of the Hermitian
   matrix is ``g[a][b]`` for a ≤ b and ``conj(g[b][a])`` for a > b, and
   ``g(a, b)`` denotes it below.

Sorted decomposition
--------------------

The decomposition removes one column per level, starting with level 0. The set
S holds the columns not yet taken, initially {0, ..., n-1}.

For k = 0 to n - 1:

7. Pivot. The candidates are S, except that with ``order_modified = 1`` and
   k < NS they are the members of S below NS. ``p = perm[k]`` is the candidate
   with the smallest g[p][p] (signed), the lower index on a tie. Remove p from
   S.
8. Ill-conditioning. The level is ill-conditioned when
   ``256 · g[p][p] ≤ (256 + ILL) · v̂[p]``. This is r_kk² - σ²α² ≤ ILL · σ²α²
   with both sides scaled alike, so it does not depend on the noise level. An
   all-zero column keeps ``g[p][p] = v̂[p]`` exactly and is always flagged,
   even when v̂ rounds to 0 or ILL = 0.
9. Reciprocal. ``d_k = max(g[p][p], 1)``, ``(m_k, e_k) = norm(d_k)``,
   ``q_k = recip(m_k)``. Note that -15 ≤ e_k ≤ 15.
10. Row of U. For every j in S, per component,
    ``ū[k][j] = sat(rnd(g(p, j) · q_k, 15 + e_k), 22)``, which is
    g(p, j) / d_k in Q5.16. A saturated ū sets ERASE_NUMERIC.
11. Schur update. For every pair i ≤ j in S:

    * ``t = conj(g(p, i)) · ū[k][j]`` exactly,
    * ``g[i][j] = sat(g[i][j] - rnd(t, 16), 32)`` per component, where for
      i = j only the real part is computed and the imaginary part stays 0.

    A saturated g sets ERASE_NUMERIC.

Levels k ≥ n take no column: perm[k] = 0.

Triangle and weights
--------------------

12. R̄. For k < j < n, ``rbar[rbar_index(k, j)] = sat(rnd(ū[k][perm[j]], 6), 16)``
    per component, Q5.10. A saturated R̄ sets ERASE_NUMERIC. Every other
    entry of ``rbar`` is 0.
13. Noise reciprocal. ``(m_σ, e_σ) = norm(σ²)``, ``q_σ = recip(m_σ)``.
14. Weights. For k < n, ``weight[k] = min(rnd(d_k · q_σ, 54 + 2c + e_σ - Lg), 65535)``.
    The shift amount always lies between 5 and 46. A weight held at 65535 is not an
    erasure, because at that SNR the LLRs clip anyway. ``weight[k] = 0`` for
    k ≥ n.

    Step 14a, level factor. With p = perm[k] and g[p][p] the pivot value of step 7,
    ``δ_k = g[p][p] - v̂[p]``, which is r_kk² - σ²α² in the units of g. When
    δ_k ≥ 1, ``(m_δ, e_δ) = norm(δ_k)``, ``q_δ = recip(m_δ)`` and
    ``factor[k] = min(rnd(d_k · q_δ, 20 + e_δ), 65535)``, which is
    d_k / δ_k in Q5.11 (the shift lies between 5 and 34). When δ_k ≤ 0,
    ``factor[k] = 65535``; such a level is ill-conditioned at every ILL_COND.
    A factor held at 65535 is not an erasure, because it only orders the
    children. ``factor[k] = 0`` for k ≥ n.

Filter
------

The filter rows come from forward substitution through the quantized triangle,
in units of h'.

15. Forward substitution. For k < n and every antenna r < NR, per component,

    ``E[k][r] = sat(conj(h'[r][perm[k]]) - rnd(Σ_{j<k} conj(R̄_jk) · E[j][r], 10), 18)``

    where R̄_jk is the Q5.10 value of step 12 and the sum is exact. A
    saturated E sets ERASE_NUMERIC.
16. Scale. ``P[k][r] = E[k][r] · q_k`` for r < NR, per component (at most 34
    bits signed).
17. Row exponent. ``M_k`` is the largest magnitude among the real and imaginary
    parts of P[k][0..NR-1]. The row shift is
    ``s_k = min(max(Lg + e_k - c - 9 - (bitlen(M_k) - 14), 0), 63)``
    and ``t_k = Lg + e_k - c - 9 - s_k``.
18. Mantissas. ``filt[k][r] = sat(rnd(P[k][r], t_k), 16)`` for r < NR, per
    component, and ``filt_exp[k] = s_k``. Without the clamp at 0 every
    mantissa is at most 2^14 in magnitude. When s_k was clamped at 0 a mantissa
    can saturate, which sets ERASE_NUMERIC. For k ≥ n, filt and filt_exp are 0.

With these, the rotation's ``ȳ_k = sat16(rnd(Σ_{r<NR} F_kr · y_r, s_k))`` is
Q1ᴴy/r_kk in Q5.10 grid units, because the product F · 2^(-s_k) stands for
E · 2^(-c) / (d_k · 2^(Lg - 30 - 2c)). The sum runs over the job's NR
antennas and is exact. Each part of a complex product of two signed 16-bit
values is at most 2^31 in magnitude, so the sum over eight antennas fits in 36
bits with the sign. At NR = 4 it is the sum over antennas 0 to 3, as before.

Erase bits
----------

The output erase field is the input field with two more bits set:

* ERASE_ILL_COND when step 8 flags any level k < n,
* ERASE_NUMERIC when any value of steps 10, 11, 12, 15 or 18 saturates while
  k < n.

Only levels in use are computed, so unused levels never set a flag. Saturation
of a weight never sets a flag. A flagged group still carries the values
computed above.

Groups that are erased already
------------------------------

When σ² = 0 or any input erase bit is set, the group is erased whatever the QR
gives. Its output carries the copied fields and the input erase bits
unchanged, and ``perm``, ``filt``, ``filt_exp``, ``rbar`` and ``weight`` are
all 0, and so is ``factor``. No step above is evaluated, so nothing divides
by zero.

Interferer columns
------------------

With NI > 0, layers NS to NT-1 are interferers whose modulation is not known,
and the unit reads two more job parameters for them: NI and the candidate sets
``cand[i]`` of ``jp_cfg[group.slot]``. It delivers one more output, a drop
flag per level.

=============== ============================== ====================================================
Value           Format                         Source or destination
=============== ============================== ====================================================
NI              2 bits                         ``jp_cfg[group.slot].ni``
cand[i]         4 bits, bit m for ``mod_e`` m  ``jp_cfg[group.slot].cand[i]``, interferer i < NI
drop[k]         1 bit per level                interferer level k left out of the search
=============== ============================== ====================================================

Normalisation. Interferer layer l = NS + i is folded with the normalisation of
its finest candidate, the highest-order modulation set in ``cand[i]``, in
place of ``mod[l]``. Steps 2, 3 and 5 take e_l, ā_l and β_l of that
modulation, so the grid shift c covers it, h' holds the column on that
modulation's grid, and v[l] is σ²α² for it. For example, candidates
{QPSK, 16-QAM} fold with 16-QAM (e = 1, ā = 41449, β = 26214). The finest
grid's points are then odd integers in the level's units, and the other
candidates' points lie between them, at the coordinates that the detection
chapter gives. Step 14a needs no change, because v̂ already carries the folded
normalisation, and so the level factor is the one the search needs at that
level.

Order. A job with NI > 0 always uses the modified order, because the job
table holds ``order_modified = 1`` for it whatever the descriptor's ORDER
says. Levels 0 to NS-1 take the desired columns and levels NS to NT-1 the
interferer columns, the weaker interferer first.

Dropped levels. At an interferer level (k ≥ NS) the test of step 8 does not
set ERASE_ILL_COND. The level is dropped instead: the unit sets ``drop[k]``
and decomposes the rest as if the column were not in the channel.

* Step 10 gives ``ū[k][j] = 0`` for every j in S, so step 11 changes nothing
  and step 12 gives a zero row of R̄. Step 9 runs as usual.
* At the output, ``weight[k]``, ``factor[k]``, ``filt[k][r]`` and
  ``filt_exp[k]`` are 0, and so is every ``rbar`` entry of row k or column k.
  The rotation therefore gives ȳ_k = 0.
* A saturation in step 15 or 18 of row k sets no flag.

Every other step is unchanged, and a desired level (k < NS) that fails the
test sets ERASE_ILL_COND as in plain mode. Levels above a dropped one thus see
the channel without its column, and levels below it see its symbol as 0,
which is what the search assumes. Clearing ū matters for a tiny column that
is not exactly zero. Divided by its small pivot, the row of ū of such a
column could saturate against a strong interferer above it, and that would
erase the whole group through ERASE_NUMERIC. Note that the flag must be known
before the Schur update of level k uses ū[k].

A group that leaves the unit with any erase bit set has every drop flag clear,
and so does every level of a job with NI = 0. Each flag that is set counts once
in DROPPED_LEVELS (interface chapter, "Health counters") when its group leaves
the unit.

Flow
----

The unit accepts one group every 16 cycles and delivers them in the order they
arrived, erased and filler groups included. ``qr_inbuf_ready`` is high in one
cycle per frame, the last one, and only when the frame can end, so an offered
group waits at most 16 cycles while the output flows. The output waits on
``rot_qr_ready`` without losing anything, and a frame that cannot hand its
group to the output register is held. ``jp_flush`` discards every group inside and keeps
``qr_inbuf_ready`` low, and ``qr_idle`` is high when the unit holds no group.
The job parameters are read from ``jp_cfg[group.slot]`` and the ILL_COND
register when the group is accepted. Both are constant while a job runs, so
the moment of reading does not change a result.

Hardware
--------

The unit is a chain of ten frame stages that advance together every 16
cycles, so it holds up to ten groups and delivers one group every 16 cycles
(``dsd_qr``). Each stage works on its own group for the whole frame and shares
its multipliers across the 16 cycles. Every register-to-register path passes
at most one multiplier and one wide carry-propagate adder, and no multiplier
is larger than 18 by 17 bits. The wide products of steps 8, 10, 11, 14 and
14a are split into partial products in ``dsd_qr_dot2``, which sums them in
three pipeline stages (low partial sums, then the upper parts with the carry)
and takes an addend and a sign for either product, so the Schur update and the
ill-conditioning test need no wide add afterwards. The products of steps 3
and 16 are taken in two halves of the constant or the reciprocal (18 by 9 bits
at most) and summed a cycle later. Step 3 adds its rounding term in that sum
and shifts in the cycle after it, with the shift amount looked up ahead of the
multiply. The products of step 15 are taken in four parts, over halves of the
coefficient and of the row of E (10 by 9 bits at most), and summed in its
running sum. The filter rounding of step 18 is split over two cycles (shift
and clamp check, then the rounding increment).

=================== ========== =============================================
Stage               Module     Work
=================== ========== =============================================
1                   scale      steps 1 to 3 and 5, norm(σ²)
2                   gram       step 4, step 6, step 13, pivot of level 0
3, 5, 7, 9          solve      step 9 for level k and for δ_k of step 14a,
                               step 12 for column k, step 15 for row k
4, 6, 8, 10         update     steps 8, 10 and 11 for level k, steps 14 and
                               14a, steps 16 to 18 for row k, next pivot
=================== ========== =============================================

The columns still in play are kept compact, in rising layer order, with the
pivot moved to position 0 on the way into each solve stage. The Schur update
then works on fixed positions, and the tie rule of step 7 is the lowest
position. The update writes the diagonal before the off-diagonal elements, so
the next pivot is chosen in cycle 14 and registered, and only the move to
position 0 lies on the path into the next stage. Every operand of the
update's two-product units is registered a cycle ahead of the product, and the
operand of a negated product is inverted before its register, so that no
select lies between these registers and the multipliers. The row of U, which
starts in cycle 1, takes its reciprocal straight from the square of ρ in
cycle 0. A Schur product therefore starts at least two cycles after its column
of U was written, which moves the Schur update of level 2 to cycle 7. A solve stage
subtracts v̂[p] from the pivot in cycle 0 for step 14a and normalises the
difference in cycle 1.

The frames are built for eight antennas, and a group at NR = 4 runs through
the same cycles with half of the antenna lanes on zero rows, so the interval
(16 cycles) and the latency do not depend on NR. The unit clears ``h`` rows 4
to 7 when it accepts a group at NR = 4, which makes every later step see
zeros there whatever the input held. The lanes are as follows:

=================== ============================================================
Stage               Antenna lanes
=================== ============================================================
scale               eight split multipliers for step 3, one antenna row (four
                    layers, both parts) per cycle, rows 0 to 7 in cycles 1 to 8
gram                two lanes (``dsd_qr_gram_lane``) of sixteen multipliers for
                    step 4, lane 0 over antennas 0 to 3 and lane 1 over
                    antennas 4 to 7, each with its own sums, in
                    ``dsd_qr_gram_sum``
solve               two lanes for step 15, antennas r and r + 4 in the same
                    cycle, sharing the coefficient
update              four split multipliers for step 16 (``dsd_qr_filter``), two
                    antennas per cycle in cycles 1 to 4
=================== ============================================================

Each lane sums its four antennas in 36-bit accumulators. The lanes are joined
in cycle 10. The off-diagonal sums of the two lanes are added there, and on the
diagonal the low 32 bits of both lanes and of v[l] go into one three-term add,
whose carry of up to 2 enters the upper half in cycle 11. The Gram frame reads
the finished sums for Lg in cycle 12 and normalises them in cycle 13.

The Gram sums and the filter rows of steps 16 to 18 are modules of their own,
placed beside their frames in ``dsd_qr`` rather than inside them, so that each
part stays small enough to be laid out alone. A filter row takes the row of E,
the reciprocal and the shift base Lg + e_k - c - 9 from its update frame, which
writes the row shift back in cycle 8 and the mantissas in cycle 9. For the same
reason a frame clears, on its way out, the fields that no later frame reads:
the input channel, σ² and the modulations after the scale frame, the noise
terms after the Gram frame, and h' and the rows of U after the last solve
frame.

The reciprocal square root (``dsd_qr_rsqrt``) takes its mantissa m in one
cycle and has ρ ready 14 cycles later. Bits 15 and 14 of ρ are fixed, because
2^15 ≤ ρ ≤ 46340, and bit 13 is set when 25m ≤ 2^20, so the recurrence loads
at bit 12 and decides one bit per cycle. For bit k it keeps the trial
T = R - B, with R = (2^46 - ρ²m) / 2^2k for the bits decided so far and
B = (4 (ρ >> (k + 1)) + 1) m, and the two terms U = 2B + 3m and D = 2B + m.
The bit is set when T ≥ 0. The next T, U and D are then 4T - U, 2U + 3m and
2U + m, and otherwise 4T + D, 2D - m and 2D - 3m, so a step is one add chosen
by a register's sign bit, and bit 0 is that sign bit. T stays within 33 signed
bits for every mantissa, so all three are kept modulo 2^33. Every solve stage
holds two of these units, for d_k and for δ_k, and the Gram stage one for σ².

A frame boundary waits while the output register still holds the previous
group, and the work of a held frame is not repeated, so the results do not
depend on backpressure. Levels at or above NT are computed on whatever the
stages hold and cleared at the output.

Interferer columns change little in the frames. The folded modulation of each
interferer and the forced modified order are set when the group is accepted,
so the scale and Gram stages see an ordinary job. In the update stage of an
interferer level, the drop is decided by the product of the ill-conditioning
test, which is ready in cycle 7, 8, 6 and 4 for levels 0 to 3. By then the row
of U has been written, so we clear it in that cycle and hold its saturations
in a register until the decision. The Schur products still run, but their
writes are held off, which leaves G exactly as a zero row of U would. The
saturations of step 15 are collected by the solve stage as a level flag that
the update stage passes to ERASE_NUMERIC only for a kept level, and the clamp
of step 18 in cycle 9 already sees the decision. The output register then
clears the weight, factor, filter row and R̄ row and column of a dropped
level, and every drop flag of an erased group. It also registers the number
of dropped levels for the health counters (``qr_health_dropped_levels``).

Precision
---------

The steps are exact to the bit, but they only approximate the floating-point
LDL of the same Gram matrix, and most of the difference comes from the
reciprocal of step 9. Because ``norm`` truncates d_k to 16 bits, q_k can be
larger than 2^(31 + e_k) / d_k by up to a relative 2^-15, and the floors of ρ
and of q can make it smaller by up to 2^-14 + 2^-15. Every ū, and so every term
that a Schur update removes, carries that error of at most ε = 3 · 2^-15. The
floors dominate, so the updates remove slightly too little on average and the
pivots of later levels come out slightly large.

The error reaches level k through every level above it. Let J be the levels 0
to k-1 and x = U_JJ⁻¹ u_Jk, the column of level k solved through the triangle
above it. The sensitivity of d_k to the reciprocals is then

``S_k = Σ_{j<k} d_j |x_j|²``

and to first order the relative error of d_k, and so of w_k, is at most
ε_k = ε · S_k / d_k. S_k / d_k is large when the column of level k is nearly a
combination of the columns above it. Such a channel can be well inside the
ill-conditioning limit at high SNR, and then the root level loses the most.
For example, a four-layer group of the model's self-test with S_3 / d_3 = 1664
has a root weight 6.3 % above the floating-point value, where ε_3 is 15 %.

The self-test (``make model-selftest``) compares every weight of a
well-conditioned random group with floating point and accepts

``|weight[k] - w_k| ≤ 1 + (0.02 + ε_k (1 + ε_k)) · w_k``

where 0.02 covers the 16-bit scaled channel of steps 1 to 3 and ε_k² the
second-order terms.

Example
-------

One QPSK layer (n = 1) at NR = 4 with h[0][0] = 1000 + 0j, the other antennas
0, and σ² = 1000. The block shift is b = 5 (1000 · 32 = 32000 fits), k0 = 0 and
c = 5, so h'[0][0] = rnd(32000 · 46341, 16) = 22627. Then A[0][0] = 22627² =
511981129 and v[0] = (1000 · 32768) >> 6 = 512000. Their sum 512493129 has
Lg = 29, so z = 1, g[0][0] = 1024986258 and v̂[0] = 1024000. With ILL = 16
the level is not ill-conditioned, because 256 · 1024986258 is more than
272 · 1024000.

d_0 = 1024986258 has 30 bits, so m_0 = d_0 >> 14 = 62560 and e_0 = 14. The
recurrence gives ρ = 33538 and q_0 = 1124797444 >> 15 = 34326. For the noise,
norm(1000) gives m_σ = 64000 and e_σ = -6, ρ = 33158 and q_σ = 33552. The
weight is rnd(1024986258 · 33552, 54 + 10 - 6 - 29) = rnd(34390338928416, 29)
= 64057, or w = 500.4 against the exact (500000 + 500) / 1000 = 500.5.

E[0][0] = 22627 and P[0][0] = 22627 · 34326 = 776694402, which has 30 bits.
So s_0 = 29 + 14 - 5 - 9 - 16 = 13, t_0 = 16 and filt[0][0] =
rnd(776694402, 16) = 11851. A noiseless received sample of the grid point +1
is y = 1000/√2 ≈ 707, and the rotation gives ȳ = rnd(11851 · 707, 13) = 1023,
which is 0.999 in Q5.10, the point +1 with the small MMSE bias
500000 / 500500.
