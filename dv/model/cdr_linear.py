"""Linearized CDR loop and detector gain"""

from dataclasses import dataclass, replace

import numpy as np

from model.cdr import CdrLoop
from model.channel import Channel

CLOCK_HZ = 368.9e6
BLOCK_DELAY = 15
FREQ_ONE = 1 << 16
STEP_MAX = 6 * FREQ_ONE
PHASE_MOD = 1 << 23


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(value, low, high)


@dataclass
class DetectorTables:
    """Level tables of the default bank with optional alpha and tau."""

    levels: tuple = (-48, -16, 16, 48)
    alpha: int = 0
    tau: int = 0

    def build(self):
        level = np.array(self.levels, dtype=np.int64)
        alpha_level = (self.alpha * level + 32) >> 6
        thresholds = np.array([(level[j] + level[j + 1]) >> 1 for j in range(3)])
        ref = level[:, None] + alpha_level[None, :]
        spec = thresholds[:, None] + alpha_level[None, :]
        tau_level = sat((self.tau * level + 32) >> 6, 8)
        return ref, spec, tau_level, level


class SimpleFront:
    """Approximate fixed-point FFE, DFE and detector used for loop design."""

    def __init__(self, taps, tables=None, n_lanes=144):
        self.taps = np.asarray(taps, dtype=np.int64)
        self.ref, self.spec, self.tau_level, self.level = (tables or DetectorTables()).build()
        self.n_lanes = n_lanes
        self.history = np.zeros(2 * n_lanes, dtype=np.int64)
        self.carry_d = 0
        self.carry_e = 0

    def detect(self, samples):
        """Return P, NTR and the decisions of the word one word behind the input."""
        x = sat(2 * np.asarray(samples, dtype=np.int64), 7)
        stream = np.concatenate([self.history, x])
        self.history = stream[-2 * self.n_lanes:]
        n = self.n_lanes
        start = n
        acc = np.zeros(n, dtype=np.int64)
        for k, tap in enumerate(self.taps):
            if tap:
                acc += tap * stream[start + 4 - k: start + 4 - k + n]
        y = sat((acc + 64) >> 7, 8)

        # decide serially through the lanes on the speculative thresholds
        d = np.empty(n, dtype=np.int64)
        previous = self.carry_d
        if np.all(self.spec[:, 0] == self.spec[:, 1]):
            d[:] = (y[:, None] > self.spec[None, :, 0]).sum(axis=1)
            prev = np.concatenate([[previous], d[:-1]])
        else:
            for i in range(n):
                previous = int((y[i] > self.spec[:, previous]).sum())
                d[i] = previous
            prev = np.concatenate([[self.carry_d], d[:-1]])
        e = sat(y - self.ref[d, prev], 8)

        # form the Mueller-Muller terms
        e_prev = np.concatenate([[self.carry_e], e[:-1]])
        transition = d != prev
        p = np.where(transition, (self.tau_level[d] - e_prev) * self.level[d], 0)
        self.carry_d = int(d[-1])
        self.carry_e = int(e[-1])
        return int(p.sum()), int(transition.sum()), d, e


def s_curve(cfg, taps, tables=None, offsets=np.arange(-64, 65, 4), words=60):
    """Return the mean detector output per word against a fixed phase offset in steps."""
    means = []
    for offset in offsets:
        channel = Channel(replace(cfg, ppm=0.0, sj_amp_ui=0.0))
        front = SimpleFront(taps, tables, cfg.n_lanes)
        total = 0
        for cycle in range(words + 2):
            p, _, _, _ = front.detect(channel.word(int(offset) % 128))
            if cycle >= 2:
                total += p
        means.append(total / words)
    return np.asarray(offsets), np.asarray(means)


def detector_gain(cfg, taps, tables=None, span=8, words=200):
    """Return the detector slope in P per step per word around the lock point."""
    offsets, means = s_curve(cfg, taps, tables, np.arange(-span, span + 1, 2), words)
    slope = np.polyfit(offsets, means, 1)[0]
    return -slope


