Interpolator
============

Each carrier lane has one interpolator (``mqr_interp``). It takes the data REs
of the ``re`` stream in subcarrier order, reads the LS estimates of the CRS
estimator, and puts every RE on the ``ch`` stream together with the channel of
every (antenna, port) pair at its subcarrier. The channel is interpolated
linearly in frequency between the two CRS of the port that bracket the RE, in
each of up to two CRS symbols of the port (the taps), and linearly in time
between the taps. It is scaled by the PDSCH-to-CRS amplitude ratio of the data
symbol, so the equalizer sees the channel of the data RE itself.

The unit holds the two bracketing estimates of every port and tap in
registers and reads a CRS estimate only when the RE walk passes it. Every
CRS estimate that a symbol needs is therefore read once per data symbol, and
an RE costs one cycle of the read stage unless it needs reads beyond its
first.

Ports
-----

========================== ====== =================================================
port                       dir    description
========================== ====== =================================================
``cfg_input_en``           in     carrier input enable
``cfg_epoch``              in     carrier epoch
``cfg_cell_id``            in     physical cell identity, 0 to 503
``ctx_table``              in     the carrier's four subframe contexts
``s_re_*``                 in     ``re`` stream (see the internal streams)
``est_rd_en``              out    estimate read strobe
``est_rd_addr``            out    {port, slot, m}
``est_rd_data``            in     LS estimates of all antennas, 48 bits each,
                                  three cycles after ``est_rd_en``
``est_rd_exp``             in     exponent of each antenna's estimate word
``est_rd_noise``           in     noise variance of the CRS symbol
``est_release``            out    the estimates of a symbol have been read
``m_ch_*``                 out    ``ch`` stream (see the internal streams)
``ip_busy``                out    the unit holds work of the carrier
========================== ====== =================================================

The context fields used are the bandwidth, the CRS port count, the number of
downlink symbols (``NSYM``), the transmission scheme, P_A and P_B. The tag
fields used are ctx, epoch, sym and cpext. The estimate slots are derived from
the tag, so ``s_re_est_slot`` is not used.

Number formats
--------------

An estimate is 24-bit two's complement I (bits 23:0) and Q (bits 47:24)
(``MQR_EST_W`` each), and ``H·2^e`` is √2 times the channel gain, where ``e``
is the exponent of the estimate word returned with it. The unit assumes that
the exponent of a port's estimates is the same for every index m of a CRS
symbol and antenna, and that it lies in -32 to 20, so that every channel
exponent below fits its 6-bit field. The two taps of a port generally have
different exponents. The noise word is passed through unchanged.

The data RE of each antenna (``ch_y``) and its exponent (``ch_y_exp``) are
the ``data`` and ``exp`` of the ``re`` beat, passed through unchanged. The
exponent can differ from RE to RE and from antenna to antenna, because the
RE buffer chooses a shift for every RE (RE buffer, section Ramp removal).

