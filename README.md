# Jaworzno-RXDSP

Jaworzno-RXDSP is a PAM4 receive DSP for one 106.25 Gb/s lane (53.125 GBd). It
takes 144 six-bit ADC samples per cycle of one 368.9 MHz clock and returns 288
Gray-decoded bits per cycle, with no bubbles. It is written in SystemVerilog
for the ASAP7 PDK.

```
            +-----------+   +---------+   +-------+   +-------+   +--------+   +--------+
adc_data -->| ADC front |-->| AGC and |-->|  FFE  |-->|  DFE  |-->|  MLSE  |-->| Output |--> out_data
 (144x6b)   | offset,   |   | baseline|   |24 taps|   | 1-tap |   |windowed|   | Gray,  |    (288b)
            | gain, sat |   |         |   |       |   | spec. |   |4-state |   | PRBS31 |
            +-----+-----+   +----+----+   +---+---+   +---+---+   +--------+   +--------+
                  ^              ^            ^ taps      | y, d, e, saturated lanes
                  |              |            |           v
            +-----+------+  +----+----+  +----+-----+  +-------+  +-------+  +----------+
            | front      |  | baseline|  | FFE      |  | level |  |  CDR  |  | monitors |
            | estimators |  | sum of e|  | adaption |  | adapt.|  |       |  | (MON_EN) |
            +-----+------+  +---------+  +----------+  +-------+  +---+---+  +----------+
                  |                                                   |
                  +--> adc_skew_est                pi_code, cdr_lock <+
   APB4 <--> registers, shadow banks, swaps and table updates (jw_apb_regs)
```

## Features

| Unit | Module | State |
| --- | --- | --- |
| ADC front: per-lane offset and gain, per-lane full-scale marks | `jw_adc_front` | built |
| ADC-front background estimators of offset, gain and skew, skew export | `jw_front_est` | built |
| AGC and baseline loop, with per-lane saturation rules | `jw_agc_baseline` | built |
| 24-tap FFE, 144 outputs per cycle, two-parallel fast FIR | `jw_ffe` | built |
| Sign-sign LMS adaptation of the FFE taps | `jw_ffe_adapt` | built |
| Level tables, level adaptation with table updates, and `alpha` by sign-sign before lock and then by a search on the lag-1 error correlation with `c[5]` free | `jw_level_est`, `jw_level_adapt`, `jw_alpha_search` | built |
| Speculative 1-tap DFE with a parallel prefix | `jw_dfe` | built |
| Mueller-Muller CDR on the FFE input, with an acquisition form over outer-level transitions and a tracking form over every transition, a rotational frequency detector with geared sub-windows that drives the frequency integrator until the beat is slow, capture from the turn count and the cursor sum, a side run and a slew off a side zero, a form change, lock detection with a test of the clamp residue at the frequency limit, and a bank restore on a dropped capture | `jw_cdr` | built |
| Windowed 4-state MLSE started from the DFE decision (`MLSE_EN`) | `jw_mlse` | built |
| Precoding removal, Gray demapping, PRBS31 | `jw_output` | built |
| MSE, SNR, histograms, counters and an eye-contour slicer (`MON_EN`) | `jw_monitor` | built |
| APB4 registers with shadowed tap and threshold banks | `jw_apb_regs` | built |

The block is specified in `doc/spec.rst` and `doc/interface.rst`. The
register offsets for software are in `include/jw_rxdsp_regs.h`. Several
targets are not met yet with every loop adapting; `doc/known_issues.rst`
lists them.

## Running the tests

