Soft demapper and output arbiter
================================

Each carrier lane ends in a soft demapper (``mqr_demapper``) that turns the
equalized layers of one RE into max-log LLRs, one 64-bit beat per layer. The
output arbiter (``mqr_llr_arbiter``) merges the lanes onto ``m_axis_llr``.

Ports
-----

``mqr_demapper`` serves one carrier lane. ``MAX_LAYERS`` is 4 in the large
build and 2 in the small build.

==================== ===== ========================= ============================================
port                 dir   width                     description
==================== ===== ========================= ============================================
``cfg_input_en``     in    1                         carrier input enable
``cfg_epoch``        in    1                         carrier epoch
``cfg_llr_scale``    in    8                         ``LLR_SCALE`` of the carrier
``ctx_table``        in                              the carrier's four subframe contexts
``s_eq_*``           in                              ``eq`` stream from the equalizer
``m_dm_valid``       out   1                         beat valid
``m_dm_ready``       in    1                         beat accepted
``m_dm_data``        out   64                        eight LLRs, the first in bits 7:0
``m_dm_keep``        out   8                         one bit per LLR byte
``m_dm_last``        out   1                         last beat of the carrier symbol
``m_dm_user``        out   11                        ``tuser`` of the beat
``m_dm_group_last``  out   1                         last beat of the RE's group
``m_dm_eos``         out   1                         end-of-subframe token, no data
``m_dm_ctx``         out   2                         context of the beat's subframe
``m_dm_left``        out   ``MQR_RE_LEFT_W`` (11)    REs of the symbol after this one
``dm_busy``          out   1                         the unit holds work of the carrier
==================== ===== ========================= ============================================

``mqr_llr_arbiter`` takes the ``dm`` stream of every lane, lane c in bits
``[c·W +: W]`` of each ``s_dm_*`` port, and drives ``m_axis_llr`` of the
external interface.

======================== ===== ================= ==============================================
port                     dir   width             description
======================== ===== ================= ==============================================
``cfg_input_en``         in    NUM_CARRIERS      input enable of each carrier
``cfg_epoch``            in    NUM_CARRIERS      epoch of each carrier
``s_dm_*``               in                      ``dm`` stream of each lane, as above
``m_axis_llr_*``         out                     LLR stream of the external interface
``arb_ctx_free``         out   NUM_CARRIERS      one-cycle pulse as a token of the carrier is
                                                 consumed while its input enable is set
``arb_ctx_free_ctx``     out   2 per carrier     context freed, valid with the pulse
``arb_busy``             out   NUM_CARRIERS      the arbiter holds work of the carrier
======================== ===== ================= ==============================================

Layers and modulation
---------------------

The demapper reads the context of each RE through its tag. The number of
layers is one for the single-port and transmit-diversity schemes, and the
context's layer field plus one for the spatial-multiplexing schemes. Layers
map to codewords as in 3GPP TS 36.211 section 6.3.3.2:

====== ====================== ======================
layers codeword 0 (``MOD0``)  codeword 1 (``MOD1``)
====== ====================== ======================
1      layer 0                none
2      layer 0                layer 1
3      layer 0                layers 1 and 2
4      layers 0 and 1         layers 2 and 3
====== ====================== ======================

A layer of modulation order Qm (2, 4, 6 or 8) gives Qm LLRs. LLR i, for bit
b(i) of the symbol in the order of 3GPP TS 36.211 section 7.1, is placed in
byte i of ``tdata``. ``tkeep`` has its low Qm bits set and the unused bytes
of ``tdata`` are zero. A positive LLR means that the bit is more likely 0.

Per-dimension levels
--------------------

The even bits b(0), b(2), ... select the in-phase level and the odd bits
select the quadrature level, each by the Gray rule of section 7.1. With
Q = Qm/2 bits per dimension, and u(j) = 1 − 2·c(j), the level of a
dimension is the odd integer s = u(0) · M with

    M = 2^(Q−1) − u(1) · (2^(Q−2) − u(2) · (… (2 − u(Q−1)) …))

where c(0) … c(Q−1) are b(0), b(2), b(4), b(6) for I and b(1), b(3), b(5),
b(7) for Q. For Q = 1, M = 1. For example, with 64QAM the
in-phase level for (b0, b2, b4) = (0, 0, 0) is 3, for (0, 0, 1) is 1, for
(0, 1, 0) is 5 and for (0, 1, 1) is 7. The transmitted point is s divided by
the norm root √K, with K = 2, 10, 42 and 170 for QPSK, 16QAM, 64QAM and
256QAM.

