"""CDR unit test against the loop model"""

import math
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simrun

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import regs  # noqa: E402
from model.cdr import CDR_SLEW_STEP, CDR_SLEW_WAIT, FD_DOUBLE_FRAC, CdrLoop, phase_detector  # noqa: E402
from model.tables import DEFAULT_LEVELS  # noqa: E402

PH_W = 23
PI_STEP_MAX = 6
PH_FRAC = 16
INC_MAX = PI_STEP_MAX << PH_FRAC
X_W = 7
TIMEOUT_US = 2000

# x enters 7 cycles ahead of the decisions of its word, P of the word is in the detector's output
# register 4 cycles after the decisions, and pi_code reflects the word 6 cycles after them.
X_DELAY = 7
FILTER_DELAY = 4
PI_LATENCY = 6

# Fields of jw_cfg_t, most significant first
CFG_FIELDS = (
    ("agc_enable", 1), ("agc_freeze", 1), ("agc_hold_sat", 1), ("agc_window", 4),
    ("agc_step", 3), ("agc_target", 6), ("agc_tolerance", 6), ("overload_run", 16),
    ("bl_enable", 1), ("bl_freeze", 1), ("bl_hold_sat", 1), ("bl_shift", 4),
    ("sat_lane_limit", 9), ("cdr_enable", 1), ("cdr_acq_enable", 1), ("cdr_hold_sat", 1),
    ("cdr_kp_shift", 5), ("cdr_ki_shift", 5), ("cdr_acq_ki_shift", 5), ("cdr_acq_kp_gain", 3),
    ("cdr_acq_kp_shift", 3), ("cdr_kp_gain", 3),
    ("cdr_tr_min", 8), ("cdr_freq_limit", 23), ("fd_m_shift", 3), ("fd_last_gear", 3), ("fd_window", 4),
    ("fd_mean_shift", 3), ("fd_gain", 5), ("fd_shift", 4), ("fd_hyst", 16), ("fd_gear_turns", 4),
    ("fd_capture_count", 4), ("fd_q_frac", 4), ("fd_slew_cycles", 4), ("fd_q_floor", 8), ("form_count", 8),
    ("capture_timeout", 8), ("relock_timeout", 8),
    ("lock_window", 5), ("lock_count", 8), ("loss_count", 8), ("lock_clip_shift", 5), ("lock_min_words", 16),
    ("lock_freq_thr", 24), ("lock_e_thr", 7), ("lock_e_max", 24),
    ("precode_enable", 1), ("prbs_gen_enable", 1), ("prbs_chk_enable", 1), ("prbs_los_thr", 9),
)

TABLES_W = 16 * 9 + 12 * 9 + 4 * 8 + 4 * 8
OUTPUTS = ("pi_code", "phase", "freq", "lock", "captured", "tracking", "lock_lost", "restore",
           "freq_at_limit", "first_capture", "slewing", "fd_gear", "fd_running")


def make_cfg(**fields):
    reset = regs.RegisterFile().cfg()
    cfg = {name: reset.get(name, 0) for name, _ in CFG_FIELDS}
    cfg.update(fields)
    return cfg


def pack_cfg(cfg):
    value = 0
    for name, width in CFG_FIELDS:
        assert 0 <= cfg[name] < (1 << width), f"{name} out of range"
        value = (value << width) | cfg[name]
    return value


def pack_lanes(values, width):
    value = 0
    for lane, item in enumerate(values):
        value |= (int(item) & ((1 << width) - 1)) << (width * lane)
    return value


def sat8(value):
    return max(-128, min(127, value))


def clip_x(value):
    return max(-64, min(63, int(value)))


def normalized(s_sum, count):
    """P of a word with sum s_sum over count transitions, by floor division, boosted at most 8 times."""
    if count == 0:
        return 0
    power = 8
    while power * 2 <= count:
        power *= 2
    return (s_sum * 64) // power


def rounded_shift(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) // (1 << shift)


class Tables:
    """Level and tau_level tables of a bank, with filler in the other fields"""

    def __init__(self, level, tau_level, filler=0):
        self.level = list(level)
        self.tau_level = list(tau_level)
        self.filler = filler

    @classmethod
    def from_bank(cls, rng, level, tau):
        tau_level = [sat8((tau * v + 32) >> 6) for v in level]
        return cls(level, tau_level, rng.getrandbits(TABLES_W - 64))

    def pack(self):
        return (self.filler << 64) | (pack_lanes(self.level, 8) << 32) | pack_lanes(self.tau_level, 8)


DEFAULT_TABLES = Tables(DEFAULT_LEVELS, (0, 0, 0, 0))


class Word:
    """One word: x, which enters first, then its S10 decisions and flags, and the pins of the cycle
    in which the bench submits it"""

    def __init__(self, d, e, x, d_prev, valid=True, thr_mark=False, upd_mark=False, tables=None,
                 sat=False, sat_lane=None, tap_mark=False, rst_n=1, rst_phase_n=1):
        self.d = list(d)
        self.e = list(e)
        self.x = list(x)
        self.d_prev = d_prev
        self.valid = valid
        self.thr_mark = thr_mark
        self.upd_mark = upd_mark
        self.tables = tables if tables is not None else DEFAULT_TABLES
        self.sat = sat
        self.sat_lane = list(sat_lane) if sat_lane is not None else [0] * len(self.d)
        self.tap_mark = tap_mark
        self.rst_n = rst_n
        self.rst_phase_n = rst_phase_n

    def flags(self):
        return ((int(self.upd_mark) << 4) | (int(self.valid) << 3) | (int(self.sat) << 2)
                | (int(self.tap_mark) << 1) | int(self.thr_mark))


class UnitModel:
    """Detector with its kept lane, the S11 to S14 pipeline and the loop of the model"""

    def __init__(self):
        self.loop = CdrLoop()
        self.reset_datapath()

    def reset_datapath(self):
        phase = self.loop.phase
        self.loop = CdrLoop()
        self.loop.phase = phase
        self.tables = DEFAULT_TABLES
        self.x_last = 0
        self.sat_last = False
        self.pipe = [None] * FILTER_DELAY
        self.detected = None

    def outputs(self):
        loop = self.loop
        return {"pi_code": loop.pi_code, "phase": loop.phase, "freq": loop.freq,
                "lock": int(loop.lock), "captured": int(loop.captured),
                "tracking": int(loop.tracking), "slewing": int(loop.slewing), "fd_gear": loop.fd.gear,
                "fd_running": int(loop.fd.in_run)}

    def detect(self, word, cfg):
        if word.thr_mark or word.upd_mark:
            self.tables = word.tables
        tracking = self.loop.tracking
        p_sum, ntr, ne, q_sum = phase_detector(word.d, word.e, word.x, word.d_prev, self.x_last, self.tables,
                                               cfg["lock_e_thr"], word.sat_lane, self.sat_last, tracking)
        self.x_last = word.x[-1]
        self.sat_last = bool(word.sat_lane[-1])
        valid = word.valid and not (cfg["cdr_hold_sat"] and word.sat)
        return {"p": p_sum, "q": q_sum, "ntr": ntr, "ne": ne, "valid": valid, "tracking": tracking,
                "mark": bool(word.thr_mark or word.tap_mark)}

    def cycle(self, word, cfg, rst_n, rst_phase_n):
        """Advance over one cycle with word at S10; return the pulses and at_limit seen during it"""
        loop = self.loop
        if rst_phase_n:
            loop.advance_phase(loop.inc)
        if not rst_n:
            self.detected = None
            return {"lock_lost": 0, "restore": 0, "freq_at_limit": 0, "first_capture": 0}
        entry = self.detect(word, cfg)
        self.detected = entry
        old = self.pipe[-1] or {"p": 0, "q": 0, "ntr": 0, "ne": 0, "valid": False, "tracking": False, "mark": False}
        self.pipe = [entry] + self.pipe[:-1]
        events = loop.filter(old["p"], old["ntr"], old["ne"], old["valid"], cfg, old["tracking"], old["q"],
                             old["mark"])
        self.filtered = old
        return {"lock_lost": int(events["lock_lost"]), "restore": int(events["restore"]),
                "freq_at_limit": int(events["at_limit"]), "first_capture": int(events["first_capture"])}


