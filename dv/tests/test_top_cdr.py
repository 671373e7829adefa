"""CDR acquisition, form change, lock and loss at the top level"""

import os

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import OUT_LAT, RxEnv, cdr_defaults, config_writes
from scipy.optimize import brentq

from model import cdr_linear, floatrx
from model.channel import (BAUD_HZ, STEPS_PER_UI, TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, Channel,
                           ChannelConfig, Pulse)
from test_top_loop_model import jitter_starts

N_LANES = int(os.environ.get("JW_CDR_LANES", "144"))
MLSE_EN = int(os.environ.get("JW_CDR_MLSE", "0"))
PHASES = [int(k) for k in os.environ.get("JW_CDR_PHASES", "0,1,2,3,4,5,6,7").split(",")]
WATCHDOG_US = 200_000
KNOWN = os.environ.get("JW_KNOWN_ISSUES") == "1"

# targets of the requirements
LOCK_UI = 2_000_000
RMS_TARGET = 2.0
HOLD_CYCLES = 2048

# registers
IRQ_STATUS, IRQ_ENABLE, STATUS, SWAP = 0x010, 0x014, 0x018, 0x020
TAP_ACTIVE, LEVEL, TAU, THR_ACTIVE = 0x180, 0x200, 0x220, 0x280
ADAPT_CTRL, LEVEL_CTRL = 0x300, 0x314
CDR_CTRL, CDR_FREQ, CDR_FD_CAPTURE, CDR_ACQ, CDR_FD_STATUS = 0x400, 0x430, 0x438, 0x43C, 0x440
STATUS_LOCK, STATUS_CAPTURED, STATUS_LIMIT, STATUS_TRACKING = 0x1, 0x2, 0x4, 0x10
FD_SLEWING = 0x200

# Cold start on the testbench profile behind its CTLE, from the reset banks: c[4] at the anchor's
# reset value, every other tap 0, default levels and alpha.
DESIGN_SNR = 23.0
MAIN_CURSOR = 128
DEFAULT_LEVELS = (-48, -16, 16, 48)

# The detector sum is normalized by its transition count, so the loop gains do not depend on the
# lane count and every build runs on the reset gains. Only the counts per word and per window are
# scaled down to 16 lanes.
CDR_16 = dict(tr_min=4, lock_e_max=cdr_defaults()["lock_e_max"] * 16 // 144)

# A 16-lane word holds about two outer pairs. At the profile's amplitude the outer symbols reach
# x = 36 against the default outer level of 48, so few of them are decided outer and most words
# leave the acquisition form without a transition. The reduced cases raise the amplitude until the
# outer symbols pass the outer threshold with margin, short of clipping the ADC.
REDUCED_AMPLITUDE = 7.0

# A 16-lane cold eye decides too few outer symbols for the frequency detector, so the acquisition
# cases at 16 lanes start on designed taps with the adaptation off, because the main-cursor anchor
# would pull the designed taps off their eye. The detector's averages are shifted 2 bits less, the
# acquisition gains raised by 4 and the Q floor set to an eighth, for the smaller sums of a 16-lane word.
# Its sub-window averages of Q are noisier, so their peak stands further above the mean, and the Q
# fraction is 4/16. A beat turns 9 times slower per cycle than at 144 lanes, so the detector stops at
# gear 3 with windows of 8 vectors and captures after 2 of them.
ACQUIRE_16 = dict(fd_shift=cdr_defaults()["fd_shift"] - 2, acq_kp_gain=2,
                  acq_ki_shift=cdr_defaults()["acq_ki_shift"] - 2, fd_q_floor=cdr_defaults()["fd_q_floor"] >> 3,
                  fd_q_frac=4, fd_last_gear=3, fd_window=3, fd_capture_count=2)
DESIGN_16_SNR = 26.0


def designed_taps():
    cfg = ChannelConfig(n_lanes=N_LANES, seed=1, shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE,
                        snr_db=DESIGN_16_SNR)
    return floatrx.quantize_taps(floatrx.design_taps(cfg, count=60000))


# frequency word per ppm of offset: 2**16 per step, 128 steps per UI, N_LANES UI per cycle
FREQ_PER_PPM = (1 << 16) * 128 * N_LANES * 1e-6


def channel_config(seed=1, **extra):
    amplitude = TESTBENCH_CTLE_AMPLITUDE if N_LANES == 144 else REDUCED_AMPLITUDE
    base = dict(n_lanes=N_LANES, seed=seed, shape=TESTBENCH_CTLE_SHAPE, amplitude=amplitude, snr_db=DESIGN_SNR)
    base.update(extra)
    return ChannelConfig(**base)


def signed(value, width=32):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# --- start and watch

async def cold_start(dut, seed, model=False, cdr=None, taps=None, adapt=True, **channel_args):
    """Start from the reset banks with every loop adapting, the CDR acquiring from freq 0.

    taps, when given, are swapped in before the start, and adapt clear leaves the adaptation off.
    """
    channel = Channel(channel_config(seed, **channel_args))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=model, seed=seed, log_every=4000)
    env.status_log = []
    env.status = 0
    if model:
        env.model.window_trace = []
    await env.start()
    settings = dict({} if N_LANES == 144 else CDR_16, **(cdr or {}))
    if settings:
        await env.program(config_writes(settings))
    if taps is not None:
        await env.program_taps(taps)

    # AGC first, then acquisition before the enable, so that a disabled cycle clears the form flag
    first_valid = await env.settle_agc() if N_LANES == 144 else None
    await env.write(CDR_CTRL, 2)
    await env.write(CDR_CTRL, 3)
    env.cdr_start = env.cycle if first_valid is None else first_valid
    if adapt:
        ctrl = (await env.read(ADAPT_CTRL)).rdata | 0x7
        await env.write(ADAPT_CTRL, ctrl)
    env.log.info("cold start at cycle %d: %d lanes, MLSE_EN %d, seed %d, testbench CTLE profile at %.1f dB, "
                 "%+.0f ppm, phase %.3f UI, jitter %.2f UI, %s banks, adaptation %s", env.cycle, N_LANES, MLSE_EN,
                 seed, channel.cfg.snr_db, channel.cfg.ppm, channel.cfg.phase0_ui, channel.cfg.sj_amp_ui,
                 "reset" if taps is None else "designed", "on" if adapt else "off")
    return env


def ui(env, cycle):
    return (cycle - env.cdr_start) * N_LANES


