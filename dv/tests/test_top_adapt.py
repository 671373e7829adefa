"""Top-level adaptation, cold start and error-rate tests"""

import os
from dataclasses import replace

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import OUT_LAT, RxEnv, cdr_defaults, config_writes
from model import cdr_linear, floatrx
from model.channel import (LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE, OPTICAL_LEVELS, STEPS_PER_UI,
                           TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, Channel, ChannelConfig, PulseShape)
from model.dfe import dfe_word
from model.ffe import ffe_stream
from model.fixed import sat, wrap_signed
from model.tables import ThrBank, make_tables

N_LANES = int(os.environ.get("JW_ADAPT_LANES", "144"))
MLSE_EN = int(os.environ.get("JW_ADAPT_MLSE", "0"))
WATCHDOG_US = 60_000
KNOWN = os.environ.get("JW_KNOWN_ISSUES") == "1"

# targets of the requirements
ADAPT_UI = 1_000_000
ADAPT_DB = 0.5
LOCK_UI = 2_000_000
RMS_TARGET = 2.0
BER_SYMBOLS = 2_000_000
BER_RATIO = 1.5

# No requirement bounds the time from lock to the hold, so the error-rate cases wait this long
# for it and print the time they measured
HOLD_UI = 6_000_000
ALPHA_LONG_REACH = 0.3

# registers
SWAP, STATUS, BL_CTRL, BL_VALUE, SAT_LANE_LIMIT = 0x020, 0x018, 0x050, 0x054, 0x064
AGC_CTRL, AGC_CODE = 0x044, 0x04C
CDR_CTRL, CDR_GAIN, CDR_FREQ = 0x400, 0x404, 0x430
STATUS_CAPTURED = 0x2
TAP_SHADOW, TAP_ACTIVE, LEVEL, ALPHA, THR_ACTIVE = 0x100, 0x180, 0x200, 0x21C, 0x280
ADAPT_CTRL, ADAPT_FREEZE, ADAPT_LANES, ADAPT_ANCHOR = 0x300, 0x304, 0x308, 0x30C
LEVEL_MEAN, LEVEL_CTRL, LEVEL_LANES, LEVEL_UPD_CNT = 0x310, 0x314, 0x318, 0x31C
ALPHA_SEARCH, ALPHA_SEARCH_TIME, ALPHA_SEARCH_STATUS = 0x320, 0x324, 0x328
LOCK_E_THR, LOCK_E_MAX = 0x428, 0x42C
SEARCH_PRE, SEARCH_RUN, SEARCH_HELD = 0, 1, 2
ALPHA_MAX_FIELD = 24

SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)
AMPLITUDE = 5.5
DESIGN_SNR = 23.0
MAIN_CURSOR = 128

# The 144-lane cases run on the reset values of the CDR. The detector sum is normalized by its
# transition count, so the gains hold at 16 lanes as well, and only the transition minimum per
# word is scaled down there.
CDR_16 = dict(tr_min=4)

# FFE step shift 8 and 4-word periods; levels and alpha at shift 8, every word
ADAPT_STEP = 8
ADAPT_DEC = 2
LEVEL_FAST = 8 | (8 << 4) | (0 << 8) | (48 << 24)
SNAPSHOT_CYCLES = 1024
MSE_WORDS = 256


def adapt_ctrl(ffe=True, levels=True, alpha=True, step=ADAPT_STEP, dec=ADAPT_DEC, leak=0):
    return int(ffe) | (int(levels) << 1) | (int(alpha) << 2) | (step << 8) | (dec << 12) | (leak << 16)


def channel_config(seed=1, **extra):
    base = dict(n_lanes=N_LANES, seed=seed, shape=SHAPE, amplitude=AMPLITUDE, snr_db=DESIGN_SNR)
    base.update(extra)
    return ChannelConfig(**base)


def long_reach(**extra):
    return dict(shape=LONG_REACH_CTLE_SHAPE, amplitude=LONG_REACH_CTLE_AMPLITUDE, **extra)


def behind_ctle(channel_args):
    """The 144-lane cold starts run on the profiles behind their CTLE, the testbench one by default."""
    if N_LANES == 144 and "shape" not in channel_args:
        return dict(channel_args, shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE)
    return channel_args


def signed(value, width):
    return wrap_signed(int(value), width)


# --- cold start

async def cold_start(dut, seed, model=False, cdr=None, ctrl=None, baseline=None, level_mean=0,
                     level_settings=None, record=False, **channel_args):
    """Start from the reset banks (c[4] at the anchor, every other tap 0, default levels), CDR acquiring.

    Without ctrl and level_settings the start follows the specification's usage: the reset
    values of ADAPT_CTRL, ADAPT_FREEZE and LEVEL_CTRL, with only the enables set. Nothing
    about the channel is programmed.
    """
    channel_args = behind_ctle(channel_args)
    channel = Channel(channel_config(seed, **channel_args))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=model, seed=seed, log_every=4000)
    env.samples = []
    if record:
        produce = env._adc_word

        def recording(pi_code, gain_code, valid):
            samples = produce(pi_code, gain_code, valid)
            env.samples.append(np.asarray(samples, dtype=np.int8))
            return samples
        env._adc_word = recording
    await env.start()

    # loops and adaptation settings
    cdr_settings = dict({} if N_LANES == 144 else CDR_16, **(cdr or {}))
    await env.program(config_writes(cdr_settings))
    if level_mean:
        await env.write(LEVEL_MEAN, level_mean & 0xFF)
    if level_settings is not None:
        await env.write(LEVEL_CTRL, level_settings)
    if baseline is not None:
        await env.write(BL_CTRL, baseline)

    # the AGC, then the CDR, so that the adaptation waits for capture
    first_valid = None
    if N_LANES == 144:
        first_valid = await env.settle_agc()
        await env.write(CDR_CTRL, 2)
    await env.write(CDR_CTRL, 3 if N_LANES == 144 else 1)
    if ctrl is None:
        ctrl = (await env.read(ADAPT_CTRL)).rdata | 0x7
    await env.write(ADAPT_CTRL, ctrl)
    env.log.info("ADAPT_CTRL 0x%06x, LEVEL_CTRL 0x%08x, ADAPT_FREEZE 0x%06x", ctrl,
                 (await env.read(LEVEL_CTRL)).rdata, (await env.read(ADAPT_FREEZE)).rdata)
    env.cdr_start = env.cycle if first_valid is None else first_valid
    env.log.info("cold start at cycle %d: %d lanes, MLSE_EN %d, seed %d", env.cycle, N_LANES, MLSE_EN, seed)
    return env


async def read_coefficients(env):
    """Read the active taps, the active threshold bank and the baseline, from the cycle of the call on."""
    start = env.cycle
    taps = []
    for k in range(24):
        access = await env.read(TAP_ACTIVE + 4 * k)
        taps.append(signed(access.rdata, 32))
    values = []
    for offset in range(0, 0x28, 4):
        access = await env.read(THR_ACTIVE + offset)
        values.append(signed(access.rdata, 32))
    bank = ThrBank(level=tuple(values[0:4]), toff=tuple(values[4:7]), alpha=values[7], tau=values[8],
                   manual=values[9])
    baseline = signed((await env.read(BL_VALUE)).rdata, 32)
    return {"start": start, "cycle": env.cycle, "taps": np.array(taps), "bank": bank, "baseline": baseline}


async def read_search(env):
    """ALPHA_SEARCH_STATUS as fields, with the cycle of the read."""
    access = await env.read(ALPHA_SEARCH_STATUS)
    word = access.rdata
    return {"cycle": access.done, "centre": word & 0x3F, "state": (word >> 8) & 0x3,
            "reversals": (word >> 12) & 0xF, "blocks": word >> 16}


