"""Alpha search unit test against the model"""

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
from model.level import SEARCH_HELD, SEARCH_PRE, SEARCH_RUN, AlphaSearch  # noqa: E402

N_LANES = 16
MLSE_EN = int(os.environ.get("JW_SEARCH_MLSE", "1"))
E_W = 8
TIMEOUT_US = 4000

# The S10 word enters in cycle t_m + 10 with its errors, lane flags and table alpha, and its
# considered flag follows in its search cycle t_m + 12.
CONSIDER_DELAY = 2

# The bench brings a presented value to its own table alpha after this many cycles, as the
# update path of the levels does.
TABLE_DELAY = 7

# Fields of jw_level_cfg_t, most significant first
CFG_FIELDS = (
    ("level_enable", 1), ("alpha_enable", 1), ("level_freeze", 1), ("alpha_freeze", 1),
    ("level_shift", 4), ("alpha_shift", 4), ("dec_shift", 3), ("alpha_max", 6), ("level_mean", 8),
    ("stride", 8), ("first", 8), ("search_enable", 1), ("delta", 3), ("reversals", 4),
    ("block_words", 16), ("settle_words", 16),
)
CFG_RESET = {"level_enable": 1, "alpha_enable": 1, "level_shift": 8, "alpha_shift": 10, "alpha_max": 48,
             "search_enable": 1, "delta": 2, "reversals": 4, "block_words": 6, "settle_words": 3}

# jw_search_status_t, least significant first
STATUS_FIELDS = (("centre", 6), ("state", 2), ("reversals", 4), ("groups", 16))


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
            "groups": word >> 16}


