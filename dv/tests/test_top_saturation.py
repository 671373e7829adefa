"""Per-lane saturation and clock recovery from any phase"""

import fcntl
import json
import os

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import RxEnv, config_writes
from model.channel import Channel
from model.front import full_scale
from model.fixed import OUT_LAT_DFE, OUT_LAT_MLSE
from model import floatrx
from test_top_full import CDR_DEFAULTS, channel_config, phase_error, register_taps

N_LANES = int(os.environ.get("JW_SAT_LANES", "144"))
MLSE_EN = int(os.environ.get("JW_SAT_MLSE", "0"))
OUT_LAT = OUT_LAT_MLSE if MLSE_EN else OUT_LAT_DFE
LOCK_UI = 2_000_000
LOCK_CYCLES = LOCK_UI // 144
RMS_TARGET = 2.0
WATCHDOG_US = 40_000
KNOWN = os.environ.get("JW_KNOWN_ISSUES") == "1"

CDR_CTRL, SAT_LANE_LIMIT, AGC_CTRL, AGC_TARGET, BL_CTRL = 0x400, 0x064, 0x044, 0x048, 0x050
IRQ_STATUS, IRQ_ENABLE, BL_VALUE, AGC_OVERLOAD, TAP_ACTIVE, ADAPT_CTRL = 0x010, 0x014, 0x054, 0x074, 0x180, 0x300
IRQ_AGC_OVERLOAD_BIT = 3
BURST_GAIN = 4.0
BURST_CYCLES = 30
RECOVERY_WORDS = 512
JITTER_UI = 0.04
JITTER_LOW_HZ = 0.25e6

# +6 dB overload, and the port delay of an AGC step after its word reaches adc_data
OVERLOAD_GAIN = 2.0
OVERLOAD_RUN = 31
OVERLOAD_CYCLES = 1100
RESUME_CYCLES = 1200
AGC_STEP_DELAY = 6


async def bring_up(dut, seed, hold_sat, model, **channel_args):
    """Start the block on the channel with designed taps and the CDR in acquisition."""
    channel = Channel(channel_config(seed, n_lanes=N_LANES, **channel_args))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=model, seed=seed, log_every=4000)
    env.full_scale_words = []
    draw = channel.word

    # record the full-scale samples of every word
    def word_with_record(*args, **kwargs):
        samples = draw(*args, **kwargs)
        env.full_scale_words.append(int(full_scale(samples).sum()))
        return samples

    channel.word = word_with_record
    await env.start()
    await env.program_taps(register_taps())
    await env.program(config_writes(CDR_DEFAULTS))

    # acquisition before the enable, so that a disabled cycle clears the form flag
    await env.write(CDR_CTRL, 2 | (int(hold_sat) << 2))
    await env.write(CDR_CTRL, 3 | (int(hold_sat) << 2))
    env.cdr_start = env.cycle
    return env


async def wait_lock(env, label):
    """Wait up to two million UI for cdr_lock; return the lock cycle or None."""
    limit = env.cdr_start + LOCK_CYCLES
    while env.cycle < limit and not env.last_outputs.get("cdr_lock"):
        await env.cycles(64)
    lock = env.lock_cycle(env.cdr_start)
    if lock is None:
        env.log.info("%s: no lock within %d UI", label, LOCK_UI)
    return lock


async def lock_figures(env, label, settle=2048):
    """Return the lock time in UI and the RMS phase error after lock, or None for no lock."""
    lock = await wait_lock(env, label)
    if lock is None:
        return None, None, False
    await env.cycles(settle)
    error = phase_error(env, lock, env.cycle)
    rms = float(np.sqrt(np.mean(error ** 2)))
    lock_ui = (lock - env.cdr_start) * N_LANES
    held = all(env.trace_lock[lock:])
    env.log.info("%s: lock after %d UI, RMS phase error %.2f steps, lock held %s", label, lock_ui, rms, held)
    return lock_ui, rms, held


