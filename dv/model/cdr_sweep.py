"""CDR detector sweeps over the sampling phase"""

import argparse
import json
import multiprocessing
import time
from dataclasses import dataclass, replace

import numpy as np

from model import floatrx
from model.cdr import rsh
from model.channel import (ADC_MAX, ADC_MIN, LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE,
                           OPTICAL_CTLE_AMPLITUDE, OPTICAL_CTLE_SHAPE, OPTICAL_LEVELS, STEPS_PER_UI,
                           TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, UNIFORM_LEVELS, Channel,
                           ChannelConfig, Pulse, PulseShape, SymbolSource)
from model.fixed import CDR_NORM_MSB_MIN
from model.regs import LEVEL_CTRL, RegisterFile

N_LANES = 144
TABLE_STEP = STEPS_PER_UI // 16
TABLE_STEPS = tuple(range(-STEPS_PER_UI // 2, STEPS_PER_UI // 2 + 1, TABLE_STEP))
FORMS = ("acquisition", "tracking")
STATES = ("cold", "adapted")

# Take the levels, the transition minimum and the largest alpha at their reset values
RESET = RegisterFile()
DEFAULT_LEVELS = np.asarray(RESET.shadow_thr().level, dtype=float)
TR_MIN = RESET.cfg()["cdr_tr_min"]
ALPHA_MAX = ((RESET.values[LEVEL_CTRL] >> 24) & 0x3F) / 64
E_THRESHOLDS = (8, 12, 16, 20)
# The AGC holds the mean |x| at 32 half-LSB, so 16 ADC LSB
ADC_MEAN = 16.0
GUARD = 64
FIT_SYMBOLS = 1 << 18
FIT_STEPS = 4
# Zeros of the two forms may differ by as much as pi_code moves in one cycle
FORM_STEP_LIMIT = 6
MSE_LIMIT_DB = 0.5
# freq units per ppm at 144 lanes, 2**16 per step and 128 steps per UI
FREQ_PER_PPM = (1 << 16) * STEPS_PER_UI * N_LANES * 1e-6
FAR_END_PPM = 200
# A side lobe must stay below this share of the sweep drive
SIDE_LOBE_LIMIT = 0.5
norm_msb_min = CDR_NORM_MSB_MIN


@dataclass(frozen=True)
class Profile:
    name: str
    shape: PulseShape
    amplitude: float
    tx_levels: tuple
    snr_db: float
    mlse: bool

    def config(self, snr_db=None, seed=1):
        return ChannelConfig(shape=self.shape, amplitude=self.amplitude, tx_levels=self.tx_levels,
                             snr_db=self.snr_db if snr_db is None else snr_db, seed=seed)


# Error-rate SNR of each profile
# snr_db is floatrx.snr_for_ber() rounded to 0.1 dB, with MMSE taps and the slicer at alpha 0 on
# the testbench and optical profiles and the Viterbi at the MMSE alpha on the long-reach profile.
PROFILES = (
    Profile("testbench", TESTBENCH_CTLE_SHAPE, TESTBENCH_CTLE_AMPLITUDE, UNIFORM_LEVELS, 20.1, False),
    Profile("long reach", LONG_REACH_CTLE_SHAPE, LONG_REACH_CTLE_AMPLITUDE, UNIFORM_LEVELS, 18.8, True),
    Profile("optical", OPTICAL_CTLE_SHAPE, OPTICAL_CTLE_AMPLITUDE, OPTICAL_LEVELS, 20.7, False),
)


def profile_named(name):
    return next(p for p in PROFILES if p.name == name)


@dataclass
class Receiver:
    """FFE taps (1.0 is the register value 128), detector levels and alpha."""

    taps: np.ndarray
    levels: np.ndarray
    alpha: float = 0.0


def cold_receiver():
    taps = np.zeros(floatrx.N_TAPS)
    taps[floatrx.MAIN_TAP] = 1.0
    return Receiver(taps, DEFAULT_LEVELS.copy())


class Stimulus:
    """One symbol record and one noise record, reused at every phase."""

    def __init__(self, profile, count, snr_db=None, seed=1):
        cfg = profile.config(snr_db, seed)
        channel = Channel(replace(cfg, n_lanes=1))
        self.profile = profile
        self.snr_db = cfg.snr_db
        self.pulse = Pulse(cfg.shape)
        self.symbols = np.asarray(SymbolSource(seed=seed).levels(count), dtype=np.int64)
        self.values = channel.tx_levels[self.symbols]
        self.noise = np.random.default_rng(seed + 7919).normal(0.0, channel.noise_sigma, count)
        self.amplitude = cfg.amplitude
        self.last = (None, None)

    def x(self, step):
        """Return x in half-LSB at a phase in steps from the pulse peak, with the AGC settled."""
        if self.last[0] != step:
            cursors = self.pulse.cursors(step / STEPS_PER_UI)
            pre = self.pulse.pre
            analog = self.amplitude * np.convolve(self.values, cursors)[pre: pre + len(self.values)] + self.noise
            gain = ADC_MEAN / np.mean(np.abs(analog[GUARD:-GUARD]))
            self.last = (step, 2.0 * np.clip(np.floor(gain * analog + 0.5), ADC_MIN, ADC_MAX))
        return self.last[1]


def equalize(x, taps):
    return np.convolve(x, taps)[floatrx.MAIN_TAP: floatrx.MAIN_TAP + len(x)]


def decide(y, levels, alpha):
    """Return the decisions of the 1-tap DFE on the 1+alpha*D target."""
    thresholds = floatrx.thresholds_of(levels)
    if alpha == 0.0:
        return np.searchsorted(thresholds, y, side="left").astype(np.int64)

    # compose the maps from the previous decision by doubling
    # Row n holds the composition of the last span maps. Once every row is constant the older
    # decisions no longer matter, so the loop stops long before it spans the record.
    maps = np.stack([np.searchsorted(thresholds, y - alpha * level, side="left") for level in levels], axis=1)
    span = 1
    while span < len(y):
        tail = maps[span - 1:]
        if all(np.array_equal(tail[:, 0], tail[:, k]) for k in range(1, len(levels))):
            break
        maps[span:] = np.take_along_axis(maps[span:], maps[:-span], axis=1)
        span *= 2
    return maps[:, 0].astype(np.int64)


def normalize(total, count, minimum):
    """Return the per-word P of the loop: the sum scaled by 64 over the leading one of its count.

    Counts below 2**CDR_NORM_MSB_MIN get the scale of that count.
    """
    scale = 64.0 / 2.0 ** np.maximum(np.floor(np.log2(np.maximum(count, 1))), norm_msb_min)
    return np.where(count >= minimum, total * scale, 0.0)


def detector(x, receiver, symbols):
    """Return the per-word means of both forms and the receiver figures at one phase."""
    levels = receiver.levels
    y = equalize(x, receiver.taps)
    d = decide(y, levels, receiver.alpha)
    level = levels[d]
    before = np.concatenate([[levels[0]], level[:-1]])
    e = y - level - receiver.alpha * before

    # pair every lane with the lane before it
    x_now, x_then = x[1:], x[:-1]
    d_now, d_then = d[1:], d[:-1]
    a_now, a_then = level[1:], level[:-1]
    transition = d_now != d_then
    outer = ((d_now == 3) & (d_then == 0)) | ((d_now == 0) & (d_then == 3))
    term = x_now * a_then - x_then * a_now
    per_tau = x_now * a_now / 64.0

    # cut the record into words
    words = (len(x) - 1 - 2 * GUARD) // N_LANES
    span = slice(GUARD, GUARD + words * N_LANES)

    def word_sums(values):
        return values[span].reshape(words, N_LANES).sum(axis=1)

    n_tracking = word_sums(transition.astype(float))
    n_acquisition = word_sums(outer.astype(float))
    minimum_acquisition = max(1, TR_MIN >> 4)
    point = {
        "tracking": float(np.mean(normalize(word_sums(np.where(transition, term, 0.0)), n_tracking, TR_MIN))),
        "acquisition": float(np.mean(normalize(word_sums(np.where(outer, term, 0.0)), n_acquisition,
                                               minimum_acquisition))),
        "per tau": float(np.mean(normalize(word_sums(np.where(transition, per_tau, 0.0)), n_tracking, TR_MIN))),
        "transitions": float(np.mean(n_tracking)),
        "outer": float(np.mean(n_acquisition)),
        "informative": float(np.mean(n_acquisition >= minimum_acquisition)),
        "symbol errors": float(np.mean(d[span] != symbols[span])),
    }
    for threshold in E_THRESHOLDS:
        point[f"ne {threshold}"] = float(np.mean(word_sums(np.abs(e[1:]) > threshold)))

    # measure the MSE against the transmitted symbols over the level power
    goal = levels[symbols] + receiver.alpha * np.concatenate([[levels[symbols[0]]], levels[symbols[:-1]]])
    power = float(np.mean(levels[symbols[span]] ** 2))
    point["mse db"] = float(10 * np.log10(np.mean((y[span] - goal[span]) ** 2) / power))
    return point


def adapted_receiver(stimulus, step, count=FIT_SYMBOLS):
    """Return the least-squares taps, levels and alpha at a phase, with c[4] at 128 and c[5] at 0.

    The levels are a common gain times the transmitted levels, where the level estimator settles
    on a linear channel, and the fit uses the transmitted symbols. c[5] holds while alpha adapts.
    """
    x = stimulus.x(step)[:count]
    symbol = stimulus.values[:count]
    before = np.concatenate([[symbol[0]], symbol[:-1]])
    held = {floatrx.MAIN_TAP: 1.0, floatrx.MAIN_TAP + 1: 0.0}
    free = [k for k in range(floatrx.N_TAPS) if k not in held]
    width = len(free)

    # solve y = gain * (a[n] + alpha * a[n-1]) for the free taps, gain and gain * alpha
    rows = slice(GUARD, len(x) - GUARD)
    matrix = np.empty((rows.stop - rows.start, width + 2), order="F")
    for column, k in enumerate(free):
        matrix[:, column] = x[rows.start + floatrx.MAIN_TAP - k: rows.stop + floatrx.MAIN_TAP - k]
    matrix[:, width] = -symbol[rows]
    matrix[:, width + 1] = -before[rows]
    fixed = x[rows.start: rows.stop]
    gram = matrix.T @ matrix
    right = matrix.T @ -fixed
    solution = np.linalg.solve(gram, right)
    alpha = solution[width + 1] / solution[width]

    # hold alpha at its bound and solve for the taps and the gain alone
    if not 0.0 <= alpha <= ALPHA_MAX:
        alpha = min(max(alpha, 0.0), ALPHA_MAX)
        blend = np.zeros((width + 2, width + 1))
        blend[:width + 1, :width + 1] = np.eye(width + 1)
        blend[width + 1, width] = alpha
        solution = blend @ np.linalg.solve(blend.T @ gram @ blend, blend.T @ right)

    taps = np.zeros(floatrx.N_TAPS)
    taps[floatrx.MAIN_TAP] = 1.0
    taps[free] = solution[:width]
    levels = solution[width] * np.asarray(stimulus.profile.tx_levels)
    return Receiver(taps, levels, float(alpha))


class Sweep:
    """Detector figures over the phase for one stimulus and one receiver state, kept per step."""

    def __init__(self, stimulus, state, tau=0):
        self.stimulus = stimulus
        self.state = state
        self.tau = tau
        self.points = {}
        self.receivers = {}
        self.cold = cold_receiver()

    def receiver(self, step):
        if self.state == "cold":
            return self.cold
        if step not in self.receivers:
            self.receivers[step] = adapted_receiver(self.stimulus, step)
        return self.receivers[step]

    def at(self, step, receiver=None):
        if receiver is not None:
            return detector(self.stimulus.x(step), receiver, self.stimulus.symbols)
        if step not in self.points:
            self.points[step] = detector(self.stimulus.x(step), self.receiver(step), self.stimulus.symbols)
        return self.points[step]

    def term(self, point, form):
        """Return one form's P of a point, the tracking form with this sweep's tau."""
        if form == "tracking":
            return point[form] + self.tau * point["per tau"]
        return point[form]

    def value(self, step, form):
        return self.term(self.at(step), form)

    def table(self):
        return [(step, self.at(step)) for step in TABLE_STEPS]

    def slope(self, step, form, receiver=None):
        """Return the straight-line slope of P over the 8 steps around a phase."""
        around = range(step - FIT_STEPS + 1, step + FIT_STEPS + 1)
        values = [self.term(self.at(s, receiver), form) for s in around]
        return float(np.polyfit(np.asarray(around, dtype=float), values, 1)[0])

    def zeros(self, form):
        """Return the zeros of one form as (step, slope in P per step per word), located step by step."""
        coarse = [self.value(step, form) for step in TABLE_STEPS]
        found = []
        for k in range(len(TABLE_STEPS) - 1):
            if np.sign(coarse[k]) == np.sign(coarse[k + 1]):
                continue
            low, high = TABLE_STEPS[k], TABLE_STEPS[k + 1]
            fine = [(step, self.value(step, form)) for step in range(low, high + 1)]
            for (s0, p0), (s1, p1) in zip(fine[:-1], fine[1:]):
                if np.sign(p0) != np.sign(p1):
                    zero = s0 + p0 / (p0 - p1)
                    found.append((wrap_step(zero), self.slope(s0, form)))
        return found

    def slip_mean(self, form):
        """Return the mean P over one UI of uniform phase from the 1/16 UI table."""
        return float(np.mean([self.value(step, form) for step in TABLE_STEPS[:-1]]))

    def best_mse(self):
        """Return the least MSE over the phase and its step, located step by step around the table minimum."""
        start = min(TABLE_STEPS, key=lambda step: self.value(step, "mse db"))
        around = range(start - TABLE_STEP + 1, start + TABLE_STEP)
        best = min(around, key=lambda step: self.value(step, "mse db"))
        return best, self.value(best, "mse db")


def wrap_step(step):
    """Return a phase in steps within [-64, 64)."""
    half = STEPS_PER_UI // 2
    return (step + half) % STEPS_PER_UI - half


def stable(zeros):
    return [z for z in zeros if z[1] < 0]


def nearest(zeros, step):
    return min(zeros, key=lambda z: abs(wrap_step(z[0] - step)), default=None)


def per_informative(point):
    return point["acquisition"] / point["informative"] if point["informative"] else 0.0


def lobes(table, zero, measure=None):
    """Return the main-lobe peak and the largest P outside it, per informative word, for each sweep direction.

    table holds (step, point) over one UI with the last row repeating the first, and zero is the
    stable zero of the acquisition form. A downward sweep is held by the positive lobe before the
    zero, an upward sweep by the negative lobe after it. With measure, a function from a step to a
    point, every peak is located again at 2-step spacing within half a table step.
    """
    steps = [step for step, _ in table[:-1]]
    values = np.array([per_informative(point) for _, point in table[:-1]])
    count = len(values)

    def peak(k, sign):
        if measure is None:
            return float(values[k]), steps[k]
        around = [(values[k], steps[k])] + [(per_informative(measure(steps[k] + offset)), steps[k] + offset)
                                             for offset in (-4, -2, 2, 4)]
        value, step = max(around, key=lambda item: sign * item[0])
        return float(value), wrap_step(step)

    # find the sign change from + to - next to the zero
    crossings = [k for k in range(count) if values[k] > 0 >= values[(k + 1) % count]]
    if not crossings:
        return None
    start = min(crossings, key=lambda k: abs(wrap_step(steps[k] + TABLE_STEP / 2 - zero)))

    # walk each main lobe away from the zero while it keeps its sign
    positive = []
    k = start
    while values[k] > 0 and len(positive) < count:
        positive.append(k)
        k = (k - 1) % count
    negative = []
    k = (start + 1) % count
    while values[k] < 0 and len(negative) < count:
        negative.append(k)
        k = (k + 1) % count

    result = {}
    for direction, lobe, sign in (("downward", positive, 1.0), ("upward", negative, -1.0)):
        outside = [k for k in range(count) if k not in lobe and sign * values[k] > 0]
        main, main_step = peak(max(lobe, key=lambda k: sign * values[k]), sign)
        side, side_step = 0.0, None
        if outside:
            side, side_step = peak(max(outside, key=lambda k: sign * values[k]), sign)
        result[direction] = {"main": main, "main step": main_step, "side": side, "side step": side_step}
    return result


def error_rate(profile, snr_db, symbols, seed=5):
    """Return the floating-point receiver's BER on a profile at an SNR, and the alpha it used."""
    cfg = profile.config(snr_db, seed)
    alpha = floatrx.mmse_alpha(cfg) / 64.0 if profile.mlse else 0.0
    return floatrx.run(cfg, symbols, alpha, profile.mlse).ber, alpha


def summarize(sweep):
    """Return the zeros, Kd, slip mean and receiver figures of both forms of one sweep."""
    result = {"profile": sweep.stimulus.profile.name, "state": sweep.state, "snr_db": sweep.stimulus.snr_db,
              "symbols": len(sweep.stimulus.symbols), "tau": sweep.tau, "forms": {}}
    for form in FORMS:
        zeros = sweep.zeros(form)
        good = stable(zeros)
        main = nearest(good, 0.0)
        result["forms"][form] = {
            "zeros": zeros, "stable": good, "zero": None if main is None else main[0],
            "kd": None if main is None else main[1], "slip": sweep.slip_mean(form),
            "low": min(sweep.value(s, form) for s in TABLE_STEPS),
            "high": max(sweep.value(s, form) for s in TABLE_STEPS),
        }
    acquisition = result["forms"]["acquisition"]
    tracking = result["forms"]["tracking"]
    if acquisition["zero"] is not None and tracking["zero"] is not None:
        result["distance"] = wrap_step(tracking["zero"] - acquisition["zero"])
    if tracking["zero"] is not None:
        step = int(round(tracking["zero"]))
        point = sweep.at(step)
        result["steps per tau"] = -point["per tau"] / tracking["kd"]
        result["at zero"] = {key: point[key] for key in point if key.startswith("ne") or key in (
            "transitions", "outer", "informative", "symbol errors", "mse db")}
        if sweep.state == "adapted":
            receiver = sweep.receiver(step)
            best_step, best_db = sweep.best_mse()
            result["mse"] = {"zero": point["mse db"], "best": best_db, "best step": best_step,
                             "loss": point["mse db"] - best_db}
            result["receiver"] = {"taps": np.round(128 * receiver.taps).astype(int).tolist(),
                                  "levels": np.round(receiver.levels, 1).tolist(),
                                  "alpha": round(64 * receiver.alpha, 1)}

            # hold the state of the zero over the phase, as the loop sees a fast phase change or a slip
            result["held kd"] = {form: sweep.slope(step, form, receiver) for form in FORMS}
            held = [sweep.at(s, receiver) for s in TABLE_STEPS]
            result["held table"] = [[s, point] for s, point in zip(TABLE_STEPS, held)]
            result["held slip"] = {key: float(np.mean([sweep.term(point, key) if key in FORMS else point[key]
                                                       for point in held[:-1]]))
                                   for key in held[0] if key in FORMS or key.startswith("ne")}
    result["table"] = [[step, point] for step, point in sweep.table()]

    # judge the sweep on the state that the loop holds while it slips
    if sweep.state == "cold" and acquisition["zero"] is not None:
        result["lobes"] = lobes(result["table"], acquisition["zero"], sweep.at)
    elif "held table" in result:
        result["lobes"] = lobes(result["held table"], tracking["zero"], lambda s: sweep.at(s, receiver))
    if sweep.state == "adapted":
        result["mse table"] = [[step, sweep.value(step, "mse db")] for step in TABLE_STEPS]
    return result


def describe_side(lobe):
    if lobe["side step"] is None:
        return "none of the same sign"
    return f"{lobe['side']:+.0f} at step {lobe['side step']:+d}"


def sweep_drive(cfg=None):
    """Return the P per informative word that cancels the sweep step in the integrator."""
    cfg = cfg or RESET.cfg()
    return cfg["cdr_sweep_step"] << cfg["cdr_acq_ki_shift"]


def sweep_time(summary, cfg=None):
    """Return the UI of a cold sweep from the top to the far end at 200 ppm, nominal and with the slip pull.

    The sweep moves only on informative words, and a slipping loop pulls against it by its slip
    mean per informative word over the integral shift.
    """
    cfg = cfg or RESET.cfg()
    top = min(cfg["cdr_sweep_limit"], cfg["cdr_freq_limit"])
    span = top + round(FAR_END_PPM * FREQ_PER_PPM)
    share = float(np.mean([point["informative"] for _, point in summary["table"][:-1]]))
    pull = abs(summary["forms"]["acquisition"]["slip"]) / share / 2 ** cfg["cdr_acq_ki_shift"]
    step = cfg["cdr_sweep_step"]
    return {"span": span, "informative": share, "pull": pull / step,
            "nominal": span / step / share * N_LANES, "pulled": span / (step - pull) / share * N_LANES}


def checks(summary, drive=None):
    """Return the acceptance checks of one sweep as (name, passed, detail)."""
    drive = drive or sweep_drive()
    result = []
    for form in FORMS:
        found = summary["forms"][form]["stable"]
        result.append((f"one stable zero of the {form} form", len(found) == 1,
                       ", ".join(f"{z:+.1f}" for z, _ in found) or "none"))
    distance = summary.get("distance")
    result.append(("zeros of the two forms within 6 steps",
                   distance is not None and abs(distance) <= FORM_STEP_LIMIT,
                   "no zero" if distance is None else f"{distance:+.1f} steps"))
    found = summary.get("lobes")
    for direction in ("downward", "upward"):
        lobe = None if found is None else found[direction]
        result.append((f"{direction} sweep, main lobe holds the drive {drive}",
                       lobe is not None and abs(lobe["main"]) >= drive,
                       "no lobe" if lobe is None else f"{lobe['main']:+.0f}"))
        result.append((f"{direction} sweep, side lobes below half the drive",
                       lobe is not None and np.sign(lobe["main"]) * lobe["side"] < SIDE_LOBE_LIMIT * drive,
                       "no lobe" if lobe is None else describe_side(lobe)))
    if summary["state"] == "adapted":
        mse = summary.get("mse")
        result.append(("adapted MSE at the tracking zero within 0.5 dB of the best phase",
                       mse is not None and mse["loss"] <= MSE_LIMIT_DB,
                       "no zero" if mse is None else f"{mse['loss']:.2f} dB"))
    return result


def sweep_case(profile, state, symbols, snr_db=None, tau=0):
    sweep = Sweep(Stimulus(profile, symbols, snr_db), state, tau)
    return summarize(sweep)


def report(summary):
    """Return the printed lines of one sweep."""
    lines = [f"{summary['profile']} at {summary['snr_db']:.1f} dB, {summary['state']} state, "
             f"{summary['symbols']} symbols per phase, tau {summary['tau']}"]
    header = f"    {'phase/UI':>8} {'step':>5} {'P acq':>9} {'outer':>6} {'inform':>6} {'P trk':>9} {'trans':>6}"
    if summary["state"] == "adapted":
        header += f" {'MSE dB':>7}"
    lines.append(header)
    for step, point in summary["table"]:
        line = (f"    {step / STEPS_PER_UI:8.4f} {step:5d} {point['acquisition']:9.0f} {point['outer']:6.1f} "
                f"{point['informative']:6.3f} {point['tracking'] + summary['tau'] * point['per tau']:9.0f} "
                f"{point['transitions']:6.1f}")
        if summary["state"] == "adapted":
            line += f" {point['mse db']:7.2f}"
        lines.append(line)
    for form in FORMS:
        found = summary["forms"][form]
        zeros = ", ".join(f"{z:+.1f} ({'stable' if k < 0 else 'unstable'}, {k:+.0f})" for z, k in found["zeros"])
        lines.append(f"    {form:<12} zeros at step {zeros or 'none'}; slip mean {found['slip']:.0f}; "
                     f"P from {found['low']:.0f} to {found['high']:.0f}")
    if "steps per tau" in summary:
        lines.append(f"    tracking zero moves {summary['steps per tau']:+.3f} steps per unit of tau")
    if "mse" in summary:
        mse = summary["mse"]
        lines.append(f"    MSE {mse['zero']:.2f} dB at the tracking zero, best {mse['best']:.2f} dB at step "
                     f"{mse['best step']:+d}, loss {mse['loss']:.2f} dB")
        held = summary["held kd"]
        lines.append(f"    held at the zero: Kd acquisition {held['acquisition']:+.0f}, "
                     f"tracking {held['tracking']:+.0f}; receiver {summary['receiver']}")
        slip = summary["held slip"]
        lines.append("    held over one UI: " + ", ".join(f"{key} {value:.1f}" for key, value in slip.items()))
    for direction, lobe in (summary.get("lobes") or {}).items():
        lines.append(f"    {direction} sweep, P per informative word: main lobe {lobe['main']:+.0f} at step "
                     f"{lobe['main step']:+d}, largest outside {describe_side(lobe)}")
    if "at zero" in summary:
        lines.append(f"    at the tracking zero: {json.dumps({k: round(v, 3) for k, v in summary['at zero'].items()})}")
    for name, passed, detail in checks(summary):
        lines.append(f"    {name}: {'pass' if passed else 'FAIL'} ({detail})")
    return lines


# --- capture runs of a sweeping loop

# Block clock, whole loop delay in cycles (16 in the block, 2 in the testbench) and record per step
CLOCK_HZ = 368.9e6
LOOP_DELAY = 18
CAPTURE_SYMBOLS = 1 << 18


def register_receiver(receiver):
    """Return a receiver on the register grids: taps in 1/128, levels in y units, alpha in 1/64."""
    return Receiver(np.round(128 * receiver.taps) / 128, np.round(receiver.levels), round(64 * receiver.alpha) / 64)


def word_terms(x, receiver, lanes=N_LANES):
    """Return the acquisition P and the outer-transition count of every word, in the integer form of the loop."""
    levels = receiver.levels
    y = equalize(x, receiver.taps)
    d = decide(y, levels, receiver.alpha)
    level = levels[d].astype(np.int64)
    xi = x.astype(np.int64)
    outer = ((d[1:] == 3) & (d[:-1] == 0)) | ((d[1:] == 0) & (d[:-1] == 3))
    term = np.where(outer, xi[1:] * level[:-1] - xi[:-1] * level[1:], 0)
    words = (len(x) - 1 - 2 * GUARD) // lanes
    span = slice(GUARD, GUARD + words * lanes)
    total = term[span].reshape(words, lanes).sum(axis=1)
    count = outer[span].reshape(words, lanes).sum(axis=1)
    shift = np.maximum(np.floor(np.log2(np.maximum(count, 1))).astype(np.int64), norm_msb_min)
    return np.where(count > 0, (total << 6) >> shift, 0), count


class CaptureTable:
    """Per-word acquisition P and outer counts at every interpolator step, for one profile and state.

    The adapted state is the receiver fitted at the acquisition zero of the cold state and held
    over the phase, as the taps and alpha hold while the loop is not captured.
    """

    def __init__(self, profile, state, symbols=CAPTURE_SYMBOLS, lanes=N_LANES, seed=1):
        self.stimulus = Stimulus(profile, symbols, seed=seed)
        self.state = state
        cold = cold_receiver()
        steps = range(-STEPS_PER_UI // 2, STEPS_PER_UI // 2)
        table = {step: word_terms(self.stimulus.x(step), cold, lanes) for step in steps}
        self.zero = self.find_zero(table)
        if state == "adapted":
            receiver = register_receiver(adapted_receiver(self.stimulus, int(round(self.zero))))
            table = {step: word_terms(self.stimulus.x(step), receiver, lanes) for step in steps}
            self.zero = self.find_zero(table)
        self.p = np.stack([table[step][0] for step in steps])
        self.count = np.stack([table[step][1] for step in steps])

    @staticmethod
    def find_zero(table):
        """Return the stable zero of the mean P nearest the pulse peak, from the step table."""
        steps = sorted(table)
        mean = np.array([np.mean(table[step][0]) for step in steps])
        found = [steps[k] + mean[k] / (mean[k] - mean[k + 1]) for k in range(len(steps) - 1)
                 if mean[k] > 0 >= mean[k + 1]]
        return min(found, key=abs)


@dataclass
class LoopRun:
    """One run of the integer loop of the acquisition form with the sweep always on."""

    ppm: float
    freq: int
    direction: int
    cycles: int
    phase: float = 0.0
    sj_amp_ui: float = 0.0
    sj_freq_hz: float = 0.0
    freq_limit: int = None
    seed: int = 1


def loop_windows(table, run, cfg=None, after=None, switch=None):
    """Return the windows of one run: the sum of the sweep-signed integral term, the informative sweep words,
    the turn flag, the unwrapped phase against the channel and the frequency at the window ends.

    The detector value of a cycle is one word of the table at the step that the code and the channel
    give, dithered between steps, so a word carries the data and noise of one real word. The code of
    a cycle moves with the increment of the word sampled LOOP_DELAY cycles before. With after,
    the words come from that table from cycle switch on, as after a bank restore.
    """
    cfg = cfg or RESET.cfg()
    rng = np.random.default_rng(run.seed)
    limit = cfg["cdr_freq_limit"] if run.freq_limit is None else run.freq_limit
    top = min(cfg["cdr_sweep_limit"], limit)
    step = cfg["cdr_sweep_step"]
    ki = cfg["cdr_acq_ki_shift"]
    kp = cfg["cdr_acq_kp_shift"]
    kp_gain = cfg["cdr_acq_kp_gain"]
    window = 1 << cfg["lock_window"]
    step_max = 6 << 16
    drift = run.ppm * 1e-6 * N_LANES * STEPS_PER_UI
    jitter = run.sj_amp_ui * STEPS_PER_UI
    omega = 2 * np.pi * run.sj_freq_hz / CLOCK_HZ
    words = table.p.shape[1]
    half = STEPS_PER_UI // 2

    freq, direction = run.freq, run.direction
    accumulator = 0
    pending = [min(max(freq, -step_max), step_max)] * (LOOP_DELAY - 1)
    dither = rng.random(run.cycles)
    pick = rng.integers(0, words, run.cycles)
    result = []
    pull = informative = 0
    turn = False
    start_phase = start_freq = None
    for cycle in range(run.cycles):
        if after is not None and cycle == switch:
            table = after

        # sample one word at the phase of the code against the channel
        phase = accumulator / 65536 + run.phase + drift * cycle - jitter * np.sin(omega * cycle)
        if cycle % window == 0:
            start_phase, start_freq = phase, freq
        index = int(np.floor(phase + dither[cycle])) + half
        index %= STEPS_PER_UI
        p = int(table.p[index, pick[cycle]])
        ok = table.count[index, pick[cycle]] > 0

        # loop filter of the acquisition form with the sweep on
        pd = p if ok else 0
        inc = min(max(rsh(pd << kp_gain, kp) + freq, -step_max), step_max)
        iterm = rsh(pd, ki) if ok else 0
        f1 = freq + iterm + ((-step if direction else step) if ok else 0)
        if ok:
            pull += iterm if direction else -iterm
            informative += 1
        new_direction = direction
        if f1 >= top:
            new_direction = 1
        if f1 <= -top:
            new_direction = 0
        turn = turn or new_direction != direction
        direction = new_direction
        freq = min(max(f1, -limit), limit)
        pending.append(inc)
        accumulator += pending.pop(0)

        if cycle % window == window - 1:
            result.append({"pull": pull, "words": informative, "turn": turn, "phase": (start_phase, phase),
                           "freq": (start_freq, freq), "direction": direction})
            pull = informative = 0
            turn = False
    return result


def capture_runs(windows, count, cfg=None):
    """Return every run of count consecutive windows without a turn, at every alignment.

    Each run gives its share (the sweep-signed integral term over the summed sweep), that integral
    term, its informative sweep words, the phase that the loop slipped over it in UI and the beat
    in ppm that this slip gives.
    """
    cfg = cfg or RESET.cfg()
    step = cfg["cdr_sweep_step"]
    result = []
    for start in range(len(windows) - count + 1):
        group = windows[start:start + count]
        if any(w["turn"] for w in group):
            continue
        words = sum(w["words"] for w in group)
        if words == 0:
            continue
        pull = sum(w["pull"] for w in group)
        slip = (group[-1]["phase"][1] - group[0]["phase"][0]) / STEPS_PER_UI
        cycles = count << cfg["lock_window"]
        result.append({"share": pull / (step * words), "pull": pull, "words": words, "slip": slip,
                       "beat": slip * 1e6 / (cycles * N_LANES), "direction": group[-1]["direction"]})
    return result


# Reset values of the capture rule against the slip of the acquisition form
CAPTURE_RULE = {"capture_frac": 15}
# A slipping run stays below the capture share by this many standard deviations of its runs
SLIP_SIGMAS = 4

# Beyond the lock-in edge a run slips by at least one UI, and a loop that tracks by less than a quarter
SLIP_UI = 1.0
TRACK_UI = 0.25
SLIP_BEYOND_PPM = (100,)
APPROACH_PPM = (-100.0, 0.0, 100.0)
CAPTURE_SEEDS = 8
TRACK_WINDOWS = 130
SJ_UI = 0.04
SJ_HZ = 1.0e6


def capture_scenarios(table, cfg=None):
    """Return the loop runs of one table as (kind, run, windows to skip).

    The sweeps slip up and back down past a channel beyond either end of the range. The loops that
    track hold the sweep in both directions at +-100 ppm and at an offset equal to the frequency
    limit, with and without jitter, from the zero or from just below the channel.
    """
    cfg = cfg or RESET.cfg()
    top = min(cfg["cdr_sweep_limit"], cfg["cdr_freq_limit"])
    window = 1 << cfg["lock_window"]
    step = cfg["cdr_sweep_step"]
    span = 2 * int(2 * top / step / 0.85) + 4 * window
    limit = int(round(FAR_END_PPM * FREQ_PER_PPM))
    scenarios = []

    # slip up and back down past a channel beyond the bottom or the top
    for seed in range(CAPTURE_SEEDS):
        for beyond in SLIP_BEYOND_PPM:
            for sign in (1, -1):
                ppm = sign * (top / FREQ_PER_PPM + beyond)
                phase = table.zero + STEPS_PER_UI * seed / CAPTURE_SEEDS
                scenarios.append(("slip", LoopRun(ppm, -top, 0, span, phase, seed=seed), 0))

    # sweep up and down onto a channel inside the range, where the loop holds the sweep
    for seed in range(CAPTURE_SEEDS // 2):
        for ppm in APPROACH_PPM:
            phase = table.zero + STEPS_PER_UI * seed / (CAPTURE_SEEDS // 2)
            scenarios.append(("slip", LoopRun(ppm, -top, 0, span // 2, phase, seed=400 + seed), 0))
            scenarios.append(("slip", LoopRun(ppm, top, 1, span // 2, phase, seed=500 + seed), 0))

    # hold the sweep in both directions at +-100 ppm, after the drive has built up
    for seed in range(3):
        for ppm in (-100.0, 100.0):
            for direction in (0, 1):
                for amplitude in (0.0, SJ_UI):
                    name = "track" + (" jitter" if amplitude else "")
                    run = LoopRun(ppm, int(-ppm * FREQ_PER_PPM), direction, TRACK_WINDOWS * window, table.zero,
                                  amplitude, SJ_HZ, seed=100 + seed)
                    scenarios.append((name, run, 4))

    # hold it at the limit: down after the turn at the top, and up from the preset at the bottom
    for seed in range(3):
        for amplitude in (0.0, SJ_UI):
            name = "limit" + (" jitter" if amplitude else "")
            run = LoopRun(-FAR_END_PPM, limit - 2 * window * step, 0, TRACK_WINDOWS * window, table.zero,
                          amplitude, SJ_HZ, limit, seed=200 + seed)
            scenarios.append((name, run, None))
            run = LoopRun(FAR_END_PPM, -limit, 0, TRACK_WINDOWS * window, table.zero, amplitude, SJ_HZ, limit,
                          seed=300 + seed)
            scenarios.append((name, run, 4))
    return scenarios


def capture_study(arguments):
    """Return every run and every window of the scenarios of one profile and state.

    Each item is (kind, direction, share, slip in UI, beat in ppm).
    """
    name, state, count = arguments
    table = CaptureTable(profile_named(name), state)
    result = {"profile": name, "state": state, "zero": table.zero, "runs": [], "windows": []}
    for kind, run, skip in capture_scenarios(table):
        windows = loop_windows(table, run)
        if skip is None:
            # keep the windows after the first turn and the one that settles from it
            skip = next((k + 2 for k, w in enumerate(windows) if w["turn"]), len(windows))
        windows = windows[skip:]
        for label, size in (("runs", count), ("windows", 1)):
            for item in capture_runs(windows, size):
                result[label].append((kind, item["direction"], item["share"], item["slip"], item["beat"]))
    return result


def sweep_outcome(tables, run, capture_frac, cfg=None, switch=None, settle=24, last=8, restart=False):
    """Sweep with the capture rule of the lock detector until a capture, then hold the sweep and
    return where the loop captured and whether it tracks afterwards.

    tables holds the table in use before the cycle switch and the one after it (a bank restore).
    A capture is true when the phase moves by less than TRACK_UI over the last windows of the
    settle windows that follow it, with the sweep stopped.
    """
    cfg = dict(cfg or RESET.cfg())
    rng = np.random.default_rng(run.seed)
    limit = cfg["cdr_freq_limit"] if run.freq_limit is None else run.freq_limit
    top = min(cfg["cdr_sweep_limit"], limit)
    step = cfg["cdr_sweep_step"]
    ki = cfg["cdr_acq_ki_shift"]
    window = 1 << cfg["lock_window"]
    need = (step * capture_frac) >> 4
    count = max(cfg["lock_count"], 1)
    step_max = 6 << 16
    drift = run.ppm * 1e-6 * N_LANES * STEPS_PER_UI
    jitter = run.sj_amp_ui * STEPS_PER_UI
    omega = 2 * np.pi * run.sj_freq_hz / CLOCK_HZ
    half = STEPS_PER_UI // 2
    table = tables[0]
    words = table.p.shape[1]

    freq, direction = run.freq, run.direction
    accumulator = 0
    pending = [min(max(freq, -step_max), step_max)] * (LOOP_DELAY - 1)
    dither = rng.random(run.cycles)
    pick = rng.integers(0, words, run.cycles)
    captured_at = None
    phases = []
    res = informative = 0
    turn = False
    capture_run = run_sum = 0
    for cycle in range(run.cycles):
        if switch is not None and cycle == switch:
            table = tables[1]
            if restart:
                capture_run = run_sum = 0
        phase = accumulator / 65536 + run.phase + drift * cycle - jitter * np.sin(omega * cycle)
        index = (int(np.floor(phase + dither[cycle])) + half) % STEPS_PER_UI
        p = int(table.p[index, pick[cycle]])
        ok = table.count[index, pick[cycle]] > 0

        # loop filter, with the sweep until the capture
        pd = p if ok else 0
        inc = min(max(rsh(pd << cfg["cdr_acq_kp_gain"], cfg["cdr_acq_kp_shift"]) + freq, -step_max), step_max)
        iterm = rsh(pd, ki) if ok else 0
        sweep = 0 if captured_at is not None else (-step if direction else step)
        f1 = freq + iterm + (sweep if ok else 0)
        if ok and sweep:
            res += (iterm if direction else -iterm) - need
            informative += 1
        new_direction = direction
        if sweep and f1 >= top:
            new_direction = 1
        if sweep and f1 <= -top:
            new_direction = 0
        turn = turn or new_direction != direction
        direction = new_direction
        freq = min(max(f1, -limit), limit)
        pending.append(inc)
        accumulator += pending.pop(0)

        # judge the window
        if cycle % window == window - 1:
            phases.append(phase)
            if captured_at is None and informative >= cfg["lock_min_words"]:
                if turn:
                    capture_run = run_sum = 0
                else:
                    capture_run += 1
                    run_sum += res
                    if capture_run >= count:
                        if run_sum > 0:
                            captured_at = {"cycle": cycle, "freq": freq, "beat": (freq + run.ppm * FREQ_PER_PPM)
                                           / FREQ_PER_PPM, "direction": direction, "window": len(phases)}
                        capture_run = run_sum = 0
            res = informative = 0
            turn = False
            if captured_at is not None and len(phases) >= captured_at["window"] + settle:
                break
    if captured_at is None:
        return {"captured": False, "freq": freq}
    moved = abs(phases[-1] - phases[-1 - last]) / STEPS_PER_UI
    return dict(captured_at, captured=True, true=moved < TRACK_UI, moved=moved)


OUTCOME_PPM = (-200.0, -100.0, 0.0, 100.0, 200.0)
OUTCOME_FRACS = (12, 13, 14, 15)
OUTCOME_SEEDS = 8
OUTCOME_STATES = ("cold", "adapted", "restored", "cleared")
# cycles from the loss of lock to the bank restore with relock_timeout 1, a window and the marker path
RESTORE_CYCLE = 144


def outcome_study(arguments):
    """Return the first capture of sweeps onto every offset, in both directions, for every capture_frac.

    The state "restored" runs its first window on the held adapted receiver and the rest on the cold one,
    as a sweep after a loss of lock with an immediate bank restore. The state "cleared" does the same and
    clears the capture run at the restore.
    """
    name, state, seeds = arguments
    cfg = RESET.cfg()
    top = min(cfg["cdr_sweep_limit"], cfg["cdr_freq_limit"])
    limit = int(round(FAR_END_PPM * FREQ_PER_PPM))
    cold = CaptureTable(profile_named(name), "cold")
    tables = (cold, cold) if state == "cold" else None
    if state != "cold":
        adapted = CaptureTable(profile_named(name), "adapted")
        tables = (adapted, adapted) if state == "adapted" else (adapted, cold)
    switch = RESTORE_CYCLE if state in ("restored", "cleared") else None
    runs = []
    for seed in range(seeds):
        phase = cold.zero + STEPS_PER_UI * seed / seeds
        for amplitude in (0.0, SJ_UI):
            for ppm in OUTCOME_PPM:
                channel = -ppm * FREQ_PER_PPM
                for start, direction in ((-top, 0), (top, 1)):
                    cycles = int((abs(start - channel) + 150 * FREQ_PER_PPM) / 35) + 30 * 128
                    runs.append(("pass", ppm, direction, amplitude,
                                 LoopRun(ppm, start, direction, cycles, phase, amplitude, SJ_HZ, seed=seed)))

            # an offset at the frequency limit, from below the top and from the preset at the bottom
            runs.append(("limit", -FAR_END_PPM, 0, amplitude,
                         LoopRun(-FAR_END_PPM, limit - 60 * 1208, 0, 12000, phase, amplitude, SJ_HZ, limit, seed=seed)))
            runs.append(("limit", FAR_END_PPM, 0, amplitude,
                         LoopRun(FAR_END_PPM, -limit, 0, 8000, phase, amplitude, SJ_HZ, limit, seed=seed)))
    result = []
    for kind, ppm, direction, amplitude, run in runs:
        for frac in OUTCOME_FRACS:
            outcome = sweep_outcome(tables, run, frac, cfg, switch, restart=state == "cleared")
            outcome = {k: (bool(v) if isinstance(v, np.bool_) else float(v) if isinstance(v, np.floating) else v)
                       for k, v in outcome.items()}
            result.append(dict(outcome, profile=name, state=state, kind=kind, ppm=ppm, start=direction,
                               jitter=amplitude, frac=frac, seed=run.seed))
    return result


def slip_shares(tables, switch=None, skip=0, cfg=None, seeds=4):
    """Return the run and window shares of a loop that slips on downward passes, the direction in which
    the positive slip mean pulls against the sweep.

    The passes start at the top and run onto channels inside the range, where the loop holds the sweep,
    and past a channel beyond the bottom. tables holds the table of the pass and the one that
    replaces it at cycle switch. The first skip windows of a pass are left out of the runs.
    """
    cfg = cfg or RESET.cfg()
    top = min(cfg["cdr_sweep_limit"], cfg["cdr_freq_limit"])
    count = max(cfg["lock_count"], 1)
    zero = tables[0].zero
    runs, windows = [], []
    for seed in range(seeds):
        phase = zero + STEPS_PER_UI * seed / seeds
        for ppm in APPROACH_PPM + (top / FREQ_PER_PPM + SLIP_BEYOND_PPM[0],):
            cycles = int((top + ppm * FREQ_PER_PPM) / 35) if ppm < top / FREQ_PER_PPM else int(2 * top / 35)
            run = LoopRun(ppm, top, 1, cycles, phase, seed=600 + seed)
            found = loop_windows(tables[0], run, cfg, tables[-1], switch)[skip:]
            runs += [r["share"] for r in capture_runs(found, count, cfg)
                     if abs(r["slip"]) >= SLIP_UI and r["direction"]]
            windows += [r["share"] for r in capture_runs(found, 1, cfg)
                        if abs(r["slip"]) >= SLIP_UI / count and r["direction"]]
    return np.asarray(runs), np.asarray(windows)


def tracking_shares(table, cfg=None, seeds=2):
    """Return the run shares of a loop that holds the sweep at +-100 ppm in both directions, with 0.04 UI
    of jitter at 1 MHz, and at an offset equal to the frequency limit after the turn at the top."""
    cfg = cfg or RESET.cfg()
    window = 1 << cfg["lock_window"]
    step = cfg["cdr_sweep_step"]
    count = max(cfg["lock_count"], 1)
    limit = int(round(FAR_END_PPM * FREQ_PER_PPM))
    shares = []
    for seed in range(seeds):
        found = []
        for ppm in (-100.0, 100.0):
            for direction in (0, 1):
                run = LoopRun(ppm, int(-ppm * FREQ_PER_PPM), direction, TRACK_WINDOWS * window, table.zero, SJ_UI,
                              SJ_HZ, seed=700 + seed)
                found.append(loop_windows(table, run, cfg)[4:])
        run = LoopRun(-FAR_END_PPM, limit - 2 * window * step, 0, TRACK_WINDOWS * window, table.zero, SJ_UI, SJ_HZ,
                      limit, seed=800 + seed)
        windows = loop_windows(table, run, cfg)
        found.append(windows[next((k + 2 for k, w in enumerate(windows) if w["turn"]), len(windows)):])
        for windows in found:
            shares += [r["share"] for r in capture_runs(windows, count, cfg) if abs(r["slip"]) < TRACK_UI]
    return np.asarray(shares)


def share_line(label, values, worst):
    values = np.asarray(values)
    if len(values) == 0:
        return f"{label:<24} {0:6d}"
    extreme = values.max() if worst > 0 else values.min()
    return f"{label:<24} {len(values):6d} {values.mean():7.3f} {values.std():7.3f} {extreme:7.3f}"


def capture_report(result):
    """Return the printed lines of one capture study: slipping runs by direction, tracking runs by case."""
    lines = [f"{result['profile']}, {result['state']} state, acquisition zero at step {result['zero']:+.1f}"]
    cases = [("slip down", lambda kind, direction, slip: kind == "slip" and direction == 1, True),
             ("slip up", lambda kind, direction, slip: kind == "slip" and direction == 0, True)]
    for kind in ("track", "track jitter", "limit", "limit jitter"):
        cases.append((kind, lambda k, direction, slip, kind=kind: k == kind, False))
    for label, size in (("runs", 3), ("windows", 1)):
        lines.append(f"  {label:<22} {'count':>6} {'mean':>7} {'std':>7} {'worst':>7}")
        for name, select, slipping in cases:
            values = [share for kind, direction, share, slip, beat in result[label]
                      if select(kind, direction, slip) and (abs(slip) * (3 if label == "windows" else 1) >= SLIP_UI
                                                             if slipping else abs(slip) * (3 if label == "windows"
                                                                                           else 1) < TRACK_UI)]
            lines.append("    " + share_line(name, values, 1 if slipping else -1))
    return lines


def outcome_report(results):
    """Return the printed lines of the sweep outcomes: true, false and missed captures per capture_frac."""
    lines = [f"  {'profile':<11} {'state':<9} {'pass':<6} {'jitter':<6} " +
             " ".join(f"{'frac ' + str(frac):>14}" for frac in OUTCOME_FRACS)]
    groups = {}
    for item in results:
        kind = item["kind"] if item["kind"] == "limit" else ("up" if item["start"] == 0 else "down")
        key = (item["profile"], item["state"], kind, item["jitter"] > 0)
        outcome = "missed" if not item["captured"] else ("true" if item["true"] else "false")
        groups.setdefault(key, {}).setdefault(item["frac"], []).append(outcome)
    for (profile, state, kind, jitter), counts in groups.items():
        cells = [f"{c.count('true'):4d} {c.count('false'):4d} {c.count('missed'):4d}"
                 for c in (counts[frac] for frac in OUTCOME_FRACS)]
        lines.append(f"  {profile:<11} {state:<9} {kind:<6} {'SJ' if jitter else '-':<6} " + " ".join(
            f"{cell:>14}" for cell in cells))
    return lines


def run_case(arguments):
    return sweep_case(*arguments)


def capture_main(args, start):
    """Print the capture runs of a slipping and a tracking loop, and the first captures of whole passes."""
    profiles = [profile_named(name).name for name in args.profiles]
    count = max(RESET.cfg()["lock_count"], 1)
    print(f"capture runs of {count} windows, share = integral term over the summed sweep, "
          f"capture above capture_frac/16", flush=True)
    with multiprocessing.Pool(args.jobs) as pool:
        studies = [(name, state, count) for state in args.states for name in profiles]
        for result in pool.imap(capture_study, studies):
            print("\n".join(capture_report(result)) + f"\n  ({time.time() - start:.0f} s)", flush=True)
        print("\nfirst captures of whole passes: true, false and missed per capture_frac", flush=True)
        outcomes = []
        for result in pool.imap(outcome_study, [(name, state, args.outcome_seeds)
                                                for state in OUTCOME_STATES for name in profiles]):
            outcomes += result
        print("\n".join(outcome_report(outcomes)) + f"\n  ({time.time() - start:.0f} s)", flush=True)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(outcomes, handle)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=1 << 20, help="symbols per phase")
    parser.add_argument("--ber-symbols", type=int, default=1_000_000, help="symbols of each BER check, 0 skips it")
    parser.add_argument("--jobs", type=int, default=2, help="parallel cases")
    parser.add_argument("--profiles", nargs="*", default=[p.name for p in PROFILES])
    parser.add_argument("--states", nargs="*", default=list(STATES))
    parser.add_argument("--tau", type=int, default=0, help="offset of the tracking zero, in 1/64")
    parser.add_argument("--norm-msb-min", type=int, default=CDR_NORM_MSB_MIN,
                        help="least leading-one position of the normalization")
    parser.add_argument("--json", help="file for the summaries")
    parser.add_argument("--capture", action="store_true",
                        help="run the capture runs of the loop model instead of the sweeps")
    parser.add_argument("--outcome-seeds", type=int, default=OUTCOME_SEEDS,
                        help="starting phases of every pass of the capture outcomes")
    args = parser.parse_args()
    start = time.time()
    if args.capture:
        capture_main(args, start)
        return

    # set the floor before the pool forks
    global norm_msb_min
    norm_msb_min = args.norm_msb_min
    print(f"normalization floor {norm_msb_min}, sweep drive {sweep_drive()}", flush=True)

    # check the operating points
    profiles = [profile_named(name) for name in args.profiles]
    for profile in profiles if args.ber_symbols else ():
        ber, alpha = error_rate(profile, profile.snr_db, args.ber_symbols // (4 if profile.mlse else 1))
        receiver = f"Viterbi at alpha {alpha * 64:.0f}/64" if profile.mlse else "slicer at alpha 0"
        print(f"{profile.name}: {receiver}, BER {ber:.3g} at {profile.snr_db} dB "
              f"({time.time() - start:.0f} s)", flush=True)

    # sweep every profile in every state
    cases = [(profile, state, args.symbols, None, args.tau) for state in args.states for profile in profiles]
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for summary in pool.imap(run_case, cases):
            results.append(summary)
            print("\n" + "\n".join(report(summary)) + f"\n  ({time.time() - start:.0f} s)", flush=True)

    # time the cold sweep across the range
    for summary in results:
        if summary["state"] == "cold":
            budget = sweep_time(summary)
            print(f"{summary['profile']}: sweep of {budget['span']} units, {budget['informative']:.3f} of the words "
                  f"informative, slip pull {budget['pull']:.3f} of the step, {budget['nominal']:,.0f} UI nominal, "
                  f"{budget['pulled']:,.0f} UI with the pull", flush=True)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1)


if __name__ == "__main__":
    main()