async def wait_hold(env, label, limit):
    """Poll STATUS, ALPHA_SEARCH_STATUS and the active alpha until the search holds, up to cycle limit.

    Returns the search status at the hold, the cycle of the last capture before it and the list of
    (cycle, active alpha, state) changes seen on the way.
    """
    capture = None
    captured = False
    path = []
    while env.cycle < limit:
        now = bool((await env.read(STATUS)).rdata & STATUS_CAPTURED)
        if now and not captured:
            capture = env.cycle
        captured = now
        search = await read_search(env)
        alpha = signed((await env.read(THR_ACTIVE + 0x1C)).rdata, 32)
        if not path or path[-1][1:] != (alpha, search["state"]):
            path.append((env.cycle, alpha, search["state"]))
        if search["state"] == SEARCH_HELD:
            env.log.info("%s: search held at cycle %d with centre %d/64 after %d blocks and %d reversals; "
                         "capture at cycle %d, %d UI before the hold", label, search["cycle"], search["centre"],
                         search["blocks"], search["reversals"], capture,
                         (search["cycle"] - capture) * N_LANES if capture is not None else -1)
            env.log.info("%s: active alpha and search state on the way: %s", label,
                         " ".join(f"{cycle}:{value}/{state}" for cycle, value, state in path))
            return search, capture, path
        await env.cycles(32)
    env.log.info("%s: alpha and search state so far: %s", label,
                 " ".join(f"{cycle}:{value}/{state}" for cycle, value, state in path))
    raise AssertionError(f"{label}: the alpha search did not hold by cycle {limit}")


async def snapshots(env, stop_cycle, every=SNAPSHOT_CYCLES, label="run"):
    """Read the coefficients every few cycles until stop_cycle; returns the list of snapshots."""
    found = []
    while env.cycle < stop_cycle:
        await env.cycles(min(every, stop_cycle - env.cycle))
        snap = await read_coefficients(env)
        found.append(snap)
        bank = snap["bank"]
        env.log.info("%s cycle %d (%d UI): c[3] %d c[4] %d c[5] %d, levels %s, alpha %d, lock %d", label,
                     snap["cycle"], (snap["cycle"] - env.cdr_start) * N_LANES, snap["taps"][3], snap["taps"][4],
                     snap["taps"][5], bank.level, bank.alpha, env.last_outputs.get("cdr_lock", 0))
    return found


def error_power(env, snap, words=MSE_WORDS):
    """Mean e^2 in y units squared, from the ADC words recorded from the first read of a snapshot on.

    The words pass the front (gain 1.0, offset 0), the baseline read in the snapshot, the FFE
    with the read taps and the DFE with the tables of the read bank, as the spec defines them.
    """
    first = snap["start"]
    stop = min(first + words, len(env.samples))
    samples = np.concatenate(env.samples[first - 2:stop]).astype(np.int64)
    baseline = snap["baseline"] >> 12
    x = sat(2 * samples - baseline, 7)
    y, _ = ffe_stream(x, snap["taps"])
    y = y[2 * N_LANES:]
    _, e, _, _ = dfe_word(y, make_tables(snap["bank"]), 0)
    return float(np.mean(e[N_LANES:-N_LANES].astype(np.float64) ** 2))


def mse_db(env, snap):
    return 10 * np.log10(max(error_power(env, snap), 1e-6))


# --- lock

def phase_error(env, start, stop):
    """Return the sampling point of every word's lane 0 against its transmitted symbol, in steps, less phase0.

    The error is taken from the transmitter time of the sample. The channel scales the interpolator
    phase by 1 + epsilon, so the interpolator phase taken against -128 * epsilon steps per UI drifts
    by 128 * epsilon**2 steps per UI (5.7 steps over two million UI at 150 ppm) while the sampling
    point holds.
    """
    times = np.asarray(env.word_times[start:stop], dtype=float)
    symbols = np.arange(start, stop, dtype=float) * env.n_lanes
    return STEPS_PER_UI * (times - symbols - env.channel.cfg.phase0_ui)


async def wait_lock(env, label):
    """Wait for cdr_lock within the lock target; returns the lock cycle and its time in UI."""
    limit = env.cdr_start + LOCK_UI // N_LANES
    while env.cycle < limit and not env.last_outputs.get("cdr_lock"):
        await env.cycles(64)
    lock = env.lock_cycle(env.cdr_start)
    assert lock is not None, f"{label}: no lock within {LOCK_UI} UI"
    lock_ui = (lock - env.cdr_start) * N_LANES
    env.log.info("%s: lock after %d cycles (%d UI)", label, lock - env.cdr_start, lock_ui)
    return lock, lock_ui


def rms_after(env, lock, label):
    error = phase_error(env, lock, env.cycle)
    rms = float(np.sqrt(np.mean((error - error.mean()) ** 2)))
    env.log.info("%s: RMS phase error %.2f steps over %d cycles after lock", label, rms, env.cycle - lock)
    return rms


# --- floating-point references

def detector_phase(cfg):
    """Return the phase in UI at which the CDR detector settles on a channel.

    The detector works on the FFE input, so its zero is a property of the pulse alone. The
    floating-point reference is taken there, as in test_top_full.py, because the loop holds the
    block at that phase.
    """
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=100000))
    return cdr_linear.lock_point(cfg, taps) / 128