async def poll_status(env, label):
    """Read STATUS and log every change of lock, capture and the detector form."""
    status = (await env.read(STATUS)).rdata
    changed = (status ^ env.status) & (STATUS_LOCK | STATUS_CAPTURED | STATUS_TRACKING)
    if changed:
        env.status_log.append((env.cycle, status))
        env.log.info("%s: cycle %d (%d UI): captured %d, tracking %d, lock %d", label, env.cycle - env.cdr_start,
                     ui(env, env.cycle), status >> 1 & 1, status >> 4 & 1, status & 1)
    env.status = status
    return status


def first_change(env, bit, value=True, after=0):
    for cycle, status in env.status_log:
        if cycle >= after and bool(status & bit) == value:
            return cycle
    return None


async def wait_lock(env, label, limit_ui=LOCK_UI, every=32, report=2048, after=None):
    """Watch STATUS until cdr_lock, logging CDR_FREQ now and then; returns the lock cycle or None at the limit.

    The budget runs from env.cdr_start, and the lock is searched from after (env.cdr_start by default), so
    that a relock is not mistaken for the lock that was held before it was lost."""
    after = env.cdr_start if after is None else after
    limit = env.cdr_start + limit_ui // N_LANES
    reported = env.cycle
    while env.cycle < limit and (env.cycle <= after or not env.last_outputs.get("cdr_lock")):
        await poll_status(env, label)
        await env.cycles(every)
        if env.cycle - reported >= report:
            reported = env.cycle
            freq = signed((await env.read(CDR_FREQ)).rdata)
            gear = (await env.read(CDR_FD_STATUS)).rdata
            env.log.info("%s: %d UI, CDR_FREQ %d (%+.1f ppm), STATUS %#x, CDR_FD_STATUS %#x", label,
                         ui(env, env.cycle), freq, freq / FREQ_PER_PPM, env.status, gear)
    await poll_status(env, label)
    return env.lock_cycle(after)


def phase_error(env, start, stop, centred=True):
    """The sampling phase against Channel.ideal_phase_steps in steps, mean removed unless centred is False."""
    channel = env.channel
    phases = np.asarray(channel.sample_phase[start:stop], dtype=float)
    ideal = np.array([channel.ideal_phase_steps(c) for c in range(start, stop)])
    error = phases - ideal
    return error - error.mean() if centred else error


def sampling_point(env, start, stop):
    """Mean sampling point over a cycle range in steps of the UI after the symbol, 0 to 128."""
    error = phase_error(env, start, stop, centred=False)
    return float((error.mean() + STEPS_PER_UI * env.channel.cfg.phase0_ui) % STEPS_PER_UI)


async def lock_budget(env, label, after=None):
    """Lock within the budget, log the start-up phases, and measure the RMS phase error after lock."""
    after = env.cdr_start if after is None else after
    lock = await wait_lock(env, label, after=after)
    captured = first_change(env, STATUS_CAPTURED, after=after)
    tracking = first_change(env, STATUS_TRACKING, after=after)
    if lock is None:
        env.log.info("%s: no lock within %d UI; capture at %s UI, form change at %s UI", label, LOCK_UI,
                     None if captured is None else ui(env, captured), None if tracking is None else ui(env, tracking))
        return {"label": label, "lock_ui": None}
    await env.cycles(HOLD_CYCLES)
    await poll_status(env, label)
    rms = float(np.sqrt(np.mean(phase_error(env, lock, env.cycle) ** 2)))
    point = sampling_point(env, lock, env.cycle)
    held = all(env.trace_lock[lock:])
    env.log.info("%s: capture at %d UI, form change at %d UI, lock at %d UI (budget %d UI, %.1f %% left) at %.1f "
                 "steps after the symbol, RMS phase error %.2f steps over %d cycles, lock held %s", label,
                 ui(env, captured), ui(env, tracking), ui(env, lock), LOCK_UI, 100 * (1 - ui(env, lock) / LOCK_UI),
                 point, rms, env.cycle - lock, held)
    return {"label": label, "lock_ui": ui(env, lock), "rms": rms, "held": held, "point": point}


def check_locks(results):
    failures = []
    for result in results:
        if result["lock_ui"] is None:
            failures.append(f"{result['label']}: no lock within {LOCK_UI} UI")
        elif result["rms"] > RMS_TARGET or not result["held"]:
            failures.append(f"{result['label']}: RMS {result['rms']:.2f} steps, held {result['held']}")
    assert not failures, "; ".join(failures)


# Sinusoidal jitter against the prediction of the linearized tracking loop, whose detector gain is
# the tracking Kd of the adapted testbench state at 23 dB (model.cdr_sweep, 2**17 symbols a phase)
JITTER_HZ = 1.0e6
SMALL_JITTER_UI = 0.02
TRACKING_KD = 1626
PREDICTION_TOLERANCE = 0.5
NOISE_SETTLE = 1024


def jitter_error_gain():
    """Return |1/(1 + L)| at the jitter frequency, from the channel phase to the sampling error."""
    gains = cdr_defaults()
    loop = cdr_linear.LinearLoop(TRACKING_KD, gains["kp_shift"], gains["ki_shift"], kp_gain=gains["kp_gain"])
    return float(abs(1.0 / (1.0 + loop.open_loop(JITTER_HZ))))


async def jitter_against_prediction(env, label, result):
    """Measure the loop noise with the jitter switched off and return the failures against the prediction."""
    if result["lock_ui"] is None:
        return [f"{label}: no lock within {LOCK_UI} UI"]

    # switch the jitter off at a zero crossing, settle, then measure the loop noise
    cfg = env.channel.cfg
    period = BAUD_HZ / (JITTER_HZ * N_LANES)
    await env.cycles(int(np.ceil(np.ceil(env.cycle / period) * period)) - env.cycle)
    amplitude = cfg.sj_amp_ui
    cfg.sj_amp_ui = 0.0
    await env.cycles(NOISE_SETTLE)
    start = env.cycle
    await env.cycles(HOLD_CYCLES)
    noise = float(np.sqrt(np.mean(phase_error(env, start, env.cycle) ** 2)))

    # error transfer times the input jitter, and the loop noise, added in power
    gain = jitter_error_gain()
    tracking = gain * amplitude * STEPS_PER_UI / np.sqrt(2)
    predicted = float(np.hypot(tracking, noise))
    env.log.info("%s: RMS %.2f steps with %.2f UI of jitter at %.1f MHz; predicted %.2f (error transfer %.3f, "
                 "tracking error %.2f, loop noise %.2f without jitter), tolerance %.1f", label, result["rms"],
                 amplitude, JITTER_HZ / 1e6, predicted, gain, tracking, noise, PREDICTION_TOLERANCE)
    failures = []
    if result["rms"] > RMS_TARGET or not result["held"]:
        failures.append(f"{label}: RMS {result['rms']:.2f} steps, held {result['held']}")
    if abs(result["rms"] - predicted) > PREDICTION_TOLERANCE:
        failures.append(f"{label}: RMS {result['rms']:.2f} steps against {predicted:.2f} predicted")
    return failures


