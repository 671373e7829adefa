"""Level adaptation and table updates"""

from collections import deque

import numpy as np

from . import regs as r
from .adapt import contributing, lane_set
from .fixed import STAGE_DFE, STAGE_Y, wrap_signed
from .tables import DEFAULT_LEVELS, ThrBank, make_tables

LEVEL_ACC_FRAC = 18
LEVEL_MIN = -128 << LEVEL_ACC_FRAC
LEVEL_MAX = 127 << LEVEL_ACC_FRAC

# a value changes when its accumulator is three quarters of a unit away from the table
HYSTERESIS = 3 << (LEVEL_ACC_FRAC - 2)

# Cycles after t_m in which each step reads its fields or updates its state
LANES_CYCLE = STAGE_DFE - 1
CONSIDER_CYCLE = STAGE_DFE
BLOCK_CYCLE = STAGE_DFE + 2
STEP_CYCLE = STAGE_DFE + 3
ACC_CYCLE = STAGE_DFE + 4
LAST_STAGE = ACC_CYCLE

# Cycle after t_m in which the search takes the figure of a word
SEARCH_CYCLE = BLOCK_CYCLE

# search states
SEARCH_PRE = 0
SEARCH_RUN = 1
SEARCH_HELD = 2
REVERSALS_MAX = 15
BLOCKS_MAX = (1 << 16) - 1

# An update issued in cycle u marks the y word at S7 in cycle u + 3
MARK_DELAY = 3
UPDATE_WORD_AGE = STAGE_Y - MARK_DELAY
TABLE_LAG = 2


def level_cfg(values):
    """Decode ADAPT_CTRL bits 1 and 2, LEVEL_CTRL, LEVEL_LANES and LEVEL_MEAN."""
    ctrl = values[r.ADAPT_CTRL]
    level_ctrl = values[r.LEVEL_CTRL]
    lanes = values[r.LEVEL_LANES]
    levels_on = (ctrl >> 1) & 1
    alpha_on = (ctrl >> 2) & 1
    return {
        "on": bool(levels_on or alpha_on),
        "level_step": bool(levels_on and not (level_ctrl >> 16) & 1),
        "alpha_step": bool(alpha_on and not (level_ctrl >> 17) & 1),
        "level_shift": level_ctrl & 0xF,
        "alpha_shift": (level_ctrl >> 4) & 0xF,
        "dec_shift": (level_ctrl >> 8) & 0x7,
        "alpha_max": (level_ctrl >> 24) & 0x3F,
        "first": lanes & 0xFF,
        "stride": (lanes >> 8) & 0xFF,
        "mean": wrap_signed(values[r.LEVEL_MEAN], 8),
        "alpha_enable": bool(alpha_on),
        "alpha_freeze": bool((level_ctrl >> 17) & 1),
    }


def search_cfg(values):
    """Decode ALPHA_SEARCH and ALPHA_SEARCH_TIME with the alpha fields of ADAPT_CTRL and LEVEL_CTRL."""
    search = values[r.ALPHA_SEARCH]
    timing = values[r.ALPHA_SEARCH_TIME]
    level_ctrl = values[r.LEVEL_CTRL]
    return {
        "enable": bool(search & 1),
        "lag_bias": (search >> 4) & 0xF,
        "reversals": (search >> 8) & 0xF,
        "start_words": (search >> 16) & 0xFFFF,
        "block_words": timing & 0xFFFF,
        "settle_words": (timing >> 16) & 0xFFFF,
        "alpha_enable": bool((values[r.ADAPT_CTRL] >> 2) & 1),
        "alpha_freeze": bool((level_ctrl >> 17) & 1),
        "alpha_max": (level_ctrl >> 24) & 0x3F,
    }


def sign(value):
    return np.sign(np.asarray(value, dtype=np.int64))


def rnd(acc):
    return (int(acc) + (1 << (LEVEL_ACC_FRAC - 1))) >> LEVEL_ACC_FRAC


