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
``est_rd_data``            in     LS estimates of all antennas, 40 bits each,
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

An estimate is 20-bit two's complement I (bits 19:0) and Q (bits 39:20)
(``MQR_EST_W`` each), and ``H·2^e`` is √2 times the channel gain, where ``e``
is the exponent of the estimate word returned with it. The unit assumes that
the exponent of a port's estimates is the same for every index m of a CRS
symbol and antenna, and that it lies in -32 to 27, so that every channel
exponent below fits its 6-bit field. The two taps of a port generally have
different exponents. The noise word is passed through unchanged.

The data RE of each antenna (``ch_y``) and its exponent (``ch_y_exp``) are
the ``data`` and ``exp`` of the ``re`` beat, passed through unchanged. The
exponent can differ from RE to RE and from antenna to antenna, because the
RE buffer chooses a shift for every RE (RE buffer, section Ramp removal).

In the rules below, ``x >>> s`` is an arithmetic right shift (floor),
``round(v)`` is the nearest integer with halves rounded up, and ``sat18`` clamps
to -131072 to 131071. Every sum is exact.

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
``sym = p_i``                         p_i                       none, b = 65536
``p_i < sym < p_(i+1)``               p_i and p_(i+1)           (sym - p_i) / (p_(i+1) - p_i)
``sym > p_(n-1)`` and n >= 2          p_(n-2) and p_(n-1)       (sym - p_(n-2)) / (p_(n-1) - p_(n-2))
n = 1, or ``sym < p_0``               p_0                       none, b = 65536
===================================== ========================= =========================

The third case is a linear extrapolation from the last two CRS symbols of
the group, and the fourth a hold. With two taps, the weight of the later tap
is ``b1 = round(65536·tau)`` (no value falls on a half), and that of the
earlier tap is ``b0 = 65536 - b1``, which is negative when extrapolating.
With every position kept, b1 is:

======= ====== ============================================================
CP      group  b1 for sym, two-tap symbols only
======= ====== ============================================================
normal  0      1 to 3 and 8 to 10: 16384, 32768, 49152. 5 and 6: 21845,
               43691. 12 and 13: 81920, 98304
normal  1      2 to 7: 9362, 18725, 28087, 37449, 46811, 56174. 9 to 13:
               74898, 84261, 93623, 102985, 112347
ext.    0      1 and 2, 4 and 5, 7 and 8: 21845, 43691. 10 and 11: 87381,
               109227
ext.    1      2 to 6: 10923, 21845, 32768, 43691, 54613. 8 to 11: 76459,
               87381, 98304, 109227
======= ====== ============================================================

A shorter downlink part follows the same rule. For example, with normal CP
and ``NSYM`` = 9, group 0 keeps 0, 4 and 7, and symbol 8 takes taps 4 and 7
with b1 = 87381. With ``NSYM`` = 11, symbol 10 takes the same taps with
b1 = 131072 and b0 = -65536, which are the extremes of the table, so b is
19-bit signed. Interpolation never crosses a subframe boundary. The table is
generated by ``rtl/gen/mqr_ip_tables.py``.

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

The frequency weight of the upper estimate is ``w1 = round(65536·t/d)``, and
``w0 = 65536 - w1``. The products never fall on a half, and the values are:

=== ==================================================================================
d   w1, from the lowest t up
=== ==================================================================================
6   t = -5 to 11: -54613, -43691, -32768, -21845, -10923, 0, 10923, 21845, 32768,
    43691, 54613, 65536, 76459, 87381, 98304, 109227, 120149
7   t = 0 to 6: 0, 9362, 18725, 28087, 37449, 46811, 56174
=== ==================================================================================

The amplitude ratio follows 3GPP TS 36.213, section 5.2. P_A codes 0 to 7
stand for -6, -4.77, -3, -1.77, 0, 1, 2 and 3 dB. The data symbol is a CRS
symbol when ``l = 0``, ``l = l4``, or the port count is 4 and ``l = 1``. In a
CRS symbol the power ratio ``ρ_B/ρ_A`` of Table 5.2-1 applies: 1, 4/5, 3/5 and 2/5
for P_B = 0 to 3 with one port, and 5/4, 1, 3/4 and 1/2 with two or four ports.
Outside CRS symbols the ratio is 1. When the port count is 4 and the scheme is
transmit diversity, the power is doubled (the 10·log10(2) dB term). The
amplitude is then

