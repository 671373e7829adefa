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
| Mueller-Muller CDR on the FFE input, with an acquisition form over outer-level transitions and a tracking form over every transition, a rotational frequency detector with geared sub-windows that drives the frequency integrator until the beat is slow, capture from the turn count, the count of double quadrant steps and the cursor sum, a side run and a slew off a side zero, a form change, lock detection with a test of the clamp residue at the frequency limit, and a bank restore on a dropped capture | `jw_cdr` | built |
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
| `make pnr-retime` | the slow and fast corners timed again on the finished layouts of `PNR_UNITS` with the present constraints and the reset arcs (not run in CI) |
| `make gate` | the 16-lane `MLSE_EN` = 1 netlist in Icarus from X and against the model (not run in CI) |
| `make test-full` | every 144-lane top-level case on both builds, with the outcome per build (not run in CI) |

The test command is `make test`. Failing tests that are known stay in the
suite as expected failures and are listed in `doc/known_issues.rst`.
`make test` runs the 144-lane cold starts from two phases at -200 and
+200 ppm on both builds, the adaptation target, the error rate after a cold
start and the long run on the default `MLSE_EN` = 1 build, and the optical
eye, the long-reach profile, the designed-tap and corner cases and three
cold starts with 1 MHz jitter on the `MLSE_EN` = 0 build.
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

The table gives the figures of the last run of `.ci/run`, in a clean clone
of commit 05e2f2c (the last commit of the RTL and tests; the commits after it
change documents and layout scripts only) with an empty HOME
(`HOME=$(mktemp -d) CI=true bash .ci/run`) on eight cores, beside two layouts
of two and three threads. It was not timed on two cores.

| Step | Eight cores, 05e2f2c |
| --- | --- |
| `make lint` | 203 s |
| `make elab` | 95 s |
| `make formal` | 42 s, 15 of 15 |
| `make test`, model builds included | 1,134 s, 390 passed, 15 expected failures |
| `make coverage` | 1 s, passed |
| `make mutants` | 212 s, 32 killed, 11 proofs listed, 1 known survivor |
| Whole run | 28 min, passed |

## Measured results

Each row is a target of the requirements, with the command that measured it
on this revision. Targets that are not met, and runs that were not made on
this revision, are listed in `doc/known_issues.rst`.

