"""FFE adaptation"""

from dataclasses import dataclass

import numpy as np

from .fixed import MAIN_TAP, N_PRE, N_TAPS, STAGE_DFE, TAP_ONE, sat, wrap_signed
from .ffe import HISTORY
from . import regs as r

ACC_W = 25
ACC_FRAC = 16
POST_TAP = MAIN_TAP + 1

# One step of alpha by 1/64 moves c[5] by the anchor over 64
ALPHA_STEP_SHIFT = ACC_FRAC - 6

# Cycles after t_m in which each step reads its fields or updates its state
LANES_CYCLE = STAGE_DFE - 1
COUNT_CYCLE = STAGE_DFE
PERIOD_CYCLE = STAGE_DFE + 2
STEP_CYCLE = STAGE_DFE + 3
ACC_CYCLE = STAGE_DFE + 4
LAST_STAGE = ACC_CYCLE


def adapt_cfg(values, search_pre=True):
    """Decode the adaptation registers; search_pre tells that the alpha search is in PRE, where c[5] holds."""
    ctrl = values[r.ADAPT_CTRL]
    anchor = values[r.ADAPT_ANCHOR]
    lanes = values[r.ADAPT_LANES]
    return {
        "ffe_adapt": ctrl & 1,
        "step": (ctrl >> 8) & 0xF,
        "decimation": (ctrl >> 12) & 0xF,
        "leak": (ctrl >> 16) & 0xFF,
        "freeze": values[r.ADAPT_FREEZE] & 0xFFFFFF,
        "alpha_on": bool((ctrl >> 2) & 1 and not (values[r.LEVEL_CTRL] >> 17) & 1 and search_pre),
        "first": lanes & 0xFF,
        "stride": (lanes >> 8) & 0xFF,
        "anchor": wrap_signed(anchor & 0x1FF, 9),
    }


def lane_set(n_lanes, first, stride):
    """Lanes i >= first with i - first a multiple of stride (0 acts as 1), for both lane-set registers."""
    stride = max(int(stride), 1)
    lanes = np.arange(n_lanes)
    return (lanes >= first) & ((lanes - first) % stride == 0)


def contributing(mask, sat_lane, sat_prev):
    """Lanes of the set whose own mark and the mark of the lane before are both clear."""
    sat_lane = np.asarray(sat_lane, dtype=bool)
    before = np.concatenate([[bool(sat_prev)], sat_lane[:-1]])
    return np.asarray(mask, dtype=bool) & ~sat_lane & ~before


def sign_sums(e, x_stream, mask):
    """Return T[k], the sum over the masked lanes of sgn(e[n]) * sgn(x[n + 4 - k]).

    x_stream holds the HISTORY samples before the word, the word, and at least N_PRE after it.
    """
    n_lanes = len(e)
    se = np.sign(np.asarray(e, dtype=np.int64)) * mask
    sx = np.sign(np.asarray(x_stream, dtype=np.int64))
    first = HISTORY + MAIN_TAP - (N_TAPS - 1)
    windows = np.lib.stride_tricks.sliding_window_view(sx[first:first + n_lanes + N_TAPS - 1], N_TAPS)
    return (se @ windows)[::-1].astype(np.int64)


def tap_step(base, total, k, cfg):
    """Return the accumulator of tap k after a completed period."""
    if k == MAIN_TAP:
        return cfg["anchor"] << ACC_FRAC
    if (cfg["freeze"] >> k) & 1:
        return base
    if k == POST_TAP and cfg["alpha_on"]:
        return base
    delta = int(total) << (ACC_FRAC - cfg["step"])
    leak = 0 if cfg["leak"] == 0 else base >> cfg["leak"]
    return sat(base - delta - leak, ACC_W)


@dataclass
class TapUpdate:
    taps: np.ndarray
    epoch: int


