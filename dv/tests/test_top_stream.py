"""Top-level bit-exact streams, swaps and resets"""

import os

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import RxEnv
from model.channel import Channel, ChannelConfig, PulseShape
from model import floatrx

N_LANES = 16
MLSE_EN = int(os.environ.get("JW_TOP_MLSE", "0"))
OUT_LAT = 57 if MLSE_EN else 12
WATCHDOG_US = 400
KNOWN = os.environ.get("JW_KNOWN_ISSUES") == "1"

SWAP, SCRATCH, CDR_CTRL, OUT_CTRL, TAU = 0x020, 0x00C, 0x400, 0x500, 0x220
TAP_SHADOW, TAP_ACTIVE, LEVEL = 0x100, 0x180, 0x200
SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)


def channel_config(seed, **extra):
    return ChannelConfig(n_lanes=N_LANES, seed=seed, shape=SHAPE, amplitude=5.5, snr_db=26.0, **extra)


def register_taps():
    cfg = channel_config(1)
    return floatrx.quantize_taps(floatrx.design_taps(cfg, count=60000))


async def setup(dut, seed=1, channel=True, **channel_args):
    chan = Channel(channel_config(seed, **channel_args)) if channel else None
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=chan, seed=seed, log_every=1000)
    await env.start()
    return env


async def equalize(env, cdr=True):
    """Load the designed taps and start the CDR with a gain suited to the reduced lane count."""
    await env.program_taps(register_taps())
    if cdr:
        await env.write(0x404, 0 | (11 << 8))
        await env.write(CDR_CTRL, 1)


def constant(value):
    return lambda cycle: np.full(N_LANES, value)


PATTERN = {2: 0xFFFFFFFF, 1: 0xAAAAAAAA, 3: 0x55555555, 0: 0x00000000}


def out_at(env, cycle):
    for seen_cycle, data in env.out_words:
        if seen_cycle == cycle:
            return data
    return None


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def random_config_stream(dut):
    """Closed-loop traffic with random register traffic stays bit-exact against the model."""
    env = await setup(dut, seed=11, ppm=150.0, phase0_ui=0.37)
    env.log_writes = True
    rng = np.random.default_rng(11)
    await equalize(env)
    taps = register_taps()
    for step in range(60):
        choice = int(rng.integers(0, 10))
        if choice == 0:
            await env.write(0x404, int(rng.integers(0, 4)) | (int(rng.integers(3, 12)) << 8))
        elif choice == 1:
            await env.write(0x044, int(rng.integers(0, 2)) | (int(rng.integers(0, 8)) << 4) |
                            (int(rng.integers(0, 4)) << 8) | (int(rng.integers(0, 2)) << 2))
        elif choice == 2:
            await env.write(0x050, int(rng.integers(0, 2)) | (int(rng.integers(0, 16)) << 4))
        elif choice == 3:
            await env.write(OUT_CTRL, int(rng.integers(0, 8)))
        elif choice == 4:
            await env.write(LEVEL + 4 * int(rng.integers(0, 4)), int(rng.integers(-60, 60)) & 0xFF)
            await env.write(0x21C, int(rng.integers(0, 40)))
            await env.write(TAU, int(rng.integers(-8, 8)) & 0xFF)
            await env.write(SWAP, 2)
        elif choice == 5:
            k = int(rng.integers(0, 24))
            await env.write(TAP_SHADOW + 4 * k, (int(taps[k]) + int(rng.integers(-6, 7))) & 0x1FF)
            await env.write(SWAP, int(rng.integers(1, 4)))
        elif choice == 6:
            lane = int(rng.integers(0, N_LANES))
            await env.write(0x2000 + 4 * lane, int(rng.integers(-8, 8)) & 0x7F)
            await env.write(0x2800 + 4 * lane, int(rng.integers(230, 280)))
        elif choice == 7:
            await env.write(CDR_CTRL, int(rng.integers(0, 8)))
            await env.write(0x40C, int(rng.integers(0x10000, 0x60000)))
        elif choice == 8:
            for addr in (0x018, 0x430, 0x434, 0x058, 0x05C, 0x060, 0x504, 0x054, 0x04C, 0x290, 0x190):
                await env.read(addr)
        else:
            await env.cycles(int(rng.integers(1, 60)))
    await env.cycles(max(200, 3000 - env.cycle))
    env.log.info("random stream done at cycle %d, %d valid words", env.cycle, len(env.out_words))
    assert len(env.out_words) > 2000
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def swap_exact_word(dut):
    """Each bank switches on exactly the word on adc_data in the cycle the swap completes."""
    env = await setup(dut, seed=12, channel=False)
    env.data_source = constant(12)
    await env.cycles(40 + OUT_LAT)
    assert out_at(env, env.cycle - 1) == PATTERN[2]

    async def swap_and_check(value, before, after):
        access = await env.write(SWAP, value)
        await env.cycles(OUT_LAT + 4)
        seen_before = out_at(env, access.done + OUT_LAT - 1)
        seen_after = out_at(env, access.done + OUT_LAT)
        env.log.info("swap %d completed in cycle %d: output %#x then %#x", value, access.done,
                     seen_before or 0, seen_after or 0)
        assert seen_before == PATTERN[before], f"word before the mark changed: {seen_before:#x}"
        assert seen_after == PATTERN[after], f"marked word kept the old set: {seen_after:#x}"

    # swap both banks, then the taps alone, then the thresholds alone
    await env.write(TAP_SHADOW + 16, (-128) & 0x1FF)
    for a, level in enumerate((-16, 0, 16, 48)):
        await env.write(LEVEL + 4 * a, level & 0xFF)
    await swap_and_check(3, 2, 0)
    await env.write(TAP_SHADOW + 16, 128)
    await swap_and_check(1, 0, 2)
    for a, level in enumerate((-48, -16, 0, 16)):
        await env.write(LEVEL + 4 * a, level & 0xFF)
    await swap_and_check(2, 2, 3)
    await env.cycles(10)
    env.assert_clean()


