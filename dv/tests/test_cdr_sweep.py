"""Checks of the channel CTLE and the CDR detector sweeps"""

import functools
import sys
import time
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import simrun  # noqa: E402
from model import cdr_linear, cdr_sweep, floatrx  # noqa: E402
from model.cdr_sweep import FORM_STEP_LIMIT  # noqa: E402
from model.channel import (LONG_REACH_AMPLITUDE, LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE,  # noqa: E402
                           LONG_REACH_SHAPE, OPTICAL_CTLE_SHAPE, TESTBENCH_AMPLITUDE, TESTBENCH_CTLE_AMPLITUDE,
                           TESTBENCH_CTLE_SHAPE, TESTBENCH_SHAPE, PulseShape, ctle_peaking, ctle_zero,
                           matched_amplitude, residual_distortion, rule_peaking)

# Sweep the adapted state on a short record
# On the adapted state 2^17 symbols per phase agree with the 2^20 sweep (python3 -m model.cdr_sweep)
# within 0.1 step in the zeros, 1 % in Kd and 0.02 dB in the MSE. The cold state keeps the full
# record, because its long-reach lobes lie within 5 % of the sweep drive.
SWEEP_SYMBOLS = {"cold": 1 << 20, "adapted": 1 << 17}

CTLE_PROFILES = [
    ("testbench", TESTBENCH_SHAPE, TESTBENCH_AMPLITUDE, TESTBENCH_CTLE_SHAPE, TESTBENCH_CTLE_AMPLITUDE),
    ("long reach", LONG_REACH_SHAPE, LONG_REACH_AMPLITUDE, LONG_REACH_CTLE_SHAPE, LONG_REACH_CTLE_AMPLITUDE),
]

COLD_TRACKING = "the tracking form has three stable zeros on the cold state, where it is never used"
KNOWN_ZEROS = {
    ("acquisition", "cold", "testbench"): "a second stable zero at step +44.9 (Kd -613) on the cold state",
    ("tracking", "cold", "testbench"): COLD_TRACKING,
    ("tracking", "cold", "long reach"): COLD_TRACKING,
    ("tracking", "cold", "optical"): COLD_TRACKING,
}
KNOWN_MSE = {"long reach": "the adapted MSE at the tracking zero is 0.63 dB above the best phase"}
KNOWN_SIDE_LOBES = {("cold", "testbench"): "the upward side lobe of the testbench cold state reaches -9,250 per "
                                           "informative word, 1.51 times the drive of 6,144"}
ACQUISITION_MARGIN = ("the acquisition form keeps 40.5 to 47.1 degrees at acq_kp_shift 0 and acq_ki_shift 7, "
                      "and 45 degrees is asked of the tracking loop only")
KNOWN_MARGIN = {("acquisition", "cold", "testbench"): ACQUISITION_MARGIN,
                ("acquisition", "cold", "optical"): ACQUISITION_MARGIN,
                ("acquisition", "adapted", "testbench"): ACQUISITION_MARGIN,
                ("acquisition", "adapted", "long reach"): ACQUISITION_MARGIN,
                ("acquisition", "adapted", "optical"): ACQUISITION_MARGIN}
ZERO_CASES = [(form, state, profile.name) for form in cdr_sweep.FORMS for state in cdr_sweep.STATES
              for profile in cdr_sweep.PROFILES]
MARGIN_CASES = [("acquisition", state, profile.name) for state in cdr_sweep.STATES
                for profile in cdr_sweep.PROFILES] + [("tracking", "adapted", profile.name) for profile in cdr_sweep.PROFILES]
PAIR_CASES = [(state, profile.name) for state in cdr_sweep.STATES for profile in cdr_sweep.PROFILES]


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


def marked(cases, known):
    return [pytest.param(*case, marks=simrun.known_failure(known[case])) if case in known else case
            for case in cases]


def case_id(case):
    return "-".join(str(part).replace(" ", "_") for part in case)


