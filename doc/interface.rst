External interface
==================

Marquetry-RX (``mqr_rx``) takes time-domain samples from up to eight input
lanes, one per carrier and receive antenna, and delivers 8-bit soft bits on
one AXI4-Stream. Software controls it through an AXI4-Lite register file,
which holds the configuration of each carrier, the cell-search results, the
status and error counters, and a queue of subframe descriptors per carrier.
Two builds are shipped from the same top module.

======== ================ ================== ================== ================ =================
build    wrapper          ``NUM_CARRIERS``   ``NUM_ANTENNAS``   ``MAX_LAYERS``   ``AXIL_ADDR_W``
======== ================ ================== ================== ================ =================
large    ``mqr_rx_large`` 2                  4                  4                12
small    ``mqr_rx_small`` 1                  2                  2                12
======== ================ ================== ================== ================ =================

Each wrapper instantiates ``mqr_rx`` with the parameters of its build and
has the ports of ``mqr_rx`` below at those widths, with no parameter of its
own. The sources of a build are listed in ``rtl/mqr_rx_large.f`` and
``rtl/mqr_rx_small.f``, which differ only in their wrapper. The RAM macros
that the memories instantiate are not among them, and their simulation
models are listed in ``dv/macros/macros.f``.

Clock and reset
---------------

Every port is synchronous to ``clk`` (307.2 MHz). ``rst_n`` is a synchronous,
active-low reset, and no port accepts or offers a transfer while it is low.
The AXI4-Lite ready and valid outputs, ``s_axis_rx_tready``,
``m_axis_llr_tvalid`` and ``irq`` are low in every cycle in which ``rst_n`` is
low, from the first one. The AXI4-Lite ready outputs also stay low in the first
cycle after ``rst_n`` rises, so a request presented in that cycle is accepted
in the second cycle.

Ports
-----

``NC`` is ``NUM_CARRIERS``, ``NA`` is ``NUM_ANTENNAS`` and ``L = NC × NA`` is
the number of input lanes. Input lane ``l = c × NA + a`` carries antenna
``a`` of carrier ``c``, and occupies bits ``[32l +: 32]`` of
``s_axis_rx_tdata`` and bit ``l`` of ``s_axis_rx_tvalid`` and
``s_axis_rx_tready``.

=========================== ========= =========== =====================================================
port                        direction width       description
=========================== ========= =========== =====================================================
``clk``                     in        1           clock
``rst_n``                   in        1           synchronous reset, active low
``s_axis_rx_tdata``         in        32 × L      sample of each lane: I in bits 15:0, Q in bits 31:16,
                                                  two's complement
``s_axis_rx_tvalid``        in        L           sample valid, one bit per lane
``s_axis_rx_tready``        out       L           sample accepted, one bit per lane
``m_axis_llr_tdata``        out       64          eight 8-bit LLRs, the first in bits 7:0
``m_axis_llr_tkeep``        out       8           one bit per LLR byte
``m_axis_llr_tlast``        out       1           last beat of a carrier symbol
``m_axis_llr_tuser``        out       11          carrier, subframe, symbol and layer of the beat
``m_axis_llr_tvalid``       out       1           LLR beat valid
``m_axis_llr_tready``       in        1           LLR beat accepted
``s_axil_awaddr``           in        12          write address, byte address
``s_axil_awprot``           in        3           ignored
``s_axil_awvalid``          in        1           write address valid
``s_axil_awready``          out       1           write address accepted
``s_axil_wdata``            in        32          write data
``s_axil_wstrb``            in        4           byte strobes
``s_axil_wvalid``           in        1           write data valid
``s_axil_wready``           out       1           write data accepted
``s_axil_bresp``            out       2           write response, ``OKAY`` (0) or ``SLVERR`` (2)
``s_axil_bvalid``           out       1           write response valid
``s_axil_bready``           in        1           write response accepted
``s_axil_araddr``           in        12          read address, byte address
``s_axil_arprot``           in        3           ignored
``s_axil_arvalid``          in        1           read address valid
``s_axil_arready``          out       1           read address accepted
``s_axil_rdata``            out       32          read data
``s_axil_rresp``            out       2           read response, ``OKAY`` (0) or ``SLVERR`` (2)
``s_axil_rvalid``           out       1           read data valid
``s_axil_rready``           in        1           read data accepted
``irq``                     out       1           interrupt, active-high level
=========================== ========= =========== =====================================================

The address ports are ``AXIL_ADDR_W`` bits wide, 12 in both builds.

Sample input
------------

