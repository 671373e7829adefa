"""Full-size clock recovery, jitter and error-rate measurements"""

import functools
import os

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import RxEnv, cdr_defaults, config_writes
from model.channel import TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, Channel, ChannelConfig
from model import cdr_linear, floatrx

N_LANES = 144
MLSE_EN = int(os.environ.get("JW_FULL_MLSE", "0"))
LOCK_CYCLES = 2_000_000 // N_LANES
RMS_TARGET = 2.0
BER_RATIO = 1.5
JITTER_DB = 1.0
WATCHDOG_US = 20_000
KNOWN = os.environ.get("JW_KNOWN_ISSUES") == "1"

SHAPE = TESTBENCH_CTLE_SHAPE
AMPLITUDE = TESTBENCH_CTLE_AMPLITUDE
DESIGN_SNR = 23.0
CDR_DEFAULTS = cdr_defaults()
JITTER_HZ = (0.25e6, 0.5e6, 1.0e6, 2.0e6, 4.0e6)
JITTER_UI = 0.04


def channel_config(seed=1, **extra):
    base = dict(n_lanes=N_LANES, seed=seed, shape=SHAPE, amplitude=AMPLITUDE, snr_db=DESIGN_SNR)
    base.update(extra)
    return ChannelConfig(**base)


@functools.lru_cache(maxsize=None)
def design_phase():
    """Return the phase in UI at which the CDR detector settles on the testbench profile.

    The detector works on the FFE input, so its zero is a property of the pulse alone. Taps and
    the floating-point reference are both designed at that phase, where the loop holds the block.
    """
    cfg = channel_config()
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=100000))
    return cdr_linear.lock_point(cfg, taps) / 128


def signed(value, width=32):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def register_taps():
    return floatrx.quantize_taps(floatrx.design_taps(channel_config(), phase_ui=design_phase(), count=100000))


async def bring_up(dut, seed, model=False, precode=False, cdr=None, hold=None, **channel_args):
    """Start the block on the channel with designed taps and the CDR in acquisition at its reset settings."""
    channel = Channel(channel_config(seed, precode=precode, **channel_args))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=model, seed=seed, log_every=2000)
    if hold is not None:
        hold_from_reset(env, *hold)
    await env.start()
    await env.program_taps(register_taps())
    if cdr:
        await env.program(config_writes(cdr))
    await env.write(0x500, int(precode))

    # acquisition before the enable, so that a disabled cycle clears the form flag
    await env.write(0x400, 2)
    await env.write(0x400, 3)
    env.cdr_start = env.cycle
    return env


def phase_error(env, start, stop):
    """Return the sampling phase less the tracking phase over a cycle range, mean removed."""
    channel = env.channel
    phases = np.asarray(channel.sample_phase[start:stop], dtype=float)
    ideal = np.array([channel.ideal_phase_steps(c) for c in range(start, stop)])
    error = phases - ideal
    return error - error.mean()


