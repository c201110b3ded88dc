Top-level verification
======================

The top-level testbench (``dv/tb/tb_top.sv``) drives the shipped wrapper of
one build, ``mqr_rx_small`` with ``MQR_BUILD_SMALL`` or ``mqr_rx_large`` with
``MQR_BUILD_LARGE``, from four models: a transceiver per carrier, the
software on AXI4-Lite, an LLR sink standing for the turbo decoder, and a C
transmitter reached over DPI. Expected values come only from the
transmitter's records and from this specification, never from the design.
The same sources run on the simulator and under Verilator: ``make
test-verilator`` runs every test of ``dv/run_tests.sh``, the unit
testbenches included, and the search cases of ``make search-ci`` under
Verilator (``dv/verilator.sh``), with the seeds and cycle budgets of the
simulator's runs. ``VERILATOR_TESTS`` narrows it to the named tests of the
runner. The random plans differ between the two simulators, because their
``$urandom`` streams differ.

Transmitter
-----------

The transmitter (``dv/tx``) builds downlink subframes of 3GPP TS 36.211 for
any bandwidth and either cyclic prefix: PSS and SSS (section 6.11) in
subframes 0 and 5, CRS of one, two or four ports (section 6.10.1), random QPSK
on the PBCH REs of subframe 0 and on the control region, and PDSCH of random
bits on the allocated RBs with the mappings of section 7.1. PDSCH is sent on
one port, by SFBC on two ports or by SFBC-FSTD on four (section 6.3.4.3), or
by spatial multiplexing of one to four layers (section 6.3.4.2). Closed loop
uses the codebooks of two and four ports (tables 6.3.4.2.3-1 and
6.3.4.2.3-2) with the PMI mapping of 3GPP TS 36.213, section 7.2.4, so two
layers on two ports take codebook index PMI + 1. Open loop uses large-delay
CDD, ``W(i)·D(i)·U`` of section 6.3.4.2.2, with i counting the PDSCH REs of
the subframe in output order. The layers are filled from one or two
codewords as section 6.3.3.2 maps them, each codeword with its own
modulation. The transmitter refuses a combination of scheme, ports, layers
and PMI that the descriptor does not allow.

The PDSCH of each port is scaled so that its EPRE is ρ_A or ρ_B times the
CRS EPRE of that port (3GPP TS 36.213, section 5.2, and the amplitude scaling
of 3GPP TS 36.211, section 6.3.5). The 1/√2 of the transmit-diversity
precoder is therefore taken back, so a two-port SFBC RE carries each symbol
at the CRS amplitude when P_A is 0 dB, as the interpolator specification
assumes. A spatial-multiplexing RE is sent with √N times the precoding
matrix of 3GPP TS 36.211 for N ports, because every row of that matrix has a
power of 1/N, so every port carries its PDSCH at ρ_A or ρ_B times its own
CRS EPRE in every scheme. The transmitter counts the I and Q parts of its
samples that clip to 16 bits, and every top-level test prints a count that
is not zero.

A subframe can also be sent with a sparse control region and at a level of
its own. A sparse control region holds the CRS and the PCFICH alone, and its
other REs stay empty. The PCFICH takes the four REGs of symbol 0 that 3GPP
TS 36.211 gives it (sections 6.2.4 and 6.7.4) and carries random QPSK on
port 0, as the full control region does. The level is added in dB to the
transmit signal of the subframe and is not part of the true channel.

For every subframe the transmitter records each PDSCH RE in output order
(symbols in time order, REs by ascending subcarrier, layers in order) with
its bits, and the number of RE groups of each symbol. A self test
(``dv/tx/mqr_tx_selftest.c``) demodulates the transmitter's own noiseless
output with an independent floating-point receiver and checks the records,
the CRS positions, the PSS root and spot values of the modulation tables.
Spatial multiplexing is decoded there by zero forcing over the unitary
channel below, and the self test also checks that every legal precoder has
orthogonal columns of power 1/υ, hand-computed entries of the codebooks, the
open-loop cycling and the layer-to-codeword table. For a sparse control
region with CFI 3 it checks, with one port and with two, that symbol 0 holds
exactly the CRS and the 16 PCFICH REs, that symbols 1 and 2 are empty, and
that a subframe pushed 3 dB higher arrives 3 dB higher.

Channel
-------

Each receive antenna sees every transmit port through its own tapped delay
line. Tap delays are whole samples at 30.72 Msps, so the profile lies inside
the normal cyclic prefix of 144 samples.

===== ============ ==========
tap   delay (Ts)   power (dB)
===== ============ ==========
0     0            0.0
1     2            -1.0
2     6            -2.0
3     12           -3.0
4     24           -8.0
5     48           -17.2
6     80           -20.8
===== ============ ==========

The tap powers are normalized to a total of one for each antenna pair. Each
tap fades as a sum of 12 sinusoids with random arrival angles and phases at
the given Doppler frequency (300 Hz for the accuracy condition), and the
gains are updated every 32 samples. The flat fading profile is tap 0 alone,
fading the same way. The flat profile has one fixed
unit-magnitude gain per antenna pair with a distinct phase. Two more flat
profiles serve spatial multiplexing. In the rank-one profile every receive
antenna sees the same gains, so the channel matrix has rank one. In the
unitary profile the gain of antenna r and port p is
``e^(j2π(0.13·r + 0.37·p + 0.05 - (r·p mod R)/R))`` for R receive antennas,
a DFT matrix with phases on its rows and columns, so the columns (R ≥ ports)
or the rows (R < ports) are orthogonal. Note that the flat profile itself has
rank one.

After the channel come the carrier frequency offset, the sample-clock drift
(a 16-tap windowed-sinc interpolator with 256 phases) and complex white
noise. The SNR is the ratio of the CRS EPRE to the noise energy per RE at
each receive antenna. The samples are then scaled so that a signal of four
unit-power REs per subcarrier would have an RMS 12 dB below full scale,
rounded and saturated to 16 bits.

The transmitter also gives the true channel of every port, receive antenna,
symbol and subcarrier, as a receiver with the nominal window sees it after
ramp removal: each tap gain averaged over the useful part of the symbol as
the channel applied it, the tap delays, and the delay that the drift has
added at the centre of the window. The carrier offset is left out, because
tracking removes it. On a static channel the LS estimates of the
transmitter's own samples match it to within 10^-13.

Testbench
---------

The transceiver presents one sample per sample period (10 cycles at 20 MHz)
on every lane of a carrier in the same cycle. A sample not accepted before
the next one is due is an input overflow, and fails the test unless the test
has disabled the input or reset the block. The frame offset is taken from
the index of the first sample accepted after the input enable, since the
sample counter is 0 until then.

Subframe 0 of every plan carries no traffic, so the stream of a test begins
5,120 samples ahead of subframe 1. The transmitter draws the samples ahead of
that point and drops them, so the signal is the same as from sample 0. The
cell searches, ``large_throughput`` and ``large_accuracy`` start their stream
at sample 0.

The software model configures each carrier, loads the timing directly or from
a cell search, pushes every descriptor half a subframe before its subframe
starts (at once where that point has passed), and sets the receive enable
before the first received subframe. The enable must be written at least 4,096
samples ahead of that subframe, and a later write fails the test. After the
early start the bring-up takes under 300 samples. A bring-up after a reset or
a drain starts reception at the first subframe that begins at least 40 % of a
subframe later. An interrupt service process reads ``IRQ_PENDING``, counts
each source and clears it by a W1C write, with a latency of 200 to 500
cycles. The AXI4-Lite model checks that a response holds until accepted.

In the basic, drain and large tests the software model reads ``LANE_STATUS``
of every lane of a receiving carrier once per subframe and at the end of the
run. Under the nominal sample rate ``OVERFLOWS`` must be 0. Once samples have
been accepted, ``PEAK`` must lie between 1 and the FIFO depth of 32 and must
not fall below an earlier reading while the input enable stays set. With the
input enable clear, after a drain or a reset, ``PEAK`` must read 0. The
overflow test also requires ``PEAK`` to read 32 once a drop has been counted,
because a sample is only dropped when the FIFO is full, and to keep that
value through the write that clears ``OVERFLOWS``.

The LLR sink drops ``tready`` on a random 10% of cycles and checks, for every
beat:

* that ``tvalid`` and the beat hold while ``tready`` is low,
* carrier, subframe, symbol and layer in ``tuser`` against the next expected
  beat of that carrier, so every recorded RE yields exactly one group, in
  order,
* ``tkeep`` and the zero bytes beyond the modulation order, ``tlast`` on the
  last beat of each carrier symbol, and that no LLR is -128,
* that carriers interleave only at group boundaries,
* the LLR signs against the transmitted bits, a positive LLR meaning bit 0.

Sign errors are counted per modulation. A noiseless test allows none. A test
on the multipath profile at 40 dB SNR and 5 Hz Doppler allows none for QPSK,
a rate of 10^-4 for 16QAM, 10^-3 for 64QAM and 3·10^-2 for 256QAM, because
the interpolation is linear between CRS six subcarriers apart and a faded
subcarrier between two CRS can still be misjudged. LLR values are not compared with the
C model at the top level, because it offers no end-to-end function.

For every subframe the testbench records the cycle of its last input sample
and of its last LLR, fails the test if the difference exceeds 30,720 cycles
(the specification's latency limit), and reports the largest difference.
Every test ends at its cycle budget, and a test that reaches it fails. A
budget of ``dv/run_tests.sh`` is about 25 % above the cycles of the test's
passing run, so a hung run ends soon after the point where it should have
finished. Every test starts the receiver from a random state and checks that
each ready and valid output is low in every cycle that follows a clock edge
in reset.

Tests
-----

``make test`` runs ``dv/run_tests.sh`` (``make test-suite``) and the search
runs of ``make search-ci`` (section Search measurement). The runner runs
every test on its fixed seed in parallel, the longest first, and prints one
line per test and a final count. Tests that are expected to fail are listed with a reason in the
runner, are reported as known issues and do not fail the run. The runner
lists one, ``drift_pos_multipath``.

================= ======= ======================================================================
test              build   content
================= ======= ======================================================================
tx_selftest       (C)     the transmitter against an independent float receiver
interp_unit       (unit)  the interpolator alone over an estimate store of the bench, for one,
                          two and four ports, normal and extended CP and NSYM 11: every
                          estimate of every tap read once per symbol and nothing else, the
                          channel values, exponents and noise word of every beat against the
                          model, the largest component of every antenna in [2^16, 2^17) unless
                          its exponent is held at its lower bound, both the exponent carry and
                          that hold reached, output stalls, a rate of at least one RE every
                          four cycles (3.25 with one or two ports) and the latency of 19 cycles
                          plus one per read beyond the first (Interpolator, section Flow
                          control, drain and latency)
crs_unit\*        (unit)  ``crs_unit`` (one carrier, two antennas) and ``crs_unit_large`` (two
                          and four): the CRS estimator alone, every estimate, exponent, noise
                          word, loop statistic and power sum against the model, with a cell ID
                          change after a drain and with the carrier enabled, full-scale
                          inputs, and one, two and four ports (CRS estimator specification,
                          section Testbench)
crs_taps_unit     (unit)  the CRS taps package of the checkers and benches against the C model
                          for both CP types, every downlink length, context, symbol and port
                          group, and against the examples of the Interpolator section Taps
                          and the RE buffer section Read gating
numpy_selftest    (NumPy) the floating-point model against direct formulas (section Accuracy
                          measurement)
sss_unit          (unit)  the SSS detector alone on the 1.92 Msps stream of the transmitter at
                          1.4 MHz, four antennas: FDD and TDD with both CP types, a wrong root,
                          offsets beyond the fine estimate on both sides, a cell near full
                          scale, a clipped interferer, H of 1, 2 and 12, an abort, a restart
                          and an empty list; cell ID, CP type and frame time against the
                          transmitter and every result against the model (SSS detector
                          specification, section Testbench)
pss_unit          (unit)  the PSS searcher alone on a transmitted PSS over two antennas: aborts
                          and a restart before and during the first half-frame, the candidate
                          ranks and ``pss_done`` after the last, every correlator output and
                          every candidate against the model
fft_unit\*        (unit)  ``fft_unit`` with the large build's parameters and ``fft_unit_small``
                          with the small build's: every symbol of 19-bit samples against a
                          double-precision DFT and the model, an SQNR of at least 110 dB for
                          OFDM-like symbols of every bandwidth and 60 dB for random input, the
                          saturation count and the token order (FFT specification, section
                          Testbench)
rb_gate_unit      (unit)  the RE buffer alone with one carrier and two antennas at 1.4 MHz: data
                          REs of every shift from 0 to 6, read gating, the estimate guard and
                          its held references, takes of the next slot while the present
                          symbol is written, also across the subframe boundary with 1, 2 and 4
                          ports, both CP types, sink stalls drawn from several seeds and
                          drained epochs between, and the estimates every symbol reads (RE
                          buffer specification, section Testbench)
rb_ramp_unit      (unit)  the ramp removal alone, one bin per cycle: every entry of its table
                          against the rule of the RE buffer section Ramp removal, then 400,000
                          bins of every FFT size and window advance, with parts of 16 to 24
                          bits and at the corners of the 24-bit word, each CRS RE and stored
                          word against the model; every table entry, quadrant and shift must
                          be used and some CRS RE must saturate
eq_gram_unit\*    (unit)  ``eq_gram_unit`` (four antennas, four layers) and
                          ``eq_gram_unit_small`` (two and two): the precoding and Gram stages
                          against ``dv/eq_gram/gram_ref.c``, a reference written from the
                          equalizer specification, over 4,000 cases
eq_solve_unit\*   (unit)  ``eq_solve_unit`` (four layers) and ``eq_solve_unit_small`` (two): the
                          MMSE solver against the model bit for bit and against a
                          double-precision solution, with resets as an epoch change gives them:
                          every noiseless point within 0.504 + 0.0029·κ LSB of the exact
                          solution of its words (κ up to 4), and 1,500 REs built from channel
                          and data words as the ``ch`` stream carries them within 0.53 LSB of
                          the exact zero-forcing solution of those words (Equalizer: spatial
                          multiplexing, section Error budget)
eq_rate_unit\*    (unit)  ``eq_rate_unit`` (four antennas, four layers) and
                          ``eq_rate_unit_small`` (two and two): the MMSE RE rate, order and
                          latency at the equalizer's ports (Equalizer, section Rates and
                          ordering); both are known issues
eq_unit\*         (unit)  ``eq_unit`` (four antennas, four layers) and ``eq_unit_small`` (two
                          and two): the equalizer alone, every ``eq`` beat against the model
                          bit for bit with its sideband, order, latency and pace, for every
                          mode, codebook entry and layer count, with drains, resets, stalls
                          and extreme words (section Equalizer unit bench)
ctrl_large        (unit)  the control unit alone with the large build's parameters against a
                          cycle-level reference model. Every row of the table of concurrent
                          requests of the external interface is driven in the cycle that it
                          names, its outcome is read back, and a cover counter of the row must
                          be hit (Control unit, section Testbench). No other test reads
                          ``SEARCH_OVERRUNS`` or the ``OVERRUN`` and ``FAILED`` bits after
                          a lost instant
ctrl_small        (unit)  the same with the small build's parameters, without the row of
                          requests of both carriers
model_selftest    (C)     the stand-alone checks of the C model (``mqr_model_selftest.c``,
                          section Reference model)
basic_single      small   timing loaded directly, single port, QPSK to 256QAM, one partial
                          allocation
basic_sfbc        small   the same with two-port SFBC
power_offset      small   basic_sfbc with P_A of -3 dB (code 2) and P_B code 2, so that the PDSCH
                          lies below the CRS power
flat_noiseless    small   flat noiseless channel, SFBC, every modulation, no sign error allowed
flat_points       small   flat noiseless channel at cell 0 (a CRS on the lowest subcarrier), one
                          port, two-port SFBC and four-port SFBC-FSTD at every modulation, the
                          window backoff turning over 0, 16, 72 and 144 samples; every equalized
                          point within one LSB of its transmitted point, the worst reported
flat_backoff      small   the same at cell 503 (a CRS on the highest subcarrier), with the
                          backoffs in another order
sparse_control    small   flat noiseless channel at cell 150, CFI 3, every RB, a control region
                          of CRS and PCFICH alone; two-port SFBC and one port at 16QAM to
                          256QAM, four subframes at the level of the flat tests and four at
                          levels that put symbol 0 just below the top of the FFT window; no
                          sign error, every equalized point within one LSB of its transmitted
                          point, ``FFT_SAT`` equal to the saturated symbols on the ``bin``
                          stream, and symbol 0 of every subframe at the upper level within
                          0.5 dB of the top of the window (see below)
``headroom_*``    both    ``headroom_sfbc4`` (small) and ``large_headroom_sfbc4`` (large): flat
                          noiseless channel at cell 400, four-port SFBC-FSTD of 256QAM with
                          P_B 0: 34 RBs at P_A 0 dB, RB 60 alone with CFI 3 and NSYM 10, 34 RBs
                          at P_A -1.77 dB, RB 60 alone at P_A +2 dB; no sign error, every
                          equalized point within one LSB, no transmitted component clipped at
                          16 bits. ``headroom_multipath`` (small): one port at P_A -6 dB and
                          P_B 3, 64QAM on every RB, a noiseless static channel of five equal
                          paths one sample apart, three subframes 2 dB apart with the CRS
                          symbols of the first within 0.5 dB of the top of the FFT window; no
                          sign error, ``FFT_SAT`` equal to the saturated symbols on the ``bin``
                          stream; the window positions, FFT marks, saturated CRS estimates and
                          point errors printed
power_*           both    power_schemes (small) and large_power_schemes (large): noiseless flat
                          channel, two and four ports, every RB, 256QAM, subframes of
                          closed-loop spatial multiplexing with PMI 0 to 3 beside transmit
                          diversity at the same P_A and P_B, NSYM 6, CFI 1; every layer point
                          judged by the rule of section Error budget, no sign error, no
                          transmitted part clipped.
                          power_layers and large_power_layers: the same over one to four
                          layers, closed and open loop and P_A up to +3 dB
