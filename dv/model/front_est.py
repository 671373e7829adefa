"""ADC-front background estimators"""

from dataclasses import dataclass

import numpy as np

EST_FRAC_W = 12
DEC_COUNT_W = 15
SKEW_SUM_W = 20
SKEW_W = 8
MIN_LANES = 2
NAMES = ("offset", "gain", "skew")
APPLIED = ("offset", "gain")

# accumulator range and reset value of the applied values
ACC_RANGE = {
    "offset": (-64 << EST_FRAC_W, 63 << EST_FRAC_W),
    "gain": (0, 511 << EST_FRAC_W),
}
ACC_RESET = {"offset": 0, "gain": 256 << EST_FRAC_W}


def rnd(values, bits):
    """Shift right by bits, rounding half away from zero."""
    values = np.asarray(values, dtype=np.int64)
    return (values + (1 << (bits - 1)) - (values < 0)) >> bits


def sat(values, width):
    return np.clip(values, -(1 << (width - 1)), (1 << (width - 1)) - 1)


@dataclass
class EstimatorSettings:
    """Fields of one estimator as a word takes them in cycle t_m + 11."""

    enable: bool = False
    eligible: bool = False
    step: int = 0
    dec: int = 0


def sign(values):
    return np.sign(np.asarray(values, dtype=np.int64))


def terms(d, e, d_before, d_after):
    """Return the offset, gain and skew terms of one S10 word.

    d_before is d of the last lane of the word before and d_after d of lane 0 of the word after.
    """
    d = np.asarray(d, dtype=np.int64)
    e_sign = sign(e)
    level_sign = np.where(d >= 2, 1, -1)
    previous = np.concatenate([[int(d_before)], d[:-1]])
    following = np.concatenate([d[1:], [int(d_after)]])
    return {
        "offset": -e_sign,
        "gain": -e_sign * level_sign,
        "skew": e_sign * sign(following - previous),
    }


def contributing(sat_lane, sat_before, sat_after):
    """Return the lanes that take part, for offset and gain and for skew."""
    marked = np.asarray(sat_lane, dtype=bool)
    previous = np.concatenate([[bool(sat_before)], marked[:-1]])
    following = np.concatenate([marked[1:], [bool(sat_after)]])
    # e[i] is formed with d[i-1], so the lane before counts too
    plain = ~marked & ~previous
    return {"offset": plain, "gain": plain, "skew": plain & ~following}


def mean_removed(term, contrib):
    """u[i] = Nc * t[i] - T over the contributing lanes, 0 elsewhere."""
    term = np.asarray(term, dtype=np.int64)
    count = int(contrib.sum())
    total = int(term[contrib].sum())
    return np.where(contrib, count * term - total, 0)


def settings(fields, valid, valid_before, valid_after, captured, nsat, sat_limit, lanes):
    """Return the settings of each estimator for one word from the register fields.

    lanes holds the contributing lanes of each estimator; a word with fewer than two of them is not taken.
    """
    result = {}
    within = nsat <= sat_limit
    for name in NAMES:
        enable, freeze, step, dec = fields[name]
        if name == "skew":
            words_valid = valid_before and valid and valid_after
        else:
            words_valid = valid
        enough = int(np.count_nonzero(lanes[name])) >= MIN_LANES
        eligible = bool(enable and not freeze and captured and within and words_valid and enough)
        result[name] = EstimatorSettings(bool(enable), eligible, step, dec)
    return result


class FrontEstimators:
    """Per-lane state, window counters and the update of every estimator."""

    def __init__(self, n_lanes):
        self.n_lanes = n_lanes
        self.acc = {name: np.full(n_lanes, ACC_RESET[name], dtype=np.int64) for name in APPLIED}
        self.skew_sum = np.zeros(n_lanes, dtype=np.int64)
        self.skew = np.zeros(n_lanes, dtype=np.int64)
        self.live = False
        self.count = {name: 0 for name in NAMES}
        self.touched = {name: np.zeros(n_lanes, dtype=bool) for name in NAMES}

    def value(self, name):
        """Value of every lane as S2 and the APB reads see it."""
        if name == "skew":
            return self.skew
        return rnd(self.acc[name], EST_FRAC_W)

    @property
    def skew_est(self):
        """adc_skew_est: the last window estimate after a word the estimator took, else 0."""
        return self.skew if self.live else np.zeros(self.n_lanes, dtype=np.int64)

    def decimate(self, settings_by_name):
        """Counter step at the end of t_m + 12; returns apply (offset, gain) or close (skew)."""
        result = {}
        for name in NAMES:
            found = settings_by_name[name]
            count = self.count[name]
            period = 1 << found.dec
            last = period - 1 if name == "skew" else 0
            result[name] = found.eligible and count % period == last
            if not found.enable:
                self.count[name] = 0
            elif found.eligible:
                self.count[name] = (count + 1) % (1 << DEC_COUNT_W)
        return result

    def update(self, updates, settings_by_name, apply):
        """Updates of the word at t_m + 13, before any software write of that cycle."""
        n = self.n_lanes
        self.touched = {name: np.zeros(n, dtype=bool) for name in NAMES}

        # offset and gain accumulators
        for name in APPLIED:
            acc = self.acc[name]
            found = settings_by_name[name]
            if not found.enable:
                self.acc[name] = rnd(acc, EST_FRAC_W) << EST_FRAC_W
            elif apply[name]:
                low, high = ACC_RANGE[name]
                self.acc[name] = np.clip(acc + updates[name] * (1 << found.step), low, high)
                self.touched[name] = self.acc[name] != acc

        # skew window and estimate
        found = settings_by_name["skew"]
        self.live = found.enable and found.eligible
        if not found.enable:
            self.skew_sum = np.zeros(n, dtype=np.int64)
        elif found.eligible:
            window = sat(self.skew_sum + updates["skew"] * (1 << found.step), SKEW_SUM_W)
            if apply["skew"]:
                # window mean rounded down, with the remainder kept for the next window
                mean = window >> found.dec
                estimate = sat(mean, SKEW_W)
                self.touched["skew"] = estimate != self.skew
                self.skew = estimate
                self.skew_sum = window - (mean << found.dec)
            else:
                self.skew_sum = window

    def write(self, name, lane, value):
        """Software write of one lane value.

        OFFSET and GAIN restart their accumulators with a zero fraction. SKEW takes the value
        and leaves the window sum, which holds the remainder of a window that closed, and live alone.
        """
        if name == "skew":
            self.skew[lane] = int(value)
        else:
            self.acc[name][lane] = int(value) << EST_FRAC_W