class FfeAdapt:
    """Accumulators, period state and per-word records of jw_ffe_adapt."""

    def __init__(self, n_lanes):
        self.n_lanes = n_lanes
        self.acc = [0] * N_TAPS
        self.acc[MAIN_TAP] = TAP_ONE << ACC_FRAC
        self.epoch = 0
        self.partial = np.zeros(N_TAPS, dtype=np.int64)
        self.count = 0
        self.update = None
        self.records = {}
        self.periods = 0
        self.sent = 0
        self.dropped = 0

    def taps(self):
        return np.array([a >> ACC_FRAC for a in self.acc], dtype=np.int64)

    def cycle(self, pipe, values, cdr_enable, captured, stage_taps, search_pre=True, search_step=0):
        """Advance one cycle; returns the update presented during it (or None).

        Call it before any unit of the cycle changes state, so that captured, the staging
        bank, the search state, the search step pulse and the register values are those of the cycle.
        """
        acfg = adapt_cfg(values, search_pre)
        presented = self.update
        self.update = None

        # accumulators and the update (t_m + 14)
        word = pipe[ACC_CYCLE]
        record = self.records.pop(id(word), None)
        if record is not None:
            self._accumulate(word, record, acfg, stage_taps, search_step)
        else:
            self._follow_step(word, acfg, search_step)

        # step shift (t_m + 13)
        record = self.records.get(id(pipe[STEP_CYCLE]))
        if record is not None:
            record["step"] = acfg["step"]

        # periods (t_m + 12)
        word = pipe[PERIOD_CYCLE]
        record = self.records.get(id(word))
        if record is not None:
            self._period(word, record, acfg["decimation"])

        # sign sums and the counted test (t_m + 10)
        word = pipe[COUNT_CYCLE]
        record = self.records.get(id(word))
        if record is not None:
            mask = contributing(lane_set(self.n_lanes, *record["lanes"]), word.sat_lane,
                                pipe[COUNT_CYCLE + 1].sat_lane[-1])
            stream = self._x_stream(pipe)
            record["sums"] = sign_sums(word.e, stream, mask)
            record["ffe_adapt"] = acfg["ffe_adapt"]
            record["counted"] = bool(word.y_valid and acfg["ffe_adapt"]
                                     and (not cdr_enable or captured)
                                     and word.nsat <= values[r.SAT_LANE_LIMIT])

        # lane set (t_m + 9)
        word = pipe[LANES_CYCLE]
        if word is not None:
            self.records[id(word)] = {"lanes": (acfg["first"], acfg["stride"])}
        return presented

    def _x_stream(self, pipe):
        """S3 samples around the word at S10: HISTORY before it, the word, and the next word."""
        words_back = -(-HISTORY // self.n_lanes)
        before = np.concatenate([pipe[COUNT_CYCLE + j].x for j in range(words_back, 0, -1)])
        return np.concatenate([before[-HISTORY:], pipe[COUNT_CYCLE].x,
                               pipe[COUNT_CYCLE - 1].x[:max(N_PRE, 1)]])

    def _period(self, word, record, decimation):
        if word.tap_mark or not record["ffe_adapt"]:
            self.partial[:] = 0
            self.count = 0
        record["done"] = False
        if record["counted"]:
            self.partial += record["sums"]
            self.count += 1
            if self.count >= (1 << decimation):
                record["total"] = self.partial.copy()
                record["done"] = True
                self.partial[:] = 0
                self.count = 0
                self.periods += 1

    def _follow_step(self, word, acfg, search_step):
        """c[5] follows a step of the alpha search, unless a tap mark reloads it or it is frozen."""
        if search_step and not word.tap_mark and not (acfg["freeze"] >> POST_TAP) & 1:
            move = search_step * acfg["anchor"] << ALPHA_STEP_SHIFT
            self.acc[POST_TAP] = sat(self.acc[POST_TAP] + move, ACC_W)

    def _accumulate(self, word, record, acfg, stage_taps, search_step=0):
        acfg = dict(acfg, step=record.get("step", acfg["step"]))
        for k in range(N_TAPS):
            base = int(stage_taps[k]) << ACC_FRAC if word.tap_mark else self.acc[k]
            if record.get("done"):
                self.acc[k] = tap_step(base, record["total"][k], k, acfg)
            else:
                self.acc[k] = base
        self._follow_step(word, acfg, search_step)
        if word.tap_mark:
            self.epoch ^= 1
        if record.get("done"):
            self.update = TapUpdate(self.taps(), self.epoch)
            self.sent += 1
