"""Frequency detector of the CDR on rotating phases"""

import argparse
import json
import multiprocessing
import time
from dataclasses import dataclass

import numpy as np

from model import cdr_sweep
from model.cdr import rsh
from model.cdr_sweep import (ADC_MEAN, GUARD, N_LANES, PROFILES, STEPS_PER_UI, Stimulus, adapted_receiver,
                             cold_receiver, decide, equalize, profile_named, register_receiver)
from model.channel import ADC_MAX, ADC_MIN
from model.fixed import CDR_NORM_MSB_MIN, FREQ_W

# Rotation of the sampling phase per cycle at 1 ppm, in steps
STEPS_PER_PPM = N_LANES * STEPS_PER_UI * 1e-6
FREQ_ONE = 1 << 16
FREQ_PER_PPM = FREQ_ONE * STEPS_PER_PPM
DRIVE_MAX = (1 << (FREQ_W - 1)) - 1
STEP_MAX = 6 * FREQ_ONE
TABLE_SYMBOLS = 1 << 18
STEPS = np.arange(-STEPS_PER_UI // 2, STEPS_PER_UI // 2)

# Loop delay from a sample to the first sample it moves (16 in the block, 2 in the testbench)
LOOP_DELAY = 18
# Cycles from the P of a word reaching the loop to its sub-window's drive in the integrator
FD_LAT = 6

# Half-UI slew after a dropped capture
SLEW_CYCLES = 16
SLEW_STEP = 4

# Register fields of the frequency detector and the acquisition loop
FD_FIELDS = {
    "fd_m_shift": 1,
    "fd_last_gear": 4,
    "fd_window": 4,
    "fd_mean_shift": 3,
    "fd_shift": 4,
    "fd_gain": 12,
    "fd_hyst": 256,
    "fd_gear_turns": 4,
    "fd_capture_count": 3,
    "fd_q_frac": 12,
}
LOOP_FIELDS = {
    "cdr_acq_kp_gain": 0,
    "cdr_acq_kp_shift": 0,
    "cdr_acq_ki_shift": 7,
    "cdr_freq_limit": 0x042000,
}


STUDY_KNOBS = ("hyst_by_gear", "q_extra", "qpeak_gear", "q_floor", "side_slew")


def settings(**changes):
    """Return the frequency detector and loop fields with some of them changed."""
    cfg = dict(FD_FIELDS, **LOOP_FIELDS)
    for name, value in changes.items():
        if name not in cfg and name not in STUDY_KNOBS:
            raise KeyError(name)
        cfg[name] = value
    return cfg


def sat16(value):
    return min(max(value, -32767), 32767)


def normalize_words(total, count):
    """Return the loop's normalization of per-word sums: times 64 over the leading one of the count."""
    shift = np.maximum(np.floor(np.log2(np.maximum(count, 1))).astype(np.int64), CDR_NORM_MSB_MIN)
    return np.where(count > 0, (total << 6) >> shift, 0)


class WordTable:
    """Per-word P, Q and outer count of the acquisition form at every step, for one profile and state.

    Every step samples the same symbol and noise records with one analog gain, the one that holds
    the mean |x| at the AGC target over the whole UI, because the AGC settles long before the loop
    rotates. The adapted state is the receiver fitted at the cold zero on the register grids and held
    over the phase, as the taps, levels and alpha hold while capture is clear.
    """

    def __init__(self, profile, state, symbols=TABLE_SYMBOLS, seed=1, snr_db=None):
        self.profile = profile
        self.state = state
        stimulus = Stimulus(profile, symbols, snr_db, seed)
        self.snr_db = stimulus.snr_db
        self.symbols = symbols
        pre = stimulus.pulse.pre
        analog = {}
        for step in STEPS:
            cursors = stimulus.pulse.cursors(step / STEPS_PER_UI)
            analog[step] = stimulus.amplitude * np.convolve(stimulus.values, cursors)[pre: pre + symbols] + \
                stimulus.noise
        gain = ADC_MEAN / np.mean([np.mean(np.abs(a[GUARD:-GUARD])) for a in analog.values()])
        self.x = {step: 2 * np.clip(np.floor(gain * a + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)
                  for step, a in analog.items()}
        receiver = cold_receiver()
        self.fill(receiver)
        if state == "adapted":
            # fit at the cold zero with the per-phase gain of the sweeps, then hold it
            stimulus.last = (None, None)
            receiver = register_receiver(adapted_receiver(stimulus, int(round(self.zero))))
            self.fill(receiver)
        self.receiver = receiver

    def fill(self, receiver):
        levels = np.asarray(receiver.levels, dtype=float)
        rows = [self.word_terms(self.x[step], receiver, levels) for step in STEPS]
        self.p = np.stack([r[0] for r in rows])
        self.q = np.stack([r[1] for r in rows])
        self.count = np.stack([r[2] for r in rows])
        self.zero = self.find_zero()

    @staticmethod
    def word_terms(x, receiver, levels):
        y = equalize(x.astype(float), receiver.taps)
        d = decide(y, levels, receiver.alpha)
        level = np.round(levels[d]).astype(np.int64)
        outer = ((d[1:] == 3) & (d[:-1] == 0)) | ((d[1:] == 0) & (d[:-1] == 3))
        term = np.where(outer, x[1:] * level[:-1] - x[:-1] * level[1:], 0)
        cursor = np.where(outer, x[1:] * level[1:], 0)
        words = (len(x) - 1 - 2 * GUARD) // N_LANES
        span = slice(GUARD, GUARD + words * N_LANES)
        count = outer[span].reshape(words, N_LANES).sum(axis=1)
        p = normalize_words(term[span].reshape(words, N_LANES).sum(axis=1), count)
        q = normalize_words(cursor[span].reshape(words, N_LANES).sum(axis=1), count)
        return p, q, count

    def find_zero(self):
        """Return the stable zero of the mean P nearest the pulse peak, in steps."""
        mean = self.p.mean(axis=1)
        found = [STEPS[k] + mean[k] / (mean[k] - mean[k + 1]) for k in range(len(STEPS) - 1)
                 if mean[k] > 0 >= mean[k + 1]]
        return min(found, key=abs)

    def stable_zeros(self):
        """Return every stable zero of the mean P over the UI, with the mean Q there."""
        mean_p = self.p.mean(axis=1)
        mean_q = self.q.mean(axis=1)
        found = []
        for k in range(len(STEPS)):
            following = (k + 1) % len(STEPS)
            if mean_p[k] > 0 >= mean_p[following]:
                frac = mean_p[k] / (mean_p[k] - mean_p[following])
                found.append((float(cdr_sweep.wrap_step(STEPS[k] + frac)),
                              float(mean_q[k] + frac * (mean_q[following] - mean_q[k]))))
        return found

    def sample(self, phase, rng, count=None):
        """Return P, Q and the informative flag of words at phases in steps from the pulse peak.

        A phase between two steps takes either step at random with the weight of its distance, and
        every word is drawn at random from the record, so each carries the data and noise of one word.
        """
        phase = np.atleast_1d(np.asarray(phase, dtype=float))
        index = (np.floor(phase + rng.random(len(phase))).astype(np.int64) + STEPS_PER_UI // 2) % STEPS_PER_UI
        pick = rng.integers(0, self.p.shape[1], len(phase))
        return self.p[index, pick], self.q[index, pick], self.count[index, pick] > 0


class FreqDetector:
    """Integer frequency detector with its pipeline, one call per cycle.

    cycle() takes the loop's word of this cycle (the P and Q in the detector output register, and the
    informative flag) with run, and returns the drive register (None when its valid bit is clear) and
    the capture pulse as they are registered at the end of the cycle. Every register is 0 after a
    cycle with run clear.
    """

    def __init__(self, cfg, fixed_gear=None):
        self.cfg = cfg
        self.fixed_gear = fixed_gear
        self.restart()
        self.trace = None

    def restart(self):
        self.gear = 0 if self.fixed_gear is None else self.fixed_gear
        self.in_run = self.in_ok = False
        self.in_p = self.in_q = 0
        self.cyc = self.sum_p = self.sum_q = self.n_ok = 0
        self.end = None
        self.init = False
        self.acc_p = self.acc_q = 0
        self.vector = None
        self.scaled = None
        self.have_prev = False
        self.pp = self.pq = 0
        self.have_quad = False
        self.sp = self.sq = 0
        self.net = 0
        self.double = False
        self.wcount = 0
        self.crun = 0
        self.srun = 0
        self.slew = False
        self.q_peak = self.cfg.get("q_floor", 0)
        self.prod = None
        self.drive = None
        self.capture = False

    def shift_of(self, gear):
        return min(self.cfg["fd_m_shift"] + gear, 7)

    def cycle(self, run, ok, p, q):
        if not run:
            self.restart()
            return None, False, False
        cfg = self.cfg
        gear = self.gear

        # F5 drive from the products
        drive = None
        if self.prod is not None:
            f = self.prod[0] - self.prod[1]
            drive = min(max(-rsh(f, cfg["fd_gain"]), -DRIVE_MAX), DRIVE_MAX)
            if self.trace is not None:
                self.trace.append(("f", f, gear))

        # F4 products, quadrant and window
        prod = None
        capture = False
        self.slew = False
        if self.scaled is not None:
            ps, qs, qa, mq = self.scaled
            if self.have_prev:
                prod = (self.pp * qs, self.pq * ps)
            counted = self.have_prev
            self.pp, self.pq, self.have_prev = ps, qs, True
            if not self.have_quad:
                self.sp, self.sq, self.have_quad = int(ps < 0), int(qs < 0), True
            else:
                h = cfg["fd_hyst"]
                if cfg.get("hyst_by_gear"):
                    h <<= (cfg["fd_last_gear"] - gear + 1) >> 1
                sp = 0 if ps > h else 1 if ps < -h else self.sp
                sq = 0 if qs > h else 1 if qs < -h else self.sq
                delta = (quadrant(sp, sq) - quadrant(self.sp, self.sq)) % 4
                if delta == 1:
                    self.net += 1
                elif delta == 3:
                    self.net -= 1
                elif delta == 2:
                    self.double = True
                self.sp, self.sq = sp, sq
            if gear >= cfg.get("qpeak_gear", 1):
                self.q_peak = max(self.q_peak, qa)
            if counted:
                self.wcount += 1
                if self.wcount >= 1 << cfg["fd_window"]:
                    capture = self.decide(gear, mq)

        # F3 scale
        scaled = None
        if self.vector is not None:
            pc, qc, qa, mq = self.vector
            scaled = (sat16(pc >> cfg["fd_shift"]), sat16(qc >> (cfg["fd_shift"] + cfg.get("q_extra", 0))), qa, mq)

        # F2 average and remove the means
        vector = None
        if self.end is not None:
            sp_, sq_, n, gs = self.end
            if n >= 1 << (gs - 1):
                pa, qa = sp_ >> gs, sq_ >> gs
                ms = cfg["fd_mean_shift"]
                if not self.init:
                    self.acc_p, self.acc_q, self.init = pa << ms, qa << ms, True
                else:
                    mp, mq = self.acc_p >> ms, self.acc_q >> ms
                    pc, qc = pa - mp, qa - mq
                    self.acc_p += pc
                    self.acc_q += qc
                    vector = (pc, qc, qa, mq)

        # F1 sub-window accumulation with the gear of this cycle
        end = None
        if self.in_run:
            gs = self.shift_of(gear)
            sp_ = self.sum_p + (self.in_p if self.in_ok else 0)
            sq_ = self.sum_q + (self.in_q if self.in_ok else 0)
            n = self.n_ok + int(self.in_ok)
            if self.cyc >= (1 << gs) - 1:
                end = (sp_, sq_, n, gs)
                self.cyc = self.sum_p = self.sum_q = self.n_ok = 0
            else:
                self.cyc += 1
                self.sum_p, self.sum_q, self.n_ok = sp_, sq_, n

        # F0 input register
        self.in_run, self.in_ok, self.in_p, self.in_q = True, bool(ok), int(p), int(q)
        self.end, self.vector, self.scaled, self.prod = end, vector, scaled, prod
        self.drive = drive
        self.capture = capture
        return drive, capture, self.slew

    def decide(self, gear, mq):
        """Judge a finished window: gear change, capture run and the capture pulse."""
        cfg = self.cfg
        last = cfg["fd_last_gear"]
        fast = self.double
        slow = abs(self.net) <= cfg["fd_gear_turns"] and not self.double
        passed = gear == last and abs(self.net) < 4 and not self.double and \
            16 * mq >= cfg["fd_q_frac"] * self.q_peak
        new_gear = gear
        if self.fixed_gear is None:
            if fast and gear > 0:
                new_gear = gear - 1
            elif slow and gear < last:
                new_gear = gear + 1
        self.crun = self.crun + 1 if passed else 0
        capture = passed and self.crun >= max(cfg["fd_capture_count"], 1)
        side = gear == last and abs(self.net) < 4 and not self.double and not passed
        self.srun = self.srun + 1 if side else 0
        self.slew = bool(cfg.get("side_slew")) and self.srun >= max(cfg["fd_capture_count"], 1)
        if self.trace is not None:
            self.trace.append(("window", self.net, self.double, gear, new_gear, passed, mq, self.q_peak))
        if new_gear != gear:
            self.crun = 0
            self.srun = 0
        self.gear = new_gear
        self.net = 0
        self.double = False
        self.wcount = 0
        return capture


def quadrant(sp, sq):
    return (0, 3, 1, 2)[2 * sp + sq]


def rotate(table, ppm, cycles, cfg, rng, gear=None, phase=None):
    """Run the detector on a phase that rotates at a fixed frequency error; return its trace.

    A positive error moves the sampling point later, as a code ahead of the channel does.
    """
    start = rng.uniform(0, STEPS_PER_UI) if phase is None else phase
    p, q, ok = table.sample(start + ppm * STEPS_PER_PPM * np.arange(cycles), rng)
    detector = FreqDetector(cfg, fixed_gear=gear)
    detector.trace = []
    for c in range(cycles):
        detector.cycle(True, ok[c], p[c], q[c])
    return detector.trace


@dataclass
class Start:
    """One acquisition run of the integer loop: channel offset, starting phase and integrator."""

    ppm: float
    phase: float
    cycles: int = 6000
    freq: int = 0
    settle: int = 2048
    seed: int = 1


def acquire(table, start, cfg, trace=False):
    """Run the acquisition loop with the frequency detector until a capture and settle after it.

    The word of a cycle is drawn at the phase of the code against the channel, the loop update of that
    cycle moves the sampling phase LOOP_DELAY cycles later, and the detector's drive enters the
    integrator and its capture pulse sets captured with the pipeline delays of the block. After the
    capture the integral term of P drives the integrator. Returns the capture cycle, the true frequency
    error there in ppm, and the slip of the sampling phase over the last half of the settling time.
    """
    rng = np.random.default_rng(start.seed)
    limit = cfg["cdr_freq_limit"]
    drift = start.ppm * STEPS_PER_PPM
    detector = FreqDetector(cfg)
    if trace:
        detector.trace = []
    freq = start.freq
    accumulator = 0.0
    pending = [0] * (LOOP_DELAY - 1)
    drive = None
    pulse = False
    slew_pulse = False
    slewing = 0
    slews = []
    captured = None
    phases = []
    freqs = []
    dither = rng.random(start.cycles)
    pick = rng.integers(0, table.p.shape[1], start.cycles)
    half = STEPS_PER_UI // 2
    for cycle in range(start.cycles):
        phase = accumulator / FREQ_ONE + start.phase + drift * cycle
        index = (int(np.floor(phase + dither[cycle])) + half) % STEPS_PER_UI
        p = int(table.p[index, pick[cycle]])
        q = int(table.q[index, pick[cycle]])
        ok = table.count[index, pick[cycle]] > 0
        phases.append(phase)
        freqs.append(freq)

        # loop update of the acquisition form
        pd = p if ok else 0
        if slewing:
            prop = (-1 if freq >= 0 else 1) * SLEW_STEP * FREQ_ONE
        else:
            prop = rsh(pd << cfg["cdr_acq_kp_gain"], cfg["cdr_acq_kp_shift"])
        inc = min(max(prop + freq, -STEP_MAX), STEP_MAX)
        iterm = rsh(pd, cfg["cdr_acq_ki_shift"]) if ok and captured is not None and not slewing else 0
        fterm = drive if drive is not None and not slewing else 0
        freq = min(max(freq + iterm + fterm, -limit), limit)
        pending.append(inc)
        accumulator += pending.pop(0)

        # frequency detector, then the capture and slew pulses seen in this cycle
        drive, next_pulse, next_slew = detector.cycle(captured is None and not slewing, ok, p, q)
        if slewing:
            slewing -= 1
        if slew_pulse:
            slewing = SLEW_CYCLES
            slews.append(cycle + 1)
        slew_pulse = next_slew
        if pulse and captured is None:
            captured = {"cycle": cycle + 1, "error": start.ppm + freq / FREQ_PER_PPM,
                        "phase": float(cdr_sweep.wrap_step(phase - table.zero)), "gear": detector.gear}
        pulse = next_pulse
        if captured is not None and cycle >= captured["cycle"] + start.settle:
            break
    result = {"captured": captured, "final_error": start.ppm + freq / FREQ_PER_PPM, "slews": slews}
    if captured is not None and cycle >= captured["cycle"] + start.settle:
        half_settle = start.settle // 2
        result["slip"] = (phases[-1] - phases[-1 - half_settle]) / STEPS_PER_UI
        result["held"] = abs(result["slip"]) < 0.25
        result["settled_phase"] = float(cdr_sweep.wrap_step(np.mean(phases[-half_settle:]) - table.zero))
    if trace:
        result["trace"] = detector.trace
        result["phases"] = np.asarray(phases)
        result["freqs"] = np.asarray(freqs)
    return result


def lock_in(table, ppm, phase, cfg, cycles=3000, seed=1, held=0):
    """Run the captured loop (integral term of P on, no frequency detector) from a phase with the
    integrator at 0 against a channel offset; return the phase slip in UI and whether it settled.

    With held, the integral term stays off for that many cycles first, so the proportional term alone
    holds the phase where it can, as it does when the frequency detector captures.
    """
    rng = np.random.default_rng(seed)
    limit = cfg["cdr_freq_limit"]
    drift = ppm * STEPS_PER_PPM
    freq = 0
    accumulator = 0.0
    pending = [0] * (LOOP_DELAY - 1)
    dither = rng.random(cycles)
    pick = rng.integers(0, table.p.shape[1], cycles)
    half = STEPS_PER_UI // 2
    phases = np.empty(cycles)
    before = None
    for cycle in range(cycles):
        if cycle == held:
            before = accumulator / FREQ_ONE + phase + drift * cycle
        phase_now = accumulator / FREQ_ONE + phase + drift * cycle
        phases[cycle] = phase_now
        index = (int(np.floor(phase_now + dither[cycle])) + half) % STEPS_PER_UI
        p = int(table.p[index, pick[cycle]])
        ok = table.count[index, pick[cycle]] > 0
        pd = p if ok else 0
        inc = min(max(rsh(pd << cfg["cdr_acq_kp_gain"], cfg["cdr_acq_kp_shift"]) + freq, -STEP_MAX), STEP_MAX)
        if cycle >= held:
            freq = min(max(freq + (rsh(pd, cfg["cdr_acq_ki_shift"]) if ok else 0), -limit), limit)
        pending.append(inc)
        accumulator += pending.pop(0)
    quarter = cycles // 4
    return {"slip": (phases[-1] - (phases[0] if before is None else before)) / STEPS_PER_UI,
            "held_slip": None if before is None else (before - phases[0]) / STEPS_PER_UI,
            "settled": abs(phases[-1] - phases[-1 - quarter]) / STEPS_PER_UI < 0.25}
