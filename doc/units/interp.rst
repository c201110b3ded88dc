Interpolator
============

Each carrier lane has one interpolator (``mqr_interp``). It takes the data REs
of the ``re`` stream in subcarrier order, reads the LS estimates of the CRS
estimator, and puts every RE on the ``ch`` stream together with the channel of
every (antenna, port) pair at its subcarrier. The channel is interpolated
linearly in frequency between the two CRS of the port that bracket the RE, and
is taken in time from the most recent CRS symbol of the port in the same
subframe. It is scaled by the PDSCH-to-CRS amplitude ratio of the data symbol,
so the equalizer sees the channel of the data RE itself.

The unit holds the two bracketing estimates of every port in registers and
reads a CRS estimate only when the RE walk passes it. Every CRS estimate that
a symbol needs is therefore read once per data symbol, and an RE costs one
cycle unless it needs reads beyond its first.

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
``est_rd_data``            in     LS estimates of all antennas, three cycles
                                  after ``est_rd_en``
``est_rd_exp``             in     estimate exponent of each antenna
``est_rd_noise``           in     noise variance of the CRS symbol
``m_ch_*``                 out    ``ch`` stream (see the internal streams)
``ip_busy``                out    the unit holds work of the carrier
========================== ====== =================================================

The context fields used are the bandwidth, the CRS port count, the transmission
scheme, P_A and P_B. The tag fields used are ctx, epoch, sym and cpext.

Number formats
--------------

An estimate is 18-bit two's complement I (bits 17:0) and Q (bits 35:18), and
``H·2^e`` is the channel gain, where ``e`` is the estimate exponent returned
with it. The unit assumes that the exponent of a port's estimates is the same
for every index m of a CRS symbol and antenna, and that it lies in -32 to 29.
The noise word is passed through unchanged.

In the rules below, ``x >>> s`` is an arithmetic right shift (floor),
``round(v)`` is the nearest integer with halves rounded up, and ``sat18`` clamps
to -131072 to 131071. Every sum is exact.

CRS positions
-------------

The CRS positions follow 3GPP TS 36.211, section 6.10.1. For a data RE of
symbol ``sym`` of the subframe, the unit derives for each port p the symbol
of the most recent CRS of that port in the subframe and its frequency shift
``v``. With L = 7 symbols per slot for normal CP and 6 for extended CP, the
slot is ``s = (sym >= L)`` and the symbol in the slot is ``l = sym - L·s``.
The second CRS symbol of ports 0 and 1 in a slot is ``l4`` = 4 for normal CP
and 3 for extended CP.

==== ============================================= ===================================
port most recent CRS symbol                        v
==== ============================================= ===================================
0    ``l4`` of slot s if ``l >= l4``, else 0 of s   3 in symbol ``l4``, else 0
1    as port 0                                     0 in symbol ``l4``, else 3
2    1 of slot s if ``l >= 1``, else 1 of slot 0   ``3·slot``
3    as port 2                                     ``3 + 3·slot`` modulo 6
==== ============================================= ===================================

Here ``slot`` is the slot that holds the CRS symbol (s, or 0 in the second
case). The first subcarrier offset of port p is ``k0 = (v + cell_id mod 6)
mod 6``, and CRS m of the port sits at subcarrier ``c(m) = 6m + k0``, m = 0 to
``M - 1`` with ``M = 2·NRB``. The estimate slot of each port is taken from
``s_re_est_slot`` of the RE. The bandwidth code gives NRB = 6, 15, 25, 50, 75
and 100 for codes 0 to 5. Codes 6 and 7 are refused by the control unit and
are treated as 100 here. A port count code of 3 is treated as one port.

Bracket and distance
--------------------

Subcarrier ``sc`` counts used subcarriers and skips DC, so subcarriers
``half - 1`` and ``half`` (``half = 6·NRB``) lie two bins apart. For each active
port the unit finds the lower CRS index ``m`` and the distance ``t`` in bins from
CRS m to the RE:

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

The estimates used are those of CRS m and m + 1 of the port.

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

The weights of the port are then ``a0 = (α·w0 + 8192) >>> 14`` and
``a1 = (α·w1 + 8192) >>> 14``, 20-bit signed with 16 fraction bits. Because
the estimates are √2 times the channel (see the CRS estimator), they are
scaled by 1/√2 and kept with 18 fraction bits:
``a0' = (a0·92682 + 2^14) >>> 15`` and ``a1' = (a1·92682 + 2^14) >>> 15``,
22-bit signed, with 92682 = round(2^17/√2). The extra two fraction bits keep
the error of ``a0' + a1'`` below 2^-18 of the amplitude, where 16 would let
it reach 2^-16 (0.07 LSB on the outer 256QAM points). The
amplitude absorbs the 1/√2 of the transmit-diversity precoder as well, so the
equalizer models a data RE as the plain product of this channel and the
unit-power symbol. Time interpolation will enter as a third factor of ``a0``
and ``a1``, so the datapath below does not change with it.

Channel value
-------------

For antenna a and active port p, with ``H0`` and ``H1`` the estimates of CRS m
and m + 1 and ``e_p = e(a, p)`` their exponent, I and Q are first formed
exactly:

``v = a0'·H0 + a1'·H1`` (41-bit signed, with 18 fraction bits below the LSB
of ``H``)