def float_reference(cfg, symbols=BER_SYMBOLS):
    """Float receiver of this build at its 1e-4 SNR: returns the SNR, alpha, phase and the BER figures."""
    alpha = floatrx.mmse_alpha(cfg) / 64.0
    phase = detector_phase(cfg)
    detector = dict(mlse=bool(MLSE_EN), alpha=alpha, phase_ui=phase)
    snr = floatrx.snr_for_ber(cfg, symbols=200_000, low=16.0, high=34.0, steps=6, **detector)
    at_snr = replace(cfg, snr_db=snr, seed=cfg.seed + 4)
    reference = floatrx.run(at_snr, symbols, **detector)
    slicer = floatrx.run(at_snr, symbols // 4, 0.0, False, phase_ui=phase)
    viterbi = reference if MLSE_EN else floatrx.run(at_snr, symbols // 4, alpha, True, phase_ui=phase)
    return {"snr": snr, "alpha": alpha, "phase": phase, "ber": reference.ber, "slicer": slicer.ber,
            "viterbi": viterbi.ber}


async def ber_after_cold_start(dut, label, seed, channel_args):
    """Cold start on a channel, wait for the alpha search to hold, then count errors over two million symbols
    from the hold at a fixed alignment."""
    channel_args = behind_ctle(channel_args)
    cfg = channel_config(seed, **channel_args)
    reference = float_reference(cfg)
    dut._log.info("%s float receiver (%s, alpha %.3f, sampled at %.3f UI like the CDR): BER %.3g at %.2f dB; "
                  "float slicer %.3g, float Viterbi %.3g", label, "Viterbi" if MLSE_EN else "DFE",
                  reference["alpha"], reference["phase"], reference["ber"], reference["snr"], reference["slicer"],
                  reference["viterbi"])
    args = dict(channel_args, snr_db=reference["snr"])
    env = await cold_start(dut, seed, phase0_ui=float(np.random.default_rng(seed).random()), **args)
    lock, lock_ui = await wait_lock(env, label)
    search, capture, _ = await wait_hold(env, label, lock + HOLD_UI // N_LANES)
    start = search["cycle"]
    snap = await read_coefficients(env)

    # Run until the window from start holds the required symbols. The output lags the words that it
    # decides by the output latency, so the window is counted from start plus that latency.
    latency = OUT_LAT[bool(MLSE_EN)]
    await env.cycles(-(-BER_SYMBOLS // N_LANES) + latency + 1)
    limit = env.cycle + BER_SYMBOLS // N_LANES
    while True:
        # fix the alignment on the first word sampled after lock, count errors from start
        counted = env.aligned_errors(lock + latency, env.cycle, count_from=start + latency)
        if counted["bits"] >= 2 * BER_SYMBOLS or env.cycle >= limit:
            break
        env.log.info("%s: %d bits counted, running on", label, counted["bits"])
        await env.cycles(64)
    slips = env.channel_slips(lock, env.cycle - 64)
    ber = counted["errors"] / max(counted["bits"], 1)
    ratio = ber / reference["ber"] if reference["ber"] else np.inf
    after = await read_search(env)
    env.log.info("%s: adapted alpha %d/64 (search centre %d, %d blocks), levels %s; capture to hold %d UI; "
                 "RTL BER %.3g (%d errors in %d bits from the hold), ratio %.2f, %d slips in the output (%d in the "
                 "sampling point)", label, snap["bank"].alpha, search["centre"], search["blocks"], snap["bank"].level,
                 (start - capture) * N_LANES, ber, counted["errors"], counted["bits"], ratio, counted["slips"], slips)
    assert after["state"] == SEARCH_HELD and after["blocks"] == search["blocks"], \
        f"the search left its hold while the errors were counted: {after}"
    return env, snap, counted, ber, reference


# --- tests: targets at the full lane count, model off

async def wait_capture(env, limit):
    """Read STATUS, c[3] and c[5] in turn until capture; returns the capture read's cycle and the taps before it."""
    taps = None
    while env.cycle < limit:
        access = await env.read(STATUS)
        if access.rdata & STATUS_CAPTURED:
            return access.done, taps
        taps = [signed((await env.read(TAP_ACTIVE + 4 * k)).rdata, 32) for k in (3, 5)]
    return None, taps


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def adaptation_target(dut):
    """From c[4] alone at capture, the MSE one million UI after capture is within 0.5 dB of the converged MSE."""
    env = await cold_start(dut, 31, record=True, phase0_ui=0.37, ppm=50.0)
    limit = env.cdr_start + LOCK_UI // N_LANES
    target_cycles = -(-ADAPT_UI // N_LANES)

    # Watch the capture up to the target instant. A capture dropped on the way restores the banks,
    # so the count starts again at the next one.
    found = []
    while True:
        capture, before = await wait_capture(env, limit)
        assert capture is not None, f"no capture within {LOCK_UI} UI"
        target = capture + target_cycles
        env.log.info("capture at cycle %d (%d UI after the CDR start), target instant at cycle %d; c[3] and c[5] "
                     "in the last read before capture %s", capture, (capture - env.cdr_start) * N_LANES, target,
                     before)
        assert before == [0, 0], f"the taps adapted before capture: c[3] and c[5] {before}"
        kept = True
        while kept and env.cycle < target - 2 * SNAPSHOT_CYCLES:
            found += await snapshots(env, env.cycle + SNAPSHOT_CYCLES, label="adapting")
            kept = bool((await env.read(STATUS)).rdata & STATUS_CAPTURED)
        if kept:
            break
        env.log.info("capture dropped at cycle %d, waiting for the next one", env.cycle)

    # read the coefficients from exactly the target instant on
    await env.cycles(target - env.cycle)
    at_target_snap = await read_coefficients(env)
    assert at_target_snap["start"] == target
    assert (await env.read(STATUS)).rdata & STATUS_CAPTURED, "capture dropped before the target instant"
    found.append(at_target_snap)

    # converge over four million UI from the capture
    stop = capture + 4 * ADAPT_UI // N_LANES
    found += await snapshots(env, stop, label="adapting")
    await env.cycles(MSE_WORDS + 4)
    for snap in found:
        env.log.info("MSE at %d UI after capture: %.2f dB", (snap["start"] - capture) * N_LANES, mse_db(env, snap))
    at_target = mse_db(env, at_target_snap)
    tail = [snap for snap in found if (snap["start"] - capture) * N_LANES >= 3 * ADAPT_UI]
    converged = 10 * np.log10(np.mean([error_power(env, snap) for snap in tail]))
    env.log.info("capture at cycle %d; MSE %.2f dB at capture + %d UI (cycle %d), converged %.2f dB over %d "
                 "snapshots from capture + %d UI (limit +%.1f dB)", capture, at_target, target_cycles * N_LANES,
                 target, converged, len(tail), 3 * ADAPT_UI, ADAPT_DB)

    # lock, and the converged MSE against the float receiver at the phase the CDR settled on
    lock = env.lock_cycle(env.cdr_start)
    assert lock is not None, f"no lock within {4 * ADAPT_UI} UI of capture"
    error = phase_error(env, tail[0]["start"], env.cycle)
    phase_ui = (env.channel.cfg.phase0_ui + float(error.mean()) / 128.0 + 0.5) % 1.0 - 0.5
    bank = tail[-1]["bank"]
    reference = float_mse_db(env.channel.cfg, bank.alpha / 64.0, phase_ui)
    level = np.asarray(bank.level, dtype=float)
    outer = 0.5 * (level[3] - level[0])
    relative = converged - 20 * np.log10(outer)
    env.log.info("lock after %d UI; converged MSE %.2f dB below the outer level, float receiver with its own "
                 "MMSE taps at %.3f UI and alpha %d/64: %.2f dB (limit 1 dB)", (lock - env.cdr_start) * N_LANES,
                 -relative, phase_ui, bank.alpha, -reference)
    assert abs(relative - reference) <= 1.0, f"converged MSE {relative:.2f} dB against {reference:.2f} dB"
    assert at_target <= converged + ADAPT_DB, \
        f"MSE {at_target:.2f} dB at capture + {ADAPT_UI} UI, converged {converged:.2f} dB"


def float_mse_db(cfg, alpha, phase_ui, count=100000):
    """MSE of the float receiver's own MMSE taps at a sampling phase, in dB against the outer level."""
    samples, symbols, _ = floatrx.ideal_samples(cfg, count, phase_ui, noise_seed=cfg.seed + 104729)
    rows = floatrx.regressor(samples)[64:-64]
    goal = floatrx.target(symbols, alpha, cfg.tx_levels)[64:-64]
    taps, *_ = np.linalg.lstsq(rows, goal, rcond=None)
    outer = floatrx.level_values(alpha, cfg.tx_levels)[0][-1]
    return 10 * np.log10(float(np.mean((rows @ taps - goal) ** 2)) / outer ** 2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_lock(dut):
    """Lock from a random phase at -200, 0 and +200 ppm with every loop adapting."""
    rng = np.random.default_rng(32)
    results = []
    for index, ppm in enumerate((-200.0, 0.0, 200.0)):
        env = await cold_start(dut, 32 + index, phase0_ui=float(rng.random()), ppm=ppm)
        label = f"{ppm:+.0f} ppm"
        lock, lock_ui = await wait_lock(env, label)
        await env.cycles(2048)
        rms = rms_after(env, lock, label)
        held = all(env.trace_lock[lock:])
        results.append((ppm, lock_ui, rms, held))
        env.stop()
    for ppm, lock_ui, rms, held in results:
        assert lock_ui <= LOCK_UI, f"{ppm} ppm: lock after {lock_ui} UI"
        assert rms <= RMS_TARGET, f"{ppm} ppm: RMS phase error {rms:.2f} steps"
        assert held, f"{ppm} ppm: lock dropped after it was declared"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def error_rate_adapting(dut):
    """BER after the cold start within 1.5 times the float receiver, no slip, on the testbench channel."""
    env, snap, counted, ber, reference = await ber_after_cold_start(dut, "testbench channel", 33, dict(ppm=-120.0))
    assert counted["bits"] >= 2 * BER_SYMBOLS
    assert counted["slips"] == 0, f"{counted['slips']} slips at cycles {counted['slip_cycles'][:4]}"
    assert ber <= BER_RATIO * reference["ber"]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def error_rate_long_reach(dut):
    """On the long-reach channel alpha adapts to 0.3 or more and the BER is within 1.5 times the float receiver."""
    env, snap, counted, ber, reference = await ber_after_cold_start(dut, "long reach", 34, long_reach(ppm=80.0))
    assert snap["bank"].alpha >= ALPHA_LONG_REACH * 64, f"adapted alpha {snap['bank'].alpha}/64"
    assert counted["bits"] >= 2 * BER_SYMBOLS
    assert counted["slips"] == 0, f"{counted['slips']} slips at cycles {counted['slip_cycles'][:4]}"
    assert ber <= BER_RATIO * reference["ber"]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def optical_eye(dut):
    """Unequal level spacing: the levels follow it and the BER is within 1.5 times the float receiver."""
    env, snap, counted, ber, reference = await ber_after_cold_start(dut, "optical eye", 35,
                                                                    dict(tx_levels=OPTICAL_LEVELS))
    level = np.asarray(snap["bank"].level, dtype=float)
    outer = 0.5 * ((level[1] - level[0]) + (level[3] - level[2]))
    inner = level[2] - level[1]
    expected = (OPTICAL_LEVELS[1] - OPTICAL_LEVELS[0]) / (OPTICAL_LEVELS[2] - OPTICAL_LEVELS[1])
    env.log.info("optical eye: outer to inner spacing %.3f, transmitted %.3f", outer / inner, expected)
    assert abs(outer / inner - expected) <= 0.1, f"levels {snap['bank'].level} do not follow the eye"
    assert counted["bits"] >= 2 * BER_SYMBOLS
    assert counted["slips"] == 0
    assert ber <= BER_RATIO * reference["ber"]


# Freeze fields that long_run_loops sets right after lock when JW_LONG_RUN_FREEZE names their loop.
# The case leaves the ADC-front estimators off, so it has no freeze of its own for them.
FREEZE_FIELDS = {
    "levels": (LEVEL_CTRL, (1 << 16) | (1 << 17)),
    "taps": (ADAPT_FREEZE, (1 << 24) - 1),
    "baseline": (BL_CTRL, 1 << 1),
    "agc": (AGC_CTRL, 1 << 1),
}
LONG_RUN_FREEZE = [name for name in os.environ.get("JW_LONG_RUN_FREEZE", "").split(",") if name]
WANDER_BLOCK = 2048


async def freeze_loops(env, names):
    """Set the freeze fields of the named loops, keeping the other fields of each register."""
    unknown = set(names) - set(FREEZE_FIELDS)
    if unknown:
        raise ValueError(f"no freeze field for {sorted(unknown)}")
    for name in names:
        addr, bits = FREEZE_FIELDS[name]
        value = (await env.read(addr)).rdata | bits
        await env.write(addr, value)
        env.log.info("long run: %s frozen at cycle %d (%#x = %#x)", name, env.cycle, addr, value)


async def long_run_trace(env, stop_cycle, every=SNAPSHOT_CYCLES):
    """Snapshots of the coefficients with CDR_FREQ and the AGC code, every few cycles until stop_cycle."""
    found = []
    while env.cycle < stop_cycle:
        await env.cycles(min(every, stop_cycle - env.cycle))
        snap = await read_coefficients(env)
        snap["freq"] = signed((await env.read(CDR_FREQ)).rdata, 32)
        snap["agc"] = (await env.read(AGC_CODE)).rdata
        found.append(snap)
    return found


def integrator_mean_p(found, ki_shift):
    """Mean P per cycle between snapshots, from the integrator's movement.

    In the tracking form the integrator adds P rounded by 2**ki_shift on every informative word,
    so its movement over a stretch gives the mean P there to within the rounding.
    """
    return [((b["freq"] - a["freq"]) << ki_shift) / (b["cycle"] - a["cycle"]) for a, b in zip(found, found[1:])]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def long_run_loops(dut):
    """After lock, with every tap but c[4] adapting, the phase does not wander, c[4] holds the anchor and the
    level mean holds (R7, R8)."""
    env = await cold_start(dut, 36, phase0_ui=0.81, ppm=150.0, dc_offset=1.5, baseline=1 | (6 << 4))
    lock, lock_ui = await wait_lock(env, "long run")
    if LONG_RUN_FREEZE:
        await freeze_loops(env, LONG_RUN_FREEZE)
    found = await long_run_trace(env, env.cycle + LOCK_UI // N_LANES)
    c3 = [int(snap["taps"][3]) for snap in found]
    c4 = [int(snap["taps"][4]) for snap in found]
    sums = [sum(snap["bank"].level) for snap in found]
    baseline = [snap["baseline"] >> 12 for snap in found]

    # log the loops next to the phase error of each snapshot interval
    error = phase_error(env, lock, env.cycle)
    ki_shift = (await env.read(CDR_GAIN)).rdata >> 8 & 0x1F
    mean_p = [float("nan")] + integrator_mean_p(found, ki_shift)
    for snap, p_mean in zip(found, mean_p):
        at = snap["cycle"] - lock
        bank = snap["bank"]
        env.log.info("long run +%d cycles: phase error %.2f, freq %d, mean P %.0f, c[3] %d, c[5] %d, levels %s, "
                     "alpha %d, baseline %d, AGC %d", at, float(error[max(at - SNAPSHOT_CYCLES, 0):at].mean()),
                     snap["freq"], p_mean, snap["taps"][3], snap["taps"][5], bank.level, bank.alpha,
                     snap["baseline"] >> 12, snap["agc"])

    # wander about the first block after lock, and the block means
    reference = error[:WANDER_BLOCK].mean()
    wander = float(np.sqrt(np.mean((error - reference) ** 2)))
    spread = float(np.sqrt(np.mean((error - error.mean()) ** 2)))
    blocks = [float(error[i:i + WANDER_BLOCK].mean() - reference)
              for i in range(0, len(error) - WANDER_BLOCK + 1, WANDER_BLOCK)]
    env.log.info("long run: c[3] %d..%d, c[4] %d..%d (anchor %d), level sum %d..%d (LEVEL_MEAN 0), baseline %s",
                 min(c3), max(c3), min(c4), max(c4), MAIN_CURSOR, min(sums), max(sums), baseline[-4:])
    env.log.info("long run, frozen after lock: %s; phase error RMS about the first %d cycles %.2f steps (%.2f about "
                 "the run mean), block means %s", ",".join(LONG_RUN_FREEZE) or "none", WANDER_BLOCK, wander, spread,
                 " ".join(f"{v:.1f}" for v in blocks))
    assert all(value == MAIN_CURSOR for value in c4), f"c[4] left the anchor: {sorted(set(c4))}"
    assert wander <= RMS_TARGET, f"phase wandered: RMS {wander:.2f} steps about its start"
    assert all(abs(total) <= 4 for total in sums), f"level sum left 0: {min(sums)}..{max(sums)}"
    assert abs(baseline[-1] - 3) <= 1 and max(baseline[-4:]) - min(baseline[-4:]) <= 1, \
        f"baseline did not settle at 3: {baseline[-6:]}"


async def steady_eye(dut):
    """Designed taps, levels and alpha adapting with the CDR open; returns the environment in cycle 8,000 and
    the table updates of cycles 3,000 to 8,000."""
    seed = 3
    cfg = channel_config(seed)
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=Channel(cfg), model=False, seed=seed, log_every=2000)
    await env.start()
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, alpha=20 / 64, count=40000))
    await env.program_taps(taps)
    await env.write(ADAPT_ANCHOR, int(taps[4]) & 0x1FF)
    await env.write(ADAPT_CTRL, adapt_ctrl(ffe=False, step=10, dec=2))

    # levels and alpha with the reset LEVEL_CTRL, then the active bank every 50 cycles
    await env.cycles(3000 - env.cycle)
    start = (await env.read(LEVEL_UPD_CNT)).rdata
    banks = []
    while env.cycle < 8000:
        await env.cycles(50)
        banks.append((await read_coefficients(env))["bank"])
    updates = (await env.read(LEVEL_UPD_CNT)).rdata - start
    levels = np.array([bank.level for bank in banks])
    alphas = [bank.alpha for bank in banks]
    ranges = [(int(levels[:, a].min()), int(levels[:, a].max())) for a in range(4)]
    env.log.info("%d lanes, MLSE_EN %d: %d table updates in cycles 3,000 to 8,000; level ranges %s, alpha %d..%d",
                 N_LANES, MLSE_EN, updates, ranges, min(alphas), max(alphas))
    env.assert_clean()
    return env, updates


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def steady_tables(dut):
    """A steady eye issues no table update with the CDR open from cycle 3,000 to 8,000."""
    _, updates = await steady_eye(dut)
    assert updates == 0, f"{updates} table updates on a steady eye"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def steady_search(dut):
    """Once the search holds with the CDR locked on a steady eye, no table update comes."""
    env, _ = await steady_eye(dut)

    # close the tracking loop on the same eye, so that the search runs from lock and holds
    await env.program(config_writes({} if N_LANES == 144 else CDR_16))
    await env.write(CDR_CTRL, 1)
    env.cdr_start = env.cycle
    alpha_max = ((await env.read(LEVEL_CTRL)).rdata >> ALPHA_MAX_FIELD) & 0x3F
    lock, _ = await wait_lock(env, "steady eye")
    search, _, path = await wait_hold(env, "steady eye", lock + HOLD_UI // N_LANES)
    start = (await env.read(LEVEL_UPD_CNT)).rdata
    banks = []
    stop = env.cycle + 5000
    while env.cycle < stop:
        await env.cycles(50)
        banks.append((await read_coefficients(env))["bank"])
    held = await read_search(env)
    updates = (await env.read(LEVEL_UPD_CNT)).rdata - start
    alphas = sorted({bank.alpha for bank in banks})
    env.log.info("steady eye: search held at %d/64 in cycle %d after %d blocks, %d table updates in the 5,000 "
                 "cycles after the hold, active alpha %s", search["centre"], search["cycle"], search["blocks"],
                 updates, alphas)
    env.assert_clean()
    assert held["state"] == SEARCH_HELD, f"the search left its hold: {held}"
    assert alphas == [min(search["centre"], alpha_max)], f"alpha moved after the hold: {alphas}"
    assert updates == 0, f"{updates} table updates after the hold on a steady eye"


async def alpha_trace(env, stop_cycle, every=64):
    """Read the active alpha and the search status every few cycles until stop_cycle or the hold."""
    found = []
    while env.cycle < stop_cycle:
        search = await read_search(env)
        alpha = signed((await env.read(THR_ACTIVE + 0x1C)).rdata, 32)
        found.append((env.cycle, alpha, search))
        if search["state"] == SEARCH_HELD:
            break
        await env.cycles(every)
    return found


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def converging_eye(dut):
    """The search starts at lock on an eye that still converges, and alpha does not run away (H4).

    start_words is 0, so the first block measures the eye as it is at lock. The held alpha must give a
    floating-point BER within 1.5 times the best of the float receiver's curve at the detector phase, and
    alpha never reaches alpha_max on the way.
    """
    seed = 43
    env = await cold_start(dut, seed, phase0_ui=0.63, ppm=60.0)
    search = (await env.read(ALPHA_SEARCH)).rdata
    await env.write(ALPHA_SEARCH, search & 0xFFFF)
    lock, _ = await wait_lock(env, "converging eye")
    alpha_max = ((await env.read(LEVEL_CTRL)).rdata >> ALPHA_MAX_FIELD) & 0x3F
    found = await alpha_trace(env, lock + HOLD_UI // N_LANES)
    cycle, held_alpha, search = found[-1]
    env.log.info("converging eye: lock at cycle %d, search path %s", lock,
                 " ".join(f"{c}:{a}/{s['state']}" for c, a, s in found[::8]))
    assert search["state"] == SEARCH_HELD, f"no hold within {HOLD_UI} UI of lock"
    largest = max(alpha for _, alpha, _ in found)

    # the float receiver's BER against alpha at the detector phase, at its 1e-4 SNR
    cfg = env.channel.cfg
    reference = float_reference(replace(cfg, phase0_ui=0.0, ppm=0.0), symbols=400_000)
    at_snr = replace(cfg, snr_db=reference["snr"], seed=cfg.seed + 4, phase0_ui=0.0, ppm=0.0)
    curve = {}
    for alpha in sorted(set(range(0, alpha_max + 1, 4)) | {held_alpha}):
        curve[alpha] = floatrx.run(at_snr, 400_000, alpha / 64, bool(MLSE_EN), phase_ui=reference["phase"]).ber
    best = min(curve.values())
    env.log.info("converging eye: held alpha %d/64 after %d blocks, largest %d/64 (alpha_max %d); float BER at "
                 "%.2f dB %s, held %.3g against best %.3g (ratio %.2f)", held_alpha, search["blocks"], largest,
                 alpha_max, reference["snr"], " ".join(f"{a}:{b:.3g}" for a, b in curve.items()),
                 curve[held_alpha], best, curve[held_alpha] / best)
    assert largest < alpha_max, f"alpha reached alpha_max ({largest}/64)"
    assert curve[held_alpha] <= BER_RATIO * best, f"held alpha {held_alpha}/64 is off the float optimum"


# --- tests: bit-exact windows at a reduced lane count, model on

@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_exact(dut):
    """Cold start with a DC offset and every loop on, bit-exact against the model from reset."""
    env = await cold_start(dut, 37, model=True, phase0_ui=0.2, ppm=40.0, dc_offset=1.0, baseline=1 | (5 << 4),
                           ctrl=adapt_ctrl(step=6, dec=1), level_settings=LEVEL_FAST)
    await env.cycles(600)
    found = await snapshots(env, env.cycle + 3000, every=500, label="exact")
    updates = (await env.read(LEVEL_UPD_CNT)).rdata
    model = env.model
    env.log.info("model: %d tap periods, %d tap updates sent, %d level updates, captured %d", model.ffe_adapt.periods,
                 model.ffe_adapt.sent, model.level_adapt.issued, int(model.cdr.captured))
    assert model.ffe_adapt.sent > 10 and updates > 2, "the loops did not adapt in the window"
    assert all(int(snap["taps"][4]) == MAIN_CURSOR for snap in found), "c[4] left the anchor"
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def step_clamp_exact(dut):
    """Period sums past the update range at step shift 0 clamp the tap update, bit-exact against the model."""
    env = await cold_start(dut, 39, model=True, phase0_ui=0.2, ppm=0.0,
                           ctrl=adapt_ctrl(levels=False, alpha=False, step=0, dec=8))
    await env.cycles(3000)
    found = await snapshots(env, env.cycle + 1000, every=500, label="clamp")
    env.log.info("model: %d tap periods, %d tap updates sent; taps %s", env.model.ffe_adapt.periods,
                 env.model.ffe_adapt.sent, found[-1]["taps"])
    assert env.model.ffe_adapt.sent > 5, "too few tap updates to reach the clamp"
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def swap_under_traffic(dut):
    """Tap and threshold swaps with every loop adapting stay bit-exact, and stale updates are dropped (R4)."""
    env = await cold_start(dut, 38, model=True, phase0_ui=0.5, ppm=-60.0, ctrl=adapt_ctrl(step=6, dec=0),
                           level_settings=LEVEL_FAST)
    taps = floatrx.quantize_taps(floatrx.design_taps(channel_config(38), count=60000))
    rng = np.random.default_rng(38)
    await env.cycles(800)

    # tap swaps with decimation 1 and 4
    for dec in (0, 2):
        await env.write(ADAPT_CTRL, adapt_ctrl(step=6, dec=dec))
        for _ in range(3):
            await env.program_taps(taps + rng.integers(-3, 4, 24), swap=False)
            await env.write(TAP_SHADOW + 16, 128)
            await env.write(SWAP, 1)
            await env.cycles(int(rng.integers(20, 120)))
            env.log.info("tap swap at decimation %d: %d stale tap updates dropped by the FFE so far", 1 << dec,
                         env.model.ffe_adapt.dropped)
        if dec == 0:
            assert env.model.ffe_adapt.dropped > 0, "no stale tap update met a swap"

    # threshold swaps while levels adapt, then both banks together
    for step in range(3):
        for a, value in enumerate((-40, -13, 13, 40)):
            await env.write(LEVEL + 4 * a, (value + int(rng.integers(-2, 3))) & 0xFF)
        await env.write(ALPHA, int(rng.integers(0, 24)))
        await env.write(SWAP, 2 if step < 2 else 3)
        await env.cycles(int(rng.integers(30, 150)))
    await env.cycles(300)
    env.log.info("model: %d tap updates sent, %d dropped; %d level updates, %d stale level candidates held back",
                 env.model.ffe_adapt.sent, env.model.ffe_adapt.dropped, env.model.level_adapt.issued,
                 env.model.level_adapt.stale)
    env.assert_clean()
    assert env.model.ffe_adapt.dropped > 0 and env.model.level_adapt.stale > 0
    assert len(env.out_words) > 1500


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def loop_rules_exact(dut):
    """Lane sets, the neighbour rule, the c[5] hold and the level band, bit-exact at a fixed phase."""
    seed = 39
    cfg = channel_config(seed, snr_db=26.0, full_scale_rate=0.01)
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=Channel(cfg), model=True, seed=seed, log_every=1000)
    await env.start()

    # designed taps with c[5] at 0, anchored, and strided lane sets of both formats
    taps = floatrx.quantize_taps(floatrx.design_taps(channel_config(seed, snr_db=26.0), count=40000))
    taps[5] = 0
    await env.program_taps(taps)
    await env.write(ADAPT_ANCHOR, int(taps[4]) & 0x1FF)
    await env.write(ADAPT_LANES, 2 | (5 << 8))
    await env.write(LEVEL_LANES, 1 | (3 << 8))

    # taps alone: c[5] adapts with the reset ADAPT_FREEZE
    await env.write(ADAPT_CTRL, adapt_ctrl(levels=False, alpha=False, step=6, dec=0))
    await env.cycles(1200)
    c5_alone = signed((await env.read(TAP_ACTIVE + 4 * 5)).rdata, 32)

    # taps, levels and alpha: c[5] holds
    await env.write(LEVEL_CTRL, LEVEL_FAST)
    await env.write(ADAPT_CTRL, adapt_ctrl(step=6, dec=0))
    await env.cycles(40)
    c5_start = signed((await env.read(TAP_ACTIVE + 4 * 5)).rdata, 32)
    await env.cycles(1500)
    c5_end = signed((await env.read(TAP_ACTIVE + 4 * 5)).rdata, 32)
    updates = (await env.read(LEVEL_UPD_CNT)).rdata
    marked = env.model.counters[0x058]
    env.log.info("c[5] %d with the taps alone, %d to %d with alpha adapting; %d level updates, %d full-scale "
                 "samples, %d tap updates", c5_alone, c5_start, c5_end, updates, marked, env.model.ffe_adapt.sent)
    env.assert_clean()
    assert marked > 100, "too few full-scale samples to mark lanes"
    assert c5_alone != 0, "c[5] did not adapt with the taps alone"
    assert c5_end == c5_start, "c[5] moved while alpha adapted"
    assert updates > 0


async def fixed_phase_levels(dut, seed, level_mean=0, **channel_args):
    """Designed taps at a fixed phase, the FFE adaptation off, and the level settings of the fast cases."""
    cfg = channel_config(seed, snr_db=26.0, **channel_args)
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=Channel(cfg), model=True, seed=seed, log_every=1000)
    env.samples = []
    produce = env._adc_word

    def recording(pi_code, gain_code, valid):
        samples = produce(pi_code, gain_code, valid)
        env.samples.append(np.asarray(samples, dtype=np.int64))
        return samples
    env._adc_word = recording
    await env.start()
    taps = floatrx.quantize_taps(floatrx.design_taps(channel_config(seed, snr_db=26.0), count=40000))
    await env.program_taps(taps)
    await env.write(ADAPT_ANCHOR, int(taps[4]) & 0x1FF)
    await env.write(LEVEL_MEAN, level_mean & 0xFF)
    await env.write(LEVEL_CTRL, LEVEL_FAST)
    return env


async def read_levels(env):
    """Read the levels and alpha of the active threshold bank."""
    levels = []
    for a in range(4):
        levels.append(signed((await env.read(THR_ACTIVE + 4 * a)).rdata, 32))
    alpha = signed((await env.read(THR_ACTIVE + 0x1C)).rdata, 32)
    return tuple(levels), alpha


async def watch_levels(env, stop_cycle):
    """Read the active levels back to back until stop_cycle; returns (cycle, levels, alpha) per read."""
    found = []
    while env.cycle < stop_cycle:
        levels, alpha = await read_levels(env)
        found.append((env.cycle, levels, alpha))
    return found


def marked_lane_counts(samples):
    """NSAT of every recorded word: lane i is marked when sample n-1, n or n+1 is at full scale."""
    stream = np.concatenate(samples)
    full = (stream == -32) | (stream == 31)
    marked = full.copy()
    marked[1:] |= full[:-1]
    marked[:-1] |= full[1:]
    return marked.reshape(len(samples), -1).sum(axis=1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def sat_limit_exact(dut):
    """Words with a few marked lanes around a low lane limit at the level adaptation, bit-exact."""
    limit = 3
    env = await fixed_phase_levels(dut, 41, full_scale_rate=0.02)
    await env.write(SAT_LANE_LIMIT, limit)

    # tables off the eye, so that the levels adapt back through several updates
    for a, value in enumerate((-44, -19, 13, 52)):
        await env.write(LEVEL + 4 * a, value & 0xFF)
    await env.write(SWAP, 2)
    start = env.cycle
    await env.write(ADAPT_CTRL, adapt_ctrl(ffe=False))
    found = await watch_levels(env, env.cycle + 2500)
    updates = (await env.read(LEVEL_UPD_CNT)).rdata

    # count the words on either side of the limit while the levels adapted
    nsat = marked_lane_counts(env.samples)[start:]
    within = int(np.count_nonzero((nsat > 0) & (nsat <= limit)))
    over = int(np.count_nonzero(nsat > limit))
    env.log.info("%d words with 1 to %d marked lanes, %d words over the limit; %d level updates, levels %s to %s, "
                 "alpha %d to %d", within, limit, over, updates, found[0][1], found[-1][1], found[0][2],
                 found[-1][2])
    env.assert_clean()
    assert within > 200 and over > 20, "too few words on either side of the lane limit"
    assert updates >= 3, "the levels did not adapt in the window"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def level_mean_exact(dut):
    """A nonzero LEVEL_MEAN pulls the level sum to four times its value and holds it there, bit-exact."""
    mean = 2
    env = await fixed_phase_levels(dut, 42, level_mean=mean)
    await env.write(ADAPT_CTRL, adapt_ctrl(ffe=False))
    found = await watch_levels(env, env.cycle + 3000)
    updates = (await env.read(LEVEL_UPD_CNT)).rdata
    sums = [sum(levels) for cycle, levels, alpha in found]
    tail = [total for (cycle, levels, alpha), total in zip(found, sums) if cycle >= found[-1][0] - 600]
    env.log.info("level sum %d at the start, %d..%d over the last 600 cycles (4*LEVEL_MEAN %d); %d level updates, "
                 "levels %s", sums[0], min(tail), max(tail), 4 * mean, updates, found[-1][1])
    env.assert_clean()

    # Allow 3 on the table sum, because each table level stands less than three quarters of a unit
    # from its accumulator.
    assert sums[0] == 0
    assert all(abs(total - 4 * mean) <= 3 for total in tail), f"level sum {min(tail)}..{max(tail)}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def swap_against_update_exact(dut):
    """Threshold swap requests swept cycle by cycle across level updates, bit-exact; the two never start together."""
    seed = 40
    cfg = channel_config(seed, snr_db=26.0)
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=Channel(cfg), model=True, seed=seed, log_every=2000)
    env.model.level_trace = []
    await env.start()
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=40000))
    await env.program_taps(taps)
    await env.write(ADAPT_ANCHOR, int(taps[4]) & 0x1FF)

    # fast levels, so that the levels reloaded by a swap issue an update soon after it
    await env.write(LEVEL_CTRL, 4 | (8 << 4) | (48 << 24))
    await env.write(ADAPT_CTRL, adapt_ctrl(ffe=False))
    await env.cycles(600)
    out_lat = OUT_LAT[bool(MLSE_EN)]

    # a swap to perturbed levels, then a second request at delays around the first update after it
    requests = []
    for delay in range(out_lat - 12, out_lat + 24):
        for step in (-2, 2):
            for a, value in enumerate((-48, -16, 16, 48)):
                await env.write(LEVEL + 4 * a, (value + step) & 0xFF)
            await env.write(SWAP, 2)
            await env.cycles(delay)
            second = await env.write(SWAP, 2)
            requests.append(second)
            await env.cycles(out_lat + 8)

    # Offsets of each request's setup cycle from the cycles in which an update was ready and the bank
    # idle. Below 0 the access phase meets the update and blocks it, and from 0 on the request waits.
    # An offset below -1 needs an update that is ready in the first idle cycle after a mark, which the
    # in-flight hold of the level accumulators makes rare, so only -1, 0 and 1 are required.
    trace = env.model.level_trace
    ready = [cycle for cycle, is_ready, in_flight, access in trace if is_ready and not in_flight]
    blocked = sum(1 for cycle, is_ready, in_flight, access in trace if is_ready and not in_flight and access)
    issued = [cycle for cycle, is_ready, in_flight, access in trace if is_ready and not in_flight and not access]
    offsets = set()
    for request in requests:
        offsets.update(request.start - cycle for cycle in ready if abs(request.start - cycle) <= 4)
    updates = (await env.read(LEVEL_UPD_CNT)).rdata
    env.log.info("%d second requests, %d updates issued, %d cycles in which a request blocked a ready update; "
                 "setup offsets from a ready update %s", len(requests), updates, blocked, sorted(offsets))
    env.assert_clean()
    assert len(issued) == updates
    assert offsets >= {-1, 0, 1}, f"setup offsets {sorted(offsets)} miss a case next to the update"
    assert blocked > 0


def level_ctrl_with(alpha_max=48, alpha_shift=10, level_shift=8):
    return level_shift | (alpha_shift << 4) | (alpha_max << ALPHA_MAX_FIELD)


async def watch_search(env, stop_cycle, alpha_limit=None, after_hold=None):
    """Read the active alpha and the search status back to back until stop_cycle; returns the reads.

    With alpha_limit, fails as soon as the active alpha passes it. With after_hold, stops that many
    cycles after the first read that finds the search held.
    """
    found = []
    held = None
    while env.cycle < stop_cycle and (held is None or env.cycle < held + after_hold):
        search = await read_search(env)
        alpha = signed((await env.read(THR_ACTIVE + 0x1C)).rdata, 32)
        found.append((env.cycle, alpha, search))
        if alpha_limit is not None:
            assert alpha <= alpha_limit, f"cycle {env.cycle}: active alpha {alpha} above {alpha_limit}"
        if after_hold is not None and held is None and search["state"] == SEARCH_HELD:
            held = env.cycle
    return found


def search_path(found):
    """The changes of the active alpha and the search state in a list of reads."""
    path = []
    for cycle, alpha, search in found:
        if not path or path[-1][1:] != (alpha, search["state"]):
            path.append((cycle, alpha, search["state"]))
    return " ".join(f"{cycle}:{alpha}/{state}" for cycle, alpha, state in path)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def alpha_max_stop_exact(dut):
    """A figure that would carry alpha past alpha_max stops the search there, bit-exact against the model.

    The eye converges from cold before the search starts, with alpha near 0 and c[5] taking the first
    postcursor, so the lag-1 figure pushes alpha up from far below the bound of 6. The bias is 0 on both
    builds, because the eye of this reduced case is too noisy for the DFE reset bias to push.
    """
    seed = 44
    alpha_max = 6
    env = await cold_start(dut, seed, model=True, phase0_ui=0.0, ppm=0.0, ctrl=adapt_ctrl(step=6, dec=1),
                           level_settings=level_ctrl_with(alpha_max, alpha_shift=8))
    search = (await env.read(ALPHA_SEARCH)).rdata
    reversals = search >> 8 & 0xF
    await env.write(ALPHA_SEARCH, (search & 0xFF0F) | (8000 << 16))
    await env.write(ALPHA_SEARCH_TIME, 512 | (32 << 16))
    found = await watch_search(env, env.cycle + 24000, alpha_limit=alpha_max, after_hold=1000)
    cycle, alpha, search = found[-1]
    running = [(c, a) for c, a, st in found if st["state"] == SEARCH_RUN]
    env.log.info("alpha_max %d: search path %s; status at the end %s", alpha_max, search_path(found), search)
    env.assert_clean()
    assert running, "the search never ran"
    assert running[0][1] <= alpha_max - 4, f"alpha {running[0][1]} at the start of the search leaves no walk"
    assert search["state"] == SEARCH_HELD and search["centre"] == alpha_max and alpha == alpha_max
    assert search["reversals"] == reversals

    # the held value stands
    held = [entry for entry in found if entry[2]["state"] == SEARCH_HELD]
    assert {a for c, a, st in held if c >= held[0][0] + 200} == {alpha_max}


# A 16-lane cold eye decides too few outer symbols for the frequency detector, so the exact search case
# with acquisition starts on designed taps with c[4] anchored at their main cursor, and takes the
# detector settings that the 16-lane acquisition cases of the CDR use for the smaller sums of a
# 16-lane word. The lock thresholds are open, so lock follows capture and the form change.
DESIGN_16_SNR = 26.0
ACQUIRE_16 = dict(fd_shift=cdr_defaults()["fd_shift"] - 2, acq_kp_gain=2, acq_ki_shift=cdr_defaults()["acq_ki_shift"] - 2,
                  fd_q_floor=cdr_defaults()["fd_q_floor"] >> 3, fd_q_frac=4, fd_last_gear=3, fd_window=3,
                  fd_capture_count=2, tr_min=4, lock_window=5, lock_count=2, loss_count=2, form_count=4,
                  capture_timeout=24, relock_timeout=3, lock_min_words=16, lock_freq_thr=0xFFFFFF,
                  lock_e_max=0xFFFFFF)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def search_exact(dut):
    """The search from lock through tap and threshold swaps and a bank restore in RUN, bit-exact against the model.

    A tap swap restarts the start count, a threshold swap restarts the search from the swapped alpha, and
    closed lock thresholds then drop lock until the relock timeout restores the banks, after which the
    search starts again from the restored alpha at the next lock. The reversal count is 15, so that the
    search still runs when the banks are restored.
    """
    seed = 45
    design = ChannelConfig(n_lanes=N_LANES, seed=1, shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE,
                           snr_db=DESIGN_16_SNR)
    channel = Channel(replace(design, seed=seed, phase0_ui=0.3, ppm=-60.0))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=True, seed=seed, log_every=2000)
    pulses = {"restore": 0, "first capture": 0, "steps": 0}

    def count_pulses(write):
        model = env.model
        pulses["restore"] += int(model.cdr.restore)
        pulses["first capture"] += int(model.cdr.first_capture)
        pulses["steps"] += int(model.level_adapt.search.step != 0)
    env.after_step = count_pulses
    await env.start()
    taps = floatrx.quantize_taps(floatrx.design_taps(design, count=60000))
    await env.program_taps(taps)
    await env.write(ADAPT_ANCHOR, int(taps[4]) & 0x1FF)
    await env.program(config_writes(ACQUIRE_16))
    await env.write(LEVEL_CTRL, LEVEL_FAST)
    search = (await env.read(ALPHA_SEARCH)).rdata
    await env.write(ALPHA_SEARCH, (search & 0xF0FF) | (15 << 8) | (300 << 16))
    await env.write(ALPHA_SEARCH_TIME, 64 | (16 << 16))
    await env.write(CDR_CTRL, 2)
    await env.write(CDR_CTRL, 3)
    await env.write(ADAPT_CTRL, adapt_ctrl(step=8, dec=1))

    # lock and the first blocks
    found = await watch_search(env, env.cycle + 2500)
    env.log.info("search exact, first run: %s", search_path(found))
    assert any(entry[2]["state"] == SEARCH_RUN and entry[2]["blocks"] >= 2 for entry in found), \
        "the search did not compare two blocks after lock"

    # a tap swap of the active taps restarts the start count and keeps the centre
    active = [signed((await env.read(TAP_ACTIVE + 4 * k)).rdata, 32) for k in range(24)]
    await env.program_taps(active)
    found = await watch_search(env, env.cycle + 1000)
    env.log.info("search exact, after the tap swap: %s", search_path(found))
    assert all(entry[2]["state"] != SEARCH_PRE for entry in found), "a tap swap restarted the search"

    # a threshold swap to another alpha and the present levels restarts the search from that alpha
    swapped = 9
    levels, _ = await read_levels(env)
    for a, value in enumerate(levels):
        await env.write(LEVEL + 4 * a, value & 0xFF)
    await env.write(ALPHA, swapped)
    before = await read_search(env)
    await env.write(SWAP, 2)
    swap_cycle = env.cycle
    found = await watch_search(env, env.cycle + 1500)
    restarted = [entry for entry in found if entry[2]["blocks"] < before["blocks"]]
    env.log.info("search exact, after the swap at cycle %d: %s; first read after the restart %s", swap_cycle,
                 search_path(found), restarted[0] if restarted else None)
    assert before["state"] == SEARCH_RUN and before["blocks"] >= 2
    assert restarted and restarted[0][2]["centre"] == swapped, "the swap did not restart the search from it"

    # closed lock thresholds drop lock, and the relock timeout restores the committed banks
    error_threshold = (await env.read(LOCK_E_THR)).rdata
    await env.write(LOCK_E_THR, 0)
    await env.write(LOCK_E_MAX, 0)
    found = await watch_search(env, env.cycle + 1500)
    env.log.info("search exact, closed thresholds: %s", search_path(found))
    assert found[-1][2]["state"] != SEARCH_HELD, "the search held before the restore"
    await env.write(LOCK_E_THR, error_threshold)
    await env.write(LOCK_E_MAX, ACQUIRE_16["lock_e_max"])
    found += await watch_search(env, env.cycle + 4000)
    env.log.info("search exact, open thresholds: %s", search_path(found))
    model = env.model
    env.log.info("model: %d level updates, %d tap updates, %d restore requests, %d first captures, %d search steps",
                 model.level_adapt.issued, model.ffe_adapt.sent, pulses["restore"], pulses["first capture"],
                 pulses["steps"])
    env.assert_clean()
    states = [entry[2]["state"] for entry in found]
    assert pulses["restore"] >= 1 and pulses["first capture"] >= 2, "no restore and recapture in the run"
    assert SEARCH_PRE in states and states[-1] != SEARCH_PRE, "no restart and new run after the restore"
    assert pulses["steps"] >= 2, "the search made fewer than two steps"


FULL_CASES = ["adaptation_target", "cold_start_lock", "error_rate_adapting", "error_rate_long_reach",
              "optical_eye", "long_run_loops", "steady_tables", "steady_search", "converging_eye"]
EXACT_CASES = ["cold_start_exact", "swap_under_traffic", "loop_rules_exact", "swap_against_update_exact",
               "step_clamp_exact", "sat_limit_exact", "level_mean_exact", "alpha_max_stop_exact", "search_exact"]


def run_case(case, lanes, mlse):
    simrun.run(f"vtop/n{lanes}_{'mlse' if mlse else 'dfe'}", "jw_rxdsp", simrun.read_filelist("top_tb.f"),
               "test_top_adapt", parameters={"N_LANES": lanes, "MLSE_EN": mlse}, testcase=case,
               extra_env={"JW_ADAPT_LANES": str(lanes), "JW_ADAPT_MLSE": str(mlse), **freeze_env(case)})


def freeze_env(case):
    """Pass a loop freeze of the long run on, so that each setting gets its own run folder."""
    value = os.environ.get("JW_LONG_RUN_FREEZE", "")
    return {"JW_LONG_RUN_FREEZE": value} if case == "long_run_loops" and value else {}


@pytest.mark.parametrize("case, mlse", [
    ("cold_start_exact", 0),
    ("cold_start_exact", 1),
    ("swap_under_traffic", 0),
    ("swap_under_traffic", 1),
    ("loop_rules_exact", 0),
    ("loop_rules_exact", 1),
    ("swap_against_update_exact", 0),
    ("swap_against_update_exact", 1),
    ("step_clamp_exact", 0),
    ("sat_limit_exact", 0),
    ("level_mean_exact", 0),
    ("alpha_max_stop_exact", 0),
    ("alpha_max_stop_exact", 1),
    ("search_exact", 0),
    ("search_exact", 1),
])
def test_top_adapt_exact_sim(case, mlse):
    run_case(case, 16, mlse)


FULL_KNOWN = {
    ("mlse", "error_rate_long_reach"): ("measured before the alpha search: alpha adapted to 16/64 and the BER was "
                                        "2.60e-4 against 1.5 times 1.27e-4 (ratio 2.04); not run with the search"),
    ("mlse", "optical_eye"): ("measured before the alpha search: BER 1.71e-4 against 1.5 times 9.78e-5 (ratio "
                              "1.75) with alpha adapted to 14/64; not run with the search"),
    ("dfe", "steady_search"): ("no lock within two million UI once the tracking loop is closed in cycle 8,000 on "
                               "the designed taps at 0 ppm; the cause is not traced"),
}

# The cases of make test. The cold start, the adaptation target, the error rate and the long run
# run on the MLSE_EN = 1 build, and the MLSE_EN = 0 build keeps the cases that only it runs there.
IN_TEST = {("mlse", "adaptation_target"), ("mlse", "error_rate_adapting"), ("mlse", "long_run_loops"),
           ("dfe", "error_rate_long_reach"), ("dfe", "optical_eye"), ("dfe", "steady_tables"),
           ("dfe", "steady_search")}


@pytest.mark.parametrize("build, case", simrun.full_size_params(FULL_CASES, FULL_KNOWN, IN_TEST))
def test_top_adapt_full_sim(build, case):
    run_case(case, 144, simrun.FULL_BUILDS[build])