def step_offset(channel, ppm):
    """Move the transmitter to another offset without a jump of its time at the present cycle."""
    cfg = channel.cfg
    position = channel.cycle * N_LANES + channel.phase_steps / 128
    cfg.phase0_ui += position * (cfg.ppm - ppm) * 1e-6
    cfg.ppm = ppm


def hold_level(env, first_cycle, last_cycle):
    """Replace the transmitted symbols of a cycle range by a single level."""
    source = env.channel.source
    first = first_cycle * N_LANES
    last = last_cycle * N_LANES
    source.levels(last + 64)
    source.symbols[first:last] = 2
    source.bits[2 * first:2 * last:2] = 1
    source.bits[2 * first + 1:2 * last:2] = 1


# --- cold start at the full lane count

async def cold_start_set(dut, cases):
    results = []
    for ppm, phase, seed in cases:
        env = await cold_start(dut, seed, phase0_ui=phase, ppm=ppm)
        results.append(await lock_budget(env, f"{ppm:+.0f} ppm, phase {phase:.3f} UI"))
        env.stop()
    for result in results:
        dut._log.info("%s: lock %s UI, RMS %s", result["label"], result["lock_ui"],
                      f"{result['rms']:.2f}" if result["lock_ui"] is not None else "-")
    check_locks(results)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_minus_200(dut):
    """Phases evenly over one UI at -200 ppm lock within two million UI (JW_CDR_PHASES picks of eight)."""
    await cold_start_set(dut, [(-200.0, k / 8, 100 + k) for k in PHASES])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_plus_200(dut):
    """Phases evenly over one UI at +200 ppm lock within two million UI (JW_CDR_PHASES picks of eight)."""
    await cold_start_set(dut, [(200.0, k / 8 + 1 / 16, 110 + k) for k in PHASES])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_other_offsets(dut):
    """Two phases at each of -100, 0 and +100 ppm lock within two million UI."""
    phases = [(ppm, phase) for ppm in (-100.0, 0.0, 100.0) for phase in (0.2, 0.7)]
    await cold_start_set(dut, [(ppm, phase, 120 + index) for index, (ppm, phase) in enumerate(phases)])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_mlse(dut):
    """One phase at each offset locks within two million UI on the MLSE build."""
    offsets = (-200.0, -100.0, 0.0, 100.0, 200.0)
    await cold_start_set(dut, [(ppm, 0.35, 130 + index) for index, ppm in enumerate(offsets)])


# --- cold starts with jitter at 1 MHz from the start

# The starts of test_cold_start_with_jitter in test_top_loop_model.py by name, as offset in ppm, phase in UI
# and channel seed: +175 ppm from 0.994 UI, then 40 random starts
JITTER_STARTS = {name: (ppm, phase, seed) for name, ppm, phase, seed in jitter_starts()}
JITTER_START = os.environ.get("JW_CDR_START", "p175_0994")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def cold_start_jitter(dut):
    """With 0.04 UI of jitter at 1 MHz from the start, lock within two million UI and hold it (JW_CDR_START
    picks the start)."""
    ppm, phase, seed = JITTER_STARTS[JITTER_START]
    label = f"{JITTER_START}: {ppm:+.1f} ppm, phase {phase:.3f} UI, 0.04 UI of jitter at 1 MHz"
    env = await cold_start(dut, seed, phase0_ui=phase, ppm=ppm, sj_amp_ui=0.04, sj_freq_hz=JITTER_HZ)
    result = await lock_budget(env, label)
    fd_status = (await env.read(CDR_FD_STATUS)).rdata
    freq = signed((await env.read(CDR_FREQ)).rdata)
    env.log.info("%s: CDR_FD_STATUS %#x, CDR_FREQ %d (%+.1f ppm) in cycle %d", label, fd_status, freq,
                 freq / FREQ_PER_PPM, env.cycle - env.cdr_start)

    # The loop passes 0.76 of a 1 MHz jitter, so the RMS phase error at 0.04 UI is logged but held to no
    # target here, and form_change_jitter checks it.
    assert result["lock_ui"] is not None, f"{label}: no lock within {LOCK_UI} UI"
    assert result["held"], f"{label}: lock not held for {HOLD_CYCLES} cycles"


# --- the integrator limit at the offset (D1)

@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def limit_cold_start(dut):
    """Offset and integrator limit both at 200 ppm, without and with 0.04 UI of jitter at 1 MHz: capture and lock."""
    limit = int(round(200.0 * FREQ_PER_PPM))
    results = []
    failures = []
    for index, jitter in enumerate((0.0, 0.04)):
        label = f"limit and offset at 200 ppm, jitter {jitter:.2f} UI"
        env = await cold_start(dut, 162 + index, phase0_ui=0.35, ppm=200.0, sj_amp_ui=jitter, sj_freq_hz=1.0e6,
                               cdr=dict(freq_limit=limit))
        await env.write(IRQ_ENABLE, 0x2)
        result = await lock_budget(env, label)
        irq = (await env.read(IRQ_STATUS)).rdata
        freq = signed((await env.read(CDR_FREQ)).rdata)
        captured = first_change(env, STATUS_CAPTURED, after=env.cdr_start)
        env.log.info("%s: capture at %s UI, CDR_FREQ %d against the limit %d, IRQ_STATUS %#x", label,
                     None if captured is None else ui(env, captured), freq, limit, irq)
        if captured is None:
            failures.append(f"{label}: no capture")
        if not irq & 0x2:
            failures.append(f"{label}: FREQ_LIMIT not raised")
        if abs(freq) > limit:
            failures.append(f"{label}: CDR_FREQ {freq} past the limit")
        results.append(result)
        env.stop()
    assert not failures, "; ".join(failures)
    check_locks(results)


# --- the form change (C1)