Each lane is an AXI4-Stream without ``tlast``. A sample moves in a cycle
where ``tvalid`` and ``tready`` of its lane are both high. A lane holds
``tready`` low while the input enable of its carrier is clear. Samples that
arrive faster than the receiver drains its input FIFO overflow it. The
overflow is counted per lane and raises the ``OVERFLOW`` interrupt. Each
overflowed sample is replaced by a zero sample, so an overflow of any length
keeps the carrier's time base and the alignment of its lanes (front end
specification, section Input FIFOs), and the subframes that it touched are
still received, with their LLRs, in order.

LLR stream
----------

``m_axis_llr`` carries one 64-bit beat per layer of every data RE that a
descriptor names. A beat moves when ``tvalid`` and ``tready`` are both high,
and ``tvalid`` and every other output hold while ``tready`` is low. The
receiver never lowers ``tvalid`` without a transfer.

Byte i of ``tdata`` is the LLR of bit b(i) of the layer's symbol, in the bit
order of 3GPP TS 36.211 section 7.1, as an 8-bit two's-complement value from
-127 to +127. A positive LLR means that the bit is more likely 0. ``tkeep``
has its low Qm bits set (0x03, 0x0F, 0x3F or 0xFF for QPSK, 16QAM, 64QAM and
256QAM), and the bytes above them are zero. The LLR arithmetic is specified
with the soft demapper.

==================== ======= =================================================
``tuser`` bits       field   value
==================== ======= =================================================
0                    carrier carrier of the beat
4:1                  sf      subframe number, 0 to 9
8:5                  sym     symbol number in the subframe
10:9                 layer   layer of the beat, 0 to 3
==================== ======= =================================================

Inside a carrier the order is fixed: symbols in time order, inside a symbol
the allocated data REs by ascending subcarrier, and inside an RE its layers
in order. The beats of one RE form a group. ``tlast`` is set on the last beat
of the last group of each carrier symbol, and a symbol without data REs sends
nothing. Beats of the two carriers interleave only at group boundaries. When
both carriers have a group waiting, the group whose symbol is older goes
first, comparing (subframe, symbol) with the subframe difference taken
modulo 10 in the range -5 to +4, then the carrier with more groups left in
its symbol, then carrier 0.

Every RE that a descriptor names yields exactly one group, in order, with no
loss or duplication under any ``tready`` pattern. When a carrier's input
enable is cleared, a group of it that has started on the bus is completed,
and no later group of that carrier is sent. The cycle that divides the
groups dropped by a drain from those completed is given in Soft demapper,
section Output arbiter.

The last beat of a subframe leaves within 30,720 cycles of the subframe's last
input sample. The latency limit holds when both carriers have equal subframe
numbers and their subframe boundaries lie at most 922 samples (30 µs) apart,
as in carrier aggregation.

Register access
---------------

The AXI4-Lite slave has independent write address, write data, write
response, read address and read data channels. The write address and the
write data can arrive in either order or in the same cycle. Each channel
holds one request, so a second write address is not accepted until the
first write has been executed. ``s_axil_bvalid`` and ``s_axil_rvalid`` stay
high, with their response and data unchanged, until they are accepted. Reads
and writes are independent and can complete in either order. The slave
completes at most one write and one read every two cycles.

The two low address bits are ignored, so every access addresses a 32-bit
word. ``awprot`` and ``arprot`` are ignored.

A write takes effect in the cycle before its ``s_axil_bvalid`` is first
asserted, so every later read and every decision of the receiver in the
cycle that ``s_axil_bvalid`` rises sees it. A read samples the register in
the cycle before ``s_axil_rvalid`` is first asserted.

Responses
~~~~~~~~~

================================================ ========== =====================================
access                                           response   effect
================================================ ========== =====================================
read or write of a mapped register               ``OKAY``   as the register table states
read of an unmapped address                      ``SLVERR`` returns 0
write to an unmapped address                     ``SLVERR`` none
write to a read-only register                    ``SLVERR`` none
read of a write-only register                    ``OKAY``   returns 0
write refused by a register's own rule           ``SLVERR`` none, see the register
================================================ ========== =====================================

Addresses of a carrier or lane that the build does not have are unmapped.

Byte strobes
~~~~~~~~~~~~

Bytes of a read-write register whose ``wstrb`` bit is low keep their value.
The new value is formed from the kept and the written bytes, and that merged
value is what the register's own checks test. In ``W1C`` registers and in
the write-one bits of ``SEARCH_CTRL`` a byte with a low strobe writes zeros.
Registers that act on any write (the clear-on-write counters and
``DESC_PUSH``) act on a write whose ``wstrb`` has at least one bit set. A
write with ``wstrb`` of 0 changes nothing. It answers ``SLVERR`` where any
write would (an unmapped or read-only address, or ``SEARCH_CFG`` while a
search is busy) and ``OKAY`` elsewhere.

Register map
------------

Access types:

======== ==============================================================
type     meaning
======== ==============================================================
RW       read and write
RO       read only, a write answers ``SLVERR``
WO       write only, a read returns 0
W1C      read, and a write of 1 to a bit clears it
RC       read, and any write clears the whole register to 0
======== ==============================================================

