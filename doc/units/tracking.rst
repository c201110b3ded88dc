Tracking
========

The tracking unit (``mqr_tracking``) derotates the conditioned samples of
every lane with one numerically controlled oscillator per carrier, places the
FFT window of each symbol inside its cyclic prefix, and sends only the useful
samples to the FFT on the ``td`` stream, each symbol with its tag. It asks the
control unit for the context of every subframe, and sends the end-of-subframe
token behind the last downlink symbol. During the first subframe after
reception starts it measures the carrier frequency offset by correlating the
cyclic prefix with the end of each symbol, and corrects the oscillator at
the end of that subframe. From the next subframe on a second-order frequency
loop and a second-order timing loop per carrier run once per CRS symbol from
the statistics of the CRS estimator, and the timing loop moves the window by
whole samples.

The unit takes one ``fe`` beat per cycle. It relies on the front end's
grouping: the beats of one sample of a carrier arrive as ``NUM_ANTENNAS``
consecutive beats, antenna 0 first. Every decision of the carrier (timer,
window, oscillator phase) is taken on the antenna 0 beat, called the group
head, and applies to the whole group, so every antenna of a carrier is
treated identically. ``NUM_ANTENNAS`` must be 2 or 4.

Ports
-----

============================= ===== ================= ===================================================
port                          dir   width             description
============================= ===== ================= ===================================================
``cfg_input_en``              in    NUM_CARRIERS      input enable
``cfg_rx_en``                 in    NUM_CARRIERS      receive enable
``cfg_epoch``                 in    NUM_CARRIERS      current epoch, copied into each symbol's tag
``cfg_cp_ext``                in    NUM_CARRIERS      extended cyclic prefix
``cfg_tdd``                   in    NUM_CARRIERS      unused by this unit
``cfg_bw``                    in    3 per carrier     bandwidth code while reception is stopped
``cfg_frame_offset``          in    19 per carrier    frame offset in Ts, 0 to 307199
``cfg_freq_init``             in    24 per carrier    initial frequency word, signed
``cfg_backoff``               in    10 per carrier    window backoff in samples
``cfg_freq_gain_p/i``         in    4 per carrier     frequency loop gain shifts
``cfg_time_gain_p/i``         in    4 per carrier     timing loop gain shifts
``s_fe_*``                    in                      ``fe`` stream from the front end
``fe_tick``                   in    NUM_CARRIERS      antenna-0 input handshake of the carrier
``trk_rate``                  out   3 per carrier     active bandwidth code
``m_td_*``                    out                     ``td`` stream to the FFT
``trk_sf_req``                out   NUM_CARRIERS      one-cycle subframe request
``trk_sf_num``                out   4 per carrier     subframe number of the request
``ctx_grant_*``               in                      context grant
``ctx_table``                 in                      context fields of every context
``crs_stat_*``                in                      loop statistics from the CRS estimator
``trk_count``                 out   29 per carrier    sample counter
``trk_freq``                  out   24 per carrier    frequency word in use
``trk_timing``                out   16 per carrier    timing loop state, signed, 1/256 sample
``trk_slip``                  out   NUM_CARRIERS      one-cycle pulse per window slip
``trk_busy``                  out   NUM_CARRIERS      the carrier is receiving or has beats in the unit
============================= ===== ================= ===================================================

Notation
--------

``F`` = 307,200 and ``S`` = 30,720 Ts are the frame and subframe lengths.
``t`` is the time in frame of a group head (bits 18:0 of ``s_fe_time``).
For positions ``a`` and ``b`` in the frame, ``dist(a, b)`` is ``a - b`` if that
is not negative and ``a - b + F`` otherwise. ``step`` is the sample period of
the carrier's active rate in Ts (16, 8, 4, 2, 1, 1 for the bandwidth codes 0
to 5) and ``N = 2048 / step`` the FFT size, with ``nsize = log2(N) - 7``.
``>>>`` is an arithmetic shift right (rounding toward minus infinity), and
``satW`` saturates to the range of a ``W``-bit signed number.

