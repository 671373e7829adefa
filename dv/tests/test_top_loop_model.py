"""Checks of the channel and the linearized loop against the integer loop"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import cdr_linear, floatrx  # noqa: E402
from model.channel import Channel, ChannelConfig, PulseShape  # noqa: E402

SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)
LOOP = dict(kp_shift=0, ki_shift=6, lock_e_thr=12, lock_e_max=2048, lock_window=7, lock_count=3)


def test_channel_unwraps_code_steps():
    channel = Channel(ChannelConfig(n_lanes=16, shape=SHAPE, amplitude=5.5, code_delay=2))
    for code in (120, 126, 3, 9, 3, 125):
        channel.word(code)
    print("unwrapped phases", channel.sample_phase)
    assert channel.sample_phase == [120, 120, 120, 126, 131, 137]


def test_linear_loop_matches_integer_loop():
    cfg = ChannelConfig(shape=SHAPE, amplitude=5.5, snr_db=23.0)
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=100000))
    kd = cdr_linear.detector_gain(cfg, taps, words=150)
    loop = cdr_linear.LinearLoop(kd, LOOP["kp_shift"], LOOP["ki_shift"])
    print(f"detector gain {kd:.0f}, crossover {loop.margins()[0] / 1e6:.2f} MHz")
    assert loop.stable()
    for freq in (1.0e6, 4.0e6):
        run = ChannelConfig(shape=SHAPE, amplitude=5.5, snr_db=23.0, seed=4, phase0_ui=0.4, sj_amp_ui=0.04,
                            sj_freq_hz=freq)
        codes, _, _, _, _ = cdr_linear.acquire(run, taps, cycles=6000, filter_args=LOOP)
        steps = ((np.diff(codes) + 64) % 128) - 64
        phase = np.concatenate([[codes[0]], codes[0] + np.cumsum(steps)])[2500:]
        measured = 20 * np.log10(abs(cdr_linear.fit_tone(phase, freq)) / (0.04 * 128))
        predicted = float(loop.transfer_db(freq))
        print(f"{freq / 1e6:.1f} MHz: integer loop {measured:.2f} dB, linear loop {predicted:.2f} dB")
        assert abs(measured - predicted) < 0.5