Reserved bits read as 0 and ignore writes. Every reset value below is the
value after ``rst_n``.

Global registers
~~~~~~~~~~~~~~~~

============= ====================== ====== =========== ==========================================
address       name                   access reset       description
============= ====================== ====== =========== ==========================================
0x000         ``BUILD``              RO     build       build parameters
0x004         ``IRQ_STATUS``         W1C    0           interrupt status
0x008         ``IRQ_ENABLE``         RW     0           interrupt enable, same bits as the status
0x00C         ``IRQ_PENDING``        RO     0           ``IRQ_STATUS`` and ``IRQ_ENABLE``
0x010         ``SEARCH_CTRL``        WO     0           search start and abort
0x014         ``SEARCH_CFG``         RW     0x00000400  search carrier, half-frames, threshold
0x018         ``SEARCH_STATUS``      RO     0           search busy, done, overrun and failure
0x01C         ``SEARCH_OVERRUNS``    RC     0           instants lost at the PSS searcher's input
0x020         ``SSS_RESULT``         RO     0           SSS found, CP type and cell ID
0x024         ``SSS_TIME``           RO     0           SSS frame time
0x028         ``SSS_METRIC``         RO     0           SSS metric
0x080 + 16i   ``CAND_INFO[i]``       RO     0           PSS candidate i (0 to 7): valid, root,
                                                        frequency hypothesis
0x084 + 16i   ``CAND_TIME[i]``       RO     0           PSS candidate i: timing
0x088 + 16i   ``CAND_METRIC[i]``     RO     0           PSS candidate i: metric
0x100 + 4l    ``LANE_STATUS[l]``     RO/RC  0           input lane l: FIFO peak level and
                                                        overflow count
============= ====================== ====== =========== ==========================================

``BUILD``

====== =============== ======================================================
bits   field           description
====== =============== ======================================================
3:0    ``CARRIERS``    ``NUM_CARRIERS`` (2 in the large build, 1 in the small)
7:4    ``ANTENNAS``    ``NUM_ANTENNAS`` (4 or 2)
11:8   ``LAYERS``      ``MAX_LAYERS`` (4 or 2)
====== =============== ======================================================

``IRQ_STATUS``, ``IRQ_ENABLE`` and ``IRQ_PENDING`` share one layout. Bits of
carrier ``c`` are at ``8 + 8c`` and up. Bits of a carrier that the build does
not have are reserved.

========= ================ ==============================================================
bit       name             set by
========= ================ ==============================================================
0         ``SEARCH_DONE``  the SSS detector finishing, found or not
1         ``PSS_DONE``     the PSS searcher finishing its ranking
2         ``OVERFLOW``     an input FIFO overflow on any lane
3         ``SEARCH_LOST``  an instant lost at the PSS searcher's input
8 + 8c    ``UNDERRUN``     a subframe request of carrier c that found no descriptor
9 + 8c    ``LATE``         a descriptor of carrier c dropped because it was behind
10 + 8c   ``REFUSED``      a descriptor push to carrier c refused
11 + 8c   ``NO_CONTEXT``   a matching descriptor of carrier c with no free context
12 + 8c   ``IDLE``         the idle status of carrier c rising
========= ================ ==============================================================

``irq`` is high while any bit of ``IRQ_PENDING`` is set. It is a register
output and follows a change of ``IRQ_STATUS`` or ``IRQ_ENABLE`` one cycle
later.

``SEARCH_CTRL``

===== ========= ===================================================================
bit   field     description
===== ========= ===================================================================
0     ``START`` write 1 to start a search
1     ``ABORT`` write 1 to stop a search
===== ========= ===================================================================

``SEARCH_CFG``

======= ================ ===== =================================================================
bits    field            reset description
======= ================ ===== =================================================================
0       ``CARRIER``      0     carrier searched
11:8    ``HALFFRAMES``   4     number of half-frames combined, 1 to 15
23:16   ``THRESHOLD``    0     peak threshold over the noise floor, as the PSS searcher defines it
======= ================ ===== =================================================================

A ``SEARCH_CFG`` write is refused with ``SLVERR`` when ``CARRIER`` is not
below ``NUM_CARRIERS``, when ``HALFFRAMES`` is 0, or while a search is busy.

``SEARCH_STATUS``

===== ============ =======================================================================
bit   field        description
===== ============ =======================================================================
0     ``BUSY``     a search runs: a searcher is busy or the start pulse is being issued
1     ``PSS_DONE`` the PSS searcher has finished since the last start
2     ``DONE``     the SSS detector has finished since the last start
3     ``OVERRUN``  an instant has been lost at the PSS searcher's input since the last
                   start or reset