``α = round(16384·sqrt(10^(P_A/10) · g · ratio))``

with g = 2 for four-port transmit diversity and 1 otherwise. The table below
lists every value (columns: ratio 1, then one port P_B = 1, 2, 3, then two or
four ports P_B = 0, 1, 2, 3). It is generated by ``rtl/gen/mqr_ip_tables.py``.

==== === ===== ===== ===== ===== ===== ===== ===== =====
P_A  g   1     4/5   3/5   2/5   5/4   1     3/4   1/2
==== === ===== ===== ===== ===== ===== ===== ===== =====
0    1   8211  7345  6361  5193  9181  8211  7111  5806
1    1   9461  8462  7328  5983  10577 9461  8193  6690
2    1   11599 10374 8985  7336  12968 11599 10045 8202
3    1   13363 11953 10351 8452  14941 13363 11573 9449
4    1   16384 14654 12691 10362 18318 16384 14189 11585
5    1   18383 16442 14240 11627 20553 18383 15920 12999
6    1   20626 18449 15977 13045 23061 20626 17863 14585
7    1   23143 20700 17927 14637 25875 23143 20042 16365
0    2   11613 10387 8995  7345  12983 11613 10057 8211
1    2   13379 11967 10364 8462  14959 13379 11587 9461
2    2   16403 14672 12706 10374 18340 16403 14206 11599
3    2   18899 16904 14639 11953 21130 18899 16367 13363
4    2   23170 20724 17948 14654 25905 23170 20066 16384
5    2   25998 23253 20138 16442 29066 25998 22515 18383
6    2   29170 26090 22595 18449 32613 29170 25262 20626
7    2   32729 29274 25352 20700 36592 32729 28344 23143
==== === ===== ===== ===== ===== ===== ===== ===== =====

The amplitude of tap t of the port is ``α_t = (α·b_t + 2^15) >>> 16``,
18-bit signed (-36592 to 73184), so ``α_t = α`` exactly when
``b_t = 65536``. The frequency weights of the tap are then
``a_t0 = (α_t·w0 + 8192) >>> 14`` and ``a_t1 = (α_t·w1 + 8192) >>> 14``,
21-bit signed with 16 fraction bits (``|a| <= 536681``), with w0 and w1 of
the tap's own bracket. Because the
estimates are √2 times the channel (see the CRS estimator), the weights are
scaled by 1/√2 and kept with 18 fraction bits:
``a_t0' = (a_t0·92682 + 2^14) >>> 15`` and
``a_t1' = (a_t1·92682 + 2^14) >>> 15``, 22-bit signed (``|a'| <= 1517965``), with
92682 = round(2^17/√2). The extra two fraction bits keep the error of
``a_t0' + a_t1'`` below 2^-18 of the amplitude, where 16 would let it reach
2^-16 (0.07 LSB on the outer 256QAM points).

P_A and P_B give the PDSCH EPRE of each antenna port for every scheme, so α
is the amplitude of one port. The equalizer's precoders send every port
that carries data at unit power: SFBC without the 1/√2 of the 3GPP TS 36.211
precoder, and spatial multiplexing with √N times its precoding matrix for N
ports (Equalizer, section Precoding). The equalizer then models a data RE
as the product of this channel, its precoder and the unit-power symbols.

Channel value
-------------

For antenna a, active port p and tap t, with ``H_t0`` and ``H_t1`` the
estimates of CRS m and m + 1 of the tap and ``e_t`` their exponent, I and Q
are first formed exactly per tap:

``v_t = a_t0'·H_t0 + a_t1'·H_t1`` (43-bit signed, with 18 fraction bits below
the LSB of ``H``)

The taps are aligned to the larger exponent, ``E_ap = max over the port's
taps of e_t``, and summed:

``v = sum over taps of (v_t >>> (E_ap - e_t))``

