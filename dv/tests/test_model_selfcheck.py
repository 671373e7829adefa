"""Checks of the reference model against independent formulations."""

import itertools
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import cdr, dfe, ffe, fixed, mlse, output, regs, tables  # noqa: E402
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


def modulo_decide(y_windows, ref, warm, look, pm_w):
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

    pm = np.zeros((rows, 4), dtype=np.int64)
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
        exact, spread = mlse.decide_windows(y, t.ref, warm, look, return_spread=True)
        assert spread < 1 << (fixed.PM_W - 1)
        assert np.array_equal(modulo_decide(y, t.ref, warm, look, fixed.PM_W), exact)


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


def test_phase_detector_per_lane():
    rng = np.random.default_rng(9)
    for trial in range(100):
        t = tables.make_tables(random_bank(rng))
        d = rng.integers(0, 4, 32)
        e = rng.integers(-128, 128, 32)
        d_prev, e_prev = int(rng.integers(0, 4)), int(rng.integers(-128, 128))
        p_sum, ntr, ne = cdr.phase_detector(d, e, d_prev, e_prev, t, 24)
        total = 0
        count = 0
        for i in range(32):
            before_d = d[i - 1] if i else d_prev
            before_e = e[i - 1] if i else e_prev
            if d[i] != before_d:
                total += (int(t.tau_level[d[i]]) - int(before_e)) * int(t.level[d[i]])
                count += 1
        assert (p_sum, ntr, ne) == (total, count, int((np.abs(e) > 24).sum()))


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
        decisions = mlse.mlse_stream(y, t.ref)
        first, det = decisions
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
    """With the CDR sweeping and the AGC and baseline on, the loop outputs keep their limits."""
    n_lanes = 16
    rng = np.random.default_rng(11)
    model = TopModel(n_lanes=n_lanes, mlse_en=False)
    zero = np.zeros(n_lanes, dtype=np.int64)
    model.step(0, 0, 0, zero)
    model.step(1, 1, 0, zero)
    model.step(1, 1, 0, zero)
    writes = [(regs.CDR_CTRL, 3, 0xF), (regs.CDR_TR_MIN, 1, 0xF), (regs.AGC_CTRL, 0x101, 0xF),
              (regs.BL_CTRL, 0x41, 0xF), (regs.LOCK_CTRL, 0x010104, 0xF),
              (regs.LOCK_MIN_WORDS, 1, 0xF), (regs.CDR_SWEEP_STEP, 4000, 0xF)]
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
