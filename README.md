# Jaworzno-RXDSP

Jaworzno-RXDSP is a PAM4 receive DSP for one 106.25 Gb/s lane (53.125 GBd). It
takes 144 six-bit ADC samples per cycle of one 368.9 MHz clock and returns 288
Gray-decoded bits per cycle, with no bubbles. It is written in SystemVerilog
for the ASAP7 PDK.

```
            +-----------+   +---------+   +-------+   +-------+   +--------+   +--------+
adc_data -->| ADC front |-->| AGC and |-->|  FFE  |-->|  DFE  |-->|  MLSE  |-->| Output |--> out_data
 (144x6b)   | offset,   |   | baseline|   |24 taps|   | 1-tap |   |windowed|   | Gray,  |    (288b)
            | gain      |   |         |   |       |   | spec. |   |4-state |   | PRBS31 |
            +-----------+   +---------+   +-------+   +---+---+   +--------+   +--------+
                  ^  afe_gain_code <--+        ^ taps     |  d, e
                  |                   |        |          v
            +-----+-------------------+--------+---+  +-------+
   APB4 <-->| registers, shadow banks and swaps    |  |  CDR  |--> pi_code, cdr_lock
            +--------------------------------------+  +-------+
```

## Features

| Unit | Module | State |
| --- | --- | --- |
| ADC front: per-lane offset and gain, per-lane full-scale marks | `jw_adc_front` | built |
| AGC and baseline loop | `jw_agc_baseline` | built |
| 24-tap FFE, 144 outputs per cycle | `jw_ffe` | built |
| Level tables, level and alpha adaptation with table updates | `jw_level_est`, `jw_level_adapt` | built |
| Speculative 1-tap DFE with a parallel prefix | `jw_dfe` | built |
| Mueller-Muller CDR with sweep, signed capture test and lock detection | `jw_cdr` | built |
| Windowed 4-state MLSE (`MLSE_EN`) | `jw_mlse` | built |
| Precoding removal, Gray demapping, PRBS31 | `jw_output` | built |
| APB4 registers with shadowed tap and threshold banks | `jw_apb_regs` | built |
| Sign-sign LMS adaptation of the FFE taps | `jw_ffe_adapt` | built |
| MSE, SNR, histograms, counters and an eye-contour slicer (`MON_EN`) | `jw_monitor` | built |
| Level adaptation, ADC-front estimators | | not built, see `doc/known_issues.rst` |
| ADC-front offset, gain and skew estimators | `jw_front_est` | built, not yet compared with the model |
| FFE and level adaptation, monitors | | not built, see `doc/known_issues.rst` |
| FFE adaptation, ADC-front estimators, monitors | | not built, see `doc/known_issues.rst` |

The block is specified in `doc/spec.rst` and `doc/interface.rst`. The
register offsets for software are in `include/jw_rxdsp_regs.h`.

## Running the tests

The machine image provides Verilator 5.052, slang, Yosys with `read_slang`,
and Python 3.11. The Python packages are listed in `dv/requirements.txt`.
`.ci/run` checks the tools, installs the packages in a fresh virtual
environment and runs the targets below in that order.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the four builds (`MLSE_EN` and `MON_EN` 0 and 1), and Verilator with the bound checkers |
| `make elab` | Yosys `read_slang` at 144 lanes of every build except `MLSE_EN` = `MON_EN` = 1, which runs at 32 lanes; no latch, loop, undriven or multiply driven net |
| `make mutants` | 29 one-line RTL faults (`dv/mutants.tsv`), each run against its unit test |
| `make test` | all cocotb and model tests (`python3 -m pytest -v -n auto dv/tests`) |
| `make synth` | every distinct module synthesized and timed at full size (not run in CI) |

The test command is `make test`. Failing tests that are known stay in the
suite as expected failures and are listed in `doc/known_issues.rst`.

The top-level adaptation tests (`dv/tests/test_top_adapt.py`) run their
bit-exact cases at 16 lanes on both builds and their target measurements at
144 lanes on the `MLSE_EN` = 0 build. Set `JW_FULL_MLSE=1` to run the
144-lane cases of `test_top_full.py` and `test_top_adapt.py` on the
`MLSE_EN` = 1 build. That build took 35 minutes of wall time on a shared
machine under a load average of about 45 (990 s of user time, of which 140 s
in Verilator, and 1.3 GB at its largest process), and it simulates 46 cycles
(6,600 UI) per second with the model off, so two million UI take about five
minutes.

## Measured results

All figures below were measured by `make test` (`dv/tests/test_top_full.py`)
on a 144-lane `MLSE_EN` = 0 build, on the testbench channel with the CDR
register defaults, except where a row names another command.

