SSS detector
============

The SSS detector turns the PSS candidates into a cell ID, a frame timing and
a CP type. For each candidate it captures the PSS symbol and the SSS symbol of
both CP lengths from the search stream of every antenna, removes the
candidate's frequency hypothesis, estimates the offset that remains from the
captured PSS, and takes a 62-bin transform of each symbol at the bins shifted
by that estimate and scaled to the power of the captured PSS. The PSS bins
give a channel estimate per antenna and subcarrier. The SSS bins, weighted by that estimate and summed over
antennas, are tested against all 168 cell-ID groups, both half-frame
positions and both CP lengths. The metric is the squared magnitude of each test sum, so it does not
depend on the common phase between the PSS and SSS symbols. Each candidate is
measured in C captures, one half-frame apart, and the metrics are added. C
follows the number of half-frames that the search combines. The best
candidate that passes the detection test gives the result.

Candidates are processed one at a time in rank order. A candidate needs C or
C + 1 half-frames, most of it waiting for its windows.

====================== ================================================
module                 function
====================== ================================================
``mqr_sss_detect``     candidate store, sequence of captures, selection
``mqr_sss_capture``    window timing, derotation, capture memory
``mqr_sss_transform``  62-bin transform, channel estimate, antenna sum
``mqr_sss_freq_est``   fine frequency estimate from the captured PSS
``mqr_sss_group_test`` hypothesis sums and metrics
``mqr_sss_twiddle``    transform twiddle ROM (generated)
``mqr_sss_rotation``   derotation ROM (generated)
``mqr_sss_pss_conj``   conjugate PSS sequences (generated)
``mqr_sss_group_rom``  m0 and m1 of each group (generated)
``mqr_pss_replica``    PSS replicas, shared with the PSS searcher
``mqr_trk_cordic``     vectoring CORDIC, shared with tracking
====================== ================================================

The generated tables and ``rtl/mqr_sss_mseq.vh`` come from
``rtl/gen/mqr_sss_tables.py``, which also writes them as a C header with
``--c-header``. Every complex table entry is the exact value times 2^14,
rounded half away from zero, in 16-bit I and Q.

Ports
-----

========================= === ===================================================
port                      dir meaning
========================= === ===================================================
``cfg_search_start``      in  clears the detector and samples ``cfg_tdd`` and H
``cfg_search_abort``      in  stops the detector with no result
``cfg_tdd``               in  duplex mode of the search carrier, 1 for TDD
``cfg_search_halfframes`` in  number of half-frames H of the search
``s_srch_*``              in  search stream (see Internal streams)
``s_cand_*``              in  candidates of the PSS searcher
``pss_done``              in  end of the candidate list
``sss_done``              out one-cycle pulse when the search result is ready
``sss_found``             out a cell was detected
``sss_cell_id``           out 3 * N_ID1 + N_ID2
``sss_frame_time``        out time in frame of the first sample of subframe 0, Ts
``sss_cp_ext``            out the cell uses the extended CP
``sss_metric``            out combined metric of the result, 24 bits unsigned
``sss_busy``              out the detector holds candidates
========================= === ===================================================

Candidates are stored at their ``s_cand_idx``, and the count of candidates is
the number of beats received since the last start or abort. ``pss_done``
starts the processing. ``sss_busy`` is high from the cycle after ``pss_done`` up to and
including the ``sss_done`` cycle. The result outputs are valid in the
``sss_done`` cycle and hold until the next ``cfg_search_start``. When the
list is empty, ``sss_done`` is high with ``sss_found`` low two cycles after
``pss_done``.

``cfg_search_abort`` returns the detector to idle at once, with no
``sss_done``. ``cfg_search_start`` does the same and clears the candidate
store.

Capture
-------

Each beat of the search stream is placed by its timing index ``idx`` (see PSS
searcher, Instants), computed per beat from its own time field. For a
candidate of time T (Ts, time in the half-frame) the capture has two regions:

========= ================================ =================
region    first index                      length in samples
========= ================================ =================
SSS (FDD) ``((T - 2560) mod 153600) >> 4`` 151
SSS (TDD) ``((T - 7680) mod 153600) >> 4`` 196
PSS       ``T >> 4``                       128
========= ================================ =================

