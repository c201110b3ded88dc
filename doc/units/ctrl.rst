Control unit
============

The control unit (``mqr_ctrl``) holds the register file, the descriptor
queues, the subframe context tables and the interrupt logic. It is split into
an AXI4-Lite slave, a global register block, one block per carrier, and in
each carrier block a descriptor checker and a queue with its context table.
The register map and every behaviour seen at the block ports are specified
in the external interface. This section gives the internal timing and rules
that verification needs.

============================ ===============================================================
module                       contents
============================ ===============================================================
``mqr_ctrl``                 address decode, response select, one carrier block per carrier
``mqr_ctrl_axil``            AXI4-Lite slave: one holding register per request channel,
                             registered responses
``mqr_ctrl_regs``            interrupts, search control and results, lane overflow counters
``mqr_ctrl_carrier``         carrier configuration, enables, drain and idle, counters,
                             measurements, descriptor staging
``mqr_ctrl_desc_check``      combinational descriptor validation
``mqr_ctrl_queue``           four-entry descriptor queue, subframe decision, context table
============================ ===============================================================

Ports
-----

The AXI4-Lite ports and ``irq`` are those of the external interface.
Carrier c of a per-carrier port takes bits ``[c·W +: W]``. ``NC`` is
``NUM_CARRIERS`` and ``L`` the number of input lanes.

========================= ===== ================= ==========================================================
port                      dir   width             description
========================= ===== ================= ==========================================================
``cfg_input_en``          out   NC                ``INPUT_EN``
``cfg_rx_en``             out   NC                ``RX_EN``
``cfg_epoch``             out   NC                ``EPOCH``
``cfg_cell_id``           out   9 per carrier     ``CELL_ID``
``cfg_cp_ext``            out   NC                ``CP_EXT`` of ``CELL_CFG``
``cfg_tdd``               out   NC                ``TDD`` of ``CELL_CFG``
``cfg_bw``                out   3 per carrier     ``BW`` of ``CELL_CFG``
``cfg_frame_offset``      out   19 per carrier    ``FRAME_OFFSET``
``cfg_freq_init``         out   24 per carrier    ``FREQ_INIT``
``cfg_backoff``           out   10 per carrier    ``BACKOFF``
``cfg_freq_gain_p/i``     out   4 per carrier     ``FREQ_P`` and ``FREQ_I`` of ``LOOP_GAIN``
``cfg_time_gain_p/i``     out   4 per carrier     ``TIME_P`` and ``TIME_I`` of ``LOOP_GAIN``
``cfg_gain``              out   16 per carrier    ``GAIN``
``cfg_dc_shift``          out   4 per carrier     ``DC_SHIFT``
``cfg_llr_scale``         out   8 per carrier     ``LLR_SCALE``
``cfg_search_start``      out   1                 one-cycle pulse of ``START``
``cfg_search_abort``      out   1                 one-cycle pulse of ``ABORT``
``cfg_search_carrier``    out   1                 ``CARRIER`` of ``SEARCH_CFG``
``cfg_search_halfframes`` out   4                 ``HALFFRAMES`` of ``SEARCH_CFG``
``cfg_search_thresh``     out   8                 ``THRESHOLD`` of ``SEARCH_CFG``
``pss_*``                 in                      candidates, done, busy, overrun and failure of the PSS searcher
``sss_*``                 in                      result, done and busy of the SSS detector
``trk_sf_req``            in    NC                subframe request of the tracking unit
``trk_sf_num``            in    4 per carrier     subframe number of the request
``ctx_grant_valid``       out   NC                grant of a request
``ctx_grant_hit``         out   NC                the grant has a context
``ctx_grant_ctx``         out   2 per carrier     granted context, 0 without a hit
``ctx_table``             out   133 per context   fields of every context, entry carrier × 4 + ctx
``ctx_rb_count``          out   7 per context     allocated RB count of every context
``arb_ctx_free``          in    NC                context freed by the output arbiter
``arb_ctx_free_ctx``      in    2 per carrier     context that is freed
``unit_busy``             in    NC                some unit holds work of the carrier
``fe_fifo_peak``          in    6 per lane        ``PEAK`` of ``LANE_STATUS``
``fe_overflow``           in    L                 one pulse per dropped sample
``trk_count``             in    29 per carrier    ``TRK_COUNT``
``trk_freq``              in    24 per carrier    ``TRK_FREQ``
``trk_timing``            in    16 per carrier    ``TRK_TIMING``
``trk_slip``              in    NC                pulse counted in ``TRK_SLIPS``
``fft_sat``               in    NC                pulse counted in ``FFT_SAT``
``crs_meas_*``            in                      valid, RSRP and RSSI sums of the CRS estimator, 32 bits each
``eq_meas_*``             in                      valid and wideband SINR of the equalizer, 32 bits
========================= ===== ================= ==========================================================

Register access
---------------

