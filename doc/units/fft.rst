FFT
===

The FFT (``mqr_fft``) turns the useful samples of each symbol into frequency
bins. Every input lane has its own sample buffer, and one radix-2² single-path
delay-feedback (SDF) pipeline of 2048 points is shared by all lanes. The
pipeline takes one sample per cycle and runs any size from 128 to 2048, chosen
per symbol from the ``nsize`` field of the tag. A scheduler starts a symbol
once it is whole in its buffer and the RE buffer has a slot for it, oldest
first, so the pipeline never stalls and its output needs no ready.

Each symbol is normalized from the largest sample seen while it was written
and is transformed in fixed point with a fixed scaling of one half per
radix-2 stage. The bins leave as 18-bit signed values with one exponent per
symbol, in the ``exp`` field of the tag.

Ports
-----

``L`` is the number of input lanes, ``NUM_CARRIERS × NUM_ANTENNAS``.

===================== ===== ============= ==================================================
port                  dir   width         description
===================== ===== ============= ==================================================
``cfg_input_en``      in    NUM_CARRIERS  input enable of each carrier
``cfg_epoch``         in    NUM_CARRIERS  current epoch of each carrier
``s_td_*``            in                  ``td`` stream from the tracking unit
``rb_slot_free``      in    L             the RE buffer has a free symbol slot for the lane
``fft_slot_take``     out   L             one-cycle pulse when a symbol of the lane is started
``m_bin_*``           out                 ``bin`` stream to the RE buffer, no ready
``fft_busy``          out   NUM_CARRIERS  some work of the carrier is held in the unit
===================== ===== ============= ==================================================

``m_bin_data`` holds the real part of the bin in bits 17:0 and the imaginary
part in bits 35:18, both 18-bit two's complement (``MQR_BIN_W``).

Sample buffers
--------------

Each lane has a buffer of 4096 samples of 32 bits, split into two halves of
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
``s_td_ready`` is a register output.

A beat is dropped at the input, after its handshake, when the input enable of
its carrier is low, when its tag epoch differs from ``cfg_epoch`` of its
carrier, when it names a lane or carrier that the build does not have, or
when it is not an ``s_td_first`` beat and its lane is not writing a symbol.
The carrier of a beat is taken from its tag.

Scan and normalization
~~~~~~~~~~~~~~~~~~~~~~

While a symbol is written, the buffer keeps, for its lane,

    m = max over n of max(u(I[n]), u(Q[n])),   u(v) = v for v ≥ 0, −v − 1 for v < 0

which has the same bit length as the OR of ``v XOR (v >>> 15)`` over all
16-bit components, as the hardware forms it. With L the bit length of m (0 for m = 0, otherwise floor(log2 m) + 1), the
normalization shift of the symbol is

    s = 15 − L    (0 to 15)

so that every component v satisfies −2^15 ≤ v · 2^s ≤ 2^15. The shift is
stored with the symbol and applied when the symbol is read into the pipeline.

Scheduling
----------

The scheduler keeps one entry for each buffer half and one token entry for
each carrier. A half's entry becomes valid when the last sample of its symbol
is accepted, and a token entry when an end-of-subframe token is accepted. An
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
point of size. A token occupies one input cycle and one output cycle and
counts as size 1. After an item of size Na started in cycle t, an item of
size Nb may start no earlier than

    t + Na + max(0, Na − Nb)

Symbols of one size therefore run back to back, and after a change to a
smaller size the pipeline idles for the difference of the sizes. The rule
keeps the outputs of successive items in order without overlap, which also
keeps every stage free of collisions.

End-of-subframe tokens
~~~~~~~~~~~~~~~~~~~~~~

The token of a carrier passes the pipeline as an item of size 1, so it leaves
on ``m_bin`` after every bin of the carrier's symbols that completed before
it arrived, and before the bins of any of its later symbols. On ``m_bin`` it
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
``>>`` is an arithmetic shift right (floor). For a symbol of N = 2^n points
(n = nsize + 7) with input samples I[p] and Q[p], p = 0 to N − 1, in the
order of arrival, the pipeline computes the following on an array y of
complex values, real part and imaginary part each held in 20 bits.

Input. With s the normalization shift of the symbol,

    y[p] = (I[p] · 2^(s+3), Q[p] · 2^(s+3))

