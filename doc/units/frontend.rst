Front end
=========

The front end (``mqr_frontend``) takes the antenna samples of every input lane
into a FIFO of its own, removes DC, applies the gain word, stamps each sample
with the carrier's sample counter and hands it to the tracking unit on the
``fe`` stream. One datapath serves every lane. It takes one sample per cycle,
which covers the 0.8 samples per cycle of eight lanes at 30.72 Msps. The
conditioned samples leave with three fraction bits. A 16-bit copy of the
search carrier's samples, rounded from the same gain product, feeds a chain
of half-band decimators per antenna, which delivers the 1.92 Msps ``srch``
stream to the PSS searcher and the SSS detector.

The lanes of one carrier move in lock step. A carrier's samples are issued as
groups of ``NUM_ANTENNAS`` consecutive beats that share one time stamp,
antenna 0 first, so every later unit sees the antennas of a sample together
and in order. ``NUM_ANTENNAS`` must be 2 or 4.

Ports
-----

``L`` is the number of input lanes, ``NUM_CARRIERS × NUM_ANTENNAS``; lane
``l = c × NUM_ANTENNAS + a``.

======================== ===== ================ ==========================================================
port                     dir   width            description
======================== ===== ================ ==========================================================
``s_axis_rx_*``          in                     one AXI4-Stream per lane, 32-bit ``tdata``
``cfg_input_en``         in    NUM_CARRIERS     input enable of each carrier
``cfg_gain``             in    16 per carrier   gain word, unsigned, 12 fraction bits
``cfg_dc_shift``         in    4 per carrier    DC filter shift, 0 turns DC removal off
``cfg_search_carrier``   in    1                carrier that feeds the half-band chain
``trk_rate``             in    3 per carrier    active bandwidth code, from the tracking unit
``m_fe_*``               out                    ``fe`` stream to the tracking unit
``fe_tick``              out   NUM_CARRIERS     one-cycle pulse per antenna-0 input sample
``m_srch_*``             out                    ``srch`` stream, no ready
``fe_fifo_peak``         out   6 per lane       highest FIFO level since the input enable was set
``fe_overflow``          out   L                one-cycle pulse per dropped sample
``fe_busy``              out   NUM_CARRIERS     some sample of the carrier is held in the unit
======================== ===== ================ ==========================================================

Input FIFOs
-----------

``s_axis_rx_tready[l]`` is high whenever ``rst_n`` is high and the input
enable of the lane's carrier is set. Every handshake delivers one sample. The
sample is written into the lane's FIFO of 32 entries unless the FIFO is full,
in which case it is dropped and ``fe_overflow[l]`` pulses in the next cycle.
``fe_tick[c]`` pulses in the cycle after each handshake of antenna 0 of
carrier ``c``, dropped samples included.

Every lane numbers its input handshakes, dropped samples included, with a
29-bit input index, and stores the index of each written sample with it in
the FIFO. A second 29-bit index counts the samples that the lane has issued.
The lane's next issued beat is a zero sample with ``m_fe_fill`` set whenever
the issue index is behind the sample at the head of the FIFO, or behind the
input index while the FIFO is empty, and otherwise the head of the FIFO. A
drop run of any length is therefore replaced by exactly as many fill samples,
also when no sample follows it. Every lane of a carrier delivers exactly one
sample per input handshake, in order, the time stamps of the lanes stay
aligned, and the carrier's sample counter keeps the time base of the input.
The indices are compared modulo 2^29, which keeps the count exact while a
lane is less than 2^29 samples (17 s at 30.72 Msps) behind its input, longer
than the 1024-frame period of the time stamps.

A long stall downstream therefore costs the dropped samples but never the
time base. Once the stall ends, the front end issues the fill samples and the
queued samples at up to one beat per cycle, faster than the input at every
rate, so the carrier returns to real time as fast as the units after it take
the backlog. Windows that take fill samples are transformed and demapped like
any other, so every granted group still leaves, and the tracking loops drop
the statistics of such symbols (tracking, section Loop statistics).

``fe_fifo_peak[l]`` holds the highest level that the lane's FIFO has reached
since the carrier's input enable was last set, from 0 to 32. It is loaded one
cycle after the level changes and is held at 0 while the input enable is low.

Sample counter and issue
------------------------

Each carrier has a sample counter of 29 bits, {frame count (10 bits), time in
frame (19 bits)}, in units of Ts = 1/30.72 MHz. It is 0 while the carrier's
input enable is low. Every issued group is stamped with the counter, and the
counter then advances by the sample period of the carrier's active rate:

======================== ==== ==== ==== ==== ==== ====
``trk_rate`` (bandwidth) 1.4  3    5    10   15   20
======================== ==== ==== ==== ==== ==== ====
sample period in Ts      16   8    4    2    1    1
======================== ==== ==== ==== ==== ==== ====

The time in frame wraps from 307,199 to 0 and then increments the frame
count, which wraps at 1024 frames. The first sample after the input enable is
set is stamped 0. ``trk_rate`` is read in the cycle that the group's antenna 0
beat is issued.

A carrier is ready to issue when every one of its lanes holds a sample in its
FIFO or owes a fill sample. Its group then leaves in ``NUM_ANTENNAS`` consecutive cycles, and for
each lane the beat is either the next zero owed to a drop or the head of the
FIFO. When both carriers are ready, they take turns group by group. A group
starts only when the output FIFO of 16 beats has room for it and for every
beat already in the datapath, so the datapath itself never stalls.

DC removal and gain
-------------------

The I and Q parts of each lane are processed alike and separately. Each has
a 32-bit signed accumulator ``acc``, which holds the DC estimate with 16
fraction bits and is 0 while the carrier's input enable is low. For a
sample ``x`` (16-bit signed) with DC shift ``s`` and gain word ``g``:

1. ``dc = (acc + 2^15) >>> 16``, a 17-bit signed value.
2. ``y = x - dc``, 17-bit signed.
3. If ``s`` is not 0, ``acc = acc + ((x × 2^16 - acc) >>> s)``, with the
   difference taken in 33 bits. If ``s`` is 0, ``dc`` is taken as 0, so
   ``y = x``, and the accumulator is cleared, fill samples included.
4. ``p = y × g``, with ``g`` unsigned; the product is 34-bit signed and
   exact, in units of 2^-12 of the input LSB.
5. The conditioned sample is ``out = sat19((p + 2^8) >>> 9)``, rounded half
   up and saturated to -262,144 .. 262,143. It has three fraction bits, so
   its full scale is that of the 16-bit input and the gain product is
   rounded once, into a word eight times finer than the input.
6. The search sample is ``srch_in = sat16((p + 2^11) >>> 12)``, rounded half
   up from the same product and saturated to -32,768 .. 32,767. It feeds the
   half-band chain only.

``>>>`` is an arithmetic shift right, which rounds toward minus infinity, and
``satW`` saturates to the range of a ``W``-bit signed number. With
``g`` = 4096 (unit gain) both words are exact, ``out = 8 × y`` and
``srch_in = sat16(y)``. Any other gain rounds ``out`` half up. The rounding
bias of 2^-10 of an output LSB on average is a constant that the FFT places
in the DC bin, which carries no data. A fill sample leaves as 0 on both
paths and does not change the accumulator. ``cfg_gain`` and
``cfg_dc_shift`` are read when the sample enters the datapath.

``fe`` stream
-------------

``m_fe_data`` holds the conditioned I (``out`` of the I part) in bits 18:0
and Q in bits 37:19, each ``MQR_COND_W`` = 19 bits, two's complement with
``MQR_COND_FRAC`` = 3 fraction bits. ``m_fe_time`` holds the group's time
stamp, ``m_fe_lane`` the lane and ``m_fe_fill`` whether the beat is a fill
sample. The stream follows the rules of the internal streams. The beats of a
group are consecutive on the stream, antenna 0 first. Nothing is specified
about the interleaving of the two carriers' groups.

Half-band chain
---------------

The search samples ``srch_in`` of every antenna of the search carrier
(``cfg_search_carrier``) pass through ``K`` half-band decimators in series,
each halving the rate, where ``K`` follows from the carrier's ``trk_rate``:

=========================== ===== ===== ===== ===== ===== =====
bandwidth (MHz)             1.4   3     5     10    15    20
=========================== ===== ===== ===== ===== ===== =====
``K``                       0     1     2     3     4     4
group delay ``D`` in Ts     0     40    60    70    75    75
=========================== ===== ===== ===== ===== ===== =====

Every stage is the same 11-tap filter. Its taps, in units of 2^-16, are
``h[0] = h[10] = c0``, ``h[2] = h[8] = c1``, ``h[4] = h[6] = c2``,
``h[5] = 32768`` and 0 at the other odd offsets, with

