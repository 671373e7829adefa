"""Closed-loop PAM4 channel"""

from collections import deque
from dataclasses import dataclass, field, replace

import numpy as np
from scipy.optimize import brentq

BAUD_HZ = 53.125e9
GRAY_TO_LEVEL = {0b00: 0, 0b01: 1, 0b11: 2, 0b10: 3}
LEVEL_TO_GRAY = {v: k for k, v in GRAY_TO_LEVEL.items()}
STEPS_PER_UI = 128
ADC_MIN = -32
ADC_MAX = 31
UNIFORM_LEVELS = (-3.0, -1.0, 1.0, 3.0)


@dataclass
class PulseShape:
    """Raised-cosine pulse through a two-pole low-pass, peak at t = 0."""

    rolloff: float = 0.6
    pole1_ui: float = 0.55
    pole2_ui: float = 0.25
    reflection: float = 0.0
    reflection_ui: float = 9.0
    oversample: int = 256
    pre_ui: int = 8
    post_ui: int = 32
    ctle_peaking_db: float = None
    ctle_pole1_baud: float = 0.4
    ctle_pole2_baud: float = 1.0

    def sampled(self):
        """Return the grid in UI and the pulse on it, normalized to a peak of 1."""
        grid, pulse = self.channel_only()
        if self.ctle_peaking_db:
            pulse = apply_ctle(pulse, self.oversample, self.ctle_peaking_db, self.ctle_pole1_baud,
                               self.ctle_pole2_baud)
        return centre(grid, pulse)

    def channel_only(self):
        """Return the grid in UI and the pulse before the CTLE, not yet centred."""
        over = self.oversample
        grid = np.arange(-(self.pre_ui + 8) * over, (self.post_ui + 8) * over + 1) / over

        # form the transmit pulse
        t = grid
        denom = 1.0 - (2.0 * self.rolloff * t) ** 2
        safe = np.abs(denom) > 1e-9
        pulse = np.where(safe, np.sinc(t) * np.cos(np.pi * self.rolloff * t) / np.where(safe, denom, 1.0),
                         np.pi / 4 * np.sinc(1.0 / (2.0 * self.rolloff)))

        # apply the two poles and the reflection
        for pole in (self.pole1_ui, self.pole2_ui):
            if pole > 0:
                taps = np.exp(-np.arange(0, 12 * pole * over) / (pole * over))
                pulse = np.convolve(pulse, taps / taps.sum())[: len(grid)]
        if self.reflection:
            shift = int(round(self.reflection_ui * over))
            pulse = pulse + self.reflection * np.concatenate([np.zeros(shift), pulse[:-shift]])
        return grid, pulse


def centre(grid, pulse):
    """Move the peak to t = 0 and normalize it to 1."""
    peak = int(np.argmax(pulse))
    return grid - grid[peak], pulse / pulse[peak]


def ctle_peaking(zero, pole1, pole2):
    """Return the peak of |H(f)| / H(0) in dB of a CTLE with one zero and two poles (in units of the baud)."""
    a, b, c = zero ** -2.0, pole1 ** -2.0, pole2 ** -2.0
    if a <= b + c:
        return 0.0

    # |H|^2 = (1 + a u) / ((1 + b u)(1 + c u)) with u = f^2 peaks at the root of a b c u^2 + 2 b c u = a - b - c
    u = (-b * c + np.sqrt((b * c) ** 2 + a * b * c * (a - b - c))) / (a * b * c)
    return 10.0 * np.log10((1.0 + a * u) / ((1.0 + b * u) * (1.0 + c * u)))


def ctle_zero(peaking_db, pole1, pole2):
    """Return the zero frequency in units of the baud that gives the CTLE the stated peaking."""
    flat = 1.0 / np.sqrt(pole1 ** -2.0 + pole2 ** -2.0)
    return brentq(lambda zero: ctle_peaking(zero, pole1, pole2) - peaking_db, flat * 1e-4, flat * (1 - 1e-12),
                  xtol=1e-14)


