FFT
===

The FFT (``mqr_fft``) turns the useful samples of each symbol into frequency
bins. Every input lane has its own sample buffer, and one radix-2² single-path
delay-feedback (SDF) pipeline of 2048 points is shared by all lanes. The
pipeline takes one sample per cycle and runs any size from 128 to 2048, chosen
per symbol from the ``nsize`` field of the tag. A scheduler starts a symbol
once it is whole in its buffer and the RE buffer has a slot for it, oldest
first, so the pipeline never stalls and its output needs no ready.

Each symbol is normalized from its power, measured while it is written, and
is transformed in 28-bit fixed point with a fixed scaling of one half on
every second radix-2 stage, which matches the growth of noise-like input.
Every halving and the rounding to the bin word round half to even, so the
rounding adds no bias that the later stages could gather into the bins next
to DC. The bins leave as 24-bit signed values with six fraction bits and one
exponent per symbol, in the ``exp`` field of the tag. A value that would
overflow saturates, and the symbols in which this happens are counted per
carrier.

Ports
-----

``L`` is the number of input lanes, ``NUM_CARRIERS × NUM_ANTENNAS``.

===================== ===== ============= ==================================================
port                  dir   width         description
===================== ===== ============= ==================================================
``cfg_input_en``      in    NUM_CARRIERS  input enable of each carrier
``cfg_epoch``         in    NUM_CARRIERS  current epoch of each carrier
``cfg_tdd``           in    NUM_CARRIERS  TDD duplex mode of each carrier
``ctx_table``         in                  context fields of every carrier and context
``ctx_rb_count``      in                  allocated RB count A of every carrier and context,
                                          ``MQR_RB_COUNT_W`` bits each, entry
                                          carrier × 4 + ctx
``s_td_*``            in                  ``td`` stream from the tracking unit
``rb_slot_free``      in    L             the RE buffer has a free symbol slot for the lane
``fft_slot_take``     out   L             one-cycle pulse when a symbol of the lane is started
``m_bin_*``           out                 ``bin`` stream to the RE buffer, no ready
``fft_busy``          out   NUM_CARRIERS  some work of the carrier is held in the unit
``fft_sat``           out   NUM_CARRIERS  one-cycle pulse when a saturated symbol of the
                                          carrier leaves
===================== ===== ============= ==================================================

``s_td_data`` holds I in bits 18:0 and Q in bits 37:19, 19-bit two's
complement with three fraction bits below the LSB of the 16-bit input
(``MQR_COND_W``, ``MQR_COND_FRAC``). ``m_bin_data`` holds the real part of
the bin in bits 23:0 and the imaginary part in bits 47:24, both 24-bit two's
complement (``MQR_FFT_BIN_W``).

Sample buffers
--------------

Each lane has a buffer of 4096 samples of 38 bits, split into two halves of
2048 samples, one symbol per half. A symbol of N samples fills addresses 0 to
N − 1 of its half. Each half is free, being written, complete, or being read.
The first sample of a symbol (``s_td_first``) goes to the half after the one
that the lane last wrote, and it must be free. While it is not, ``s_td_ready``
drops, which stalls the whole ``td`` stream until the scheduler has read that
half out.

The buffer of a lane is two single-port RAMs of 2048 words, one for even and
one for odd sample addresses. A symbol is read at one sample per cycle in
ascending address order, so the reads alternate between the two banks. A
write that meets a read of its own bank waits one cycle in a one-entry queue
of the lane, and is written in the next cycle, when the read has moved to the
other bank. Because successive writes of a lane alternate banks as well, the
queue never holds more than one sample, and the input accepts one beat per
cycle sustained over any mix of lanes. The input port has a skid register, so
``s_td_ready`` is a register output, gated low while ``rst_n`` is low.

A beat is dropped at the input, after its handshake, when the input enable of
its carrier is low, when its tag epoch differs from ``cfg_epoch`` of its
carrier, when it names a lane or carrier that the build does not have, or
when it is not an ``s_td_first`` beat and its lane is not writing a symbol.
The carrier of a beat is taken from its tag.

Scan and normalization
~~~~~~~~~~~~~~~~~~~~~~

