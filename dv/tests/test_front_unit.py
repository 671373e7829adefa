"""ADC front, AGC and baseline, and level table unit tests."""

import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import simrun  # noqa: E402
from model.fixed import BL_ACC_W, CNT_W, wrap_signed, pack_lanes, unpack_lanes  # noqa: E402
from model.front import Agc, baseline_update, correct, full_scale, subtract_baseline  # noqa: E402
from model.tables import ThrBank, make_tables, pack_flags, pack_tables, unpack_flags  # noqa: E402

N_LANES = 16
CLOCK_PS = 2710
ADC_W = 6
XC_W = 9
X_W = 7
E_W = 8
SKEW_W = 8
AGC_CODE_RESET = 32
SEL_OFFSET, SEL_GAIN, SEL_SKEW = 0, 1, 2
FIELD_W = {SEL_OFFSET: 7, SEL_GAIN: 9, SEL_SKEW: 8}
FIELD_RESET = {SEL_OFFSET: 0, SEL_GAIN: 256, SEL_SKEW: 0}

# Lane reads return data two cycles after the request
READ_LATENCY = 2
# Word m is added to the ADC saturation counter at the end of cycle t_m + 3, two cycles after S1
SAT_COUNT_DELAY = 2
# The AGC takes the S3 word at the end of t_m + 5, the baseline the S10 word at the end of t_m + 12
AGC_DELAY = 2
BL_DELAY = 2
# Staged tables follow the staging bank within this many cycles
TABLE_SETTLE = 3

# jw_cfg_t fields from the most significant end
CFG_FIELDS = [
    ("agc_enable", 1), ("agc_freeze", 1), ("agc_hold_sat", 1), ("agc_window", 4), ("agc_step", 3),
    ("agc_target", 6), ("agc_tolerance", 6), ("agc_overload_run", 16), ("bl_enable", 1), ("bl_freeze", 1),
    ("bl_hold_sat", 1), ("bl_shift", 4), ("sat_lane_limit", 9), ("cdr_enable", 1), ("cdr_acq_enable", 1), ("cdr_hold_sat", 1),
    ("cdr_kp_shift", 5), ("cdr_ki_shift", 5), ("cdr_acq_ki_shift", 5), ("cdr_acq_kp_gain", 3),
    ("cdr_acq_kp_shift", 3), ("cdr_kp_gain", 3), ("cdr_tr_min", 8), ("cdr_freq_limit", 23),
    ("fd_m_shift", 3), ("fd_last_gear", 3), ("fd_window", 4), ("fd_mean_shift", 3), ("fd_gain", 5),
    ("fd_shift", 4), ("fd_hyst", 16), ("fd_gear_turns", 4), ("fd_capture_count", 4), ("fd_q_frac", 4),
    ("fd_slew_cycles", 4), ("fd_q_floor", 8), ("form_count", 8),
    ("capture_timeout", 8), ("relock_timeout", 8), ("lock_window", 5), ("lock_count", 8),
    ("loss_count", 8), ("lock_clip_shift", 5), ("lock_min_words", 16), ("lock_freq_thr", 24),
    ("lock_e_thr", 7), ("lock_e_max", 24), ("precode_enable", 1), ("prbs_gen_enable", 1),
    ("prbs_chk_enable", 1), ("prbs_los_thr", 9),
]
CFG_RESET = {"agc_hold_sat": 1, "agc_window": 4, "agc_step": 1, "agc_target": 32,
             "agc_tolerance": 2, "agc_overload_run": 2048, "bl_hold_sat": 1, "bl_shift": 4}


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def pack_cmd(clear_adc_sat=0, agc_code_write=0, agc_code_value=0):
    """jw_cmd_t: five clear bits, the code write bit, then the 6-bit code."""
    return (int(clear_adc_sat) << 11) | (int(agc_code_write) << 6) | (int(agc_code_value) & 0x3F)


def pack_bank(bank):
    """jw_thr_bank_t: levels 3..0, offsets 2..0, alpha, tau, manual."""
    word = 0
    for a in (3, 2, 1, 0):
        word = (word << 8) | (bank.level[a] & 0xFF)
    for j in (2, 1, 0):
        word = (word << 8) | (bank.toff[j] & 0xFF)
    word = (word << 6) | (bank.alpha & 0x3F)
    word = (word << 8) | (bank.tau & 0xFF)
    return (word << 1) | (bank.manual & 1)


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())