@functools.lru_cache(maxsize=None)
def sweep_summary(state, name):
    """Return the summary of one profile and state, swept once per test session."""
    start = time.time()
    summary = cdr_sweep.sweep_case(cdr_sweep.profile_named(name), state, SWEEP_SYMBOLS[state])
    print(f"swept {name}, {state} state, in {time.time() - start:.1f} s")
    for line in cdr_sweep.report(summary):
        print(line)
    return summary


def describe_zeros(found):
    return ", ".join(f"{z:+.1f} (slope {k:+.0f})" for z, k in found["zeros"]) or "none"


@pytest.mark.parametrize("form,state,name", marked(ZERO_CASES, KNOWN_ZEROS), ids=[case_id(c) for c in ZERO_CASES])
def test_one_stable_zero(form, state, name):
    found = sweep_summary(state, name)["forms"][form]
    print(f"{name}, {state} state, {form} form: zeros at step {describe_zeros(found)}")
    check(len(found["stable"]) == 1, f"{len(found['stable'])} stable zeros")


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_forms_share_zero(state, name):
    summary = sweep_summary(state, name)
    distance = summary.get("distance")
    print(f"{name}, {state} state: acquisition zero {summary['forms']['acquisition']['zero']}, tracking zero "
          f"{summary['forms']['tracking']['zero']}, distance {distance}")
    check(distance is not None, "a form without a stable zero near the pulse peak")
    check(abs(distance) <= FORM_STEP_LIMIT, f"zeros {distance:+.1f} steps apart")


@pytest.mark.parametrize("name", [p.name for p in cdr_sweep.PROFILES], ids=[p.name for p in cdr_sweep.PROFILES])
def test_zero_kept_by_adaptation(name):
    start = sweep_summary("cold", name)["forms"]["acquisition"]["zero"]
    end = sweep_summary("adapted", name)["forms"]["tracking"]["zero"]
    print(f"{name}: acquisition zero {start} on the cold state, tracking zero {end} on the adapted state")
    check(start is not None and end is not None, "a form without a stable zero near the pulse peak")
    check(abs(cdr_sweep.wrap_step(end - start)) <= FORM_STEP_LIMIT, f"zero moved {end - start:+.1f} steps")


@functools.lru_cache(maxsize=None)
def capture_table(state, name):
    """Return the per-word acquisition table of one profile and state, built once per test session."""
    start = time.time()
    table = cdr_sweep.CaptureTable(cdr_sweep.profile_named(name), state)
    print(f"built the {state} capture table of {name} in {time.time() - start:.1f} s, zero at step {table.zero:+.1f}")
    return table


def describe_shares(values):
    return f"{len(values)} runs, mean {values.mean():.3f}, std {values.std():.3f}, worst {values.max():.3f}"


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_slip_mean(state, name):
    """A loop that slips on a downward pass stays below the capture share of the rule."""
    share = cdr_sweep.CAPTURE_RULE["capture_frac"] / 16

    # run the adapted state for one window before the restore, as relock_timeout 1 does
    if state == "cold":
        tables, switch = (capture_table("cold", name),), None
    else:
        tables, switch = (capture_table("adapted", name), capture_table("cold", name)), cdr_sweep.RESTORE_CYCLE
    runs, windows = cdr_sweep.slip_shares(tables, switch)
    bound = runs.mean() + cdr_sweep.SLIP_SIGMAS * runs.std()
    print(f"{name}, {state} state, downward slip: {describe_shares(runs)}; one window: {describe_shares(windows)}")
    print(f"mean + {cdr_sweep.SLIP_SIGMAS} std {bound:.3f} against the capture share {share:.4f}, "
          f"margin {share - bound:.3f}")
    check(len(runs) >= 500, f"only {len(runs)} slipping runs")
    check(bound < share, f"slip share {bound:.3f} at {cdr_sweep.SLIP_SIGMAS} std against {share:.4f}")


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_capture_share_tracking(state, name):
    """A loop that holds the sweep, also with 1 MHz jitter and at the frequency limit, clears the capture share."""
    share = cdr_sweep.CAPTURE_RULE["capture_frac"] / 16
    runs = cdr_sweep.tracking_shares(capture_table(state, name))
    missed = float(np.mean(runs <= share))
    print(f"{name}, {state} state, tracking: {len(runs)} runs, mean {runs.mean():.3f}, std {runs.std():.3f}, "
          f"lowest {runs.min():.3f}, {100 * missed:.1f} % of the runs at or below the capture share {share:.4f}")
    check(len(runs) >= 500, f"only {len(runs)} tracking runs")
    check(runs.mean() - runs.std() > share, f"mean {runs.mean():.3f} less one std against {share:.4f}")
    check(missed < 0.25, f"{100 * missed:.1f} % of the runs miss the capture share")


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_acquisition_reach(state, name):
    cfg = cdr_linear.register_defaults()
    drive = cfg["cdr_sweep_step"] << cfg["cdr_acq_ki_shift"]
    summary = sweep_summary(state, name)

    # judge the adapted state on the receiver held at its zero
    if state == "cold":
        values = [point["acquisition"] for _, point in summary["table"]]
    else:
        values = [point["acquisition"] for _, point in summary["held table"]]
    low, high = min(values), max(values)
    print(f"{name}, {state} state: acquisition P from {low:.0f} to {high:.0f} against the drive {drive}")
    check(high >= drive and low <= -drive, f"P from {low:.0f} to {high:.0f} against {drive}")


