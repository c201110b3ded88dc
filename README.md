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
- Front end and tracking: conditioned samples of 19 bits with three
  fraction bits below the input's LSB, per-carrier NCO derotation by the
  oscillator's whole 32-bit phase into the same format, frame timer in
  units of 1/30.72 MHz, FFT window inside the CP with whole-sample slips at
  symbol boundaries, CP-correlation fine CFO, and CRS-driven frequency and
  timing loops that follow the sample-clock drift.
- One shared radix-2² FFT of 128 to 2048 points in 28-bit words with 22-bit
  twiddles, rounding half to even, and 24-bit bins with six fraction bits,
  with a shift per symbol chosen from its power and from the subcarriers its
  context marks as used, saturation instead of wrap-around, and a per-carrier
  count of saturated symbols (`FFT_SAT`).
- RE buffer with window-ramp removal that keeps the bins' six fraction bits
  (24-bit CRS REs, and data REs stored with a shift of 0 to 6 into 18 bits
  that their exponent carries), CRS extraction for 1, 2 and 4 ports,
  data-RE selection around CRS, PSS, SSS, PBCH and the control region, and
  read gating that holds a data symbol until the later CRS symbol it is
  interpolated from has its estimates, and an estimate guard that keeps a
  CRS symbol out of an estimate slot until the interpolator has released
  every symbol that reads the slot's older occupant.
- CRS estimation (24-bit LS, noise variance, loop statistics) into a store
  banked by port group and estimate slot on single-port macros, linear
  interpolation in frequency across DC with band-edge extrapolation and in
  time between the CRS symbols of each port group (extrapolated after the
  last), and PDSCH power ratios P_A and P_B, with channel values normalized
  per antenna to 17 or 18 significant bits.
- Equalization for a single port (receive combining), SFBC and SFBC-FSTD,
  and MMSE spatial multiplexing by LDLᴴ factorization for up to four layers
  (two in the small build) in a folded solver that shares its multipliers
  over the 4 or 8 cycles of an RE: closed loop with the two- and four-port
  codebooks, open loop with large-delay CDD, one or two codewords with their
  own modulations, and per-layer post-equalization SINR, into a 16-bit point
  word with an LSB of 2^-9 of unit average power. The precoded channel, the
  Gram sums and the solver keep enough bits that a noiseless point lands
  within 0.03 LSB beyond the rounding of the exact solution of the
  equalizer's own input words.
- Max-log soft demapping of QPSK to 256QAM, SINR-scaled and saturated to
  8 bits, with the sign kept when a non-zero metric rounds to zero, and an
  output arbiter that moves whole RE groups, older symbol first.

The specification is in `doc/`: `interface.rst` for the ports, registers,
descriptors and resets, `streams.rst` for the streams between units, one
section per unit in `doc/units/`, `verification.rst` for the testbench, the
model, the proofs and the measurements, and `design_review.rst` for the
faults found in the plan and in the design and their fixes. The register
header is `include/mqr_regs.h`.

## Build and test

The test command is:

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the
synthesis tool's elaboration check for latches, loops and driver faults on
both builds), `test` (the unit testbenches of the control unit, the FFT, the
PSS correlator, the SSS detector, the RE buffer, the CRS estimator, the
interpolator, the equalizer, its MMSE solver, Gram accumulator and MMSE rate,
the ramp removal of the RE buffer,
and the CRS tap rule of the checkers, the self tests of the C model, the
transmitter and the NumPy model,
the top-level tests of `dv/run_tests.sh` with the unit-boundary monitors
against the C model, and three search trials and five directed search cases
with the PSS candidates and the SSS detector compared against the model),
`formal` (the SymbiYosys tasks of `dv/formal`), `mutants` (each mutant
row of `dv/mutants/mutants.tsv` against its catching test) and
`budget-check` (the port budgets of the layout). The runs of
`test` share one pool of a slot per core, the longest first, and `.ci/run`
runs two make targets more than there are cores, so that the proofs and
mutant rows fill the cores that the pool leaves idle. The simulations run at
a lower priority than the proofs, whose time limits are wall-clock, and the
mutant rows take the suite's own runs of their top-level tests as baselines.
On a clean clone of commit a251dbe, whose RTL and tests are those of this
README, and all 8 cores, shared at first with the gate-level run, `.ci/run`
passed in 33.9 minutes of wall time: lint, elab, budget-check, 114 runs of
the test list with `drift_pos_multipath` reported as its known issue, 8
search runs, 12 proofs, and 46 mutant rows killed with 6 proved or waived.
Its processor time was not measured. The commits after it change only the
README, the tool notes, the layout's report scripts and
`syn/pnr_budget_check.py`, which `budget-check` runs and which passed on
them. The last run held to two cores, on commit f3c151f, took 152.4
minutes and 18,200 s (303 minutes) of processor time.

