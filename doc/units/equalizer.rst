Equalizer
=========

Each carrier lane has one equalizer (``mqr_equalizer``). It takes the REs of
the ``ch`` stream with their channel matrix and puts the equalized layers of
each RE with their post-equalization SINR on the ``eq`` stream. For a single
antenna port it combines the receive antennas by maximum-ratio combining. For
transmit diversity it decodes SFBC (two ports) and SFBC-FSTD (four ports) per
3GPP TS 36.211, section 6.3.4.3.

The datapath works on one receive antenna per cycle. A complex MAC stage forms
the products of one antenna, shifts them to a common exponent and adds them
into per-beat accumulators, so a beat takes ``NUM_ANTENNAS`` cycles (four in
the large build, two in the small build). A pair stage joins the two beats of
an SFBC pair, and an output stage divides by the channel energy through a
reciprocal and scales each symbol to the output format.

Spatial multiplexing, closed loop with the codebook precoders and open loop
with large-delay CDD, runs on a second path. A precoding stage forms the
effective channel of every receive antenna and layer, a Gram stage adds up
the Gram matrix and the matched-filter vector over the antennas, and the
MMSE solver (see the unit section Equalizer: spatial multiplexing) factors the
matrix and returns the unbiased layer symbols with their SINR. Both paths
write into one output FIFO, in the order their REs were accepted.

The unit is built from these modules:

===================== ===========================================================
module                contents
===================== ===========================================================
``mqr_equalizer``     input decode, epoch and drain, subframe SINR sum
``mqr_eq_sfbc_seq``   antenna sequencer of MRC and SFBC beats, port pair, MAC
``mqr_eq_pair``       pair stage
``mqr_eq_scale``      output stage of MRC and SFBC
``mqr_eq_mmse_seq``   MMSE item sequencer, open-loop precoder counters
``mqr_eq_beat_exp``   exponent maxima of a beat and each antenna's shift to them
``mqr_eq_precode``    precoding stage
``mqr_eq_gram``       Gram stage
``mqr_eq_solve``      MMSE solver
``mqr_eq_order``      turns of the two paths, beats in flight, output FIFO
===================== ===========================================================

Ports
-----

========================== ====== =================================================
port                       dir    description
========================== ====== =================================================
``cfg_input_en``           in     carrier input enable
``cfg_epoch``              in     carrier epoch
``ctx_table``              in     the carrier's four subframe contexts
``s_ch_*``                 in     ``ch`` stream (see the internal streams)
``m_eq_*``                 out    ``eq`` stream (see the internal streams)
``eq_meas_valid``          out    one-cycle strobe of the subframe SINR sum
``eq_meas_sinr``           out    subframe SINR sum, valid with the strobe
``eq_busy``                out    the unit holds work of the carrier
========================== ====== =================================================

``NUM_ANTENNAS`` must be at least 2.

Modes
-----

The mode of a beat comes from the scheme and port count of the context named
in its tag.

============================ ============ =====================================
scheme                       port count   mode
============================ ============ =====================================
single port                  any          MRC on port 0
transmit diversity           1            MRC on port 0
transmit diversity           2            SFBC on ports 0 and 1
transmit diversity           4            SFBC-FSTD
closed-loop SM               2 or 4       MMSE, codebook precoder of ``PMI``
open-loop SM                 2 or 4       MMSE, large-delay CDD precoder
============================ ============ =====================================

A port count code of 3 is treated as one port. In MRC and SFBC modes layers 1
and up are zero. In MMSE mode the context's ``LAYERS`` field plus one gives
the layer count υ, and layers υ and up are zero. A spatial context with one
port, which validation refuses, gives zero symbols and SINR. A token beat
leaves with zero symbols and SINR.

Input rules
-----------

The equalizer relies on three rules of the ``ch`` stream, which the RE buffer
and the interpolator keep:

* every beat between two tokens is of one mode, although beats of MMSE mode
  may name different contexts, and so differ in precoder and layer count, from
  one RE to the next;
* in SFBC and SFBC-FSTD mode the beats of a subframe come in pairs of two REs
  of one symbol, and the first beat of a subframe is the first of a pair;