large_power_ramp  large   carrier 0, four receive antennas, a noiseless unitary channel, 256QAM
                          on every RB, NSYM 14, BACKOFF 4 and LLR_SCALE 1: six four-port
                          subframes whose input falls by 1.2 dB per subframe from 3,400 rms per
                          component (closed loop with 3 layers at P_A +3 dB, open loop with 4
                          and 2 layers, closed loop at PMI 9 and 13 at P_A 0 dB), then, at
                          levels between those, open loop with 2 layers at P_A +3 dB and P_B 0
                          on two and then four ports, open loop with 4 layers of 64QAM and
                          256QAM at P_B 1 while the sink drops ready on 25 % of its cycles, and
                          closed loop with 3 layers at PMI 8; every subframe's input within
                          0.25 dB of its level and below a peak of 30,000, every layer point
                          judged by the rule of section Error budget, no sign error, no
                          transmitted part clipped, no input overflow, and the worst point of
                          every subframe printed
large_power_full  large   carrier 0, four receive antennas, a noiseless unitary channel, P_A
                          +3 dB, 256QAM on every RB, NSYM 14, BACKOFF 4, LLR_SCALE 1, GAIN 4096,
                          LOOP_GAIN 0xFFFF: twelve four-port subframes of closed loop with 3
                          layers (PMI 3 twice, 10, 2 and two drawn at random) by turns with open
                          loop with 4 or 2 layers, at CFI 1 and 2 and P_B 0 to 3, six at 3,500
                          rms per component and six aimed at 6,000 rms, each lowered where its
                          peak would pass 30,000; every subframe's input within 0.05 dB of its
                          planned level and at most 30,000, every layer point judged by the
                          rule of section Error budget, no sign error, no transmitted part
                          clipped, no input overflow
zero_channel      small   GAIN 0 with two- and four-port cells, transmit diversity, closed- and
                          open-loop spatial multiplexing, 16QAM to 256QAM on every RB: every
                          LLR and SINR 0 and MEAS_SINR 0; large_zero_channel, the same on the
                          large build, runs only when named
trk_acq_*         small   one port, 16QAM on every RB, noiseless flat channel, initial frequency
                          word 0. trk_acq_freq: +1,688 Hz with the frequency loop alone
                          (LOOP_GAIN 0xFF62), TRK_FREQ equal to the initial word through the
                          acquisition subframe and within 5 Hz of the offset from the
                          correction on, no sign error after the acquisition subframe;
                          trk_acq_freq_neg the same at -4,475 Hz with 0x4162. trk_acq_slip_pos:
                          +7,441 Hz with the timing loop alone (0x41FF), backoff 0, no drift,
                          four subframes, at most one slip; trk_acq_slip_neg the same at
                          -7,380 Hz with backoff 144
stall_overrun     small   the LLR sink holds tready low for 300,000 cycles from a quarter into
                          subframe 2, so each lane drops a run of about 14,700 samples, with
                          both loops on (0x4162); every granted group in order, no drop from
                          the start of subframe 5, no sign error in subframes 5 and 6, and
                          every group of subframe 6 out after the input stops at its last
                          sample
srch_*            both    srch_drain_sweep (small) and large_srch_drain_sweep (large): carrier 0
                          at the nominal rate with no search, drained 150 to 360 cycles after
                          the enable, one round per cycle, then drains over a settled chain
                          with the enable set again as soon as the carrier is idle and a PSS
                          search running; large_srch_switch: both carriers, no search, and
                          SEARCH_CFG's carrier switched 400 times every 150 to 290 cycles; the
                          front end's checker and the srch comparison with the model
search_level      small   a search alone of a noiseless four-port cell 226 on a flat channel with
                          random allocations at P_A up to 0 dB, about 800 rms per component at
                          GAIN 4096, one half-frame, THRESHOLD 255; the first candidate on the
                          cell's root, SSS_RESULT cell 226 with normal CP and the frame time
                          within 16 Ts, against the model; search_level_low, the same at GAIN
                          1024, runs only when named
pss_abort_unit    (unit)  the PSS searcher on noise at THRESHOLD 0 and one half-frame sends eight
                          candidates and then pss_done, against the model, and a second search
                          aborted in the cycle of its eighth candidate sends no pss_done and no
                          candidate after the abort
unscheduled       small   five empty-allocation subframes between scheduled ones, more than the
                          four contexts, then 64QAM on the six central RBs of subframe 0, whose
                          symbols take FFT occupancy terms 2 and 5, and 11 in empty subframes
late_descriptor   small   one descriptor pushed after its subframe started, then on-time ones;
                          one underrun and one late drop exactly
ahead_stall       small   a drain before reception, a descriptor ahead of a subframe that has
                          none (skipped, no underrun), output stalls of 40, 300 and 600 cycles
port_change       small   one, two, four, two and one CRS ports in consecutive subframes
crs_edge_low      small   cell 0, CRS on the lowest subcarrier
crs_edge_high     small   cell 503, CRS on the highest subcarrier
reset_traffic     small   reset with LLRs in flight, a read in the first cycle after reset, reset
                          values, then reception again
drain             small   input enable cleared with LLRs in flight, epoch and queue, idle and its
                          interrupt, then reception again from an initial frequency word 3 kHz
                          off, with ``TRK_FREQ`` within 50 Hz of the offset after acquisition
overflow          small   a burst of one sample per cycle, the overflow count, its interrupt and
                          clearing write, and correct subframes after it
search_lock       small   cell search at 20 dB SNR and 2 kHz offset over one half-frame, result
                          loaded after 3,000 cycles, three subframes received; after the search
                          and again after reception ``SEARCH_STATUS`` must read ``PSS_DONE``
                          and ``DONE`` alone, ``SEARCH_OVERRUNS`` 0 and no lane an overflow
timing_slip       small   sample clock 10 ppm off with both loops on over a flat channel, the
                          window slips within one of the drift in samples
slip_multipath    small   the same drift over the multipath channel, where the timing loop also
                          follows the mean delay, at least one window slip
cfo_half_spacing  small   7 kHz offset with an initial frequency word of 0
burst_boundary    small   two-port SFBC with bursts of four samples at the start of reception and
                          across two subframe boundaries, so that group heads reach the tracking
                          unit back to back
reset_fft         small   reset part way through the bins of an FFT symbol, then a write, a read
                          of ``CELL_CFG``, a sample on every lane and ``tready`` high on the LLR
                          output in the first cycle after reset, the reset values, no beat on
                          any internal stream before the input enable, and reception again
reset_llr_hold    small   the same with the reset while the sink holds ``tready`` low after the
                          first beat of a two-layer group
drain_fft         small   drain part way through the bins of an FFT symbol, which must still
                          leave whole, then enable writes and ``STATUS`` reads back to back,
                          with a sample waiting on every lane and ``tready`` high on the LLR
                          output, until an enable is accepted. An enable is refused only while
                          ``IDLE`` reads 0, ``IDLE`` reads 1 only after the symbol has left, no
                          sample is taken before the enable, and no stream carries a beat of
                          the carrier while it is idle. At most the rest of a group already on
                          the bus follows the drain. Then reception again
drain_llr_hold    small   the same with the drain while the sink holds ``tready`` low after the
                          first beat of a two-layer group, whose second beat alone must follow
drain_sweep\*     small   ``drain_sweep``, ``drain_sweep2`` and ``drain_sweep3``, five drains
                          each at swept delays: the drain write 0 to 9 cycles after a sample is
                          accepted, the first ``IDLE`` poll 0 to 500 cycles after the drain, the
                          enable write 0 to 9 or 1,000 cycles after ``IDLE`` is read, and the
                          timing writes 0 to 9 cycles after the first sample, from an initial
                          frequency word exact or 3 kHz off, with ``TRK_FREQ`` within 50 Hz after
                          each acquisition
search_reset      small   reset during a PSS search and again during an SSS detection, each
                          followed by the first-cycle accesses and the reset values, then a
                          search at 20 dB SNR that must find the cell (cell ID, CP type, frame
                          time within ±16 Ts), with the SSS detector compared against the model
search_drain      small   the same with drains, each followed by the enable accesses of
                          drain_fft and an abort that must leave the search not busy
large_basic       large   two carriers of two-port SFBC on different cells, aligned
large_drain       large   drain of carrier 1 while carrier 0 is received and checked throughout
large_reset       large   reset with both carriers receiving (two-port SFBC on carrier 0, one
                          port on carrier 1), LLRs of both in flight, a descriptor queued and
                          contexts in use, then a read, a write and a sample on every lane in
                          the first cycle after reset, the reset values of the registers, and
                          reception again on both carriers
large_drain_fft   large   drain_fft on carrier 0 while carrier 1 is received and checked
                          throughout
large_drain_hold  large   drain_llr_hold on carrier 1 while carrier 0 is received and checked
                          throughout
large_slip        large   both carriers on one sample clock 10 ppm off with both loops on, over a
                          flat channel, the window slips of each carrier within one of the drift
                          in samples
``drift_*``       small   ``drift_pos_flat``, ``drift_neg_flat``, ``drift_pos_multipath`` and
                          ``drift_neg_multipath``: sample clock 20 ppm slow with a +13.5 kHz
                          offset, or 20 ppm fast with -13.5 kHz, 16QAM, both loops on, over the
                          flat or the multipath channel; the signed sum of the model's slips
                          within one sample of the drift from CRS symbol 0 of the subframe
                          after the acquisition subframe, where the timing loop takes its
                          reference, and of those after the fourth subframe within one sample of the
                          drift since then, and ``TRK_SLIPS`` equal to the number of the
                          model's slips
``large_drift_*`` large   the same four tests on both carriers of the large build, on one
                          sample clock, with carrier 1 200 Hz below carrier 0
mmse_cl2          both    closed loop on two ports, one layer at PMI 0 to 3 and two layers at
                          PMI 0 and 1, over the unitary profile at 30 dB SNR
mmse_cl4          both    closed loop on four ports: one and two layers at PMIs whose
                          effective channel over two antennas is well conditioned (small), one
                          to four layers at six PMIs (large)
mmse_ol           both    open loop on two ports and on four ports, two layers (small) or two
                          to four layers (large)
mmse_multipath    both    closed and open loop over the multipath profile at 40 dB SNR and 5 Hz
                          Doppler
mmse_port_change  both    single port, SFBC, two-layer closed loop, SFBC-FSTD, open loop, SFBC,
                          closed loop on four ports and single port in consecutive subframes
mmse_rank_one     both    two to four layers over the rank-one profile at 30 dB SNR after a
                          one-layer reference subframe
mmse_flat_points  both    closed and open loop, every layer count of the build, over the
                          noiseless unitary profile; every layer of every equalized RE judged
                          by the rule of section Error budget
mmse_latency      large   both carriers aligned, four ports, four layers of 256QAM on both
                          codewords, the latency of every subframe printed
mmse_ol3          large   open loop on four ports with three layers, 16QAM on codeword 0 in
                          one subframe and on codeword 1 in the other, over the unitary profile
                          at 30 dB SNR
slip_later        small   sample clock 80 ppm slow on a flat channel at 40 dB, the timing loop
                          proportional only (``LOOP_GAIN`` 0xF062), 12 central RBs, so that
                          later slips land on symbols 10, 3, 7 and 0; ``TRK_SLIPS`` equal to
                          the model's slips and their sum within one sample of the drift
slip_earlier      small   the same 80 ppm fast, with earlier slips
drain_quiet       small   a drain during an empty-allocation subframe with no LLR in flight;
                          ``CTRL``, ``EPOCH``, an empty queue, ``IDLE`` with every context free,
                          its interrupt and a FIFO peak of 0, then reception again
large_doppler\_\* large   ``large_doppler_flat`` and ``large_doppler_multipath``: four-port
                          SFBC-FSTD, 16QAM, at 300 Hz Doppler over the flat fading or the
                          multipath profile at 40 dB SNR on both carriers; the interpolated
                          channel of each port group against the transmitter's true channel,
                          which must lie nearer than the most recent CRS symbol alone (see
                          below)
gating_1port      small   one port, the LLR sink held low from the first RE that the lane takes
                          of symbol 8, 9, 10 or 11 of one subframe until the RE buffer is full,
                          across four subframe boundaries, so that CRS symbol 4 of the next
                          subframe waits outside a full buffer behind the previous subframe's
                          unread symbols; at least one stall must leave symbol 4 outside,
                          every LLR against the model, no input overflow
gating_4port      small   the same on four ports with SFBC-FSTD, the stalls from symbols 12,
                          13, 13 and 13, so that symbol 7 and then CRS symbol 8 wait outside a
                          full buffer while data symbols 2 to 7 wait for symbol 8; at least
                          one stall must leave symbol 7 or 8 outside
stall_reuse       small   one port at cell 101, QPSK: the LLR sink held low from the RE of symbol
                          13 with 38, 40 or 42 REs behind it, in three subframes, until the next
                          subframe's CRS symbol 7, which takes slot 2 that symbol 13 extrapolates
                          from, is estimated or 1,000 samples after its input ended; at least one
                          stall must leave the read of CRS index 199 of slot 2 for symbol 13
                          unissued when that input ends, and the taps of every RE must read the
                          estimates of the CRS symbols they name
stall_reuse_4port small   the same on four ports with SFBC-FSTD at cell 98, where ports 0 and 1
                          read slot 2 and ports 2 and 3 the slot pair of their own context
stall_backlog     small   one port at cell 101, QPSK: the LLR sink held low from the RE of symbol
                          12 with 300 REs behind it until 350 samples before the end of the
                          next subframe's symbol 7 input, then from the RE of symbol 13 with 34
                          behind it for 5,300 cycles, so that the FFT asks for the slot of
                          symbol 7 while symbol 6 is still being written; the estimate guard
                          must hold symbol 7 back during the second stall, and symbol 7 must
                          not reach the CRS estimator before symbol 13 is released
gating_ext_4port  small   extended CP, four-port SFBC-FSTD over the multipath profile, the LLR
                          sink held low from symbol 10, 11 and 11 of three subframes until the
                          RE buffer is full; at least one stall must leave CRS symbol 6 or 7
                          of the next subframe outside, every LLR against the model
throughput\*      large   ``large_throughput_short``: the traffic of section Sustained
                          throughput for three subframes per carrier; ``large_throughput``,
                          its full form of 20 subframes, runs only in ``make throughput``
================= ======= ======================================================================

The spatial-multiplexing tests run on the small build under their own name
and on the large build with the prefix ``large_`` (mmse_latency and mmse_ol3
only on the large build). Each subframe uses two codewords of different modulations
wherever it has two layers, and the subframes of a test cover QPSK to
256QAM. On the large build carrier 1 takes the subframe list from its middle
on with every modulation one step higher (in mmse_cl4 also every PMI 7
higher). In mmse_rank_one both carriers run the same list, and in
mmse_latency every subframe is 256QAM. Over
the multipath profile the signs are checked only in subframes with fewer
layers than receive antennas, because with as many layers as antennas the
MMSE diversity order is one and a fading channel gives sign errors at any
SNR. There the equalizer monitor's comparison with the model is the check.

In mmse_rank_one the testbench sums, for every RE, the biases
``SINR/(1 + SINR)`` of its layers and notes its second-largest layer SINR,
and it takes the mean LLR magnitude of every subframe from ``m_axis_llr``.
Over a channel of rank one the biases of an RE sum to less than one, so at
most one layer has an SINR above one. The estimated channel adds a second
direction of about the noise power, which lifts the weaker layers to a few
units, while a full-rank channel at 30 dB would give every layer an SINR near
1000. For every subframe of two or more layers the mean bias sum must be at
least 0.5 (the one direction of the channel is kept) and the mean
second-largest SINR at most 10, 20 dB below the SNR. In the QPSK
subframes the mean LLR magnitude must be at most a quarter of that of the
one-layer reference subframe. Every LLR group must arrive, with no input
overflow, and the signs are not checked after the reference subframe.

large_mmse_latency also prints the tail of its worst subframe, in cycles from
that subframe's last input sample: the first and last bin of symbols 8, 11
and 13 of every antenna of both carriers on the ``bin`` stream, the start of
every FFT item (tokens included) from two symbols before that sample to the
last LLR, the first and last RE that each lane takes of symbols 8 to 13 on
the ``re`` stream, and, up to the last LLR, the cycles in which each lane's
``re`` stream and each demapper output waited on their ready and those in
which the LLR port waited on the sink.

In the run analysed here, made before the interpolator took its present
latency (5 cycles longer), the worst subframe ends at T + 28,181, on
carrier 1. The eight
symbol-13 items of the two carriers start 2,048 cycles apart from
T + 1,960, each carrier's end-of-subframe token takes two cycles
(T + 10,152 and T + 18,346), and carrier 1's last antenna leaves the FFT at
about T + 18,345, against about T + 18,400 in the plan. Carrier 1's lane
takes symbol 13 from T + 18,358 to T + 27,901, 9,543 cycles for 1,200 REs
at 8 cycles each, and the last LLR leaves 280 cycles later, which is the
latency of the interpolator, the equalizer with the folded solver, the
demapper and the arbiter. The plan's T + 27,800 assumed that older-first
arbitration ends both carriers together, but carrier 1's symbol 13 alone
bounds the tail at about T + 28,000 plus those latencies. Symbols 8 to 10,
which wait for CRS symbol 11, leave the lane before symbol 12 starts and add
nothing to the tail.

mmse_flat_points compares every beat of the ``eq`` stream of every carrier
with the transmitted RE of the transmitter's records, as flat_points does,
on every layer. The layers above the layer count must lie within one LSB of
zero at once, and the layers below it are judged after the run by the rule
of section Error budget. The test fails if a subframe has an RE that was
never equalized.

large_power_full sets the level of each subframe from a first pass of its
transmitter over the unrounded samples, because the channel is linear. Its
run by ``dv/run_tests.sh`` on this RTL passed. Subframes 1 to 6 came in at
3,500 rms per component and subframes 7 to 12 at 4,784 to 6,000 rms, with
peaks up to 29,990. Of the 499,872 layer points, the worst covered point lay
0.806 LSB from its transmitted point, and one point, which the exact
computation places 0.558 LSB off, was not covered and landed within one
LSB. The worst exact distance per subframe was 0.202 to 0.558 LSB, every
point lay within 0.526 LSB of the exact computation's, the CRS REs lay 93.4
to 115.3 dB from the exact ones and the self check within 5.2·10^-11 LSB. No
sign error was made in 3,998,976 bits, no FFT symbol saturated, every unit
monitor agreed with the model, and the run ended at cycle 3,757,798 of its
budget of 4,700,000 (321 s of processor time).

