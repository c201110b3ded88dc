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
closed- or open-loop SM      any          zero output
============================ ============ =====================================

A port count code of 3 is treated as one port. In zero-output mode every layer symbol and SINR of the beat is zero. Layers 1
and up are zero in every mode. A token beat leaves with zero symbols and SINR.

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
component) the steps before it add at most 0.05 LSB: the rounding of Dn at
most 0.009, the reciprocal at most 0.010 and the rounding of N' at most
0.031. The equalizer alone therefore lands within 0.55 LSB of the exact
quotient.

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
``x1`` with that of beat 1, and both carry the same SINR. If a first beat is
still waiting when a token or a beat of another mode arrives, it leaves alone
as ``x0`` with the sums of beat 1 taken as zero. A second beat without a first
leaves as ``x1`` likewise. The RE buffer pairs every beat, so neither case
occurs in operation.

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

* ``N'`` is N scaled by 2^(21 - S) and rounded half up: first
  ``N2 = N >>> (S - 22)`` when S >= 22, and ``N << (22 - S)`` otherwise,
  saturated to 23 bits signed (a left shift of more than 23 saturates any
  non-zero N, and the shift is done in 64 bits), then
  ``N' = (N2 + 1) >>> 1``, saturated to 22 bits signed. The two steps are
  two pipeline stages of the delay that waits for the reciprocal, so the
  latency is unchanged. A plain ``N >>> (S - 21)`` would pull every symbol
  down by about 0.02 LSB,
* ``x = (N'·R + 2^20) >>> 21``, saturated to 16 bits signed.

This gives ``x = N·2^XN / (D·2^ED)`` with 9 fraction bits, because
``R·2^(kD-15)`` is close to ``2^32/D`` and so
``x ≈ (N/D)·2^(17 + kD - S)``. ``N'`` keeps at least 4 bits below the LSB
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
2^32 - 1. An epoch change clears the sum. ``eq_meas_valid`` is
high for one cycle, the cycle after the token beat of the subframe leaves, and
the sum restarts from zero.

Flow control, drain and latency
-------------------------------

A beat is accepted only when the output FIFO (eight beats) has room for it and
for every beat in flight, so the datapath never stalls, and one beat is
accepted every ``NUM_ANTENNAS`` cycles at most. A beat whose tag epoch differs
from ``cfg_epoch``, or any beat while ``cfg_input_en`` is low, is accepted in
one cycle and dropped. On an epoch change the pair state is cleared and beats
still in the pipeline are dropped before the FIFO. Beats already in the FIFO go
out and are dropped downstream, so a beat on ``m_eq`` is never withdrawn.
``eq_busy`` is high while any beat is in the pipeline or the FIFO.

From acceptance of a beat to its output beat appearing on ``m_eq`` the latency
is ``NUM_ANTENNAS + 18`` cycles in MRC mode. The first symbol of an SFBC pair
leaves with the second, one cycle ahead of it.

Error budget
------------

On a noiseless flat channel every equalized point must land within one LSB
of the transmitted point, on the worst RE, at window backoffs 0, 16, 72 and
the largest the register allows, for QPSK to 256QAM, a single port and SFBC
on two and four ports, and CRS shifts at both band edges.

The table gives the share of each stage in LSB of the equalized-point word,
per I or Q component over every data RE. It was measured on the C model by
``make budget`` (``BUDGET_CFO=0``), which runs the stages in fixed point one
by one from the input on and compares each RE with the run before. The run
covers 20 MHz, two receive antennas, cells 0 and 503, one, two and four
ports, QPSK to 256QAM, the four backoffs and an input 12 dB below full
scale. No FFT symbol of the run saturates.

======================== ========= ===========
stage                    rms (LSB) worst (LSB)
======================== ========= ===========
FFT                      0.012     0.142
ramp removal             0.005     0.037
oscillator               0.007     0.068
CRS estimator            0.000     0.000
interpolator             0.004     0.024
equalizer rounding       0.178     0.520
======================== ========= ===========

The whole chain lands 0.178 LSB rms and at most 0.583 LSB from the
transmitted points. The worst case is set by the rounding into the word of
256QAM points whose exact value lies near a half LSB (level 13 is
13·512/√170 = 510.49 LSB). The oscillator row is for a carrier with no
frequency offset. With a 1 kHz offset matched by the frequency word
(``BUDGET_CFO=1000``) the oscillator adds 0.026 LSB rms and 0.159 LSB worst,
and the chain stays within 0.583 LSB. The CRS estimator adds nothing because
its least-squares step is exact.

Reuse for MMSE
--------------

The Cholesky MMSE of up to four layers, at one RE every eight cycles, will use
the same per-antenna sequencing, exponent alignment, 40-bit accumulators and
output FIFO, the reciprocal for the inverse diagonal of the Cholesky factor,
and the symbol scaling and SINR stages. The complex MAC stage will be widened
to form the Gram matrix and the matched-filter vector, and its products will
then be shared with the triangular solves.
