"""Monitors"""

from collections import deque

import numpy as np

from .tables import DEFAULT_TABLES

WIDE_MAX = (1 << 48) - 1
COUNT_MAX = (1 << 32) - 1
BIN_MAX = (1 << 24) - 1
N_BINS = 128
LANE_GROUP = 16
SNR_DELAY = 4
DONE_DELAY = 4

# Accumulation and counter timing after t_m
TERMS_CYCLE = 10
ACCUMULATE_CYCLE = 12
DET_COUNT_DELAY = 2

LOG_TABLE = [int(np.floor(256 * np.log2(1 + k / 64) + 0.5)) for k in range(64)]
SNR_SCALE = 771


def log2_fixed(value):
    """Base-2 logarithm with 8 fraction bits, LOG(0) = 0."""
    value = int(value)
    if value <= 0:
        return 0
    power = value.bit_length() - 1
    index = ((value << 6) >> power) - 64
    return 256 * power + LOG_TABLE[index]


def snr_sixteenths(signal, noise):
    """SNR in 1/16 dB from the two power sums."""
    return (SNR_SCALE * (log2_fixed(signal) - log2_fixed(noise)) + 2048) >> 12


def word_terms(y, d, e, d_prev, tables, lane_mask, hist_lane, hist_shift, slicer_off):
    """Sums of one S10 word over the monitored lanes, and its histogram counts."""
    n_lanes = len(y)
    y = np.asarray(y, dtype=np.int64)
    d = np.asarray(d, dtype=np.int64)
    e = np.asarray(e, dtype=np.int64)
    lanes = np.arange(n_lanes)
    previous = np.concatenate([[int(d_prev)], d[:-1]])

    # select the monitored lanes
    member = ((lane_mask >> (lanes % LANE_GROUP)) & 1).astype(bool)
    noise = int((e[member] ** 2).sum())
    signal = int((tables.level[d[member]] ** 2).sum())

    # compare the second slicer with the main decision
    misses = []
    for j in range(3):
        moved = tables.spec_thr[j][previous] + int(slicer_off[j])
        second = y > moved
        misses.append(int(np.count_nonzero((second != (d > j))[member])))

    # bin the histogram lanes
    picked = lanes % LANE_GROUP == hist_lane
    residual = y[picked] - tables.level[d[picked]]
    bins = 32 * d[picked] + np.clip((residual >> hist_shift) + 16, 0, 31)
    hist = np.bincount(bins, minlength=N_BINS)
    return {"symbols": int(member.sum()), "noise": noise, "signal": signal, "miss": misses,
            "hist": hist}


class Monitor:
    """State of jw_monitor in the data-path domain; rst_n builds a new one."""

    def __init__(self, n_lanes, mlse_en):
        self.n_lanes = n_lanes
        self.mlse_en = bool(mlse_en)
        self.tables = DEFAULT_TABLES
        self.running = False
        self.done = False
        self.done_cycle = None
        self.cycle = 0
        self.terms = deque([None] * (ACCUMULATE_CYCLE - TERMS_CYCLE), maxlen=ACCUMULATE_CYCLE - TERMS_CYCLE)
        self.clear_results()
        self.powers = deque([(0, 0)] * SNR_DELAY, maxlen=SNR_DELAY)
        self.snr = 0
        self.hist_data = 0
        self.limit_before = False
        self.limit_pending = False
        self.limit_count = 0
        self.det_count = 0

    def clear_results(self):
        self.words = 0
        self.symbols = 0
        self.noise = 0
        self.signal = 0
        self.slicer = [0, 0, 0]
        self.bins = np.zeros(N_BINS, dtype=np.int64)

    def accumulate(self, terms):
        self.words = min(self.words + 1, COUNT_MAX)
        self.symbols = min(self.symbols + terms["symbols"], WIDE_MAX)
        self.noise = min(self.noise + terms["noise"], WIDE_MAX)
        self.signal = min(self.signal + terms["signal"], WIDE_MAX)
        self.slicer = [min(count + miss, COUNT_MAX) for count, miss in zip(self.slicer, terms["miss"])]
        self.bins = np.minimum(self.bins + terms["hist"], BIN_MAX)

    def step(self, pipe, det_stage, staged_tables, cfg, at_limit, command, counter_clear):
        """Advance one cycle; pipe is indexed by stage before the shift.

        command is the MON_CMD value of a write completing in this cycle (or None), and
        counter_clear names the monitor counter that such a write clears.
        """
        # register the histogram read and the SNR
        self.hist_data = int(self.bins[cfg["hist_sel"]])
        self.powers.append((self.signal, self.noise))
        self.snr = snr_sixteenths(*self.powers[0])

        # count integrator-limit events one cycle late
        limit_count = self.limit_count + int(self.limit_pending)
        self.limit_pending = bool(at_limit) and not self.limit_before
        self.limit_before = bool(at_limit)

        # count final decisions that differ from the DFE
        det_count = self.det_count
        word = pipe[det_stage + DET_COUNT_DELAY]
        if self.mlse_en and word.det_valid:
            det_count += int(np.count_nonzero(word.det != word.d))
        self.limit_count = 0 if counter_clear == "limit" else min(limit_count, COUNT_MAX)
        self.det_count = 0 if counter_clear == "det" else min(det_count, COUNT_MAX)

        # accumulate the word whose terms were formed two cycles ago
        was_running = self.running
        ended = False
        terms = self.terms[0]
        start = command == 1
        stop = command == 2
        clear = command == 3
        if start or clear:
            self.clear_results()
            self.running = start
            self.done = False
            self.done_cycle = None
        else:
            if self.running and terms is not None and terms["valid"]:
                self.accumulate(terms)
                if cfg["mon_words"] != 0 and self.words >= cfg["mon_words"]:
                    self.running = False
            if stop:
                self.running = False
            ended = was_running and not self.running
        if self.done_cycle is not None and self.cycle == self.done_cycle:
            self.done = True
            self.done_cycle = None
        if ended:
            self.done_cycle = self.cycle + DONE_DELAY

        # form the terms of the S10 word with the monitor's own tables
        word = pipe[TERMS_CYCLE]
        if word.thr_mark or word.upd_mark:
            self.tables = staged_tables
        terms = word_terms(word.y, word.d, word.e, word.d_prev, self.tables, cfg["mon_lane_mask"],
                           cfg["hist_lane"], cfg["hist_shift"], cfg["slicer_off"])
        terms["valid"] = bool(word.y_valid)
        self.terms.append(terms)
        self.cycle += 1

    def status(self):
        return int(self.running) | (int(self.done) << 1)