4     ``FAILED``   the last search failed on a lost instant, so it has no candidates
===== ============ =======================================================================

The PSS searcher takes the search stream as instants, one sample of every
antenna per 1.92 Msps period. It queues the instants that arrive faster than
it can correlate them, and loses those that find its queue full.
A search that would combine a result spoiled by a lost instant fails. It
then finishes at once without candidates, and the SSS detector, having no
candidate, finishes without a cell. The rules are given in the PSS searcher
specification (Input queue, Lost instants and failed searches). A start
clears ``OVERRUN`` and ``FAILED``, and each finish of the PSS searcher loads
``FAILED`` afresh. ``SEARCH_OVERRUNS`` counts the lost
instants in bits 15:0, like the ``CNT_*`` counters of a carrier.

``SSS_RESULT``, ``SSS_TIME`` and ``SSS_METRIC`` are loaded when the SSS
detector finishes.

========================= ====== ================ ======================================================
register                  bits   field            description
========================= ====== ================ ======================================================
``SSS_RESULT``            0      ``FOUND``        a cell was detected
``SSS_RESULT``            1      ``CP_EXT``       the detected cell uses extended CP
``SSS_RESULT``            24:16  ``CELL_ID``      physical cell ID, 0 to 503
``SSS_TIME``              18:0   ``TIME``         time in frame of the first sample of subframe 0, in
                                                    Ts, 0 to 307199
``SSS_METRIC``            23:0   ``METRIC``       detection metric
``CAND_INFO[i]``          0      ``VALID``        the entry holds a candidate of the last search
``CAND_INFO[i]``          5:4    ``ROOT``         PSS root, N_ID^(2) 0 to 2
``CAND_INFO[i]``          9:8    ``FHYP``         frequency hypothesis: 0 for -9 kHz, 1 for 0 Hz, 2 for
                                                    +9 kHz
``CAND_TIME[i]``          18:0   ``TIME``         time in the half-frame of the first useful sample of
                                                    the PSS symbol, in Ts, 0 to 153599
``CAND_METRIC[i]``        23:0   ``METRIC``       combined correlation metric
========================= ====== ================ ======================================================

Candidate entry ``i`` is loaded when the PSS searcher reports its candidate
``i``. The fields of an entry whose ``VALID`` is 0 read as 0. A search start
clears every ``VALID`` bit, the done bits of ``SEARCH_STATUS`` and
``SSS_RESULT``. ``SSS_TIME`` and ``SSS_METRIC`` keep their values until the
SSS detector finishes again.

``LANE_STATUS[l]``

====== ============== ====== ===============================================================
bits   field          access description
====== ============== ====== ===============================================================
5:0    ``PEAK``       RO     highest level of the lane's input FIFO of 32 samples since
                             the carrier's ``INPUT_EN`` was set, 0 from the cycle after
                             ``INPUT_EN`` reads 0
31:16  ``OVERFLOWS``  RC     number of overflowed samples, saturating at 65535
====== ============== ====== ===============================================================

Any write to ``LANE_STATUS[l]`` clears its ``OVERFLOWS`` and leaves ``PEAK``
unchanged.

Carrier registers
~~~~~~~~~~~~~~~~~

The registers of carrier ``c`` start at ``0x400 + 0x200c`` (0x400 for
carrier 0, 0x600 for carrier 1). Offsets are given from that base.

======== ====================== ====== =========== ==============================================
offset   name                   access reset       description
======== ====================== ====== =========== ==============================================
0x000    ``CTRL``               RW     0           input enable and receive enable
0x004    ``STATUS``             RO     0x00000001  idle, epoch, queue level, contexts in use
0x008    ``CELL_CFG``           RW     0x00050000  cell ID, CP type, duplex, bandwidth
0x00C    ``FRAME_OFFSET``       RW     0           frame offset in Ts, 0 to 307199
0x010    ``FREQ_INIT``          RW     0           initial frequency word
0x014    ``BACKOFF``            RW     0           FFT window backoff in samples
0x018    ``LOOP_GAIN``          RW     0           tracking loop gain shifts
0x01C    ``GAIN``               RW     0           front-end gain word
0x020    ``DC_SHIFT``           RW     0           DC filter shift
0x024    ``LLR_SCALE``          RW     0           LLR scale
0x040    ``CNT_REFUSED``        RC     0           descriptors refused
0x044    ``CNT_LATE``           RC     0           descriptors dropped as late
0x048    ``CNT_UNDERRUN``       RC     0           subframe requests with no descriptor
0x04C    ``CNT_NO_CONTEXT``     RC     0           matched descriptors with no free context
0x050    ``TRK_COUNT``          RO     0           free-running sample counter
0x054    ``TRK_FREQ``           RO     0           tracked frequency word
0x058    ``TRK_TIMING``         RO     0           tracked timing error
0x05C    ``TRK_SLIPS``          RC     0           window slips
0x060    ``MEAS_RSRP``          RO     0           last raw RSRP sum
0x064    ``MEAS_RSSI``          RO     0           last raw RSSI sum
0x068    ``MEAS_SINR``          RO     0           last raw wideband SINR
0x06C    ``FFT_SAT``            RC     0           symbols saturated in the FFT
0x080    ``DESC_CFG0``          RW     0           staged descriptor fields
0x084    ``DESC_CFG1``          RW     0           staged descriptor P_B
0x088    ``DESC_RB0``           RW     0           staged allocation, RB 0 to 31
0x08C    ``DESC_RB1``           RW     0           staged allocation, RB 32 to 63
0x090    ``DESC_RB2``           RW     0           staged allocation, RB 64 to 95
0x094    ``DESC_RB3``           RW     0           staged allocation, RB 96 to 99
0x098    ``DESC_PUSH``          WO     0           push the staged descriptor
======== ====================== ====== =========== ==============================================