class FrontBench:
    """Drives jw_adc_front cycle by cycle and predicts every output from the specification."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.N_LANES.value)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.checks = {"xc": 0, "read": 0, "count": 0}
        self.reads = {}
        self.reset_state()

    def reset_state(self):
        n = self.n
        self.lanes = {SEL_OFFSET: np.zeros(n, dtype=np.int64),
                      SEL_GAIN: np.full(n, 256, dtype=np.int64),
                      SEL_SKEW: np.zeros(n, dtype=np.int64)}
        self.s1_data = np.zeros(n, dtype=np.int64)
        self.s1_flags = (0, 0, 0)
        self.xc = np.zeros(n, dtype=np.int64)
        self.xc_flags = 0
        self.count = 0
        self.count_pipe = deque([(0, 0)] * SAT_COUNT_DELAY)
        self.reads = {}

    @staticmethod
    def idle_inputs(n):
        return {"rst_n": 1, "adc_valid": 0, "adc_data": np.zeros(n, dtype=np.int64),
                "tap_swap": 0, "thr_swap": 0, "wr": 0, "rd": 0, "sel": 0, "index": 0,
                "wdata": 0, "clear": 0}

    def field(self, sel, index):
        if sel not in self.lanes or index >= self.n:
            return 0
        return int(self.lanes[sel][index]) & ((1 << FIELD_W[sel]) - 1)

    def check(self):
        dut = self.dut
        xc = unpack_lanes(dut.xc_o.value.to_unsigned(), XC_W, self.n)
        assert np.array_equal(xc, self.xc), f"cycle {self.cycle}: xc {xc} expected {self.xc}"
        flags = dut.xc_flags_o.value.to_unsigned()
        assert flags == self.xc_flags, f"cycle {self.cycle}: xc flags {flags:04b}"
        # The estimator inputs stay idle, so no word is taken and adc_skew_est stays 0.
        skew = unpack_lanes(dut.skew_o.value.to_unsigned(), SKEW_W, self.n)
        assert not np.any(skew), f"cycle {self.cycle}: skew_o {skew} without a word taken"
        count = dut.sat_count_o.value.to_unsigned()
        assert count == self.count, f"cycle {self.cycle}: sat count {count} expected {self.count}"
        self.checks["xc"] += 1
        self.checks["count"] += 1
        if self.cycle in self.reads:
            data = dut.lane_rdata_o.value.to_unsigned()
            expected = self.reads.pop(self.cycle)
            assert data == expected, f"cycle {self.cycle}: lane read {data} expected {expected}"
            self.checks["read"] += 1

    def drive(self, inputs):
        dut = self.dut
        dut.rst_n.value = inputs["rst_n"]
        dut.adc_valid_i.value = inputs["adc_valid"]
        dut.adc_data_i.value = pack_lanes(inputs["adc_data"], ADC_W)
        dut.tap_swap_i.value = inputs["tap_swap"]
        dut.thr_swap_i.value = inputs["thr_swap"]
        dut.lane_wr_i.value = inputs["wr"]
        dut.lane_rd_i.value = inputs["rd"]
        dut.lane_sel_i.value = inputs["sel"]
        dut.lane_index_i.value = inputs["index"]
        dut.lane_wdata_i.value = inputs["wdata"]
        dut.clear_sat_i.value = inputs["clear"]
        dut.est_step_i.value = 0
        dut.est_term_i.value = 0

    def step(self, inputs):
        """Advance the prediction over the end of the current cycle."""
        if not inputs["rst_n"]:
            self.reset_state()
            return

        # Correct the S1 word with the lane values of this cycle
        valid, tap_mark, thr_mark = self.s1_flags
        rails = full_scale(self.s1_data)
        xc_next = correct(self.s1_data, self.lanes[SEL_OFFSET], self.lanes[SEL_GAIN])
        flags_next = pack_flags(valid, int(rails.any()), tap_mark, thr_mark)

        # Count full-scale samples
        self.count_pipe.append((valid, int(rails.sum())))
        count_valid, count_add = self.count_pipe.popleft()
        if inputs["clear"]:
            self.count = 0
        elif count_valid:
            self.count = min(self.count + count_add, (1 << CNT_W) - 1)

        # Lane read and write
        if inputs["rd"]:
            self.reads[self.cycle + READ_LATENCY] = self.field(inputs["sel"], inputs["index"])
        if inputs["wr"] and inputs["sel"] in self.lanes and inputs["index"] < self.n:
            width = FIELD_W[inputs["sel"]]
            value = inputs["wdata"] & ((1 << width) - 1)
            if inputs["sel"] != SEL_GAIN:
                value = wrap_signed(value, width)
            self.lanes[inputs["sel"]][inputs["index"]] = value

        # Load S1
        if inputs["adc_valid"]:
            self.s1_data = np.array(inputs["adc_data"], dtype=np.int64)
        self.s1_flags = (inputs["adc_valid"], inputs["tap_swap"], inputs["thr_swap"])
        self.xc = xc_next
        self.xc_flags = flags_next

    async def cycle_once(self, inputs):
        await FallingEdge(self.dut.clk)
        self.check()
        self.drive(inputs)
        self.step(inputs)
        self.cycle += 1

    def random_inputs(self, rail_rate, access_rate):
        rng = self.rng
        n = self.n
        inputs = self.idle_inputs(n)
        inputs["adc_valid"] = int(rng.random() < 0.85)
        data = rng.integers(-31, 31, n)
        rails = rng.random(n) < rail_rate
        data[rails] = rng.choice([-32, 31], int(rails.sum()))
        inputs["adc_data"] = data
        inputs["tap_swap"] = int(rng.random() < 0.05)
        inputs["thr_swap"] = int(rng.random() < 0.05)
        inputs["clear"] = int(rng.random() < 0.02)
        if rng.random() < access_rate:
            inputs["wr"] = 1
            inputs["sel"] = int(rng.choice([0, 1, 2, 3], p=[0.35, 0.35, 0.25, 0.05]))
            inputs["index"] = int(rng.integers(0, n + 2 if rng.random() < 0.1 else n))
            special = {SEL_OFFSET: [0x40, 0x3F, 0], SEL_GAIN: [0, 511, 256],
                       SEL_SKEW: [0x80, 0x7F, 0]}
            if inputs["sel"] in special and rng.random() < 0.4:
                inputs["wdata"] = int(rng.choice(special[inputs["sel"]]))
            else:
                inputs["wdata"] = int(rng.integers(0, 512))
        if rng.random() < access_rate:
            inputs["rd"] = 1
            inputs["sel"] = inputs["sel"] if inputs["wr"] else int(rng.integers(0, 4))
            inputs["index"] = inputs["index"] if inputs["wr"] else int(rng.integers(0, n))
        return inputs

    async def reset(self, cycles=3):
        for _ in range(cycles):
            inputs = self.idle_inputs(self.n)
            inputs["rst_n"] = 0
            inputs["adc_valid"] = 1
            inputs["adc_data"] = self.rng.integers(-32, 32, self.n)
            await self.cycle_once(inputs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def adc_front_random(dut):
    """Random samples, lane values, swaps, reads and clears, with a reset in mid-traffic."""
    start_clock(dut)
    bench = FrontBench(dut, seed=11)
    dut.rst_n.value = 0
    await bench.reset(4)
    phases = [(0.0, 0.3), (0.05, 0.2), (0.4, 0.1), (0.02, 0.5)]
    for phase, (rail_rate, access_rate) in enumerate(phases):
        for _ in range(1500):
            await bench.cycle_once(bench.random_inputs(rail_rate, access_rate))
        dut._log.info("phase %d done at cycle %d, checks %s", phase, bench.cycle, bench.checks)
        if phase == 1:
            dut._log.info("reset in mid-traffic")
            await bench.reset(3)
    assert bench.checks["read"] > 300, "too few lane reads checked"
    assert bench.count > 0, "no full-scale sample counted"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def adc_front_lane_access(dut):
    """Write, read and use of one lane value around the cycle of the write."""
    start_clock(dut)
    bench = FrontBench(dut, seed=12)
    dut.rst_n.value = 0
    await bench.reset(3)
    n = bench.n

    # Read every reset value
    for sel in (SEL_OFFSET, SEL_GAIN, SEL_SKEW):
        for index in range(n):
            inputs = bench.idle_inputs(n)
            inputs.update(rd=1, sel=sel, index=index)
            await bench.cycle_once(inputs)
            assert bench.reads[bench.cycle - 1 + READ_LATENCY] == FIELD_RESET[sel]

    # Write a gain while a valid word sits in S1, read it in the same and the next cycle
    samples = np.full(n, 10, dtype=np.int64)
    word = bench.idle_inputs(n)
    word.update(adc_valid=1, adc_data=samples)
    await bench.cycle_once(word)
    write = bench.idle_inputs(n)
    write.update(wr=1, rd=1, sel=SEL_GAIN, index=5, wdata=128, adc_valid=1, adc_data=samples)
    await bench.cycle_once(write)
    read = bench.idle_inputs(n)
    read.update(rd=1, sel=SEL_GAIN, index=5, adc_valid=1, adc_data=samples)
    await bench.cycle_once(read)
    xc_old_gain = int(unpack_lanes(dut.xc_o.value.to_unsigned(), XC_W, n)[5])
    observed = []
    for _ in range(3):
        await bench.cycle_once(bench.idle_inputs(n))
        xc = unpack_lanes(dut.xc_o.value.to_unsigned(), XC_W, n)
        observed.append((int(xc[5]), int(xc[4]), dut.lane_rdata_o.value.to_unsigned()))
    dut._log.info("lane 5 xc, lane 4 xc and read data after the write: %s", observed)

    # S2 of the write cycle uses the old gain, reads give the old then the new value
    assert xc_old_gain == 20 and observed[0][0] == 10 and observed[0][1] == 20
    assert observed[0][2] == 256 and observed[1][2] == 128
    assert bench.reads == {}, "a read was not checked"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def adc_front_sat_rail(dut):
    """The saturation counter stops at its rail and a clear in an increment cycle wins."""
    start_clock(dut)
    bench = FrontBench(dut, seed=13)
    n = bench.n
    dut.rst_n.value = 0
    await bench.reset(3)

    # Preload the counter near its rail as reset ends
    await FallingEdge(dut.clk)
    bench.check()
    near_rail = (1 << CNT_W) - 3 * n
    inputs = bench.idle_inputs(n)
    bench.drive(inputs)
    dut.sat_count_q.value = near_rail
    bench.step(inputs)
    bench.count = near_rail
    bench.cycle += 1

    # Drive words of full-scale samples past the rail
    rails = np.where(np.arange(n) % 2 == 0, 31, -32)
    for _ in range(10):
        inputs = bench.idle_inputs(n)
        inputs.update(adc_valid=1, adc_data=rails)
        await bench.cycle_once(inputs)
    assert bench.count == (1 << CNT_W) - 1, "prediction did not reach the rail"
    await bench.cycle_once(bench.idle_inputs(n))
    assert dut.sat_count_o.value.to_unsigned() == (1 << CNT_W) - 1

    # Clear in the cycle of an increment
    for cycle in range(6):
        inputs = bench.idle_inputs(n)
        inputs.update(adc_valid=1, adc_data=rails, clear=int(cycle == 4))
        await bench.cycle_once(inputs)
    for _ in range(4):
        await bench.cycle_once(bench.idle_inputs(n))
    dut._log.info("counter after clear %d", bench.count)

    # Words driven in cycles 2 to 5 land after the clear, the word of cycle 1 lands with it
    assert bench.count == 4 * n, "the clear did not drop exactly the increment of its cycle"


class AgcBench:
    """Drives jw_agc_baseline cycle by cycle and predicts every output from the specification."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.N_LANES.value)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.checks = 0
        self.steps = {"up": 0, "down": 0, "write": 0}
        self.bl_rails = set()
        cfg_width = sum(width for _, width in CFG_FIELDS)
        assert len(dut.cfg_i.value) == cfg_width, "jw_cfg_t layout changed"
        self.reset_state()

    def reset_state(self):
        n = self.n
        self.x = np.zeros(n, dtype=np.int64)
        self.x_flags = 0
        self.bl = 0
        self.agc = Agc(AGC_CODE_RESET)
        self.amplitude_pipe = deque([(0, 0, 0)] * AGC_DELAY)
        self.error_pipe = deque([(0, 0, 0)] * BL_DELAY)
        self.last_mark = False

    def idle_inputs(self):
        n = self.n
        return {"rst_n": 1, "cfg": dict(CFG_RESET), "clear": 0, "code_write": 0, "code": 0,
                "xc": np.zeros(n, dtype=np.int64), "xc_flags": 0,
                "e": np.zeros(n, dtype=np.int64), "e_flags": 0, "sat_lane": np.zeros(n, dtype=bool)}

    def check(self):
        dut = self.dut
        x = unpack_lanes(dut.x_o.value.to_unsigned(), X_W, self.n)
        assert np.array_equal(x, self.x), f"cycle {self.cycle}: x {x} expected {self.x}"
        flags = dut.x_flags_o.value.to_unsigned()
        assert flags == self.x_flags, f"cycle {self.cycle}: x flags {flags:04b}"
        code = dut.agc_code_o.value.to_unsigned()
        assert code == self.agc.code, f"cycle {self.cycle}: AGC code {code}"
        bl = dut.bl_value_o.value.to_signed()
        assert bl == self.bl, f"cycle {self.cycle}: baseline {bl} expected {self.bl}"
        self.checks += 1

    def drive(self, inputs):
        dut = self.dut
        dut.rst_n.value = inputs["rst_n"]
        dut.cfg_i.value = pack_fields(CFG_FIELDS, inputs["cfg"])
        dut.cmd_i.value = pack_cmd(inputs["clear"], inputs["code_write"], inputs["code"])
        dut.xc_i.value = pack_lanes(inputs["xc"], XC_W)
        dut.xc_flags_i.value = inputs["xc_flags"]
        dut.e_i.value = pack_lanes(inputs["e"], E_W)
        dut.e_flags_i.value = inputs["e_flags"]
        # map the word flag onto the lane marks: one full-scale lane against a limit of 0, and the
        # over-limit bit of the error word
        dut.xc_fs_i.value = unpack_flags(inputs["xc_flags"])["sat"]
        dut.sat_lane_i.value = pack_lanes(inputs["sat_lane"].astype(np.int64), 1)
        dut.sat_over_i.value = unpack_flags(inputs["e_flags"])["sat"]

    def step(self, inputs):
        if not inputs["rst_n"]:
            self.reset_state()
            return
        cfg = inputs["cfg"]

        # AGC on the S3 word of two cycles ago
        flags = unpack_flags(self.x_flags)
        self.amplitude_pipe.append((flags["valid"], flags["sat"], int(np.abs(self.x).sum())))
        valid, sat, amplitude = self.amplitude_pipe.popleft()
        running = valid and cfg.get("agc_enable", 0) and not cfg.get("agc_freeze", 0)
        clipping = cfg.get("agc_hold_sat", 0) and sat
        code = self.agc.code
        self.agc.update(amplitude, cfg.get("agc_enable", 0), running and not clipping, cfg.get("agc_window", 0),
                        cfg.get("agc_target", 0), cfg.get("agc_tolerance", 0),
                        cfg.get("agc_step", 0), self.n, clipped=bool(running and clipping),
                        overload_run=cfg.get("agc_overload_run", 0))
        if self.agc.code > code:
            self.steps["up"] += 1
        elif self.agc.code < code:
            self.steps["down"] += 1
        if inputs["code_write"]:
            self.agc.write_code(inputs["code"])
            self.steps["write"] += 1

        # Baseline on the S10 word of two cycles ago, without a lane whose own or previous mark is set
        flags = unpack_flags(inputs["e_flags"])
        marks = np.asarray(inputs["sat_lane"], dtype=bool)
        kept = ~marks & ~np.concatenate([[self.last_mark], marks[:-1]])
        self.last_mark = bool(marks[-1])
        self.error_pipe.append((flags["valid"], flags["sat"], int(np.sum(inputs["e"][kept]))))
        valid, sat, error_sum = self.error_pipe.popleft()
        considered = (valid and cfg.get("bl_enable", 0) and not cfg.get("bl_freeze", 0)
                      and not (cfg.get("bl_hold_sat", 0) and sat))
        bl_now = self.bl
        self.bl = int(baseline_update(self.bl, error_sum, cfg.get("bl_enable", 0), considered,
                                      cfg.get("bl_shift", 0)))
        if abs(self.bl) >= (1 << (BL_ACC_W - 1)) - 1:
            self.bl_rails.add(int(np.sign(self.bl)))

        # S3 uses the baseline of this cycle
        self.x = np.asarray(subtract_baseline(inputs["xc"], bl_now, cfg.get("bl_enable", 0)),
                            dtype=np.int64)
        self.x_flags = inputs["xc_flags"]

    async def cycle_once(self, inputs):
        await FallingEdge(self.dut.clk)
        self.check()
        self.drive(inputs)
        self.step(inputs)
        self.cycle += 1

    async def reset(self, cycles=3):
        for _ in range(cycles):
            inputs = self.idle_inputs()
            inputs["rst_n"] = 0
            inputs["xc_flags"] = pack_flags(valid=1)
            await self.cycle_once(inputs)

    def random_cfg(self):
        rng = self.rng
        cfg = dict(CFG_RESET)
        wide_band = rng.random() < 0.2
        cfg.update(agc_enable=int(rng.random() < 0.9), agc_freeze=int(rng.random() < 0.1),
                   agc_hold_sat=int(rng.random() < 0.5),
                   agc_window=int(rng.choice([0, 1, 2, 3, 5])),
                   agc_step=int(rng.integers(0, 8)), agc_target=int(rng.integers(0, 64)),
                   agc_tolerance=int(rng.integers(0, 64 if wide_band else 6)),
                   bl_enable=int(rng.random() < 0.9), bl_freeze=int(rng.random() < 0.1),
                   bl_hold_sat=int(rng.random() < 0.5), bl_shift=int(rng.integers(0, 16)),
                   cdr_enable=1, lock_e_max=0xABCDEF, prbs_los_thr=0x1FF)

        # short overload runs, so that settled clip runs also step the gain
        cfg.update(agc_overload_run=int(rng.choice([0, 3, 20, 2048])))
        return cfg

    def random_word(self, amplitude, error_bias, error_spread):
        rng = self.rng
        n = self.n
        inputs = self.idle_inputs()
        xc = np.clip(np.rint(rng.normal(0, amplitude, n)), -256, 255).astype(np.int64)
        edges = rng.random(n) < 0.02
        xc[edges] = rng.choice([-256, 255], int(edges.sum()))
        inputs["xc"] = xc
        inputs["xc_flags"] = pack_flags(valid=int(rng.random() < 0.9),
                                        sat=int(rng.random() < 0.1),
                                        tap_mark=int(rng.random() < 0.05),
                                        thr_mark=int(rng.random() < 0.05))
        e = np.clip(np.rint(rng.normal(error_bias, error_spread, n)), -128, 127).astype(np.int64)
        inputs["e"] = e
        inputs["e_flags"] = pack_flags(valid=int(rng.random() < 0.9), sat=int(rng.random() < 0.1))
        inputs["sat_lane"] = rng.random(n) < rng.choice([0.0, 0.05, 0.3])
        return inputs


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def agc_baseline_random(dut):
    """Random words, loop settings and code writes, with a reset in mid-traffic."""
    start_clock(dut)
    bench = AgcBench(dut, seed=21)
    dut.rst_n.value = 0
    await bench.reset(3)
    rng = bench.rng
    for phase in range(60):
        cfg = bench.random_cfg()
        amplitude = float(rng.choice([2, 8, 20, 35, 60, 120]))
        length = int(rng.integers(30, 150))
        if phase % 10 == 9:
            error_bias, error_spread, length = 127 * (1 - 2 * (phase % 20 == 19)), 1, 700
            cfg.update(bl_enable=1, bl_freeze=0, bl_hold_sat=0, bl_shift=0)
        else:
            error_bias, error_spread = float(rng.normal(0, 40)), float(rng.choice([1, 10, 40]))
        for _ in range(length):
            inputs = bench.random_word(amplitude, error_bias, error_spread)
            inputs["cfg"] = dict(cfg)
            if rng.random() < 0.01:
                inputs["cfg"] = bench.random_cfg()
            if rng.random() < 0.01:
                inputs["code_write"], inputs["code"] = 1, int(rng.integers(0, 64))
            await bench.cycle_once(inputs)
        if phase == 30:
            dut._log.info("reset in mid-traffic")
            await bench.reset(3)
        if phase % 10 == 9:
            dut._log.info("phase %d at cycle %d: code %d, B %d, steps %s", phase, bench.cycle,
                          bench.agc.code, bench.bl, bench.steps)
    assert bench.steps["up"] > 20 and bench.steps["down"] > 20, f"AGC rarely stepped: {bench.steps}"
    assert bench.bl_rails == {-1, 1}, "the baseline did not reach both rails"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def agc_baseline_clipping_run(dut):
    """Runs of clipped words step the gain down; considered words restart a run, invalid and frozen words do not."""
    start_clock(dut)
    bench = AgcBench(dut, seed=23)
    dut.rst_n.value = 0
    await bench.reset(3)
    cfg = dict(CFG_RESET, agc_enable=1, agc_window=2, agc_step=1, agc_target=20, agc_tolerance=2)

    # c clipped, v considered, i invalid and clipped, f frozen and clipped, w clipped with a code write,
    # x disabled, which lets clip runs step again after a closed window
    pattern = "c" * 24 + "cccv" * 6 + "x" + "ccic" * 6 + "cfcfcf" * 3 + "w" * 8 + "c" * 40 + "v" * 12 + "c" * 3 + "v"
    for kind in pattern:
        inputs = bench.idle_inputs()
        inputs["cfg"] = dict(cfg, agc_freeze=int(kind == "f"), agc_enable=int(kind != "x"))
        inputs["xc_flags"] = pack_flags(valid=int(kind != "i"), sat=int(kind != "v"))
        if kind == "w":
            inputs["code_write"], inputs["code"] = 1, 40
        await bench.cycle_once(inputs)
    for _ in range(4):
        await bench.cycle_once(bench.idle_inputs())
    dut._log.info("clipping runs: %d cycles, code %d, steps %s", bench.cycle, bench.agc.code, bench.steps)
    assert bench.steps["down"] >= 12, f"too few gain-down steps: {bench.steps}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def agc_baseline_settled_burst(dut):
    """After a closed window a long clipped burst leaves the code alone, until a code write or a disable."""
    start_clock(dut)
    bench = AgcBench(dut, seed=24)
    dut.rst_n.value = 0
    await bench.reset(3)
    cfg = dict(CFG_RESET, agc_enable=1, agc_window=4, agc_step=1, agc_target=0, agc_tolerance=0)

    async def run(kind, count):
        start = dict(bench.steps)
        for _ in range(count):
            inputs = bench.idle_inputs()
            inputs["cfg"] = dict(cfg, agc_enable=int(kind != "x"))
            inputs["xc_flags"] = pack_flags(valid=1, sat=int(kind in "cw"))
            if kind == "w":
                inputs["code_write"], inputs["code"] = 1, 40
            await bench.cycle_once(inputs)
        return bench.steps["down"] - start["down"]

    # close one window, then a burst of 160 clipped words
    await run("v", 20)
    burst = await run("c", 160)
    dut._log.info("burst of 160 clipped words after a closed window: %d gain-down steps, code %d", burst,
                  bench.agc.code)

    # a code write, then a disable, re-arm the clip runs
    await run("w", 1)
    after_write = await run("c", 32)
    await run("x", 2)
    after_enable = await run("c", 56)
    for _ in range(4):
        await bench.cycle_once(bench.idle_inputs())
    dut._log.info("gain-down steps: %d after a code write, %d after a disable", after_write, after_enable)
    assert burst == 0, f"{burst} gain-down steps from a burst after a closed window"
    assert after_write == 2 and after_enable == 3, (after_write, after_enable)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def agc_baseline_latency(dut):
    """The code and the baseline change in the exact cycles that the specification gives."""
    start_clock(dut)
    bench = AgcBench(dut, seed=22)
    n = bench.n
    dut.rst_n.value = 0
    await bench.reset(3)
    cfg = dict(CFG_RESET, agc_enable=1, agc_window=0, agc_step=3, agc_hold_sat=0, bl_enable=1,
               bl_shift=0, bl_hold_sat=0)
    for _ in range(4):
        inputs = bench.idle_inputs()
        inputs["cfg"] = cfg
        await bench.cycle_once(inputs)

    # One loud S2 word and one S10 error word in cycle c
    inputs = bench.idle_inputs()
    inputs.update(cfg=cfg, xc=np.full(n, 255), xc_flags=pack_flags(valid=1),
                  e=np.full(n, 5), e_flags=pack_flags(valid=1))
    start = bench.cycle
    await bench.cycle_once(inputs)
    history = []
    for _ in range(6):
        inputs = bench.idle_inputs()
        inputs["cfg"] = cfg
        await bench.cycle_once(inputs)
        history.append((dut.agc_code_o.value.to_unsigned(), dut.bl_value_o.value.to_signed()))
    dut._log.info("code and baseline in cycles c+1 to c+6, c=%d: %s", start, history)

    # The word is S2 in c (t_m + 2): code from t_m + 6 = c + 4, baseline from t_m + 13 = c + 3
    codes = [code for code, _ in history]
    baselines = [bl for _, bl in history]
    assert codes == [32, 32, 32, 29, 29, 29], f"AGC step in the wrong cycle: {codes}"
    assert baselines == [0, 0] + [5 * n] * 4, f"baseline step in the wrong cycle: {baselines}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def agc_baseline_bounds(dut):
    """A code write wins over a step, the code stops at 0 and 63, and the baseline at its rails."""
    start_clock(dut)
    bench = AgcBench(dut, seed=23)
    n = bench.n
    dut.rst_n.value = 0
    await bench.reset(3)
    cfg = dict(CFG_RESET, agc_enable=1, agc_window=0, agc_step=7, agc_hold_sat=0, bl_enable=0,
               bl_shift=0, bl_hold_sat=0)

    async def run(cycles, xc, e, write=None):
        codes = []
        for cycle in range(cycles):
            inputs = bench.idle_inputs()
            inputs.update(cfg=dict(cfg), xc=np.full(n, xc), xc_flags=pack_flags(valid=1),
                          e=np.full(n, e), e_flags=pack_flags(valid=1))
            if write is not None and cycle == write[0]:
                inputs["code_write"], inputs["code"] = 1, write[1]
            await bench.cycle_once(inputs)
            codes.append(dut.agc_code_o.value.to_unsigned())
        return codes

    # Write 50 in the cycle of the first step, which would have given 25
    codes = await run(8, 255, 0, write=(3, 50))
    dut._log.info("codes around the write: %s", codes)
    assert codes == [32, 32, 32, 32, 50, 43, 36, 29], f"the write did not win: {codes}"

    # Loud words drive the code to 0 and hold it there
    cfg["agc_window"] = 1
    await run(40, 255, 0)
    assert bench.agc.code == 0 and dut.agc_code_o.value.to_unsigned() == 0

    # Quiet words drive it to 63
    await run(40, 0, 0)
    assert bench.agc.code == 63 and dut.agc_code_o.value.to_unsigned() == 63

    # The baseline stays on both rails
    cfg["bl_enable"] = 1
    await run(400, 0, 127)
    assert dut.bl_value_o.value.to_signed() == (1 << (BL_ACC_W - 1)) - 1
    await run(800, 0, -128)
    assert dut.bl_value_o.value.to_signed() == -(1 << (BL_ACC_W - 1))
    dut._log.info("bounds checked over %d cycles", bench.cycle)