``trk_rate`` is ``cfg_bw`` while the carrier is not receiving. At the start of
a subframe that has a context its bandwidth field is loaded into
``trk_rate`` when the grant arrives, and a subframe without a context keeps
the previous value. The front end stamps each group with the period in force
when it issues the group, so groups that it issued before the grant keep the
old period. The stamps across a change of bandwidth are therefore exact only
when no group of the new rate is waiting in the front end at the boundary.

Symbol timing
-------------

The frame timer of a carrier is ``dist(t, O)``, where the offset ``O`` is
``cfg_frame_offset`` at the start of reception plus every window slip since,
each slip adding ``+step`` or ``-step`` modulo ``F``. The unit keeps ``O``
folded into the absolute positions below, so it needs no division.

Within a subframe, symbol ``l`` starts at ``start[l]``, its cyclic prefix is
``cp[l]`` Ts long, and its useful part 2048 Ts.

===================== =====================================================
cyclic prefix         symbols, ``start[l]`` and ``cp[l]`` in Ts
===================== =====================================================
normal (14 symbols)   ``start`` = 0, 2208, 4400, 6592, 8784, 10976, 13168,
                      15360, 17568, 19760, 21952, 24144, 26336, 28528;
                      ``cp`` = 160 for symbols 0 and 7, 144 otherwise
extended (12 symbols) ``start[l]`` = 2560 × l; ``cp`` = 512
===================== =====================================================

The window of symbol ``l`` starts ``bo = cfg_backoff × step`` Ts before the
end of its cyclic prefix, at ``start[l] + cp[l] - bo`` from the start of the
subframe, and takes ``N`` consecutive samples. ``cfg_backoff`` must satisfy
``bo ≤ 144`` with normal CP and ``bo ≤ 511`` with extended CP, which keeps
every window inside its symbol and its first sample after the subframe
boundary.

Subframes and windows
---------------------

Each carrier runs the sequence below on its group heads, one at a time. All
its positions are absolute positions in the frame of ``t``.

1. Start. While the carrier is not receiving, the first group head accepted
   on ``fe`` while both ``cfg_input_en`` and ``cfg_rx_en`` are set starts
   reception. Both enables are taken in the cycle of that handshake, not when
   the unit later acts on the head, so a write of the enables starts reception
   at the same sample however long the head waits in the unit. With
   ``T = dist(t, cfg_frame_offset)``, ``k`` is the largest integer with
   ``k × S ≤ T``, the next subframe is ``n = (k + 1) mod 10`` and its
   boundary position ``B = (cfg_frame_offset + n × S) mod F``. The oscillator
   phase, the loop states, the CFO correction, the slip count and the
   correlator are cleared, the frequency word is loaded with
   ``cfg_freq_init``, and the next subframe is marked as the acquisition
   subframe. This group head takes no further part in the sequence.
2. Subframe boundary. The first group head with ``dist(t, B) < 2048`` starts
   subframe ``n`` at ``B``. If ``cfg_rx_en`` was low when this group head
   was accepted on ``fe``, reception stops here and the carrier waits for
   step 1. Otherwise ``trk_sf_req`` pulses with ``trk_sf_num = n``, and the
   unit accepts no ``fe`` beat until ``ctx_grant_valid`` answers. On a hit
   the context number is kept and the subframe's number of downlink symbols
   ``NSYM`` (at most the number of symbols in the subframe, larger values
   count as that number), bandwidth and (through the bandwidth) ``N`` are
   read from the context; on a miss the subframe sends nothing.
   ``cfg_backoff`` and ``cfg_cp_ext`` are read here and hold for the
   subframe. The slip count of the subframe is cleared.
3. Window open. For symbol ``l`` (from 0), the first group head with
   ``dist(t, W) < 2048``, where ``W = (B + start[l] + cp[l] - bo) mod F``,
   is sample 0 of the window. ``cfg_epoch`` is read for the tag.
4. Window. The window takes the group heads in order as samples 0 to
   ``N - 1``. The symbol is a downlink symbol if the subframe hit and
   ``l < NSYM``. Only the samples of downlink symbols leave on ``td``, for
   every lane, with ``first`` on sample 0 and ``last`` on sample ``N - 1``.
