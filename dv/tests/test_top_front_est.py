"""ADC-front estimators at the top level"""

import os

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import RxEnv, config_writes
from model.channel import Channel, random_mismatch
from model.front_est import NAMES
from model import floatrx
from test_top_full import CDR_DEFAULTS, channel_config, design_phase, phase_error, register_taps

N_LANES = int(os.environ.get("JW_EST_LANES", "144"))
MLSE_EN = 0
LOCK_CYCLES = 2_000_000 // 144
BER_RATIO = 1.5
WATCHDOG_US = 40_000
KNOWN = os.environ.get("JW_KNOWN_ISSUES") == "1"

EST_CTRL, SAT_LANE_LIMIT, CDR_CTRL, BL_CTRL = 0x040, 0x064, 0x400, 0x050
EST_CFG = {"offset": 0x068, "gain": 0x06C, "skew": 0x070}
LANE_BASE = {"offset": 0x2000, "gain": 0x2800, "skew": 0x3000}
LANE_WIDTH = {"offset": 7, "gain": 9, "skew": 8}

# mismatch sizes and accepted residuals, a third of each size
OFFSET_LSB, GAIN_REL, SKEW_UI = 3.0, 0.05, 0.03
OFFSET_BOUND_LSB, GAIN_BOUND_REL, SKEW_BOUND_UI = 1.0, 0.05 / 3, 0.01

# sub-ADC trim on adc_skew_est, integrating 2^-21 UI per LSB every cycle
TRIM_UI_PER_LSB = 2.0 ** -21
TRIM_DELAY = 16
EXPORT_MEAN_BOUND_LSB = 1.0


def lane_mask(name):
    return (1 << LANE_WIDTH[name]) - 1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


async def bring_up(dut, seed, model, est_ctrl=0, steps=None, decs=(0, 0, 0), acquire=True, **channel_args):
    """Start the block with designed taps, the CDR running and the estimators programmed.

    Without steps the estimator fields keep their register defaults.
    """
    args = dict(n_lanes=N_LANES)
    args.update(channel_args)
    channel = Channel(channel_config(seed, **args))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=model, seed=seed, log_every=4000)
    await env.start()
    await env.program_taps(register_taps())
    await env.program(config_writes(CDR_DEFAULTS))
    # scale the detector gain and the transition minimum to a reduced build
    if N_LANES < 144:
        await env.write(0x404, 11 << 8)
        await env.write(0x408, 2)
    if steps is not None:
        for name, step, dec in zip(NAMES, steps, decs):
            await env.write(EST_CFG[name], step | (dec << 8))
    await env.write(BL_CTRL, 1 | (1 << 2) | (4 << 4))
    await env.write(EST_CTRL, est_ctrl)
    # acquisition before the enable, so that a disabled cycle clears the form flag
    if acquire:
        await env.write(CDR_CTRL, 2)
    await env.write(CDR_CTRL, 3 if acquire else 1)
    env.cdr_start = env.cycle
    return env


async def wait_lock(env, label):
    limit = env.cdr_start + LOCK_CYCLES
    while env.cycle < limit and not env.last_outputs.get("cdr_lock"):
        await env.cycles(64)
    lock = env.lock_cycle(env.cdr_start)
    assert lock is not None, f"{label}: no lock within two million UI"
    env.log.info("%s: lock after %d UI", label, (lock - env.cdr_start) * N_LANES)
    return lock


async def read_lanes(env, name):
    values = []
    for lane in range(N_LANES):
        access = await env.read(LANE_BASE[name] + 4 * lane)
        values.append(signed(access.rdata, LANE_WIDTH[name]) if name != "gain" else access.rdata)
    return np.asarray(values, dtype=np.int64)


def residuals(channel, offset, gain):
    """Per-lane offset (LSB) and relative gain left after the corrections, common parts removed."""
    left_offset = offset / 8.0 + channel.lane_offset
    left_offset -= left_offset.mean()
    product = gain * channel.lane_gain
    left_gain = product / product.mean() - 1.0
    return left_offset, left_gain