class Bench:
    """Submits one word per cycle, x first and its decisions X_DELAY cycles later, and compares
    every output with the model"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = len(dut.sat_lane_i)
        self.rng = random.Random(seed)
        self.model = UnitModel()
        self.cfg = make_cfg()
        self.cycle = 0
        self.last = None
        self.d_last = 0
        self.seen = {name: 0 for name in OUTPUTS}
        self.history = []
        self.pending = deque(self.idle_word() for _ in range(X_DELAY))
        self.s10 = []
        self.s10_words = []
        assert len(dut.cfg_i) == sum(w for _, w in CFG_FIELDS), "jw_cfg_t layout changed"
        assert len(dut.tables_i) == TABLES_W, "jw_thr_tables_t layout changed"
        assert len(dut.flags_i) == 5, "jw_flags_t layout changed"
        assert len(dut.x_i) == X_W * self.n, "x_i is not N_LANES samples of 7 bits"

    async def start(self):
        """Hold both resets with x at 0 for longer than the x delay, so that no x of an earlier
        test or of the initial state reaches the detector"""
        self.dut.rst_n.value = 0
        self.dut.dp_released_i.value = 0
        self.dut.rst_phase_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await FallingEdge(self.dut.clk)
        for _ in range(X_DELAY + 1):
            await self.step(self.idle_word(rst_n=0, rst_phase_n=0))
        self.dut._log.info("%d lanes, out of reset", self.n)

    # words
    def word(self, d, e, x=None, post=0, **kwargs):
        """A word of the given decisions, with x shaped from them when x is not given"""
        if x is None:
            x = self.shaped_x(d, post)
        word = Word(d, e, x, self.d_last, **kwargs)
        self.d_last = word.d[-1]
        return word

    def shaped_x(self, d, post, gain=4):
        """x of a pulse whose main cursor is gain/8 of the level and first postcursor post/8, so that
        the transition terms carry the sign of post"""
        levels = DEFAULT_LEVELS
        before = [self.d_last] + list(d[:-1])
        return [clip_x((gain * levels[a] + post * levels[b]) >> 3) for a, b in zip(d, before)]

    def idle_word(self, **kwargs):
        word = Word([0] * self.n, [0] * self.n, [0] * self.n, self.d_last, valid=False, **kwargs)
        self.d_last = 0
        return word

    def random_word(self, valid=True, e_span=128, x_span=64, **kwargs):
        d = [self.rng.randrange(4) for _ in range(self.n)]
        e = [self.rng.randrange(-e_span, e_span) for _ in range(self.n)]
        x = [self.rng.randrange(-x_span, x_span) for _ in range(self.n)]
        kwargs.setdefault("tap_mark", self.rng.random() < 0.02)
        return self.word(d, e, x, valid=valid, **kwargs)

    def pattern_word(self, symbols, errors=(0,), post=0, **kwargs):
        d = [symbols[i % len(symbols)] for i in range(self.n)]
        e = [errors[i % len(errors)] for i in range(self.n)]
        return self.word(d, e, post=post, **kwargs)

    # one cycle
    async def step(self, word):
        """Submit word: drive its x now and the decisions of the word submitted X_DELAY cycles ago"""
        dut = self.dut
        self.pending.append(word)
        s10 = self.pending.popleft()
        if not word.rst_n:
            assert all(not any(w.x) for w in self.pending), "x must be 0 for the words in the delay at a reset"
        dut.rst_n.value = word.rst_n
        dut.dp_released_i.value = word.rst_n
        dut.rst_phase_n.value = word.rst_phase_n
        dut.cfg_i.value = pack_cfg(self.cfg)
        dut.x_i.value = pack_lanes(word.x, X_W)
        dut.d_i.value = pack_lanes(s10.d, 2)
        dut.e_i.value = pack_lanes(s10.e, 8)
        dut.d_prev_i.value = s10.d_prev
        dut.flags_i.value = s10.flags()
        dut.sat_lane_i.value = pack_lanes(s10.sat_lane, 1)
        dut.sat_over_i.value = int(s10.sat)
        dut.tables_i.value = s10.tables.pack()
        if not word.rst_n:
            self.model.reset_datapath()
        if not word.rst_phase_n:
            self.model.loop.phase = 0
        await Timer(1, unit="ns")
        got = self.read_outputs()
        expected = self.model.outputs()
        expected.update(self.model.cycle(s10, self.cfg, word.rst_n, word.rst_phase_n))
        self.s10.append(self.model.detected)
        self.s10_words.append(s10)
        for name in OUTPUTS:
            if got[name] != expected[name]:
                loop = self.model.loop
                self.dut._log.error("cycle %d: loop word %s, freq %d, last window %s, configuration %s",
                                    self.cycle, getattr(self.model, "filtered", None), loop.freq,
                                    loop.last_window, {k: v for k, v in self.cfg.items()
                                                       if k.startswith(("cdr_", "lock_", "capture", "form", "relock",
                                                                        "fd_"))})
            assert got[name] == expected[name], (
                f"cycle {self.cycle}: {name} is {got[name]}, model expects {expected[name]}")
            self.seen[name] += int(got[name] != 0)
        self.last = got
        self.history.append(got)
        self.cycle += 1
        await FallingEdge(dut.clk)
        return got

    def read_outputs(self):
        dut = self.dut
        return {
            "pi_code": dut.pi_code_o.value.to_unsigned(),
            "phase": dut.phase_o.value.to_unsigned(),
            "freq": dut.freq_o.value.to_signed(),
            "lock": int(dut.lock_o.value),
            "captured": int(dut.captured_o.value),
            "tracking": int(dut.tracking_o.value),
            "lock_lost": int(dut.lock_lost_o.value),
            "restore": int(dut.restore_o.value),
            "freq_at_limit": int(dut.freq_at_limit_o.value),
            "first_capture": int(dut.first_capture_o.value),
            "slewing": int(dut.slewing_o.value),
            "fd_gear": dut.fd_gear_o.value.to_unsigned(),
            "fd_running": int(dut.fd_running_o.value),
        }

    def freq_step(self, s10):
        """Change of freq made by the loop update of the word at S10 in cycle s10"""
        return self.history[s10 + FILTER_DELAY + 1]["freq"] - self.history[s10 + FILTER_DELAY]["freq"]

    async def run(self, words):
        return [await self.step(word) for word in words]

    async def idle(self, count):
        return await self.run([self.idle_word() for _ in range(count)])

    async def flush(self):
        """Idle words until the last submitted word has reached the loop and the code"""
        return await self.idle(X_DELAY + PI_LATENCY)

    async def reset(self, cycles, phase=False, filler=None):
        """Pulse rst_n (and rst_phase_n), with x at 0 in the words that meet the reset in the delay"""
        filler = filler or (lambda: self.idle_word())
        words = []
        for _ in range(X_DELAY):
            word = filler()
            word.x = [0] * self.n
            words.append(word)
        for _ in range(cycles):
            word = self.idle_word(rst_n=0, rst_phase_n=0 if phase else 1)
            words.append(word)
        return await self.run(words)


def drive_words(bench, count, post, **kwargs):
    """Words of the pattern 0 1 3 2, a transition on every lane and none between the outer levels,
    whose tracking-form P has the sign of post"""
    return [bench.pattern_word([0, 1, 3, 2], post=post, **kwargs) for _ in range(count)]


def quiet_words(bench, count, error=0, **kwargs):
    """Words of alternating outer levels, a transition on every lane and P of 0 in both forms"""
    return [bench.pattern_word([0, 3], errors=(error,), **kwargs) for _ in range(count)]


def outer_words(bench, count, post, error=0, errors=None, **kwargs):
    """Words of the pattern 0 3 3 0, outer transitions on half the lanes, P with the sign of post"""
    errors = errors or (0, error, 0, 0)
    return [bench.pattern_word([0, 3, 3, 0], errors=errors, post=post, **kwargs) for _ in range(count)]


def freq_steps(results, first_s10, count):
    """freq changes caused by the words at S10 in cycles first_s10 .. first_s10 + count - 1"""
    start = first_s10 + FILTER_DELAY + 1
    return [results[c]["freq"] - results[c - 1]["freq"] for c in range(start, start + count)]


# --- frequency detector stimulus

# Settings under which the frequency detector captures three vectors after it starts on steady words
FAST_CAPTURE = dict(fd_m_shift=0, fd_last_gear=0, fd_window=0, fd_capture_count=1, fd_q_frac=0, fd_q_floor=0)


def fd_word(bench, p, q, error=0, **kwargs):
    """An outer word of the pattern 0 3 3 0 whose acquisition-form P and Q are 48 times p and q
    per group of four lanes, before the normalization"""
    p, q = int(round(p)), int(round(q))
    half = q // 2
    group = (0, half, p + q, half - q)
    assert all(-64 <= value < 64 for value in group), f"p {p} and q {q} do not fit in x"
    d = [(0, 3, 3, 0)[i % 4] for i in range(bench.n)]
    x = [group[i % 4] for i in range(bench.n)]
    word = bench.word(d, [error] * bench.n, x, **kwargs)
    word.fd_pq = (p, q)
    return word


class Rotation:
    """Words of a phase error that turns at a set rate, P = -R sin(phi) and Q = Q0 + R cos(phi), with
    uniform noise on both. A positive rate is a phase that runs ahead of the channel, which turns the
    pair from P toward Q and must drive freq down."""

    def __init__(self, bench, amplitude=20, q_mean=20, noise=0):
        self.bench = bench
        self.amplitude = amplitude
        self.q_mean = q_mean
        self.noise = noise
        self.angle = 0.0

    def word(self, rate, **kwargs):
        """The next word, then advance the phase by rate turns"""
        rng = self.bench.rng
        p = -self.amplitude * math.sin(self.angle)
        q = self.q_mean + self.amplitude * math.cos(self.angle)
        if self.noise:
            p += rng.uniform(-self.noise, self.noise)
            q += rng.uniform(-self.noise, self.noise)
        self.angle += 2 * math.pi * rate
        return fd_word(self.bench, p, q, **kwargs)

    def words(self, count, rate, **kwargs):
        return [self.word(rate, **kwargs) for _ in range(count)]


def reference_drives(entries, cfg):
    """Drives of the frequency detector at gear 0 in floating point, from the detector entries of its
    words in order from the restart: sub-window means, running means, scaling and cross products"""
    length = 1 << cfg["fd_m_shift"]
    weight = 2.0 ** -cfg["fd_mean_shift"]
    scale = 2.0 ** -cfg["fd_shift"]
    gain = 2.0 ** -cfg["fd_gain"]
    minimum = max(1, cfg["cdr_tr_min"] >> 4)
    means = None
    previous = None
    drives = []
    for start in range(0, len(entries) - length + 1, length):
        block = [e for e in entries[start:start + length] if e and e["valid"] and e["ntr"] >= minimum]
        if 2 * len(block) < length:
            continue
        p = sum(e["p"] for e in block) / length
        q = sum(e["q"] for e in block) / length
        if means is None:
            means = [p, q]
            continue
        pc, qc = p - means[0], q - means[1]
        means = [means[0] + weight * pc, means[1] + weight * qc]
        vector = (pc * scale, qc * scale)
        if previous is not None:
            drives.append(-(previous[0] * vector[1] - previous[1] * vector[0]) * gain)
        previous = vector
    return drives


async def restart(bench, **settings):
    """Stop the loop for two cycles with new settings, then enable it again"""
    bench.cfg.update(settings, cdr_enable=0)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1


async def wait_for(bench, flag, words, limit):
    """Run words from a function until the output flag is set, at most limit cycles; return the cycles"""
    for count in range(limit):
        got = await bench.step(words())
        if got[flag]:
            return count + 1
    return None


def run_lengths(values):
    """Return (value, length) of every run of equal values"""
    runs = []
    for value in values:
        if runs and runs[-1][0] == value:
            runs[-1][1] += 1
        else:
            runs.append([value, 1])
    return [tuple(run) for run in runs]


# --- detector


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_sum_random(dut):
    """Random words with ki_shift 0, so that every freq step is the P of one word, in both forms"""
    bench = Bench(dut, 101)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_acq_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1, lock_e_thr=40, lock_min_words=65535)
    dut._log.info("driving 600 random words in the tracking form, P integrated exactly")
    first = bench.cycle + X_DELAY
    results = await bench.run([bench.random_word(valid=bench.rng.random() < 0.85,
                                                 sat_lane=[int(bench.rng.random() < 0.05)
                                                           for _ in range(bench.n)]) for _ in range(600)])
    results += await bench.flush()
    steps = sum(1 for a, b in zip(results, results[1:]) if a["freq"] != b["freq"])
    assert steps > 300, f"only {steps} freq steps seen"

    # each freq step is the P of the word at S10 five cycles earlier
    checked = 0
    for index, step in enumerate(freq_steps(results, first - (bench.cycle - len(results)), 600)):
        entry = bench.s10[first + index]
        if entry is not None and entry["valid"]:
            assert step == entry["p"], f"word at S10 in cycle {first + index}: freq step {step}, P {entry['p']}"
            checked += int(entry["p"] != 0)
    assert checked > 300, f"only {checked} nonzero P checked"

    dut._log.info("acquisition form, driven by the frequency detector")
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=1)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    outer = 0
    for _ in range(300):
        word = bench.random_word()
        word.d = [bench.rng.choice((0, 3, 0, 3, 1, 2)) for _ in range(bench.n)]
        await bench.step(word)
        entry = bench.model.detected
        outer += int(entry is not None and not entry["tracking"] and entry["ntr"] > 0)
    assert outer > 200, f"only {outer} acquisition-form words with outer transitions"

    dut._log.info("kp_shift 0: the proportional term reaches the increment")
    bench.cfg.update(cdr_acq_enable=0, cdr_kp_shift=0, cdr_ki_shift=6)
    await bench.reset(3)
    increments = set()
    for _ in range(300):
        await bench.step(bench.random_word())
        increments.add(bench.model.loop.inc)
    assert len(increments) > 200, f"only {len(increments)} distinct increments"
    dut._log.info("random detector words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_lane_zero(dut):
    """Lane 0 pairs with x, d and the mark of the last lane of the previous word, valid or not"""
    bench = Bench(dut, 119)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=1,
                     cdr_freq_limit=(1 << 23) - 1, lock_min_words=65535)
    rng = bench.rng
    levels = DEFAULT_LEVELS
    cases = []
    for trial in range(40):
        before, after = rng.choice([(0, 3), (3, 0), (1, 2), (2, 0), (3, 1)])
        x_before, x_after = rng.randrange(-64, 64), rng.randrange(-64, 64)
        previous_valid = trial % 2 == 0
        marked = trial % 5 == 4

        # the previous word ends on before, the word holds after on every lane
        d = [rng.randrange(4) for _ in range(bench.n - 1)] + [before]
        x = [rng.randrange(-64, 64) for _ in range(bench.n - 1)] + [x_before]
        sat_lane = [0] * (bench.n - 1) + [int(marked)]
        first = bench.word(d, [0] * bench.n, x, valid=previous_valid, sat_lane=sat_lane)
        second = bench.word([after] * bench.n, [0] * bench.n, [x_after] * bench.n)
        s10 = bench.cycle + X_DELAY + 1
        await bench.run([first, second])
        expected = 0 if marked else normalized(x_after * levels[before] - x_before * levels[after], 1)
        cases.append((s10, expected, marked))
    await bench.flush()
    for s10, expected, marked in cases:
        entry = bench.s10[s10]
        assert entry["ntr"] == (0 if marked else 1) and entry["p"] == expected, f"lane 0 at S10 cycle {s10}: {entry}"
        assert bench.freq_step(s10) == expected, f"lane 0 at S10 cycle {s10}: freq step {bench.freq_step(s10)}"
    dut._log.info("lane 0 against the kept lane matches on %d words, P up to %d", len(cases),
                  max(abs(c[1]) for c in cases))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_normalization(dut):
    """P is 64 times the sum over the leading power of two of the transition count, at least 8"""
    bench = Bench(dut, 120)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1, lock_min_words=65535)
    rng = bench.rng
    levels = DEFAULT_LEVELS
    counts = [0, 1, 2, 3, 4, 5, 7, 8, 9, 15, 16]
    if bench.n >= 144:
        counts += [31, 32, 33, 63, 64, 95, 96, 97, 127, 128, 129, 143, 144]
    x_before = 0
    checked = []
    for count in counts * 3:
        # a new level on each of the first count lanes, the last one held after them
        d = []
        level = bench.d_last
        for lane in range(bench.n):
            if lane < count:
                level = rng.choice([a for a in range(4) if a != level])
            d.append(level)
        x = [rng.randrange(-64, 64) for _ in range(bench.n)]
        before_d = [bench.d_last] + d[:-1]
        before_x = [x_before] + x[:-1]
        s_sum = sum(x[i] * levels[before_d[i]] - before_x[i] * levels[d[i]] for i in range(count))
        word = bench.word(d, [0] * bench.n, x)
        checked.append((bench.cycle + X_DELAY, count, normalized(s_sum, count)))
        await bench.step(word)
        x_before = x[-1]
    await bench.flush()

    # P through freq and the model against the floor-division form
    limit = bench.cfg["cdr_freq_limit"]
    seen = 0
    for s10, count, expected in checked:
        entry = bench.s10[s10]
        assert (entry["ntr"], entry["p"]) == (count, expected), f"count {count}: model {entry}, expected P {expected}"
        if abs(bench.history[s10 + FILTER_DELAY + 1]["freq"]) < limit:
            assert bench.freq_step(s10) == expected, f"count {count}: freq step {bench.freq_step(s10)}, P {expected}"
            seen += 1
    dut._log.info("P of %d words at transition counts %s matches the floor-division form", seen, counts)
    assert seen > len(checked) * 3 // 4


# --- held words, clamps and limits


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def held_words(dut):
    """Invalid words and words with too few transitions hold freq and keep the phase moving"""
    bench = Bench(dut, 102)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=6, cdr_tr_min=12)
    dut._log.info("building up freq with positive P")
    await bench.run(drive_words(bench, 10, post=4))
    await bench.flush()
    freq = bench.model.loop.freq
    assert freq > 0, "freq did not move"
    dut._log.info("holding on invalid words and on words with few transitions, freq %d", freq)
    held = [bench.random_word(valid=False) for _ in range(20)]
    held += [bench.pattern_word([3, 3, 3, 2], post=-8) for _ in range(20)]
    held += [bench.pattern_word([1], post=8) for _ in range(20)]
    results = await bench.run(held)
    results += await bench.flush()
    for got in results[X_DELAY + FILTER_DELAY + 1:]:
        assert got["freq"] == freq, f"freq moved to {got['freq']} on a held word"
    for a, b in zip(results[X_DELAY + PI_LATENCY:], results[X_DELAY + PI_LATENCY + 1:]):
        assert (b["phase"] - a["phase"]) % (1 << PH_W) == min(freq, INC_MAX), "phase step"
    dut._log.info("held words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def saturated_words(dut):
    """sat_over holds words with cdr_hold_sat set, and marked lanes drop their terms"""
    bench = Bench(dut, 111)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=6, cdr_tr_min=0, cdr_hold_sat=1)
    await bench.run(drive_words(bench, 10, post=4))
    await bench.flush()
    freq = bench.model.loop.freq
    dut._log.info("saturated words with cdr_hold_sat set, freq %d", freq)
    results = await bench.run([bench.random_word(sat=True) for _ in range(30)])
    results += await bench.flush()
    assert all(got["freq"] == freq for got in results), "freq moved on a saturated word"
    dut._log.info("saturated words with cdr_hold_sat clear")
    bench.cfg.update(cdr_hold_sat=0)
    results = await bench.run([bench.random_word(sat=True) for _ in range(30)])
    moved = sum(1 for a, b in zip(results, results[1:]) if a["freq"] != b["freq"])
    assert moved > 10, f"freq moved on only {moved} saturated words"
    dut._log.info("every lane marked: no terms, freq holds")
    await bench.flush()
    freq = bench.model.loop.freq
    results = await bench.run([bench.random_word(sat_lane=[1] * bench.n) for _ in range(12)])
    results += await bench.flush()
    assert all(got["freq"] == freq for got in results), "a marked lane reached the loop"

    dut._log.info("one marked lane drops its own term and the term of the lane after it")
    previous = None
    expected = []
    for _ in range(60):
        lane = bench.rng.randrange(bench.n)
        marks = [0] * bench.n
        marks[lane] = 1
        dropped = {lane, lane + 1} & set(range(bench.n))
        if previous == bench.n - 1:
            dropped.add(0)
        expected.append((bench.cycle + X_DELAY, bench.n - len(dropped)))
        await bench.step(drive_words(bench, 1, post=bench.rng.choice((-8, -4, 4, 8)), sat_lane=marks)[0])
        previous = lane
    await bench.flush()
    for s10, count in expected[1:]:
        assert bench.s10[s10]["ntr"] == count, f"S10 cycle {s10}: NTR {bench.s10[s10]['ntr']}, expected {count}"
    dut._log.info("saturated words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def increment_clamp(dut):
    """A large proportional term moves pi_code by exactly 6 steps a cycle, both ways"""
    bench = Bench(dut, 103)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=0, cdr_ki_shift=0, cdr_tr_min=1,
                     cdr_freq_limit=600000)
    for post, sign in ((8, 1), (-8, -1)):
        dut._log.info("driving P of sign %d", sign)
        results = await bench.run(drive_words(bench, 40, post=post))
        steps = [(b["pi_code"] - a["pi_code"] + 64) % 128 - 64
                 for a, b in zip(results[-13:], results[-12:])]
        assert all(step == sign * PI_STEP_MAX for step in steps), f"steps {steps}"
    dut._log.info("clamp holds every step at 6")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def integrator_limit(dut):
    """freq saturates at the limit and flags at_limit in exactly the cycles of the model"""
    bench = Bench(dut, 104)
    await bench.start()
    limit = 51200
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=2, cdr_tr_min=1,
                     cdr_freq_limit=limit)
    flags = 0
    for post in (8, -8):
        dut._log.info("pushing freq with post %d", post)
        results = await bench.run(drive_words(bench, 30, post=post))
        expected = limit if post > 0 else -limit
        assert results[-1]["freq"] == expected, f"freq {results[-1]['freq']}"
        flags += sum(r["freq_at_limit"] for r in results)
    assert flags > 10, "at_limit was never seen"
    dut._log.info("lowering the limit below freq clamps it on a held word")
    bench.cfg.update(cdr_freq_limit=20000)
    got = await bench.idle(3)
    assert got[-1]["freq"] == -20000
    dut._log.info("integrator limit matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_forms(dut):
    """Acquisition form, its transition minimum and gains, and the tracking form"""
    bench = Bench(dut, 112)
    await bench.start()
    rng = bench.rng
    for tr_min in (0, 15, 40, 100):
        for _ in range(2):
            settings = dict(cdr_acq_enable=1, cdr_kp_shift=rng.randrange(0, 8), cdr_kp_gain=rng.randrange(0, 8),
                            cdr_ki_shift=rng.randrange(0, 12), cdr_acq_ki_shift=rng.randrange(0, 12),
                            cdr_acq_kp_gain=rng.randrange(0, 8), cdr_acq_kp_shift=rng.randrange(0, 8),
                            cdr_tr_min=tr_min,
                            cdr_freq_limit=rng.randrange(50000, 400000), fd_m_shift=rng.randrange(4),
                            fd_window=rng.randrange(4), fd_gain=rng.randrange(8, 16), fd_shift=rng.randrange(5),
                            fd_hyst=rng.randrange(512), lock_window=3, lock_min_words=65535)
            dut._log.info("acquisition form, tr_min %d, %s", tr_min, settings)
            bench.cfg.update(settings, cdr_enable=0)
            await bench.idle(2)
            bench.cfg["cdr_enable"] = 1
            informative = 0
            short = 0
            for _ in range(150):
                span = rng.choice((8, 40, 64))
                d = [rng.choice((0, 3, 0, 3, 1, 2)) for _ in range(bench.n)]
                x = [rng.randrange(-span, span) for _ in range(bench.n)]
                e = [rng.randrange(-128, 128) for _ in range(bench.n)]
                await bench.step(bench.word(d, e, x))
                filtered = bench.model.filtered
                assert not filtered["tracking"] or not filtered["valid"], "word in the tracking form"
                enough = filtered["ntr"] >= max(1, tr_min >> 4)
                informative += int(filtered["valid"] and enough)
                short += int(filtered["valid"] and not enough and filtered["ntr"] > 0)
            dut._log.info("%d informative words, %d below the minimum", informative, short)
            assert informative > 10, f"only {informative} informative words"
            assert tr_min < 32 or short > 10 or bench.n > 16, f"only {short} words below the minimum"
    dut._log.info("tracking form with cdr_acq_enable clear")
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=0, cdr_tr_min=9)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    for _ in range(200):
        await bench.step(bench.random_word(e_span=40))
    assert bench.model.filtered["tracking"], "tracking form not used"
    dut._log.info("detector forms match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def tau_in_tracking_form_only(dut):
    """A nonzero tau moves P in the tracking form and leaves the acquisition form unchanged"""
    bench = Bench(dut, 121)
    await bench.start()
    rng = bench.rng
    bench.cfg.update(cdr_enable=1, cdr_acq_enable=0, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1, lock_min_words=65535)
    levels = (-56, -20, 18, 60)
    plain = Tables.from_bank(rng, levels, 0)
    shifted = Tables.from_bank(rng, levels, 24)
    assert plain.tau_level != shifted.tau_level
    for form, acq in (("tracking", 0), ("acquisition", 1)):
        bench.cfg.update(cdr_enable=0, cdr_acq_enable=acq)
        await bench.idle(2)
        bench.cfg["cdr_enable"] = 1
        differ = 0
        checks = []
        for tables in (shifted, plain, shifted):
            await bench.step(bench.random_word(tables=tables, thr_mark=True))
            for _ in range(40):
                x_before = bench.pending[-1].x[-1]
                word = bench.word([rng.choice((0, 3, 3, 0, 1, 2)) for _ in range(bench.n)], [0] * bench.n,
                                  [rng.randrange(-64, 64) for _ in range(bench.n)], tables=tables)
                checks.append((bench.cycle + X_DELAY, word, x_before, plain if tables is shifted else shifted))
                await bench.step(word)
        await bench.flush()
        for s10, word, x_before, other in checks:
            entry = bench.s10[s10]
            alternative = phase_detector(word.d, word.e, word.x, word.d_prev, x_before, other, 24,
                                         tracking=entry["tracking"])[0]
            assert entry["tracking"] == (not acq)
            differ += int(alternative != entry["p"])
        dut._log.info("%s form: %d words whose P depends on tau", form, differ)
        if acq:
            assert differ == 0, "tau reached the acquisition form"
        else:
            assert differ > 60, f"tau changed P on only {differ} tracking-form words"
    dut._log.info("tau acts in the tracking form only")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def loop_gains_rounded(dut):
    """Each form's proportional term takes its own left and right shifts, and every shift rounds half up"""
    bench = Bench(dut, 122)
    await bench.start()
    rng = bench.rng
    rounded = 0
    for trial in range(32):
        acq = trial % 2
        gain, shift, ki_shift = rng.randrange(8), rng.randrange(8), rng.randrange(1, 12)
        bench.cfg.update(cdr_enable=0, cdr_acq_enable=acq, cdr_tr_min=0, cdr_freq_limit=(1 << 23) - 1,
                         lock_min_words=65535, form_count=255, capture_timeout=0, **FAST_CAPTURE)
        if acq:
            bench.cfg.update(cdr_acq_kp_gain=gain, cdr_acq_kp_shift=shift, cdr_acq_ki_shift=ki_shift,
                             cdr_kp_gain=7 - gain, cdr_kp_shift=31, cdr_ki_shift=0)
        else:
            bench.cfg.update(cdr_kp_gain=gain, cdr_kp_shift=shift, cdr_ki_shift=ki_shift,
                             cdr_acq_kp_gain=7 - gain, cdr_acq_kp_shift=0, cdr_acq_ki_shift=0)
        await bench.idle(2)
        bench.cfg["cdr_enable"] = 1
        if acq:
            # capture first, because the integral term of P is off in frequency acquisition
            assert await wait_for(bench, "captured", lambda: quiet_words(bench, 1)[0], 100), "no capture"
        first = bench.cycle + X_DELAY
        await bench.run([bench.random_word(x_span=rng.choice((4, 16, 64))) for _ in range(20)])
        await bench.flush()

        # increments and freq steps from the model's P by the rounding rule
        for s10 in range(first + 1, first + 20):
            entry = bench.s10[s10]
            assert entry["tracking"] == (not acq)
            p = entry["p"]
            freq = bench.history[s10 + FILTER_DELAY]["freq"]
            iterm = rounded_shift(p, ki_shift)
            prop = rounded_shift(p * 2 ** gain, shift)
            if abs(freq + iterm) < bench.cfg["cdr_freq_limit"] - 1:
                assert bench.freq_step(s10) == iterm, f"S10 cycle {s10}: freq step, integral term {iterm}"
            step = (bench.history[s10 + PI_LATENCY]["phase"] - bench.history[s10 + PI_LATENCY - 1]["phase"]) % (1 << PH_W)
            inc = max(-INC_MAX, min(INC_MAX, prop + freq))
            assert step == inc % (1 << PH_W), f"S10 cycle {s10}: phase step {step}, expected {inc}"
            rounded += int(iterm != p >> ki_shift)
    dut._log.info("%d integral terms differ from a floor shift", rounded)
    assert rounded > 100


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_latency(dut):
    """One informative word moves freq 5 cycles and pi_code 6 cycles after its decisions enter"""
    bench = Bench(dut, 123)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_acq_enable=0, cdr_kp_gain=7, cdr_kp_shift=0, cdr_ki_shift=4,
                     cdr_tr_min=1, cdr_freq_limit=(1 << 23) - 1)
    for post in (8, -8, 4):
        bench.cfg["cdr_enable"] = 0
        await bench.idle(2)
        bench.cfg["cdr_enable"] = 1
        await bench.flush()
        word = drive_words(bench, 1, post=post)[0]
        x_cycle = bench.cycle
        s10 = x_cycle + X_DELAY
        await bench.step(word)
        results = await bench.idle(X_DELAY + PI_LATENCY + 4)
        history = bench.history
        freq_moves = [c for c in range(x_cycle, bench.cycle) if history[c]["freq"] != history[c - 1]["freq"]]
        code_moves = [c for c in range(x_cycle, bench.cycle) if history[c]["pi_code"] != history[c - 1]["pi_code"]]
        dut._log.info("post %d: x in cycle %d, decisions in %d, freq moves in %s, pi_code moves in %s", post,
                      x_cycle, s10, freq_moves, code_moves)
        assert freq_moves == [s10 + FILTER_DELAY + 1], "freq latency"
        assert code_moves and code_moves[0] == s10 + PI_LATENCY, "pi_code latency from the detector input"
        assert results
    dut._log.info("detector input to pi_code: %d cycles", PI_LATENCY)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_count(dut):
    """NE of each word decides a one-cycle lock window, at and around lock_e_max and lock_e_thr"""
    bench = Bench(dut, 124)
    await bench.start()
    rng = bench.rng
    threshold, limit = 20, bench.n // 4
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=0, cdr_kp_shift=31, cdr_ki_shift=31, cdr_tr_min=0,
                     lock_window=0, lock_count=1, loss_count=1, lock_min_words=1, lock_freq_thr=(1 << 24) - 1,
                     lock_e_thr=threshold, lock_e_max=limit)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    counts = []
    for _ in range(200):
        count = limit + rng.choice((-1, 0, 1, 1, 2))
        lanes = rng.sample(range(bench.n), count)
        e = [rng.randrange(-threshold, threshold + 1) for _ in range(bench.n)]
        for lane in lanes:
            e[lane] = rng.choice((-1, 1)) * rng.randrange(threshold + 1, 128)
        marks = [0] * bench.n
        if rng.random() < 0.3:
            marks[rng.choice(lanes)] = 1
            count -= 1
        counts.append((bench.cycle + X_DELAY, count))
        await bench.step(bench.word([rng.randrange(4) for _ in range(bench.n)], e, sat_lane=marks))
    await bench.flush()
    for s10, count in counts:
        assert bench.s10[s10]["ne"] == count, f"S10 cycle {s10}: NE {bench.s10[s10]['ne']}, expected {count}"
    changes = sum(1 for a, b in zip(bench.history, bench.history[1:]) if a["lock"] != b["lock"])
    dut._log.info("lock changed %d times over %d words with NE around %d", changes, len(counts), limit)
    assert changes > 40


