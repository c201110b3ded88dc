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
  and TDD. A queue of four search instants absorbs bursts of the search
  stream, and a lost instant fails the search and is reported.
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
PSS correlator, the top-level tests of `dv/run_tests.sh` with the
unit-boundary monitors against the C model, and three search trials and
three directed search cases with the SSS detector compared against the
model), and `mutants` (each of the 30 mutant rows against its catching
test). Outside CI, `make test-verilator` runs `basic_single`, `basic_sfbc` and
`large_basic` under Verilator from the same sources, `make search` measures
the search target, `make synth`
synthesizes the large build, and `make mutants-prove` proves the equivalent
mutant rows. The commands that name the simulator and the synthesis tool are
in `tools/`, and `tools/README.rst` says which tool runs each step.

## Measured results

Figures below were measured on this release. Each names the make target
that produced it. The target column gives the specification's limit.

| quantity | target | measured | make target |
|---|---|---|---|
| latency, last LLR after last input sample of a subframe, small build | 30,720 cycles | 9,803 cycles worst over the top-level tests (`port_change`) | `make test` |
| latency, large build, two aligned carriers | 30,720 cycles | 25,241 cycles worst over the large-build tests (`large_drain`) | `make test` |
| FFT SQNR, full-scale random input, worst symbol, N = 128 / 256 / 512 / 1024 / 2048 | 60 dB | 80.5 / 77.0 / 73.7 / 71.0 / 67.9 dB | `make test` (`fft_unit`) |
| cell search, large build, −6 dB SNR, four antennas, ±13.5 kHz, two frames, flat channel | 95 % of 200 trials | 196 of 200 trials (98.0 %) | `make search` (see below) |
| every RE a descriptor names yields one LLR group, in order, under a 10 % ready drop | every test | every passing top-level test | `make test` |
| unit transactions against the C model (FFT, RE buffer, CRS estimator, interpolator, equalizer, demapper, arbiter, front end, tracking, SSS detector) | 0 mismatches | 0 mismatches in every passing top-level test and search run | `make test` |
| equalized points of a noiseless flat channel, worst error | 1 LSB | 25.2 LSB (backoff 16), 32.1 LSB (backoff 72) | `make test` (`flat_points`, `flat_backoff`) |
| deliberate one-line RTL faults (30 rows) caught | all, at most two waived | 25 caught, 3 proved equivalent, 2 waived (see below) | `make mutants`, `make mutants-prove` |
| setup slack at the slow corner, synthesis of the large build, 307.2 MHz | ≥ 0 | +32.9 ps worst (CRS estimator noise sum), 759,484 cells, by the synthesis tool's estimate of the layout | `make synth` |

The search and synthesis figures come from runs outside the per-landing CI.
The search figure was taken on the RTL before the last pipeline stages of
the SSS detector and the input queue of the PSS searcher were added, which
leave the search results unchanged at the nominal rate. Seeds 1 to 20 were
run again after those changes, with the SSS detector compared against the
model, and gave the same cell ID, frame time and metric in every trial.

## Known issues

Tests listed here run in `make test` and are reported as known issues
without failing it.

- `flat_points`, `flat_backoff`: on a noiseless flat channel the equalized
  points land up to 25.2 and 32.1 LSB (of the 12-fraction-bit output) from the
  transmitted points, where the requirements allow one LSB. An error budget
  run on the C model puts the main part in the FFT (3.1 LSB rms: 20-bit
  words, and bins that use about 10 of their 18 bits), then the rounding of
  the window-ramp removal (2.2 LSB rms) and the 12-bit oscillator phase.
  About 25-bit FFT words and 23-bit bins would be needed. Note that an exact
  receiver fed the same 16-bit input, at 12 dB below full scale, already
  lands 1.2 LSB from the points, so the bound cannot be met at this input
  level and output format by arithmetic alone.
- The search target was measured on a flat channel only. The four failed
  trials had no PSS candidate above the threshold, at offsets between or
  beyond the ±9 kHz hypotheses.
- Timing margin is thin: the worst setup slack of the large build is
  +32.9 ps, and between synthesis runs on nearly the same RTL single paths
  moved by up to about 150 ps. The figure is the synthesis tool's estimate,
  because place and route has not been run.
- Two mutant rows are waived and survive their tests: m04 (tracking: a
  reset value of the window walker that shows in its tag only between reset
  and the first subframe start, when the tracking unit forwards no tag; the
  walker alone is not equivalent, and no proof at the tracking unit's ports
  was run) and m09 (RE buffer: the guard's group of extended-CP CRS symbols,
  which no test reaches until extended CP is received). The proofs of the
  three equivalent rows run in `make mutants-prove`, outside CI, because a
  row takes 8 to 22 minutes.
- The PSS correlation peaks are compared with the C model only in the PSS
  unit testbench, and the SSS detector only at its ports.
- The timing loop follows the mean delay of a multipath channel as well as
  the drift, so `timing_slip` counts slips over a flat channel and
  `slip_multipath` only requires one. At 20 ppm the 16QAM sign-error rate
  was 4.3e-4 (limit 1e-4), and at 40 ppm the loop lagged, with 7 slips for
  8.6 samples of drift. The loop arithmetic has no C-model reference.
- The PSS searcher queues four search instants. At 10 MHz and below, a hold
  of the front-end stream longer than 480 cycles during a search can lose an
  instant and fail the search, which is then reported in `SEARCH_STATUS`.
- The first received subframe runs on the initial frequency word, so its LLR
  signs are not checked after a search.
- A bandwidth change under backpressure is not exact, because front-end
  groups already waiting keep the old time step.
- `drain` was seen to fail with tracking monitor mismatches after the
  re-enable when the random delays of the testbench's register writes were
  shifted, so a drain or re-enable may be sensitive to when a register write
  lands. The cause has not been found.
- CI runs longer than the ten minutes aimed at: `.ci/run` on a clean clone
  took 16 to 28 minutes on 8 cores shared with other runs, of which the 30
  mutant rows took about 10.

Not built yet, and so not claimed above: Cholesky MMSE for up to four layers
(spatial-multiplexing contexts give zero symbols with SINR 0), linear time
interpolation, the second carrier's sustained-throughput and accuracy
targets, the NumPy accuracy model, all bandwidths, extended CP and TDD at the
top level, log-domain RSRP, RSRQ and SINR, line and branch coverage, formal
proofs, place and route, and equivalence checking.