async def form_change_with_jitter(dut, amplitude):
    """The change to the tracking form during jitter at 1 MHz: lock, RMS within 2 steps and near the
    linearized loop."""
    label = f"form change with {amplitude:.2f} UI of jitter"
    env = await cold_start(dut, 140, phase0_ui=0.45, ppm=-180.0, sj_amp_ui=amplitude, sj_freq_hz=JITTER_HZ)
    result = await lock_budget(env, label)
    tracking = first_change(env, STATUS_TRACKING)
    assert tracking is not None, "the detector never changed to the tracking form"
    failures = await jitter_against_prediction(env, label, result)
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def form_change_jitter(dut):
    """form_change_with_jitter at 0.04 UI."""
    await form_change_with_jitter(dut, 0.04)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def form_change_jitter_small(dut):
    """form_change_with_jitter at 0.02 UI."""
    await form_change_with_jitter(dut, SMALL_JITTER_UI)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def form_change_single_level(dut):
    """A long run of one level in the acquisition form holds the form and the frequency."""
    env = await cold_start(dut, 141, phase0_ui=0.6, ppm=-190.0)
    limit = env.cdr_start + LOCK_UI // N_LANES
    while env.cycle < limit and not env.status & STATUS_CAPTURED:
        await poll_status(env, "single level")
        await env.cycles(16)
    assert env.status & STATUS_CAPTURED, "no capture before the single-level run"
    assert not env.status & STATUS_TRACKING, "the form changed before the single-level run could start"

    # one level for 1,500 cycles from shortly after the capture
    start = env.cycle + 40
    stop = start + 1500
    hold_level(env, start, stop)
    freq_edge = signed((await env.read(CDR_FREQ)).rdata)

    # Read freq only while the loop sees words of the run. A word reaches the loop 14 cycles after
    # adc_data, and the words at either end of the run still carry transitions of the data around it.
    await env.cycles(start + 40 - env.cycle)
    freq_before = signed((await env.read(CDR_FREQ)).rdata)
    first_cycle = env.cycle
    forms = []
    freqs = []
    while env.cycle < stop - 90:
        await env.cycles(64)
        forms.append((await poll_status(env, "single level")) & STATUS_TRACKING)
        freqs.append(signed((await env.read(CDR_FREQ)).rdata))
    await env.cycles(stop - 20 - env.cycle)
    freq_after = signed((await env.read(CDR_FREQ)).rdata)
    last_cycle = env.cycle

    # the phase moves at freq, whatever the frequency error that the capture left
    phase = env.unwrapped_pi()
    moved = int(phase[last_cycle - 1] - phase[first_cycle - 1])
    expected = freq_before * (last_cycle - first_cycle) / (1 << 16)
    drift = phase_error(env, first_cycle, last_cycle)
    await env.cycles(stop + 60 - env.cycle)
    freq_data = signed((await env.read(CDR_FREQ)).rdata)
    env.log.info("single level in the acquisition form: tracking read %d times in %d, CDR_FREQ %d in cycle %d and "
                 "%d in cycle %d (%d distinct values in %d reads between), %d before the run and %d on data "
                 "after it; pi_code moved %d steps against %.1f at freq, %.1f steps from the channel phase",
                 sum(1 for f in forms if f), len(forms), freq_before, first_cycle, freq_after, last_cycle,
                 len(set(freqs)), len(freqs), freq_edge, freq_data, moved, expected,
                 float(drift.max() - drift.min()))
    assert not any(forms), "the form changed on a single level"
    assert all(freq == freq_before for freq in freqs + [freq_after]), "the integrator moved without outer transitions"
    assert abs(moved - expected) <= 1, "the phase did not move at freq during the run"

    # data again: the form change and lock follow
    result = await lock_budget(env, "after the single-level run")
    check_locks([result])


# --- a tracking zero offset after lock (D3)

OFFSET_TAU = 4
OFFSET_WINDOW = 4096
OFFSET_SETTLE = 2048

# Allow 1.5 steps between the measured and the predicted move of about 4.6 steps. tau_level rounds
# tau times each level to a whole unit, which changes the offset term by up to about 15 % at tau 4
# on adapted levels, and the two window means carry a few tenths of a step of noise each.
OFFSET_TOLERANCE = 1.5