Outside CI, `make coverage` runs the suite under Verilator with line and
branch coverage (`COVERAGE_TESTS` names a part of it, whose report then fails
for the units left out), `make test-verilator` runs it under Verilator without
coverage, `make search` measures the search target, `make throughput` runs
the 20-subframe throughput test, `make accuracy` compares the equalized
SINR with the NumPy model (`dv/numpy`), `make time-rule` measures hold
against extrapolation after the last CRS symbol on the C model, `make
stage-swap` puts the design's values into the NumPy model stage by stage to
find where sign errors arise, `make synth`
synthesizes the large build, `make synth-equalizer` the equalizer alone,
`make pnr` lays out the small build, `make gl` checks the synthesized small
build (the reset from X, and the one-subframe tests `short_sfbc` and
`short_mmse` in the simulator with their LLR beats compared with the RTL's),
`make budget` prints the error budget of the equalized points on the C
model, and `make mutants-prove` proves the equivalent mutant rows. The
commands that name the simulator, the synthesis tool, the router and the equivalence checker are in
`tools/`, and `tools/README.rst` says which tool runs each step.

## Release 1.0

Release 1.0 is the small build end to end at 20 MHz, normal CP and FDD:
search, tracking with both loops and slips, FFT, RE buffer, CRS estimation
for 1, 2 and 4 ports, interpolation in frequency, single-port and SFBC
equalization, all four modulations, control, and the LLR output. The large
build runs the same features on both carriers, and adds MMSE spatial
multiplexing for up to four layers with a folded solver, linear time
interpolation, and the sustained-throughput and accuracy measurements. The
results below were measured on the RTL described here. Its open items are
in the known-issues list, so the release criteria of the requirements are
not all met yet.

## Measured results

Each figure names the make target that produced it. The target column gives
the specification's limit.

| quantity | target | measured | make target |
|---|---|---|---|
| latency, last LLR after last input sample of a subframe, small build | 30,720 cycles | 11,012 cycles worst over the top-level tests (`mmse_rank_one`), 9,230 without spatial multiplexing (`flat_backoff`); the gating and long-stall tests stall the sink past the limit on purpose and are not judged on it | `make test` |
| latency, large build, two aligned carriers | 30,720 cycles | 23,377 cycles worst over the large-build tests without four layers (`large_mmse_cl2`), 23,260 without spatial multiplexing (`large_drift_neg_flat`, `large_drift_neg_multipath`) | `make test` |
| latency, large build, two aligned carriers, 4 ports, four layers, 256QAM, 10 % ready drop | 30,720 cycles | 28,189 cycles worst subframe (`large_mmse_latency`), with its tail printed per FFT item, lane and output, and 28,189 over every large-build test with spatial multiplexing (`large_mmse_cl4`) | `make test` |
| sustained throughput, large build, two aligned carriers, 4 ports, four layers of 256QAM, every RB, loops on at 10 ppm of drift, 10 % ready drop, 20 subframes | no overflow, every LLR in order, 30,720 cycles | no overflow, input FIFO peak 2 of 32, 8,158,208 LLRs per carrier with every subframe equal to its records, 28,187 cycles worst, on commit b8e9949 | `make throughput` (`large_throughput`); `make test` runs three subframes (`large_throughput_short`) |
| post-equalization SINR against the NumPy model, large build, four antennas, 25 dB SNR, multipath at 300 Hz Doppler, SFBC on 2 and 4 ports, MMSE with 2 and 4 layers, two input levels | within 0.3 dB per layer | within 0.00 dB in every mode, level and layer, and in the interpolated, one-tap and extrapolated symbols of four ports apart, no FFT symbol or CRS estimate saturated, on commit b8e9949 (see `doc/verification.rst`, section Accuracy measurement, whose table is from an earlier commit) | `make accuracy` |
| 64QAM sign errors over the multipath profile at 40 dB SNR, large build, subframes with fewer layers than antennas (`large_mmse_multipath`, seed 76) | 1·10^-3 | 1.27·10^-4 (79 of 619,872) with a zero LLR counted as an error; on an earlier state of the RTL, with 20-bit bins and before the PDSCH power per port, it was 1.74·10^-4 against 1.69·10^-4 for the NumPy model on the same samples (`make stage-swap`, not run since) | `make test` (`large_mmse_multipath`), `make stage-swap` |
| FFT SQNR, full-scale random input, worst symbol, N = 128 / 256 / 512 / 1024 / 2048 | 60 dB | 114.5 / 116.6 / 113.6 / 116.4 / 113.5 dB | `make test` (`fft_unit`) |
| FFT SQNR of OFDM symbols, 1.4 to 20 MHz, against a double-precision DFT of the same 19-bit samples | | 112.4 dB worst (15 MHz), 110 dB required by the bench | `make test` (`fft_unit`) |
| equalized points of a noiseless flat channel, worst point that the rule of the Equalizer, section Error budget, covers, LSB of 2^-9 | 1 LSB | 0.583 (`flat_points`, `flat_backoff`, `sparse_control`, `headroom_sfbc4`, `large_headroom_sfbc4`, every point covered), 0.657 (`power_schemes`, `mmse_flat_points`, `power_layers`, `large_power_layers`), 0.726 (`large_mmse_flat_points`), 0.731 (`large_power_schemes`), 0.806 (`large_power_full`, four-port spatial multiplexing at 3,500 to 6,000 rms, one point not covered, within 1 LSB) and 0.983 (`large_power_ramp`, whose 3 points beyond 1 LSB, 1.023 to 1.029, the exact computation places 0.519 to 0.595 LSB off); no covered point beyond 1 LSB | `make test` |
| equalized points of a noiseless flat channel on the C model, worst point that the rule of the Equalizer, section Error budget, covers (the same algorithms, computed exactly from the same 16-bit samples, place it less than half an LSB off), LSB of 2^-9 | 1 LSB | 0.583 over the transmit-diversity set (also with a 1 kHz offset), 0.971 over the spatial set (four ports and receive antennas, eight cases at eight levels from 4,482 to 1,704 rms per component, 319 points not covered), 0.880 over the `full` set (the cases of `large_power_full`, 48 subframes at 3,500 and up to 6,000 rms, 2 points not covered); no covered point beyond 1 LSB; the chain's own error against the exact computation 0.010, 0.017 and 0.065 LSB worst | `make budget`, `make budget BUDGET_CASES=spatial`, `make budget BUDGET_CASES=full` |
| 16QAM sign errors at ±20 ppm of drift with ±13.5 kHz, both builds, flat and multipath | 1·10^-4 | 0 in every one of the 8 drift tests | `make test` |
| window slips at ±20 ppm of drift with ±13.5 kHz, both builds, flat and multipath | within one sample of the drift | within one sample in 7 of the 8 drift tests; `drift_pos_multipath` ends 1.17 samples from the drift (a known issue) | `make test` |
| channel estimate at 300 Hz Doppler, 4 ports, error against the transmitter's channel, interpolated (most recent CRS symbol alone in brackets) | | ports 0 and 1: −25.1 to −26.1 dB (−12.8 to −14.5 dB); ports 2 and 3: −16.0 to −16.6 dB (−8.9 to −9.6 dB) | `make test` (`large_doppler_flat`, `large_doppler_multipath`) |
| MMSE RE rate at the equalizer's ports, layer count changing RE by RE, both builds' parameters | one RE per 4 cycles for 1 and 2 layers, per 8 for 3 and 4 | 3,000 REs accepted in exactly the sum of their periods and delivered at that pace | `make test` (`eq_rate_unit`, `eq_rate_unit_small`) |
| use of every multiplier of the MMSE solver, four-layer REs at one per 8 cycles (large), two-layer REs at one per 4 (small) | at least half of the cycles | 50 % lowest (pivot, v and scale units) | `make test` (`eq_solve_unit`, `eq_solve_unit_small`) |
| interpolator rate at its ports, 20 MHz | one RE per 4 cycles | 2.333 cycles per RE with 4 ports and two taps, 2.328 to 2.329 with 1 or 2 ports | `make test` (`interp_unit`) |
| cell search, large build, −6 dB SNR, four antennas, ±13.5 kHz, two frames, flat channel | 95 % of 200 trials | 196 of 200 trials (98.0 %) on the search path before this release's SSS detector and front-end changes; after the SSS detector's level change, 39 of seeds 1 to 40 (97.5 %, seed 37 without a PSS candidate as before) on commit 0e0af68, and 20 of seeds 1 to 20 on commit 02887a2, whose search path is that of this README | `make search` |
| every RE a descriptor names yields one LLR group, in order, under a 10 % ready drop | every test | every passing top-level test | `make test` |
| unit transactions against the C model (FFT, RE buffer, CRS estimator, interpolator, equalizer, demapper, arbiter, front end, tracking with its loops, PSS candidates, SSS detector) | 0 mismatches | 0 mismatches in every passing top-level test and search run | `make test` |
| formal proofs: descriptor queue with context ownership, output arbiter (unbounded); RE buffer lane reader slot, queue and last-beat rules (unbounded, 3-induction), its RE count invariants and, on them, its order and progress rules (unbounded, 1-induction), all rules also 20 cycles from reset with the real count; the RE buffer at its own ports with two antennas and contexts that change at subframe boundaries: the last flag (unbounded), the RE class, count and word of a symbol's first beat (bounded, 24 cycles, first beat covered at step 23), ascending subcarrier, one RE fewer left, no repeat and no write after an RE has left over the first four beats (bounded, 27 cycles), a complete symbol's first beat within 24 ready cycles (bounded, 36 cycles); the ramp removal's rounding, shift choice and saturation against a checker formed from the exact products (unbounded, 4-induction) | proved | proved; at the RE buffer's ports every rule but the last flag is bounded | `make formal` |
| line and branch coverage of `rtl/` under Verilator, per unit and in total | 90 % each | 96.1 % of lines and 97.8 % of branches in total over the whole suite (86 runs of the test list and 10 search runs), every unit at 90 % or more but the equalizer (84.9 % of lines, 90.4 % of branches), all 106 cover bins hit, on commit 227df3b; the equalizer at 97.6 % of lines and 99.4 % of branches over its eight unit benches on commit f9c4f7e, with its constant functions excluded | `make coverage`, `make coverage COVERAGE_TESTS=...` |
| deliberate one-line RTL faults (52 rows, three draws) caught | all, at most two waived | 46 caught, 3 proved equivalent by eqy and two (m04, m50) by 2-induction from reset, one waived (m52); the six caught rows of the third draw were run by `dv/mutants/run.sh` with their ids, m50 and m04 were proved by `dv/mutants/prove.sh` after its rule for a macro's write data, the scripts of the two targets, and the proofs of m01, m02 and m22 were rerun after the last change to the files they mutate | `make mutants`, `make mutants-prove` |
| setup slack at the slow corner, synthesis of the large build, 307.2 MHz | ≥ 0 | +55.7 ps by the timing report (the pair term of the equalizer's Gram stage), 2,021,411 cells and 230 macros, in 225 s on a clean checkout of commit 4f75fa5, whose RTL is that of this README | `make synth` |
| setup slack at the slow corner, synthesis of the equalizer alone with the large build's parameters, 307.2 MHz | ≥ 0 | +82.5 ps by the timing report (the SFBC sequencer's accumulator), 406,673 cells on commit a23964b, whose equalizer RTL is that of this README but for the FIFO's read mux for depths that are not a power of two, which the equalizer does not use, timed at the equalizer's port budgets of the layout | `make synth-equalizer` |
| setup slack at the slow corner, synthesis of the small build, 307.2 MHz | ≥ 0 | +34.4 ps by the timing report (the tracking unit's CP correlation, from its store's read row), 729,060 cells and 77 macros, on commit f1266ab, whose RTL is that of this README | `make gl` (its synthesis step) |
| layout of the small build unit by unit, 307.2 MHz, slow and fast corners | routed, no DRC, slack ≥ 0, equivalent | 12 of 12 units routed with 0 DRC, setup and hold slack ≥ 0 at both corners and no unclocked register or unconstrained endpoint, and every routed netlist proved equivalent to its RTL, in one run of `make pnr` (27.4 minutes on 8 cores) on a clean checkout of commit 4f75fa5 after `make synth` (see the table) | `make pnr` |
| gate-level run of the synthesized small build, one subframe of SFBC and one of two-layer MMSE | same checks as at RTL | both pass from X, LLR beats equal to the RTL run's (13,200 and 26,400), the reset bench leaves every control output known; 2,478 s and 2,843 s of wall time side by side beside other runs, on commit f1266ab, whose RTL is that of this README | `make gl` |

The search, synthesis, layout, throughput, accuracy and gate-level figures
come from runs outside the per-landing CI, on the commits they name. The
200-trial search figure was taken on an earlier state of the search path
(see `doc/verification.rst`, section Search measurement). Since then the SSS
detector scales its bins to the captured level, which the 40-trial run
covers, and the front end flushes the search chain at a group boundary and
the SSS detector takes one more pipeline stage, both after that run and
before the 20-trial run.

`make pnr` lays out the small build unit by unit, because the synthesized
small build is about 729,000 cells. Each of the twelve unit instances of the
top is run at full size and with the small build's parameters
(`syn/pnr_units.txt`), from one flow config (`syn/config.mk`) and one SDC
(`syn/mqr_rx.sdc`). No unit is reduced. Slacks are in ps, cells are counted
after synthesis.

The SDC gives each port between two units a time by which the driving unit
delivers it and a later time at which the receiving unit takes it as
arriving. The two add up to one period less 5 % (163 ps) for the top's
wires and its busy OR, in four groups due at 15, 30, 40 and 60 % of the
period. The block's own ports keep 30 % of the period outside the block, and
a unit run adds the top's 5 %. A combinational path from an input to an
output of a unit is timed between its two groups, so the twelve runs
together time every path between units within one period. `make pnr` first
runs `syn/pnr_budget_check.py` (also `make budget-check`, in `make check`),
which fails where the two delays of a net between units add up to less than
one period, or where `syn/pnr_units.txt` leaves out a unit of the top.

| unit | cells | macros | WC setup | WC hold | BC setup | BC hold | DRC | routed netlist |
|---|---|---|---|---|---|---|---|---|
| `mqr_llr_arbiter` | 537 | 0 | 533.1 | 0.0 | 681.9 | 0.0 | 0 | equivalent |
| `mqr_ctrl` | 9,004 | 0 | 188.2 | 64.1 | 325.7 | 18.2 | 0 | equivalent |
| `mqr_tracking` | 28,838 | 2 | 465.0 | 46.7 | 685.7 | 12.3 | 0 | equivalent |
| `mqr_demapper` | 31,416 | 0 | 294.1 | 47.0 | 617.1 | 19.2 | 0 | equivalent |
| `mqr_frontend` | 39,267 | 0 | 353.8 | 46.5 | 780.9 | 16.8 | 0 | equivalent |
| `mqr_sss_detect` | 55,719 | 2 | 633.8 | 45.1 | 1,051.7 | 11.0 | 0 | equivalent |
| `mqr_pss_search` | 61,191 | 15 | 783.8 | 50.6 | 1,026.2 | 22.0 | 0 | equivalent |
| `mqr_re_buffer` | 22,358 | 12 | 507.2 | 41.0 | 875.8 | 19.2 | 0 | equivalent |
| `mqr_crs_est` | 62,830 | 37 | 532.5 | 45.9 | 881.8 | 7.6 | 0 | equivalent |
| `mqr_fft` | 82,596 | 9 | 303.9 | 43.3 | 640.5 | 12.5 | 0 | equivalent |
| `mqr_interp` | 188,256 | 0 | 140.1 | 35.1 | 504.5 | 15.2 | 0 | equivalent |
| `mqr_equalizer` | 162,157 | 0 | 53.2 | 42.4 | 446.3 | 16.3 | 0 | equivalent |

Every unit was laid out in the same run of `make pnr` on commit 4f75fa5,
whose RTL, SDC and flow config are those of this README. The layout flow
was not run again after its scripts changed since: the clock period is now
written at full precision like the slacks, and the check that the unit list
covers every unit moved from `tools/pnr.sh` into
`syn/pnr_budget_check.py`. The arbiter's layout ran through the changed
scripts and passed. `make pnr` fails
on a negative slack, an unrouted net, a DRC violation, an unclocked register
pin or unconstrained endpoint, a clock slower than 307.2 MHz, a port without
a minimum and a maximum delay, a failed synthesis, flow or proof, and a
source changed since a unit's run (`tools/README.rst`). The tracking unit
is laid out at 30 % utilization (`syn/config.mk`), because at the 40 % of
the other units it left 582 spacing violations and shorts in front of the
pins of its register files, and a wider halo or 25 % and 35 % did not clear
them. The RE
buffer's hold repair runs a second time after clock tree synthesis with a
larger buffer budget (`syn/pnr_cts_post.tcl`), because its wide context
inputs have left hundreds of hold endpoints failing at the default budget.
The worst setup paths of the RE buffer (`m_re_ready` into its output FIFO),
the FFT (`rst_n` to `s_td_ready`) and the equalizer (`s_ch_eos` to
`s_ch_ready`) start or end at ports between units, inside their budgets.
The FFT keeps its delay lines of
128 entries and more in single-port 256 × 128 macros, and the CRS estimator
its estimates in eight banks per carrier on single-port 256 × 64 macros, so
neither uses the register-file macros that failed to route before.

## Known issues

Tests listed here run in `make test` and are reported as known issues
without failing it.

- The CRS noise variance reads the channel's curvature as noise, 14 dB
  above the thermal noise over the multipath profile at 40 dB SNR, so the
  SINR words and the LLRs there are smaller than the channel allows. The
  demapper keeps the sign of an LLR that rounds to zero, so the sign errors
  of `large_mmse_multipath` and of `stall_reuse` with every modulation stay
  at the floating-point model's rates (Top-level verification, section Sign
  errors by stage, `make stage-swap`). An LLR whose product is exactly zero
  still leaves as 0, which the sink counts as an error.
