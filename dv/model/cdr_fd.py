"""Frequency detector of the CDR on rotating phases"""

import argparse
import json
import multiprocessing
import time
from dataclasses import dataclass

import numpy as np

from model import cdr_linear
from model.cdr import CdrLoop, FreqDetector
from model.cdr_sweep import (ADC_MEAN, GUARD, N_LANES, PROFILES, STATES, STEPS_PER_UI, Stimulus,
                             adapted_receiver, cold_receiver, decide, equalize, profile_named,
                             register_receiver, saturation_marks, wrap_step)
from model.channel import ADC_MAX, ADC_MIN
from model.fixed import CDR_NORM_MSB_MIN
from model.regs import RegisterFile

# Rotation of the sampling phase per cycle at 1 ppm, in steps, and freq units per ppm
STEPS_PER_PPM = N_LANES * STEPS_PER_UI * 1e-6
FREQ_ONE = 1 << 16
FREQ_PER_PPM = FREQ_ONE * STEPS_PER_PPM
TABLE_SYMBOLS = 1 << 18
STEPS = np.arange(-STEPS_PER_UI // 2, STEPS_PER_UI // 2)

# Loop delay from a sample to the first sample that its update moves (16 in the block, 2 in the testbench)
LOOP_DELAY = 18

# Reset values that this analysis sets
FD_RESET = {
    "fd_m_shift": 1,
    "fd_last_gear": 4,
    "fd_window": 4,
    "fd_mean_shift": 3,
    "fd_shift": 4,
    "fd_gain": 9,
    "fd_hyst": 320,
    "fd_gear_turns": 4,
    "fd_capture_count": 3,
    "fd_q_frac": 7,
}
GAIN_RESET = {"cdr_acq_kp_gain": 0, "cdr_acq_kp_shift": 0, "cdr_acq_ki_shift": 7}
CAPTURE_TIMEOUT = 32

# Frequency errors of the detector curves, to the largest one after a step between the limits
CURVE_PPM = tuple(sorted(set(range(-450, 451, 25)) | {-10, -5, 5, 10}))
GEARS = range(FD_RESET["fd_last_gear"] + 1)
TURN_PPM = (0.0, 10.0, -10.0, 15.0, -15.0, 20.0, -20.0, 30.0, -30.0)

# Beats at the last gear for the capture rule, up to the alias of a half turn per sub-window
BEAT_PPM = (10.0, -10.0, 15.0, -15.0, 20.0, -20.0, 30.0, -30.0, 40.0, -40.0, 55.0, -55.0, 80.0, -80.0, 108.0, -108.0)
BEAT_WINDOWS = 1000

# Lock-in edges on a grid of 2.5 ppm, from a phase held for 1,000 cycles by the proportional term
LOCK_IN_STEP = 2.5
LOCK_IN_MAX = 60.0
LOCK_IN_HELD = 1000
LOCK_IN_FORMS = ("any phase", "held phase")

# A captured loop holds when its phase moves by less than this over the second half of the settling
HELD_UI = 0.25


def analysis_cfg(**changes):
    """Return the configuration of an acquisition from cold at the reset values of this analysis.

    The detector runs on the acquisition form only, so the error count never passes and the
    capture timeout is off unless a change sets it.
    """
    cfg = RegisterFile().cfg()
    cfg.update(FD_RESET)
    cfg.update(GAIN_RESET)
    cfg.update({"cdr_enable": 1, "cdr_acq_enable": 1, "capture_timeout": 0, "relock_timeout": 0})
    for name, value in changes.items():
        if name not in cfg:
            raise KeyError(name)
        cfg[name] = value
    return cfg


def normalize_words(total, count):
    """Return the loop's normalization of per-word sums: times 64 over the leading one of the count."""
    shift = np.maximum(np.floor(np.log2(np.maximum(count, 1))).astype(np.int64), CDR_NORM_MSB_MIN)
    return np.where(count > 0, (total << 6) >> shift, 0)


class WordTable:
    """Per-word P, Q and outer count of the acquisition form at every step, for one profile and state.

    Every step samples the same symbol and noise records with one analog gain, the one that holds
    the mean |x| at the AGC target over the whole UI, because the AGC settles before the loop
    rotates. A pair next to a full-scale sample does not count, as in the detector. The adapted state is the receiver fitted at the cold zero on the register grids and held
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
            receiver = register_receiver(adapted_receiver(stimulus, int(round(self.zero))))
            self.fill(receiver)
        self.receiver = receiver
        self.x = None

    @property
    def name(self):
        return f"{self.profile.name}, {self.state}"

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

        # leave out the pairs next to a full-scale sample
        marked = saturation_marks(x)
        kept = ~marked[1:] & ~marked[:-1]
        outer = kept & (((d[1:] == 3) & (d[:-1] == 0)) | ((d[1:] == 0) & (d[:-1] == 3)))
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
        """Return every stable zero of the mean P over the UI, in steps from the main zero, with the mean Q there."""
        mean_p = self.p.mean(axis=1)
        mean_q = self.q.mean(axis=1)
        found = []
        for k in range(len(STEPS)):
            following = (k + 1) % len(STEPS)
            if mean_p[k] > 0 >= mean_p[following]:
                frac = mean_p[k] / (mean_p[k] - mean_p[following])
                step = STEPS[k] + frac
                found.append((float(wrap_step(step - self.zero)),
                              float(mean_q[k] + frac * (mean_q[following] - mean_q[k]))))
        return sorted(found, key=lambda zero: abs(zero[0]))

    def curve(self):
        """Return the mean P and Q over the UI and their mean standard deviation per word."""
        return {"p": self.p.mean(axis=1), "q": self.q.mean(axis=1), "p_std": float(self.p.std(axis=1).mean()),
                "q_std": float(self.q.std(axis=1).mean()), "q_mean": float(self.q.mean())}

    def sample(self, phase, rng):
        """Return P, Q and the outer count of words at phases in steps from the pulse peak.

        A phase between two steps takes either step at random with the weight of its distance, and
        every word is drawn at random from the record, so each carries the data and noise of one word.
        """
        phase = np.atleast_1d(np.asarray(phase, dtype=float))
        index = (np.floor(phase + rng.random(len(phase))).astype(np.int64) + STEPS_PER_UI // 2) % STEPS_PER_UI
        pick = rng.integers(0, self.p.shape[1], len(phase))
        return self.p[index, pick], self.q[index, pick], self.count[index, pick]


def rotate(table, ppm, vectors, cfg, gear, rng, phase=None):
    """Run the detector at one gear on a phase that turns at a fixed frequency error.

    A positive error moves the sampling point later, as a code ahead of the channel does. The gear
    is held by making it the last one. Returns the cross product F of every vector and the windows
    as the detector's trace records them.
    """
    fixed = dict(cfg, fd_m_shift=cfg["fd_m_shift"] + gear, fd_last_gear=0)
    cycles = (vectors + 4) << fixed["fd_m_shift"]
    start = rng.uniform(0, STEPS_PER_UI) if phase is None else phase
    p, q, count = table.sample(start + ppm * STEPS_PER_PPM * np.arange(cycles), rng)
    detector = FreqDetector()
    detector.trace = []
    products = []
    minimum = max(1, cfg["cdr_tr_min"] >> 4)
    for c in range(cycles):
        ok = count[c] >= minimum
        detector.step(True, ok, p[c] if ok else 0, q[c] if ok else 0, fixed)
        if detector.prod is not None:
            products.append(detector.prod[0] - detector.prod[1])
    return np.asarray(products, dtype=float), detector.trace


def curve_point(table, ppm, gear, cfg, vectors, seed):
    """Return the mean and spread of F and the window shares at one gear and frequency error."""
    rng = np.random.default_rng(seed)
    products, windows = rotate(table, ppm, vectors, cfg, gear, rng)
    windows = windows[1:]
    turns = cfg["fd_gear_turns"]

    def share(flags):
        return float(np.mean(flags)) if flags else 0.0

    return {"ppm": ppm, "gear": gear, "mean": float(products.mean()) if len(products) else 0.0,
            "std": float(products.std()) if len(products) else 0.0, "vectors": len(products),
            "slow": share([abs(w["net"]) <= turns and not w["double"] for w in windows]),
            "double": share([w["double"] for w in windows]),
            "no turn": share([abs(w["net"]) < 4 and not w["double"] for w in windows])}


def gear_band(gear, cfg):
    """Return the frequency errors in ppm that a gear is meant for.

    A gear serves errors that turn the pair by a third of a radian to a quarter turn per sub-window.
    It is entered from the gear below when that one sees fewer than fd_gear_turns quarter turns in a
    window. The first gear takes every error from the start up to twice the frequency limit.
    """
    cycles = 1 << (cfg["fd_m_shift"] + gear)
    low = STEPS_PER_UI / (6 * np.pi) / cycles / STEPS_PER_PPM
    high = STEPS_PER_UI / 4 / cycles / STEPS_PER_PPM
    if gear == 0:
        high = max(high, 2 * cfg["cdr_freq_limit"] / FREQ_PER_PPM)
    return low, high


@dataclass
class Start:
    """One acquisition: channel offset, starting phase in steps from the main zero, and its record."""

    ppm: float
    phase: float
    cycles: int = 9000
    settle: int = 2048
    seed: int = 1


def acquire(table, start, cfg, trace=False):
    """Run the model's loop, frequency detector and lock detector on the table until a capture settles.

    The word of a cycle is drawn at the phase of the code against the channel, and the increment that
    the loop registers in a cycle moves the sampling phase LOOP_DELAY cycles later. The error count
    of every word is above the lock limit, as on a cold eye, so the detector stays in the acquisition
    form. Returns the first capture (cycle, true frequency error in ppm, phase from the main zero),
    the slews and the drops, and for a capture that has settled the phase slip over the second half of
    the settling time and the phase where it settled.
    """
    rng = np.random.default_rng(start.seed)
    loop = CdrLoop()
    if trace:
        loop.fd.trace = []
    drift = start.ppm * STEPS_PER_PPM
    ne_word = cfg["lock_e_max"] + 1
    minimum = max(1, cfg["cdr_tr_min"] >> 4)
    accumulator = 0.0
    pending = [0] * (LOOP_DELAY - 1)
    phase0 = table.zero + start.phase
    dither = rng.random(start.cycles)
    pick = rng.integers(0, table.p.shape[1], start.cycles)
    half = STEPS_PER_UI // 2
    captures, drops, slews = [], [], []
    phases = np.empty(start.cycles)
    freqs = np.empty(start.cycles)
    captured = False
    stop = start.cycles
    for cycle in range(start.cycles):
        phase = accumulator / FREQ_ONE + phase0 + drift * cycle
        index = (int(np.floor(phase + dither[cycle])) + half) % STEPS_PER_UI
        p = int(table.p[index, pick[cycle]])
        q = int(table.q[index, pick[cycle]])
        count = int(table.count[index, pick[cycle]])
        phases[cycle] = phase
        freqs[cycle] = loop.freq

        events = loop.filter(p, count, ne_word if count >= minimum else 0, True, cfg, False, q)
        pending.append(loop.inc)
        accumulator += pending.pop(0)
        if events["slew"]:
            slews.append(cycle)

        # note the capture flag as it changes
        if loop.captured != captured:
            captured = loop.captured
            error = start.ppm + loop.freq / FREQ_PER_PPM
            (captures if captured else drops).append(
                {"cycle": cycle + 1, "error": error, "phase": float(wrap_step(phase - table.zero)),
                 "gear": loop.fd.gear})
            if captured and len(captures) == 1:
                stop = min(start.cycles, cycle + 1 + start.settle)
        if cycle + 1 >= stop:
            break
    used = cycle + 1
    result = {"ppm": start.ppm, "start": start.phase, "captures": captures, "drops": drops, "slews": slews,
              "final_error": start.ppm + loop.freq / FREQ_PER_PPM, "cycles": used}
    if captures and used >= captures[0]["cycle"] + start.settle:
        window = start.settle // 2
        result["slip"] = float((phases[used - 1] - phases[used - 1 - window]) / STEPS_PER_UI)
        result["held"] = abs(result["slip"]) < HELD_UI
        result["settled"] = float(wrap_step(np.mean(phases[used - window:used]) - table.zero))
    if trace:
        result["trace"] = loop.fd.trace
        result["phases"] = phases[:used]
        result["freqs"] = freqs[:used]
    return result


def lock_in(table, ppm, phase, cfg, cycles=4000, held=0, seed=1):
    """Run the captured loop of the acquisition form from a phase with the integrator at 0.

    With held, the integral term is off for that many cycles first, so the proportional term alone
    holds the phase where it can, as it does when the frequency detector captures. Returns the phase
    slip in UI from the end of the held part, and that of the held part.
    """
    rng = np.random.default_rng(seed)
    loop = CdrLoop()
    loop.captured = True
    loop.fresh = False
    holding = dict(cfg, cdr_acq_ki_shift=31)
    drift = ppm * STEPS_PER_PPM
    ne_word = cfg["lock_e_max"] + 1
    accumulator = 0.0
    pending = [0] * (LOOP_DELAY - 1)
    dither = rng.random(cycles)
    pick = rng.integers(0, table.p.shape[1], cycles)
    half = STEPS_PER_UI // 2
    phase0 = table.zero + phase
    first = phase0
    for cycle in range(cycles):
        now = accumulator / FREQ_ONE + phase0 + drift * cycle
        if cycle == held:
            first = now
        index = (int(np.floor(now + dither[cycle])) + half) % STEPS_PER_UI
        p = int(table.p[index, pick[cycle]])
        count = int(table.count[index, pick[cycle]])
        loop.filter(p, count, ne_word, True, holding if cycle < held else cfg, False, 0)
        pending.append(loop.inc)
        accumulator += pending.pop(0)
    return {"slip": float((now - first) / STEPS_PER_UI), "held_slip": float((first - phase0) / STEPS_PER_UI)}


# --- studies over the states

def build_table(arguments):
    name, state, symbols = arguments
    return WordTable(profile_named(name), state, symbols)


def curves_study(arguments):
    """Return the F curve of one table at every gear, with the gear range."""
    table, gears, ppms, vectors, cfg = arguments
    points = []
    for gear in gears:
        for ppm in ppms:
            seed = 1000 * gear + ppm + 500
            low, high = gear_band(gear, cfg)
            points.append(dict(curve_point(table, ppm, gear, cfg, vectors, seed), low=low, range=high))
    return {"table": table.name, "points": points, "cfg": cfg}


def starts_study(arguments):
    """Return the acquisitions of one table from every phase at every offset."""
    table, offsets, phases, cfg, cycles = arguments
    runs = []
    for ppm in offsets:
        for k in range(phases):
            start = Start(ppm, STEPS_PER_UI * k / phases, cycles=cycles, seed=7000 + 37 * k + int(ppm))
            runs.append(acquire(table, start, cfg))
    return {"table": table.name, "runs": runs}


def turns_study(arguments):
    """Return the shares of windows without a full turn at the last gear, at rest and near the lock-in
    edge, and the shares of windows with a double step at rest at every gear."""
    table, cfg, windows, ppms = arguments
    vectors = windows << cfg["fd_window"]
    last = cfg["fd_last_gear"]
    rng = np.random.default_rng(29)
    result = {"table": table.name, "no turn": {}, "rest double": {}}
    for ppm in ppms:
        _, found = rotate(table, ppm, vectors, cfg, last, rng, table.zero if ppm == 0 else None)
        result["no turn"][ppm] = float(np.mean([abs(w["net"]) < 4 and not w["double"] for w in found[1:]]))
    for gear in range(last):
        _, found = rotate(table, 0.0, vectors, cfg, gear, rng, table.zero)
        result["rest double"][gear] = float(np.mean([w["double"] for w in found[1:]]))
    return result


def beats_study(arguments):
    """Return, for beats at the last gear, the share of still windows and the windows per 1,000 that
    end with a capture or side pulse under the detector's own rule."""
    table, cfg, windows, ppms = arguments
    vectors = windows << cfg["fd_window"]
    rng = np.random.default_rng(31)
    result = {"table": table.name, "still": {}, "pulses": {}}
    for ppm in ppms:
        _, found = rotate(table, ppm, vectors, cfg, cfg["fd_last_gear"], rng)
        found = found[1:]
        result["still"][ppm] = float(np.mean([w["pass"] or w["side"] for w in found]))
        result["pulses"][ppm] = 1000.0 * sum(w["capture"] or w["side_pulse"] for w in found) / len(found)
    return result


def lock_in_study(arguments):
    """Return the lock-in edge of one table from every phase and from a phase held by the proportional term.

    For each sign the edge is the largest error, on a grid of LOCK_IN_STEP ppm, from which the captured
    loop settles with less than a UI of slip from every starting phase, and the bound is the next
    point of the grid, the first error from which some start slips.
    """
    table, cfg, phases, forms = arguments
    edges = {}
    for label in forms:
        held = LOCK_IN_HELD if label == "held phase" else 0
        edge = {}
        for sign, name in ((1, "+"), (-1, "-")):
            good = 0.0
            ppm = LOCK_IN_STEP
            while ppm <= LOCK_IN_MAX:
                slips = [lock_in(table, sign * ppm, STEPS_PER_UI * k / phases, cfg, held=held, seed=k)["slip"]
                         for k in range(phases)]
                if max(abs(s) for s in slips) >= 1.0:
                    break
                good = ppm
                ppm += LOCK_IN_STEP
            edge[name] = good
            edge[name + " bound"] = ppm
        edges[label] = edge
    return {"table": table.name, "edges": edges}


def loop_slope(points, gear):
    """Return the slope of mean F per ppm at small errors of one gear, through the origin, from the
    points within half the gear's range."""
    near = [p for p in points if p["gear"] == gear and p["ppm"] != 0 and abs(p["ppm"]) <= p["range"] / 2]
    if not near:
        return 0.0
    ppm = np.array([p["ppm"] for p in near], dtype=float)
    mean = np.array([p["mean"] for p in near])
    return float(np.dot(ppm, mean) / np.dot(ppm, ppm))


def sign_failures(points, sigmas=3.0):
    """Return the curve points whose mean F has the wrong sign.

    Inside its gear's band a point fails unless its mean has the sign of the error by more than sigmas
    standard errors. Below the band, where the pair turns too little per sub-window to resolve, it
    fails only on a wrong sign by more than sigmas standard errors. Beyond the band the gear is not
    used.
    """
    failed = []
    for point in points:
        if point["ppm"] == 0 or abs(point["ppm"]) > point["range"]:
            continue
        error = point["std"] / np.sqrt(max(point["vectors"], 1))
        signed = np.sign(point["ppm"]) * point["mean"]
        if abs(point["ppm"]) >= point["low"]:
            if signed <= sigmas * error:
                failed.append(point)
        elif signed < -sigmas * error:
            failed.append(point)
    return failed


def curve_report(result):
    lines = [f"{result['table']}: mean F / spread in units of 1e6 per vector, and the share of windows without a "
             f"full turn"]
    by_gear = {}
    for point in result["points"]:
        by_gear.setdefault(point["gear"], []).append(point)
    for gear, points in by_gear.items():
        cells = " ".join(f"{p['ppm']:+d}:{p['mean'] / 1e6:+.2f}/{p['std'] / 1e6:.2f}/{p['no turn']:.2f}"
                         for p in points)
        lines.append(f"  gear {gear} ({points[0]['low']:.0f} to {points[0]['range']:.0f} ppm) {cells}")
    failed = sign_failures(result["points"])
    lines.append(f"  sign of mean F inside the gear ranges: {'right' if not failed else 'WRONG at ' + str(len(failed))}")

    # linearize the frequency loop of every gear from the slope of its curve
    cfg = result["cfg"]
    for gear in by_gear:
        slope = loop_slope(result["points"], gear)
        loop = cdr_linear.FrequencyLoop(slope, cfg["fd_m_shift"] + gear, cfg["fd_gain"])
        crossover, margin = loop.margins()
        settle, overshoot = loop.settling()
        lines.append(f"  gear {gear} frequency loop: slope {slope:.0f} per ppm per vector, crossover "
                     f"{crossover / 1e6:.2f} MHz, phase margin {margin:.1f} degrees, 10 % settling in {settle} "
                     f"cycles, overshoot {overshoot:.2f}")
    return lines


def start_report(result):
    runs = result["runs"]
    lines = [f"{result['table']}:"]
    for ppm in sorted({r["ppm"] for r in runs}):
        group = [r for r in runs if r["ppm"] == ppm]
        first = [r["captures"][0] for r in group if r["captures"]]
        held = [r for r in group if r.get("held")]
        side = [r for r in group if "settled" in r and abs(r["settled"]) > 16]
        errors = [c["error"] for c in first]
        cycles = [c["cycle"] for c in first]
        lines.append(f"  {ppm:+5.0f} ppm: {len(first)} of {len(group)} captured, {len(held)} held, "
                     f"{len(side)} at a side zero, {sum(len(r['slews']) for r in group)} slews; capture at "
                     f"{min(cycles, default=0)} to {max(cycles, default=0)} cycles, error "
                     f"{min(errors, default=0):+.1f} to {max(errors, default=0):+.1f} ppm")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=TABLE_SYMBOLS, help="symbols per step of every table")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--profiles", nargs="*", default=[p.name for p in PROFILES])
    parser.add_argument("--states", nargs="*", default=list(STATES))
    parser.add_argument("--vectors", type=int, default=800, help="vectors per point of the F curves")
    parser.add_argument("--phases", type=int, default=16, help="starting phases per offset")
    parser.add_argument("--offsets", type=float, nargs="*", default=[-200.0, -100.0, 0.0, 100.0, 200.0])
    parser.add_argument("--cycles", type=int, default=9000, help="cycles of every acquisition")
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE", help="fields in place of the reset values")
    parser.add_argument("--studies", nargs="*", default=["curves", "turns", "lockin", "starts"])
    parser.add_argument("--json", help="file for the results")
    args = parser.parse_args()
    cfg = analysis_cfg(**{name: int(value, 0) for name, value in (item.split("=") for item in args.set)})
    started = time.time()
    print("fields: " + ", ".join(f"{k} {cfg[k]}" for k in list(FD_RESET) + list(GAIN_RESET)), flush=True)

    with multiprocessing.Pool(args.jobs) as pool:
        cases = [(name, state, args.symbols) for state in args.states for name in args.profiles]
        tables = pool.map(build_table, cases)
        print(f"built {len(tables)} word tables of {args.symbols} symbols per step ({time.time() - started:.0f} s)",
              flush=True)
        results = {"tables": []}
        for table in tables:
            zeros = table.stable_zeros()
            curve = table.curve()
            summary = {"table": table.name, "zero": float(table.zero), "zeros": zeros,
                       "p": [float(curve["p"].min()), float(curve["p"].max())],
                       "q": [float(curve["q"].min()), float(curve["q"].max())], "q_mean": curve["q_mean"],
                       "p_std": curve["p_std"], "q_std": curve["q_std"]}
            results["tables"].append(summary)
            print(f"{table.name}: main zero at step {table.zero:+.1f}, stable zeros from it "
                  + ", ".join(f"{z:+.1f} (Q {q:.0f})" for z, q in zeros)
                  + f"; mean P from {summary['p'][0]:.0f} to {summary['p'][1]:.0f}, mean Q from {summary['q'][0]:.0f} "
                  f"to {summary['q'][1]:.0f} (over the UI {summary['q_mean']:.0f}), spread per word P {summary['p_std']:.0f}"
                  f", Q {summary['q_std']:.0f}", flush=True)
        if "curves" in args.studies:
            results["curves"] = []
            for result in pool.imap(curves_study, [(t, GEARS, CURVE_PPM, args.vectors, cfg) for t in tables]):
                results["curves"].append(result)
                print("\n".join(curve_report(result)) + f"\n  ({time.time() - started:.0f} s)", flush=True)
        if "turns" in args.studies:
            results["turns"] = []
            for result in pool.imap(turns_study, [(t, cfg, 200, TURN_PPM) for t in tables]):
                results["turns"].append(result)
                print(f"{result['table']}: windows without a full turn at the last gear "
                      + ", ".join(f"{p:+.0f} ppm {v:.2f}" for p, v in result["no turn"].items())
                      + "; doubles at rest " + ", ".join(f"gear {g} {v:.2f}" for g, v in result["rest double"].items())
                      + f" ({time.time() - started:.0f} s)", flush=True)
        if "beats" in args.studies:
            results["beats"] = []
            for result in pool.imap(beats_study, [(t, cfg, BEAT_WINDOWS, BEAT_PPM) for t in tables]):
                results["beats"].append(result)
                print(f"{result['table']}: share of still windows and pulses per 1,000 windows at the last gear "
                      + ", ".join(f"{p:+.0f} ppm {result['still'][p]:.2f}/{result['pulses'][p]:.0f}" for p in BEAT_PPM)
                      + f" ({time.time() - started:.0f} s)", flush=True)
        if "lockin" in args.studies:
            results["lockin"] = []
            for result in pool.imap(lock_in_study, [(t, cfg, 8, LOCK_IN_FORMS) for t in tables]):
                results["lockin"].append(result)
                print(f"{result['table']}: lock-in edge {result['edges']} ({time.time() - started:.0f} s)", flush=True)
        if "starts" in args.studies:
            results["starts"] = []
            work = [(t, args.offsets, args.phases, cfg, args.cycles) for t in tables]
            for result in pool.imap(starts_study, work):
                results["starts"].append(result)
                print("\n".join(start_report(result)) + f"\n  ({time.time() - started:.0f} s)", flush=True)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle)


if __name__ == "__main__":
    main()
