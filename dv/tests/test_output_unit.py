"""Output unit tests."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import simrun

N_LANES = 16
WIDTH = 2 * N_LANES
PRBS_ORDER = 31
PRBS_TAP = 28

# The checker result of a word in the first stage (Sdet+1) shows in the counters and the sync
# bits three cycles later
CHECK_LAT = 3

# Low fields of jw_cfg_t
CFG_LOS_THR_LSB = 0
CFG_CHK_ENABLE = 9
CFG_GEN_ENABLE = 10
CFG_PRECODE_ENABLE = 11

# jw_flags_t bits
FLAG_VALID = 8
FLAG_SAT = 4
FLAG_TAP_MARK = 2
FLAG_THR_MARK = 1

GRAY = {0: (0, 0), 1: (0, 1), 2: (1, 1), 3: (1, 0)}
SYMBOL_OF_GRAY = {bits: symbol for symbol, bits in GRAY.items()}


class Prbs31:
    """Bit stream b[k] = b[k-28] ^ b[k-31], started from 31 ones."""

    def __init__(self):
        self.bits = [1] * PRBS_ORDER

    def take(self, count):
        out = []
        for _ in range(count):
            bit = self.bits[-PRBS_TAP] ^ self.bits[-PRBS_ORDER]
            self.bits.append(bit)
            out.append(bit)
        self.bits = self.bits[-PRBS_ORDER:]
        return out

    def peek(self, count):
        saved = list(self.bits)
        out = self.take(count)
        self.bits = saved
        return out


def symbols_from_bits(bits, precode, previous):
    """Return the decisions whose Gray bits, after precoding removal, are the given bits."""
    symbols = []
    for lane in range(N_LANES):
        g = SYMBOL_OF_GRAY[(bits[2 * lane], bits[2 * lane + 1])]
        d = (g - previous) % 4 if precode else g
        symbols.append(d)
        previous = d
    return symbols


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def bits_to_int(bits):
    return sum(bit << index for index, bit in enumerate(bits))


class Inputs:
    """One cycle of stimulus."""

    def __init__(self, d=None, flags=FLAG_VALID, precode=0, gen=0, chk=0, los_thr=32,
                 clear_err=0, clear_los=0):
        self.d = d if d is not None else [0] * N_LANES
        self.flags = flags
        self.precode = precode
        self.gen = gen
        self.chk = chk
        self.los_thr = los_thr
        self.clear_err = clear_err
        self.clear_los = clear_los

    def cfg(self):
        return ((self.precode << CFG_PRECODE_ENABLE) | (self.gen << CFG_GEN_ENABLE)
                | (self.chk << CFG_CHK_ENABLE) | (self.los_thr << CFG_LOS_THR_LSB))


class OutputModel:
    """Cycle model of jw_output written from the specification."""

    def __init__(self):
        self.carry = 0
        self.stage1_bits = None
        self.stage1_flags = 0
        self.out_bits = None
        self.out_flags = 0
        self.generator = Prbs31()
        self.history = None
        self.previous_checked = False
        self.pending = {}
        self.cycle = 0
        self.sync = 0
        self.sync_lost = 0
        self.err_count = 0
        self.los_count = 0
        self.words_checked = 0
        self.words_loaded = 0

    def visible(self):
        # The loss flag is combinational in the cycle that judges the word
        result = self.pending.get(self.cycle)
        self.sync_lost = int(result is not None and result[0] > result[1] and bool(self.sync))
        return {
            "out_valid": self.out_flags >> 3,
            "out_flags": self.out_flags,
            "out_data": self.out_bits,
            "sync": self.sync,
            "sync_lost": self.sync_lost,
            "err_count": self.err_count,
            "los_count": self.los_count,
        }

    def _check(self, bits, inputs):
        """Checker on the first-stage word, returning its scheduled result or None."""
        valid = bool(self.stage1_flags & FLAG_VALID)
        enabled = bool(inputs.chk)
        result = None
        if valid and enabled and self.previous_checked:
            stream = self.history + bits
            errors = sum(stream[PRBS_ORDER + k] ^ stream[PRBS_ORDER + k - PRBS_TAP] ^ stream[k]
                         for k in range(WIDTH))
            result = (errors, inputs.los_thr)
            self.words_checked += 1
        elif valid and enabled:
            self.words_loaded += 1
        if valid:
            self.history = bits[-PRBS_ORDER:]
        self.previous_checked = valid and enabled
        return result

    def step(self, inputs):
        """Apply the end of the current cycle."""
        # counters and sync
        result = self.pending.pop(self.cycle, None)
        if result is not None:
            errors, los_thr = result
            if errors > los_thr:
                if self.sync:
                    if not inputs.clear_los:
                        self.los_count = min(self.los_count + 1, 2**32 - 1)
                self.sync = 0
            elif errors == 0:
                self.sync = 1
            if not inputs.clear_err:
                self.err_count = min(self.err_count + errors, 2**32 - 1)
        if inputs.clear_err:
            self.err_count = 0
        if inputs.clear_los:
            self.los_count = 0

        # checker and second stage
        if self.stage1_bits is not None:
            result = self._check(self.stage1_bits, inputs)
            if result is not None:
                self.pending[self.cycle + CHECK_LAT - 1] = result
        elif self.stage1_flags & FLAG_VALID:
            raise AssertionError("model: valid word without data")
        if self.stage1_flags & FLAG_VALID:
            generated = self.generator.take(WIDTH)
        else:
            generated = self.generator.peek(WIDTH)
        self.out_bits = generated if inputs.gen else self.stage1_bits
        self.out_flags = self.stage1_flags

        # first stage
        bits = []
        previous = self.carry
        for d in inputs.d:
            g = (d + previous) % 4 if inputs.precode else d
            bits.extend(GRAY[g])
            previous = d
        self.stage1_bits = bits
        self.stage1_flags = inputs.flags
        self.carry = inputs.d[-1]
        self.cycle += 1


class Bench:
    """Drive jw_output and compare every cycle with the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = OutputModel()
        self.cycles = 0
        self.pulses = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self._drive(Inputs(flags=0))
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.model = OutputModel()
        self.pulses = 0

    def _drive(self, inputs):
        dut = self.dut
        dut.d_i.value = pack(inputs.d, 2)
        dut.flags_i.value = inputs.flags
        dut.cfg_i.value = inputs.cfg()
        dut.clear_err_i.value = inputs.clear_err
        dut.clear_los_i.value = inputs.clear_los

    def _compare(self):
        dut = self.dut
        expected = self.model.visible()
        got = {
            "out_valid": int(dut.out_valid_o.value),
            "out_flags": dut.out_flags_o.value.to_unsigned(),
            "sync": int(dut.prbs_sync_o.value),
            "sync_lost": int(dut.prbs_sync_lost_o.value),
            "err_count": dut.prbs_err_count_o.value.to_unsigned(),
            "los_count": dut.prbs_los_count_o.value.to_unsigned(),
        }
        for name, value in got.items():
            assert value == expected[name], (
                f"cycle {self.cycles}: {name} is {value}, expected {expected[name]}")
        if expected["out_valid"]:
            data = dut.out_data_o.value.to_unsigned()
            assert data == bits_to_int(expected["out_data"]), (
                f"cycle {self.cycles}: out_data {data:#x}, expected "
                f"{bits_to_int(expected['out_data']):#x}")
        self.pulses += got["sync_lost"]

    async def cycle(self, inputs):
        """Compare the outputs of this cycle, then drive its inputs."""
        self.dut.rst_n.value = 1
        self._compare()
        self._drive(inputs)
        self.model.step(inputs)
        await FallingEdge(self.dut.clk)
        self.cycles += 1

    async def idle(self, count, **fields):
        for _ in range(count):
            await self.cycle(Inputs(flags=0, **fields))

    def out_data(self):
        return self.dut.out_data_o.value.to_unsigned()


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    return bench


