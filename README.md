# Marquetry-RX

Marquetry-RX is the downlink inner receiver of an LTE handset modem. It takes
16-bit I/Q samples from the RF transceiver on one AXI4-Stream per receive
antenna, and delivers 8-bit max-log LLRs to the turbo decoder on one 64-bit
AXI4-Stream. Software controls it through an AXI4-Lite register file with a
queue of subframe descriptors per carrier. The RTL is Verilog-2005 and runs on
one 307.2 MHz clock.

```
 s_axis_rx ──> front end ──> tracking ──> FFT ──> RE buffer ──> interpolator ──> equalizer ──> demapper ──┐
 (per lane)    FIFO, DC,     NCO, frame   shared    slots,    │   (one lane per carrier)                  │
               gain          timer,       2048-pt   CRS and   └──> CRS estimator ──> tracking loops        v
                  │          window       SDF       data REs                                      output arbiter
                  v                                                                                       │
              half-band ──> PSS searcher ──> SSS detector ──> search results                     m_axis_llr
                                                                                          s_axil ── control unit ── irq
```

Two builds ship from the parameterized top `mqr_rx`:

| build | wrapper | carriers | antennas | layers |
|---|---|---|---|---|
| small | `mqr_rx_small` | 1 | 2 | 2 |
| large | `mqr_rx_large` | 2 | 4 | 4 |

## Features

- Cell search: three PSS roots at three frequency hypotheses on every antenna,
  non-coherent combining over antennas and half-frames, up to eight ranked
  candidates, and SSS detection of cell ID, frame timing and CP type for FDD
  and TDD.
- Tracking: per-carrier NCO derotation, frame timer in units of 1/30.72 MHz,
  FFT window inside the CP with whole-sample slips at symbol boundaries,
  CP-correlation fine CFO and CRS-driven frequency and timing loops.
- One shared radix-2² FFT of 128 to 2048 points with block floating point.
- RE buffer with window-ramp removal, CRS extraction for 1, 2 and 4 ports and
  data-RE selection around CRS, PSS, SSS, PBCH and the control region.
- CRS estimation (LS, noise variance, loop statistics), linear interpolation
  in frequency across DC with band-edge extrapolation, and PDSCH power ratios
  P_A and P_B.
- Equalization for a single port (receive combining), SFBC and SFBC-FSTD,
  with post-equalization SINR.
- Max-log soft demapping of QPSK to 256QAM, SINR-scaled and saturated to
  8 bits, and an output arbiter that moves whole RE groups, older symbol first.

The specification is in `doc/`: `interface.rst` for the ports, registers,
descriptors and resets, `streams.rst` for the streams between units, and one
section per unit in `doc/units/`. The register header is
`include/mqr_regs.h`.

## Build and test

The test command is:

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the
synthesis tool's elaboration check for latches, loops and driver faults on
both builds), `test` (unit testbenches of the control unit, the FFT and the
PSS correlator, and the top-level tests of `dv/run_tests.sh` with the
unit-boundary monitors against the C model), and `mutants` (the mutant rows
of the units whose own tests pass). The commands that name the simulator
and the synthesis tool are in `tools/`, and `tools/README.rst` says which tool
runs each step.

## Measured results

Figures below were measured on this release. Each names the make target
that produced it. Targets are those of the customer's requirements.

| quantity | target | measured | make target |
|---|---|---|---|
| latency, last LLR after last input sample of a subframe, small build | 30,720 cycles | 9,615 cycles worst over the top-level tests | `make test` |
| latency, large build, two aligned carriers, two-port SFBC | 30,720 cycles | 25,239 cycles | `make test` (`large_basic`) |
| FFT SQNR, full-scale random input, worst symbol, N = 128 / 256 / 512 / 1024 / 2048 | 60 dB | 80.5 / 77.0 / 73.7 / 71.0 / 67.9 dB | `make test` (`fft_unit`) |
| cell search, large build, −6 dB SNR, four antennas, ±13.5 kHz, two frames, flat channel | 95 % of 200 trials | 109 of 119 trials (91.6 %), 200 not reached in the time allowed | `make search` |
| every RE a descriptor names yields one LLR group, in order, under a 10 % ready drop | every test | every passing top-level test | `make test` |
| unit transactions against the C model (FFT, RE buffer, CRS estimator, interpolator, equalizer, demapper, arbiter, front end, tracking) | 0 mismatches | 0 mismatches in every passing top-level test | `make test` |
| deliberate one-line RTL faults caught, rows of the units with their own testbench | all | 9 of 9 | `make mutants` |
| setup slack at the slow corner, synthesis of the large build | ≥ 0 | SYNTH_RESULT | `make synth` |

The search and synthesis figures come from runs outside the per-landing CI.
The search trials ran on a shared machine under a one-hour limit.

## Known issues

Tests listed here run in `make test` and are reported as known issues
without failing it.

- `flat_points`, `flat_backoff`: on a noiseless flat channel the equalized
  points land up to about 64 LSB (of the 12-fraction-bit output) from the
  transmitted points, where the requirements allow one LSB. The errors look
  like noise about 50 dB below the signal, near what FFT and estimation
  quantization would give, but the cause has not been confirmed. The sign
  checks pass,
  and the error at a backoff of 72 samples equals that at 16, so the window
  ramp is removed.
- `overflow`: the search stream is taken behind the input FIFOs, so an input
  burst above the sample rate reaches the PSS searcher faster than its
  145-cycle instant spacing and its checker fires. The same happens if a
  carrier is searched while backpressure from the receive path fills its
  FIFOs. The overflow count, interrupt and recovery checks of the test pass.
- Search target missed: 109 of 119 trials (91.6 %) against 95 % of 200. Eight
  failures were SSS detections lost with 3.3 to 4.5 kHz of offset left after
  the ±9 kHz PSS hypothesis, and two had no PSS candidate above the
  threshold. Only a flat channel was measured.
- Timing: TIMING_NOTE
- The search trials check the result against the transmitter only. The PSS
  correlator is bit-exact against the C model in its unit testbench, and the
  SSS detector has no bit-exact check yet.
- `timing_slip` shows 9 to 14 window slips in about 7 subframes at 10 ppm
  drift, where about 2 are expected, so the timing loop may hunt at that gain.
- A drain landing very early in a run was seen to give tracking monitor
  mismatches in a drain sweep outside the test list; the tests themselves
  pass.
- The first received subframe runs on the initial frequency word, so its LLR
  signs are not checked after a search.
- A bandwidth change under backpressure is not exact, because front-end
  groups already waiting keep the old time step.
- The synthesis tool's elaboration check warns (SV-276) about index reads that
  can pass the end of an array in the front end, tracking, control unit, PSS
  ranker and SSS group tester. They have not been reviewed one by one.
- CI runs longer than the ten minutes aimed at (about 15 minutes on 8 cores).

Not built yet, and so not claimed above: Cholesky MMSE for up to four layers
(spatial-multiplexing contexts give zero symbols with SINR 0), linear time
interpolation, the second carrier's sustained-throughput and accuracy
targets, the NumPy accuracy model, all bandwidths, extended CP and TDD at the
top level, log-domain RSRP, RSRQ and SINR, line and branch coverage, formal
proofs, place and route, and equivalence checking.