Stages. One stage is run for each D = N/2, N/4, ... 1, in that order. Let
d = log2(D). A stage whose d is odd (D = 512, 128, 32, 8 or 2) is the second
butterfly of a radix-2² pair and has steps 1, 2 and 3. Every other stage
(D = 1024, 256, 64, 16, 4 or 1) has step 2 only.

1. Trivial rotation. For every p whose bits d and d + 1 are both 1,
   y[p] is multiplied by −j: ``(re, im) ← (im, −re)``.
2. Butterfly. For every p whose bit d is 0, with a = y[p] and c = y[p + D],
   each of the real and imaginary parts is formed as

       y[p]     = (a + c + 1) >> 1
       y[p + D] = (a − c + 1) >> 1

   except in the last stage (D = 1), where

       y[p]     = (a + c + 4) >> 3
       y[p + 1] = (a − c + 4) >> 3

3. Twiddle. For every p, with k1 = bit d + 1 of p, k2 = bit d of p and
   n3 = p mod D, the twiddle index is

       m = n3 · (k1 + 2 · k2) · (512 / D)    (0 to 1535)

   and y[p] is multiplied by the table twiddle W(m) of the next section:

       re' = (re · wr − im · wi + 2^15) >> 16
       im' = (re · wi + im · wr + 2^15) >> 16

In the first stage of a size with n even (D = N/2), bit d + 1 of p is always
0, so the rotation is never applied and k1 is 0. A 2048-point symbol runs all
eleven stages, and a symbol of N points runs the last n of them, so the stage
and twiddle structure of each size is:

======= ================================================================
N       stages (D), with the twiddle multiply after the stages marked ×
======= ================================================================
2048    1024, 512×, 256, 128×, 64, 32×, 16, 8×, 4, 2×, 1
1024    512×, 256, 128×, 64, 32×, 16, 8×, 4, 2×, 1
512     256, 128×, 64, 32×, 16, 8×, 4, 2×, 1
256     128×, 64, 32×, 16, 8×, 4, 2×, 1
128     64, 32×, 16, 8×, 4, 2×, 1
======= ================================================================

No value ever leaves 20 bits inside the pipeline. Every component of every
stage result is bounded by √2 · 2^18 plus the accumulated rounding, and the
last stage result fits 18 bits, so there is no saturation.

Output. The bin of natural number k is

    b[k] = y[r(k)]

where r(k) reverses the n bits of k. The exponent of the symbol is

    e = nsize + 6 − s    (−9 to 10)

and X[k] ≈ b[k] · 2^e, where X[k] = Σ x[p] · e^(−j2πpk/N) and
x[p] = I[p] + j · Q[p].

Twiddle table
~~~~~~~~~~~~~

The table holds a quarter wave of 512 entries, r = 0 to 511:

    C[r] = floor(65536 · cos(2πr / 2048) + 0.5)
    S[r] = floor(65536 · sin(2πr / 2048) + 0.5)

C[0] is 65536, so the twiddle parts are 18-bit signed. No entry lies within
10^−6 of a rounding tie, so any double-precision cosine gives the same table.
For m = 512 · q + r, the twiddle W(m) = (wr, wi) ≈ e^(−j2πm/2048) is:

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
the q-th bin of the symbol has ``m_bin_index`` k = r(q). ``m_bin_first``
marks q = 0 and ``m_bin_last`` marks q = N − 1. ``m_bin_tag`` is the tag of
the symbol with ``exp`` set to e. With t the cycle in which
``fft_slot_take`` pulses for the symbol, its q-th bin is on ``m_bin`` in cycle
t + N + 39 + q. A token leaves 40 cycles after it is started. Every output of
the unit, ``fft_slot_take`` included, is a register output.

Pipeline
--------

The read-out of a symbol takes three register stages: the RAM read, the lane
and bank select, and the normalization shift. The pipeline then has one
butterfly stage per value of D, and a complex multiplier after each stage
with d odd. A butterfly stage keeps its D values in a delay line: D of 32
and up is a one-write one-read RAM, smaller D is a shift register. The
stream position and size of each sample travel with it through the delay
lines, so each stage chooses fill, butterfly or bypass from the sample at its
input and no global counter is needed. A stage with D ≥ N is bypassed and
adds one register. A multiplier takes five register stages: twiddle index,
table, quadrant, products and sum. The table output and the products are
registered, so the longest path in a multiplier stage is one 20 × 18 bit
multiply. The quadrant stage registers the twiddle once for each of the four
products, so that every twiddle register drives a single multiplier.