While a symbol of N = 2^n points (n = nsize + 7) is written, the buffer keeps
two figures for its lane, over the 19-bit components I[p] and Q[p] of the
samples accepted for the symbol:

    P = Σ (I[p]² + Q[p]²)
    m = max over p of max(u(I[p]), u(Q[p])),   u(v) = v for v ≥ 0, −v − 1 for v < 0

P is exact and unsigned (0 to 2^48, 49 bits). m has the same bit length as
the OR of ``v XOR (v >>> 18)`` over all 19-bit components, as the hardware
forms it. With ``bl(x)`` the bit length of x (0 for x = 0, otherwise
floor(log2 x) + 1), the normalization shift of the symbol is

    s = min(max((K − bl(P) − c) >> 1, 0), 26 − bl(m), (K − 6) >> 1)

with the size constant K of the table below, the occupancy term c of section
Occupancy (0 for a full allocation) and ``>>`` an arithmetic shift right
(floor). The first term places the power of the bins in a window of 6 dB,
the second keeps every input sample within the 28-bit pipeline word, and
the third, which only a symbol of P below 32 can reach, holds the exponent
of section Arithmetic between −13 and 9. s lies between 0 and 22 for every
input. The shift is stored with the symbol
and applied when the symbol is read into the pipeline.

===== ======= ===== ======================================
N     nsize   K     mean bin power, log2 (all N bins)
===== ======= ===== ======================================
128   0       46    36 to 38
256   1       48    36 to 38
512   2       48    36 to 38
1024  3       50    36 to 38
2048  4       50    36 to 38
===== ======= ===== ======================================

Components that are multiples of 8, as a 16-bit sample gives them, have a P
of exactly 64 times and an m of 3 bits more than their 16-bit values. Such a
symbol, unless all its components are zero, therefore gets the shift that
its 16-bit values would get from K 6 lower and a peak term of 23 − bl(m).

The mean power of the bin values b[k] over all N bins (section Arithmetic)
equals P · 2^(2s − 2h − 2), where h = floor(n/2) is the number of halving
stages, and the first term of s holds it between 2^36 and 2^38. At the top
of this window the bin components have an RMS of 2^18.5, 22.6 times below
the full scale of 2^23. White noise of full-scale uniform components (P near
N · 2^37 / 3) lands at a mean bin power of 2^37.4 for even n and 2^36.4 for
odd n, with s = 2 and 1. The used subcarriers of an OFDM symbol carry N/N_used
times the mean power over all bins, so the bins of a full-allocation symbol
leave with an RMS magnitude between the figures below, relative to the 24-bit
full scale of 2^23:

============ ======= ================
bandwidth    N       bin RMS (dB)
============ ======= ================
1.4 MHz      128     −27.6 to −21.6
3 MHz        256     −28.6 to −22.6
5 MHz        512     −27.8 to −21.8
10 MHz       1024    −27.8 to −21.8
15 MHz       2048    −26.5 to −20.5
20 MHz       2048    −27.8 to −21.8
============ ======= ================

The figures above hold for c = 0. The headroom of at least 20.5 dB above
the RMS of a full allocation is sized for the strongest REs that the legal
power ratios give, with room for the peaks of a frequency-selective channel
(five equal paths peak 7 dB above their mean power). A CRS of one port at
P_A −6 dB and P_B 3 stands 6 dB above the RMS of its symbol, and the
least-squares sums of the CRS estimator need 3 dB more (CRS estimator
section, Least-squares estimate), which leaves 11.5 dB for the channel.
256QAM corners that add coherently stand at most 9 dB above the RMS of
their symbol with SFBC-FSTD and at most 12 dB with four layers, which
leaves 11.5 dB and 8.5 dB. The RE buffer keeps this full scale, because
it shifts a data RE that does not fit its 18-bit word by up to six bits
(RE buffer section, Ramp removal). A
full-scale tone saturates at N = 1024 and 2048 and fits at the smaller
sizes. At N = 128 a constant of −32768 gives a DC bin of −2^21, a quarter of
full scale.

Occupancy
~~~~~~~~~

