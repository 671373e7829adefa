"""Windowed MLSE unit testbench."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import simrun  # noqa: E402
from model.fixed import MLSE_LAT, OUT_LAT_MLSE, Y_W, pack_lanes, unpack_lanes  # noqa: E402
from model.dfe import dfe_word  # noqa: E402
from model.mlse import MLSE_WIN, acs, branch_metrics, mlse_word, start_metrics  # noqa: E402
from model.fixed import MLSE_LOOK, MLSE_WARM  # noqa: E402
from model.tables import (DEFAULT_TABLES, ThrBank, make_tables, pack_flags,  # noqa: E402
                          pack_tables, unpack_flags)

WATCHDOG = 20000

# Share of lanes whose tentative decision is replaced by a random state, so that windows also
# start from wrong states
WRONG_START = 0.05

# The staged tables settle 3 cycles after a swap and the marked word reaches S10 7 cycles
# later. A second swap waits until the marked word reaches the output, so marks are at
# least MARK_GAP words apart and the tables hold for HOLD cycles after a mark.
TABLE_LEAD = 7
MARK_GAP = OUT_LAT_MLSE + 1
HOLD = MARK_GAP - TABLE_LEAD - 3
# Words per table in the tests that do not need the minimum mark spacing
BLOCK_WORDS = max(MARK_GAP, 64)


def random_bank(rng, alpha=None):
    level = np.sort(rng.choice(np.arange(-100, 101), 4, replace=False))
    return ThrBank(level=tuple(int(v) for v in level),
                   toff=tuple(int(v) for v in rng.integers(-6, 7, 3)),
                   alpha=int(rng.integers(0, 64)) if alpha is None else alpha,
                   tau=int(rng.integers(-128, 128)), manual=0)


def count_ties(y_prev, y_cur, y_next, d_prev, d_cur, ref):
    """Equal best candidates in add-compare-select steps, and equal best final metrics."""
    n_lanes = len(y_cur)
    stream = np.concatenate([y_prev, y_cur, y_next]).astype(np.int64)
    tentative = np.concatenate([d_prev, d_cur]).astype(np.int64)
    starts = n_lanes + MLSE_WIN * np.arange(n_lanes // MLSE_WIN)
    windows = stream[starts[:, None] + np.arange(-MLSE_WARM, MLSE_WIN + MLSE_LOOK)[None, :]]
    pm = start_metrics(tentative[starts - MLSE_WARM - 1], len(starts))
    step_ties = 0
    for step in range(windows.shape[1]):
        pm, _, cand = acs(pm, branch_metrics(windows[:, step], ref))
        step_ties += int(((cand == pm[..., None]).sum(axis=-1) > 1).sum())
    final_ties = int(((pm == pm.min(axis=1, keepdims=True)).sum(axis=1) > 1).sum())
    return step_ties, final_ties


class MlseBench:
    """Drives jw_mlse one cycle at a time and predicts its decisions from the windowed model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.N_LANES.value)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.active = DEFAULT_TABLES
        self.staged = DEFAULT_TABLES
        self.words = []
        self.expected = {}
        self.checked = 0
        self.pam_state = 0
        self.dfe_carry = 0
        self.ties = [0, 0]

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.y_i.value = 0
        dut.d_i.value = 0
        dut.flags_i.value = 0
        dut.tables_i.value = pack_tables(DEFAULT_TABLES)
        cocotb.start_soon(Clock(dut.clk, 2710, unit="ps").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def stage(self, tables):
        self.staged = tables
        self.dut.tables_i.value = pack_tables(tables)

    def check_outputs(self):
        dut = self.dut
        want = self.expected.pop(self.cycle, None)
        if want is None:
            return
        flags = unpack_flags(dut.flags_o.value.to_unsigned())
        tag = f"cycle {self.cycle} word {want['index']}"
        for name, value in want["flags"].items():
            assert flags[name] == value, f"{tag}: flags_o.{name} {flags[name]} expected {value}"
        if want["flags"]["valid"]:
            d = unpack_lanes(dut.d_o.value.to_unsigned(), 2, self.n, signed=False)
            bad = np.flatnonzero(d != want["d"])
            assert bad.size == 0, (f"{tag}: lane {bad[0]} d {d[bad[0]]} expected "
                                   f"{want['d'][bad[0]]}, {bad.size} lanes differ")
            self.checked += 1

    async def cycle_once(self, y, valid=1, sat=0, tap_mark=0, thr_mark=0):
        dut = self.dut
        self.check_outputs()
        if thr_mark:
            self.active = self.staged
        d, _, _, self.dfe_carry = dfe_word(y, self.active, self.dfe_carry)
        wrong = self.rng.random(self.n) < WRONG_START
        d = np.where(wrong, self.rng.integers(0, 4, self.n), d)
        dut.y_i.value = pack_lanes(y, Y_W)
        dut.d_i.value = pack_lanes(d, 2)
        dut.flags_i.value = pack_flags(valid, sat, tap_mark, thr_mark)
        self.words.append({"y": np.array(y, dtype=np.int64), "d": d, "valid": valid, "sat": sat,
                           "tap_mark": tap_mark, "thr_mark": thr_mark, "ref": self.active.ref,
                           "cycle": self.cycle})
        if len(self.words) >= 3:
            self.predict(len(self.words) - 2)
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"

    def predict(self, index):
        before, word, after = self.words[index - 1], self.words[index], self.words[index + 1]
        d = mlse_word(before["y"], word["y"], after["y"], before["d"], word["d"], word["ref"])
        step_ties, final_ties = count_ties(before["y"], word["y"], after["y"], before["d"],
                                           word["d"], word["ref"])
        self.ties[0] += step_ties
        self.ties[1] += final_ties
        valid = int(before["valid"] and word["valid"] and after["valid"])
        self.expected[word["cycle"] + MLSE_LAT] = {
            "d": d, "index": index,
            "flags": {"valid": valid, "sat": word["sat"], "tap_mark": word["tap_mark"],
                      "thr_mark": word["thr_mark"]}}

    async def flush(self):
        last = max(self.expected) if self.expected else self.cycle
        while self.cycle <= last:
            await self.cycle_once(np.zeros(self.n, dtype=np.int64), valid=0)
        self.expected = {}

    def pam_word(self, bank, sigma):
        """A word of PAM4 through 1 + alpha*D with noise, quantized to 8 bits."""
        symbol = self.rng.integers(0, 4, self.n)
        level = np.array(bank.level, dtype=np.float64)
        previous = np.concatenate([[self.pam_state], symbol[:-1]])
        self.pam_state = symbol[-1]
        clean = level[symbol] + bank.alpha / 64.0 * level[previous]
        return np.clip(np.round(clean + self.rng.normal(0, sigma, self.n)), -128, 127)


@cocotb.test()
async def mlse_random(dut):
    """Random y, random alpha and banks, invalid words mixed in."""
    bench = MlseBench(dut, seed=301)
    await bench.start()
    for block in range(4):
        bank = random_bank(bench.rng)
        bench.stage(make_tables(bank))
        dut._log.info(f"block {block}: alpha {bank.alpha}, levels {bank.level}")
        for index in range(MARK_GAP):
            valid = int(bench.rng.random() > 0.1)
            await bench.cycle_once(bench.rng.integers(-128, 128, bench.n), valid=valid,
                                   sat=int(bench.rng.random() < 0.1),
                                   tap_mark=int(bench.rng.random() < 0.1),
                                   thr_mark=int(index == TABLE_LEAD))
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 150


@cocotb.test()
async def mlse_noisy_pam4(dut):
    """PAM4 through the target with noise, so error events cross window and word edges."""
    bench = MlseBench(dut, seed=302)
    await bench.start()
    for block, (alpha, sigma) in enumerate(((48, 9.0), (32, 8.0), (60, 10.0), (16, 7.0))):
        bank = ThrBank(alpha=alpha)
        bench.stage(make_tables(bank))
        dut._log.info(f"block {block}: alpha {alpha}, sigma {sigma}")
        for index in range(BLOCK_WORDS):
            await bench.cycle_once(bench.pam_word(bank, sigma), thr_mark=int(index == TABLE_LEAD))
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 240


@cocotb.test()
async def mlse_ties(dut):
    """Equal candidates and equal final metrics: constant, midpoint and clipped y."""
    bench = MlseBench(dut, seed=303)
    await bench.start()
    cases = [
        ("alpha 0, y 0", ThrBank(alpha=0), lambda: np.zeros(bench.n)),
        ("alpha 0, midpoints", ThrBank(alpha=0),
         lambda: bench.rng.choice([-32, 0, 32], bench.n)),
        ("alpha 32, clipped rails", ThrBank(alpha=32),
         lambda: bench.rng.choice([-128, 127], bench.n)),
        ("equal levels", ThrBank(level=(10, 10, 10, 10), alpha=40),
         lambda: bench.rng.integers(-128, 128, bench.n)),
        ("alpha 48, saturation burst", ThrBank(alpha=48),
         lambda: np.full(bench.n, -128) if bench.rng.random() < 0.5 else bench.pam_word(ThrBank(alpha=48), 6.0)),
    ]
    for name, bank, make_y in cases:
        bench.stage(make_tables(bank))
        dut._log.info(f"case {name}")
        for index in range(BLOCK_WORDS):
            await bench.cycle_once(make_y(), thr_mark=int(index == TABLE_LEAD))
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words, {bench.ties[0]} tied select steps, "
                  f"{bench.ties[1]} tied final choices")
    assert bench.checked > 300
    assert bench.ties[0] > 1000 and bench.ties[1] > 100