def word_sums(d, e, d_prev, mask, sat_lane, sat_prev, zero_vote=(0, 0, 0, 0, 0)):
    """Return S[a] and R of one S10 word over the lanes of mask whose own and previous marks are clear.

    A lane with e = 0 adds zero_vote[a] to S[a] and zero_vote[4] to R instead of its regressor product.
    """
    d = np.asarray(d, dtype=np.int64)
    e = np.asarray(e, dtype=np.int64)
    ok = contributing(mask, sat_lane, sat_prev)
    se = sign(e)
    zero = e == 0
    level_term = np.where(zero, np.asarray(zero_vote[:4], dtype=np.int64)[d], se)
    level_sums = np.array([int((level_term * ok)[d == a].sum()) for a in range(4)], dtype=np.int64)
    before = np.concatenate([[int(d_prev)], d[:-1]])
    regressor = np.where(before >= 2, 1, -1)
    alpha_term = np.where(zero, int(zero_vote[4]), se * regressor)
    return level_sums, int((alpha_term * ok).sum())


def figure_terms(e, mask, sat_lane, e_prev, sat_prev):
    """C_w and S_w of one S10 word over the lanes of mask whose own mark and the two before are clear.

    e_prev is the error of the last lane of the previous S10 word and sat_prev the marks of its last
    two lanes, last lane first.
    """
    e = np.asarray(e, dtype=np.int64)
    sat_lane = np.asarray(sat_lane, dtype=bool)
    before = np.concatenate([[int(e_prev)], e[:-1]])
    marks = np.concatenate([[bool(sat_prev[1]), bool(sat_prev[0])], sat_lane])
    ok = np.asarray(mask, dtype=bool) & ~marks[2:] & ~marks[1:-1] & ~marks[:-2]
    return int((e * before)[ok].sum()), int((e * e)[ok].sum())


def vote(acc, table_value):
    """Sign of the table value less the accumulator: the vote of a lane whose error is 0."""
    return int(np.sign((int(table_value) << LEVEL_ACC_FRAC) - int(acc)))


def candidate_value(acc, table_value):
    """The table value, or the rounded accumulator once it is three quarters of a unit away."""
    if abs(int(acc) - (int(table_value) << LEVEL_ACC_FRAC)) >= HYSTERESIS:
        return rnd(acc)
    return int(table_value)