The tracking readback registers (``TRK_COUNT``, ``TRK_FREQ``, ``TRK_TIMING``)
show the tracking unit's values live, and are 0 after reset only because the
tracking unit clears them.

``CTRL``

===== ============== =====================================================================
bit   field          description
===== ============== =====================================================================
0     ``INPUT_EN``   input enable: the carrier's lanes accept samples and its sample
                     counter runs
1     ``RX_EN``      receive enable: subframe processing starts at the next subframe
                     boundary; reads 0 and is held at 0 while ``INPUT_EN`` is 0
===== ============== =====================================================================

``STATUS``

====== ============== ===================================================================
bits   field          description
====== ============== ===================================================================
0      ``IDLE``       the carrier is drained: ``INPUT_EN`` is 0 and no unit holds its work
1      ``EPOCH``      current epoch of the carrier, toggled by each drain
6:4    ``QUEUE``      descriptors queued, 0 to 4
11:8   ``CONTEXTS``   contexts in use, one bit per context
====== ============== ===================================================================

``CELL_CFG``

======= ============ ======================================================================
bits    field        description
======= ============ ======================================================================
8:0     ``CELL_ID``  physical cell ID, 0 to 503
12      ``CP_EXT``   extended cyclic prefix
13      ``TDD``      TDD duplex mode, selecting the TDD search windows
18:16   ``BW``       bandwidth code: 0 to 5 for 1.4, 3, 5, 10, 15 and 20 MHz (reset 5)
======= ============ ======================================================================

A ``CELL_CFG`` write whose merged value has ``CELL_ID`` above 503 or ``BW``
above 5 is refused with ``SLVERR``. A ``FRAME_OFFSET`` write whose merged
value is above 307199 is refused with ``SLVERR``.

The remaining configuration registers have one field each, from bit 0, and
every value is legal.

================ ======= ==============================================================
register         bits    field
================ ======= ==============================================================
``FRAME_OFFSET`` 18:0    frame timer offset in Ts: frame timer = sample counter - offset
``FREQ_INIT``    23:0    signed initial frequency word, in units of 30.72 MHz / 2^32
``BACKOFF``      9:0     FFT window backoff into the CP, in samples
``GAIN``         15:0    gain word of the carrier's lanes
``DC_SHIFT``     3:0     shift of the DC-removal filter
``LLR_SCALE``    7:0     LLR scale of the soft demapper
================ ======= ==============================================================

``LOOP_GAIN``

====== ============== ========================================
bits   field          description
====== ============== ========================================
3:0    ``FREQ_P``     frequency loop proportional gain shift
7:4    ``FREQ_I``     frequency loop integral gain shift
11:8   ``TIME_P``     timing loop proportional gain shift
15:12  ``TIME_I``     timing loop integral gain shift
====== ============== ========================================

The counters ``CNT_*``, ``TRK_SLIPS`` and ``FFT_SAT`` hold 16 bits in bits
15:0 and stop at 65535. Any write clears the counter. An event in the cycle
of the clearing write is counted after the clear, so no event is lost.
``FFT_SAT`` counts the carrier's symbols in which the FFT saturated a value,
one count per antenna whose transform of the symbol saturated, as that
transform's last bin leaves the FFT (FFT specification, section Saturation
count). A symbol saturated on four antennas therefore counts 4.

``TRK_COUNT`` holds the 29-bit sample counter in bits 28:0, with the frame
count (0 to 1023) in bits 28:19 and the time in frame in Ts (0 to 307199) in
bits 18:0. ``TRK_FREQ`` holds the
signed 24-bit frequency word in bits 23:0, and shows ``FREQ_INIT`` while the
carrier is not receiving. ``TRK_TIMING`` holds the signed
16-bit timing error in bits 15:0. ``MEAS_RSRP`` and ``MEAS_RSSI`` are loaded
from the CRS estimator's sums, and ``MEAS_SINR`` from the equalizer's
wideband SINR, each in the cycle after the unit reports a new value, all 32
bits raw.