In the run of large_power_ramp on this RTL the worst covered point lay
0.983 LSB from its transmitted point. 19 points were not covered by the
rule, 3 of them beyond one LSB (1.023 to 1.029 LSB, in symbol 13 of the
four-layer open-loop subframe of 64QAM and 256QAM and of the three-layer
subframe at PMI 8), where the exact computation places them 0.519 to 0.595
LSB off. large_power_layers, power_layers and mmse_flat_points covered
every point, at worst 0.657 LSB from the transmitted points.

The hold tests give the carrier one subframe of two-layer closed-loop spatial
multiplexing, so that a group has two beats. The signs of that subframe are
not checked, and its order, its count and its values against the model are.

In the Doppler tests the interpolator monitor hands the testbench, for every
RE, the channel on ``ch`` and the model's channel from the most recent CRS
symbol of each port group alone, computed from the same estimates. The
testbench compares both with the transmitter's true channel. One complex
gain per carrier, the receive scaling and the fixed phase between the
transmitter's offset and the receiver's oscillator, is fitted by least
squares on the REs of the CRS symbols of each group, where the two
estimates take the same single tap. The error of each estimate is then the
mean squared distance from the scaled true channel relative to the channel
power, taken per port group over the symbols between two CRS symbols and
after the last. The test fails when, in a port group of a carrier, the
interpolated channel is not nearer than the most recent CRS symbol, when a
group had no such RE, or when a window slip would have moved the timing that
the true channel assumes. The specification sets no sign-error limit at
300 Hz, so these two tests print the sign-error rates without judging them.

The gating tests place each stall by the streams inside the receiver: it
starts when the lane takes the first RE of the trigger symbol and ends once
the FFT has committed no symbol of the carrier for 26,000 cycles, longer than
a symbol and the scheduling jitter of two lanes, which happens only when
the RE buffer has no free slot. The first symbol that the FFT commits after
the stall is the one that waited outside the full buffer, and the test prints
it with the symbol in which the lane stopped. The stalls break the latency
limit by design, so these two tests do not check it.

The stall_reuse tests drop ``tready`` when the RE buffer hands out the RE of
symbol 13 that has 38, 40 or 42 REs behind it on ``re``. About 36 more REs
leave the RE buffer before the backpressure reaches it, so the last 2 to 6
REs of the symbol stay in the RE buffer, and the RE that reads CRS index 199
of slot 2 last (subcarrier 1193 at both cells) waits ahead of the interpolator's
read stage. The stall ends at the ``est_done`` of the next subframe's CRS
symbol 7, or 1,000 samples after that symbol's input ended when the estimate
guard keeps it out, so that the FFT is never held long enough to overflow
the input. A stall reaches the state that the test is for when, at its end,
the read of index 199 of slot 2 for some port of group 0 has not been
issued on ``est_rd``, and the test fails if no stall reaches it. Each stall
prints where the symbol's last RE was, how many of its REs had no channel
on ``ch``, and whether symbol 7 reached the estimator before that read, in
which case the interpolator monitor finds the later occupant's estimates in
the read. The subframes are QPSK. With every modulation
(``+reuse_mod_cycle``) the one-port test meets the 16QAM and 64QAM
sign-error limits, and its errors do not depend on the stalls (section Sign
errors by stage). These tests do not check the latency limit either.

sparse_control takes the power and peak of every symbol at the FFT input
from the ``td`` stream and places the symbol in the FFT window by the rule
of the FFT section (section Scan and normalization). Symbol 0 holds 216 used
REs with one port and 416 with two, and the levels of 4.30 dB and 1.45 dB
above that of the flat tests put it 0.10 dB below the top of the window on
both antennas. For every subframe the test prints that position, the
``fft_sat`` marks of each symbol and the number of CRS estimates whose
least-squares products leave the 24-bit estimate word, with the reference
symbols taken from the C model, and it prints the sign-error rates of each
level apart.

In its run by ``dv/run_tests.sh`` on this RTL no symbol saturated in the FFT,
``FFT_SAT`` read 0, and no CRS estimate saturated at either level. No sign
error was made, the worst equalized point lay 0.583 LSB from its transmitted
point (256QAM), and every unit monitor agreed with the C model bit for bit.
At the top of the FFT window the bin components have an RMS 22.6 times below
the full scale of the bin word (FFT section, Scan and normalization), so on
the flat channel the test does not reach a symbol that the FFT itself
saturates.

headroom_multipath places the CRS symbols of its first subframe within
0.5 dB of the top of the FFT window by the same rule, and the two later
subframes 2 dB and 4 dB lower. In its run by ``dv/run_tests.sh`` on this RTL
no symbol saturated in the FFT, no CRS estimate saturated and no sign error
was made at any level. The equalized points lay up to 1.023 LSB from the
transmitted points at every level, and 2.023 LSB in symbol 7 at the top
level. The one-LSB limit is that
of a flat channel. Over five equal paths the REs next to a null of the
channel lie up to about 50 dB below its mean power, where the errors of the
interpolated estimate and of the RE rounding are large against the channel
gain, so the test prints the points and judges the signs.

In stall_backlog the first stall fills the RE buffer and leaves the next
subframe's symbols up to 7 waiting in the FFT. When ready rises, those
symbols enter the RE buffer back to back, and the FFT commits each one as
soon as the take of the one before has closed, one cycle after its first
bin. The second stall keeps the last REs of symbol 13 short of the
interpolator's release, so the slot of symbol 7 is asked for while
symbol 6 is being written and symbol 13 still reads slot 2. The test prints
the cycles in which the estimate guard held a lane back before the release.
On the RTL before the guard counted a writing lane as leading, symbol 7 was
taken during that stall, the count of slot 2 wrapped, and 10,256 LLR groups
never arrived.

The first subframe after reception starts is received on the initial
frequency word alone, because the CP correlation measures the offset during
it. Where that word is off by more than a few hundred hertz (search_lock,
cfo_half_spacing), the signs of that subframe are not checked, and its order
and count are.

In every drift test the slips matched the drift within one sample and the
tracking monitor found no mismatch. With time interpolation all eight were
run again through ``dv/run_tests.sh``: the slips were again within one
sample, no monitor found a mismatch, and no 16QAM sign error was made
(421,824 bits on the small build, 843,648 on the large build, limit 10^-4).
Before it, five of them gave 2.0·10^-4 to 4.9·10^-4, all in symbols 3 and
10 near the band edges, which then took the estimate of a CRS symbol three
symbols earlier and so the drift over that distance, which the tracking
specification says the loops cannot correct (section Loop gains).

The software model writes ``GAIN`` = 4096 (unity), ``LLR_SCALE`` = 16 (1.0),
``BACKOFF`` = 16 samples and ``DC_SHIFT`` = 0. In flat_points and
flat_backoff it writes ``BACKOFF`` again with each descriptor, after the
boundary of the subframe before, so every subframe has its own backoff.
Both tracking loops are
switched off (``LOOP_GAIN`` = 0xFFFF) except in timing_slip, slip_multipath,
large_slip, the drift tests and stall_overrun, which use 0x4162, the setting
that the tracking specification recommends, and the trk_acq tests, which set
their own gains. The search test sets one half-frame and a threshold of 128 (eight times the
noise floor), because the SSS detector spends two or three half-frames on
every candidate. At 20 dB SNR a threshold of 255 lost the cell on one seed of
four, and 64 filled all eight candidates.

Equalized points
~~~~~~~~~~~~~~~~

In flat_points and flat_backoff the testbench takes every beat of the
``eq`` stream of carrier 0 at its handshake and compares it with the next
transmitted PDSCH RE of the transmitter's records: the symbol and subcarrier
must match, and I and Q must each lie within one LSB (2^-``MQR_EQ_FRAC``) of
the Gray-coded point divided by √K. Any RE beyond that fails the test, so
the bound holds on the worst RE of every symbol. The test prints the worst
error of every subframe, the number of symbols with an RE beyond one LSB and
the overall worst, and fails if a subframe had no point checked or a
transmitted point was never equalized.

The same plain limit of one LSB on every point applies in sparse_control,
headroom_sfbc4 and large_headroom_sfbc4. The tests that check the layer points of spatial
multiplexing (mmse_flat_points, the ``power_*`` tests, large_power_ramp and
large_power_full) judge them instead by the rule of section Error budget,
against the exact computation of the same 16-bit samples.

Error budget
~~~~~~~~~~~~

``make budget`` builds ``dv/model/mqr_budget.c`` with the model and the
transmitter and runs one of three sets of subframes, each subframe from a
transmitter of its own over a noiseless channel. ``BUDGET_CASES=sfbc``, the
default, runs the 24 settings of flat_points and flat_backoff (cell, port
count, modulation and backoff) with two receive antennas, single port and
SFBC. ``BUDGET_CASES=spatial`` runs four receive antennas and four CRS ports
over the unitary channel, 256QAM on every RB, NSYM 14 and window backoff 4,
in eight cases of closed- and open-loop spatial multiplexing with 2 to 4
layers, P_A 0 and +3 dB and P_B 1 to 3, each at eight input levels from
4,480 to 1,700 rms per component in 1.2 dB steps. ``BUDGET_CASES=full`` runs
the cases of large_power_full on the same channel: 24 subframes at P_A +3 dB,
closed loop with three layers at PMI 3, 10, 2 and drawn PMIs by turns with
open loop with four or two layers, at CFI 1 and 2 and P_B 0 to 3, once at
3,500 rms per component and once aimed at 6,000 rms, each lowered where an
input component would pass 30,000. Its receiver's frequency word is 32, as
the acquisition leaves it on a channel without offset (the angle of the CP
correlation is taken as 1), while the transmitter has no offset. The level is
set by a second transmission at a backoff corrected from the rms of the
first. ``BUDGET_CFO`` sets a frequency offset in hertz and
``BUDGET_WORD_ERROR`` how far the receiver's frequency word misses it, both
0 by default.

Each subframe runs through a chain of the receiver written in double
precision, with the first few stages replaced by the model one at a time:
the 16-bit input, the oscillator, the FFT, the ramp removal, the CRS
estimate, the interpolator and the equalizer. The double-precision stages
are those of the exact computation (``dv/model/mqr_model_exact.c``), which
equalizes SFBC pairs directly and spatial multiplexing by zero forcing of
the channel times the transmitter's precoder, scaled by √N. One more run
gives the exact computation of the rule (Equalizer, section Error budget):
the 16-bit input, each sample derotated by the receiver's oscillator phase
``2πφ/2^32``, and every later stage exact.

The program prints, per stage, the rms and largest change of the equalized
points and their rms and largest distance from the transmitted points, in
LSB of the equalized-point word. Against the exact computation of the rule
it prints the chain's own error with every stage ahead of the equalizer
fixed and the equalizer exact (rms, largest, and the count of components
beyond 0.05 LSB), the count of points with every stage fixed that round to
another word than the exact computation, and the counts of covered and
uncovered points with the worst covered point. It also prints the count of
data REs per ramp-removal shift, and for every subframe its worst point with
every stage fixed and with the 16-bit input alone (with symbol, subcarrier
and layer), its saturated FFT symbols, its worst covered point, its points
not covered and its worst exact distance, in the spatial and full sets with
its input rms, peak and FFT exponents. These two sets also print, per input
level, the worst point with every stage fixed, with every stage ahead of the
equalizer fixed and with the input alone, the worst covered point, the
points not covered and the subframes with a point beyond one LSB. Every
covered point beyond one LSB is printed with both distances, and so is
every point beyond one LSB that the rule does not cover.

The program exits non-zero when the chain with no model stage misses the
transmitted points by more than 10^-3 LSB, when an input component clips at
16 bits, and, in every set, when a covered point with every stage fixed
lands beyond one LSB. The equalizer section's error budget comes from this
target.

The top-level tests that check the layer points of the ``eq`` stream
(mmse_flat_points, the ``power_*`` tests, large_power_ramp and
large_power_full) apply the same rule. The testbench keeps the 16-bit
samples that the driver sent and the transmitter's unrounded ones, and takes
for each symbol the window from the tag's ``adv`` and the oscillator phase
of its first sample and its frequency word from the tracking reference. After
the run it computes every subframe exactly from both and judges every layer
point. A point beyond one LSB fails unless the exact computation of the
16-bit samples lies half an LSB or more from the transmitted point, and such
a point is printed as not covered by the rule with both distances. The test
fails when the exact computation of the unrounded samples misses a
transmitted point by more than 10^-3 LSB, when the window start of a symbol
that the tag gives differs from the one that the tracking reference saw, and
when the CRS REs on the ``crs`` stream lie less than 60 dB, relative to the
mean RE power of their symbol, from the exact ones. That limit checks the
window, phase and gain, which a window one sample off or a phase ramp of
10^-3 rad over the subframe would miss by far. Every subframe prints its
self-check distance, this CRS ratio, its worst covered point, its uncovered
points and its worst exact distance. DC_SHIFT must be 0, because the exact
computation has no DC removal.

Time rule
~~~~~~~~~

``make time-rule`` builds ``dv/model/mqr_time_rule.c`` with the model and the
transmitter and measures the channel estimate after the last CRS symbol of
each port group with the two candidate rules, hold of the last CRS symbol
and linear extrapolation from the last two, both through the model's tap
function. It runs 20 MHz, normal CP, four ports and two receive antennas,
three subframes of each of four transmitter seeds per condition, with exact
demodulation (window 16 samples into the CP, ramp removed), LS estimates and
linear interpolation in frequency, and compares every subcarrier with the
transmitter's true channel. The carrier offset is off, as tracking removes
it, and the window does not slip within the subframes measured. The program
fails if a static flat channel is not estimated exactly or if the two rules
differ in a CRS symbol of the group.

The figures are the mean squared error relative to the channel power, in dB,
noiseless and at 40 dB SNR (the SNR of the drift tests), over symbols 12 and
13 for ports 0 and 1 and over symbols 9 to 13 for ports 2 and 3. The CRS
column is the error in the CRS symbols of the group, where both rules take
one tap, and shows the floor of the demodulation itself (the drift's
resampler, and at 300 Hz the inter-carrier interference).

================================= ====== ===== ======= ======= =======
condition                         SNR    ports CRS     hold    extrap.
================================= ====== ===== ======= ======= =======
flat, no drift                    40 dB  0, 1  −41.7   −41.8   −38.6
flat, no drift                    40 dB  2, 3  −41.7   −41.7   −38.1
20 ppm, flat                      none   0, 1  −33.9   −21.9   −29.9
20 ppm, flat                      none   2, 3  −36.0   −16.0   −24.4
−20 ppm, flat                     40 dB  0, 1  −33.3   −22.3   −29.5
−20 ppm, flat                     40 dB  2, 3  −35.0   −16.2   −24.2
20 ppm, multipath 5 Hz            40 dB  0, 1  −31.8   −21.9   −28.6
−20 ppm, multipath 5 Hz           40 dB  0, 1  −31.5   −22.3   −28.5
−20 ppm, multipath 5 Hz           40 dB  2, 3  −32.2   −16.2   −23.8
300 Hz, flat fading               none   0, 1  −27.4   −15.3   −22.1
300 Hz, flat fading               40 dB  2, 3  −28.7    −9.7   −13.3
300 Hz, multipath                 40 dB  0, 1  −27.3   −15.9   −22.1
300 Hz, multipath                 40 dB  2, 3  −28.9    −9.9   −13.7
================================= ====== ===== ======= ======= =======

The program prints every condition at both SNRs. Extrapolation is 6 to
8.5 dB nearer the true channel than hold under drift and for ports 0 and 1
at 300 Hz, and 3.5 to 4 dB nearer for ports 2 and 3 at 300 Hz, where the channel turns too far
over the five symbols after symbol 8 for a straight line to follow it
well. Hold is better only on a static channel with noise, by about 3 dB,
because the weights of extrapolation (up to 1.71 and −0.71) raise the noise
of the estimates. The interpolator therefore extrapolates.

Equalizer unit bench
~~~~~~~~~~~~~~~~~~~~

``dv/eq/tb_eq.sv`` drives ``mqr_equalizer`` alone, wired as in the rate
bench, and compares every beat of the ``eq`` stream with the C model through
the model's DPI functions, which it takes from the same include as the
top-level monitor (``mqr_dpi_eq_mode``,
``mqr_dpi_eq_mrc``, ``mqr_dpi_eq_pair`` and ``mqr_dpi_eq_spatial``).
``eq_unit`` runs it with four antennas and four layers on seed 1, and
``eq_unit_small`` with two and two on seed 2. The words, contexts, gaps and
stalls are drawn from a generator of the bench's own, seeded by ``+seed``,
so the simulator and Verilator drive the same beats. ``+trace`` prints every
beat at both ports.

At each ``ch`` handshake the bench steps the model's view of the unit: the
waiting first beat of a pair, the pair count and the RE index of open loop.
Each accepted beat adds its expected ``eq`` beats to a queue in acceptance
order.

The bench drives only input that keeps the input rules of the equalizer
specification (Equalizer, section Input rules). Every subframe names one
context, so the mode and the layer count change only at a token, although
the rules let MMSE beats change context from one RE to the next, which the
rate bench does. In SFBC and
SFBC-FSTD mode every symbol holds an even number of REs, so every pair is
whole and lies in one symbol. The noise word is drawn once per symbol, as
the CRS symbol sets it, so both beats of a pair carry the same word. Beats
that the unit drops, stale or offered while ``cfg_input_en`` is low, can
still fall between the two beats of a pair, and an epoch change can fall
inside a pair, because the rules concern the beats that the unit keeps and
an epoch change clears the pair state. The bench fails the run if its own
stimulus breaks a rule. The bound checker asserts the rules at the unit's
ports on every beat that the unit keeps, as ``ch_one_mode``,
``ch_pair_before_token``, ``ch_pair_one_symbol`` and ``ch_pair_noise``.

The checks are these:

===================== ===================================================================
check                 rule
===================== ===================================================================
values                the symbols and SINR of every layer equal the model's, zero at and
                      above the layer count and for a token
