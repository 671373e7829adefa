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


def hold_run(cdr_enable, cycles=3000):
    """Run the model with every loop adapting and a CDR that never reports capture; returns the model."""
    channel = Channel(ChannelConfig(n_lanes=16, shape=SHAPE, amplitude=5.5, snr_db=26.0))
    model = TopModel(n_lanes=16, mlse_en=False)

    # no lock window ever counts, so the CDR never reports capture
    writes = {20: (r.CDR_GAIN, 11 << 8, 0xF), 22: (r.LOCK_MIN_WORDS, 0xFFFF, 0xF),
              24: (r.CDR_CTRL, int(cdr_enable), 0xF), 30: (r.ADAPT_CTRL, 7 | (10 << 8) | (2 << 12), 0xF)}
    outputs = {"pi_code": 0}
    for cycle in range(cycles):
        reset = 0 if cycle < 4 else 1
        outputs = model.step(reset, reset, int(cycle >= 12), channel.word(outputs["pi_code"], 32), writes.get(cycle))
    return model


def test_loops_hold_before_capture():
    """While the CDR is enabled and not captured, the levels, alpha and the taps hold; with it off they adapt."""
    held = hold_run(True)
    bank = held.thr_active
    accumulators = [a >> 18 for a in held.level_adapt.acc_level] + [held.level_adapt.acc_alpha >> 18]
    print(f"CDR enabled, no capture: levels {bank.level}, alpha {bank.alpha}, accumulators {accumulators}, "
          f"{held.level_adapt.issued} level updates, {held.ffe_adapt.sent} tap updates")
    assert not held.cdr.captured
    assert held.level_adapt.issued == 0 and bank.level == (-48, -16, 16, 48) and bank.alpha == 0
    assert accumulators == [-48, -16, 16, 48, 0], "an accumulator moved during the hold"
    assert held.ffe_adapt.sent == 0 and held.taps.tolist() == [128 if k == 4 else 0 for k in range(24)]

    # the same start with the CDR off adapts, so the hold is what kept the loops still
    free = hold_run(False)
    print(f"CDR off: levels {free.thr_active.level}, {free.level_adapt.issued} level updates, "
          f"{free.ffe_adapt.sent} tap updates")
    assert free.level_adapt.issued > 0 and free.ffe_adapt.sent > 0


# --- rules of the adaptation loops

def ffe_sums_through_model(n, x_words, e, sat_lane, sat_prev, first=0, stride=0):
    """Run one S10 word through FfeAdapt and return its sign sums T[k]."""
    from model import adapt
    from model.top import Word
    values = r.RegisterFile().values.copy()
    values[r.ADAPT_LANES] = first | (stride << 8)
    pipe = [Word(n) for _ in range(adapt.LAST_STAGE + 2)]

    # x_words[0] is the word after the S10 word, x_words[1] the S10 word, then older words
    for age, x in enumerate(x_words):
        pipe[adapt.COUNT_CYCLE - 2 + age].x = np.asarray(x, dtype=np.int64)
    word = pipe[adapt.COUNT_CYCLE - 1]
    word.e = np.asarray(e, dtype=np.int64)
    word.sat_lane = np.asarray(sat_lane, dtype=bool)
    pipe[adapt.COUNT_CYCLE].sat_lane = np.zeros(n, dtype=bool)
    pipe[adapt.COUNT_CYCLE].sat_lane[-1] = bool(sat_prev)
    unit = adapt.FfeAdapt(n)
    taps = [0] * 24
    unit.cycle(pipe, values, 0, 1, taps)
    pipe.insert(0, Word(n))
    pipe.pop()
    unit.cycle(pipe, values, 0, 1, taps)
    return unit.records[id(word)]["sums"]


