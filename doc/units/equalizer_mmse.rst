Equalizer: spatial multiplexing
===============================

For closed- and open-loop spatial multiplexing the equalizer of each lane
solves one MMSE problem per RE. A Gram stage forms, from the channel of the
``ch`` beat and the precoder of the RE, the matrix ``A = HeffᴴHeff + σ²I``
and the matched-filter vector ``z = Heffᴴy``, where column i of Heff is the
effective channel of layer i. The solver (``mqr_eq_solve``) factors A as
``L·D·Lᴴ`` with L unit lower triangular and D real diagonal, solves
``A·x̃ = z``, takes the diagonal of ``A⁻¹`` for the bias and the SINR of
each layer, and scales the unbiased symbols to the ``eq`` word. Every
division is a reciprocal of the equalizer section, Reciprocal, so no square
root and no divider is needed.

For layer l, with ``P = A⁻¹`` and ``q_l = σ²·P_ll``, the solver gives

* the bias ``β_l = 1 - q_l`` and the unbiased symbol ``x̂_l = x̃_l / β_l``,
* ``SINR_l = β_l / q_l``, which equals ``1/(σ²·P_ll) - 1``.

Ports
-----

``MAX_LAYERS`` is 2 in the small build and 4 in the large build. ``NOFF`` is
``MAX_LAYERS·(MAX_LAYERS - 1)/2``. The widths are named in ``rtl/mqr_defs.vh``
(``MQR_GRAM_W`` = 24, ``MQR_GRAM_EXP_W`` = 8) and in ``rtl/mqr_eq_defs.vh``.

==================== ====== ====================== ==========================================
port                 dir    width                  description
==================== ====== ====================== ==========================================
``s_valid``          in     1                      an RE is offered, no ready
``s_layers``         in     2                      layer count minus one
``s_a_diag``         in     MAX_LAYERS × 24        ``a_ii``, signed, layer 0 low
``s_a_off``          in     NOFF × 48              ``a_ij`` for i > j, I low, Q high
``s_a_exp``          in     8                      EA, signed
``s_z``              in     MAX_LAYERS × 48        ``z_i``, I low, Q high, layer 0 low
``s_z_exp``          in     8                      EZ, signed
``s_sigma_mant``     in     10                     nm, the mantissa of the noise word
``s_sigma_exp``      in     8                      ns, signed
``s_side``           in     ``SIDE_W``             sideband, passed through
``m_valid``          out    1                      the result of an RE
``m_layers``         out    2                      ``s_layers`` of the RE
``m_x``              out    MAX_LAYERS × 32        unbiased symbols, I low, Q high
``m_sinr``           out    MAX_LAYERS × 16        SINR, unsigned, 6 fraction bits
``m_side``           out    ``SIDE_W``             ``s_side`` of the RE
==================== ====== ====================== ==========================================

The off-diagonal entries are packed in the order (1,0), (2,0), (2,1), (3,0),
(3,1), (3,2), the first entry in the low bits. The symbols of ``m_x`` have
the format of the equalized-point word (16 bits, 9 fraction bits) and the
SINR words that of the ``eq`` stream. Layers at or above the layer count
leave with zero symbols and SINR.

Input formats
-------------

Entry (i, j) of A is ``a_ij = h_iᴴ·h_j`` plus σ² when i = j, with ``h_i``
column i of Heff, and ``z_i = h_iᴴ·y``. The true values are ``a·2^EA`` and
``z·2^EZ``. The noise variance in units of the LSB of A is ``nm·2^ns``. The
Gram stage forms the exact sums ``G`` (exponent EG, σ² already added on the
diagonal) and ``Z`` (exponent EX), with EG and EX as the equalizer section
Gram accumulation defines them, and reduces them to the solver's words by
the rules below. Only layers below the layer count take part. Rounding is
half up and ``sat24`` clamps to -2^23 to 2^23 - 1.

1. ``kA`` is the position of the leading one of the largest ``G_ii``, and 0
   when that value is 0 or 1. With ``sA = kA - 22``, each component is
   ``(G + 2^(sA-1)) >>> sA`` when sA > 0 and ``G << -sA`` otherwise, then
   ``sat24``, and ``EA = EG + sA``. The largest diagonal entry therefore
   lies in 2^22 to 2^23 - 1.