def word_with_sum(n, total):
    """Lane values of at most 63 whose magnitudes add up to total, alternating in sign."""
    values = np.full(n, total // n, dtype=np.int64)
    values[: total % n] += 1
    signs = np.where(np.arange(n) % 2 == 0, 1, -1)
    return values * signs


@cocotb.test(timeout_time=500, timeout_unit="us")
async def agc_baseline_band_edges(dut):
    """Window means exactly on and just past the edges of the target band."""
    start_clock(dut)
    bench = AgcBench(dut, seed=24)
    n = bench.n
    dut.rst_n.value = 0
    await bench.reset(3)
    target, tolerance = 10, 2
    high, low = (target + tolerance) * n, (target - tolerance) * n

    async def window(window_log2, totals, expected_change, tol=tolerance):
        cfg = dict(CFG_RESET, agc_enable=1, agc_window=window_log2, agc_step=1, agc_hold_sat=0,
                   agc_target=target, agc_tolerance=tol)
        inputs = bench.idle_inputs()
        inputs.update(cfg=cfg, code_write=1, code=32)
        await bench.cycle_once(inputs)
        for total in totals:
            inputs = bench.idle_inputs()
            inputs.update(cfg=cfg, xc=word_with_sum(n, total), xc_flags=pack_flags(valid=1))
            await bench.cycle_once(inputs)
        for _ in range(5):
            inputs = bench.idle_inputs()
            inputs["cfg"] = cfg
            await bench.cycle_once(inputs)
        code = dut.agc_code_o.value.to_unsigned()
        dut._log.info("window 2^%d, sums %s, tolerance %d: code %d", window_log2, totals, tol, code)
        assert code == 32 + expected_change, f"sums {totals}: code {code}"

    # One word per window
    await window(0, [high], 0)
    await window(0, [high + 1], -1)
    await window(0, [low], 0)
    await window(0, [low - 1], +1)

    # Four words per window, where the mean rounds down
    await window(2, [high + 1] * 3 + [high], 0)
    await window(2, [high + 1] * 4, -1)
    await window(2, [low] * 4, 0)
    await window(2, [low] * 3 + [low - 1], +1)

    # A band reaching below zero never steps up
    await window(0, [0], 0, tol=target + 3)


class LevelBench:
    """Drives jw_level_est and checks the staged tables and the active bank."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.active = ThrBank()
        self.history = deque(maxlen=TABLE_SETTLE)
        self.checks = {"tables": 0, "bank": 0}

    def random_bank(self):
        rng = self.rng
        if rng.random() < 0.3:
            level = tuple(int(v) for v in rng.choice([-128, -127, 127, 126, 0], 4))
        else:
            level = tuple(int(v) for v in np.sort(rng.integers(-128, 128, 4)))
        toff = tuple(int(v) for v in rng.integers(-128, 128, 3))
        alpha = int(rng.choice([0, 63, int(rng.integers(0, 64))]))
        tau = int(rng.choice([-128, 127, int(rng.integers(-128, 128))]))
        return ThrBank(level=level, toff=toff, alpha=alpha, tau=tau, manual=int(rng.random() < 0.2))

    async def cycle_once(self, rst_n, stage, thr_mark):
        dut = self.dut
        await FallingEdge(dut.clk)

        # Check the outputs of this cycle
        bank = dut.bank_active_o.value.to_unsigned()
        assert bank == pack_bank(self.active), f"cycle {self.cycle}: active bank differs"
        self.checks["bank"] += 1
        if len(self.history) == TABLE_SETTLE and len({pack_bank(b) for b in self.history}) == 1:
            tables = dut.tables_o.value.to_unsigned()
            expected = pack_tables(make_tables(self.history[-1]))
            assert tables == expected, f"cycle {self.cycle}: tables not settled"
            self.checks["tables"] += 1

        # Drive the next cycle
        dut.rst_n.value = rst_n
        dut.thr_stage_i.value = pack_bank(stage)
        dut.y_flags_i.value = pack_flags(valid=int(self.rng.random() < 0.8), thr_mark=thr_mark)
        if not rst_n:
            self.active = ThrBank()
            self.history.clear()
        else:
            if thr_mark:
                self.active = stage
            self.history.append(stage)
        self.cycle += 1


@cocotb.test(timeout_time=500, timeout_unit="us")
async def level_est_random(dut):
    """Random staging banks held for one to six cycles, random marks, and a reset."""
    start_clock(dut)
    bench = LevelBench(dut, seed=31)
    rng = bench.rng
    stage = ThrBank()
    dut.rst_n.value = 0
    # Keep the adaptation idle, so the tables follow the staging bank
    for name in ("thr_swap_i", "thr_busy_i", "thr_pending_i", "cfg_i", "cdr_enable_i", "captured_i",
                 "d_i", "e_i", "d_prev_i", "flags_i", "sat_lane_i", "sat_limit_i", "clear_count_i"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await bench.cycle_once(0, stage, 1)
    dut._log.info("checking the default tables after reset")
    for _ in range(TABLE_SETTLE + 1):
        await bench.cycle_once(1, stage, 0)
    assert dut.tables_o.value.to_unsigned() == pack_tables(make_tables(ThrBank()))
    for block in range(400):
        stage = bench.random_bank()
        for _ in range(int(rng.integers(1, 7))):
            await bench.cycle_once(1, stage, int(rng.random() < 0.15))
        if block == 200:
            dut._log.info("reset in mid-traffic")
            for _ in range(2):
                await bench.cycle_once(0, stage, 1)
        if block % 100 == 99:
            dut._log.info("block %d, checks %s", block, bench.checks)
    assert bench.checks["tables"] > 300, f"too few settled tables checked: {bench.checks}"


# A second lane count puts more than one group into the read mux and the lane sums
UNITS = [
    ("jw_adc_front", "adc_front", N_LANES),
    ("jw_adc_front", "adc_front", 2 * N_LANES),
    ("jw_agc_baseline", "agc_baseline", N_LANES),
    ("jw_agc_baseline", "agc_baseline", 3 * N_LANES),
    ("jw_level_est", "level_est", None),
]


@pytest.mark.parametrize("toplevel,prefix,lanes", UNITS,
                         ids=[f"{unit[1]}_{unit[2]}" if unit[2] else unit[1] for unit in UNITS])
def test_front_unit_sim(toplevel, prefix, lanes):
    parameters = {"N_LANES": lanes} if lanes else {}
    build = f"front/{prefix}_{lanes}" if lanes else f"front/{prefix}"
    simrun.run(build, toplevel, simrun.read_filelist("front_unit.f"), "test_front_unit",
               parameters=parameters, extra_env={"COCOTB_TEST_FILTER": rf"\.{prefix}_"})