Interrupts
----------

A source sets its ``IRQ_STATUS`` bit in the cycle after its event. The bit
stays set until software writes 1 to it. ``irq`` is the OR of the bits that
are set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. Enabling a bit that is
already set raises ``irq``, and disabling it lowers ``irq``, without changing
the status.

Carrier enable and drain
------------------------

After reset every carrier is disabled and idle. Software enables the search
carrier's input with ``INPUT_EN``, runs the search, loads ``CELL_CFG``,
``FRAME_OFFSET`` and ``FREQ_INIT`` from the result, pushes descriptors, and
sets ``RX_EN``. Reception then starts at the next subframe boundary of the
frame timer.

Clearing ``INPUT_EN`` is the carrier's soft reset, and the receiver drains
rather than cuts. The write that clears it has these effects, all visible
from the cycle that its ``s_axil_bvalid`` rises:

* ``INPUT_EN`` and ``RX_EN`` are 0 and ``EPOCH`` has toggled. Every unit then
  drops the carrier's work of the old epoch and finishes any transfer already
  started.
* The carrier's descriptor queue is empty.
* Contexts stay allocated until ``IDLE`` is set. From the cycle in which
  ``IDLE`` reads 1 every context is free and the round-robin pointer is
  back at context 0.

``IDLE`` is set in the cycle after a cycle in which ``INPUT_EN`` is 0, no
unit reports work of the carrier and no write sets ``INPUT_EN``. The
``IDLE`` bit of ``IRQ_STATUS`` is set in the cycle in which ``IDLE`` first
reads 1. A write with ``INPUT_EN`` 1 to a carrier whose
``INPUT_EN`` is 0 is refused with ``SLVERR`` while ``IDLE`` reads 0, and
changes neither bit. While ``IDLE`` reads 1 it enables the carrier, and
``RX_EN`` can be set in the same write. A write with ``INPUT_EN`` 1 to a
carrier that is already enabled is accepted and only loads ``RX_EN``, and a
write with ``INPUT_EN`` 0 to a disabled carrier changes nothing and is no
drain.

Clearing ``RX_EN`` while ``INPUT_EN`` stays 1 is no drain. Reception stops at
the next subframe boundary, the current subframe and its LLRs complete, and
the epoch, the queue and the contexts are kept.

A drain keeps the carrier's configuration, counters, measurements and
staging registers, and keeps descriptors pushed after the drain write.
Software can therefore queue descriptors while the carrier is disabled.
The other carrier is not affected.

A drain of the search carrier does not stop a search in progress, and the
result of that search is not specified. Software aborts the search before
draining its carrier.

Subframe descriptors
--------------------

Software describes each downlink subframe to be received with a descriptor.
It writes the fields into the staging registers of the carrier and then
writes ``DESC_PUSH``. The push validates the staged fields and, if they are
legal, appends a copy to the carrier's queue of four entries. The staging
registers keep their values, so consecutive descriptors need only the
changed fields written. A queued descriptor is never changed by a later
staging write.

``DESC_CFG0`` holds the fields at the bit positions of the context table.

======= ============ ===============================================================
bits    field        description
======= ============ ===============================================================
3:0     ``SF``       subframe number, 0 to 9
7:4     ``NSYM``     number of downlink OFDM symbols of the subframe
10:8    ``BW``       bandwidth code, 0 to 5
12:11   ``PORTS``    CRS ports: 0 for one, 1 for two, 2 for four
15:13   ``CFI``      first PDSCH symbol, 1 to 4
17:16   ``SCHEME``   0 single port, 1 transmit diversity, 2 closed-loop spatial
                     multiplexing, 3 open-loop spatial multiplexing (large-delay CDD)
19:18   ``LAYERS``   number of layers minus one
21:20   ``MOD0``     modulation of codeword 0: 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM
23:22   ``MOD1``     modulation of codeword 1, same codes
27:24   ``PMI``      precoding matrix indicator of closed-loop spatial multiplexing
30:28   ``PA``       P_A: 0 to 7 for -6, -4.77, -3, -1.77, 0, 1, 2 and 3 dB
======= ============ ===============================================================