@pytest.mark.parametrize("field", sorted(cdr_sweep.CAPTURE_RULE))
def test_capture_rule_resets(field):
    expected = cdr_sweep.CAPTURE_RULE[field]
    value = cdr_linear.register_defaults()[field]
    print(f"{field}: reset {value}, capture rule {expected}")
    check(value == expected, f"{field} resets to {value}, the capture rule needs {expected}")


@pytest.mark.parametrize("state,name", marked(PAIR_CASES, KNOWN_SIDE_LOBES), ids=[case_id(c) for c in PAIR_CASES])
def test_side_lobes(state, name):
    drive = cdr_sweep.sweep_drive(cdr_linear.register_defaults())
    found = sweep_summary(state, name).get("lobes")
    check(found is not None, "no acquisition zero to find the main lobes from")

    # compare the largest P outside each main lobe with half the drive
    failed = []
    for direction, lobe in found.items():
        sign = np.sign(lobe["main"])
        print(f"{name}, {state} state, {direction} sweep: main lobe {lobe['main']:+.0f}, largest outside "
              f"{cdr_sweep.describe_side(lobe)}, drive {drive}")
        if sign * lobe["side"] >= cdr_sweep.SIDE_LOBE_LIMIT * drive:
            failed.append(f"{direction} side lobe {lobe['side']:+.0f} against half of {drive}")
    check(not failed, "; ".join(failed))


@pytest.mark.parametrize("name", [pytest.param(p.name, marks=simrun.known_failure(KNOWN_MSE[p.name]))
                                  if p.name in KNOWN_MSE else p.name for p in cdr_sweep.PROFILES],
                         ids=[p.name for p in cdr_sweep.PROFILES])
def test_adapted_mse_at_zero(name):
    mse = sweep_summary("adapted", name).get("mse")
    check(mse is not None, "no tracking zero")
    print(f"{name}: MSE {mse['zero']:.2f} dB at the tracking zero, best {mse['best']:.2f} dB at step "
          f"{mse['best step']:+d}")
    check(mse["loss"] <= cdr_sweep.MSE_LIMIT_DB, f"{mse['loss']:.2f} dB above the best phase")


@pytest.mark.parametrize("form,state,name", marked(MARGIN_CASES, KNOWN_MARGIN),
                         ids=[case_id(c) for c in MARGIN_CASES])
def test_loop_margin(form, state, name):
    kd = sweep_summary(state, name)["forms"][form]["kd"]
    check(kd is not None, "no stable zero")
    loop = cdr_linear.form_loop(form, -kd)
    crossover, margin, peaking = loop.margins()
    print(f"{name}, {state} state, {form} form: Kd {-kd:.0f}, crossover {crossover / 1e6:.2f} MHz, "
          f"phase margin {margin:.1f} degrees, peaking {peaking:.2f} dB")
    check(loop.stable(), "unstable loop")
    check(margin >= cdr_linear.MARGIN_MIN_DEG, f"phase margin {margin:.1f} degrees")