2. ``kz`` is the position of the leading one of the OR of the one's
   complement magnitudes (``x`` for x ≥ 0, ``-x - 1`` otherwise) of every
   component of Z, and 0 when that OR is 0 or 1. With ``sZ = kz - 20``, each
   component is rounded and saturated as in step 1, and ``EZ = EX + sZ``.
   The components stay within ±2^21, which leaves a factor of four of
   headroom for the substitution.
3. ``nm`` is bits 9:0 of the noise word, and ``ns = ne - EA`` clamped to
   -128 to 127. An nm of 0 means no noise, and the solver then gives the
   zero-forcing solution, with ``q_l = 0`` and an SINR of 65535 for every
   layer that is not void.

A layer l below the layer count is void when its Gram diagonal ``G_ll`` is
0 before σ² is added, that is, when the term ``g[l][l]`` of every antenna
is 0 after its shift to the exponent of the sum (equalizer section Gram
accumulation). A zero effective channel is the usual case. The rule holds
for any nm, nm = 0 included. EA, EZ and ns are formed by the steps above
with the void layer taking part. The Gram stage then replaces the words of
a void layer: its diagonal entry becomes 2^23 - 1, and its off-diagonal
entries (in its row and in its column) and its ``z`` become 0. The solver
therefore solves the other layers as if the void layer were absent, and the
void layer's pivot has ``kd = 23``, so it never lowers ``kmin`` below that of
the other layers. The equalizer sends a void layer with a symbol of 0 and an
SINR of 0 whatever the solver returns for it, and the other layers keep the
solver's result. The Gram stage passes the void flags of the RE with its
words, and they are applied to the solver's result as it enters the output
FIFO, without a cycle of latency. The bound checker of the equalizer forms
the flags again from the effective channel and the energy shift of every
item, and asserts them, the words of a void layer and its zero result.

The diagonal entries must be at least 0, and the diagonal of A is real.
Inside the solver every entry of a layer at or above the layer count is
replaced by zero.

Notation
--------

``x >>> s`` is an arithmetic right shift (floor). ``satN`` clamps to the
range of an N-bit signed word, and is applied to I and Q separately. Every
product and every sum below is exact before its rounding, so the order of a
sum does not matter. For two complex values, the rounded product with 20
fraction bits (``MQR_EQ_SOLVE_FRAC``) is

* ``mr(a, b).I = (a.I·b.I - a.Q·b.Q + 2^19) >>> 20``,
* ``mr(a, b).Q = (a.I·b.Q + a.Q·b.I + 2^19) >>> 20``.

Normalization
~~~~~~~~~~~~~

``norm16(X)`` of an unsigned X ≥ 1 gives a 16-bit ``Xn`` with bit 15 set
and a position k, so that ``X ≈ Xn·2^(k-15)``. With k first the position of
the leading one of X:

* if k ≤ 15, ``Xn = X << (15 - k)``,
* else ``Xn = ((X >> (k - 16)) + 1) >> 1``, and if that is 2^16 then
  ``Xn = 2^15`` and k is counted one higher.

This is the normalization of D in the equalizer section, Symbol scaling. The
reciprocal ``recip(Xn)`` of the equalizer section, Reciprocal, is close to
``2^32/Xn``, so ``1/X ≈ recip(Xn)·2^(-17-k)``.

``norm20(X)`` gives a 20-bit ``Xn`` with bit 19 set and a position k, so that
``X ≈ Xn·2^(k-19)``, by the same rule with 19 and 20 in place of 15 and 16:

* if k ≤ 19, ``Xn = X << (19 - k)``,
* else ``Xn = ((X >> (k - 20)) + 1) >> 1``, and if that is 2^20 then
  ``Xn = 2^19`` and k is counted one higher.

With ``recip20`` of the equalizer section, Reciprocal,
``1/X ≈ recip20(Xn)·2^(-21-k)``. The pivots and the bias take ``norm20``
and ``recip20``, and the SINR takes ``norm16`` and ``recip``.

Factorization
-------------

The solver keeps a working matrix S (lower triangle, 24-bit components, the
diagonal real), a working vector w (24-bit components) and a unit lower
triangular matrix B (24-bit components with 20 fraction bits). At the start
``S = a``, ``w = z``, ``B_ii = 2^20`` and ``B_ic = 0`` for c < i. Then for
each column j = 0 to MAX_LAYERS - 1 in turn, on the values left by column
j - 1:

1. Pivot. ``d_j = max(S_jj, 1)``, ``(Dn_j, kd_j) = norm20(d_j)`` and
   ``R_j = recip20(Dn_j)``.