def test_ffe_sums_leave_out_the_neighbour_of_a_marked_lane():
    """A lane whose previous lane is marked adds no sign product, across the word edge too (F5)."""
    n = 16
    rng = np.random.default_rng(5)
    x_words = [rng.integers(-60, 61, n) for _ in range(4)]
    e = rng.integers(-9, 10, n)
    sat_lane = np.zeros(n, dtype=bool)
    sat_lane[[3, 9]] = True
    for sat_prev in (False, True):
        sums = ffe_sums_through_model(n, x_words, e, sat_lane, sat_prev)

        # independent sums: the stream runs from the oldest word to the next one
        stream = np.concatenate(x_words[::-1])
        start = 2 * n
        expected = np.zeros(24, dtype=np.int64)
        for i in range(n):
            before = sat_prev if i == 0 else sat_lane[i - 1]
            if sat_lane[i] or before:
                continue
            for k in range(24):
                expected[k] += int(np.sign(e[i])) * int(np.sign(stream[start + i + 4 - k]))
        print(f"sat[-1] {int(sat_prev)}: model T[0:6] {sums[:6].tolist()}, independent {expected[:6].tolist()}")
        assert sums.tolist() == expected.tolist()


def test_level_sums_neighbour_rule_and_zero_votes():
    """Level and alpha sums leave out a lane after a marked lane, and a zero error takes the vote (F5)."""
    from model import level
    n = 16
    d = np.array([0, 1, 2, 3] * 4)
    e = np.array([1, -2, 0, 3, 0, 4, -1, 0, 2, 2, -3, 1, 0, -1, 1, 5])
    sat_lane = np.zeros(n, dtype=bool)
    sat_lane[5] = True
    mask = np.ones(n, dtype=bool)
    votes = (1, -1, 1, -1, 1)
    sums, alpha_sum = level.word_sums(d, e, 3, mask, sat_lane, True, votes)

    # independent sums: lanes 0, 5 and 6 are left out
    expected = np.zeros(4, dtype=np.int64)
    expected_alpha = 0
    for i in range(n):
        before_sat = True if i == 0 else sat_lane[i - 1]
        if sat_lane[i] or before_sat:
            continue
        previous = 3 if i == 0 else d[i - 1]
        if e[i] == 0:
            expected[d[i]] += votes[d[i]]
            expected_alpha += votes[4]
        else:
            expected[d[i]] += int(np.sign(e[i]))
            expected_alpha += int(np.sign(e[i])) * (1 if previous >= 2 else -1)
    print(f"level sums {sums.tolist()} against {expected.tolist()}, alpha {alpha_sum} against {expected_alpha}")
    assert sums.tolist() == expected.tolist() and alpha_sum == expected_alpha


def test_lane_sets_follow_one_rule():
    """ADAPT_LANES and LEVEL_LANES decode the same first lane and stride, a stride of 0 acting as 1."""
    from model import adapt, level
    values = r.RegisterFile().values.copy()
    for first, stride in ((0, 0), (1, 3), (2, 5), (0, 1), (7, 200), (20, 1)):
        values[r.ADAPT_LANES] = first | (stride << 8)
        values[r.LEVEL_LANES] = first | (stride << 8)
        acfg, lcfg = adapt.adapt_cfg(values), level.level_cfg(values)
        assert (lcfg["first"], lcfg["stride"]) == (acfg["first"], acfg["stride"]) == (first, stride)
        lanes = adapt.lane_set(16, first, stride)
        expected = [i >= first and (i - first) % max(stride, 1) == 0 for i in range(16)]
        assert lanes.tolist() == expected
    assert r.RegisterFile().values[r.LEVEL_LANES] == 0


def c5_run(ctrl, level_ctrl=None, cycles=1500):
    """Fixed phase, designed taps except c[5] = 0, and the given ADAPT_CTRL; returns the tap trace of c[5]."""
    cfg = ChannelConfig(n_lanes=16, shape=SHAPE, amplitude=5.5, snr_db=26.0, seed=7)
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=40000))
    taps[5] = 0
    writes = {20 + k: (r.TAP_SHADOW + 4 * k, int(taps[k]) & 0x1FF, 0xF) for k in range(24)}
    writes[45] = (r.ADAPT_ANCHOR, int(taps[4]) & 0x1FF, 0xF)
    writes[46] = (r.SWAP, 1, 0xF)
    if level_ctrl is not None:
        writes[60] = (r.LEVEL_CTRL, level_ctrl, 0xF)
    writes[70] = (r.ADAPT_CTRL, ctrl, 0xF)
    channel = Channel(cfg)
    model = TopModel(n_lanes=16, mlse_en=False)
    outputs = {"pi_code": 0}
    trace = []
    for cycle in range(cycles):
        reset = 0 if cycle < 4 else 1
        outputs = model.step(reset, reset, int(cycle >= 12), channel.word(outputs["pi_code"], 32), writes.get(cycle))
        trace.append(int(model.taps[5]))
    return trace, int(taps[4])