| Figure | Target | Measured |
| --- | --- | --- |
| Throughput | 144 symbols per cycle, no bubbles | one word per cycle in every test, bit-exact against the model |
| Lock time from a random phase | within 2,000,000 UI at up to 200 ppm | -200 ppm 681,984 UI; -100 ppm 350,208; 0 ppm 1,161,216; +100 ppm 1,419,264; +200 ppm 1,548,288 |
| RMS phase error after lock | 2 steps or less | 0.37 to 0.63 steps |
| Jitter transfer against the linearized loop | within 1 dB at five frequencies | 0.25 MHz 0.38/0.48 dB, 0.5 MHz 1.74/1.79, 1 MHz 4.97/4.92, 2 MHz 0.73/1.06, 4 MHz -7.13/-7.36 (largest difference 0.33 dB) |
| Pre-FEC BER against the floating-point receiver | within 1.5 times at its 1e-4 SNR, two million symbols | 9.74e-5 against 1.03e-4 at 23.2 dB (ratio 0.94, DFE detector) |
| Windowed MLSE against a serial Viterbi | fewer than 1 in 100,000 symbols | 0 disagreements in 2,000,000 symbols on three seeds at alpha 48/64 (`test_mlse_windows.py`) |
| FFE and MLSE bit exactness | bit-exact against the model | `test_ffe.py` at 32 lanes, `test_mlse.py` at 32 lanes, top level at 16 lanes with both builds |
| CDR latency | 12 cycles or less from the detector input to `pi_code` | 5 cycles (15 from `adc_data`), by specification and the cycle-accurate comparison |
| `jw_mlse_window` at 144 lanes | 2.71 ns at the ASAP7 slow corner | 196,903 cells, +396 ps (`syn/synth.sh`, before layout) |
| Monitor registers (`MON_EN` = 1) | bit-exact against the model | every monitor read of about 4,000 cycles with windows, swaps and both resets, 16 lanes, both builds (`test_top_monitor.py`) |
| SNR estimate against the SNR measured at the detector input | within 1 dB at three channel SNRs | 144 lanes: 20 dB channel +0.07 dB (15.44 against 15.37), 24 dB -0.03 (19.00 against 19.03), 28 dB +0.03 (22.31 against 22.28); 16 lanes: +0.22, 0.00, -0.02 (`test_top_monitor.py`, `JW_MON_LANES` = 144 for the first) |
| Eye-contour scan against the floating-point receiver | openings within 3 `y` units at a ratio of 1e-3 | 144 lanes at 24 dB: 13, 12, 11 against 11, 12, 11 at ideal timing; 16 lanes: 7, 8, 7 against 11, 12, 11 (expected failure, the reduced CDR samples 0.067 UI early) and against 7, 7, 8 at the sampled phase (`test_top_monitor.py`) |
| Ports with and without the monitors | identical on the same stimulus | 0 of 2,436 cycles differ (`MLSE_EN` = 0) and 0 of 2,423 (`MLSE_EN` = 1), 16 lanes (`test_top_monitor.py`) |

The adaptation target is not measured, because the level adaptation is not
built yet and the FFE adaptation has had only a 16-lane smoke run
(`dv/tests/test_adapt_smoke.py`). `doc/known_issues.rst` lists this and every other open item.
The lock, jitter and error-rate figures were measured before the per-lane
saturation rule and the signed capture test were built, and have not been
measured again on a 144-lane build since. The adaptation target is not
measured, because the adaptation is not built yet. `doc/known_issues.rst` lists this and every other open item.
| Lock from eight phases over one UI | within 2,000,000 UI at up to 200 ppm, RMS 2 steps or less | -200 ppm: 8 of 8, worst 737,280 UI and 0.68 steps; +200 ppm: 6 of 8, worst 1,622,016 UI and 0.64 steps, no lock from 0.499 and 0.871 UI (`test_top_saturation.py`) |
| Saturation burst of 30 words at four times the gain | no error from word m_b+2, lock kept | 0 bit errors in about 190,000 to 200,000 bits from m_b+2 in every case that locked (both builds, +200 and -200 ppm, `cdr_hold_sat` clear and set), `cdr_lock` never dropped, bit-exact where the model runs; +200 ppm with `cdr_hold_sat` set did not lock from 0.71 UI (`test_top_saturation.py`) |
| Capture 2 dB below the 1e-4 point with 0.04 UI of jitter at 0.25 MHz | within 2,000,000 UI at up to 200 ppm | -200 ppm 663,552 UI; +200 ppm not captured (`test_top_saturation.py`) |
| ADC-front estimators with random sub-ADC mismatch | BER within 1.5 times the floating-point receiver | residual offset 0.58 LSB and gain 2.08 %, skew estimates correlate 0.96 with the injected skew, BER 2.52e-4 against 1.03e-4 with the trim open (`test_top_front_est.py`) |

The rows for eight phases, bursts, capture and the estimators were measured
on the per-lane saturation and estimator designs, each run alone before they
were merged. The adaptation target is not measured, because the adaptation is
not built yet. `doc/known_issues.rst` lists this and every other open item.

## Documents

| File | Contents |
| --- | --- |
| `doc/spec.rst` | arithmetic, pipeline timing and loops of every unit |
| `doc/interface.rst` | ports, resets, APB behaviour and the register map |
| `doc/ffe.rst` | FFE structure and the direct against fast-FIR comparison |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/known_issues.rst` | features not built, targets not met, failing tests |
