RE buffer
=========

The RE buffer (``mqr_re_buffer``) stores the frequency bins of each OFDM
symbol that leaves the FFT, removes the window phase ramp from them, passes
the CRS REs to the CRS estimator as they are written, and hands each carrier
lane the data REs of the allocation in output order once their channel
estimates exist.

Each input lane (carrier, antenna) owns 8 symbol slots of 1,200 REs. A
symbol is written into a slot in the bit-reversed order in which the bins
arrive, at the natural address of each subcarrier, and is read back in
ascending subcarrier order. A slot is held from the cycle the FFT commits to
the symbol until the lane has read the symbol.

Ports
-----

=================== ====== ================================================
port                dir    function
=================== ====== ================================================
``cfg_input_en``    in     input enable per carrier, low clears the carrier
``cfg_epoch``       in     current epoch per carrier
``cfg_cell_id``     in     physical cell ID per carrier
``cfg_cp_ext``      in     extended CP per carrier (slot prediction only)
``cfg_tdd``         in     TDD per carrier (synchronization RE positions)
``ctx_table``       in     the 4 subframe contexts of each carrier
``s_bin_*``         in     ``bin`` stream from the FFT, no ready
``rb_slot_free``    out    per input lane, the FFT may commit to a symbol
``fft_slot_take``   in     per input lane, the FFT has committed to a symbol
``m_crs_*``         out    ``crs`` stream to the CRS estimator, no ready
``est_done*``       in     estimates of one CRS symbol complete
``est_release``     in     per carrier, the interpolator has read a symbol's
                           estimates
``m_re_*``          out    ``re`` stream per carrier lane, valid and ready
``rb_busy``         out    per carrier, the buffer holds work of the carrier
=================== ====== ================================================

Bin intake
----------

A bin beat is stale, and is dropped, when its tag epoch differs from
``cfg_epoch`` of its carrier or when ``cfg_input_en`` of the carrier is low.
Every other bin is written. The lane of a bin is
carrier × ``NUM_ANTENNAS`` + antenna, from its tag.

The number of resource blocks NRB is taken from the bandwidth field of the
context that the tag names, and the FFT size N = 2^(7 + nsize) from the tag.
NSC = 12 · NRB.

====== ===== =====
BW     NRB   N
====== ===== =====
1.4    6     128
3      15    256
5      25    512
10     50    1024
15     75    2048
20     100   2048
====== ===== =====

Bin k (``s_bin_index``, 0 to N − 1) holds subcarrier

* sc = k − N + NSC/2, when k ≥ N − NSC/2,
* sc = k + NSC/2 − 1, when 1 ≤ k ≤ NSC/2.

Every other bin (DC and the guard bins) is dropped after its ``first`` and
``last`` flags have been used.

Ramp removal
------------

Every used bin is multiplied by e^(+j2π·ks·adv/N), where ks is the signed
frequency of the bin and adv the signed ``adv`` field of the tag. Because N
is a power of two, ks may be replaced by k. The phase is taken on a circle of
2,048 steps:

    P = ((k · adv) mod N) · (2048 / N)

