"""Alpha search unit test against the model"""

import copy
import os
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
from model.level import SEARCH_HELD, SEARCH_PRE, SEARCH_RUN, AlphaSearch, figure_terms  # noqa: E402

N_LANES = int(os.environ.get("JW_SEARCH_LANES", "16"))
E_W = 8
TIMEOUT_US = 20000

# The S10 word enters in cycle t_m + 10 with its errors, marks, lane set and tap mark, and its
# considered flag follows in its search cycle t_m + 12.
CONSIDER_DELAY = 2

# The bench brings a presented value to its own table alpha after this many cycles, as the
# update path of the levels does.
TABLE_DELAY = 7
COMPARE_CYCLES = 3

# Fields of jw_level_cfg_t, most significant first
CFG_FIELDS = (
    ("level_enable", 1), ("alpha_enable", 1), ("level_freeze", 1), ("alpha_freeze", 1),
    ("level_shift", 4), ("alpha_shift", 4), ("dec_shift", 3), ("alpha_max", 6), ("level_mean", 8),
    ("stride", 8), ("first", 8), ("search_enable", 1), ("lag_bias", 4), ("reversals", 4),
    ("start_words", 16), ("block_words", 16), ("settle_words", 16),
)
CFG_RESET = {"level_enable": 1, "alpha_enable": 1, "level_shift": 8, "alpha_shift": 10, "alpha_max": 48,
             "search_enable": 1, "reversals": 4, "start_words": 5, "block_words": 6, "settle_words": 3}

# jw_search_status_t, least significant first
STATUS_FIELDS = (("centre", 6), ("state", 2), ("reversals", 4), ("blocks", 16))


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name} out of range"
        word = (word << width) | value
    return word


def unpack_status(value):
    fields = {}
    for name, width in STATUS_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def model_status(search):
    """The status fields of the model, from the ALPHA_SEARCH_STATUS layout."""
    word = search.status()
    return {"centre": word & 0x3F, "state": (word >> 8) & 0x3, "reversals": (word >> 12) & 0xF,
            "blocks": word >> 16}


