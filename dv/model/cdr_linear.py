"""Linearized CDR loop and detector gain"""

import argparse
from dataclasses import dataclass, replace

import numpy as np

from model.cdr import CdrLoop, detector_terms, normalize
from model.channel import Channel
from model.regs import RegisterFile

CLOCK_HZ = 368.9e6
BLOCK_DELAY = 16
CODE_DELAY = 2
FREQ_ONE = 1 << 16
STEP_MAX = 6 * FREQ_ONE
PHASE_MOD = 1 << 23
MARGIN_MIN_DEG = 45.0
PPM_STEPS = 144 * 128 * 1e-6
JITTER_HZ = (0.25e6, 0.5e6, 1.0e6, 2.0e6, 4.0e6)


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def register_defaults():
    """Return the loop fields at their reset values, as the data path sees them."""
    return RegisterFile().cfg()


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
    """Approximate fixed-point FFE and DFE with the phase detector on x, used for loop design."""

    def __init__(self, taps, tables=None, n_lanes=144):
        self.taps = np.asarray(taps, dtype=np.int64)
        self.ref, self.spec, self.tau_level, self.level = (tables or DetectorTables()).build()
        self.n_lanes = n_lanes
        self.history = np.zeros(2 * n_lanes, dtype=np.int64)
        self.carry_d = 0
        self.carry_x = 0

    def detect(self, samples, tracking=True):
        """Return the normalized P, NTR, decisions and errors of the word one word behind the input."""
        x_in = sat(2 * np.asarray(samples, dtype=np.int64), 7)
        stream = np.concatenate([self.history, x_in])
        self.history = stream[-2 * self.n_lanes:]
        n = self.n_lanes
        start = n
        acc = np.zeros(n, dtype=np.int64)
        for k, tap in enumerate(self.taps):
            if tap:
                acc += tap * stream[start + 4 - k: start + 4 - k + n]
        y = sat((acc + 64) >> 7, 8)
        x = stream[start: start + n]

        # decide serially through the lanes on the speculative thresholds
        d = np.empty(n, dtype=np.int64)
        previous = self.carry_d
        if np.all(self.spec[:, 0] == self.spec[:, 1]):
            d[:] = (y[:, None] > self.spec[None, :, 0]).sum(axis=1)
        else:
            for i in range(n):
                previous = int((y[i] > self.spec[:, previous]).sum())
                d[i] = previous
        prev = np.concatenate([[self.carry_d], d[:-1]])
        e = sat(y - self.ref[d, prev], 8)

        # form the terms of the selected form on x with the detector of the model
        terms, used = detector_terms(d, x, self.carry_d, self.carry_x, self, tracking=tracking)
        count = int(used.sum())
        p = normalize(int(terms.sum()), count)
        self.carry_d = int(d[-1])
        self.carry_x = int(x[-1])
        return p, count, d, e


def s_curve(cfg, taps, tables=None, offsets=np.arange(-64, 65, 4), words=60, tracking=True):
    """Return the mean detector output per word against a fixed phase offset in steps."""
    means = []
    for offset in offsets:
        channel = Channel(replace(cfg, ppm=0.0, sj_amp_ui=0.0))
        front = SimpleFront(taps, tables, cfg.n_lanes)
        total = 0
        for cycle in range(words + 2):
            p, _, _, _ = front.detect(channel.word(int(offset) % 128), tracking)
            if cycle >= 2:
                total += p
        means.append(total / words)
    return np.asarray(offsets), np.asarray(means)


def lock_point(cfg, taps, tables=None, words=100, tracking=True):
    """Return the stable zero of the detector nearest code 0, in steps, from a coarse S-curve."""
    offsets, means = s_curve(cfg, taps, tables, np.arange(-32, 33, 4), words, tracking)
    found = [offsets[k] + 4 * means[k] / (means[k] - means[k + 1]) for k in range(len(offsets) - 1)
             if means[k] > 0 >= means[k + 1]]
    return min(found, key=abs, default=0.0)