Arithmetic
----------

Every step below is exact integer arithmetic. ``>>>`` is an arithmetic
shift right, and rounding adds half an LSB before it.

1. Grid value of each dimension. The equalized I or Q (16-bit signed, 9
   fraction bits) is multiplied by the grid gain G and shifted:
   ``y = (x · G + 2^12) >>> 13``, so y has 8 fraction bits of the grid, on
   which the levels are the odd integers. G is 5793, 12953, 26546 and 53406
   for QPSK, 16QAM, 64QAM and 256QAM (√K · 2^12, rounded). The product fits
   32 bits signed, and y is held in 19 bits signed (``|y|`` ≤ 213,624 for
   256QAM).
2. Level metric. For every level s of the dimension,
   ``D(s) = s² · 2^8 − 2 · s · y`` (24 bits signed, ``|D(s)|`` < 2^23). The term
   y² is common to all levels and is left out.
3. Bit metric. For each bit c of the dimension,
   ``Δ = min{D(s) : c = 1} − min{D(s) : c = 0}`` (25 bits signed).
4. Weight. ``w1 = SINR · LLR_SCALE`` (SINR unsigned with 6 fraction bits,
   ``LLR_SCALE`` the carrier's 8-bit register with 4 fraction bits, so w1 has
   10 fraction bits), then ``w2 = (w1 · C + 2^17) >> 18`` with C = 32768,
   6554, 1560 and 386 for QPSK, 16QAM, 64QAM and 256QAM (2^16 / K, rounded),
   and ``w = min(w2, 65535)``, which has 8 fraction bits.
5. LLR. ``L = (Δ · w + 2^15) >>> 16``, saturated to the range −127 to +127.
   An L of 0 whose product Δ · w is not zero is then set to +1 if the
   product is positive and to −1 if it is negative. A product of exactly 0
   (w = 0 or Δ = 0) leaves L at 0. The rule is needed because a zero LLR
   gives the decoder no hard decision for a bit whose metric holds one.

With ``LLR_SCALE`` = 16 (1.0) the LLR is the max-log value
SINR · (min over bit 1 − min over bit 0 of the squared distance), in natural
units, for a unit-power constellation.

Stream behaviour
----------------

The demapper takes one ``eq`` beat per RE and emits its layers in order, one
beat per cycle. ``group_last`` marks the beat of the highest layer, and
``last`` (``tlast`` on the bus) marks the highest layer of the RE whose
``eq`` beat had ``last`` set. ``tuser`` carries the carrier, subframe, symbol
and layer of the beat. A token on ``eq`` becomes one token beat on ``dm``
with no data. The demapper holds up to 16 beats, and accepts an RE only when
the beats of every RE it holds and of the new one fit, so its pipeline never
stalls. An RE whose tag epoch is stale is dropped at the input, and every RE
accepted is sent whole.

The latency from an ``eq`` beat to its first ``dm`` beat is 14 cycles when the
output is free.

Output arbiter
--------------

The arbiter moves whole RE groups. It picks a lane only when no group is in
progress, and then holds it until the beat with ``group_last`` has been
accepted on ``m_axis_llr``. Among lanes with a beat waiting, it grants the one
whose symbol is older, comparing (subframe, symbol) with the subframe
difference taken modulo 10 in the range −5 to +4. On a tie it grants the lane
with more groups left in its symbol (``left``), and on a further tie the lower
lane. With one carrier the lane is always granted.

A token beat at the head of a lane is consumed without any output, and in that
cycle ``arb_ctx_free`` pulses for the token's carrier with its context number.
While the carrier's input enable is clear the pulse is held low, because a
drain frees the contexts when the carrier goes idle.
A group whose first beat is stale is consumed without output. A group that has
started on ``m_axis_llr`` is always completed, even if its carrier's epoch
changes meanwhile. ``m_axis_llr`` comes from a registered output stage with a
skid register, so ``tvalid`` and the beat hold until ``tready``. The first beat
of a group is taken only in a cycle in which the output register is empty or
being emptied, so it is offered on ``m_axis_llr`` in the next cycle and never
waits in the skid register. A group therefore starts on ``m_axis_llr`` in the
cycle after its first beat is taken. A drain whose write executes before the
cycle in which the group's first beat is taken drops the whole group. A group
whose first beat is taken in the drain write's cycle or earlier is completed.
Later beats of a group may wait in the skid register.