A symbol with few used subcarriers would leave with larger bins than a full
allocation at the same received power, by the ratio of the two counts, and
its bins could saturate. The occupancy term c lowers the shift of such a
symbol. It compares U, the number of subcarriers of the symbol that are
known from its context to carry energy, with R, the same count for the same
symbol with every RB allocated, and is the smallest c with
U · 2^c ≥ R. The used bins of a symbol therefore never stand above the
window that the same symbol reaches in a full allocation, and for a full
allocation c is 0, so its shift is unchanged. A cell can also transmit the REs of other
users in RBs that are not allocated to the receiver. U is a lower bound of
the occupancy, so such REs can only leave the bins lower.

c is formed from these inputs:

============ ========================================================================
input        source
============ ========================================================================
sf, sym      ``sf`` and ``sym`` fields of the symbol's tag
cpext        ``cpext`` field of the tag
BW, PORTS,   fields of the context named by the tag's ``carrier`` and ``ctx`` fields
CFI          (``ctx_table``)
A            number of set bits of the context's RB bitmap, bits 0 to 99, formed by the
             control unit (``ctx_rb_count``, 0 to 100)
TDD          ``cfg_tdd`` of the tag's carrier
============ ========================================================================

Every quantity below is an unsigned integer.

1. NRB is 6, 15, 25, 50, 75 and 100 for BW = 0 to 5, and 100 for BW = 6
   and 7. The allocated RB count is a = min(A, NRB).
2. Nslot is 7 for cpext = 0 and 6 for cpext = 1. The symbol's index in its
   slot is l = sym for sym < Nslot and l = sym − Nslot otherwise.
3. The number of CRS REs per RB of the symbol is

   ======================= ================================
   l                       k
   ======================= ================================
   0 or Nslot − 3          2 for PORTS = 0, 4 otherwise
   1                       4 for PORTS ≥ 2, 0 otherwise
   any other               0
   ======================= ================================

4. The central 72 subcarriers of a synchronization symbol carry Q known REs,
   and those of every other symbol are counted with the rest (Q = 0):

   ========= ==================================================== =====
   signal    symbol                                               Q
   ========= ==================================================== =====
   PSS, SSS  TDD = 0, sf = 0 or 5, sym = Nslot − 2 or Nslot − 1   62
   SSS       TDD = 1, sf = 0 or 5, sym = 2 · Nslot − 1            62
   PSS       TDD = 1, sf = 1 or 6, sym = 2                        62
   PBCH      sf = 0, Nslot ≤ sym ≤ Nslot + 3                      48
   ========= ==================================================== =====

   The rows never overlap. The PBCH figure leaves out the REs that it
   reserves for the CRS of four ports.
5. In a synchronization symbol (Q > 0) at most seven RBs meet the central
   72 subcarriers, so only the RBs beyond seven count as whole:
   b = max(a − 7, 0) and B = max(NRB − 7, 0). In every other symbol b = a
   and B = NRB. The counts are

       U = k · (NRB − a) + 12 · b + Q
       R = 12 · B + Q

   The first term of U counts the CRS REs of the RBs that are not allocated.
   U and R lie between 0 and 1200, and R is at least 48.
6. For a symbol of the control region (sym < CFI), c = 0. Otherwise c is the
   smallest value of 0 to 11 with U · 2^c ≥ R, and 11 when U = 0.

======== ====== ========================================
quantity bits   range
======== ====== ========================================
A, a     7      0 to 100 (``MQR_RB_COUNT_W``)
U, R     11     0 to 1200 (``MQR_FFT_OCC_W``)
c        4      0 to 11 (``MQR_FFT_SPARSE_W``)
======== ====== ========================================

The control region counts as fully used, because the control channels of a
cell are spread over the whole bandwidth. A control symbol that holds only
the CRS of one port and the PCFICH (216 of 1200 REs at 20 MHz) leaves with
its used bins 7.4 dB above the window of a full allocation, which the
headroom of section Scan and normalization holds with about 11 dB left for
the channel, after the 3 dB of the least-squares sums.

As an example, a 20 MHz carrier with two ports and the six central RBs
allocated in subframe 0 gives U = 72 and R = 1200 in a data symbol without
CRS, so c = 5. The used bins then stand 2.8 dB below those of a full
allocation. In its PSS symbol U = 62 and R = 1178, also with c = 5, and in
symbol 4, which holds CRS, U = 4 · 94 + 72 = 448 and c = 2.