sideband and order    tag and ``eos`` of the head of the queue, and for an RE also ``sc``,
                      ``last`` and ``left``
stale beats           a beat of another epoch, or any beat while ``cfg_input_en`` is low,
                      is taken in the cycle it is offered and never delivered; after an
                      epoch change beats of the old epoch may still leave, in order and
                      ahead of every beat of the new epoch
hold                  a beat on ``m_eq`` is held unchanged while ``m_eq_ready`` is low
latency               ``NUM_ANTENNAS + 18`` cycles in MRC mode and ``n + 16 + LAT + 1``
                      in MMSE mode from acceptance to ``m_eq``, exactly when
                      ``m_eq_ready`` was high for the 300 cycles before the acceptance and
                      at least otherwise, and the two symbols of a pair in consecutive
                      cycles
pace                  beats of one mode offered back to back are taken exactly
                      ``NUM_ANTENNAS`` cycles apart in MRC and SFBC modes and the period
                      of the earlier RE (4 or 8 cycles) in MMSE mode, and never closer
subframe SINR sum     ``eq_meas_valid`` in exactly the cycle after a token of the current
                      epoch leaves, with the sum of the layer-0 SINR since the previous
                      token
busy                  ``eq_busy`` high while an accepted beat is not delivered, and low
                      after a drain
progress              a beat not taken, or a drain not finished, within 5,000 cycles fails
                      the run, and the bench then resets the unit and goes on
===================== ===================================================================

The stimulus runs in this order. Single-port subframes (schemes 0 and 1,
port count codes 0 to 3) at full rate and with random gaps. SFBC and
SFBC-FSTD subframes with random allocations, so that pairs straddle RB
boundaries and allocation gaps. Closed loop with every PMI and layer count
of both port counts that validation allows up to ``MAX_LAYERS``, six REs
each, and open loop with every layer count, 20 to 40 REs a subframe so that
the precoder index wraps. Spatial contexts with one port. Short subframes of
random contexts of all four modes, then 17 subframes that follow every
ordered pair of the modes MRC, SFBC, SFBC-FSTD and MMSE. A random 60 % of
``m_eq_ready`` and stalls of 1,500 and 300 cycles. Drains with
``cfg_input_en`` low and a new epoch in the middle of a subframe, once in
the middle of a pair, with stale beats and beats offered while the input is
off, also between the two beats of a pair. Resets with a first beat waiting
and with a full FIFO, each followed by a beat offered in the first cycle
after reset. Words at the extremes in every mode: a zero channel, a zero
noise mantissa, exponents of -32 and 31, full-scale words, a noise word far
below the energy, and rank-one and near rank-one channels of every layer
count, with and without noise, also with every channel exponent at -32 and
no noise. Last, one subframe of 65,600 single-port REs with no noise, whose
SINR sum saturates.

At the end the bench prints the REs per mode, per PMI and layer count of
closed loop, and per precoder index (d, k) of open loop, the pairs of each
SFBC-FSTD port pair, the subframes of each mode after a subframe of each
mode, and the count of every other case above, and fails if any required
case was not hit. The required cases are every legal closed-loop entry and
open-loop (d, k) up to ``MAX_LAYERS``, both SFBC-FSTD port pairs, pairs
across an RB boundary and a gap, a token, a last flag, a non-zero ``left``
and a zero channel in every mode, port count code 3, a subframe of each
mode after a subframe of each mode, both kinds of dropped beat, beats
dropped by an epoch change, an epoch change in the middle of a subframe and
of a pair, the open-loop index restarting at a token and at an epoch
change, both resets, a long stall, the extreme words, an SINR of 65535 in
MRC or SFBC mode, a subframe SINR sum at its ceiling, singular channels of
every layer count, and at least one exact latency, pair spacing and pace
check of each kind.

Both runs pass, and every required case is hit. ``eq_unit`` accepts 68,550
beats in 308,302 cycles and ``eq_unit_small`` 68,198 in 154,545. In the
simulator they took 4 to 6 s and 2 to 5 s of processor time over three runs
each (``make test``).

Before the input rules were specified, the bench also drove subframes that
mixed contexts of different modes, lone SFBC beats and pairs with two noise
words. There the design gave other results than the model in five ways,
among them an input that stalls for good when a lone first beat is followed
by an MMSE beat. The specification gives no result for such input, and the
bound checker's assertions of the rules fire on it.

Run under Verilator with line and branch coverage, as ``make coverage``
runs a unit bench (``dv/verilator.sh``), both runs drive the same beats and
pass as in the simulator. ``dv/coverage_report.py`` on their counts gave
the equalizer (the files ``mqr_eq*``) the figures below, before its precoder,
Gram and solver words were widened. They have not been taken again, so
the counts and line numbers below are those of the earlier files:

================================ ==================== ====================
runs                             lines                branches
================================ ==================== ====================
``eq_unit``                      1028/1221 (84.2 %)   323/360 (89.7 %)
``eq_unit_small``                902/1217 (74.1 %)    298/362 (82.3 %)
both, merged                     1030/1221 (84.4 %)   327/364 (89.8 %)
================================ ==================== ====================

The misses of the merged counts, by ``verilator_coverage --annotate``, are
these:

========================================= ===================================================
lines and branches                        reason
========================================= ===================================================
``mqr_eq_solve_sched.vh`` (40 line and    functions that size the solver's schedule and run
32 branch points), ``op_index`` of        only at elaboration, so no run reaches them
``mqr_eq_solve_col.v`` (lines 88 to 98,
branch of line 99), the pair functions
of ``mqr_eq_solve_subst.v`` (lines 75 to
100) and ``pow2_ceil`` of
``mqr_equalizer.v`` (lines 74 to 79)
``mqr_eq_pair.v``, lines 84 to 88 and     a first beat of a pair followed by a beat that is
both branches of line 89                  not its second, which only input outside the input
                                          rules brings about
``sat_exp`` of ``mqr_eq_gram.v``, lines   the clamp of a solver exponent to 8 bits; by the
521 to 524                                ranges of Equalizer: spatial multiplexing, section
                                          Input formats, EA, EZ and ns stay within ±117, so
                                          it cannot act
``mqr_eq_solve_vr.v``, lines 45 and 46    the lower clamp of v, which needs ``u_i`` = -2^23
                                          with a pivot reciprocal above 2^17; not hit here
                                          nor by ``eq_solve_unit`` under Verilator
``mqr_equalizer.v``, branch of line 114   a layer count above ``MAX_LAYERS`` in the small
                                          build, which validation refuses and for which the
                                          specification gives no result
``mqr_eq_recip_rom.v``, line 265          the default arm of the generated table, whose
                                          case names every index; the file is excluded from
                                          the figures
========================================= ===================================================

The lone-beat path of ``mqr_eq_pair.v`` also holds the deferred beat of
lines 70 to 75. Its two hits come only from the random start state of the
models before reset, because the deferred flag is set only on line 94,
which no run reaches. No beat within the input rules exercises it either.

The functions of the first row hold 180 of the equalizer's lines, which no
run under Verilator reaches unless they are excluded.

Gate-level tests
~~~~~~~~~~~~~~~~

``short_sfbc`` and ``short_mmse`` are not in the runner. ``make gl`` runs
each of them on the RTL with the unit monitors and on the synthesized small
build from X, and the accepted LLR beats of the two runs must be equal. Each
test receives one subframe. Its transmitter stream starts 4,608 samples
before subframe 1, and reception is enabled for subframe 1 right after the
input, so no search and no idle subframe are simulated.

============== ==================================================================
test           content
============== ==================================================================
short_sfbc     two-port SFBC, 16QAM, every RB, over the multipath channel at 40 dB
short_mmse     closed loop on two ports, two layers at PMI 0, 16QAM and 256QAM,
               every RB, over the unitary profile at 30 dB
============== ==================================================================

Reference model
---------------

The bit-exact model lives in ``dv/model`` as plain C99, one file per unit,
with the declarations in ``mqr_model.h``. It is written from the unit
sections of this specification alone. Every function is a pure computation
on the values that one transaction carries, except the CRS phase statistics,
which keep the previous port-0 CRS symbol of each carrier, and the exact
computation, which works on a whole subframe. Tables that the RTL takes from
generated files (twiddles, the derotator's tables, the ramp table, replicas,
SSS tables, reciprocal seeds, weights and amplitudes) are computed inside the
model from their defining formulas and never read from the generated files.

=========================== ==================================================
file                        contents
=========================== ==================================================
``mqr_model_fe.c``          DC removal and gain into the 19-bit conditioned
                            sample and its 16-bit search copy, half-band
                            stage, time stamps
``mqr_model_trk.c``         derotator (eighth-wave table, fine rotation and
                            the rotation of one sample), CP correlation and
                            its angle, loop statistics to frequency and timing
                            errors, loop update with its slip decision,
                            frequency word
``mqr_model_fft.c``         occupancy term, normalization scan, radix-2²
                            stages, twiddle table, bins, exponent and
                            saturation mark of one symbol
``mqr_model_rb.c``          bin-to-subcarrier map, window ramp removal, CRS
                            positions, data RE selection, estimate slots,
                            context fields
``mqr_model_crs.c``         Gold sequence, LS estimate, noise word, phase
                            statistics, CRS power words
``mqr_model_interp.c``      time taps of a port group, CRS bracket and
                            distance, frequency weights, amplitude ratio,
                            channel of one RE and its exponent per antenna
``mqr_model_eq.c``          per-beat sums, SFBC pair step, reciprocal, symbol
                            scaling and SINR, and the spatial path of one
                            beat
``mqr_model_mmse.c``        precoders, Gram accumulation, the solver's input
                            normalization, LDLᴴ factorization, substitution,
                            bias removal and SINR, and a double-precision
                            reference that the self-test uses
``mqr_model_demap.c``       layer-to-codeword map, Gray levels, max-log LLRs
``mqr_model_exact.c``       the exact computation: the receiver's algorithms in
                            double precision for 20 MHz and normal CP, from
                            the windowed samples to the equalized points,
                            which ``make budget`` and the point check of the
                            top-level tests use (section Error budget)
``mqr_model_pss.c``         replica generation, correlator, whole PSS search
``mqr_model_sss.c``         SSS sequences, captures, derotation, 62-bin
                            transform, hypothesis metrics, selection
``mqr_model_dpi.c``         wrappers with scalar and fixed-size array
                            arguments, used by the monitors and the CRS,
                            CRS tap and equalizer unit benches
``mqr_model_dpi.svh``       the SystemVerilog imports of those wrappers,
                            included in each module that calls them
``mqr_model_selftest.c``    stand-alone checks of the model itself
``mqr_budget.c``            error budget of the equalized point, a program
                            of its own that ``make budget`` builds
``mqr_time_rule.c``         channel error after the last CRS symbol with
                            hold and with extrapolation, a program of its
                            own that ``make time-rule`` builds
=========================== ==================================================

``mqr_model_fft`` takes N words with the 19-bit I in bits 18:0 and Q in bits
37:19 and returns the bins in natural order, with six fraction bits, and the
symbol exponent for an occupancy term of 0, and ``mqr_model_fft_sparse`` does
the same for a given term, which ``mqr_model_fft_occupancy`` forms from the
fields of the FFT section's Occupancy subsection. The top-level monitor counts
the RB bitmap of the context itself instead of reading the control unit's
count, so a wrong count shows as a mismatch wherever it changes the term.
``mqr_pss_corr``, ``mqr_pss_search`` and ``mqr_sss_detect`` follow the model
interfaces of the PSS searcher and SSS detector sections. ``mqr_sss_detect``
converts the arming delay of a capture from cycles to instants at 160 cycles
an instant.

The self-test (``model_selftest`` in ``make test``) is built with any C99
compiler and ``-lm`` and exits non-zero on a failure. Its checks are given
below, with the figures that one run of it printed in parentheses.

The FFT is compared with a double-precision DFT of its 19-bit input at every
size. Full-scale random input must reach 60 dB SQNR without saturation (113.5
to 117.0 dB), and a full-scale tone, a 5-bit input and a constant at the
negative limit must be marked saturated wherever they fall below 60 dB (the
tone and the 5-bit input at 1,024 and 2,048 points). OFDM-like symbols of
every bandwidth, 60 per size with QPSK, 16QAM and 256QAM at 24 to 12 dB below
full scale, must reach 110 dB on the first 12 of them (112.4 to 113.6 dB) and
never saturate. Over all 60, the mean error of the 48 used bins next to DC
must lie within four standard errors of zero, so that the bias of a rounding
half up, which gathers there, is caught (−0.012 to +0.009 LSB of the bin word,
standard errors 0.005 to 0.006). The rounding rnd_k is checked on ties and
near-ties at k = 1, 2 and 20, and seven twiddle entries (W(0), W(1), W(256),
W(512), W(768), W(1024) and W(1535)) against values worked out from the
formula of the FFT section with 20 fraction bits. For sparse symbols it
compares the occupancy term of 17 contexts and symbols, and the shift and
exponent of twelve symbols of known power and peak under occupancy terms of 0
to 11, including the cap of the shift, with values worked out by hand, and an
impulse of one LSB whose 128 bins must all be 2^16 at exponent −13.

The front end is checked on nine cases worked out by hand from its section:
the 19-bit conditioned word and the 16-bit search copy at unit gain, a gain
that leaves a tie of 3.5 and −3.5 conditioned LSB (rounded half up to 4 and
−3, while the copy reads 0), both words saturated at either end, a DC shift
with its accumulator, and a fill sample. The derotator's tables F, E and H,
the eighth-wave table at its first and last entry, seven cosine and sine
words and 18 rotations at residues φ[15:0] of 0, 2^15 and 2^16 − 1 in every
quadrant are compared with values worked out from the tracking section, with
the exact rotation rounded once. Its cosine and sine at every one of the
65,536 steps of the 16-bit phase, each at eight residues, must stay within
6.35·10^-8 worst and 2.75·10^-8 rms of the exact values at the whole phase
2πφ/2^32 (6.28·10^-8 and 2.71·10^-8), and the full-scale samples of 200,000
random phases that fit the 19-bit range must land within 0.523 LSB of the
exact rotation (0.512 LSB over 176,300 samples). The vectoring CORDIC of the
tracking loops must stay within 9 units of 2^-16 turn of atan2 over 2,000
inputs (3.54).

The ramp removal of 20 bins is compared with CRS REs, data REs and shifts
worked out from the RE buffer section: bins without rotation that take each
shift of 0 to 6 in turn, including components that round up out of 18 bits and
the saturated corner of the 24-bit word, quadrant turns that negate a
component out of range, and six rotated bins, each farther from a rounding tie
than the table's error can reach. Four least-squares estimates at the limits
of the 24-bit word are compared with values from a Gold sequence generated
apart from the model, and the noise word, the power words and the time
statistic of a two-antenna symbol at word exponents of −13 and −15 with values
worked out from the CRS estimator section. The same symbol with every estimate
16 times larger at exponents 4 lower must give the same words.

For the interpolator it compares the time taps of every data symbol, both CP
types, both port groups and every context with the weights of the Interpolator
section, checks a shorter downlink part of nine and of eleven symbols and the
hold rule, and compares the weight and amplitude tables (24 fraction bits)
with the values printed there. Four cases of channel values are checked
against intermediate values worked out by hand from that section: a two-tap
extrapolation, a value whose top 18 bits are all ones, so that the exponent is
raised by one, a flat four-port channel at P_A +3 dB, and the lower bounds of
the exponent (the hold at c_min and the field's −32). 100,000 random REs of
every port count, tap, bandwidth and exponent from −32 to 20, and 4,000 REs
built to carry the exponent, are then judged against an independent
computation of the same section: the weights within 7.3 units of 2^-24 of
their exact values (2.99), every channel component the exact sum rounded once
at the model's exponent, and the largest component of every antenna in [2^16,
2^17) unless its exponent is held. The run must reach every planted carry and
the hold (4,000 of 4,000 carries, 7,093 exponents held at c_min).

For the equalizer it compares the reciprocal with its error bound of 1.07
(1.062) and ``recip20`` with its range of −2.68 to +0.50 (−2.674 to +0.499),
and one MRC RE and two solver REs at a half LSB with values worked out by
hand. MRC, SFBC and SFBC-FSTD on channel words normalized as the interpolator
leaves them, with points anywhere in −1.15 to 1.15 per component so that the
exact value often lies near a half LSB, must land within 0.02 LSB beyond the
rounding of the exact quotient of their words, with and without noise (0.0126
LSB for MRC, 0.0140 for the pairs and 0.0175 with noise, over 60,000 trials
without and 60,000 with noise), and the SINR within 2^-14 relative beyond half
an LSB. The spatial path of 100,000 noiseless REs on four receive antennas
with a condition number up to 4 must land within 0.03 LSB, and within 0.004 +
0.0062·√κ + 0.0029·κ LSB, beyond the rounding of the exact zero-forcing
solution of its words (0.0031 LSB worst over 451,144 components, 0.011 LSB
inside the bound). The solver alone, on 20,000 noiseless REs with a condition
number up to 3.5, must land within 0.504 + 0.0029·κ LSB of the exact solution
of its words (0.502 LSB worst, 0.006 LSB inside), and on noisy REs from 40 dB
below to 10 dB above the channel power within the same bound at 5 dB and
above, with the SINR within 1 %. The whole beat chain on two and four receive
antennas must put every noiseless point within one LSB of the sent point
(0.508 LSB). The self-test also checks the precoders, the double-precision
reference solver, singular and void layers.

Eleven layers are demapped against LLRs worked out by hand from the demapper
section. The six QPSK layers give products of +512 and −512 that round to 0
and take their signs, products at the rounding edges of −2^15 and +2^15, an
exact 0 from a zero metric and from a zero weight, and a product that rounds
to ±3. Three 16QAM layers, one 64QAM layer and one 256QAM layer give products
of both signs that round to 0, on the sign bits and on the bits of the inner
levels, an exact 0 from the sign bit of a zero grid value and from a weight
that rounds to 0 at a non-zero SINR, a 256QAM product of exactly −2^15, and
256QAM LLRs of 5 and −1 that need no sign rule. The unused LLR bytes must be
0. It runs a whole PSS search and a whole SSS detection on synthetic signals.
For the tracking loops it derives the frequency and timing gains from the
symbol distances and FFT sizes, checks that one sample of delay gives an error
of 256 and a frequency word its own value, takes the angle of statistics and
of a CP correlation at a known offset, steps the loop through its reference,
slip thresholds and saturations, and closes both loops at the recommended
gains 0x4162 over 40 subframes of 20 ppm drift and a 500-word offset,
requiring the slips within one sample of the drift and the frequency within 32
words.