def apply_ctle(pulse, over, peaking_db, pole1=0.4, pole2=1.0):
    """Filter a pulse sampled at over points per UI by the CTLE with unit DC gain."""
    zero = ctle_zero(peaking_db, pole1, pole2)
    size = 1 << int(np.ceil(np.log2(2 * len(pulse))))
    freq = np.fft.rfftfreq(size, d=1.0 / over)
    response = (1.0 + 1j * freq / zero) / ((1.0 + 1j * freq / pole1) * (1.0 + 1j * freq / pole2))
    return np.fft.irfft(np.fft.rfft(pulse, size) * response, size)[: len(pulse)]


def residual_distortion(grid, pulse, over, pre=8, post=32):
    """Return the least peak distortion outside cursors 0 and +1 over the sampling phase.

    The result is the sum of |h(k)| over k = -pre .. post-1 without k = 0 and +1, over h(0),
    with its phase in UI from the pulse peak and the cursors h(-2) .. h(+4) over h(0) there.
    """
    peak = int(np.argmax(pulse))
    offsets = np.arange(-over // 2, over // 2)
    index = peak + offsets[:, None] + over * np.arange(-pre, post)[None, :]
    cursors = pulse[index]
    main = cursors[:, pre]
    ratio = (np.abs(cursors).sum(axis=1) - np.abs(main) - np.abs(cursors[:, pre + 1])) / main
    best = int(np.argmin(ratio))
    return float(ratio[best]), offsets[best] / over, cursors[best, pre - 2: pre + 5] / main[best]


def rule_peaking(shape, step_db=0.1, top_db=20.0):
    """Return the CTLE peaking on a grid of step_db that gives the least residual distortion, and that distortion."""
    grid, raw = replace(shape, ctle_peaking_db=None).channel_only()
    best = (np.inf, 0.0)
    for peaking in np.arange(0.0, top_db + step_db / 2, step_db):
        pulse = apply_ctle(raw, shape.oversample, peaking, shape.ctle_pole1_baud, shape.ctle_pole2_baud) \
            if peaking else raw
        distortion = residual_distortion(grid, pulse, shape.oversample, shape.pre_ui, shape.post_ui)[0]
        if distortion < best[0]:
            best = (distortion, round(float(peaking), 6))
    return best[1], best[0]


def matched_amplitude(raw_shape, raw_amplitude, shape):
    """Return the amplitude that gives shape the received power of raw_shape at raw_amplitude."""
    power = [float(np.sum(Pulse(s).cursors() ** 2)) for s in (raw_shape, shape)]
    return raw_amplitude * np.sqrt(power[0] / power[1])


class Pulse:
    """Pulse table for fast evaluation at h(frac + k) for k = -pre .. post-1."""

    def __init__(self, shape=None):
        self.shape = shape or PulseShape()
        grid, values = self.shape.sampled()
        self.grid = grid
        self.values = values
        self.pre = self.shape.pre_ui
        self.post = self.shape.post_ui
        over = self.shape.oversample
        self.over = over
        offsets = np.arange(-self.pre, self.post)
        self.offsets = offsets
        fracs = np.arange(over + 1) / over
        self.table = np.interp(fracs[:, None] + offsets[None, :], grid, values, left=0.0, right=0.0)

    def at(self, times):
        """Evaluate the pulse at arbitrary times in UI."""
        return np.interp(times, self.grid, self.values, left=0.0, right=0.0)

    def cursors(self, phase_ui=0.0):
        """Return h(phase + k) for k = -pre .. post-1."""
        return self.at(phase_ui + np.arange(-self.pre, self.post))

    def rows(self, frac):
        """Return the interpolated table rows for fractional positions in [0, 1)."""
        pos = frac * self.over
        index = np.minimum(np.floor(pos).astype(np.int64), self.over - 1)
        weight = (pos - index)[:, None]
        return self.table[index] * (1.0 - weight) + self.table[index + 1] * weight


class SymbolSource:
    """Transmit symbols with Gray mapping and the optional 1/(1+D) mod-4 precoder."""

    def __init__(self, seed=1, prbs=False, precode=False, block=1 << 16, pattern=None):
        self.rng = np.random.default_rng(seed)
        self.prbs = prbs
        self.precode = precode
        self.block = block
        self.pattern = pattern
        self.prbs_state = np.ones(31, dtype=np.uint8)
        self.last_symbol = 0
        self.bits = np.zeros(0, dtype=np.uint8)
        self.symbols = np.zeros(0, dtype=np.int8)

    def _prbs_bits(self, count):
        bits = np.empty(count + 31, dtype=np.uint8)
        bits[:31] = self.prbs_state
        for start in range(31, count + 31, 28):
            stop = min(start + 28, count + 31)
            bits[start:stop] = bits[start - 28:stop - 28] ^ bits[start - 31:stop - 31]
        self.prbs_state = bits[-31:].copy()
        return bits[31:]

    def _extend(self):
        count = self.block
        if self.pattern is not None:
            gray = np.resize(np.asarray(self.pattern, dtype=np.int64), count)
            bits = np.empty(2 * count, dtype=np.uint8)
            bits[0::2] = (gray >> 1) & 1
            bits[1::2] = gray & 1
        elif self.prbs:
            bits = self._prbs_bits(2 * count)
        else:
            bits = self.rng.integers(0, 2, 2 * count, dtype=np.uint8)

        # map Gray pairs to levels, MSB first
        pair = (bits[0::2].astype(np.int64) << 1) | bits[1::2]
        gray_level = np.array([0, 1, 3, 2])[pair]

        # undo the receiver's (d[n] + d[n-1]) mod 4
        if self.precode:
            symbols = np.empty(count, dtype=np.int64)
            last = self.last_symbol
            for n in range(count):
                last = (gray_level[n] - last) % 4
                symbols[n] = last
            self.last_symbol = last
        else:
            symbols = gray_level
            self.last_symbol = int(symbols[-1])
        self.bits = np.concatenate([self.bits, bits])
        self.symbols = np.concatenate([self.symbols, symbols.astype(np.int8)])

    def levels(self, stop):
        """Return the level indices 0..3 of symbols 0 .. stop-1."""
        while len(self.symbols) < stop:
            self._extend()
        return self.symbols[:stop]


@dataclass
class ChannelConfig:
    n_lanes: int = 144
    seed: int = 1
    shape: PulseShape = field(default_factory=PulseShape)
    amplitude: float = 6.0
    snr_db: float = None
    ppm: float = 0.0
    sj_amp_ui: float = 0.0
    sj_freq_hz: float = 0.0
    phase0_ui: float = 0.0
    code_delay: int = 2
    gain_db_per_code: float = 0.25
    gain_code_centre: int = 32
    dc_offset: float = 0.0
    lane_offset: np.ndarray = None
    lane_gain: np.ndarray = None
    lane_skew_ui: np.ndarray = None
    saturation_bursts: tuple = ()
    full_scale_rate: float = 0.0
    skew_trim_ui_per_lsb: float = 0.0
    skew_trim_delay: int = 8
    prbs: bool = False
    precode: bool = False
    pattern: tuple = None
    quantize: bool = True
    clock_hz: float = 368.9e6
    tx_levels: tuple = UNIFORM_LEVELS


class Channel:
    """Resamples the pulse response at the phase chosen by the DUT's interpolator code."""

    def __init__(self, config=None, **overrides):
        cfg = config or ChannelConfig()
        for key, value in overrides.items():
            setattr(cfg, key, value)
        self.cfg = cfg
        self.n_lanes = cfg.n_lanes
        self.pulse = Pulse(cfg.shape)
        self.source = SymbolSource(seed=cfg.seed, prbs=cfg.prbs, precode=cfg.precode, pattern=cfg.pattern)
        self.noise_rng = np.random.default_rng(cfg.seed + 7919)
        lanes = np.arange(cfg.n_lanes)
        self.lane_offset = np.zeros(cfg.n_lanes) if cfg.lane_offset is None else np.asarray(cfg.lane_offset, float)
        self.lane_gain = np.ones(cfg.n_lanes) if cfg.lane_gain is None else np.asarray(cfg.lane_gain, float)
        self.lane_skew = np.zeros(cfg.n_lanes) if cfg.lane_skew_ui is None else np.asarray(cfg.lane_skew_ui, float)
        self.lanes = lanes
        self.skew_trim = np.zeros(cfg.n_lanes)
        self.skew_pending = deque()
        self.spike_rng = np.random.default_rng(cfg.seed + 15485863)

        self.tx_levels = np.asarray(cfg.tx_levels, dtype=np.float64)

        # set the noise from the received signal power at the centre gain code
        symbol_power = float(np.mean(self.tx_levels ** 2))
        signal_power = symbol_power * cfg.amplitude ** 2 * float(np.sum(self.pulse.cursors() ** 2))
        self.noise_sigma = 0.0 if cfg.snr_db is None else np.sqrt(signal_power / 10 ** (cfg.snr_db / 10))

        self.cycle = 0
        self.last_code = None
        self.phase_steps = 0.0
        self.phase_history = deque([0.0] * (cfg.code_delay + 1), maxlen=cfg.code_delay + 1)
        self.sample_phase = []
        self.records = []

    @property
    def epsilon(self):
        return self.cfg.ppm * 1e-6

    def ideal_phase_steps(self, cycle):
        """Return the interpolator phase in steps that tracks the transmitter at a word, less phase0.

        sample_times scales the interpolator phase by (1 + epsilon) with the symbol index, so the phase
        that holds a sample on its symbol is the offset and jitter terms over (1 + epsilon). Without the
        division the ideal phase would drift from the held one by 128 * epsilon**2 steps per UI."""
        times = cycle * self.n_lanes
        jitter = self.cfg.sj_amp_ui * np.sin(2 * np.pi * self.cfg.sj_freq_hz / BAUD_HZ * times)
        return STEPS_PER_UI * (jitter - self.epsilon * times) / (1.0 + self.epsilon)

    def sample_times(self, cycle, phase_steps):
        """Return the transmitter-time positions of the word's samples in UI."""
        j = cycle * self.n_lanes + self.lanes
        skew = self.lane_skew - self.skew_trim
        local = (j + phase_steps / STEPS_PER_UI + skew) * (1.0 + self.epsilon) + self.cfg.phase0_ui
        if self.cfg.sj_amp_ui:
            local = local - self.cfg.sj_amp_ui * np.sin(2 * np.pi * self.cfg.sj_freq_hz / BAUD_HZ * j)
        return local

    def analog(self, times):
        """Return the noiseless channel output at the given times, in ADC LSB before the AFE gain."""
        base = np.floor(times).astype(np.int64)
        frac = times - base
        rows = self.pulse.rows(frac)
        stop = int(base.max()) + self.pulse.pre + 1
        levels = self.source.levels(stop)
        index = base[:, None] - self.pulse.offsets[None, :]
        if index.min() >= 0:
            symbols = self.tx_levels[levels[index]]
        else:
            symbols = np.where(index >= 0, self.tx_levels[levels[np.clip(index, 0, None)]], 0.0)
        return self.cfg.amplitude * np.sum(rows * symbols, axis=1)

    def unwrap(self, pi_code):
        """Advance the unwrapped interpolator phase by the step to the code seen this cycle."""
        if self.last_code is None:
            self.phase_steps = float(pi_code)
            self.phase_history.extend([self.phase_steps] * self.cfg.code_delay)
        else:
            step = ((pi_code - self.last_code + 64) % 128) - 64
            self.phase_steps += step
        self.last_code = pi_code
        self.phase_history.append(self.phase_steps)

    def follow_skew(self, estimate):
        """Integrate adc_skew_est into the sub-ADC timing trims after the trim delay."""
        self.skew_pending.append(np.asarray(estimate, dtype=float))
        if len(self.skew_pending) > self.cfg.skew_trim_delay:
            self.skew_trim += self.cfg.skew_trim_ui_per_lsb * self.skew_pending.popleft()

    def residual_skew(self):
        """Sub-ADC timing error left after the trims, in UI, less a part common to every lane.

        The interpolator moves once per word, so under a frequency offset sub-ADC i also samples
        epsilon * i UI away from its symbol, and a trim that follows adc_skew_est takes this ramp
        out with the skew.
        """
        return (self.lane_skew - self.skew_trim) * (1.0 + self.epsilon) + self.epsilon * self.lanes

    def word(self, pi_code, afe_gain_code=32, skew_estimate=None):
        """Return the ADC word of this cycle given the codes on the DUT's ports during it."""
        cfg = self.cfg
        if skew_estimate is not None and cfg.skew_trim_ui_per_lsb:
            self.follow_skew(skew_estimate)
        self.unwrap(int(pi_code))
        phase = self.phase_history[0]
        times = self.sample_times(self.cycle, phase)
        signal = self.analog(times)
        if self.noise_sigma:
            signal = signal + self.noise_rng.normal(0.0, self.noise_sigma, self.n_lanes)

        # apply the AFE gain, bursts and per-sub-ADC errors
        gain = 10 ** ((afe_gain_code - cfg.gain_code_centre) * cfg.gain_db_per_code / 20)
        for start, length, factor in cfg.saturation_bursts:
            if start <= self.cycle < start + length:
                gain *= factor
        analog = (signal * gain + cfg.dc_offset) * self.lane_gain + self.lane_offset

        # drive isolated samples to either rail
        if cfg.full_scale_rate:
            spikes = self.spike_rng.random(self.n_lanes) < cfg.full_scale_rate
            rails = np.where(self.spike_rng.random(self.n_lanes) < 0.5, ADC_MIN, ADC_MAX)
            analog = np.where(spikes, rails, analog)

        self.sample_phase.append(phase)
        self.cycle += 1
        if not cfg.quantize:
            return analog
        return np.clip(np.floor(analog + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)

    def tx_bits(self, start_symbol, count):
        """Return the Gray bits of symbols start .. start+count-1 in out_data order."""
        self.source.levels(start_symbol + count + 1)
        return self.source.bits[2 * start_symbol: 2 * (start_symbol + count)]

    def sweep_word(self, cycle, phase_steps):
        """Return an open-loop word sampled at a fixed phase, without advancing the channel."""
        times = self.sample_times(cycle, phase_steps)
        signal = self.analog(times)
        if self.noise_sigma:
            signal = signal + self.noise_rng.normal(0.0, self.noise_sigma, self.n_lanes)
        return signal


def random_mismatch(n_lanes, seed, offset_lsb=3.0, gain=0.05, skew_ui=0.03):
    """Return uniform random per-sub-ADC offsets, gains and skews up to the given sizes."""
    rng = np.random.default_rng(seed)
    offset = rng.uniform(-offset_lsb, offset_lsb, n_lanes)
    gains = 1.0 + rng.uniform(-gain, gain, n_lanes)
    skew = rng.uniform(-skew_ui, skew_ui, n_lanes)
    return offset, gains, skew


def pack_word(samples, width=6):
    """Pack lane samples into an integer, lane 0 at the least significant bits."""
    mask = (1 << width) - 1
    value = 0
    for lane, sample in enumerate(np.asarray(samples, dtype=np.int64).tolist()):
        value |= (sample & mask) << (width * lane)
    return value


def unpack_bits(value, count):
    """Return the bits of an integer as an array, bit 0 first."""
    raw = np.frombuffer(int(value).to_bytes((count + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count]


# Long-reach profile: a slower channel whose post-cursor the 1+alpha*D target keeps
LONG_REACH_SHAPE = PulseShape(pole1_ui=1.6, pole2_ui=0.4)
LONG_REACH_AMPLITUDE = 4.5

# Optical eye: both outer eyes 20% smaller than the inner eye, peaks at -3 and +3
OPTICAL_LEVELS = (-3.0, -15.0 / 13.0, 15.0 / 13.0, 3.0)

# Testbench profile of the top-level tests
TESTBENCH_SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)
TESTBENCH_AMPLITUDE = 5.5

# Profiles behind a CTLE
# The peaking is rule_peaking() of the raw profile and the amplitude is matched_amplitude() to 0.1,
# so the ADC sees the power of the raw profile. The optical profile is the testbench pulse with
# OPTICAL_LEVELS, so it takes the testbench CTLE.
TESTBENCH_CTLE_SHAPE = replace(TESTBENCH_SHAPE, ctle_peaking_db=5.8)
TESTBENCH_CTLE_AMPLITUDE = 6.0
LONG_REACH_CTLE_SHAPE = replace(LONG_REACH_SHAPE, ctle_peaking_db=9.5)
LONG_REACH_CTLE_AMPLITUDE = 5.5
OPTICAL_CTLE_SHAPE = TESTBENCH_CTLE_SHAPE
OPTICAL_CTLE_AMPLITUDE = TESTBENCH_CTLE_AMPLITUDE