The throughput at 20 MHz in the large build is 8 lanes × 14,336 useful
samples per 0.5 ms slot, 75% of the pipeline. The scheduler adds no idle
cycle between symbols of one size.

After reset, a delay line counts its output as empty until it has been
written D times, because its RAM holds no reset.

At most eight items are in flight between the start of a symbol and its last
bin. The size rule keeps the count well below that, and the checker asserts
it.

Structure
---------

========================= ========================================================
module                    contents
========================= ========================================================
``mqr_fft``               top level, items in flight, bin order, output register,
                          ``fft_busy``
``mqr_fft_buffer``        input skid register, lane write state and queues, scan,
                          the banked RAMs, read select and normalization shift
``mqr_fft_sched``         entries, age matrix, oldest eligible choice, size rule,
                          read-out counter, ``fft_slot_take``
``mqr_fft_pipe``          the chain of butterfly and multiplier stages
``mqr_fft_bf``            one radix-2 butterfly stage with its delay line
``mqr_fft_delay``         delay line of one stage, RAM or shift register
``mqr_fft_tw``            one twiddle multiplier
``mqr_fft_twiddle_rom``   the generated quarter-wave table
========================= ========================================================

Memories
--------

=================== ================ ========================== ===============
memory              size             wrapper                    count (large)
=================== ================ ========================== ===============
sample bank         2048 × 32        ``mqr_ram_sp``             2 per lane (16)
delay line, D ≥ 32  D × 55           ``mqr_ram_2p``             6
=================== ================ ========================== ===============

A delay-line word holds the real and imaginary parts (2 × 20 bits), the
stream position, the size code and a valid bit. Tokens never enter a delay
line. The wrapper keeps the lines of D = 32 and 64 in flops and maps the
others onto register-file macros.

Checks
------

Three bound checkers carry the assertions. ``mqr_fft_checker`` asserts that a
queued sample is written in the cycle after it was queued, that
``fft_slot_take`` is one-hot and only follows a high ``rb_slot_free``, that a
symbol ends exactly at its size, that of two valid entries exactly one is the
older, that the items-in-flight FIFO never overflows or underflows, and that
the bins of a symbol are contiguous. ``mqr_fft_bf_checker`` asserts in every
butterfly stage that a bypassed sample never meets a full delay line (the
size rule), that each butterfly pairs the samples D apart of one block, and
that no sum or difference leaves its width. ``mqr_fft_tw_checker`` asserts
that no twiddle product leaves 20 bits.

Testbench
---------

The unit testbench ``dv/fft/tb_fft.sv`` (file list ``dv/fft/tb_fft.f``) drives
the ``td`` stream directly and models the slots of the RE buffer. It checks
every symbol against a double-precision DFT in C (``dv/fft/fft_ref.c``) with
an SQNR limit of 60 dB, the tone bin of full-scale tones, the bin order,
flags, tags and latency, oldest-first starts, token order, the drain of a
carrier, a reset with every stage full, and the items that must never come
out. The sustained test runs every lane of the large build at one sample per
10 cycles with 144-sample gaps for the cyclic prefix, and requires that no
input beat waits. With the define
``MQR_FFT_BITEXACT`` it also compares every symbol bit for bit with
``mqr_model_fft`` of the C model. A cycle watchdog ends a run that hangs.

The testbench runs through the simulation wrapper of ``tools/``, from the top
of the repository, for either build (``-G NUM_CARRIERS=1 -G NUM_ANTENNAS=2``
selects the small one)::

   tools/sim_run.sh build/fft/tb_fft.log dv/fft/tb_fft.f tb_fft 1 dv/fft/fft_ref.c \
       dv/model/mqr_model_fft.c -Idv/model +define+MQR_FFT_BITEXACT

It prints ``N passed, M failed`` as its last line and exits non-zero on a
failure. ``dv/fft/mutants.sh OUT`` applies each deliberate test bug of its
table to a copy of the sources under ``OUT`` and reports whether the
testbench caught it.
