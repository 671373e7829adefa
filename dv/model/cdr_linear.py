"""Linearized CDR loop and detector gain"""

from dataclasses import dataclass, replace

import numpy as np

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
    """The spec's loop filter, capture and lock detector in integers."""

    def __init__(self, n_lanes=144, kp_shift=2, ki_shift=10, tr_min=16, freq_limit=0x040000,
                 sweep_step=40, sweep_limit=0x03D000, acq_enable=True, lock_window=8, lock_count=4,
                 loss_count=4, lock_min_words=64, lock_pd_thr=4096, lock_freq_thr=8192, lock_e_thr=24,
                 lock_e_max=256):
        self.__dict__.update(locals())
        del self.__dict__["self"]
        self.freq = 0
        self.dir = 0
        self.phase = 0
        self.captured = False
        self.lock = False
        self.cycle_in_window = 0
        self.nw = 0
        self.sabs = 0
        self.ne = 0
        self.lim = False
        self.f_start = 0
        self.capture_run = 0
        self.lock_run = 0
        self.at_limit = False

    def update(self, ok, p, ne):
        """Apply one word of the detector at the end of its cycle and return inc."""
        pd = p if ok else 0
        inc = min(max((pd >> self.kp_shift) + self.freq, -STEP_MAX), STEP_MAX)
        sweep = 0
        if self.acq_enable and not self.captured:
            sweep = -self.sweep_step if self.dir else self.sweep_step
        f1 = self.freq + (((pd >> self.ki_shift) + sweep) if ok else 0)
        self.freq = min(max(f1, -self.freq_limit), self.freq_limit)
        self.at_limit = f1 >= self.freq_limit or f1 <= -self.freq_limit
        if sweep != 0 and f1 >= self.sweep_limit:
            self.dir = 1
        if sweep != 0 and f1 <= -self.sweep_limit:
            self.dir = 0

        # accumulate the window
        if ok:
            self.nw += 1
            self.sabs = min(self.sabs + abs(p), (1 << 32) - 1)
            self.ne = min(self.ne + ne, (1 << 32) - 1)
        self.lim = self.lim or self.at_limit
        self.cycle_in_window += 1
        if self.cycle_in_window == 1 << self.lock_window:
            self.judge()
        return inc

    def judge(self):
        counted = self.nw >= self.lock_min_words
        pd_ok = (self.sabs >> self.lock_window) <= self.lock_pd_thr
        f_ok = abs(self.freq - self.f_start) <= self.lock_freq_thr and not self.lim
        e_ok = self.ne <= self.lock_e_max
        good = self.captured and pd_ok and f_ok and e_ok
        lock_count = max(self.lock_count, 1)
        loss_count = max(self.loss_count, 1)
        if counted:
            if not self.captured:
                self.capture_run = self.capture_run + 1 if pd_ok else 0
                if self.capture_run >= lock_count:
                    self.captured, self.capture_run = True, 0
            else:
                self.capture_run = self.capture_run + 1 if not pd_ok else 0
                if self.capture_run >= loss_count:
                    self.captured, self.capture_run = False, 0
            if not self.lock:
                self.lock_run = self.lock_run + 1 if good else 0
                if self.lock_run >= lock_count:
                    self.lock, self.lock_run = True, 0
            else:
                self.lock_run = self.lock_run + 1 if not good else 0
                if self.lock_run >= loss_count:
                    self.lock, self.lock_run = False, 0
        self.f_start = self.freq
        self.cycle_in_window = 0
        self.nw = self.sabs = self.ne = 0
        self.lim = False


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
        ok = ntr >= loop.tr_min
        inc = loop.update(ok, p, ne)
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