class AlphaSearch:
    """Search state of jw_alpha_search: centre, start and block counts, block sums, compare and reversals."""

    def __init__(self):
        self.centre = 0
        self.state = SEARCH_PRE
        self.step = 0
        self.clear()

    def clear(self):
        """Everything but the centre and the state, as a restart leaves it."""
        self.direction = 0
        self.reversals = 0
        self.blocks = 0
        self.start_count = 0
        self.clear_block()

    def clear_block(self):
        self.count = 0
        self.sums = [0, 0]
        self.compare_stage = 0
        self.compare_inputs = None

    def value(self, cfg):
        """sv, the alpha the search presents in this cycle, or None in PRE."""
        if self.state == SEARCH_PRE:
            return None
        return min(self.centre, cfg["alpha_max"])

    def status(self):
        """ALPHA_SEARCH_STATUS: centre, state, reversal count and blocks compared."""
        return (self.centre & 0x3F) | (self.state << 8) | (self.reversals << 12) | (self.blocks << 16)

    def cycle(self, cfg, lock, restart, tb_alpha, word):
        """Advance one cycle.

        restart is true in a cycle with a restore request, a first capture or a threshold mark at the
        accumulators. tb_alpha is TB.alpha of this cycle and word is (considered, C_w, S_w, TB.alpha that
        decided it, tap_mark) of the word whose search cycle this is, or None.
        """
        self.step = 0
        if restart or not cfg["enable"] or not cfg["alpha_enable"]:
            self.state = SEARCH_PRE
            self.clear()
            return

        # start a run from the alpha of TB
        if self.state == SEARCH_PRE:
            if lock and not cfg["alpha_freeze"]:
                self.state = SEARCH_RUN
                self.centre = min(int(tb_alpha), cfg["alpha_max"])
            return
        if self.state == SEARCH_HELD:
            return

        # a tap mark restarts the start count and the block, and keeps a compare in flight
        marked = word is not None and word[4]
        if marked:
            self.start_count = 0
            self.count = 0
            self.sums = [0, 0]

        # loss of lock and the freeze restart the block and drop a compare in flight
        if not lock or cfg["alpha_freeze"]:
            self.clear_block()
            return

        # compare in flight, no word counts
        if self.compare_stage:
            if self.compare_stage == 1:
                lag, power = self.compare_inputs
                self.compare_inputs = (64 * lag, cfg["lag_bias"] * power)
            elif self.compare_stage == 2:
                total = sum(self.compare_inputs)
                self.compare_inputs = (total > 0, total < 0)
            else:
                self.step_block(cfg)
                return
            self.compare_stage += 1
            return

        # start count, settle, add and end the block
        if marked or word is None or not word[0] or int(word[3]) != self.value(cfg):
            return
        if self.start_count < cfg["start_words"]:
            self.start_count += 1
            return
        if self.count >= cfg["settle_words"]:
            self.sums[0] += word[1]
            self.sums[1] += word[2]
        if self.count + 1 < cfg["settle_words"] + max(cfg["block_words"], 1):
            self.count += 1
            return
        self.compare_inputs = tuple(self.sums)
        self.compare_stage = 1
        self.count = 0
        self.sums = [0, 0]

    def step_block(self, cfg):
        positive, negative = self.compare_inputs
        step = -1 if positive else 1 if negative else 0
        if step:
            blocked = (step < 0 and self.centre == 0) or (step > 0 and self.centre >= cfg["alpha_max"])
            reversal = blocked or (self.direction != 0 and step != self.direction)
            if not blocked:
                self.centre += step
                self.step = step
            self.direction = step
            self.reversals = min(self.reversals + int(reversal), REVERSALS_MAX)
        self.blocks = min(self.blocks + 1, BLOCKS_MAX)
        self.compare_stage = 0
        self.compare_inputs = None
        if self.reversals >= max(cfg["reversals"], 1):
            self.state = SEARCH_HELD


