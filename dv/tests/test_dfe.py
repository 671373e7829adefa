"""Speculative DFE unit testbench."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import simrun  # noqa: E402
from model.dfe import dfe_word  # noqa: E402
from model.fixed import E_W, Y_W, pack_lanes, unpack_lanes  # noqa: E402
from model.tables import (DEFAULT_TABLES, ThrBank, make_tables, pack_flags,  # noqa: E402
                          pack_tables, unpack_flags)

LATENCY = 3
WATCHDOG = 20000
TABLE_LEAD = 3


def random_bank(rng):
    """A threshold bank with ordered levels, offsets and any alpha."""
    level = np.sort(rng.integers(-100, 101, 4))
    while len(set(level)) < 4:
        level = np.sort(rng.integers(-100, 101, 4))
    return ThrBank(level=tuple(int(v) for v in level),
                   toff=tuple(int(v) for v in rng.integers(-6, 7, 3)),
                   alpha=int(rng.integers(0, 64)), tau=int(rng.integers(-128, 128)),
                   manual=int(rng.random() < 0.2))


class DfeBench:
    """Drives jw_dfe one cycle at a time and predicts every output from a serial DFE."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.N_LANES.value)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.active = DEFAULT_TABLES
        self.carry = 0
        self.expected = {}
        self.checked = 0
        self.clip_total = 0
        self.pending = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.y_i.value = 0
        dut.y_flags_i.value = 0
        dut.tables_i.value = pack_tables(DEFAULT_TABLES)
        cocotb.start_soon(Clock(dut.clk, 2710, unit="ps").start(start_high=False))
        dut.clear_sat_i.value = 0
        self.staged = DEFAULT_TABLES
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def check_outputs(self):
        dut = self.dut
        want = self.expected.pop(self.cycle, None)
        if want is None:
            return
        flags = unpack_flags(dut.flags_o.value.to_unsigned())
        for name, value in want["flags"].items():
            assert flags[name] == value, f"cycle {self.cycle}: flags_o.{name} {flags[name]} expected {value}"
        d = unpack_lanes(dut.d_o.value.to_unsigned(), 2, self.n, signed=False)
        e = unpack_lanes(dut.e_o.value.to_unsigned(), E_W, self.n)
        y = unpack_lanes(dut.y_o.value.to_unsigned(), Y_W, self.n)
        d_prev = int(dut.d_prev_o.value.to_unsigned())
        tag = f"cycle {self.cycle} word {want['index']}"
        assert d_prev == want["d_prev"], f"{tag}: d_prev_o {d_prev} expected {want['d_prev']}"
        for name, seen, exp in (("y", y, want["y"]), ("d", d, want["d"]), ("e", e, want["e"])):
            bad = np.flatnonzero(seen != exp)
            assert bad.size == 0, (f"{tag}: lane {bad[0]} {name} {seen[bad[0]]} expected "
                                   f"{exp[bad[0]]} (y {want['y'][bad[0]]})")
        self.checked += 1

    def stage(self, tables):
        """Present new staged tables; the caller marks a word at least TABLE_LEAD cycles later."""
        self.staged = tables
        self.dut.tables_i.value = pack_tables(tables)

    async def cycle_once(self, y, valid=1, sat=0, tap_mark=0, thr_mark=0, clear=0):
        dut = self.dut
        self.check_outputs()
        dut.y_i.value = pack_lanes(y, Y_W)
        dut.y_flags_i.value = pack_flags(valid, sat, tap_mark, thr_mark)
        dut.clear_sat_i.value = clear
        if thr_mark:
            self.active = self.staged
        d_prev = self.carry
        d, e, clip, self.carry = dfe_word(y, self.active, self.carry)
        if valid:
            self.clip_total += int(clip.sum())
        self.expected[self.cycle + LATENCY] = {
            "y": np.array(y), "d": d, "e": e, "d_prev": d_prev, "index": self.cycle,
            "flags": {"valid": valid, "sat": sat, "tap_mark": tap_mark, "thr_mark": thr_mark}}
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"

    async def flush(self):
        """Run idle words until the last word has left and its errors are counted.

        The cycle in which a word's clipped errors reach the counter is not specified, so
        the count is checked only once it has settled, and the settling time is logged.
        """
        last_out = self.cycle - 1 + LATENCY
        pending = self.dut.err_sat_count_o.value.to_unsigned() != self.clip_total
        settled = None
        for _ in range(LATENCY + 6):
            await self.cycle_once(np.zeros(self.n, dtype=np.int64), valid=0)
            if settled is None and self.dut.err_sat_count_o.value.to_unsigned() == self.clip_total:
                settled = self.cycle - last_out
        if pending:
            self.dut._log.info(f"error count reached the model {settled} cycles after the "
                               f"last word left")
        self.expected = {c: w for c, w in self.expected.items() if c >= self.cycle}
        count = self.dut.err_sat_count_o.value.to_unsigned()
        assert count == self.clip_total, f"err_sat_count_o {count} expected {self.clip_total}"

    def ambiguous_y(self, tables):
        """y between the lowest and highest speculative threshold of a random slicer."""
        j = self.rng.integers(0, 3, self.n)
        low = tables.spec_thr[j].min(axis=1)
        high = tables.spec_thr[j].max(axis=1)
        return np.clip(self.rng.integers(low, high + 1), -128, 127)


