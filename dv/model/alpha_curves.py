"""Error rate against alpha and the alpha search"""

import argparse
import json
import sys
import time
from dataclasses import asdict, dataclass, replace
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import adapt, cdr_linear, dfe, fixed, floatrx, level, mlse, tables  # noqa: E402
from model.channel import (LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE, OPTICAL_LEVELS,  # noqa: E402
                           TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, ChannelConfig)

ALPHA_MAX = 48
ALPHA_GRID = 2
DESIGN_SNR = 23.0
SYMBOLS = 2_000_000
CHUNK = 250_000
GUARD = 64
TAP_ONE = 128
BER_RATIO = 1.5
N_LANES = 144

# Seeds of the cold-start error-rate cases of the top-level tests
PROFILES = {
    "testbench": dict(seed=33, shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE),
    "long_reach": dict(seed=34, shape=LONG_REACH_CTLE_SHAPE, amplitude=LONG_REACH_CTLE_AMPLITUDE),
    "optical": dict(seed=35, shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE,
                    tx_levels=OPTICAL_LEVELS),
}
BUILDS = ("mlse", "dfe")

# Reset values of ADAPT_CTRL and LEVEL_CTRL
TAP_STEP = 10
TAP_DECIMATION = 2
LEVEL_SHIFT = 8
ALPHA_SHIFT = 10

# Lock after form_count + lock_count windows of 128 words whose error count passes
LOCK_WINDOW_WORDS = 128
LOCK_WINDOWS = 5
LOCK_E_THR = 12
LOCK_E_MAX = 512

# Search settings of the lag rule
START_WORDS = 512

PRE, RUN, HELD = 0, 1, 2
GRAY = np.array([0, 1, 3, 2])


def profile_config(name, snr_db=DESIGN_SNR):
    return ChannelConfig(n_lanes=N_LANES, snr_db=snr_db, **PROFILES[name])


def detector_phase(cfg):
    """Return the phase in UI where the CDR detector settles, as the top-level tests find it."""
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=100000))
    return cdr_linear.lock_point(cfg, taps) / 128


def error_rate_snr(cfg, mlse_build, phase):
    """Return the SNR where the build's floating-point detector gives a BER near 1e-4, as the tests find it."""
    alpha = floatrx.mmse_alpha(cfg) / 64.0
    return floatrx.snr_for_ber(cfg, symbols=200_000, low=16.0, high=34.0, steps=6, mlse=mlse_build, alpha=alpha,
                               phase_ui=phase, fast=True)


def lag_bias(build):
    """Bias of the lag figure in 1/64 of the error power: 0 on the MLSE build, 6 on the DFE build."""
    return 0 if build == "mlse" else 6


# --- floating-point curves

@dataclass
class Point:
    alpha: int
    c4: float
    mse_db: float
    block_e2: float
    block_e1: float
    viterbi_ber: float
    dfe_ber: float

    def ber(self, build):
        return self.viterbi_ber if build == "mlse" else self.dfe_ber

    def rho(self):
        """Lag-1 correlation of e."""
        return self.block_e1 / self.block_e2

    def power_figure(self, build):
        """Sum of e**2 in the block's units, over 1 + alpha**2 on the MLSE build."""
        weight = 1.0 + (self.alpha / 64.0) ** 2 if build == "mlse" else 1.0
        return self.block_e2 / weight

    def lag_figure(self, build):
        """64 * C + lag_bias * S per symbol, over S: the search steps down while it is positive."""
        return 64 * self.rho() + lag_bias(build)