def test_c5_adapts_unless_alpha_adapts():
    """With the reset ADAPT_FREEZE, c[5] adapts with the taps alone and holds while alpha adapts (G9)."""
    taps_only, _ = c5_run(1 | (6 << 8))
    with_alpha, _ = c5_run(1 | 4 | (6 << 8))
    frozen = r.RegisterFile().values[r.LEVEL_CTRL] | (1 << 17)
    alpha_frozen, _ = c5_run(1 | 4 | (6 << 8), level_ctrl=frozen)
    print(f"c[5] after 1,500 cycles: taps alone {taps_only[-1]}, with alpha {with_alpha[-1]} "
          f"(range {min(with_alpha)}..{max(with_alpha)}), with alpha frozen {alpha_frozen[-1]}")
    assert r.RegisterFile().values[r.ADAPT_FREEZE] == 0
    assert taps_only[-1] <= -8, "c[5] did not cancel the first postcursor with the taps alone"
    assert set(with_alpha) == {0}, "c[5] moved while alpha adapted"
    assert alpha_frozen[-1] <= -8, "c[5] did not adapt with alpha frozen"


def test_c3_adapts_with_the_cdr_closed():
    """With the CDR enabled and captured, c[3] adapts like every tap except the anchored c[4]."""
    cfg = ChannelConfig(n_lanes=16, shape=SHAPE, amplitude=5.5, snr_db=26.0, seed=8)
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=40000))
    designed = int(taps[3])
    taps[3] = 0

    # hold the phase still with the loop closed: no integral term and a proportional term near 0
    writes = {20 + k: (r.TAP_SHADOW + 4 * k, int(taps[k]) & 0x1FF, 0xF) for k in range(24)}
    writes[45] = (r.ADAPT_ANCHOR, int(taps[4]) & 0x1FF, 0xF)
    writes[46] = (r.SWAP, 1, 0xF)
    writes[60] = (r.CDR_GAIN, 20 | (31 << 8), 0xF)
    writes[62] = (r.LOCK_CTRL, 3 | (2 << 8) | (4 << 16), 0xF)
    writes[64] = (r.LOCK_MIN_WORDS, 1, 0xF)
    writes[65] = (r.CDR_TR_MIN, 4, 0xF)
    writes[66] = (r.CDR_CTRL, 1, 0xF)
    writes[70] = (r.ADAPT_CTRL, 1 | (6 << 8), 0xF)
    channel = Channel(cfg)
    model = TopModel(n_lanes=16, mlse_en=False)
    outputs = {"pi_code": 0}
    trace = []
    captured = None
    for cycle in range(1500):
        reset = 0 if cycle < 4 else 1
        outputs = model.step(reset, reset, int(cycle >= 12), channel.word(outputs["pi_code"], 32), writes.get(cycle))
        if captured is None and model.cdr.captured:
            captured = cycle
        trace.append(int(model.taps[3]))
    print(f"captured in cycle {captured}; c[3] {trace[-1]} after 1,500 cycles (designed {designed}), "
          f"c[4] {int(model.taps[4])}, {model.ffe_adapt.sent} tap updates")
    assert captured is not None and model.read_reg(r.CDR_CTRL) & 1
    assert designed <= -8 and trace[-1] <= designed // 2, "c[3] did not adapt toward the first precursor"
    assert int(model.taps[4]) == int(taps[4])


