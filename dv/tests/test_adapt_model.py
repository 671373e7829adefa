"""Checks of the adaptation models, the channel profiles and the slip-aware error count"""

import logging
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from model import floatrx, regs as r  # noqa: E402
from model.channel import (LONG_REACH_AMPLITUDE, LONG_REACH_SHAPE, OPTICAL_LEVELS, UNIFORM_LEVELS,  # noqa: E402
                           Channel, ChannelConfig, PulseShape)
from model.top import TopModel  # noqa: E402
from rxenv import OUT_LAT, RxEnv  # noqa: E402

SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)


def pack_bits(bits):
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes(), "little")


def test_slip_counted():
    n = 16
    channel = Channel(ChannelConfig(n_lanes=n, shape=SHAPE, amplitude=5.5))
    env = RxEnv(SimpleNamespace(_log=logging.getLogger("slip")), n, 0, channel=channel, model=False)
    latency = OUT_LAT[False]

    # received words lose one symbol from word 300 on
    for word in range(600):
        env.word_times.append(word * n + 0.03)
        start = word * n + (1 if word >= 300 else 0)
        env.out_words.append((word + latency, pack_bits(channel.tx_bits(start, n))))
    counted = env.aligned_errors(latency, 600 + latency)
    searched, bits = env.bit_errors(latency, 600 + latency)
    print(f"fixed alignment: {counted['errors']} errors in {counted['bits']} bits, {counted['slips']} slips; "
          f"per-word lag search: {searched} errors")
    assert counted["slips"] == 1 and counted["slip_cycles"] == [300 + latency]
    assert counted["errors"] > 300 * n // 2
    assert searched == 0

    # a clean record gives no error and no slip
    env.out_words = [(c, data) for c, data in env.out_words if c < 300 + latency]
    clean = env.aligned_errors(latency)
    assert clean["errors"] == 0 and clean["slips"] == 0


def test_long_reach_profile():
    cfg = ChannelConfig(shape=LONG_REACH_SHAPE, amplitude=LONG_REACH_AMPLITUDE, snr_db=23.0)
    alpha = floatrx.mmse_alpha(cfg)
    snr = floatrx.snr_for_ber(cfg, alpha=alpha / 64, mlse=True, symbols=150_000, low=18.0, high=32.0, steps=5)
    at_snr = ChannelConfig(shape=LONG_REACH_SHAPE, amplitude=LONG_REACH_AMPLITUDE, snr_db=snr, seed=9)
    viterbi = floatrx.run(at_snr, 300_000, alpha / 64, True)
    dfe = floatrx.run(at_snr, 300_000, alpha / 64, False)
    slicer = floatrx.run(at_snr, 300_000, 0.0, False)
    samples, _, _ = floatrx.ideal_samples(at_snr, 100_000)
    clipped = float(np.mean(np.abs(samples) >= 31.5))
    print(f"long reach: MMSE alpha {alpha}/64, Viterbi BER {viterbi.ber:.3g}, DFE {dfe.ber:.3g}, "
          f"slicer {slicer.ber:.3g} at {snr:.2f} dB, ADC full scale on {clipped:.4f} of samples")
    assert alpha >= 0.3 * 64
    assert viterbi.ber < dfe.ber < slicer.ber
    assert clipped < 0.01


def test_optical_levels():
    cfg = ChannelConfig(shape=SHAPE, amplitude=5.5, snr_db=24.0, tx_levels=OPTICAL_LEVELS)
    levels = np.asarray(OPTICAL_LEVELS)
    spacing = np.diff(levels)
    assert abs(spacing[0] / spacing[1] - 0.8) < 1e-9 and abs(spacing[2] / spacing[1] - 0.8) < 1e-9
    # the outer threshold sits at 33.2 y units, not at the uniform 32
    decided = floatrx.slicer(np.array([-34.0, -33.0, 0.5, 33.0, 34.0]), 0.0, OPTICAL_LEVELS)
    assert decided.tolist() == [0, 1, 2, 2, 3]

    matched = floatrx.run(cfg, 200_000)
    uniform = floatrx.run(cfg, 200_000, rx_levels=UNIFORM_LEVELS)
    print(f"optical eye: float BER {matched.ber:.3g} with the transmitted levels, {uniform.ber:.3g} with "
          f"uniform levels")
    assert 0 < matched.ber < 1e-3


