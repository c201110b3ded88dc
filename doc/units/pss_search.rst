PSS searcher
============

The PSS searcher finds the timing and the PSS root of the cells on the search
carrier. It correlates the 1.92 Msps search stream of every antenna with
time-domain replicas of the three PSS roots at three frequency hypotheses,
combines the correlation power non-coherently over antennas and half-frames,
and ranks the peaks of the final half-frame against the noise floor of that
half-frame. Up to eight candidates go to the SSS detector and to the result
registers.

The unit is built from these modules:

=================== ======================================================
module              function
=================== ======================================================
``mqr_pss_search``  instant assembly and queue, sequencer, search state
``mqr_pss_corr``    one antenna's 8 MAC lanes, lane sum and scaling
``mqr_pss_replica`` replica ROM (generated)
``mqr_pss_accum``   power, antenna sum, frequency maximum, half-frame RAM
``mqr_pss_rank``    peak filter, candidate list, noise floor and output
=================== ======================================================

Ports
-----

========================= === =========================================================
port                      dir meaning
========================= === =========================================================
``cfg_search_start``      in  one-cycle pulse, starts or restarts a search
``cfg_search_abort``      in  one-cycle pulse, stops the search with no result
``cfg_search_halfframes`` in  number of half-frames H to combine (0 acts as 1)
``cfg_search_thresh``     in  peak threshold over the noise floor, unsigned 4.4
``s_srch_*``              in  search stream (see Internal streams)
``m_cand_valid``          out one candidate per cycle
``m_cand_idx``            out rank of the candidate, 0 is the strongest
``m_cand_root``           out N_ID2 of the PSS, 0 to 2
``m_cand_time``           out time in the half-frame of the first useful PSS sample, Ts
``m_cand_fhyp``           out frequency hypothesis, 0 = -9 kHz, 1 = 0, 2 = +9 kHz
``m_cand_metric``         out combined metric of the candidate, 24 bits unsigned
``pss_done``              out one-cycle pulse after the last candidate
``pss_busy``              out a search is in progress
``pss_overrun``           out one-cycle pulse in the cycle after an instant is lost
``pss_failed``            out high with a ``pss_done`` that ends a failed search
========================= === =========================================================

``cfg_search_halfframes`` and ``cfg_search_thresh`` are sampled in the cycle
of ``cfg_search_start``.

Instants
--------

