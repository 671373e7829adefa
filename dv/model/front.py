"""ADC front, baseline subtract and AGC."""

import numpy as np

from .fixed import BL_ACC_W, BL_FRAC, X_W, sat

# offsets are in eighths of an ADC LSB, xc in halves
OFFSET_FRAC = 3

ADC_MIN = -32
ADC_MAX = 31
AGC_CODE_MAX = 63
OVERLOAD_RUN_RESET = 2048


def correct(samples, offset, gain):
    """Return xc = ((8*s + off) * g + 512) >>> 10 per lane."""
    value = (np.asarray(samples, dtype=np.int64) << OFFSET_FRAC) + np.asarray(offset, dtype=np.int64)
    return (value * np.asarray(gain, dtype=np.int64) + 512) >> 10


def full_scale(samples):
    """Boolean per lane: the sample is at either rail."""
    samples = np.asarray(samples)
    return (samples == ADC_MIN) | (samples == ADC_MAX)


def lane_marks(fs_before, fs, fs_after):
    """Mark lane i when sample n-1, n or n+1 was at full scale, across the word edges."""
    fs = np.asarray(fs, dtype=bool)
    previous = np.concatenate([[bool(fs_before)], fs[:-1]])
    following = np.concatenate([fs[1:], [bool(fs_after)]])
    return previous | fs | following


def baseline_value(accumulator, enable):
    """The value subtracted at S3."""
    return (accumulator >> BL_FRAC) if enable else 0


def subtract_baseline(xc, accumulator, enable):
    """Return x = sat_7(xc - bl)."""
    return sat(np.asarray(xc, dtype=np.int64) - baseline_value(accumulator, enable), X_W)


def baseline_update(accumulator, error_sum, enable, considered, shift):
    """Next baseline accumulator B."""
    if not enable:
        return 0
    if considered:
        return sat(accumulator + (int(error_sum) >> shift), BL_ACC_W)
    return accumulator


class Agc:
    """AGC accumulator, word count, run of clipped words, settled flag, gain code and overload pulse."""

    def __init__(self, code=32):
        self.acc = 0
        self.cnt = 0
        self.run = 0
        self.settled = False
        self.code = code
        self.overload = False

    def write_code(self, code):
        """APB write of AGC_CODE, after the update of its cycle; the overload pulse stays."""
        self.code = code
        self.run = 0
        self.settled = False

    def update(self, abs_sum, enable, considered, window, target, tolerance, step, n_lanes, clipped=False,
               overload_run=OVERLOAD_RUN_RESET):
        """Apply one word at the end of its AGC cycle.

        clipped marks a valid word held only by the full-scale rule. Before the first complete
        window 2**window of them in a row step the gain down, after it overload_run + 1, and such
        a step raises the overload pulse of the next cycle.
        """
        self.overload = False
        if not enable:
            self.acc = 0
            self.cnt = 0
            self.run = 0
            self.settled = False
            return

        # clip run
        if clipped and not considered:
            run = self.run + 1
            limit = overload_run + 1 if self.settled else 1 << window
            if run >= limit:
                self.code = max(self.code - step, 0)
                self.run = 0
                self.overload = self.settled
            else:
                self.run = run
            return
        if not considered:
            return

        # window
        self.run = 0
        acc1 = self.acc + int(abs_sum)
        cnt1 = self.cnt + 1
        if cnt1 >= (1 << window):
            mean = acc1 >> window
            high = (target + tolerance) * n_lanes
            low = (target - tolerance) * n_lanes
            if mean > high:
                self.code = max(self.code - step, 0)
            elif mean < low:
                self.code = min(self.code + step, AGC_CODE_MAX)
            self.acc = 0
            self.cnt = 0
            self.settled = True
        else:
            self.acc = acc1
            self.cnt = cnt1