The control unit forms the count A of a context once, when it grants the
context, in two register stages, so A is valid two cycles after
``ctx_grant_valid``. The FFT reads A, the context fields and ``cfg_tdd``
when the first sample of a symbol is accepted, and forms c in four register
stages beside the sample write. Because the tracking unit accepts no sample
of a subframe before the grant and takes 11 cycles to pass one on (section
Latency of the tracking unit), A is always valid by then.

Scheduling
----------

The scheduler keeps one entry for each buffer half and one token entry for
each carrier. A half's entry becomes valid three cycles after the last sample
of its symbol is accepted, when its power has been summed and its shift
formed, and a token entry three cycles after an end-of-subframe token is
accepted, so that the two keep their order. An
age matrix records, for every pair of valid entries, which became valid
first. Ages are therefore taken from the arrival of each symbol's last
sample, and a symbol that waits for a long time keeps its place.

A symbol entry is eligible when all of the following hold:

- it is the older of the two entries of its lane,
- ``rb_slot_free`` of its lane is high,
- its carrier's input enable is high and its tag epoch is current,
- no token entry of its carrier is older.

A token entry is eligible when no symbol entry of its carrier is older. The
oldest eligible entry is registered as the candidate. In the next cycle the
candidate is committed if it is still eligible, no entry was committed in the
previous cycle, and the size rule below allows it. Committing frees the
entry, and in the following cycle, the start of the symbol, ``fft_slot_take``
of its lane pulses and the first sample is read. The half is read out over N
cycles and is free for writing again once its last sample has been read. Two
symbols of one lane start at least N cycles apart, so ``rb_slot_free`` may
follow ``fft_slot_take`` up to 100 cycles late.

A symbol entry whose tag epoch is not current is discarded without reading,
and its half is freed. A token entry with a stale epoch is discarded the same
way.

Size changes
~~~~~~~~~~~~

A symbol of size N occupies the pipeline input for N cycles and its bins
leave over N cycles, after a latency that grows by one cycle for every
point of size. After a symbol of size Na started in cycle t, an item of
size Nb may start no earlier than

    t + Na + max(0, Na − Nb)

Symbols of one size therefore run back to back, and after a change to a
smaller size the pipeline idles for the difference of the sizes. The rule
keeps the outputs of successive items in order without overlap, which also
keeps every stage free of collisions.

A token takes the size Na of the item started before it (128 after reset).
It occupies one input cycle and one output cycle, and it passes every stage
like one more sample of that item, so a token started right after a symbol
leaves in the cycle after the symbol's last bin. After a token started in
cycle t, an item of size Nb may start no earlier than

    t + 1 + max(0, Na − Nb)

and the scheduler commits no two items in adjacent cycles, so a token costs
the input two cycles.

End-of-subframe tokens
~~~~~~~~~~~~~~~~~~~~~~

The token of a carrier passes the pipeline as an item of its own (section
Size changes), so it leaves on ``m_bin`` after every bin of the carrier's
symbols that completed before it arrived, and before the bins of any of its
later symbols. On ``m_bin`` it
is one beat with ``m_bin_valid`` and ``m_bin_eos`` high, ``m_bin_first`` and
``m_bin_last`` low, ``m_bin_index`` zero and the token's tag with the ``exp``
field cleared. While a token of a carrier waits, a second token of that
carrier stalls the input.

Drain
~~~~~

While ``cfg_input_en`` of a carrier is low, the carrier's beats are dropped,
and its entries, its lanes' write state and queued writes and its token are
cleared, so its buffers are empty. A symbol already started is read out and
finishes in the pipeline. ``fft_busy`` of a carrier is high while any of its
symbols is being written, waits in a buffer, is being read or is in the
pipeline, and while its token waits or is in the pipeline. It is a register
output.

Arithmetic
----------

Every step below is exact integer arithmetic on two's complement values.
``>>`` is an arithmetic shift right (floor),

    sat_w(v) = min(max(v, −2^(w−1)), 2^(w−1) − 1)

saturates to a w-bit word, and

    rnd_k(v) = (v + 2^(k−1) − 1 + ((v >> k) mod 2)) >> k

divides by 2^k and rounds half to even (k ≥ 1). A value is clipped when a
saturation changes it. For a symbol of N = 2^n points (n = nsize + 7) with
19-bit input components I[p] and Q[p], p = 0 to N − 1, in the order of
arrival, the pipeline computes the following on an array y of complex
values, real part and imaginary part each held in 28 bits.

