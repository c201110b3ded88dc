Internal streams
================

The units of the receiver pass work to each other over the streams below.
Every width and field named here is defined once, in ``rtl/mqr_defs.vh``, and
the port lists of ``rtl/mqr_rx.v`` connect them. A stream with a ``ready``
follows the AXI4-Stream rules: a beat moves in a cycle where ``valid`` and
``ready`` are both high, and once ``valid`` is high the beat and its fields
hold until it moves. A stream without ``ready`` can never be stalled, and its
receiver must take one beat every cycle.

Every stream is idle in reset. No unit relies on the value of a field while
its ``valid`` is low.

Symbol tag
----------

Every symbol carries a tag from the window in the tracking unit to the output
arbiter. Units read the configuration of a symbol through the context number in
its tag, never from a live register.

============ ===== ===================================================================
field        bits  meaning
============ ===== ===================================================================
carrier      1     carrier of the symbol
antenna      2     receive antenna (unused after the RE buffer)
ctx          2     subframe context, 0 to 3, of this carrier
epoch        1     the carrier's epoch when the symbol was opened
sf           4     subframe number, 0 to 9
sym          4     symbol number in the subframe, 0 to 13 (normal CP) or 0 to 11
nsize        3     FFT size code, log2(N) - 7
cpext        1     extended cyclic prefix
slip         5     signed whole-sample window slip since the subframe's first symbol
adv          11    signed advance of the FFT window ahead of the CP end, in samples
                   (backoff plus slip), removed as a phase ramp by the RE buffer
exp          6     signed block exponent of the symbol, set by the FFT (−13 to 9)
============ ===== ===================================================================

A beat whose tag epoch differs from the carrier's current ``cfg_epoch`` is
stale. Every unit that receives a stale beat drops it at its input and
completes any handshake it has started.

End-of-subframe token
---------------------

Each stream with an ``eos`` field carries the end-of-subframe token of a
carrier as a beat of its own with ``eos`` high. The token follows every beat
of the subframe on that stream, carries the tag of the subframe (carrier, ctx,
epoch, sf, with sym set to the number of downlink symbols), and holds no data.
It is sent for every subframe that received a context, including subframes
with an empty allocation. The output arbiter consumes it and frees the context
(``arb_ctx_free``). It never appears on ``m_axis_llr``.

Streams
-------

================ ============= ====================== ==============================================
stream           from          to                     beat
================ ============= ====================== ==============================================
``fe``           front end     tracking               one conditioned sample of one lane
``srch``         front end     PSS, SSS               one 1.92 Msps sample of one search antenna
``td``           tracking      FFT                    one useful sample of a symbol, or a token
``bin``          FFT           RE buffer              one frequency bin, or a token; no ready
``crs``          RE buffer     CRS estimator          one CRS RE of one antenna; no ready
``re``           RE buffer     interpolator           one data RE, all antennas, or a token
``ch``           interpolator  equalizer              one data RE with its channel matrix
``eq``           equalizer     demapper               one RE's equalized layers with their SINR
``dm``           demapper      output arbiter         one 64-bit LLR beat of one layer
================ ============= ====================== ==============================================

fe
   ``lane`` is carrier × antennas + antenna. ``data`` holds I in bits 18:0 and
   Q in bits 37:19 (``MQR_COND_W`` each), two's complement with three
   fraction bits (``MQR_COND_FRAC``) below the LSB of the 16-bit input, so
   that the gain and the DC removal round only once into a word finer than
   the input. ``time`` is the carrier's free-running
   sample counter value of this sample. ``fill`` marks a zero sample inserted
   in place of one dropped on input overflow.

srch
   Samples of the search carrier after the half-band chain, one per antenna
   per 1.92 Msps period, antennas in ascending order. ``time`` is the counter
   value of the input sample that the decimated sample is aligned with, after
   subtracting the chain's group delay.

td
   ``data`` has the format of ``fe`` (19-bit I in bits 18:0 and Q in bits
   37:19, three fraction bits), after the derotation.
   ``first`` and ``last`` mark the first and last useful sample of a symbol
   (N samples, the CP already dropped). ``tag`` holds with every beat of the
   symbol. A token beat has ``eos`` high, ``first`` and ``last`` low, and
   ``lane`` set to the carrier's antenna 0.