The shift is a floor, so a shift of 43 or more leaves 0 or -1. With one tap,
``E_ap = e_0`` and ``v = v_0``.

The ports of one antenna share one exponent, chosen per RE from the size of
the estimates and of the weights, so that the values keep 15 to 17
significant bits whatever the level of the estimates:

1. ``L_p`` is the position of the leading one of the OR of the one's
   complement magnitudes (``x`` for ``x >= 0``, ``-x - 1`` otherwise, below
   2^19) of every 20-bit component of every estimate that the port uses on
   the antenna (four per tap), and 0 when that OR is 0 or 1. It lies in 0
   to 18.
2. ``g_p`` is taken from ``S``, the sum over the port's taps of
   ``|a_t0| + |a_t1|``. It is 0 when ``S <= 2^16``, 1 when ``S <= 2^17``, 2
   when ``S <= 2^18``, 3 when ``S <= 2^19`` and 4 otherwise. The largest
   ``S``, about 17.9 · 2^16, is the time extrapolation of symbol 10 with
   ``NSYM`` = 11 at a band edge with an amplitude of 2.23. ``g_p`` is taken
   from the weights before the scaling, which only lowers them:
   ``|a'| <= 4·|a|`` in units of 2^-18.
3. ``E = max over active p of E_ap`` and ``X = max over active p of
   (E_ap + L_p + g_p)``.
4. ``ch_h_exp[a] = min(E + 4, max(X - 16, -32))``.
5. Each value is rounded with ``k = ch_h_exp[a] + 18 - E_ap``:
   ``h = sat18((v + 2^(k-1)) >>> k)``, separately for I and Q. k is at
   least 2, and h is 0 for k of 42 and above because ``|v| < 2^41``.

The bounds follow from the magnitudes. Every component of an estimate that
port p uses has ``|H| <= 2^(L_p+1)``, and ``S'``, the sum of ``|a'|`` over
the port's taps, is below ``2^(18 + g_p)`` (at most about 3.2 · 2^20 when
``g_p`` = 4). The alignment shift never enlarges a tap, so
``|v| <= S' · 2^(L_p+1) < 2^(19 + g_p + L_p)``, which is below 2^41. While
``ch_h_exp[a]`` is not held at ``E + 4``, it is at least ``X - 16``, so
``k >= L_p + g_p + 2`` and ``|h| <= 2^17``. Saturation then takes at most one
LSB off the largest positive value. The bound ``E + 4`` holds the exponent
when ``X - 16 > E + 4``, which needs ``L_p + g_p >= 21`` and therefore an
estimate component of at least 2^17 (within 12 dB of full scale) and
``g_p >= 3``. Only then can h saturate further, with ``k = 22 + E - E_ap``.
The alignment shift and this rounding are the only roundings between the
estimates and the channel value. A data symbol that is itself a CRS symbol
of the port's group uses one tap, so its channel value is that of frequency
interpolation alone.

On a flat channel with an amplitude of 1 (g = 0) the largest component of an
antenna lies between 2^15.5 and 2^16.5. Inactive ports (p at or above the
port count) carry zero.

The bound checker asserts, for every beat entering the output FIFO and every
active port, that ``|v| < 2^41``, that k is at least 2, that ``ch_h_exp``
is at most ``E + 4``, that ``(v + 2^(k-1)) >>> k`` lies within ±2^17 unless
``ch_h_exp`` is at ``E + 4``, and that h is that value saturated. It also
asserts that inactive ports carry zero and that no estimate exponent
returned exceeds 27.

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
only when the output FIFO (four beats) has room for it and for every beat
already past the read stage, and the stages before it hold their beats
otherwise. A beat whose tag epoch differs from ``cfg_epoch``, or any beat
while ``cfg_input_en`` is low, is accepted and dropped. When the epoch
changes, the brackets are emptied and beats still in the pipeline are
dropped before the FIFO. Beats already in the FIFO go out and are dropped
downstream, so a beat on ``m_ch`` is never withdrawn. ``ip_busy`` is high
while any beat is in the pipeline or the FIFO. The input has a skid buffer,
so ``s_re_ready`` comes from a register, gated low while ``rst_n`` is low,
and the bound checker asserts that it is low in reset.

