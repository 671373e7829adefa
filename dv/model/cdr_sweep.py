"""CDR detector sweeps over the sampling phase"""

import argparse
import multiprocessing
import time
from dataclasses import dataclass, replace

import numpy as np

from model import floatrx
from model.channel import (ADC_MAX, ADC_MIN, LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE,
                           OPTICAL_CTLE_AMPLITUDE, OPTICAL_CTLE_SHAPE, OPTICAL_LEVELS, STEPS_PER_UI,
                           TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, UNIFORM_LEVELS, Channel,
                           ChannelConfig, Pulse, PulseShape, SymbolSource)

N_LANES = 144
TABLE_STEP = STEPS_PER_UI // 16
TABLE_STEPS = tuple(range(-STEPS_PER_UI // 2, STEPS_PER_UI // 2 + 1, TABLE_STEP))
SWEEP_DRIVE = 72 * 2 ** 6
# The acquisition form integrates with acq_ki_shift (reset 5)
ACQ_DRIVE = 72 * 2 ** 5
# cdr_tr_min >> 4 at the reset value of cdr_tr_min
ACQ_TR_MIN = 16 >> 4
DEFAULT_LEVELS = floatrx.LEVEL_UNIT * np.asarray(UNIFORM_LEVELS)
# The AGC holds the mean |x| at 32 half-LSB, so 16 ADC LSB
ADC_MEAN = 16.0
FORMS = ("acquisition y", "acquisition e", "symmetric", "tracking")
# Alpha of each state after capture, as a share of its least-squares value
ALPHA_SHARES = (0.0, 0.5, 1.0)
GUARD = 64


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
# the testbench and optical profiles and the Viterbi at the MMSE alpha on the long-reach profile,
# as the tests of the raw profiles use them.
PROFILES = (
    Profile("testbench", TESTBENCH_CTLE_SHAPE, TESTBENCH_CTLE_AMPLITUDE, UNIFORM_LEVELS, 20.1, False),
    Profile("long reach", LONG_REACH_CTLE_SHAPE, LONG_REACH_CTLE_AMPLITUDE, UNIFORM_LEVELS, 18.8, True),
    Profile("optical", OPTICAL_CTLE_SHAPE, OPTICAL_CTLE_AMPLITUDE, OPTICAL_LEVELS, 20.7, False),
)


@dataclass
class Receiver:
    """Equalizer and level state seen by the detector (taps in units of the register value 128)."""

    taps: np.ndarray
    levels: np.ndarray
    alpha: float = 0.0
    tau: float = 0.0


def cold_receiver():
    """Return the main-cursor-only start with the default levels."""
    taps = np.zeros(floatrx.N_TAPS)
    taps[floatrx.MAIN_TAP] = 1.0
    return Receiver(taps, DEFAULT_LEVELS.copy())


class Stimulus:
    """One symbol record and one noise record, reused at every phase."""

    def __init__(self, profile, snr_db, count, seed=1):
        cfg = profile.config(snr_db, seed)
        channel = Channel(replace(cfg, n_lanes=1))
        self.profile = profile
        self.snr_db = snr_db
        self.pulse = Pulse(cfg.shape)
        self.symbols = np.asarray(SymbolSource(seed=seed).levels(count), dtype=np.int64)
        self.values = channel.tx_levels[self.symbols]
        self.noise = np.random.default_rng(seed + 7919).normal(0.0, channel.noise_sigma, count)
        self.amplitude = cfg.amplitude

    def adc(self, step):
        """Return the ADC samples at a phase in interpolator steps from the pulse peak, the AGC settled."""
        cursors = self.pulse.cursors(step / STEPS_PER_UI)
        pre = self.pulse.pre
        analog = self.amplitude * np.convolve(self.values, cursors)[pre: pre + len(self.values)] + self.noise
        gain = ADC_MEAN / np.mean(np.abs(analog[GUARD:-GUARD]))
        return np.clip(np.floor(gain * analog + 0.5), ADC_MIN, ADC_MAX)

    def equalized(self, step, receiver):
        """Return y, with x in half-LSB as the FFE sees it."""
        x = 2.0 * self.adc(step)
        return np.convolve(x, receiver.taps)[floatrx.MAIN_TAP: floatrx.MAIN_TAP + len(x)]


def decide(y, levels, alpha):
    """Return the decisions of the 1-tap DFE on the 1+alpha*D target."""
    thresholds = floatrx.thresholds_of(levels)
    if alpha == 0.0:
        return np.searchsorted(thresholds, y, side="left").astype(np.int64)

    # compose the maps from the previous decision to this one by doubling
    # Row n holds the composition of the last span maps, and once every row is constant the
    # older decisions no longer matter, so the loop stops long before it covers the record.
    maps = np.stack([np.searchsorted(thresholds, y - alpha * level, side="left") for level in levels], axis=1)
    span = 1
    while span < len(y):
        tail = maps[span - 1:]
        if all(np.array_equal(tail[:, 0], tail[:, k]) for k in range(1, len(levels))):
            break
        maps[span:] = np.take_along_axis(maps[span:], maps[:-span], axis=1)
        span *= 2
    return maps[:, 0].astype(np.int64)


def detector(y, receiver):
    """Return each form's mean P and contributing lanes per word, the tracking form's level power,
    and the share of words with enough outer transitions and the e form's mean P over those words."""
    levels = receiver.levels
    d = decide(y, levels, receiver.alpha)
    level = levels[d]
    before = np.concatenate([[levels[0]], level[:-1]])
    e = y - level - receiver.alpha * before

    # pair each lane with the lane before it
    d_now, d_then = d[1:], d[:-1]
    y_now, y_then = y[1:], y[:-1]
    e_now, e_then = e[1:], e[:-1]
    a_now, a_then = level[1:], level[:-1]
    transition = d_now != d_then
    outer = ((d_now == 3) & (d_then == 0)) | ((d_now == 0) & (d_then == 3))
    outer_sum = levels[0] + levels[3]

    terms = {
        "acquisition y": (np.where(outer, -(y_now + y_then) * a_now, 0.0), outer),
        "acquisition e": (np.where(outer, -(e_now + e_then + outer_sum) * a_now, 0.0), outer),
        "symmetric": (np.where(transition, e_now * a_then - e_then * a_now, 0.0), transition),
        "tracking": (np.where(transition, (receiver.tau / 64.0 * a_now - e_then) * a_now, 0.0), transition),
    }
    keep = slice(GUARD, len(y) - 1 - GUARD)
    result = {form: (N_LANES * float(np.mean(p[keep])), N_LANES * float(np.mean(used[keep])))
              for form, (p, used) in terms.items()}
    result["level power"] = N_LANES * float(np.mean(np.where(transition, a_now ** 2, 0.0)[keep]))

    # count whole words for the outer-transition minimum
    words = (len(y) - 1 - 2 * GUARD) // N_LANES
    span = slice(GUARD, GUARD + words * N_LANES)
    counts = outer[span].reshape(words, N_LANES).sum(axis=1)
    sums = terms["acquisition e"][0][span].reshape(words, N_LANES).sum(axis=1)
    ok = counts >= ACQ_TR_MIN
    result["outer ok"] = float(np.mean(ok))
    result["acquisition e per ok word"] = float(np.sum(sums[ok]) / max(int(np.sum(ok)), 1))
    return result


class Sweep:
    """Detector outputs over the phase for one stimulus, kept per step.

    receiver_at gives the receiver state at each phase in steps, fixed or adapted there.
    """

    def __init__(self, stimulus, receiver_at, tau=None, points=None):
        self.stimulus = stimulus
        self.receiver_at = receiver_at
        self.tau = tau
        self.points = {} if points is None else points

    def with_tau(self, tau):
        """Return the same sweep with the tracking form at another tau, sharing the points."""
        return Sweep(self.stimulus, self.receiver_at, tau, self.points)

    def at(self, step):
        """Return {form: (mean P per word, contributing lanes per word)} at a phase in steps."""
        if step not in self.points:
            receiver = self.receiver_at(step)
            self.points[step] = detector(self.stimulus.equalized(step, receiver), receiver)
        point = self.points[step]
        if self.tau is None:
            return point

        # move the tracking form to this sweep's tau, which is linear in tau
        shift = (self.tau - self.receiver_at(step).tau) / 64.0 * point["level power"]
        return dict(point, tracking=(point["tracking"][0] + shift, point["tracking"][1]))

    def value(self, step, form):
        return self.at(step)[form][0]

    def table(self):
        return [(step, self.at(step)) for step in TABLE_STEPS]

    def zeros(self, form, fit_steps=4):
        """Return the zeros of one form as (step, slope in P per step per word), found step by step."""
        coarse = [self.value(step, form) for step in TABLE_STEPS]
        found = []
        for k in range(len(TABLE_STEPS) - 1):
            if np.sign(coarse[k]) == np.sign(coarse[k + 1]):
                continue

            # refine the bracket at every step
            low, high = TABLE_STEPS[k], TABLE_STEPS[k + 1]
            fine = [(step, self.value(step, form)) for step in range(low, high + 1)]
            for (s0, p0), (s1, p1) in zip(fine[:-1], fine[1:]):
                if np.sign(p0) != np.sign(p1):
                    zero = s0 + p0 / (p0 - p1) * (s1 - s0)
                    around = range(s0 - fit_steps + 1, s0 + fit_steps + 1)
                    values = [self.value(step, form) for step in around]
                    slope = float(np.polyfit(np.asarray(around, dtype=float), values, 1)[0])
                    found.append((wrap_step(zero), slope))
        return found

    def slip_mean(self, form):
        """Return the mean of P over one UI of uniform phase from the 1/16 UI table."""
        return float(np.mean([self.value(step, form) for step in TABLE_STEPS[:-1]]))

    def zero_tau(self, step):
        """Return the tau (in 1/64) at which the tracking form reads zero at a phase."""
        point = self.at(step)
        tau = self.receiver_at(step).tau if self.tau is None else self.tau
        return tau - 64.0 * point["tracking"][0] / point["level power"]


def wrap_step(step):
    """Return a phase in steps within [-64, 64)."""
    half = STEPS_PER_UI // 2
    return (step + half) % STEPS_PER_UI - half


def stable(zeros):
    return [z for z in zeros if z[1] < 0]


def adapted_receiver(stimulus, step, tau=0.0, alpha_share=None, fit_symbols=1 << 18):
    """Return the least-squares taps, levels and alpha at a phase, with c[4] at 128 and c[3], c[5] at 0.

    The levels are a common gain times the transmitted levels, which is where the level estimator
    settles on this linear channel, and the fit uses the transmitted symbols. With alpha_share
    given, alpha is held at that share of its least-squares value and the taps and the gain are
    fitted again around it.
    """
    x = 2.0 * stimulus.adc(step)[:fit_symbols]
    symbol = stimulus.values[:fit_symbols]
    before = np.concatenate([[symbol[0]], symbol[:-1]])
    held = {floatrx.MAIN_TAP: 1.0, floatrx.MAIN_TAP - 1: 0.0, floatrx.MAIN_TAP + 1: 0.0}
    free = [k for k in range(floatrx.N_TAPS) if k not in held]
    count = len(free)

    # solve y = gain * (a[n] + alpha * a[n-1]) for the free taps, gain and gain * alpha
    rows = slice(GUARD, len(x) - GUARD)
    matrix = np.empty((rows.stop - rows.start, count + 2), order="F")
    for column, k in enumerate(free):
        matrix[:, column] = x[rows.start + floatrx.MAIN_TAP - k: rows.stop + floatrx.MAIN_TAP - k]
    matrix[:, count] = -symbol[rows]
    matrix[:, count + 1] = -before[rows]
    fixed = sum(value * x[rows.start + floatrx.MAIN_TAP - k: rows.stop + floatrx.MAIN_TAP - k]
                for k, value in held.items())
    gram = matrix.T @ matrix
    right = matrix.T @ -fixed
    solution = np.linalg.solve(gram, right)
    alpha = solution[count + 1] / solution[count]

    # hold alpha at its share and solve for the taps and the gain alone
    if alpha_share is not None:
        alpha *= alpha_share
        blend = np.zeros((count + 2, count + 1))
        blend[:count + 1, :count + 1] = np.eye(count + 1)
        blend[count + 1, count] = alpha
        solution = blend @ np.linalg.solve(blend.T @ gram @ blend, blend.T @ right)

    taps = np.zeros(floatrx.N_TAPS)
    for k, value in held.items():
        taps[k] = value
    taps[free] = solution[:count]
    levels = solution[count] * np.asarray(stimulus.profile.tx_levels)
    return Receiver(taps, levels, alpha, tau)


class Fits:
    """Receiver states fitted at each phase with alpha at one share, kept per step."""

    def __init__(self, stimulus, alpha_share):
        self.stimulus = stimulus
        self.alpha_share = alpha_share
        self.states = {}

    def __call__(self, step):
        if step not in self.states:
            self.states[step] = adapted_receiver(self.stimulus, step, alpha_share=self.alpha_share)
        return self.states[step]


def error_rate(profile, snr_db, symbols, seed=5):
    """Return the floating-point receiver's BER on a profile at an SNR, and the alpha it used."""
    cfg = profile.config(snr_db, seed)
    alpha = floatrx.mmse_alpha(cfg) / 64.0 if profile.mlse else 0.0
    return floatrx.run(cfg, symbols, alpha, profile.mlse).ber, alpha


def summarize(sweep, form):
    zeros = sweep.zeros(form)
    good = stable(zeros)
    return dict(zeros=zeros, stable=good, slip=sweep.slip_mean(form),
                kd=good[0][1] if len(good) == 1 else None,
                low=min(sweep.value(s, form) for s in TABLE_STEPS),
                high=max(sweep.value(s, form) for s in TABLE_STEPS))


def nearest(zeros, step):
    """Return the zero nearest a phase in steps, or None."""
    return min(zeros, key=lambda z: abs(wrap_step(z[0] - step)), default=None)


def accepts(summary, drive=SWEEP_DRIVE):
    """Return whether a form has exactly one stable zero and a slip mean below a third of its drive."""
    return len(summary["stable"]) == 1 and abs(summary["slip"]) < drive / 3


def accepts_e(sweep):
    """Return whether the e form passes the rule above against its own drive and reaches that drive
    both ways over informative words, as a sweep running both ways needs."""
    low, high = ok_word_range(sweep)
    return accepts(summarize(sweep, "acquisition e"), ACQ_DRIVE) and high >= ACQ_DRIVE and low <= -ACQ_DRIVE


def cold_sweep(profile, snr_db, symbols, seed=1):
    """Return the sweep at the main-cursor-only start."""
    receiver = cold_receiver()
    return Sweep(Stimulus(profile, snr_db, symbols, seed), lambda step: receiver)


def outer_words(sweep):
    """Return the mean share of words with enough outer transitions over one UI of uniform phase."""
    return float(np.mean([sweep.at(step)["outer ok"] for step in TABLE_STEPS[:-1]]))


def ok_word_range(sweep):
    """Return the least and largest mean P of the e form over informative words on the table."""
    values = [sweep.at(step)["acquisition e per ok word"] for step in TABLE_STEPS]
    return min(values), max(values)


def change_sweeps(stimulus, acquisition_zero, refit):
    """Return the sweeps of the y form's first round at the state reached at its zero.

    "fixed" keeps the taps, levels and alpha fitted at that zero at every phase, and "refit" is
    the sweep refitted at every phase with alpha free, both with tau 0. The "aligned" sweeps take
    the whole tau that puts the tracking zero nearest the acquisition zero.
    """
    step = int(round(acquisition_zero))
    receiver = adapted_receiver(stimulus, step)
    sweeps = {"fixed": Sweep(stimulus, lambda _: receiver), "refit": refit}
    for name in ("fixed", "refit"):
        tau = float(np.round(sweeps[name].zero_tau(step)))
        sweeps[name + " aligned"] = sweeps[name].with_tau(tau)
    return sweeps


@dataclass
class State:
    """The e form after capture with alpha at one share, refitted per phase and held at its zero."""

    alpha_share: float
    refit: Sweep
    zero: float = None
    held: Sweep = None


def state_sweeps(stimulus, start, shares=ALPHA_SHARES):
    """Follow the e form's zero from a phase through the states after capture.

    The refit sweep of a state fits the taps, levels and alpha again at every phase, as they
    follow a slow phase change, and its stable zero nearest the zero of the state before is where
    the loop settles. The held sweep keeps the state fitted at that zero at every phase, as the
    loop sees it over a slip or a step of the phase.
    """
    states = []
    place = start
    for share in shares:
        fits = Fits(stimulus, share)
        state = State(share, Sweep(stimulus, fits))
        found = nearest(stable(state.refit.zeros("acquisition e")), place)
        if found is not None:
            place = found[0]
            receiver = fits(int(round(place)))
            state.zero = place
            state.held = Sweep(stimulus, lambda _, held=receiver: held)
        states.append(state)
    return states


def tracking_distance(state):
    """Return the stable tracking zeros (tau 0) of a state, held and refitted, as steps from its e zero."""
    result = {}
    for name, sweep in (("held", state.held), ("refit", state.refit)):
        result[name] = [(wrap_step(z - state.zero), k) for z, k in stable(sweep.zeros("tracking"))]
    return result


def cold_case(profile, snr_db, symbols):
    """Sweep one profile at one SNR from the cold start and through the states after capture."""
    lines = [f"{profile.name} at {snr_db:.1f} dB, cold start"]
    sweep = cold_sweep(profile, snr_db, symbols)
    lines += format_table(sweep, with_outer=True)
    results = {form: summarize(sweep, form) for form in FORMS}
    lines += [describe(form, results[form]) for form in FORMS]
    spread = max(abs(point["acquisition e"][0] - point["acquisition y"][0]) for _, point in sweep.table())
    low, high = ok_word_range(sweep)
    lines.append(f"    e form against y form: largest difference of P {spread:.2e}")
    lines.append(f"    words with at least {ACQ_TR_MIN} outer transition: {outer_words(sweep):.3f} over one UI; "
                 f"e form P per such word from {low:.0f} to {high:.0f} against {ACQ_DRIVE}")
    acquisition = results["acquisition y"]
    lines.append(f"    acceptance of the y form against {SWEEP_DRIVE}: {'pass' if accepts(acquisition) else 'FAIL'}")
    lines.append(f"    acceptance of the e form against {ACQ_DRIVE}: {'pass' if accepts_e(sweep) else 'FAIL'}")
    if not acquisition["stable"]:
        return lines

    # follow the e form's zero through the states after capture
    zero = acquisition["stable"][0][0]
    states = state_sweeps(sweep.stimulus, zero)
    for state in states:
        lines += describe_state(state)

    # sweep the y form's first-round state, fitted at its cold zero
    sweeps = change_sweeps(sweep.stimulus, zero, states[-1].refit)
    receiver = sweeps["fixed"].receiver_at(0)
    taps = np.round(128 * receiver.taps).astype(int).tolist()
    lines.append(f"  y form, adapted at step {zero:+.1f}: taps {taps}, levels {np.round(receiver.levels, 1).tolist()}, "
                 f"alpha {receiver.alpha * 64:.1f}/64")
    lines += format_table(sweeps["fixed"])
    fixed = {form: summarize(sweeps["fixed"], form) for form in FORMS}
    lines += [describe(form, fixed[form]) for form in FORMS]
    for name in ("fixed", "fixed aligned", "refit", "refit aligned"):
        tau = sweeps[name].tau or 0.0
        summary = summarize(sweeps[name], "tracking")
        lines.append(describe(f"tracking, {name}, tau {tau:.0f}", summary))
        for place, kd in summary["stable"]:
            lines.append(f"      zero {wrap_step(place - zero):+.1f} steps from the acquisition zero, "
                         f"Kd acquisition / tracking {acquisition['stable'][0][1] / kd:.2f}")
    return lines


def describe_state(state):
    """Return the report lines of one state after capture."""
    lines = [f"  e form, alpha at {state.alpha_share:.1f} of its fit, refitted at every phase"]
    lines.append(describe("acquisition e, refit", summarize(state.refit, "acquisition e")))
    if state.zero is None:
        lines.append("    no stable zero to settle at")
        return lines
    receiver = state.held.receiver_at(0)
    taps = np.round(128 * receiver.taps).astype(int).tolist()
    lines.append(f"    settles at step {state.zero:+.1f}: taps {taps}, levels {np.round(receiver.levels, 1).tolist()}, "
                 f"alpha {receiver.alpha * 64:.1f}/64")
    lines += format_table(state.held)
    held = summarize(state.held, "acquisition e")
    lines.append(describe("acquisition e, held", held))
    kd = nearest(stable(held["zeros"]), state.zero)
    low, high = ok_word_range(state.held)
    lines.append(f"    held: Kd at the settled zero {'none' if kd is None else f'{kd[1]:.1f}'}, words with at least "
                 f"{ACQ_TR_MIN} outer transition {outer_words(state.held):.3f}, P per such word from {low:.0f} "
                 f"to {high:.0f}, acceptance against {ACQ_DRIVE}: {'pass' if accepts_e(state.held) else 'FAIL'}")
    lines.append(describe("tracking, held, tau 0", summarize(state.held, "tracking")))
    lines.append(describe("tracking, refit, tau 0", summarize(state.refit, "tracking")))
    for name, found in tracking_distance(state).items():
        text = ", ".join(f"{place:+.1f} (Kd {kd:.1f})" for place, kd in found) or "none"
        lines.append(f"    stable tracking zeros, {name}, in steps from the e zero: {text}")
    return lines


def format_table(sweep, with_outer=False):
    lines = [f"    {'phase/UI':>8} {'step':>5} " + " ".join(f"{form + ' P':>15} {'lanes':>6}" for form in FORMS)
             + (f" {'ok words':>8}" if with_outer else "")]
    for step, point in sweep.table():
        lines.append(f"    {step / STEPS_PER_UI:8.4f} {step:5d} " +
                     " ".join(f"{point[form][0]:15.0f} {point[form][1]:6.1f}" for form in FORMS)
                     + (f" {point['outer ok']:8.3f}" if with_outer else ""))
    return lines


def describe(name, summary):
    zeros = ", ".join(f"{z:+.1f} ({'stable' if k < 0 else 'unstable'}, {k:+.1f})" for z, k in summary["zeros"])
    kd = "none" if summary["kd"] is None else f"{summary['kd']:.1f}"
    return (f"    {name:<30} zeros at step {zeros or 'none'}; Kd {kd} P/step/word; slip mean "
            f"{summary['slip']:.0f} ({summary['slip'] / ACQ_DRIVE:+.3f} of {ACQ_DRIVE}, "
            f"{summary['slip'] / SWEEP_DRIVE:+.3f} of {SWEEP_DRIVE}); "
            f"P from {summary['low']:.0f} to {summary['high']:.0f}")


def run_case(arguments):
    return cold_case(*arguments)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=1 << 20, help="symbols per phase")
    parser.add_argument("--ber-symbols", type=int, default=1_000_000, help="symbols of each BER check")
    parser.add_argument("--jobs", type=int, default=2, help="parallel cases")
    args = parser.parse_args()
    start = time.time()

    # check the operating points
    for profile in PROFILES:
        ber, alpha = error_rate(profile, profile.snr_db, args.ber_symbols // (4 if profile.mlse else 1))
        receiver = f"Viterbi at alpha {alpha * 64:.0f}/64" if profile.mlse else "slicer at alpha 0"
        print(f"{profile.name}: {receiver}, BER {ber:.3g} at {profile.snr_db} dB "
              f"({time.time() - start:.0f} s)", flush=True)

    # sweep every profile at its error-rate SNR and 2 dB below
    cases = [(profile, snr_db, args.symbols) for profile in PROFILES
             for snr_db in (profile.snr_db, profile.snr_db - 2.0)]
    with multiprocessing.Pool(args.jobs) as pool:
        for lines in pool.imap(run_case, cases):
            print("\n" + "\n".join(lines) + f"\n  ({time.time() - start:.0f} s)", flush=True)


if __name__ == "__main__":
    main()
