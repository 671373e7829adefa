"""Checks of the channel CTLE and the acquisition detector sweep"""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import simrun  # noqa: E402
from model import cdr_sweep, floatrx  # noqa: E402
from model.channel import (LONG_REACH_AMPLITUDE, LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE,  # noqa: E402
                           LONG_REACH_SHAPE, OPTICAL_CTLE_SHAPE, TESTBENCH_AMPLITUDE, TESTBENCH_CTLE_AMPLITUDE,
                           TESTBENCH_CTLE_SHAPE, TESTBENCH_SHAPE, PulseShape, ctle_peaking, ctle_zero,
                           matched_amplitude, residual_distortion, rule_peaking)

SWEEP_SYMBOLS = 1 << 17

CTLE_PROFILES = [
    ("testbench", TESTBENCH_SHAPE, TESTBENCH_AMPLITUDE, TESTBENCH_CTLE_SHAPE, TESTBENCH_CTLE_AMPLITUDE),
    ("long reach", LONG_REACH_SHAPE, LONG_REACH_AMPLITUDE, LONG_REACH_CTLE_SHAPE, LONG_REACH_CTLE_AMPLITUDE),
]

# The testbench profile at its error-rate SNR has a second, weak stable zero of the acquisition form
KNOWN = {"testbench": "two stable zeros of the acquisition form at 20.1 dB, near steps +8 and +45"}


def check(condition, message):
    if not condition:
        raise simrun.CheckFailed(message)


def test_ctle_off_and_peaking():
    for shape in (PulseShape(), TESTBENCH_SHAPE, LONG_REACH_SHAPE):
        plain = shape.sampled()
        for off in (None, 0.0):
            grid, pulse = replace(shape, ctle_peaking_db=off).sampled()
            assert np.array_equal(grid, plain[0]) and np.array_equal(pulse, plain[1])

    # the zero found for a peaking gives that peaking back, and the filter has unit DC gain
    for peaking in (1.0, 5.8, 9.5, 15.0):
        zero = ctle_zero(peaking, 0.4, 1.0)
        assert abs(ctle_peaking(zero, 0.4, 1.0) - peaking) < 1e-9
        response = (1 + 1j * np.logspace(-3, 1, 4001) / zero) / \
            ((1 + 1j * np.logspace(-3, 1, 4001) / 0.4) * (1 + 1j * np.logspace(-3, 1, 4001)))
        assert abs(20 * np.log10(np.max(np.abs(response))) - peaking) < 0.01
    assert OPTICAL_CTLE_SHAPE == TESTBENCH_CTLE_SHAPE


@pytest.mark.parametrize("name,raw,raw_amplitude,shape,amplitude", CTLE_PROFILES, ids=[p[0] for p in CTLE_PROFILES])
def test_ctle_rule(name, raw, raw_amplitude, shape, amplitude):
    peaking, distortion = rule_peaking(raw)
    grid, pulse = shape.sampled()
    stated, phase, cursors = residual_distortion(grid, pulse, shape.oversample)
    _, raw_pulse = raw.sampled()
    untreated = residual_distortion(grid, raw_pulse, raw.oversample)[0]
    print(f"{name}: rule peaking {peaking} dB (distortion {distortion:.4f}), stated {shape.ctle_peaking_db} dB "
          f"(distortion {stated:.4f}, raw {untreated:.4f}), best phase {phase:+.4f} UI, "
          f"h(-2)..h(+4) {np.round(cursors, 3).tolist()}")
    assert peaking == shape.ctle_peaking_db
    assert abs(stated - distortion) < 1e-9 and stated < untreated / 5
    matched = matched_amplitude(raw, raw_amplitude, shape)
    print(f"{name}: matched amplitude {matched:.3f}, stated {amplitude}")
    assert abs(matched - amplitude) <= 0.05


def test_long_reach_ctle_alpha():
    profile = cdr_sweep.PROFILES[1]
    cfg = profile.config(seed=3)
    alpha = floatrx.mmse_alpha(cfg, count=60_000)
    print(f"long reach with CTLE: MMSE alpha {alpha}/64 at {profile.snr_db} dB")
    assert profile.shape == LONG_REACH_CTLE_SHAPE
    assert alpha >= 0.3 * 64


@pytest.mark.parametrize("profile", cdr_sweep.PROFILES, ids=[p.name for p in cdr_sweep.PROFILES])
def test_error_rate_snr(profile):
    symbols = 60_000 if profile.mlse else 400_000
    ber, alpha = cdr_sweep.error_rate(profile, profile.snr_db, symbols, seed=11)
    print(f"{profile.name}: float receiver BER {ber:.3g} at {profile.snr_db} dB (alpha {alpha * 64:.0f}/64, "
          f"{'Viterbi' if profile.mlse else 'slicer'})")
    assert 3e-5 < ber < 3e-4


@pytest.mark.parametrize("profile", [pytest.param(p, marks=simrun.known_failure(KNOWN[p.name]))
                                     if p.name in KNOWN else p for p in cdr_sweep.PROFILES],
                         ids=[p.name for p in cdr_sweep.PROFILES])
def test_acquisition_sweep(profile):
    sweep = cdr_sweep.cold_sweep(profile, profile.snr_db, SWEEP_SYMBOLS)
    summary = cdr_sweep.summarize(sweep, "acquisition")
    for step, point in sweep.table():
        print(f"  {step:4d} P {point['acquisition'][0]:8.0f} over {point['acquisition'][1]:5.1f} lanes")
    zeros = ", ".join(f"{z:+.1f} (slope {k:+.1f})" for z, k in summary["zeros"])
    print(f"{profile.name} at {profile.snr_db} dB: zeros at step {zeros}; slip mean {summary['slip']:.0f} "
          f"against {cdr_sweep.SWEEP_DRIVE}")
    check(len(summary["stable"]) == 1, f"{len(summary['stable'])} stable zeros")
    check(abs(summary["slip"]) < cdr_sweep.SWEEP_DRIVE / 3, f"slip mean {summary['slip']:.0f}")