def curve_point(cfg, alpha_code, phase, symbols=SYMBOLS):
    """Return the error rates and the error statistics of MMSE taps (c[5] free) at one alpha.

    The MSE is against the outer level. block_e2 and block_e1 are the mean of e[n]**2 and of
    e[n]*e[n-1], with e from the DFE decisions and the taps and levels scaled so that c[4] sits at
    its anchor of 128, as the block forms e.
    """
    alpha = alpha_code / 64.0
    levels = cfg.tx_levels
    taps = floatrx.design_taps(cfg, alpha, phase, rx_levels=levels)
    scale = TAP_ONE / (floatrx.TAP_SCALE * taps[floatrx.MAIN_TAP])
    outer = floatrx.level_values(alpha, levels)[0][-1]
    counts = {"viterbi": 0, "dfe": 0}
    error_power = block_power = block_lag = 0.0
    done = 0
    while done < symbols:
        count = min(CHUNK, symbols - done)
        start = max(done - GUARD, 0)
        samples, tx, channel = floatrx.ideal_samples(cfg, count + (done - start) + GUARD, phase, start,
                                                     noise_seed=cfg.seed + 7919 + done)
        y = floatrx.regressor(samples) @ taps
        keep = slice(done - start, done - start + count)
        tx_bits = channel.source.bits[2 * (start + keep.start): 2 * (start + keep.stop)]
        tentative = floatrx.slicer_blocks(y, alpha, levels)
        decided = {"viterbi": floatrx.viterbi_blocks(y, alpha, levels), "dfe": tentative}

        # count bit errors of both detectors
        for name, decisions in decided.items():
            rx_bits = floatrx.gray_bits(decisions, cfg.precode)[2 * keep.start: 2 * keep.stop]
            counts[name] += int(np.count_nonzero(rx_bits != tx_bits))

        # sum the error statistics
        error_power += float(np.sum((y - floatrx.target(tx, alpha, levels))[keep] ** 2))
        error = (y - floatrx.target(tentative, alpha, levels))[keep]
        block_power += float(np.sum(error ** 2))
        block_lag += float(np.sum(error[1:] * error[:-1]))
        done += count
    return Point(alpha_code, float(taps[floatrx.MAIN_TAP] * floatrx.TAP_SCALE),
                 float(10 * np.log10(error_power / symbols / outer ** 2)), block_power / symbols * scale ** 2,
                 block_lag / symbols * scale ** 2, counts["viterbi"] / (2.0 * symbols),
                 counts["dfe"] / (2.0 * symbols))


@dataclass
class Curve:
    profile: str
    build: str
    phase: float
    snr: float
    points: list

    def best_ber(self):
        return min(point.ber(self.build) for point in self.points)

    def argmin_ber(self):
        return min(self.points, key=lambda point: point.ber(self.build))

    def argmin_power(self):
        return min(self.points, key=lambda point: point.power_figure(self.build))

    def figure_zero(self):
        """The grid point nearest the sign change of the lag figure."""
        values = [point.lag_figure(self.build) for point in self.points]
        above = next((k for k, value in enumerate(values) if value > 0), len(values) - 1)
        if above > 0 and abs(values[above - 1]) < abs(values[above]):
            above -= 1
        return self.points[above]


def measure(profile, build, symbols=SYMBOLS, alphas=None, log=print):
    """Return the curve of one profile and build at its error-rate SNR and detector phase."""
    cfg = profile_config(profile)
    phase = detector_phase(cfg)
    snr = error_rate_snr(cfg, build == "mlse", phase)
    log(f"{profile} {build}: detector phase {phase:.3f} UI, error-rate SNR {snr:.2f} dB")
    at_snr = replace(cfg, snr_db=snr, seed=cfg.seed + 4)
    points = []
    for alpha in (range(0, ALPHA_MAX + 1, ALPHA_GRID) if alphas is None else alphas):
        started = time.time()
        points.append(curve_point(at_snr, alpha, phase, symbols))
        log(f"  alpha {alpha:2d}/64 done ({time.time() - started:.1f} s)")
    return Curve(profile, build, phase, snr, points)


def table(curve):
    """Return a curve as text, with the BER over the best and the alphas that each figure picks."""
    build = curve.build
    best = curve.best_ber()
    lines = [f"{curve.profile}, {build} build: phase {curve.phase:.3f} UI, SNR {curve.snr:.2f} dB",
             " alpha   c[4]  MSE dB   e2 fig   rho1     BER        ratio"]
    for point in curve.points:
        lines.append(f" {point.alpha:2d}/64 {point.c4:6.1f} {point.mse_db:7.2f} {point.power_figure(build):8.3f} "
                     f"{point.rho():+7.3f}   {point.ber(build):.3e}  {point.ber(build) / max(best, 1e-12):5.2f}")
    for name, chosen in (("lag figure changes sign", curve.figure_zero()), ("e2 figure least", curve.argmin_power())):
        lines.append(f" {name} at {chosen.alpha}/64: BER {chosen.ber(build):.3e}, "
                     f"{chosen.ber(build) / max(best, 1e-12):.2f} times the best ({best:.3e} at "
                     f"{curve.argmin_ber().alpha}/64)")
    return "\n".join(lines)


