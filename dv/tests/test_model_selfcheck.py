"""Checks of the reference model against independent formulations."""

import itertools
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import adapt, cdr, dfe, ffe, fixed, mlse, output, regs, tables  # noqa: E402
from model import top  # noqa: E402
from model.top import TopModel  # noqa: E402


def random_bank(rng, manual=False):
    level = np.sort(rng.choice(np.arange(-128, 128), 4, replace=False))
    return tables.ThrBank(level=tuple(int(v) for v in level),
                          toff=tuple(int(v) for v in rng.integers(-20, 21, 3)),
                          alpha=int(rng.integers(0, 64)), tau=int(rng.integers(-128, 128)),
                          manual=int(manual))


def test_package_parameters():
    """The model reads the window and width parameters from the package."""
    text = fixed.PKG_PATH.read_text()
    for name in ("MLSE_WARM", "MLSE_LOOK", "BM_DIFF_W", "PM_W", "MLSE_LAT"):
        assert f"localparam int {name}" in text
    assert fixed.MLSE_LAT == fixed.MLSE_WARM + fixed.MLSE_WIN + fixed.MLSE_LOOK + 3
    assert fixed.OUT_LAT_MLSE == fixed.STAGE_DFE + fixed.MLSE_LAT + 2
    assert fixed.STAGE_PI == top.CDR_PI_STAGE == fixed.STAGE_DFE + 6


