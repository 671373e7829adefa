"""CDR detector sweeps over the sampling phase"""

import argparse
import json
import multiprocessing
import time
from dataclasses import dataclass, replace

import numpy as np

from model import floatrx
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


def saturation_marks(x):
    """Mark sample n when sample n-1, n or n+1 of x (half-LSB) was at full scale, as the FFE does."""
    full = (x <= 2 * ADC_MIN) | (x >= 2 * ADC_MAX)
    return full | np.concatenate([[False], full[:-1]]) | np.concatenate([full[1:], [False]])


def detector(x, receiver, symbols):
    """Return the per-word means of both forms and the receiver figures at one phase.

    A pair with a marked sample contributes to neither form, and a marked lane to no error count.
    """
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
    marked = saturation_marks(x)
    kept = ~marked[1:] & ~marked[:-1]
    transition = kept & (d_now != d_then)
    outer = kept & (((d_now == 3) & (d_then == 0)) | ((d_now == 0) & (d_then == 3)))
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
        point[f"ne {threshold}"] = float(np.mean(word_sums((np.abs(e[1:]) > threshold) & ~marked[1:])))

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
    if sweep.state == "adapted":
        result["mse table"] = [[step, sweep.value(step, "mse db")] for step in TABLE_STEPS]
    return result


def checks(summary):
    """Return the acceptance checks of one sweep as (name, passed, detail)."""
    result = []
    for form in FORMS:
        found = summary["forms"][form]["stable"]
        result.append((f"one stable zero of the {form} form", len(found) == 1,
                       ", ".join(f"{z:+.1f}" for z, _ in found) or "none"))
    distance = summary.get("distance")
    result.append(("zeros of the two forms within 6 steps",
                   distance is not None and abs(distance) <= FORM_STEP_LIMIT,
                   "no zero" if distance is None else f"{distance:+.1f} steps"))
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
    if "at zero" in summary:
        lines.append(f"    at the tracking zero: {json.dumps({k: round(v, 3) for k, v in summary['at zero'].items()})}")
    for name, passed, detail in checks(summary):
        lines.append(f"    {name}: {'pass' if passed else 'FAIL'} ({detail})")
    return lines


def register_receiver(receiver):
    """Return a receiver on the register grids: taps in 1/128, levels in y units, alpha in 1/64."""
    return Receiver(np.round(128 * receiver.taps) / 128, np.round(receiver.levels), round(64 * receiver.alpha) / 64)


def run_case(arguments):
    return sweep_case(*arguments)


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
    args = parser.parse_args()
    start = time.time()

    # set the floor before the pool forks
    global norm_msb_min
    norm_msb_min = args.norm_msb_min
    print(f"normalization floor {norm_msb_min}", flush=True)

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
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1)


if __name__ == "__main__":
    main()
