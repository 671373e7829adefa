"""Unit test of jw_cdr at 16 lanes against a loop model written from the specification."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import simrun

N_LANES = 16
PH_FRAC = 16
PH_W = 23
PI_STEP_MAX = 6
INC_MAX = PI_STEP_MAX << PH_FRAC
COUNT_MAX = (1 << 32) - 1
WORDS_MAX = (1 << 16) - 1
DEFAULT_LEVEL = (-48, -16, 16, 48)
DEFAULT_TAU_LEVEL = (0, 0, 0, 0)
TIMEOUT_US = 400

# Fields of jw_cfg_t, most significant first
CFG_FIELDS = (
    ("agc_enable", 1), ("agc_freeze", 1), ("agc_hold_sat", 1), ("agc_window", 4),
    ("agc_step", 3), ("agc_target", 6), ("agc_tolerance", 6), ("bl_enable", 1),
    ("bl_freeze", 1), ("bl_hold_sat", 1), ("bl_shift", 4), ("sat_lane_limit", 9), ("cdr_enable", 1),
    ("cdr_acq_enable", 1), ("cdr_hold_sat", 1), ("cdr_kp_shift", 5), ("cdr_ki_shift", 5), ("cdr_tr_min", 8),
    ("cdr_freq_limit", 23), ("cdr_sweep_step", 16), ("cdr_sweep_limit", 23), ("cdr_capture_thr", 24),
    ("lock_window", 5), ("lock_count", 8), ("loss_count", 8), ("lock_min_words", 16),
    ("lock_pd_thr", 24), ("lock_freq_thr", 24), ("lock_e_thr", 7), ("lock_e_max", 24),
    ("precode_enable", 1), ("prbs_gen_enable", 1), ("prbs_chk_enable", 1),
    ("prbs_los_thr", 9),
)

# Register reset values of the interface
CFG_RESET = {
    "agc_hold_sat": 1, "agc_window": 4, "agc_step": 1, "agc_target": 32,
    "agc_tolerance": 2, "bl_hold_sat": 1, "bl_shift": 4, "cdr_kp_shift": 2,
    "cdr_ki_shift": 10, "cdr_tr_min": 16, "cdr_freq_limit": 0x040000,
    "cdr_sweep_step": 40, "cdr_sweep_limit": 0x03D000, "lock_window": 8,
    "lock_count": 4, "loss_count": 4, "lock_min_words": 64, "lock_pd_thr": 4096,
    "lock_freq_thr": 8192, "lock_e_thr": 24, "lock_e_max": 256, "prbs_los_thr": 32,
}

TABLES_W = 16 * 9 + 12 * 9 + 4 * 8 + 4 * 8


def make_cfg(**fields):
    cfg = {name: 0 for name, _ in CFG_FIELDS}
    cfg.update(CFG_RESET)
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
        value |= (item & ((1 << width) - 1)) << (width * lane)
    return value


def sat8(value):
    return max(-128, min(127, value))


class Tables:
    """The level and tau_level tables of a threshold bank, and filler for the others."""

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


DEFAULT_TABLES = Tables(DEFAULT_LEVEL, DEFAULT_TAU_LEVEL)


class Word:
    """One S10 word with its flags and the pin levels of its cycle."""

    def __init__(self, d, e, d_prev, valid=True, thr_mark=False, tables=None, other_flags=0,
                 rst_n=1, rst_phase_n=1):
        self.d = list(d)
        self.e = list(e)
        self.d_prev = d_prev
        self.valid = valid
        self.thr_mark = thr_mark
        self.tables = tables if tables is not None else DEFAULT_TABLES
        self.other_flags = other_flags
        self.rst_n = rst_n
        self.rst_phase_n = rst_phase_n

    def flags(self):
        return (int(self.valid) << 3) | ((self.other_flags & 3) << 1) | int(self.thr_mark)


class CdrModel:
    """Phase detector, loop filter, phase accumulator, capture and lock."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.phase = 0
        self.reset_datapath()

    def reset_datapath(self):
        self.level = list(DEFAULT_LEVEL)
        self.tau_level = list(DEFAULT_TAU_LEVEL)
        self.e_last = 0
        self.stages = [None, None, None]
        self.freq = 0
        self.dir = 0
        self.inc = 0
        self.clear_lock()
        self.lock_lost = False

    def clear_lock(self):
        self.window_count = 0
        self.nw = 0
        self.sabs = 0
        self.spd = 0
        self.ne = 0
        self.lim = False
        self.f_start = 0
        self.capture_run = 0
        self.lock_run = 0
        self.captured = False
        self.lock = False

    def detect(self, word, cfg):
        """P, NTR and NE of an S10 word, and the table update of its mark."""
        if word.thr_mark:
            self.level = list(word.tables.level)
            self.tau_level = list(word.tables.tau_level)
        p_sum = 0
        ntr = 0
        ne = 0
        d_before = word.d_prev
        e_before = self.e_last
        for d, e in zip(word.d, word.e):
            if d != d_before:
                ntr += 1
                p_sum += (self.tau_level[d] - e_before) * self.level[d]
            if abs(e) > cfg["lock_e_thr"]:
                ne += 1
            d_before = d
            e_before = e
        self.e_last = word.e[-1]
        saturated = bool((word.other_flags >> 1) & 1)
        valid = word.valid and not (cfg["cdr_hold_sat"] and saturated)
        return {"valid": valid, "p": p_sum, "ntr": ntr, "ne": ne}

    def update(self, cfg):
        """The loop and lock update at the end of the cycle of the S13 word."""
        s13 = self.stages[2] or {"valid": False, "p": 0, "ntr": 0, "ne": 0}
        enable = cfg["cdr_enable"]
        ok = s13["valid"] and enable and s13["ntr"] >= cfg["cdr_tr_min"]
        pd = s13["p"] if ok else 0
        new = {"ok": ok}
        if not enable:
            new.update(inc=0, freq=0, dir=0, at_limit=False)
        else:
            new["inc"] = max(-INC_MAX, min(INC_MAX, (pd >> cfg["cdr_kp_shift"]) + self.freq))
            if cfg["cdr_acq_enable"] and not self.captured:
                sweep = -cfg["cdr_sweep_step"] if self.dir else cfg["cdr_sweep_step"]
            else:
                sweep = 0
            f1 = self.freq + (((pd >> cfg["cdr_ki_shift"]) + sweep) if ok else 0)
            limit = cfg["cdr_freq_limit"]
            new["freq"] = max(-limit, min(limit, f1))
            new["at_limit"] = f1 >= limit or f1 <= -limit
            new["dir"] = self.dir
            if sweep != 0 and f1 >= cfg["cdr_sweep_limit"]:
                new["dir"] = 1
            if sweep != 0 and f1 <= -cfg["cdr_sweep_limit"]:
                new["dir"] = 0
        new["p_abs"] = abs(s13["p"])
        new["p"] = s13["p"]
        new["ne"] = s13["ne"]
        return new

    def outputs(self, cfg):
        return {
            "pi_code": self.phase >> PH_FRAC,
            "phase": self.phase,
            "freq": self.freq,
            "lock": int(self.lock),
            "captured": int(self.captured),
            "lock_lost": int(self.lock_lost),
            "freq_at_limit": int(self.update(cfg)["at_limit"]),
        }

    def judge(self, new, cfg):
        """Window accounting, and the judgment in the last cycle of a window."""
        lost = False
        if not cfg["cdr_enable"]:
            self.clear_lock()
            return lost
        if new["ok"]:
            self.nw += 1
            self.sabs = min(self.sabs + new["p_abs"], COUNT_MAX)
            self.spd = max(-COUNT_MAX, min(self.spd + new["p"], COUNT_MAX))
            self.ne = min(self.ne + new["ne"], COUNT_MAX)
        self.lim = self.lim or new["at_limit"]
        window = cfg["lock_window"]
        if self.window_count < (1 << window) - 1:
            self.window_count += 1
            return lost
        if self.nw >= cfg["lock_min_words"]:
            pd_ok = (self.sabs >> window) <= cfg["lock_pd_thr"]
            f_ok = abs(new["freq"] - self.f_start) <= cfg["lock_freq_thr"] and not self.lim
            e_ok = self.ne <= cfg["lock_e_max"]
            good = self.captured and pd_ok and f_ok and e_ok
            sweeping = cfg["cdr_acq_enable"] and not self.captured and cfg["cdr_sweep_step"] != 0
            pull = self.spd if self.dir else -self.spd
            if sweeping:
                cap_ok = pull >= cfg["cdr_capture_thr"] << window
            else:
                cap_ok = pd_ok
            lock_count = max(cfg["lock_count"], 1)
            loss_count = max(cfg["loss_count"], 1)
            if not self.captured:
                self.capture_run = self.capture_run + 1 if cap_ok else 0
                if self.capture_run >= lock_count:
                    self.captured = True
                    self.capture_run = 0
            else:
                self.capture_run = self.capture_run + 1 if not pd_ok else 0
                if self.capture_run >= loss_count:
                    self.captured = False
                    self.capture_run = 0
            if not self.lock:
                self.lock_run = self.lock_run + 1 if good else 0
                if self.lock_run >= lock_count:
                    self.lock = True
                    self.lock_run = 0
            else:
                self.lock_run = self.lock_run + 1 if not good else 0
                if self.lock_run >= loss_count:
                    self.lock = False
                    self.lock_run = 0
                    lost = True
        self.window_count = 0
        self.nw = 0
        self.sabs = 0
        self.spd = 0
        self.ne = 0
        self.lim = False
        self.f_start = new["freq"]
        return lost

    def clock(self, word, cfg):
        """Advance every register over the rising edge at the end of this cycle."""
        if word.rst_phase_n:
            self.phase = (self.phase + self.inc) % (1 << PH_W)
        if not word.rst_n:
            return
        new = self.update(cfg)
        self.lock_lost = self.judge(new, cfg)
        self.inc = new["inc"]
        self.freq = new["freq"]
        self.dir = new["dir"]
        self.stages = [self.detect(word, cfg)] + self.stages[:2]