2. Column of L. For i > j, each component of ``L_ij`` is
   ``sat24((S_ij·R_j + 2^kd_j) >>> (kd_j + 1))``. L has 20 fraction bits,
   so ``L_ij ≈ S_ij/d_j``.
3. Trailing update. For i ≥ k > j, ``S_ik = sat24(S_ik - t)`` with
   ``t.I = (L.I·S.I + L.Q·S.Q + 2^19) >>> 20`` and
   ``t.Q = (L.Q·S.I - L.I·S.Q + 2^19) >>> 20``, where L is ``L_ij`` and S
   is ``S_kj``. This is ``L_ij·conj(S_kj)`` rounded. On the diagonal
   (i = k) only the I part is formed.
4. Forward substitution. For i > j, ``w_i = sat24(w_i - mr(L_ij, w_j))``.
5. Inverse factor. For i > j and c ≤ j,
   ``B_ic = sat24(B_ic - mr(L_ij, B_jc))``. For c = j this is ``-L_ij``
   saturated, because ``B_jj = 2^20``.

Steps 2 to 5 of a column use the values from before the column's updates.
The last column has only its pivot. After the last column, ``u_i = w_i`` is
``L⁻¹z`` and ``M = B`` is ``L⁻¹`` with 20 fraction bits. ``d_j`` is the
pivot ``D_jj``, which in exact arithmetic is at least σ². The floor of 1
keeps the reciprocal defined for a singular A.

L and B saturate beyond a magnitude of 8. Because
``|L_ij| ≤ √(S_ii/d_j) ≤ √κ``, L cannot saturate for κ below 64.

Substitution
------------

The smallest pivot position of the active layers is
``kmin = min over i < n of kd_i``, where n is the layer count. For i < n,
with ``h_i = 17 + kd_i - kmin``,

    ``v_i = sat28((u_i·R_i + 2^(h_i-1)) >>> h_i)``

and ``v_i = 0`` for i ≥ n. So ``v_i ≈ (u_i/d_i)·2^(kmin+4)``. The scale is
set by the smallest pivot because that layer has the largest quotient. Then
for each layer l

    ``N_l = sat32((Σ_{i ≥ l} c_il + 2^19) >>> 20)``

with ``c_il = conj(M_il)·v_i``, that is
``c.I = M.I·v.I + M.Q·v.Q`` and ``c.Q = M.I·v.Q - M.Q·v.I``, and
``c_ll = v_l·2^20``. This is ``x̃ = Mᴴ·D⁻¹·M·z = A⁻¹z``, and
``x̃_l = N_l·2^(EZ - EA - kmin - 4)``.

Inverse diagonal and bias
-------------------------

The diagonal of the inverse is ``P_ll = Σ_{i ≥ l} |M_il|²/d_i``. The solver
forms ``q_l = σ²·P_ll`` with 24 fraction bits, in which 2^24 is 1.

1. For i < n, ``r_i ≈ σ²/d_i``: ``p_i = nm·R_i`` and
   ``t_i = kd_i - ns - 3``. If t_i > 0, ``r_i = (p_i + 2^(t_i-1)) >> t_i``,
   else ``r_i = p_i << -t_i``. Then ``r_i = min(r_i, 2^24)``.
2. For l < i < n, ``m_il = min(2^24 - 1, (M_il.I² + M_il.Q² + 2^23) >> 24)``
   and ``g_il = (m_il·r_i + 2^15) >> 16``.
3. ``q_l = r_l + Σ_{l < i < n} g_il``.

If ``q_l ≥ 2^24`` the layer is void as well, and its symbol and SINR are
zero.
Otherwise ``β_l = 2^24 - q_l``, ``(bn_l, kb_l) = norm20(β_l)`` and
``Rb_l = recip20(bn_l)``.

Symbol scaling
--------------