def steady_tables(n, mlse, cycles=8000, settle=3000):
    """Designed taps for alpha 20/64 at a fixed phase, levels and alpha adapting with the reset LEVEL_CTRL.

    Returns the active levels and alpha of every cycle from settle on and the updates issued there.
    """
    cfg = ChannelConfig(n_lanes=n, shape=SHAPE, amplitude=5.5, snr_db=23.0, seed=3)
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, alpha=20 / 64, count=40000))

    # the tap swap waits for the release load, which is in flight for OUT_LAT cycles
    writes = {80 + k: (r.TAP_SHADOW + 4 * k, int(taps[k]) & 0x1FF, 0xF) for k in range(24)}
    writes[105] = (r.SWAP, 1, 0xF)
    writes[110] = (r.ADAPT_CTRL, 0b110 | (10 << 8) | (2 << 12), 0xF)
    channel = Channel(cfg)
    model = TopModel(n_lanes=n, mlse_en=mlse)
    outputs = {"pi_code": 0}
    levels, alphas = [], []
    for cycle in range(cycles):
        reset = 0 if cycle < 4 else 1
        outputs = model.step(reset, reset, int(cycle >= 12), channel.word(outputs["pi_code"], 32), writes.get(cycle))
        if cycle == settle:
            start_count = model.counters[r.LEVEL_UPD_CNT]
        if cycle >= settle:
            levels.append(model.thr_active.level)
            alphas.append(model.thr_active.alpha)
    return np.array(levels), np.array(alphas), model.counters[r.LEVEL_UPD_CNT] - start_count


@pytest.mark.parametrize("mlse", [0, 1])
def test_steady_eye_issues_no_update(mlse):
    """At 144 lanes a steady eye leaves the tables still: no update from cycle 3,000 to 8,000 (G8)."""
    levels, alphas, updates = steady_tables(144, mlse)
    ranges = [(int(levels[:, a].min()), int(levels[:, a].max())) for a in range(4)]
    print(f"144 lanes, MLSE_EN {mlse}: {updates} table updates in cycles 3,000 to 8,000; level ranges {ranges}, "
          f"alpha {alphas.min()}..{alphas.max()}")
    assert updates == 0, f"{updates} table updates on a steady eye"


# --- alpha search rules

COMPARE_CYCLES = 3


def search_settings(**fields):
    cfg = {"enable": True, "lag_bias": 0, "reversals": 4, "start_words": 4, "block_words": 5, "settle_words": 3,
           "alpha_enable": True, "alpha_freeze": False, "alpha_max": 48}
    cfg.update(fields)
    return cfg


def drive_search(search, cfg, figure, cycles, lock=True, tb_alpha=None, tap_mark=False):
    """Feed the search one considered word per cycle, decided with the value it presents; returns the values.

    figure(v) gives C_w and S_w of one word decided with alpha v, and tb_alpha overrides that alpha.
    """
    presented = []
    for _ in range(cycles):
        value = search.value(cfg)
        alpha = value if tb_alpha is None else tb_alpha
        presented.append(value)
        search.cycle(cfg, lock, False, alpha, (True, *figure(alpha), alpha, tap_mark))
    return presented


def block_cycles(cfg):
    return cfg["settle_words"] + max(cfg["block_words"], 1) + COMPARE_CYCLES


def start_search(cfg, centre):
    from model import level
    search = level.AlphaSearch()
    search.cycle(cfg, True, False, centre, None)
    assert search.state == level.SEARCH_RUN and search.centre == min(centre, cfg["alpha_max"])
    return search


def test_search_start_settle_and_step():
    """Start words and settling words add nothing; a positive lag-1 sum steps down, a negative one up."""
    cfg = search_settings()
    search = start_search(cfg, 20)

    # a word outside the measured part would outweigh every measured word
    def figure(value):
        measured = search.start_count >= cfg["start_words"] and search.count >= cfg["settle_words"]
        return (10, 100) if measured else (-10 ** 6, 10 ** 6)

    drive_search(search, cfg, figure, cfg["start_words"] + cfg["settle_words"] + cfg["block_words"])
    assert search.compare_inputs == (5 * 10, 5 * 100) and search.centre == 20

    # the compare takes three cycles, and words in them do not count
    during = drive_search(search, cfg, lambda value: (-10 ** 6, 10 ** 6), COMPARE_CYCLES)
    print(f"during the compare {during}, centre {search.centre}, step pulse {search.step}, "
          f"blocks {search.blocks}")
    assert during == [20] * COMPARE_CYCLES and search.centre == 19 and search.step == -1
    assert search.blocks == 1 and search.reversals == 0 and search.count == 0 and search.sums == [0, 0]

    # the next block has no start count and steps up on a negative sum
    drive_search(search, cfg, lambda value: (-3, 50), block_cycles(cfg))
    assert search.centre == 20 and search.reversals == 1 and search.blocks == 2
    drive_search(search, cfg, lambda value: (0, 50), block_cycles(cfg))
    assert search.centre == 20 and search.reversals == 1 and search.blocks == 3, "a zero figure stepped"