5. Window close. The group head of sample ``N - 1`` closes the window.
   Pending updates are applied (see below) and a slip, if any, moves ``B``
   by ``+step`` or ``-step`` modulo ``F``. Then ``l`` advances, and after
   the last symbol of the subframe (13 with normal CP, 11 with extended) the
   next subframe is ``n = (n + 1) mod 10`` with ``B = (B + S) mod F``, and
   the sequence returns to step 2.

Note that the timer walks every symbol of every subframe while the carrier is
receiving, whether or not the subframe has a context, so window closes (and
the updates made at them) happen on a fixed grid. A group head that matches
none of the steps leaves nothing on ``td``.

A slip made at a window close takes effect from the next group head. Because
every window lies inside its symbol, a slip shifts the next window by one
sample, and no sample of a window is lost or repeated.

Tag and token
-------------

Every ``td`` beat of a symbol carries this tag:

============ =====================================================================
field        value
============ =====================================================================
carrier      the carrier
antenna      the beat's antenna
ctx          the subframe's context
epoch        ``cfg_epoch`` at the window open
sf           ``n``
sym          ``l``
nsize        ``log2(N) - 7``
cpext        ``cfg_cp_ext`` at the subframe boundary
slip         the signed sum of the slips made since the subframe boundary
adv          ``cfg_backoff - slip``, signed
exp          0
============ =====================================================================

``adv`` is the number of samples by which the window starts ahead of the
nominal position of the symbol's useful part, where the nominal position is
that of the subframe's timing reference at its boundary, before any slip and
without backoff. The RE buffer removes it as the phase ramp
``e^(+j2πk·adv/N)``.

After the last sample of the last downlink symbol (``l = NSYM - 1``) has left
on every lane, the end-of-subframe token leaves: one beat with ``eos`` high,
``first`` and ``last`` low, ``lane = carrier × NUM_ANTENNAS``, data 0 and the
subframe's tag with ``sym = NSYM`` (antenna 0, slip and adv of that symbol).
For a hit with ``NSYM = 0`` the token leaves after the close of symbol 0
instead.

Oscillator
----------

Each carrier has a 32-bit phase ``φ`` in units of 2^-32 turn and a signed
24-bit frequency word ``f`` in units of 30.72 MHz / 2^32, so the range is
±60 kHz and the units do not depend on the rate. Every group head of a
receiving carrier is rotated by the current ``φ``, and then
``φ = (φ + f × step) mod 2^32``. ``f`` changes only at a window close, and
the group head that closes the window still advances ``φ`` with the old
value, so the phase is continuous.

Derotator
---------

A sample is rotated by the angle ``2πφ/2^32`` of the whole oscillator phase.
The rotator splits ``φ`` into the 16-bit phase ``p = φ[31:16]`` and the
residue ``u = φ[15:0] - 2^15`` (16-bit signed, -32768 to 32767). An
eighth-wave table gives the cosine and sine at the centre of each of 4096
coarse steps, and a rotation by a fine angle, which covers the fine step of
``p`` and the residue together, moves them to ``2πφ/2^32``.

The eighth-wave table holds, for ``k`` = 0 .. 511 and the angle
``a[k] = 2π(k + 0.5)/4096``, the unsigned 24-bit pair
``Tc[k] = round(2^24 × cos a[k])`` and ``Ts[k] = round(2^24 × sin a[k])``.
With the coarse index ``c = p[15:4]``, ``q = c[11:10]`` and ``i = c[9:0]``,
the quarter-wave pair ``(A, B)`` at the angle ``2π(i + 0.5)/4096`` is
``(Tc[i], Ts[i])`` when ``i[9]`` is 0 and ``(Ts[k], Tc[k])`` with
``k = 511 - i[8:0]`` when ``i[9]`` is 1. The coarse pair ``(C, S)`` at the
angle ``2π(c + 0.5)/4096``, 25-bit signed in units of 2^-24, is:

===== ========= =========
``q`` ``C``     ``S``
===== ========= =========
0     ``A``     ``B``
1     ``-B``    ``A``
2     ``-A``    ``-B``
3     ``B``     ``-A``
===== ========= =========

The fine index ``m = p[3:0]`` selects the angle ``d[m] = 2π(2m - 15)/2^17``
from the coarse angle to ``θ = 2π(p + 0.5)/65536``, and the residue adds the
angle ``r = 2πu/2^32`` (``|r| ≤ π/2^16``), so the fine angle is
``δ = d[m] + r``. Three tables are indexed by ``m``:

============ ======================================= ================
table        value                                   range
============ ======================================= ================
``F[m]``     ``round(2^30 × sin d[m])``              ±772,243
``E[m]``     ``round(2^30 × (1 - cos d[m]))``        0 to 278
``H[m]``     ``round(2^20 × (π/2) × sin d[m])``      ±1184
============ ======================================= ================

The sine and versine of ``δ``, in units of 2^-30, are taken to first order
in ``r``:

* ``R = (u × 3217 + 2^10) >>> 11``, which is ``2^30·r`` (3217 is
  ``round(2^11 × π/2)``), from -51,472 to 51,470
* ``G = (u × H[m] + 2^19) >>> 20``, which is ``2^30·r·sin d[m]``, -37 to 37
* ``Fc = F[m] + R`` (21-bit signed, ``|Fc| ≤ 823,550``) and
  ``Ec = E[m] + G`` (10-bit signed, -1 to 315)

because ``sin δ = sin d + r·cos d`` and ``1 - cos δ = (1 - cos d) +
r·sin d + r²/2`` up to higher orders. The terms left out, ``r·(1 - cos d)``
in the sine and ``r²/2`` in the versine, stay below 1.3·10^-11 and
1.2·10^-9. To the same order this is ``cos θ - r·sin θ`` and
``sin θ + r·cos θ``. With ``Ch = C >>> 6`` and ``Sh = S >>> 6`` (19-bit
signed), the cosine and sine, 27-bit signed in units of 2^-25, are

* ``cosine = 2C - ((Ch × Ec + Sh × Fc + 2^22) >>> 23)``
* ``sine = 2S - ((Sh × Ec - Ch × Fc + 2^22) >>> 23)``

which is the rotation ``C·cos δ - S·sin δ`` and ``S·cos δ + C·sin δ`` of the
coarse pair. Their magnitude reaches 2^25 next to the axes (``φ`` = 0 and
the phases around it, and likewise at each quarter turn). Every table uses
round half up and is generated by ``rtl/gen/mqr_trk_tables.py``. No exact
table value lies closer than 4·10^-4 to a rounding boundary, so a
double-precision evaluation of the formulas gives the same integers.

A sample ``x = xi + j·xq`` of the ``fe`` stream (19-bit parts with three
fraction bits) becomes ``y = x·e^(-j2πφ/2^32)``, rounded once from the exact
sums:

* ``yi = sat19((xi × cosine + xq × sine + 2^24) >>> 25)``
* ``yq = sat19((xq × cosine - xi × sine + 2^24) >>> 25)``

so ``y`` has the format of ``x``. Round half up leaves a bias of the order
of 2^-26 LSB, a constant that the FFT places in the DC bin.

The table generator measures the cosine and sine against the exact values at
``2πφ/2^32`` over every coarse phase ``p`` with eight values of
``φ[15:0]`` each (0, 2^15, 2^16 - 1 and five random values), 524,288 phases
in all. As the length of the complex difference they lie at most
6.3·10^-8 (2^-23.9) and 2.7·10^-8 rms from them. Before its rounding, the
rotated sample of an input of magnitude up to 2^15·√2 input LSB (the full
scale of both parts) therefore lies at most 0.023 output LSB from the exact
rotation of the same input by ``2πφ/2^32``, and its rounding adds at most
0.5 LSB, except where ``sat19`` clips an exact rotation that lies outside
the 19-bit range. Over 200,000 random 32-bit phases and samples with parts
uniform over the full scale, of which 176,426 have an exact rotation inside
the 19-bit range, the generator finds 0.018 LSB worst and 0.005 rms before
rounding, and 0.513 LSB worst after it.

Fill samples are rotated like any other and stay 0.

``td`` data
-----------

``m_td_data`` holds ``yi`` in bits 18:0 and ``yq`` in bits 37:19
(``MQR_COND_W`` each, three fraction bits, the ``fe`` format). The token
beat carries data 0.

Acquisition CFO
---------------