computed as the low 11 bits of the product k · adv (adv read as an 11-bit
two's complement number) shifted left by 4 − nsize, again keeping the low 11
bits. P = 512 · q + r with the quadrant q in 0 to 3 and r in 0 to 511.

The table ``mqr_rb_ramp_table`` holds, for r = 0 to 511,

    C(r) = round(2^26 · cos(2π·r/2048)),  S(r) = round(2^26 · sin(2π·r/2048))

rounded to the nearest integer, as 27-bit unsigned values (C(0) = 2^26,
S(0) = 0). No other entry lies within 6·10^−5 of a tie, so the double
precision of the generator ``rtl/gen/mqr_rb_ramp_table.py`` rounds every
entry as the exact value would.

For a bin with I = x and Q = y (24-bit signed, six fraction bits), with
``>>>`` an arithmetic shift right (floor), rounding half up to k bits

    R_k(t) = (t + 2^(k−1)) >>> k

and sat_w the saturation to a w-bit word (FFT section, Arithmetic):

1. u = x·C − y·S and v = x·S + y·C, exact.
2. For each shift s of 0 to 6, u_s = R_(26+s)(u) and v_s = R_(26+s)(v).
3. The quadrant turns (u_s, v_s) by q quarter turns counter-clockwise into
   (i_s, q_s): q = 0 gives (u_s, v_s), q = 1 gives (−v_s, u_s), q = 2 gives
   (−u_s, −v_s) and q = 3 gives (v_s, −u_s).
4. The CRS RE is (sat_24(i_0), sat_24(q_0)).
5. The data RE takes the smallest shift s of 0 to 5 for which i_s and q_s
   both lie in −131,072 … 131,071, and s = 6 when none does. Its mantissas
   are (i_s, q_s), and with s = 6 they are (sat_18(i_6), sat_18(q_6)).

The fit of step 5 is judged after the turn. A rounded component of −131,072
that the turn negates becomes 131,072, which does not fit, so that RE takes
the next shift (with s = 6 it saturates to 131,071). Both results carry the
scale of the bin, so with e the exponent of the tag (FFT section,
Arithmetic) they stand for the rotated X[k] as follows.

=========== ===== ====================================== =====================
result      bits  layout                                 value
=========== ===== ====================================== =====================
CRS RE      48    I in bits 23:0, Q in bits 47:24        (I + jQ) · 2^(e − 6)
data RE     39    I in bits 17:0, Q in bits 35:18,       (I + jQ) ·
                  s in bits 38:36                        2^(e − 6 + s)
=========== ===== ====================================== =====================

The shift field never holds 7. Shift 6 covers the range of the 24-bit bin,
and a rotated bin beyond it saturates in step 5 as it does in step 4, so the
data RE needs no further bit.

The CRS RE leaves on ``crs``. Every used bin is stored in the slot store as a
data RE, CRS REs included, although only data REs are read. With adv = 0 the
CRS RE is the bin itself, and a data RE is the bin rounded half up to the
smallest shift at which both parts fit 18 bits.

The products and sums of step 1 are exact (51 and 52 bits), so the bin's
fraction bits and the rotation are rounded once. The table entries lie
within 2^−27 of 2^26 times the exact cosine and sine, so a component of
the rotation with the table lies within (``|x| + |y|``) · 2^−27 steps of the bin
of the exact rotation. That is 0.125 step at most, for a bin at a corner of
the 24-bit word, and about 0.01 step at the rms magnitude of a full
allocation. The quarter turn is exact. A CRS RE therefore lies within
0.5 + (``|x| + |y|``) · 2^−27 steps of the exactly rotated bin in each
component, and a data RE of shift s within 2^(s−1) + (``|x| + |y|``) · 2^−27.

The REs of a full allocation have an rms magnitude A between about 314,000
and 794,000 steps, 28.6 to 20.5 dB below the full scale of 2^23 (FFT
section, Scan and normalization). A CRS RE keeps the step of the bin, and
its rounding adds 0.29 step rms per component, about 150/A LSB rms of the
equalized-point word. A data RE takes a shift s ≥ 1 only when a component
of its own reaches 2^(16+s) steps, so its rounding error is at most 2^−17
of its largest component. The data REs of a full allocation take shifts of
0 to 4, most of them 1 to 3, and a data RE of shift s adds about
150 · 2^s / A LSB rms to the equalized point. Because the rotation
preserves the magnitude to within 2^−26, a saturation of step 4 acts only
on a bin whose magnitude is within one step of 2^23 or above it, and that
of step 5 only within 64 steps of 2^23 or above it.

Slot store
----------

Each input lane has two banks of single-port RAM, 4,800 × 39 bits each,
that hold the data RE word of section Ramp removal. The
lower half of the band (sc < NSC/2) is held in bank 0 at address
slot · 600 + sc and the upper half in bank 1 at address
slot · 600 + sc − NSC/2. Consecutive bit-reversed bins lie in opposite halves
of the band, so a write never occupies one bank in two consecutive cycles.
A lane read that meets a write of the same carrier in the same bank waits one
cycle.

The write of a bin reaches the slot store seven cycles after the bin arrives.

Slot credits
------------

The slots of a carrier form a ring of 8 entries shared by its antennas,
because every antenna receives the same symbols in the same order. Each lane
has its own write position in the ring, and the carrier has one read
position. The first antenna to reach a ring entry opens it, the tag of
antenna 0 is kept in it, and every antenna must bring the same symbol.

``rb_slot_free`` of a lane is high when all of the following hold:

* ``cfg_input_en`` of the carrier is high.
* The lane holds fewer than 8 slots, counting the slot of every take whose
  symbol has not been read yet.
* No take of the lane is open. A take closes one cycle after the first bin
  of its symbol, so the estimate guard sees that symbol.
* The estimate guard below does not block the lane.

A slot is held from the take until the symbol has been read by the lane, or,
for a symbol with no data REs, until it reaches the read position and the
estimates it waits for are done (see Read gating).

Estimate guard
--------------

The estimate guard keeps a CRS symbol from taking an estimate slot whose
present occupant an unread symbol still needs. Estimate slots are those of
the CRS estimator (section Estimate slots), 4 per port group and carrier,
written (g, s) below.

Every ring entry holds a reference to each estimate slot it uses. A CRS
symbol refers to its own slot, and a data symbol to the slot of each tap of
each configured port group (Interpolator, section Taps). A reference names a
CRS symbol by context and symbol. When the entry is opened, a tap at or
before the symbol names the present occupant of its slot. A later tap (the
second tap between two CRS symbols, or the only tap before the first one)
names the CRS symbol of the same subframe that will take the slot next.

The guard keeps two counts per estimate slot: the references of unread
entries that name the present occupant, and those that name the next one.
When a CRS symbol takes the slot, the second count becomes the first and the
second is cleared. An entry with data REs keeps its references after it is
read, until the interpolator has read its estimates (see Held references
below). An entry with no data REs drops them when it is read. By then every
CRS symbol an entry names has taken its slot.

The guard applies only to a lane that leads the carrier, which is a lane
whose next take opens a new ring entry. A lane leads when its write position
equals the newest ring entry, and also while it is writing the newest entry,
from its first bin to its last. The second case is needed because a take
closes one cycle after its first bin, so the FFT can commit the lane's next
symbol while the present one is still being written. The next symbol of a
leading lane is predicted from its last symbol (sym, ctx), the one whose
first bin it wrote last. It is sym + 1 of the same context when sym + 1 is
below the context's number of downlink symbols, and symbol 0 of a new
subframe otherwise, or after a clear. If the predicted symbol is a
CRS symbol that takes slot (g, s), the lane is blocked while the count of
references to the present occupant of (g, s) is not zero. A reference from a
data symbol to a later CRS symbol of its own subframe therefore never blocks
that CRS symbol, and a CRS symbol is never taken while a symbol that reads
its slot's older occupant is unread or unreleased.

While the interpolator releases each symbol a few cycles after its last read,
the guard never blocks in FDD with normal CP. When the lane's sink stalls,
the last beats of symbols 12 and 13 can wait in the output queue and the
interpolator while symbols 0 to 6 of the next subframe are written, and
symbol 7, which refills the slot of the symbol 7 that they extrapolate from,
then waits for their release. With extended CP,
symbols 10 and 11 extrapolate from symbols 6 and 9, so symbol 6 of a subframe
is held back while symbol 11 of the subframe before is unread, although one
slot is free. That only delays symbol 6, because symbol 11 waits for nothing
later. In short TDD downlink pilot time slots the guard keeps the symbol 0 of
the next downlink subframe out until the pilot time slot has been read.

Held references
~~~~~~~~~~~~~~~

The interpolator reads the estimates of a symbol after the lane has read it,
because the symbol's last beats can still wait in the output queue and in
the interpolator. The guard therefore keeps the references of a symbol with
data REs counted until the interpolator's ``est_release`` for it
(Interpolator, section Estimate release).

When the lane issues the last read of a symbol with data REs, the guard
copies the symbol's reference vector (one bit per estimate slot) into a
queue. ``est_release`` is registered, and each registered pulse removes the
oldest vector from the queue and subtracts it from the counts of references
to the present occupants. The last reads of symbols, their last beats on
``m_re`` and the releases all come in symbol order, so each pulse matches
the oldest vector.

A symbol with no data REs sends no beat and gets no release. It drops its
references when it is read, even while older symbols wait in the queue.
That is safe in any order. No RE of the symbol is interpolated, so its
references protect no estimate read, and each count is a sum over symbols,
so an older symbol's references stay in the count of every slot it reads
until its own release. A slot is taken again only when its count is zero.

The queue holds every symbol whose last read has been issued and whose
release has not yet taken effect. Each such symbol has its last beat, or its
pending release, in one of the places below, and no two such symbols share a
place, so 12 entries are enough:

==================================================== =======
place                                                symbols
==================================================== =======
read register and output queue (one credit for both) 4
interpolator input skid                              2
interpolator stages p0 to the read stage             4
interpolator release register                        1
guard release register                               1
==================================================== =======

A count then reaches at most 8 unread and 12 held references, and counts
are 5 bits wide. The queue and the release register are cleared with the
carrier, and a pulse in the cycle of the clear is ignored.

CRS handoff
-----------

A symbol is a CRS symbol of port group 0 (ports 0 and 1) when
l = sym mod Nsymb is 0 or Nsymb − 3, and of port group 1 (ports 2 and 3)
when l = 1 and the context has 4 ports. Nsymb is 7 for normal CP and 6 for
extended CP, from the tag. The shift of port p is

======= ================= =====================
port    l = 0             l = Nsymb − 3 or 1
======= ================= =====================
0       0                 3
1       3                 0
2                         3 · (ns mod 2)
3                         3 + 3 · (ns mod 2)
======= ================= =====================

with ns = 2 · sf + (1 if sym ≥ Nsymb). Port p is configured when p < 1, 2
or 4 for the context's port count. A used RE of subcarrier sc in a CRS
symbol is a CRS RE of configured port p of that group when
sc mod 6 = (shift(p) + cell_id mod 6) mod 6. Its index is m = floor(sc / 6),
0 to 2·NRB − 1.

CRS REs go out on ``crs`` in the order their bins arrived, as the 24-bit
CRS REs of section Ramp removal, with the port, m and the tag of the bin. One CRS RE is held back
in a register until the next CRS RE of the stream or the ``last`` bin of its
symbol reaches the write stage, so ``m_crs_last`` can mark the last CRS RE of
the symbol and antenna. A held RE leaves one cycle after its successor
reaches the write stage, or two cycles after the ``last`` bin does, whichever
comes first, unless its carrier is cleared before (see Clear and drain).

Data REs
--------

A symbol carries data when sym ≥ max(CFI, 1), where CFI is the context's
CFI field. In a data symbol, subcarrier sc carries data when all of the
following hold:

* RB floor(sc/12) is set in the context's RB bitmap (bit 0 is the lowest
  RB).