Monitors
--------

``dv/tb/mqr_monitors.sv`` holds the module ``mqr_monitors`` and the package
of its transaction classes. Its ports carry the names of the ``mqr_rx``
internal wires, so the testbench binds it with implicit connections:

.. code-block:: systemverilog

   bind mqr_rx mqr_monitors #(
       .NUM_CARRIERS(NUM_CARRIERS),
       .NUM_ANTENNAS(NUM_ANTENNAS)
   ) u_monitors (.*);

``MAX_LAYERS`` defaults to ``NUM_ANTENNAS``, which matches both builds. A
monitor takes the input transaction of a unit as the design produced it,
feeds it to the model and compares the unit's output transaction with the
result, so a failure points at the unit that made it even when an earlier
unit is also wrong. Every transaction is taken at its handshake, so
backpressure and the time-multiplexed lanes need no special handling. A beat
whose tag epoch is stale at its handshake is not checked, because its
receiver drops it, and expected transactions of an old epoch are discarded
when they reach the head of their queue.

====================== ========================= =============================================
monitor                input transaction         output transaction and what is compared
====================== ========================= =============================================
``frontend``           every sample accepted on  per lane in order on ``fe``: the 19-bit
                       ``s_axis_rx``, a drop     conditioned value, ``fill`` for each dropped
                       marked by ``fe_overflow`` sample and the time stamp; the antennas of a
                                                 group consecutive; per antenna on ``srch``:
                                                 the half-band chain output of the 16-bit
                                                 search copy and its stamp
``tracking``           every ``fe`` beat of a    each ``td`` sample of a window: equal to the
                       receiving carrier,        derotated ``fe`` sample, the samples of a
                       derotated by the model's  window consecutive; the distance between the
                       oscillator; every         first samples of successive windows of a
                       ``crs_stat_valid`` of     subframe, slips included; the stamp of the
                       the current epoch         first sample and the tag's slip against the
                                                 model's timer; after every window close of
                                                 the model, ``trk_freq`` and ``trk_timing``
                                                 within 64 cycles, and a ``trk_slip`` pulse for
                                                 each of the model's slips and at no other time
``fft``                one symbol of one lane on the bins of that symbol on ``bin``: every
                       ``td``, first to last,    index in bit-reversed order, every value,
                       and its occupancy term,   the tag with the exponent, ``first`` and
                       formed by the model from  ``last``, ``fft_sat`` with the last bin
                       the context and           exactly when the model clipped the symbol;
                       ``cfg_tdd`` at the first  the symbol length; tokens in order and
                       sample                    never ahead of a symbol of their carrier
                                                 that completed before them
``re_buffer``          every bin of ``bin``      ``crs``: value after ramp removal, port, m,
                                                 tag and ``last``, in bin order; ``re``: the
                                                 data REs of each symbol in order with ``sc``,
                                                 every antenna's value and exponent, tag,
                                                 ``left``, ``last`` and ``est_slot``; tokens
                                                 after the symbols that antenna 0 wrote before
                                                 them; no read before every antenna is written
``crs_est``            the CRS REs of a symbol   at ``est_done``: symbol, context and slot,
                       on ``crs``                ``crs_stat_*`` and ``crs_meas_*``; on every
                                                 ``est_rd`` of a completed slot: every
                                                 antenna's estimate, the exponents and the
                                                 noise word
``interp``             an ``re`` beat and the    the channel of every antenna and port, the
                       model's estimates of the  antenna exponents, the noise word, and the
                       CRS symbols that its      RE fields passed through; the estimates
                       taps name                 read on ``est_rd`` for each tap
``equalizer``          ``ch`` beats, paired as   the symbol and SINR of every layer (zero
                       the mode requires, and    above the layer count), sideband fields
                       the subframe's RE count   and tokens;
                                                 ``eq_meas_sinr`` against the sum of the
                                                 checked SINRs of the subframe
``demapper``           one ``eq`` beat           one ``dm`` beat per layer: LLR bytes,
                                                 ``keep``, ``user``, ``group_last``, ``last``,
                                                 ``ctx`` and ``left``; tokens
``arbiter``            the ``dm`` beats of every ``m_axis_llr`` beats in lane order with no
                       lane                      loss or duplication: data, ``keep``,
                                                 ``last`` and ``user``; no beat of another
                                                 carrier inside a group; no output for a
                                                 group whose first beat was stale; the older
                                                 symbol first between lanes;
                                                 ``arb_ctx_free`` in the cycle of each token
                                                 and at no other time
``sss``                the candidates, H and     at ``sss_done``: found, cell ID, frame time,
                       ``cfg_tdd`` at each       CP type and metric against the model's
                       start, one search-stream  detection over the same instants;
                       entry per instant after   ``sss_busy`` in every cycle, the result held
                       ``pss_done``              until the next start, no ``sss_done`` after a
                                                 start or an abort
``streams``            every ready stream        a stalled beat keeps ``valid`` and its
                                                 payload until it moves (``td``, ``re``,
                                                 ``ch``, ``eq``, ``dm``, ``m_axis_llr``)
====================== ========================= =============================================

The CRS estimator is checked against the model's own estimates on every read
of a completed slot. The monitor forms the taps of every port from the time
rule of the Interpolator section (the symbol, the context's number of
downlink symbols and its number), and each tap's bracket from the tap's own
CRS symbol, and fails an RE whose estimates of some tap were never read from
that tap's slot. The expected channel is formed from the model's estimates
of the CRS symbol that each tap names (its context, subframe and symbol).
The monitor keeps them for the present occupant of every slot and for the
one before it, because the last REs of a subframe can leave the interpolator
after the next subframe's CRS symbol has taken their slot. The estimates
last read on ``est_rd`` at the tap's addresses must equal them, so a read
that returns a later occupant of the slot fails in the ``interp`` monitor,
where the ``crs_est`` monitor sees a correct read of that occupant.

The monitors take the CRS symbols, estimate slots and time taps from the
C model. The bound checkers of the RE buffer's estimates and of the CRS
estimate store, and the benches of the RE buffer and the interpolator, take
them from one SystemVerilog package, ``dv/checkers/mqr_crs_taps_pkg.sv``,
written from the Interpolator section Taps and the CRS estimator section
Estimate slots. The package comes first in ``dv/checkers/checkers.f`` and
in the file lists of the two benches, and ``crs_taps_unit`` compares it with
the model.

The tracking monitor runs the timer of the tracking specification on every
group head that the unit accepts, with the CP correlation of the acquisition
subframe and the loop updates of the model, and derotates with the model's
frequency word. The loop statistics enter the model as the CRS estimator
delivered them, and the ``crs_est`` monitor compares them with its own
model. The drift tests take the window slips from the model, whose slips the
monitor has compared one by one with ``trk_slip``. The monitor prints one
line per carrier with the model's updates, slips, acquisition correction and
the largest delay between a model update and the ports.

Each comparison failure prints one line with the time, the monitor, the
transaction number, what was compared, and the expected and received values,
and raises ``$error``. The first 20 failures of a monitor are printed and
the rest are counted. At the end every monitor prints one line of the form
``[fft] monitors: N checks, M mismatches``. A monitor that saw no
transaction prints ``no transaction seen, not checked``, which is not a
pass. The testbench counts the mismatches of every monitor that is switched
on in its own verdict, and fails the test if such a monitor saw no
transaction.

=================== ==========================================================
plusarg             effect
=================== ==========================================================
``+mon_none``       switches every monitor off
``+mon_off_<name>`` switches one monitor off, for example ``+mon_off_interp``
``+mon_print=N``    prints the first N failures of each monitor
``+mon_debug``      prints the estimates behind every interpolator check
=================== ==========================================================

Not checked by the monitors
---------------------------

The tracking monitor acts on a group head when it is accepted on ``fe``,
assuming that the head which starts reception does not advance the phase.
The unit acts on it a few cycles later, so an update is allowed 64 cycles
to show on ``trk_freq``, ``trk_timing`` and ``trk_slip``, and the largest
delay seen is printed. The registers that the timer and the loops read
(frame offset, backoff, CP type, gains and initial word) are taken when
the head or the statistics are accepted, so a write that lands within those
cycles can be reported falsely, and a change of bandwidth during reception
is not modeled. The errors ``ef``, ``et`` and ``e``, the reference ``ref``
and the integrators ``rf`` and ``rt`` are not at the unit's ports and are
compared only through ``cf`` in ``trk_freq`` and ``tm`` in ``trk_timing``.
The monitor still finds the first sample of each window among the last
1,024 derotated samples of the lane before it compares its stamp with the
model's. The PSS correlator outputs are compared only in their unit
testbench, and at the top level only the ranked candidate list is compared.
The SSS detector is compared only at its ports, so an error inside the
transform that does not change the metric after its 14-bit shift is not
seen. The front-end monitor reads the
gain word and the DC shift when a sample is accepted rather than when it
enters the datapath, so a register write while samples wait in an input FIFO
can be reported falsely. The arbiter's age rule is judged in the cycle where
a lane's first beat is accepted, against lanes whose beat had already waited
a cycle, so a grant decided more than one cycle ahead would be reported
falsely; it applies only to the large build. When a context is freed, at
most two of its beats may still be held in the arbiter's output stage. An
interpolator that skips a read of an address that it read before for an
unchanged slot is not detected, because the monitor reuses the value seen at
the earlier read. Latency and throughput are measured by the tests, not by
the monitors.

Coverage
--------

``make coverage`` runs ``dv/coverage.sh``, which runs every test of
``dv/run_tests.sh`` and the search cases of ``make search-ci`` under
Verilator with line and branch counting (``--coverage-line``), merges the
counts of all runs with ``verilator_coverage`` and prints one line per unit
with the lines and branches of ``rtl/`` that were hit. A line is hit when a
statement block that spans it ran, and a branch is one arm of an ``if`` or a
``case``. Points of every instance of a module are added together, and the
testbench has none (``dv/verilator.vlt``). Every Verilator model of the suite
counts these points, so ``make test-verilator`` and ``make coverage`` share
their models (``build/verilator_models``). Sources annotated with their
counts are left in ``build/coverage/annotated``.

Verilator copies a task into every place that calls it, so a top-level test
and every task it calls become one process of the model. Two measures keep
the translation of that process short. The AXI4-Lite model
(``dv/tb/mqr_tb_axil.sv``) runs the handshakes of each channel in one process
of its own, and a register access only hands its transaction over and waits
for it. A write runs on the caller's random state, so a seed draws the same
delays as it did when the caller ran the handshakes itself. The models are
also built with ``-fno-dedup``, because Verilator's search for duplicate
logic walks the whole test process for every duplicate that it finds.

Verilator gives each nonblocking assignment of a process its own pending
update and applies the updates of a time step in the order in which the
statements stand in its model, not in the order in which they ran. Two
assignments to one variable in a step can therefore land in reverse, where a
loop or a repeated task call runs the later one from an earlier line. The RE
buffer unit testbench lost a slot take that way under Verilator, where the
take of a symbol followed the last bin of the symbol before in the same step,
while the simulator ran it as written. Its bins and takes are therefore
driven into the design at the falling edge, and the RE buffer checker asserts
that the first bin of a lane's symbol finds a take of the lane open.

The target is 90 % of the lines and 90 % of the branches of every unit, and
of ``rtl/`` as a whole. The target fails when any unit or the total is below
either figure, when a test fails under Verilator, when a run of the
suite left no counts, when a file of ``rtl/`` has no point and no exclusion, when an exclusion names a line
without a point, when a line of the coverage data or of the exclusions
cannot be parsed, when a covergroup bin was never hit or an illegal bin was
hit, and when a run of the testbenches that bind the cover points left no
covergroup bins. Exclusions are listed in ``dv/coverage_waivers.txt``, each
with its reason. The generated constant tables are excluded as a group.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are SystemVerilog covergroups in the module
``mqr_coverage`` (``dv/tb/mqr_coverage.sv``), which is bound to ``mqr_rx`` in
the top-level and search testbenches. Verilator writes every bin into the
coverage data of the run, next to the line and branch points.
``dv/coverage_report.py`` adds each bin over all runs by its name (covergroup,
coverpoint or cross, bin), so a bin can be hit by either build. Every bin
must be hit at least once. Ignore bins are listed and not required. An
illegal bin stops the run in which it is hit, and a hit illegal bin in the
merged data fails the target as well. The log of each run ends with the
coverage of each covergroup in that run. That figure is for information only,
and Verilator and the simulator weight its bins differently.

================= ========================= ==================================================
covergroup        sampled at                bins
================= ========================= ==================================================
``mode_cg``       every LLR beat of a       the nine modes (``SCHEME``, ``PORTS`` and
                  demapper lane             ``LAYERS``) of one or two layers, crossed with the
                                            modulation of the beat (36 bins): single port,
                                            SFBC, SFBC-FSTD, closed loop on two and on four
                                            ports with one or two layers, and open loop on two
                                            and on four ports with two layers
``wide_mode_cg``  the same, three and four  closed and open loop on four ports with three and
                  layers                    four layers, crossed with the modulation (16 bins)
``crs_edge_cg``   every CRS RE              a CRS on the lowest and on the highest subcarrier
                                            of the band, from the CRS shift of 3GPP TS 36.211,
                                            section 6.10.1.2
``slip_cg``       first sample of a symbol  earlier and later slips crossed with the symbol
                  on antenna 0              whose window they move: 0, 1 to 6, 7 and 8 to 13
``descriptor_cg`` each subframe request     head matches, a late entry dropped, head ahead,
                                            empty queue
``llr_stall_cg``  end of a stall on         1, 2 to 7, 8 to 255 and 256 cycles or more
                  ``m_axis_llr``
``drain_cg``      the write that clears     LLRs of the carrier in the demapper or on the
                  ``INPUT_EN``              output, receiving otherwise, not receiving
``reset_cg``      ``rst_n`` asserted        LLRs in the demapper or on the output, only other
                                            units busy, a search busy
``search_cg``     ``sss_done`` and          a cell found, no cell found, an instant lost at
                  ``pss_overrun``           the PSS searcher
================= ========================= ==================================================

The modulation of a beat is ``MOD1`` on the layers of codeword 1 (3GPP TS
36.211, section 6.3.3.2) and ``MOD0`` otherwise. Every combination of scheme,
ports and layers that a push refuses is an illegal bin of ``mode_cg``
(interface specification, section Validation). Three and four layers are
illegal there as well, because the large build samples them into
``wide_mode_cg``, which only a build of more than two layers constructs, and
the small build refuses them.

A slip onto symbols 1 to 13 takes its direction from the change of the tag's
slip sum. That sum restarts at the subframe boundary, so a slip onto symbol 0
takes its direction from the sign of ``trk_timing`` at the first sample of
symbol 0, which is the timing state left by the close that slipped (tracking
specification, section Loops). It counts only when the previous symbol on
antenna 0 was the last symbol of the previous subframe, and a state of
exactly 0 is not counted. The copy of the descriptor queue takes a push at
its write response, so a push that lands within a cycle or two of a subframe
request can be classified against the queue as it was before the push.

``ahead_stall`` (small build) covers the head-ahead descriptor, the long
output stalls and the drain before reception. It drains a carrier whose
input is enabled but which is not receiving, enables it again once idle,
pushes the descriptor of subframe 6 before subframe 5 starts, which has
none, and requires that subframe 5 is skipped without an underrun.
It holds ``tready`` low for 40, 300 and 600 cycles while LLRs wait, and the
usual checks of the LLR sink apply throughout. The search case ``no_cell``
covers a search that ends without a cell, and the burst of ``overflow``
loses search instants at the PSS searcher.

The target is not part of ``make check``. A complete run over the suite
(86 runs of the test list and 10 search runs) was made on commit 227df3b,
before the estimate guard's rule for a writing lane and the demapper's sign
rule, on 7 slots of a machine shared with other runs. It took 9,983 s of
wall time. The search runs took 1,100 to 2,900 s of processor time each,
and a top-level test about seven times its processor time in the simulator
(``large_drain_fft`` 1,475 s against 205 s).

========== ==================== ====================
unit       lines                branches
========== ==================== ====================
arbiter    31/31 (100 %)        14/14 (100 %)
crs_est    257/257 (100 %)      260/264 (98.5 %)
ctrl       347/347 (100 %)      174/174 (100 %)
demapper   147/147 (100 %)      40/40 (100 %)
equalizer  1037/1221 (84.9 %)   329/364 (90.4 %)
fft        265/265 (100 %)      160/160 (100 %)
frontend   230/234 (98.3 %)     79/80 (98.8 %)
interp     298/298 (100 %)      110/110 (100 %)
pss        187/194 (96.4 %)     118/120 (98.3 %)
re_buffer  204/205 (99.5 %)     217/218 (99.5 %)
shared     43/43 (100 %)        34/34 (100 %)
sss        363/363 (100 %)      252/252 (100 %)
tracking   1407/1407 (100 %)    202/204 (99.0 %)
total      4816/5012 (96.1 %)   1989/2034 (97.8 %)
========== ==================== ====================

Every one of the 106 cover bins was hit. The run failed on three counts. The
equalizer is below 90 % of its lines, because no test selects the four-port
codebook rows of most PMIs (52 lines of the precoder table) and parts of the
SFBC and MMSE sequencers, the pair and MAC units and the solver's column and
substitution stages are never reached. ``search_drain`` ran out of its cycle
budget under Verilator, whose random plan starts the receive 3.4 million
cycles later than the simulator's, and its budget has since been raised to
cover that plan without a rerun under Verilator. The script also expected
counts from ``large_throughput``, which stays outside the suite, and now
reads the suite's own list only.

``sss_unit`` alone, run under Verilator, hits all 363 lines and all 252
branches of the SSS detector that are not excluded. Before the exclusions of
its two unreachable state-machine defaults and of the ``Zs`` clamp (SSS
detector specification, section Testbench), it hits 365 of 371 lines and
every branch.