The ports of one antenna share one exponent, chosen per RE from the size of
the estimates and of the weights, so that the values keep 15 to 17
significant bits whatever the level of the estimates:

1. ``L_p`` is the position of the leading one of the OR of the one's
   complement magnitudes (``x`` for ``x >= 0``, ``-x - 1`` otherwise, below
   2^17) of the four components of ``H0`` and ``H1``, and 0 when that OR is
   0 or 1.
2. ``g_p`` is 0 when ``|a0| + |a1| <= 2^16``, 1 when it is at most 2^17, 2
   when it is at most 2^18, and 3 otherwise (the largest weight sum, 5.96 ·
   2^16, is an extrapolation with an amplitude of 2.23). It is taken from the
   weights before the scaling, which only lowers them:
   ``|a0'| + |a1'| <= 4·(|a0| + |a1|)`` in units of 2^-18.
3. ``E = max over active p of e_p`` and ``X = max over active p of
   (e_p + L_p + g_p)``.
4. ``ch_h_exp[a] = min(E + 2, max(X - 16, -32))``.
5. Each value is rounded with ``k = ch_h_exp[a] + 18 - e_p``:
   ``h = sat18((v + 2^(k-1)) >>> k)``, and ``h = 0`` for k of 41 and
   above (k is at least 2).

Because ``|v| <= (|a0'| + |a1'|) · 2^(L_p+1) <= 2^(18 + g_p + L_p + 1)`` and
``k >= L_p + g_p + 2``, ``|h| <= 2^17``: saturation takes at most one LSB off the
largest positive value, unless ``ch_h_exp[a]`` is held at ``E + 2`` (the
exponent rule of a fixed 18-bit shift), which can happen only for estimates
near full scale. The rounding is the only one between the estimates and the
channel value. On a flat channel with an amplitude of 1 (g = 0) the largest
component of an antenna lies between 2^15.5 and 2^16.5, where the former fixed
shift (``(a0·H0 + a1·H1 + 2^17) >>> 18`` with exponent ``e + 2``) left a
typical value near 2^7 and added an error of about 10 LSB rms at the
equalizer output of a noiseless 20 MHz subframe. Inactive ports (p at or
above the port count) carry zero.

``ch_noise`` is the noise word returned with the last read of port 0 for the
symbol, which is the noise of port 0's CRS symbol. ``ch_y``, ``ch_y_exp``,
``sc``, ``tag``, ``last``, ``left`` and ``eos`` are those of the RE. The channel
fields of a token beat are zero.

Read schedule
-------------

The brackets of all ports are empty at reset, after an epoch change, and after
a beat with ``last`` or ``eos``. For each RE the unit issues the reads below in
port order, one per cycle, with the port's estimate slot:

========================================== ===================================
state of the port's bracket (base b)       reads
========================================== ===================================
empty, or m is neither b nor b + 1         m, then m + 1
m = b + 1                                  m + 1 (the old upper moves down)
m = b                                      none
========================================== ===================================

An RE with n reads occupies the read stage for max(1, n) cycles. At the first
RE of a symbol with four ports this is eight cycles.

Flow control, drain and latency
-------------------------------

A beat is accepted only when the output FIFO (four beats) has room for it
and for every beat already in the pipeline, so the datapath after the read
stage never stalls. A beat whose tag epoch differs from ``cfg_epoch``, or any
beat while ``cfg_input_en`` is low, is accepted and dropped. When the epoch
changes, the brackets are emptied and beats still in the pipeline are dropped
before the FIFO. Beats already in the FIFO go out and are dropped downstream,
so a beat on ``m_ch`` is never withdrawn. ``ip_busy`` is high while any beat
is in the pipeline or the FIFO.

The estimates read for an RE are in its bracket registers four cycles after
its last read (the three-cycle read latency of the estimate read port and the
bracket register), so the weights ``a0`` and ``a1`` are computed in two
stages (the partial products α·w[18:10] and α·w[9:0], then their sum with
the rounding) and wait in the pipeline until then. On the way, ``g_p`` is
formed in the stage after the sum, together with the product ``a·92682``,
and the rounding to ``a'`` takes the next stage. The rounded weights are
registered beside the multipliers of each antenna, once for the real and
once for the imaginary products, to keep the fan-out of a weight register
low. In the cycle the estimates are in place, the products ``a0'·H0`` and
``a1'·H1`` are registered, and so are, per port, ``e_p + L_p + g_p`` and
the largest active ``e_p``. In the next cycle the products are summed to
``v`` and, in parallel, ``ch_h_exp`` and the shifts ``k`` are formed and
registered. The rounding
of ``v`` by ``k`` (done as ``((v >>> (k-1)) + 1) >>> 1`` with a 19-bit
increment, the saturation being decided on ``v >>> (k-1)``) feeds the
output FIFO in the cycle after, so the channel value takes no more cycles
than the fixed shift it replaces. Reads of the next RE are
issued while earlier reads are in flight, and take effect in issue order.

From the cycle a beat is accepted to the cycle it can appear on ``m_ch`` the
latency is 12 cycles plus one for every read beyond the first. Because at most
four beats are in flight, the unit sustains four REs every thirteen cycles
(one RE per 3.25 cycles) when ``m_ch_ready`` stays high, against the four
cycles per RE of the equalizer. The input has a skid buffer, so
``s_re_ready`` comes from a register.
