"""ADC-front estimator unit test"""

import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import simrun  # noqa: E402
from model.fixed import pack_lanes, unpack_lanes, wrap_signed  # noqa: E402
from model.front_est import (NAMES, EstimatorSettings, FrontEstimators, contributing, mean_removed,  # noqa: E402
                             settings, terms)

N_LANES = 16
CLOCK_PS = 2710
CTRL_W = 9
FIELD_W = {"offset": 7, "gain": 9, "skew": 8}
SELECT = {"offset": 0, "gain": 1, "skew": 2}
IDLE = {name: EstimatorSettings() for name in NAMES}
BENCH_TOP = simrun.ROOT / "dv" / "tb" / "jw_front_est_tb.sv"


def pack_cfg(fields):
    """jw_est_cfg_t: skew, gain, offset, each enable, freeze, step, dec."""
    word = 0
    for name in ("skew", "gain", "offset"):
        enable, freeze, step, dec = fields[name]
        word = (word << CTRL_W) | (enable << 8) | (freeze << 7) | (step << 4) | dec
    return word


class Word:
    """Inputs of one cycle: the S10 word and the fields that the word before it meets."""

    def __init__(self, n, fields=None, d=None, e=None, valid=0, sat=None, captured=0, limit=0, write=None):
        self.d = np.zeros(n, dtype=np.int64) if d is None else d
        self.e = np.zeros(n, dtype=np.int64) if e is None else e
        self.valid = valid
        self.sat = np.zeros(n, dtype=bool) if sat is None else sat
        self.fields = fields or {name: (0, 0, 0, 0) for name in NAMES}
        self.captured = captured
        self.limit = limit
        self.write = write