With ``S_l = EA - EZ + kmin + kb_l - 12``, ``N_l`` is scaled to ``N'_l``
(28 bits) by the two steps of the equalizer section, Symbol scaling, with S
replaced by ``S_l``, and

    ``x_l = sat16((N'_l·Rb_l + 2^30) >>> 31)``

for I and Q. This gives ``x̃_l/β_l`` with 9 fraction bits, because
``N'_l·2^-27`` is ``N_l·2^-S_l`` and ``Rb_l·2^(3-kb_l)`` is close to
``2^24/β_l``. ``N'_l`` keeps at least 10 bits below the LSB of the symbol.

SINR
----

A void layer has an SINR of 0, and ``q_l = 0`` of a layer that is not void
gives 65535. Otherwise
``(qn_l, kq_l) = norm16(q_l)``, ``Rq_l = recip(qn_l)`` and
``U = 30 + kq_l - kb_l``, with ``bn_l`` and ``kb_l`` the 20-bit
normalization of the bias:

* U ≤ 0 gives 65535,
* else ``SINR_l = min(65535, (bn_l·Rq_l + 2^(U-1)) >> U)``.

This is ``β_l/q_l`` with 6 fraction bits.

Singular and ill-conditioned A
------------------------------

Every word is bounded. A pivot is never below 1, L, S, w and B saturate at
24 bits, v at 28 bits and N at 32 bits, and the symbol at 16 bits, so a
singular A gives saturated or bounded words and never a wrap. A layer whose
``q_l`` reaches 1 leaves as zero with an SINR of 0, and the demapper then
gives LLRs of 0. The solver has a fixed latency, so no input can hold it.

When Heff is singular, for example with two equal columns, the exact
``q_l`` of the layers that share the singular direction is about 1/2, so
their exact SINR is about 1 (64 in the word). The pivot of that direction is
the difference of two values near the largest diagonal entry, and the
product ``L_ij·conj(S_kj)`` that forms it is rounded to the LSB of S from an
L with 20 fraction bits, so its error grows to about 2^-21 of the largest
diagonal entry. The SINR of such a layer is therefore only approximate. The
unit bench requires it to stay at or below 2 (128 in the word) at
signal-to-noise ratios of 20 to 40 dB.

Schedule, rate and latency
--------------------------

The solver shares its arithmetic over the cycles that an RE has. The
factorization, the substitution and the scaling are stages with a fixed
latency, and inside each stage the operations of an RE run one after another
on a few multipliers, in the order of a fixed table. Every RE passes the same
table, so the latency is the same for every layer count. Operations of a
layer at or above the layer count are skipped, and their results are
replaced by zero.

Input spacing
~~~~~~~~~~~~~

An RE of three or four layers takes 8 cycles and any other RE takes 4. In
the large build an RE must follow the RE before it by at least its own
number of cycles, so an RE of one or two layers may follow an RE of four 4
cycles later. In the small build every RE takes 4 cycles. The Gram stage
meets this rule, because it hands an RE to the solver a fixed time after its
last item. The rule holds only while an RE of three or four layers has twice
the items of a narrower one, so ``MAX_LAYERS`` = 4 needs ``NUM_ANTENNAS`` =
4.

The core takes an RE only on every fourth cycle. An RE of one or two layers
in the large build first waits 4 cycles, and every RE then waits for the next
such cycle, so it waits 1 to 4 cycles, or 5 to 8. Every RE therefore opens
its window (8 cycles for three or four layers, 4 for the others) only after
the window of the RE before it has closed. Two input registers hold an RE
while it waits. The result is held at the output until the fixed latency has
passed.

Units
~~~~~

A product of two words takes four cycles: both operands are split at bit
12, the four partial products are formed, the two cross terms are added, and
the result is summed in two cycles of half the width each. Each unit
registers its operands one cycle ahead of its multipliers, after choosing
them by the table. A dot unit forms ``x1·y1 + x2·y2`` or
``x1·y1 - x2·y2``, plus an optional half for the rounding, on two
multipliers.

===================== ======================================= =========================
unit                  operations                              multipliers
===================== ======================================= =========================
pivot                 floor, ``norm20`` and ``recip20`` of    2 (in the reciprocal)
                      every pivot of every column
l                     one component of ``L_ij`` per cycle     1 per column, column 2
                                                              shares column 1's
dot, per column       trailing update, forward substitution   2 per unit
                      and inverse factor, one component per
                      unit and cycle
v                     ``u_i·R_i`` (I and Q) and ``nm·R_i``    3
                      of one layer per cycle
pool                  ``|M_il|²`` of every pair, then         2 per unit
                      ``conj(M_il)·v_i`` (I, then Q)
g                     ``m_il·r_i`` of one pair per cycle      1 (large build), on the
                                                              pool (small build)
sum                   ``N_l`` and ``q_l`` of one layer per    none
                      cycle
scale                 bias, SINR and symbol of one layer per  3, and 2 in each of two
                      cycle                                   reciprocals
===================== ======================================= =========================

The pivot unit serves every column. Column j starts at a time that is j
modulo 4 on the grid of core starts, so two pivots never meet, and each
column's latency is padded to one more than a multiple of four to keep it
so. A column computes its ``L_ij`` components row by row, I before Q, from
the pivot's reciprocal 7 cycles after the column starts, one per cycle. In
the large build column 1 places its four components in pairs four cycles
apart (cycles 0, 1, 4 and 5 after the reciprocal) and column 2 starts its two
one cycle late, so that column 1 uses the cycles that are 0 and 1 modulo 4
on the grid and column 2 those that are 2 and 3, and both run on column 1's
multiplier. The dot products of
a column are listed row by row: the diagonal entry, the other trailing
entries (I, then Q), ``w_i`` (I, then Q) and the entries ``B_ic`` for c < j.
Operation e runs on unit ``e mod U`` in cycle ``e div U`` of the column's
window, where U is the least number of units that fits the column in the
window (8 cycles in the large build, 4 in the small one). The window opens
as soon as the components of L that every operation needs have left their
rounding. An operation of row 1, which is all of column 0 that an RE of two
layers needs, runs in the first 4 cycles of a window.

================ ========== ======= ========== ===== =====================
build, column    l products dot ops dot units  start latency
================ ========== ======= ========== ===== =====================
large, 0         6          15      2          0     33
large, 1         4          12      2          33    33
large, 2         2          7       1          66    33
large, 3         none       none    none       99    7 (pivot only)
small, 0         2          3       1          0     25
small, 1         none       none    none       25    7 (pivot only)
================ ========== ======= ========== ===== =====================

The substitution starts 7 cycles after the last column. The v unit takes
layer l at cycle ``2 + l`` and ``v_l`` and ``r_l`` leave its two rounding
stages at cycle ``9 + l``. The pool lists the squares of the pairs in their
packing order, then the products ``conj(M_il)·v_i`` of the pairs, and runs
them as the columns run theirs (3 units in the large build, 1 in the small
build), as soon as every ``v_i`` that they need is out. The g unit takes one
pair per cycle after its square is out. In the small build the one product
``m_10·r_1`` runs on the pool's dot unit instead, 7 cycles after the pool's
first operation, in the slot of the grid that the pool leaves free. The sums
of layer l start once the last ``c_il`` and ``g_il`` of the layer are out.
Layer l then leaves the substitution as ``q_l`` and, 4 cycles later,
``N_l``, one layer per cycle, and the scale takes the layers in turn on one
path.

The substitution's layer 0 leaves 27 cycles after it starts in the large
build and 25 cycles after in the small build, and the scale's latency is 12
cycles. The core, from its input registers to the result word, therefore
takes 149 cycles in the large build and 71 in the small build. With the wait
at the input (at most 8 or 4 cycles) and the input registers, the result
leaves ``MQR_EQ_SOLVE_LAT`` cycles after ``s_valid``, that is 158 cycles in
the large build and 76 in the small build, for every layer count, with
``m_valid`` high for one cycle. These are the latency ceilings of the
solver. The fields that the factorization does not need (the noise word and
the exponents, the sideband and the layer count) wait in two FIFOs, whose
depths are powers of two.

Use of the multipliers
~~~~~~~~~~~~~~~~~~~~~~

The table gives the cycles in which each multiplier starts a product for a
stream of four-layer REs, one every 8 cycles, in the large build, and of
two-layer REs, one every 4 cycles, in the small build.

===================== ========================= =========================
unit                  large, 4 layers, of 8     small, 2 layers, of 4
===================== ========================= =========================
pivot                 4                         2
l of column 0         6                         2
l of columns 1 and 2  4 and 2, together 6       none
dot of column 0       8 and 7                   3
dot of column 1       6 and 6                   none
dot of column 2       7                         none
v                     4 each                    2 each
pool                  6 each                    4 and 3 (with g)
g                     6                         on the pool
scale                 4 each                    2 each
===================== ========================= =========================

Every multiplier therefore starts a product in at least half of the cycles
of both streams. The unit bench measures these figures at the end of its run
(``eq_solve_unit`` and ``eq_solve_unit_small`` in ``make test``) over a
stream of 100 REs of the most layers at their closest spacing, counted while
every stage holds them, and fails below one half. For the dot units of a
column it counts the last one, which has the fewest operations. The bound
checkers of the solver's units assert in simulation that no unit is given
two operations in one cycle.

Error budget
------------

On a noiseless flat channel an equalized point must land within 0.03 LSB
beyond the rounding of the exact zero-forcing solution of the same ``ch``
words, for a condition number κ of A up to 4 and every layer count. The
budget is derived below for a point of at most 1.15 (590 LSB per component),
in LSB of the word. The first two rows are those of the Gram stage and hold
for four receive antennas when the largest component of each antenna's
channel words is at least 2^15 in magnitude, as the interpolator delivers
them. The other rows are the solver's own.

================================================ =====================
source                                           bound (LSB)
================================================ =====================
precoder components (19 fraction bits)           0.0017·√κ
rounding of heff (5 fraction bits)               0.0045·√κ
rounding of A and z to 24 bits                   0.0005·κ
pivot rounding in ``norm20``                     0.0006·κ
reciprocal of the pivot (``recip20``)            0.0015·κ
rounding of L, S and w (20 fraction bits)        0.0003·κ
rounding of v and N                              below 0.001
bias (``norm20`` and ``recip20`` of β)           0.002
rounding of N'                                   0.0005
rounding into the word                           0.5
================================================ =====================

The precoder row is the largest value of ``|(P⁺·δP·x)_l|`` over the 108
matrices of the table, with δP the rounding of P, for a square channel. The
heff row assumes that every rounding of heff (at most 2^-6 of the LSB of H per
component) adds up in one direction. The solver's rows sum to
``0.004 + 0.0029·κ`` beyond the rounding, and with the first two rows an
equalized point lands within ``0.004 + 0.0062·√κ + 0.0029·κ`` LSB beyond
the rounding of the exact solution, which is 0.028 LSB at κ = 4. With no
noise word (nm = 0) ``q_l`` is 0, β is exactly 1 and only the reciprocal of
``2^19`` (``2^21 - 2``) enters the bias row. The leakage ``σ²·P_lk·x_k``
from the other layers, which the bias removal leaves, is not in the table.
The share of the stages ahead of the equalizer is given in the equalizer
section, Error budget.

The unit bench of the solver (``eq_solve_unit`` and ``eq_solve_unit_small``
in ``make test``) compares every result with the model bit for bit and checks
the solver's rows against a double-precision solution of the same words: a
noiseless point within ``0.504 + 0.0029·κ`` LSB of it. It drives noiseless
REs with κ up to 4, noisy REs with κ up to 16 at 5 to 35 dB (compared with
the exact MMSE symbols, and the SINR within 1 + 1 % of the exact value),
singular channels, and random words that saturate. A further 1,500 noiseless
REs start from channel and data words as the ``ch`` stream carries them
(the largest channel component of each antenna in 2^16 to 2^17, κ up to 4,
symbols anywhere in -1.15 to 1.15 per component, so that some exact values
lie near a half LSB). Their solver words come from the model's precoding and
Gram stages, which the equalizer bench holds to the RTL, and every point
must lie within 0.53 LSB of the exact zero-forcing solution of the channel
and data words with the precoder in double precision. The worst point of
the noiseless REs lies 0.4924 LSB from the exact solution of its words, that
of the REs from channel words 0.5005 LSB (0.5007 LSB in the small build), and
that of the noisy REs 0.5017 LSB from the exact MMSE symbol.

The bench draws the layer count of every RE afresh and drives each RE at the
closest spacing that section Input spacing allows for the first half of each
kind, then with random gaps of up to 8 cycles, so an RE of two layers
follows one of four 4 cycles later and the reverse 8 cycles later. Every
50th RE of the noisy and the random kinds is followed, 0 to 10 cycles
later, by a reset of one cycle, as an epoch change gives it, and every RE
still in the solver must then be gone. It also drives 16 REs built so that
the symbol sum of layer 0 has a fraction of exactly one half ahead of its
rounding by 20 fraction bits: ``a_00 = 2^22`` and ``a_10 = -(2^21 + 1)``
make ``L_10 = -2^19`` (the reciprocal of 2^19 is ``2^21 - 2``) and
``M_10 = 2^19``, so ``c_10 = 2^19·v_1``, and ``z_1`` is chosen from
``recip20`` of the equalizer section, Reciprocal, so that both components
of ``v_1`` are odd. With ``z_0 = 0``, ``a_11 = 5·2^19``, EZ - EA = 15 and
no noise, one LSB of ``N_0`` is one LSB of the symbol, and the
bench requires the model's symbols of layers 0 and 1 to be
``(v_1 + 1)/2`` and ``v_1``.