The slave captures the write address, the write data and the read address
each in a holding register, whose ready is low while it is full. A write is
executed in the first cycle in which both write holding registers are full
and the response register is free or being emptied. The register file
decodes it and answers the error flag combinationally in that cycle, the
registers are updated at the end of it, and ``s_axil_bvalid`` rises in the
next cycle. A read is executed the same way from its holding register, and
the read data are registered. ``s_axil_bvalid`` therefore rises at the
earliest two cycles after the cycle in which the later of the address and
data handshakes completes, and ``s_axil_rvalid`` two cycles after the read
address handshake.

The local address is bits 11:2 of the AXI address. Bits 11:10 select the
global block (0) or a carrier block (1), and bit 9 selects the carrier. When
``AXIL_ADDR_W`` is above 12, an address with any bit above bit 11 set is
unmapped. Reads have no side effects.

Subframe decision
-----------------

A request on ``trk_sf_req[c]`` in cycle R with ``trk_sf_num`` is registered,
decided in cycle R + 1, and answered by ``ctx_grant_valid[c]`` in cycle R + 2
together with ``ctx_grant_hit[c]`` and ``ctx_grant_ctx``. The granted
context's fields are on ``ctx_table`` from cycle R + 2. Every request gets
exactly one grant, and back-to-back requests are decided one per cycle.
``ctx_grant_ctx`` is 0 when ``ctx_grant_hit`` is 0. The number of set bits of
the granted context's RB bitmap (bits 0 to 99) is on ``ctx_rb_count`` from
cycle R + 4, ``MQR_RB_COUNT_W`` bits per context, for the FFT's occupancy
term.

The decision reads the queue as it stands in cycle R + 1, which includes a
push executed in cycle R or earlier. It classifies all four entries at once
by ``d = (n - SF) mod 10`` (behind for 1 to 5, match for 0), finds the first
entry from the head that is not behind, and in the same cycle drops every
entry before it, pops it if it matches, and writes it into the chosen
context. A push executed in cycle R + 1 is checked against the level at the
start of that cycle and is appended behind the entries that remain.

============================= ================ =============================================
case in cycle R + 1           grant            counters and interrupts (seen in R + 2)
============================= ================ =============================================
carrier not enabled, or a     hit 0            none, queue unchanged (emptied by the drain)
drain write executes
head matches, context free    hit 1            ``LATE`` and ``CNT_LATE`` by the entries dropped
head matches, none free       hit 0            ``NO_CONTEXT``, entry discarded, drops counted
head ahead                    hit 0            drops counted
queue empty after the drops   hit 0            ``UNDERRUN``, drops counted
============================= ================ =============================================

Contexts
--------

Each carrier has four contexts. A context is marked in use in cycle R + 2 of
its grant and freed at the end of the cycle in which ``arb_ctx_free[c]`` names
it. The context chosen is the first free one from the round-robin pointer,
which points to the context after the last one granted. A context freed in a
decision cycle is not available to that decision. ``arb_ctx_free`` for a
context not in use has no effect. In every cycle whose end sets the carrier's idle flag, every context is freed
and the pointer is set to 0, so no context is in use while ``IDLE`` reads 1
and the first context after a drain is context 0. The context table is written only on a
grant, into a context that is not in use, so the fields of a context in use
never change. It is reset to zero.

Drain and idle
--------------

The write that clears ``INPUT_EN`` toggles ``cfg_epoch[c]``, clears
``cfg_input_en[c]`` and ``cfg_rx_en[c]`` and empties the queue, all at the
end of its cycle. The idle flag is a register loaded every cycle with
``!cfg_input_en[c] && !unit_busy[c]``, forced to 0 by a write that sets the
input enable. It therefore rises no earlier than two cycles after the cycle
of the drain write, and ``unit_busy[c]`` must be high in every cycle in which any unit
holds work of the carrier.

Events
------

Every status and counter update is registered once, so each is visible in the
cycle after the cycle of its cause: the write cycle for refused pushes and
clears, the decision cycle for queue events, and the input pulse for
``fe_overflow``, ``trk_slip``, ``pss_done``, ``sss_done``, ``pss_cand_valid``
and the measurement valids. ``irq`` follows ``IRQ_STATUS`` and
``IRQ_ENABLE`` one cycle later, gated low by ``rst_n``. ``cfg_search_start``
and ``cfg_search_abort`` are one-cycle pulses in the cycle after the write.
The search is considered busy while ``pss_busy`` or ``sss_busy`` is high and
in the cycle of the start pulse, so the searchers must raise their busy flag
in the cycle after ``cfg_search_start``. ``pss_failed`` is read only in a
cycle of ``pss_done`` and ignored in every other cycle.

Timing
------

The longest paths are the push (staging registers through the descriptor
checker to the queue write enable and the write response) and the decision
(four modulo-10 compares, a four-way priority, the round-robin pick and a
133-bit four-way multiplexer into the context table). Both are a few levels
of small adders and multiplexers, inside one cycle at 307.2 MHz. The read
multiplexer of about 100 words is registered in the slave.