``DESC_CFG1`` holds ``PB`` (P_B, 0 to 3) in bits 1:0. P_A and P_B are the
PDSCH-to-CRS power ratios of 3GPP TS 36.213, section 5.2, per antenna port,
for every scheme. ``DESC_RB0`` to ``DESC_RB3`` hold the resource-block bitmap, RB ``n`` in bit ``n mod 32`` of
``DESC_RB[n / 32]``, RBs 96 to 99 in bits 3:0 of ``DESC_RB3``. A set bit
allocates the RB in both slots. A descriptor with an empty bitmap is legal
and makes a tracking-only subframe. ``PMI`` selects the codebook entry of
3GPP TS 36.211, tables 6.3.4.2.3-1 and 6.3.4.2.3-2, as 3GPP TS 36.213,
section 7.2.4 maps it, so for two ports and two layers ``PMI`` n is codebook
index n + 1.

Validation
~~~~~~~~~~

A push is refused with ``SLVERR`` when any of these holds. The descriptor is
then not queued, ``CNT_REFUSED`` is incremented and the ``REFUSED``
interrupt is set.

* ``SF`` is above 9.
* ``NSYM`` is not one of 3, 6, 9, 10, 11, 12 and 14 while the carrier's
  ``CP_EXT`` is 0, or not one of 3, 5, 8, 9, 10 and 12 while it is 1. These
  are the full subframe and the DwPTS lengths of 3GPP TS 36.211, table 4.2-1.
* ``BW`` is above 5.
* ``PORTS`` is 3.
* ``CFI`` is 0 or above 4, or not below ``NSYM``.
* A bitmap bit is set at or above the RB count of ``BW`` (6, 15, 25, 50, 75
  or 100).
* The combination of ``SCHEME``, ``PORTS``, ``LAYERS``, ``PMI`` and ``MOD1``
  is not listed below.
* The queue holds four descriptors at the start of the push cycle.

Legal combinations (layers counted from 1):

=================== ============== =============== ================================ =============
``SCHEME``          ports          layers          ``PMI``                          ``MOD1``
=================== ============== =============== ================================ =============
single port         1              1               0                                0
transmit diversity  2 or 4         1               0                                0
closed loop         2              1               0 to 3                           0
closed loop         2              2               0 or 1                           any
closed loop         4              1               0 to 15                          0
closed loop         4              2 to 4          0 to 15                          any
open loop           2              2               0                                any
open loop           4              2 to 4          0                                any
=================== ============== =============== ================================ =============

A combination with more layers than ``MAX_LAYERS`` (2 in the small build) is
refused as well. ``MOD0`` and ``PA`` take every value. Note that a refused
push does not change the queue, so a refused descriptor never displaces a
queued one.

Subframe matching
~~~~~~~~~~~~~~~~~

At each subframe boundary of a carrier that is receiving, the tracking unit
asks for the context of the subframe with the frame timer's subframe number
``n``. The subframe number comes from the frame timer, which counts in Ts, so
a bandwidth change does not disturb the numbering. The control unit compares
each queued descriptor, from the head, with ``n``. The difference
``d = (n - SF) mod 10`` decides:

======== =============== ===============================================================
``d``    head is         outcome
======== =============== ===============================================================
0        on time         popped into a free context and granted
1 to 5   behind          dropped, ``CNT_LATE`` incremented, ``LATE`` interrupt set, and
                         the next entry is tested
6 to 9   ahead           kept at the head, the subframe is skipped
======== =============== ===============================================================

Up to four entries are tested in one request, which is the whole queue. If
the queue is empty when a request arrives, or becomes empty by dropping
late entries, the subframe is skipped, ``CNT_UNDERRUN`` is incremented and
the ``UNDERRUN`` interrupt is set. A skipped subframe gets no FFT, no loop
update and no LLRs. This is how a TDD uplink subframe passes: software
queues descriptors for the downlink and special subframes only, and an
uplink subframe finds the next downlink descriptor ahead of it.

A matching descriptor takes the next free context of the carrier in round
robin order from the context after the one granted last (0, 1, 2, 3, 0, and
so on), passing over contexts in use. If all four are in use, the descriptor
is popped and discarded, the subframe is skipped, ``CNT_NO_CONTEXT`` is
incremented and the ``NO_CONTEXT`` interrupt is set. A context is freed when
the end-of-subframe token of its subframe has left the output arbiter, also
for a subframe with an empty allocation. A context's fields do not change
while it is in use.

Reset
-----

``rst_n`` resets the whole block. Every register takes the reset value of
its table, every descriptor queue is emptied, every context is freed, both
round-robin pointers point to context 0, every counter is 0, the epochs are
0, and every carrier is disabled and idle. A search in progress is
abandoned. The first AXI4-Lite access after reset is accepted one cycle after
``rst_n`` rises, and sees the reset values.

A drain of one carrier is its soft reset, and is described above.

The ports follow these rules in reset and in a drain:

================================ ==============================================================
port                             rule
================================ ==============================================================
``s_axis_rx_tready``             low in every cycle in which ``rst_n`` is low, and in every
                                 cycle in which ``INPUT_EN`` of the lane's carrier is 0