def test_search_lag_bias():
    """The bias adds lag_bias / 64 of the power to the lag-1 sum before its sign is taken."""
    outcomes = {}
    for bias in (0, 6):
        cfg = search_settings(lag_bias=bias)
        search = start_search(cfg, 20)

        # rho1 = -5/600 lies between 0 and -6/64
        drive_search(search, cfg, lambda value: (-5, 600), cfg["start_words"] + block_cycles(cfg))
        outcomes[bias] = search.centre
    print(f"centre after one block: bias 0 {outcomes[0]}, bias 6 {outcomes[6]}; g = {64 * -25} and "
          f"{64 * -25 + 6 * 3000}")
    assert outcomes == {0: 21, 6: 19}


def test_search_reversals_and_hold():
    """The centre walks to the crossing of the figure, reverses there and holds after the programmed count."""
    from model import level
    cfg = search_settings(reversals=3, start_words=0)
    search = start_search(cfg, 10)
    centres = []

    # the lag-1 sum crosses zero between 16 and 17
    while search.state == level.SEARCH_RUN and len(centres) < 40:
        drive_search(search, cfg, lambda value: (2 * value - 33, 100), block_cycles(cfg))
        centres.append(search.centre)
    held_value = search.value(cfg)
    print(f"centres {centres}, state {search.state}, reversals {search.reversals}, blocks {search.blocks}")
    assert centres == [11, 12, 13, 14, 15, 16, 17, 16, 17, 16]
    assert search.state == level.SEARCH_HELD and search.reversals == 3 and held_value == 16
    status = search.status()
    assert status & 0x3F == 16 and (status >> 8) & 3 == 2 and (status >> 12) & 0xF == 3 and status >> 16 == 10

    # nothing changes once held: figures, loss of lock, the freeze and tap marks
    assert set(drive_search(search, cfg, lambda value: (-10 ** 6, 1), 4 * block_cycles(cfg))) == {16}
    drive_search(search, dict(cfg, alpha_freeze=True), lambda value: (10 ** 6, 1), 3, lock=False, tap_mark=True)
    assert search.state == level.SEARCH_HELD and search.status() == status


def test_search_stops_at_the_bounds():
    """A figure that keeps pushing carries the centre to alpha_max or 0 and holds it there."""
    from model import level
    cfg = search_settings(alpha_max=24, reversals=2, start_words=0)
    search = start_search(cfg, 21)
    presented = drive_search(search, cfg, lambda value: (-7, 100), 20 * block_cycles(cfg))
    print(f"upward: largest value {max(presented)}, centre {search.centre}, state {search.state}, "
          f"reversals {search.reversals}, blocks {search.blocks}")
    assert max(presented) == 24 and search.centre == 24
    assert search.state == level.SEARCH_HELD and search.reversals == 2 and search.blocks == 5

    search = start_search(cfg, 1)
    drive_search(search, cfg, lambda value: (7, 100), 20 * block_cycles(cfg))
    assert search.centre == 0 and search.state == level.SEARCH_HELD and search.blocks == 3

    # a centre above a lowered alpha_max presents alpha_max, and a step up from there is blocked
    search = start_search(cfg, 20)
    lowered = dict(cfg, alpha_max=12)
    assert search.value(lowered) == 12
    drive_search(search, lowered, lambda value: (-7, 100), block_cycles(cfg), tb_alpha=12)
    assert search.centre == 20 and search.reversals == 1 and search.step == 0