A capture is armed by the detector. The first capture of the first
candidate is armed in the cycle after ``pss_done``, so a beat presented in
that cycle or later can open it. Every later capture is armed
``23937 * NUM_ANTENNAS + 5475`` cycles after the beat that ended the capture
before it, one cycle more when it is the first capture of the next
candidate. A window that opened before its capture was armed is taken one
half-frame later.

An armed capture begins with the first beat of antenna
0 whose index equals the first index of the SSS region, and every beat with
an offset ``o = (idx - first) mod 9600`` below the region length is then
written at that offset, for every antenna. The capture ends with the beat of
the last antenna at offset 127 of the PSS region. The capture time ``Tc`` is
the time in frame (bits 18:0 of the time field) of antenna 0's beat at offset
0 of the PSS region.

Inside the SSS region the useful part of the SSS starts at these offsets:

==== ========= ===========
mode normal CP extended CP
==== ========= ===========
FDD  23        0
TDD  68        0
==== ========= ===========

These follow from the PSS-to-SSS distances of 2,192 and 2,560 Ts (FDD) and
6,592 and 7,680 Ts (TDD, SSS three symbols before the PSS), 3GPP TS 36.211,
section 6.11.

Derotation
----------

Each captured sample x at offset o of its region is derotated before it is
stored:

``x' = sat16((x * R + 2^13) >> 14)`` for the real and the imaginary part,

where the product is complex, ``>>`` is arithmetic and ``sat16`` clamps to
-32,768 to 32,767. R is ``(16384, 0)`` for fhyp 1, ``R[o]`` of the rotation
table for fhyp 2 (+9 kHz) and ``conj(R[o])`` for fhyp 0 (-9 kHz), with
``R[o] = exp(-j*2*pi*9000*o/1.92e6)``. The phase restarts at offset 0 of each
region, which only changes the common phase of a symbol.

Fine frequency estimate
-----------------------

The hypothesis leaves up to 4.5 kHz of offset, 0.3 of the subcarrier
spacing, which spreads every subcarrier into its neighbours and lowers the
metric. The detector therefore measures the phase advance of the captured PSS
between its two halves of 64 samples and moves the transform bins by the
offset found.

For each antenna a, the derotated PSS window ``x'[m]`` (m = 0 to 127) is
multiplied by the replica ``P[m]`` of the candidate's root at the 0 Hz
hypothesis, which is the PSS searcher's replica table (8-bit I and Q, see PSS
searcher), and summed exactly over each half:

``A_a = sum for m = 0..63 of x'[m] * P[m]`` and
``B_a = sum for m = 64..127 of x'[m] * P[m]``

Both fit in 31 bits per part. All 2 * NUM_ANTENNAS sums are then shifted
right (``>>>``) by one common ``s``, the smallest that brings every part of
every sum into -2^17 to 2^17 - 1. The phase advance summed over antennas is

``V = sum over a of B_a * conj(A_a)``

exact in 40 bits, and V is shifted right by the smallest ``s`` that brings
both parts into -2^23 to 2^23 - 1. The CORDIC of Tracking, Angles, takes the
shifted V as ``(X, Y)`` and returns the angle ``z`` in units of 2^-16 turn.
The estimate in eighths of a subcarrier is

``e = min(max((z + 2048) >> 12, -4), 4)``

with ``z`` sign-extended and ``>>`` arithmetic. A phase advance of one
half-turn over 64 samples is one subcarrier (15 kHz), so one step of e is
1,875 Hz and the range is -7.5 to +7.5 kHz. The estimate is taken afresh in
every capture.

The estimate reads the capture memory ahead of the transform and adds
``129 * NUM_ANTENNAS + 53`` cycles to it.

Level
-----

The transform is scaled to the level of each capture, so that the metrics of
a cell do not depend on the input level. While the fine frequency estimate
reads the derotated PSS windows, their power is summed exactly over every
antenna:

``E = sum over a, for m = 0..127, of x'_i[m]^2 + x'_q[m]^2``

which fits in 41 bits unsigned. With L the index of the highest set bit of E
(L = 0 when E is 0), the bin shift of the capture is