class EstBench:
    """Drives S10 words into jw_front_est and checks the lane values of jw_adc_front against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.N_LANES.value)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.checked = 0
        self.applied = {name: 0 for name in NAMES}
        self.port_sums = []
        self.reset_model()

    def reset_model(self):
        n = self.n
        self.model = FrontEstimators(n)
        self.words = deque([Word(n)] * 2)
        self.pending = deque([(IDLE, None, None)] * 2)

    def drive(self, rst_n, word):
        dut = self.dut
        dut.rst_n.value = rst_n
        dut.d_i.value = pack_lanes(word.d, 2)
        dut.e_i.value = pack_lanes(word.e, 8)
        dut.valid_i.value = int(word.valid)
        dut.sat_lane_i.value = pack_lanes(word.sat.astype(np.int64), 1)
        dut.cfg_i.value = pack_cfg(word.fields)
        dut.captured_i.value = int(word.captured)
        dut.sat_limit_i.value = word.limit
        name, lane, value = word.write if word.write else ("offset", 0, 0)
        dut.lane_wr_i.value = int(word.write is not None)
        dut.lane_sel_i.value = SELECT.get(name, 3)
        dut.lane_index_i.value = lane
        dut.lane_wdata_i.value = value

    def step(self, word):
        """Advance the model over the end of the cycle whose inputs are word."""
        n = self.n
        before, current = self.words

        # update of the word three cycles back, then the software write of this cycle
        found, updates, apply = self.pending.popleft()
        if apply is not None:
            self.model.update(updates, found, apply)
            for name in NAMES:
                self.applied[name] += int(bool(apply[name]))
        if word.write:
            name, lane, value = word.write
            if name in FIELD_W and lane < n:
                value &= (1 << FIELD_W[name]) - 1
                self.model.write(name, lane, value if name == "gain" else wrap_signed(value, FIELD_W[name]))

        # decimation of the word two cycles back
        found, updates, _ = self.pending[0]
        self.pending[0] = (found, updates, self.model.decimate(found))

        # terms and fields of the word one cycle back, with this word after it
        lane_terms = terms(current.d, current.e, before.d[-1], word.d[0])
        lanes = contributing(current.sat, before.sat[-1], word.sat[0])
        fields = settings(word.fields, current.valid, before.valid, word.valid, word.captured,
                          int(current.sat.sum()), word.limit, lanes)
        updates = {name: mean_removed(lane_terms[name], lanes[name]) for name in NAMES}
        self.pending.append((fields, updates, None))
        self.words = deque([current, word])

    def check(self):
        dut = self.dut
        n = self.n
        offset = unpack_lanes(dut.offset_o.value.to_unsigned(), 7, n)
        gain = unpack_lanes(dut.gain_o.value.to_unsigned(), 9, n, signed=False)
        skew = unpack_lanes(dut.skew_o.value.to_unsigned(), 8, n)
        port = unpack_lanes(dut.skew_est_o.value.to_unsigned(), 8, n)
        model = self.model
        for label, seen, expected in (("OFFSET", offset, model.value("offset")), ("GAIN", gain, model.value("gain")),
                                      ("SKEW", skew, model.value("skew")), ("adc_skew_est", port, model.skew_est)):
            assert np.array_equal(seen, expected), f"cycle {self.cycle}: {label} {seen} expected {expected}"
        self.port_sums.append(int(port.sum()))
        self.checked += 1

    async def cycle_once(self, rst_n, word):
        await FallingEdge(self.dut.clk)
        self.check()
        self.drive(rst_n, word)
        if rst_n:
            self.step(word)
        else:
            self.reset_model()
        self.cycle += 1

    def random_word(self, fields, bias, captured_rate=0.97, sat_rate=0.02, valid_rate=0.9, write_rate=0.0):
        rng = self.rng
        n = self.n
        e = rng.integers(-3, 4, n) + bias
        e[rng.random(n) < 0.2] = 0
        sat = rng.random(n) < sat_rate
        write = None
        if rng.random() < write_rate:
            name = str(rng.choice(["offset", "gain", "skew", "none"]))
            lane = int(rng.integers(0, n + 2 if rng.random() < 0.1 else n))
            write = (name, lane, int(rng.integers(0, 512)))
        return Word(n, fields, d=rng.integers(0, 4, n), e=e, valid=int(rng.random() < valid_rate), sat=sat,
                    captured=int(rng.random() < captured_rate), limit=int(rng.integers(0, 4)), write=write)

    def random_fields(self):
        rng = self.rng
        return {name: (int(rng.random() < 0.85), int(rng.random() < 0.1), int(rng.integers(0, 8)),
                       int(rng.choice([0, 0, 1, 2, 3, 6]))) for name in NAMES}


async def start(dut, seed):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    bench = EstBench(dut, seed)
    for _ in range(3):
        await bench.cycle_once(0, Word(bench.n))
    return bench


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def est_random(dut):
    """Random words, marks, fields and lane writes, with a reset in mid-traffic, against the model."""
    bench = await start(dut, 41)
    n = bench.n
    bias = bench.rng.integers(-2, 3, n)
    phases = [(0.97, 0.02), (0.7, 0.0), (1.0, 0.15), (0.95, 0.3)]
    for phase, (captured_rate, sat_rate) in enumerate(phases):
        fields = bench.random_fields()
        for cycle in range(1500):
            if cycle % 100 == 99:
                fields = bench.random_fields()
            await bench.cycle_once(1, bench.random_word(fields, bias, captured_rate, sat_rate, write_rate=0.05))
        dut._log.info("phase %d at cycle %d: %d cycles checked, words taken %s", phase, bench.cycle, bench.checked,
                      bench.applied)
        if phase == 1:
            dut._log.info("reset in mid-traffic")
            for _ in range(3):
                await bench.cycle_once(0, bench.random_word(fields, bias))
    assert min(bench.applied.values()) > 300, f"too few words taken: {bench.applied}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def est_marked_neighbours(dut):
    """A lane after a marked lane adds nothing, and a word without two contributing lanes is not counted."""
    bench = await start(dut, 42)
    n = bench.n
    fields = {name: (1, 0, 7, 1) for name in NAMES}

    # every other lane marked, so that no lane contributes to any estimator
    sparse = np.zeros(n, dtype=bool)
    sparse[::2] = True
    counts = {name: bench.model.count[name] for name in NAMES}
    values = {name: bench.model.value(name).copy() for name in NAMES}
    for _ in range(200):
        word = bench.random_word(fields, np.full(n, 3), captured_rate=1.0, valid_rate=1.0)
        word.sat, word.limit = sparse.copy(), n
        await bench.cycle_once(1, word)
    held = all(bench.model.count[name] == counts[name] for name in NAMES)
    still = all(np.array_equal(bench.model.value(name), values[name]) for name in NAMES)

    # one marked lane: the lane after it holds while the others move
    single = np.zeros(n, dtype=bool)
    single[5] = True
    start_offset = bench.model.value("offset").copy()
    for _ in range(300):
        word = bench.random_word(fields, np.where(np.arange(n) % 3 == 0, 4, -1), captured_rate=1.0,
                                 valid_rate=1.0)
        word.sat, word.limit = single.copy(), n
        await bench.cycle_once(1, word)
    moved = bench.model.value("offset") != start_offset
    dut._log.info("alternate marks: counters held %s, values held %s; one marked lane 5: offset lanes moved %s",
                  held, still, np.nonzero(moved)[0].tolist())
    assert held and still, "a word without contributing lanes was counted or applied"
    assert not moved[5] and not moved[6] and moved.sum() >= n // 2


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def est_skew_window_length(dut):
    """The estimate of a steady skew term is the same for a short and a long window."""
    bench = await start(dut, 43)
    n = bench.n
    late = np.arange(n) % 4 == 1

    def skewed_word(fields):
        # the error follows the local slope on the late lanes and is random elsewhere
        word = bench.random_word(fields, np.zeros(n, dtype=np.int64), captured_rate=1.0, sat_rate=0.0,
                                 valid_rate=1.0)
        previous = np.concatenate([[bench.words[1].d[-1]], word.d[:-1]])
        following = np.concatenate([word.d[1:], [word.d[0]]])
        slope = np.sign(following - previous)
        word.e = np.where(late, 5 * slope, word.e)
        return word

    estimates = {}
    for dec in (4, 10):
        fields = {"offset": (0, 0, 0, 0), "gain": (0, 0, 0, 0), "skew": (1, 0, 0, dec)}
        for _ in range(4 * (1 << dec) + 20):
            await bench.cycle_once(1, skewed_word(fields))
        estimates[dec] = bench.model.value("skew").copy()
    dut._log.info("SKEW with a window of 16 words %s", estimates[4].tolist())
    dut._log.info("SKEW with a window of 1,024 words %s", estimates[10].tolist())
    short, long = estimates[4][late].mean(), estimates[10][late].mean()
    assert short > 4 and abs(long - short) <= 0.3 * short, f"window means differ: {short:.1f} and {long:.1f}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def est_skew_common_drift(dut):
    """Over a long run the exported estimates integrate to no common trim, because remainders carry."""
    bench = await start(dut, 44)
    n = bench.n
    dec = 3
    fields = {"offset": (0, 0, 0, 0), "gain": (0, 0, 0, 0), "skew": (1, 0, 0, dec)}
    bench.port_sums = []
    cycles = 24_000
    for cycle in range(cycles):
        await bench.cycle_once(1, bench.random_word(fields, np.zeros(n, dtype=np.int64), captured_rate=1.0,
                                                    sat_rate=0.0, valid_rate=1.0))
        if cycle % 6000 == 5999:
            dut._log.info("cycle %d: common trim integrated from adc_skew_est %d LSB cycles", bench.cycle,
                          sum(bench.port_sums))

    # an integrating trim moves the lanes together by the sum over cycles and lanes of adc_skew_est
    integral = np.cumsum(bench.port_sums)
    bound = 2 * n * (1 << dec)
    dut._log.info("common trim over %d cycles: largest %d LSB cycles (bound %d), last %d", cycles,
                  int(np.max(np.abs(integral))), bound, int(integral[-1]))
    assert np.max(np.abs(integral)) <= bound, "the common part of the estimates random-walks"


def test_front_est_sim():
    simrun.run(f"front/front_est_{N_LANES}", "jw_front_est_tb", simrun.read_filelist("front_est_unit.f") + [BENCH_TOP],
               "test_front_est", parameters={"N_LANES": N_LANES})


# Three lane groups, so that the group sums of the word pass through an adder tree
def test_front_est_wide_sim():
    simrun.run("front/front_est_48", "jw_front_est_tb", simrun.read_filelist("front_est_unit.f") + [BENCH_TOP],
               "test_front_est", parameters={"N_LANES": 48}, testcase="est_random")