AXI4-Lite ready outputs          low in every cycle in which ``rst_n`` is low, and in the first
                                 cycle after it rises
``s_axil_bvalid``                low in every cycle in which ``rst_n`` is low
``s_axil_rvalid``                low in every cycle in which ``rst_n`` is low
``irq``                          low in every cycle in which ``rst_n`` is low
``m_axis_llr_tvalid``            low in every cycle in which ``rst_n`` is low
``m_axis_llr``                   after the carrier's ``INPUT_EN`` clears, only the groups
                                 described under LLR stream are sent
================================ ==============================================================

Errors
------

================================================== ======== ==============================================
case                                               response outcome
================================================== ======== ==============================================
unmapped address, or a carrier or lane not built   SLVERR   read returns 0, write has no effect
write to an RO register                            SLVERR   no effect
``CTRL`` enables a disabled carrier, ``IDLE`` 0    SLVERR   no effect
``CELL_CFG`` with cell ID above 503 or BW above 5  SLVERR   no effect
``FRAME_OFFSET`` above 307199                      SLVERR   no effect
``SEARCH_CFG`` illegal or while a search is busy   SLVERR   no effect
``SEARCH_CTRL`` start alone while a search is busy SLVERR   no start
descriptor push that fails validation              SLVERR   not queued, ``CNT_REFUSED`` + 1, ``REFUSED``
descriptor push into a full queue                  SLVERR   not queued, ``CNT_REFUSED`` + 1, ``REFUSED``
descriptor behind the frame timer                  none     dropped, ``CNT_LATE`` + 1, ``LATE``
subframe request with no descriptor                none     skipped, ``CNT_UNDERRUN`` + 1, ``UNDERRUN``
matching descriptor with no free context           none     discarded, skipped, ``CNT_NO_CONTEXT`` + 1,
                                                            ``NO_CONTEXT``
input FIFO overflow                                none     ``OVERFLOWS`` + 1 per sample, ``OVERFLOW``
search instant lost at the PSS searcher's input    none     ``SEARCH_OVERRUNS`` + 1, ``OVERRUN``,
                                                            ``SEARCH_LOST``
search that would combine a spoiled result         none     ends without candidates, ``FAILED``,
                                                            ``PSS_DONE`` and ``SEARCH_DONE``
================================================== ======== ==============================================

Concurrent requests
-------------------

A write is counted in the cycle in which it takes effect, the cycle before
its ``s_axil_bvalid`` rises. The slave executes at most one write per cycle,
so two register writes never meet. A subframe request is decided in the cycle
after the subframe boundary that raises it, and its grant is seen one cycle
later. The cycle-level rules are given in the control unit specification.

============================================================ ===============================================================
requests meeting                                             outcome
============================================================ ===============================================================
descriptor push and a subframe request in the same cycle     the request sees the pushed descriptor, also on an empty queue
push in the cycle after a request                            the request does not see it; the descriptor is queued behind
                                                             any entry the request keeps
push into a full queue while a request pops an entry         refused: fullness is judged at the start of the cycle
context freed in the cycle a request allocates               the freed context is not available to that request
drain write in the cycle a request is decided                the request is answered with a skip, no counter changes, and
                                                             the queue is emptied
W1C write in the cycle its source sets the bit               the bit stays set
clearing write to a counter in the cycle of an event         the counter reads 1 (or the number of events) afterwards
search start while a search is busy                          refused with SLVERR
search start and abort in one write                          the abort is issued and the start is ignored
search result or candidate in the cycle a start is executed  discarded, the start clears the results, and no
                                                             ``SEARCH_DONE`` or ``PSS_DONE`` interrupt is set
loss of an instant reported as a start is executed           counted in ``SEARCH_OVERRUNS`` and sets ``SEARCH_LOST``,
                                                             but ``OVERRUN`` stays clear
abort while no search is busy                                ``OKAY``, no effect
register write in the cycle a request is decided             the request reads only the queue and the contexts, so no
                                                             register write changes its result
staging write after a push                                   the queued copy keeps the pushed value
overflow on a lane in the cycle its count is cleared         the count reads 1 afterwards
read and write of a register executed in one cycle           the read returns the value before the write
requests of both carriers in the same cycle                  each is decided on its own queue and contexts, in
                                                             any order
============================================================ ===============================================================

Not yet built
-------------

The following are specified for later releases and are not in this one:

* conversion of RSRP, RSSI, RSRQ and wideband SINR to a log domain, and an
  RSRQ register. ``MEAS_*`` hold raw values.
* reception at bandwidths other than 20 MHz, with extended CP and in TDD.
  The units of the receive path take these settings, and the registers and
  descriptor fields for them exist and are validated now, but the top-level
  tests receive only 20 MHz FDD, with normal CP apart from one test of the
  RE buffer's read gating (``gating_ext_4port``).