The machine image provides Verilator 5.052, slang, Yosys with `read_slang`,
OpenROAD and Python 3.11. The Python packages are listed in
`dv/requirements.txt`. `.ci/run` checks the tools, installs the packages in a
fresh virtual environment and runs `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and `make mutants` in that order. When `make coverage` fails, the mutants still run and the whole run fails at the end.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the four builds (`MLSE_EN` and `MON_EN` 0 and 1), and Verilator with the bound checkers, all in parallel |
| `make elab` | Yosys `read_slang` at 144 lanes of every build except `MLSE_EN` = `MON_EN` = 1, which runs at 32 lanes; no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at 16 lanes, 32 for the DFE prefix (`dv/formal/`), of the CDR limits, the DFE against a serial DFE, the APB completion cycles and errors, the bank swaps and the valid path, with cover tasks, two at a time (see `doc/formal.rst`) |
| `make mutants` | 44 one-line RTL faults (`dv/mutants.tsv`), each elaborated with slang and run against the test that catches it; for a fault proved equivalent it only checks that the line is still there; `dv/mutants_known.tsv` lists the survivors |
| `make mutant-proofs` | the eqy proofs of the equivalent faults (`dv/eqy/`), each a few minutes to a quarter of an hour on one core (983, 264 and 171 s for mutants 6, 7 and 8 with `scripts/mutants.py run --prove --jobs 2 --ids 6,7,8`; not run in CI) |
| `make test` | every simulated configuration built first (`dv/tests/simrun.py`), then all cocotb and model tests with the longest started first (`python3 -m pytest -v -n auto --maxschedchunk 1 dv/tests`); `TEST_JOBS` sets the worker count |
| `make coverage` | the coverage files of the last `make test` merged with `verilator_coverage`, then lines and branches of every shipped module and the count of every checker cover point; fails below 90 % or on a cover point never hit (see `doc/coverage.rst`) |
| `make synth` | every module of `syn/modules.txt` synthesized, buffered with OpenROAD `repair_design` and timed at the slow corner (not run in CI, see `doc/synthesis.rst`) |
| `make pnr` | the stock OpenROAD flow on ASAP7 at 2.71 ns for the units of `PNR_UNITS`, one at a time, from `syn/pnr/config.mk` and `syn/pnr/constraints.sdc`, then `syn/pnr/report.py` on their reports (not run in CI, see `doc/synthesis.rst`) |
| `make gate` | the 16-lane `MLSE_EN` = 1 netlist in Icarus from X and against the model (not run in CI) |
| `make test-full` | every 144-lane top-level case on both builds, with the outcome per build (not run in CI) |

The test command is `make test`. Failing tests that are known stay in the
suite as expected failures and are listed in `doc/known_issues.rst`.
`make test` runs the 144-lane cold starts, the adaptation target, the error
rate after a cold start and the long run on the default `MLSE_EN` = 1 build,
and the designed-tap and corner cases on the `MLSE_EN` = 0 build.
`make test-full` (not run in CI) runs every 144-lane case on both builds and
prints the outcome of each case per build.

`.ci/run` installs ccache from Debian's packages and compiles every
simulation model through it. The cache is kept in `build/ccache`, so a clean
clone starts with an empty cache and only the builds of one run share it. The
block models are compiled at `-O1` and the unit benches at `-O0`
(`dv/tests/simrun.py`). To time a run on two cores, run this in a fresh clone:

```
HOME=$(mktemp -d) taskset -c 0,1 bash .ci/run
```

The table gives the figures of the last runs of `.ci/run`, each in a clean
clone with an empty HOME (`HOME=$(mktemp -d) CI=true bash .ci/run`). The
six-core run took commit db62a1b, the last commit of the RTL and tests,
under `taskset -c 2-7` beside two layouts of two and three threads. The
two-core run took the commit before the frequency-limit flag of the CDR loop
was registered (e897e22, one flop, the model and one self-check apart),
under `taskset -c 0,1` with nothing else on those cores. The commits after
db62a1b change documents only.

| Step | Six cores, db62a1b | Two cores, e897e22 |
| --- | --- | --- |
| `make lint` | 197 s | 217 s |
| `make elab` | 106 s | 122 s |
| `make formal` | 49 s, 13 of 13 | 57 s, 13 of 13 |
| `make test`, model builds included | 1,239 s, 278 passed, 16 expected failures | 2,032 s, 278 passed, 16 expected failures |
| `make coverage` | 1 s, passed | 1 s, passed |
| `make mutants` | 266 s, 32 killed, 11 proofs listed, 1 known survivor | 455 s, 32 killed, 11 proofs listed, 1 known survivor |
| Whole run | 31.3 min (106 CPU minutes), passed | 48.3 min, passed |

## Measured results

The figures below were measured by `make test` on the merged design, on the
testbench channel, except where a row names another command or build.

| Figure | Target | Measured |
| --- | --- | --- |
| Throughput | 144 symbols per cycle, no bubbles | one word per cycle in every test, bit-exact against the model wherever the model runs |
| FFE, MLSE and adaptation bit exactness | bit-exact against the model | `test_ffe.py` at 32 lanes, `test_mlse.py` at 32 lanes, top level at 16 lanes with both builds, including the cold start and swaps under traffic with both adaptations running (`test_top_adapt.py`) |
| Windowed MLSE against a serial Viterbi | fewer than 1 in 100,000 symbols | 0 disagreements in 2,000,000 symbols on three seeds at alpha 48/64 and 32/64 with W = 10 (`test_mlse_windows.py`) |
| Adaptation from a main-cursor-only start | within 0.5 dB of the converged MSE in 1,000,000 UI | met on the 144-lane `MLSE_EN` = 1 build after a cold start at +50 ppm: capture at cycle 4,551, MSE 9.19 dB at exactly capture + 1,000,080 UI from the words recorded at that instant, against 9.19 dB converged (mean over capture + 3M UI and later); lock at 837,504 UI; the converged MSE is 23.88 dB below the outer level against 24.19 dB for the floating-point receiver with its own MMSE taps (`test_top_adapt.py` `adaptation_target`); the case passes on `MLSE_EN` = 0 as well (`make test-full`) |
| Level tables on a steady eye | no table update (design review) | 0 updates in cycles 3,000 to 8,000 at 144 lanes on both builds, against 439 (`MLSE_EN` = 0) and 91 (`MLSE_EN` = 1) before the in-flight hold, zero votes and update band, on the cycle-accurate model with the CDR off (`test_adapt_model.py` `test_steady_eye_issues_no_update`); 0 updates on the 144-lane `MLSE_EN` = 1 block with `JW_FULL_MLSE=1` (`test_top_adapt.py` `steady_tables`) |
| Cold start with every loop adapting, nothing programmed about the channel | lock within 2,000,000 UI from any phase at up to 200 ppm, RMS 2 steps or less | RTL, 144 lanes, `MLSE_EN` = 1, from the reset banks with the AGC first: -200 ppm from 0 and 0.5 UI lock at 1,501,056 UI, RMS 0.35 and 0.34 steps; +200 ppm from 0.062 and 0.562 UI lock at 395,136 and 321,408 UI, RMS 0.36 and 0.35 (`test_top_cdr.py` two-phase cases). With `make test-full` on both builds every one of eight phases locks at -200 ppm, two phases each at -100, 0 and +100 ppm lock, and at +200 ppm 7 of 8 lock, the start from 0.438 UI missing capture on the first pass of the sweep. On the cycle-accurate model 152 of 160 starts over 16 phases at five offsets on the testbench and long-reach profiles lock with at least a tenth of the budget left, worst 1,758,672 UI (12.1 % left); 8 miss capture on the first pass (`JW_LOCK_FULL=1 python dv/tests/test_top_loop_model.py --phases 16`) |
| Error rate after a cold start | within 1.5 times the floating-point receiver | met on `MLSE_EN` = 0: optical eye 1.10e-4 against 9.0e-5 (ratio 1.22, `optical_eye`), and the testbench channel at -120 ppm at a ratio of 1.22 (`make test-full`); not met on `MLSE_EN` = 1: 1.83e-4 against 9.12e-5 over 4,000,320 bits counted after lock (ratio 2.01, `error_rate_adapting`), because `alpha` adapts to 13/64 with `c[5]` held, where the floating-point receiver takes 28/64; the long-reach case does not lock on `MLSE_EN` = 0 (`error_rate_long_reach`); the floating-point reference is taken at the phase where the detector settles |
| Phase over a long run with every loop adapting | RMS 2 steps or less after lock | 0.34 steps about the first 2,048 cycles after lock over 2,000,000 UI at +150 ppm on both builds, every block mean of 2,048 cycles within 0.1 step, and the same with the levels, the taps, the baseline or the AGC frozen after lock (`test_top_adapt.py` `long_run_loops`) |
| RMS phase error under sinusoidal jitter at 1 MHz | 2 steps or less | 0.02 UI: 1.55 steps (form change) and 1.43 steps (at the integrator limit) against 1.45 and 1.47 predicted by the linearized loop (`form_change_jitter_small`, `limit_with_jitter_small`); 0.04 UI: 3.07 and 2.84 steps against 2.79 and 2.80 predicted, not met, because the loop passes 0.76 of a 1 MHz jitter to the sampling error (`form_change_jitter`, `limit_with_jitter`) |
| Limit below the offset | no lock | `FREQ_LIMIT` set and no lock over 13,900 cycles with the limit at 180 ppm against an offset of 200 ppm (`test_top_cdr.py` `limit_below_offset`) |
| Offset step from +200 to -200 ppm after lock | lock regained within 2,000,000 UI | lock lost, the sweep resumed upward on the held adapted banks, and lock regained 1,270,080 UI after the step, RMS 0.34 steps (`test_top_cdr.py` `offset_step`) |
| Lock from eight phases over one UI with designed taps | within 2,000,000 UI at up to 200 ppm, RMS 2 steps or less | passes at -200 and +200 ppm, taps designed at the phase where the detector settles (`test_top_saturation.py` `test_lock_eight_phases`) |
| Error rate with designed taps | within 1.5 times the floating-point receiver at its 1e-4 SNR | passes, with the taps and the floating-point reference both at the phase where the detector settles (`test_top_full.py` `error_rate`); with taps designed at the pulse peak the ratio was about 10 (9.1e-4 against 8.8e-5) |
| Jitter transfer against the linearized loop | within 1 dB at five frequencies | 1.02, 1.51, 0.49, -2.85 and -8.52 dB against 1.10, 1.47, 0.32, -3.20 and -9.11 dB at 0.25, 0.5, 1, 2 and 4 MHz, with the reset gains (56 to 57 degrees of phase margin on the linearized loop, 1.3 dB of peaking) (`test_top_full.py` `jitter_transfer`) |
| Lock at -200 ppm with precoding and gaps | within 2,000,000 UI, no error after refill | passes (`test_top_full.py` `lock_minus_200_precoded`) |
| Lock at -100, 0 and +100 ppm from random phases, designed taps | within 2,000,000 UI | passes (`test_top_full.py` `lock_other_offsets`) |
| Saturation burst of 30 words at four times the gain | errors stop by word m_b+2, lock kept | passes at -200 and +200 ppm with `cdr_hold_sat` clear and set on both builds, and with 1 in 2,000 samples at full scale at +200 ppm (`test_top_saturation.py`) |
| AGC at a start-up gain that clips every word | gain steps down until the words fall within the lane limit | code 32 to 19 at amplitude 12, bit-exact, 16 lanes (`test_top_saturation.py` `agc_clipping_start`) |
| AGC through a burst of 160 clipped words | gain code held once the AGC has settled | passes with the CDR tracking from 0 ppm, bit-exact, 16 lanes (`test_top_saturation.py` `agc_long_burst`) |
| AGC out of a lasting overload | gain steps down once per clip run over `AGC_OVERLOAD`, with status and `irq` | +6 dB step: code from 32 to 33 down to 9 in five overload steps, 3 % of words still clipping after 1,100 words, `IRQ_STATUS` bit 3 and `irq` set, bit-exact, 16 lanes (`test_top_saturation.py` `agc_overload_step`) |
| Skew trim closed on `adc_skew_est` | residual skew below 0.01 UI, exported mean at zero, no phase ramp | passes at 144 lanes with and without a common skew (`test_top_front_est.py` `skew_trim_closed`, `skew_trim_common`), and with a window of 1,024 words with 0.0056 UI left (`skew_trim_long_window`) |
| Error rate with sub-ADC mismatch of 3 LSB, 5 % and 0.03 UI switched on after lock | within 1.5 times the floating-point receiver; offset, gain and timing left below 1 LSB, 1.67 % and 0.01 UI | 1.42e-4 against 1.03e-4 (ratio 1.37); 0.18 LSB, 1.07 % and 0.0053 UI left, 144 lanes (`test_top_front_est.py` `mismatch_after_lock`) |
| Lock with sub-ADC mismatch present from the start | lock within 2,000,000 UI, estimators converge | passes, 144 lanes (`test_top_front_est.py` `mismatch_convergence`) |
| Burst during acquisition | lock within 2,000,000 UI | passes (`test_top_saturation.py` `burst_during_acquisition`) |
| Monitor registers (`MON_EN` = 1) | bit-exact against the model | every monitor read of about 4,000 cycles with windows, swaps and both resets, 16 lanes, both builds (`test_top_monitor.py`) |
| SNR estimate against the SNR measured at the detector input | within 1 dB at three channel SNRs | 16 lanes in `make test`, testbench profile behind its CTLE: +0.04, +0.02 and +0.03 dB at 20, 24 and 28 dB (`test_top_monitor.py`) |
| Eye-contour scan against the floating-point receiver | openings within 3 `y` units at a ratio of 1e-3 | 16 lanes in `make test`: 12, 11, 11 against 12, 12, 11 at the sampled phase, and an expected failure against the receiver at ideal timing (`test_top_monitor.py`); the 144-lane figures of an earlier revision are not repeated |
| Ports with and without the monitors | identical on the same stimulus | 0 differing cycles on both builds, 16 lanes (`test_top_monitor.py`) |
| CDR latency | 12 cycles or less from the detector input to `pi_code` | 6 cycles (16 from `adc_data`), by specification and the cycle-accurate comparison (`test_cdr_unit.py`) |
| `jw_mlse_window` at 144 lanes | 2.71 ns at the ASAP7 slow corner | 166,035 cells before buffering, +887 ps after `repair_design` (`syn/synth.sh jw_mlse_window`) |
| Every module of `syn/modules.txt` at full size | 2.71 ns at the ASAP7 slow corner | positive setup slack on every timed module after `repair_design`; `jw_cdr` at 144 lanes on this revision (before the flop on its limit flag) 173,011 cells, +338 ps register to register, +57 ps input to register and +50 ps register to output against the port budgets; FFE at 144 lanes +785 ps with its sub-filters as timing models; the other rows come from earlier revisions of their units, listed in `doc/synthesis.rst` (`syn/synth.sh`); `make synth` was not run as a whole on this revision |
| Layout at ASAP7, 2.71 ns, both corners | every net routed, no DRC violation, no negative setup or hold slack | at 16 lanes, setup slow / fast and hold slow / fast in ps: `jw_dfe` (14,630 cells) +1,096.9 / +1,652.2, +46.0 / +7.5; `jw_agc_baseline` (5,911) +966.4 / +1,563.9, +38.9 / +10.4; `jw_front_est` (6,112) +1,422.4 / +1,780.7, +36.4 / +16.6; `jw_level_est` (18,734) +944.0 / +1,329.3, +55.6 / +4.7; `jw_output` at 144 lanes (7,822) +1,485.5 / +1,816.5, +46.2 / +8.7; one FFE sub-filter of each kind in a register wrapper (17,523) +1,270.7 / +1,821.0, +44.3 / +9.6; one MLSE add-compare-select step in a register wrapper (8,378) +912.6 / +1,867.1, +46.2 / +15.4; 0 DRC and 0 unrouted nets each (`make pnr`). `jw_cdr` (35,728) +31.6 / +1,154.6, +64.3 / +14.2, after its frequency-limit flag was registered (the first layout of this revision missed by 183 ps on a path from a configuration input to that output); `jw_apb_regs` at 144 lanes (12,966) +972.6 / +1,334.1, +44.2 / +7.7; the monitor as `jw_mon_hist` (24,842) +1,173.2 / +1,650.7, +75.4 / +29.8 and `jw_monitor` with `HIST_EN` = 0 (25,114) +759.6 / +1,306.8, +59.6 / +29.2. `jw_adc_front` (38,090) +701.5 / +1,488.3, +69.9 / +23.0, laid out alone with 10.5 GB of memory; `jw_ffe_adapt` (44,973) +326.9 / +1,210.9, +65.8 / +30.4. Laid out as sub-blocks: the FFE and the MLSE (repeated sub-blocks in register wrappers) and the monitor (two parts); `jw_output` was laid out before its PRBS loss flag changed (see `doc/synthesis.rst`) |
| Gate-level netlist, 16 lanes, `MLSE_EN` = 1 | leaves reset from X with every control output known, passes a top-level test | 373,998 cells; every control output known from the first reset cycle; 320 cycles with 248 output words and 31 APB accesses with no mismatch against the model (`make gate`) |
| Whole top at 144 lanes | timed whole at the slow corner | 3,128,919 cells with the units as timing models; every endpoint positive, worst register to register +785 ps (FFE), input to register +1,454 ps, register to output +1,681 ps; not placed, fast corner not timed (`syn/synth.sh` with the settings of `doc/synthesis.rst`, Whole top) |
| Line and branch coverage | 90 % per module and in total, every cover point hit | 2,292 of 2,295 lines and 592 of 596 branch arms (99.3 %), every module at 95 % or more of its branches, 9 saturation arms excluded with their reasons; the 3 lines and 3 arms left are the saturation of the clamp residue totals of `jw_cdr_lock`; 38 of 38 cover points hit; lines and branches from the unit, 16- and 32-lane builds, cover points from every build (`make coverage` after `make test` in `.ci/run`, see `doc/coverage.rst`) |
| Formal proofs | unbounded or with a stated depth | 13 of 13 tasks pass, every proof by k-induction (`make formal`, 49 s in the last `.ci/run`); the residue comparison of the CDR lock run is asserted in simulation only (see `doc/known_issues.rst`) |

Not met, each listed with its figure in `doc/known_issues.rst`: 8 of 160
cold starts on the cycle-accurate model and the start from 0.438 UI at
+200 ppm on the 144-lane RTL, which miss capture on the first pass of the
sweep; the error rate after a cold start on the `MLSE_EN` = 1 build (optical
eye and long reach as well), where `alpha` adapts to about 13/64 with `c[5]`
held; the long-reach profile on `MLSE_EN` = 0, which does not lock; the RMS
phase error with 0.04 UI of jitter at 1 MHz (form change, integrator limit
and cold start at the limit), which the linearized loop predicts at 2.8
steps; several detector sweep checks; and `make synth` as a whole. The cold
starts program nothing about the channel.

## Documents

| File | Contents |
| --- | --- |
| `doc/spec.rst` | arithmetic, pipeline timing and loops of every unit |
| `doc/interface.rst` | ports, resets, APB behaviour and the register map |
| `doc/ffe.rst` | FFE structure and the direct against fast-FIR comparison |
| `doc/mlse.rst` | MLSE window lengths, metric widths and area candidates |
| `doc/cdr.rst` | channel profiles behind their CTLE, the CDR detector forms and the frequency detector analysis |
| `doc/alpha.rst` | the error rate against `alpha` and the choice of the search figure |
| `doc/synthesis.rst` | synthesis flow and timing of every module |
| `doc/formal.rst` | formal proofs, their sizes, depths and run times |
| `doc/coverage.rst` | coverage builds, exclusions, cost and the last figures |
| `doc/cover_points.rst` | the cover points of the test plan, their properties and the tests that hit them |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/known_issues.rst` | features not built, targets not met, failing tests |
