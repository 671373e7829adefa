"""Checks of the channel CTLE and the acquisition detector sweeps"""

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
KNOWN_E_COLD = {
    "testbench": "two stable zeros of the e form at 20.1 dB, as for the y form, which it equals at the cold start",
    "long reach": "the mean P per informative word reaches -1,955 at most, short of the drive -2,304",
}
KNOWN_E_ADAPTED = {
    "testbench": "slip mean -2,848 with the adapted state held, beyond a third of 2,304",
    "long reach": "no stable zero of the e form with alpha adapted at every phase, P stays below zero",
    "optical": "a second stable zero near step +61 with the adapted state held",
}
# The form change may move the phase by as much as pi_code moves in one cycle
FORM_STEP_LIMIT = 6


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
    summary = cdr_sweep.summarize(sweep, "acquisition y")
    for step, point in sweep.table():
        print(f"  {step:4d} P {point['acquisition y'][0]:8.0f} over {point['acquisition y'][1]:5.1f} lanes")
    zeros = ", ".join(f"{z:+.1f} (slope {k:+.1f})" for z, k in summary["zeros"])
    print(f"{profile.name} at {profile.snr_db} dB: zeros at step {zeros}; slip mean {summary['slip']:.0f} "
          f"against {cdr_sweep.SWEEP_DRIVE}")
    check(len(summary["stable"]) == 1, f"{len(summary['stable'])} stable zeros")
    check(abs(summary["slip"]) < cdr_sweep.SWEEP_DRIVE / 3, f"slip mean {summary['slip']:.0f}")


def marked(known):
    return [pytest.param(p, marks=simrun.known_failure(known[p.name])) if p.name in known else p
            for p in cdr_sweep.PROFILES]


def describe_zeros(summary):
    return ", ".join(f"{z:+.1f} (slope {k:+.1f})" for z, k in summary["zeros"]) or "none"


@pytest.mark.parametrize("profile", marked(KNOWN_E_COLD), ids=[p.name for p in cdr_sweep.PROFILES])
def test_e_form_cold_start(profile):
    sweep = cdr_sweep.cold_sweep(profile, profile.snr_db, SWEEP_SYMBOLS)
    drive = cdr_sweep.ACQ_DRIVE
    for step, point in sweep.table():
        print(f"  {step:4d} P {point['acquisition e'][0]:8.0f} over {point['acquisition e'][1]:5.1f} lanes, "
              f"{point['outer ok']:.3f} of words informative, {point['acquisition e per ok word']:8.0f} per such word")

    # compare with the y form, which the e form equals at alpha 0 and the default levels
    spread = max(abs(point["acquisition e"][0] - point["acquisition y"][0]) for _, point in sweep.table())
    print(f"{profile.name}: largest difference from the y form {spread:.2e}")
    assert spread < 1e-6

    # judge the zeros, the slip mean and the reach against the drive
    summary = cdr_sweep.summarize(sweep, "acquisition e")
    low, high = cdr_sweep.ok_word_range(sweep)
    print(f"{profile.name} at {profile.snr_db} dB: zeros at step {describe_zeros(summary)}; slip mean "
          f"{summary['slip']:.0f} against {drive}; P per informative word from {low:.0f} to {high:.0f}; "
          f"informative words {cdr_sweep.outer_words(sweep):.3f} over one UI")
    check(len(summary["stable"]) == 1, f"{len(summary['stable'])} stable zeros")
    check(abs(summary["slip"]) < drive / 3, f"slip mean {summary['slip']:.0f}")
    check(high >= drive and low <= -drive, f"P per informative word from {low:.0f} to {high:.0f}")


@pytest.mark.parametrize("profile", marked(KNOWN_E_ADAPTED), ids=[p.name for p in cdr_sweep.PROFILES])
def test_e_form_adapted(profile):
    sweep = cdr_sweep.cold_sweep(profile, profile.snr_db, SWEEP_SYMBOLS)
    cold = cdr_sweep.stable(sweep.zeros("acquisition e"))
    print(f"{profile.name} at {profile.snr_db} dB: stable cold-start zeros {cold}")
    assert cold

    # settle at the refitted zero with alpha adapted, then hold that state over the phase
    state, = cdr_sweep.state_sweeps(sweep.stimulus, cold[0][0], shares=(1.0,))
    check(state.zero is not None, "no stable zero of the refitted e form")
    held = cdr_sweep.summarize(state.held, "acquisition e")
    receiver = state.held.receiver_at(0)
    print(f"  settled at step {state.zero:+.1f}, alpha {receiver.alpha * 64:.1f}/64; held zeros at step "
          f"{describe_zeros(held)}; slip mean {held['slip']:.0f} against {cdr_sweep.ACQ_DRIVE}")

    # compare with the tracking form at tau 0 on the held state
    tracking = [(cdr_sweep.wrap_step(z - state.zero), k) for z, k in cdr_sweep.stable(state.held.zeros("tracking"))]
    print(f"  stable tracking zeros (tau 0) in steps from the e zero: {tracking}")
    step = cdr_sweep.nearest(tracking, 0.0)
    check(step is not None and abs(step[0]) <= FORM_STEP_LIMIT, f"tracking zero {step} from the e zero")
    check(len(held["stable"]) == 1, f"{len(held['stable'])} stable zeros with the state held")
    check(abs(held["slip"]) < cdr_sweep.ACQ_DRIVE / 3, f"slip mean {held['slip']:.0f}")
    low, high = cdr_sweep.ok_word_range(state.held)
    check(high >= cdr_sweep.ACQ_DRIVE and low <= -cdr_sweep.ACQ_DRIVE,
          f"P per informative word from {low:.0f} to {high:.0f}")