def test_search_freeze_lock_marks_and_restart():
    """Freeze and a lock drop restart the block, a tap mark also the start count, a restart returns to PRE."""
    from model import level
    cfg = search_settings()
    search = start_search(cfg, 30)
    drive_search(search, cfg, lambda value: (-1, 9), cfg["start_words"] + 4)
    assert search.start_count == cfg["start_words"] and search.count == 4

    # freeze and a lock drop keep the start count and restart the block
    drive_search(search, dict(cfg, alpha_freeze=True), lambda value: (-1, 9), 3)
    assert search.count == 0 and search.sums == [0, 0] and search.start_count == cfg["start_words"]
    drive_search(search, cfg, lambda value: (-1, 9), 4)
    drive_search(search, cfg, lambda value: (-1, 9), 1, lock=False)
    assert search.count == 0 and search.centre == 30

    # words decided with another alpha do not count
    drive_search(search, cfg, lambda value: (-1, 9), 3, tb_alpha=31)
    assert search.count == 0

    # a tap mark restarts the start count; the marked word itself does not count
    drive_search(search, cfg, lambda value: (-1, 9), 2)
    drive_search(search, cfg, lambda value: (-1, 9), 1, tap_mark=True)
    assert search.start_count == 0 and search.count == 0
    drive_search(search, cfg, lambda value: (-1, 9), cfg["start_words"] + cfg["settle_words"] + cfg["block_words"])
    assert search.compare_stage == 1

    # a tap mark keeps a compare in flight, a lock drop drops it
    drive_search(search, cfg, lambda value: (-1, 9), 1, tap_mark=True)
    assert search.compare_stage == 2
    drive_search(search, cfg, lambda value: (-1, 9), 1, lock=False)
    assert search.compare_stage == 0 and search.blocks == 0 and search.centre == 30

    # a restart returns to PRE and keeps the centre, and the next locked cycle loads it from TB
    search.cycle(cfg, True, True, 30, None)
    assert search.state == level.SEARCH_PRE and search.value(cfg) is None and search.centre == 30
    assert search.start_count == 0 and search.reversals == 0 and search.direction == 0
    search.cycle(cfg, False, False, 12, None)
    assert search.state == level.SEARCH_PRE
    search.cycle(dict(cfg, alpha_freeze=True), True, False, 12, None)
    assert search.state == level.SEARCH_PRE
    search.cycle(cfg, True, False, 12, None)
    assert search.state == level.SEARCH_RUN and search.centre == 12
    for field in ("enable", "alpha_enable"):
        search.cycle(dict(cfg, **{field: False}), True, False, 12, None)
        assert search.state == level.SEARCH_PRE
        search.cycle(cfg, True, False, 12, None)
        assert search.state == level.SEARCH_RUN


def test_search_figure_terms():
    """The lag-1 and power terms leave out a lane when it or one of the two lanes before it is marked."""
    from model import level
    rng = np.random.default_rng(11)
    n = 16
    for _ in range(20):
        e = rng.integers(-128, 128, n)
        mask = rng.random(n) < 0.8
        sat_lane = rng.random(n) < 0.15
        e_prev = int(rng.integers(-128, 128))
        sat_prev = (bool(rng.random() < 0.3), bool(rng.random() < 0.3))
        lag, power = level.figure_terms(e, mask, sat_lane, e_prev, sat_prev)

        # independent sums, lane -1 and -2 from the previous word
        errors = [e_prev] + list(e)
        marks = [sat_prev[1], sat_prev[0]] + list(sat_lane)
        expected_lag = expected_power = 0
        for i in range(n):
            if mask[i] and not (marks[i + 2] or marks[i + 1] or marks[i]):
                expected_lag += int(e[i]) * int(errors[i])
                expected_power += int(e[i]) ** 2
        assert (lag, power) == (expected_lag, expected_power)


def test_c5_follows_the_search_step():
    """A step pulse of the search moves c[5] by the anchor over 64 per step, unless c[5] is frozen."""
    from model import adapt
    from model.top import Word
    n = 16
    values = r.RegisterFile().values.copy()
    values[r.ADAPT_ANCHOR] = 100
    results = {}
    for freeze in (0, 1 << 5):
        values[r.ADAPT_FREEZE] = freeze
        unit = adapt.FfeAdapt(n)
        pipe = [Word(n) for _ in range(adapt.LAST_STAGE + 2)]
        before = unit.acc[5]
        unit.cycle(pipe, values, 0, 1, [0] * 24, False, 1)
        unit.cycle(pipe, values, 0, 1, [0] * 24, False, -1)
        unit.cycle(pipe, values, 0, 1, [0] * 24, False, -1)
        results[freeze] = (unit.acc[5] - before) / 2 ** 16
    print(f"c[5] moved by {results[0]} with c[5] free and {results[1 << 5]} frozen, anchor 100")
    assert results == {0: -100 / 64, 1 << 5: 0}