@dataclass
class LinearLoop:
    """Small-signal loop of the spec's filter with the whole loop latency."""

    kd: float
    kp_shift: int
    ki_shift: int
    block_delay: int = BLOCK_DELAY
    code_delay: int = 2

    @property
    def kp(self):
        return self.kd / (1 << self.kp_shift) / FREQ_ONE

    @property
    def ki(self):
        return self.kd / (1 << self.ki_shift) / FREQ_ONE

    def forward(self, z):
        """Return G(z), the gain from detector phase error to the code phase."""
        lag = 1.0 / z
        return self.kd / FREQ_ONE * lag ** self.block_delay * (
            2.0 ** -self.kp_shift + 2.0 ** -self.ki_shift * lag / (1 - lag)) / (1 - lag)

    def transfer(self, freq_hz, clock_hz=CLOCK_HZ):
        """Return the jitter transfer from the channel phase to the code phase."""
        z = np.exp(2j * np.pi * np.asarray(freq_hz, dtype=float) / clock_hz)
        g = self.forward(z)
        return g / (1 + z ** -self.code_delay * g)

    def transfer_db(self, freq_hz, clock_hz=CLOCK_HZ):
        return 20 * np.log10(np.abs(self.transfer(freq_hz, clock_hz)))

    def open_loop(self, freq_hz, clock_hz=CLOCK_HZ):
        z = np.exp(2j * np.pi * np.asarray(freq_hz, dtype=float) / clock_hz)
        return z ** -self.code_delay * self.forward(z)

    def margins(self, clock_hz=CLOCK_HZ):
        """Return the crossover frequency in Hz, the phase margin in degrees and the peaking in dB."""
        freqs = np.logspace(2, np.log10(clock_hz / 2.2), 4000)
        loop = self.open_loop(freqs, clock_hz)
        crossing = np.nonzero(np.abs(loop) < 1.0)[0]
        if len(crossing) == 0:
            return None, -180.0, np.inf
        index = crossing[0]
        margin = 180.0 + np.degrees(np.angle(loop[index]))
        peaking = float(np.max(self.transfer_db(freqs, clock_hz)))
        return freqs[index], margin, peaking

    def stable(self):
        """Return True when every closed-loop pole lies inside the unit circle."""
        kp = 2.0 ** -self.kp_shift * self.kd / FREQ_ONE
        ki = 2.0 ** -self.ki_shift * self.kd / FREQ_ONE
        # denominator (1 - z^-1)^2 + z^-(D) (kp (1 - z^-1) + ki z^-1), D = block + code delay
        delay = self.block_delay + self.code_delay
        poly = np.zeros(delay + 2)
        poly[0] += 1.0
        poly[1] += -2.0
        poly[2] += 1.0
        poly[delay] += kp
        poly[delay + 1] += ki - kp
        return bool(np.all(np.abs(np.roots(poly)) < 1.0))


def fit_tone(values, freq_hz, clock_hz=CLOCK_HZ):
    """Return the complex amplitude of a tone in a series sampled once per cycle, after removing a ramp."""
    cycles = np.arange(len(values), dtype=float)
    omega = 2 * np.pi * freq_hz / clock_hz
    basis = np.column_stack([np.cos(omega * cycles), np.sin(omega * cycles), np.ones_like(cycles), cycles])
    coef, *_ = np.linalg.lstsq(basis, np.asarray(values, dtype=float), rcond=None)
    return coef[0] - 1j * coef[1]


class LoopFilter:
    """The loop filter and lock detector of the specification, in the tracking form.

    The loop runs with acquisition off, because SimpleFront forms only the tracking form;
    the acquisition is measured on the cycle-accurate top model.
    """

    def __init__(self, n_lanes=144, kp_shift=0, ki_shift=6, tr_min=16, freq_limit=0x040000,
                 lock_window=7, lock_count=3, loss_count=4, lock_min_words=64, lock_freq_thr=8192,
                 lock_e_thr=12, lock_e_max=2048):
        self.n_lanes = n_lanes
        self.tr_min = tr_min
        self.lock_e_thr = lock_e_thr
        self.cfg = {"cdr_enable": 1, "cdr_acq_enable": 0, "cdr_kp_shift": kp_shift, "cdr_ki_shift": ki_shift,
                    "cdr_tr_min": tr_min, "cdr_freq_limit": freq_limit, "cdr_sweep_step": 0,
                    "cdr_sweep_limit": freq_limit, "capture_frac": 0, "form_count": 1, "capture_timeout": 0,
                    "relock_timeout": 0, "lock_window": lock_window, "lock_count": lock_count,
                    "loss_count": loss_count, "lock_min_words": lock_min_words, "lock_freq_thr": lock_freq_thr,
                    "lock_e_max": lock_e_max}
        self.loop = CdrLoop()
        self.phase = 0

    @property
    def freq(self):
        return self.loop.freq

    @property
    def captured(self):
        return self.loop.captured

    @property
    def lock(self):
        return self.loop.lock

    def update(self, ntr, p, ne):
        """Apply one word of the detector at the end of its cycle and return inc."""
        self.loop.filter(p, ntr, ne, True, self.cfg, True)
        return self.loop.inc


def acquire(cfg, taps, tables=None, cycles=13889, filter_args=None, trace=None):
    """Run the channel against the loop filter and return the code trace, lock cycle and channel."""
    channel = Channel(cfg)
    front = SimpleFront(taps, tables, cfg.n_lanes)
    loop = LoopFilter(n_lanes=cfg.n_lanes, **(filter_args or {}))
    pending = [0] * 13
    codes = np.zeros(cycles, dtype=np.int64)
    lock_cycle = None
    capture_cycle = None
    e_thr = loop.lock_e_thr
    for cycle in range(cycles):
        code = (loop.phase >> 16) & 0x7F
        codes[cycle] = code
        word = channel.word(code)

        # treat the detector output as arriving after the block's pipeline delay
        p, ntr, d, e = front.detect(word)
        ne = int(np.count_nonzero(np.abs(e) > e_thr))
        inc = loop.update(ntr, p, ne)
        pending.append(inc)
        loop.phase = (loop.phase + pending.pop(0)) % PHASE_MOD
        if trace is not None:
            trace.append((cycle, loop.freq, loop.captured, loop.lock, p))
        if loop.captured and capture_cycle is None:
            capture_cycle = cycle
        if loop.lock and lock_cycle is None:
            lock_cycle = cycle
    return codes, capture_cycle, lock_cycle, channel, loop


def phase_error(channel, start):
    """Return the sampling phase minus the ideal tracking phase, in steps, from a cycle on."""
    phases = np.asarray(channel.sample_phase[start:], dtype=float)
    cycles = np.arange(start, start + len(phases))
    ideal = np.array([channel.ideal_phase_steps(c) for c in cycles])
    return phases - ideal
