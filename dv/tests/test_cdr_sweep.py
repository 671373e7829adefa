"""Checks of the channel CTLE, the CDR detector sweeps and the frequency detector"""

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
from model import cdr_fd, cdr_linear, cdr_sweep, floatrx, regs  # noqa: E402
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
    ("acquisition", "cold", "testbench"): "a second stable zero at step +43.1 (Kd -484) on the cold state",
    ("acquisition", "cold", "long reach"): "a second stable zero at step +44.6 (Kd -280) on the cold state once the "
                                           "pairs next to a full-scale sample are left out",
    ("tracking", "cold", "testbench"): COLD_TRACKING,
    ("tracking", "cold", "long reach"): COLD_TRACKING,
    ("tracking", "cold", "optical"): COLD_TRACKING,
}
KNOWN_MSE = {"long reach": "the adapted MSE at the tracking zero is 0.57 dB above the best phase"}
ACQUISITION_MARGIN = ("the acquisition form keeps 41.2 to 42.8 degrees on the adapted state at acq_kp_shift 0 and "
                      "acq_ki_shift 7, and 45 degrees is asked of the tracking loop only")
KNOWN_MARGIN = {("acquisition", "adapted", "testbench"): ACQUISITION_MARGIN,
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


# --- frequency detector on word tables

# Tables of 2^16 symbols per step; python3 -m model.cdr_fd runs 2^18 with more vectors and phases
FD_SYMBOLS = 1 << 16
FD_VECTORS = 200
FD_CURVE_PPM = (-450, -300, -200, -100, -50, -25, -10, 10, 25, 50, 100, 200, 300, 450)
FD_START_PPM = (-200.0, 0.0, 200.0)
FD_PHASES = 8
FD_WINDOWS = 100

# Capture must come by the cycle that leaves the adaptation and lock windows their time within the
# four fifths of two million UI: 11,111 cycles, less 308 cycles of AGC and 2,500 from capture to lock
FD_CAPTURE_CYCLES = 8000

# The turn test at the last gear passes at rest and fails at the lock-in edge of a slipping start
TURN_REST_SHARE = 0.95
TURN_EDGE_PPM = 30
TURN_EDGE_SHARE = 0.05

# A capture that settles further than this from the main zero is at another zero
SIDE_STEPS = 16
KNOWN_RESETS = {"fd_hyst": "the register model resets fd_hyst to 384, and the analysis sets 320 because at 384 the "
                           "long-reach cold eye passes the turn test at 30 ppm on 9 % to 15 % of the windows"}


@functools.lru_cache(maxsize=None)
def word_table(state, name):
    """Return the word table of one profile and state, built once per test session."""
    start = time.time()
    table = cdr_fd.WordTable(cdr_sweep.profile_named(name), state, FD_SYMBOLS)
    zeros = ", ".join(f"{z:+.1f} (Q {q:.0f})" for z, q in table.stable_zeros())
    print(f"built the {state} word table of {name} in {time.time() - start:.1f} s, main zero at step "
          f"{table.zero:+.1f}, stable zeros from it {zeros}")
    return table


@functools.lru_cache(maxsize=None)
def fd_curves(state, name):
    """Return the F curve points of every gear on one table."""
    start = time.time()
    result = cdr_fd.curves_study((word_table(state, name), cdr_fd.GEARS, FD_CURVE_PPM, FD_VECTORS,
                                  cdr_fd.analysis_cfg()))
    for line in cdr_fd.curve_report(result):
        print(line)
    print(f"curves in {time.time() - start:.1f} s")
    return result["points"]


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_fd_sign(state, name):
    """Mean F has the sign of the frequency error at every gear over the gear's range."""
    failed = cdr_fd.sign_failures(fd_curves(state, name))
    for point in failed:
        print(f"gear {point['gear']} at {point['ppm']:+d} ppm: mean F {point['mean']:+.3g}, spread {point['std']:.3g}")
    check(not failed, f"{len(failed)} points inside their gear's range with mean F of the wrong sign or unresolved")


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_fd_turn_test(state, name):
    """At the last gear the turn test passes at rest and fails at the lock-in edge."""
    table = word_table(state, name)
    cfg = cdr_fd.analysis_cfg()
    gear = cfg["fd_last_gear"]
    vectors = FD_WINDOWS << cfg["fd_window"]
    rng = np.random.default_rng(17)
    shares = {}
    for label, ppm, phase in (("rest", 0.0, table.zero), ("+edge", TURN_EDGE_PPM, None),
                              ("-edge", -TURN_EDGE_PPM, None)):
        _, windows = cdr_fd.rotate(table, ppm, vectors, cfg, gear, rng, phase)
        shares[label] = float(np.mean([abs(w["net"]) < 4 and not w["double"] for w in windows[1:]]))
    print(f"{name}, {state}: share of windows without a full turn at the last gear: {shares}")
    check(shares["rest"] >= TURN_REST_SHARE, f"only {shares['rest']:.2f} of the windows at rest pass")
    check(max(shares["+edge"], shares["-edge"]) <= TURN_EDGE_SHARE,
          f"{max(shares['+edge'], shares['-edge']):.2f} of the windows at {TURN_EDGE_PPM} ppm pass")


@pytest.mark.parametrize("state,name", PAIR_CASES, ids=[case_id(c) for c in PAIR_CASES])
def test_fd_loop_margin(state, name):
    """The linearized frequency loop of every gear is stable with 45 degrees of margin at the whole loop delay."""
    points = fd_curves(state, name)
    cfg = cdr_fd.analysis_cfg()
    failed = []
    for gear in cdr_fd.GEARS:
        slope = cdr_fd.loop_slope(points, gear)
        loop = cdr_linear.FrequencyLoop(slope, cfg["fd_m_shift"] + gear, cfg["fd_gain"])
        crossover, margin = loop.margins()
        settle, overshoot = loop.settling()
        print(f"gear {gear}: F slope {slope:.0f} per ppm per vector, {loop.gain:.5f} of the error per cycle, "
              f"crossover {crossover / 1e6:.2f} MHz, phase margin {margin:.1f} degrees, 10 % in {settle} cycles, "
              f"overshoot {overshoot:.2f}")
        if slope <= 0 or margin < cdr_linear.MARGIN_MIN_DEG:
            failed.append(gear)
    check(not failed, f"gears {failed} without the margin")


@functools.lru_cache(maxsize=None)
def lock_in_edges(state, name):
    result = cdr_fd.lock_in_study((word_table(state, name), cdr_fd.analysis_cfg(), 4, ("held phase",)))
    print(f"{name}, {state}: lock-in edges in ppm {result['edges']}")
    return result["edges"]


KNOWN_CAPTURES = {
    ("cold", "testbench"): "with the side run and the Qpeak floor of the model, the 0 ppm start from half a UI has "
                           "no capture within 8,000 cycles",
}


@pytest.mark.parametrize("state,name", marked(PAIR_CASES, KNOWN_CAPTURES), ids=[case_id(c) for c in PAIR_CASES])
def test_fd_captures(state, name):
    """Starts from every phase capture in time, only on a held phase, and never beyond the lock-in edge."""
    table = word_table(state, name)
    cfg = cdr_fd.analysis_cfg()
    runs = cdr_fd.starts_study((table, FD_START_PPM, FD_PHASES, cfg, FD_CAPTURE_CYCLES + 2048))["runs"]
    for line in cdr_fd.start_report({"table": table.name, "runs": runs}):
        print(line)
    edge = lock_in_edges(state, name)["held phase"]
    missed = [r for r in runs if not r["captures"] or r["captures"][0]["cycle"] > FD_CAPTURE_CYCLES]
    slipped = [r for r in runs if r["captures"] and not r.get("held")]
    beyond = [r for r in runs if r["captures"] and not -edge["- bound"] < r["captures"][0]["error"] < edge["+ bound"]]
    side = [r for r in runs if r["ppm"] != 0 and "settled" in r and abs(r["settled"]) > SIDE_STEPS]
    for r in missed + slipped + beyond + side:
        print(f"  {r['ppm']:+.0f} ppm from step {r['start']:+.0f}: captures {r['captures']}, slip {r.get('slip')}")
    check(not missed, f"{len(missed)} starts without a capture in {FD_CAPTURE_CYCLES} cycles")
    check(not slipped, f"{len(slipped)} captures followed by a slip")
    check(not beyond, f"{len(beyond)} captures beyond the lock-in edge of a held phase ({edge})")
    check(not side, f"{len(side)} captures after a turn settled away from the main zero")


def test_fd_side_zero():
    """On the cold testbench every capture from 0 ppm settles at a stable zero, and the report gives which.

    A start that never turns leaves Qpeak at the Q of the zero it holds, so a side zero can capture from
    0 ppm and is left to the capture timeout and the slew.
    """
    table = word_table("cold", "testbench")
    zeros = table.stable_zeros()
    cfg = cdr_fd.analysis_cfg()
    runs = cdr_fd.starts_study((table, (0.0,), 2 * FD_PHASES, cfg, FD_CAPTURE_CYCLES + 2048))["runs"]
    settled = {}
    stray = [run for run in runs if "settled" not in run]
    for run in runs:
        if "settled" not in run:
            continue
        nearest = min(zeros, key=lambda zero: abs(cdr_sweep.wrap_step(run["settled"] - zero[0])))
        if abs(cdr_sweep.wrap_step(run["settled"] - nearest[0])) > 4:
            stray.append(run)
        settled.setdefault(round(nearest[0], 1), []).append(round(run["start"]))
    print(f"starts at 0 ppm by the zero where their capture settled, steps from the main zero: {settled}")
    check(not stray, f"{len(stray)} starts without a settled capture or settled away from every stable zero")


RESET_FIELDS = sorted(cdr_fd.FD_RESET) + sorted(cdr_fd.GAIN_RESET) + ["capture_timeout"]


@pytest.mark.parametrize("field", [pytest.param(f, marks=simrun.known_failure(KNOWN_RESETS[f])) if f in KNOWN_RESETS
                                   else f for f in RESET_FIELDS])
def test_fd_reset_values(field):
    expected = dict(cdr_fd.FD_RESET, **cdr_fd.GAIN_RESET, capture_timeout=cdr_fd.CAPTURE_TIMEOUT)[field]
    value = regs.RegisterFile().cfg()[field]
    print(f"{field}: reset {value}, analysis {expected}")
    check(value == expected, f"{field} resets to {value}, the analysis sets {expected}")