bin
   One bin per cycle for N cycles per symbol. ``index`` is the natural bin
   number k, 0 to N - 1, where k ≥ N/2 are the negative frequencies. ``data``
   holds I in bits 23:0 and Q in bits 47:24 (``MQR_FFT_BIN_W`` each), two's
   complement with six fraction bits (``MQR_FFT_BIN_FRAC``), so the bin is
   ``data`` · 2^(exp − 6) in units of the 16-bit input. Bins leave in
   bit-reversed order. ``first`` and ``last`` mark the first and last
   bin of the symbol. ``tag`` carries the symbol's exponent. Before it starts
   a symbol on a lane the FFT needs ``rb_slot_free`` of the lane and pulses
   ``fft_slot_take`` of the lane in the cycle it commits to it.

crs
   One CRS RE per cycle at most, with its port and its index m (0 to 2·NRB - 1)
   in the symbol. ``last`` marks the last CRS RE of the symbol and antenna.
   The RE buffer has already removed the window ramp. ``data`` holds I in
   bits 23:0 and Q in bits 47:24 (``MQR_EST_W`` each), two's complement with
   the six fraction bits of the bin, so the RE is ``data`` · 2^(exp − 6)
   with the exponent of the tag.

re
   One beat per data RE in output order, all antennas in one beat. Each
   antenna's RE is an 18-bit I (bits 17:0) and Q (bits 35:18) with an
   exponent of its own in ``exp``, so the RE is ``data`` · 2^exp. The
   exponent is that of the symbol less 6, plus the shift of 0 to 6 that the
   RE buffer chose for this RE to fit it into 18 bits (RE buffer, section
   Ramp removal). ``sc`` is the subcarrier number, 0 to 12·NRB - 1,
   counted from the lowest used subcarrier. ``est_slot`` gives, per port, the
   estimate slot of the most recent CRS symbol of that port. ``left`` is the
   number of REs of the symbol that follow this one. ``last`` marks the last
   RE of the symbol. SFBC pairs arrive as two consecutive beats.

ch
   The RE of ``re`` with the channel estimate of every (antenna, port) pair
   for this subcarrier, port-major inside each antenna, and the noise
   variance of the CRS symbol it came from.

eq
   All layers of one RE in one beat, layer 0 in the low bits, each I and Q
   signed in ``MQR_EQ_W`` bits with ``MQR_EQ_FRAC`` (9) fraction bits on a
   unit-power constellation,
   with the post-equalization SINR of each layer, unsigned linear with
   ``MQR_SINR_FRAC`` fraction bits.

dm
   One beat per layer per RE, layers in order. ``group_last`` marks the last
   beat of the RE's group, ``last`` the last beat of the carrier symbol. The
   arbiter switches lanes only after a ``group_last`` beat or a token.

Estimate read port
------------------

Each carrier lane reads the CRS estimator's store through ``est_rd_en`` and
``est_rd_addr`` = {port, slot, m}. ``est_rd_data`` (all antennas, antenna 0
low, 24-bit I and Q per antenna), ``est_rd_exp`` and ``est_rd_noise`` are
valid three cycles after
``est_rd_en`` (the read latency, fixed), and hold until the next read
returns. A read can be issued every cycle. ``est_done`` pulses when the
estimates of a CRS symbol are complete for every antenna, with its symbol,
context and slot. ``est_release`` of a lane pulses once per symbol with data
REs, in symbol order, in the cycle after the lane's interpolator has issued
every estimate read of the symbol, and goes to the RE buffer, which may then
let the estimate slots that the symbol reads be refilled.

Drain
-----

When a carrier's input enable is cleared, the control unit toggles its epoch.
Every unit then drops the carrier's stale beats, finishes a transfer already
started, and holds the carrier's private state cleared. Each unit keeps its
``busy`` bit for the carrier high while it holds any of the carrier's work.
The carrier is idle when its input enable is low and no unit is busy for it.