The channel value of antenna a and port p is ``h·2^c`` with h the 18-bit
word of ``ch_h`` and c = ``ch_h_exp[a]``, in the units of the data RE, and
is the channel itself (the estimates' √2 is taken out by the weights).

In the rules below, ``x >>> s`` is an arithmetic right shift (floor) and
``round(v)`` is the nearest integer with halves rounded up. Every product
and sum is exact.

Taps
----

The CRS symbols of a port group in the subframe are, for group 0 (ports 0 and
1) and group 1 (ports 2 and 3):

======= ================ ================
group   normal CP        extended CP
======= ================ ================
0       0, 4, 7, 11      0, 3, 6, 9
1       1, 8             1, 7
======= ================ ================

Only the positions below ``NSYM`` of the symbol's context are kept. Written
in order, they are p_0 < p_1 < ... < p_(n-1), and i is the ordinal of p_i.
For data symbol ``sym`` of the subframe, every port of the group uses one or
two taps:

===================================== ========================= =========================
case                                  taps                      tau
===================================== ========================= =========================
``sym = p_i``                         p_i                       none, b1 = 0
``p_i < sym < p_(i+1)``               p_i and p_(i+1)           (sym - p_i) / (p_(i+1) - p_i)
``sym > p_(n-1)`` and n >= 2          p_(n-2) and p_(n-1)       (sym - p_(n-2)) / (p_(n-1) - p_(n-2))
n = 1, or ``sym < p_0``               p_0                       none, b1 = 0
===================================== ========================= =========================

The third case is a linear extrapolation from the last two CRS symbols of
the group, and the fourth a hold. The single tap of the first and fourth
cases is tap 0. With two taps, tap 0 is the earlier CRS symbol, and the time
weight of the later tap is ``b1 = round(2^24·tau)``, 26-bit unsigned (0 to
2^25). tau has a denominator of 3, 4, 6 or 7, so no value falls on a half.
With every position kept, tau is:

======= ====== ============================================================
CP      group  tau for sym, two-tap symbols only
======= ====== ============================================================
normal  0      1 to 3 and 8 to 10: 1/4, 2/4, 3/4. 5 and 6: 1/3, 2/3.
               12 and 13: 5/4, 6/4
normal  1      2 to 7: 1/7 to 6/7. 9 to 13: 8/7 to 12/7
ext.    0      1 and 2, 4 and 5, 7 and 8: 1/3, 2/3. 10 and 11: 4/3, 5/3
ext.    1      2 to 6: 1/6 to 5/6. 8 to 11: 7/6 to 10/6
======= ====== ============================================================

A shorter downlink part follows the same rule. For example, with normal CP
and ``NSYM`` = 9, group 0 keeps 0, 4 and 7, and symbol 8 takes taps 4 and 7
with tau = 4/3. With ``NSYM`` = 11, symbol 10 takes the same taps with
tau = 2, the largest value, for which the earlier tap's weight is -1.
Interpolation never crosses a subframe boundary. The table is generated by
``rtl/gen/mqr_ip_tables.py``.

Tap p_i is read from estimate slot i for group 0 and from slot
``i + 2·(ctx mod 2)`` for group 1, which is the slot that the CRS estimator
wrote it to.

Extrapolation is used after the last CRS symbol rather than a hold, because a
timing drift or a residual CFO turns the phase linearly in time, which
extrapolation follows. At high Doppler the channel also decorrelates over the
five symbols after symbol 8, which group 1 otherwise sees as a constant.

Frequency shift
---------------

With L = 7 symbols per slot for normal CP and 6 for extended CP, the slot of
a symbol is ``s = (sym >= L)`` and its symbol in the slot is
``l = sym - L·s``. The second CRS symbol of ports 0 and 1 in a slot is
``l4`` = 4 for normal CP and 3 for extended CP. The CRS positions follow 3GPP TS 36.211, section 6.10.1, so the
frequency shift ``v`` of a tap depends only on the parity of its ordinal i:

==== ============== ==============
port v, i even      v, i odd
==== ============== ==============
0    0              3
1    3              0
2    0              3
3    3              0
==== ============== ==============

The first subcarrier offset of port p in tap t is ``k0 = (v + cell_id mod 6)
mod 6``, and CRS m of the tap sits at subcarrier ``c(m) = 6m + k0``, m = 0 to
``M - 1`` with ``M = 2·NRB``. The bandwidth code gives NRB = 6, 15, 25, 50, 75
and 100 for codes 0 to 5. Codes 6 and 7 are refused by the control unit and
are treated as 100 here. A port count code of 3 is treated as one port.

Bracket and distance
--------------------

Subcarrier ``sc`` counts used subcarriers and skips DC, so subcarriers
``half - 1`` and ``half`` (``half = 6·NRB``) lie two bins apart. For each active
port and each of its taps, the unit finds from the tap's own ``k0`` the lower
CRS index ``m`` and the distance ``t`` in bins from CRS m to the RE:

1. ``q = (sc·2731) >> 14`` (equal to ``floor(sc/6)`` for every sc below 2048)
   and ``r = sc - 6q``.
2. If ``r >= k0``, ``m = q`` and ``t = r - k0``. Otherwise ``m = q - 1`` and
   ``t = r - k0 + 6``.
3. If ``m < 0``, then ``m = 0`` and ``t = r - k0`` (extrapolation below the
   first CRS, t from -5 to -1).
4. If ``m > M - 2``, then ``m = M - 2`` and ``t = t + 6`` (extrapolation above
   the last CRS, t from 6 to 11).
5. If ``m = NRB - 1`` the bracket spans DC and its length is ``d = 7``, and
   ``t = t + 1`` when ``sc >= half``. Every other bracket has ``d = 6``.

The estimates used are those of CRS m and m + 1 of the port in the tap's CRS
symbol. The two taps of a port have different shifts whenever their
ordinals differ in parity, so their brackets differ.

Weights and amplitude ratio
---------------------------

The frequency weight of the upper estimate is ``w1 = round(2^24·t/d)``,
26-bit signed. The products never fall on a half, and t/d takes the values:

=== ===========================================================
d   t/d, from the lowest t up
=== ===========================================================
6   t = -5 to 11: -5/6 to 11/6 in steps of 1/6
7   t = 0 to 6: 0 to 6/7 in steps of 1/7
=== ===========================================================

The amplitude ratio follows 3GPP TS 36.213, section 5.2. P_A codes 0 to 7
stand for -6, -4.77, -3, -1.77, 0, 1, 2 and 3 dB. The data symbol is a CRS
symbol when ``l = 0``, ``l = l4``, or the port count is 4 and ``l = 1``. In a
CRS symbol the power ratio ``ρ_B/ρ_A`` of Table 5.2-1 applies: 1, 4/5, 3/5 and 2/5
for P_B = 0 to 3 with one port, and 5/4, 1, 3/4 and 1/2 with two or four ports.
Outside CRS symbols the ratio is 1. When the port count is 4 and the scheme is
transmit diversity, the power is doubled (the 10·log10(2) dB term). The
amplitude is ``α = sqrt(10^(P_A/10) · g · ratio)``, with g = 2 for four-port
transmit diversity and 1 otherwise. Because the estimates are √2 times the
channel (see the CRS estimator), the unit holds

``γ = round(2^24·α/√2)``

25-bit unsigned with 24 fraction bits. The table below lists every value
(columns: ratio 1, then one port P_B = 1, 2, 3, then two or four ports P_B =
0, 1, 2, 3). No value lies within 0.004 of a half. The table is generated by
``rtl/gen/mqr_ip_tables.py``.

==== === ======== ======== ======== ======== ======== ======== ======== ========
P_A  g   1        4/5      3/5      2/5      5/4      1        3/4      1/2
==== === ======== ======== ======== ======== ======== ======== ======== ========
0    1   5945726  5318019  4605540  3760407  6647524  5945726  5149150  4204263
1    1   6850226  6127028  5306162  4332463  7658785  6850226  5932470  4843841
2    1   8398561  7511902  6505498  5311717  9389877  8398561  7273367  5938680
3    1   9676201  8654658  7495153  6119767  10818322 9676201  8379836  6842108
4    1   11863283 10610843 9189260  7502999  13263554 11863283 10273905 8388608
5    1   13310823 11905562 10310519 8418503  14881952 13310823 11527511 9412173
6    1   14934989 13358260 11568592 9445716  16697825 14934989 12934080 10560632
7    1   16757333 14988214 12980174 10598268 18735268 16757333 14512276 11849224
0    2   8408526  7520815  6513217  5318019  9401018  8408526  7281998  5945726
1    2   9687682  8664927  7504047  6127028  10831158 9687682  8389779  6850226
2    2   11877359 10623433 9200163  7511902  13279291 11877359 10286095 8398561
3    2   13684215 12239534 10599748 8654658  15299418 13684215 11850878 9676201
4    2   16777216 15005998 12995576 10610843 18757498 16777216 14529495 11863283
5    2   18824346 16837007 14581276 11905562 21046259 18824346 16302362 13310823
6    2   21121264 18891432 16360460 13358260 23614291 21121264 18291551 14934989
7    2   23698447 21196536 18356738 14988214 26495670 23698447 20523458 16757333
==== === ======== ======== ======== ======== ======== ======== ======== ========

The amplitudes of the taps of a port group are

* ``γ_1 = (γ·b1 + 2^23) >>> 24`` and ``γ_0 = γ - γ_1``,

27-bit signed (``|γ_t| <= 52991340``), so ``γ_0 = γ`` and ``γ_1 = 0``
with one tap. The frequency weights of tap t are, with w1 of the tap's own
bracket,

* ``a_t1 = (γ_t·w1 + 2^23) >>> 24`` and ``a_t0 = γ_t - a_t1``,

28-bit signed with 24 fraction bits (``|a| <= 97150789``). Each weight is
therefore rounded once from an exact product, and the two weights of a tap
sum to ``γ_t`` and the four weights of a port to γ exactly.

P_A and P_B give the PDSCH EPRE of each antenna port for every scheme, so α
is the amplitude of one port. The equalizer's precoders send every port
that carries data at unit power: SFBC without the 1/√2 of the 3GPP TS 36.211
precoder, and spatial multiplexing with √N times its precoding matrix for N
ports (Equalizer, section Precoding). The equalizer then models a data RE
as the product of this channel, its precoder and the unit-power symbols.

Weight precision
----------------

Let ``Γ = α/√2``, ``τ_1 = tau``, ``τ_0 = 1 - tau``, ``ω_1 = t/d`` and
``ω_0 = 1 - t/d``, so that the exact weight of estimate j of tap t is
``Γ·τ_t·ω_j``, and let u = 2^-24. γ, b1 and w1 are each within u/2 of their
exact values. Summing the rounding of each step weighted by the largest
factor it meets (``|γ·u| < 1.58``, ``|γ_t·u| < 3.16``, ``|τ| <= 2``,
``|ω| < 1.84``), ``γ_1·u`` is within 2.3u of ``Γ·τ_1``, ``γ_0·u`` within
2.8u of ``Γ·τ_0``, and every weight ``a·u`` within 7.3u of its exact value.

On a flat channel the four estimates of a port are equal (H, with one
exponent), and the channel value is ``γ·u·H`` because the weights sum to γ.
The only weight error is then that of γ, at most u/2 against ``Γ·H``, which
is a relative error of at most ``2^-25/Γ`` and below 1.4·10^-7 for the
smallest Γ (0.2241, P_A -6 dB, one port, P_B 3). Because every output
component is below 2^17 in magnitude (section Output exponent and rounding),
this error is below 2^17 · 2^-25 / 0.2241 = 0.0175 LSB of the output word.
With estimates that differ, the weight errors add at most 7.3u times the
sum of the four differences ``|H_j - H|`` from any common value H, because the
weights' errors sum to that of γ.

Channel value
-------------

For antenna a, active port p and tap t, with ``H_t0`` and ``H_t1`` the
estimates of CRS m and m + 1 of the tap and ``e_t`` their exponent, I and Q
are first formed exactly per tap:

``v_t = a_t0·H_t0 + a_t1·H_t1`` (53-bit signed, ``|v_t| < 2^51``, with 24 fraction
bits below the LSB of H)

The taps are aligned to the larger exponent, ``E_ap = max over the port's
taps of e_t``, and summed:

``v = sum over taps of (v_t >>> (E_ap - e_t))``

Only the tap with the smaller exponent is shifted. A shift of 53 or more
leaves 0 or -1. With one tap, ``E_ap = e_0`` and ``v = v_0``. v is the floor
of the exact sum in units of ``2^(E_ap - 24)``, and ``|v| < 2^51``: the weights'
magnitudes of a port sum to at most 12.7 (time extrapolation of symbol 10
with ``NSYM`` = 11 at a band edge, with α = 2.23) and ``|H| <= 2^23``.

Output exponent and rounding
----------------------------

The ports of one antenna share one exponent. With ``E_max`` the largest
``E_ap`` over the active ports of the antenna and ``c_min = max(E_max - 23,
-32)``, each component is rounded as

``h = round(v / 2^k) = (v + 2^(k-1)) >>> k`` with ``k = c + 24 - E_ap``,

where the channel exponent c (``ch_h_exp[a]``) is the smallest integer of at
least ``c_min`` for which every component h of every active port of the
antenna lies strictly between -2^17 and 2^17. Because ``c >= c_min``, k is at
least 1, and the floor in the alignment does not change the result:
``(floor(x) + 2^(k-1)) >>> k`` equals ``floor(x/2^k + 1/2)`` for every real x.
Each h is therefore the exact interpolation of the estimates with the weights
above, rounded once. Ties are rounded up. Inactive ports (p at or above the
port count) carry zero and take no part in the choice of c.

The unit finds c without trying exponents in turn:

1. ``λ_p`` is the bit length of the OR of the one's complement magnitudes
   (``x`` for ``x >= 0``, ``-x - 1`` otherwise) of I and Q of port p, 0 when
   that OR is 0. It is at most 51.
2. ``X`` is the largest ``λ_p + E_ap`` over the active ports with ``λ_p > 0``,
   and ``c_0 = X - 41``. If there is no such port, or ``c_0 < c_min``, then
   ``c = c_min``.
3. Otherwise each component is shifted to ``s = v >>> (k_0 - 1)`` with
   ``k_0 = c_0 + 24 - E_ap``, which lies in -2^18 to 2^18 - 1. If some
   component of the antenna has ``s = 2^18 - 1`` or ``s = -2^18`` (its
   rounding would reach 2^17 in magnitude), then ``c = c_0 + 1`` and
   ``h = ((s >>> 1) + 1) >>> 1``. Otherwise ``c = c_0`` and
   ``h = (s + 1) >>> 1``.

Both forms of step 3 equal ``(v + 2^(k-1)) >>> k`` at their c, because
``floor(floor(x)/2) = floor(x/2)``. At ``c_0 - 1`` the component that sets X
rounds to 2^17 or beyond in magnitude, so c is the smallest exponent.

The largest component magnitude of an antenna therefore lies in [2^16, 2^17)
(17 or 18 significant bits), with these exceptions:

* Every component is 0, because every v of the antenna is 0 or -1.
* c is held at ``E_max - 23``, which needs every channel component of the
  antenna below ``2^(E_max - 7)``, which is 2^-7 of the LSB of the estimate
  word with the largest exponent. The weights of a port sum to γ > 0.22, so
  this happens only when the estimates around the RE are zero or cancel.
* c is held at -32, which needs every channel component below 2^-16.

With estimate exponents of -32 to 20, c lies in -32 to 31: ``λ_p <= 51``
gives ``c_0 + 1 <= 31``.

The bound checker asserts, for every beat entering the output FIFO and every
active port, that k is at least 1, that ``|v| < 2^51``, that h is
``(v + 2^(k-1)) >>> k`` computed from the v of the beat, that every ``|h|`` is
below 2^17, that c is at least ``c_min`` and at most 31, and that c equals
``c_min`` or some active component rounds to 2^17 or more in magnitude at
``c - 1``, and that the largest component is at least 2^16 unless c is
``c_min`` or every component is zero. It also asserts that inactive ports carry zero and that every
estimate exponent returned is at most 20.

``ch_noise`` is the noise word of port 0's first tap, which is its earlier
CRS symbol, or its only one. ``ch_y``, ``ch_y_exp``, ``sc``, ``tag``,
``last``, ``left`` and ``eos`` are those of the ``re`` beat. The channel
fields of a token beat are zero.

Read schedule
-------------

The brackets of all ports and taps are empty at reset, after an epoch
change, and after a beat with ``last`` or ``eos``. For each RE the unit
issues the reads below, one per cycle, in the order port 0 tap 0, port 0
tap 1, port 1 tap 0 and so on, each with the tap's estimate slot:

========================================== ===================================
state of the tap's bracket (base b)        reads
========================================== ===================================
empty, or m is neither b nor b + 1         m, then m + 1
m = b + 1                                  m + 1 (the old upper moves down)
m = b                                      none
========================================== ===================================

An RE with n reads occupies the read stage for max(1, n) cycles. The first
RE of a symbol with four ports and two taps needs 16 reads. Inside a fully
allocated symbol, the brackets of the two taps of a port move at
subcarriers three apart, so with four ports and two taps four of every six
REs need no read and the other two need four each.

Estimate release
----------------

``est_release`` tells the RE buffer that the unit has issued every estimate
read of a symbol, so that the estimate slots the symbol reads may be
refilled (RE buffer, section Estimate guard). It is high for one cycle, in
the cycle after the last read of the symbol's last RE (the beat accepted with
``s_re_last``) is issued. When that RE needs no read, because its brackets
are already loaded, the pulse comes in the cycle after the RE reaches the
read stage. Reads are issued in beat order, so no read of the symbol follows
the pulse. The pulse comes once per symbol and in symbol order, also when
the RE waits in the read stage for an output FIFO credit.