class Bench:
    """Drives one word per cycle and compares every output with the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CdrModel(N_LANES)
        self.cfg = make_cfg()
        self.cycle = 0
        self.last = None
        self.d_last = 0
        self.log = dut._log
        assert len(dut.cfg_i) == sum(w for _, w in CFG_FIELDS), "jw_cfg_t layout changed"
        assert len(dut.tables_i) == TABLES_W, "jw_thr_tables_t layout changed"

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.rst_phase_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await FallingEdge(self.dut.clk)
        for _ in range(3):
            await self.step(self.idle_word(rst_n=0, rst_phase_n=0))

    def idle_word(self, **kwargs):
        return Word([0] * N_LANES, [0] * N_LANES, 0, valid=False, **kwargs)

    def random_word(self, valid=True, e_span=128, **kwargs):
        d = [self.rng.randrange(4) for _ in range(N_LANES)]
        e = [self.rng.randrange(-e_span, e_span) for _ in range(N_LANES)]
        return Word(d, e, self.d_last, valid=valid, other_flags=self.rng.randrange(4), **kwargs)

    def pattern_word(self, symbols, errors, **kwargs):
        d = [symbols[i % len(symbols)] for i in range(N_LANES)]
        e = [errors[i % len(errors)] for i in range(N_LANES)]
        return Word(d, e, self.d_last, **kwargs)

    async def step(self, word, check=True):
        dut = self.dut
        dut.rst_n.value = word.rst_n
        dut.rst_phase_n.value = word.rst_phase_n
        dut.cfg_i.value = pack_cfg(self.cfg)
        dut.d_i.value = pack_lanes(word.d, 2)
        dut.e_i.value = pack_lanes(word.e, 8)
        dut.d_prev_i.value = word.d_prev
        dut.flags_i.value = word.flags()
        # the word flag sat stands for a word over the lane limit, with no lane marked
        dut.sat_lane_i.value = 0
        dut.sat_over_i.value = (word.other_flags >> 1) & 1
        dut.tables_i.value = word.tables.pack()
        self.d_last = word.d[-1]
        if not word.rst_n:
            self.model.reset_datapath()
        if not word.rst_phase_n:
            self.model.phase = 0
        await Timer(1, unit="ns")
        got = {
            "pi_code": dut.pi_code_o.value.to_unsigned(),
            "phase": dut.phase_o.value.to_unsigned(),
            "freq": dut.freq_o.value.to_signed(),
            "lock": int(dut.lock_o.value),
            "captured": int(dut.captured_o.value),
            "lock_lost": int(dut.lock_lost_o.value),
            "freq_at_limit": int(dut.freq_at_limit_o.value),
        }
        expected = self.model.outputs(self.cfg)
        if check:
            for name, value in expected.items():
                assert got[name] == value, (
                    f"cycle {self.cycle}: {name} is {got[name]}, model expects {value}")
        self.model.clock(word, self.cfg)
        self.last = got
        self.cycle += 1
        await FallingEdge(dut.clk)
        return got

    async def run(self, words):
        results = []
        for word in words:
            results.append(await self.step(word))
        return results


def alternating(bench, count, high=3, low=2, error=0, **kwargs):
    """Words of alternating symbols with a constant error, so every lane has a transition."""
    return [bench.pattern_word([high, low], [error], **kwargs) for _ in range(count)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def detector_sum_random(dut):
    """Random words with ki_shift 0, so every freq step is the detector sum P."""
    bench = Bench(dut, 101)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1, lock_e_thr=40)
    dut._log.info("driving 600 random words, P integrated exactly")
    steps = 0
    for count in range(600):
        before = bench.model.freq
        await bench.step(bench.random_word(valid=bench.rng.random() < 0.85))
        steps += int(bench.model.freq != before)
    assert steps > 300, f"only {steps} freq steps seen"
    dut._log.info("kp_shift 0: the proportional term reaches the increment")
    bench.cfg.update(cdr_kp_shift=0, cdr_ki_shift=6)
    increments = set()
    for _ in range(300):
        await bench.step(bench.random_word())
        increments.add(bench.model.inc)
    assert len(increments) > 200, f"only {len(increments)} distinct increments"
    dut._log.info("random detector words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def held_words(dut):
    """Invalid words and words with too few transitions hold freq and keep the phase moving."""
    bench = Bench(dut, 102)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=2, cdr_tr_min=12)
    dut._log.info("building up freq with positive P")
    await bench.run(alternating(bench, 10, error=-20))
    await bench.run([bench.idle_word() for _ in range(6)])
    freq = bench.model.freq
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
    """Saturated words are held with cdr_hold_sat set and drive the loop with it clear."""
    bench = Bench(dut, 111)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=2, cdr_tr_min=0, cdr_hold_sat=1)
    await bench.run(alternating(bench, 10, error=-20))
    await bench.run([bench.idle_word() for _ in range(6)])
    freq = bench.model.freq
    dut._log.info("saturated words with cdr_hold_sat set, freq %d", freq)
    for _ in range(30):
        word = bench.random_word()
        word.other_flags = 2
        got = await bench.step(word)
        assert got["freq"] == freq, f"freq moved to {got['freq']} on a saturated word"
    dut._log.info("saturated words with cdr_hold_sat clear")
    bench.cfg.update(cdr_hold_sat=0)
    moved = 0
    for _ in range(30):
        word = bench.random_word()
        word.other_flags = 2
        got = await bench.step(word)
        moved += int(got["freq"] != freq)
        freq = got["freq"]
    assert moved > 10, f"freq moved on only {moved} saturated words"
    dut._log.info("saturated words match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def increment_clamp(dut):
    """A large proportional term moves pi_code by exactly 6 steps a cycle, both ways."""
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
    """freq saturates at the limit and flags at_limit in exactly the cycles of the model."""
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
    got = await bench.run([bench.idle_word() for _ in range(3)])
    assert got[-1]["freq"] == -20000
    dut._log.info("integrator limit matches the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sweep_reversal(dut):
    """The acquisition sweep turns at the sweep limit and holds on held words."""
    bench = Bench(dut, 105)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_acq_enable=1, cdr_kp_shift=31, cdr_ki_shift=31,
                     cdr_tr_min=1, cdr_freq_limit=100000, cdr_sweep_step=5000,
                     cdr_sweep_limit=30000, lock_window=2, lock_min_words=60000)
    dut._log.info("sweeping on words with P = 0")
    freqs = []
    for count in range(120):
        word = alternating(bench, 1, high=0, low=3, error=0)[0]
        if count % 9 == 4:
            word.valid = False
        got = await bench.step(word)
        freqs.append(got["freq"])
    turns = sum(1 for a, b, c in zip(freqs, freqs[1:], freqs[2:]) if (b - a) * (c - b) < 0)
    assert max(freqs) >= 30000 and min(freqs) <= -30000, "sweep did not reach its limits"
    assert turns >= 3, f"only {turns} reversals"
    dut._log.info("sweep reversed %d times", turns)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def capture_and_lock(dut):
    """Run counters of capture and lock, an uncounted window, the error limit and loss of lock."""
    bench = Bench(dut, 106)
    await bench.start()
    window = 8
    bench.cfg.update(cdr_kp_shift=31, cdr_ki_shift=31, cdr_tr_min=1, lock_window=3,
                     lock_count=2, loss_count=3, lock_min_words=4, lock_pd_thr=100,
                     lock_freq_thr=0, lock_e_thr=24, lock_e_max=10)
    await bench.run(alternating(bench, 4, high=0, low=3))
    bench.cfg["cdr_enable"] = 1
    enable_cycle = bench.cycle
    dut._log.info("quiet words from cycle %d", enable_cycle)
    results = await bench.run(alternating(bench, 5 * window, high=0, low=3))
    captured = [r["captured"] for r in results]
    lock = [r["lock"] for r in results]
    assert captured.index(1) == 2 * window, f"captured rose at {captured.index(1)}"
    assert lock.index(1) == 4 * window, f"lock rose at {lock.index(1)}"

    dut._log.info("invalid words make uncounted windows, nothing changes")
    results = await bench.run([bench.idle_word() for _ in range(4 * window)])
    assert all(r["lock"] and r["captured"] for r in results)

    dut._log.info("noisy words lose lock after three windows")
    results = await bench.run([bench.random_word() for _ in range(5 * window)])
    lost = [r["lock_lost"] for r in results]
    assert sum(lost) == 1, "lock_lost must pulse once"
    assert not results[-1]["lock"] and not results[-1]["captured"]

    dut._log.info("large errors with P = 0 capture without lock")
    results = await bench.run(alternating(bench, 8 * window, high=0, low=3, error=100))
    assert results[-1]["captured"] and not any(r["lock"] for r in results)

    dut._log.info("counts of 0 act as 1")
    bench.cfg.update(lock_count=0, loss_count=0, lock_e_max=1 << 20)
    await bench.run(alternating(bench, 4 * window, high=0, low=3, error=100))
    assert bench.last["lock"]

    dut._log.info("one-cycle windows at the detector bound")
    bench.cfg.update(lock_window=0, lock_min_words=0, lock_pd_thr=0, lock_count=3,
                     loss_count=2, lock_freq_thr=1 << 20)
    await bench.run([bench.idle_word() for _ in range(8)])
    bench.cfg.update(cdr_enable=0)
    await bench.step(bench.idle_word())
    bench.cfg.update(cdr_enable=1)
    results = await bench.run([bench.idle_word() for _ in range(5)])
    assert [r["captured"] for r in results] == [0, 0, 0, 1, 1], "empty windows at the bound"
    bench.cfg.update(lock_pd_thr=10240)
    for error, captured in ((-20, 1), (21, 0)):
        results = await bench.run(alternating(bench, 12, error=error))
        assert results[-1]["captured"] == captured, f"|P| of {512 * abs(error)} at bound 10240"

    dut._log.info("errors exactly at lock_e_thr do not count, one-cycle windows")
    bench.cfg.update(lock_window=0, lock_min_words=1, lock_pd_thr=200, lock_count=1,
                     loss_count=1, lock_freq_thr=8, lock_e_thr=24, lock_e_max=0)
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
    """rst_n alone holds pi_code through and after the reset; both resets clear it."""
    bench = Bench(dut, 107)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=4, cdr_ki_shift=0, cdr_tr_min=1,
                     cdr_freq_limit=200000)
    await bench.run(alternating(bench, 12, error=-30))
    dut._log.info("pulsing rst_n alone at phase %#x", bench.last["phase"])
    assert bench.model.inc != 0, "phase is not moving before the reset"
    results = await bench.run([bench.random_word(rst_n=0) for _ in range(4)])
    results += await bench.run([bench.idle_word() for _ in range(6)])
    phases = {r["phase"] for r in results}
    assert len(phases) == 1, f"phase moved through the reset: {phases}"
    dut._log.info("pulsing both resets")
    got = await bench.run([bench.idle_word(rst_n=0, rst_phase_n=0) for _ in range(2)])
    assert got[-1]["phase"] == 0 and got[-1]["pi_code"] == 0
    await bench.run(alternating(bench, 10, error=-30))
    dut._log.info("resets match the model")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def table_swap_on_marked_word(dut):
    """The marked word is the first to use the staged tables; later staged changes wait."""
    bench = Bench(dut, 108)
    await bench.start()
    bench.cfg.update(cdr_enable=1, cdr_kp_shift=31, cdr_ki_shift=0, cdr_tr_min=0,
                     cdr_freq_limit=(1 << 23) - 1)
    first = Tables.from_bank(bench.rng, (-60, -20, 25, 70), 20)
    second = Tables.from_bank(bench.rng, (-40, -12, 12, 40), -32)
    dut._log.info("staged tables change ahead of the mark")
    await bench.run([bench.random_word(tables=first) for _ in range(6)])
    marked = bench.random_word(tables=first, thr_mark=True)
    old_model = CdrModel(N_LANES)
    old_model.e_last = bench.model.e_last
    p_old = old_model.detect(Word(marked.d, marked.e, marked.d_prev), bench.cfg)["p"]
    await bench.step(marked)
    p_new = bench.model.stages[0]["p"]
    assert p_new != p_old, "the marked word does not tell the tables apart"
    dut._log.info("staged tables change again without a mark")
    await bench.run([bench.random_word(tables=second) for _ in range(10)])
    dut._log.info("second mark")
    await bench.step(bench.random_word(tables=second, thr_mark=True))
    await bench.run([bench.random_word(tables=first) for _ in range(10)])
    dut._log.info("table swap matches the model")


# Ranges of the configuration changes in the random run
RANDOM_CFG = {
    "cdr_acq_enable": (0, 1), "cdr_kp_shift": (0, 8), "cdr_ki_shift": (0, 12),
    "cdr_tr_min": (0, 16), "cdr_freq_limit": (20000, 200000), "cdr_sweep_step": (0, 2000),
    "cdr_sweep_limit": (10000, 200000), "lock_window": (0, 5), "lock_count": (0, 3),
    "loss_count": (0, 3), "lock_min_words": (0, 20), "lock_pd_thr": (0, 20000),
    "lock_freq_thr": (0, 20000), "lock_e_thr": (0, 127), "lock_e_max": (0, 1000),
}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_regression(dut):
    """Random words, marks, resets and configuration changes, compared every cycle."""
    bench = Bench(dut, 109)
    rng = bench.rng
    await bench.start()
    tables = [DEFAULT_TABLES] + [
        Tables.from_bank(rng, sorted(rng.randrange(-100, 100) for _ in range(4)),
                         rng.randrange(-128, 128)) for _ in range(3)]
    staged = tables[1]
    baseline = dict(cdr_enable=1, cdr_acq_enable=1, cdr_kp_shift=3, cdr_ki_shift=8,
                    cdr_tr_min=6, cdr_freq_limit=100000, cdr_sweep_step=300,
                    cdr_sweep_limit=120000, lock_window=4, lock_count=2, loss_count=2,
                    lock_min_words=6, lock_pd_thr=3000, lock_freq_thr=3000, lock_e_max=400)
    modes = ("quiet", "quiet", "noisy", "random", "quiet", "run", "idle", "noisy")
    seen = {"lock": 0, "captured": 0, "lock_lost": 0, "freq_at_limit": 0}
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
        if rng.random() < 0.01:
            staged = rng.choice(tables)
        if mode == "quiet":
            word = bench.pattern_word([0, 3], [rng.randrange(-3, 4)], tables=staged, thr_mark=mark)
        elif mode == "run":
            word = bench.pattern_word([rng.randrange(4)], [rng.randrange(-9, 9)], tables=staged,
                                      thr_mark=mark)
        elif mode == "idle":
            word = bench.random_word(valid=False, tables=staged, thr_mark=mark)
        else:
            span = 128 if mode == "noisy" else 20
            word = bench.random_word(valid=rng.random() < 0.9, e_span=span, tables=staged,
                                     thr_mark=mark)
        if rng.random() < 0.002:
            word.rst_n = 0
        got = await bench.step(word)
        for name in seen:
            seen[name] += got[name]
    dut._log.info("cycles with lock, captured, lock_lost and at_limit: %s", seen)
    assert all(seen.values()), "the random run missed a state"
    dut._log.info("6000 random cycles match the model")


CASES = ["detector_sum_random", "held_words", "saturated_words", "increment_clamp", "integrator_limit",
         "sweep_reversal", "capture_and_lock", "datapath_reset_holds_phase", "table_swap_on_marked_word"]


@pytest.mark.parametrize("case", CASES + ["random_regression"])
def test_cdr_unit_sim(case):
    sources = simrun.read_filelist("cdr_unit.f") + [simrun.RTL / "sva" / "jw_cdr_checker.sv"]
    simrun.run("cdr/unit16", "jw_cdr", sources, "test_cdr_unit",
               parameters={"N_LANES": N_LANES}, testcase=case, seed=7)