* sc is not a CRS RE of any configured port of the symbol. With 2 or 4
  ports this skips every sc with sc mod 3 = cell_id mod 3 in a CRS symbol.
* In a synchronization or broadcast symbol, sc is outside the central band
  c0 ≤ sc ≤ c0 + 71, where c0 = 6·NRB − 36.

Synchronization and broadcast symbols, with Nsymb as above:

========== ================== ===================================
signal     subframes          symbols
========== ================== ===================================
SSS (FDD)  0, 5               Nsymb − 2
PSS (FDD)  0, 5               Nsymb − 1
SSS (TDD)  0, 5               2·Nsymb − 1
PSS (TDD)  1, 6               2
PBCH       0                  Nsymb to Nsymb + 3
========== ================== ===================================

The central band is removed whole, including the reserved subcarriers of
the synchronization signals and, for an odd NRB, the halves of the two RBs
that straddle its edges.

Output order and fields
-----------------------

A carrier lane receives the data REs of its symbols in time order, and
inside a symbol by ascending sc. Both REs of an SFBC pair (3GPP TS 36.211,
section 6.3.4.3) and all four of an SFBC-FSTD group are therefore
consecutive beats, with the first data RE of each symbol opening a pair.

=================== =======================================================
field               value
=================== =======================================================
``m_re_data``       the mantissas of the stored RE of each antenna, antenna
                    0 low