Formal proofs
-------------

``make formal`` runs one SymbiYosys task per file in ``dv/formal``. The
properties are the assertions of five bound checkers, each written as one
clocked expression so that the proof tool reads it. The same checkers are
bound in every simulation, where they run as ordinary concurrent assertions
(the port checker of the RE buffer keeps a concurrent form of each property
for the simulator).
The ownership rule of the contexts also runs in simulation as a sequence, in
which a granted context is not granted again up to and including the cycle
that frees it or idles the carrier. The lane reader proofs also read two
checkers of invariants that are not bound in simulation. Their invariants are
immediate assertions, so that an induction step of depth 1 sees them in the
cycle they describe. A task passes only when every property holds. A
counterexample, an induction step that fails, an error or the time limit of
the task (20 minutes, and 40 minutes for ``re_count`` and ``re_order``) fails
the target.

===================== ============================== ===============================================
task                  unit, size and method          properties
===================== ============================== ===============================================
``ctrl_queue``        ``mqr_ctrl_queue``, four       a reference queue written from the control
                      entries and four contexts,     unit's specification (sections Subframe
                      unbounded (``abc pdr``)        decision and Contexts) agrees with the design
                                                     on the level, the drops, the underrun and
                                                     no-context events of every decision, the grant
                                                     and its context two cycles after every request,
                                                     and the fields of every context in use; a grant
                                                     never names a context that was in use at its
                                                     decision; at the ports, a granted context is
                                                     never granted again before it is freed or the
                                                     carrier goes idle
``llr_arbiter``       ``mqr_llr_arbiter``, two       every beat taken from a lane and not dropped
                      lanes, unbounded (``abc pdr``) leaves on ``m_axis_llr`` exactly once and in
                                                     order, and nothing else leaves; at most two
                                                     beats are held; a group keeps its lane; the
                                                     first beat of a group is offered in the next
                                                     cycle; tokens are taken at once; the lane in
                                                     progress moves whenever the output has room,
                                                     and a new group starts whenever a beat waits
                                                     and the output can take it
``re_buffer``         ``mqr_rb_lane_reader``, one    no lane holds more than 8 slots, no ring entry
                      antenna, contexts of 1.4 MHz,  is opened again before it has been read, and
                      unbounded (k-induction of      the output queue never overflows; only the
                      depth 3, ``smtbmc``)           last beat of a symbol has no group left
``re_bounded``        the same unit and size,        the properties of ``re_buffer``, and besides:
                      bounded to 20 cycles from      inside a symbol each beat has one group fewer
                      reset (``smtbmc``)             left and a higher subcarrier than the one
                                                     before; while the sink is ready a symbol being
                                                     read issues a group at least every 24 cycles
                                                     (every 112 cycles at 20 MHz in simulation)
``re_count``          the same unit and size,        the invariants of the RE count: every counted
                      unbounded (k-induction of      ring entry holds the number of data REs that
                      depth 1, ``smtbmc``)           the RE classification gives for its tag and
                                                     context, only the entry being counted is not
                                                     counted, the count in progress holds the sum
                                                     of the blocks it has passed, and the symbol
                                                     being read has been counted
``re_order``          the same unit and size,        the order and progress rules of
                      unbounded (k-induction of      ``re_bounded``
                      depth 1, ``smtbmc``)
``re_ports``          ``mqr_re_buffer``, one         on a freely chosen data symbol and the next
                      carrier, two antennas,         data symbol: every beat of the symbol is a
                      contexts of 1.4 MHz that       data RE of it by the rule of section Data REs
                      change at subframe             of the RE buffer, the first beat counts all of
                      boundaries, bounded to 24      them, each later beat has a higher subcarrier
                      cycles from reset (``abc       and one RE fewer left than the beat before, and
                      bmc3``)                        only the last has none left; a freely chosen
                                                     subcarrier leaves exactly once when it is a
                                                     data RE, with the mantissas stored for it on a
                                                     freely chosen antenna and the exponent that
                                                     the stored shift gives, is not written again
                                                     after it has left, and does not leave at all
                                                     otherwise; no beat of the symbol leaves after
                                                     its last, and no beat of the next data symbol
                                                     before it
``re_ports_beats``    the same as ``re_ports``,      the rules of ``re_ports`` that need neither
                      bounded to 27 cycles (``abc    the word nor the RE class: each later beat
                      bmc3``)                        of the symbol has a higher subcarrier and one
                                                     RE fewer left, only the last has none left,
                                                     the chosen subcarrier leaves at most once and
                                                     is not written after it has left, and whole
                                                     symbols leave in order
``re_ports_last``     the same as ``re_ports``,      only the last beat of the symbol has no RE
                      unbounded (``abc pdr``)        left
``re_ports_progress`` the same as ``re_ports``,      once the symbol is complete (both antennas
                      bins streamed as the FFT       written, the estimates it waits for and those
                      does, bounded to 36 cycles     of every CRS symbol ahead of it done, the data
                      (``abc bmc3``)                 symbol before it and the tokens before it
                                                     gone), its first beat leaves within 24 cycles
                                                     in which the sink is ready (124 in simulation,
                                                     for up to 100 empty resource blocks)
``re_cover``          the same as ``re_ports``,      the first beat of a watched symbol with the
                      covers to 24 cycles            watched word, reached in step 23
                      (``smtbmc``)
``re_ramp``           ``mqr_rb_ramp``, unbounded     the CRS RE and the stored word of every bin
                      (k-induction of depth 4,       equal steps 1 to 5 of the ramp removal (RE
                      ``smtbmc`` on bitwuzla)        buffer, section Ramp removal) as
                                                     ``mqr_rb_ramp_checker`` forms them from the
                                                     exact products, and the stored shift is the
                                                     smallest that fits both parts
===================== ============================== ===============================================

The proofs constrain their inputs as the units around them behave. The queue
sees subframe numbers from 0 to 9, and a carrier that is never idle and live
at once. The lane reader sees slots taken only when free, one symbol written
per take, writes that alternate banks, and contexts and an input enable that
do not change. The queue proof follows the subframe field and four payload
bits of each descriptor, and the arbiter proof the low byte of each beat's
data besides its user, last and keep fields. The other bits pass through the
same multiplexers. The reference queue takes the distance between subframe
numbers modulo 10 in five bits, because a 32-bit remainder made the queue
proof's logic about ten times larger. With it the proof took 43 s of
processor time against 184 s before, at the same size and with the same
properties (``make formal-ctrl_queue`` on a shared machine).

``re_cover`` and the tasks whose names begin with ``re_ports`` drive the RE
buffer at its own ports from ``dv/formal/mqr_re_buffer_env.sv``. The FFT delivers
the bins of 128 points, takes a slot only when it is free
and writes one symbol per take, the symbols of different antennas are not
interleaved, and every antenna brings the same symbols in the same order.
Each new symbol follows the one before in its subframe, or opens the next
subframe in the next context round robin, which must be free. The first
symbol after reset may be any downlink symbol of its subframe, and a symbol may skip
any of its bins. Both only widen the proof, and they let a symbol with data
pass within its depth. A token follows the last symbol of a subframe on
antenna 0. A context is in use from the first bin of its subframe until its
token leaves ``m_re``, and its fields do not change while it is in use. The
CRS estimator pulses ``est_done`` for each CRS symbol, with the slot of its
own rule, in symbol order and at any time after the last bin of the symbol
has reached the write stage on both antennas, because only then can its CRS
REs have reached the estimator. The interpolator pulses ``est_release`` only
while a symbol whose last beat has left ``m_re`` is unreleased, and takes no
last beat while seven are. The input enable, epoch, cell ID, CP and duplex
mode do not change.

``re_ports_progress`` also streams the bins as the FFT does. Bins of
consecutive cycles lie in opposite halves of the band, as bit-reversed bins
do, so their writes alternate banks, and the first bins of two new symbols
are at least 8 cycles apart, because a symbol at 1.4 MHz has 128 bins. The
interpolator releases the oldest unreleased symbol within 16 cycles. Without
the first two, writes could hold a read back for as long as the FFT writes
one bank, and a new symbol could restart the RE count of the one before.

The output of the ramp removal is cut free, because ``re_ramp`` proves its
last stage and the model checks its arithmetic in simulation, and the proof
follows the stored word from the write stage to the beat. ``re_ramp`` cuts the
products free and bounds each sum that the checker forms from them below
2^50 in magnitude, as a 24-bit bin and table entries of at most 2^26 give, and the
checker asserts that bound in simulation. Each RAM of the slot stores is replaced by a model
(``dv/formal/mqr_ram_sp_watch.sv``) that keeps the word of one freely chosen
address and returns a free value for every other read, and the proof ties
that address to the watched RE of its antenna and bank. The watched symbols,
subcarrier and antenna are chosen by the solver. In simulation the checker
watches the next data symbol whenever no pair is open, with a subcarrier and
an antenna that step from symbol to symbol.

The unbounded proof of the lane reader needs the invariants of a second
checker, ``mqr_rb_lane_reader_proof_checker``, which only the proofs read.
Every slot held is either still to be written or an entry of the ring, the
write position trails the ring's by the symbol being written, a symbol is
read only while its entry is in the ring, each queue's pointers agree with
its level, the output queue and the beat in flight never exceed its depth,
and every queued beat has the last flag exactly when no group is left.

``re_count`` and ``re_order`` constrain the lane reader further. The first
bins of two symbols are at least 8 cycles apart, because a symbol at 1.4 MHz
has 128 bins and the FFT delivers at most one per cycle. The context fields
that the reader reads, the duplex mode and the cell shift equal their values
of the cycle before, in every cycle. The cell shift is cut from its register
for this, since it follows a cell ID that does not change while the carrier
runs. The outputs of the estimate guard are cut free, because the guard only
holds back slot credits and reads. ``re_order`` also cuts the RE count free
and takes the invariants that ``re_count`` proves, those of
``mqr_rb_lane_reader_proof_checker`` included, as given. ``re_count`` reads
nothing that ``re_order`` proves.

The invariants of both tasks are in ``mqr_rb_lane_reader_order_checker``.
While a symbol is read, the groups it has left equal the data REs of its
current resource block, of the masks queued and of the blocks the mask
producer has not reached, each mask being the classification of its block.
Queued masks are in ascending block order and follow the current block.
When no symbol is read, nothing is left in these stages. The last beat
taken, the queued beats after those that a clear left behind, and the beat
in flight form a chain in which each beat after an open one has one group
fewer left and a higher subcarrier. The end of the chain is open exactly
when the symbol being read has issued a beat, and then it holds the reader's
count and a subcarrier below the next one to be read. The cycles until the
next beat, while the sink stays ready, are bounded by the stage of the
symbol (at most 10), and the wait counter plus that bound never exceeds 24.

``re_bounded`` still checks every rule to 20 cycles from reset, with the
reader's own estimate guard and count and without the further constraints
above. The lane reader's ``est_release`` is a free input in these tasks, and
a pulse with no held references is ignored by the guard. ``re_count`` and ``re_order`` run on bitwuzla, which took 125 s and
89 s of processor time for them against 666 s and 404 s on yices, and the
other tasks keep yices, because bitwuzla was not faster there. The RE buffer
tasks took by the command of their ``make formal-`` targets on a machine
shared with other jobs, each run alone except the tasks at the RE buffer's
ports, which ran beside one other proof:

===================== ================ =========
task                  processor time   wall time
===================== ================ =========
``re_buffer``         36 s             192 s
``re_bounded``        160 s            785 s
``re_ports``          253 s            392 s
``re_ports_beats``    235 s            291 s
``re_ports_last``     212 s            253 s
``re_ports_progress`` 160 s            289 s
``re_cover``          187 s            251 s
``re_ramp``           7 s              8 s
``re_count``          668 s (yices)    2,182 s
``re_order``          441 s (yices)    1,942 s
===================== ================ =========

An earlier run of ``re_count`` on yices, with more jobs beside it, reached
its limit of 2,400 s of wall time in the induction step.

The count invariants tie the count to the design's own RE classification, not
to the specification. The tasks at the RE buffer's ports tie the beats to the
specification's rule, and only the last-flag rule is unbounded there
(``re_ports_last``, whose invariant ``abc pdr`` finds in under 4 minutes). ``abc
pdr`` had decided no property of ``re_ports`` (about 3,500 latches) when it
was stopped after 330 s, on the order rule alone (about 2,750 latches) it
reached its limit of 700 s undecided, as did a run of 450 s after signal
correspondence. The invariants that k-induction would need at the ports (the
ring's entries against the symbols of the environment, the reader's stages and
the output queue against the watched pair and RE) are not written.

The depths reach little beyond the first beat. The shortest path to the first
beat of a watched symbol takes 23 cycles (``re_cover``), so ``re_ports``
checks the first beat of a symbol that starts the run, with its RE class, its
count and its word. The rules between beats of one symbol need a second beat,
and ``re_ports_beats``, which leaves out the word and the RE class, reaches
the first four beats of the symbol (steps 23 to 26). The rule that every data
RE has left by the last beat needs a whole symbol, at least 8 beats at 1.4
MHz, and the order of whole symbols needs a beat of a second data symbol. A
lane takes the slot of its next symbol only once the first bin of the one
before has reached the write stage, and with the RE count, the read masks and
the estimate guard cut free, 24 cycles still held no beat of a second data
symbol (a planted swap of two symbols went unnoticed). ``re_ports_progress``
reaches the bound on the first beat for a symbol that is complete by step 11,
in effect the first data symbol after reset. Beyond these depths the rules are
checked at the ports only in simulation, where the port checker is bound in
the RE buffer testbench and in every top-level test. The solver takes seconds
for each step until a beat can leave and minutes for each step after, so a
deeper bound does not fit in CI. The unbounded tasks of the lane reader still
take one antenna and contexts that do not change.

While it was written, the arbiter proof found two faults of the
design: a group that took its lane before its first beat moved, and a first
beat that waited in the skid register when a drain landed. Both are fixed
(Design review).

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 52 deliberate one-line
faults of the RTL, each applied to its own copy of the sources and never to
the design. A row keeps the old text, the new text and the test that catches
it, which is the shortest test that does: a unit testbench where one catches
the row, else the shortest top-level test. The test must fail by one of its
checks or by its cycle watchdog. The first error reported to the simulator
ends the run, while a testbench that counts its own failures (the solver
bench) runs to its end. A build error or the wall-clock limit is no kill.

======================= ======================================================
test                    rows
======================= ======================================================
``tb_ctrl``             m06, m07, m19, m25
``tb_fft``              m14, m15, m31, m46
``tb_pss``              m18, m26
``tb_interp``           m21, m28, m33 to m38, m42, m43
``tb_rb_gate``          m09, m10, m29, m39, m40, m44
``tb_eq_solve_small``   m32, m47 to m49, m51, m53
``tb_sss``              m45
``tb_crs``              m17, m41, m54
``tb_eq``               m03
``basic_single``        m11 to m13, m16, m20, m30
``drain``               m24
``search_lock``         m08, m23
proved equivalent       m01, m02, m04, m22, m50
waived                  m52
======================= ======================================================

``drain_quiet`` passed with m24 in place, so that row keeps its longer test.
m03 moved from ``basic_sfbc`` to the equalizer bench (``tb_eq``), whose first
SFBC pair differs from the model with it, in 3 s of processor time. m10 moved from ``basic_single``
to the RE buffer bench once the bench checked every CRS symbol's last RE
(``last crs re 3 times``, 3 s of processor time).
``make mutants`` does not simulate the rows proved equivalent or waived
unless they are named. It checks that their old text still applies, and
``make mutants-prove`` holds the proofs. One row is waived (m52, below).

Rows m39 to m46 come from a second draw over the RTL written after the first
(the estimate guard, lane reader, bin map and RE count of the RE buffer, the
CRS estimate and previous-symbol stores, the FFT occupancy unit, the
interpolator and the SSS frequency estimator), with its own seed and the same
operators. Each was
killed at its first failure. Run by ``dv/mutants/run.sh`` with their ids,
the script of ``make mutants``, they took 47 s of processor time together
in one run and 48 s in another, at most 19 s a row (m41, which then ran
against ``basic_single`` and now runs against the CRS estimator testbench in
1 s). This adds to
the ``mutants`` figure below, which was measured before them.

Rows m47 to m54 come from a third draw with its own seed over the files that
no earlier row named: every file of the MMSE solver, which had m32 alone, and
six files of the CRS estimator (the accumulator, Gold sequence generator, LS
estimate, multiplier, previous-symbol store and statistics). The solver took
five rows and the CRS estimator three. The solver bench of the small build
killed the five solver rows in 1 s of processor time each, and the CRS
estimator testbench killed m54 in 1 s, so the six rows add about 6 s to
``make mutants``. m17, m41 and m54 moved to that testbench when it was
written, and it kills each in 1 to 2 s. m12 survived it and keeps
``basic_single``. m50 loads the previous-symbol store's write
registers in cycles that write nothing, and it was proved equivalent in both
builds by 2-induction from reset, with a macro's write data compared only in
the cycles that write it. m52 sets the same store's pending write at reset,
so the store writes its unreset write registers once more. It is waived,
because the pass reads the store only after a group 0 symbol of the same
carrier, subframe and context has written what it reads, which was reasoned
from the RTL but not proved. The proof flow needs the macro's ports to agree,
and they differ in the first cycle after reset. ``basic_single`` and
``reset_traffic`` passed with m52 in place.

Run time
--------

``.ci/run`` runs ``make check`` on a clean clone, with one pool slot per core
(``nproc``) and two make jobs more than there are cores. The pool starts the
search runs first and then the tests of the suite, longest first. The mutant
rows run beside the pool, three jobs for every eight cores and at least one,
also longest first, and they do not wait for the suite's runs that stand for
their baselines. The proofs run at normal priority and every simulation at
nice 10, so a proof takes a core when it needs one. Run by ``make formal
mutants`` with two make jobs on two cores of a shared machine, beside
simulations at nice 10 and jobs of other users, the eight proofs of that time
(before ``re_ports_beats``, ``re_ports_last`` and ``re_ports_progress``) took at most
277 s of wall time (``re_ports``, 204 s of processor time) against limits of
1,200 s and more. The limit of a search run counts from the moment it holds a
pool slot.