- `make coverage` last ran the whole suite under Verilator on commit
  227df3b, in 9,983 s of wall time on a shared machine, and failed there on
  the equalizer (84.9 % of its lines) and on `search_drain`. 180 of the
  equalizer's missed lines were constant functions that run only while the
  parameters are elaborated (the solver's schedule, `op_index`, the
  substitution stage's pair functions and `pow2_ceil`), and they are now
  excluded with that reason. The equalizer's own testbench, written since,
  reaches every codebook entry and layer count, the open-loop index's
  restart and wrap, and every pair of modes across a token. Over the eight
  equalizer benches (`make coverage COVERAGE_TESTS=...`, commit f9c4f7e) the
  equalizer reaches 97.6 % of its lines and 99.4 % of its branches, a lower
  bound of its figure over the whole suite. The whole suite has not run
  under Verilator since 227df3b. A run started on commit 2abb8ac was stopped
  after an hour, because its search runs held every slot and it could not
  end in the time left, and the CRS estimator, the FFT, the interpolator and
  the equalizer changed after it. `search_drain` now passes under Verilator
  with its raised budget (`make test-verilator VERILATOR_TESTS=search_drain`,
  commit eeba2e9), ending at 14.4 million of its 18.1 million cycles in
  2,113 s of processor time. Every unit testbench passes under Verilator on
  commit bb5bd72 (`make test-verilator` with the unit benches named), after
  the RE buffer bench drove its takes at the falling edge, because Verilator
  had applied two assignments to one take in reverse order and lost a take.
  Of the top-level tests, `basic_single`, `basic_sfbc`, `large_basic`,
  `search_lock`, `reset_traffic` and `large_mmse_cl4` were run under
  Verilator on commit cf9cdff and pass.
- The equalizer relies on the input rules of its specification (Equalizer,
  section Input rules): one mode between two tokens, SFBC beats in whole
  pairs within a symbol, one noise word a pair. Its bound checker asserts
  them in every test. Outside them the result is not specified, and the
  unit bench found that a lone first beat of a pair followed by an MMSE beat
  stalls the input for good. The pair stage keeps paths for a lone first or
  second beat that only such input reaches, and `mqr_eq_pair.v` lines 84 to
  89 stay uncovered for that reason.
- The proofs' time limits are wall-clock, so a heavily loaded machine can
  still fail them, although the longest proof now takes about 3 minutes of
  processor time against limits of 20 and 40 minutes.
- At the RE buffer's own ports only the last flag is proved unbounded
  (`re_ports_last`). The rules of a symbol's first beat hold to 24 cycles
  from reset (`re_ports`), the rules between beats to 27 cycles over the
  first four beats (`re_ports_beats`), and a complete symbol's first beat
  within 24 ready cycles to 36 cycles (`re_ports_progress`, with the oldest
  unreleased symbol released within 16 cycles as an assumption). The
  property-directed proof of the whole port set stayed undecided after 330 s
  and 700 s, and an unbounded proof of the order of whole symbols by
  composition with the count invariants was tried and not finished, so
  whole-symbol order and every written RE leaving exactly once are checked at
  the ports only in simulation, by the port checker bound in every test. The
  count invariants of the unbounded lane-reader proofs are proved against
  the design's own RE classification, with one antenna and fixed contexts.
- The CRS estimate store keeps read and write apart by its banking and by
  the RE buffer's estimate guard. Its bank and fill assertions have fired
  only on planted faults, and the fill checker is not bound in the RE
  buffer's bench, which has no CRS estimator and checks the reads of every
  symbol against its own record of each estimate slot. The estimate guard's
  fault of a take made while a lane was still writing was caught by the RE
  buffer's take assertion, not by the fill checker. The bench's early takes
  cross the subframe boundary under sink stalls drawn from two or three
  seeds of each configuration, which are samples rather than a sweep of
  placements, and `stall_backlog` has one stall placement on one seed. One
  mutant row (m41) covers the store, and `crs_unit` catches it. The large
  build's store takes 128 macros of 256 × 64.
- `crs_unit` sends one CRS symbol at a time and reads its estimates before
  the next is sent, with normal CP and no stale beats, so overlapping
  symbols, carriers that interleave within a symbol, extended CP and
  clears in mid-symbol are checked in the CRS estimator only by the
  top-level tests and the unit monitor.
- The third mutant draw covered the MMSE solver and the six CRS estimator
  files that no earlier row named. The CRS estimator's pass, combine and top
  files hold one row each from the first draw. m52 (the previous-symbol
  store's pending write set at reset) is waived. By a reading of the RTL no
  output can show it, but that is not proved, because the proof flow needs a
  macro's ports to agree and they differ in the first cycle after reset. The
  proof of m50 compares a macro's write data only in the cycles that write
  it.
  m44 (the bin map's CRS shift) is caught only by the cycle watchdog of the
  RE buffer bench, which flags no wrong shift itself. m33 to m38 were added
  with the interpolator outside any draw, and four of them use faults that
  are not in the draw's operator list.
- The interpolator has 323,588 cells in the large build alone and 188,256
  in the small build's layout, because each time tap has its own
  multipliers and brackets, although one set could serve both taps over the
  four cycles of an RE, and its weights and sums carry 24 fraction bits.
  `NSYM` 11 is checked in the interpolator only by `interp_unit` against an
  estimate store of the bench, and extended CP at the top level only by
  `gating_ext_4port`. The interpolator no longer uses `s_re_est_slot`, which
  stays on its port list.
- The folded solver's latency is 158 cycles in the large build and 76 in the
  small one, and its tapped delay lines are about a quarter of the large
  build's gates by the synthesis log's count.
- Synthesis meets 307.2 MHz on both builds and on the equalizer alone, with
  +55.7 ps in the large build and +34.4 ps in the small one. Single paths
  move by up to about 400 ps between the synthesis of a unit alone and of a whole build: the
  derotator, the FFT's twiddle products, the front end's gain products, the
  interpolator's amplitude pieces and the Gram accumulators each missed in a
  whole build after meeting the clock alone, until the operands of their
  multipliers were registered once for each multiplier and the accumulators
  were split into halves with a pending carry.
- At 300 Hz Doppler 16QAM makes sign errors at 1.8 to 2.0·10^-4, which the
  Doppler tests print without judging, because the specification sets no
  limit there. At 300 Hz the acquisition leaves the frequency 9 to 39 Hz off,
  which the Doppler tests take into the true channel, comparing from
  subframe 2 on.
- `make accuracy` cannot hold the symbols at one place in the FFT window:
  over the 300 Hz multipath channel each symbol and antenna fades across the
  whole 6 dB window at either input level, so the case of a symbol at the
  very top of the window is not isolated, although no FFT symbol or CRS
  estimate saturated in its runs. The model starts from the design's windowed and
  derotated samples, so it does not judge the window placement, the slips or
  the oscillator, the loops are off in its runs, and it ran on one pair of
  seeds.
- The reported SINR exceeds the measured post-equalization SINR by 3 to
  12 dB in the design and in the model alike, because it takes the channel
  estimate as exact, and the SFBC SINR word saturates at 30.1 dB. Over the
  multipath profile at 40 dB SNR it lies 5 to 10 dB below the measured SINR
  instead (six seeds of `large_mmse_multipath`, `make stage-swap`), because the CRS noise variance there is mostly the channel's
  curvature.
- The gating tests run on the small build only. With four ports CRS symbol 8
  is never the first symbol left outside a full buffer, because the eight
  slots then hold symbols 13 and 0 to 6, so symbol 7 waits first and 8
  behind it. The RE buffer bench reaches that case (`four_port_outside`)
  only with the estimates of symbol 0 more than seven symbols late, far
  beyond the CRS estimator's latency (RE buffer specification, section
  Testbench). `make time-rule` works in double precision with no carrier
  offset and no slip.
- The gate-level tests `short_sfbc` and `short_mmse` check LLR values only
  through the comparison with the RTL run, because the netlist carries no
  unit monitors, and `basic_sfbc` is not run at gate level.
- `search_reset` under Verilator ends at 21.8 million of its 23.5 million
  cycles, so another random plan may exhaust its budget.
- `drain`, `large_drain` and `large_reset` aim at LLRs in flight but reach
  that state only on some seeds, because they drain or reset a cycle or a
  write after any beat. On their fixed seeds `large_drain` meets a carrier
  that is still receiving and `large_reset` a busy pipeline. The in-flight
  states are hit by `drain_llr_hold` and `reset_llr_hold`.
- The two- and four-port codebooks and the PMI mapping were written from the
  standard without its text at hand. The transmitter and the C model were
  written separately and agree entry for entry with the RTL's table, which
  checks consistency but not the standard's text.
- At 40 ppm the slips are right, and before time interpolation 16QAM erred
  at 1.5·10^-2 there. It has not been measured since.
- The timing loop keeps the first timing error of a reception as its
  reference, so it follows the drift but does not correct a timing error
  left by the cell search.
- On one of eleven transmitter seed bases tried on the model, the
  transmitter's own 4-port signal clipped at 16 bits and one RE landed
  1.96 LSB off.
- The PSS correlator outputs are compared with the C model only in the PSS
  unit testbench (the ranked candidates are compared in every search run),
  and the SSS detector only at its ports.
- The PSS searcher queues four search instants. At 10 MHz and below, a hold
  of the front-end stream longer than 480 cycles during a search can lose an
  instant and fail the search, which is then reported in `SEARCH_STATUS`.
- The first received subframe runs on the initial frequency word, so its LLR
  signs are not checked after a search.
- A bandwidth change under backpressure is not exact, because front-end
  groups already waiting keep the old time step.
- The search tests with a reset or a drain in mid-search run on the small
  build only.
- The SSS detector clamps its group statistic Zs at 2^29, which no input can
  reach because |Z| stays below about 2^26, so the clamp is specified but
  never taken, and its branch is excluded from coverage with that reason.
- A search start that meets a lost instant or a search result is checked
  only at the control unit's ports (`ctrl_large`, `ctrl_small`). The search
  runs read `SEARCH_STATUS`, `SEARCH_OVERRUNS` and the search interrupts at
  the end of every search, and `search_lock` reads the first two after its
  search and after reception, but none of them loses an instant, so a count
  above 0 and the `OVERRUN`, `FAILED` and `SEARCH_LOST` bits set are read
  only in those unit tests. `overflow` loses instants at the PSS searcher
  and reads none of these registers, and no top-level or search run uses
  10 MHz or below, where a hold of the front-end stream can lose an instant
  without an input overflow.
- `drift_pos_multipath` (a listed known issue): the window slips of the
  small build sum to -3 for a drift of -4.17 samples, 1.17 samples apart
  against the one sample allowed, because the timing loop now takes its
  reference one subframe after the acquisition subframe and lags the drift
  at the end of the test. The model's loops make the same slips, and the
  large build's form of the test makes 4.
- The rule of the Equalizer, section Error budget, is judged against an
  exact computation that the testbench runs only for 20 MHz, normal CP and
  `DC_SHIFT` 0, so only tests in that configuration judge their points by
  it, and its check of the design's window and phase compares the CRS REs
  with a limit of 60 dB, which catches a wrong window or phase but not a
  loss of precision. With every stage ahead of the equalizer fixed, the
  chain's own error against the exact computation reaches 0.065 LSB in the
  `full` set of `make budget`, most of it the derotator's rounding to three
  fraction bits below the input's LSB, about an eighth of the input's own
  rounding.
- Four-port spatial multiplexing carries its PDSCH at every port's CRS EPRE,
  so its input peaks near the transmitter's 16-bit limit:
  `large_mmse_cl4` clips 169 sample parts on carrier 0 and still passes, and
  the power tests send their four-port subframes 3 dB lower to keep their
  flat-channel points judged.
- With a noise word of 0 a layer whose channel is not zero but cannot be
  separated from another layer's (a singular effective channel) still takes
  the zero-forcing case, with SINR 65535 and a bounded symbol. The void rule
  covers only a layer with no channel.
- The PSS searcher ranks no cell of the `search_level` input below about
  `GAIN` 512 (about 100 rms per component after the gain), even at
  `THRESHOLD` 0, so the level range of the search is set by the PSS
  searcher. At about 92 dB below full scale the SSS detector reported a wrong
  group on its bench's given candidate, where the old detector reported
  nothing. Each SSS capture is scaled to its own power, so by reasoning a
  faded capture weighs as much as a strong one when captures are combined,
  which was not measured.
- The front end keeps the time base through a drop run of any length
  (`stall_overrun`, small build, about 14,700 samples per lane). The case of
  both carriers of the large build at full load with repeated stalls of
  50,000 cycles was not run, so how fast that backlog clears is not
  measured. The acquisition's CP correlation does not leave out fill
  samples, which add zero terms, so an overflow in the acquisition subframe
  weakens its estimate. For up to 20 cycles after a change of the search
  carrier, output times of the old carrier still leave on the search stream,
  and a search started within that time could take one of them.
- The top is not laid out. Between the units' budgets its wires and the
  busy OR get 5 % of the period (163 ps), and the clock is taken to reach
  every unit at the same time, so skew between units comes out of that 5 %
  for setup and is not covered for hold. The large build is not laid out
  unit by unit. Its units alone meet the unit budgets in synthesis only,
  with the large build's parameters: front end +260.3 ps, tracking
  +474.2 ps, FFT +215.8 ps, RE buffer +323.5 ps, CRS estimator +312.5 ps,
  interpolator +228.0 ps (before the read mux of its output FIFO) and
  equalizer +82.5 ps. The layout's slacks are timed on the extracted
  parasitics with coupling taken as ground, so crosstalk is not in them, and
  the SDC sets no clock uncertainty. `make pnr` does not judge antenna
  violations, although the global router's logs of the run on commit
  4f75fa5 count none in every unit.
- The CI run misses its processor budget: held to two cores, `.ci/run`
  took 303 processor-minutes and 152.4 minutes of wall time on commit
  f3c151f, against the 150 minutes aimed at and a two-hour limit of a
  two-core runner, and the runs since add `large_power_full` (about 270 to
  330 s of processor time) and the ramp removal's bench. It has not been
  run held to two cores since; on 8 cores shared with other work it took
  340 processor-minutes on commit 51f4b2d. Tests added next need time taken from others.

Not built yet, and so not claimed above: reception at bandwidths other than
20 MHz and of TDD cells (the search finds TDD cells, and the FFT bench runs
every size), and log-domain RSRP, RSRQ and SINR. Extended CP is received at
the top level only in the small build's four-port gating test
`gating_ext_4port`, so it is not claimed for the other modes.
