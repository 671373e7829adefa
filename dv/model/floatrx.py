"""Floating-point reference receiver"""

from dataclasses import dataclass, replace

import numpy as np

from model.channel import ADC_MAX, ADC_MIN, UNIFORM_LEVELS, Channel

N_TAPS = 24
MAIN_TAP = 4
LEVEL_UNIT = 16.0
TAP_SCALE = 64.0
TAP_MAX = 255


@dataclass
class FloatResult:
    snr_db: float
    symbols: int
    bit_errors: int
    symbol_errors: int

    @property
    def ber(self):
        return self.bit_errors / (2.0 * self.symbols)


def level_values(alpha=0.0, tx_levels=UNIFORM_LEVELS):
    """Return the four level values and the 1+alpha*D target in y units."""
    return LEVEL_UNIT * np.asarray(tx_levels, dtype=np.float64), alpha


def thresholds_of(levels):
    """Return the three midpoints of four ascending levels."""
    levels = np.asarray(levels, dtype=np.float64)
    return 0.5 * (levels[:-1] + levels[1:])


def ideal_samples(cfg, count, phase_ui=0.0, start=0, noise_seed=None):
    """Return ADC samples of symbols start..start+count-1 taken at the ideal phase, and the symbols."""
    channel = Channel(replace(cfg, n_lanes=1))
    pulse = channel.pulse
    cursors = pulse.cursors(phase_ui)
    levels = channel.tx_levels[channel.source.levels(start + count + pulse.pre + 1)]
    index = np.arange(start, start + count)
    signal = _align(cfg.amplitude, levels, cursors, pulse, index)
    rng = np.random.default_rng(cfg.seed + 7919 if noise_seed is None else noise_seed)
    if channel.noise_sigma:
        signal = signal + rng.normal(0.0, channel.noise_sigma, count)
    analog = signal + cfg.dc_offset
    if cfg.quantize:
        analog = np.clip(np.floor(analog + 0.5), ADC_MIN, ADC_MAX)
    return analog, channel.source.levels(start + count)[start:], channel


def _align(amplitude, levels, cursors, pulse, index):
    """Return amplitude * sum_k h(k) a[n - k] for k = -pre .. post-1."""
    total = np.zeros(len(index))
    for position, k in enumerate(range(-pulse.pre, pulse.post)):
        source = index - k
        valid = (source >= 0) & (source < len(levels))
        total += cursors[position] * np.where(valid, levels[np.clip(source, 0, len(levels) - 1)], 0.0)
    return amplitude * total


def regressor(samples):
    """Return the matrix whose row n holds s[n + 4 - k] for k = 0..23."""
    count = len(samples)
    padded = np.concatenate([np.zeros(N_TAPS), samples, np.zeros(N_TAPS)])
    rows = np.empty((count, N_TAPS))
    for k in range(N_TAPS):
        rows[:, k] = padded[N_TAPS + MAIN_TAP - k: N_TAPS + MAIN_TAP - k + count]
    return rows


def target(symbols, alpha=0.0, tx_levels=UNIFORM_LEVELS):
    """Return the 1+alpha*D target of the level indices in y units."""
    value = level_values(alpha, tx_levels)[0][np.asarray(symbols, dtype=np.int64)]
    previous = np.concatenate([[value[0]], value[:-1]])
    return value + alpha * previous


def design_taps(cfg, alpha=0.0, phase_ui=0.0, count=200000, rx_levels=None):
    """Return MMSE taps (y per ADC LSB) for the channel at the given SNR and phase."""
    samples, symbols, _ = ideal_samples(cfg, count, phase_ui, noise_seed=cfg.seed + 104729)
    rows = regressor(samples)[64:-64]
    goal = target(symbols, alpha, cfg.tx_levels if rx_levels is None else rx_levels)[64:-64]
    taps, *_ = np.linalg.lstsq(rows, goal, rcond=None)
    return taps


def quantize_taps(taps):
    """Return the 9-bit register taps (128 is 1.0 on half-LSB x) of float taps."""
    return np.clip(np.round(taps * TAP_SCALE), -TAP_MAX - 1, TAP_MAX).astype(int)


def equalized_pulse(cfg, taps, phase_ui=0.0):
    """Return the pulse after the FFE at cursors -8..+8, in y per unit symbol."""
    channel = Channel(replace(cfg, n_lanes=1))
    pulse = channel.pulse
    result = np.zeros(17)
    for position, offset in enumerate(range(-8, 9)):
        for k in range(N_TAPS):
            result[position] += taps[k] * pulse.at(phase_ui + offset + MAIN_TAP - k)
    return cfg.amplitude * result