async def burst_case(dut, ppm, hold_sat, seed):
    """Lock, then a full-scale burst: errors confined to the burst and lock kept."""
    label = f"{ppm:+.0f} ppm, cdr_hold_sat {int(hold_sat)}"
    env = await bring_up(dut, seed, hold_sat, True, phase0_ui=0.71, ppm=ppm)
    lock_ui, rms, _ = await lock_figures(env, label)
    assert lock_ui is not None, f"{label}: no lock within {LOCK_UI} UI"
    assert lock_ui <= LOCK_UI and rms <= RMS_TARGET

    # raise the SNR so that every word after the recovery must be error-free
    env.channel.noise_sigma *= 0.25
    await env.cycles(200)
    burst = env.cycle + 20
    env.channel.cfg.saturation_bursts = ((burst, BURST_CYCLES, BURST_GAIN),)
    await env.cycles(20 + BURST_CYCLES + RECOVERY_WORDS + 200)

    # find the last word with a full-scale sample
    counts = np.asarray(env.full_scale_words)
    marked = np.nonzero(counts[:burst + BURST_CYCLES + 5] > 0)[0]
    last = int(marked[-1])
    clean_from = last + 2
    during, _ = env.bit_errors(burst + OUT_LAT, clean_from + OUT_LAT)
    after, bits = env.bit_errors(clean_from + OUT_LAT, env.cycle)
    lock_low = [c for c in range(burst, env.cycle) if not env.trace_lock[c]]

    # compare the phase through the burst with the learned frequency before it
    phase = env.unwrapped_pi()
    slope = (phase[burst + 14] - phase[burst - 186]) / 200.0
    span = np.arange(burst + 15, last + 16)
    moved = float(np.max(np.abs(phase[span] - phase[burst + 14] - slope * (span - burst - 14))))
    env.log.info("%s: burst of %d words (%d full-scale samples, last in word %d), %d bit errors up to word "
                 "m_b+1, %d in %d bits after it, cdr_lock low in %d cycles, phase off the learned frequency "
                 "by at most %.1f steps during the burst", label, BURST_CYCLES, int(counts[burst:last + 1].sum()),
                 last, during, after, bits, len(lock_low), moved)
    assert during > 0, "the burst did not disturb the detector"
    assert after == 0, f"{label}: {after} bit errors from word m_b+2 on"

    # allow the 13 cycles from adc_data to the lock judgement on top of the recovery bound
    if lock_low:
        assert lock_low[-1] < last + RECOVERY_WORDS + 13, f"{label}: lock not back within {RECOVERY_WORDS} words"
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def burst_plus_200_hold_clear(dut):
    """+200 ppm, cdr_hold_sat clear: a burst disturbs only its own words."""
    await burst_case(dut, 200.0, False, 31)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def burst_plus_200_hold_set(dut):
    """+200 ppm, cdr_hold_sat set: a burst disturbs only its own words."""
    await burst_case(dut, 200.0, True, 32)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def burst_minus_200_hold_clear(dut):
    """-200 ppm, cdr_hold_sat clear: a burst disturbs only its own words."""
    await burst_case(dut, -200.0, False, 33)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def burst_minus_200_hold_set(dut):
    """-200 ppm, cdr_hold_sat set: a burst disturbs only its own words."""
    await burst_case(dut, -200.0, True, 34)