The tap amplitudes ``α_t`` are formed before the read stage, the partial
products of α with the high and low bits of ``b_t`` (split at bit 9) in one
stage, and their sum with the rounding in the next. The estimates read for
an RE are in its bracket registers four cycles after its last read (the
three-cycle read latency of the estimate read port and the bracket
register), so the weights ``a_t0`` and ``a_t1`` are computed in two stages
and wait in the pipeline until then. The first stage forms the partial
products of ``α_t`` with the high and low bits of w1 (split at bit 10). The
second sums them with the rounding to ``a_t1``, and forms ``a_t0`` from the
same partial products and ``α_t`` as ``65536·α_t - α_t·w1``, which equals
``α_t·w0`` exactly. This keeps the subtraction ``65536 - w1`` out of the
multipliers' inputs, which missed the clock at the slow corner. On the way, the
per-tap sums ``|a_t0| + |a_t1|`` and the products ``a·92682`` are formed in
the stage after the sum, and ``g_p`` and the rounding to ``a'`` take the
next stage. The rounded weights are registered beside the multipliers of
each antenna, once for the real and once for the imaginary products, to
keep the fan-out of a weight register low. In the cycle the estimates are in
place, the products of each tap are registered, and so are, per port,
``E_ap``, the alignment shifts ``E_ap - e_t``, ``E_ap + L_p + g_p`` and the
largest active ``E_ap``. In the next cycle the products are summed to
``v_t`` and, in parallel, ``ch_h_exp`` and the shifts ``k`` are formed. The
taps are shifted into alignment in the cycle after, which also sums their low
22 bits. The next cycle sums the high bits with the carry to ``v``, because
synthesis builds the 45-bit add as one ripple chain, which misses the clock
at the slow corner behind the shifter. The rounding of ``v`` by ``k`` (done as
``((v >>> (k-1)) + 1) >>> 1`` with a 19-bit increment, the saturation being
decided on ``v >>> (k-1)``) feeds the output FIFO in the last cycle. Reads
of the next RE are issued while earlier reads are in flight, and take effect
in issue order.

From the cycle a beat is accepted to the cycle it can appear on ``m_ch`` the
latency is 14 cycles plus one for every read beyond the first. The FIFO
credit is held only from the read stage on, so a read stage busy with the
reads of one RE does not hold the credits of the REs behind it. With the
four-beat FIFO, a beat holds its credit for ten cycles when ``m_ch_ready``
stays high, which limits the unit to one RE every 2.5 cycles. The lane needs
one RE every four cycles with any port count.

The rates below were measured by the unit testbench (``interp_unit`` in
``make test``) over one fully allocated 20 MHz symbol with ``m_ch_ready``
high, from the first beat on ``m_ch`` to the last. The limits are one RE
every four cycles with four ports, and with one and two ports the 3.25 cycles
per RE of frequency interpolation alone.

===================================== ======= ================ =============
case                                  taps    cycles per RE    limit
===================================== ======= ================ =============
four ports, symbol 2                  2 and 2 2.664            4.00
four ports, symbol 8                  2 and 1 2.555            4.00
four ports, extended CP, symbol 10    2 and 2 2.664            4.00
two ports, symbol 5                   2       2.499            3.25
one port, symbol 2                    2       2.496            3.25
one port, symbol 4                    1       2.496            3.25
===================================== ======= ================ =============

The same testbench measures the latency of the first RE of a symbol, which
reads every estimate of its brackets (17 cycles with one port and two taps,
29 with four ports and two taps), and that of an RE without a read
(14 cycles). It also checks that every estimate of every tap is read exactly
once per symbol and nothing else is read, and compares the channel values,
exponents and noise word of every beat with the model over an estimate store
whose magnitudes and exponents differ from slot to slot. Two slots of port 0
hold estimates near full scale with alternating signs, and the testbench
fails unless some channel exponent reaches ``E + 4`` and some channel value
saturates there. The data RE, its exponent, ``left`` and ``last`` of every
beat must be those sent, with random data and exponents of -15 to 9.