class LevelAdapt:
    """Accumulators, blocks, candidate and update register of jw_level_adapt."""

    def __init__(self, n_lanes):
        self.n_lanes = n_lanes
        self.search = AlphaSearch()
        self.acc_level = [level << LEVEL_ACC_FRAC for level in DEFAULT_LEVELS]
        self.acc_alpha = 0
        self.partial = np.zeros(4, dtype=np.int64)
        self.partial_alpha = 0
        self.count = 0
        self.count_alpha = 0
        self.acc_epoch = 0
        self.tb_epoch = 0
        self.candidate = (tuple(DEFAULT_LEVELS), 0, 0)
        self.zero_vote = (0, 0, 0, 0, 0)
        self.update = None
        self.records = {}
        self.pending_marks = deque()
        self.tables = deque([make_tables(ThrBank())] * TABLE_LAG, maxlen=TABLE_LAG)
        self.issued = 0
        self.stale = 0

    def table_bank(self, stage_thr):
        """TB: the staging bank, with the levels and alpha of the last update if there is one."""
        if self.update is None:
            return stage_thr
        bank = stage_thr.copy()
        bank.level, bank.alpha = self.update
        return bank

    def would_issue(self, values, stage_thr, in_flight, swap_access=False, restore_pending=False):
        """True when an update is issued in this cycle (call before the cycle's step).

        swap_access is true while a SWAP write with bit 1 and PSTRB[0] is in its access phase,
        and restore_pending while a threshold bank restore is pending.
        """
        cfg = level_cfg(values)
        levels, alpha, epoch = self.candidate
        bank = self.table_bank(stage_thr)
        differs = tuple(levels) != tuple(bank.level) or alpha != bank.alpha
        return (cfg["on"] and not in_flight and not swap_access and not restore_pending
                and epoch == self.tb_epoch and differs)

    def cycle(self, pipe, values, cdr_enable, captured, stage_thr, in_flight, swap_access=False,
              restore_pending=False, lock=False, restart=False):
        """Advance one cycle; returns (issued, mark the S7 word, TB and the staged tables).

        Call it before any unit of the cycle changes state. The caller counts an issued
        update, sets the in-flight state and places upd_mark on the S7 word when told. lock is
        cdr_lock and restart the restore request or first capture pulse of the cycle.
        """
        cfg = level_cfg(values)
        scfg = search_cfg(values)
        issued = self.would_issue(values, stage_thr, in_flight, swap_access, restore_pending)
        search_value = self.search.value(scfg)
        searching = self.search.state != SEARCH_PRE
        bank = self.table_bank(stage_thr)
        if cfg["on"] and self.candidate[2] != self.tb_epoch:
            self.stale += 1
        staged = self.tables[0]
        mark_now = self._mark_due()

        # votes of the zero errors for the next cycle, from the accumulators and TB of this cycle
        zero_vote = tuple(vote(a, v) for a, v in zip(self.acc_level, bank.level)) + (vote(self.acc_alpha, bank.alpha),)

        # candidate of the accumulators and TB as they are in this cycle
        candidate = (tuple(candidate_value(a, v) for a, v in zip(self.acc_level, bank.level)),
                     candidate_value(self.acc_alpha, bank.alpha), self.acc_epoch)

        # level sum of the accumulators as they are in this cycle, for the mean pull
        acc_total = sum(self.acc_level)

        # accumulators (t_m + 14)
        word = pipe[ACC_CYCLE]
        record = self.records.pop(id(word), None)
        stepped = False
        if record is not None:
            stepped = self._accumulate(word, record, cfg, bank)
        marked = bool(word is not None and word.thr_mark)

        # the search owns AA while it runs or holds, and alpha holds with capture clear
        if cfg["on"] and searching and not stepped and not marked and not (cdr_enable and not captured):
            self.acc_alpha = search_value << LEVEL_ACC_FRAC

        # search cycle (t_m + 12)
        record = self.records.get(id(pipe[SEARCH_CYCLE]))
        taken = None
        if record is not None and "alpha_considered" in record:
            taken = (record["alpha_considered"], *record["figure"], record["tb_alpha"], bool(pipe[SEARCH_CYCLE].tap_mark))
        self.search.cycle(scfg, lock, restart or marked, bank.alpha, taken)

        # step and common-mode removal (t_m + 13)
        record = self.records.get(id(pipe[STEP_CYCLE]))
        if record is not None and (record.get("delta") is not None or record.get("alpha_delta") is not None):
            record["step"] = self._step(record, cfg, searching)

        # blocks (t_m + 12)
        word = pipe[BLOCK_CYCLE]
        record = self.records.get(id(word))
        if record is not None and "considered" in record:
            self._block(word, record, cfg)
            record["q"] = int(np.sign((4 * cfg["mean"] << LEVEL_ACC_FRAC) - acc_total))

        # saturation lane limit (t_m + 11)
        word = pipe[CONSIDER_CYCLE + 1]
        record = self.records.get(id(word))
        if record is not None and "considered" in record:
            within = word.nsat <= values[r.SAT_LANE_LIMIT]
            record["considered"] = record["considered"] and within
            record["alpha_considered"] = record["alpha_considered"] and within

        # sign sums and the considered test (t_m + 10)
        word = pipe[CONSIDER_CYCLE]
        record = self.records.get(id(word))
        if record is not None:
            mask = lane_set(self.n_lanes, *record["lanes"])
            previous = pipe[CONSIDER_CYCLE + 1]
            sat_prev = previous.sat_lane[-1]
            sums, alpha_sum = word_sums(word.d, word.e, word.d_prev, mask, word.sat_lane, sat_prev,
                                        self.zero_vote)
            considered = bool(word.y_valid) and not in_flight and not (cdr_enable and not captured)
            record.update(sums=sums, alpha_sum=alpha_sum, considered=considered, alpha_considered=considered,
                          figure=figure_terms(word.e, mask, word.sat_lane, previous.e[-1], previous.sat_lane[-2:][::-1]),
                          tb_alpha=bank.alpha)

        # registered lane set (t_m + 9)
        self.records[id(pipe[LANES_CYCLE])] = {"lanes": (cfg["first"], cfg["stride"])}

        # issue an update from the candidate of this cycle
        if issued:
            levels, alpha, _ = self.candidate
            self.update = (tuple(levels), int(alpha))
            self.pending_marks.append(MARK_DELAY)
            self.issued += 1
        self.candidate = candidate
        self.zero_vote = zero_vote

        # keep TB of this cycle for the tables two cycles on
        self.tables.append(make_tables(bank))
        return issued, mark_now, bank, staged

    def _block(self, word, record, cfg):
        record["delta"] = None
        record["alpha_delta"] = None
        if not cfg["on"] or word.thr_mark:
            self.partial[:] = 0
            self.partial_alpha = 0
            self.count = 0
            self.count_alpha = 0
        if not cfg["on"]:
            return
        last = (1 << cfg["dec_shift"]) - 1

        # levels
        if record["considered"]:
            if self.count >= last:
                record["delta"] = self.partial + record["sums"]
                self.partial[:] = 0
                self.count = 0
            else:
                self.partial += record["sums"]
                self.count += 1

        # alpha
        if record["alpha_considered"]:
            if self.count_alpha >= last:
                record["alpha_delta"] = self.partial_alpha + record["alpha_sum"]
                self.partial_alpha = 0
                self.count_alpha = 0
            else:
                self.partial_alpha += record["alpha_sum"]
                self.count_alpha += 1

    def _step(self, record, cfg, searching):
        level_delta, alpha_delta = record["delta"], record["alpha_delta"]
        step = {"inc": None, "inc_alpha": None}
        if level_delta is not None and cfg["level_step"]:
            g = 4 * level_delta - int(level_delta.sum()) + 4 * record["q"]
            step["inc"] = [int(v) << (16 - cfg["level_shift"]) for v in g]
        if alpha_delta is not None and cfg["alpha_step"] and not searching:
            step["inc_alpha"] = (4 * int(alpha_delta)) << (16 - cfg["alpha_shift"])
        return step

    def _accumulate(self, word, record, cfg, bank):
        """Reload and step the accumulators; returns True when alpha stepped."""
        stepped = False
        if not cfg["on"] or word.thr_mark:
            self.acc_level = [int(v) << LEVEL_ACC_FRAC for v in bank.level]
            self.acc_alpha = int(bank.alpha) << LEVEL_ACC_FRAC
        step = record.get("step")
        if cfg["on"] and step is not None:
            if step["inc"] is not None:
                self.acc_level = [min(max(a + inc, LEVEL_MIN), LEVEL_MAX)
                                  for a, inc in zip(self.acc_level, step["inc"])]
            if step["inc_alpha"] is not None:
                stepped = True
                self.acc_alpha = min(max(self.acc_alpha + step["inc_alpha"], 0),
                                     cfg["alpha_max"] << LEVEL_ACC_FRAC)
        if word.thr_mark:
            self.acc_epoch ^= 1
        return stepped

    def thr_marked(self):
        """The register block marks a word for the threshold bank at the end of this cycle."""
        self.tb_epoch ^= 1
        self.update = None

    def _mark_due(self):
        """Count down the pending marks; True when the S7 word of this cycle carries upd_mark."""
        due = False
        for index in range(len(self.pending_marks)):
            self.pending_marks[index] -= 1
            due = due or self.pending_marks[index] == 0
        while self.pending_marks and self.pending_marks[0] <= 0:
            self.pending_marks.popleft()
        return due
