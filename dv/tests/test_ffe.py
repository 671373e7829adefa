"""FFE unit testbench."""

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import simrun  # noqa: E402
from model.fixed import N_TAPS, X_W, Y_W, pack_lanes, unpack_lanes  # noqa: E402
from model.ffe import default_taps, ffe_word  # noqa: E402
from model.tables import pack_flags, unpack_flags  # noqa: E402

LATENCY = 4
TAP_W = 9
WATCHDOG = 20000


def pack_taps(taps):
    return pack_lanes(taps, TAP_W)


class FfeBench:
    """Drives jw_ffe one cycle at a time and predicts every output from the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.N_LANES.value)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.words = []
        self.taps = default_taps()
        self.epoch = 0
        self.expected = {}
        self.checked = 0
        self.sat_total = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle()
        cocotb.start_soon(Clock(dut.clk, 2710, unit="ps").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle(self):
        dut = self.dut
        dut.x_i.value = 0
        dut.x_flags_i.value = 0
        dut.tap_stage_i.value = pack_taps(default_taps())
        dut.upd_valid_i.value = 0
        dut.upd_taps_i.value = 0
        dut.upd_epoch_i.value = 0
        dut.clear_sat_i.value = 0

    def check_outputs(self):
        dut = self.dut
        taps = unpack_lanes(dut.taps_o.value.to_unsigned(), TAP_W, N_TAPS)
        assert list(taps) == list(self.taps), \
            f"cycle {self.cycle}: taps_o {list(taps)} expected {list(self.taps)}"
        assert int(dut.tap_epoch_o.value) == self.epoch, f"cycle {self.cycle}: tap_epoch_o"
        want = self.expected.pop(self.cycle, None)
        if want is None:
            return
        flags = unpack_flags(dut.y_flags_o.value.to_unsigned())
        for name in ("valid", "sat", "tap_mark", "thr_mark"):
            assert flags[name] == want["flags"][name], \
                f"cycle {self.cycle}: y_flags_o.{name} {flags[name]} expected {want['flags'][name]}"
        if want["flags"]["valid"]:
            y = unpack_lanes(dut.y_o.value.to_unsigned(), Y_W, self.n)
            bad = np.flatnonzero(y != want["y"])
            assert bad.size == 0, (f"cycle {self.cycle} word {want['index']}: lane {bad[0]} y "
                                   f"{y[bad[0]]} expected {want['y'][bad[0]]}")
            self.checked += 1

    async def cycle_once(self, x, valid=1, sat=0, tap_mark=0, thr_mark=0, stage=None,
                         update=None, clear=0):
        """Drive one input word in this cycle; update is (taps, epoch) or None."""
        dut = self.dut
        self.check_outputs()
        stage = self.taps if stage is None else stage
        dut.x_i.value = pack_lanes(x, X_W)
        dut.x_flags_i.value = pack_flags(valid, sat, tap_mark, thr_mark)
        dut.tap_stage_i.value = pack_taps(stage)
        dut.upd_valid_i.value = int(update is not None)
        dut.upd_taps_i.value = pack_taps(update[0]) if update else 0
        dut.upd_epoch_i.value = update[1] if update else 0
        dut.clear_sat_i.value = clear
        self.words.append({"x": np.array(x, dtype=np.int64), "valid": valid, "sat": sat,
                           "tap_mark": tap_mark, "thr_mark": thr_mark, "cycle": self.cycle})

        # active taps for the previous word, which is equalized in this cycle
        if len(self.words) >= 2:
            self.predict(len(self.words) - 2)

        # end-of-cycle tap register update
        if tap_mark:
            self.taps = np.array(stage, dtype=np.int64)
            self.epoch ^= 1
        elif update is not None and update[1] == self.epoch:
            self.taps = np.array(update[0], dtype=np.int64)
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"

    def predict(self, index):
        """Expected y of word index, using the taps active in this cycle."""
        word = self.words[index]
        zero = np.zeros(self.n, dtype=np.int64)
        before = [self.words[i]["x"] if i >= 0 else zero for i in (index - 2, index - 1)]
        y, clip = ffe_word(before, word["x"], self.words[index + 1]["x"], self.taps)
        valid = all(self.words[i]["valid"] if i >= 0 else 0 for i in range(index - (2 if self.n < 19 else 1), index + 2))
        if valid:
            self.sat_total += int(clip.sum())
        self.expected[word["cycle"] + LATENCY] = {
            "y": y, "index": index,
            "flags": {"valid": int(valid), "sat": word["sat"], "tap_mark": word["tap_mark"],
                      "thr_mark": word["thr_mark"]}}

    async def flush(self):
        last = max(self.expected) if self.expected else self.cycle
        while self.cycle <= last + 4:
            await self.cycle_once(np.zeros(self.n, dtype=np.int64), valid=0)
        self.expected = {}
        count = self.dut.sat_count_o.value.to_unsigned()
        assert count == self.sat_total, f"sat_count_o {count} expected {self.sat_total}"

    def random_x(self, scale=64):
        return self.rng.integers(-scale, scale, self.n)

    def random_taps(self, spread=40):
        taps = self.rng.integers(-spread, spread + 1, N_TAPS)
        taps[4] = self.rng.integers(64, 200)
        return taps


@cocotb.test()
async def ffe_random_taps(dut):
    """Random x, random tap sets swapped in at random words, random valid gaps."""
    bench = FfeBench(dut, seed=101)
    await bench.start()
    for block in range(8):
        taps = bench.random_taps()
        dut._log.info(f"block {block}: taps {list(taps)}")
        for index in range(40):
            mark = int(index == 0)
            valid = int(bench.rng.random() > 0.05)
            await bench.cycle_once(bench.random_x(), valid=valid, sat=int(bench.rng.random() < 0.1),
                                   tap_mark=mark, thr_mark=int(bench.rng.random() < 0.1),
                                   stage=taps if mark else None)
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 250


@cocotb.test()
async def ffe_consecutive_loads(dut):
    """A marked load on every word for a run of cycles."""
    bench = FfeBench(dut, seed=102)
    await bench.start()
    for index in range(60):
        mark = int(10 <= index < 40)
        await bench.cycle_once(bench.random_x(), tap_mark=mark,
                               stage=bench.random_taps() if mark else None)
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 50


@cocotb.test()
async def ffe_saturation(dut):
    """Drive y to both rails with large taps and full-scale x."""
    bench = FfeBench(dut, seed=103)
    await bench.start()
    rails = 1 << (X_W - 1)
    for sign in (1, -1):
        taps = np.full(N_TAPS, 255 * sign, dtype=np.int64)
        await bench.cycle_once(np.full(bench.n, rails - 1), tap_mark=1, stage=taps)
        for index in range(12):
            x = np.full(bench.n, rails - 1 if index % 2 else -rails)
            await bench.cycle_once(x)
        for index in range(12):
            await bench.cycle_once(bench.random_x())
    taps = np.full(N_TAPS, -256, dtype=np.int64)
    await bench.cycle_once(np.full(bench.n, -rails), tap_mark=1, stage=taps)
    for index in range(6):
        await bench.cycle_once(np.full(bench.n, -rails))
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words, {bench.sat_total} clipped lanes")
    assert bench.sat_total > 0


@cocotb.test()
async def ffe_load_every_phase(dut):
    """Marks at every spacing, with the staging input changing in every cycle."""
    bench = FfeBench(dut, seed=104)
    await bench.start()
    for gap in range(1, 9):
        for index in range(gap * 3):
            mark = int(index % gap == 0)
            await bench.cycle_once(bench.random_x(), tap_mark=mark, stage=bench.random_taps())
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 90


@cocotb.test()
async def ffe_adaptive_update(dut):
    """Updates with the current epoch land, stale ones and those meeting a mark are dropped."""
    bench = FfeBench(dut, seed=105)
    await bench.start()
    for index in range(120):
        roll = bench.rng.random()
        mark = int(roll < 0.1)
        update = None
        if bench.rng.random() < 0.5:
            epoch = bench.epoch if bench.rng.random() < 0.7 else bench.epoch ^ 1
            update = (bench.random_taps(), epoch)
        await bench.cycle_once(bench.random_x(), tap_mark=mark,
                               stage=bench.random_taps() if mark else None, update=update)
    await bench.flush()
    dut._log.info(f"checked {bench.checked} words")
    assert bench.checked > 100


@cocotb.test()
async def ffe_clear_count(dut):
    """The saturation counter clears on clear_sat_i."""
    bench = FfeBench(dut, seed=106)
    await bench.start()
    taps = np.full(N_TAPS, 255, dtype=np.int64)
    await bench.cycle_once(np.full(bench.n, 63), tap_mark=1, stage=taps)
    for _ in range(8):
        await bench.cycle_once(np.full(bench.n, 63))
    await bench.flush()
    assert bench.sat_total > 0
    await bench.cycle_once(np.zeros(bench.n, dtype=np.int64), valid=0, clear=1)
    await bench.cycle_once(np.zeros(bench.n, dtype=np.int64), valid=0)
    assert dut.sat_count_o.value.to_unsigned() == 0, "sat_count_o not cleared"


def test_ffe_sim():
    lanes = int(os.environ.get("JW_FFE_LANES", "32"))
    simrun.run(f"vmodel/ffe_{lanes}", "jw_ffe", simrun.read_filelist("ffe_tb.f"), "test_ffe",
               parameters={"N_LANES": lanes})