def tracking_zero(cfg, tau, near=0.0):
    """Phase in steps at which the tracking form has its stable zero, from the pulse at the ADC.

    The mean of pt over the transitions, with A proportional to the transmitted level and
    correct decisions, is (h(1) - h(-1))*S2 + tau/64*(h(0)*S2 + h(1)*Spq), where S2 and Spq
    sum p*p and p*q over the ordered pairs p, q of unequal levels.
    """
    pulse = Pulse(cfg.shape)
    levels = np.asarray(cfg.tx_levels, dtype=float)
    pairs = [(p, q) for p in levels for q in levels if p != q]
    s2 = sum(p * p for p, q in pairs)
    spq = sum(p * q for p, q in pairs)

    def mean(steps):
        h_early, h_main, h_late = pulse.at(steps / STEPS_PER_UI + np.array([-1.0, 0.0, 1.0]))
        return (h_late - h_early) * s2 + tau / 64 * (h_main * s2 + h_late * spq)

    # take the falling zero nearest to near, scanned in quarter steps
    grid = np.arange(near - 48.0, near + 48.0, 0.25)
    values = np.array([mean(step) for step in grid])
    falling = np.nonzero((values[:-1] > 0) & (values[1:] <= 0))[0]
    assert len(falling), f"no stable tracking zero for tau {tau}"
    index = falling[np.argmin(np.abs(grid[falling] - near))]
    return brentq(mean, grid[index], grid[index + 1])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def form_change_offset(dut):
    """A nonzero tau swapped in after lock moves the tracking zero, the loop follows it and keeps lock."""
    env = await cold_start(dut, 142, phase0_ui=0.5, ppm=-100.0)
    result = await lock_budget(env, "tau 0")
    assert result["lock_ui"] is not None, "no lock before the tau change"
    status = await poll_status(env, "tau 0")
    assert status & STATUS_TRACKING, "locked outside the tracking form"
    lock = env.lock_cycle(env.cdr_start)
    await env.cycles(OFFSET_WINDOW)
    before_start = env.cycle - OFFSET_WINDOW

    # freeze the levels and alpha, so that the bank read back stays the active one
    level_ctrl = (await env.read(LEVEL_CTRL)).rdata
    await env.write(LEVEL_CTRL, level_ctrl | (0x3 << 16))
    before_stop = env.cycle
    await env.cycles(2 * OUT_LAT[bool(MLSE_EN)])
    bank = [signed((await env.read(THR_ACTIVE + 4 * k)).rdata) for k in range(10)]

    # copy the active bank to the shadow with the new tau, then swap the threshold bank
    bank[(TAU - LEVEL) // 4] = OFFSET_TAU
    for k, value in enumerate(bank):
        await env.write(LEVEL + 4 * k, value & 0xFF)
    swap = (await env.write(SWAP, 2)).done
    env.log.info("threshold bank with tau %d swapped in at cycle %d: levels %s, alpha %d", OFFSET_TAU,
                 swap - env.cdr_start, bank[0:4], bank[7])

    # follow the move, then measure the settled phase
    await env.cycles(OFFSET_SETTLE + OFFSET_WINDOW)
    status = await poll_status(env, f"tau {OFFSET_TAU}")
    after_start = swap + OFFSET_SETTLE
    channel = env.channel
    errors = [np.asarray(channel.sample_phase[first:last]) -
              np.array([channel.ideal_phase_steps(c) for c in range(first, last)])
              for first, last in ((before_start, before_stop), (after_start, after_start + OFFSET_WINDOW))]
    move = float(errors[1].mean() - errors[0].mean())
    rms = float(np.sqrt(np.mean((errors[1] - errors[1].mean()) ** 2)))
    zero = tracking_zero(channel.cfg, 0)
    expected = tracking_zero(channel.cfg, OFFSET_TAU, near=zero) - zero
    held = all(env.trace_lock[lock:])
    env.log.info("tau %d: phase moved %+.2f steps against %+.2f from the pulse (tolerance %.1f), RMS phase error "
                 "%.2f steps after the move, lock held %s, tracking %d", OFFSET_TAU, move, expected,
                 OFFSET_TOLERANCE, rms, held, status >> 4 & 1)
    assert held, "lock dropped at the tau change"
    assert status & STATUS_TRACKING, "the detector left the tracking form"
    assert abs(move - expected) <= OFFSET_TOLERANCE, f"moved {move:+.2f} steps against {expected:+.2f}"
    assert rms <= RMS_TARGET, f"RMS phase error {rms:.2f} steps after the move"


# --- offset step after lock (C4, H5)

WATCHED_TAPS = range(2, 8)
COLD_TAPS = [MAIN_CURSOR if k == 4 else 0 for k in WATCHED_TAPS]


class TapWatch:
    """Read STATUS and the taps around the main cursor in turn, so that every tap read lies between two
    STATUS reads; a read between two reads with captured clear saw the taps while they must hold."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        status = (await env.read(STATUS)).rdata
        while self.running:
            taps = [signed((await env.read(TAP_ACTIVE + 4 * k)).rdata) for k in WATCHED_TAPS]
            after = (await env.read(STATUS)).rdata
            self.reads.append((env.cycle, bool(status & STATUS_CAPTURED), bool(after & STATUS_CAPTURED), taps))
            status = after

    async def stop(self):
        self.running = False
        await self.task

    def holds(self):
        """Return the tap sets read while captured was clear, grouped by run of clear reads."""
        groups = []
        previous = True
        for cycle, before, after, taps in self.reads:
            clear = not before and not after
            if clear and not previous:
                groups.append([])
            if clear:
                groups[-1].append((cycle, taps))
            previous = clear
        return groups


def check_holds(env, watch, label):
    """Fail on any tap that moved while capture was clear, or a hold on the cold banks.

    An update issued before captured cleared can still reach the FFE in the first cycles of a hold,
    so every hold is compared with its second read."""
    groups = [group[1:] for group in watch.holds() if len(group) > 1]
    for group in groups:
        env.log.info("%s: %d tap reads with capture clear from cycle %d to %d, taps c[2..7] %s", label, len(group),
                     group[0][0], group[-1][0], group[0][1])
    assert groups, f"{label}: no tap read while capture was clear"
    moved = [(cycle, taps, group[0][1]) for group in groups for cycle, taps in group if taps != group[0][1]]
    assert not moved, f"{label}: taps moved while capture was clear: {moved[:3]}"
    assert all(group[0][1] != COLD_TAPS for group in groups), f"{label}: the taps were on the cold banks"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def offset_step(dut):
    """Locked at +200 ppm, the partner restarts at -200 ppm: lock is lost, the taps hold while capture is
    clear, and lock comes back on the adapted eye within the budget."""
    env = await cold_start(dut, 150, phase0_ui=0.3, ppm=200.0)
    await env.write(IRQ_ENABLE, 0x1)
    first = await lock_budget(env, "+200 ppm before the step")
    assert first["lock_ui"] is not None, "no lock at +200 ppm before the step"
    adapted = [signed((await env.read(TAP_ACTIVE + 4 * k)).rdata) for k in WATCHED_TAPS]
    watch = TapWatch(env)
    step = env.cycle
    step_offset(env.channel, -200.0)
    env.log.info("offset step to -200 ppm at cycle %d, taps c[2..7] %s", step - env.cdr_start, adapted)

    # loss of lock, LOCK_LOST and the return to the frequency detector
    while env.cycle < step + 4096 and env.last_outputs.get("cdr_lock"):
        await env.cycles(16)
    lost = env.cycle
    irq = (await env.read(IRQ_STATUS)).rdata
    status = await poll_status(env, "after the step")
    env.log.info("lock lost %d cycles after the step, IRQ_STATUS %#x, irq %d, STATUS %#x", lost - step, irq,
                 env.last_outputs["irq"], status)
    assert not env.last_outputs.get("cdr_lock"), "lock held across a 400 ppm step"
    assert irq & 0x1 and env.last_outputs["irq"], "LOCK_LOST not raised"

    # lock again within the budget, counted from the step, searched from the loss
    env.cdr_start = step
    result = await lock_budget(env, "-200 ppm after the step", after=lost)
    await watch.stop()
    relocked = [signed((await env.read(TAP_ACTIVE + 4 * k)).rdata) for k in WATCHED_TAPS]
    env.log.info("taps c[2..7] %s before the step and %s after the relock", adapted, relocked)
    check_holds(env, watch, "offset step")
    check_locks([result])


# --- the integrator limit (C5)

async def limit_jitter(dut, amplitude):
    """Limit and offset at 200 ppm with jitter at 1 MHz: lock with FREQ_LIMIT set, RMS within 2 steps and
    near the linearized loop."""
    label = f"limit at 200 ppm with {amplitude:.2f} UI of jitter"
    limit = int(round(200.0 * FREQ_PER_PPM))
    env = await cold_start(dut, 160, phase0_ui=0.55, ppm=-200.0, sj_amp_ui=amplitude, sj_freq_hz=JITTER_HZ,
                           cdr=dict(freq_limit=limit))
    await env.write(IRQ_ENABLE, 0x2)
    result = await lock_budget(env, label)
    irq = (await env.read(IRQ_STATUS)).rdata
    freq = signed((await env.read(CDR_FREQ)).rdata)
    env.log.info("limit %d: CDR_FREQ %d, IRQ_STATUS %#x, irq %d", limit, freq, irq, env.last_outputs["irq"])
    assert irq & 0x2 and env.last_outputs["irq"], "FREQ_LIMIT not raised"
    assert abs(freq) <= limit
    failures = await jitter_against_prediction(env, label, result)
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def limit_with_jitter(dut):
    """limit_jitter at 0.04 UI."""
    await limit_jitter(dut, 0.04)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def limit_with_jitter_small(dut):
    """limit_jitter at 0.02 UI."""
    await limit_jitter(dut, SMALL_JITTER_UI)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def limit_below_offset(dut):
    """A limit at 180 ppm against an offset of 200 ppm: FREQ_LIMIT and no lock."""
    limit = int(round(180.0 * FREQ_PER_PPM))
    env = await cold_start(dut, 161, phase0_ui=0.25, ppm=-200.0, cdr=dict(freq_limit=limit))
    await env.write(IRQ_ENABLE, 0x2)
    lock = await wait_lock(env, "limit below the offset")
    irq = (await env.read(IRQ_STATUS)).rdata
    env.log.info("limit %d below the offset: IRQ_STATUS %#x, cdr_lock high in %d of %d cycles", limit, irq,
                 sum(env.trace_lock[env.cdr_start:]), env.cycle - env.cdr_start)
    assert irq & 0x2, "FREQ_LIMIT not raised"
    assert lock is None, "lock declared with the integrator below the offset"


# --- a false capture dropped by the timeout (C3, C4)

async def read_banks(env):
    taps = [signed((await env.read(TAP_ACTIVE + 4 * k)).rdata) for k in range(24)]
    values = [signed((await env.read(THR_ACTIVE + offset)).rdata) for offset in range(0, 0x20, 4)]
    return taps, values[0:4], values[7]


# Frequency detector settings that capture a slipping loop: a hysteresis at its top counts no quadrant
# change, so every window of 16 one-cycle sub-windows at gear 0 passes
FORCED_CAPTURE = dict(fd_m_shift=0, fd_last_gear=0, fd_window=4, fd_capture_count=2, fd_q_frac=0, fd_hyst=0xFFFF)
FD_NAMES = ("fd_m_shift", "fd_last_gear", "fd_window", "fd_capture_count", "fd_q_frac", "fd_hyst")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def false_capture_timeout(dut):
    """A capture forced on a slipping loop is dropped by the timeout with a slew, the banks return, then
    lock follows."""
    env = await cold_start(dut, 170, model=N_LANES != 144, phase0_ui=0.15, ppm=-150.0,
                           cdr=dict(FORCED_CAPTURE, form_count=2, capture_timeout=6, relock_timeout=0))
    limit = env.cdr_start + LOCK_UI // N_LANES
    while env.cycle < limit and not env.status & STATUS_CAPTURED:
        await poll_status(env, "false capture")
        await env.cycles(8)
    assert env.status & STATUS_CAPTURED, "the forced settings did not capture"
    captured_at = env.cycle
    freq = signed((await env.read(CDR_FREQ)).rdata)
    env.log.info("capture at %d UI with CDR_FREQ %d against %d for the offset", ui(env, captured_at), freq,
                 int(round(150.0 * FREQ_PER_PPM)))

    # the timeout drops it, slews, and both banks go in flight for the restore
    swap_seen = 0
    while env.cycle < captured_at + 20 * (1 << 7) and env.status & STATUS_CAPTURED:
        await poll_status(env, "false capture")
    dropped = env.cycle
    assert not env.status & STATUS_CAPTURED, "the capture timeout did not drop the capture"
    fd_status = (await env.read(CDR_FD_STATUS)).rdata
    for _ in range(8):
        swap_seen |= (await env.read(SWAP)).rdata

    # Return the detector to its reset values before it restarts after the slew, because the forced
    # settings would capture the slipping loop again
    defaults = cdr_defaults()
    if N_LANES == 144:
        await env.program(config_writes({name: defaults[name] for name in FD_NAMES}))
    while (await env.read(SWAP)).rdata & 0x1:
        pass
    taps, levels, alpha = await read_banks(env)
    env.log.info("capture dropped at %d UI; CDR_FD_STATUS %#x and SWAP read %#x after it; active taps c[2..6] %s, "
                 "levels %s, alpha %d", ui(env, dropped), fd_status, swap_seen, taps[2:7], levels, alpha)
    expected_taps = [0] * 24
    expected_taps[4] = MAIN_CURSOR
    assert fd_status & FD_SLEWING, "no slew after the dropped capture"
    assert swap_seen == 0x3, "the restore did not put both banks in flight"
    assert taps == expected_taps, "the taps did not return to the committed bank"
    assert alpha == 0, "alpha did not return to the committed bank"
    assert all(abs(a - b) <= 1 for a, b in zip(levels, DEFAULT_LEVELS)), "the levels did not return"
    if env.model is not None:
        env.assert_clean()
    if N_LANES != 144:
        return

    # Return the timeouts to their reset values as well. A capture timeout of 6 windows would drop
    # every later capture, because the form change after the restored cold banks alone takes about
    # 5 windows.
    await env.program(config_writes({name: defaults[name] for name in ("form_count", "capture_timeout",
                                                                       "relock_timeout")}))
    env.cdr_start = dropped
    result = await lock_budget(env, "after the dropped capture")
    check_locks([result])


# --- a capture at the side zero of the cold acquisition form (H3)

# The cold testbench state has a second stable zero of the acquisition form 44.9 steps after the
# symbol (the main zero lies at 8.2 steps), where the main cursor is low
SIDE_ZERO = 44.9
MAIN_ZERO = 8.2
ZERO_TOLERANCE = 6.0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def side_zero_capture(dut):
    """A capture forced at the side zero with fd_q_frac 0 at 0 ppm is dropped and slewed, and with fd_q_frac
    back at its reset value the loop locks at the main zero within the budget."""
    env = await cold_start(dut, 190, phase0_ui=SIDE_ZERO / STEPS_PER_UI, ppm=0.0, cdr=dict(fd_q_frac=0))
    limit = env.cdr_start + LOCK_UI // N_LANES
    while env.cycle < limit and not env.status & STATUS_CAPTURED:
        await poll_status(env, "side zero")
        await env.cycles(8)
    assert env.status & STATUS_CAPTURED, "no capture at the side zero"
    captured_at = env.cycle
    await env.cycles(64)
    point = sampling_point(env, captured_at, env.cycle)
    env.log.info("capture at %d UI, sampling %.1f steps after the symbol", ui(env, captured_at), point)
    assert abs(point - SIDE_ZERO) <= ZERO_TOLERANCE, f"the capture held {point:.1f} steps, not the side zero"

    # restore the Q fraction, then the drop, the slew and the lock
    await env.program(config_writes({"fd_q_frac": cdr_defaults()["fd_q_frac"]}))
    slewed = False
    while env.cycle < limit and env.status & STATUS_CAPTURED:
        await poll_status(env, "side zero")
    while env.cycle < limit and not slewed:
        slewed = bool((await env.read(CDR_FD_STATUS)).rdata & FD_SLEWING)
        await poll_status(env, "side zero")
    env.log.info("capture dropped at %d UI, slew seen %s", ui(env, env.cycle), slewed)
    assert slewed, "no slew after the dropped capture"
    result = await lock_budget(env, "after the side zero")
    assert result["lock_ui"] is not None, "no lock after the side zero"
    assert abs(result["point"] - MAIN_ZERO) <= ZERO_TOLERANCE, f"lock at {result['point']:.1f} steps"
    check_locks([result])


# --- bit-exact cases at a reduced lane count

def window_events(env):
    windows = env.model.window_trace
    counts = {
        "windows": len(windows),
        "captures": env.model.cdr.captures,
        "forms": sum(1 for w in windows if w["tracking"] == (False, True)),
        "locks": sum(1 for w in windows if w["lock"] == (False, True)),
        "losses": sum(1 for w in windows if w["lost"]),
        "restores": sum(1 for w in windows if w["restore"]),
        "slews": sum(1 for w in windows if w["slew"]),
    }
    env.log.info("model windows: %s", ", ".join(f"{value} {name}" for name, value in counts.items()))
    return counts


async def run_watched(env, cycles, label, every=16):
    stop = env.cycle + cycles
    while env.cycle < stop:
        await poll_status(env, label)
        await env.cycles(every)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def exact_acquisition(dut):
    """Frequency acquisition, capture, form change, lock, loss, the relock restore, and forced captures
    dropped with their slews, bit-exact against the model."""
    env = await cold_start(dut, 180, model=True, taps=designed_taps(), adapt=False, phase0_ui=0.3, ppm=-150.0,
                           amplitude=TESTBENCH_CTLE_AMPLITUDE, snr_db=DESIGN_16_SNR,
                           cdr=dict(ACQUIRE_16, lock_window=5, lock_count=2, loss_count=2, form_count=4,
                                    capture_timeout=24, relock_timeout=8, lock_min_words=16,
                                    lock_freq_thr=0xFFFFFF, lock_e_max=0xFFFFFF))
    await env.write(IRQ_ENABLE, 0x3)

    # acquisition as it comes, then thresholds that fail every window, then forced captures
    await run_watched(env, 3000, "exact acquisition")
    await env.write(0x424, 0)
    await env.write(0x42C, 0)
    await run_watched(env, 3000, "exact, closed thresholds")
    await env.program(config_writes(dict(FORCED_CAPTURE, capture_timeout=2)))
    await run_watched(env, 1000, "exact, forced captures")
    counts = window_events(env)
    env.assert_clean()
    for name in ("captures", "forms", "locks", "losses", "restores", "slews"):
        assert counts[name] > 0, f"no {name[:-1]} in the exact run"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def exact_fd_writes_and_swaps(dut):
    """Writes of the frequency detector fields and bank swaps during acquisition restart the detector,
    bit-exact against the model."""
    env = await cold_start(dut, 181, model=True, taps=designed_taps(), adapt=False, phase0_ui=0.1, ppm=120.0,
                           amplitude=TESTBENCH_CTLE_AMPLITUDE, snr_db=DESIGN_16_SNR,
                           cdr=dict(ACQUIRE_16, lock_window=5, lock_min_words=16, capture_timeout=8, lock_e_max=0))
    rng = np.random.default_rng(181)
    fields = ("fd_m_shift", "fd_window", "fd_gain", "fd_hyst", "fd_gear_turns", "fd_capture_count", "fd_q_frac")
    ranges = {"fd_m_shift": (0, 3), "fd_window": (2, 5), "fd_gain": (8, 14), "fd_hyst": (0, 2048),
              "fd_gear_turns": (1, 6), "fd_capture_count": (1, 4), "fd_q_frac": (0, 12)}
    stop = env.cycle + 6000
    writes = 0
    swaps = 0
    while env.cycle < stop:
        await env.cycles(int(rng.integers(20, 200)))
        if rng.random() < 0.5:
            name = fields[int(rng.integers(len(fields)))]
            low, high = ranges[name]
            await env.program(config_writes({name: int(rng.integers(low, high + 1))}))
            writes += 1
        else:
            await env.write(SWAP, int(rng.integers(1, 4)))
            swaps += 1
    window_events(env)
    freq = signed((await env.read(CDR_FREQ)).rdata)
    env.log.info("%d field writes and %d swaps, %d restarts of a running frequency detector, CDR_FREQ %d", writes,
                 swaps, env.model.cdr.fd.restarts, freq)
    env.assert_clean()
    assert env.model.cdr.fd.restarts >= 10, "too few restarts of the frequency detector"
    assert freq != 0, "the frequency detector never drove the integrator"


class MarkWatch:
    """Follow the bank markers of the model and count the meetings of restores and swaps."""

    def __init__(self, env):
        self.env = env
        self.kind = [None, None]
        self.last = [(0, False), (0, False)]
        self.restore_behind_swap = [0, 0]
        self.swap_behind_restore = [0, 0]

    def __call__(self, write):
        model = self.env.model
        swapped = write[1] if write is not None and write[0] & 0x3FFC == SWAP and write[2] & 1 else 0
        for bank in range(2):
            flight_before, pending_before = self.last[bank]
            flight, pending = model.in_flight[bank], model.restore_pending[bank]

            # name the marker sent in this cycle
            if flight > 0 and flight >= flight_before:
                if swapped >> bank & 1:
                    self.kind[bank] = "swap"
                elif pending_before and not pending:
                    self.kind[bank] = "restore"
                else:
                    self.kind[bank] = "other"

            # count the meetings
            if pending and not pending_before and flight > 0 and self.kind[bank] == "swap":
                self.restore_behind_swap[bank] += 1
            if model.swap_access[bank] and flight > 0 and self.kind[bank] == "restore":
                self.swap_behind_restore[bank] += 1
            self.last[bank] = (flight, pending)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def exact_restore_against_swap(dut):
    """Restores meet swap markers and swaps meet restore markers on both banks, stale updates dropped, bit-exact."""
    env = await cold_start(dut, 182, model=True, phase0_ui=0.8, ppm=-150.0,
                           cdr=dict(FORCED_CAPTURE, fd_window=0, fd_capture_count=1, lock_window=4, lock_count=1,
                                    form_count=8, capture_timeout=2, relock_timeout=0, lock_min_words=4))
    watch = MarkWatch(env)
    env.after_step = watch
    rng = np.random.default_rng(182)
    stop = env.cycle + 6000
    swaps = 0
    while env.cycle < stop:
        await env.cycles(int(rng.integers(3, 40)))
        await env.write(SWAP, int(rng.integers(1, 4)))
        swaps += 1
    counts = window_events(env)
    model = env.model
    env.log.info("%d swap requests against %d restore requests; restores requested behind a swap marker %s, "
                 "cycles of a swap request behind a restore marker %s (tap, threshold bank); stale updates "
                 "dropped: %d tap, %d level", swaps, counts["restores"], watch.restore_behind_swap,
                 watch.swap_behind_restore, model.ffe_adapt.dropped, model.level_adapt.stale)
    env.assert_clean()
    assert counts["restores"] >= 5, "too few restores met the swaps"
    assert min(watch.restore_behind_swap) > 0, "no restore was requested behind a swap marker on each bank"
    assert min(watch.swap_behind_restore) > 0, "no swap request waited behind a restore marker on each bank"
    assert model.ffe_adapt.dropped > 0, "no stale tap update met a marker"


# --- runner

CASES_144 = ["cold_start_minus_200", "cold_start_plus_200", "cold_start_other_offsets", "limit_cold_start",
             "form_change_jitter", "form_change_jitter_small", "form_change_single_level", "form_change_offset",
             "offset_step", "limit_with_jitter", "limit_with_jitter_small", "limit_below_offset",
             "false_capture_timeout", "side_zero_capture"]
CASES_16 = ["exact_acquisition", "exact_fd_writes_and_swaps", "exact_restore_against_swap", "false_capture_timeout"]

# Two of the eight phases, the first and the middle one, run at +-200 ppm in make test
TWO_PHASES = (0, 4)


def run_case(case, lanes, mlse, phases=None, start=None):
    extra_env = {"JW_CDR_LANES": str(lanes), "JW_CDR_MLSE": str(mlse)}
    if phases is not None:
        extra_env["JW_CDR_PHASES"] = ",".join(str(k) for k in phases)
    if start is not None:
        extra_env["JW_CDR_START"] = start
    simrun.run(f"vtop/n{lanes}_{'mlse' if mlse else 'dfe'}", "jw_rxdsp", simrun.read_filelist("top_tb.f"),
               "test_top_cdr", parameters={"N_LANES": lanes, "MLSE_EN": mlse}, testcase=case, extra_env=extra_env)


EXACT_KNOWN = {}


@pytest.mark.parametrize("case, mlse", [
    pytest.param(case, mlse, marks=simrun.known_failure(EXACT_KNOWN[(case, mlse)]))
    if (case, mlse) in EXACT_KNOWN else (case, mlse) for mlse in (0, 1) for case in CASES_16])
def test_top_cdr_exact_sim(case, mlse):
    run_case(case, 16, mlse)


# The linearized tracking loop predicts about 2.8 steps RMS with 0.04 UI of jitter at 1 MHz, so the target
# of 2 steps cannot be met at that amplitude
JITTER_LIMIT = ("with 0.04 UI of jitter at 1 MHz lock is held but the RMS phase error is above 2 steps; the "
                "linearized loop predicts 2.79 to 2.80 (error transfer 0.760 at 1 MHz), so the target cannot be "
                "met at this amplitude")
FULL_KNOWN = {(build, case): JITTER_LIMIT for build in simrun.FULL_BUILDS
              for case in ("form_change_jitter", "limit_with_jitter", "limit_cold_start")}

TWO_PHASES_KNOWN = {}


# The cases of make test on the MLSE_EN = 0 build. The cold starts at +-200 ppm run there on both
# builds from two phases each (test_top_cdr_two_phases_sim), and all eight phases on both builds run
# in make test-full.
IN_TEST = {("dfe", case) for case in ("cold_start_other_offsets", "form_change_jitter", "form_change_jitter_small",
                                      "form_change_single_level", "offset_step", "limit_with_jitter",
                                      "limit_with_jitter_small", "limit_below_offset", "false_capture_timeout",
                                      "side_zero_capture")}


@pytest.mark.parametrize("build, case", simrun.full_size_params(CASES_144, FULL_KNOWN, IN_TEST))
def test_top_cdr_full_sim(build, case):
    run_case(case, 144, simrun.FULL_BUILDS[build])


@pytest.mark.parametrize("build, case", [
    pytest.param(build, case, id=f"{build}-{case}", marks=[simrun.known_failure(TWO_PHASES_KNOWN[(build, case)])]
                 if (build, case) in TWO_PHASES_KNOWN else [])
    for build in ("mlse", "dfe") for case in ("cold_start_minus_200", "cold_start_plus_200")])
def test_top_cdr_two_phases_sim(build, case):
    run_case(case, 144, simrun.FULL_BUILDS[build], phases=TWO_PHASES)


@pytest.mark.parametrize("build, case", simrun.full_size_params(["cold_start_mlse"], builds=("mlse",)))
def test_top_cdr_mlse_sim(build, case):
    run_case(case, 144, simrun.FULL_BUILDS[build])


# Every start with jitter runs on both builds in make test-full, and make test runs on MLSE_EN = 0 the three
# that miss the budget here. The reasons give the gear of the frequency detector at the end of the budget.
NO_CAPTURE = "no capture and no lock within 2,000,000 UI, the frequency detector at gear {}"
JITTER_KNOWN = {(build, start): NO_CAPTURE.format(gear) for build in simrun.FULL_BUILDS
                for start, gear in (("p175_0994", 3), ("random08", 4), ("random13", 3))}
JITTER_IN_TEST = {("dfe", start) for start in ("p175_0994", "random08", "random13")}


@pytest.mark.parametrize("build, start", simrun.full_size_params(list(JITTER_STARTS), JITTER_KNOWN, JITTER_IN_TEST))
def test_top_cdr_jitter_sim(build, start):
    run_case("cold_start_jitter", 144, simrun.FULL_BUILDS[build], start=start)