def run_model(cycles, ctrl, n=16, mlse=False):
    """Run the top model on the channel at a fixed phase with the given ADAPT_CTRL from cycle 30."""
    channel = Channel(ChannelConfig(n_lanes=n, shape=SHAPE, amplitude=5.5, snr_db=26.0))
    model = TopModel(n_lanes=n, mlse_en=mlse)
    writes = {30: (r.ADAPT_CTRL, ctrl, 0xF), 32: (r.LEVEL_CTRL, 0x30000088, 0xF)}
    trace = []
    outputs = {"pi_code": 0}
    for cycle in range(cycles):
        reset = 0 if cycle < 4 else 1
        before = {"swap": model.read_reg(r.SWAP), "level0": model.read_reg(r.THR_ACTIVE),
                  "count": model.read_reg(r.LEVEL_UPD_CNT)}
        outputs = model.step(reset, reset, int(cycle >= 12), channel.word(outputs["pi_code"], 32), writes.get(cycle))
        word = model.pipe[10]
        power = float(np.mean(word.e.astype(float) ** 2)) if word.y_valid else None
        trace.append(dict(before, power=power))
    return model, trace


# The cold start sits on a closed eye for 9,000 to 10,500 words on this channel before the taps
# and alpha find the open eye, so run well past that on every seed.
CONVERGE_WORDS = 14_000


def test_adaptation_model_converges_and_update_timing():
    model, trace = run_model(CONVERGE_WORDS, 7 | (6 << 8) | (2 << 12))
    powers = [t["power"] for t in trace if t["power"] is not None]
    start = 10 * np.log10(np.mean(powers[200:700]))
    end = 10 * np.log10(np.mean(powers[-1000:]))
    bank = model.thr_active
    print(f"model MSE {start:.2f} dB at the start, {end:.2f} dB after {CONVERGE_WORDS} words; "
          f"taps {model.taps.tolist()}; levels {bank.level}, alpha {bank.alpha}; {model.ffe_adapt.sent} tap updates, "
          f"{model.level_adapt.issued} level updates")
    assert end < start - 6.0
    assert bank.alpha > 0 and model.taps[3] < 0

    # each update: SWAP bit 1 from u + 1 to u + OUT_LAT - 4, THR_ACTIVE changes in u + 4
    out_lat = 12
    issues = [c for c in range(1, len(trace)) if trace[c]["count"] > trace[c - 1]["count"]]
    issues = [c - 1 for c in issues]
    assert len(issues) > 20
    for u in issues[:-1]:
        assert not trace[u]["swap"] & 2
        assert all(trace[c]["swap"] & 2 for c in range(u + 1, u + out_lat - 3)), f"update of cycle {u}"
        assert not trace[u + out_lat - 3]["swap"] & 2
        changes = [c for c in range(u + 1, u + out_lat - 3) if trace[c]["level0"] != trace[c - 1]["level0"]]
        assert changes in ([], [u + 4]), f"THR_ACTIVE changed in cycles {changes} after the update of cycle {u}"


def test_levels_adapt_before_capture():
    """While the CDR is enabled and not captured, the levels adapt and alpha and the taps wait."""
    channel = Channel(ChannelConfig(n_lanes=16, shape=SHAPE, amplitude=5.5, snr_db=26.0))
    model = TopModel(n_lanes=16, mlse_en=False)

    # no lock window ever counts, so the CDR never reports capture
    writes = {20: (r.CDR_GAIN, 11 << 8, 0xF), 22: (r.LOCK_MIN_WORDS, 0xFFFF, 0xF), 24: (r.CDR_CTRL, 1, 0xF),
              30: (r.ADAPT_CTRL, 7 | (10 << 8) | (2 << 12), 0xF)}
    outputs = {"pi_code": 0}
    for cycle in range(3000):
        reset = 0 if cycle < 4 else 1
        outputs = model.step(reset, reset, int(cycle >= 12), channel.word(outputs["pi_code"], 32), writes.get(cycle))
    bank = model.thr_active
    print(f"before capture: levels {bank.level}, alpha {bank.alpha}, {model.level_adapt.issued} level updates, "
          f"{model.ffe_adapt.sent} tap updates, captured {int(model.cdr.captured)}")
    assert not model.cdr.captured
    assert model.level_adapt.issued > 0 and bank.level != (-48, -16, 16, 48)
    assert bank.alpha == 0
    assert model.ffe_adapt.sent == 0 and model.taps.tolist() == [128 if k == 4 else 0 for k in range(24)]