async def pulse_reset(env, name, length=6, access_write=True):
    """Pulse one reset pin and place an access and a valid word in the first cycle after it ends."""
    setattr(env, name, 0)
    await env.cycles(length)
    setattr(env, name, 1)
    rise = env.cycle
    access = env.post(access_write, SCRATCH, 0x5A5A0000 | rise, gap=1)
    await access.event.wait()
    env.log.info("%s released in cycle %d, access completed in cycle %d", name, rise, access.done)
    assert access.first == rise + 2, f"access phase started in cycle {access.first}"
    assert access.done == rise + 2, f"access in the first cycle after {name} took until cycle {access.done}"
    return rise


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def resets_in_traffic(dut):
    """rst_n alone and presetn alone in mid-traffic, with an access and a valid word right after."""
    env = await setup(dut, seed=13, ppm=-120.0, phase0_ui=0.6)
    await equalize(env)
    await env.write(OUT_CTRL, 1)
    await env.cycles(300)

    # data-path reset holds pi_code and drops out_valid
    start = env.cycle
    rise = await pulse_reset(env, "rst_n")
    held = env.trace_pi[start + 2:rise + 2]
    assert all(c == held[0] for c in held), "pi_code moved during the data-path reset"
    await env.cycles(OUT_LAT + 30)
    valid_after = [c for c, _ in env.out_words if c > rise]
    # Below 19 lanes the FFE reaches back one more word, so y waits for four valid words
    first_valid = rise + 3 + MLSE_EN + OUT_LAT + (1 if N_LANES < 19 else 0)
    assert valid_after and valid_after[0] == first_valid, \
        f"first valid output after rst_n in cycle {valid_after[:1]}, expected {first_valid}"

    # register reset: the data path keeps running with its active banks
    await env.cycles(100)
    before = env.cycle
    await pulse_reset(env, "presetn", access_write=False)
    await env.cycles(50)
    valid_cycles = {c for c, _ in env.out_words}
    assert all(c in valid_cycles for c in range(before, env.cycle)), "out_valid dropped during presetn"
    access = await env.read(TAP_ACTIVE + 16)
    assert access.rdata == int(register_taps()[4]) & 0xFFFFFFFF, "active taps lost on presetn"
    await env.cycles(100)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def reset_during_swap(dut):
    """A reset while a mark is in flight neither hangs APB nor leaves a mixed bank."""
    env = await setup(dut, seed=14, channel=False)
    env.data_source = constant(12)
    await env.cycles(30)

    # data-path reset with the mark in flight, then a shadow write and a second swap
    await env.write(TAP_SHADOW + 16, (-128) & 0x1FF)
    first = await env.write(SWAP, 1)
    await env.cycles(3)
    await pulse_reset(env, "rst_n")
    await env.write(TAP_SHADOW + 16, 100)
    second = await env.write(SWAP, 1)
    env.log.info("second swap requested in cycle %d, completed in cycle %d", second.first, second.done)
    assert second.done - second.first <= OUT_LAT + 2, "second swap waited too long after rst_n"
    await env.cycles(OUT_LAT + 4)
    access = await env.read(TAP_ACTIVE + 16)
    assert access.rdata == 100, f"TAP_ACTIVE[4] reads {access.rdata} after the second swap"
    assert first.done < second.first

    # register reset with the mark in flight: consumers keep the staged set
    await env.write(TAP_SHADOW + 16, (-128) & 0x1FF)
    marked = await env.write(SWAP, 1)
    await env.cycles(2)
    await pulse_reset(env, "presetn", access_write=False)
    await env.cycles(OUT_LAT + 10)
    access = await env.read(TAP_ACTIVE + 16)
    assert access.rdata == (-128) & 0xFFFFFFFF, f"TAP_ACTIVE[4] reads {access.rdata:#x} after presetn"
    assert out_at(env, env.cycle - 1) == PATTERN[1], "output does not follow the staged taps"
    assert out_at(env, marked.done + OUT_LAT) == PATTERN[1]

    # release load: committed set survives rst_n, a half-written shadow does not reach the data path
    await env.write(TAP_SHADOW + 16, (-60) & 0x1FF)
    await env.write(SWAP, 1)
    await env.write(TAP_SHADOW + 16, 77)
    await pulse_reset(env, "rst_n")
    await env.cycles(OUT_LAT + 10)
    access = await env.read(TAP_ACTIVE + 16)
    assert access.rdata == (-60) & 0xFFFFFFFF, f"release load gave TAP_ACTIVE[4] {access.rdata:#x}, committed -60"
    await env.cycles(10)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def gaps_bursts_precode(dut):
    """Gaps in adc_valid, a saturation burst and precoding changes stay bit-exact."""
    env = await setup(dut, seed=15, ppm=200.0, phase0_ui=0.2, precode=True,
                      saturation_bursts=((900, 30, 4.0),))
    gaps = [(400, 1), (600, 20), (1300, 200)]
    env.valid_source = lambda cycle: cycle >= 12 and not any(s <= cycle < s + n for s, n in gaps)
    await equalize(env)
    await env.write(OUT_CTRL, 1)
    await env.cycles(1700 - env.cycle)
    await env.write(OUT_CTRL, 0)
    await env.cycles(200)
    await env.write(OUT_CTRL, 5)
    await env.cycles(200)
    access = await env.read(0x058)
    assert access.rdata > 0, "saturation burst not counted"
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=not KNOWN)
async def power_up_first_word(dut):
    """A valid word in the first cycle after both resets end is accepted."""
    env = RxEnv(dut, N_LANES, MLSE_EN, seed=16)
    env.valid_source = lambda cycle: True
    await env.start()
    await env.cycles(40)
    env.assert_clean()


CASES = [
    "random_config_stream",
    "swap_exact_word",
    "resets_in_traffic",
    "reset_during_swap",
    "gaps_bursts_precode",
]


@pytest.mark.parametrize("case", CASES)
def test_top_stream_sim(case):
    simrun.run("vtop/n16_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_stream",
               parameters={"N_LANES": N_LANES, "MLSE_EN": 0}, testcase=case, extra_env={"JW_TOP_MLSE": "0"})


@pytest.mark.parametrize("case", CASES)
def test_top_stream_mlse_sim(case):
    simrun.run("vtop/n16_mlse", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_stream",
               parameters={"N_LANES": N_LANES, "MLSE_EN": 1}, testcase=case, extra_env={"JW_TOP_MLSE": "1"})


def test_top_power_up_first_word_sim():
    simrun.run("vtop/n16_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_stream",
               parameters={"N_LANES": N_LANES, "MLSE_EN": 0}, testcase="power_up_first_word",
               extra_env={"JW_KNOWN_ISSUES": "1", "JW_TOP_MLSE": "0"})