def random_flags(rng, valid_rate=1.0):
    flags = FLAG_VALID if rng.random() < valid_rate else 0
    if rng.random() < 0.2:
        flags |= FLAG_SAT
    if rng.random() < 0.05:
        flags |= FLAG_TAP_MARK
    if rng.random() < 0.05:
        flags |= FLAG_THR_MARK
    return flags


@cocotb.test(timeout_time=200, timeout_unit="us")
async def gray_map_and_bit_order(dut):
    """Directed words give the Gray pairs in time order, with and without precoding."""
    bench = await start(dut)
    dut._log.info("gray map: symbols 0, 1, 2, 3 repeated, precoding off")
    await bench.cycle(Inputs(d=[lane % 4 for lane in range(N_LANES)]))
    await bench.cycle(Inputs(d=[0] * (N_LANES - 1) + [3], precode=1))
    # lanes 0 to 3 give the bits 0,0 0,1 1,1 1,0 from bit 0 upward, which is 0x78 per byte
    value = bench.out_data()
    dut._log.info("gray map: out_data %#x", value)
    assert value == int("78" * (WIDTH // 8), 16)

    dut._log.info("precoding across a word boundary: last symbol 3, next lane 0 symbol 2")
    await bench.cycle(Inputs(d=[2] + [0] * (N_LANES - 1), precode=1))
    await bench.cycle(Inputs(d=[1] * N_LANES, precode=0))
    # (2 + 3) mod 4 = 1 gives 0,1 in lane 0, and (0 + 2) mod 4 = 2 gives 1,1 in lane 1
    value = bench.out_data()
    dut._log.info("precoded word: out_data %#x", value)
    assert value == 0b1110

    dut._log.info("precoding off: the carry is still the last symbol")
    await bench.idle(1)
    value = bench.out_data()
    assert value == int("10" * N_LANES, 2), f"out_data {value:#x}"
    await bench.idle(2)
    dut._log.info("gray map passed after %d cycles", bench.cycles)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def precoding_random(dut):
    """Random words with gaps, precoding toggled, every output word compared."""
    rng = random.Random(11)
    bench = await start(dut)
    precode = 0
    for index in range(400):
        if index % 7 == 0:
            precode = rng.randint(0, 1)
        d = [rng.randint(0, 3) for _ in range(N_LANES)]
        await bench.cycle(Inputs(d=d, flags=random_flags(rng, 0.7), precode=precode))
        if index % 100 == 99:
            dut._log.info("precoding: %d words compared", index + 1)
    await bench.idle(3)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def generator_sequence(dut):
    """The generator continues the PRBS31 stream across gaps and disabled stretches."""
    rng = random.Random(12)
    bench = await start(dut)
    generated = []
    valid_words = 0
    previous_gen = 0
    for index in range(300):
        if int(dut.out_valid_o.value):
            if previous_gen:
                generated.append((valid_words, bench.out_data()))
            valid_words += 1
        gen = 0 if 100 <= index < 130 else 1
        valid = rng.random() < 0.75
        await bench.cycle(Inputs(d=[rng.randint(0, 3) for _ in range(N_LANES)],
                                 flags=FLAG_VALID if valid else 0, gen=gen))
        previous_gen = gen
    await bench.idle(2, gen=1)
    dut._log.info("generator: %d valid words, %d generated", valid_words, len(generated))
    assert len(generated) > 150 and len(generated) < valid_words - 10

    # every valid word advances the stream by one word, generated or not
    reference = Prbs31()
    stream = [bits_to_int(reference.take(WIDTH)) for _ in range(valid_words)]
    assert stream[0] & ((1 << 28) - 1) == 0 and (stream[0] >> 28) & 0x7 == 0x7
    for index, value in generated:
        assert value == stream[index], f"word {index}: {value:#x}, expected {stream[index]:#x}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def checker_clean(dut):
    """Clean PRBS31 data, with precoding off and on, gives no errors and sync."""
    rng = random.Random(13)
    bench = await start(dut)
    for precode in (0, 1):
        # a gap between the two streams, so the new one starts with a load
        await bench.idle(1, chk=1)
        source = Prbs31()
        source.take(rng.randint(0, 5000))
        previous = bench.model.carry
        for index in range(60):
            d = symbols_from_bits(source.take(WIDTH), precode, previous)
            previous = d[-1]
            await bench.cycle(Inputs(d=d, precode=precode, chk=1))
        await bench.idle(CHECK_LAT + 1, chk=1)
        dut._log.info("clean, precode %d: err %d, sync %d", precode,
                      int(dut.prbs_err_count_o.value), int(dut.prbs_sync_o.value))
        assert int(dut.prbs_err_count_o.value) == 0
        assert int(dut.prbs_sync_o.value) == 1
        assert int(dut.prbs_los_count_o.value) == 0


@cocotb.test(timeout_time=500, timeout_unit="us")
async def checker_single_errors(dut):
    """Every isolated bit error costs three mismatches and keeps sync."""
    rng = random.Random(14)
    bench = await start(dut)
    source = Prbs31()
    injected = 0
    for index in range(120):
        bits = source.take(WIDTH)
        if index >= 4 and index % 3 == 0:
            position = rng.randrange(WIDTH)
            bits[position] ^= 1
            injected += 1
        await bench.cycle(Inputs(d=symbols_from_bits(bits, 0, 0), chk=1))
    await bench.idle(CHECK_LAT + 1, chk=1)
    errors = dut.prbs_err_count_o.value.to_unsigned()
    dut._log.info("single errors: %d injected, %d counted", injected, errors)
    assert errors == 3 * injected
    assert int(dut.prbs_sync_o.value) == 1
    assert int(dut.prbs_los_count_o.value) == 0


@cocotb.test(timeout_time=500, timeout_unit="us")
async def checker_loss_and_regain(dut):
    """Garbage drops sync once per loss, clean data regains it, clears win."""
    rng = random.Random(15)
    bench = await start(dut)
    source = Prbs31()
    for los_thr in (8, 0, 40):
        for phase in range(3):
            for _ in range(8):
                await bench.cycle(Inputs(d=symbols_from_bits(source.take(WIDTH), 0, 0), chk=1,
                                         los_thr=los_thr))
            assert bench.model.sync == 1 and int(dut.prbs_sync_o.value) == 1
            for _ in range(6):
                d = [rng.randint(0, 3) for _ in range(N_LANES)]
                await bench.cycle(Inputs(d=d, chk=1, los_thr=los_thr))
            source.take(rng.randint(1, 3000))
        dut._log.info("loss and regain, threshold %d: losses %d, pulses %d, errors %d", los_thr,
                      int(dut.prbs_los_count_o.value), bench.pulses,
                      dut.prbs_err_count_o.value.to_unsigned())
    await bench.idle(CHECK_LAT + 1, chk=1)
    losses = dut.prbs_los_count_o.value.to_unsigned()
    assert losses == bench.pulses
    assert losses >= 6, "garbage above a threshold of 8 or 0 must lose sync"

    dut._log.info("clear in the cycle a loss and an error count land")
    for _ in range(8):
        await bench.cycle(Inputs(d=symbols_from_bits(source.take(WIDTH), 0, 0), chk=1))
    await bench.cycle(Inputs(d=[rng.randint(0, 3) for _ in range(N_LANES)], chk=1, los_thr=8))
    # the threshold is taken with the word in the first stage, one cycle after Sdet
    await bench.idle(CHECK_LAT - 1, chk=1, los_thr=8)
    assert bench.model.pending.get(bench.model.cycle) is not None
    await bench.cycle(Inputs(flags=0, chk=1, clear_err=1, clear_los=1))
    assert dut.prbs_err_count_o.value.to_unsigned() == 0
    assert dut.prbs_los_count_o.value.to_unsigned() == 0
    assert int(dut.prbs_sync_o.value) == 0
    await bench.idle(2)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def checker_gaps(dut):
    """Words after a gap, a disabled checker or a reset only load the history."""
    rng = random.Random(16)
    bench = await start(dut)
    source = Prbs31()

    async def clean(count, **fields):
        for _ in range(count):
            await bench.cycle(Inputs(d=symbols_from_bits(source.take(WIDTH), 0, 0), **fields))

    async def settle():
        await bench.idle(CHECK_LAT + 1, chk=1)
        return dut.prbs_err_count_o.value.to_unsigned()

    await clean(5, chk=1)
    dut._log.info("a jump in the stream without a gap is counted")
    source.take(rng.randint(100, 3000))
    await clean(4, chk=1)
    jump_errors = await settle()
    dut._log.info("errors after a jump: %d", jump_errors)
    assert jump_errors > 0
    await bench.cycle(Inputs(flags=0, chk=1, clear_err=1))

    dut._log.info("gaps of 1, 3 and 20 cycles, each followed by a jump")
    for gap in (1, 3, 20):
        await bench.idle(gap, chk=1)
        source.take(rng.randint(100, 3000))
        await clean(4, chk=1)
    assert await settle() == 0, "the word after a gap must only load"

    dut._log.info("checker disabled for one word across a jump")
    source.take(rng.randint(100, 3000))
    await clean(1, chk=0)
    await clean(4, chk=1)
    assert await settle() == 0
    assert int(dut.prbs_sync_o.value) == 1

    dut._log.info("reset in mid-traffic, then a jump")
    await clean(2, chk=1)
    await bench.reset()
    source.take(rng.randint(100, 3000))
    await clean(4, chk=1)
    assert await settle() == 0
    assert int(dut.prbs_sync_o.value) == 1


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_traffic(dut):
    """Mixed PRBS and random words, gaps, errors, clears and changing controls."""
    rng = random.Random(17)
    bench = await start(dut)
    source = Prbs31()
    previous = 0
    controls = {"precode": 0, "gen": 0, "chk": 1, "los_thr": 32}
    for index in range(2000):
        if rng.random() < 0.02:
            controls = {"precode": rng.randint(0, 1), "gen": int(rng.random() < 0.3),
                        "chk": int(rng.random() < 0.8), "los_thr": rng.choice((0, 3, 32, 300))}
        if rng.random() < 0.15:
            d = [rng.randint(0, 3) for _ in range(N_LANES)]
        else:
            bits = source.take(WIDTH)
            if rng.random() < 0.2:
                bits[rng.randrange(WIDTH)] ^= 1
            d = symbols_from_bits(bits, controls["precode"], previous)
        previous = d[-1]
        await bench.cycle(Inputs(d=d, flags=random_flags(rng, 0.85),
                                 clear_err=int(rng.random() < 0.01),
                                 clear_los=int(rng.random() < 0.01), **controls))
        if index % 500 == 499:
            dut._log.info("random: %d cycles, %d words checked, %d loaded, %d losses",
                          index + 1, bench.model.words_checked, bench.model.words_loaded,
                          bench.pulses)
    await bench.idle(CHECK_LAT + 1)
    assert bench.model.words_checked > 500
    assert bench.pulses > 0


def test_output_unit_sim():
    sources = simrun.read_filelist("dfeout_unit.f") + [simrun.RTL / "sva" / "jw_output_checker.sv"]
    simrun.run("output_unit", "jw_output", sources, "test_output_unit",
               parameters={"N_LANES": N_LANES})