* both beats of a pair carry the same noise word, which holds because the
  noise word is that of the symbol's first CRS tap.

The bound checker asserts the three rules at the input. Input that breaks them
has no specified result. For example, a lone first beat of a pair followed by
a beat of MMSE mode stalls the input for good.

SFBC pairs
----------

Beats of SFBC and SFBC-FSTD mode are taken in pairs. The first beat of a
subframe is the first of a pair, and pairs follow one another. The pair
counter and the beat parity restart at every token and every epoch change.
Within a pair, beat 0 is the lower subcarrier. For SFBC-FSTD the port pair
(A, B) is (0, 2) for even pairs and (1, 3) for odd pairs, counting pairs over
the subframe as the precoder output index of 3GPP TS 36.211 does. For SFBC it
is (0, 1), and for MRC A is port 0 and the B channel is zero.

With the amplitude ratio already in the channel, the received pair is
modelled as ``r0 = HA·x0 - HB·conj(x1)`` and ``r1 = HA'·x1 + HB'·conj(x0)``,
where the primed channels are those of beat 1.

Number formats
--------------

Y and H are 18-bit I (low) and Q (high), with 6-bit signed exponents per
antenna, ``ey[a]`` and ``eh[a]``. ``x >>> s`` is an arithmetic right shift
(floor), and a shift of 63 or more gives 0 or -1. Every sum is exact in the
widths given, so its order does not matter.

Equalized-point word
--------------------

Each layer symbol leaves as 16-bit signed I and Q (``MQR_EQ_W``) with 9
fraction bits (``MQR_EQ_FRAC``). One LSB is therefore 2^-9 of the amplitude
of a constellation with unit average power, and the word spans -64 to
64 - 2^-9.

The LSB is set between two limits. It must be no coarser than 2^-9, so that
the half spacing of 256QAM (1/√170 of the unit-power amplitude) spans at
least 39 LSB and the word does not limit the demapper. It must be no finer
than the datapath resolves. At the input level of the noiseless tests, an
exact receiver fed the 16-bit samples already lands 1.2 LSB of a 2^-12 word
from the transmitted points, so a finer word would only record input
quantization.

A symbol is rounded into the word once, in the last step of the symbol
scaling below. On a constellation point (at most 1.15, or 590 LSB, per
component) the steps before it add at most 0.020 LSB in MRC and SFBC mode:
the rounding of Dn at most 0.009, the reciprocal at most 0.010 and the
rounding of N' at most 0.0005. The equalizer alone therefore lands within
0.52 LSB of the exact quotient of its input words, that is within 0.02 LSB
beyond the rounding of that quotient. The bound of MMSE mode is given in
Equalizer: spatial multiplexing, section Error budget.

Per-beat accumulation
---------------------

For each antenna a of a beat, with ``hA = H[a][A]``, ``hB = H[a][B]`` and
``y = Y[a]``:

=========== ==================================================== ==================
term        I and Q                                              exponent
=========== ==================================================== ==================
``c1``      ``hA.I·y.I + hA.Q·y.Q``, ``hA.I·y.Q - hA.Q·y.I``     ``eh[a] + ey[a]``
``c2``      ``hB.I·y.I + hB.Q·y.Q``, ``hB.Q·y.I - hB.I·y.Q``     ``eh[a] + ey[a]``
``g``       ``hA.I² + hA.Q² + hB.I² + hB.Q²``                    ``2·eh[a]``
=========== ==================================================== ==================

So ``c1 = conj(hA)·y`` and ``c2 = hB·conj(y)``. The beat exponents are
``XE = max over a of eh[a] + ey[a]`` and ``GE = max over a of 2·eh[a]``, and the
beat sums are ``C1 = Σ c1 >>> (XE - eh[a] - ey[a])``,
``C2 = Σ c2 >>> (XE - eh[a] - ey[a])`` and ``G = Σ g >>> (GE - 2·eh[a])``, held in
40 bits.

Pair step
---------

In MRC mode ``N = C1`` with exponent ``XN = XE``, and ``D = G`` with exponent
``ED = GE``. One symbol results.

