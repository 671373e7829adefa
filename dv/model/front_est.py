"""ADC-front background estimators"""

from dataclasses import dataclass

import numpy as np

EST_FRAC_W = 12
DEC_COUNT_W = 15
NAMES = ("offset", "gain", "skew")

# accumulator range and reset value of each per-lane value
ACC_RANGE = {
    "offset": (-(1 << 18), (1 << 18) - 1),
    "gain": (0, (1 << 21) - 1),
    "skew": (-(1 << 19), (1 << 19) - 1),
}
ACC_RESET = {"offset": 0, "gain": 256 << EST_FRAC_W, "skew": 0}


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
    plain = ~marked
    return {"offset": plain, "gain": plain, "skew": plain & ~previous & ~following}


def mean_removed(term, contrib):
    """u[i] = Nc * t[i] - T over the contributing lanes, 0 elsewhere."""
    term = np.asarray(term, dtype=np.int64)
    count = int(contrib.sum())
    total = int(term[contrib].sum())
    return np.where(contrib, count * term - total, 0)


def settings(fields, valid, valid_before, valid_after, captured, nsat, sat_limit):
    """Return the settings of each estimator for one word from the register fields."""
    result = {}
    within = nsat <= sat_limit
    for name in NAMES:
        enable, freeze, step, dec = fields[name]
        if name == "skew":
            words_valid = valid_before and valid and valid_after
        else:
            words_valid = valid
        eligible = bool(enable and not freeze and captured and within and words_valid)
        result[name] = EstimatorSettings(bool(enable), eligible, step, dec)
    return result


class FrontEstimators:
    """Per-lane accumulators, decimation counters and the update of every estimator."""

    def __init__(self, n_lanes):
        self.n_lanes = n_lanes
        self.acc = {name: np.full(n_lanes, ACC_RESET[name], dtype=np.int64) for name in NAMES}
        self.count = {name: 0 for name in NAMES}

    def value(self, name):
        """Integer part of every lane, as S2, adc_skew_est and APB reads see it."""
        return self.acc[name] >> EST_FRAC_W

    def decimate(self, settings_by_name):
        """Decimation step at the end of t_m + 12; returns which estimators apply the word."""
        apply = {}
        for name in NAMES:
            found = settings_by_name[name]
            count = self.count[name]
            apply[name] = found.eligible and count % (1 << found.dec) == 0
            if not found.enable:
                self.count[name] = 0
            elif found.eligible:
                self.count[name] = (count + 1) % (1 << DEC_COUNT_W)
        return apply

    def update(self, updates, settings_by_name, apply):
        """Accumulator step at the end of t_m + 13, before any software write of that cycle."""
        for name in NAMES:
            acc = self.acc[name]
            if not settings_by_name[name].enable:
                self.acc[name] = (acc >> EST_FRAC_W) << EST_FRAC_W
            elif apply[name]:
                low, high = ACC_RANGE[name]
                step = settings_by_name[name].step
                self.acc[name] = np.clip(acc + updates[name] * (1 << step), low, high)

    def write(self, name, lane, value):
        """Software write of one lane value: the accumulator restarts with a zero fraction."""
        self.acc[name][lane] = int(value) << EST_FRAC_W