No other beat gives a pulse:

* An end-of-subframe token gives none.
* A symbol with no data REs sends no beat and gets none. The RE buffer drops
  its references when it reads it.
* A beat dropped as stale at the input, or flushed from the pipeline by an
  epoch change, gives none. A pulse already due in the cycle of the epoch
  change still appears, and the RE buffer, which clears the carrier's guard
  in that cycle, ignores it.

The pulse does not wait for the read data, which returns three cycles after
each read. A slot freed by the release is written again only after the FFT
has taken the CRS symbol that reuses it and that symbol's CRS REs have
reached the CRS estimator, at least a symbol of FFT output later.

The bound checker asserts that every pulse follows a cycle in which the read
stage held a last RE with all its reads issued, and that every last RE is
released exactly once, no later than the cycle it leaves the read stage.

Flow control, drain and latency
-------------------------------

The datapath after the read stage never stalls. An RE leaves the read stage
only when the output FIFO (six beats) has room for it and for every beat
already past the read stage, and the stages before it hold their beats
otherwise. A beat whose tag epoch differs from ``cfg_epoch``, or any beat
while ``cfg_input_en`` is low, is accepted and dropped. When the epoch
changes, the brackets are emptied and beats still in the pipeline are
dropped before the FIFO. Beats already in the FIFO go out and are dropped
downstream, so a beat on ``m_ch`` is never withdrawn. ``ip_busy`` is high
while any beat is in the pipeline or the FIFO. The input has a skid buffer,
so ``s_re_ready`` comes from a register, gated low while ``rst_n`` is low,
and the bound checker asserts that it is low in reset.