The search stream carries one beat per antenna and 1.92 Msps period, antennas
in ascending order. The unit keeps the last beat of every antenna. The beat of
antenna ``NUM_ANTENNAS - 1`` completes an *instant*, made of the kept sample
of every antenna (the beat's own sample for the last antenna) and the
``time`` field of that beat. When the instant is *issued*, the sample of every
antenna is shifted into that antenna's 128-sample delay line and the
correlations of the instant start. The MAC lanes need 144 cycles per instant,
so issued instants are always at least 145 cycles apart. The delay lines are
cleared by reset and run whether or not a search is in progress.

At the nominal rate an instant completes every 160 cycles and is issued in
the cycle in which it completes. Instants that complete closer together wait
in the input queue described below. Everything after the queue, and so every
result, depends only on the sequence of issued instants.

From the time field of an instant the unit forms:

* the time in frame ``tf``, bits 18:0 of ``time``;
* the time in the half-frame ``th = tf`` if ``tf < 153600``, else
  ``tf - 153600``;
* the timing index ``idx = th >> 4``, 0 to 9,599.

Input queue
-----------

The front end can deliver instants closer than 160 cycles apart. After the
receive path has held the ``fe`` stream, or while the input runs above the
sample rate, the front end drains its input FIFOs faster than real time and
its half-band chain passes the backlog on (see the front end, section
Half-band chain). An instant that completes while the MAC lanes are busy, or
while other instants wait, is written into a queue of 4 instants. The oldest
waiting instant is issued in the first cycle in which the MAC lanes are free,
and instants are issued in the order in which they completed. The queue
empties again at the difference of the two rates, one instant per about
1,550 cycles, so holds of the ``fe`` stream must take up less than about 10 %
of the time on average.

The depth covers every backlog that the front end can build at 15 and 20 MHz
without dropping an input sample. An input FIFO holds 32 samples, which are
320 cycles of signal, and the half-band chain turns them into at most 3
instants, one of which goes straight into the free MAC lanes. At any
bandwidth, a hold of the ``fe`` stream of up to 480 cycles loses no instant.
At 10 MHz and below the input FIFOs absorb longer holds (32 samples are 640
cycles of signal at 10 MHz and 5,120 at 1.4 MHz), so a hold of more than 480
cycles can lose instants there without any input overflow.

Lost instants and failed searches
---------------------------------

An instant that completes while 4 instants wait is lost, and the unit marks
an overrun in the next cycle. A lost instant is missing from the delay lines,
so each of the next 127 instants issued is correlated over a window that
holds the samples from both sides of the gap. These instants are *damaged*.
The first instant written after a loss carries a gap mark, and the unit
counts the damaged instants from it.

A search fails when an instant that it would accumulate is damaged. These
are the instants from the wrap that opens half-frame 0 up to, but not
including, the wrap that ends the pass. In the cycle after the damaged
instant is issued, ``pss_done`` pulses without any candidate, and the unit
then returns to idle. Values of the search still in the pipeline are discarded as
after an abort, and the candidate list is cleared. A loss whose last
damaged instant is issued before the wrap that opens half-frame 0 does not
change the result of a search, whether or not a search was running when it
happened. A loss after the last
pass has ended does not affect the ranking.

The register file counts lost instants and flags a failed search (see
External interface, section Errors).

Replicas
--------

The replica table holds 9 replicas ``h[j][n]`` of 128 taps, with
``j = 3 * root + fhyp``, root 0, 1, 2 for N_ID2 0, 1, 2 (Zadoff-Chu roots
25, 29, 34) and fhyp 0, 1, 2 for -9, 0, +9 kHz. It is generated by
``rtl/gen/mqr_pss_replica.py``, which also writes the same table as a C
header with ``--c-header``. The generation is:

1. ``d_u(n)`` of 3GPP TS 36.211, section 6.11.1.1, for n = 0 to 61.
2. ``p[m] = sum over n of d_u(n) * exp(j*2*pi*k(n)*m/128)`` for m = 0 to 127,
   with ``k(n) = n - 31`` for n ≤ 30 and ``k(n) = n - 30`` for n ≥ 31, in
   double precision, without any normalization.
3. ``h_float[j][n] = conj(p[n]) * exp(-j*2*pi*f*n/1.92e6)`` with f = -9000,
   0 or +9000 Hz.
4. ``s = 127 / P``, where P is the largest absolute value of any real or
   imaginary part over all nine replicas.
5. Each real and imaginary part is multiplied by s and rounded half away from
   zero, which gives 8-bit signed values in -127 to 127.

Correlation
-----------

For every instant, antenna and replica the correlator forms

``C[j] = sum for n = 0..127 of x[n] * h[j][n]``

where ``x[0]`` is the oldest and ``x[127]`` the newest sample of the delay
line, that is, the sample of the instant itself. Products and sums are exact
complex integer arithmetic (real part ``xi*hi - xq*hq``, imaginary part
``xi*hq + xq*hi``), and the full sum fits in 32 bits, so the order of the
additions does not matter. The correlator output is

``c = sat18(C >> 11)``

for the real and the imaginary part, where ``>>`` is an arithmetic shift (the
floor of the division) and ``sat18`` clamps to -131,071 to +131,071.

Power and combining
-------------------

For every instant, replica and antenna a:

``P[a][j] = (ci*ci + cq*cq) >> 14``, unsigned, at most 21 bits.

``S[j] = P[0][j] + P[1][j] + ...`` over all antennas, exact.

For each root r the unit keeps the frequency maximum ``V[r]`` of
``S[3r]``, ``S[3r+1]``, ``S[3r+2]``, and its index ``F[r]``. The comparison is
strictly greater in the order fhyp 0, 1, 2, so a tie keeps the lowest fhyp.

A search combines H half-frames, H = ``cfg_search_halfframes``, or 1 if it is
0. The half-frame memory holds, for every timing index and root, a 24-bit
metric ``A`` and a 2-bit fhyp. For an instant of half-frame number k (0 to
H - 1) of the search:

``A[idx][r] = V[r]`` if k = 0, else ``min(A[idx][r] + V[r], 2^24 - 1)``

and the stored fhyp becomes ``F[r]`` (so the fhyp of a candidate is the one
found in the last half-frame).

Search sequence
---------------

After ``cfg_search_start`` the unit waits for a *wrap*, an instant whose
``idx`` is smaller than the ``idx`` of the instant before it. That instant
opens half-frame 0. Every later wrap opens the next half-frame, and the wrap
that would open half-frame H ends the pass instead. That instant is not
accumulated. Instants of half-frame H - 1 form the final pass: as their
values ``A`` are written, they are also handed to the ranker in the order of
production (instant by instant, root 0, 1, 2). Wraps and every other instant
of the sequence are taken from issued instants.

``cfg_search_abort`` returns the unit to idle at once. No candidate and no
``pss_done`` are sent for the stopped search, and values still in the
pipeline are discarded. ``cfg_search_start`` during a search restarts it from
the wait for a wrap. When both are high in one cycle the abort wins.

Peak filter
-----------

Within the final pass each root is filtered on its own. A value at position t
is a peak when it is strictly greater than the previous value of the same root
and greater than or equal to the next one, so a plateau of equal values gives
one peak at its earliest position. The sequence is circular: after the end of
the pass the first two values of each root are presented again (root 0 first,
then 1, then 2), which tests the last position of the pass against the first
and the first against the last. A peak carries its metric ``A``, its root,
its fhyp and its time.

The time of a value is ``(th - 2032) mod 153600``, where th is the time in the
half-frame of the instant. 2,032 Ts are 127 samples, so the time is that of
``x[0]``, the first useful sample of the PSS symbol.

Candidate list
--------------

The candidate list holds up to 8 peaks sorted by metric, highest first. A new
peak is inserted behind every entry whose metric is greater than or equal to
its own, and the entry pushed past the eighth place is lost. The list is
cleared when a search starts.

Noise floor and threshold
-------------------------

The noise sum ``N`` is the exact sum of every value ``A`` of the final pass
(the values presented again to the peak filter are not counted). Its floor is

``floor = (N * 73) >> 21``

which is the mean over the 28,800 values within 0.25 %. An entry of the list
is sent only when

``16 * metric >= cfg_search_thresh * floor``

The list is sorted, so the entries sent are a prefix of it.

Output
------

After the pass has ended and the last peak is in the list, the entries that
pass the threshold leave one per cycle on consecutive cycles, rank 0 first,
with ``m_cand_idx`` equal to the rank. ``pss_done`` is high in the cycle after
the last candidate, or alone if no entry passes or the search failed. The
first candidate, or the lone ``pss_done`` of a search that did not fail,
comes 94 cycles after the instant that ends the pass is issued, which is 95
cycles after its last beat when it does not wait in the queue. ``pss_busy``
is high from the cycle after ``cfg_search_start`` up to and including the
``pss_done`` cycle.

Reset and gaps
--------------

Reset clears the delay lines, the input queue, the damage count, the
candidate list and every control state, and leaves the unit idle with
``pss_busy`` low. The half-frame memory is not cleared, because the first
half-frame of a search writes every word it later reads. The front end
delivers the stream without gaps. An instant that the front end did not
deliver, unlike one lost in the queue, is not detected. It would leave a
stale word at its index in the first half-frame of a search, and the peak
filter treats the values it receives as neighbours whatever their timing
index.

Model interface
---------------

The unit testbench calls these C functions of the transaction-level model for
bit-exact expected values.

.. code-block:: c

   typedef struct {
     int root;            /* N_ID2, 0 to 2 */
     unsigned int time;   /* Ts, 0 to 153,599 */
     int fhyp;            /* 0 to 2 */
     unsigned int metric; /* 24 bits */
   } mqr_pss_cand_t;

   /* correlator output c of one antenna, one instant, one replica;
      window[0] is x[0], each word holds I in bits 15:0 and Q in 31:16 */
   void mqr_pss_corr(const unsigned int window[128], int root, int fhyp,
                     int *corr_i, int *corr_q);

   /* one whole search; samples[i * num_antennas + a] and times[i] are the
      data of antenna a and the time field of instant i, instant 0 being the
      first after reset; start_instant is the first instant issued after
      the cfg_search_start cycle; returns the number of candidates sent */
   int mqr_pss_search(int num_antennas, int num_instants,
                      const unsigned int *samples, const unsigned int *times,
                      int start_instant, int halfframes, int thresh,
                      mqr_pss_cand_t cand[8]);

Numbers
-------

======================================================== =======================
item                                                     value
======================================================== =======================
MAC lanes per antenna                                    8
cycles of MAC per instant                                144
input queue                                              4 instants
damaged instants after a lost one                        127
replica width                                            8-bit I and Q
correlator sum                                           32 bits, exact
correlator output                                        18-bit I and Q
power per antenna                                        21 bits
half-frame memory                                        28,800 words of 26 bits
latency from instant to memory write 158 cycles (root 2)
======================================================== =======================