Input. With s the normalization shift of the symbol,

    y[p] = (I[p] · 2^(s+1), Q[p] · 2^(s+1))

which always fits 28 bits.

Stages. One stage is run for each D = N/2, N/4, ... 1, in that order. Let
d = log2(D). A stage whose d is odd (D = 512, 128, 32, 8 or 2) is the second
butterfly of a radix-2² pair, halves its results and has steps 1, 2 and 3.
Every other stage (D = 1024, 256, 64, 16, 4 or 1) has step 2 only and does
not halve.

1. Trivial rotation. For every p whose bits d and d + 1 are both 1,
   y[p] is multiplied by −j: ``(re, im) ← (im, sat_28(−re))``.
2. Butterfly. For every p whose bit d is 0, with a = y[p] and c = y[p + D],
   each of the real and imaginary parts is formed as follows. In a stage
   with d odd,

       y[p]     = sat_28(rnd_1(a + c))
       y[p + D] = sat_28(rnd_1(a − c))

   in a stage with d even and D > 1,

       y[p]     = sat_28(a + c)
       y[p + D] = sat_28(a − c)

   and in the last stage (D = 1), which rounds to the bin word,

       y[p]     = sat_24(rnd_2(a + c))
       y[p + 1] = sat_24(rnd_2(a − c))

3. Twiddle. For every p, with k1 = bit d + 1 of p, k2 = bit d of p and
   n3 = p mod D, the twiddle index is

       m = n3 · (k1 + 2 · k2) · (512 / D)    (0 to 1535)

   and y[p] is multiplied by the table twiddle W(m) of the next section:

       re' = sat_28(rnd_20(re · wr − im · wi))
       im' = sat_28(rnd_20(re · wi + im · wr))

In the first stage of a size with n even (D = N/2), bit d + 1 of p is always
0, so the rotation is never applied and k1 is 0. A 2048-point symbol runs all
eleven stages, and a symbol of N points runs the last n of them, so the stage
and twiddle structure of each size is:

======= ================================================================
N       stages (D), halving and twiddle multiply after the stages marked ×
======= ================================================================
2048    1024, 512×, 256, 128×, 64, 32×, 16, 8×, 4, 2×, 1
1024    512×, 256, 128×, 64, 32×, 16, 8×, 4, 2×, 1
512     256, 128×, 64, 32×, 16, 8×, 4, 2×, 1
256     128×, 64, 32×, 16, 8×, 4, 2×, 1
128     64, 32×, 16, 8×, 4, 2×, 1
======= ================================================================

A symbol of N points is therefore halved h = floor(n/2) times in its stages
(3, 4, 4, 5 and 5 times from N = 128 to 2048) and divided by 4 at the output,
so noise-like input keeps its RMS within a factor of √2 from stage to stage.
The pipeline word carries two bits below the LSB of the bin word and two
bits above the 24 bits that reach it, so a partial sum can grow 4 times
beyond the bin range before it clips. Half-to-even rounding makes the error
of every rounding step zero on average, so the rounding noise spreads over
all bins like the noise of the input.

Output. The bin of natural number k is

    b[k] = y[r(k)]

where r(k) reverses the n bits of k. The exponent of the symbol is

    e = h + 4 − s    (−13 to 9)

and X[k] ≈ b[k] · 2^(e − 6), where X[k] = Σ x[p] · e^(−j2πpk/N) and
x[p] = (I[p] + j · Q[p]) / 8 is the sample in units of the 16-bit input.
The ramp removal of the RE buffer keeps the six fraction bits of b in its
CRS REs, and rounds a data RE into its 18-bit word with the smallest shift
that fits.

Saturation count
~~~~~~~~~~~~~~~~

A symbol is saturated when any step above clips a value of it: the rotation,
a butterfly sum or difference, a twiddle product or the rounding to the bin
word. Every clip is flagged with the value, the flag follows the value through
the later stages (a butterfly result is flagged when either operand is), and
the symbol is counted once, as its last bin leaves, when any of its bins is
flagged. ``fft_sat`` of the symbol's carrier pulses for one cycle with the
last bin's beat on ``m_bin``. The control unit counts the pulses in the
carrier's ``FFT_SAT`` register. A noise-like symbol clips nothing in
practice (section Scan and normalization), while a full-scale tone, a
constant, or a sparse symbol with a few strong subcarriers does.

