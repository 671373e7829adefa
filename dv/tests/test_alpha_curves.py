"""Alpha figure and search on the floating-point and adaptive receivers

Set JW_ALPHA_FULL=1 for the curves over two million symbols per point on the 2/64 grid.
"""

import os
import sys
from dataclasses import replace
from functools import lru_cache
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import alpha_curves, floatrx  # noqa: E402
from model.channel import TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, ChannelConfig  # noqa: E402

FULL = os.environ.get("JW_ALPHA_FULL") == "1"
SYMBOLS = alpha_curves.SYMBOLS if FULL else 200_000
GRID = alpha_curves.ALPHA_GRID if FULL else 4
BER_RATIO = alpha_curves.BER_RATIO
HOLD_LIMIT = 16_000


@lru_cache(maxsize=None)
def profile_setup(profile, build):
    cfg = alpha_curves.profile_config(profile)
    phase = alpha_curves.detector_phase(cfg)
    snr = alpha_curves.error_rate_snr(cfg, build == "mlse", phase)
    return phase, snr


@lru_cache(maxsize=None)
def curve(profile, build):
    phase, snr = profile_setup(profile, build)
    cfg = replace(alpha_curves.profile_config(profile, snr), seed=alpha_curves.PROFILES[profile]["seed"] + 4)
    points = [alpha_curves.curve_point(cfg, alpha, phase, SYMBOLS)
              for alpha in range(0, alpha_curves.ALPHA_MAX + 1, GRID)]
    result = alpha_curves.Curve(profile, build, phase, snr, points)
    print(alpha_curves.table(result), flush=True)
    return result


def nearest(result, alpha):
    return min(result.points, key=lambda point: abs(point.alpha - alpha))


def test_block_detectors_match():
    """The block-parallel slicer and Viterbi decide exactly as the serial ones."""
    cfg = ChannelConfig(n_lanes=144, seed=3, shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE,
                        snr_db=17.0)
    samples, symbols, _ = floatrx.ideal_samples(cfg, 60_000)
    for alpha in (0.0, 28 / 64, 44 / 64):
        y = floatrx.regressor(samples) @ floatrx.design_taps(cfg, alpha, count=60_000)
        serial = floatrx.viterbi(y, alpha)
        errors = int(np.count_nonzero(serial != symbols))
        print(f"alpha {alpha * 64:.0f}/64: {errors} Viterbi symbol errors in {len(y)}", flush=True)
        assert errors > 20, "too few errors to compare the detectors"
        assert np.array_equal(floatrx.slicer_blocks(y, alpha), floatrx.slicer(y, alpha))
        assert np.array_equal(floatrx.viterbi_blocks(y, alpha, block=2048), serial)


@pytest.mark.parametrize("build", alpha_curves.BUILDS)
@pytest.mark.parametrize("profile", list(alpha_curves.PROFILES))
def test_figure_zero_near_best(profile, build):
    """The alpha where the lag figure changes sign gives a float BER within 1.5 times the best of the curve."""
    result = curve(profile, build)
    chosen = result.figure_zero()
    best = result.best_ber()
    print(f"{profile} {build}: figure changes sign at {chosen.alpha}/64, BER {chosen.ber(build):.3e}, best "
          f"{best:.3e} at {result.argmin_ber().alpha}/64", flush=True)
    assert best > 0
    assert chosen.ber(build) <= BER_RATIO * best


def search_run(profile, build, lock_word=None, seed=0, **changes):
    phase, snr = profile_setup(profile, build)
    settings = replace(alpha_curves.recommended_settings(build), **changes)
    cfg = replace(alpha_curves.profile_config(profile, snr), seed=alpha_curves.PROFILES[profile]["seed"] + 300 + seed)
    receiver = alpha_curves.AdaptiveReceiver(cfg, phase, settings, lock_word, HOLD_LIMIT)
    values = []
    while receiver.word_index < HOLD_LIMIT and receiver.search.state != alpha_curves.HELD:
        receiver.step()
        values.append(receiver.bank_alpha)
    print(f"{profile} {build}: lock at word {receiver.lock_at}, path {[h[1] for h in receiver.search.history]}, "
          f"state {receiver.search.state} at word {receiver.word_index}", flush=True)
    return receiver, values


@pytest.mark.parametrize("build", alpha_curves.BUILDS)
def test_search_holds_near_best(build):
    """From capture on the testbench profile the search holds an alpha whose float BER is within 1.5 times the best."""
    receiver, values = search_run("testbench", build)
    assert receiver.lock_at is not None, "no lock"
    assert receiver.search.state == alpha_curves.HELD, f"no hold within {HOLD_LIMIT} words"
    assert max(values) <= alpha_curves.ALPHA_MAX
    result = curve("testbench", build)
    held = nearest(result, receiver.search.centre)
    print(f"held {receiver.search.centre}/64, float BER {held.ber(build):.3e} at {held.alpha}/64, best "
          f"{result.best_ber():.3e}", flush=True)
    assert held.ber(build) <= BER_RATIO * result.best_ber()


def test_search_early_lock():
    """A search started at the earliest lock, with the eye still converging, does not run away."""
    earliest = alpha_curves.LOCK_WINDOWS * alpha_curves.LOCK_WINDOW_WORDS
    receiver, values = search_run("long_reach", "dfe", lock_word=earliest)
    assert receiver.search.state == alpha_curves.HELD, f"no hold within {HOLD_LIMIT} words"
    assert max(values) <= alpha_curves.ALPHA_MAX
    result = curve("long_reach", "dfe")
    held = nearest(result, receiver.search.centre)
    print(f"held {receiver.search.centre}/64, float BER {held.ber('dfe'):.3e}, best {result.best_ber():.3e}",
          flush=True)
    assert held.ber("dfe") <= BER_RATIO * result.best_ber()


def test_search_stops_at_alpha_max():
    """With alpha_max below the sign change, alpha climbs to alpha_max, never past it, and holds there."""
    top = 16
    receiver, values = search_run("testbench", "mlse", alpha_max=top)
    assert receiver.search.state == alpha_curves.HELD
    assert max(values) == top
    assert receiver.search.centre == top
