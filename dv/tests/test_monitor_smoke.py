"""Monitor smoke test on a 16-lane MON_EN = 1 build"""

import math

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import RxEnv

N_LANES = 16
WATCHDOG_US = 400
WINDOW_WORDS = 300

MON_CMD = 0x700
MON_WORDS = 0x704
MON_LANES = 0x708
MON_SLICER_OFF = 0x710
MON_HIST_SEL = 0x714
MON_HIST_DATA = 0x718
MON_WORD_CNT = 0x720
MON_SYMBOLS_LO = 0x724
MON_NOISE_LO = 0x72C
MON_NOISE_HI = 0x730
MON_SIGNAL_LO = 0x734
MON_SIGNAL_HI = 0x738
MON_SNR = 0x73C
MON_SLICER_CNT = 0x740
MON_LIMIT_CNT = 0x760
MON_DET_CNT = 0x764
BUILD = 0x004
ALPHA = 0x21C
SWAP = 0x020


def log_value(x):
    """Base-2 logarithm with 8 fraction bits, as the specification defines it."""
    if x == 0:
        return 0
    p = x.bit_length() - 1
    k = (64 * x >> p) - 64
    return 256 * p + math.floor(256 * math.log2(1 + k / 64) + 0.5)


def snr_value(signal, noise):
    return (771 * (log_value(signal) - log_value(noise)) + 2048) >> 12


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


async def read(env, addr):
    access = await env.read(addr)
    assert not access.error, f"read {addr:#x} answered PSLVERR"
    return access.rdata


async def run_window(env, words):
    await env.write(MON_WORDS, words)
    await env.write(MON_CMD, 1)
    for _ in range(200):
        status = await read(env, MON_CMD)
        if status == 2:
            return
        await env.cycles(20)
    raise AssertionError(f"window of {words} words did not finish, MON_CMD reads {status:#x}")


async def setup(dut, mlse_en):
    env = RxEnv(dut, N_LANES, mlse_en, model=False, seed=5, mon_en=True)
    levels = np.array([-15, -5, 5, 15])

    def source(cycle):
        return levels[env.rng.integers(0, 4, N_LANES)] + env.rng.integers(-3, 4, N_LANES)

    env.data_source = source
    await env.start()
    await env.cycles(40)
    build = await read(env, BUILD)
    assert build & 0x2, f"BUILD reads {build:#x}, MON_EN bit clear"
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def window_results(dut):
    """A window counts its words and symbols, fills the histograms and gives the specified SNR."""
    env = await setup(dut, int(dut.MLSE_EN.value))

    env.log.info("running a window of %d words over every lane", WINDOW_WORDS)
    await run_window(env, WINDOW_WORDS)
    words = await read(env, MON_WORD_CNT)
    symbols = await read(env, MON_SYMBOLS_LO)
    noise = (await read(env, MON_NOISE_HI)) << 32 | await read(env, MON_NOISE_LO)
    signal = (await read(env, MON_SIGNAL_HI)) << 32 | await read(env, MON_SIGNAL_LO)
    snr = to_signed(await read(env, MON_SNR), 32)
    env.log.info("words %d, symbols %d, noise %d, signal %d, SNR %.2f dB", words, symbols, noise, signal,
                 snr / 16)
    assert words == WINDOW_WORDS
    assert symbols == WINDOW_WORDS * N_LANES
    assert noise > 0 and signal > 0
    assert snr == snr_value(signal, noise), f"SNR {snr}, formula gives {snr_value(signal, noise)}"
    for j in range(3):
        count = await read(env, MON_SLICER_CNT + 4 * j)
        assert count == 0, f"second slicer with no offset disagrees {count} times at threshold {j}"

    # the results hold after the window
    await env.cycles(50)
    assert await read(env, MON_NOISE_LO) == noise & 0xFFFFFFFF
    assert await read(env, MON_WORD_CNT) == words

    # one histogram lane per group of 16 lanes, so one entry per word
    await env.write(MON_HIST_SEL, 0)
    total = 0
    for _ in range(128):
        total += await read(env, MON_HIST_DATA)
    env.log.info("histogram holds %d entries", total)
    assert total == WINDOW_WORDS * N_LANES // 16
    assert await read(env, MON_HIST_SEL) == 0, "MON_HIST_SEL did not wrap after 128 reads"

    # a raised middle threshold disagrees on small positive y
    await env.write(MON_SLICER_OFF, 12 << 8)
    await env.cycles(5)
    await run_window(env, WINDOW_WORDS)
    counts = [await read(env, MON_SLICER_CNT + 4 * j) for j in range(3)]
    env.log.info("second-slicer counts with +12 at threshold 1: %s", counts)
    assert counts[1] > 0 and counts[0] == 0 and counts[2] == 0

    # a clear empties the results and leaves the window stopped
    await env.write(MON_CMD, 3)
    assert await read(env, MON_CMD) == 0
    assert await read(env, MON_WORD_CNT) == 0
    assert await read(env, MON_NOISE_LO) == 0
    assert await read(env, MON_LIMIT_CNT) == 0
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def decision_counter(dut):
    """The DFE against MLSE counter moves on the MLSE build and clears on a write."""
    mlse_en = int(dut.MLSE_EN.value)
    env = await setup(dut, mlse_en)
    await env.write(ALPHA, 32)
    await env.write(SWAP, 2)
    await env.cycles(400)
    count = await read(env, MON_DET_CNT)
    env.log.info("MON_DET_CNT reads %d after 400 cycles with alpha 32/64", count)
    if mlse_en:
        assert count > 0, "no disagreement between the DFE and the MLSE"
    else:
        assert count == 0, "the DFE-only build counted disagreements"

    # stop the traffic and let the pipeline drain, then clear with an empty strobe
    env.valid_source = lambda cycle: False
    await env.cycles(100)
    await env.write(MON_DET_CNT, 0, 0)
    after = await read(env, MON_DET_CNT)
    assert after == 0, f"MON_DET_CNT reads {after} after a clear"
    env.assert_clean()


@pytest.mark.parametrize("mlse_en", [0, 1])
@pytest.mark.parametrize("case", ["window_results", "decision_counter"])
def test_monitor_smoke_sim(case, mlse_en):
    name = "mlse" if mlse_en else "dfe"
    simrun.run(f"vtop/n16_{name}_mon", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_monitor_smoke",
               parameters={"N_LANES": N_LANES, "MLSE_EN": mlse_en, "MON_EN": 1}, testcase=case)