The processor time of each part on a machine shared with other jobs is
given below. The earlier figures of ``mutants``, ``search-ci`` and the suite
come from one run of ``.ci/run`` on 8 cores, and the others from each
target run alone. Of ``formal``, ``ctrl_queue`` went from 184 s to between
43 s and 54 s. ``mutants`` was measured as ``make check`` runs it, with the
suite's results as its baselines. The search runs need nearly all of their
cycles, because each acquires a cell over several half-frames. The samples
that the transmitter sends before the carrier is enabled are now drawn in zero
time, which leaves every result line as it was. The eight runs took 1,591 s,
run two at a time by the runner of ``make search-ci``, against 1,680 s in
``.ci/run``, a difference within the spread of processor time between runs
on a loaded machine. Asked to keep its compiled work between runs, the
simulator kept nothing between two runs of the search bench and saved no
time, so each run still builds its own model.

=============== =================== =================== ==========================
part            before              now                 measured by
=============== =================== =================== ==========================
``lint``        32 s                32 s                ``make lint``
``elab``        3 s                 3 s                 ``make elab``
``formal``      1,041 s             about 910 s         ``make formal-``\ *task*
``mutants``     1,483 s             775 s               ``make mutants``
``search-ci``   1,680 s             1,591 s             ``make search-ci``
suite           12,815 s            not measured here   ``make test-suite``
=============== =================== =================== ==========================

Sustained throughput
--------------------

``large_throughput`` loads both carriers of the large build as heavily as a
descriptor allows: four CRS ports, four layers of 256QAM on both codewords
and every RB allocated, in 20 consecutive subframes per carrier. The
carriers start in the same cycle, on cells 61 and 68, over the unitary
profile at 30 dB SNR with offsets of +300 and +100 Hz and one sample clock
10 ppm slow, so both loops run at ``LOOP_GAIN`` 0x4162 and the windows slip.
The subframes cycle through closed loop at PMIs 0, 14, 6, 9, 3 and 12 and
open loop. The LLR sink drops ``tready`` on a random 10 % of cycles, and
every unit monitor compares its unit with the model throughout.

The test fails on any of these:

* an input overflow, which is a sample not accepted before the next is due
  or a non-zero ``OVERFLOWS`` in ``LANE_STATUS`` (read once per subframe and
  at the end),
* an LLR missing, extra or out of order. The sink checks every beat against
  the transmitter's records, and the LLRs of every subframe, counted from
  ``tkeep`` on ``m_axis_llr``, must equal the bits of its records,
* a subframe whose last LLR leaves more than 30,720 cycles after its last
  input sample,
* window slips more than one away from the drift in samples,
* a 256QAM sign-error rate above 3·10^-2, a monitor mismatch, or the cycle
  budget of 8,000,000.

The test prints the LLR count and the latency of every subframe, the slips,
the FIFO peak and overflow count of every lane from ``LANE_STATUS``, and the
worst latency. The full run takes about 11 minutes of processor time, so it
runs only in ``make throughput``. ``make test`` runs
``large_throughput_short``, the same traffic for three subframes per
carrier, which took 100 s.

==================================== ============ ===============================================
quantity                             limit        ``make throughput``
==================================== ============ ===============================================
latency, worst subframe              30,720       28,182 cycles (carrier 1), 27,931 on carrier 0
LLRs per carrier, 20 subframes       the records  8,158,208 on each carrier, every subframe equal
                                                  to its records (397,312 to 409,600)
input FIFO peak (``PEAK``)           32           1 on lanes 0 to 4, 2 on lanes 5 to 7
input overflows                      0            0 on every lane
window slips per carrier             6.14 ± 1     6
256QAM sign-error rate               3·10^-2      4.19·10^-3
unit monitor mismatches              0            0
run time                                          744 s on a shared machine
==================================== ============ ===============================================

These figures were taken on the RTL with time interpolation, the FFT's token
outside its size rule, the folded solver and the banked estimate store, but
before the chain carried 19-bit samples and 24-bit bins. ``make throughput``
has not been run on the present RTL, whose interpolator has a latency 5
cycles longer. Before time interpolation, at 2 ppm, the worst
latency was 30,145 cycles, and at 10 ppm the 256QAM sign-error rate of the
short form was 3.55·10^-2, above its limit.

Accuracy measurement
--------------------

``make accuracy`` (``dv/numpy/run_accuracy.sh``) runs the test
``large_accuracy`` of the large build once per mode and input level, eight
runs in all, and compares the equalized points of each with a
floating-point model written in NumPy (``dv/numpy``) on the same received
samples. The runs are started two at a time (``JOBS``) by the job loop of
``dv/numpy/run_jobs.sh``, which ``make stage-swap`` also uses, three at a
time. The runs take the condition below.

=================== ==========================================================================
item                value
=================== ==========================================================================
signal              20 MHz FDD, normal CP, CFI 2, every RB allocated with 16QAM PDSCH, P_A
                    0 dB (code 4), P_B 1
cells               61 on carrier 0 and 68 on carrier 1, both carriers in the same mode
modes               ``sfbc2``: SFBC on two ports, ``sfbc4``: SFBC-FSTD on four ports,
                    ``mmse2``: closed loop on two ports with two layers at PMI 0, ``mmse4``:
                    open loop on four ports with four layers
channel             the multipath profile of section Channel at 300 Hz Doppler, fading on
                    its own for every pair of port and receive antenna
receive antennas    4
noise               25 dB SNR (CRS EPRE over the noise energy per RE at each antenna)
frequency offset    +300 Hz on carrier 0, +100 Hz on carrier 1, the initial frequency word
                    equal to the offset, both loops off
subframes           8 per carrier, received after one subframe without a descriptor
seeds               testbench seed 5, so transmitter seeds 10 and 11 (twice the testbench
                    seed plus the carrier)
=================== ==========================================================================

The seven taps of the profile span 80 samples (2.6 µs), well inside the
normal CP of 144 samples, so no symbol reaches into the next one and the
error left is that of the receiver. Their rms delay spread of 258 ns gives a
coherence bandwidth (correlation 0.5) of about 770 kHz. Because that is only
17 times the CRS spacing of one port (45 kHz), the channel changes visibly
between CRS while they still resolve it, which is the case that linear
interpolation in frequency must handle. At 300 Hz Doppler the coherence time
is about 1.4 ms, so the channel moves within a subframe and time
interpolation matters.

The input level is set by the transmitter's backoff. The top level puts the
mean symbol power of the mode, averaged over the fading, 0.5 dB below the top
of the FFT's 6 dB window (FFT section, Scan and normalization). The bottom
level puts it 0.5 dB above the bottom of the window. The two levels lie on
either side of the same boundary of the shift, 1 dB apart. Every symbol and
antenna fades on its own, so at either level the symbols spread over the
whole window, and the script prints their mean position and the share in the
upper half.

======== ====================== =========================
mode     backoff, top (dB)      backoff, bottom (dB)
======== ====================== =========================
sfbc2    11.93                  10.93
sfbc4    14.49                  13.49
mmse2    11.93                  10.93
mmse4    14.49                  13.49
======== ====================== =========================

Stream data
~~~~~~~~~~~

Each run writes its data under ``build/accuracy/<mode>_<level>``:

=============== =================================================================================
file            contents
=============== =================================================================================
``plan.txt``    the settings, the seeds and the transmitter's records of every subframe
                (symbol, subcarrier, layers and bits of every PDSCH RE)
``td.txt``      every ``td`` sample of both carriers, after the design's window and
                derotation, with the tag's ``adv`` and ``slip`` and ``trk_freq`` at the first
                sample of each symbol and antenna
``crs.txt``     every CRS RE on ``crs``, after the ramp removal
``ch.txt``      every ``ch`` beat: received REs, channel, their exponents and the noise word
``eq.txt``      every ``eq`` beat: the equalized points and SINR words of every layer
``sat.txt``     the exponent and the ``fft_sat`` mark of every symbol at its last bin
=============== =================================================================================

Model
~~~~~

The model (``dv/numpy/mqr_np_model.py``) is written from this
specification alone, in double precision, with no rounding and no
saturation. It starts from the windowed and derotated samples of ``td``, so
the window placement and the derotation are those that the design's
tracking left, and it takes ``adv`` of every symbol from the tag. Its steps
are:

1. the FFT of every window and the map of bins to subcarriers (RE buffer
   section, Bin intake),
2. the ramp removal e^(+j2π·ks·adv/N),
3. the LS estimates Y·conj(r) of every CRS with the Gold sequence of the
   CRS estimator section,
4. the noise variance of each CRS symbol from the second differences of its
   estimates over every antenna and port, divided by 6 and their count,
5. linear interpolation in frequency with the bracket, DC and band-edge
   rules of the interpolator section, and the amplitude ratio of P_A and
   P_B,
6. time interpolation by the taps and weights of the interpolator section
   (section Taps), with the noise variance of port 0's first tap, or, for
   comparison, a hold of the most recent CRS symbol of each port in the
   subframe,
7. SFBC and SFBC-FSTD by the pair step of the equalizer section, with the
   SINR D/σ², or MMSE with the precoders of the equalizer section, the bias
   removed as x̃/β and the SINR β/q.

The SINR of layer l is Σ|s|² / Σ|x − s|² over every RE of the 16
subframes, with s the transmitted point of the records and x the unbiased
equalized point, the ``eq`` word times 2^-9 for the design. Both SINRs come
from the same received samples, and the design's must lie within 0.3 dB of
the model's with time interpolation, in every mode, level and layer. With
four ports the figures of the interpolated symbols (2 to 7), of symbol 8 (a
CRS symbol of ports 2 and 3) and of the symbols after it (9 to 13) are also
given apart. The reported SINR is the mean of the SINR words (which saturate
at 1023.98, 30.1 dB) for the design, and the mean of the model's SINR, capped
at the same value and uncapped. The standard error of each figure is a
jackknife over the 16 subframes, and that of the difference the spread of the
per-subframe differences.

To find the stage that loses, the script also equalizes in double precision
three mixtures of the two: the design's ``ch`` beats (received REs, channel
and noise word), which leaves only the equalizer's arithmetic out, the
model's channel with the design's received REs, and the design's channel
with the model's received REs. The design's values enter the model's units
through one complex factor per symbol and antenna, fitted between the two
sets of received REs. The script also prints the difference between the
design's channel and the model's, relative to the channel power, for both
time rules.

The FFT_SAT registers read at the end of a run must equal the number of
``fft_sat`` marks on the bin stream, or the script fails. A CRS estimate is
counted as saturated when the CRS estimator's least-squares rule, applied to
the design's CRS RE, leaves 20 bits. That is the width of an earlier
estimate word, not of the present 24-bit one, so the script's count of
saturated estimates does not match the design's. A run fails when its simulation fails,
when a file is missing or cannot be parsed, or when the beats of a subframe
differ from its records in number or order.

The self test (``dv/numpy/selftest.py``, ``numpy_selftest`` in ``make
test``) checks the model against direct formulas on small cases: the time
weights against the values listed with the rule, exact interpolation of a
channel linear in frequency for every shift (across DC and beyond both band
edges), a tone on one subcarrier with the window advanced, LS estimates of a
known channel and the noise variance of white noise within 5 %, SFBC and
SFBC-FSTD on noiseless pairs, orthogonal precoder columns of power 1/υ for
every legal precoder, MMSE against the explicit inverse with the one-layer
SINR ``|h|²/σ²``, spot points of the modulations of 3GPP TS 36.211 section 7.1
and their unit power, and three amplitude ratios.

Results
~~~~~~~

The figures below come from ``make accuracy`` on commit f3c151f, whose
chain carried 16-bit samples to the FFT and 20-bit bins. On commit b8e9949,
whose RTL is the present one, every difference is again 0.00 dB, no FFT
symbol or CRS estimate saturates, and the design's channel lies 103.6 to
105.4 dB below its own power from the model's. SINRs are in dB, one value per layer. Every unit monitor compared its unit with
the C model throughout the runs and found no mismatch.

====== ====== ============================= ============================= =============== ===================== ========= ===========
mode   level  design                        model                         difference      reported: design,     FFT_SAT   CRS
                                                                                          model capped, model   symbols   estimates
                                                                                                                          saturated
====== ====== ============================= ============================= =============== ===================== ========= ===========
sfbc2  top    27.05                         27.05                         0.00            29.86, 29.86, 31.12   0         0
sfbc2  bottom 27.05                         27.05                         0.00            29.86, 29.86, 31.12   0         0
sfbc4  top    21.92                         21.92                         0.00            30.08, 30.08, 33.55   0         0
sfbc4  bottom 21.92                         21.92                         0.00            30.08, 30.08, 33.55   0         0
mmse2  top    23.10, 22.86                  23.10, 22.86                  0.00, 0.00      26.96, 26.95, 27.10   0         0
mmse2  bottom 23.10, 22.86                  23.10, 22.86                  0.00, 0.00      26.96, 26.95, 27.10   0         0
mmse4  top    9.66, 9.69, 9.64, 9.65        9.66, 9.69, 9.64, 9.65        0.00 (each)     21.66, 21.65, 21.67   0         0
mmse4  bottom 9.66, 9.69, 9.64, 9.65        9.66, 9.69, 9.64, 9.65        0.00 (each)     21.66, 21.65, 21.67   0         0
====== ====== ============================= ============================= =============== ===================== ========= ===========

The reported SINRs of mmse2 are those of layer 0 (layer 1: 26.81, 26.81 and
26.86), and the four layers of mmse4 agree to 0.01 dB. Each run holds 896
FFT symbols of carrier and antenna, and 102,400 (two ports) or 153,600 (four
ports) CRS estimates. With four ports the symbols are also measured by the
taps of ports 2 and 3, on layer 0:

====== ====== ============================ ============ ============ ============ =====================
mode   level  symbols                      design       model        difference   hold of the most
                                                                                   recent CRS symbol
====== ====== ============================ ============ ============ ============ =====================
sfbc4  top    2 to 7, interpolated         26.46        26.47        0.00         16.12
sfbc4  top    8, one tap                   27.93        27.93        0.00         25.07
sfbc4  top    9 to 13, extrapolated        19.27        19.27        0.00         16.76
sfbc4  bottom 2 to 7, interpolated         26.46        26.47        0.00         16.12
sfbc4  bottom 8, one tap                   27.93        27.93        0.00         25.07
sfbc4  bottom 9 to 13, extrapolated        19.27        19.27        0.00         16.76
mmse4  top    2 to 7, interpolated         12.37        12.37        0.00         0.19
mmse4  top    8, one tap                   12.44        12.44        0.00         9.16
mmse4  top    9 to 13, extrapolated        7.64         7.63         0.00         0.63
mmse4  bottom 2 to 7, interpolated         12.37        12.37        0.00         0.19
mmse4  bottom 8, one tap                   12.44        12.44        0.00         9.16
mmse4  bottom 9 to 13, extrapolated        7.63         7.63         0.00         0.63
====== ====== ============================ ============ ============ ============ =====================

Every difference rounds to 0.00 dB, against the limit of 0.3 dB. The
standard error of the differences over the 16 subframes is below 0.001 dB
over all symbols and at most 0.001 dB in a class of symbols. The SINRs
themselves vary by 0.13 to 0.22 dB (standard error) with the fading of these
16 subframes. The mixtures agree with the design to 0.01 dB, so neither the
FFT, the estimates nor the equalizer's arithmetic loses a measurable share.
The difference between the design's channel and the model's lies 84 to
89 dB below the channel power.

The reported SINR exceeds the measured one by 3 dB (sfbc2, mmse2) to 12 dB (mmse4)
in the model as in the design, because it takes the channel estimate as
exact. The SFBC modes report a mean near 30 dB because their SINR words
saturate at 1023.98.

The two levels differ little, because each symbol and antenna fades on its
own and spreads over the whole 6 dB window at either level. In the upper
half of the window lay 39 to 58 % of the symbols at the top level and 24 to
32 % at the bottom level. No FFT symbol and no CRS estimate saturated at
either level, and no figure changed by more than 0.01 dB between the
levels.

The RTL before time interpolation, which held the most recent CRS symbol of
each port, was measured by the same target. It agreed with the model's hold
to within 0.01 dB in every mode and level, and it lay below the model with
time interpolation by 7.14 dB (sfbc2), 5.27 dB (sfbc4), 7.46 and 7.49 dB
(mmse2) and 7.88 to 7.92 dB (mmse4). The mixtures put that whole loss in
the channel.

``make accuracy`` took 12 minutes of wall time for its eight runs, two at
a time on a shared machine, and each run writes about 70 MB of stream data.

Not measured
~~~~~~~~~~~~

The model starts from the design's windowed and derotated samples, so the
window placement, the slips and the oscillator are not judged by this
target (the tracking monitor compares them with the C model). The loops are
off in the accuracy runs. Only the 20 MHz FDD normal-CP condition above was
run, on one pair of seeds.

Sign errors by stage
--------------------

``make stage-swap`` (``dv/numpy/run_stage_swap.sh``) finds the stage that
raises a sign-error rate while every unit monitor is clean. It runs
large_mmse_multipath on seed 76 (``MULTIPATH_SEEDS`` names more) and
stall_reuse on seed 98 with ``+reuse_mod_cycle``, which sends QPSK, 16QAM,
64QAM and 256QAM in subframes 1 to 4, once with its stalls and once with
``+reuse_no_stall``. Each run takes ``+dump_dir``, which writes the files of
section Stream data and two more: ``est.txt``, the estimates and noise word of
every CRS symbol as the CRS estimator monitor's model forms them and compares
them with every read, and ``llr.txt``, every LLR beat that the sink checked. A
run counts when it ends with its verdict and with no error but a sign-error
limit.

``dv/numpy/stage_swap.py`` puts each run through the model of section Model
in chains that take the design's values up to one stage and the model's
after it. A float chain decides each bit by the nearest constellation point,
which is the sign of a max-log LLR. The design's rate is counted from its LLR
beats as the sink counts it, with a zero LLR as an error, and the script
fails unless that count equals the run's log. It also replays the integer
steps of the demapper section on the design's equalized and SINR words, fails
unless they give the design's LLRs, and repeats them with the changes of the
last table. The thermal noise per RE is measured in the FFT bins outside the
used band, 100 bins clear of each edge, where the transmitter puts noise
alone. On seed 76 of large_mmse_multipath the CRS power lies 39.1 to 40.6 dB
above it, as the SNR of 40 dB requires.

