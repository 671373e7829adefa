"""CDR unit test against the loop model"""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simrun

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import regs  # noqa: E402
from model.cdr import RES_MAX, RES_MIN, CdrLoop, phase_detector  # noqa: E402
from model.tables import DEFAULT_LEVELS  # noqa: E402

N_LANES = 16
PH_W = 23
PI_STEP_MAX = 6
PH_FRAC = 16
INC_MAX = PI_STEP_MAX << PH_FRAC
FILTER_DELAY = 3
TIMEOUT_US = 600

# Fields of jw_cfg_t, most significant first
CFG_FIELDS = (
    ("agc_enable", 1), ("agc_freeze", 1), ("agc_hold_sat", 1), ("agc_window", 4),
    ("agc_step", 3), ("agc_target", 6), ("agc_tolerance", 6), ("overload_run", 16),
    ("bl_enable", 1), ("bl_freeze", 1), ("bl_hold_sat", 1), ("bl_shift", 4),
    ("sat_lane_limit", 9), ("cdr_enable", 1), ("cdr_acq_enable", 1), ("cdr_hold_sat", 1),
    ("cdr_kp_shift", 5), ("cdr_ki_shift", 5), ("cdr_acq_ki_shift", 5), ("cdr_acq_kp_gain", 3),
    ("cdr_tr_min", 8), ("cdr_freq_limit", 23), ("cdr_sweep_step", 16), ("cdr_sweep_limit", 23),
    ("capture_frac", 4), ("form_count", 8), ("capture_timeout", 8), ("relock_timeout", 8),
    ("lock_window", 5), ("lock_count", 8), ("loss_count", 8), ("lock_min_words", 16),
    ("lock_freq_thr", 24), ("lock_e_thr", 7), ("lock_e_max", 24),
    ("precode_enable", 1), ("prbs_gen_enable", 1), ("prbs_chk_enable", 1), ("prbs_los_thr", 9),
)

TABLES_W = 16 * 9 + 12 * 9 + 4 * 8 + 4 * 8
OUTPUTS = ("pi_code", "phase", "freq", "lock", "captured", "tracking", "lock_lost", "restore",
           "freq_at_limit")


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
    """One S10 word with its flags and the reset pins of its cycle"""

    def __init__(self, d, e, d_prev, valid=True, thr_mark=False, upd_mark=False, tables=None,
                 sat=False, sat_lane=None, other_flags=0, rst_n=1, rst_phase_n=1):
        self.d = list(d)
        self.e = list(e)
        self.d_prev = d_prev
        self.valid = valid
        self.thr_mark = thr_mark
        self.upd_mark = upd_mark
        self.tables = tables if tables is not None else DEFAULT_TABLES
        self.sat = sat
        self.sat_lane = list(sat_lane) if sat_lane is not None else [0] * len(self.d)
        self.other_flags = other_flags
        self.rst_n = rst_n
        self.rst_phase_n = rst_phase_n

    def flags(self):
        return ((int(self.upd_mark) << 4) | (int(self.valid) << 3) | (int(self.sat) << 2)
                | ((self.other_flags & 1) << 1) | int(self.thr_mark))


class UnitModel:
    """Detector input registers, the S11 to S13 pipeline and the loop of the model"""

    def __init__(self):
        self.loop = CdrLoop()
        self.reset_datapath()

    def reset_datapath(self):
        phase = self.loop.phase
        self.loop = CdrLoop()
        self.loop.phase = phase
        self.tables = DEFAULT_TABLES
        self.e_last = 0
        self.sat_last = False
        self.pipe = [None] * FILTER_DELAY

    def outputs(self):
        loop = self.loop
        return {"pi_code": loop.pi_code, "phase": loop.phase, "freq": loop.freq,
                "lock": int(loop.lock), "captured": int(loop.captured),
                "tracking": int(loop.tracking)}

    def detect(self, word, cfg):
        if word.thr_mark or word.upd_mark:
            self.tables = word.tables
        tracking = self.loop.tracking
        p_sum, ntr, ne = phase_detector(word.d, word.e, word.d_prev, self.e_last, self.tables,
                                        cfg["lock_e_thr"], word.sat_lane, self.sat_last, tracking)
        self.e_last = word.e[-1]
        self.sat_last = bool(word.sat_lane[-1])
        valid = word.valid and not (cfg["cdr_hold_sat"] and word.sat)
        return {"p": p_sum, "ntr": ntr, "ne": ne, "valid": valid, "tracking": tracking}

    def cycle(self, word, cfg):
        """Advance over one cycle; return the pulses and at_limit seen during it"""
        loop = self.loop
        if word.rst_phase_n:
            loop.advance_phase(loop.inc)
        if not word.rst_n:
            return {"lock_lost": 0, "restore": 0, "freq_at_limit": 0}
        entry = self.detect(word, cfg)
        old = self.pipe[-1] or {"p": 0, "ntr": 0, "ne": 0, "valid": False, "tracking": False}
        self.pipe = [entry] + self.pipe[:-1]
        events = loop.filter(old["p"], old["ntr"], old["ne"], old["valid"], cfg, old["tracking"])
        self.filtered = old
        return {"lock_lost": int(events["lock_lost"]), "restore": int(events["restore"]),
                "freq_at_limit": int(events["at_limit"])}