# A burst at 1.6 times the amplitude clips the outer symbols but leaves most samples inside the ADC
# range, so the error count fails while the loop keeps tracking
DROP_GAIN = 1.6
DROP_LIMIT = 40 << 7


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def burst_drops_lock(dut):
    """A burst that lasts until lock is lost: no tap moves while capture is clear, no restore and no
    first capture, and the loop recaptures and relocks on its adapted eye within the budget."""
    label = "burst until the loss of lock"
    env = await bring_up(dut, 35, False, True, phase0_ui=0.3, ppm=-150.0)
    lock_ui, rms, _ = await lock_figures(env, "before the burst")
    assert lock_ui is not None, "no lock before the burst"

    # record the taps, the capture and the pulses of the model at the end of every cycle
    model = env.model
    record = []

    def watch(write):
        cdr = model.cdr
        record.append((env.cycle, cdr.captured, tuple(int(t) for t in model.taps), cdr.first_capture, cdr.restore))

    env.after_step = watch
    burst = env.cycle + 20
    env.channel.cfg.saturation_bursts = ((burst, 10 ** 9, DROP_GAIN),)
    while env.cycle < burst + DROP_LIMIT and (env.cycle < burst or env.last_outputs.get("cdr_lock")):
        await env.cycles(8)
    lost = env.cycle
    assert not env.last_outputs.get("cdr_lock"), f"{label}: lock held through {DROP_LIMIT} cycles of the burst"
    env.channel.cfg.saturation_bursts = ((burst, lost - burst, DROP_GAIN),)
    env.log.info("%s: lock lost %d cycles into the burst, which ends there", label, lost - burst)

    # relock within the budget from the end of the burst
    env.cdr_start = lost
    limit = lost + LOCK_CYCLES
    while env.cycle < limit and not env.last_outputs.get("cdr_lock"):
        await env.cycles(32)
    relock = env.lock_cycle(lost)
    await env.cycles(256)
    env.after_step = None
    assert relock is not None, f"{label}: no relock within {LOCK_UI} UI"

    # taps still while capture is clear, and neither a restore nor a first capture
    clear = [index for index in range(1, len(record)) if not record[index - 1][1]]
    moved = [record[index][0] for index in clear if record[index][2] != record[index - 1][2]]
    restores = [cycle for cycle, _, _, _, restore in record if restore]
    firsts = [cycle for cycle, _, _, first, _ in record if first]
    recaptured = next((record[index][0] for index in clear if record[index][1]), None)
    env.log.info("%s: capture clear for %d cycles, recapture at cycle %s, relock %d UI after the burst; taps moved "
                 "in %d of those cycles, %d restores, %d first captures", label, len(clear), recaptured,
                 (relock - lost) * N_LANES, len(moved), len(restores), len(firsts))
    assert clear, f"{label}: capture never cleared"
    assert not moved, f"{label}: taps moved with capture clear in cycles {moved[:4]}"
    assert not restores and not firsts, f"{label}: restore in {restores[:2]}, first capture in {firsts[:2]}"
    assert recaptured is not None and recaptured <= relock
    assert (relock - lost) * N_LANES <= LOCK_UI
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def scattered_full_scale(dut):
    """Isolated full-scale samples during acquisition: lock within two million UI, no false lock."""
    results = []
    for index, (rate, ppm, hold_sat) in enumerate(((1 / 2000, 200.0, True), (1 / 200, -200.0, True),
                                                  (1 / 200, 200.0, False))):
        label = f"1 in {round(1 / rate)} samples at full scale, {ppm:+.0f} ppm, cdr_hold_sat {int(hold_sat)}"
        env = await bring_up(dut, 40 + index, hold_sat, False, phase0_ui=0.3 + 0.2 * index, ppm=ppm,
                             full_scale_rate=rate)
        lock_ui, rms, held = await lock_figures(env, label)
        words = np.asarray(env.full_scale_words)
        env.log.info("%s: %.1f%% of words hold a full-scale sample", label, 100.0 * np.mean(words > 0))
        results.append((label, lock_ui, rms, held))
        env.stop()
    for label, lock_ui, rms, held in results:
        assert lock_ui is not None and lock_ui <= LOCK_UI, f"{label}: no lock within {LOCK_UI} UI"
        assert rms <= RMS_TARGET and held, f"{label}: false lock, RMS phase error {rms:.2f} steps"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def burst_during_acquisition(dut):
    """A burst during frequency acquisition: lock still within two million UI of the start."""
    results = []
    for index, (ppm, hold_sat) in enumerate(((200.0, False), (-200.0, True))):
        label = f"burst during acquisition, {ppm:+.0f} ppm, cdr_hold_sat {int(hold_sat)}"
        env = await bring_up(dut, 50 + index, hold_sat, False, phase0_ui=0.45, ppm=ppm)
        start = env.cdr_start + 2500
        env.channel.cfg.saturation_bursts = ((start, BURST_CYCLES, BURST_GAIN), (start + 1500, 200, BURST_GAIN))
        results.append((label, *await lock_figures(env, label)))
        env.stop()
    for label, lock_ui, rms, held in results:
        assert lock_ui is not None and lock_ui <= LOCK_UI, f"{label}: no lock within {LOCK_UI} UI"
        assert rms <= RMS_TARGET and held, f"{label}: RMS phase error {rms:.2f} steps"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def lock_from_phase(dut):
    """Lock from one of eight initial phases spread over one UI, chosen by the environment."""
    ppm = float(os.environ.get("JW_LOCK_PPM", "200"))
    index = int(os.environ.get("JW_LOCK_PHASE", "0"))
    seed = 60 if ppm > 0 else 70
    phase0 = (index + float(np.random.default_rng(seed).random(8)[index])) / 8
    label = f"{ppm:+.0f} ppm from phase {phase0:.3f} UI (phase {index + 1} of 8)"
    env = await bring_up(dut, seed + index, False, False, phase0_ui=phase0, ppm=ppm)
    lock_ui, rms, held = await lock_figures(env, label)
    result = {"ppm": ppm, "phase": index + 1, "phase0_ui": phase0, "lock_ui": lock_ui, "rms": rms, "held": held}
    with open("lock_result.json", "w") as handle:
        json.dump(result, handle)
    assert lock_ui is not None and lock_ui <= LOCK_UI, f"{label}: no lock within {LOCK_UI} UI"
    assert rms <= RMS_TARGET and held, f"{label}: RMS phase error {rms:.2f} steps"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def capture_margin(dut):
    """Capture 2 dB below the float receiver's 1e-4 SNR with low-frequency jitter at 200 ppm."""
    snr = floatrx.snr_for_ber(channel_config(), symbols=400_000, low=18.0, high=28.0, steps=6)
    dut._log.info("float receiver 1e-4 point %.2f dB, capture test at %.2f dB with %.2f UI jitter at %.2f MHz",
                  snr, snr - 2.0, JITTER_UI, JITTER_LOW_HZ / 1e6)
    results = []
    for index, ppm in enumerate((200.0, -200.0)):
        label = f"capture margin {ppm:+.0f} ppm"
        env = await bring_up(dut, 80 + index, False, False, phase0_ui=0.6, ppm=ppm, snr_db=snr - 2.0,
                             sj_amp_ui=JITTER_UI, sj_freq_hz=JITTER_LOW_HZ)
        lock = await wait_lock(env, label)
        lock_ui = None if lock is None else (lock - env.cdr_start) * N_LANES
        capture = await env.read(0x018)
        env.log.info("%s: lock after %s UI, STATUS %#x", label, lock_ui, capture.rdata)
        results.append((label, lock_ui))
        env.stop()
    for label, lock_ui in results:
        assert lock_ui is not None and lock_ui <= LOCK_UI, f"{label}: no lock within {LOCK_UI} UI"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def lane_marks_stream(dut):
    """Scattered full-scale samples and short bursts with every loop on, bit-exact at a reduced size."""
    rng = np.random.default_rng(91)
    bursts = tuple((int(start), int(length), BURST_GAIN)
                   for start, length in zip(rng.integers(300, 2800, 8), (1, 1, 2, 3, 5, 8, 20, 40)))
    env = await bring_up(dut, 91, False, True, phase0_ui=0.2, ppm=100.0, full_scale_rate=1 / 60,
                         saturation_bursts=bursts)
    env.log_writes = True
    await env.write(0x404, 11 << 8)
    await env.write(0x408, 2)
    await env.write(BL_CTRL, 1 | (1 << 2) | (5 << 4))
    await env.write(AGC_TARGET, 22 | (2 << 8))
    await env.write(AGC_CTRL, 0x145)
    for step in range(40):
        choice = int(rng.integers(0, 6))
        if choice == 0:
            await env.write(SAT_LANE_LIMIT, int(rng.integers(0, N_LANES + 2)))
        elif choice == 1:
            await env.write(CDR_CTRL, 3 | (int(rng.integers(0, 2)) << 2))
        elif choice == 2:
            await env.write(BL_CTRL, 1 | (int(rng.integers(0, 2)) << 2) | (int(rng.integers(3, 7)) << 4))
            await env.write(AGC_CTRL, 0x045 | (int(rng.integers(0, 2)) << 2) | (int(rng.integers(1, 3)) << 8))
        elif choice == 3:
            await env.write(0x21C, int(rng.integers(0, 24)))
            await env.write(0x020, 2)
        elif choice == 4:
            for addr in (0x018, 0x054, 0x04C, 0x058, 0x060, 0x430):
                await env.read(addr)
        else:
            await env.cycles(int(rng.integers(20, 120)))
    await env.cycles(max(200, 3200 - env.cycle))
    words = np.asarray(env.full_scale_words)
    env.log.info("lane marks: %d words, %d with a full-scale sample, %d full-scale samples, %d valid output words",
                 len(words), int(np.count_nonzero(words)), int(words.sum()), len(env.out_words))
    assert np.count_nonzero(words) > 500
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def agc_clipping_start(dut):
    """A start-up gain that clips the outer levels, or every level, must still let the AGC step down."""
    results = []
    for index, amplitude in enumerate((12.0, 30.0)):
        env = await bring_up(dut, 92 + index, False, True, phase0_ui=0.1, amplitude=amplitude)
        await env.write(SAT_LANE_LIMIT, N_LANES // 4)
        await env.write(AGC_CTRL, 0x145)
        await env.cycles(3000)
        words = np.asarray(env.full_scale_words[-500:])
        code = env.last_outputs["afe_gain_code"]
        env.log.info("clipping start at amplitude %.0f: afe_gain_code 32 -> %d, full-scale samples per word %.1f "
                     "(median %.0f) over the last 500 words (limit %d)", amplitude, code, words.mean(),
                     np.median(words), N_LANES // 4)
        env.assert_clean()
        results.append((amplitude, code, float(np.median(words))))
        env.stop()
    for amplitude, code, median in results:
        assert code < 32, f"amplitude {amplitude}: the AGC never stepped down from a clipping start"
        assert median <= N_LANES // 4 or code == 0, f"amplitude {amplitude}: the AGC stopped above code 0 with the " \
            "words still clipping beyond the limit"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def agc_long_burst(dut):
    """A burst of 160 clipped words with the AGC settled leaves the gain code where it was."""
    env = await bring_up(dut, 93, False, True, phase0_ui=0.1)

    # Track from 0 ppm without acquisition, so that the phase of the reduced build and with it the
    # measured amplitude stay put
    await env.write(CDR_CTRL, 0)
    await env.write(CDR_CTRL, 1)
    await env.write(SAT_LANE_LIMIT, N_LANES // 4)
    await env.write(AGC_TARGET, 22 | (2 << 8))
    await env.write(AGC_CTRL, 0x145)
    await env.cycles(1500)


    # a burst of ten AGC windows of clipped words
    burst_words = 160
    burst = env.cycle + 20
    env.channel.cfg.saturation_bursts = ((burst, burst_words, BURST_GAIN),)
    await env.cycles(20 + burst_words + 400)
    codes = np.asarray(env.trace_gain)
    words = np.asarray(env.full_scale_words)
    before = codes[burst - 200:burst]
    during = codes[burst:burst + burst_words + 8]
    after = codes[burst + burst_words + 8:]
    clipped = int(np.count_nonzero(words[burst:burst + burst_words] > N_LANES // 4))
    env.log.info("AGC long burst: %d of %d words over the lane limit, afe_gain_code %d to %d before, %d to %d "
                 "during, %d to %d after", clipped, burst_words, before.min(), before.max(), during.min(),
                 during.max(), after.min(), after.max())
    lock = np.asarray(env.trace_lock)
    env.log.info("cdr_lock in %d of the 200 cycles before the burst and in %d of the %d cycles after it",
                 int(lock[burst - 200:burst].sum()), int(lock[burst + burst_words + 8:].sum()), len(after))
    env.assert_clean()
    assert clipped >= burst_words - 2, "the burst did not clip"
    assert during.min() >= before.min() - 1, "the burst stepped the gain down"
    assert after.min() >= before.min() - 1 and after.max() <= before.max() + 1


def overload_steps(full_scale_words, first, last, limit, overload_run):
    """Words m in first..last whose clip run reaches overload_run + 1, with the AGC settled and run 0 at first."""
    steps = []
    run = 0
    for word in range(first, last + 1):
        if full_scale_words[word] > limit:
            run += 1
            if run >= overload_run + 1:
                steps.append(word)
                run = 0
        else:
            run = 0
    return steps


async def loop_snapshot(env):
    """Read the baseline and the taps around the main cursor."""
    baseline = (await env.read(BL_VALUE)).rdata
    taps = [(await env.read(TAP_ACTIVE + 4 * k)).rdata for k in range(2, 8)]
    return baseline, taps


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def agc_overload_step(dut):
    """A lasting +6 dB step after the AGC has settled steps the gain down once per overload run."""
    env = await bring_up(dut, 94, False, True, phase0_ui=0.1)
    limit = 1
    agc_step = 1
    await env.write(CDR_CTRL, 0)
    await env.write(SAT_LANE_LIMIT, limit)
    await env.write(AGC_TARGET, 24 | (2 << 8))
    await env.write(AGC_OVERLOAD, OVERLOAD_RUN)
    await env.write(IRQ_ENABLE, 1 << IRQ_AGC_OVERLOAD_BIT)
    await env.write(BL_CTRL, 1 | (1 << 2) | (5 << 4))
    await env.write(ADAPT_CTRL, 1 | (4 << 8))
    await env.write(AGC_CTRL, 0x45 | (agc_step << 8))
    enabled = env.cycle
    await env.cycles(1500)

    # settle with few clipped words, and no overload status yet
    before_status = (await env.read(IRQ_STATUS)).rdata
    settled_snapshot = await loop_snapshot(env)
    words = np.asarray(env.full_scale_words)
    considered = int(np.count_nonzero(words[enabled:env.cycle] <= limit))
    env.log.info("AGC settled at afe_gain_code %d, %d of %d words within the lane limit, IRQ_STATUS %#x",
                 env.last_outputs["afe_gain_code"], considered, env.cycle - enabled, before_status)
    assert considered >= 16, "no AGC window could close before the step"
    assert not before_status & (1 << IRQ_AGC_OVERLOAD_BIT), "AGC_OVERLOAD set before the overload"
    assert env.last_outputs["irq"] == 0

    # raise the amplitude by 6 dB for good
    onset = env.cycle + 20
    env.channel.cfg.saturation_bursts = ((onset, 10 ** 9, OVERLOAD_GAIN),)
    await env.cycles(20 + OVERLOAD_CYCLES)
    recovered_snapshot = await loop_snapshot(env)
    await env.cycles(RESUME_CYCLES)
    late_snapshot = await loop_snapshot(env)
    status = (await env.read(IRQ_STATUS)).rdata
    irq = env.last_outputs["irq"]

    # every rule step lands in the cycle after its word leaves the AGC
    words = np.asarray(env.full_scale_words)
    codes = np.asarray(env.trace_gain)
    start = onset
    while words[start - 1] > limit:
        start -= 1
    steps = overload_steps(words, start, onset + OVERLOAD_CYCLES, limit, OVERLOAD_RUN)
    missed = [m for m in steps if codes[m + AGC_STEP_DELAY] != max(codes[m + AGC_STEP_DELAY - 1] - agc_step, 0)]
    before = codes[onset - 200:onset]
    clipped_onset = float(np.mean(words[onset:onset + 200] > limit))
    clipped_late = float(np.mean(words[onset + OVERLOAD_CYCLES:env.cycle - 100] > limit))
    env.log.info("overload from word %d: %.0f%% of the first 200 words over the lane limit, rule steps at words %s "
                 "(first %d words after the onset), afe_gain_code %d to %d before, %d at the end, %.0f%% of words over "
                 "the limit after %d words", onset, 100 * clipped_onset, steps,
                 (steps[0] - onset) if steps else -1, before.min(), before.max(), codes[-1], 100 * clipped_late,
                 OVERLOAD_CYCLES)
    env.log.info("IRQ_STATUS %#x, irq %d; BL_VALUE %#x settled, %#x and %#x after the overload; taps %s, %s, %s",
                 status, irq, settled_snapshot[0], recovered_snapshot[0], late_snapshot[0], settled_snapshot[1],
                 recovered_snapshot[1], late_snapshot[1])
    env.assert_clean()
    assert clipped_onset >= 0.9, "the step did not clip"
    assert len(steps) >= 3, f"fewer than three clip runs of {OVERLOAD_RUN + 1} words came in {OVERLOAD_CYCLES} words"
    assert not missed, f"afe_gain_code did not step by {agc_step} in the cycle after words {missed}"
    assert codes[-1] <= before.min() - 12, "the gain did not come down by 3 dB or more"
    assert clipped_late <= 0.2, "the words still clip after the overload"
    assert status & (1 << IRQ_AGC_OVERLOAD_BIT) and irq == 1, "AGC_OVERLOAD or irq not set"

    # the baseline and the taps move again
    assert recovered_snapshot[0] != late_snapshot[0], "the baseline still holds"
    assert recovered_snapshot[1] != late_snapshot[1], "the FFE adaptation still holds"

    # clear the status bit
    await env.write(IRQ_STATUS, 1 << IRQ_AGC_OVERLOAD_BIT)
    await env.cycles(4)
    status = (await env.read(IRQ_STATUS)).rdata
    env.log.info("after the clear: IRQ_STATUS %#x, irq %d", status, env.last_outputs["irq"])
    assert not status & (1 << IRQ_AGC_OVERLOAD_BIT) and env.last_outputs["irq"] == 0
    env.assert_clean()


async def agc_limit_case(dut, limit, target, quiet, most, first_words=16, cycles=400):
    """Run the AGC with hold on full scale over words of up to most full-scale samples; return the gain trace.

    The other lanes take the levels of quiet, so that the window mean stays within the tolerance of target.
    The first words after the enable all carry most full-scale samples, because a held word there steps the
    gain by the start-up rule.
    """
    env = RxEnv(dut, N_LANES, MLSE_EN, seed=limit)
    rng = np.random.default_rng(limit)
    levels = np.array([-quiet[1], -quiet[0], quiet[0], quiet[1]])
    state = {"burst_until": None}

    def source(cycle):
        samples = levels[rng.integers(0, 4, N_LANES)]
        burst = state["burst_until"] is None or cycle < state["burst_until"]
        count = most if burst else int(rng.integers(0, most + 1))
        lanes = rng.choice(N_LANES, count, replace=False)
        samples[lanes] = rng.choice([-32, 31], count)
        return samples

    env.data_source = source
    await env.start()
    await env.write(SAT_LANE_LIMIT, limit)
    await env.write(AGC_TARGET, target)
    await env.write(AGC_CTRL, 0x115)
    enabled = env.cycle
    state["burst_until"] = enabled + first_words
    await env.cycles(cycles)
    codes = env.trace_gain[enabled:]
    env.log.info("SAT_LANE_LIMIT %d, up to %d full-scale samples per word: afe_gain_code from %d to %d, %d steps",
                 limit, most, codes[0], codes[-1], int(np.count_nonzero(np.diff(codes))))
    env.assert_clean()
    return codes


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def agc_limit_wide(dut):
    """A SAT_LANE_LIMIT above the full-scale count holds no word, whatever its bits above the count width."""
    codes = await agc_limit_case(dut, 64, 0x0A14, (5, 7), 4)
    assert all(code == 32 for code in codes), f"afe_gain_code stepped to {min(codes)} with the limit at 64"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def agc_limit_202(dut):
    """A limit of 202 holds no word of 16 lanes, so words of 11 and 12 full-scale samples are taken."""
    codes = await agc_limit_case(dut, 202, 0x1728, (9, 11), 12)
    assert all(code == 32 for code in codes), f"afe_gain_code stepped to {min(codes)} with the limit at 202"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def agc_limit_below_count(dut):
    """A limit below the full-scale count of every word holds them all, so the start-up rule steps the gain down."""
    codes = await agc_limit_case(dut, 3, 0x0A14, (5, 7), 4, first_words=400, cycles=100)
    assert codes[-1] < 32, "afe_gain_code did not step with every word over the limit"


def run_case(case, lanes, mlse):
    build = f"vtop/n{lanes}_{'mlse' if mlse else 'dfe'}"
    simrun.run(build, "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_saturation",
               parameters={"N_LANES": lanes, "MLSE_EN": mlse}, testcase=case,
               extra_env={"JW_SAT_LANES": str(lanes), "JW_SAT_MLSE": str(mlse)})


@pytest.mark.parametrize("case", [
    "burst_plus_200_hold_clear",
    "burst_plus_200_hold_set",
    "burst_minus_200_hold_clear",
    "burst_minus_200_hold_set",
    "burst_drops_lock",
    "scattered_full_scale",
    "burst_during_acquisition",
    "capture_margin",
])
def test_saturation_full(case):
    run_case(case, 144, 0)


def phase_case(ppm, index):
    return pytest.param(ppm, index)


def phase_result_path(ppm, index):
    return simrun.BUILD / "vtop/n144_dfe" / f"run_test_top_saturation_lock_from_phase_{ppm}_{index}" / \
        "lock_result.json"


def record_phase(ppm, index):
    """Add one phase result to the table of the build and print the worst case found so far."""
    result_path = phase_result_path(ppm, index)
    if not result_path.exists():
        return
    table_path = simrun.BUILD / "vtop/n144_dfe" / "lock_phases.json"
    with open(simrun.BUILD / "vtop/n144_dfe" / ".lock_phases.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        table = json.loads(table_path.read_text()) if table_path.exists() else {}
        table[f"{ppm} {index}"] = json.loads(result_path.read_text())
        table_path.write_text(json.dumps(table, indent=1))
    for sign in (1, -1):
        rows = [row for row in table.values() if row["ppm"] * sign > 0]
        if not rows:
            continue
        slowest = max(rows, key=lambda row: float("inf") if row["lock_ui"] is None else row["lock_ui"])
        measured = [row for row in rows if row["rms"] is not None]
        line = f"{sign * 200:+d} ppm, {len(rows)} of 8 phases run: slowest lock at phase {slowest['phase']} " \
               f"({slowest['lock_ui']} UI)"
        if measured:
            worst = max(measured, key=lambda row: row["rms"])
            line += f", largest RMS phase error {worst['rms']:.2f} steps at phase {worst['phase']}"
        print(line)


@pytest.mark.parametrize("ppm, index", [phase_case(ppm, index) for ppm in (200, -200) for index in range(8)])
def test_lock_eight_phases(ppm, index):
    phase_result_path(ppm, index).unlink(missing_ok=True)
    try:
        simrun.run("vtop/n144_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_saturation",
                   parameters={"N_LANES": 144, "MLSE_EN": 0}, testcase="lock_from_phase",
                   extra_env={"JW_SAT_LANES": "144", "JW_SAT_MLSE": "0", "JW_LOCK_PPM": str(ppm),
                              "JW_LOCK_PHASE": str(index)}, run_tag=f"_{ppm}_{index}")
    finally:
        record_phase(ppm, index)


@pytest.mark.parametrize("case", [
    "burst_plus_200_hold_clear",
    "burst_plus_200_hold_set",
    "burst_minus_200_hold_clear",
    "burst_minus_200_hold_set",
])
def test_saturation_full_mlse(case):
    run_case(case, 144, 1)


@pytest.mark.parametrize("case", [
    "lane_marks_stream",
    "agc_clipping_start",
    "agc_long_burst",
    "agc_overload_step",
    "agc_limit_wide",
    "agc_limit_202",
    "agc_limit_below_count",
])
def test_saturation_reduced(case):
    run_case(case, 16, 0)