Results
~~~~~~~

The figures of this section were taken before the chain carried 19-bit
samples and 24-bit bins, and ``make stage-swap`` has not been run on the
present RTL. Over the subframes that large_mmse_multipath checks, seed 76
gives 619,872 bits of 64QAM and 309,248 of 256QAM. QPSK and 16QAM make no error at any
stage. SINR is the post-equalization SINR of section Model over the REs of the
modulation.

========================= ============= ========== ========= ============== ========== =========
design values up to       64QAM errors  rate       SINR (dB) 256QAM errors  rate       SINR (dB)
========================= ============= ========== ========= ============== ========== =========
none (float model)        105           1.69·10^-4 31.87     135            4.37·10^-4 33.44
FFT bins                  106           1.71·10^-4 31.87     134            4.33·10^-4 33.44
LS estimates              106           1.71·10^-4 31.87     134            4.33·10^-4 33.44
noise variance            106           1.71·10^-4 31.87     134            4.33·10^-4 33.44
interpolator              106           1.71·10^-4 31.87     134            4.33·10^-4 33.44
MMSE solve, bias removal  106           1.71·10^-4 31.87     134            4.33·10^-4 33.43
demapper                  108           1.74·10^-4 31.87     136            4.40·10^-4 33.43
========================= ============= ========== ========= ============== ========== =========

The interpolator forms the frequency and time weights of a tap in one
product, so the two do not appear apart at any port. Its channel is compared with
the model's interpolation of the design's estimates in the symbols that take
one time tap and in those that take two. Each stage's output differs from the
model's on the same input by:

=========================== ============================ ====================
output                      large_mmse_multipath, seed   stall_reuse, seed 98
                            76
=========================== ============================ ====================
FFT bins, data REs          −90.0 dB                     −89.6 dB
FFT bins, CRS REs           −90.2 dB                     −89.8 dB
LS estimates                exact                        exact
noise variance              −0.004 dB                    −0.003 dB
channel, one time tap       −102.1 dB                    −103.7 dB
channel, two time taps      −91.3 dB                     −94.0 dB
equalized points            −62.0 dB                     −62.0 dB
=========================== ============================ ====================

The noise variance row is the mean ratio of the design's noise word to the
model's, and the others are the squared difference over the power. The
equalized points differ by the rounding into their 2^-9 word.

The demapper adds two 64QAM errors and two 256QAM errors to those of the
equalized points. It gives 4 zero LLRs of 64QAM and 4 of 256QAM, each from a product
Δ · w of exactly 0, and in two of each the bit's nearest point was right.
Before step 5 of the demapper gave a zero LLR the sign of a non-zero product,
the design made 663 64QAM errors (1.07·10^-3) and 492 256QAM errors, and of
its 650 64QAM zero LLRs 557 belonged to bits whose nearest point was right.
Those zero LLRs came from REs with a low SINR word, where step 5 rounds an
LLR within ±0.5 to zero with ``LLR_SCALE`` at 1.0. The SINR words
are low because the noise variance of the CRS estimator section takes the
curvature of the channel over six subcarriers as noise. On this profile at
40 dB it lies 13.3 to 14.7 dB above the thermal noise in the design and in
the model alike, which lowers every SINR word and LLR magnitude by as much.
The taps of section Channel alone, faded at random, give a second-difference
term 26.1 dB below the channel power over CRS six subcarriers apart, which is
13.9 dB above a noise 40 dB down. On seed 76 the mean SINR word of the
checked subframes therefore lies 9.1, 7.9 and 6.2 dB below the measured SINR
of the design's points with one, two and three layers, where section
Accuracy measurement finds it above at 25 dB SNR. Over the six seeds below
the differences are 10.2, 7.3 and 5.3 dB. The decisions hardly
depend on it. With the thermal noise the model makes
114 64QAM errors instead of 105 on seed 76, and 305 instead of 383 over the
six seeds below.

Six seeds of the same test, from the same target with ``MULTIPATH_SEEDS``
set to 76 to 81, give:

==== ============ ============ ================ ================ =============
seed design rate  float model  design zero LLRs former step 5    thermal noise
==== ============ ============ ================ ================ =============
76   1.74·10^-4   1.69·10^-4   4                1.07·10^-3       2.02·10^-4
77   1.74·10^-4   1.73·10^-4   4                6.00·10^-4       1.03·10^-4
78   1.06·10^-4   1.03·10^-4   4                4.36·10^-4       7.26·10^-5
79   1.32·10^-4   1.29·10^-4   3                5.60·10^-4       1.13·10^-4
80   1.61·10^-6   1.61·10^-6   0                3.07·10^-5       3.23·10^-6
81   4.52·10^-5   4.19·10^-5   2                1.02·10^-4       4.03·10^-5
==== ============ ============ ================ ================ =============

All rates are of 64QAM. The last two columns replay the former step 5, which
left a zero LLR at 0, on the design's words, the second with the SINR of the
design's channel over the thermal noise. Over the six seeds the design makes
393 64QAM errors in 3,719,232 bits (1.06·10^-4) and the float model 383
(1.03·10^-4), so the design and a floating-point receiver of the specified
algorithm both meet the limit of section Testbench on this channel with
margin. Seed 78 saturated 5 of its 672 FFT
symbols, which sets its data-RE bin difference at −63.7 dB and changes no
decision.

In stall_reuse every stream file and every LLR is identical with and
without the stalls, so the stalls play no part. The design meets the 16QAM
and 64QAM limits:

========================= ============ ============ ============ ============
design values up to       16QAM errors rate         64QAM errors rate
========================= ============ ============ ============ ============
none (float model)        1            1.81·10^-5   42           5.13·10^-4
equalizer (MRC)           1            1.81·10^-5   43           5.25·10^-4
demapper                  1            1.81·10^-5   43           5.25·10^-4
========================= ============ ============ ============ ============

The run checks 55,200 bits of 16QAM and 81,936 of 64QAM, at a
post-equalization SINR of 29.4 to 29.5 dB. The stages before the equalizer
give the float model's counts, as in large_mmse_multipath. The design gives
two zero LLRs of 64QAM, each from a product of exactly 0 and on a bit whose
nearest point was wrong, so they add no error. Before the sign rule of step 5
it made 19 16QAM errors and 600 64QAM errors, all but one of them zero LLRs.
The noise word lies 14.3 dB above the thermal noise.

``make stage-swap`` took 306 s of processor time and 170 s of wall time, its
three runs side by side on a shared machine, and 1,220 s and 611 s with the
six seeds.

Demapper changes
~~~~~~~~~~~~~~~~

The first row is the design's rate, which the demapper's steps replayed on
the design's words give LLR for LLR. The other rows replay the former step 5,
which left a zero LLR at 0, alone and with one more change:

============================================ =========================== ===========================
demapper                                     large_mmse_multipath, seed  stall_reuse, seed 98,
                                             76, 64QAM                   16QAM and 64QAM
============================================ =========================== ===========================
as specified, ``LLR_SCALE`` 1.0              1.74·10^-4                  1.81·10^-5, 5.25·10^-4
zero LLR left at 0                           1.07·10^-3                  3.44·10^-4, 7.32·10^-3
zero LLR left at 0, ``LLR_SCALE`` 4.0        2.94·10^-4                  5.43·10^-5, 1.59·10^-3
zero LLR left at 0, SINR over thermal noise  2.02·10^-4                  1.81·10^-5, 6.10·10^-4
============================================ =========================== ===========================

Giving a zero LLR the sign of a non-zero product brings both tests within
their limits and to the float model's rate. The demapper forms the zero and
sign tests of each product beside its rounding adder, so its latency stays at
14 cycles. A larger ``LLR_SCALE`` alone does not meet the limits. A noise variance
that excludes the channel's curvature would also meet both limits, but the
bins outside the used band measure it only where the noise is white across
the sampled band, as it is in this transmitter.

Not measured
~~~~~~~~~~~~

As in section Accuracy measurement, the chains start from the design's
windowed and derotated samples. The specification does not say how a zero
LLR counts, and the sink counts it as an error. The thermal noise of the
tables is measured from the samples, not taken from the transmitter. The stall_reuse figures are from one seed and
one order of modulations. The probe that first found them sent its
modulations in another order and reported 2.7·10^-4 and 7.9·10^-3. The
larger ``LLR_SCALE`` and the SINR over the thermal noise were not run in the
RTL.

Search measurement
------------------

The cell-search target is measured on the large build, whose search path
has four antennas. The testbench ``dv/search/tb_search.sv`` resets
``mqr_rx_large``, drives carrier 0 from the transmitter and runs one search
through the registers, as software would. One trial takes up to about 12
million cycles (section Results), so the trials run outside ``make test``,
one simulator process each.

============================ ============================================================
item                         value
============================ ============================================================
signal                       20 MHz FDD, normal CP, one CRS port, CFI 2, every subframe
                             fully allocated with QPSK PDSCH at P_A 0 dB and P_B 0
cell ID                      uniform over 0 to 503
frame timing                 uniform over the frame (random first subframe, and 0 to
                             30,719 samples sent before the input enable)
frequency offset             uniform over -13.5 to +13.5 kHz
channel                      flat, one unit-magnitude gain per receive antenna with a
                             phase of its own, no Doppler and no clock drift
noise                        white Gaussian, independent per antenna
SNR                          -6 dB per antenna
input                        one sample per 10 cycles on lanes 0 to 3, all four in the
                             same cycle
``GAIN``, ``DC_SHIFT``       4096 (unity gain) and 0 (DC removal off)
``SEARCH_CFG``               carrier 0, ``HALFFRAMES`` 4, ``THRESHOLD`` 96 (6.0 times the
                             noise floor)
============================ ============================================================

Every occupied RE, PSS and SSS included, carries the CRS EPRE. The SNR as the
transmitter defines it (CRS EPRE over noise energy per RE) is therefore also
the signal power in the occupied 18 MHz over the noise power in the same band.
Measured over the whole 30.72 MHz the ratio is 2.3 dB lower.

After ``START`` the testbench waits for ``irq``, with only ``SEARCH_DONE``
enabled, and reads ``IRQ_STATUS``, ``SEARCH_STATUS``, ``SSS_RESULT``,
``SSS_TIME`` and ``SSS_METRIC``. A trial is correct when ``DONE`` and
``FOUND`` are set, ``CELL_ID`` equals the transmitted cell ID, ``CP_EXT`` is
0, and ``SSS_TIME`` lies within ±16 Ts (modulo 307,200) of the sample counter
value of the first sample of subframe 0. That value follows from the
transmitter's first subframe and the index of the first sample accepted after
the input enable, because the sample counter is 0 until then. The tolerance
is one sample of the 1.92 Msps search stream, which is the step of the PSS
timing, and it lies well inside the normal CP that the tracking unit starts
from.

At the end of every search the testbench also reads ``SEARCH_OVERRUNS``,
``IRQ_STATUS`` and the ``OVERFLOWS`` count of lanes 0 to 3, and requires
these values:

==================== ==============================================================
register             value
==================== ==============================================================
``SEARCH_STATUS``    ``PSS_DONE`` and ``DONE`` set, ``BUSY``, ``OVERRUN`` and
                     ``FAILED`` clear
``IRQ_STATUS``       ``SEARCH_DONE`` and ``PSS_DONE`` set, ``OVERFLOW`` and
                     ``SEARCH_LOST`` clear
``SEARCH_OVERRUNS``  0
``LANE_STATUS[l]``   ``OVERFLOWS`` 0
==================== ==============================================================

The samples arrive at the nominal rate and no subframe is received, so no
input sample is dropped, and at 20 MHz an instant is then never lost (PSS
searcher, section Input queue). No search run therefore reaches a lost
instant or a failed search, and a count above 0, ``OVERRUN``, ``FAILED`` and
``SEARCH_LOST`` are read only in the control unit's tests. The testbench
clears ``SEARCH_DONE`` and ``PSS_DONE`` after each search, so the next search
must set both again.

A trial also fails when any of these occurs:

* the search has not finished after ``2 + H + 8 × (C + 1)`` half-frames from
  the start (46 half-frames for H = 4), the longest search that the PSS
  searcher and SSS detector allow with eight candidates,
* the four lanes are accepted in different cycles, or a sample is not
  accepted before the next one is due,
* an AXI4-Lite access answers ``SLVERR``,
* an assertion of the bound PSS or SSS checkers fires, or the simulator
  reports an error or exits non-zero.

``make search`` runs ``dv/search/run_search.sh`` on seeds 1 to 200, eight
trials at a time. It prints the result line of every trial, the rate and a
final line ``N passed, M failed``, and it fails when fewer than 95 % of the
trials are correct or when a planned trial was not run. A trial also fails
when the SSS monitor did not compare its result with the model or found a
difference, and likewise for the PSS monitor (``dv/search/mqr_pss_monitor.sv``,
bound to ``mqr_pss_search``). That monitor keeps every instant of the search
stream, from 256 instants before the start, and at ``pss_done`` compares
the candidate count and each candidate's rank, root, time, fhyp and metric
with ``mqr_pss_search`` of the model over the same instants. It assumes that
an instant is issued in the cycle its last beat arrives, which holds at the
nominal rate, and it does not compare a search in which an instant was lost
(a failed search must then send no candidate). ``make search-ci`` runs seeds 1, 2 and 3 and the directed cases
``cfo_high`` (+7.4 kHz at 10 dB SNR), ``cfo_low`` (-7.4 kHz, two searches
back to back), ``restart`` (an abort in the middle of the first SSS
transform, then a new search), ``no_cell`` (-20 dB SNR and a threshold of
255, with ``+expect_none``) and ``tdd_cp_ext`` (a TDD cell with extended CP
and ``CELL_CFG.TDD`` set), each of which must pass and none of which counts
in the rate. Besides the end of each search, these cases read the search
registers at these points:

=========== ====================== ===============================================
case        read                   value
=========== ====================== ===============================================
cfo_low     after the second start ``SEARCH_STATUS`` with ``BUSY`` alone set,
                                   ``SSS_RESULT`` 0, no search bit of
                                   ``IRQ_STATUS``, ``SEARCH_OVERRUNS`` 0, no lane
                                   overflow
restart     250,000 cycles after   ``SEARCH_STATUS`` with ``PSS_DONE`` alone set,
            the abort              ``PSS_DONE`` in ``IRQ_STATUS`` without
                                   ``SEARCH_DONE``, ``SEARCH_OVERRUNS`` 0, no lane
                                   overflow, then both interrupts cleared
no_cell     end of the search      ``FOUND`` clear, and ``SSS_RESULT``,
                                   ``SSS_TIME`` and ``SSS_METRIC`` 0
=========== ====================== ===============================================

``make coverage`` also runs ``tdd`` (+3 kHz, a TDD cell with normal CP) and
``cp_ext`` (-3 kHz, an FDD cell with extended CP), which stay out of ``make
check`` for its processor time. In these two cases and in ``tdd_cp_ext`` the
transmitter places the PSS and SSS of the cell's duplex mode and CP (3GPP TS
36.211, sections 6.11.1.2 and 6.11.2.2), the CP type is left for the search
to find, and the result must give the cell, the CP type and the frame time.
The runner reads these variables:

================== ============= =================================================
variable           default       meaning
================== ============= =================================================
``N``              200           number of trials
``FIRST_SEED``     1             seed of the first trial
``SEEDS``                        explicit list of seeds, instead of ``N`` and
                                 ``FIRST_SEED``
``JOBS``           8             trials in parallel
``LIMIT_MINUTES``  0 (none)      no trial is started after this time
``TRIAL_TIMEOUT``  3600          wall-clock limit of one trial in seconds
``SEARCH_ARGS``                  more plusargs for every trial
``CASES``                        directed cases to run besides the trials
================== ============= =================================================

The testbench takes ``+seed``, and ``+snr``, ``+cfo``, ``+halfframes``,
``+threshold``, ``+channel=multipath``, ``+doppler``, ``+watchdog``,
``+tdd``, ``+cp_ext``, ``+searches``, ``+abort_in_sss`` and ``+expect_none``
to change the conditions above. Results are counted only under the conditions
in the table.

Results
~~~~~~~

The figure below comes from ``make search``'s runner on seeds 1 to 200, run
as two halves in parallel on a shared machine (seeds ascending and
descending, seven trials at a time). It was taken on the RTL before the last
changes to the search path in this release, which add pipeline stages to the
SSS detector and the input queue of the PSS searcher without changing their
results at the nominal rate. Those trials judged the result against the
transmitter, before the SSS monitor existed. Seeds 1 to 20 were run again
after those changes, with the SSS monitor on: all 20 were correct, with no
model mismatch and with the same cell ID, frame time and metric as before.
The reads of ``SEARCH_OVERRUNS``, ``IRQ_STATUS`` and ``LANE_STATUS`` at the
end of a search came later and have run only in ``make search-ci`` and in
the cases ``tdd`` and ``cp_ext``.

============== ======= ============== ============= ==========================================
target         build   trials         correct       failed trials
============== ======= ============== ============= ==========================================
``search``     large   200 of 200     196 (98.0 %)  4 with no PSS candidate (seeds 37, 91,
                                                    143 and 167)
============== ======= ============== ============= ==========================================

After the SSS detector was scaled to the level of its captures, seeds 1
to 40 were run again on commit 0e0af68: 39 were correct (97.5 %), and seed 37
again had no PSS candidate. The search chain's flush at a group boundary and
the SSS detector's register ahead of its transform came after that run. On
commit 02887a2, which holds both, seeds 1 to 20 were all correct.

In every failed trial of the 200 the search ended with ``FOUND`` low, and no
trial reported a wrong cell ID or frame time. In all four no PSS peak reached the
threshold of 96. Their offsets (-6.3, -4.9, +13.1 and +13.4 kHz) lie between
or beyond the frequency hypotheses. The frame time of every correct trial was
within 9 Ts of the true one.

A trial takes 6.1 to 12.4 million cycles from the start, 11.5 million on
average.

Not measured
~~~~~~~~~~~~

The measurement uses the flat channel only. The multipath profile has not
been run for the search target.