============ ===========
coefficient  value
============ ===========
``c0``       855
``c1``       -4345
``c2``       19874
============ ===========

(generated by ``rtl/gen/mqr_fe_halfband.py``; the gain at DC is exactly 1).
Each stage keeps the last 11 inputs ``w[0]`` (newest) to ``w[10]`` of every
antenna, all 0 after a flush, and a phase bit per antenna. An input is
shifted in and toggles the phase bit. When the phase bit was 1 before the
input, that is on the 2nd, 4th, ... input since the flush, the stage
produces an output from the window after the shift:

``out = sat16((c0 × (w[0] + w[10]) + c1 × (w[2] + w[8]) + c2 × (w[4] + w[6]) + 32768 × w[5] + 2^15) >>> 16)``

The pair sums are exact 17-bit values and the whole sum is exact before the
single rounding, so the order of the additions does not matter. I and Q are
filtered alike.

An output carries the time stamp of the input that produced it, and the
chain's output keeps the stamp of the stage-1 input that produced it. The
``srch`` beat is stamped with that value minus ``D`` Ts, taken modulo the
frame (a borrow from the time in frame decrements the frame count, modulo
1024). This is the stamp of the input sample at the centre of the chain's
impulse response. At 20 MHz the chain outputs on stage-1 inputs 15, 31, 47,
... since the flush, so the ``srch`` stamps are -60, -44, -28, ... Ts modulo
the frame.

``m_srch_ant`` is the antenna and ``m_srch_data`` the 16-bit I and Q. The
antennas of one output time leave in consecutive cycles in ascending order,
one output per antenna per 1.92 Msps period (160 cycles). With ``K`` = 0 the
search samples themselves leave, stamped with their own time.

The chain is fed from the datapath output, ahead of the output FIFO, so it
keeps the datapath's real-time order. It takes the groups of the search
carrier whole, and ``srch`` has no ready.

The chain is flushed while the search carrier's input enable is low, when
``cfg_search_carrier`` differs from the carrier that feeds the chain, and
when the search carrier's ``trk_rate`` differs from the rate that set ``K``.
A flush takes effect at a group boundary. From the cycle after the one in
which the changed input is seen, the chain takes no new group, finishes the
group it is taking, and waits until every stage has passed on its outputs, so
every output time that has started leaves whole, with its stamp. It then
clears the state of every stage and takes the carrier and ``K`` of the
request, at most 20 cycles after the input changed. The first group that it
takes afterwards is the first group of the new search carrier whose antenna 0
beat leaves the datapath after the flush, and every antenna starts on that
input sample. While the request stays, the flush is repeated and no group is
taken. A request that ends before its flush has taken place, as in a drain
that is followed at once by a new input enable, is held until the flush.

Search stream rate
------------------

The chain follows the datapath, not the input handshakes, so the ``srch``
stream is only on average at 1.92 Msps. While the tracking unit holds ``fe``,
the output FIFO fills, issue stops and the input FIFOs take up the samples.
When issue resumes, the backlog passes the chain at up to one group per
``NUM_ANTENNAS`` cycles, and the chain delivers one output time per ``2^K``
groups, that is, as often as every ``NUM_ANTENNAS × 2^K`` cycles (64 cycles
at 20 MHz with 4 antennas). An input above the sample rate has the same
effect. Fill samples pass the chain like other samples, so after an input
FIFO overflow the backlog includes the dropped samples as well.

Without an input overflow the backlog of a lane is at most its 32 FIFO
entries and the sample being issued, which is ``ceil(33 / 2^K)`` output
times in one burst. The PSS searcher takes an output time at most every 145
cycles, and queues the rest (see the PSS searcher, section Input queue).

Drain
-----

While a carrier's input enable is low, its lanes hold ``tready`` low, their
FIFOs and both indices are cleared, its accumulators, peak levels
and sample counter are held at 0, and no group of it is issued. Beats of the
carrier that are already in the datapath or the output FIFO still leave on
``fe``, and the tracking unit drops them. ``fe_busy[c]`` is high while any
FIFO of the carrier holds a sample, a lane of it owes a fill sample, a group
of it is being issued, or a beat of it is in the datapath or the output
FIFO.

Latency
-------

When the output FIFO is empty, a group reaches ``m_fe_valid`` 7 cycles after
the input handshake of its last lane. A ``srch`` beat leaves ``4 × K + 1``
cycles after the sample that completes it would reach ``m_fe_valid`` through
an empty output FIFO.