@cocotb.test()
async def mlse_swap_marked_word(dut):
    """The tables change exactly on the marked word, at the minimum mark spacing."""
    bench = MlseBench(dut, seed=304)
    await bench.start()
    for block in range(6):
        bank = random_bank(bench.rng, alpha=int(bench.rng.integers(20, 64)))
        # stage as early as the previous mark allows, or just in time
        lead = int(bench.rng.integers(HOLD - 3, MARK_GAP - TABLE_LEAD))
        for index in range(MARK_GAP + 2):
            if index == lead:
                bench.stage(make_tables(bank))
            await bench.cycle_once(bench.pam_word(bank, 8.0), thr_mark=int(index == MARK_GAP - 1))
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 300


@cocotb.test()
async def mlse_valid_rule(dut):
    """A word is valid only when it and both neighbours are valid."""
    bench = MlseBench(dut, seed=305)
    await bench.start()
    pattern = [1, 1, 1, 0, 1, 1, 1, 1, 0, 0, 1, 1, 0, 1, 0, 1, 1, 1, 1, 1]
    for valid in pattern * 2:
        await bench.cycle_once(bench.rng.integers(-128, 128, bench.n), valid=valid)
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 5


def test_mlse_sim():
    simrun.run("vmodel/mlse_32", "jw_mlse", simrun.read_filelist("mlse_tb.f"), "test_mlse",
               parameters={"N_LANES": 32})