def pack_lanes(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def search_cfg(cfg):
    """The model's view of the fields."""
    return {"enable": bool(cfg["search_enable"]), "lag_bias": cfg["lag_bias"], "reversals": cfg["reversals"],
            "start_words": cfg["start_words"], "block_words": cfg["block_words"],
            "settle_words": cfg["settle_words"], "alpha_enable": bool(cfg["alpha_enable"]),
            "alpha_freeze": bool(cfg["alpha_freeze"]), "alpha_max": cfg["alpha_max"]}


class Word:
    """One S10 word: errors, marks, lane set, tap mark, the table alpha that decided it and its considered flag"""

    def __init__(self, e, sat=None, lanes=None, table_alpha=0, considered=True, tap_mark=False):
        self.e = list(e)
        self.sat = [bool(v) for v in (sat if sat is not None else [0] * len(self.e))]
        self.lanes = [bool(v) for v in (lanes if lanes is not None else [1] * len(self.e))]
        self.table_alpha = int(table_alpha)
        self.considered = bool(considered)
        self.tap_mark = bool(tap_mark)


def pair_word(pairs, table_alpha):
    """A word whose odd lanes carry pairs: lane i with error x after lane i-1 with error y adds x*y and x*x.

    pairs gives (x, y) for the odd lanes in turn; the even lanes are outside the lane set.
    """
    e = []
    for lane in range(N_LANES):
        x, y = pairs[(lane // 2) % len(pairs)]
        e.append(x if lane % 2 else y)
    return Word(e, lanes=[lane % 2 for lane in range(N_LANES)], table_alpha=table_alpha)


class Bench:
    """Drives one S10 word per cycle and checks every output of the cycle against the model"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = AlphaSearch()
        self.cfg = {name: CFG_RESET.get(name, 0) for name, _ in CFG_FIELDS}
        self.cycle = 0
        self.lock = True
        self.pending = deque([None] * CONSIDER_DELAY)
        self.presented = deque([0] * TABLE_DELAY)
        self.table_alpha = 0
        self.run_index = 0
        self.previous = (0, (False, False))
        self.trace = []
        self.steps = []
        assert len(dut.cfg_i) == sum(w for _, w in CFG_FIELDS), "jw_level_cfg_t layout changed"
        assert len(dut.status_o) == sum(w for _, w in STATUS_FIELDS), "jw_search_status_t layout changed"
        assert len(dut.step_o) == 2, "jw_search_step_t layout changed"
        assert len(dut.e_i) == E_W * N_LANES

    async def start(self):
        dut = self.dut
        for name in ("cfg_i", "cdr_lock_i", "restore_i", "first_capture_i", "reload_i", "lane_set_i", "e_i",
                     "sat_lane_i", "tap_mark_i", "table_alpha_i", "considered_i"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        await FallingEdge(dut.clk)
        for _ in range(3):
            await self.step(rst_n=0)
        dut._log.info("%d lanes, out of reset", N_LANES)

    # words
    def word(self, e=None, **kwargs):
        """A word decided with the bench's table alpha, random errors unless given"""
        if e is None:
            e = [self.rng.randrange(-128, 128) for _ in range(N_LANES)]
        return Word(e, table_alpha=self.table_alpha, **kwargs)

    def ahead(self):
        """The model as it will be in the search cycle of the next word, two words on"""
        model = copy.deepcopy(self.model)
        cfg = search_cfg(self.cfg)
        for item in self.pending:
            taken = None
            if item is not None:
                word, lag, power = item
                taken = (word.considered, lag, power, word.table_alpha, word.tap_mark)
            model.cycle(cfg, self.lock, False, self.table_alpha, taken)
        return model

    def measured(self):
        """True when the next word falls in the measured part of a block, if it counts"""
        model = self.ahead()
        return model.start_count >= self.cfg["start_words"] and model.count >= self.cfg["settle_words"] \
            and model.compare_stage == 0

    def last_measured(self):
        """True when the next word ends a block, if it counts"""
        model = self.ahead()
        return self.measured() and model.count + 1 >= self.cfg["settle_words"] + max(self.cfg["block_words"], 1)

    # one cycle
    async def step(self, word=None, rst_n=1, restore=0, first_capture=0, reload=0):
        """Drive one cycle with word at S10 (None for an unconsidered random word); returns the outputs"""
        dut = self.dut
        if word is None:
            word = Word([self.rng.randrange(-128, 128) for _ in range(N_LANES)],
                        [self.rng.random() < 0.2 for _ in range(N_LANES)],
                        [self.rng.random() < 0.7 for _ in range(N_LANES)], self.table_alpha, False)
        word.table_alpha = self.table_alpha
        lag, power = figure_terms(word.e, word.lanes, word.sat, *self.previous)
        self.pending.append((word, lag, power))
        searched = self.pending.popleft()
        dut.rst_n.value = rst_n
        dut.cfg_i.value = pack_fields(CFG_FIELDS, self.cfg)
        dut.cdr_lock_i.value = int(self.lock)
        dut.restore_i.value = restore
        dut.first_capture_i.value = first_capture
        dut.reload_i.value = reload
        dut.e_i.value = pack_lanes(word.e, E_W)
        dut.sat_lane_i.value = pack_lanes(word.sat, 1)
        dut.lane_set_i.value = pack_lanes(word.lanes, 1)
        dut.tap_mark_i.value = int(word.tap_mark)
        dut.table_alpha_i.value = self.table_alpha
        dut.considered_i.value = int(searched is not None and searched[0].considered)
        await Timer(1, unit="ns")

        # outputs of this cycle
        cfg = search_cfg(self.cfg)
        if not rst_n:
            self.model = AlphaSearch()
        got = unpack_status(dut.status_o.value.to_unsigned())
        on = int(dut.search_on_o.value)
        value = dut.value_o.value.to_unsigned()
        pulse = dut.step_o.value.to_unsigned()
        step = 0 if not pulse & 2 else (1 if pulse & 1 else -1)
        expected = model_status(self.model)
        assert got == expected, f"cycle {self.cycle}: status {got}, model expects {expected}"
        expected_on = int(self.model.state != SEARCH_PRE)
        assert on == expected_on, f"cycle {self.cycle}: search_on {on}, model expects {expected_on}"
        assert step == self.model.step, f"cycle {self.cycle}: step {step}, model expects {self.model.step}"
        if expected_on:
            expected_value = self.model.value(cfg)
            assert value == expected_value, f"cycle {self.cycle}: value {value}, model expects {expected_value}"
        self.trace.append((got, on, value if on else None))
        if step:
            self.steps.append((self.cycle, step))

        # end of the cycle
        if rst_n:
            taken = None
            if searched is not None:
                item, item_lag, item_power = searched
                taken = (item.considered, item_lag, item_power, item.table_alpha, item.tap_mark)
            self.model.cycle(cfg, self.lock, bool(restore or first_capture or reload), self.table_alpha, taken)
        self.previous = (word.e[-1], (word.sat[-1], word.sat[-2])) if rst_n else (0, (False, False))
        self.presented.append(value if on else self.table_alpha)
        table_alpha = self.presented.popleft()
        self.run_index = 0 if table_alpha != self.table_alpha else self.run_index + 1
        self.table_alpha = table_alpha
        self.cycle += 1
        await FallingEdge(dut.clk)
        return got, on, value

    async def run(self, words):
        return [await self.step(word) for word in words]

    async def idle(self, count):
        return [await self.step() for _ in range(count)]

    async def until(self, condition, limit, make_word):
        """Step with make_word() until condition(status) holds; returns the cycles it took"""
        for count in range(limit):
            got, _, _ = await self.step(make_word())
            if condition(got):
                return count + 1
        raise AssertionError(f"condition not met within {limit} cycles")

    def status(self):
        return model_status(self.model)

    def value(self):
        return self.model.value(search_cfg(self.cfg))

    async def blocks(self, make_word, count, limit=4000):
        """Run until count further blocks are compared or the search leaves RUN"""
        target = self.status()["blocks"] + count
        await self.until(lambda got: got["blocks"] >= target or got["state"] != SEARCH_RUN, limit * count,
                         make_word)


async def started(dut, seed=1, centre=20, **fields):
    """Bench out of reset with the fields given, the search entered in RUN from a table alpha"""
    bench = Bench(dut, seed)
    bench.cfg.update(fields)
    await bench.start()
    bench.table_alpha = centre
    bench.presented = deque([centre] * TABLE_DELAY)
    await bench.step()
    assert bench.status()["state"] == SEARCH_RUN and bench.status()["centre"] == min(centre, bench.cfg["alpha_max"])
    return bench


def uniform(bench, pairs):
    """A word of pairs decided with the bench's table alpha"""
    return pair_word(pairs, bench.table_alpha)


# --- directed cases

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def start_settle_and_step(dut):
    """Start and settling words add nothing; a positive lag-1 sum steps down, a negative one up, by one."""
    bench = await started(dut, start_words=6, settle_words=4, block_words=5)

    # words outside the measured part carry a large sum of the other sign
    def figure():
        return uniform(bench, [(2, 3)] if bench.measured() else [(-100, 100)])

    await bench.blocks(figure, 1)
    assert bench.status() == {"centre": 19, "state": SEARCH_RUN, "reversals": 0, "blocks": 1}
    assert bench.steps and bench.steps[-1][1] == -1

    # the next block has no start count, and a negative sum steps up again with a reversal
    def negative():
        return uniform(bench, [(-2, 3)] if bench.measured() else [(100, 100)])
    await bench.blocks(negative, 1)
    dut._log.info("steps %s, status %s", bench.steps, bench.status())
    assert bench.status() == {"centre": 20, "state": SEARCH_RUN, "reversals": 1, "blocks": 2}
    assert [step for _, step in bench.steps] == [-1, 1]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def known_figures(dut):
    """Exact block sums: g = 64*C + lag_bias*S decides at one pair from a tie, and a tie steps nothing."""
    bench = await started(dut, start_words=0, settle_words=2, block_words=10, lag_bias=6)
    pairs = N_LANES // 2

    # a pair (32, -3) adds -96 to C and 1,024 to S, and 64 * 96 = 6 * 1,024
    for name, extra, expected in (("tie", 0, 0), ("C one pair lower", -1, 1), ("C one pair higher", 1, -1)):
        centre = bench.status()["centre"]

        def figure():
            if not bench.measured():
                return uniform(bench, [(100, -100)])
            y = -3 + (extra if bench.last_measured() else 0)
            return uniform(bench, [(32, y)] + [(32, -3)] * (pairs - 1))

        await bench.blocks(figure, 1)
        lag = bench.cfg["block_words"] * pairs * -96 + 32 * extra
        power = bench.cfg["block_words"] * pairs * 1024
        g = 64 * lag + 6 * power
        moved = bench.status()["centre"] - centre
        dut._log.info("%s: C %d, S %d, g %d, moved %+d (expected %+d)", name, lag, power, g, moved, expected)
        assert (g > 0) - (g < 0) == -expected
        assert moved == expected, f"{name}: moved {moved}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def large_sums(dut):
    """Full-scale errors over long blocks keep the sums and the bias product exact at a tie and one unit off it."""
    bench = await started(dut, start_words=0, settle_words=0, block_words=3000, lag_bias=15)
    pairs = N_LANES // 2

    # a pair (-128, 30) gives -3,840 against a power of 16,384, and 64 * 3,840 = 15 * 16,384
    for name, tail, expected in (("tie", 30, 0), ("C one pair lower", 31, 1), ("C one pair higher", 29, -1)):
        centre = bench.status()["centre"]

        def figure():
            y = tail if bench.last_measured() else 30
            return uniform(bench, [(-128, y)] + [(-128, 30)] * (pairs - 1))
        await bench.blocks(figure, 1, limit=4000)
        moved = bench.status()["centre"] - centre
        dut._log.info("full scale, %s: moved %+d (expected %+d)", name, moved, expected)
        assert moved == expected, f"{name}: moved {moved}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reversals_and_hold(dut):
    """The centre walks to the crossing of the lag-1 sum, reverses there, and holds after the programmed count."""
    bench = await started(dut, centre=21, start_words=0, settle_words=2, block_words=4, reversals=3)

    # the sum crosses zero between 26 and 27
    def figure():
        x = 2 * bench.table_alpha - 53
        return uniform(bench, [(1, x)])

    centres = []
    while bench.status()["state"] == SEARCH_RUN and len(centres) < 30:
        await bench.blocks(figure, 1)
        centres.append(bench.status()["centre"])
    dut._log.info("centres %s, status %s", centres, bench.status())
    assert centres == [22, 23, 24, 25, 26, 27, 26, 27, 26]
    assert bench.status() == {"centre": 26, "state": SEARCH_HELD, "reversals": 3, "blocks": 9}

    # held: loss of lock, the freeze, tap marks and any figure change nothing
    bench.lock = False
    bench.cfg["alpha_freeze"] = 1
    await bench.run([uniform(bench, [(127, 127)]) for _ in range(20)])
    await bench.run([bench.word(tap_mark=True) for _ in range(3)])
    bench.lock = True
    bench.cfg["alpha_freeze"] = 0
    await bench.run([uniform(bench, [(127, -127)]) for _ in range(100)])
    assert bench.status() == {"centre": 26, "state": SEARCH_HELD, "reversals": 3, "blocks": 9}
    assert bench.value() == 26


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bounds(dut):
    """A figure that keeps pushing stops the centre at alpha_max or at 0, and a lowered alpha_max caps the value."""
    bench = await started(dut, alpha_max=23, start_words=0, settle_words=1, block_words=3, reversals=2)
    await bench.blocks(lambda: uniform(bench, [(3, -5)]), 12)
    presented = [value for _, on, value in bench.trace if on]
    dut._log.info("upward: status %s, largest value %d", bench.status(), max(presented))
    assert max(presented) == 23
    assert bench.status() == {"centre": 23, "state": SEARCH_HELD, "reversals": 2, "blocks": 5}

    # a restart from a table alpha near 0 with a positive sum
    await bench.step(bench.word(), restore=1)
    assert bench.status()["state"] == SEARCH_PRE and bench.status()["centre"] == 23
    bench.cfg.update(alpha_max=48, reversals=3)
    bench.table_alpha = 2
    bench.presented = deque([2] * TABLE_DELAY)
    await bench.step()
    await bench.blocks(lambda: uniform(bench, [(3, 5)]), 12)
    assert bench.status() == {"centre": 0, "state": SEARCH_HELD, "reversals": 3, "blocks": 5}

    # alpha_max lowered below the centre caps the value, and a step up from there is blocked
    await bench.step(bench.word(), first_capture=1)
    bench.table_alpha = 30
    bench.presented = deque([30] * TABLE_DELAY)
    await bench.step()
    assert bench.status()["centre"] == 30
    bench.cfg["alpha_max"] = 12
    await bench.idle(TABLE_DELAY + 1)
    assert bench.value() == 12
    await bench.blocks(lambda: uniform(bench, [(3, -5)]), 1)
    assert bench.status() == {"centre": 30, "state": SEARCH_RUN, "reversals": 1, "blocks": 1}
    dut._log.info("lowered alpha_max: value %d, status %s", bench.value(), bench.status())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def freeze_lock_and_marks(dut):
    """Freeze and a lock drop restart the block and drop a compare; a tap mark restarts the start count."""
    bench = await started(dut, start_words=5, settle_words=2, block_words=4)
    figure = lambda: uniform(bench, [(2, 3)])  # noqa: E731

    # freeze in the middle of a block
    await bench.until(lambda got: bench.model.count == 3, 200, figure)
    bench.cfg["alpha_freeze"] = 1
    frozen = await bench.run([figure() for _ in range(20)])
    assert {value for _, _, value in frozen} == {20} and bench.model.count == 0
    bench.cfg["alpha_freeze"] = 0

    # a lock drop during the compare drops it
    await bench.until(lambda got: bench.model.compare_stage == 2, 200, figure)
    bench.lock = False
    await bench.step(figure())
    bench.lock = True
    await bench.run([bench.word(considered=False) for _ in range(5)])
    assert bench.status()["blocks"] == 0 and bench.status()["centre"] == 20

    # a tap mark searched during the compare keeps it and restarts the start count
    blocks = bench.status()["blocks"]
    while bench.ahead().compare_stage != 0:
        await bench.step(figure())
    while bench.ahead().compare_stage != 1:
        await bench.step(figure())
    blocks = bench.ahead().blocks
    await bench.step(bench.word(tap_mark=True))
    unconsidered = [bench.word(considered=False) for _ in range(COMPARE_CYCLES + 1)]
    await bench.run(unconsidered)
    dut._log.info("freeze, lock drop and tap mark: status %s, start count %d", bench.status(),
                  bench.model.start_count)
    assert bench.status()["blocks"] == blocks + 1, "the tap mark dropped the compare"
    assert bench.model.start_count == 0, "the tap mark did not restart the start count"

    # a tap mark in the middle of a block restarts it
    while bench.ahead().count != 4:
        await bench.step(figure())
    await bench.step(bench.word(tap_mark=True))
    await bench.run([bench.word(considered=False) for _ in range(CONSIDER_DELAY)])
    assert bench.model.count == 0 and bench.model.start_count == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restarts(dut):
    """Every restart source returns to PRE with the centre kept, and RUN reloads it from the table alpha."""
    bench = await started(dut, start_words=2, settle_words=1, block_words=2)
    figure = lambda: uniform(bench, [(2, 3)])  # noqa: E731
    sources = [("restore", dict(restore=1)), ("first capture", dict(first_capture=1)), ("reload", dict(reload=1)),
               ("search_enable", {}), ("alpha_enable", {})]
    for index, (name, pulse) in enumerate(sources):
        await bench.blocks(figure, 1)
        before = bench.status()
        assert before["state"] == SEARCH_RUN and before["blocks"] >= 1
        if name in ("search_enable", "alpha_enable"):
            bench.cfg[name] = 0
            await bench.step(figure())
            bench.cfg[name] = 1
        else:
            await bench.step(figure(), **pulse)
        after = bench.status()
        dut._log.info("%s: %s before, %s after", name, before, after)
        assert after == {"centre": before["centre"], "state": SEARCH_PRE, "reversals": 0, "blocks": 0}

        # PRE waits for lock and a clear freeze, then loads min(table alpha, alpha_max)
        bench.lock = False
        await bench.idle(3)
        bench.lock = True
        bench.cfg["alpha_freeze"] = 1
        await bench.idle(2)
        assert bench.status()["state"] == SEARCH_PRE
        bench.cfg["alpha_freeze"] = 0
        table = [30, 50, 7, 0, 44][index]
        bench.cfg["alpha_max"] = 40 if table == 50 else 48
        bench.table_alpha = table
        bench.presented = deque([table] * TABLE_DELAY)
        await bench.step()
        assert bench.status()["state"] == SEARCH_RUN and bench.status()["centre"] == min(table, bench.cfg["alpha_max"])

    # rst_n in the middle of a run clears the centre too
    await bench.blocks(figure, 1)
    await bench.step(rst_n=0)
    await bench.step(rst_n=0)
    assert bench.status() == {"centre": 0, "state": SEARCH_PRE, "reversals": 0, "blocks": 0}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def marks_across_words(dut):
    """Marks and errors of the last two lanes of a word reach lanes 0 and 1 of the next word."""
    bench = await started(dut, start_words=0, settle_words=0, block_words=1, reversals=15)
    rng = bench.rng

    # every block is one word, so each step shows the sign of that word's terms alone
    seen = {-1: 0, 1: 0}
    for _ in range(60):
        e = [0] * N_LANES
        e[0] = rng.choice([-90, 90])
        e[1] = rng.choice([-90, 90])
        e[-1] = rng.choice([-50, 50])
        sat = [False] * N_LANES
        sat[-1] = rng.random() < 0.3
        sat[-2] = rng.random() < 0.3
        await bench.step(Word(e, sat=sat, table_alpha=bench.table_alpha))
        await bench.run([bench.word(considered=False) for _ in range(CONSIDER_DELAY + COMPARE_CYCLES + 1)])
        if bench.steps:
            seen[bench.steps[-1][1]] += 1
    dut._log.info("one-word blocks: %d steps down, %d up, status %s", seen[-1], seen[1], bench.status())
    assert seen[-1] > 5 and seen[1] > 5


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_traffic(dut):
    """Random fields, lock, restarts, marks, lane sets, considered flags and resets, bit-exact cycle by cycle."""
    bench = await started(dut, seed=7)
    rng = bench.rng
    states = set()
    for block in range(400):
        if rng.random() < 0.3:
            bench.cfg.update(lag_bias=rng.randrange(16), reversals=rng.randrange(16), start_words=rng.randrange(5),
                             settle_words=rng.randrange(4), block_words=rng.randrange(6),
                             alpha_max=rng.choice([0, 5, 30, 48, 63]))
        if rng.random() < 0.1:
            bench.cfg["alpha_freeze"] = int(rng.random() < 0.5)
        if rng.random() < 0.05:
            bench.cfg["search_enable"] = int(rng.random() < 0.8)
        bench.lock = rng.random() < 0.9
        for _ in range(rng.randrange(5, 40)):
            e = [rng.choice([-128, 127, rng.randrange(-128, 128)]) for _ in range(N_LANES)]
            word = Word(e, [rng.random() < 0.1 for _ in range(N_LANES)], [rng.random() < 0.8 for _ in range(N_LANES)],
                        bench.table_alpha, rng.random() < 0.85, rng.random() < 0.01)
            pulses = {}
            if rng.random() < 0.01:
                pulses[rng.choice(["restore", "first_capture", "reload"])] = 1
            if rng.random() < 0.002:
                pulses["rst_n"] = 0
            await bench.step(word, **pulses)
            states.add(bench.status()["state"])
        if block % 100 == 99:
            dut._log.info("block %d: status %s, %d steps", block, bench.status(), len(bench.steps))
    assert states == {SEARCH_PRE, SEARCH_RUN, SEARCH_HELD}, f"states seen {states}"
    assert len(bench.steps) > 20


@pytest.mark.parametrize("lanes", [16, 32])
def test_alpha_search_unit_sim(lanes):
    simrun.run(f"alpha/search_{lanes}", "jw_alpha_search", simrun.read_filelist("front_unit.f"),
               "test_alpha_search_unit", parameters={"N_LANES": lanes}, extra_env={"JW_SEARCH_LANES": str(lanes)})