During the acquisition subframe each group head is compared with the start
``b`` of the current symbol ``l`` and of the previous one, by
``e = dist(t, b)``. The correlator takes the rotated sample shifted back to
the 16-bit input scale, ``yc = (yi >>> 3) + j·(yq >>> 3)`` (bits 18:3 of each
part), so its store and sums keep 16-bit samples. A group head with
``cp[l] - 128 ≤ e < cp[l]`` stores ``yc`` of every lane at index
``j = (e - cp[l] + 128) >>> log2(step)``.
A group head with ``cp[l] + 1920 ≤ e < cp[l] + 2048`` for a symbol ``l`` of
at most 12 (normal CP) or 10 (extended) reads, for every lane, the sample
``s`` stored at index ``j = (e - cp[l] - 1920) >>> log2(step)`` and adds
``yc × conj(s)`` of its own ``yc`` into a complex sum of 48-bit parts
(``yci·si + ycq·sq`` and ``ycq·si - yci·sq``, exact). The sample pairs
are therefore 2048 Ts apart, the last 128 Ts of each cyclic prefix against
the end of its symbol, over every antenna and every symbol but the last. The
symbol start ``b`` of the next symbol is set at each window close, so a slip
moves it with the windows.

When the window of the last symbol of the acquisition subframe opens, the sum
is frozen and its angle ``α`` is taken (see angles below). The CFO correction
``cfo = α × 32`` (signed, ±7.5 kHz) is applied at the close of that window.

Loop statistics
---------------

``crs_stat_valid[c]`` delivers, for one CRS symbol of port 0, the complex sum
``crs_stat_freq`` of ``H_l[m]·conj(H_p[m])`` against the previous CRS symbol
of port 0 in the subframe and the complex sum ``crs_stat_time`` of
``H_l[m+1]·conj(H_l[m])``, both with I in bits 19:0 and Q in bits 39:20, and
the symbol's tag. Statistics are dropped in these cases:

* Their tag epoch differs from ``cfg_epoch``.
* They arrive before the close of the last window of the acquisition subframe,
  or in the cycle of that close, which is the close at which the CFO
  correction is applied (see Acquisition CFO).
  These statistics belong to the acquisition subframe, whose samples were
  derotated without the correction. With an offset above 1.75 kHz the
  frequency statistic is aliased, because CRS symbols of port 0 lie up to
  8,768 Ts apart, and at several kHz the timing statistic is spoiled as well.
* A window of the same subframe, of symbol 0 up to and including the
  statistics' own symbol, took a fill sample (``s_fe_fill``) on any lane. The
  FFT of such a window does not hold the received symbol, and the frequency
  statistic also depends on the earlier CRS symbol.

The loops therefore run from CRS symbol 0 of the first subframe after the
acquisition subframe, or from the first CRS symbol after it whose statistics
are not dropped, if that subframe has no context or took fill samples.
From the angle ``α`` of ``crs_stat_freq`` and ``β`` of ``crs_stat_time``:

* The frequency error in word units is ``ef = (α × Kf + 2^11) >>> 12``, where
  ``Kf = round(2^28 / Δ)`` and ``Δ`` is the distance in Ts between the useful
  parts of the two symbols: symbols 4 and 11 with normal CP (``Δ`` = 8768,
  ``Kf`` = 30615), symbol 7 with normal CP (``Δ`` = 6592, ``Kf`` = 40721),
  symbols 3, 6 and 9 with extended CP (``Δ`` = 7680, ``Kf`` = 34953). For
  symbol 0, which has no earlier CRS symbol, ``ef`` is 0.
* The timing error in units of 1/256 sample is
  ``et = sat16(((-β) × Kt + 2^11) >>> 12)`` with ``Kt`` = 341, 683, 1365,
  2731 and 5461 for ``N`` = 128, 256, 512, 1024 and 2048 (``N`` from the
  tag's nsize), which is ``-β·N/1536``: a signal that arrives one sample late
  gives ``β = -6/N`` turn and ``et = 256``. Over a channel of several
  paths ``et`` measures roughly the power-weighted mean delay of the paths,
  so the loop also moves the window by that delay after reception starts.
* Because the RE buffer refers every symbol of a subframe to the subframe's
  own timing reference, the error still holds the slips made in the
  subframe before this symbol. The window also moves by whole samples only,
  so the fraction ``tm`` that the loop holds has not moved it. The loop uses
  ``e = sat16(et - ref - 256 × slip - tm)``, with ``slip`` from the
  statistics' tag and ``tm`` the timing loop state in effect when the
  statistics arrive, which is the one that applied to the window of their
  symbol. ``e`` is therefore the error against the loop's own timing (window
  plus ``tm / 256`` samples), so one sample of drift gives one slip, and a
  static offset gives no further slip once the loop has reached it.