# --- search on an adaptive receiver

@dataclass
class SearchSettings:
    rule: str = "lag"
    lag_bias: int = 0
    delta: int = 2
    weighted: bool = True
    reversals: int = 4
    block_words: int = 139
    settle_words: int = 32
    alpha_max: int = ALPHA_MAX
    start_words: int = 0
    post_shift: int = TAP_STEP
    post_follow: bool = False


def recommended_settings(build):
    return SearchSettings(rule="lag", lag_bias=lag_bias(build), post_follow=True, start_words=START_WORDS)


def dither_settings(build, **changes):
    """The rule with blocks at a - delta, a + delta, a + delta, a - delta and the e**2 figures."""
    return replace(SearchSettings(rule="dither", weighted=build == "mlse", settle_words=64), **changes)


class AlphaSearch:
    """Blocks of settle_words and block_words considered words, one step of 1/64 per decision."""

    def __init__(self, settings):
        self.settings = settings
        self.state = PRE
        self.centre = 0
        self.block = 0
        self.words = 0
        self.power = [0, 0, 0, 0]
        self.lag = 0
        self.last_step = 0
        self.reversal_count = 0
        self.decisions = 0
        self.history = []

    def value(self):
        """Alpha requested for the block in progress, or the held centre."""
        if self.state != RUN or self.settings.rule == "lag":
            return self.centre
        offset = -self.settings.delta if self.block in (0, 3) else self.settings.delta
        return min(max(self.centre + offset, 0), self.settings.alpha_max)

    def start(self, alpha):
        self.state = RUN
        self.centre = int(alpha)
        self.block = 0
        self.words = -self.settings.start_words
        self.power = [0, 0, 0, 0]
        self.lag = 0

    def word(self, table_alpha, power, lag):
        """Count one word whose table alpha is table_alpha, with its sums of e**2 and e[i]*e[i-1]."""
        settings = self.settings
        if self.state != RUN or table_alpha != self.value():
            return
        if self.words >= settings.settle_words:
            self.power[self.block] += int(power)
            self.lag += int(lag)
        self.words += 1
        if self.words < settings.settle_words + settings.block_words:
            return
        self.words = 0

        # decide after every block, or after every group of four with the dithered rule
        if settings.rule == "lag":
            figure = 64 * self.lag + settings.lag_bias * self.power[0]
            self._step(-int(np.sign(figure)))
        elif self.block < 3:
            self.block += 1
            return
        else:
            self._compare()
        self.block = 0
        self.power = [0, 0, 0, 0]
        self.lag = 0

    def _compare(self):
        settings = self.settings
        low = min(max(self.centre - settings.delta, 0), settings.alpha_max)
        high = min(max(self.centre + settings.delta, 0), settings.alpha_max)
        sum_low = self.power[0] + self.power[3]
        sum_high = self.power[1] + self.power[2]
        if settings.weighted:
            sum_low, sum_high = sum_low * (4096 + high ** 2), sum_high * (4096 + low ** 2)
        self._step(-1 if sum_low < sum_high else 1 if sum_high < sum_low else 0)

    def _step(self, step):
        settings = self.settings
        self.decisions += 1
        if step:
            blocked = not 0 <= self.centre + step <= settings.alpha_max
            if blocked or (self.last_step and step != self.last_step):
                self.reversal_count += 1
            if not blocked:
                self.centre += step
            self.last_step = step
        self.history.append((self.decisions, self.centre, step))
        if self.reversal_count >= max(settings.reversals, 1):
            self.state = HELD