async def mismatch_case(dut, label, after_lock):
    """Random offsets, gains and skews with the trim closed: corrections converge, BER within 1.5x."""
    phase = design_phase()
    snr = floatrx.snr_for_ber(channel_config(), symbols=400_000, low=18.0, high=28.0, steps=6, phase_ui=phase)
    reference = floatrx.run(channel_config(seed=5, snr_db=snr), 2_000_000, phase_ui=phase)
    dut._log.info("float receiver without mismatch: BER %.3g at %.2f dB", reference.ber, snr)
    offset, gain, skew = random_mismatch(N_LANES, 101, OFFSET_LSB, GAIN_REL, SKEW_UI)

    # The skew is corrected only by the ADC's own trim, so the trim follows adc_skew_est here.
    mismatch = {} if after_lock else dict(lane_offset=offset, lane_gain=gain, lane_skew_ui=skew)
    env = await bring_up(dut, 101, False, est_ctrl=0x7, snr_db=snr, phase0_ui=0.35, ppm=100.0,
                         skew_trim_ui_per_lsb=TRIM_UI_PER_LSB, skew_trim_delay=TRIM_DELAY, **mismatch)
    await wait_lock(env, label)
    if after_lock:
        env.channel.lane_offset = offset
        env.channel.lane_gain = gain
        env.channel.lane_skew = skew
        env.log.info("%s: mismatch switched on at cycle %d", label, env.cycle)

    # let the corrections settle, then read them
    await env.cycles(12000)
    corrections = {name: await read_lanes(env, name) for name in NAMES}
    left_offset, left_gain = residuals(env.channel, corrections["offset"], corrections["gain"])
    left_skew = env.channel.residual_skew()
    left_skew = left_skew - left_skew.mean()
    env.log.info("%s: offset residual max %.2f LSB (rms %.2f, injected max %.2f), gain residual max "
                 "%.2f%% (rms %.2f%%, injected max %.2f%%), skew residual max %.4f UI (rms %.4f, injected max "
                 "%.4f)", label, np.max(np.abs(left_offset)), np.sqrt(np.mean(left_offset ** 2)),
                 np.max(np.abs(offset)), 100 * np.max(np.abs(left_gain)), 100 * np.sqrt(np.mean(left_gain ** 2)),
                 100 * np.max(np.abs(gain - 1)), np.max(np.abs(left_skew)), np.sqrt(np.mean(left_skew ** 2)),
                 np.max(np.abs(skew - skew.mean())))

    # measure the BER over two million symbols with the estimators and the trim running
    start = env.cycle
    await env.cycles(2_000_000 // N_LANES + 20)
    errors, bits = env.bit_errors(start, env.cycle)
    ber = errors / bits
    env.log.info("%s: BER with mismatch and estimators %.3g (%d errors in %d bits), ratio %.2f", label, ber,
                 errors, bits, ber / reference.ber)
    assert np.max(np.abs(left_offset)) <= OFFSET_BOUND_LSB
    assert np.max(np.abs(left_gain)) <= GAIN_BOUND_REL
    assert np.max(np.abs(left_skew)) <= SKEW_BOUND_UI
    assert bits >= 4_000_000 and ber <= BER_RATIO * reference.ber


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def mismatch_convergence(dut):
    """Mismatch present from the start: lock, convergence and BER within 1.5x."""
    await mismatch_case(dut, "mismatch", False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def mismatch_after_lock(dut):
    """Mismatch switched on after lock: convergence and BER within 1.5x."""
    await mismatch_case(dut, "mismatch after lock", True)


async def trim_case(dut, label, seed, common_ui, skew_dec=None):
    """Close the testbench trim on adc_skew_est and measure what is left."""
    _, _, skew = random_mismatch(N_LANES, seed, OFFSET_LSB, GAIN_REL, SKEW_UI)
    fields = {} if skew_dec is None else dict(steps=(0, 0, 0), decs=(0, 0, skew_dec))
    env = await bring_up(dut, seed, False, est_ctrl=0x4, phase0_ui=0.5, ppm=-150.0, lane_skew_ui=skew + common_ui,
                         skew_trim_ui_per_lsb=TRIM_UI_PER_LSB, skew_trim_delay=TRIM_DELAY, **fields)

    # record the lane mean of adc_skew_est on every cycle
    channel = env.channel
    follow = channel.follow_skew
    exported = []

    def follow_with_record(estimate):
        exported.append(float(np.mean(estimate)))
        follow(estimate)

    channel.follow_skew = follow_with_record
    lock = await wait_lock(env, label)
    recorded_at_lock = len(exported)
    phase_start = None
    for block in range(12):
        await env.cycles(1000)
        if block == 5:
            phase_start = env.cycle
        left = channel.residual_skew()
        env.log.info("%s: cycle %d, residual skew max %.4f UI, rms %.4f UI, exported mean %.3f LSB", label,
                     env.cycle, np.max(np.abs(left - left.mean())), np.std(left), exported[-1])
    left = channel.residual_skew()
    spread = np.max(np.abs(left - left.mean()))
    means = np.asarray(exported[recorded_at_lock:])

    # fit the slope of the phase error over the second half
    error = phase_error(env, phase_start, env.cycle)
    slope = np.polyfit(np.arange(len(error)), error, 1)[0] * 1000
    rms = float(np.sqrt(np.mean(error ** 2)))
    env.log.info("%s: residual skew max %.4f UI (bound %.3f), exported mean %.3f to %.3f LSB after lock, phase "
                 "slope %.3f steps per 1000 cycles, RMS %.2f steps, lock held %s", label, spread, SKEW_BOUND_UI,
                 means.min(), means.max(), slope, rms, all(env.trace_lock[lock:]))
    return spread, means, slope, rms, all(env.trace_lock[lock:])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def skew_trim_closed(dut):
    """Trim closed on adc_skew_est: residual skew below the bound, zero-mean estimates, no phase ramp."""
    spread, means, slope, rms, held = await trim_case(dut, "trim closed", 111, 0.0)
    assert spread <= SKEW_BOUND_UI
    assert np.max(np.abs(means)) <= EXPORT_MEAN_BOUND_LSB, "exported estimates are not centred"
    assert abs(slope) <= 1.0 and held and rms <= 2.0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def skew_trim_common(dut):
    """A common skew on every lane stays with the CDR: estimates centred, lock held."""
    spread, means, slope, rms, held = await trim_case(dut, "common skew 0.2 UI", 112, 0.2)
    assert spread <= SKEW_BOUND_UI
    assert np.max(np.abs(means)) <= EXPORT_MEAN_BOUND_LSB, "exported estimates are not centred"
    assert abs(slope) <= 1.0 and held and rms <= 2.0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def skew_trim_long_window(dut):
    """A window of 1,024 words keeps the trim loop gain of the default window."""
    spread, means, slope, rms, held = await trim_case(dut, "window of 1,024 words", 113, 0.0, skew_dec=10)
    assert spread <= SKEW_BOUND_UI
    assert np.max(np.abs(means)) <= EXPORT_MEAN_BOUND_LSB, "exported estimates are not centred"
    assert abs(slope) <= 1.0 and held and rms <= 2.0


def count_collisions(env):
    """Count software lane writes that land in the cycle of an estimator change of the same value."""
    model = env.model
    write_lane = model.datapath_write
    env.collisions = 0

    def hooked(write):
        addr = write[0] & 0x3FFC
        for name, base in LANE_BASE.items():
            if base <= addr < base + 4 * N_LANES and model.front_est.touched[name][(addr - base) >> 2]:
                env.collisions += 1
        write_lane(write)

    model.datapath_write = hooked


async def lane_traffic(env, rng, count):
    """Random lane writes and reads and estimator settings while the estimators run."""
    for _ in range(count):
        choice = int(rng.integers(0, 8))
        name = NAMES[int(rng.integers(0, 3))]
        lane = int(rng.integers(0, N_LANES))
        addr = LANE_BASE[name] + 4 * lane
        if choice <= 2:
            value = {"offset": rng.integers(-10, 10), "gain": rng.integers(230, 280),
                     "skew": rng.integers(-40, 40)}[name]
            await env.write(addr, int(value) & lane_mask(name))
        elif choice == 3:
            await env.write(LANE_BASE["gain"] + 4 * lane, int(rng.integers(0, 512)), int(rng.integers(1, 3)))
        elif choice == 4:
            await env.read(addr)
        elif choice == 5:
            await env.write(EST_CFG[name], int(rng.integers(0, 8)) | (int(rng.integers(0, 3)) << 8))
        elif choice == 6:
            await env.write(EST_CTRL, int(rng.choice([0x7, 0x7, 0x7, 0x3, 0x5, 0x17, 0x47, 0x0])))
        else:
            await env.cycles(int(rng.integers(1, 30)))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def lane_writes_stream(dut):
    """Software lane writes while the estimators run, some in the cycle of an update, bit-exact."""
    offset, gain, skew = random_mismatch(N_LANES, 121, OFFSET_LSB, GAIN_REL, SKEW_UI)
    env = await bring_up(dut, 121, True, est_ctrl=0x7, steps=(5, 5, 6), amplitude=4.5, snr_db=24.0,
                         phase0_ui=0.1, acquire=False, lane_offset=offset, lane_gain=gain, lane_skew_ui=skew)
    env.read_skew = True
    env.log_writes = True
    count_collisions(env)
    rng = np.random.default_rng(121)
    await env.cycles(600)
    status = await env.read(0x018)
    await lane_traffic(env, rng, 150 if N_LANES > 16 else 400)
    await env.cycles(200)
    env.log.info("lane writes: %d writes met an update of the same lane and value, STATUS %#x at the start, "
                 "%d cycles", env.collisions, status.rdata, env.cycle)
    assert status.rdata & 0x2, "the CDR had not captured, so no estimator ran"
    assert env.collisions >= 5
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def freeze_and_restart(dut):
    """Frozen estimators hold exactly, and an unfrozen one restarts from the value software wrote."""
    offset, gain, skew = random_mismatch(N_LANES, 131, OFFSET_LSB, GAIN_REL, SKEW_UI)

    # The lane updates grow with the lane count, so 144 lanes take a step three lower than 16 lanes.
    step = 6 - int(round(np.log2(N_LANES / 16)))
    env = await bring_up(dut, 131, True, est_ctrl=0x7, steps=(step, step, step), amplitude=4.5, snr_db=24.0,
                         phase0_ui=0.1, acquire=False, lane_offset=offset, lane_gain=gain, lane_skew_ui=skew)
    env.read_skew = True
    await env.cycles(800)

    # freeze every estimator and check nothing moves
    await env.write(EST_CTRL, 0x77)
    await env.cycles(20)
    held = {name: await read_lanes(env, name) for name in NAMES}
    skew_port = np.asarray(env.skew_est).copy()
    await env.cycles(600)
    again = {name: await read_lanes(env, name) for name in NAMES}
    moved = {name: int(np.count_nonzero(held[name] != again[name])) for name in NAMES}
    port_moved = int(np.count_nonzero(np.asarray(env.skew_est) != skew_port))

    # write new values while frozen, then unfreeze
    written = {"offset": 9, "gain": 300, "skew": -50}
    for name, value in written.items():
        await env.write(LANE_BASE[name] + 4 * 3, value & lane_mask(name))
    await env.cycles(5)
    before = {name: (await read_lanes(env, name))[3] for name in NAMES}
    status = (await env.read(0x018)).rdata
    await env.write(EST_CTRL, 0x7)
    await env.cycles(400)
    after = {name: (await read_lanes(env, name))[3] for name in NAMES}
    env.log.info("frozen: lanes moved %s, adc_skew_est lanes moved %d; lane 3 written %s, read %s before and "
                 "%s 400 cycles after the unfreeze", moved, port_moved, written,
                 {k: int(v) for k, v in before.items()}, {k: int(v) for k, v in after.items()})
    assert status & 0x2, f"the CDR was not captured at the unfreeze (STATUS {status:#x})"
    assert not any(moved.values()) and port_moved == 0, "a frozen estimator moved"
    assert all(int(before[name]) == signed(written[name] & lane_mask(name), LANE_WIDTH[name])
               if name != "gain" else int(before[name]) == written[name] for name in NAMES)
    assert any(int(after[name]) != int(before[name]) for name in NAMES), "no estimator restarted"
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def accumulator_limits(dut):
    """Values driven past their range stop at the limit and never wrap."""
    skew = np.zeros(N_LANES)
    skew[2::4] = 0.1
    skew[0::4] = -0.1
    gain = np.ones(N_LANES)
    gain[5] = 0.40

    # Run at the amplitude that the designed taps and the default levels are made for. On a smaller
    # eye the tracking loop holds a phase far from the design phase, where decision errors on the
    # outer symbols of the weak lane drive its gain down from the limit. The gain step of 5 keeps
    # the clamped lane within half a unit of the limit.
    env = await bring_up(dut, 141, True, est_ctrl=0x6, steps=(0, 5, 7), decs=(0, 0, 4), snr_db=26.0,
                         phase0_ui=0.1, acquire=False, lane_gain=gain, lane_skew_ui=skew)
    env.read_skew = True
    await env.cycles(1000)

    # write estimates near the limits, which the next windows replace
    for lane in range(0, N_LANES, 2):
        await env.write(LANE_BASE["skew"] + 4 * lane, (120 if lane % 4 else -120) & 0xFF)
    await env.write(LANE_BASE["gain"] + 4 * 5, 505)
    trace = []
    for _ in range(30):
        await env.cycles(50)
        trace.append(np.asarray(env.skew_est).copy())

    # lengthen the window, then lengthen it so far that its sum reaches the 20-bit limit
    await env.write(EST_CFG["skew"], 7 | (10 << 8))
    held = []
    for _ in range(30):
        await env.cycles(100)
        trace.append(np.asarray(env.skew_est).copy())
        held.append((await env.read(LANE_BASE["gain"] + 4 * 5)).rdata)
    means = await read_lanes(env, "skew")
    gain_read = await env.read(LANE_BASE["gain"] + 4 * 5)

    # restart the skew estimator, so that its first window is a whole one of 8,192 words
    await env.write(EST_CFG["skew"], 7 | (13 << 8))
    await env.write(EST_CTRL, 0x2)
    await env.write(EST_CTRL, 0x6)
    for _ in range(30):
        await env.cycles(300)
        trace.append(np.asarray(env.skew_est).copy())
    trace = np.asarray(trace)
    sums = await read_lanes(env, "skew")
    status = await env.read(0x018)
    env.log.info("limits: adc_skew_est range %d..%d, SKEW after windows of 1,024 words %s, after windows of 8,192 "
                 "words %s, GAIN[5] %d to %d in %d reads, then %d, STATUS %#x", trace.min(), trace.max(), means,
                 sums, min(held), max(held), len(held), gain_read.rdata, status.rdata)
    env.assert_clean()
    assert trace.max() == 127 and trace.min() == -128, "no lane reached the estimate limit"

    # the sum of a window of 8,192 words stops at its 20-bit limit, which bounds the mean by 64
    rails = (((1 << 19) - 1) >> 13, -(1 << 19) >> 13)
    assert np.max(np.abs(sums)) <= 64 and np.any(np.isin(sums, rails)), "a long window did not stop at a limit"
    assert all(value == 511 for value in held + [gain_read.rdata]), "the gain did not stop and hold at its limit"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=KNOWN)
async def estimators_with_marks(dut):
    """Estimators with scattered full-scale samples and bursts, bit-exact against the lane rules."""
    rng = np.random.default_rng(151)
    bursts = tuple((int(start), int(length), 4.0) for start, length in zip(rng.integers(700, 2600, 6),
                                                                            (1, 2, 3, 8, 20, 40)))
    offset, gain, skew = random_mismatch(N_LANES, 151, OFFSET_LSB, GAIN_REL, SKEW_UI)
    env = await bring_up(dut, 151, True, est_ctrl=0x7, steps=(5, 5, 6), amplitude=5.5, snr_db=24.0,
                         phase0_ui=0.1, acquire=False, lane_offset=offset, lane_gain=gain, lane_skew_ui=skew,
                         full_scale_rate=1 / 50, saturation_bursts=bursts)
    env.read_skew = True
    for _ in range(30):
        await env.write(SAT_LANE_LIMIT, int(rng.integers(0, N_LANES // 2)))
        await env.write(0x21C, int(rng.integers(0, 24)))
        await env.write(0x020, 2)
        await env.cycles(int(rng.integers(40, 120)))
    await env.cycles(200)
    env.log.info("estimators with marks: %d cycles", env.cycle)
    env.assert_clean()


def run_case(case, lanes):
    simrun.run(f"vtop/n{lanes}_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_front_est",
               parameters={"N_LANES": lanes, "MLSE_EN": 0}, testcase=case,
               extra_env={"JW_EST_LANES": str(lanes)})


@pytest.mark.parametrize("case", [
    "mismatch_convergence",
    "mismatch_after_lock",
    "skew_trim_closed",
    "skew_trim_common",
    "skew_trim_long_window",
    "lane_writes_stream",
    "freeze_and_restart",
])
def test_front_est_full(case):
    run_case(case, 144)


@pytest.mark.parametrize("case", ["lane_writes_stream", "freeze_and_restart", "accumulator_limits",
                                  "estimators_with_marks"])
def test_front_est_reduced(case):
    run_case(case, 16)


def test_model_update_sums_to_zero():
    from model.front_est import contributing, mean_removed, terms
    rng = np.random.default_rng(7)
    for _ in range(200):
        d = rng.integers(0, 4, 144)
        e = rng.integers(-20, 21, 144)
        marks = rng.random(144) < rng.random() * 0.3
        lane_terms = terms(d, e, int(rng.integers(0, 4)), int(rng.integers(0, 4)))
        lanes = contributing(marks, bool(rng.integers(0, 2)), bool(rng.integers(0, 2)))
        for name in NAMES:
            update = mean_removed(lane_terms[name], lanes[name])
            assert int(update.sum()) == 0
            assert not np.any(update[~lanes[name]])
        assert not np.any(lanes["skew"] & np.concatenate([[False], marks[:-1]]))
        assert not np.any(lanes["skew"] & np.concatenate([marks[1:], [False]]))
        assert not np.any(lanes["offset"] & np.concatenate([[False], marks[:-1]]))
        assert np.array_equal(lanes["offset"], lanes["gain"])


def test_model_accumulators_clamp_and_writes_restart():
    from model.front_est import ACC_RANGE, EST_FRAC_W, EstimatorSettings, FrontEstimators, rnd
    assert list(rnd([-2048, 2048, -2047, 2047, -6144, 6143], 12)) == [-1, 1, 0, 0, -2, 1]
    est = FrontEstimators(16)
    run = {name: EstimatorSettings(True, True, 7, 0) for name in NAMES}
    push = {name: np.full(16, 300, dtype=np.int64) for name in NAMES}
    push["skew"][::2] = -300
    for _ in range(400):
        est.update(push, run, est.decimate(run))
    assert np.all(est.acc["offset"] == ACC_RANGE["offset"][1]) and np.all(est.value("offset") == 63)
    assert np.all(est.acc["gain"] == ACC_RANGE["gain"][1]) and np.all(est.value("gain") == 511)
    assert np.all(est.skew_est[::2] == -128) and np.all(est.skew_est[1::2] == 127)

    # a write leaves a zero fraction and the next update adds to it
    est.write("offset", 3, -5)
    assert est.acc["offset"][3] == -5 << EST_FRAC_W
    small = {name: np.full(16, 1, dtype=np.int64) for name in NAMES}
    slow = {name: EstimatorSettings(True, True, 0, 0) for name in NAMES}
    est.update(small, slow, est.decimate(slow))
    assert est.acc["offset"][3] == (-5 << EST_FRAC_W) + 1

    # disabling rounds the fractions away, zeroes the export and keeps SKEW
    off = {name: EstimatorSettings(False, False, 0, 0) for name in NAMES}
    est.update(small, off, est.decimate(off))
    assert est.acc["offset"][3] == -5 << EST_FRAC_W
    assert not np.any(est.skew_est) and not np.any(est.skew_sum) and np.all(est.value("skew") == 1)
    assert all(count == 0 for count in est.count.values())


def test_model_skew_window():
    from model.front_est import EstimatorSettings, FrontEstimators
    est = FrontEstimators(16)
    window = {name: EstimatorSettings(True, True, 0, 2) for name in NAMES}
    held = {name: EstimatorSettings(True, False, 0, 2) for name in NAMES}
    push = {name: np.arange(16, dtype=np.int64) * 16 - 120 for name in NAMES}
    last = {name: push[name] + 1 for name in NAMES}

    # four eligible words close a window and set SKEW to the window mean rounded down
    closes = []
    for index in range(4):
        closes.append(est.decimate(window)["skew"])
        est.update(last if index == 3 else push, window, {"offset": False, "gain": False, "skew": closes[-1]})
    assert closes == [False, False, False, True]
    expected = push["skew"]
    assert np.array_equal(est.skew, expected) and np.array_equal(est.skew_est, expected)

    # the remainder of the division starts the next window
    assert np.all(est.skew_sum == 1)

    # an ineligible word zeroes the export and keeps SKEW and the window sum
    est.update(push, held, {"offset": False, "gain": False, "skew": est.decimate(held)["skew"]})
    assert np.array_equal(est.skew, expected) and not np.any(est.skew_est) and np.all(est.skew_sum == 1)

    # a write of SKEW is exported after the next word the estimator takes
    est.write("skew", 2, 40)
    assert est.skew[2] == 40 and not np.any(est.skew_est)
    est.update(push, window, {"offset": False, "gain": False, "skew": est.decimate(window)["skew"]})
    assert est.skew_est[2] == 40 and np.array_equal(est.skew_sum, push["skew"] + 1)