* ``ref`` (16-bit signed, 0 at the start of reception) is the ``et`` of the
  first update computed from statistics that were not dropped, normally those
  of CRS symbol 0 of the subframe after the acquisition subframe. It is taken
  when that update is computed. That update has ``slip = 0`` and ``tm = 0``,
  so its ``e`` is 0. An update that is replaced before it has been computed
  does not set ``ref``. The window therefore stays where ``cfg_frame_offset`` placed it
  relative to the channel, and the loop follows only later changes of the
  delay, which are the sample-clock drift and the slow change of the mean
  delay as the channel fades. The power-weighted mean delay of the multipath
  profile of the top-level verification (about 5.4 samples at 30.72 Msps) is
  not followed.

Loops
-----

Each gain field ``g`` gives the term ``x >>> g`` for ``g`` from 0 to 14; the
value 15 switches the term off (it is 0). With the frequency loop state
``rf`` and ``cf`` (24-bit signed) and the timing loop state ``rt`` and ``tm``
(16-bit signed), all 0 at the start of reception, one update is, in this
order:

1. ``rf = sat24(rf + (ef >>> FREQ_I))``
2. ``cf = sat24(cf + (ef >>> FREQ_P) + rf)``, with the new ``rf``
3. ``rt = sat16(rt + (e >>> TIME_I))``
4. ``u = sat16(tm + (e >>> TIME_P) + rt)``, with the new ``rt``
5. If ``u ≥ 256`` the window slips by +1 sample (later) and ``tm = u - 256``;
   if ``u ≤ -256`` it slips by -1 sample (earlier) and ``tm = u + 256``;
   otherwise ``tm = u``.

The frequency word is ``f = sat24(cfg_freq_init + cfo + cf)``, recomputed in
the cycle after every window close from the values in effect after it.
``trk_freq`` shows ``f`` and ``trk_timing`` shows ``tm``.

The update from the statistics of CRS symbol ``l`` of subframe ``n`` is
computed as soon as they arrive, and its new states, its slip and the new
frequency word take effect together at the close of the window of symbol
``l + 2`` of the same subframe. The estimator must deliver the statistics at
least 64 cycles before that close, which it does by a wide margin, since
two symbols last more than 40,000 cycles. Statistics that arrive later are
applied at the first window close that comes at least two cycles after their
update has been computed, and
statistics that arrive while an earlier update is still waiting replace it.
Both cases are errors of the system and are flagged by the unit's
assertions. Because no statistics are taken before the acquisition correction,
no loop update falls on the close that applies it. Until that close the
frequency word is ``cfg_freq_init``, and ``trk_timing`` is 0.

``trk_slip[c]`` pulses in the cycle after the close that slips.

Loop gains
----------

The loops have unit gain from the offset to the error: ``ef`` is the
frequency error in word units, and ``e`` the timing error in 1/256 sample at
the carrier's rate. The timing loop runs four updates per subframe (CRS
symbols 0, 4, 7 and 11 with normal CP), and the frequency loop takes three
errors per subframe, because symbol 0 gives ``ef = 0``. Each update sees the
result of the previous one, so the loops behave as second-order loops without
delay, with a proportional gain ``Kp = 2^-P`` and an integral gain
``Ki = 2^-I`` per update. Their poles are the roots of
``z² + (Kp + Ki - 2)·z + (1 - Kp)``.

The gains below are the recommended settings (``LOOP_GAIN`` = 0x4162). The
bandwidths are those of the linear loop with evenly spaced updates, 4,000 per
second for the timing loop and 3,000 for the frequency loop.

=========== ===== ===== ============== ============== ========= ==============
loop        P     I     poles          noise          3 dB      gain peak
                                       bandwidth      bandwidth