``m_re_exp``        per antenna, e − 6 + s, with e the exponent of the
                    antenna's symbol and s the shift of its stored RE
``m_re_sc``         sc
``m_re_tag``        the symbol's tag from antenna 0, antenna field 0
``m_re_left``       the number of data REs of the symbol after this beat
``m_re_last``       high on the last data RE of the symbol
``m_re_est_slot``   2 bits per port, port 0 low (see below)
``m_re_eos``        low
=================== =======================================================

``m_re_est_slot`` of configured port p is the estimate slot of the latest
CRS symbol of p's group at or before the symbol, in the same subframe. It is
0 for a port that is not configured.

The end-of-subframe token of the ``bin`` stream is taken only from antenna 0
of its carrier (a token with another antenna field is dropped). It leaves on
``re`` with ``m_re_eos`` high, the token's tag and every other field zero,
after the last beat of every symbol that antenna 0 wrote before the token.
Up to 4 tokens per carrier can wait.

Read gating
-----------

The lane takes the oldest unread symbol of its carrier when every antenna
has written it and the estimates it waits for are done:

* A CRS symbol waits for its own estimates, whether it carries data or not.
* A data symbol waits, for each configured port group in which it lies
  between two CRS symbols, for the later of the two.

A data symbol after the last CRS symbol of a group (extrapolation) waits for
nothing more from that group, because its taps are earlier CRS symbols, which
the lane has already read. ``est_done`` pulses of a carrier arrive in
CRS-symbol order, so a symbol in effect waits for the latest CRS symbol that
it names. With all 14 symbols of a normal-CP subframe:

====== ============================== ===============================
ports  symbols                        wait for CRS symbol
====== ============================== ===============================
1, 2   1 to 3, 4                      4
       5, 6, 7                        7
       8 to 10, 11                    11
       12, 13                         none later
4      1                              1 and 4
       2 to 7                         8 (and 4 or 7 before it)
       8 to 10                        11 (and 8)
       11                             11
       12, 13                         none later
====== ============================== ===============================

With extended CP the CRS symbols of group 0 are 0, 3, 6 and 9, and those of
group 1 are 1 and 7. With one or two ports, symbols 1 and 2 wait for 3, 4
and 5 for 6, 7 and 8 for 9, and 10 and 11 for nothing later. With four ports,
symbols 2 to 6 wait for 7.

Each estimate slot of the carrier has an occupant record: the context and
symbol of the CRS symbol that took it last, a valid bit held while that
symbol is in the ring, and an estimate-done flag. The flag is cleared when a
CRS symbol takes the slot (its first bin reaches the write stage) and set by
the ``est_done`` pulse whose context, symbol and slot match the occupant. A
ring entry records, when it is opened, the slots it waits for, and it is
ready when each of them has a valid occupant of the entry's own context with
its flag set. A CRS symbol that an entry waits for is always at or behind
that entry in the ring, so the occupant found there is the one the entry
named. The readiness of the 8 entries is registered, and the lane starts a
symbol 2 cycles after the ``est_done`` that completed it.

The bound checker of the guard asserts that every ``est_done`` matches
exactly one occupant whose flag is clear, that a slot is taken only when its
older occupant has been read and no unread or unreleased entry names it, that
the counts never wrap, that the queue of held references never overflows and
that a release never finds it empty. A second checker,
``mqr_re_buffer_estimate_checker``, follows every symbol from the opening of
its ring entry to its release, derives the estimates it reads from its tag
and context by the rule of the interpolator, and asserts that no CRS symbol
takes a slot, and no ``est_done`` completes one, while a symbol that reads
the slot's older occupant is unreleased. The take is checked because it
starts the writes of the slot's bank in the CRS estimate store. The RE buffer checker asserts that the FFT never takes a
slot that its lane already holds, that the first bin of each symbol of a
lane finds a take of that lane open, and that a ring entry is opened only
after it has been read.

Worked case
~~~~~~~~~~~

One port, CFI 1, normal CP. Symbol 0 has no data and waits for its own
estimates. Symbols 1 to 3 lie between CRS symbols 0 and 4, so each names
symbol 0 as the present occupant of (0, 0) and symbol 4 as the next occupant
of (0, 1), and waits for the flag of (0, 1). When the leading lane has
written symbol 3, the guard predicts symbol 4, which takes (0, 1). The count
of references to the present occupant of (0, 1) (symbol 4 of the subframe
before, read long ago) is zero, so the FFT may take a slot for symbol 4. Its
first bin makes it the occupant, the three references move to the present
count, and its CRS REs reach the estimator. The ``est_done`` for symbol 4
sets the flag, symbols 1 to 3 leave in order, and symbol 4 follows. Had the
references to symbol 4 been counted against slot (0, 1) as it stood,
symbol 4 would never have been taken or estimated, the sample buffers would
have filled and every lane of both carriers would have overflowed.

Four ports, CFI 1, normal CP, with s0 = 2·(ctx mod 2) and s1 = s0 + 1:

======= ======================= =================================== ====================
symbol  waits for               names as present occupant           names as next
======= ======================= =================================== ====================
0       0                       (0, 0) itself
1       1, 4                    (1, s0) itself, (0, 0)              (0, 1)
2, 3    4, 8                    (0, 0), (1, s0)                     (0, 1), (1, s1)
4       4, 8                    (0, 1) itself, (1, s0)              (1, s1)
5, 6    7, 8                    (0, 1), (1, s0)                     (0, 2), (1, s1)
7       7, 8                    (0, 2) itself, (1, s0)              (1, s1)
8       8, 11                   (1, s1) itself, (0, 2)              (0, 3)
======= ======================= =================================== ====================

Symbol 1 leaves once symbol 4 is estimated. If the lane's sink is slow,
symbol 1 may still be unread when symbol 8 is predicted, and symbols 1 to 7
then hold 7 of the 8 slots. Slot (1, s1) has no reference to its present
occupant (symbol 8 of the subframe two before), so the FFT writes symbol 8
into the last slot, and symbols 2 to 7 leave after its ``est_done``.

At a subframe boundary, symbols 12 and 13 of the subframe before wait for
nothing later, so the reader takes them as soon as they are written, and the
new subframe's symbol 0 can be written behind them into the last free slot.

Throughput and latency
----------------------

The number of data REs of a symbol is counted at one RB per cycle when the
first antenna starts to write it, so a symbol is read with no setup. A mask
producer walks the RBs of the symbol at one per cycle and queues the data
mask of every RB that has data REs (4 entries). The reader issues one read
per cycle from the current mask. With ``m_re_ready`` high it delivers one RE
per cycle inside an RB, loses one cycle at each RB, and loses one cycle
whenever a write of the same carrier meets the read in its bank. Because the
write alternates between banks, the lane is never slower than one RE every
2 cycles inside an RB. The first beat of a symbol is valid 5 cycles after
the reader starts the symbol. An output queue of 4 beats absorbs backpressure.

Clear and drain
---------------

While ``cfg_input_en`` of a carrier is low, or in the cycle its epoch
changes, the carrier's ring, credits, tokens, estimate-slot records,
reference counts and held references, and reader are cleared and
``rb_slot_free`` of its lanes is low. A bin of the carrier that reaches the
write stage in such a cycle is neither written nor passed on as a CRS RE, and a CRS RE of the carrier held back for ``m_crs_last`` is
dropped. The rest of its symbol is dropped at intake, so nothing else would
release it. A beat already in the output queue is still delivered under the
AXI4-Stream rules (the lane drops it as stale).

``rb_busy`` of a carrier is high while a bin of the carrier is between
intake and the write stage, a CRS RE of the carrier is held back, its ring
holds a symbol, a take is open, a token waits or its output queue is not
empty. From the eighth consecutive cycle in which ``cfg_input_en`` of the
carrier is low, only a beat in its output queue keeps ``rb_busy`` high. The
bound checker ``mqr_re_buffer_drain_checker`` asserts this after each fall
of ``cfg_input_en``, until it rises again.

Testbench
---------