class Bench:
    """Drives one word per cycle and compares every output with the model"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = UnitModel()
        self.cfg = make_cfg()
        self.cycle = 0
        self.last = None
        self.d_last = 0
        self.seen = {name: 0 for name in OUTPUTS}
        assert len(dut.cfg_i) == sum(w for _, w in CFG_FIELDS), "jw_cfg_t layout changed"
        assert len(dut.tables_i) == TABLES_W, "jw_thr_tables_t layout changed"
        assert len(dut.flags_i) == 5, "jw_flags_t layout changed"

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.dp_released_i.value = 0
        self.dut.rst_phase_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await FallingEdge(self.dut.clk)
        for _ in range(3):
            await self.step(self.idle_word(rst_n=0, rst_phase_n=0))

    def idle_word(self, **kwargs):
        return Word([0] * N_LANES, [0] * N_LANES, self.d_last, valid=False, **kwargs)

    def random_word(self, valid=True, e_span=128, **kwargs):
        d = [self.rng.randrange(4) for _ in range(N_LANES)]
        e = [self.rng.randrange(-e_span, e_span) for _ in range(N_LANES)]
        return Word(d, e, self.d_last, valid=valid, other_flags=self.rng.randrange(2), **kwargs)

    def pattern_word(self, symbols, errors, **kwargs):
        d = [symbols[i % len(symbols)] for i in range(N_LANES)]
        e = [errors[i % len(errors)] for i in range(N_LANES)]
        return Word(d, e, self.d_last, **kwargs)

    async def step(self, word):
        dut = self.dut
        dut.rst_n.value = word.rst_n
        dut.dp_released_i.value = word.rst_n
        dut.rst_phase_n.value = word.rst_phase_n
        dut.cfg_i.value = pack_cfg(self.cfg)
        dut.d_i.value = pack_lanes(word.d, 2)
        dut.e_i.value = pack_lanes(word.e, 8)
        dut.d_prev_i.value = word.d_prev
        dut.flags_i.value = word.flags()
        dut.sat_lane_i.value = pack_lanes(word.sat_lane, 1)
        dut.sat_over_i.value = int(word.sat)
        dut.tables_i.value = word.tables.pack()
        self.d_last = word.d[-1]
        if not word.rst_n:
            self.model.reset_datapath()
        if not word.rst_phase_n:
            self.model.loop.phase = 0
        await Timer(1, unit="ns")
        got = {
            "pi_code": dut.pi_code_o.value.to_unsigned(),
            "phase": dut.phase_o.value.to_unsigned(),
            "freq": dut.freq_o.value.to_signed(),
            "lock": int(dut.lock_o.value),
            "captured": int(dut.captured_o.value),
            "tracking": int(dut.tracking_o.value),
            "lock_lost": int(dut.lock_lost_o.value),
            "restore": int(dut.restore_o.value),
            "freq_at_limit": int(dut.freq_at_limit_o.value),
        }
        expected = self.model.outputs()
        expected.update(self.model.cycle(word, self.cfg))
        for name in OUTPUTS:
            if got[name] != expected[name]:
                loop = self.model.loop
                self.dut._log.error("cycle %d: loop word %s, freq %d, f1 window %s, configuration %s",
                                    self.cycle, getattr(self.model, "filtered", None), loop.freq,
                                    loop.last_window, {k: v for k, v in self.cfg.items()
                                                       if k.startswith(("cdr_", "lock_", "capture", "form", "relock"))})
            assert got[name] == expected[name], (
                f"cycle {self.cycle}: {name} is {got[name]}, model expects {expected[name]}")
            self.seen[name] += int(got[name] != 0)
        self.last = got
        self.cycle += 1
        await FallingEdge(dut.clk)
        return got

    async def run(self, words):
        return [await self.step(word) for word in words]

    async def idle(self, count):
        return await self.run([self.idle_word() for _ in range(count)])


def alternating(bench, count, high=3, low=2, error=0, **kwargs):
    """Words of alternating symbols with a constant error, so every lane has a transition"""
    return [bench.pattern_word([high, low], [error], **kwargs) for _ in range(count)]


def outer_words(bench, count, error, **kwargs):
    """Words whose acquisition-form P is -48 * error per group of four lanes"""
    return [bench.pattern_word([0, 3, 3, 0], [0, error, 0, 0], **kwargs) for _ in range(count)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_sum_random(dut):
    """Random words with ki_shift 0, so every freq step is the tracking sum P"""
    bench = Bench(dut, 101)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1, lock_e_thr=40)
    dut._log.info("driving 600 random words, P integrated exactly")
    steps = 0
    for _ in range(600):
        before = bench.model.loop.freq
        word = bench.random_word(valid=bench.rng.random() < 0.85)
        word.sat_lane = [int(bench.rng.random() < 0.05) for _ in range(N_LANES)]
        await bench.step(word)
        steps += int(bench.model.loop.freq != before)
    assert steps > 300, f"only {steps} freq steps seen"
    dut._log.info("kp_shift 0: the proportional term reaches the increment")
    bench.cfg.update(cdr_kp_shift=0, cdr_ki_shift=6)
    increments = set()
    for _ in range(300):
        await bench.step(bench.random_word())
        increments.add(bench.model.loop.inc)
    assert len(increments) > 200, f"only {len(increments)} distinct increments"
    dut._log.info("random detector words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def held_words(dut):
    """Invalid words and words with too few transitions hold freq and keep the phase moving"""
    bench = Bench(dut, 102)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=2, cdr_tr_min=12)
    dut._log.info("building up freq with positive P")
    await bench.run(alternating(bench, 10, error=-20))
    await bench.idle(6)
    freq = bench.model.loop.freq
    assert freq > 0, "freq did not move"
    dut._log.info("holding on invalid words and on words with few transitions, freq %d", freq)
    held = [bench.random_word(valid=False) for _ in range(20)]
    held += [bench.pattern_word([3, 3, 3, 2], [-30]) for _ in range(20)]
    held += [bench.pattern_word([1], [-60]) for _ in range(20)]
    for word in held:
        phase = bench.last["phase"]
        got = await bench.step(word)
        assert got["freq"] == freq, f"freq moved to {got['freq']} on a held word"
        assert (got["phase"] - phase) % (1 << PH_W) == min(freq, INC_MAX), "phase step"
    dut._log.info("held words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def saturated_words(dut):
    """sat_over holds words with cdr_hold_sat set, and marked lanes drop their terms"""
    bench = Bench(dut, 111)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=2, cdr_tr_min=0, cdr_hold_sat=1)
    await bench.run(alternating(bench, 10, error=-20))
    await bench.idle(6)
    freq = bench.model.loop.freq
    dut._log.info("saturated words with cdr_hold_sat set, freq %d", freq)
    for _ in range(30):
        got = await bench.step(bench.random_word(sat=True))
        assert got["freq"] == freq, f"freq moved to {got['freq']} on a saturated word"
    dut._log.info("saturated words with cdr_hold_sat clear")
    bench.cfg.update(cdr_hold_sat=0)
    moved = 0
    for _ in range(30):
        got = await bench.step(bench.random_word(sat=True))
        moved += int(got["freq"] != freq)
        freq = got["freq"]
    assert moved > 10, f"freq moved on only {moved} saturated words"
    dut._log.info("every lane marked: no terms, freq holds")
    await bench.idle(4)
    freq = bench.model.loop.freq
    for _ in range(12):
        got = await bench.step(bench.random_word(sat_lane=[1] * N_LANES))
        assert got["freq"] == freq, "a marked lane reached the loop"
    dut._log.info("saturated words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def increment_clamp(dut):
    """A large proportional term moves pi_code by exactly 6 steps a cycle, both ways"""
    bench = Bench(dut, 103)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=0, cdr_ki_shift=0, cdr_tr_min=1,
                     cdr_freq_limit=600000)
    for error, sign in ((-128, 1), (127, -1)):
        dut._log.info("driving P of sign %d", sign)
        results = await bench.run(alternating(bench, 40, error=error))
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
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=1,
                     cdr_freq_limit=limit)
    flags = 0
    for error in (-20, 20):
        dut._log.info("pushing freq with error %d", error)
        results = await bench.run(alternating(bench, 20, error=error))
        expected = limit if error < 0 else -limit
        assert results[-1]["freq"] == expected, f"freq {results[-1]['freq']}"
        flags += sum(r["freq_at_limit"] for r in results)
    assert flags > 10, "at_limit was never seen"
    dut._log.info("lowering the limit below freq clamps it on a held word")
    bench.cfg.update(cdr_freq_limit=20000)
    got = await bench.idle(3)
    assert got[-1]["freq"] == -20000
    dut._log.info("integrator limit matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sweep_preset_and_turn(dut):
    """The first enabled cycle presets freq to the top, and the sweep turns at min(sweep, freq limit)"""
    bench = Bench(dut, 105)
    await bench.start()
    for sweep_limit, freq_limit in ((30000, 100000), (90000, 25000)):
        top = min(sweep_limit, freq_limit)
        bench.cfg.update(cdr_enable=0, cdr_acq_enable=1, cdr_kp_shift=31, cdr_ki_shift=31,
                         cdr_acq_ki_shift=31, cdr_acq_kp_gain=0, cdr_tr_min=16,
                         cdr_freq_limit=freq_limit, cdr_sweep_step=5000,
                         cdr_sweep_limit=sweep_limit, lock_window=2, lock_min_words=60000)
        await bench.idle(3)
        bench.cfg["cdr_enable"] = 1
        dut._log.info("sweeping from the preset, top %d", top)
        freqs = []
        for count in range(120):
            word = outer_words(bench, 1, 0)[0]
            if count % 9 == 4:
                word.valid = False
            got = await bench.step(word)
            freqs.append(got["freq"])
        assert freqs[1] == top, f"freq after the preset is {freqs[1]}"
        assert [f for f in freqs if f != top][0] < top, "the sweep did not start downward"
        turns = sum(1 for a, b, c in zip(freqs, freqs[1:], freqs[2:]) if (b - a) * (c - b) < 0)
        assert max(freqs) == top and min(freqs) == -top, "sweep did not reach its top"
        assert turns >= 3, f"only {turns} reversals"
        dut._log.info("sweep turned %d times", turns)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_forms(dut):
    """Acquisition form, its transition minimum and gains, and the tracking form"""
    bench = Bench(dut, 112)
    await bench.start()
    rng = bench.rng
    for tr_min in (0, 15, 40, 100):
        for _ in range(2):
            settings = dict(cdr_acq_enable=1, cdr_kp_shift=rng.randrange(0, 8),
                            cdr_ki_shift=rng.randrange(0, 12), cdr_acq_ki_shift=rng.randrange(0, 12),
                            cdr_acq_kp_gain=rng.randrange(0, 8), cdr_tr_min=tr_min,
                            cdr_freq_limit=rng.randrange(50000, 400000), cdr_sweep_step=rng.randrange(1, 300),
                            cdr_sweep_limit=rng.randrange(50000, 400000), capture_frac=rng.randrange(16),
                            lock_window=3, lock_min_words=65535)
            dut._log.info("acquisition form, tr_min %d, %s", tr_min, settings)
            bench.cfg.update(settings, cdr_enable=0)
            await bench.idle(2)
            bench.cfg["cdr_enable"] = 1
            informative = 0
            short = 0
            for _ in range(150):
                span = rng.choice((8, 40, 128))
                d = [rng.choice((0, 3, 0, 3, 1, 2)) for _ in range(N_LANES)]
                e = [rng.randrange(-span, span) for _ in range(N_LANES)]
                await bench.step(Word(d, e, bench.d_last))
                filtered = bench.model.filtered
                assert not filtered["tracking"] or not filtered["valid"], "word in the tracking form"
                enough = filtered["ntr"] >= max(1, tr_min >> 4)
                informative += int(filtered["valid"] and enough)
                short += int(filtered["valid"] and not enough and filtered["ntr"] > 0)
            dut._log.info("%d informative words, %d below the minimum", informative, short)
            assert informative > 10, f"only {informative} informative words"
            assert tr_min < 32 or short > 10, f"only {short} words below the minimum"
    dut._log.info("tracking form with cdr_acq_enable clear")
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=0, cdr_tr_min=9)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    for _ in range(200):
        await bench.step(bench.random_word(e_span=40))
    assert bench.model.filtered["tracking"], "tracking form not used"
    dut._log.info("detector forms match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def pull_capture(dut):
    """A run sum above 0 captures, a pull below need never does, a turn blocks the window"""
    bench = Bench(dut, 113)
    await bench.start()
    bench.cfg.update(cdr_acq_enable=1, cdr_kp_shift=31, cdr_acq_kp_gain=0, cdr_acq_ki_shift=5,
                     cdr_tr_min=16, cdr_freq_limit=400000, cdr_sweep_step=72,
                     cdr_sweep_limit=300000, capture_frac=12, lock_window=3, lock_count=3,
                     lock_min_words=4, form_count=60, capture_timeout=0, relock_timeout=0)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    dut._log.info("zero P: pull is -need, no capture")
    results = await bench.run(outer_words(bench, 120, 0))
    assert not any(r["captured"] for r in results), "captured with a negative run sum"
    dut._log.info("P against the sweep: pull above need, capture after three windows")
    results = await bench.run(outer_words(bench, 60, -20))
    assert results[-1]["captured"], "no capture with a positive run sum"
    assert not results[-1]["tracking"], "tracking set before the form run"
    dut._log.info("a window with a turn never counts toward capture")
    bench.cfg.update(cdr_enable=0, cdr_sweep_limit=1500, cdr_sweep_step=1000)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    results = await bench.run(outer_words(bench, 200, -20))
    assert not any(r["captured"] for r in results), "captured across sweep turns"
    dut._log.info("pull capture matches the model")


async def capture_acq(bench, **settings):
    """Enable the loop with acquisition on and capture it with P against the sweep"""
    bench.cfg.update(cdr_acq_enable=1, cdr_kp_shift=31, cdr_ki_shift=31, cdr_acq_kp_gain=0,
                     cdr_acq_ki_shift=5, cdr_tr_min=15, cdr_freq_limit=400000, cdr_sweep_step=72,
                     cdr_sweep_limit=300000, capture_frac=12, lock_window=3, lock_count=2,
                     loss_count=2, form_count=2, lock_min_words=4, lock_freq_thr=1 << 20,
                     lock_e_thr=24, lock_e_max=0, capture_timeout=0, relock_timeout=0)
    bench.cfg.update(settings)
    bench.cfg["cdr_enable"] = 0
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    for _ in range(20):
        await bench.run(outer_words(bench, 8, -20))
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
    results = await bench.run(outer_words(bench, 40, 30))
    assert not any(r["tracking"] for r in results), "tracking set with errors"
    dut._log.info("quiet tracking-form words: form run, then lock")
    results = await bench.run(alternating(bench, 80, high=0, low=3, error=0))
    tracking = [r["tracking"] for r in results]
    lock = [r["lock"] for r in results]
    assert 1 in tracking and 1 in lock and tracking.index(1) < lock.index(1), (
        f"form run or lock: tracking {tracking}, lock {lock}, captured {[r['captured'] for r in results]}")
    dut._log.info("noisy words: loss of lock")
    bench.cfg["cdr_tr_min"] = 4
    results = await bench.run([bench.random_word() for _ in range(40)])
    assert sum(r["lock_lost"] for r in results) == 1, "lock_lost must pulse once"
    assert not results[-1]["captured"] and not results[-1]["tracking"], "loss kept capture"
    dut._log.info("relock timeout while the sweep runs")
    results += await bench.run(outer_words(bench, 60, 0))
    restores = sum(r["restore"] for r in results)
    assert restores == 1, f"the relock timeout restored {restores} times"
    dut._log.info("form run and loss match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def capture_timeout(dut):
    """Captured without lock for capture_timeout windows: captured and tracking clear, restore"""
    bench = Bench(dut, 115)
    await bench.start()
    await capture_acq(bench, capture_timeout=4, form_count=1)
    dut._log.info("captured, no lock, waiting for the timeout")
    results = await bench.run(outer_words(bench, 60, 30))
    restores = [r["restore"] for r in results]
    assert sum(restores) >= 1, "no restore pulse"
    after = results[restores.index(1)]
    assert not after["captured"] and not after["tracking"], "timeout kept capture"
    dut._log.info("a timeout of 0 never expires")
    await capture_acq(bench, capture_timeout=0)
    results = await bench.run(outer_words(bench, 300, 30))
    assert all(r["captured"] for r in results) and not any(r["restore"] for r in results)
    dut._log.info("capture timeout matches the model")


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
    await bench.step(bench.idle_word(rst_n=0))
    await bench.run(alternating(bench, 20, error=-10))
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
    await bench.run(alternating(bench, 4, high=0, low=3))
    bench.cfg["cdr_enable"] = 1
    dut._log.info("quiet words from cycle %d", bench.cycle)
    results = await bench.run(alternating(bench, 5 * window, high=0, low=3))
    assert results[-1]["captured"] and results[-1]["lock"], "no capture or lock"

    dut._log.info("invalid words make uncounted windows, nothing changes")
    results = await bench.idle(4 * window)
    assert all(r["lock"] and r["captured"] for r in results)

    dut._log.info("frequency movement loses lock after three windows, capture stays")
    bench.cfg.update(cdr_ki_shift=4)
    results = await bench.run([bench.random_word() for _ in range(5 * window)])
    assert sum(r["lock_lost"] for r in results) == 1, "lock_lost must pulse once"
    assert not results[-1]["lock"] and results[-1]["captured"]

    dut._log.info("large errors keep lock away")
    bench.cfg.update(cdr_ki_shift=31)
    results = await bench.run(alternating(bench, 8 * window, high=0, low=3, error=100))
    assert not any(r["lock"] for r in results)

    dut._log.info("counts of 0 act as 1")
    bench.cfg.update(lock_count=0, loss_count=0, lock_e_max=1 << 20)
    await bench.run(alternating(bench, 4 * window, high=0, low=3, error=100))
    assert bench.last["lock"]

    dut._log.info("errors exactly at lock_e_thr do not count, one-cycle windows")
    bench.cfg.update(lock_window=0, lock_min_words=1, lock_count=1, loss_count=1,
                     lock_freq_thr=8, lock_e_thr=24, lock_e_max=0)
    results = await bench.run(alternating(bench, 12, high=0, low=3, error=24))
    assert results[-1]["lock"], "errors at the threshold blocked lock"
    results = await bench.run(alternating(bench, 6, high=0, low=3, error=-25))
    assert not results[-1]["lock"] and results[-1]["captured"]

    dut._log.info("clearing cdr_enable clears the lock machinery")
    bench.cfg["cdr_enable"] = 0
    results = await bench.run(alternating(bench, 3, high=0, low=3))
    assert not results[-1]["lock"] and not results[-1]["captured"]
    dut._log.info("capture and lock match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def datapath_reset_holds_phase(dut):
    """rst_n alone holds pi_code through and after the reset, and both resets clear it"""
    bench = Bench(dut, 107)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=0, cdr_tr_min=1,
                     cdr_freq_limit=200000)
    await bench.run(alternating(bench, 12, error=-30))
    dut._log.info("pulsing rst_n alone at phase %#x", bench.last["phase"])
    assert bench.model.loop.inc != 0, "phase is not moving before the reset"
    results = await bench.run([bench.random_word(rst_n=0) for _ in range(4)])
    results += await bench.idle(6)
    phases = {r["phase"] for r in results}
    assert len(phases) == 1, f"phase moved through the reset: {phases}"
    dut._log.info("pulsing both resets")
    got = await bench.run([bench.idle_word(rst_n=0, rst_phase_n=0) for _ in range(2)])
    assert got[-1]["phase"] == 0 and got[-1]["pi_code"] == 0
    dut._log.info("acquisition preset in the first cycle after the reset")
    bench.cfg.update(cdr_acq_enable=1, cdr_sweep_step=100, cdr_sweep_limit=70000)
    await bench.step(bench.idle_word(rst_n=0))
    got = await bench.run(alternating(bench, 10, error=-30))
    assert got[1]["freq"] == 70000, "no preset after the reset"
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
    await bench.run([bench.random_word(tables=first) for _ in range(6)])
    marked = bench.random_word(tables=first, thr_mark=True)
    p_old = phase_detector(marked.d, marked.e, marked.d_prev, bench.model.e_last, DEFAULT_TABLES,
                           24, tracking=True)[0]
    p_new = phase_detector(marked.d, marked.e, marked.d_prev, bench.model.e_last, first,
                           24, tracking=True)[0]
    assert p_new != p_old, "the marked word does not tell the tables apart"
    await bench.step(marked)
    dut._log.info("staged tables change again without a mark")
    await bench.run([bench.random_word(tables=second) for _ in range(10)])
    dut._log.info("level update mark")
    await bench.step(bench.random_word(tables=second, upd_mark=True))
    await bench.run([bench.random_word(tables=first) for _ in range(10)])
    dut._log.info("table swap matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def at_limit_in_reset(dut):
    """No at_limit in a data-path reset cycle, also with the preset at the frequency limit"""
    bench = Bench(dut, 117)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_acq_enable=1, cdr_freq_limit=50000, cdr_sweep_limit=90000,
                     cdr_sweep_step=100)
    await bench.run(outer_words(bench, 10, 0))
    dut._log.info("data-path reset with the loop enabled and top at the limit")
    await bench.run([bench.idle_word(rst_n=0) for _ in range(3)])
    await bench.run(outer_words(bench, 10, 0))
    dut._log.info("no at_limit in reset")


# Tables whose acquisition-form P on outer words with e = -128 is about -2**20 and +2**17
PULL_TABLES = Tables((-128, -16, 16, -128), (0, 0, 0, 0))
PUSH_TABLES = Tables((64, -16, 16, 64), (0, 0, 0, 0))


def clamp_word(bench, tables):
    """An outer word of the given tables, with the tables loaded by its mark"""
    return bench.pattern_word([0, 3], [-128], tables=tables, thr_mark=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def window_total_clamps(dut):
    """The window total and the run sum stop at RES_MAX and RES_MIN, and capture follows the clamped sums"""
    bench = Bench(dut, 118)
    await bench.start()
    loop = bench.model.loop

    # Pin freq at -limit with a large negative P, so that the pull is about +2**20 a word
    bench.cfg.update(cdr_enable=0, cdr_acq_enable=1, cdr_kp_shift=31, cdr_ki_shift=31,
                     cdr_acq_kp_gain=0, cdr_acq_ki_shift=0, cdr_tr_min=16, cdr_freq_limit=100000,
                     cdr_sweep_step=1000, cdr_sweep_limit=200000, capture_frac=0, lock_window=2,
                     lock_count=2, lock_min_words=3000, form_count=255, capture_timeout=0,
                     relock_timeout=0)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    await bench.run([clamp_word(bench, PULL_TABLES) for _ in range(20)])
    assert loop.direction == 0 and loop.freq == -100000, "the sweep did not turn onto the lower limit"

    # Two turn-free windows of 4,096 words: a wrapped total would read negative and never capture
    dut._log.info("positive pull over two windows of 4096 words")
    bench.cfg["lock_window"] = 12
    top_words = 0
    top_runs = 0
    for count in range(8400):
        got = await bench.step(clamp_word(bench, PULL_TABLES))
        top_words += int(loop.res == RES_MAX)
        top_runs += int(loop.run_sum == RES_MAX)
        if got["captured"]:
            break
    dut._log.info("captured after %d words, %d words at RES_MAX, %d at a run sum of RES_MAX",
                  count + 1, top_words, top_runs)
    assert got["captured"], "no capture on a window total clamped at RES_MAX"
    assert top_words > 1000 and top_runs > 1000, "the totals did not reach RES_MAX"

    # Flip P with the sweep direction, so that every word pulls against the sweep
    dut._log.info("negative pull with P against the sweep direction")
    bench.cfg.update(cdr_enable=0, capture_frac=15, cdr_sweep_step=65535,
                     cdr_freq_limit=(1 << 23) - 1, cdr_sweep_limit=(1 << 23) - 1, lock_window=13,
                     lock_min_words=1)
    await bench.idle(2)
    bench.cfg["cdr_enable"] = 1
    bottom_words = 0
    for count in range(8192):
        tables = PULL_TABLES if loop.direction else PUSH_TABLES
        got = await bench.step(clamp_word(bench, tables))
        assert not got["captured"], "captured on a window with sweep turns"
        bottom_words += int(loop.res == RES_MIN)
        if bottom_words >= 8:
            break
    dut._log.info("%d words at RES_MIN after %d words", bottom_words, count + 1)
    assert bottom_words >= 8, "the window total did not reach RES_MIN"
    await bench.run([clamp_word(bench, PUSH_TABLES) for _ in range(8)])
    dut._log.info("window total clamps match the model")


# Ranges of the configuration changes in the random run
RANDOM_CFG = {
    "cdr_acq_enable": (0, 1), "cdr_kp_shift": (0, 8), "cdr_ki_shift": (0, 12),
    "cdr_acq_ki_shift": (0, 12), "cdr_acq_kp_gain": (0, 7), "cdr_tr_min": (0, 40),
    "cdr_freq_limit": (20000, 200000), "cdr_sweep_step": (1, 2000),
    "cdr_sweep_limit": (10000, 200000), "capture_frac": (0, 15), "form_count": (0, 3),
    "capture_timeout": (0, 12), "relock_timeout": (0, 12), "lock_window": (0, 5),
    "lock_count": (0, 3), "loss_count": (0, 3), "lock_min_words": (0, 20),
    "lock_freq_thr": (0, 20000), "lock_e_thr": (0, 127), "lock_e_max": (0, 1000),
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
    baseline = dict(cdr_enable=1, cdr_acq_enable=1, cdr_kp_shift=3, cdr_ki_shift=8,
                    cdr_acq_ki_shift=5, cdr_acq_kp_gain=0, cdr_tr_min=6, cdr_freq_limit=100000,
                    cdr_sweep_step=72, cdr_sweep_limit=120000, capture_frac=12, form_count=2,
                    capture_timeout=0, relock_timeout=1, lock_window=4, lock_count=2,
                    loss_count=2, lock_min_words=6, lock_freq_thr=3000, lock_e_max=400)
    modes = ("quiet", "pull", "noisy", "random", "quiet", "run", "idle", "pull", "noisy")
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
        if rng.random() < 0.005:
            bench.cfg["cdr_enable"] ^= 1
        mark = rng.random() < 0.01
        update = rng.random() < 0.005
        if rng.random() < 0.01:
            staged = rng.choice(tables)
        marks = dict(tables=staged, thr_mark=mark, upd_mark=update)
        if mode == "quiet":
            word = bench.pattern_word([0, 3], [rng.randrange(-3, 4)], **marks)
        elif mode == "pull":
            word = bench.pattern_word([0, 3, 3, 0], [0, rng.randrange(-30, 0), 0, 0], **marks)
        elif mode == "run":
            word = bench.pattern_word([rng.randrange(4)], [rng.randrange(-9, 9)], **marks)
        elif mode == "idle":
            word = bench.random_word(valid=False, **marks)
        else:
            span = 128 if mode == "noisy" else 20
            word = bench.random_word(valid=rng.random() < 0.9, e_span=span, **marks)
        word.sat = rng.random() < 0.02
        if rng.random() < 0.02:
            word.sat_lane = [int(rng.random() < 0.2) for _ in range(N_LANES)]
        if rng.random() < 0.002:
            word.rst_n = 0
        await bench.step(word)
    dut._log.info("cycles with each output nonzero: %s", bench.seen)
    missed = [name for name in ("lock", "captured", "tracking", "lock_lost", "freq_at_limit")
              if not bench.seen[name]]
    assert not missed, f"the random run missed {missed}"
    dut._log.info("6000 random cycles match the model")


CASES = ["detector_sum_random", "held_words", "saturated_words", "increment_clamp",
         "integrator_limit", "sweep_preset_and_turn", "detector_forms", "pull_capture",
         "form_run_and_loss", "capture_timeout", "tracking_without_acquisition",
         "capture_and_lock", "datapath_reset_holds_phase", "table_swap_on_marked_word",
         "at_limit_in_reset", "window_total_clamps", "random_regression"]


KNOWN_FAILURES = {}


@pytest.mark.parametrize("case", [pytest.param(case, marks=simrun.known_failure(KNOWN_FAILURES[case]))
                                  if case in KNOWN_FAILURES else case for case in CASES])
def test_cdr_unit_sim(case):
    sources = simrun.read_filelist("cdr_unit.f") + [simrun.RTL / "sva" / "jw_cdr_checker.sv"]
    simrun.run("cdr/unit16", "jw_cdr", sources, "test_cdr_unit",
               parameters={"N_LANES": N_LANES}, testcase=case, seed=7)
