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
     - latency with one and two ports in the top-level tests; with time
       interpolation *open* (later release)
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
     - ``make search`` on the large build (the target is missed, see the
       README)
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
     - top level: ``flat_points`` and ``flat_backoff`` (both listed as known
       issues for their one-LSB bound, with equal errors at both backoffs)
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
     - top level: extended CP with four ports under a long stall (*open*,
       later release)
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
