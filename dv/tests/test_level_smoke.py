"""Level adaptation smoke run at 16 lanes"""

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
WATCHDOG_US = 400

SWAP, ADAPT_CTRL, LEVEL_MEAN = 0x020, 0x300, 0x310
LEVEL_CTRL, LEVEL_LANES, LEVEL_UPD_CNT = 0x314, 0x318, 0x31C
LEVEL, ALPHA, THR_ACTIVE = 0x200, 0x21C, 0x280
THR_ACTIVE_ALPHA = THR_ACTIVE + 0x1C
EYE_LEVELS = [-48, -16, 16, 48]
START_LEVELS = [-40, -22, 22, 40]
SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)


def signed32(value):
    return value - (1 << 32) if value & 0x80000000 else value


async def active_levels(env):
    levels = []
    for a in range(4):
        levels.append(signed32((await env.read(THR_ACTIVE + 4 * a)).rdata))
    alpha = (await env.read(THR_ACTIVE_ALPHA)).rdata
    return levels, alpha


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def levels_follow_the_eye(dut):
    """Levels move from a wrong start to the eye, and the level sum stays at 4 * LEVEL_MEAN."""
    config = ChannelConfig(n_lanes=N_LANES, seed=5, shape=SHAPE, amplitude=5.5, snr_db=26.0)
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=Channel(config), model=False, seed=5, log_every=0)
    await env.start()

    # Equalize with designed taps and leave the CDR open
    taps = floatrx.quantize_taps(floatrx.design_taps(config, count=60000))
    await env.program_taps(taps)
    await env.cycles(200)

    # Start from levels away from the eye, then run both parts with a coarse step
    for a, level in enumerate(START_LEVELS):
        await env.write(LEVEL + 4 * a, level & 0xFF)
    await env.write(SWAP, 0b10)
    await env.cycles(100)
    levels, alpha = await active_levels(env)
    assert levels == START_LEVELS and alpha == 0, f"start levels not active: {levels}"
    await env.write(LEVEL_CTRL, 6 | (6 << 4) | (0 << 8) | (48 << 24))
    await env.write(ADAPT_CTRL, 0b110)
    history = []
    for block in range(8):
        await env.cycles(500)
        levels, alpha = await active_levels(env)
        count = (await env.read(LEVEL_UPD_CNT)).rdata
        history.append((levels, alpha, count))
        dut._log.info("block %d: levels %s alpha %d updates %d", block, levels, alpha, count)

    levels, alpha, count = history[-1]
    assert count > 0, "no table update was issued"
    for a in range(4):
        assert abs(levels[a] - EYE_LEVELS[a]) <= 2, f"level {a} at {levels[a]}, eye at {EYE_LEVELS[a]}"
    for step_levels, _, _ in history:
        assert abs(sum(step_levels)) <= 4, f"level sum {sum(step_levels)} left 4 * LEVEL_MEAN"
    assert levels == sorted(levels), f"levels out of order: {levels}"

    # Move the programmed mean and watch the sum follow
    await env.write(LEVEL_MEAN, 3)
    await env.cycles(3000)
    levels, _ = await active_levels(env)
    dut._log.info("after LEVEL_MEAN 3: levels %s", levels)
    assert abs(sum(levels) - 12) <= 4, f"level sum {sum(levels)} did not follow LEVEL_MEAN 3"

    # A threshold swap under adaptation waits for a free bank and restores the shadow levels
    await env.write(ADAPT_CTRL, 0)
    await env.write(LEVEL_MEAN, 0)
    await env.write(SWAP, 0b10)
    while (await env.read(SWAP)).rdata & 0b10:
        pass
    levels, alpha = await active_levels(env)
    dut._log.info("after the swap: levels %s alpha %d", levels, alpha)
    assert levels == START_LEVELS and alpha == 0, "the swap did not restore the shadow bank"

    # Odd lanes only, blocks of four words, alpha frozen at a swapped value
    await env.write(ALPHA, 5)
    await env.write(SWAP, 0b10)
    await env.write(LEVEL_LANES, 1 | (2 << 8))
    await env.write(LEVEL_CTRL, 5 | (5 << 4) | (2 << 8) | (1 << 17) | (48 << 24))
    await env.write(ADAPT_CTRL, 0b110)
    await env.cycles(4000)
    levels, alpha = await active_levels(env)
    count = (await env.read(LEVEL_UPD_CNT)).rdata
    dut._log.info("odd lanes, decimation 4, alpha frozen: levels %s alpha %d updates %d",
                  levels, alpha, count)
    assert alpha == 5, f"frozen alpha moved to {alpha}"
    for a in range(4):
        assert abs(levels[a] - EYE_LEVELS[a]) <= 3, f"level {a} at {levels[a]}, eye at {EYE_LEVELS[a]}"

    # Swaps under running adaptation wait for at most the one mark in flight
    out_lat = 57 if MLSE_EN else 12
    rng = np.random.default_rng(5)
    waits = []
    for _ in range(20):
        await env.cycles(int(rng.integers(0, 3 * out_lat)))
        access = await env.write(SWAP, 0b10)
        waits.append(access.done - access.first)
    dut._log.info("threshold swaps under adaptation waited %s cycles", waits)
    assert max(waits) <= out_lat, f"a swap waited {max(waits)} cycles, more than {out_lat}"
    env.assert_clean()
    env.stop()


@pytest.mark.parametrize("mlse_en", [0, 1])
def test_level_smoke_sim(mlse_en):
    build = "vtop/n16_mlse" if mlse_en else "vtop/n16_dfe"
    simrun.run(build, "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_level_smoke",
               parameters={"N_LANES": N_LANES, "MLSE_EN": mlse_en},
               extra_env={"JW_TOP_MLSE": str(mlse_en)})