| Target | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Throughput | 144 symbols every cycle, no bubbles | one word per cycle in every test, through swaps, restores, CDR steps and slews | `make test` |
| FFE and MLSE bit exactness | bit-exact against the model | `test_ffe.py` and `test_mlse.py` at 32 lanes; the top level at 16 lanes on both builds, through the cold start, swaps, a restore and the alpha search (`test_top_adapt.py` exact cases), and the CDR unit through acquisition, capture, slews and loss of lock (`test_cdr_unit.py`, 16 and 144 lanes) | `make test` |
| Windowed MLSE against a serial Viterbi | fewer than 1 in 100,000 symbols | 0 disagreements in 2,000,000 symbols on three seeds at `alpha` 48/64 and 32/64 (`test_mlse_windows.py`) | `make test` |
| Error rate after a cold start | within 1.5 times the floating-point receiver | met on `MLSE_EN` = 1 on the testbench channel (`error_rate_adapting`) and on `MLSE_EN` = 0 on the optical eye and the long-reach profile (`optical_eye`, `error_rate_long_reach`), counted over two million symbols or more after the alpha search holds; the `MLSE_EN` = 1 optical and long-reach cases were not run with the search | `make test` |
| Error rate with designed taps | within 1.5 times the floating-point receiver | met (`test_top_full.py` `error_rate`) | `make test` |
| Lock from any phase at up to 200 ppm | within two million UI with a fifth left, RMS phase error 2 steps or less | cycle-accurate model without jitter: 240 of 240 cold starts (16 phases at -200, -100, 0, +100 and +200 ppm on the testbench, long-reach and optical profiles) lock, worst 1,334,736 UI (33.3 % left), RMS 0.50 steps or less (`python dv/tests/test_top_loop_model.py --phases 16 --jobs 3`). With 0.04 UI of sinusoidal jitter: the model locks from the 41 starts at 1 MHz (+175 ppm from 0.994 UI and 40 random starts at 100 to 180 ppm, worst 929,232 UI, 53.5 % left) and from the six starts at 1.04, 1.1 and 2 MHz and -200 and +200 ppm (worst 1,592,784 UI, 20.4 % left), but the RMS target is not met with this jitter: 2.9 to 4.8 steps after lock (`test_cold_start_with_jitter`, `test_capture_with_jitter`). 144-lane RTL: two phases at each of -200 and +200 ppm on both builds lock (`test_top_cdr.py`), and with the 1 MHz jitter the 41 starts lock on both builds (`test_top_cdr_jitter_sim`, three in `make test`, all in `make test-full`) | `make test`, `make test-full` and the model command |
| Adaptation from a main-cursor-only start | within 0.5 dB of the converged MSE one million UI after the first capture | met on `MLSE_EN` = 1 (`test_top_adapt.py` `adaptation_target`) | `make test` |
| RMS phase error after lock | 2 steps or less | met over 2,000,000 UI at +150 ppm with every loop adapting (`long_run_loops`) | `make test` |
| RMS phase error with 1 MHz jitter | 2 steps or less | met at 0.02 UI; not met at 0.04 UI, where the linearized loop predicts 2.8 steps because the loop passes 0.76 of a 1 MHz jitter (`form_change_jitter`, `limit_with_jitter`) | `make test` |
| Jitter transfer against the linearized loop | within 1 dB at five frequencies | met at 0.25, 0.5, 1, 2 and 4 MHz (`test_top_full.py` `jitter_transfer`) | `make test` |
| CDR latency | 12 cycles or less from the detector input to `pi_code` | 6 cycles (16 from `adc_data`), in the cycle-accurate comparison (`test_cdr_unit.py`) | `make test` |
| Corner cases | single-level runs, the integrator at its limit at 200 ppm, a swap under traffic, a saturation burst, precoding toggled | every case passes (`test_top_full.py`, `test_top_cdr.py`, `test_top_saturation.py`, `test_top_adapt.py` `swap_under_traffic`, `test_top_stream.py`), except the RMS target with 0.04 UI of jitter above | `make test` |
| Clock | 2.71 ns at the ASAP7 slow corner | on this revision, before the reset arcs were added to the synthesis timing: `jw_cdr` at 16 lanes 39,593 cells, +493.6 ps register to register and +109.4 ps input to register; `jw_agc_baseline` at 16 lanes 4,204 cells, +1,353.3 and +918.1 ps; `jw_apb_regs` at 144 lanes 8,738 cells, +2,112.7 and +1,551.2 ps. `jw_cdr` and `jw_level_est` at 144 lanes and the other modules from earlier revisions (`doc/synthesis.rst`); `make synth` not run as a whole; the whole top at 144 lanes with clocked unit models: 3,413,856 cells, +955.2 ps input to register, +1,017.5 ps register to output, one failing endpoint, -66.9 ps at the reset pin of the `jw_cdr` model (`doc/known_issues.rst`) | `syn/synth.sh` |
| Layout | every net routed, no DRC violation, no negative slack at both corners | met with the reset arcs on this revision by `jw_output` (144 lanes), `jw_front_est`, `jw_mlse_acs_wrap`, `jw_agc_baseline`, `jw_apb_regs` (144 lanes), `jw_cdr` and `jw_ffe_adapt`; worst slack +135.4 ps slow setup (`jw_cdr`) and +4.4 ps fast hold (`jw_apb_regs`); `jw_level_est`, `jw_dfe`, `jw_ffe_subfilter_wrap`, `jw_mon_hist`, `jw_monitor` and `jw_adc_front` only from the earlier flow (`doc/synthesis.rst`, `doc/known_issues.rst`) | `make pnr`, `make pnr-retime` |
| Coverage | 90 % of lines and branches per module, every cover point | 2,679 of 2,684 lines (99.8 %) and 684 of 696 branch arms (98.2 %), every module at 90 % or more, 43 of 43 cover points hit (`doc/coverage.rst`) | `make coverage` |
| Formal proofs | unbounded or with a stated depth | 15 of 15 tasks pass, among them the CDR loop with the frequency detector and the bounds and states of the alpha search (`doc/formal.rst`) | `make formal` |
| Mutants | every mutant killed, proved equivalent or waived with a reason | 32 of 44 killed, 11 with an equivalence proof that `make mutant-proofs` runs outside CI, 1 waived; no mutant lies in the new logic of the frequency detector or the alpha search yet (`doc/known_issues.rst`) | `make mutants` |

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