Twiddle table
~~~~~~~~~~~~~

The table holds a quarter wave of 512 entries, r = 0 to 511:

    C[r] = floor(2^20 · cos(2πr / 2048) + 0.5)
    S[r] = floor(2^20 · sin(2πr / 2048) + 0.5)

C[0] is 2^20, so the twiddle parts are 22-bit signed with 20 fraction bits.
No entry lies within 10^−6 of a rounding tie (the nearest lies 5 · 10^−4
from one), so any double-precision cosine gives the same table, and the
generator refuses to write a table that breaks this margin. For
m = 512 · q + r, the twiddle W(m) = (wr, wi) ≈ e^(−j2πm/2048) is:

=== ============== ==============
q   wr             wi
=== ============== ==============
0   C[r]           −S[r]
1   −S[r]          −C[r]
2   −C[r]          S[r]
3   S[r]           C[r]
=== ============== ==============

The table is the generated file ``rtl/mqr_fft_twiddle_rom.v``, written by
``rtl/gen/mqr_fft_twiddle.py``.

Output stream
-------------

The bins of a symbol leave one per cycle for N cycles, in bit-reversed order:
the q-th bin of the symbol has ``m_bin_index`` k = r(q). Bit 0 of q is the
top bit of k, so consecutive bins alternate between the lower half
(k < N/2) and the upper half of the spectrum. ``m_bin_first``
marks q = 0 and ``m_bin_last`` marks q = N − 1. ``m_bin_tag`` is the tag of
the symbol with ``exp`` set to e. With t the cycle in which
``fft_slot_take`` pulses for the symbol, its q-th bin is on ``m_bin`` in cycle
t + N + 49 + q. A token that takes the size Na leaves Na + 49 cycles after
it is started. Every output of
the unit, ``fft_slot_take`` included, is a register output.

Pipeline
--------

The read-out of a symbol takes three register stages: the RAM read, the lane
and bank select, and the normalization shift. The pipeline then has one
butterfly stage per value of D, and a complex multiplier after each stage
with d odd. A butterfly stage keeps its D values in a delay line (section
Memories). The stream position and size of each sample travel with it
from stage to stage, so each stage chooses fill, butterfly or bypass from
the sample at its input and no global counter is needed. The delay lines
do not store them (section Memories). A stage with
D ≥ N is bypassed and adds one register. The stage that feeds a stage with
trivial rotation decodes the rotation from the stream position one cycle
early and passes it on in a register. A multiplier takes seven register
stages: twiddle index, table, quadrant, products, partial sums, sum and
saturation. The table output is registered, and each product is registered
as four partial products, the upper and lower 14 bits of the data word
times the upper and lower 11 bits of the twiddle, so the products stage
holds 14 × 12 bit multiplies only. The partial-sum stage joins the four
pieces of each product and forms the real and imaginary sums of the upper
and of the lower twiddle halves. The sum stage joins them, keeps the result
shifted down by 20 bits and forms the rounding increment from the 21 bits
below, and the saturation stage adds the increment and clips the result to
the pipeline word. The quadrant stage registers the twiddle once for each
product and data half and the data word once for each product and twiddle
half, so that every operand bit of the products stage drives a single
multiplier.

The throughput at 20 MHz in the large build is 8 lanes × 14,336 useful
samples per 0.5 ms slot, 75% of the pipeline. The scheduler adds no idle
cycle between symbols of one size.

The power of a symbol is summed in three register stages beside the sample
write: the two squares of the 19-bit components, the sum into the lane's
49-bit accumulator, and the bit length with the shift. The accumulator of
the lane is selected in the squares stage, beside the squares, and a sum that
is being written to the same lane is forwarded to it, so back-to-back samples
of one lane add up without a stall and the lane select stays off the adder.

At most eight items are in flight between the start of a symbol and its last
bin. The size rule keeps the count well below that, and the checker asserts
it.

Structure
---------

========================= ========================================================
module                    contents
========================= ========================================================
``mqr_fft``               top level, items in flight, bin order, output register,
                          ``fft_busy``, ``fft_sat``
``mqr_fft_buffer``        input skid register, lane write state and queues, scan,
                          power sum and shift, the banked RAMs, read select and
                          normalization shift