Assertions
----------

``mqr_ctrl_checker`` is bound into ``mqr_ctrl`` and
``mqr_ctrl_carrier_checker`` into each ``mqr_ctrl_carrier``.

====================================== =========================================================
property                               statement
====================================== =========================================================
``a_quiet_in_reset``                   every AXI4-Lite ready and valid and ``irq`` low in reset
``a_quiet_after_reset``                ready outputs low in the first cycle after reset
``a_b_hold``, ``a_r_hold``             a response and its data hold until accepted
``a_b_code``, ``a_r_code``             responses are OKAY or SLVERR, an SLVERR read returns 0
``a_b_after_request`` and others       a response follows an accepted request, at most two open
``a_search_pulses``                    start and abort are single-cycle and never together
``a_grant_latency``                    a grant two cycles after every request, and only then
``a_hit_in_grant``                     a hit only with a grant
``a_rx_needs_input``                   ``cfg_rx_en`` implies ``cfg_input_en``
``a_epoch_on_drain``                   the epoch changes exactly when the input enable falls
``a_level_bound``, ``a_full_level``    queue level at most 4, full exactly at 4
``a_no_push_full``                     no push into a full queue
``a_drops_bound``, ``a_one_outcome``   drops at most the level, never underrun and no-context
``a_idle_disabled``                    idle only while the input enable is low
``a_owned_matches``                    contexts in use equal those granted and not freed
``a_grant_free_context``               a grant names a context not in use
``a_free_owned_context``               a free names a context in use (an input rule)
``a_fields_hold``                      a context's fields hold while it is in use
``a_idle_frees``                       no context is in use while the idle flag is set
====================================== =========================================================

Testbench
---------

``dv/ctrl/tb_ctrl.sv`` drives the unit alone and checks it against a
cycle-level reference model written from the external interface and this
section. The model steps each cycle from the sampled inputs and the write
whose response starts in the next cycle, and compares every read, every
write response and, every cycle, every configuration output, grant,
context table entry, search pulse and ``irq``. It counts lost instants in
``SEARCH_OVERRUNS`` and keeps the ``OVERRUN`` and ``FAILED`` bits. Directed
tests cover reset values and every register, byte strobes, unmapped and
read-only addresses,
the three channel orders with backpressure, 56 descriptor validation cases
with expected results taken from the validation table plus random
descriptors, a late push followed by on-time pushes, TDD configuration 1 with
downlink-only descriptors, empty allocations and round robin, push and
request swept over their relative timing on empty, partly filled and full
queues, drain and refused re-enable, interrupts with W1C meeting a new event,
the search registers with reads and results around a start, counter
saturation at 65535, random traffic, and reset under random traffic followed by an access in
the first cycle after reset. Coverage counters of the meeting cases must all
be hit, and a cycle watchdog ends a hung run as a failure. The test prints
``N passed, M failed`` and fails on any failed check or assertion.

Every row of the table of concurrent requests in the external interface is
met in the bench, and a cover counter of each row must be hit. The tests
below read their outcomes back against values written from the
specification, not only from the model. A start is executed in the cycle of
its write, as every write is, so these tests place their pulses relative to
that cycle and check their distance from it, taken from the rise of
``s_axil_bvalid``.

================================== =====================================================
test                               inputs met
================================== =====================================================
``test_search_meeting``            candidates with ``pss_done`` and ``sss_done``, the
                                   ``pss_done`` of a failed search and a lost instant,
                                   each one cycle before, in and one cycle after the
                                   cycle of a start, the same inputs in the cycle of a
                                   start refused while busy and of a start written with
                                   an abort, and a lost instant around a clear of
                                   ``SEARCH_OVERRUNS``
``test_counter_clear_meeting``     a slip, a saturated symbol and an underrun decision
                                   one cycle before, in and one cycle after a clear of
                                   ``TRK_SLIPS``, ``FFT_SAT`` and ``CNT_UNDERRUN``
``test_write_in_decision``         writes of ``DESC_CFG0``, ``CNT_LATE``, ``CTRL``
                                   clearing ``RX_EN`` and ``CELL_CFG`` in the decision
                                   cycle of a matching request
``test_both_requests``             requests of both carriers in one cycle, one matching
                                   on each, then one underrun beside one match (large
                                   build only)
================================== =====================================================

The remaining rows are met by the directed tests listed above and by the
random traffic. A read and a write of one register executed in one cycle come
from the channel order test and the random traffic. By the searchers' own specifications a start cannot
meet a search result at the top level, because each searcher holds its busy
flag up to its done pulse and a start is refused while a searcher is busy.

The output comparison skips the first cycle in which ``rst_n`` is low,
because a write executed in the cycle before has its response cut off by the
reset and the model cannot see it.