``t = max(L >> 1, 1)``

so that t ranges from 1 to 20. One step of t halves the bins, and the bins
of a capture follow the square root of E to within a factor of two. E is
summed rather than averaged over antennas, which gives both builds the same
metric for the same level per antenna, because the weighted bins are summed
over antennas. At high SNR a cell whose power lies in the PSS subcarriers
gives one capture a metric of about 2^16 to 2^20 on either build.

Transform
---------

The transform visits the 62 sequence positions n' = 0 to 61 in order, with
subcarrier ``k = n' - 31`` for n' ≤ 30 and ``k = n' - 30`` for n' ≥ 31
(3GPP TS 36.211, section 6.11.2.2), and bin ``b = k mod 128``. For each n',
antenna by antenna in ascending order, it transforms the PSS window, then
the normal-CP SSS window, then the extended-CP SSS window. Each is

``Y = sum for m = 0..127 of x'[m] * W[((8 * b + e) * m) mod 1024]``

with ``x'[m]`` the window's m-th sample, e the capture's estimate and W the
twiddle table ``W[k] = exp(-j*2*pi*k/1024)``, in exact complex arithmetic.
The same e is used for the PSS and both SSS windows, so the rotation between
the two symbols that the offset leaves is common to all subcarriers and does
not change the metric. The bin is ``sat18((Y + 2^(t - 1)) >> t)`` per part,
with t the bin shift of the capture (see Level), where ``sat18`` clamps to
-131,071 to +131,071.

The channel estimate of antenna a at n' uses the conjugate PSS table D of the
candidate's root:

``H = sat18((Y_pss * D[root][n'] + 2^13) >> 14)``

The weighted SSS bin of CP type c (0 normal, 1 extended) is

``G_a = (conj(H) * Y_sss + 2^13) >> 14``

which needs 23 bits and is not clamped, and ``G[c][n']`` is the exact sum of
``G_a`` over antennas in ascending order (25 bits).

Hypothesis test
---------------

For every group g = 0 to 167, half-frame position h (0 for subframe 0, 1 for
subframe 5) and CP type c:

``Z = sum for n' = 0..61 of s(n') * G[c][n']``

exact, where ``s(n') = 1 - 2 * d_bit`` is the SSS ``d(n')`` of 3GPP TS 36.211,
section 6.11.2.1, for N_ID1 = g and the candidate's N_ID2 (``d(2n)`` and
``d(2n+1)`` with the subframe 0 or subframe 5 form). The metric of one
capture is

``Zs = sat24(Z >> 6)`` per part (clamp to -8,388,607 to +8,388,607), then
``q = min((Zs_i^2 + Zs_q^2) >> 14, 2^24 - 1)``.

Combining and selection
-----------------------

A candidate is measured in ``C = min(max(H, 2), 8)`` captures, where H is
the value of ``cfg_search_halfframes`` sampled at the last
``cfg_search_start``. Hypotheses are indexed ``(g, h, c)`` relative to the
first capture. Every later capture adds its metric of ``(g, h XOR f, c)`` to
hypothesis ``(g, h, c)``, where f is 1 when its capture time lies in the other
half of the frame from the first (``Tc >= 153600`` differs), else 0. Each sum
clamps at 2^24 - 1. Every metric is zero or positive, so this equals clamping
the total.

For each candidate the detector keeps the combined metric ``M`` of every
hypothesis, its best ``Mb`` (the first maximum in the order g, then h, then c,
all ascending) and the exact sum ``Ms`` of all 672 values. The candidate
passes when ``Mb > 0`` and ``128 * Mb >= Ms``, that is, when its best
hypothesis is at least 5.25 times the mean. The result is the passing
candidate with the highest ``Mb``, the earlier rank on a tie. When no
candidate passes, ``sss_found`` is low and the other outputs are zero.

Results
-------

========== =====================================
output     value
========== =====================================
cell ID    ``3 * g + root``
CP type    c of the best hypothesis
metric     ``Mb``
frame time ``(Tc0 - D - 153600 * h) mod 307200``
========== =====================================

Tc0 is the capture time of the candidate's first capture, and D is the
distance from the start of subframe 0 to the first useful sample of the PSS,
which lies in subframe 0 (FDD) or subframe 1 (TDD):

==== ========= ===========
mode normal CP extended CP
==== ========= ===========
FDD  13,312    13,312
TDD  35,264    36,352
==== ========= ===========


Reset
-----

Reset leaves the detector idle with ``sss_busy`` low, the candidate count
zero and the result outputs zero. The capture, transform and metric memories
are not cleared, because every word is written before it is read for a
candidate.

Model interface
---------------

.. code-block:: c

   typedef struct {
     int found;
     int cell_id;
     unsigned int frame_time;
     int cp_ext;
     unsigned int metric;
   } mqr_sss_result_t;

   /* samples[i * num_antennas + a] and times[i] as for mqr_pss_search,
      one instant every 160 cycles; start_instant is the first instant
      completed after pss_done */
   /* halfframes is H as sampled at the search start */
   void mqr_sss_detect(int num_antennas, int tdd, int halfframes, int num_instants,
                       const unsigned int *samples, const unsigned int *times,
                       int start_instant, int num_cands,
                       const mqr_pss_cand_t *cands, mqr_sss_result_t *result);

Testbench
---------

The unit testbench ``dv/sss/tb_sss.sv`` (``sss_unit`` in ``make test``)
drives ``mqr_sss_detect`` with four antennas. Its search stream is the
transmitter of the top-level testbench at 1.4 MHz, whose 128-point symbols
at 1.92 Msps are the search stream itself, with one instant every 160
cycles and the antennas in consecutive cycles. The testbench writes the
candidate list itself, from the PSS time that follows from the
transmitter's first subframe, so that a candidate can carry a wrong root or
a wrong hypothesis. Each search is judged against the transmitter (cell ID,
CP type, frame time within 16 Ts) and compared with the model through the
SSS monitor of the top-level testbench, and the bound checkers run with it.

========================== ========================================================
scenario                   content
========================== ========================================================
fdd_ranked                 FDD, normal CP, the PSS 1,205 Ts into its half-frame so
                           that the SSS window starts in the half-frame before, 2
                           kHz; a wrong root, the true candidate, and the true
                           candidate at the -9 kHz hypothesis, whose estimate
                           clamps at +4
tdd_extended_second_half   TDD, extended CP, +8.5 kHz, H = 1, the first capture in
                           the half-frame of subframe 5; the 0 Hz hypothesis, whose
                           estimate clamps at +4, and the +9 kHz one
tdd_normal_first_half      TDD, normal CP, -8.5 kHz over a fading channel, the
                           first capture in the half-frame of subframe 0; the 0 Hz
                           hypothesis, whose estimate clamps at -4, and the -9 kHz
                           one
full_scale_long            FDD, extended CP, the cell at full scale at 30 dB SNR,
                           H = 12 (eight captures); the metrics and their sums clamp
low_level                  FDD, normal CP, a noiseless cell 46 dB below full scale,
                           H = 1
lower_level                the same 58 dB below full scale
interferer                 FDD, normal CP, a tone of 46,000 clipped to 16 bits on
                           subcarrier 5 after the +9 kHz hypothesis: the derotated
                           samples, the bins and the channel estimates clamp; a
                           cell may be missed, but no other cell may be reported
abort_in_transform         an abort 2,000 Ts after the first capture ended
restart_while_armed        a start while the second capture waits for its window
empty_list                 a list without candidates
========================== ========================================================

The clamp of ``Zs`` is never reached. Because ``2^(2t)`` exceeds E / 4, the
PSS bins of all antennas together hold less than 2^37 of energy, and every
SSS bin part is below 2^17, so ``|Z|`` stays below about 2^26 on four
antennas, against 2^29 for the clamp. Its two arms are excluded from
coverage, with this reason.

Numbers
-------

================================== ================================
item                               value
================================== ================================
capture memory                     512 words of 32 bits per antenna
twiddle table                      1,024 words of 32 bits
transform cycles per capture       ``23937 * NUM_ANTENNAS + 64``
hypothesis test cycles per capture 5,396
hypothesis metric memory           672 words of 24 bits
================================== ================================