class AdaptiveReceiver:
    """Word-level fixed-point receiver at a fixed phase with the loops at their reset settings.

    The FFE, the DFE, the sign sums and the level rules are those of the bit-exact model, over
    every lane, and every update takes effect on the next word, without the pipeline delays of
    the block. Word 0 is the capture, where the taps, the levels and alpha start from their reset
    values. Until lock c[5] holds and alpha adapts by sign-sign; from lock the search sets alpha
    and c[5] adapts. Lock comes at lock_word, or with lock_word None where the lock detector
    would declare it.
    """

    def __init__(self, cfg, phase, settings, lock_word, words, n_lanes=N_LANES):
        self.n_lanes = n_lanes
        self.settings = settings
        self.search = AlphaSearch(settings)
        self.lock_word = lock_word
        self.lock_at = lock_word
        self.x, self.symbols = self._stream(cfg, phase, words * n_lanes)
        self.acc = [0] * floatrx.N_TAPS
        self.acc[floatrx.MAIN_TAP] = TAP_ONE << adapt.ACC_FRAC
        self.partial = np.zeros(floatrx.N_TAPS, dtype=np.int64)
        self.period_words = 0
        self.acc_level = [v << level.LEVEL_ACC_FRAC for v in tables.DEFAULT_LEVELS]
        self.acc_alpha = 0
        self.bank_level = tuple(tables.DEFAULT_LEVELS)
        self.bank_alpha = 0
        self.zero_vote = (0, 0, 0, 0, 0)
        self.carry = 0
        self.last_error = 0
        self.window_errors = 0
        self.passed_windows = 0
        self.word_index = 0
        self.mask = np.ones(n_lanes, dtype=bool)
        self.no_marks = np.zeros(n_lanes, dtype=bool)

    @staticmethod
    def _stream(cfg, phase, count):
        xs, symbols = [], []
        for start in range(0, count, CHUNK):
            size = min(CHUNK, count - start)
            samples, tx, _ = floatrx.ideal_samples(cfg, size, phase, start, noise_seed=cfg.seed + 7919 + start)
            xs.append(np.clip(2 * samples.astype(np.int64), -64, 63))
            symbols.append(tx)
        return np.concatenate(xs), np.concatenate(symbols)

    def taps(self):
        return np.array([a >> adapt.ACC_FRAC for a in self.acc], dtype=np.int64)

    def _equalize(self, m, taps):
        lanes = self.n_lanes
        first = m * lanes - (floatrx.N_TAPS - 5)
        stream = np.zeros(lanes + floatrx.N_TAPS - 1, dtype=np.int64)
        low = max(first, 0)
        high = min(m * lanes + lanes + 4, len(self.x))
        stream[low - first:high - first] = self.x[low:high]
        windows = np.lib.stride_tricks.sliding_window_view(stream, floatrx.N_TAPS)
        value = (windows @ taps[::-1] + 64) >> 7
        return fixed.sat(value, fixed.Y_W), stream

    def _judge(self, e):
        """Count NE over the word and judge a lock window at its last word."""
        self.window_errors += int(np.count_nonzero(np.abs(e) > LOCK_E_THR))
        if self.word_index % LOCK_WINDOW_WORDS == LOCK_WINDOW_WORDS - 1:
            self.passed_windows = self.passed_windows + 1 if self.window_errors <= LOCK_E_MAX else 0
            self.window_errors = 0
            if self.passed_windows == LOCK_WINDOWS and self.lock_at is None:
                self.lock_at = self.word_index + 1

    def step(self):
        """Run one word; returns its y, d, e and threshold bank."""
        search = self.search
        locked = self.word_index >= self.lock_at if self.lock_word is not None else \
            self.passed_windows >= LOCK_WINDOWS
        if search.state == PRE and locked:
            search.start(self.bank_alpha)

        # take the search value, and move c[5] with it when asked
        if search.state != PRE:
            value = search.value()
            if self.settings.post_follow:
                self.acc[adapt.POST_TAP] += (value - self.bank_alpha) * TAP_ONE << (adapt.ACC_FRAC - 6)
            self.bank_alpha = value
            self.acc_alpha = value << level.LEVEL_ACC_FRAC

        # equalize and decide
        taps = self.taps()
        y, stream = self._equalize(self.word_index, taps)
        bank = tables.ThrBank(level=self.bank_level, alpha=self.bank_alpha)
        d_prev = self.carry
        d, e, _, self.carry = dfe.dfe_word(y, tables.make_tables(bank), d_prev)

        # feed the search and the lock count
        wide = e.astype(np.int64)
        lag = int(np.sum(wide[1:] * wide[:-1])) + int(wide[0]) * self.last_error
        search.word(self.bank_alpha, int(np.sum(wide ** 2)), lag)
        self.last_error = int(wide[-1])
        self._judge(e)

        # step the taps after each period, c[5] held before the search
        self.partial += adapt.sign_sums(e, stream, self.mask)
        self.period_words += 1
        if self.period_words == 1 << TAP_DECIMATION:
            for k in range(floatrx.N_TAPS):
                if k == floatrx.MAIN_TAP or (k == adapt.POST_TAP and search.state == PRE):
                    continue
                shift = self.settings.post_shift if k == adapt.POST_TAP else TAP_STEP
                delta = int(self.partial[k]) << (adapt.ACC_FRAC - shift)
                self.acc[k] = fixed.sat(self.acc[k] - delta, adapt.ACC_W)
            self.partial[:] = 0
            self.period_words = 0

        # step the levels every word, and alpha by sign-sign before the search
        sums, alpha_sum = level.word_sums(d, e, d_prev, self.mask, self.no_marks, False, self.zero_vote)
        self.zero_vote = tuple(level.vote(a, v) for a, v in zip(self.acc_level, self.bank_level)) + \
            (level.vote(self.acc_alpha, self.bank_alpha),)
        pull = int(np.sign(-sum(self.acc_level)))
        g = 4 * sums - int(sums.sum()) + 4 * pull
        self.acc_level = [min(max(a + (int(v) << (16 - LEVEL_SHIFT)), level.LEVEL_MIN), level.LEVEL_MAX)
                          for a, v in zip(self.acc_level, g)]
        self.bank_level = tuple(level.candidate_value(a, v) for a, v in zip(self.acc_level, self.bank_level))
        if search.state == PRE:
            top = self.settings.alpha_max << level.LEVEL_ACC_FRAC
            self.acc_alpha = min(max(self.acc_alpha + ((4 * alpha_sum) << (16 - ALPHA_SHIFT)), 0), top)
            self.bank_alpha = level.candidate_value(self.acc_alpha, self.bank_alpha)
        self.word_index += 1
        return y, d, e, bank

    def run_to_hold(self, limit):
        """Run until the search holds or limit words; returns the hold word or None."""
        while self.word_index < limit:
            self.step()
            if self.search.state == HELD:
                return self.word_index
        return None

    def error_counts(self, words):
        """Run words more; returns the bit errors and bits of the DFE and of a serial Viterbi on the same y."""
        ys, ds, first = [], [], self.word_index
        power, lag, previous = 0, 0, 0
        for _ in range(words):
            y, d, e, bank = self.step()
            ys.append(y)
            ds.append(d)
            wide = e.astype(np.int64)
            power += int(np.sum(wide ** 2))
            lag += int(np.sum(wide[1:] * wide[:-1])) + int(wide[0]) * previous
            previous = int(wide[-1])
        self.error_stats = (power / (words * self.n_lanes), lag / max(power, 1))
        viterbi = mlse.viterbi_serial_blocked(np.concatenate(ys), tables.make_tables(bank).ref)[0]
        tx = self.symbols[first * self.n_lanes:(first + words) * self.n_lanes].astype(np.int64)
        keep = slice(GUARD, len(tx) - GUARD)

        def bit_errors(decisions):
            diff = GRAY[decisions[keep]] ^ GRAY[tx[keep]]
            return int(np.sum((diff & 1) + (diff >> 1))), 2 * len(tx[keep])
        return bit_errors(np.concatenate(ds)), bit_errors(viterbi)