def precursor_target(cfg, register_taps, phase_ui=0.0):
    """Return tau (in 1/64) that zeroes the detector at the given phase for the register taps."""
    heq = equalized_pulse(cfg, np.asarray(register_taps) / TAP_SCALE, phase_ui)
    return int(np.round(64.0 * heq[7] / heq[8]))


def slicer(y, alpha=0.0, tx_levels=UNIFORM_LEVELS):
    """Return DFE decisions on the 1+alpha*D target."""
    levels, _ = level_values(alpha, tx_levels)
    thresholds = thresholds_of(levels)
    if alpha == 0.0:
        return np.searchsorted(thresholds, y, side="left").astype(np.int64)
    decisions = np.empty(len(y), dtype=np.int64)
    previous = 0
    for n, value in enumerate(y):
        previous = int(np.searchsorted(thresholds, value - alpha * levels[previous], side="left"))
        decisions[n] = previous
    return decisions


def viterbi(y, alpha, tx_levels=UNIFORM_LEVELS):
    """Return the unbounded-traceback Viterbi decisions on the 1+alpha*D target."""
    levels, _ = level_values(alpha, tx_levels)
    refs = levels[:, None] + alpha * levels[None, :]
    count = len(y)
    metric = np.zeros(4)
    pred = np.empty((count, 4), dtype=np.int8)
    for n in range(count):
        cand = metric[None, :] + (y[n] - refs) ** 2
        pred[n] = np.argmin(cand, axis=1)
        metric = cand[np.arange(4), pred[n]]
    state = int(np.argmin(metric))
    decisions = np.empty(count, dtype=np.int64)
    for n in range(count - 1, -1, -1):
        decisions[n] = state
        state = int(pred[n, state])
    return decisions


def gray_bits(decisions, precode=False):
    """Return the output bits of level decisions, MSB first, as the output unit forms them."""
    symbols = np.asarray(decisions, dtype=np.int64)
    if precode:
        previous = np.concatenate([[0], symbols[:-1]])
        symbols = (symbols + previous) % 4
    gray = np.array([0b00, 0b01, 0b11, 0b10])[symbols]
    bits = np.empty(2 * len(symbols), dtype=np.uint8)
    bits[0::2] = gray >> 1
    bits[1::2] = gray & 1
    return bits


def run(cfg, symbols=2_000_000, alpha=0.0, mlse=False, taps=None, phase_ui=0.0, chunk=250_000, rx_levels=None,
        fast=False):
    """Run the float receiver at ideal timing and return its pre-FEC error counts.

    The receiver's levels are the transmitted ones unless rx_levels is given. With fast set the
    detectors run block by block (slicer_blocks, viterbi_blocks).
    """
    levels = cfg.tx_levels if rx_levels is None else rx_levels
    if taps is None:
        taps = design_taps(cfg, alpha, phase_ui, rx_levels=levels)
    bit_errors = 0
    symbol_errors = 0
    done = 0
    guard = 64
    while done < symbols:
        count = min(chunk, symbols - done)
        start = max(done - guard, 0)
        samples, tx, channel = ideal_samples(cfg, count + (done - start) + guard, phase_ui, start,
                                             noise_seed=cfg.seed + 7919 + done)
        y = regressor(samples) @ taps
        if fast:
            decided = viterbi_blocks(y, alpha, levels) if mlse else slicer_blocks(y, alpha, levels)
        else:
            decided = viterbi(y, alpha, levels) if mlse else slicer(y, alpha, levels)
        keep = slice(done - start, done - start + count)
        rx_bits = gray_bits(decided, cfg.precode)[2 * keep.start: 2 * keep.stop]
        tx_bits = channel.source.bits[2 * (start + keep.start): 2 * (start + keep.stop)]
        bit_errors += int(np.count_nonzero(rx_bits != tx_bits))
        symbol_errors += int(np.count_nonzero(decided[keep] != tx[keep]))
        done += count
    return FloatResult(cfg.snr_db, symbols, bit_errors, symbol_errors)