# --- frequency detector


# Acquisition with a weak proportional term, an open integrator limit and no lock windows, so that
# freq moves by the drive of the frequency detector alone. A capture or a side slew needs 15 still
# windows in a row, longer than the runs of the cases that count on neither.
FD_OPEN = dict(cdr_acq_enable=1, cdr_kp_shift=31, cdr_acq_kp_gain=0, cdr_acq_kp_shift=7, cdr_tr_min=16,
               cdr_freq_limit=(1 << 23) - 1, lock_min_words=65535, capture_timeout=0, relock_timeout=0,
               fd_mean_shift=3, fd_shift=3, fd_gain=12, fd_hyst=64, fd_capture_count=15, fd_q_floor=0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_drive_sign_and_size(dut):
    """A phase turning at a set rate moves freq against the turn by the floating-point drive"""
    bench = Bench(dut, 130)
    await bench.start()
    fields = dict(FD_OPEN, fd_m_shift=1, fd_last_gear=0, fd_window=5, fd_q_frac=1)
    span = 512
    sizes = {}
    for turns in (200, 100, 50, 25):
        for direction in (1, -1):
            # a negative cursor mean fails the Q fraction test, so the detector never captures, and
            # the side run needs longer than the run
            await restart(bench, **fields)
            enabled = bench.cycle
            rotation = Rotation(bench, q_mean=-20)
            await bench.run(rotation.words(span + 24, direction / turns))
            assert not any(r["captured"] or r["slewing"] for r in bench.history[enabled:])
            assert all(r["fd_gear"] == 0 for r in bench.history[enabled:])

            # the drive of the sub-window that ends with the word at S10 in cycle c is in freq from c + 11
            first = enabled - FILTER_DELAY
            last = first + span - 1
            expected = reference_drives(bench.s10[first:last + 1], bench.cfg)
            moved = bench.history[last + FILTER_DELAY + 7]["freq"] - bench.history[enabled]["freq"]
            total = sum(expected)
            tolerance = 0.5 * len(expected) + 0.01 * abs(total)
            dut._log.info("%+d turn in %d cycles: freq moved %d over %d vectors, floating point %.0f",
                          direction, turns, moved, len(expected), total)
            assert abs(moved - total) <= tolerance, f"drive {moved}, floating point {total:.0f}"
            assert moved * direction < 0, "the drive does not oppose the turn"
            sizes[(turns, direction)] = abs(moved)

    # P and Q of every rotation word against their construction
    groups, pairs = bench.n // 4, bench.n // 2
    checked = 0
    for entry, word in zip(bench.s10, bench.s10_words):
        if entry is not None and hasattr(word, "fd_pq"):
            p, q = word.fd_pq
            assert (entry["p"], entry["q"]) == (normalized(48 * groups * p, pairs), normalized(48 * groups * q, pairs))
            checked += 1
    assert checked > 3000, f"only {checked} words checked"

    # the drive grows with the rate and is the same in both directions
    for direction in (1, -1):
        row = [sizes[(turns, direction)] for turns in (200, 100, 50, 25)]
        assert row == sorted(row) and row[0] > 0, f"drive against rate {row}"
    for turns in (200, 100, 50, 25):
        assert abs(sizes[(turns, 1)] - sizes[(turns, -1)]) <= 0.1 * sizes[(turns, 1)]
    dut._log.info("frequency detector drive matches the floating-point detector")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_gear_changes(dut):
    """Slow turns step the gear up one at a time to fd_last_gear, and a double step steps it down"""
    bench = Bench(dut, 131)
    await bench.start()
    fields = dict(FD_OPEN, fd_m_shift=1, fd_last_gear=3, fd_window=2, fd_gear_turns=2, fd_q_frac=1)
    for direction in (1, -1):
        await restart(bench, **fields)
        rotation = Rotation(bench, q_mean=-20)
        dut._log.info("direction %+d: a turn in 400 cycles", direction)
        gears = [r["fd_gear"] for r in await bench.run(rotation.words(400, direction / 400))]
        dut._log.info("gears %s", run_lengths(gears))
        assert gears[-1] == 3, "the gear did not reach fd_last_gear"
        assert all(b - a in (0, 1) for a, b in zip(gears, gears[1:])), "the gear fell on slow turns"

        # nearly half a turn per sub-window of the last gear flips both signs on most vectors
        dut._log.info("direction %+d: a turn in 36 cycles", direction)
        gears = [r["fd_gear"] for r in await bench.run(rotation.words(300, direction / 36))]
        dut._log.info("gears %s", run_lengths(gears))
        assert min(gears) < 3, "the gear did not step down"
        assert all(abs(b - a) <= 1 for a, b in zip(gears, gears[1:])), "the gear moved by more than one"

        # fd_last_gear of 1 stops the climb there
        bench.cfg["fd_last_gear"] = 1
        await restart(bench)
        gears = [r["fd_gear"] for r in await bench.run(rotation.words(200, direction / 400))]
        assert max(gears) == 1 and gears[-1] == 1, f"gears {run_lengths(gears)} with fd_last_gear 1"
        bench.cfg["fd_last_gear"] = 3
    dut._log.info("gear changes match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_turns_with_noise(dut):
    """Noise within the hysteresis counts no turn: a still pair captures, 1.25 turns a window never do"""
    bench = Bench(dut, 132)
    await bench.start()
    fields = dict(FD_OPEN, fd_m_shift=1, fd_last_gear=0, fd_window=3, fd_gear_turns=3, fd_capture_count=4,
                  fd_q_frac=0)
    window = 8 * 2
    fd = bench.model.loop.fd

    # a pair that changes quadrant at random has no net turn, so the rule may capture it
    dut._log.info("noise alone without hysteresis")
    await restart(bench, **dict(fields, fd_hyst=0))
    rotation = Rotation(bench, amplitude=0, q_mean=20, noise=4)
    fd.trace = []
    await bench.run(rotation.words(20 * window, 0))
    changes = sum(abs(entry["net"]) + entry["doubles"] for entry in fd.trace)
    dut._log.info("%d quarter turns and double steps in %d windows", changes, len(fd.trace))
    assert changes > len(fd.trace), "noise without hysteresis changed no quadrant"
    fd.trace = None

    dut._log.info("the same noise within the hysteresis")
    await restart(bench, **dict(fields, fd_hyst=2048))
    cycles = await wait_for(bench, "captured", lambda: rotation.word(0), 20 * window)
    assert cycles is not None, "no capture on a still pair"
    dut._log.info("captured after %d cycles", cycles)

    for direction in (1, -1):
        dut._log.info("direction %+d: 1.25 turns a window with noise inside the hysteresis", direction)
        rotation = Rotation(bench, amplitude=20, q_mean=20, noise=2)
        await restart(bench, **dict(fields, fd_hyst=1024))
        fd.trace = []
        results = await bench.run(rotation.words(60 * window, direction * 1.25 / window))
        # the first windows hold the settling of the running means
        nets = [entry["net"] for entry in fd.trace]
        dut._log.info("net turns of the windows: %s", run_lengths(nets))
        assert not any(r["captured"] for r in results), "captured while the pair turns"
        assert len(nets) > 50 and all(direction * net >= 4 for net in nets[2:]), f"net turns {nets}"

        dut._log.info("direction %+d: half a turn a window", direction)
        await restart(bench)
        cycles = await wait_for(bench, "captured", lambda: rotation.word(direction * 0.5 / window), 30 * window)
        assert cycles is not None, "no capture at half a turn a window"
        dut._log.info("captured after %d cycles", cycles)
        fd.trace = None
    dut._log.info("turn counts match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_double_steps(dut):
    """At the last gear a swinging pair with a few double steps in a window captures, double steps on more than
    FD_DOUBLE_FRAC sixteenths of the vectors step the gear down, a window with a turn takes one off the capture
    run, and a low window clears it"""
    bench = Bench(dut, 134)
    await bench.start()
    fields = dict(FD_OPEN, fd_m_shift=1, fd_last_gear=1, fd_window=4, fd_gear_turns=4, fd_capture_count=4,
                  fd_q_frac=0, fd_hyst=16)
    allowed = (FD_DOUBLE_FRAC << fields["fd_window"]) >> 4
    window = 16 * 4
    fd = bench.model.loop.fd
    rotation = Rotation(bench, amplitude=20, q_mean=0, noise=1)

    # swing the phase back and forth by 0.3 turns every 23 cycles, as sinusoidal jitter does
    dut._log.info("a swinging pair")
    await restart(bench, **fields)
    fd.trace = []
    cycle = 0

    def swing():
        nonlocal cycle
        rotation.angle = 2 * math.pi * 0.3 * math.sin(2 * math.pi * cycle / 23)
        cycle += 1
        return rotation.word(0)

    cycles = await wait_for(bench, "captured", swing, 60 * window)
    last = [entry for entry in fd.trace if entry["gear"] == 1]
    dut._log.info("windows at the last gear (net, double steps, run): %s",
                  [(entry["net"], entry["doubles"], entry["crun"]) for entry in last])
    assert cycles is not None, "no capture on a swinging pair"
    assert any(0 < entry["doubles"] <= allowed and entry["pass"] for entry in last),         "no passing window with double steps"

    # climb to the last gear on a still pair, then nearly half a turn per sub-window
    dut._log.info("a still pair to the last gear, then a turn in 9 cycles")
    await restart(bench)
    rotation.angle = 0.0
    climbed = await wait_for(bench, "fd_gear", lambda: rotation.word(0), 20 * window)
    assert climbed is not None, "the gear did not reach fd_last_gear"
    fd.trace = []
    results = await bench.run(rotation.words(20 * window, 1 / 9))
    gears = [r["fd_gear"] for r in results]
    dut._log.info("gears %s", run_lengths(gears))
    assert not any(r["captured"] for r in results), "captured at nearly half a turn per sub-window"
    assert any(entry["gear"] == 1 and entry["doubles"] > allowed for entry in fd.trace), "no window over the share"
    assert 0 in gears, "the last gear did not step down"

    # one window of fast turns after two passing windows at the last gear
    dut._log.info("a still pair, one window of fast turns, then still again")
    await restart(bench, **dict(fields, fd_last_gear=0))
    fd.trace = []
    for _ in range(20 * 32):
        if any(entry["crun"] == 2 for entry in fd.trace):
            break
        await bench.step(rotation.word(0))
    await bench.run(rotation.words(24, 1 / 8))
    cycles = await wait_for(bench, "captured", lambda: rotation.word(0), 10 * 32)
    runs = [(entry["crun"], entry["pass"]) for entry in fd.trace]
    dut._log.info("capture runs and passes of the windows: %s", runs)
    assert ((2, True), (1, False)) in list(zip(runs, runs[1:])), "the failed window did not take one off the run"
    assert cycles is not None, "no capture after the failed window"

    # a low window after two passing windows clears the run
    dut._log.info("a still pair, a low cursor sum for a window, then high again")
    await restart(bench, **dict(fields, fd_last_gear=0, fd_q_frac=12, fd_q_floor=20))
    still = Rotation(bench, amplitude=0, q_mean=20, noise=1)
    fd.trace = []
    for _ in range(20 * 32):
        if any(entry["crun"] == 2 for entry in fd.trace):
            break
        await bench.step(still.word(0))
    still.q_mean = 2
    await bench.run(still.words(40, 0))
    still.q_mean = 20
    cycles = await wait_for(bench, "captured", lambda: still.word(0), 10 * 32)
    runs = [(entry["crun"], entry["pass"], entry["side"]) for entry in fd.trace]
    dut._log.info("capture runs, passes and low windows: %s", runs)
    assert ((2, True, False), (0, False, True)) in list(zip(runs, runs[1:])), "the low window did not clear the run"
    assert cycles is not None, "no capture after the low window"
    fd.trace = None
    dut._log.info("double steps and the capture run match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_q_fraction(dut):
    """Capture needs the mean cursor sum at fd_q_frac/16 of the largest sub-window mean from gear 1 on, or of
    the floor; a still pair below it is a side run, which slews without a restore"""
    bench = Bench(dut, 133)
    await bench.start()
    fields = dict(FD_OPEN, fd_m_shift=1, fd_last_gear=1, fd_window=3, fd_gear_turns=4, fd_capture_count=2,
                  fd_q_frac=12, fd_hyst=256, fd_q_floor=0)
    await restart(bench, **fields)
    window = 8 * 4

    # a high cursor sum at gear 0 must not count toward the peak
    dut._log.info("Q of 55 at gear 0, then 30 +- 10 turning 1.25 times a window of gear 1")
    results = await bench.run([fd_word(bench, 0, 55) for _ in range(16)])
    rotation = Rotation(bench, amplitude=10, q_mean=30)
    results += await bench.run(rotation.words(20 * window, 1.25 / window))
    assert results[-1]["fd_gear"] == 1, "the detector did not reach gear 1"
    assert not any(r["captured"] or r["slewing"] for r in results), "captured or slewed while the pair turns"

    # Q at 0.6 of the peak: the side run slews, and the restarted detector has seen only that Q
    dut._log.info("a still pair at Q of 24, 0.6 of the peak")
    start = bench.cycle
    results = await bench.run([fd_word(bench, 0, 24) for _ in range(20 * window)])
    slews = [c for c in range(start, bench.cycle) if bench.history[c]["slewing"]]
    captures = [c for c in range(start, bench.cycle) if bench.history[c]["captured"]]
    dut._log.info("slewing from cycle %s, captured from cycle %s", slews[:1], captures[:1])
    assert slews and (not captures or captures[0] > slews[0]), "no side slew before a capture below the Q fraction"
    assert not any(r["restore"] for r in results), "the side run requested a restore"
    assert captures, "no capture after the side slew"

    dut._log.info("Q of 34, 0.86 of the peak")
    await restart(bench, **fields)
    await bench.run([fd_word(bench, 0, 55) for _ in range(16)])
    await bench.run(rotation.words(20 * window, 1.25 / window))
    start = bench.cycle
    cycles = await wait_for(bench, "captured", lambda: fd_word(bench, 0, 34), 10 * window)
    assert cycles is not None, "no capture above the Q fraction"
    slews = [c for c in range(start, bench.cycle) if bench.history[c]["slewing"]]
    dut._log.info("captured after %d cycles, %d cycles slewing while the means settled", cycles, len(slews))

    # the floor: 40 * 1024 fails a still pair at Q of 24 (36,864 at 16 lanes) with fd_q_frac 15, 30 * 1024 passes it
    for floor, captures in ((40, False), (30, True)):
        dut._log.info("fd_q_floor %d with fd_q_frac 15 at Q of 24", floor)
        await restart(bench, **dict(fields, fd_q_frac=15, fd_q_floor=floor))
        start = bench.cycle
        await bench.run([fd_word(bench, 0, 24) for _ in range(8 * window)])
        history = bench.history[start:]
        first = next((k for k, r in enumerate(history) if r["captured"] or r["slewing"]), None)
        assert first is not None, f"floor {floor}: neither a capture nor a slew"
        assert bool(history[first]["captured"]) == captures, f"floor {floor}: {history[first]}"
    dut._log.info("Q fraction test and side run match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_restarts(dut):
    """A swap mark on the word in the loop and a write of any frequency detector field restart the
    detector at gear 0, and invalid words break the chain of vectors"""
    bench = Bench(dut, 136)
    await bench.start()
    fields = dict(FD_OPEN, fd_m_shift=1, fd_last_gear=3, fd_window=2, fd_gear_turns=2, fd_q_frac=1)
    await restart(bench, **fields)
    rotation = Rotation(bench, q_mean=-20)

    async def climb():
        gears = [r["fd_gear"] for r in await bench.run(rotation.words(300, 1 / 400))]
        assert gears[-1] == 3, f"gears {run_lengths(gears)}"

    def stopped(first):
        return [c for c in range(first, bench.cycle) if not bench.history[c]["fd_running"]]

    for mark in ("tap_mark", "thr_mark"):
        await climb()
        dut._log.info("a word with %s", mark)
        start = bench.cycle
        await bench.step(rotation.word(1 / 400, **{mark: True}))
        await bench.run(rotation.words(20, 1 / 400))
        first = start + X_DELAY + FILTER_DELAY
        assert stopped(start) == [first + 1], f"detector stopped in {stopped(start)}, mark in the loop in {first}"
        assert bench.history[first + 1]["fd_gear"] == 0, "the mark did not restart at gear 0"

    for name, value in (("fd_hyst", 65), ("fd_q_frac", 2), ("fd_gain", 13), ("fd_m_shift", 1)):
        await climb()
        dut._log.info("a write of %s from %d to %d", name, bench.cfg[name], value)
        start = bench.cycle
        changed = value != bench.cfg[name]
        bench.cfg[name] = value
        await bench.run(rotation.words(20, 1 / 400))
        assert stopped(start) == ([start + 1] if changed else []), f"{name}: detector stopped in {stopped(start)}"

    dut._log.info("runs of invalid words inside the sub-windows of gear 0")
    await restart(bench, fd_last_gear=0)
    dropped = bench.model.loop.fd.dropped
    words = rotation.words(600, 1 / 200)
    for index in range(0, len(words), 37):
        for word in words[index:index + 3]:
            word.valid = False
    await bench.run(words)
    dut._log.info("%d sub-windows dropped", bench.model.loop.fd.dropped - dropped)
    assert bench.model.loop.fd.dropped - dropped >= 5, "too few unusable sub-windows"
    dut._log.info("restarts match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def capture_timeout_slew(dut):
    """A capture without lock for capture_timeout windows restores the banks, slews fd_slew_cycles steps
    against freq, and the frequency detector restarts at gear 0 when the slew ends"""
    bench = Bench(dut, 115)
    await bench.start()
    slews = set()
    signs = set()
    for post, ki_shift, steps_set in ((4, 4, 11), (-4, 4, 15), (0, 31, 0)):
        bench.cfg["fd_slew_cycles"] = steps_set
        stepping = max(steps_set, 1)
        await capture_acq(bench, capture_timeout=6, form_count=255, cdr_acq_ki_shift=ki_shift)
        start = bench.cycle
        captured = await wait_for(bench, "restore", lambda: outer_words(bench, 1, post, error=30)[0], 200)
        assert captured is not None, "no restore"
        restore = bench.cycle - 1
        await bench.run(outer_words(bench, 60, 0))
        history = bench.history
        assert not history[restore]["captured"] and all(h["captured"] for h in history[start:restore - 1])

        # the slew request, the steps and the wait, with freq still from the cycle after the request
        slewing = [c for c in range(start, bench.cycle) if history[c]["slewing"]]
        last = restore + stepping + CDR_SLEW_WAIT
        assert slewing == list(range(restore, last + 1)), f"slewing in {slewing}"
        freq = history[restore + 1]["freq"]
        assert all(history[c]["freq"] == freq for c in range(restore + 1, last + 2)), "freq moved in the slew"

        # the phase moves against freq on top of freq, then at freq through the wait
        slew = (-CDR_SLEW_STEP if freq >= 0 else CDR_SLEW_STEP) << PH_FRAC
        steps = [(history[c]["phase"] - history[c - 1]["phase"]) % (1 << PH_W) for c in range(restore + 3, last + 3)]
        expected = [(freq + slew) % (1 << PH_W)] * stepping + [freq % (1 << PH_W)] * CDR_SLEW_WAIT
        assert steps == expected, f"phase steps {steps}, freq {freq}"
        slews.add(slew)
        signs.add((freq > 0) - (freq < 0))

        # the detector stays stopped through the slew and restarts at gear 0
        ran = [history[c]["fd_running"] for c in range(restore + 1, last + 2)]
        assert not any(ran) and history[last + 2]["fd_running"], "detector during the slew"
        assert history[last + 2]["fd_gear"] == 0
        dut._log.info("freq %d: %d steps of %d, slewing for %d cycles", freq, stepping, slew >> PH_FRAC, len(slewing))

    assert len(slews) == 2 and signs == {-1, 0, 1}, "the slew did not meet freq of both signs and 0"
    dut._log.info("a timeout of 0 never expires")
    await capture_acq(bench, capture_timeout=0)
    results = await bench.run(outer_words(bench, 300, 0, error=30))
    assert all(r["captured"] for r in results) and not any(r["restore"] or r["slewing"] for r in results)
    dut._log.info("capture timeout and slew match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def freq_limit_write_in_slew(dut):
    """A freq_limit written below freq during a slew clamps freq at the next update, and no checker fires"""
    bench = Bench(dut, 137)
    await bench.start()
    for post in (4, -4):
        # capture with LOCK_E_MAX 0, CDR_ACQ 0x00030102 and LOCK_CTRL 0x0C040305
        await capture_acq(bench, lock_e_max=0, form_count=2, capture_timeout=1, relock_timeout=3, lock_window=5,
                          lock_count=3, loss_count=4, lock_clip_shift=12, cdr_acq_ki_shift=4)
        found = await wait_for(bench, "restore", lambda: outer_words(bench, 1, post, error=30)[0], 400)
        assert found is not None, "no dropped capture"
        restore = bench.cycle - 1
        await bench.run(outer_words(bench, 2, 0))
        freq = bench.last["freq"]
        assert bench.last["slewing"] and abs(freq) > 1, f"freq {freq} in the slew, too small to clamp"

        # write the limit in a stepping cycle, then let the slew end
        bench.cfg["cdr_freq_limit"] = 1
        written = bench.cycle
        await bench.run(outer_words(bench, 40, 0))
        history = bench.history
        slewing = [c for c in range(restore, bench.cycle) if history[c]["slewing"]]
        dut._log.info("freq %d at the write in cycle %d, slewing in cycles %d to %d, freq then %s", freq, written,
                      slewing[0], slewing[-1], sorted({history[c]["freq"] for c in range(written + 1, bench.cycle)}))
        assert written in slewing and slewing[-1] > written + 1, "the write did not fall in the slew"
        assert all(abs(history[c]["freq"]) <= 1 for c in range(written + 2, bench.cycle)), "freq not clamped to 1"
        bench.cfg["cdr_freq_limit"] = 400000
    dut._log.info("the clamp to a limit written in a slew matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def first_capture_fresh(dut):
    """first_capture marks the first capture after the enable and after a restore, never a recapture"""
    bench = Bench(dut, 134)
    await bench.start()
    loop = bench.model.loop

    def pulses(first):
        return [c for c in range(first, bench.cycle) if bench.history[c]["first_capture"]]

    def capture_cycles(first):
        return [c for c in range(first, bench.cycle)
                if bench.history[c]["captured"] and not bench.history[c - 1]["captured"]]

    dut._log.info("capture after the enable")
    start = bench.cycle
    await capture_acq(bench)
    await bench.idle(2)
    assert pulses(start) == capture_cycles(start) and len(pulses(start)) == 1, "first_capture after the enable"

    dut._log.info("lock, then a loss of lock and a recapture")
    start = bench.cycle
    assert await wait_for(bench, "lock", lambda: quiet_words(bench, 1)[0], 400), "no lock"
    bench.cfg["cdr_tr_min"] = 4
    assert await wait_for(bench, "lock_lost", lambda: bench.random_word(), 400), "no loss of lock"
    freq = bench.last["freq"]
    bench.cfg["cdr_tr_min"] = 15
    lost = bench.cycle - 1
    await bench.run(outer_words(bench, 100, -2))
    history = bench.history
    assert not history[lost + 1]["captured"] and history[lost + 2]["freq"] == freq, "freq moved at the loss"
    assert history[lost + 2]["fd_running"] and history[lost + 2]["fd_gear"] == 0, "no restart at gear 0"
    assert len(capture_cycles(lost)) == 1 and not pulses(start), \
        f"captures {capture_cycles(lost)}, first_capture {pulses(start)}, slewing {[c for c in range(lost, bench.cycle) if bench.history[c]['slewing']][:3]}"

    dut._log.info("lock again, a loss, then a relock timeout before the recapture")
    assert await wait_for(bench, "lock", lambda: quiet_words(bench, 1)[0], 400), "no lock"
    bench.cfg["cdr_tr_min"] = 4
    assert await wait_for(bench, "lock_lost", lambda: bench.random_word(), 400), "no loss of lock"
    bench.cfg.update(cdr_tr_min=15, fd_window=15, relock_timeout=2)
    start = bench.cycle
    assert await wait_for(bench, "restore", lambda: outer_words(bench, 1, -2)[0], 200), "no relock timeout"
    assert not loop.captured
    bench.cfg["fd_window"] = 0
    await bench.run(outer_words(bench, 100, -2))
    assert len(pulses(start)) == 1 and pulses(start) == capture_cycles(start), "no first_capture after the restore"

    dut._log.info("a new enable")
    start = bench.cycle
    await capture_acq(bench)
    await bench.idle(2)
    assert len(pulses(start)) == 1 and pulses(start) == capture_cycles(start), "no first_capture after the enable"

    dut._log.info("acquisition off: the capture run also raises first_capture")
    start = bench.cycle
    bench.cfg.update(cdr_acq_enable=0, lock_freq_thr=1 << 20)
    await restart(bench)
    await bench.run(quiet_words(bench, 60))
    assert len(pulses(start)) == 1 and pulses(start) == capture_cycles(start), "no first_capture of the capture run"
    dut._log.info("first_capture matches the model")


class LoopChannel:
    """Outer words from the phase error between the loop's phase accumulator and a channel whose phase
    advances by rate units a cycle. Decision errors rise away from the eye centre."""

    def __init__(self, bench, rate, amplitude=20, q_mean=25, noise=2):
        self.bench = bench
        self.rate = rate
        self.amplitude = amplitude
        self.q_mean = q_mean
        self.noise = noise
        self.phase = 0

    def word(self):
        bench = self.bench
        error = ((bench.model.loop.phase - self.phase + (1 << (PH_W - 1))) % (1 << PH_W)) - (1 << (PH_W - 1))
        angle = 2 * math.pi * error / (1 << PH_W)
        self.phase = (self.phase + self.rate) % (1 << PH_W)
        p = -self.amplitude * math.sin(angle) + bench.rng.uniform(-self.noise, self.noise)
        q = self.q_mean + self.amplitude * math.cos(angle) + bench.rng.uniform(-self.noise, self.noise)
        return fd_word(bench, p, q, error=40 if abs(angle) > 0.6 else 0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fd_closed_loop(dut):
    """A loop that follows a channel of set frequency: frequency acquisition, capture near the channel,
    lock, a dropped capture with its slew, and the losses of lock at a burst and at a frequency step"""
    bench = Bench(dut, 135)
    await bench.start()
    bench.cfg.update(cdr_acq_enable=1, cdr_kp_shift=0, cdr_ki_shift=8, cdr_acq_kp_gain=0, cdr_acq_kp_shift=0,
                     cdr_acq_ki_shift=7, cdr_tr_min=8, cdr_freq_limit=270336, lock_window=6, lock_count=3,
                     loss_count=2, form_count=2, lock_min_words=32, lock_freq_thr=8192, lock_e_thr=24,
                     lock_e_max=0, capture_timeout=6, relock_timeout=8,
                     fd_m_shift=1, fd_last_gear=3, fd_window=3, fd_mean_shift=3, fd_shift=3, fd_gain=11,
                     fd_hyst=256, fd_gear_turns=2, fd_capture_count=2, fd_q_frac=10, fd_q_floor=0)
    limit = 12000

    async def follow(channel, flag, what):
        cycles = await wait_for(bench, flag, channel.word, limit)
        assert cycles is not None, f"no {what} within {limit} cycles"
        dut._log.info("%s after %d cycles, freq %d against the channel %d", what, cycles, bench.last["freq"],
                      channel.rate)
        return cycles

    for rate in (150000, -120000):
        dut._log.info("channel at %d units a cycle", rate)
        channel = LoopChannel(bench, rate)
        await restart(bench)
        await follow(channel, "captured", "capture")
        assert abs(bench.last["freq"] - rate) < 36000, "captured beyond the lock-in range"
        await follow(channel, "lock", "lock")

        # the channel runs on through the burst
        dut._log.info("an error burst drops lock, the loop recaptures on its own frequency")

        def burst():
            channel.word()
            return bench.random_word()

        assert await wait_for(bench, "lock_lost", burst, 2000), "no loss at the burst"
        await follow(channel, "lock", "relock")

    dut._log.info("a frequency step of the channel")
    channel.rate = 150000
    assert await wait_for(bench, "lock_lost", channel.word, limit), "no loss at the step"
    await follow(channel, "lock", "relock after the step")

    dut._log.info("a capture that never locks is dropped and slewed")
    bench.cfg["form_count"] = 255
    await restart(bench)
    assert await wait_for(bench, "slewing", channel.word, limit), "no slew"
    bench.cfg["form_count"] = 2
    await follow(channel, "lock", "lock after the slew")
    dut._log.info("closed loop matches the model: %s", bench.seen)


# --- capture, form change and lock


async def capture_acq(bench, **settings):
    """Enable the loop with acquisition on and let the frequency detector capture on steady outer words"""
    bench.cfg.update(cdr_acq_enable=1, cdr_kp_shift=31, cdr_ki_shift=31, cdr_acq_kp_gain=0,
                     cdr_acq_ki_shift=9, cdr_tr_min=15, cdr_freq_limit=400000, lock_window=3, lock_count=2,
                     loss_count=2, form_count=2, lock_min_words=4, lock_freq_thr=1 << 20,
                     lock_e_thr=24, lock_e_max=0, capture_timeout=0, relock_timeout=0, **FAST_CAPTURE)
    bench.cfg.update(settings)
    await restart(bench)
    for _ in range(20):
        await bench.run(outer_words(bench, 8, -2, error=30))
        if bench.last["captured"]:
            return
    raise AssertionError("the loop did not capture")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def form_run_and_loss(dut):
    """Form run sets tracking, lock follows, loss clears captured and tracking and starts relock"""
    bench = Bench(dut, 114)
    await bench.start()
    await capture_acq(bench, relock_timeout=1)
    dut._log.info("error above lock_e_thr blocks the form run")
    results = await bench.run(outer_words(bench, 40, 0, error=30))
    assert not any(r["tracking"] for r in results), "tracking set with errors"
    dut._log.info("quiet tracking-form words: form run, then lock")
    results = await bench.run(quiet_words(bench, 80))
    tracking = [r["tracking"] for r in results]
    lock = [r["lock"] for r in results]
    assert 1 in tracking and 1 in lock and tracking.index(1) < lock.index(1), (
        f"form run or lock: tracking {tracking}, lock {lock}, captured {[r['captured'] for r in results]}")
    # a frequency detector window longer than the test keeps the loop from recapturing
    dut._log.info("noisy words: loss of lock")
    bench.cfg.update(cdr_tr_min=4, fd_window=15)
    results = await bench.run([bench.random_word() for _ in range(40)])
    assert sum(r["lock_lost"] for r in results) == 1, "lock_lost must pulse once"
    assert not results[-1]["captured"] and not results[-1]["tracking"], "loss kept capture"
    dut._log.info("relock timeout while the frequency detector runs")
    results += await bench.run(outer_words(bench, 60, 0))
    restores = sum(r["restore"] for r in results)
    assert restores == 1, f"the relock timeout restored {restores} times"
    dut._log.info("form run and loss match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def tracking_without_acquisition(dut):
    """tracking is written to 1 with acquisition off, also while the loop is disabled"""
    bench = Bench(dut, 116)
    await bench.start()
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=0)
    results = await bench.idle(3)
    assert results[0]["tracking"] == 0 and results[-1]["tracking"] == 1, "tracking after reset"
    bench.cfg.update(cdr_acq_enable=1)
    results = await bench.idle(3)
    assert results[-1]["tracking"] == 0, "tracking held with acquisition on and the loop off"
    bench.cfg.update(cdr_acq_enable=0)
    await bench.idle(2)
    await bench.reset(1)
    await bench.run(drive_words(bench, 20, post=-2))
    dut._log.info("tracking flag matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def capture_and_lock(dut):
    """Acquisition off: runs of capture and lock, uncounted windows, the error limit and loss"""
    bench = Bench(dut, 106)
    await bench.start()
    window = 8
    bench.cfg.update(cdr_acq_enable=0, cdr_kp_shift=31, cdr_ki_shift=31, cdr_tr_min=1,
                     lock_window=3, lock_count=2, loss_count=3, lock_min_words=4,
                     lock_freq_thr=0, lock_e_thr=24, lock_e_max=10)
    await bench.run(outer_words(bench, 4, 0))
    bench.cfg["cdr_enable"] = 1
    dut._log.info("quiet words from cycle %d", bench.cycle)
    results = await bench.run(outer_words(bench, 5 * window + X_DELAY, 0))
    assert results[-1]["captured"] and results[-1]["lock"], "no capture or lock"

    dut._log.info("invalid words make uncounted windows, nothing changes")
    results = await bench.idle(4 * window)
    assert all(r["lock"] and r["captured"] for r in results)

    dut._log.info("frequency movement loses lock after three windows, capture stays")
    bench.cfg.update(cdr_ki_shift=8)
    results = await bench.run([bench.random_word() for _ in range(5 * window + X_DELAY)])
    assert sum(r["lock_lost"] for r in results) == 1, "lock_lost must pulse once"
    assert not results[-1]["lock"] and results[-1]["captured"]

    dut._log.info("large errors keep lock away")
    bench.cfg.update(cdr_ki_shift=31)
    results = await bench.run(outer_words(bench, 8 * window, 0, error=100))
    assert not any(r["lock"] for r in results[X_DELAY + FILTER_DELAY + 2:])

    dut._log.info("counts of 0 act as 1")
    bench.cfg.update(lock_count=0, loss_count=0, lock_e_max=1 << 20)
    await bench.run(outer_words(bench, 4 * window, 0, error=100))
    assert bench.last["lock"]

    dut._log.info("errors exactly at lock_e_thr do not count, one-cycle windows")
    bench.cfg.update(lock_window=0, lock_min_words=1, lock_count=1, loss_count=1,
                     lock_freq_thr=8, lock_e_thr=24, lock_e_max=0)
    results = await bench.run(outer_words(bench, 12 + X_DELAY, 0, errors=(24, -24)))
    assert results[-1]["lock"], "errors at the threshold blocked lock"
    results = await bench.run(outer_words(bench, 6 + X_DELAY + PI_LATENCY, 0, errors=(-25,)))
    assert not results[-1]["lock"] and results[-1]["captured"]

    dut._log.info("clearing cdr_enable clears the lock machinery")
    bench.cfg["cdr_enable"] = 0
    results = await bench.run(outer_words(bench, 3, 0))
    assert not results[-1]["lock"] and not results[-1]["captured"]
    dut._log.info("capture and lock match the model")


# --- clamp residue at the integrator limit

LIMIT = 20000

# One period of a moving input, post of the drive words per word, with a net sum of +1 post per
# period, so the integrator presses into the limit once per period
MOVING_POSTS = (0, 1, 2, 3, 3, 3, 2, 1, 0, -1, -2, -3, -3, -3, -2, 0)


async def judged_windows(bench, words):
    """Run words and return every judged window of the model with its clamp residue, summed here
    from the integral term and the drive of each update and the freq that the update left"""
    loop = bench.model.loop
    last = loop.last_window
    clips = []
    windows = []
    for word in words:
        freq, captured, drive = loop.freq, loop.captured, loop.fd.drive if loop.fd.drive_valid else 0
        await bench.step(word)
        entry = bench.model.filtered
        cfg = bench.cfg
        tracking = entry["tracking"]
        minimum = cfg["cdr_tr_min"] if tracking else max(1, cfg["cdr_tr_min"] >> 4)
        ok = entry["valid"] and entry["ntr"] >= minimum
        shift = cfg["cdr_ki_shift"] if tracking else cfg["cdr_acq_ki_shift"]
        iterm = rounded_shift(entry["p"], shift) if ok and (captured or not cfg["cdr_acq_enable"]) else 0
        clips.append(freq + iterm + drive - loop.freq)
        if loop.last_window is not last:
            last = loop.last_window
            windows.append(dict(last, residue=sum(clips[:-1])))
            clips = clips[-1:]
    return windows


def check_residue(bench, windows):
    """The model's window residue follows the clips summed by the bench, and where a lock run ends,
    its residue is the sum over the run's windows, judged in units of P per informative word"""
    count = max(bench.cfg["lock_count"], 1)
    for index, window in enumerate(windows):
        assert window["fclip"] == window["residue"], f"fclip {window['fclip']}, clips sum to {window['residue']}"
        if window["run"] is None or index < count:
            continue
        run = windows[index - count + 1:index + 1]
        clip, words = sum(w["residue"] for w in run), sum(w["nw"] for w in run)
        assert window["run"] == (clip, words), f"run {window['run']}, windows sum to {(clip, words)}"
        passed = abs(clip) * 2 ** bench.cfg["cdr_ki_shift"] <= words * 2 ** bench.cfg["lock_clip_shift"]
        assert window["c_ok"] == passed


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def limit_held_by_proportional(dut):
    """A loop held beyond its limit captures with freq still but never locks, and a locked one keeps lock"""
    bench = Bench(dut, 125)
    await bench.start()

    # Acquisition off: push freq to the limit, then hold it there with a constant P, as the
    # proportional term does with a static phase error when the offset lies beyond the limit
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=0, cdr_kp_shift=31, cdr_ki_shift=8, cdr_tr_min=1,
                     cdr_freq_limit=LIMIT, lock_window=3, lock_count=2, loss_count=2, lock_min_words=4,
                     lock_freq_thr=400, lock_e_thr=24, lock_e_max=0, lock_clip_shift=12)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    await bench.run(drive_words(bench, 60, post=8))
    assert bench.last["freq"] == LIMIT, "freq did not reach the limit"
    dut._log.info("holding freq at the limit with a P of 20,480 a word, 5 times the residue threshold")
    windows = await judged_windows(bench, drive_words(bench, 30 * 8, post=1))
    results = bench.history[-30 * 8:]
    held = windows[2:]
    check_residue(bench, windows[1:])
    judged = [w for w in held if w["c_ok"] is not None]
    dut._log.info("lock runs judged %d times, residues %s, clamped freq %s", len(judged),
                  sorted({w["run"] for w in judged}), sorted({w["freq"] for w in held}))
    assert all(r["freq"] == LIMIT and r["freq_at_limit"] for r in results), "freq left the limit"
    assert all(w["f_ok"] for w in held) and len(judged) > 10 and not any(w["c_ok"] for w in judged)
    assert results[-1]["captured"], "the still freq did not capture with acquisition off"
    assert not any(r["lock"] for r in results), "locked beyond the limit"

    dut._log.info("an eighth of the static error at the limit passes the residue test and locks")
    words = [bench.pattern_word([0, 1, 3, 2], post=int(index % 8 == 0)) for index in range(12 * 8)]
    windows = await judged_windows(bench, words)
    check_residue(bench, windows[1:])
    assert all(w["fclip"] > 0 for w in windows[2:]) and any(w["c_ok"] for w in windows[2:])
    assert bench.last["freq"] == LIMIT and bench.last["lock"], "no lock with the smaller static error"

    dut._log.info("the full static error again: the locked loop keeps lock")
    windows = await judged_windows(bench, drive_words(bench, 20 * 8, post=1))
    results = bench.history[-20 * 8:]
    check_residue(bench, windows[1:])
    assert all(w["c_ok"] is None and w["fclip"] == 8 * 80 for w in windows[3:])
    assert all(r["lock"] for r in results) and not any(r["lock_lost"] for r in results), "the residue dropped lock"

    # Acquisition on: the frequency detector captures on steady words, the integral term of a P of
    # one sign takes freq to the bottom limit and changes form, and the capture timeout then drops every
    # capture without a lock
    dut._log.info("acquisition at the bottom limit with the capture timeout")
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=1, cdr_acq_ki_shift=4, cdr_acq_kp_gain=0, form_count=2,
                     lock_freq_thr=1000, capture_timeout=6, relock_timeout=0, **FAST_CAPTURE)
    await bench.flush()
    bench.cfg["cdr_enable"] = 1
    windows = await judged_windows(bench, outer_words(bench, 50 * 8, -2))
    results = bench.history[-50 * 8:]
    check_residue(bench, windows[1:])
    tracking = [w for w in windows if w["tracking"][0]]
    dut._log.info("%d windows, %d in the tracking form, residues judged there %s, %d restores", len(windows),
                  len(tracking), sorted({w["run"] for w in tracking if w["run"]}), sum(r["restore"] for r in results))
    assert sum(r["freq"] == -LIMIT for r in results) > len(results) // 2, "freq did not stay at the limit"
    assert tracking and all(w["f_ok"] and w["e_ok"] and w["c_ok"] is not True for w in tracking)
    assert any(w["c_ok"] is False for w in tracking)
    assert sum(r["restore"] for r in results) >= 3, "the capture timeout did not drop the captures"
    assert not any(r["lock"] for r in results), "locked beyond the limit"
    dut._log.info("a loop held beyond its limit never locks")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def limit_with_moving_input(dut):
    """A moving input that presses into the limit once a window locks and keeps lock"""
    bench = Bench(dut, 126)
    await bench.start()
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=0, cdr_kp_shift=31, cdr_ki_shift=8, cdr_tr_min=1,
                     cdr_freq_limit=LIMIT, lock_window=4, lock_count=2, loss_count=2, lock_min_words=4,
                     lock_freq_thr=400, lock_e_thr=24, lock_e_max=0, lock_clip_shift=12)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    await bench.run(drive_words(bench, 60, post=8))

    # the input swings freq by about 1,200 a period, three times the frequency threshold
    words = [bench.pattern_word([0, 1, 3, 2], post=MOVING_POSTS[index % len(MOVING_POSTS)])
             for index in range(30 * len(MOVING_POSTS))]
    windows = await judged_windows(bench, words)
    results = bench.history[-len(words):]
    settled = windows[4:]
    check_residue(bench, windows[1:])
    swing = max(r["freq"] for r in results[200:]) - min(r["freq"] for r in results[200:])
    dut._log.info("freq swings %d, clips %s, lock runs judged %s", swing, sorted({w["fclip"] for w in settled}),
                  [(w["run"], w["c_ok"]) for w in windows if w["c_ok"] is not None])
    assert swing > 2 * bench.cfg["lock_freq_thr"], "the input does not move freq"
    assert all(w["fclip"] > 0 and w["f_ok"] for w in settled)
    assert all(r["lock"] for r in results[200:]), "no lock held at the limit with a moving input"
    dut._log.info("a loop tracking at its limit locks")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def datapath_reset_holds_phase(dut):
    """rst_n alone holds pi_code through and after the reset, and both resets clear it"""
    bench = Bench(dut, 107)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=2, cdr_tr_min=1,
                     cdr_freq_limit=200000)
    await bench.run(drive_words(bench, 12 + X_DELAY, post=-4))
    dut._log.info("pulsing rst_n alone at phase %#x", bench.last["phase"])
    assert bench.model.loop.inc != 0, "phase is not moving before the reset"
    results = await bench.reset(4, filler=lambda: bench.random_word())
    results = results[X_DELAY:] + await bench.idle(6)
    phases = {r["phase"] for r in results[1:]}
    assert len(phases) == 1, f"phase moved through the reset: {phases}"
    dut._log.info("pulsing both resets")
    got = await bench.reset(2, phase=True)
    assert got[-1]["phase"] == 0 and got[-1]["pi_code"] == 0
    dut._log.info("acquisition from freq 0 and gear 0 after the reset")
    bench.cfg.update(cdr_acq_enable=1, cdr_acq_ki_shift=2)
    await bench.run(outer_words(bench, 20, 0))
    await bench.reset(1)
    got = await bench.run(outer_words(bench, 20, -4))
    assert got[0]["freq"] == 0 and got[0]["fd_gear"] == 0 and not got[0]["fd_running"], "state after the reset"
    assert got[2]["fd_running"], "the frequency detector did not start after the reset"
    dut._log.info("resets match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def table_swap_on_marked_word(dut):
    """The marked word is the first to use the staged tables, and later staged changes wait"""
    bench = Bench(dut, 108)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1)
    first = Tables.from_bank(bench.rng, (-60, -20, 25, 70), 20)
    second = Tables.from_bank(bench.rng, (-40, -12, 12, 40), -32)
    dut._log.info("staged tables change ahead of the threshold mark")
    words = [bench.random_word(tables=first) for _ in range(6)]
    marked = bench.random_word(tables=first, thr_mark=True)
    x_before = words[-1].x[-1]
    p_old = phase_detector(marked.d, marked.e, marked.x, marked.d_prev, x_before, DEFAULT_TABLES, 24)[0]
    p_new = phase_detector(marked.d, marked.e, marked.x, marked.d_prev, x_before, first, 24)[0]
    assert p_new != p_old, "the marked word does not tell the tables apart"
    s10 = bench.cycle + len(words) + X_DELAY
    await bench.run(words + [marked])
    dut._log.info("staged tables change again without a mark")
    await bench.run([bench.random_word(tables=second) for _ in range(10)])
    await bench.flush()
    assert bench.s10[s10]["p"] == p_new and bench.freq_step(s10) == p_new, "marked word without the new tables"
    assert bench.freq_step(s10 - 1) == bench.s10[s10 - 1]["p"]
    dut._log.info("level update mark in mid-stream")
    words = [bench.random_word(tables=second, upd_mark=(k == 3)) for k in range(8)]
    await bench.run(words + [bench.random_word(tables=first) for _ in range(10)])
    dut._log.info("table swap matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def at_limit_in_reset(dut):
    """No at_limit in a data-path reset cycle, also when freq presses on the limit before and after it"""
    bench = Bench(dut, 117)
    await bench.start()
    for acq in (0, 1):
        bench.cfg.update(cdr_enable=1, cdr_acq_enable=acq, cdr_kp_shift=31, cdr_ki_shift=2, cdr_acq_ki_shift=2,
                         cdr_tr_min=1, cdr_freq_limit=50000, fd_gain=0, fd_shift=0, **FAST_CAPTURE)
        results = await bench.run(drive_words(bench, 40, post=8) if not acq else outer_words(bench, 40, -8))
        assert any(r["freq_at_limit"] for r in results), "freq did not reach the limit"
        dut._log.info("data-path reset with freq at the limit, acquisition %d", acq)
        await bench.reset(3, filler=lambda: drive_words(bench, 1, post=8)[0])
        await bench.run(drive_words(bench, 10, post=8))
    dut._log.info("no at_limit in reset")

# Ranges of the configuration changes in the random run
RANDOM_CFG = {
    "cdr_acq_enable": (0, 1), "cdr_kp_shift": (0, 8), "cdr_kp_gain": (0, 7), "cdr_ki_shift": (0, 12),
    "cdr_acq_ki_shift": (0, 12), "cdr_acq_kp_gain": (0, 7), "cdr_acq_kp_shift": (0, 7), "cdr_tr_min": (0, 40),
    "cdr_freq_limit": (20000, 200000), "fd_m_shift": (0, 7), "fd_last_gear": (0, 7), "fd_window": (0, 5),
    "fd_mean_shift": (0, 7), "fd_gain": (0, 31), "fd_shift": (0, 15), "fd_hyst": (0, 4096),
    "fd_gear_turns": (0, 15), "fd_capture_count": (0, 15), "fd_q_frac": (0, 15), "fd_slew_cycles": (0, 15),
    "fd_q_floor": (0, 255), "form_count": (0, 3),
    "capture_timeout": (0, 12), "relock_timeout": (0, 12), "lock_window": (0, 5),
    "lock_count": (0, 3), "loss_count": (0, 3), "lock_min_words": (0, 20),
    "lock_freq_thr": (0, 20000), "lock_e_thr": (0, 127), "lock_e_max": (0, 1000), "lock_clip_shift": (0, 20),
}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_regression(dut):
    """Random words, marks, resets and configuration changes, compared every cycle"""
    bench = Bench(dut, 109)
    rng = bench.rng
    await bench.start()
    tables = [DEFAULT_TABLES] + [
        Tables.from_bank(rng, sorted(rng.randrange(-100, 100) for _ in range(4)),
                         rng.randrange(-128, 128)) for _ in range(3)]
    staged = tables[1]
    baseline = dict(cdr_enable=1, cdr_acq_enable=1, cdr_kp_shift=3, cdr_kp_gain=0, cdr_ki_shift=10,
                    cdr_acq_ki_shift=9, cdr_acq_kp_gain=0, cdr_tr_min=6, cdr_freq_limit=100000,
                    fd_m_shift=0, fd_last_gear=2, fd_window=1, fd_mean_shift=2, fd_gain=10, fd_shift=2,
                    fd_hyst=128, fd_gear_turns=2, fd_capture_count=2, fd_q_frac=8, fd_q_floor=0, form_count=2,
                    capture_timeout=3, relock_timeout=1, lock_window=4, lock_count=2,
                    loss_count=2, lock_min_words=6, lock_freq_thr=3000, lock_e_max=100, lock_clip_shift=12)
    modes = ("quiet", "pull", "noisy", "turn", "random", "quiet", "run", "idle", "turn", "pull", "noisy")
    rotation = Rotation(bench, noise=2)
    resets = 0
    for count in range(6000):
        if count % 1000 == 0:
            dut._log.info("cycle %d of 6000", count)
        if count % 150 == 0:
            mode = modes[(count // 150) % len(modes)]
            if count == 0 or rng.random() < 0.5:
                bench.cfg.update(baseline)
        if rng.random() < 0.01:
            field = rng.choice(sorted(RANDOM_CFG))
            low, high = RANDOM_CFG[field]
            bench.cfg[field] = rng.randint(low, high)
        if rng.random() < 0.002:
            bench.cfg["cdr_enable"] ^= 1
        mark = rng.random() < 0.01
        update = rng.random() < 0.005
        if rng.random() < 0.01:
            staged = rng.choice(tables)
        marks = dict(tables=staged, thr_mark=mark, upd_mark=update)
        if mode == "quiet":
            word = bench.pattern_word([0, 3, 3, 0], [rng.randrange(-3, 4)], **marks)
        elif mode == "pull":
            word = bench.pattern_word([0, 3, 3, 0], post=rng.randrange(-4, 5), **marks)
        elif mode == "run":
            word = bench.pattern_word([rng.randrange(4)], [rng.randrange(-9, 9)], **marks)
        elif mode == "idle":
            word = bench.random_word(valid=False, **marks)
        elif mode == "turn":
            word = rotation.word(rng.choice((1, -1)) / rng.choice((16, 40, 100)), **marks)
        else:
            span = 128 if mode == "noisy" else 20
            word = bench.random_word(valid=rng.random() < 0.9, e_span=span, x_span=64 if mode == "noisy" else 24,
                                     **marks)
        word.sat = rng.random() < 0.02
        if rng.random() < 0.02:
            word.sat_lane = [int(rng.random() < 0.2) for _ in range(bench.n)]
        if rng.random() < 0.002:
            resets += 1
            await bench.reset(rng.randrange(1, 4), phase=rng.random() < 0.3,
                              filler=lambda: bench.random_word(valid=rng.random() < 0.9))
        await bench.step(word)

    # end with a capture, a form change, a lock and its loss from the baseline settings
    dut._log.info("capture, lock and loss from the baseline settings")
    bench.cfg.update(baseline, cdr_enable=0, lock_e_thr=12, capture_timeout=0)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    for phase, words, flag in (("capture", lambda: outer_words(bench, 1, -4), "captured"),
                               ("lock", lambda: quiet_words(bench, 1), "lock"),
                               ("loss", lambda: [bench.random_word(e_span=128)], "lock_lost")):
        for count in range(2000):
            got = await bench.step(words()[0])
            if got[flag]:
                break
        dut._log.info("%s after %d cycles", phase, count + 1)
    dut._log.info("cycles with each output nonzero: %s, %d resets", bench.seen, resets)
    missed = [name for name in ("lock", "captured", "tracking", "lock_lost", "freq_at_limit", "first_capture",
                                "slewing", "fd_gear", "fd_running") if not bench.seen[name]]
    assert not missed, f"the random run missed {missed}"
    dut._log.info("6000 random cycles match the model")


CASES = ["detector_sum_random", "detector_lane_zero", "detector_normalization", "held_words",
         "saturated_words", "increment_clamp", "integrator_limit", "detector_forms", "tau_in_tracking_form_only",
         "loop_gains_rounded", "detector_latency", "error_count", "fd_drive_sign_and_size", "fd_gear_changes",
         "fd_turns_with_noise", "fd_double_steps", "fd_q_fraction", "fd_restarts", "form_run_and_loss",
         "capture_timeout_slew", "freq_limit_write_in_slew",
         "first_capture_fresh", "fd_closed_loop", "tracking_without_acquisition", "capture_and_lock",
         "limit_held_by_proportional", "limit_with_moving_input", "datapath_reset_holds_phase",
         "table_swap_on_marked_word", "at_limit_in_reset", "random_regression"]

# Cases that also run at the full lane count, where the transition count reaches 96 and 144
WIDE_CASES = ["detector_sum_random", "detector_lane_zero", "detector_normalization", "saturated_words",
              "detector_latency", "error_count", "fd_drive_sign_and_size"]


KNOWN_FAILURES = {}


def sources():
    return simrun.read_filelist("cdr_unit.f") + [simrun.RTL / "sva" / "jw_cdr_checker.sv"]


@pytest.mark.parametrize("case", [pytest.param(case, marks=simrun.known_failure(KNOWN_FAILURES[case]))
                                  if case in KNOWN_FAILURES else case for case in CASES])
def test_cdr_unit_sim(case):
    simrun.run("cdr/unit16", "jw_cdr", sources(), "test_cdr_unit", parameters={"N_LANES": 16},
               testcase=case, seed=7)


@pytest.mark.parametrize("case", WIDE_CASES)
def test_cdr_unit_wide_sim(case):
    simrun.run("cdr/unit144", "jw_cdr", sources(), "test_cdr_unit", parameters={"N_LANES": 144},
               testcase=case, seed=7)