The unit testbench ``dv/rb/tb_rb_gate.sv`` (``rb_gate_unit`` in ``make
test``) drives ``mqr_re_buffer`` with one carrier and two antennas at
1.4 MHz. Its FFT takes every free slot and writes each symbol's 128 bins in
bit-reversed order, antenna by antenna. The parts of a bin are random values
of 16 to 24 bits, now and then at an edge of the 18-bit word shifted by 0
to 6, so that data REs of every shift occur. Each symbol has its own window
advance, drawn over the whole field, and each antenna its own exponent. In the scenarios
with an early take it takes antenna 0's slot for the next symbol of the
subframe as soon as the slot is free from bin 16 of the present symbol on,
as the shared FFT may once the present take has closed. In the
``boundary_early`` and ``short_boundary`` scenarios the take also crosses
the subframe boundary. During the last symbol of a subframe the FFT takes
the slot of the next subframe's symbol 0, and the end-of-subframe token
comes after the last symbol's bins and before the next symbol's, in the
order of the shared FFT (FFT specification, section Scheduling). Its CRS
estimator pulses ``est_done`` for each CRS symbol, in order, a random delay
after both antennas have delivered the symbol's last CRS RE, with the slot
of the CRS estimator's rule. Its interpolator takes beats while it holds
fewer than six, passes them on at a random rate (the sink's), and pulses
``est_release`` in the cycle after the last beat of a symbol passes. The
expected data REs of each symbol (section Data REs), the CRS symbols that
each symbol waits for (section Read gating) and the estimates that each
symbol reads (Interpolator, section Taps) are computed by the testbench from
the rules, not taken from the design. The testbench also forms the CRS RE and
the data RE of every bin it writes by the rule of section Ramp removal, with
a table of its own. Every beat is compared with the expected subcarrier,
``left``, ``last``, tag, ``est_slot``, data and exponent, every token with its
subframe, and the first beat of each symbol must leave after the
``est_done`` of every CRS symbol it waits for. Every CRS RE is compared with
that of the bin that its port and m name (section CRS handoff). The run fails
unless data REs of each shift were written and CRS REs were checked. When the
FFT takes a slot of antenna 0 for a CRS symbol, no data symbol that reads
the older occupant of the symbol's estimate slot may be unreleased.

The testbench keeps, for each estimate slot, the CRS symbol that antenna 0
last took for it and the cycle of its ``est_done``. At the first beat of
every symbol and at its release, each slot the symbol reads must hold the
CRS symbol that the symbol names, with its estimates done. Because a slot
changes only at a take, and a CRS symbol is taken once, the two points cover
every read in between. A symbol's release and the last CRS RE of each
antenna may come only once, and one that never comes hangs the run. The
bound checkers of the unit run with it, and a cycle watchdog ends a run that
hangs. The checker ``mqr_rb_ramp_checker`` forms steps 1 to 5 of the ramp
removal from the exact products, in the order given there, and asserts the CRS
RE, the stored word and that the stored shift is the smallest that fits. It
is bound in every testbench that binds the checkers.

The unit testbench writes only 1.4 MHz symbols, whose phases reach one table
entry in 16. A second testbench, ``dv/rb/tb_rb_ramp.sv``, drives
``mqr_rb_ramp`` alone with one bin per cycle. It first reads every entry of
the table and compares it with the rule above, computed in the testbench.
It then sends 400,000 bins with random FFT sizes (2,048 points for half of
them, so that every entry is used), window advances over the whole field
and parts of 16 to 24 bits or at a corner of the 24-bit word, and compares
each CRS RE and stored word with the C model. The run fails unless every
table entry, every quadrant and every shift was used and some CRS RE
saturated. The ramp checker is bound in it.

The ``boundary_early`` scenarios run over several seeds of the testbench's
own generator, so their stalls are the same in every simulator. In every
subframe but the last of an epoch, the sink stalls for 1,200 to 3,600
cycles, starting 0 to 400 cycles after the first beat of one of the
subframe's last five data symbols. At each take of a CRS symbol of antenna
0, the testbench records whether a symbol of the subframe before was still
being written, unread (its last beat not yet passed to the interpolator) or
unreleased. A scenario fails unless, over its seeds, the CRS symbols it
names were taken in those states, and an extended-CP one also unless the
guard held symbol 6 for 16 cycles or more with a slot free.

============================ ==================================================
scenario                     content
============================ ==================================================
one_port_slots               one port, CFI 1, slow sink: symbol 4 is written
                             into the last free slot while symbols 1 to 3 wait
                             for it
four_port_slots              four ports, CFI 1, slow sink: symbol 8 is written
                             into the last free slot while symbols 2 to 7 wait
                             for it
two_port_queue               two ports, estimates within 10 cycles, sink ready
                             20 % of the time, so estimated CRS symbols wait
                             behind data
boundary_stall               four ports, CFI 3, a 4,000-cycle sink stall,
                             symbol 0 written into the last free slot behind
                             the subframe before
port_change                  1, 2 and 4 ports in consecutive subframes, CFI 1
                             to 3, sparse and empty allocations, subframes 8 to
                             3 (PBCH and synchronization symbols in subframes 0
                             and 5)
drain_waiting                four ports, the input enable dropped in the middle
                             of a symbol while data symbols wait for symbol 8,
                             then two subframes in a new epoch
extended_one_port            extended CP, one port, slow sink: symbol 3 written
                             into the last free slot
extended_four_port           extended CP, four ports, late estimates: symbol 7
                             written into the last free slot while symbols 0 to
                             6 hold the rest
release_hold                 one port, CFI 1: the last beat of symbol 13 is
                             held in the interpolator for 20,000 cycles, and
                             symbol 7 of the next subframe, which refills the
                             slot of the symbol 7 that symbol 13 reads, must
                             wait for its release
short_subframes              four ports with 9, 8, 12 and 3 downlink symbols
release_hold_early           release_hold with early takes, so that symbol 7 is
                             predicted while symbol 6 is still being written
two_port_queue_early         two_port_queue with early takes
four_port_early              four ports, estimates within 40 cycles, sink ready
                             25 % of the time, early takes over four subframes
boundary_early_one_port      one port, CFI 1, early takes across the boundary,
                             three subframes and three seeds: symbol 0 taken
                             while the last symbol is written, symbol 4 while
                             the subframe before is unread
boundary_early_two_port      the same with two ports, CFI 2
boundary_early_four_port     the same with four ports, CFI 1: symbol 0 taken
                             while the last symbol is written, symbols 1 and 4
                             while the subframe before is unread
boundary_early_ext_one_port  extended CP, one port: symbol 0 taken while the
                             last symbol is written, symbol 3 while the
                             subframe before is unread, and symbol 6 held by
                             the guard with a slot free
boundary_early_ext_two_port  the same with two ports, CFI 2, over two seeds
boundary_early_ext_four_port the same with four ports, and symbol 1 also taken
                             while the subframe before is unread
boundary_early_drain         four ports, CFI 2, three epochs of two subframes
                             and two seeds: each epoch but the last is drained
                             at the end of a drawn subframe, during its last
                             symbol or up to 200 cycles after its token, and at
                             least one drain must come with the next subframe's
                             symbol 0 already taken
short_boundary_three         four ports, a subframe of 3 symbols before a full
                             one, the last beat of symbol 2 held for 4,000
                             cycles: the guard refuses the next symbol 0,
                             predicted while symbol 2 is written, until the
                             release
short_boundary_nine          the same after 9 symbols, with symbol 8 held: the
                             guard holds the next symbol 4, which refills the
                             slot that symbol 8 extrapolates from
short_boundary_twelve        the same after 12 symbols, with symbol 11 held:
                             symbols 7 and 8 of the next subframe must be taken
                             while symbol 11 is unreleased
four_port_outside            four ports, CFI 1, estimates 2,400 to 2,800 cycles
                             after the last CRS RE: symbol 8 must wait outside
                             a ring that holds symbols 0 to 7
============================ ==================================================

A scenario that is meant to fill the buffer fails unless the named symbol is
written while 7 slots are held. ``release_hold`` and ``release_hold_early``
fail unless the FFT is waiting to take symbol 7 of the next subframe when
symbol 13 is released, and a scenario with early takes fails if it made
none. ``short_boundary_three`` and ``short_boundary_nine`` fail unless the
FFT is waiting on the named symbol at the release and the guard held it for
16 cycles or more with a free slot. ``four_port_outside`` fails unless the
FFT waited for symbol 8 while all 8 ring entries were held. The testbench
stops the mutant m09, whose extended-CP CRS symbols of group 0 never receive
their estimates, by its watchdog.

With 14 downlink symbols the next subframe's symbols 7 and 8 are never taken
while a symbol of the subframe before is unread or unreleased. While symbol
13 is unread, it and symbols 0 to 6 fill the ring. Once it is read it still
names slot (0, 2), which symbol 7 refills, so the guard holds symbol 7 until
its release, and symbol 8 comes after symbol 7. With extended CP, symbols 10
and 11 keep symbols 6 and 7 out the same way. Only after a subframe whose
last symbol reads none of slots (0, 0) to (0, 2), such as one of 12 symbols
with normal CP, can they be taken while that symbol is unreleased, which
``short_boundary_twelve`` shows.

With four ports symbol 8 waits outside a full ring only while symbols 0 to 7
of its own subframe hold it. Symbol 0 carries no data, so it holds its slot
after the symbol before it has been read only until its estimates are done.
Had the symbol before it not been read, that symbol and symbols 0 to 6 would
fill the ring and symbol 7 would wait first. Symbol 8 therefore waits first
only when the estimates of symbol 0 come more than seven symbols after its
last CRS RE, far beyond the latency of the CRS estimator (section Completion
and latency of the CRS estimator). ``four_port_outside`` reaches it with
estimates that late, and the top-level tests cannot.