Every product of the weights and of the channel value is formed from four
pieces of its operands' halves, and every sum of them in a part below and a
part above a split at bit 26 to 28, so that no carry runs over more than 38
bits in a cycle. Synthesis built the longer sums as ripple chains, which
missed the clock at the slow corner. The complements are formed as products
of their own, ``γ_0 = (γ·b0 + 2^23 - 1) >>> 24`` with ``b0 = 2^24 - b1``
and ``a_t0 = (γ_t·w0 + 2^23 - 1) >>> 24`` with ``w0 = 2^24 - w1``, both
from the tables. Rounded with halves down, they equal ``γ - γ_1`` and
``γ_t - a_t1`` exactly, and no subtraction lies on a multiplier's input.

The tap amplitudes take three stages before the read stage: the pieces, the
two parts, and their sum with the rounding. The estimates read for an RE are
in its bracket registers four cycles after its last read (the three-cycle
read latency of the estimate read port and the bracket register), so the
frequency weights are computed in three stages after the read stage in the
same way and wait in the pipeline until then. The weights are registered
beside the multipliers of each antenna, once for the real and once for the
imaginary products, to keep the fan-out of a weight register low, and the
amplitudes are kept in one copy per port and weight for the same reason.

In the cycle the estimates are in place, the pieces of each tap's products
are registered, then the two parts of ``v_t``, then ``v_t``, while the
alignment shifts ``E_ap - e_t`` are formed. The taps are shifted into
alignment in the next cycle, which also sums their low 16 bits, and the
cycle after sums the rest with the carry to v. The output exponent then
takes three stages per antenna: the bit lengths ``λ_p`` and the candidates
``λ_p + E_ap - 41``, then the largest of ``c_min`` and the candidates, which
is ``max(c_0, c_min)``, and the shifts ``k_0 - 1`` (``c_min`` is formed with
the estimates), then the shift of every component to s. The choice
between c_0 and c_0 + 1 and the rounding of s feed the output FIFO in the
last cycle. Reads of the next RE are issued while earlier reads are in
flight, and take effect in issue order.