``mqr_fft_occupancy``     occupancy term c of each lane's symbol
``mqr_fft_sched``         entries, age matrix, oldest eligible choice, size rule,
                          read-out counter, ``fft_slot_take``
``mqr_fft_pipe``          the chain of butterfly and multiplier stages
``mqr_fft_bf``            one radix-2 butterfly stage with its delay line
``mqr_fft_delay``         delay line of one stage: RAM of entry pairs, flops or
                          shift register
``mqr_fft_tw``            one twiddle multiplier
``mqr_fft_twiddle_rom``   the generated quarter-wave table
========================= ========================================================

Memories
--------

Every memory of the unit is single-port. The sample banks are described in
section Sample buffers. A delay line of D ≥ 128 is one RAM of D/2 words,
each holding two consecutive entries of the line. The two entries of a pair
are gathered in a register, and the pair is written in the next even cycle
of the line's free-running counter. Pairs are read in the odd cycles, two
pairs ahead of the one being written, and the two entries of a read pair
leave in the two cycles that follow its capture. The port therefore does
one write and one read in every two cycles, and no access can conflict. The
write data, the read pair and the output entry are registers, so the
butterfly sums and their saturation run from register to register. Lines of
D = 32 and 64 are flops behind ``mqr_ram_2p`` and the lines of D ≤ 16 are
shift registers. Every line delays its input by exactly D cycles, whatever
holds it.

====================== =========== ============ ================== ==========================
memory                 words       word bits    macro              count per build
====================== =========== ============ ================== ==========================
sample bank            2048        38           2048 × 39          2 per lane (4 small,
                                                                   16 large)
delay line, D = 1024   512         118          256 × 128          2 (two rows)
delay line, D = 512    256         118          256 × 128          1
delay line, D = 256    128         118          256 × 128          1 (half used)
delay line, D = 128    64          118          256 × 128          1 (a quarter used)
delay line, D = 32, 64 D           59           flops              2
====================== =========== ============ ================== ==========================

The small build therefore holds 9 macros and the large build 21, all behind
``mqr_ram_sp``. The delay lines name the 256 × 128 macro through its
``MACRO`` parameter, and the sample banks take the 2048 × 39 macro that the
wrapper picks by size.

A delay-line entry holds the real and imaginary parts (2 × 28 bits), the
saturation flag, a token flag and a valid bit, 59 bits in all. The stream
position and size of an entry are restored at the output of the line
instead of being stored. In a butterfly the entry that leaves is the
partner of the input sample, so its position is that of the input with bit
d cleared and its size is that of the input. Any other entry that leaves
with its valid bit set is either a difference or a token. A difference
leaves right after the sum or the difference before it in the same symbol,
because a stage passes the N positions of a symbol to its output in order
on N consecutive cycles. Its position is therefore that of the previous
output of the stage plus one, and its size is that of the previous output.
A token leaves under the size code 7, which no symbol uses and which makes
it active in every later stage, and its position is of no use. A token is
written into the line of every stage with D < Na. After reset, a delay line
counts its output as empty until it has been written D times, because its
RAM holds no reset.

Checks
------

Four bound checkers carry the assertions. ``mqr_fft_checker`` asserts that
``s_td_ready`` is low in reset, that a queued sample is written in the cycle after it was queued, that
``fft_slot_take`` is one-hot and only follows a high ``rb_slot_free``, that a
symbol ends exactly at its size, that of two valid entries exactly one is the
older, that the items-in-flight FIFO never overflows or underflows, that
the bins of a symbol are contiguous, that ``fft_sat`` pulses only with a
last bin and for that bin's carrier, and that ``ctx_rb_count`` of a
symbol's context equals the number of set bits of its RB bitmap when the
first sample of the symbol is accepted. ``mqr_fft_bf_checker`` asserts in every
butterfly stage that a bypassed sample never meets a full delay line (the
size rule), that a token in a delay line never meets a butterfly, that each
butterfly pairs the samples D apart of one block, that every other entry
leaving a line gets back the position and size it was written with (the
checker keeps its own copy of both), that a sum is rounded half to even
from its exact value, that a sum leaving its width is replaced by the
saturated value and flagged, and that a flag of an operand is kept.
``mqr_fft_tw_checker`` asserts the same rounding, saturation and flag for
the twiddle products against their exact sums. ``mqr_fft_checker`` also
asserts that a commit finds the read-out registers free, because they load
whenever no read holds them. ``mqr_fft_delay_checker``
asserts that every delay line, once it has been written D times, returns
each entry exactly D cycles after it was written.