def snr_for_ber(cfg, goal=1e-4, alpha=0.0, mlse=False, symbols=1_000_000, low=12.0, high=32.0, steps=7,
                phase_ui=0.0, fast=False):
    """Return the SNR in dB at which the float receiver's pre-FEC BER is about goal."""
    log_goal = np.log10(goal)
    points = []
    for _ in range(steps):
        middle = 0.5 * (low + high)
        result = run(replace(cfg, snr_db=middle), symbols, alpha, mlse, phase_ui=phase_ui, fast=fast)
        ber = max(result.ber, 0.5 / (2 * symbols))
        points.append((middle, np.log10(ber)))
        if ber > goal:
            low = middle
        else:
            high = middle

    # interpolate between the two nearest points on either side
    points.sort()
    above = [p for p in points if p[1] > log_goal]
    below = [p for p in points if p[1] <= log_goal]
    if not above or not below:
        return 0.5 * (low + high)
    (s1, b1), (s2, b2) = above[-1], below[0]
    if b1 == b2:
        return s1
    return s1 + (log_goal - b1) * (s2 - s1) / (b2 - b1)


def equalizer_mse(cfg, alpha, count=100000):
    """Return the MSE in y units squared of MMSE taps for the 1+alpha*D target."""
    samples, symbols, _ = ideal_samples(cfg, count, noise_seed=cfg.seed + 104729)
    rows = regressor(samples)[64:-64]
    goal = target(symbols, alpha, cfg.tx_levels)[64:-64]
    taps, *_ = np.linalg.lstsq(rows, goal, rcond=None)
    return float(np.mean((rows @ taps - goal) ** 2))


def mmse_alpha(cfg, alpha_max=48, count=100000):
    """Return the alpha (in 1/64) on the register grid whose MMSE equalizer has the least MSE.

    Levels and taps scale together, so fixed levels with a free main tap give the same
    optimum as the anchored main tap with adapted levels.
    """
    grid = range(0, alpha_max + 1, 4)
    errors = {a: equalizer_mse(cfg, a / 64.0, count) for a in grid}
    return min(errors, key=errors.get)


def slicer_blocks(y, alpha=0.0, tx_levels=UNIFORM_LEVELS, block=2048):
    """Return the same decisions as slicer(), formed block by block from the per-symbol decision maps."""
    y = np.asarray(y, dtype=np.float64)
    count = len(y)
    levels, _ = level_values(alpha, tx_levels)
    thresholds = thresholds_of(levels)

    # decision of every symbol for each previous decision
    maps = np.stack([np.searchsorted(thresholds, y - alpha * levels[p], side="left") for p in range(4)], axis=1)
    blocks = -(-count // block)
    maps = np.concatenate([maps, np.tile(np.arange(4), (blocks * block - count, 1))]).reshape(blocks, block, 4)

    # compose each block's maps, then carry the last decision from block to block
    rows = np.arange(blocks)[:, None]
    through = np.tile(np.arange(4), (blocks, 1))
    for n in range(block):
        through = maps[rows, n, through]
    entry = np.zeros(blocks, dtype=np.int64)
    for b in range(1, blocks):
        entry[b] = through[b - 1, entry[b - 1]]

    # decide every block from its entry
    decisions = np.empty((blocks, block), dtype=np.int64)
    state = entry
    index = np.arange(blocks)
    for n in range(block):
        state = maps[index, n, state]
        decisions[:, n] = state
    return decisions.reshape(-1)[:count]


def viterbi_blocks(y, alpha, tx_levels=UNIFORM_LEVELS, block=4096, overlap=128):
    """Return Viterbi decisions on the 1+alpha*D target, block by block with overlap on both sides.

    Every block runs its trellis over overlap symbols before and after the ones it decides,
    which matches viterbi() except on rare events longer than the overlap.
    """
    y = np.asarray(y, dtype=np.float64)
    count = len(y)
    levels, _ = level_values(alpha, tx_levels)
    refs = levels[:, None] + alpha * levels[None, :]
    blocks = -(-count // block)
    padded = np.concatenate([np.full(overlap, y[0]), y, np.full(blocks * block - count + overlap, y[-1])])
    span = block + 2 * overlap
    starts = np.arange(blocks) * block
    windows = padded[starts[:, None] + np.arange(span)[None, :]]

    # forward pass, all blocks at once
    metric = np.zeros((blocks, 4))
    pred = np.empty((span, blocks, 4), dtype=np.int8)
    for n in range(span):
        cand = metric[:, None, :] + (windows[:, n, None, None] - refs[None, :, :]) ** 2
        pred[n] = np.argmin(cand, axis=2)
        metric = np.take_along_axis(cand, pred[n][:, :, None].astype(np.int64), axis=2)[:, :, 0]

    # trace back from the best end state of each block
    state = np.argmin(metric, axis=1)
    decided = np.empty((blocks, span), dtype=np.int64)
    index = np.arange(blocks)
    for n in range(span - 1, -1, -1):
        decided[:, n] = state
        state = pred[n, index, state].astype(np.int64)
    return decided[:, overlap:overlap + block].reshape(-1)[:count]