From the cycle a beat is accepted to the cycle it can appear on ``m_ch`` the
latency is 19 cycles plus one for every read beyond the first. The FIFO
credit is held only from the read stage on, so a read stage busy with the
reads of one RE does not hold the credits of the REs behind it. With the
six-beat FIFO, a beat holds its credit for 14 cycles when ``m_ch_ready``
stays high, which limits the unit to one RE every 2.33 cycles. The lane needs
one RE every four cycles with any port count. The FIFO is cut into two
arrays of at most 4096 bits, which are kept in flops.

The rates below were measured by the unit testbench (``interp_unit`` in
``make test``) over one fully allocated 20 MHz symbol with ``m_ch_ready``
high, from the first beat on ``m_ch`` to the last. The limits are one RE
every four cycles with four ports, and with one and two ports the 3.25 cycles
per RE of frequency interpolation alone.

===================================== ======= ================ =============
case                                  taps    cycles per RE    limit
===================================== ======= ================ =============
four ports, symbol 2                  2 and 2 2.333            4.00
four ports, symbol 8                  2 and 1 2.331            4.00
four ports, extended CP, symbol 10    2 and 2 2.333            4.00
two ports, symbol 5                   2       2.329            3.25
one port, symbol 2                    2       2.328            3.25
one port, symbol 4                    1       2.328            3.25
===================================== ======= ================ =============

The same testbench measures the latency of the first RE of a symbol, which
reads every estimate of its brackets (22 cycles with one port and two taps,
34 with four ports and two taps), and that of an RE without a read
(19 cycles). It also checks that every estimate of every tap is read exactly
once per symbol and nothing else is read, and compares the channel values,
exponents and noise word of every beat with the model over an estimate store
whose magnitudes and exponents differ from slot to slot. It checks on every
beat that the largest component of each antenna lies in [2^16, 2^17) unless
the exponent is at ``c_min``. Two slots of port 0 hold estimates near full
scale with alternating signs, and with γ = 2^23 (P_A 0 dB, P_B 3) their
values round up to 2^17 at ``c_0``. On the last antenna, zero estimates at
exponent 20 beside estimates at -14 hold the exponent at ``c_min`` with
nonzero values. The testbench fails unless both cases occur (the first seen
as a largest component of exactly 2^16). The data RE, its exponent, ``left``
and ``last`` of every beat must be those sent, with random data and exponents
of -15 to 9.
