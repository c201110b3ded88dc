Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
each working concrete cases through it. A second set of cases was found later
by reading the plan against the requirements. Each row gives the failing case
as it stood in the plan, its severity, the fix now in the design, and the test
or run that covers it. A covering test marked *open* does not exist yet or does
not pass yet, and is in the README's list of known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covering test or run
   * - A descriptor pushed a few cycles late makes its subframe skip, and every
       later head then mismatches and is dropped, so the carrier never recovers.
       A TDD cell with downlink-only descriptors loses them at its first uplink
       subframe.
     - high
     - At each subframe start the queue head is compared with the frame timer.
       A match is popped, a head one to five subframes behind is dropped and
       counted and the next entry tested (at most four), and a head ahead stays
       queued while the subframe is skipped.
     - control unit testbench: late push then on-time pushes, TDD with
       downlink-only descriptors; top level: ``late_descriptor``
   * - Descriptors with an empty allocation take contexts that no LLR group ever
       frees, so the carrier stops after four. A context freed at its last LLR
       group can be reused while a later symbol of its subframe is still in the
       FFT.
     - high
     - An end-of-subframe token follows the last downlink symbol through every
       unit and the output arbiter, also for subframes with no REs. The context
       is freed when the token leaves the arbiter. Contexts are handed out round
       robin.
     - control unit testbench: empty allocations and round robin; top level:
       ``unscheduled``
   * - After reset the search never sees a sample, because the carrier's lanes
       are disabled, and loading a running frame timer races the interrupt and
       register latency.
     - high
     - Input enable (lanes accept, sample counter runs) is separate from receive
       enable. The search reports frame timing as a counter value, and the
       frame timer is the counter minus an offset register.
     - top level: ``search_lock`` (the first subframe after the search runs on
       the initial frequency word, so its LLR signs are not checked)
   * - Disabling a carrier with a symbol half way through the shared FFT and a
       group half way out of the arbiter corrupts the other carrier, hangs the
       arbiter or drops ``tvalid`` without a handshake.
     - high
     - Disable is a drain. Intake and scheduling stop, a started FFT symbol
       finishes, units discard the carrier's work by the epoch bit, the arbiter
       completes the group in progress, and the idle bit is set before the
       carrier can be enabled again.
     - output arbiter assertions (group holds its lane, AXI hold rule); top
       level: ``drain`` and ``large_drain``, which do not yet force the drain
       onto an FFT symbol or a group in progress
   * - Aligned carriers with four layers and round-robin output arbitration end
       about 150 cycles before the latency limit, before any unit latency.
     - high
     - The arbiter grants the group whose symbol is older, ties to the lane with
       more groups left. Each unit's latency is budgeted in its specification.
     - latency measured in every top-level test; the four-layer
       sustained-throughput run is *open* (later release)
   * - Time interpolation with one CRS port at eight cycles per RE ends 128
       cycles before the limit.
     - high
     - Lanes take one RE every four cycles for up to two layers and every eight
       for three or four.
     - latency with one, two and four ports in the top-level tests, with time
       interpolation; the interpolator's rate with four ports and two taps at
       its own ports: ``interp_unit``
   * - The search target needs about 1.8 × 10^9 simulated cycles, far beyond
       the ten-minute test target.
     - high
     - Every test has a cycle budget. The test target runs a few search trials
       on fixed seeds, and the full measurement has its own make target.
     - ``make search``; three trials in ``make test``
   * - The SSS of a TDD cell lies three symbols before the PSS, outside the FDD
       capture window.
     - medium
     - A duplex-mode setting selects the SSS capture window and the
       PSS-to-frame offset.
     - top-level TDD search (*open*, later release)
   * - The search target is set for four antennas, but the two-antenna build
       cannot measure it.
     - medium
     - The large build's front end and search units run from the first release
       and measure the target.
     - ``make search`` on the large build
   * - PDSCH sent below the CRS power (P_A = −3 dB) is equalized against the
       CRS channel, so higher-order QAM levels get the LLRs of the wrong level.
     - high
     - The descriptor carries P_A and P_B, and the interpolator scales the
       channel estimate by the symbol's PDSCH-to-CRS amplitude ratio.
     - top level: ``power_offset``
   * - The phase ramp of the FFT window backoff stays in the bins, and linear
       interpolation between CRS six subcarriers apart cannot follow it.
     - high
     - The tag carries the window advance (backoff plus slip), and the RE
       buffer removes its whole ramp before CRS extraction.
     - top level: ``flat_points`` and ``flat_backoff``
   * - A bandwidth change makes the frame timer, which counts samples, jump to
       another subframe number.
     - high
     - The sample counter counts in units of 1/30.72 MHz, adding 1 to 16 per
       sample by the rate, so the subframe numbering is independent of the
       bandwidth.
     - top level: bandwidth change at a subframe boundary (*open*, later
       release)
   * - With extended CP and backpressure a new CRS estimate overwrites one that
       a waiting data symbol still needs.
     - high
     - Four estimate slots per port, and a CRS symbol enters the FFT only when
       an estimate slot is free.
     - top level: ``gating_ext_4port``
   * - A search-stream burst after backpressure or an input overflow reaches
       the PSS correlators faster than one instant per 145 cycles.
     - medium
     - A queue of four instants paces the correlators. An instant beyond it is
       lost and counted, the next 127 are marked damaged, and a search that
       would combine one fails with ``FAILED`` and the ``SEARCH_LOST``
       interrupt.
     - top level: ``overflow``; PSS searcher assertions on the queue
   * - After an input overflow the samples behind the FIFO close up over the
       gap, so every later window opens late and the lanes drift apart.
     - high
     - Each lane counts its dropped samples and inserts as many zero samples
       behind its FIFO, so lane timing never shifts.
     - top level: ``overflow``
   * - The timing loop is fed errors measured after the RE buffer removed the
       slip ramp, so it sees an error that a slip already corrected and hunts.
     - medium
     - The tracking unit corrects each measured timing error by the slip offset
       that the symbol carries, and by the fraction of a sample that the loop
       holds and the window has not taken, before the loop filter.
     - top level: ``timing_slip`` and ``large_slip`` (slips within one of the
       drift over a flat channel), ``slip_multipath``
   * - The FFT normalizes each symbol from its peak with a fixed scaling of one
       half per stage, so a full-allocation OFDM symbol leaves about eight bits
       below the bin word's full scale and a noiseless flat channel lands 25 LSB
       from the transmitted points.
     - high
     - The shift is chosen from the symbol's power and only every second stage
       halves, in 24-bit words. A value that would overflow saturates and the
       symbol is counted in ``FFT_SAT``. The equalized-point word has an LSB of
       2^-9 of unit power, and the oscillator phase has 16 bits.
     - ``fft_unit`` (SQNR of random and OFDM symbols at every size, saturation
       of tones), top level: ``flat_points``, ``flat_backoff``
   * - A power window of half a step in size keeps OFDM bins within 12 dB of
       full scale, but it puts full-scale white noise at odd sizes only 4.9
       standard deviations below full scale, and 2048-point random symbols
       clip to 50 dB SQNR or less.
     - high
     - The window is set from a table per size so that noise-like input keeps
       its bin components 5.6 standard deviations below full scale. OFDM bins
       then sit 8.5 to 16.5 dB below full scale.
     - ``fft_unit`` (60 dB for full-scale random input at every size)
   * - The arbiter takes a lane for a new group while the output has no room
       for its first beat. A drain that lands before that beat moves still
       lets the group out, and a first beat that waits in the skid register
       when a drain lands is sent with the rest of its group, although the
       group has not started on ``m_axis_llr``.
     - medium
     - A group starts only when its first beat moves, and only into an empty
       or emptying output register, so it is offered in the next cycle. A
       drain before that drops the whole group.
     - ``make formal`` (``llr_arbiter``), top level: ``drain``,
       ``large_drain``, ``drain_llr_hold``
   * - After a stall, group heads reach the tracking unit back to back, and the
       window walker compares the second head with a position it has not yet
       moved, so a window opens about 143 Ts early.
     - high
     - The walker holds its input in the two states in which it moves the
       window positions, one cycle more per subframe.
     - top level: ``burst_boundary``, ``drain_sweep``
   * - Over a channel of several paths the timing loop moves the window by the
       power-weighted mean delay after reception starts, so the window can
       leave the cyclic prefix margin that the backoff set.
     - medium
     - The loop measures its error against the first timing error of the
       reception, so the window follows only the drift.
     - top level: ``slip_multipath``, the drift tests
   * - At 20 ppm of sample-clock drift the data symbols three symbols after
       their CRS symbol see 0.13 samples more delay than their estimate, and
       16QAM REs near the band edges take sign errors at about 5·10^-4.
     - medium
     - Linear time interpolation between CRS symbols, with extrapolation
       after the last (Interpolator, section Taps). With it the drift
       tests that were open make no 16QAM sign error.
     - top level: the drift tests
   * - A symbol with few used subcarriers, such as the data symbols of a
       six-RB allocation with nothing else sent in them, has a low power, so
       the shift chosen from its power lifts its bins about 12 dB above those
       of a full allocation, and they saturate.
     - high
     - The shift also takes an occupancy term from the symbol's context: the
       subcarriers known to carry energy (allocated RBs, CRS, PSS, SSS and
       PBCH, the whole control region) are compared with the same count for a
       full allocation, and the base-2 logarithm of the ratio, rounded up,
       is added to the power's bit length before the shift is formed. A full
       allocation keeps its shift. The control unit counts the allocated RBs
       once per context.
     - ``fft_unit`` (random sparse contexts, bit for bit against the model),
       top level: ``unscheduled``, ``flat_points``, ``flat_backoff``
   * - Two layers of one RE leave the demapper on consecutive cycles. The LLR
       weight reached the products one stage before the Gray-level deltas it
       scales, so each layer took the SINR and modulation constant of the
       layer after it. Single-layer REs come four cycles apart and hid it.
     - high
     - The weight pipeline has the depth of the dimension pipeline.
     - top level: ``mmse_cl2``, ``mmse_flat_points``, ``drain_llr_hold`` and
       every two-codeword test
   * - Closed loop on two ports with two layers took ``PMI`` as the codebook
       index, so PMI 0 meant the identity over √2, which 3GPP TS 36.213
       reserves for open loop, and a network's PMI 1 was decoded with the
       wrong matrix.
     - high
     - ``PMI`` n with two layers selects codebook index n + 1, as section
       7.2.4 of 3GPP TS 36.213 gives it. The table, the model and the
       transmitter follow it.
     - top level: ``mmse_cl2``, ``mmse_flat_points``, ``mmse_port_change``