=========== ===== ===== ============== ============== ========= ==============
frequency   2     6     0.912, 0.822   276 Hz         175 Hz    1.3 dB
timing      1     4     0.848, 0.590   894 Hz         599 Hz    1.4 dB
=========== ===== ===== ============== ============== ========= ==============

A sample clock ``ε`` ppm off drifts by ``ε × 0.0307`` samples per subframe at
30.72 Msps, which is 0.61 samples at 20 ppm, or about 39/256 sample per
timing update. The integral term learns this rate, so the window follows the
drift without a lasting lag, and one whole sample of drift gives one slip.
The timing integrator settles with the slower pole, in about 6 updates
(1.5 ms), and until then the window lags by less than ``r·2^TIME_P`` in
1/256 sample, for a drift ``r`` per update. The drift that accumulates
before the first update is held in ``ref`` and is not followed, so the slips
count the drift from the CRS symbol of the first update on. A narrower
setting such as ``TIME_P`` = 2 and ``TIME_I`` = 8 (poles 0.984 and 0.763)
takes about 60 updates to learn a drift, and the window lags by up to
``r·2^TIME_P`` meanwhile. Where the timing error is noisy, ``TIME_P`` = 2 and
``TIME_I`` = 6 (poles 0.912 and 0.822, noise bandwidth 368 Hz) can be used
once the drift has been learned.

The loops cannot correct the drift between the CRS symbol whose estimate a
data symbol uses and the data symbol itself, because it lies inside one
subframe's timing reference. Three symbols apart this is 0.13 samples at
20 ppm, a phase of 2π·k·0.13/N at subcarrier ``k``.

Angles
------

One vectoring CORDIC per carrier takes the angles, one request per cycle in
the order acquisition sum, frequency statistic, timing statistic. Its input is
a pair ``(X, Y)`` of 24-bit signed values: the statistics sign-extended from
20 bits, and the acquisition sum shifted right (``>>>``) by the smallest
``s`` from 0 to 24 that brings both parts into the 24-bit range. In 26-bit
arithmetic:

1. If ``X < 0``: ``x = -X``, ``y = -Y``, ``z = -32768``; else ``x = X``,
   ``y = Y``, ``z = 0``.
2. For ``i`` = 0 to 13: if ``y ≥ 0`` then ``x, y, z = x + (y >>> i),
   y - (x >>> i), z + A[i]``, else ``x - (y >>> i), y + (x >>> i),
   z - A[i]``, all from the values before the step.
3. The angle is ``z`` in 16-bit two's complement, in units of 2^-16 turn.

``A[i] = round(65536 × atan(2^-i) / 2π)`` is 8192, 4836, 2555, 1297, 651,
326, 163, 81, 41, 20, 10, 5, 3, 1.

Counter and status
------------------

``trk_count[c]`` is the carrier's sample counter: 0 while ``cfg_input_en`` is
low, and advanced by ``step`` (the current ``trk_rate``) with the frame wrap
of the front end in the cycle after each ``fe_tick``. It equals the time stamp
that the front end will give to the next antenna-0 sample.

``trk_busy[c]`` is high while the carrier is receiving, while a beat of it is
in the unit, and while its token is waiting.

Drain
-----

When ``cfg_input_en`` of a carrier is low, the carrier stops receiving at
once, its state is cleared as at the start of reception, and its ``fe``
beats are taken and dropped. An open window is abandoned without ``last``
or token, and the FFT discards its beats by their epoch. Clearing
``cfg_rx_en`` alone stops reception at the next subframe boundary, so the
current subframe and its token complete.

Latency
-------

A window sample reaches ``m_td_valid`` 11 cycles after it is accepted on
``fe`` when the output FIFO of 16 beats is empty. The unit stops taking
``fe`` beats for one cycle per token, for 3 cycles when reception starts,
and from the cycle after a subframe request until 3 cycles after its grant.
The last of these cycles lets the positions of the new subframe settle
before the next group head is compared with them, which matters when group
heads arrive back to back after a stall.
It also stops while its output FIFO could not take the beats already in the
derotator, so backpressure on ``td`` reaches ``fe`` within a few cycles.