def converged_point(profile, build, phase, snr, alpha, converge_words=8000, ber_words=14000, log=print):
    """Run the adaptive receiver at a fixed alpha with c[5] free from capture; returns its errors and e statistics."""
    cfg = replace(profile_config(profile, snr), seed=PROFILES[profile]["seed"] + 200)
    settings = SearchSettings(block_words=1 << 40)
    receiver = AdaptiveReceiver(cfg, phase, settings, 0, converge_words + ber_words)
    receiver.search.start(alpha)
    receiver.run_to_hold(converge_words)
    dfe_errors, viterbi_errors = receiver.error_counts(ber_words)
    errors, bits = viterbi_errors if build == "mlse" else dfe_errors
    power, rho = receiver.error_stats
    log(f"{profile} {build} alpha {alpha}/64 fixed: e2 {power:.3f}, rho1 {rho:+.3f}, c[5] {int(receiver.taps()[5])}, "
        f"levels {receiver.bank_level}, BER {errors / bits:.3e}")
    return dict(profile=profile, build=build, alpha=alpha, e2=power, rho=rho, ber=errors / bits,
                levels=receiver.bank_level, taps=[int(v) for v in receiver.taps()])


def search_case(profile, build, phase, snr, settings, lock_word=None, seed_offset=0, limit=40000, ber_words=0,
                log=print):
    """Run the adaptive receiver from capture through the search; returns the held alpha, times and errors."""
    cfg = replace(profile_config(profile, snr), seed=PROFILES[profile]["seed"] + 100 + seed_offset)
    receiver = AdaptiveReceiver(cfg, phase, settings, lock_word, limit + ber_words)
    started = time.time()
    hold = receiver.run_to_hold(limit)
    path = [entry[1] for entry in receiver.search.history]
    result = dict(profile=profile, build=build, lock_word=receiver.lock_at, seed=cfg.seed, hold_word=hold,
                  alpha=receiver.search.centre, c5=int(receiver.taps()[5]), path=path,
                  peak=max(path, default=receiver.search.centre))
    if hold is not None and ber_words:
        dfe_errors, viterbi_errors = receiver.error_counts(ber_words)
        errors, bits = viterbi_errors if build == "mlse" else dfe_errors
        result.update(errors=errors, bits=bits, ber=errors / bits)
    log(f"{profile} {build} lock {receiver.lock_at} seed {cfg.seed}: held {result['alpha']}/64 at word {hold} "
        f"(peak {result['peak']}), BER {result.get('ber', float('nan')):.3e} ({time.time() - started:.0f} s)")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", nargs="?", default="curves", choices=("curves", "search", "converged"),
                        help="float curves, the search on the adaptive receiver, or that receiver at fixed alphas")
    parser.add_argument("--profiles", nargs="+", default=list(PROFILES), choices=list(PROFILES))
    parser.add_argument("--builds", nargs="+", default=list(BUILDS), choices=list(BUILDS))
    parser.add_argument("--symbols", type=int, default=SYMBOLS, help="symbols per point of the float curves")
    parser.add_argument("--grid", type=int, default=ALPHA_GRID, help="alpha step of the float curves in 1/64")
    parser.add_argument("--rule", choices=("lag", "dither"), default="lag", help="search rule")
    parser.add_argument("--settle", type=int, help="settle_words, if not the rule's default")
    parser.add_argument("--start", type=int, help="start_words, if not the rule's default")
    parser.add_argument("--post-follow", choices=("on", "off"), help="step c[5] with every alpha change")
    parser.add_argument("--post-shift", type=int, help="step shift of c[5] after lock")
    parser.add_argument("--locks", nargs="+", type=int, default=[None],
                        help="lock word after capture (default: where the lock detector declares it)")
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--ber-words", type=int, default=14000, help="words counted after the hold")
    parser.add_argument("--json", help="also write the results to this file")
    args = parser.parse_args()
    results = []
    for profile in args.profiles:
        cfg = profile_config(profile)
        phase = detector_phase(cfg) if args.mode != "curves" else None
        for build in args.builds:
            if args.mode == "curves":
                curve = measure(profile, build, args.symbols, range(0, ALPHA_MAX + 1, args.grid),
                                log=lambda text: print(text, flush=True))
                results.append(asdict(curve))
                print(table(curve), flush=True)
                continue
            snr = error_rate_snr(cfg, build == "mlse", phase)
            if args.mode == "converged":
                print(f"{profile} {build}: phase {phase:.3f} UI, SNR {snr:.2f} dB", flush=True)
                for alpha in range(12, 41, 4):
                    results.append(converged_point(profile, build, phase, snr, alpha, ber_words=args.ber_words,
                                                   log=lambda text: print(text, flush=True)))
                continue
            settings = recommended_settings(build) if args.rule == "lag" else dither_settings(build)
            changes = dict(settle_words=args.settle, start_words=args.start, post_shift=args.post_shift,
                           post_follow={"on": True, "off": False}.get(args.post_follow))
            settings = replace(settings, **{key: value for key, value in changes.items() if value is not None})
            print(f"{profile} {build}: phase {phase:.3f} UI, SNR {snr:.2f} dB, {settings}", flush=True)
            for lock in args.locks:
                for seed in range(args.seeds):
                    results.append(search_case(profile, build, phase, snr, settings, lock, seed,
                                               ber_words=args.ber_words, log=lambda text: print(text, flush=True)))
    if args.json:
        Path(args.json).write_text(json.dumps(results, indent=1))


if __name__ == "__main__":
    main()