For an SFBC pair with beat sums marked 0 and 1, ``XP = max(XE0, XE1)`` and
``GP = max(GE0, GE1)``, and every sum is first shifted right by the
difference of its exponent to XP or GP. Then

* ``N0 = C1_0 + C2_1`` and ``N1 = C1_1 - C2_0``, both with ``XN = XP``,
* ``D = G_0 + G_1`` with ``ED = GP - 1`` (the mean energy of the two REs).

Symbol ``x0`` leaves with the sideband (sc, tag, last, left) of beat 0 and
``x1`` with that of beat 1, and both carry the same SINR. The pair stage
keeps paths for a lone first or second beat, which only input outside the
rules above can reach.

Reciprocal
----------

The reciprocal of a 16-bit ``X`` with bit 15 set (1 to 2 with 15 fraction bits)
is ``R``, 18 bits with 17 fraction bits, close to ``2^32/X``:

1. ``i = X[14:7]`` and ``r0 = T[i]``, with ``T[i] = round(2^17/(1 + (2i+1)/512))``
   from ``rtl/gen/mqr_eq_tables.py`` (130816 at i = 0 down to 65600 at
   i = 255).
2. ``p = X·r0`` (33 bits) and ``δ = (2^32 - p) >>> 12`` (-2009 to 2048).
3. ``R = r0 + ((r0·δ + 2^19) >>> 20)``.

``R`` is within 1.07 of ``2^32/X`` over every X.

The MMSE solver takes a finer reciprocal, ``recip20``. For a 20-bit ``X``
with bit 19 set (1 to 2 with 19 fraction bits) it gives ``R``, 22 bits with
21 fraction bits, close to ``2^40/X``:

1. ``i = X[18:10]`` and ``r0 = T2[i]``, with
   ``T2[i] = round(2^18/(1 + (2i+1)/1024))`` from ``rtl/gen/mqr_eq_tables.py``
   (261888 at i = 0 down to 131136 at i = 511). No entry falls on a half.
2. ``p = X·r0`` (38 bits) and ``δ = (2^37 - p) >>> 14`` (-8161 to 8192).
3. ``R = 8·r0 + ((r0·δ + 2^19) >>> 20)``.

``R`` lies between ``2^40/X - 2.68`` and ``2^40/X + 0.50`` over every X, a
relative error below 2.6·10^-6. Both reciprocals take the same five
pipeline stages.

Symbol scaling
--------------

If ``D = 0`` the symbol and the SINR are zero. Otherwise, with ``kD`` the bit
position of the leading one of D, ``Dn`` is D shifted to put that one in bit
15. When kD > 15 it is rounded, ``Dn = ((D >> (kD - 16)) + 1) >> 1``, and if
that reaches 2^16 (the 17 bits from the leading one down are all ones) then
``Dn = 2^15`` and kD is counted one higher, here and in the SINR below.
``R = recip(Dn)``. A truncated Dn would make every symbol up to 2^-15 too
large, an outward bias of up to 0.018 LSB on the outer 256QAM points. The
rounding (a 16-bit increment and the all-ones test of 17 bits) is done in
the stage of the normalizing shift, so the latency is unchanged. With
``S = kD + 17 - MQR_EQ_FRAC + ED - XN``, that is ``S = kD + 8 + ED - XN``,
I and Q of N are each scaled as

* ``N'`` is N scaled by 2^(27 - S) and rounded half up: first
  ``N2 = N >>> (S - 28)`` when S >= 28, and ``N << (28 - S)`` otherwise,
  saturated to 29 bits signed (a left shift of more than 29 saturates any
  non-zero N, and the shift is done in 64 bits), then
  ``N' = (N2 + 1) >>> 1``, saturated to 28 bits signed. The two steps are
  two pipeline stages of the delay that waits for the reciprocal, so the
  latency is unchanged. A plain ``N >>> (S - 27)`` would pull every symbol
  down by up to 2^-10 LSB,