def pack_lanes(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def search_cfg(cfg):
    """The model's view of the fields."""
    return {"enable": bool(cfg["search_enable"]), "delta": cfg["delta"], "reversals": cfg["reversals"],
            "block_words": cfg["block_words"], "settle_words": cfg["settle_words"],
            "alpha_enable": bool(cfg["alpha_enable"]), "alpha_freeze": bool(cfg["alpha_freeze"]),
            "alpha_max": cfg["alpha_max"]}


def errors_for(total, n_lanes=N_LANES):
    """Errors of one word whose squares over every lane add up to total."""
    errors = []
    left = total
    for _ in range(n_lanes):
        root = min(int(left ** 0.5), 127)
        errors.append(root)
        left -= root * root
    assert left == 0, f"{total} is not a sum of {n_lanes} squares of at most 127"
    return errors


class Word:
    """One S10 word: errors, lane flags, the table alpha that decided it and its considered flag"""

    def __init__(self, e, ok, table_alpha, considered=True, index=0):
        self.e = list(e)
        self.ok = [bool(v) for v in ok]
        self.table_alpha = int(table_alpha)
        self.considered = bool(considered)
        self.index = index

    def figure(self):
        return sum(int(v) * int(v) for v, keep in zip(self.e, self.ok) if keep)


class Bench:
    """Drives one S10 word per cycle and checks every output of the cycle against the model"""

    def __init__(self, dut, mlse, seed):
        self.dut = dut
        self.mlse = bool(mlse)
        self.rng = random.Random(seed)
        self.model = AlphaSearch(self.mlse)
        self.cfg = {name: CFG_RESET.get(name, 0) for name, _ in CFG_FIELDS}
        self.cycle = 0
        self.lock = True
        self.pending = deque([None] * CONSIDER_DELAY)
        self.presented = deque([0] * TABLE_DELAY)
        self.table_alpha = 0
        self.run_index = 0
        self.trace = []
        assert len(dut.cfg_i) == sum(w for _, w in CFG_FIELDS), "jw_level_cfg_t layout changed"
        assert len(dut.status_o) == sum(w for _, w in STATUS_FIELDS), "jw_search_status_t layout changed"
        assert len(dut.e_i) == E_W * N_LANES

    async def start(self):
        dut = self.dut
        for name in ("cfg_i", "cdr_lock_i", "restore_i", "first_capture_i", "reload_i", "lane_ok_i", "e_i",
                     "table_alpha_i", "considered_i"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        await FallingEdge(dut.clk)
        for _ in range(3):
            await self.step(rst_n=0)
        dut._log.info("%d lanes, MLSE_EN %d, out of reset", N_LANES, int(self.mlse))

    # words
    def word(self, total=None, e=None, ok=None, considered=True):
        """A word decided with the bench's table alpha, with a given figure or given errors"""
        if e is None:
            e = errors_for(total) if total is not None else [self.rng.randrange(-128, 128) for _ in range(N_LANES)]
        if ok is None:
            ok = [1] * N_LANES
        return Word(e, ok, self.table_alpha, considered, self.run_index)

    def settling(self):
        """True for a word that opens a block, when every word is considered and one group runs.

        A block starts with the first word at a new table alpha, and blocks 1 and 2 share one value.
        """
        return self.run_index % (self.cfg["settle_words"] + max(self.cfg["block_words"], 1)) < \
            self.cfg["settle_words"]

    # one cycle
    async def step(self, word=None, rst_n=1, restore=0, first_capture=0, reload=0):
        """Drive one cycle with word at S10 (None for an unconsidered word); returns the outputs"""
        dut = self.dut
        if word is None:
            word = Word([self.rng.randrange(-128, 128) for _ in range(N_LANES)],
                        [self.rng.randrange(2) for _ in range(N_LANES)], self.table_alpha, False)
        self.pending.append(word)
        searched = self.pending.popleft()
        dut.rst_n.value = rst_n
        dut.cfg_i.value = pack_fields(CFG_FIELDS, self.cfg)
        dut.cdr_lock_i.value = int(self.lock)
        dut.restore_i.value = restore
        dut.first_capture_i.value = first_capture
        dut.reload_i.value = reload
        dut.e_i.value = pack_lanes(word.e, E_W)
        dut.lane_ok_i.value = pack_lanes(word.ok, 1)
        dut.table_alpha_i.value = word.table_alpha
        dut.considered_i.value = int(searched is not None and searched.considered)
        await Timer(1, unit="ns")

        # outputs of this cycle
        cfg = search_cfg(self.cfg)
        if not rst_n:
            self.model = AlphaSearch(self.mlse)
        got = unpack_status(dut.status_o.value.to_unsigned())
        on = int(dut.search_on_o.value)
        value = dut.value_o.value.to_unsigned()
        expected = model_status(self.model)
        assert got == expected, f"cycle {self.cycle}: status {got}, model expects {expected}"
        expected_on = int(self.model.state != SEARCH_PRE)
        assert on == expected_on, f"cycle {self.cycle}: search_on {on}, model expects {expected_on}"
        if expected_on:
            expected_value = self.model.value(cfg)
            assert value == expected_value, f"cycle {self.cycle}: value {value}, model expects {expected_value}"
        self.trace.append((got, on, value if on else None))

        # end of the cycle
        if rst_n:
            taken = None
            if searched is not None:
                taken = (searched.considered, searched.figure(), searched.table_alpha)
            self.model.cycle(cfg, self.lock, bool(restore or first_capture or reload), word.table_alpha, taken)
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


async def started(dut, seed=1, **fields):
    """Bench out of reset with the fields given, the search entered in RUN from table alpha 20"""
    bench = Bench(dut, MLSE_EN, seed)
    bench.cfg.update(fields)
    await bench.start()
    bench.table_alpha = 20
    bench.presented = deque([20] * TABLE_DELAY)
    await bench.step()
    assert bench.status()["state"] == SEARCH_RUN and bench.status()["centre"] == min(20, bench.cfg["alpha_max"])
    return bench


def side_figure(low, high):
    """A figure per word by the alpha that decided it: low below the centre, high above"""
    def figure(bench):
        centre = bench.status()["centre"]
        return bench.word(low if bench.table_alpha < centre else high)
    return figure


async def run_groups(bench, figure, groups, limit_per_group=400):
    """Run until the given number of further groups are compared"""
    target = bench.status()["groups"] + groups
    await bench.until(lambda got: got["groups"] >= target or got["state"] != SEARCH_RUN,
                      limit_per_group * groups, lambda: figure(bench))


# --- directed cases

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def block_order_and_step(dut):
    """Blocks run at vL, vH, vH, vL; settling words add nothing; the smaller figure side wins by one step."""
    bench = await started(dut, delta=3, settle_words=4, block_words=5)
    span = bench.cfg["settle_words"] + bench.cfg["block_words"]

    # settling words carry a large figure on the high side, measured words favour it
    def figure():
        if bench.table_alpha > 20:
            return bench.word(16 * 127 * 127 if bench.settling() else 300)
        return bench.word(0 if bench.settling() else 400)

    values = []
    while bench.status()["groups"] == 0:
        _, _, value = await bench.step(figure())
        values.append(value)

    # the presented values with their run lengths, and the words counted in each run
    runs = []
    for value in values:
        if runs and runs[-1][0] == value:
            runs[-1][1] += 1
        else:
            runs.append([value, 1])
    dut._log.info("presented runs %s, centre %d after the group", runs, bench.status()["centre"])
    assert [run[0] for run in runs] == [17, 23, 17]
    assert runs[0][1] >= span + TABLE_DELAY and runs[1][1] >= 2 * span + TABLE_DELAY
    assert runs[2][1] >= span + TABLE_DELAY + 4, "the compare did not keep vL for four cycles"
    assert bench.status()["centre"] == 21 and bench.status()["reversals"] == 0
    assert bench.value() == 18


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def known_figures(dut):
    """Exact side sums: a tie steps nothing, one unit of e squared on one side decides, the weights apply."""
    bench = await started(dut, delta=2, settle_words=2, block_words=3)
    span = bench.cfg["settle_words"] + bench.cfg["block_words"]

    # 221 : 229 is the ratio of the MLSE weights of 18 and 22, so at centre 20 that build sees a tie
    cases = [("weighted tie", 221, 229, 0), ("equal sums", 200, 200, 0), ("high side one less", 200, 200, 1)]
    for name, low, high, less in cases:
        centre = bench.status()["centre"]
        vl, vh = centre - 2, centre + 2

        # blocks 1 and 2 are one run of vH, and the last word of block 2 carries the unit less
        def figure():
            if bench.table_alpha < centre:
                return bench.word(low)
            return bench.word(high - less if bench.run_index == 2 * span - 1 else high)

        # the step from the exact sums and weights
        measured = 2 * bench.cfg["block_words"]
        low_sum, high_sum = measured * low, measured * high - less
        weights = (4096 + vl * vl, 4096 + vh * vh) if bench.mlse else (1, 1)
        low_product, high_product = low_sum * weights[1], high_sum * weights[0]
        step = (low_product > high_product) - (low_product < high_product)

        groups = bench.status()["groups"]
        await run_groups(bench, lambda _: figure(), 1)
        assert bench.status()["groups"] == groups + 1
        moved = bench.status()["centre"] - centre
        dut._log.info("%s: centre %d, sums %d and %d, products %d and %d, moved %+d (expected %+d)", name, centre,
                      low_sum, high_sum, low_product, high_product, moved, step)
        assert moved == step, f"{name}: moved {moved}, expected {step}"
        if name == "weighted tie":
            assert step == (0 if bench.mlse else -1)
        if name == "high side one less":
            assert step == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reversals_and_hold(dut):
    """The centre walks to the minimum, reverses there, and holds after the programmed count of reversals."""
    bench = await started(dut, delta=1, reversals=3, settle_words=2, block_words=4)

    # the figure has its minimum between 26 and 27, so every step from there reverses
    def figure(bench):
        return bench.word(16 * 10 + (2 * bench.table_alpha - 53) ** 2)

    centres = []
    while bench.status()["state"] == SEARCH_RUN and len(centres) < 30:
        await run_groups(bench, figure, 1)
        centres.append(bench.status()["centre"])
        dut._log.info("group %d: centre %d, reversals %d", bench.status()["groups"], centres[-1],
                      bench.status()["reversals"])
    assert centres == [21, 22, 23, 24, 25, 26, 27, 26, 27, 26]
    assert bench.status() == {"centre": 26, "state": SEARCH_HELD, "reversals": 3, "groups": 10}

    # held: loss of lock, the freeze and any figure change nothing
    bench.lock = False
    bench.cfg["alpha_freeze"] = 1
    await bench.run([bench.word(16 * 127 * 127) for _ in range(40)])
    bench.lock = True
    bench.cfg["alpha_freeze"] = 0
    await bench.run([bench.word(0) for _ in range(100)])
    assert bench.status() == {"centre": 26, "state": SEARCH_HELD, "reversals": 3, "groups": 10}
    assert bench.value() == 26


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bounds(dut):
    """A figure that falls with alpha stops the centre at alpha_max, one that rises stops it at 0."""
    bench = await started(dut, alpha_max=23, delta=2, reversals=2, settle_words=1, block_words=3)
    falling = lambda bench: bench.word(16 * 200 - 4 * bench.table_alpha)  # noqa: E731
    await run_groups(bench, falling, 12)
    presented = [value for _, on, value in bench.trace if on]
    dut._log.info("falling figure: centre %d, state %d, reversals %d, largest value %d", bench.status()["centre"],
                  bench.status()["state"], bench.status()["reversals"], max(presented))
    assert max(presented) == 23 and bench.status()["centre"] == 23
    assert bench.status()["state"] == SEARCH_HELD and bench.status()["reversals"] == 2

    # a restart from a table alpha near 0 with a rising figure
    bench.cfg.update(alpha_max=48, reversals=3)
    await bench.step(bench.word(100), restore=1)
    assert bench.status()["state"] == SEARCH_PRE
    bench.table_alpha = 2
    bench.presented = deque([2] * TABLE_DELAY)
    await bench.step()
    assert bench.status()["centre"] == 2
    rising = lambda bench: bench.word(16 * 10 + 4 * bench.table_alpha)  # noqa: E731
    await run_groups(bench, rising, 12)
    presented = [value for _, on, value in bench.trace[-2000:] if on]
    dut._log.info("rising figure: centre %d, state %d, reversals %d", bench.status()["centre"],
                  bench.status()["state"], bench.status()["reversals"])
    assert bench.status() == {"centre": 0, "state": SEARCH_HELD, "reversals": 3, "groups": 5}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def freeze_and_lock(dut):
    """Freeze presents the centre and counts nothing; a lock drop restarts the group, also during the compare."""
    bench = await started(dut, delta=2, settle_words=2, block_words=4)
    figure = side_figure(300, 100)

    # freeze in block 1
    await bench.until(lambda got: bench.model.block == 1 and bench.model.count == 3, 200, lambda: figure(bench))
    bench.cfg["alpha_freeze"] = 1
    frozen = await bench.run([figure(bench) for _ in range(30)])
    assert {value for _, _, value in frozen} == {20}
    assert bench.model.block == 0 and bench.model.count == 0
    bench.cfg["alpha_freeze"] = 0
    _, _, value = await bench.step(figure(bench))
    assert value == 18 and bench.status()["groups"] == 0

    # a lock drop in the middle of the compare drops it
    await bench.until(lambda got: bench.model.compare_stage == 2, 400, lambda: figure(bench))
    bench.lock = False
    await bench.step(figure(bench))
    bench.lock = True
    await bench.run([figure(bench) for _ in range(10)])
    assert bench.status()["groups"] == 0 and bench.status()["centre"] == 20
    dut._log.info("freeze and lock drop: centre %d, groups %d", bench.status()["centre"], bench.status()["groups"])

    # the next full group steps up
    await run_groups(bench, figure, 1)
    assert bench.status()["groups"] == 1 and bench.status()["centre"] == 21


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restarts(dut):
    """Every restart source returns to PRE with the centre kept, and RUN reloads it from the table alpha."""
    bench = await started(dut, delta=2, settle_words=1, block_words=2)
    figure = side_figure(300, 100)
    sources = [
        ("restore", dict(restore=1)),
        ("first capture", dict(first_capture=1)),
        ("reload", dict(reload=1)),
        ("search_enable", {}),
        ("alpha_enable", {}),
    ]
    for index, (name, pulse) in enumerate(sources):
        await run_groups(bench, figure, 1)
        before = bench.status()
        assert before["state"] == SEARCH_RUN and before["groups"] >= 1
        if name in ("search_enable", "alpha_enable"):
            bench.cfg[name] = 0
            await bench.step(figure(bench))
            bench.cfg[name] = 1
        else:
            await bench.step(figure(bench), **pulse)
        after = bench.status()
        dut._log.info("%s: %s before, %s after", name, before, after)
        assert after == {"centre": before["centre"], "state": SEARCH_PRE, "reversals": 0, "groups": 0}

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
        assert bench.status()["state"] == SEARCH_RUN and bench.status()["centre"] == min(table, 40 if table == 50 else 48)

    # rst_n in the middle of a run clears the centre too
    await run_groups(bench, figure, 1)
    await bench.step(rst_n=0)
    await bench.step(rst_n=0)
    assert bench.status() == {"centre": 0, "state": SEARCH_PRE, "reversals": 0, "groups": 0}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def large_sums(dut):
    """Full-scale errors on every lane over long blocks keep the sums exact on both sides."""
    bench = await started(dut, delta=1, settle_words=0, block_words=400)
    full = [-128] * N_LANES

    # one lane of the last word of block 0 is smaller, so the low side wins by 255
    def figure(bench):
        word = bench.word(e=full)
        if bench.table_alpha < 20 and bench.run_index == 399 and bench.status()["groups"] == 0:
            word.e[5] = 127
        return word
    await run_groups(bench, figure, 1, limit_per_group=2000)

    # the DFE build sees the 255, the MLSE build weighs the sides by 4096 + 19**2 and 4096 + 21**2
    high_sum = 2 * 400 * N_LANES * 128 * 128
    low_sum = high_sum - (128 * 128 - 127 * 127)
    weights = (4096 + 19 ** 2, 4096 + 21 ** 2) if bench.mlse else (1, 1)
    low_product, high_product = low_sum * weights[1], high_sum * weights[0]
    step = (low_product > high_product) - (low_product < high_product)
    dut._log.info("full-scale sums %d and %d, products %d and %d: centre %d, expected %d", low_sum, high_sum,
                  low_product, high_product, bench.status()["centre"], 20 + step)
    assert step == (1 if bench.mlse else -1)
    assert bench.status()["centre"] == 20 + step


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_traffic(dut):
    """Random fields, lock, restarts, lane flags, considered flags and resets, bit-exact cycle by cycle."""
    bench = await started(dut, seed=7)
    rng = bench.rng
    states = set()
    for block in range(300):
        if rng.random() < 0.3:
            bench.cfg.update(delta=rng.randrange(8), reversals=rng.randrange(16), settle_words=rng.randrange(4),
                             block_words=rng.randrange(6), alpha_max=rng.choice([0, 5, 30, 48, 63]))
        if rng.random() < 0.1:
            bench.cfg["alpha_freeze"] = int(rng.random() < 0.5)
        if rng.random() < 0.05:
            bench.cfg["search_enable"] = int(rng.random() < 0.8)
        bench.lock = rng.random() < 0.9
        for _ in range(rng.randrange(5, 40)):
            e = [rng.choice([-128, 127, rng.randrange(-128, 128)]) for _ in range(N_LANES)]
            ok = [int(rng.random() < 0.8) for _ in range(N_LANES)]
            pulses = {}
            if rng.random() < 0.01:
                pulses[rng.choice(["restore", "first_capture", "reload"])] = 1
            if rng.random() < 0.002:
                pulses["rst_n"] = 0
            await bench.step(Word(e, ok, bench.table_alpha, rng.random() < 0.85), **pulses)
            states.add(bench.status()["state"])
        if block % 100 == 99:
            dut._log.info("block %d: status %s", block, bench.status())
    assert states == {SEARCH_PRE, SEARCH_RUN, SEARCH_HELD}, f"states seen {states}"


BUILDS = {"mlse": 1, "dfe": 0}


@pytest.mark.parametrize("build", list(BUILDS))
def test_alpha_search_unit_sim(build):
    simrun.run(f"alpha/search_{build}", "jw_alpha_search", simrun.read_filelist("front_unit.f"),
               "test_alpha_search_unit", parameters={"N_LANES": N_LANES, "MLSE_EN": BUILDS[build]},
               extra_env={"JW_SEARCH_MLSE": str(BUILDS[build])})