Review of the second-release work
---------------------------------

The folded solver, time interpolation, the throughput and accuracy
measurements and the memory organization for layout were reviewed against
the specification as built, in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covering test or run
   * - Two aligned carriers, four layers, 256QAM and a 10 % ready drop.
       Carrier 0's end-of-subframe token reaches the FFT ahead of carrier 1's
       four symbol-13 antennas, and as an item of size 1 after a 2,048-point
       symbol the size rule holds the pipeline about 2,047 idle cycles, so
       carrier 1's last bin leaves near T + 20,400 instead of T + 18,350.
     - high
     - A token takes the size of the item started before it and passes the
       delay lines like one more sample of that item. It costs the input two
       cycles and delays no later item.
     - top level: ``large_mmse_latency`` (worst latency 30,143 cycles before
       the fix, 28,097 after), ``fft_unit`` (token order)
   * - Time interpolation, one port, CFI 1. Data symbols 1 to 3 wait for CRS
       symbol 4 and refer to its estimate slot. A guard that counts such a
       reference keeps symbol 4 from being taken, so it is never estimated,
       the sample buffers fill and every lane of both carriers overflows in
       about 320 cycles. The same happens at symbol 8 with four ports.
     - high
     - A reference blocks an estimate slot only when it names the slot's older
       occupant, compared by context and symbol. A data symbol's reference to
       a later CRS symbol of its own subframe never blocks it. Each slot has an
       estimate-done flag.
     - ``rb_gate_unit`` (symbols 4 and 8 written into the last free slot, a
       subframe boundary, a drain, extended CP); top level: ``gating_1port``,
       ``gating_4port``; the proof ``re_ports`` (bounded, see the known
       issues)
   * - A folded solver whose latency rises past about 105 cycles for two
       layers (225 for four) lets the equalizer's 32-beat output FIFO credit
       hold the lane to about 4.9 cycles per RE, and the four-layer lane to
       9.1, which breaks the latency limit. A two-layer RE four cycles after a
       four-layer one overtakes it when the latency depends on the layer
       count.
     - medium-high
     - The solver has one fixed latency per build for every layer count,
       under a stated ceiling, and the output FIFO and its credit cover every
       RE in flight.
     - ``eq_rate_unit`` and ``eq_rate_unit_small`` (the rate at the
       equalizer's ports over a layer count that changes RE by RE),
       ``eq_solve_unit`` and ``eq_solve_unit_small`` (narrow after wide and
       the reverse at the closest spacing, flushes in mid-RE)
   * - Accuracy at 25 dB SNR leaves the datapath 7 % of the floating-point
       model's error power. At the top of the FFT window the CRS estimates
       saturate on REs about 5.5 dB above the symbol rms, which fading reaches
       on a few percent of CRS REs, and interpolation spreads each over about
       11 subcarriers and several symbols, so the figure moves with input
       level, P_A and seed.
     - medium-high
     - The accuracy run states its level, P_A, P_B and seeds, runs at the top
       and at the bottom of the FFT window, reports saturated estimates and
       ``FFT_SAT``, and gives four-port figures for interpolated and
       extrapolated symbols apart. A miss at the top level is mended in the
       datapath.
     - ``make accuracy`` at both levels
   * - The CRS estimate store on one single-port macro with alternating read
       and write cycles gives the interpolator a read latency of 3 or 4 cycles
       by phase, and with time interpolation it reads two CRS symbols per
       port (8 reads per 6 REs in clusters), so a lane at 4 cycles per RE
       falls to about 4.3.
     - medium
     - The store is banked by port group and estimate slot. A bank is written
       only between its CRS symbol's take and its estimate-done pulse and read
       only after it, so the read keeps one per cycle at a fixed latency, and
       a port's two time neighbours sit in different banks.
     - ``interp_unit`` (one RE per 2.66 cycles with four ports and two
       taps); ``make pnr`` of the CRS estimator
   * - One port, normal CP, and an LLR sink that stalls for about 0.57 ms
       while the last REs of symbol 13 wait in the RE buffer's output queue
       and ahead of the interpolator's estimate reads. The estimate guard dropped a symbol's
       references at its last read, so the carrier's next eight symbols enter
       the buffer, and symbol 7 of the next subframe, which refills the
       estimate slot that symbols 12 and 13 extrapolate from, is estimated
       into the store before the waiting beats read it. They are equalized
       with the wrong channel.
     - high
     - The interpolator pulses ``est_release`` once it has issued the last
       estimate read of a symbol's last RE. The guard keeps the references of
       each read symbol with data REs in a queue of 12, sized from the places
       a read but unreleased symbol can occupy, and subtracts them at the
       release. A symbol with no data REs still drops its references at its
       read.
     - ``rb_gate_unit`` (``release_hold``, and every CRS take checked against
       the releases in every scenario); the bound checker
       ``mqr_re_buffer_estimate_checker`` in every test; top level:
       ``stall_reuse`` and ``stall_reuse_4port``, whose stalls reach the
       case and which failed on the guard before the fix, and
       ``gating_1port``, ``gating_4port``

Review of the RTL
-----------------

The RTL was reviewed against its unit specifications, and each suspected
fault was reproduced in simulation before it was fixed. The last row was
found by the equalizer's own testbench.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covering test or run
   * - One port, an LLR sink that stalls long enough for the FFT to hold the
       next subframe's symbols up to 7, and then again while the last REs of
       symbol 13 wait ahead of the interpolator. A take closes one cycle
       after its first bin, so the FFT commits a lane's next symbol while the
       present one is still being written. The estimate guard judged only a
       lane whose write position equalled the newest ring entry, and a lane
       writing that entry was not judged. Symbol 7 of the next subframe took
       estimate slot 2 while symbol 13 still read its older occupant, the
       slot's count wrapped, the next subframes' symbol 7 stayed blocked and
       the carrier stopped with its input overflowing.
     - high
     - A lane leads while it writes the newest ring entry as well as when its
       write position equals it. A register per lane is set at the lane's
       first bin and cleared at its last, and is added to the write position
       in the comparison.
     - ``rb_gate_unit`` (``release_hold_early``, ``two_port_queue_early``,
       ``four_port_early``, with the FFT taking the next slot from bin 16 of
       the present symbol); top level: ``stall_backlog``, which failed before
       the fix with 10,256 LLR groups missing; the estimate checker's
       assertion at the take of a slot, in every test, and the estimate
       store's fill checker, in every top-level test
   * - One carrier, two antennas, context 0 at 1.4 MHz with one port. CRS
       symbol 0 of subframe 3 is received under cell ID 10, the carrier is
       drained, the cell ID is set to 11 and the carrier is enabled again,
       and symbol 0 of subframe 3 arrives once more. The key of the kept
       Gold sequence held carrier, subframe, symbol and CP type but not the
       cell ID, and the sequence was never invalidated, so no new sequence
       was generated. In ``crs_unit`` (seed 2) 33 of the 112 values compared
       for the two symbols were wrong: estimates of the second symbol from
       m = 0 on (antenna 0 expected (−59,454, 10,134), got (59,454,
       −10,134)), its noise word and its time statistic. A
       new cell ID loaded while the carrier stays enabled, as after a stop
       by ``RX_EN``, fails the same way.
     - high
     - The cell ID of the head RE's carrier joins the key, so any change of
       it starts a new sequence. The unit's bound checker records the
       inputs of each generated sequence and asserts that every estimated
       RE uses the sequence of its tag and of its carrier's present cell
       ID.
     - ``crs_unit`` and ``crs_unit_large`` (``cell ID change across a
       drain``, ``cell ID change with the carrier enabled``), which failed
       before the fix with 33 and 30 wrong values in the small build's
       parameters; the checker's assertion ``sequence_of_head`` in every
       test that binds the checkers
   * - A CRS RE with both parts at −131,072 and c(2m') = 1. The ramp
       removal and the FFT both clip to −2^17, so this input can occur. The
       least-squares sums were 19 bits wide, so x·a + y·b = 2^18 wrapped to
       −2^18 and saturated to the wrong end: with c = 1, 1 the estimate was
       (−131,072, 0) instead of (131,071, 0), and with c = 1, 0 it was (0,
       −131,072) instead of (0, 131,071). The comment on the saturation
       claimed that a bin never reaches it.
     - medium
     - The sums are one bit wider than the CRS RE before the saturation
       (22 bits for today's 20-bit CRS RE), and the comment gives the case
       that reaches it. The three pipeline stages are unchanged.
     - ``crs_unit`` and ``crs_unit_large`` (``least squares at full
       scale``, every RE at a corner of the CRS RE word and antenna 0 at
       its most negative value in both parts), which failed before the fix
       with 207 wrong values in the small build's parameters
   * - With ``rst_n`` low and ``cfg_input_en`` high, the equalizer's
       ``s_ch_ready`` was high in every cycle of reset (``eq_rate_unit``,
       four cycles), because the ready was not gated by the reset. A ``ch``
       beat offered then (for example context 3, one port, epoch 0) is
       acknowledged and lost, because the sequencers are held in reset. The
       FFT's ``s_td_ready`` and the interpolator's ``s_re_ready`` come from
       the empty input skid register and were high from the second cycle of
       reset. This breaks the interface rule that no port accepts a transfer
       while ``rst_n`` is low. At the top level the senders' valid outputs
       are registers cleared by the same reset, so the fault shows only at
       the units' own ports.
     - low
     - Each of the three ready outputs is gated with ``rst_n`` at the unit's
       port. The shared skid buffer is left as it was, because its ready
       also drives its own next state and the output arbiter's internal
       handshake, and the arbiter's ``s_dm_ready`` was already gated.
     - The reset assertion of the equalizer, FFT and interpolator checkers,
       which failed ``eq_rate_unit``, ``eq_rate_unit_small``, ``fft_unit``,
       ``fft_unit_small`` and ``interp_unit`` before the fix, and is bound in
       every top-level test. The demapper and front-end checkers carry the
       same assertion for ports that were already gated.
   * - The equalizer's own testbench, driving every mode at its ports: an
       SFBC first beat followed by an MMSE beat with no token between. The
       specification said that the waiting first beat leaves alone as
       ``x0``. The MMSE beat waits for the other class to drain, the first
       beat waits for its second, and ``s_ch_ready`` stays low for good.
       Four more cases gave other results than the specification, all with
       modes mixed within a subframe or with a lone SFBC beat: the open-loop
       RE index across modes, the SFBC-FSTD pair count after a lone beat, an
       MRC latency after a lone beat, and SFBC next to SFBC-FSTD. The RE
       buffer and the interpolator never give such input.
     - low
     - The specification states the input rules on which the pair stage and
       the class rule rely (one mode between two tokens, SFBC beats in whole
       pairs within a symbol, one noise word a pair), and leaves input
       outside them unspecified. The equalizer's checker asserts the rules
       at its input. The design is unchanged.
     - ``eq_unit`` and ``eq_unit_small``, inside the rules, against the
       model; the checker's ``ch_one_mode``, ``ch_pair_before_token``,
       ``ch_pair_one_symbol`` and ``ch_pair_noise`` in every test, which
       fire on the bench's former stimulus

Faults found at the block's ports
---------------------------------

Both builds were driven at their ports with cases that the earlier tests
did not reach. Each fault below was reproduced by a test that fails on the
RTL before its fix.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covering test or run
   * - A cell sends every port's PDSCH at ρ_A times that port's CRS EPRE.
       Transmit diversity took P_A per port, but spatial multiplexing kept
       the scale factors of the 3GPP TS 36.211 precoder, so its ports shared
       ρ_A. Closed-loop points of one 256QAM layer on two ports came out √2
       too large (2x on four), with the inner-bit signs wrong at any SNR.
     - high
     - P_A and P_B are per port in every scheme. The equalizer's precoder
       is √N times the 36.211 matrix for N ports, for closed and open loop
       and one to four layers.
     - ``power_schemes``, ``power_layers``, ``large_power_schemes``,
       ``large_power_layers``,
       ``eq_gram_unit``, ``eq_unit``
   * - MMSE on a zero channel (``GAIN`` 0). With a noise word of 0 the
       solver took the zero-forcing case, every layer left with SINR 65535,
       every LLR was ±127 and ``MEAS_SINR`` read 65535 per RE.
     - high
     - A layer whose Gram diagonal is 0 before the noise is added is void and
       leaves with symbol and SINR 0. Its solver words are replaced so that
       the other layers solve as if it were absent, because its floored pivot
       otherwise cost a kept layer 48 to 60 LSB.
     - ``zero_channel``, ``large_zero_channel`` (by name), ``eq_unit``,
       ``eq_gram_unit``, the checker's ``void_rule`` and ``void_zero``
   * - The loops took the CRS statistics of the acquisition subframe, whose
       samples carry the whole uncorrected offset. At +1,688 Hz the next
       subframe had 981 of 54,624 LLR signs wrong, at -4,475 Hz
       ``TRK_FREQ`` settled 316 Hz past the offset, and at 7.0 to 7.45 kHz
       the window slipped up to six samples with no drift.
     - high
     - Statistics up to and including the close that applies the CFO
       correction are dropped, so the loops and ``ref`` start at CRS symbol
       0 of the next subframe. Statistics of a symbol whose subframe has
       taken fill samples up to it are dropped too.
     - ``trk_acq_freq``, ``trk_acq_freq_neg``, ``trk_acq_slip_pos``,
       ``trk_acq_slip_neg``
   * - An LLR sink held low for 50,000 cycles at a time overflowed the input
       FIFOs in runs far longer than the 10-bit drop count. The sample
       counter fell behind the air, the lanes shifted against each other,
       every later subframe had about half its signs wrong, and the last
       subframes never finished.
     - high
     - Every lane numbers its input handshakes and its issued samples in 29
       bits and issues a fill sample for every dropped one, also after the
       input stops, so the time base and the lanes stay aligned.
     - ``stall_overrun``
   * - The search chain was flushed in the cycle the search carrier's input
       enable fell or its number changed, so an output time could lose its
       later antennas (``a_srch_order``, drain 175 to 177 cycles after the
       enable) and a switch inside a group left the antennas one input apart
       (``a_srch_head``). A drain followed at once by a new enable then
       withdrew the request, and the chain kept its state.
     - medium
     - A flush request is held until the chain is between groups with its
       stages empty, at most 20 cycles, so output times stay whole and every
       antenna starts on the same input sample.
     - ``srch_drain_sweep``, ``large_srch_drain_sweep``,
       ``large_srch_switch``, ``search_drain``
   * - The FFT left full-allocation bins 8.5 to 16.5 dB below the 18-bit
       full scale. Four-port SFBC-FSTD of 256QAM on one RB at P_B 0, and one
       port at P_A -6 dB and P_B 3 over a channel peak, clipped in the ramp
       removal and the CRS estimate (up to 6 sign errors on a noiseless flat
       channel, 1,952 over five equal paths).
     - high
     - The FFT leaves 20-bit bins with two fraction bits, whose
       full-allocation rms lies 20.5 to 28.6 dB below full scale.
     - ``headroom_sfbc4``, ``large_headroom_sfbc4``, ``headroom_multipath``,
       ``sparse_control``, ``fft_unit``
   * - Four-port spatial multiplexing of 256QAM on a noiseless flat channel,
       with the input falling from 3,400 to 1,700 rms per component. The
       ramp removal rounded the 20-bit bins to an integer 18-bit RE, two bits
       coarser than the bins, and points landed up to 1.12 LSB from the
       transmitted points (1.508 over the spatial set of ``make budget``).
     - medium
     - The ramp removal keeps the fraction bits of the bin in CRS REs and
       estimates, and stores a data RE with the smallest shift that fits it
       into 18 bits, which its exponent carries.
     - ``large_power_ramp``, ``large_power_layers``,
       ``large_power_schemes``, ``rb_gate_unit``, ``rb_ramp_unit``, the proof
       ``re_ramp``, ``crs_unit``, ``interp_unit``, ``make budget
       BUDGET_CASES=spatial``
   * - Four-port spatial multiplexing of 256QAM at P_A +3 dB on a noiseless
       unitary channel, at 3,500 to 6,000 rms per component. Points landed
       1.02 to 1.05 LSB from the transmitted points where the same
       algorithms, computed exactly from the same 16-bit samples, place them
       0.12 to 0.46 LSB off. The FFT's halving stages and its rounding to the
       bin word rounded half up, a bias that the later stages gathered into
       the bins next to DC (up to 0.6 LSB at the point). Beyond it the
       chain's own rounding was of the order of the input's: 16-bit
       derotated samples, a 24-bit FFT word with 18-bit twiddles, 20-bit
       bins, channel values of 15 to 17 significant bits, and in the
       equalizer a 20-bit effective channel and a 22-bit N'. Single-RE
       estimates extrapolated in time and at the band edges and summed over
       four ports amplify both alike.
     - medium
     - Every stage keeps more precision than the 16-bit input: conditioned
       and derotated samples of 19 bits with three fraction bits, a 28-bit
       FFT word with 22-bit twiddles and half-to-even rounding, 24-bit bins,
       CRS REs and estimates, data REs with a shift of 0 to 6, channel values
       normalized per antenna to 17 or 18 significant bits, and in the
       equalizer 20-bit precoder components, a 26-bit effective channel,
       54-bit Gram sums, 20 fraction bits in the solver and a 28-bit N'. The
       point check of the top-level tests and ``make budget`` judge the
       points by the rule of the Equalizer, section Error budget.
     - ``large_power_full``, ``large_power_ramp``, ``large_power_layers``,
       ``fft_unit``, ``rb_ramp_unit``, ``interp_unit``, ``eq_solve_unit``,
       ``make budget BUDGET_CASES=full``
   * - The PSS searcher's checker fired ``a_cand_then_done`` when a search
       was aborted in the cycle of its eighth candidate, which the
       specification allows.
     - low
     - The assertion excuses a start or an abort in that cycle, as
       ``a_done_after_cand`` does. The RTL is unchanged.
     - ``pss_abort_unit``
   * - A noiseless cell at 799 rms per component and ``GAIN`` 4096 was ranked
       by the PSS searcher, but the SSS detector's fixed shifts rounded every
       hypothesis metric to 0 and no cell was reported.
     - high
     - Each capture's bins are shifted by a count taken from the power of its
       derotated PSS windows.
     - ``search_level``, ``search_level_low`` (by name), ``sss_unit``
       (``low_level``, ``lower_level``)
   * - The unit-by-unit layout gave every port of every unit 30 % of the
       period on each side, so a path between two units could take 140 % of
       the period and pass both runs.
     - high
     - Ports between units fall into four groups whose output and input
       delays add up to one period less 5 % for the top. The block's ports
       keep 30 % outside the block.
     - ``make budget-check``, ``make pnr``