* ``x = (N'·R + 2^26) >>> 27``, saturated to 16 bits signed.

This gives ``x = N·2^XN / (D·2^ED)`` with 9 fraction bits, because
``R·2^(kD-15)`` is close to ``2^32/D`` and so
``x ≈ (N/D)·2^(17 + kD - S)``. ``N'`` keeps at least 10 bits below the LSB
of x, and the rounding of x is the only rounding into the word.

SINR
----

The noise word has a 10-bit mantissa ``nm`` (bits 9:0) and a signed exponent
``ne`` (bits 15:10). If ``D = 0`` the SINR is 0, else if ``nm = 0`` it is 65535.
Otherwise, with ``kn`` the leading-one position of nm, ``Nn = nm << (15 - kn)``,
``Rn = recip(Nn)`` and ``U = 26 + kn + ne - kD - ED``:

* U <= 0 gives 65535,
* else ``SINR = min(65535, (Dn·Rn + 2^(U-1)) >> U)``.

This is ``D·2^ED / (nm·2^ne)`` with 6 fraction bits, the post-equalization SINR
of MRC and of SFBC.

Subframe SINR sum
-----------------

``eq_meas_sinr`` is the sum of the layer-0 SINR of every RE beat of the
current epoch that left on ``m_eq`` since the previous token, saturated at
2^32 - 1. A beat whose layer 0 is void (Equalizer: spatial multiplexing,
section Input formats), or whose D is 0, adds 0. An epoch change clears the
sum. ``eq_meas_valid`` is high for one cycle, the cycle after the token beat
of the subframe leaves, and the sum restarts from zero.

Precoding
---------

In MMSE mode the equalizer models the received RE as ``y = Heff·x + n``, with
x the υ unit-power layer symbols and ``Heff[a][l] = Σ_p H[a][p]·P[p][l]``.
P_A and P_B set the PDSCH EPRE of each antenna port, and H already carries
the amplitude ratio of one port (see the interpolator, section Weights and
amplitude ratio). Every row of the precoding matrix ``W(i)·D(i)·U`` of 3GPP
TS 36.211, section 6.3.4.2, with its scale factors (1/√2, 1/2, 1/√υ)
included, has a power of 1/N for N ports, in closed and open loop and for
every layer count. P is therefore ``√N·W(i)·D(i)·U`` for the context's port
count N (2 or 4) and υ layers, so that every port sends its data at unit
power. The four-port power doubling of the amplitude ratio applies to
transmit diversity only, so no other factor enters.

In closed loop, ``D·U`` is the identity and W is the codebook entry for υ
layers that ``PMI`` names. For two ports it is taken from table 6.3.4.2.3-1
of 3GPP TS 36.211, with the PMI mapping of 3GPP TS 36.213, section 7.2.4:
``PMI`` n is codebook index n for one layer and codebook index n + 1 for two
layers, so two layers use [1 1; 1 -1]/2 (PMI 0) and [1 1; j -j]/2 (PMI 1).
The entry of index 0 for two layers serves open loop only. For four ports it is ``W = W_n^{s} / √υ`` from table
6.3.4.2.3-2, where ``W_n = I - 2·u_n·u_nᴴ / (u_nᴴ·u_n)`` and ``W_n^{s}`` is
the matrix of the columns of ``W_n`` listed in s, in that order:

===== ================================================ ==== ==== =====
n     u_n                                              υ=2  υ=3  υ=4
===== ================================================ ==== ==== =====
0     1, -1, -1, -1                                    14   124  1234
1     1, -j, 1, j                                      12   123  1234
2     1, 1, -1, 1                                      12   123  3214
3     1, j, 1, -j                                      12   123  3214
4     1, (-1-j)/√2, -j, (1-j)/√2                       14   124  1234
5     1, (1-j)/√2, j, (-1-j)/√2                        14   124  1234
6     1, (1+j)/√2, -j, (-1+j)/√2                       13   134  1324
7     1, (-1+j)/√2, j, (1+j)/√2                        13   134  1324
8     1, -1, 1, 1                                      12   124  1234
9     1, -j, -1, -j                                    14   134  1234
10    1, 1, 1, -1                                      13   123  1324
11    1, j, -1, j                                      13   134  1324
12    1, -1, -1, 1                                     12   123  1234
13    1, -1, 1, -1                                     13   123  1324
14    1, 1, -1, -1                                     13   123  3214
15    1, 1, 1, 1                                       12   123  1234
===== ================================================ ==== ==== =====

One layer uses column 1.

In open loop (large-delay CDD, section 6.3.4.2.2), ``D(i)`` is the diagonal
matrix with ``D[m][m] = e^(-j2π·i·m/υ)`` and ``U[m][n] = e^(-j2π·m·n/υ) / √υ``,
for m and n from 0 to υ - 1. For two ports W is the entry of index 0 for two
layers of table 6.3.4.2.3-1 (the identity over √2). For four ports W is the
codebook entry of index ``12 + k`` for υ layers, with
``k = floor(i/υ) mod 4``. i is the RE index of the next section.

The table holds ``P/2``, which is ``W(i)·D(i)·U`` itself for four ports and
``W(i)·D(i)·U/√2`` for two. Every component is held as 20-bit two's
complement with 19 fraction bits (``MQR_EQ_COEF_W``), ``round(2^19·value)``
with halves up, where value is the component of ``P/2``. No component falls
on a half, the largest magnitude is 262144 (1/2), and ports and layers
outside the matrix
are 0. The table holds the 108 legal matrices and is generated by
``rtl/gen/mqr_eq_precode_tables.py`` into ``mqr_eq_precode_rom``.

For antenna a and layer l the effective channel is formed exactly and
rounded once:

* ``v.I = Σ_p (H.I·P.I - H.Q·P.Q)`` and ``v.Q = Σ_p (H.I·P.Q + H.Q·P.I)``,
  over the four ports, with ``H = H[a][p]`` and ``P`` the table's component
  of ``P/2`` for port p and layer l, exact,
* ``heff = sat26((v + 2^12) >>> 13)``, 26-bit signed I and Q
  (``MQR_EQ_HEFF_W``) with 5 fraction bits below the LSB of H and the
  exponent ``eh[a] - 5``, which restores the factor 2.

The magnitudes of a column of ``P/2`` sum to at most 2 and ``|H| <= 2^17.5``,
so ``|heff|`` stays below ``1.001·2^24.5`` and the saturation never acts.

Open-loop precoder cycling
--------------------------

The RE index i counts the REs of the subframe on the ``ch`` stream, in
order, from 0 for the first RE after a token. It restarts at every token and
every epoch change. The equalizer keeps it as two counters, ``d = i mod υ``
and ``k = floor(i/υ) mod 4``, which select ``D(i)`` and, for four ports, the
codebook index ``12 + k``. For two ports only d is used.

Gram accumulation
-----------------

The Gram stage forms, for every RE of MMSE mode, the lower triangle of
``G = Heffᴴ·Heff`` and the matched-filter vector ``z = Heffᴴ·y``, with the
beat exponents of section Per-beat accumulation, ``XE = max over a of
eh[a] + ey[a]`` and ``GE = max over a of 2·eh[a]``, taken over all
``NUM_ANTENNAS`` antennas. For each antenna a, with ``h_l = heff[a][l]`` and
``y = Y[a]``:

============= ============================================================ ==================
term          I and Q                                                      exponent
============= ============================================================ ==================
``g[l][m]``   ``h_l.I·h_m.I + h_l.Q·h_m.Q``, ``h_l.I·h_m.Q - h_l.Q·h_m.I``   ``2·eh[a]``
``t[l]``      ``h_l.I·y.I + h_l.Q·y.Q``, ``h_l.I·y.Q - h_l.Q·y.I``             ``eh[a] + ey[a]``
============= ============================================================ ==================

for l ≥ m and l < υ, so ``g[l][m] = conj(h_l)·h_m`` and ``t[l] = conj(h_l)·y``.
The sums are ``G[l][m] = Σ_a g[l][m] >>> (GE - 2·eh[a])`` and
``z[l] = Σ_a t[l] >>> (XE - eh[a] - ey[a])``, each shift of 63 or more
giving 0 or -1 as before. Each is held in 54 bits signed
(``MQR_EQ_GRAM_ACC_W``) and is exact, so the order of the sums does not
matter. The Q part of a diagonal term is 0. Because heff carries the
exponent ``eh[a] - 5``, the exponents of G and z are ``EG = GE - 10`` and
``EX = XE - 5``, and ``G·2^EG`` and ``z·2^EX`` are
the Gram matrix and the matched-filter vector in the units of the ``ch``
stream. Entries of layers at or above υ are 0.

A layer l below υ whose ``G[l][l]`` is 0 at this point has no channel and
is void (Equalizer: spatial multiplexing, section Input formats).

The noise variance ``nm·2^ne`` of the noise word (section SINR) is then
added to each diagonal entry of a layer below υ, in the LSB of G. With
``q = ne - EG``, the term is ``s = min(nm << q, 2^52 - 1)`` when q >= 0 (the
shift is done wide enough not to lose bits) and
``s = (nm + 2^(-q-1)) >> -q`` otherwise, which is 0 for q <= -11. The
diagonal becomes ``A[l][l] = G[l][l] + s``, still within 54 bits, and the
other entries are ``A[l][m] = G[l][m]``. A and z are then reduced to the
solver's input words as the section Input formats of Equalizer: spatial
multiplexing states.

Flow control, drain and latency
-------------------------------

A beat is accepted only when the output FIFO has room for it and for every
beat in flight on either path, so the datapath never stalls. The FIFO depth
is given in section Rates and ordering. In MRC
and SFBC modes one beat is accepted every ``NUM_ANTENNAS`` cycles at most. A
beat whose tag epoch differs from ``cfg_epoch``, or any beat while
``cfg_input_en`` is low, is accepted in one cycle and dropped. On an epoch
change the pair state and the RE index of open loop are cleared, and beats
still in either path are dropped before the FIFO. Beats already in the FIFO
go out and are dropped downstream, so a beat on ``m_eq`` is never withdrawn.
``eq_busy`` is high while any beat is in the pipeline or the FIFO.
``s_ch_ready`` is low in every cycle in which ``rst_n`` is low, and the bound
checker asserts it.

From acceptance of a beat to its output beat appearing on ``m_eq`` the latency
is ``NUM_ANTENNAS + 18`` cycles in MRC mode. The first symbol of an SFBC pair
leaves with the second, one cycle ahead of it.

Rates and ordering
------------------

The MMSE path works on items. An item is one receive antenna and one pair
of layers, so an RE of one or two layers takes ``NUM_ANTENNAS`` items and an
RE of three or four layers takes ``2·NUM_ANTENNAS``, the pair of layers 0
and 1 of an antenna ahead of the pair of layers 2 and 3. The precoding stage
takes one item per cycle and returns its two heff values four cycles later,
and the Gram stage adds the terms of an item into the sums of the RE and
hands the RE to the solver twelve cycles after its last item. An RE of MMSE
mode is accepted at most every 4 cycles for one or two layers and every 8
cycles for three or four layers, in both builds.

Beats are of two classes, MMSE beats and all others, tokens included. A beat
is accepted only when no beat of the other class is in flight, that is,
accepted and not yet written into the output FIFO. Every beat therefore
reaches the FIFO in the order it was accepted. Because every beat between two
tokens is of one mode (section Input rules), the class changes only after a
token, and the wait costs at most the MMSE latency once per subframe.

From acceptance of an MMSE beat to the solver's result entering the FIFO the
latency is ``n + 16 + LAT`` cycles, with n the number of items of the RE and
LAT the solver latency of Equalizer: spatial multiplexing, section Schedule,
rate and latency (158 cycles in the large build, 76 in the small build).
While ``m_eq`` takes a beat every cycle, the beats in flight at the MMSE rate
need ``ceil((n + 16 + LAT)/P) + 2`` places, where P is the RE's period of 4
or 8 cycles. The FIFO and its credit hold the larger of 32 beats and that
number for the worst layer count, rounded up to a power of two so that no
read can pass the end of its arrays. The need is 47 beats in the large build
(one or two layers, n = 4) and 26 in the small build (n = 2), so the FIFO
holds 64 and 32 beats. The FIFO word is cut into
arrays of at most 4,096 bits, which are kept in flops.

The rate bench of the equalizer (``eq_rate_unit`` with four antennas and
four layers, ``eq_rate_unit_small`` with two and two, in ``make test``)
offers MMSE beats in every cycle, with a context, and so a layer count, drawn
afresh for every RE, and ``m_eq`` ready in every cycle. Over 3,000 REs after
a warm-up it requires the acceptances to be spaced by exactly the period of
each RE (4 or 8 cycles), the outputs to keep that pace and to leave in
order, every RE to reach ``m_eq`` ``n + 16 + LAT + 1`` cycles after its
acceptance (one cycle through the FIFO), and in the large build the stream
to mix both periods. It measures 179 and 183 cycles in the large build and
95 in the small build.

Error budget
------------

On a noiseless flat channel every equalized point must land within one LSB
of the transmitted point, on the worst RE whose point the same algorithms,
computed exactly from the same 16-bit samples, place less than half an LSB
from the transmitted point. The rule applies to every scheme, layer count,
port count, P_A and P_B, and at every place of the FFT window. Such a point
lies at ``x + e`` with ``|e| < 0.5`` LSB, and ``|round(x + e) - x| < |e| +
0.5 < 1``, so at such a point only the fixed-point chain can break the
invariant.

The exact computation applies the gain word to the 16-bit samples (DC_SHIFT
0), derotates each sample by the receiver's oscillator phase ``2πφ/2^32``
(Tracking, section Oscillator), takes the window where the tracking unit
places it (the tag's ``adv``), and then a DFT, the removal of the window
ramp, least squares against the Gold sequence, the interpolator's taps and
brackets with exact weights, and zero forcing of the channel times the
transmitter's precoder scaled by √N, SFBC combining or MRC, all in double
precision. Fed with the transmitter's unrounded samples and derotated by the
transmitter's own offset, it returns every transmitted point within
10^-3 LSB.

The share of each stage is measured on the C model by ``make budget``, which
runs a chain of the receiver in double precision and puts the model's stages
into it one at a time from the input on, comparing each point with the run
before and with the transmitted point. Figures are in LSB of the
equalized-point word, per I or Q component over every layer point. The
``sfbc`` set (the default) covers 20 MHz, two receive antennas, cells 0 and
503, a single port and SFBC on two and four ports, QPSK to 256QAM, window
backoffs 0, 16, 72 and 144 and an input 12 dB below full scale. The
``spatial`` set (``BUDGET_CASES=spatial``) covers four receive antennas and
four ports over a unitary channel, 256QAM on every RB and NSYM 14 at backoff
4, in eight cases: closed loop with 3 layers at PMI 0 and 8, with 2 layers
at PMI 9 and 13, and open loop with 2 and 4 layers, at P_A 0 and +3 dB and
P_B 1 to 3. Each case runs at eight input levels from 4,480 to 1,700 rms per
component in steps of 1.2 dB, so that the symbols meet the FFT's block
exponent at exponents 3 to 6. The ``full`` set (``BUDGET_CASES=full``)
covers the cases of large_power_full on the same channel, 24 subframes at
P_A +3 dB with closed loop on 3 layers and open loop on 4 or 2 by turns, CFI
1 and 2 and P_B 0 to 3, once at 3,500 rms and once aimed at 6,000 rms, which
the peak limit of 30,000 holds at 4,317 to 6,000 rms. Its receiver's
frequency word is 32, as the acquisition leaves it on a channel without
offset, so its oscillator row also holds that error of 0.23 Hz. No input
sample clips and no FFT symbol saturates in any set.

======================== ========= ========= ========= ========= ========= =========
stage                    ``sfbc``  ``sfbc``  spatial   spatial   ``full``  ``full``
                         rms       worst     rms       worst     rms       worst
======================== ========= ========= ========= ========= ========= =========
16-bit input             0.022     0.163     0.064     0.939     0.041     0.462
oscillator               0.000     0.000     0.000     0.000     0.023     0.316
FFT                      0.001     0.006     0.001     0.010     0.001     0.013
ramp removal             0.001     0.006     0.001     0.011     0.001     0.010
CRS estimator            0.000     0.000     0.000     0.000     0.000     0.000
interpolator             0.001     0.006     0.001     0.011     0.001     0.010
equalizer rounding       0.178     0.506     0.284     0.502     0.284     0.502
whole chain              0.178     0.583     0.293     1.045     0.291     0.880
======================== ========= ========= ========= ========= ========= =========

The equalizer row is the rounding into the word together with the
equalizer's own error, the MMSE solver in the ``spatial`` and ``full`` sets.
The ``sfbc`` and ``spatial`` sets run at a frequency word of 0, where the
phase stays 0 and the derotator's cosine and sine are exactly 1 and 0, so
the oscillator passes the samples unchanged. Elsewhere its output keeps
three fraction bits below the input's LSB, and its rounding carries about an
eighth of the input's. With a 1 kHz offset matched by the frequency word
(``BUDGET_CFO=1000``) the oscillator adds 0.003 LSB rms and 0.024 LSB worst
in the ``sfbc`` set, and the chain stays within 0.583 LSB. The CRS estimator
adds nothing because its least-squares step is exact.

Against the exact computation of the rule, the table below gives the chain's
own error with every stage ahead of the equalizer fixed and the equalizer
exact, the points with every stage fixed that round to another word than the
exact computation, and the points that the rule covers.

=============================== ============= ============= =============
figure                          ``sfbc``      spatial       ``full``
=============================== ============= ============= =============
own error, rms (LSB)            0.0016        0.0022        0.0057
own error, worst (LSB)          0.010         0.017         0.065
components beyond 0.05 LSB      0             0             14
points on another word          958           11,500        22,068
points covered                  316,924       2,358,849     1,948,430
points not covered              0             319           2
worst covered point (LSB)       0.583         0.971         0.880
covered points beyond 1 LSB     0             0             0
worst exact distance (LSB)      0.163         0.939         0.508
=============================== ============= ============= =============

The largest errors of the ``spatial`` set come from the 16-bit input and
not from a fixed-point stage. Each channel value is formed from single-RE
least-squares estimates, extrapolated in frequency at the band edges and in
time after the last CRS symbol with weights of up to 1.71, and the precoder
adds the values of four ports. The input's rounding is carried through all
of this, and its share is largest at P_A +3 dB, where the CRS lies 3 dB below
the data. Every point beyond one LSB in these runs lies where the exact
computation is half an LSB or more from the transmitted point, so the rule
does not cover it. The tables below give the runs per input level as
measurements.

========= ============= ================ =========== ============= ========= ==================
input rms whole chain   all but the      16-bit      worst covered points    subframes beyond
          worst (LSB)   equalizer (LSB)  input alone point (LSB)   not       1 LSB
                                         (LSB)                     covered
========= ============= ================ =========== ============= ========= ==================
4,482     0.731         0.341            0.336       0.731         0         0 of 8
3,904     0.731         0.481            0.477       0.731         0         0 of 8
3,400     0.806         0.398            0.392       0.806         0         0 of 8
2,961     0.806         0.457            0.461       0.806         0         0 of 8
2,579     1.045         0.567            0.571       0.880         9         2 of 8
2,246     1.045         0.783            0.784       0.971         19        1 of 8
1,956     1.045         0.766            0.764       0.971         64        3 of 8
1,704     1.045         0.942            0.939       0.971         227       5 of 8
========= ============= ================ =========== ============= ========= ==================

============== ============= ================ =========== ============= ========= ==================
``full`` input whole chain   all but the      16-bit      worst covered points    subframes beyond
rms            worst (LSB)   equalizer (LSB)  input alone point (LSB)   not       1 LSB
                                              (LSB)                     covered
============== ============= ================ =========== ============= ========= ==================
3,500          0.880         0.549            0.462       0.880         2         0 of 24
4,317 to 6,000 0.731         0.420            0.322       0.731         0         0 of 24
============== ============= ================ =========== ============= ========= ==================