def detector_gain(cfg, taps, tables=None, span=8, words=200, tracking=True):
    """Return the detector slope in P per step per word around the lock point."""
    centre = int(round(lock_point(cfg, taps, tables, words // 2, tracking)))
    offsets, means = s_curve(cfg, taps, tables, np.arange(centre - span, centre + span + 1, 2), words, tracking)
    slope = np.polyfit(offsets, means, 1)[0]
    return -slope


@dataclass
class LinearLoop:
    """Small-signal loop of the loop filter with the whole loop delay.

    The proportional gain is 2**(kp_gain - kp_shift) and the integral gain 2**-ki_shift. The
    acquisition form takes acq_kp_gain, acq_kp_shift and acq_ki_shift in their place.
    """

    kd: float
    kp_shift: int
    ki_shift: int
    block_delay: int = BLOCK_DELAY
    code_delay: int = CODE_DELAY
    kp_gain: int = 0

    @property
    def kp(self):
        return self.kd * 2.0 ** (self.kp_gain - self.kp_shift) / FREQ_ONE

    @property
    def ki(self):
        return self.kd * 2.0 ** -self.ki_shift / FREQ_ONE

    def forward(self, z):
        """Return G(z), the gain from detector phase error to the code phase."""
        lag = 1.0 / z
        return lag ** self.block_delay * (self.kp + self.ki * lag / (1 - lag)) / (1 - lag)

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
        freqs = np.logspace(2, np.log10(clock_hz / 2.2), 8000)
        loop = self.open_loop(freqs, clock_hz)
        crossing = np.nonzero(np.abs(loop) < 1.0)[0]
        if len(crossing) == 0:
            return None, -180.0, np.inf
        index = crossing[0]
        margin = 180.0 + np.degrees(np.angle(loop[index]))
        peaking = float(np.max(self.transfer_db(freqs, clock_hz)))
        return freqs[index], margin, peaking

    def gain_margin_db(self, clock_hz=CLOCK_HZ):
        """Return the gain margin in dB at the first crossing of -180 degrees."""
        freqs = np.logspace(2, np.log10(clock_hz / 2.2), 8000)
        loop = self.open_loop(freqs, clock_hz)
        phase = np.unwrap(np.angle(loop))
        index = np.nonzero(phase <= -np.pi)[0][0]
        return float(-20 * np.log10(np.abs(loop[index])))

    def stable(self):
        """Return True when every closed-loop pole lies inside the unit circle."""
        # denominator (1 - z^-1)^2 + z^-D (kp (1 - z^-1) + ki z^-1), D = block + code delay
        delay = self.block_delay + self.code_delay
        poly = np.zeros(delay + 2)
        poly[0] += 1.0
        poly[1] += -2.0
        poly[2] += 1.0
        poly[delay] += self.kp
        poly[delay + 1] += self.ki - self.kp
        return bool(np.all(np.abs(np.roots(poly)) < 1.0))


@dataclass
class FrequencyLoop:
    """Small-signal loop of the frequency detector at one gear, with the whole loop delay.

    kf is the slope of the mean cross product F in units per ppm of frequency error, per vector, at
    small errors. A vector ends every m = 2**shift cycles, and its drive, -F / 2**fd_gain in freq
    units, enters the integrator fd_delay cycles after the P of the last word of its sub-window. An
    integrator change moves the sampling phase after the whole phase-loop delay. The measurement of
    a vector is the phase moved between the centres of two sub-windows, a triangle of 2m - 1 cycles,
    and the drive once per vector counts as a hold of m cycles.
    """

    kf: float
    shift: int
    fd_gain: int
    loop_delay: int = BLOCK_DELAY + CODE_DELAY
    fd_delay: int = 6

    @property
    def cycles(self):
        return 1 << self.shift

    @property
    def gain(self):
        """Return the share of the frequency error that the drive removes per cycle."""
        return self.kf / (FREQ_ONE * PPM_STEPS) / 2.0 ** self.fd_gain / self.cycles

    def open_loop(self, freq_hz, clock_hz=CLOCK_HZ):
        z = np.exp(2j * np.pi * np.asarray(freq_hz, dtype=float) / clock_hz)
        box = sum(z ** -k for k in range(self.cycles)) / self.cycles
        return self.gain * box ** 3 * z ** -(self.loop_delay + self.fd_delay) / (1 - 1 / z)

    def margins(self, clock_hz=CLOCK_HZ):
        """Return the crossover frequency in Hz and the phase margin in degrees."""
        freqs = np.logspace(2, np.log10(clock_hz / 2.2), 8000)
        loop = self.open_loop(freqs, clock_hz)
        index = np.nonzero(np.abs(loop) < 1.0)[0][0]
        phase = np.unwrap(np.angle(loop))
        return freqs[index], float(180.0 + np.degrees(phase[index]))

    def step(self, cycles=4000):
        """Return the frequency error per cycle after a unit step, from the same model in the time domain."""
        delay = self.loop_delay + self.fd_delay
        error = np.ones(cycles)
        freq = 0.0
        rate = np.ones(cycles)
        for t in range(cycles):
            rate[t] = 1.0 + freq
            if t % self.cycles == self.cycles - 1 and t >= delay + 2 * self.cycles:
                # phase moved between the centres of the two sub-windows that end delay cycles ago
                end = t - delay
                moved = np.convolve(rate[end - 2 * self.cycles + 1: end + 1],
                                    np.ones(self.cycles) / self.cycles, mode="valid")
                freq -= self.gain * self.cycles * float(np.mean(moved))
            error[t] = 1.0 + freq
        return error

    def settling(self, fraction=0.1, cycles=8000):
        """Return the cycles after which the error of a step stays within a fraction of it, and the overshoot."""
        error = self.step(cycles)
        outside = np.nonzero(np.abs(error) > fraction)[0]
        return (int(outside[-1]) + 1 if len(outside) else 0), float(max(0.0, -error.min()))


def tracking_loop(kd, cfg=None, **delays):
    cfg = cfg or register_defaults()
    return LinearLoop(kd, cfg["cdr_kp_shift"], cfg["cdr_ki_shift"], kp_gain=cfg["cdr_kp_gain"], **delays)


def acquisition_loop(kd, cfg=None, **delays):
    cfg = cfg or register_defaults()
    return LinearLoop(kd, cfg["cdr_acq_kp_shift"], cfg["cdr_acq_ki_shift"], kp_gain=cfg["cdr_acq_kp_gain"],
                      **delays)


def form_loop(form, kd, cfg=None, **delays):
    return (tracking_loop if form == "tracking" else acquisition_loop)(kd, cfg, **delays)


def fit_tone(values, freq_hz, clock_hz=CLOCK_HZ):
    """Return the complex amplitude of a tone in a series sampled once per cycle, after removing a ramp."""
    cycles = np.arange(len(values), dtype=float)
    omega = 2 * np.pi * freq_hz / clock_hz
    basis = np.column_stack([np.cos(omega * cycles), np.sin(omega * cycles), np.ones_like(cycles), cycles])
    coef, *_ = np.linalg.lstsq(basis, np.asarray(values, dtype=float), rcond=None)
    return coef[0] - 1j * coef[1]


class LoopFilter:
    """The loop filter and lock detector of the specification, in the tracking form.

    The loop runs with acquisition off, because it is driven by SimpleFront in the tracking form;
    the acquisition is measured on the cycle-accurate top model. Fields not given keep their
    reset values.
    """

    def __init__(self, n_lanes=144, **fields):
        self.n_lanes = n_lanes
        self.cfg = register_defaults()
        self.cfg.update({"cdr_enable": 1, "cdr_acq_enable": 0, "form_count": 1, "capture_timeout": 0,
                         "relock_timeout": 0})
        self.cfg.update({name if name in self.cfg else f"cdr_{name}": value for name, value in fields.items()})
        self.tr_min = self.cfg["cdr_tr_min"]
        self.lock_e_thr = self.cfg["lock_e_thr"]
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
    pending = [0] * (BLOCK_DELAY - 2)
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


def describe(form, kd, cfg=None):
    """Return one report line of a form's linearized loop at a detector gain."""
    loop = form_loop(form, kd, cfg)
    crossover, margin, peaking = loop.margins()
    transfer = ", ".join(f"{f / 1e6:g} MHz {loop.transfer_db(f):+.2f} dB" for f in JITTER_HZ)
    return (f"{form:<12} Kd {kd:6.0f}: crossover {crossover / 1e6:.2f} MHz, phase margin {margin:.1f} deg, "
            f"gain margin {loop.gain_margin_db():.1f} dB, peaking {peaking:.2f} dB, stable {loop.stable()}; "
            f"transfer {transfer}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tracking", type=float, nargs="*", default=[], help="detector gains of the tracking form")
    parser.add_argument("--acquisition", type=float, nargs="*", default=[],
                        help="detector gains of the acquisition form")
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE",
                        help="loop fields to use instead of their reset values, for example cdr_ki_shift=8")
    args = parser.parse_args()
    cfg = register_defaults()
    cfg.update({name: int(value, 0) for name, value in (item.split("=") for item in args.set)})
    print("reset values: " + ", ".join(f"{name} {cfg[name]}" for name in (
        "cdr_kp_gain", "cdr_kp_shift", "cdr_ki_shift", "cdr_acq_kp_gain", "cdr_acq_kp_shift",
        "cdr_acq_ki_shift")), flush=True)
    for form, gains in (("tracking", args.tracking), ("acquisition", args.acquisition)):
        for kd in gains:
            print(describe(form, kd, cfg), flush=True)


if __name__ == "__main__":
    main()