def test_tables_against_floor_division():
    rng = np.random.default_rng(1)
    for trial in range(500):
        bank = random_bank(rng, manual=trial % 5 == 0)
        t = tables.make_tables(bank)
        for a, b in itertools.product(range(4), range(4)):
            a_level = (bank.alpha * bank.level[b] + 32) // 64
            assert t.ref[a][b] == bank.level[a] + a_level
        for j in range(3):
            if bank.manual:
                thr = bank.toff[j]
            else:
                thr = min(max((bank.level[j] + bank.level[j + 1]) // 2 + bank.toff[j], -128), 127)
            for b in range(4):
                assert t.spec_thr[j][b] == thr + (bank.alpha * bank.level[b] + 32) // 64
        for a in range(4):
            assert t.tau_level[a] == min(max((bank.tau * bank.level[a] + 32) // 64, -128), 127)


def test_ffe_against_convolution():
    rng = np.random.default_rng(2)
    for n_lanes in (16, 32, 144):
        x = rng.integers(-64, 64, 5 * n_lanes)
        taps = rng.integers(-256, 256, fixed.N_TAPS)
        full = np.convolve(x, taps)
        # y[n] = sum c[k] x[n+4-k], so y[n] is full[n+4]
        expected = np.clip(np.floor((full[4:4 + len(x)] + 64) / 128), -128, 127)
        y, _ = ffe.ffe_stream(x, taps)
        assert np.array_equal(y, expected)
        words = x.reshape(5, n_lanes)
        for m in (2, 3):
            word_y, _ = ffe.ffe_word([words[m - 2], words[m - 1]], words[m], words[m + 1], taps)
            assert np.array_equal(word_y, expected[m * n_lanes:(m + 1) * n_lanes])


def test_dfe_prefix_equals_serial():
    """Composing the per-lane maps in a prefix gives the serial decisions."""
    rng = np.random.default_rng(3)
    for trial in range(200):
        t = tables.make_tables(random_bank(rng))
        y = rng.integers(-128, 128, 32)
        carry = int(rng.integers(0, 4))
        d, e, _, last = dfe.dfe_word(y, t, carry)
        maps = dfe.dfe_maps(y, t.spec_thr)
        prefix = np.arange(4)
        for lane in range(32):
            prefix = maps[lane][prefix]
            assert prefix[carry] == d[lane]
        assert last == d[-1]
        previous = np.concatenate([[carry], d[:-1]])
        assert np.array_equal(e, np.clip(y - t.ref[d, previous], -128, 127))


def test_dfe_is_nearest_level_slicer():
    """With midpoint thresholds the DFE slices y - alpha*L[b] to the nearest level."""
    rng = np.random.default_rng(4)
    bank = tables.ThrBank(alpha=40)
    t = tables.make_tables(bank)
    y = rng.integers(-128, 128, 400)
    d, _, _, _ = dfe.dfe_word(y, t, 0)
    previous = 0
    a_level = tables.alpha_level(bank.alpha, bank.level)
    for n, value in enumerate(y):
        distance = np.abs(value - a_level[previous] - np.array(bank.level))
        # ties go to the lower level
        assert d[n] == int(np.argmin(distance))
        previous = d[n]


def test_viterbi_against_exhaustive_search():
    """The serial Viterbi finds the sequence of least total metric over all 4^L sequences."""
    rng = np.random.default_rng(5)
    length = 6
    sequences = np.array(list(itertools.product(range(4), repeat=length + 1)))
    unique = 0
    for trial in range(60):
        t = tables.make_tables(random_bank(rng))
        y = rng.integers(-128, 128, length)
        bm = mlse.branch_metrics(y, t.ref)
        # sequences[:, 0] is the free state before the first symbol
        cost = sum(bm[k, sequences[:, k + 1], sequences[:, k]] for k in range(length))
        best = cost.min()
        decisions = mlse.viterbi_serial(y, t.ref)
        path_cost = sum(bm[k, decisions[k], decisions[k - 1] if k else 0] for k in range(length))
        first_costs = [bm[0, decisions[0], b] for b in range(4)]
        path_cost = path_cost - bm[0, decisions[0], 0] + min(first_costs)
        assert path_cost == best
        winners = {tuple(s[1:]) for s in sequences[cost == best]}
        if len(winners) == 1:
            unique += 1
            assert tuple(decisions) == winners.pop()
        windowed = mlse.decide_windows(y[None, :], t.ref, warm=0, look=0, win=length)[0]
        assert np.array_equal(windowed, decisions)
    assert unique > 30


def test_blocked_viterbi_equals_serial():
    rng = np.random.default_rng(6)
    bank = tables.ThrBank(alpha=48)
    t = tables.make_tables(bank)
    level = np.array(bank.level)
    symbol = rng.integers(0, 4, (2, 6000))
    previous = np.concatenate([np.zeros((2, 1), dtype=int), symbol[:, :-1]], axis=1)
    y = np.clip(np.round(level[symbol] + 0.75 * level[previous] + rng.normal(0, 9, symbol.shape)),
                -128, 127).astype(np.int64)
    blocked = mlse.viterbi_serial_blocked(y, t.ref, block=900, overlap=120)
    for stream in range(2):
        assert np.array_equal(blocked[stream], mlse.viterbi_serial(y[stream], t.ref))


def modulo_decide(y_windows, ref, warm, look, pm_w, start):
    """Windowed MLSE with path metrics kept modulo 2^pm_w and compared by the sign of the difference."""
    modulus = 1 << pm_w
    rows, length = y_windows.shape

    def less(a, b):
        return fixed.to_signed_array((a - b) % modulus, pm_w) < 0

    def choose(values):
        # index b wins when it is below every lower index and not above every higher one
        win = np.zeros(values.shape[:-1], dtype=np.int64)
        for b in range(4):
            ok = np.ones(values.shape[:-1], dtype=bool)
            for other in range(4):
                if other < b:
                    ok &= less(values[..., b], values[..., other])
                elif other > b:
                    ok &= ~less(values[..., other], values[..., b])
            win = np.where(ok, b, win)
        return win

    pm = mlse.start_metrics(start, rows) % modulus
    preds = np.zeros((rows, length, 4), dtype=np.int64)
    for step in range(length):
        cand = (pm[:, None, :] + mlse.branch_metrics(y_windows[:, step], ref)) % modulus
        pred = choose(cand)
        preds[:, step] = pred
        pm = np.take_along_axis(cand, pred[..., None], axis=-1)[..., 0]
    state = choose(pm)
    decisions = np.zeros((rows, length - warm - look), dtype=np.int64)
    for step in range(length - 1, warm - 1, -1):
        if step < length - look:
            decisions[:, step - warm] = state
        state = preds[np.arange(rows), step, state]
    return decisions


def test_modulo_path_metrics_match_exact():
    """PM_W-bit modulo metrics decide exactly as unbounded ones, including rail-clipped y."""
    rng = np.random.default_rng(7)
    warm, look = fixed.MLSE_WARM, fixed.MLSE_LOOK
    length = warm + fixed.MLSE_WIN + look
    for trial in range(20):
        t = tables.make_tables(random_bank(rng))
        y = rng.integers(-128, 128, (200, length))
        y[:50] = rng.choice([-128, 127], (50, length))
        start = rng.integers(0, 4, len(y))
        exact, spread = mlse.decide_windows(y, t.ref, warm, look, return_spread=True, start=start)
        assert spread < 1 << (fixed.PM_W - 1)
        assert np.array_equal(modulo_decide(y, t.ref, warm, look, fixed.PM_W, start), exact)


def test_precoding_inverts_transmitter():
    rng = np.random.default_rng(8)
    data = rng.integers(0, 4, 64)
    precoded = np.zeros(64, dtype=np.int64)
    state = 0
    for n, value in enumerate(data):
        state = (value - state) % 4
        precoded[n] = state
    bits, carry = output.gray_bits(precoded, 0, precode=True)
    gray = {0: (0, 0), 1: (0, 1), 2: (1, 1), 3: (1, 0)}
    assert list(bits) == [b for value in data for b in gray[int(value)]]
    assert carry == precoded[-1]


def test_prbs31_against_lfsr():
    """The generator matches a Fibonacci LFSR for x^31 + x^28 + 1 and the checker counts 3 per error."""
    gen = output.PrbsGenerator()
    bits = gen.advance(5000)
    state = (1 << 31) - 1
    lfsr = []
    for _ in range(5000):
        bit = ((state >> 27) ^ (state >> 30)) & 1
        state = ((state << 1) | bit) & ((1 << 31) - 1)
        lfsr.append(bit)
    assert list(bits) == lfsr
    history = [1] * 31
    assert output.prbs_mismatches(history, bits) == 0
    broken = bits.copy()
    broken[1000] ^= 1
    assert output.prbs_mismatches(history, broken) == 3


def floor_log2(count):
    power = 0
    while 2 ** (power + 1) <= count:
        power += 1
    return power


def detector_by_lane(d, e, x, d_prev, x_prev, t, e_thr, sat_lane, sat_prev, tracking):
    """P, NTR, NE and Q of one word, lane by lane, with the normalization as a floor division."""
    total = 0
    cursor = 0
    count = 0
    for i in range(len(d)):
        before_d = int(d[i - 1]) if i else d_prev
        before_x = int(x[i - 1]) if i else x_prev
        before_sat = bool(sat_lane[i - 1]) if i else sat_prev
        if sat_lane[i] or before_sat:
            continue
        here, before = int(t.level[d[i]]), int(t.level[before_d])
        if tracking and d[i] != before_d:
            total += int(x[i]) * (before + int(t.tau_level[d[i]])) - before_x * here
        elif not tracking and {int(d[i]), before_d} == {0, 3}:
            total += int(x[i]) * before - before_x * here
        else:
            continue
        cursor += int(x[i]) * here
        count += 1
    scale = 2 ** max(floor_log2(count), fixed.CDR_NORM_MSB_MIN)
    p_sum = 0 if count == 0 else (total * 64) // scale
    q_sum = 0 if count == 0 else (cursor * 64) // scale
    ne = sum(1 for i in range(len(d)) if not sat_lane[i] and abs(int(e[i])) > e_thr)
    return p_sum, count, ne, q_sum


def test_phase_detector_per_lane():
    """Both forms and the cursor sum on x, with marked lanes, lane 0 against the kept lane and every word length."""
    rng = np.random.default_rng(9)
    for trial in range(300):
        t = tables.make_tables(random_bank(rng))
        n = int(rng.choice([1, 2, 3, 16, 96, 144]))
        d = rng.integers(0, 4, n)
        e = rng.integers(-128, 128, n)
        x = rng.integers(-64, 64, n)
        sat_lane = rng.random(n) < (0.3 if trial % 3 == 0 else 0.0)
        d_prev, x_prev = int(rng.integers(0, 4)), int(rng.integers(-64, 64))
        sat_prev = bool(rng.random() < 0.2)
        for tracking in (True, False):
            got = cdr.phase_detector(d, e, x, d_prev, x_prev, t, 24, sat_lane, sat_prev, tracking)
            assert got == detector_by_lane(d, e, x, d_prev, x_prev, t, 24, sat_lane, sat_prev, tracking)


def test_detector_normalization():
    """P is the word sum times 64 over the leading power of two of the count, at least 8, rounded down."""
    assert fixed.CDR_NORM_MSB_MIN == 3
    rng = np.random.default_rng(16)
    for count in list(range(1, 300)) + [2 ** 20 - 1, 2 ** 20]:
        s_sum = int(rng.integers(-10 ** 6, 10 ** 6))
        assert cdr.normalize(s_sum, count) == (s_sum * 64) // max(2 ** floor_log2(count), 8)
    for s_sum in (-12345, -1, 0, 1, 12345):
        assert [cdr.normalize(s_sum, count) for count in (1, 2, 3, 7, 8, 16, 96, 144)] == \
            [8 * s_sum] * 5 + [4 * s_sum, s_sum, s_sum // 2]
    assert cdr.normalize(-1, 16) == -4 and cdr.normalize(-1, 128) == -1 and cdr.normalize(5, 0) == 0


def test_loop_gains_round():
    """Each form's proportional term takes its own left and right shifts, and every shift rounds half up."""
    for pd in list(range(-300, 301)) + [-(2 ** 22), 2 ** 22 - 1]:
        for shift in (0, 1, 2, 5, 8, 31):
            assert cdr.rsh(pd, shift) == int(np.floor(pd / 2 ** shift + 0.5))
    rng = np.random.default_rng(17)
    for trial in range(400):
        cfg = regs.RegisterFile().cfg()
        cfg.update(cdr_enable=1, cdr_acq_enable=0, cdr_tr_min=0, cdr_freq_limit=(1 << 23) - 1,
                   cdr_kp_gain=int(rng.integers(0, 8)), cdr_kp_shift=int(rng.integers(0, 12)),
                   cdr_ki_shift=int(rng.integers(0, 12)), cdr_acq_kp_gain=int(rng.integers(0, 8)),
                   cdr_acq_ki_shift=int(rng.integers(0, 12)), cdr_acq_kp_shift=int(rng.integers(0, 8)))
        pd = int(rng.integers(-50000, 50000))
        tracking = bool(trial % 2)
        loop = cdr.CdrLoop()
        loop.enabled = True
        update = loop.loop_step(pd, 1, True, cfg, tracking)
        if tracking:
            prop = np.floor(pd * 2 ** cfg["cdr_kp_gain"] / 2 ** cfg["cdr_kp_shift"] + 0.5)
            iterm = np.floor(pd / 2 ** cfg["cdr_ki_shift"] + 0.5)
        else:
            prop = np.floor(pd * 2 ** cfg["cdr_acq_kp_gain"] / 2 ** cfg["cdr_acq_kp_shift"] + 0.5)
            iterm = np.floor(pd / 2 ** cfg["cdr_acq_ki_shift"] + 0.5)
        assert update["inc"] == int(min(max(prop, -6 * 2 ** 16), 6 * 2 ** 16))
        assert update["f1"] == int(iterm)


def run_top(model, words, valid=None):
    outputs = []
    for index, word in enumerate(words):
        outputs.append(model.step(1, 1, 1 if valid is None else valid[index], word))
    return outputs


@pytest.mark.parametrize("mlse_en", [True, False])
def test_top_matches_stream_model(mlse_en):
    """With every loop off, out_data is the Gray image of the detector run on the FFE stream."""
    n_lanes = 32
    rng = np.random.default_rng(10)
    model = TopModel(n_lanes=n_lanes, mlse_en=mlse_en)
    for _ in range(3):
        model.step(0, 0, 0, np.zeros(n_lanes, dtype=np.int64))
    # release and wait for the first accepted cycle
    model.step(1, 1, 0, np.zeros(n_lanes, dtype=np.int64))
    model.step(1, 1, 0, np.zeros(n_lanes, dtype=np.int64))
    words = rng.integers(-32, 32, (60, n_lanes))
    outputs = run_top(model, list(words) + [np.zeros(n_lanes, dtype=np.int64)] * 70,
                      valid=[1] * 60 + [0] * 70)
    # expected: S2 and S3 are identities at reset values, FFE has the main tap only
    x = np.clip(((2 * words.reshape(-1)) * 256 + 128) >> 8, -64, 63)
    y, _ = ffe.ffe_stream(x, ffe.default_taps())
    t = tables.DEFAULT_TABLES
    if mlse_en:
        # the DFE enters word 0 with the carry left by the zero words before it
        _, _, _, carry = dfe.dfe_word(np.zeros(n_lanes, dtype=np.int64), t, 0)
        tentative, _, _, _ = dfe.dfe_word(y, t, carry)
        first, det = mlse.mlse_stream(y, tentative, t.ref)
    else:
        det, _, _, _ = dfe.dfe_word(y, t, 0)
        first = 0
    latency = fixed.OUT_LAT_MLSE if mlse_en else fixed.OUT_LAT_DFE
    valid_words = [m for m in range(60) if outputs[m + latency]["out_valid"]]
    assert valid_words == (list(range(2, 58)) if mlse_en else list(range(1, 59)))
    for m in valid_words:
        lo = m * n_lanes - first
        if lo < 0 or lo + n_lanes > len(det):
            continue
        bits, _ = output.gray_bits(det[lo:lo + n_lanes], 0, precode=False)
        assert outputs[m + latency]["out_data"] == output.bits_to_int(bits), f"word {m}"


def test_top_swap_timing_and_reset_release():
    """A tap swap marks the word of its cycle, stays in flight OUT_LAT cycles; reset releases at the 2nd edge."""
    n_lanes = 16
    model = TopModel(n_lanes=n_lanes, mlse_en=False)
    zero = np.zeros(n_lanes, dtype=np.int64)
    model.step(0, 0, 0, zero)
    assert model.in_reset() == (True, True)
    model.step(1, 1, 0, zero)
    assert model.in_reset() == (True, True)
    model.step(1, 1, 0, zero)
    assert model.in_reset() == (False, False)

    # the release load of cycle r is in flight from r + 1
    model.step(1, 1, 1, zero)
    assert model.swap_in_flight(0) and model.swap_in_flight(1)
    while model.swap_in_flight(0):
        model.step(1, 1, 1, zero)
    model.step(1, 1, 1, zero, apb_write=(regs.TAP_SHADOW + 4 * 4, 64, 0xF))
    model.step(1, 1, 1, zero, apb_write=(regs.SWAP, 1, 0xF))
    in_flight = 0
    while model.swap_in_flight(0):
        in_flight += 1
        model.step(1, 1, 1, zero)
    assert in_flight == fixed.OUT_LAT_DFE
    assert model.read_reg(regs.TAP_ACTIVE + 16) == 64

    # rst_n alone asserts at the second edge and keeps the shadow
    model.step(0, 1, 1, zero)
    assert model.in_reset() == (False, False)
    model.step(0, 1, 1, zero)
    assert model.in_reset() == (True, False)
    assert model.read_reg(regs.TAP_ACTIVE + 16) == 128
    assert model.read_reg(regs.TAP_SHADOW + 16) == 64


def test_top_loop_invariants():
    """With the frequency detector driving at a high gain and the AGC and baseline on, the loop outputs
    keep their limits."""
    n_lanes = 16
    rng = np.random.default_rng(11)
    model = TopModel(n_lanes=n_lanes, mlse_en=False)
    zero = np.zeros(n_lanes, dtype=np.int64)
    model.step(0, 0, 0, zero)
    model.step(1, 1, 0, zero)
    model.step(1, 1, 0, zero)
    writes = [(regs.CDR_CTRL, 3, 0xF), (regs.CDR_TR_MIN, 1, 0xF), (regs.AGC_CTRL, 0x101, 0xF),
              (regs.BL_CTRL, 0x41, 0xF), (regs.LOCK_CTRL, 0x010104, 0xF),
              (regs.LOCK_MIN_WORDS, 1, 0xF), (regs.CDR_FD_CTRL, 0x00060000, 0xF)]
    codes = []
    agc_codes = set()
    for cycle in range(3000):
        write = writes[cycle] if cycle < len(writes) else None
        out = model.step(1, 1, 1, rng.integers(-32, 32, n_lanes), apb_write=write)
        codes.append(out["pi_code"])
        agc_codes.add(out["afe_gain_code"])
        freq = fixed.wrap_signed(model.read_reg(regs.CDR_FREQ), 32)
        assert abs(freq) <= model.read_reg(regs.CDR_FREQ_LIMIT)
    steps = [((b - a + 64) % 128) - 64 for a, b in zip(codes, codes[1:])]
    assert max(abs(s) for s in steps) <= fixed.PI_STEP_MAX
    assert any(steps)
    assert len(agc_codes) > 1
    assert model.read_reg(regs.BL_VALUE) != 0


# Timing rules of the specification, checked cycle by cycle on the top model

LEVEL_SAMPLE = np.array([-24, -8, 8, 24])
INVERSE_GRAY = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}
DET_STAGE_DFE = fixed.STAGE_DFE


def started(n_lanes, mlse_en=False):
    """Release both resets; the next step() is the first cycle after the release."""
    model = TopModel(n_lanes=n_lanes, mlse_en=mlse_en)
    zero = np.zeros(n_lanes, dtype=np.int64)
    model.step(0, 0, 0, zero)
    model.step(1, 1, 0, zero)
    model.step(1, 1, 0, zero)
    assert model.in_reset() == (False, False)
    return model


def settle(model, writes=()):
    """Apply writes one per cycle with invalid words, waiting out every swap in flight."""
    zero = np.zeros(model.n_lanes, dtype=np.int64)
    for write in list(writes) + [None]:
        while model.swap_in_flight(0) or model.swap_in_flight(1):
            model.step(1, 1, 0, zero)
        model.step(1, 1, 0, zero, apb_write=write)


def record(model, cycles, words, valid, writes=None, reads=(), rst_n=None):
    """Step the model; returns per cycle the outputs and the reads made before the step."""
    writes = writes or {}
    trace = []
    for cycle in range(cycles):
        seen = {addr: model.read_reg(addr) for addr in reads}
        pin = 1 if rst_n is None else rst_n(cycle)
        seen.update(model.step(pin, 1, valid(cycle), words(cycle), apb_write=writes.get(cycle)))
        trace.append(seen)
    return trace


def test_counter_update_cycles():
    """ADC, FFE and error counters add word m at the end of t_m + 3, t_m + 8 and t_m + 12."""
    n_lanes = 32
    rng = np.random.default_rng(12)
    model = started(n_lanes)
    taps = [0] * fixed.N_TAPS
    taps[3] = taps[4] = 255
    settle(model, [(regs.TAP_SHADOW + 4 * k, tap & 0x1FF, 0xF) for k, tap in enumerate(taps)]
           + [(regs.THR_MODE, 1, 0xF)] + [(regs.TOFF + 4 * j, 127, 0xF) for j in range(3)]
           + [(regs.SWAP, 3, 0xF)])
    assert model.read_reg(regs.TAP_ACTIVE + 12) == 255

    # stream 40 valid words from cycle 0 and clear each counter once in an update cycle
    count = 40
    samples = rng.integers(-32, 32, (count, n_lanes))
    samples[5, :4] = [-32, 31, 31, -32]
    fs = ((samples == -32) | (samples == 31)).sum(axis=1)
    y, y_clip = ffe.ffe_stream(2 * samples.reshape(-1), taps)
    y_count = y_clip.reshape(count, n_lanes).sum(axis=1)
    e_count = (y + 48 > 127).reshape(count, n_lanes).sum(axis=1)
    clears = {5 + 3: regs.ADC_SAT_CNT, 9 + 8: regs.FFE_SAT_CNT, 12 + 12: regs.ERR_SAT_CNT}
    assert fs[5] and y_count[9] and e_count[12]
    writes = {cycle: (addr, 0, 0) for cycle, addr in clears.items()}
    names = (regs.ADC_SAT_CNT, regs.FFE_SAT_CNT, regs.ERR_SAT_CNT)
    trace = record(model, count + 20, lambda c: samples[c] if c < count else samples[0],
                   lambda c: int(c < count), writes, reads=names)

    # expected: valid words only, y valid needs words m-1..m+1
    plan = {regs.ADC_SAT_CNT: (3, fs, range(count)),
            regs.FFE_SAT_CNT: (8, y_count, range(1, count - 1)),
            regs.ERR_SAT_CNT: (12, e_count, range(1, count - 1))}
    for addr, (delay, per_word, counted) in plan.items():
        clear = next(c for c, a in clears.items() if a == addr)
        for cycle, seen in enumerate(trace):
            start = clear if cycle > clear else -1
            expected = sum(int(per_word[m]) for m in counted if start < m + delay < cycle)
            assert seen[addr] == expected, f"counter {addr:#x} in cycle {cycle}"


@pytest.mark.parametrize("n_lanes,reach", [(16, (-2, -1, 0, 1)), (32, (-1, 0, 1))])
def test_ffe_valid_reach(n_lanes, reach):
    """One invalid S3 word makes invalid every y word that reaches it (four words at 16 lanes)."""
    rng = np.random.default_rng(13)
    model = started(n_lanes)
    settle(model)
    gap = 20
    trace = record(model, 60, lambda c: rng.integers(-32, 32, n_lanes), lambda c: int(c != gap))
    latency = fixed.OUT_LAT_DFE
    invalid = [m for m in range(10, 40) if not trace[m + latency]["out_valid"]]
    assert invalid == sorted(gap - k for k in reach)


def cdr_cfg(**fields):
    cfg = regs.RegisterFile().cfg()
    cfg.update(cdr_enable=1, cdr_acq_enable=0, cdr_tr_min=0, lock_window=3, lock_count=1,
               loss_count=1, lock_min_words=1, lock_freq_thr=0xFFFFFF,
               lock_e_max=0xFFFFFF)
    cfg.update(fields)
    return cfg


def test_cdr_window_rules():
    """First enabled cycle is window cycle 0, a count at or past the end judges at once."""
    loop = cdr.CdrLoop()
    cfg = cdr_cfg()
    captured = []
    for _ in range(16):
        loop.filter(0, 1, 0, True, cfg)
        captured.append((loop.captured, loop.lock))
    assert captured[6] == (False, False) and captured[7] == (True, False)
    assert captured[14] == (True, False) and captured[15] == (True, True)

    # one disabled cycle clears everything
    loop.filter(0, 1, 0, True, cdr_cfg(cdr_enable=0))
    assert (loop.captured, loop.lock, loop.window_count, loop.nw, loop.f_start) == (False, False, 0, 0, 0)

    # a smaller window ends the current one at once
    for _ in range(10):
        loop.filter(0, 1, 0, True, cdr_cfg(lock_window=4))
    assert not loop.captured
    loop.filter(0, 1, 0, True, cdr_cfg(lock_window=3))
    assert loop.captured

    # an uncounted window changes nothing
    loop = cdr.CdrLoop()
    for _ in range(8):
        loop.filter(0, 1, 0, False, cdr_cfg())
    assert not loop.captured and loop.window_count == 0


def test_cdr_lock_lost_pulse():
    """cdr_lock clears at the end of the judging cycle and lock_lost is raised in the next one."""
    loop = cdr.CdrLoop()
    cfg = cdr_cfg(lock_window=1)
    for _ in range(4):
        loop.filter(0, 1, 0, True, cfg)
    assert loop.lock
    bad = cdr_cfg(lock_window=1, lock_e_max=0)
    events = []
    locks = []
    for _ in range(4):
        events.append(loop.filter(0, 1, 5, True, bad)["lock_lost"])
        locks.append(loop.lock)
    assert locks == [True, False, False, False]
    assert events == [False, False, True, False]


def test_top_lock_lost_irq_timing():
    """LOCK_LOST reads set two cycles after the judging cycle, and irq rises with it."""
    n_lanes = 16
    rng = np.random.default_rng(14)
    model = started(n_lanes)
    settle(model, [(regs.CDR_TR_MIN, 0, 0xF), (regs.CDR_GAIN, 0x1F1F, 0xF),
                   (regs.LOCK_CTRL, 0x010101, 0xF), (regs.LOCK_MIN_WORDS, 1, 0xF),
                   (regs.LOCK_FREQ_THR, 0xFFFFFF, 0xF),
                   (regs.LOCK_E_MAX, 0xFFFFFF, 0xF), (regs.LOCK_E_THR, 0, 0xF),
                   (regs.IRQ_ENABLE, 1, 0xF), (regs.CDR_CTRL, 1, 0xF)])
    words = rng.integers(-32, 32, (200, n_lanes))
    trace = record(model, 200, lambda c: words[c], lambda c: 1,
                   {100: (regs.LOCK_E_MAX, 0, 0xF)}, reads=(regs.IRQ_STATUS, regs.STATUS))
    locked = [cycle for cycle in range(100) if trace[cycle]["cdr_lock"]]
    assert locked, "no lock with every threshold at its top"
    drop = next(cycle for cycle in range(101, 200) if not trace[cycle]["cdr_lock"])
    assert trace[drop - 1]["cdr_lock"] and trace[drop - 1][regs.STATUS] & 1
    assert not trace[drop][regs.STATUS] & 1
    assert [trace[drop + k][regs.IRQ_STATUS] & 1 for k in range(3)] == [0, 1, 1]
    assert [trace[drop + k]["irq"] for k in range(3)] == [0, 1, 1]


def test_top_freq_limit_timing():
    """STATUS bit 2 shows at_limit of the update of the cycle before, FREQ_LIMIT and irq follow one cycle later."""
    n_lanes = 16
    rng = np.random.default_rng(15)
    model = started(n_lanes)
    limit = 0x2000
    settle(model, [(regs.CDR_TR_MIN, 0, 0xF), (regs.CDR_GAIN, 0x001F, 0xF),
                   (regs.CDR_FREQ_LIMIT, limit, 0xF), (regs.IRQ_ENABLE, 2, 0xF), (regs.CDR_CTRL, 1, 0xF)])
    words = rng.integers(-32, 32, (120, n_lanes))
    reads = (regs.STATUS, regs.IRQ_STATUS, regs.CDR_FREQ)

    # the integral term at shift 0 walks freq into both limits, and the flag is set exactly after
    # the updates that reach one
    trace = record(model, 100, lambda c: words[c], lambda c: 1, {20: (regs.IRQ_STATUS, 2, 0x1)},
                   reads=reads)
    freq = [fixed.wrap_signed(seen[regs.CDR_FREQ], 32) for seen in trace]
    flags = [seen[regs.STATUS] >> 2 & 1 for seen in trace]
    assert flags == [int(abs(f) == limit) for f in freq]
    assert flags.count(1) > 5 and flags.count(0) > 5
    event = flags.index(1)
    assert [trace[event + k][regs.IRQ_STATUS] >> 1 & 1 for k in (0, 1)] == [0, 1]
    assert [trace[event + k]["irq"] for k in (0, 1)] == [0, 1]

    # hold freq at the limit on invalid words, then clear in an event cycle (loses), disable, clear
    # in the first disabled cycle, which still sees the flag of the last enabled update (loses), and
    # clear one cycle later (wins)
    while abs(fixed.wrap_signed(model.read_reg(regs.CDR_FREQ), 32)) != limit:
        model.step(1, 1, 1, rng.integers(-32, 32, n_lanes))
    writes = {16: (regs.IRQ_STATUS, 2, 0x1), 18: (regs.CDR_CTRL, 0, 0xF),
              19: (regs.IRQ_STATUS, 2, 0x1), 20: (regs.IRQ_STATUS, 2, 0x1)}
    trace = record(model, 22, lambda c: words[100], lambda c: 0, writes, reads=reads)
    assert [trace[k][regs.STATUS] >> 2 & 1 for k in range(14, 22)] == [1, 1, 1, 1, 1, 1, 0, 0]
    assert trace[17][regs.IRQ_STATUS] & 2
    assert abs(fixed.wrap_signed(trace[19][regs.CDR_FREQ], 32)) == limit
    assert trace[20][regs.CDR_FREQ] == 0
    assert trace[20][regs.IRQ_STATUS] & 2
    assert not trace[21][regs.IRQ_STATUS] & 2


def prbs_words(n_lanes, count, skip):
    """Sample words whose decisions carry PRBS31 bits (skip bits after the all-ones start)."""
    bits = output.PrbsGenerator().advance(skip + 2 * n_lanes * count)[skip:]
    pairs = bits.reshape(count, n_lanes, 2)
    symbols = np.array([[INVERSE_GRAY[tuple(p)] for p in word] for word in pairs])
    return LEVEL_SAMPLE[symbols], bits.reshape(count, 2 * n_lanes)


def flip_bit(samples, m, bit):
    """Change the sample of word m so that Gray bit number bit of the word flips."""
    lane = bit // 2
    pair = list(output.GRAY_BITS[LEVEL_SAMPLE.searchsorted(samples[m, lane])])
    pair[bit % 2] ^= 1
    samples[m, lane] = LEVEL_SAMPLE[INVERSE_GRAY[tuple(pair)]]


def test_prbs_checker_timing():
    """The checker takes its enable in Sdet + 1 and changes counters and sync at the end of Sdet + 3."""
    n_lanes = 32
    model = started(n_lanes)
    settle(model, [(regs.PRBS_LOS_THR, 2, 0xF), (regs.IRQ_ENABLE, 4, 0xF)])
    count = 40
    samples, _ = prbs_words(n_lanes, count, 0)
    enable_cycle = 20
    first = enable_cycle - (DET_STAGE_DFE + 1)
    flips = {first: 5, first + 3: 7, first + 6: 9, first + 8: 11}
    for m, bit in flips.items():
        flip_bit(samples, m, bit)
    update = {m: m + DET_STAGE_DFE + 3 for m in flips}
    writes = {enable_cycle - 1: (regs.OUT_CTRL, 4, 0xF), update[first + 6]: (regs.PRBS_ERR_CNT, 0, 0)}
    reads = (regs.PRBS_ERR_CNT, regs.PRBS_LOS_CNT, regs.STATUS, regs.IRQ_STATUS)
    trace = record(model, count + 20, lambda c: samples[min(c, count - 1)],
                   lambda c: int(c < count), writes, reads)

    def errors(cycle):
        return trace[cycle][regs.PRBS_ERR_CNT]

    # the first enabled word only loads the history, later single-bit errors cost three each
    assert errors(update[first + 3]) == 0 and errors(update[first + 3] + 1) == 3
    assert errors(update[first + 6] + 1) == 0
    assert errors(update[first + 8]) == 0 and errors(update[first + 8] + 1) == 3
    sync = [trace[c][regs.STATUS] >> 3 & 1 for c in range(len(trace))]
    assert sync[update[first] + 1] == 0 and sync[update[first] + 2] == 1
    assert sync[update[first + 3]] == 1 and sync[update[first + 3] + 1] == 0
    assert sync[update[first + 3] + 2] == 1
    los = update[first + 3]
    assert [trace[los + k][regs.PRBS_LOS_CNT] for k in (0, 1)] == [0, 1]
    assert [trace[los + k][regs.IRQ_STATUS] >> 2 & 1 for k in (0, 1)] == [0, 1]
    assert [trace[los + k]["irq"] for k in (0, 1)] == [0, 1]


def test_prbs_generator_and_precode_timing():
    """The generator advances on every valid word, gen enable is taken in Sdet + 1, precode in Sdet."""
    n_lanes = 32
    model = started(n_lanes)
    settle(model)
    count = 30
    samples, data_bits = prbs_words(n_lanes, count, 1000)
    gen_cycle = 25
    precode_cycle = 20
    writes = {precode_cycle - 1: (regs.OUT_CTRL, 1, 0xF), gen_cycle - 1: (regs.OUT_CTRL, 3, 0xF)}
    trace = record(model, count + 20, lambda c: samples[min(c, count - 1)],
                   lambda c: int(c < count), writes)
    latency = fixed.OUT_LAT_DFE
    m_gen = gen_cycle - (DET_STAGE_DFE + 1)
    m_pre = precode_cycle - DET_STAGE_DFE
    symbols = LEVEL_SAMPLE.searchsorted(samples).reshape(-1)
    precoded = (symbols + np.concatenate([[0], symbols[:-1]])) % 4
    precoded_bits = output.GRAY_BITS[precoded].reshape(count, 2 * n_lanes)
    assert trace[m_pre - 1 + latency]["out_data"] == output.bits_to_int(data_bits[m_pre - 1])
    assert trace[m_pre + latency]["out_data"] == output.bits_to_int(precoded_bits[m_pre])
    assert trace[m_gen - 1 + latency]["out_data"] == output.bits_to_int(precoded_bits[m_gen - 1])

    # word 0 is invalid (its y reaches the word before the stream), so m_gen - 1 words advanced
    generated = output.PrbsGenerator().advance(2 * n_lanes * m_gen)[-2 * n_lanes:]
    assert trace[m_gen + latency]["out_valid"]
    assert trace[m_gen + latency]["out_data"] == output.bits_to_int(generated)


def test_register_strobe_rules():
    """Per-lane, AGC_CODE, counter, SWAP and IRQ_STATUS strobes, lane range and THR_ACTIVE extension."""
    n_lanes = 16
    model = started(n_lanes)
    settle(model)
    gain = regs.GAIN + 4 * 3
    offset = regs.OFFSET + 4 * 3
    cases = [
        (gain, 0x1AB, 0x3, gain, 0x1AB),
        (gain, 0x055, 0x1, gain, 0x155),
        (gain, 0x000, 0x2, gain, 0x055),
        (gain, 0x1FF, 0x0, gain, 0x055),
        (gain, 0x1FF, 0xC, gain, 0x055),
        (offset, 0x7F, 0x2, offset, 0),
        (offset, 0x7F, 0x1, offset, 0xFFFFFFFF),
        (regs.SKEW + 4, 0x80, 0x1, regs.SKEW + 4, 0xFFFFFF80),
        (regs.AGC_CODE, 5, 0x2, regs.AGC_CODE, 32),
        (regs.AGC_CODE, 5, 0x1, regs.AGC_CODE, 5),
        (regs.SWAP, 0x100, 0xF, regs.SWAP, 0),
        (regs.SWAP, 0x1, 0x2, regs.SWAP, 0),
        (regs.OFFSET + 4 * n_lanes, 0x7F, 0xF, regs.OFFSET + 4 * n_lanes, 0),
    ]
    zero = np.zeros(n_lanes, dtype=np.int64)
    for addr, data, strb, check, expected in cases:
        # leave room for the setup and the three access cycles of a lane access
        model.step(1, 1, 0, zero)
        model.step(1, 1, 0, zero)
        model.step(1, 1, 0, zero, apb_write=(addr, data, strb))
        model.step(1, 1, 0, zero)
        assert model.read_reg(check) == expected, f"write {data:#x} strobe {strb:#x} to {addr:#x}"
    assert model.read_reg(regs.THR_ACTIVE) == 0xFFFFFFD0
    settle(model, [(regs.ALPHA, 0x3F, 0xF), (regs.TAU, 0x80, 0xF), (regs.SWAP, 2, 0xF)])
    assert model.read_reg(regs.THR_ACTIVE + 0x1C) == 0x3F
    assert model.read_reg(regs.THR_ACTIVE + 0x20) == 0xFFFFFF80
    assert model.read_reg(regs.TAU) == 0x80


def test_swap_during_reset_and_release():
    """A SWAP during rst_n updates the committed copy, and a waiting swap completes in the first reset cycle."""
    n_lanes = 16
    model = started(n_lanes)
    zero = np.zeros(n_lanes, dtype=np.int64)
    settle(model, [(regs.TAP_SHADOW + 16, 64, 0xF), (regs.SWAP, 1, 0xF)])

    # a swap in flight ends in the first cycle of the data-path reset
    model.step(1, 1, 0, zero, apb_write=(regs.SWAP, 1, 0xF))
    states = []
    for pin in (0, 0, 0):
        states.append((model.swap_in_flight(0), model.in_reset()[0]))
        model.step(pin, 1, 0, zero)
    assert states == [(True, False), (True, False), (False, True)]

    # SWAP while in reset: no mark, the release load carries the committed set
    model.step(0, 1, 0, zero, apb_write=(regs.TAP_SHADOW + 16, 32, 0xF))
    model.step(0, 1, 0, zero, apb_write=(regs.SWAP, 1, 0xF))
    assert not model.swap_in_flight(0)
    model.step(0, 1, 0, zero, apb_write=(regs.TAP_SHADOW + 16, 16, 0xF))
    model.step(1, 1, 0, zero)
    model.step(1, 1, 0, zero)
    assert not model.in_reset()[0]
    flight = 0
    taps = []
    model.step(1, 1, 0, zero)
    while model.swap_in_flight(0):
        assert model.read_reg(regs.SWAP) == 3
        taps.append(model.read_reg(regs.TAP_ACTIVE + 16))
        flight += 1
        model.step(1, 1, 0, zero)
    assert flight == fixed.OUT_LAT_DFE
    assert taps[:3] == [128, 128, 128] and set(taps[3:]) == {32}


# Frequency detector settings under which a steady word captures three sub-windows after the start
FAST_CAPTURE = dict(fd_m_shift=0, fd_last_gear=0, fd_window=0, fd_capture_count=1, fd_q_frac=0)


def acq_cfg(**fields):
    """Acquisition settings with short windows for the loop rules."""
    cfg = regs.RegisterFile().cfg()
    cfg.update(cdr_enable=1, cdr_acq_enable=1, cdr_tr_min=0, cdr_kp_shift=31, cdr_ki_shift=0, cdr_acq_ki_shift=0,
               cdr_freq_limit=1 << 20, lock_window=2, lock_count=2, loss_count=1, lock_min_words=1,
               lock_freq_thr=1 << 23, lock_e_max=0, form_count=2, capture_timeout=0, relock_timeout=0,
               **FAST_CAPTURE)
    cfg.update(fields)
    return cfg


def disabled_loop(cfg):
    """A loop after one disabled cycle with cfg, so that the next call is the first enabled cycle."""
    loop = cdr.CdrLoop()
    loop.filter(0, 0, 0, False, dict(cfg, cdr_enable=0))
    return loop


def run_loop(loop, cfg, cycles, p_sum=0, ne=0, q_sum=1000):
    """Step the loop with one word per cycle; returns the events and (captured, tracking, lock)."""
    trace = []
    for _ in range(cycles):
        events = loop.filter(p_sum, 1, ne, True, cfg, loop.tracking, q_sum)
        trace.append((events, (loop.captured, loop.tracking, loop.lock)))
    return trace


def test_cdr_frequency_detector_capture():
    """Acquisition starts from freq 0, the capture pulse of F4 sets captured at the end of T + 5 and
    first_capture follows, and the detector output register still drives the update of T + 6."""
    cfg = acq_cfg()
    loop = disabled_loop(cfg)
    pulses = []
    drives = []
    trace = []
    for cycle in range(12):
        pulses.append(loop.fd.capture)
        drives.append(loop.fd.drive if loop.fd.drive_valid else None)
        trace.append(run_loop(loop, cfg, 1, p_sum=-64)[0])
    states = [state for _, state in trace]
    assert all(loop_state[0] is False for loop_state in states[:pulses.index(True)])

    # the word of cycle 0 fills the means in F2 at cycle 2, cycle 1 gives the first vector, and
    # cycle 2 the first counted one, which F4 decides at cycle 6: the pulse is high in cycle 7. The
    # detector still runs in cycle 7 and raises a second pulse, which the captured loop ignores.
    assert pulses.index(True) == 7
    assert states[7][0] and not states[6][0], "captured must set at the end of the pulse cycle"
    assert [events["first_capture"] for events, _ in trace].index(True) == 8
    assert drives[7] is None and drives[8] == 0 and drives[9] is None

    # the integral term of P takes over from the update of the cycle after the pulse
    loop = disabled_loop(cfg)
    run_loop(loop, cfg, 8, p_sum=-64)
    assert loop.freq == 0
    run_loop(loop, cfg, 1, p_sum=-64)
    assert loop.freq == -64, "the integral term did not start after the capture"

    # after the data-path reset the registered copy of the fields is 0, so the first cycle restarts
    loop = cdr.CdrLoop()
    trace = run_loop(loop, cfg, 12, p_sum=-64)
    assert [state[0] for _, state in trace].index(True) == 8


def test_cdr_form_change_and_lock_after_capture():
    """After the capture the form changes on form_count windows with no error, then lock follows."""
    cfg = acq_cfg(lock_e_max=10, cdr_freq_limit=1 << 21)
    loop = disabled_loop(cfg)
    trace = run_loop(loop, cfg, 40, p_sum=-64)
    states = [state for _, state in trace]
    first_capture = next(i for i, s in enumerate(states) if s[0])
    first_tracking = next(i for i, s in enumerate(states) if s[1])
    first_lock = next(i for i, s in enumerate(states) if s[2])

    # windows of four cycles judge in cycles 3, 7, 11 and so on; the capture of cycle 7 restarts the
    # form run, which needs the windows of cycles 11 and 15, and lock the windows of 19 and 23
    assert (first_capture, first_tracking, first_lock) == (7, 15, 23)

    # errors on the words of cycles 12 to 15 reach the windows judged in 15 and 19, because the lock
    # detector adds a word's terms one cycle after the loop update, so the form run restarts twice
    loop = disabled_loop(cfg)
    trace = run_loop(loop, cfg, 12, p_sum=-64)
    trace += run_loop(loop, cfg, 4, p_sum=-64, ne=20)
    trace += run_loop(loop, cfg, 16, p_sum=-64)
    states = [state for _, state in trace]
    assert next(i for i, s in enumerate(states) if s[1]) == 27


def test_cdr_clip_blocks_lock_only():
    """A loop held beyond its limit captures and tracks but never locks, and a locked loop keeps lock."""
    # the integral term presses 64 a word beyond a limit of 256, which is a residue of 64 units of P per
    # word at ki_shift 0, with acquisition off so that the capture run captures
    cfg = acq_cfg(cdr_acq_enable=0, cdr_freq_limit=256, lock_e_max=10, lock_clip_shift=5)
    loop = cdr.CdrLoop()
    judged = []
    for _ in range(60):
        run_loop(loop, cfg, 1, p_sum=-64)
        if loop.last_window is not None and loop.last_window["c_ok"] is not None:
            judged.append(loop.last_window)
            loop.last_window = None
        assert not loop.lock
    assert loop.captured and loop.tracking and len(judged) >= 3
    assert all(w["f_ok"] and w["c_ok"] is False and w["run"] == (-512, 8) for w in judged[1:])

    # a residue at the threshold passes, and a locked loop is not dropped when the residue grows
    cfg["lock_clip_shift"] = 6
    trace = run_loop(loop, cfg, 12, p_sum=-64)
    assert trace[-1][1][2], "no lock with the residue at its threshold"
    cfg["lock_clip_shift"] = 0
    trace = run_loop(loop, cfg, 40, p_sum=-64)
    assert all(state[2] for _, state in trace), "lock dropped by the residue"


def test_cdr_capture_timeout_restore_and_slew():
    """A capture that does not reach lock is dropped with one-cycle restore and slew requests, the slew
    steps for fd_slew_cycles cycles, holds for 20, and the frequency detector restarts after it."""
    cfg = acq_cfg(capture_timeout=3, lock_e_max=10, fd_slew_cycles=15)
    loop = disabled_loop(cfg)
    trace = []
    stepping = []
    for _ in range(90):
        trace += run_loop(loop, cfg, 1, p_sum=-64, ne=100)
        stepping.append(loop.slew_stepping)
    states = [state for _, state in trace]
    restores = [index for index, (events, _) in enumerate(trace) if events["restore"]]
    slews = [index for index, (events, _) in enumerate(trace) if events["slew"]]

    # captured in cycle 7, the timer counts the windows judged in 11, 15 and 19
    assert states[7][0] and states[18][0] and not states[19][0]
    assert not any(s[1] for s in states)
    assert restores[0] == 20 and slews[0] == 20
    assert [index for index in range(20, 60) if stepping[index]] == list(range(20, 35))
    assert not any(s[0] for s in states[19:56]), "captured during the slew"
    assert states[63][0], "no capture after the slew"
    assert [index for index, (events, _) in enumerate(trace) if events["first_capture"]][:2] == [8, 64]


def test_cdr_tracking_written_without_acquisition():
    """With acquisition off the form flag is written to 1, also with the CDR disabled."""
    loop = cdr.CdrLoop()
    run_loop(loop, acq_cfg(cdr_enable=0, cdr_acq_enable=0), 1)
    assert loop.tracking
    run_loop(loop, acq_cfg(cdr_enable=0), 1)
    assert not loop.tracking


def test_top_pi_code_reflects_word_at_t16():
    """One informative word m moves pi_code first in cycle t_m + 16, and no word before it does."""
    n_lanes = 16
    rng = np.random.default_rng(18)
    model = started(n_lanes)
    settle(model, [(regs.CDR_TR_MIN, 1, 0xF), (regs.CDR_GAIN, (7 << 28) | (31 << 8), 0xF),
                   (regs.CDR_CTRL, 1, 0xF)])

    # words m-2 .. m+1 are valid, so that y, d and e are valid for word m alone
    m = 30
    valid = lambda c: int(m - 2 <= c <= m + 1)
    words = rng.integers(-32, 32, (80, n_lanes))
    trace = record(model, 60, lambda c: words[c], valid)
    codes = [seen["pi_code"] for seen in trace]
    moved = [c for c in range(1, len(codes)) if codes[c] != codes[c - 1]]
    print(f"pi_code {codes[m + 10:m + 20]}, first change in cycle t_m + {moved[0] - m}")
    assert moved and moved[0] == m + 16


def test_adapt_anchor_upper_bits_reserved():
    """ADAPT_ANCHOR keeps bits 8:0 alone, so the former c[3] field reads 0 and ignores writes."""
    model = started(16)
    settle(model, [(regs.ADAPT_ANCHOR, 0x01E30090, 0xF)])
    assert model.read_reg(regs.ADAPT_ANCHOR) == 0x090
    assert "pre" not in adapt.adapt_cfg(model.regs.values)