@cocotb.test()
async def dfe_random(dut):
    """Random y and random banks, swapped on marked words, with invalid words."""
    bench = DfeBench(dut, seed=201)
    await bench.start()
    for block in range(10):
        tables = make_tables(random_bank(bench.rng))
        bench.stage(tables)
        dut._log.info(f"block {block}: ref {tables.ref.tolist()}")
        for index in range(30):
            mark = int(index == TABLE_LEAD)
            valid = int(bench.rng.random() > 0.1)
            y = bench.rng.integers(-128, 128, bench.n)
            await bench.cycle_once(y, valid=valid, sat=int(bench.rng.random() < 0.1),
                                   tap_mark=int(bench.rng.random() < 0.1), thr_mark=mark)
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words, {bench.clip_total} clipped errors")
    assert bench.checked > 280


@cocotb.test()
async def dfe_chained(dut):
    """Every lane in the zone where the decision depends on the previous one."""
    bench = DfeBench(dut, seed=202)
    await bench.start()
    for block in range(6):
        bank = random_bank(bench.rng)
        bank.alpha = int(bench.rng.integers(32, 64))
        tables = make_tables(bank)
        bench.stage(tables)
        flips = 0
        for index in range(30):
            y = bench.ambiguous_y(tables)
            # count lanes whose decision would change with another carry
            other = dfe_word(y, bench.active, (bench.carry + 2) % 4)[0]
            flips += int((other != dfe_word(y, bench.active, bench.carry)[0]).sum())
            await bench.cycle_once(y, thr_mark=int(index == TABLE_LEAD),
                                   valid=int(bench.rng.random() > 0.05))
        dut._log.info(f"block {block}: alpha {bank.alpha}, {flips} carry-sensitive lanes")
        assert flips > 0
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")


@cocotb.test()
async def dfe_swap_marked_word(dut):
    """Only the marked word and later ones use the staged tables."""
    bench = DfeBench(dut, seed=203)
    await bench.start()
    for block in range(6):
        tables = make_tables(random_bank(bench.rng))
        gap = int(bench.rng.integers(TABLE_LEAD + 1, 12))
        bench.stage(tables)
        for index in range(gap + 4):
            y = bench.rng.integers(-128, 128, bench.n)
            await bench.cycle_once(y, thr_mark=int(index == gap))
    # a mark on two consecutive words with the same staged tables
    bench.stage(make_tables(random_bank(bench.rng)))
    for index in range(10):
        await bench.cycle_once(bench.rng.integers(-128, 128, bench.n),
                               thr_mark=int(index in (TABLE_LEAD, TABLE_LEAD + 1)))
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 60


@cocotb.test()
async def dfe_error_clip_and_clear(dut):
    """Errors beyond 8 bits saturate and count, and clear_sat_i clears the count."""
    bench = DfeBench(dut, seed=204)
    await bench.start()
    # manual thresholds at the top rail keep every decision at level 0, far below most y
    bank = ThrBank(level=(-120, -110, 110, 120), toff=(127, 127, 127), alpha=63, manual=1)
    bench.stage(make_tables(bank))
    for index in range(20):
        y = bench.rng.choice([-128, 127, 0, -5, 5], bench.n)
        await bench.cycle_once(y, thr_mark=int(index == TABLE_LEAD))
    await bench.flush()
    assert bench.clip_total > 0
    await bench.cycle_once(np.zeros(bench.n, dtype=np.int64), valid=0, clear=1)
    await bench.cycle_once(np.zeros(bench.n, dtype=np.int64), valid=0)
    assert dut.err_sat_count_o.value.to_unsigned() == 0, "err_sat_count_o not cleared"


def test_dfe_sim():
    simrun.run("vmodel/dfe_32", "jw_dfe", simrun.read_filelist("dfe_tb.f"), "test_dfe",
               parameters={"N_LANES": 32})