async def lock_and_measure(env, label):
    """Wait for cdr_lock and return the lock time in UI and the RMS phase error after it."""
    limit = env.cdr_start + LOCK_CYCLES
    while env.cycle < limit and not env.last_outputs.get("cdr_lock"):
        await env.cycles(64)
    lock = env.lock_cycle(env.cdr_start)
    assert lock is not None, f"{label}: no lock within {LOCK_CYCLES} cycles"
    await env.cycles(2048)
    error = phase_error(env, lock, env.cycle)
    rms = float(np.sqrt(np.mean(error ** 2)))
    lock_ui = (lock - env.cdr_start) * N_LANES
    env.log.info("%s: lock after %d cycles (%d UI), RMS phase error %.2f steps", label, lock - env.cdr_start,
                 lock_ui, rms)
    assert all(env.trace_lock[lock:]), f"{label}: lock dropped after it was declared"
    return lock_ui, rms


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def lock_plus_200_gaps_burst(dut):
    """Lock at +200 ppm, then gaps of 1, 20 and 200 cycles and a saturation burst, bit-exact."""
    env = await bring_up(dut, 21, model=True, phase0_ui=0.71, ppm=200.0)
    lock_ui, rms = await lock_and_measure(env, "+200 ppm")
    assert lock_ui <= 2_000_000 and rms <= RMS_TARGET

    # raise the SNR so that valid words after a refill must be error-free
    env.channel.noise_sigma *= 0.25
    start = env.cycle + 100
    gaps = [(start, 1), (start + 300, 20), (start + 700, 200)]
    env.valid_source = lambda cycle: not any(s <= cycle < s + n for s, n in gaps)
    await env.cycles(1300)
    errors, bits = env.bit_errors(start - 100, env.cycle)
    env.log.info("gaps of 1, 20 and 200 cycles: %d bit errors in %d bits", errors, bits)
    assert errors == 0

    # saturation burst, then clean data again
    burst = env.cycle + 20
    env.channel.cfg.saturation_bursts = ((burst, 30, 4.0),)
    await env.cycles(600)
    during, _ = env.bit_errors(burst, burst + 30 + 12)
    after, bits = env.bit_errors(burst + 200, env.cycle)
    env.log.info("saturation burst: %d bit errors during it, %d in %d bits after it", during, after, bits)
    assert during > 0, "the burst did not disturb the detector"
    assert after == 0
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def lock_minus_200_precoded(dut):
    """Lock at -200 ppm with precoding on, gaps after lock, then precoding off on plain data."""
    env = await bring_up(dut, 22, model=True, precode=True, phase0_ui=0.13, ppm=-200.0)
    lock_ui, rms = await lock_and_measure(env, "-200 ppm")
    assert lock_ui <= 2_000_000 and rms <= RMS_TARGET
    env.channel.noise_sigma *= 0.25
    start = env.cycle + 100
    gaps = [(start, 1), (start + 300, 20), (start + 700, 200)]
    env.valid_source = lambda cycle: not any(s <= cycle < s + n for s, n in gaps)
    await env.cycles(1300)
    errors, bits = env.bit_errors(start, env.cycle)
    env.log.info("precoded with gaps: %d bit errors in %d bits", errors, bits)
    assert errors == 0
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def lock_other_offsets(dut):
    """Lock from random phases at -100, 0 and +100 ppm."""
    rng = np.random.default_rng(23)
    results = []
    for index, ppm in enumerate((-100.0, 0.0, 100.0)):
        env = await bring_up(dut, 23 + index, phase0_ui=float(rng.random()), ppm=ppm)
        results.append((ppm, *await lock_and_measure(env, f"{ppm:+.0f} ppm")))
        env.stop()
    for ppm, lock_ui, rms in results:
        assert lock_ui <= 2_000_000, f"{ppm} ppm: lock after {lock_ui} UI"
        assert rms <= RMS_TARGET, f"{ppm} ppm: RMS phase error {rms:.2f} steps"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def jitter_transfer(dut):
    """Measured jitter transfer matches the linearized loop within 1 dB at five frequencies."""
    env = await bring_up(dut, 24, phase0_ui=0.4)
    await lock_and_measure(env, "jitter setup")
    taps = register_taps()
    kd = cdr_linear.detector_gain(channel_config(), taps, words=150)
    loop = cdr_linear.LinearLoop(kd, CDR_DEFAULTS["kp_shift"], CDR_DEFAULTS["ki_shift"],
                                 kp_gain=CDR_DEFAULTS["kp_gain"], code_delay=env.channel.cfg.code_delay)
    crossover, margin, peaking = loop.margins()
    env.log.info("tracking loop: detector gain %.0f per step per word, kp_gain %d, kp_shift %d, ki_shift %d, "
                 "delay %d + %d cycles; crossover %.2f MHz, phase margin %.1f degrees, peaking %.2f dB", kd,
                 CDR_DEFAULTS["kp_gain"], CDR_DEFAULTS["kp_shift"], CDR_DEFAULTS["ki_shift"], loop.block_delay,
                 loop.code_delay, crossover / 1e6, margin, peaking)
    failures = []
    for freq in JITTER_HZ:
        env.channel.cfg.sj_amp_ui = JITTER_UI
        env.channel.cfg.sj_freq_hz = freq
        period = cdr_linear.CLOCK_HZ / freq
        await env.cycles(1500)
        start = env.cycle
        await env.cycles(int(max(3000, 3 * period)))
        codes = env.unwrapped_pi()[start:env.cycle]
        measured = abs(cdr_linear.fit_tone(codes, freq)) / (JITTER_UI * 128)
        measured_db = 20 * np.log10(measured)
        predicted_db = float(loop.transfer_db(freq))
        env.log.info("jitter %.2f MHz: measured %.2f dB, linear loop %.2f dB", freq / 1e6, measured_db,
                     predicted_db)
        if abs(measured_db - predicted_db) > JITTER_DB:
            failures.append(f"{freq / 1e6:.2f} MHz: {measured_db:.2f} dB against {predicted_db:.2f} dB")
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def error_rate(dut):
    """Pre-FEC BER over two million symbols is within 1.5x of the float receiver at its 1e-4 SNR."""
    phase = design_phase()
    snr = floatrx.snr_for_ber(channel_config(), symbols=400_000, low=18.0, high=28.0, steps=6, phase_ui=phase)
    reference = floatrx.run(channel_config(seed=5, snr_db=snr), 2_000_000, phase_ui=phase)
    dut._log.info("float receiver: BER %.3g at %.2f dB SNR, sampled at %.3f UI like the CDR", reference.ber, snr,
                  phase)
    env = await bring_up(dut, 25, phase0_ui=0.55, snr_db=snr)
    await lock_and_measure(env, "BER setup")
    start = env.cycle
    await env.cycles(2_000_000 // N_LANES + 20)
    errors, bits = env.bit_errors(start, env.cycle)
    ber = errors / bits
    env.log.info("RTL BER %.3g (%d errors in %d bits), ratio %.2f to the float receiver", ber, errors, bits,
                 ber / reference.ber)
    assert bits >= 4_000_000
    assert ber <= BER_RATIO * reference.ber


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def single_level_runs(dut):
    """Long runs of one level give no false lock, and the phase holds through them after lock."""
    env = await bring_up(dut, 26, model=True, phase0_ui=0.3, ppm=0.0, hold=(0, 3000))
    await env.cycles(1500 - env.cycle)
    freq = await env.read(0x430)
    status = await env.read(0x018)
    env.log.info("single level: CDR_FREQ %#x, STATUS %#x, pi_code %d", freq.rdata, status.rdata,
                 env.last_outputs["pi_code"])
    await env.cycles(3000 - env.cycle)

    # no word is informative, so the frequency detector has no usable sub-window, the integrator holds
    # the 0 of the enable and the phase stands still
    phase = env.unwrapped_pi()
    first, last = env.cdr_start + 40, env.cycle - 1
    moved = int(phase[last] - phase[first])
    env.log.info("single level from reset: lock %d, phase moved %d steps in %d cycles, CDR_FREQ %d",
                 max(env.trace_lock), moved, last - first, signed(freq.rdata))
    assert not any(env.trace_lock), "lock asserted on a single level"
    assert signed(freq.rdata) == 0, "the integrator moved without transitions"
    assert moved == 0, "the phase moved without transitions"

    # lock on data, then a run of one level
    env.cdr_start = env.cycle
    await lock_and_measure(env, "after single level")
    start = env.cycle + 50
    hold_from_reset(env, start, start + 1500)
    await env.cycles(1700)
    phase = env.unwrapped_pi()
    drift = phase[start:start + 1500] - phase[start]
    env.log.info("phase moved by at most %d steps during 1500 cycles of one level", int(np.max(np.abs(drift))))
    assert np.max(np.abs(drift)) <= 4
    assert all(env.trace_lock[start:]), "lock lost during the single-level run"
    env.assert_clean()


def hold_from_reset(env, first_cycle, last_cycle):
    """Replace the transmitted symbols of a cycle range by a single level."""
    source = env.channel.source
    first = first_cycle * N_LANES
    last = last_cycle * N_LANES
    source.levels(last + 64)
    source.symbols[first:last] = 2
    source.bits[2 * first:2 * last:2] = 1
    source.bits[2 * first + 1:2 * last:2] = 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def integrator_limits(dut):
    """The integrator clamps at 200 ppm with jitter, and a limit below the offset keeps lock low."""
    env = await bring_up(dut, 27, model=True, phase0_ui=0.9, ppm=-200.0, sj_amp_ui=0.05, sj_freq_hz=1e6,
                         cdr=dict(freq_limit=0x03B000))
    await env.write(0x014, 0x2)
    await env.cycles(9000)
    freq = await env.read(0x430)
    status = await env.read(0x010)
    value = freq.rdata - (1 << 32) if freq.rdata >> 31 else freq.rdata
    env.log.info("integrator at limit: CDR_FREQ %d, IRQ_STATUS %#x, irq %d", value, status.rdata,
                 env.last_outputs["irq"])
    assert abs(value) <= 0x03B000
    assert status.rdata & 0x2 and env.last_outputs["irq"]
    env.assert_clean()
    env.stop()

    env = await bring_up(dut, 28, phase0_ui=0.2, ppm=200.0, cdr=dict(freq_limit=0x02C000))
    await env.cycles(6000)
    env.log.info("limit below the offset: cdr_lock high in %d of %d cycles", sum(env.trace_lock), env.cycle)
    assert not any(env.trace_lock[env.cdr_start:]), "lock asserted with the integrator below the offset"


FULL_CASES = ["lock_plus_200_gaps_burst", "lock_minus_200_precoded", "lock_other_offsets", "jitter_transfer",
              "error_rate", "single_level_runs", "integrator_limits"]

# Every case runs in make test on the MLSE_EN = 0 build, and on both builds in make test-full
IN_TEST = {("dfe", case) for case in FULL_CASES}


@pytest.mark.parametrize("build, case", simrun.full_size_params(FULL_CASES, in_test=IN_TEST))
def test_top_full_sim(build, case):
    mlse = simrun.FULL_BUILDS[build]
    simrun.run(f"vtop/n144_{build}", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_full",
               parameters={"N_LANES": N_LANES, "MLSE_EN": mlse}, testcase=case,
               extra_env={"JW_FULL_MLSE": str(mlse)})