Testbench
---------

The unit testbench ``dv/fft/tb_fft.sv`` (file list ``dv/fft/tb_fft.f``) drives
the ``td`` stream directly and models the slots of the RE buffer. It compares
every symbol with a double-precision DFT in C (``dv/fft/fft_ref.c``) and
checks that ``fft_sat`` marks the symbol exactly when a component of the
exact bins, scaled by 2^(6 − e), lies more than 4 LSB outside the 24-bit
range, and never when every component lies more than 4 LSB inside it.
Full-scale tones of 1024 and 2048 points must saturate and be counted. The
SQNR limits are:

========== ===============================================================
SQNR limit input
========== ===============================================================
60 dB      full-scale random components at every size, also with up to 12
           low bits dropped
60 dB      random components 0.75 to 4.5 dB below full scale, unless the
           symbol saturates
110 dB     OFDM-like symbols of every bandwidth, 24 to 12 dB below full
           scale, with QPSK, 16QAM and 256QAM
========== ===============================================================

The random components span the 19-bit word, and the tones and constants
stand at its full scale. An OFDM-like symbol carries random QAM points on
the used subcarriers of its bandwidth, with zero DC and guard bins, at a
complex RMS given relative to 32767 in units of the 16-bit input, rounded
into the 19-bit word. The transmitter of the top-level tests places a full allocation of
one unit-power RE per subcarrier 18 dB below full scale, so the range covers
that level and 6 dB to either side. The RMS magnitude of the bins on the used
subcarriers must lie within 1 dB of the range of the bandwidth table in
section Scan and normalization, and no such symbol may saturate. For the
full-scale random symbols of each size and the OFDM-like symbols of each
bandwidth, the testbench reports the worst SQNR and the largest component
error, in LSB of the bin word, within 8 bins of DC and elsewhere. A bias of
the rounding would gather in the bins next to DC, and these figures are
reported only, because the largest of the few errors next to DC can stand
above that of the rest by chance. The
testbench also checks the bin order, flags, tags and latency, oldest-first
starts, token order, the drain of a carrier, a reset with every stage full,
and the items that must never come out. The latency of a token is checked
exactly at sizes 128, 512 and 2048. A token that arrives right behind a
symbol must leave in the cycle after the symbol's last bin, and a token alone
in an idle unit must leave Na + 49 cycles after its start. The start of such
a token is taken as its arrival plus the delay from the arrival of a symbol's
last sample to its ``fft_slot_take`` in the same idle unit, because the
scheduler treats the two entries alike once they are valid. The sustained test runs every lane
of the large build at one sample per 10 cycles with 144-sample gaps for the
cyclic prefix, and requires that no input beat waits. Every context is a
full 20 MHz allocation in these tests, so c is 0. A last test runs
full-scale random symbols of 128 to 512 points under four sets of random
contexts, with bitmaps of up to eight RBs or of any size, random bandwidth,
ports, CFI, duplex mode and CP, and tags with sf codes from 0 to 15. With the
define ``MQR_FFT_BITEXACT`` the testbench compares every symbol bit for bit
with ``mqr_model_fft_sparse`` of the C model, whose occupancy term comes from
the model's ``mqr_model_fft_occupancy``, and the last test must see at least
seven different values of c. A cycle watchdog ends a run that hangs.

The testbench runs through the simulation wrapper of ``tools/``, from the top
of the repository, for either build (``-G NUM_CARRIERS=1 -G NUM_ANTENNAS=2``
selects the small one)::

   tools/sim_run.sh build/fft/tb_fft.log dv/fft/tb_fft.f tb_fft 1 dv/fft/fft_ref.c \
       dv/model/mqr_model_fft.c -Idv/model +define+MQR_FFT_BITEXACT

It prints ``N passed, M failed`` as its last line and exits non-zero on a
failure. ``dv/fft/mutants.sh OUT`` applies each deliberate test bug of its
table to a copy of the sources under ``OUT`` and reports whether the
testbench caught it.
