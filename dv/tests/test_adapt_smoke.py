"""FFE adaptation smoke run at the top level"""

import numpy as np

import cocotb

import simrun
from rxenv import RxEnv
from model import floatrx
from model.channel import Channel, ChannelConfig, PulseShape

N_LANES = 16
N_TAPS = 24
MAIN_TAP = 4
TAP_W = 9
WATCHDOG_US = 400

SWAP, TAP_SHADOW, TAP_ACTIVE = 0x020, 0x100, 0x180
ADAPT_CTRL, ADAPT_FREEZE, ADAPT_ANCHOR = 0x300, 0x304, 0x30C
STEP_SHIFT = 4
ADAPT_CYCLES = 4000
POLL_CYCLES = 100
WINDOW_CYCLES = 500
SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)


def channel_config(seed):
    return ChannelConfig(n_lanes=N_LANES, seed=seed, shape=SHAPE, amplitude=5.5, snr_db=26.0)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fields(value, width, count):
    return [signed(value >> (width * k), width) for k in range(count)]


async def read_taps(env):
    taps = []
    for k in range(N_TAPS):
        access = await env.read(TAP_ACTIVE + 4 * k)
        taps.append(signed(access.rdata, TAP_W))
    return taps


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def adapt_moves_taps(dut):
    """From a main-cursor-only start the taps move toward the designed set and the FFE takes them."""
    cfg = channel_config(3)
    designed = [int(v) for v in floatrx.quantize_taps(floatrx.design_taps(cfg, count=60000))]
    start = [0] * N_TAPS
    start[MAIN_TAP] = designed[MAIN_TAP]
    dut._log.info("designed taps %s", designed[:8])

    env = RxEnv(dut, N_LANES, 0, channel=Channel(cfg), model=False, seed=3, log_every=1000)
    await env.start()

    # Load the main-cursor-only start and anchor the main cursor there
    await env.program_taps(start)
    await env.write(ADAPT_ANCHOR, start[MAIN_TAP] & 0x1FF)
    await env.cycles(40)
    before = await read_taps(env)
    assert before == start, f"start set not active: {before}"
    dut._log.info("start set active, enabling adaptation with step shift %d", STEP_SHIFT)

    # Adapt with the CDR off, polling two taps that only an accepted update can change
    enabled = env.cycle
    await env.write(ADAPT_CTRL, 1 | (STEP_SHIFT << 8))
    changes = 0
    last = before
    while env.cycle < enabled + ADAPT_CYCLES:
        await env.cycles(POLL_CYCLES)
        seen = list(last)
        for k in (MAIN_TAP - 1, MAIN_TAP + 1):
            seen[k] = signed((await env.read(TAP_ACTIVE + 4 * k)).rdata, TAP_W)
        changes += seen != last
        last = seen
    after = await read_taps(env)
    dut._log.info("taps after %d cycles %s", env.cycle - enabled, after[:8])
    dut._log.info("TAP_ACTIVE changed in %d of %d polls", changes, ADAPT_CYCLES // POLL_CYCLES)

    early, early_bits = env.bit_errors(enabled + 20, enabled + 20 + WINDOW_CYCLES)
    late, late_bits = env.bit_errors(env.cycle - WINDOW_CYCLES, env.cycle)
    dut._log.info("bit errors %d of %d in the first window, %d of %d in the last", early, early_bits, late,
                  late_bits)

    moved = [k for k in range(N_TAPS) if after[k] != start[k]]
    assert changes > 0, "the FFE took no update"
    assert after[MAIN_TAP] == start[MAIN_TAP], f"main cursor left its anchor: {after[MAIN_TAP]}"
    assert len(moved) >= 3, f"only taps {moved} moved"
    # c[5] adapts with the reset ADAPT_FREEZE, because alpha does not adapt here
    assert (await env.read(ADAPT_FREEZE)).rdata == 0
    for k in (MAIN_TAP - 1, MAIN_TAP + 1):
        assert np.sign(after[k]) == np.sign(designed[k]), f"tap {k} is {after[k]}, designed {designed[k]}"
    assert early_bits > 0 and late_bits > 0, "no output words in a window"
    assert late < early, f"bit errors rose from {early} to {late}"

    # Stop adapting and swap the start set back in
    await env.write(ADAPT_CTRL, 0)
    await env.cycles(20)
    await env.program_taps(start)
    await env.cycles(40)
    restored = await read_taps(env)
    await env.cycles(200)
    held = await read_taps(env)
    dut._log.info("after disable and swap %s", restored[:8])
    assert restored == start, f"swap did not restore the start set: {restored}"
    assert held == start, f"taps moved with adaptation off: {held}"
    env.stop()


def test_adapt_smoke_sim():
    simrun.run("vtop/n16_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_adapt_smoke",
               parameters={"N_LANES": N_LANES, "MLSE_EN": 0}, testcase="adapt_moves_taps")
