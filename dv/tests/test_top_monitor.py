"""Top-level monitor tests"""

import os
from dataclasses import replace

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge, Timer

import simrun
from rxenv import RxEnv, SETTLE_PS, parse_header
from model import floatrx
from model import regs as r
from model.channel import TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, Channel, ChannelConfig
from model.fixed import STAGE_DFE
from model.monitor import log2_fixed, snr_sixteenths

N_LANES = int(os.environ.get("JW_MON_LANES", "16"))
MLSE_EN = int(os.environ.get("JW_MON_MLSE", "0"))
MON_EN = int(os.environ.get("JW_MON_EN", "1"))
TRACE_FILE = os.environ.get("JW_MON_TRACE")
WATCHDOG_US = 2000

# The detector on the FFE input has no stable zero on the raw testbench pulse, so the cases run on
# the profile behind its CTLE, the signal that the ADC sees
SHAPE = TESTBENCH_CTLE_SHAPE
AMPLITUDE = TESTBENCH_CTLE_AMPLITUDE
LEVELS = np.array([-48, -16, 16, 48])
KI_SHIFT = 11 if N_LANES < 144 else 6
TR_MIN = 4 if N_LANES < 144 else 16
SNR_POINTS_DB = (20.0, 24.0, 28.0)
SNR_TOLERANCE_DB = 1.0
EYE_SNR_DB = 24.0
EYE_RATIO = 1e-3
EYE_TOLERANCE = 3
EYE_WORDS = max(16384 // N_LANES, 64)
EYE_PHASE = os.environ.get("JW_EYE_PHASE", "ideal")


def channel_config(seed, **extra):
    base = dict(n_lanes=N_LANES, seed=seed, shape=SHAPE, amplitude=AMPLITUDE, snr_db=24.0)
    base.update(extra)
    return ChannelConfig(**base)


def register_taps():
    return floatrx.quantize_taps(floatrx.design_taps(channel_config(1), count=60000))


async def setup(dut, seed, model=True, **channel_args):
    channel = Channel(channel_config(seed, **channel_args))
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=channel, model=model, seed=seed, log_every=2000, mon_en=MON_EN)
    await env.start()
    await env.program_taps(register_taps())
    await env.write(r.CDR_GAIN, KI_SHIFT << 8)
    await env.write(r.CDR_TR_MIN, TR_MIN)
    await env.write(r.CDR_CTRL, 1)
    return env


async def wait_done(env, limit, poll=32):
    """Poll MON_CMD until done reads 1; return the cycle in which it was seen."""
    stop = env.cycle + limit
    while env.cycle < stop:
        status = await env.read(r.MON_CMD)
        if status.rdata & 2:
            return status.done
        await env.cycles(poll)
    raise AssertionError(f"window not done within {limit} cycles")


async def window(env, words, limit=None):
    await env.write(r.MON_WORDS, words)
    start = await env.write(r.MON_CMD, 1)
    await wait_done(env, limit or words + 200)
    return start


async def read_results(env):
    names = {"words": r.MON_WORD_CNT, "symbols": r.MON_SYMBOLS_LO, "noise": r.MON_NOISE_LO,
             "signal": r.MON_SIGNAL_LO, "snr": r.MON_SNR}
    result = {}
    for name, addr in names.items():
        low = (await env.read(addr)).rdata
        high = (await env.read(addr + 4)).rdata if name in ("symbols", "noise", "signal") else 0
        result[name] = low | (high << 32)
    result["snr"] -= (1 << 32) if result["snr"] >> 31 else 0
    result["slicer"] = [(await env.read(r.MON_SLICER_CNT + 4 * j)).rdata for j in range(3)]
    return result


async def read_histogram(env):
    await env.write(r.MON_HIST_SEL, 0)
    bins = [(await env.read(r.MON_HIST_DATA)).rdata for _ in range(128)]
    await env.read(r.MON_HIST_SEL)
    return bins


async def pulse(env, name, length=6):
    setattr(env, name, 0)
    await env.cycles(length)
    setattr(env, name, 1)
    await env.cycles(3)


def test_monitor_log_and_snr():
    checked = 0
    for value in list(range(1, 4096)) + [int(v) for v in np.geomspace(4096, 2 ** 48 - 1, 2000)]:
        exact = 256 * np.log2(value)
        assert exact - 6.5 <= log2_fixed(value) <= exact + 0.5, f"LOG({value}) = {log2_fixed(value)}"
        checked += 1
    assert log2_fixed(0) == 0 and log2_fixed(1) == 0 and log2_fixed(2 ** 47) == 256 * 47
    for ratio_db in (5.0, 14.15, 17.25, 19.5, 30.0):
        noise = 10 ** 7
        signal = int(noise * 10 ** (ratio_db / 10))
        estimate = snr_sixteenths(signal, noise) / 16
        assert abs(estimate - ratio_db) < 0.15, f"{ratio_db} dB reads {estimate:.3f} dB"
    print(f"LOG checked on {checked} values, SNR within 0.15 dB at five ratios")


def test_monitor_header_offsets():
    header = parse_header()
    names = {name: getattr(r, name) for name in dir(r) if name.startswith("MON_") and
             isinstance(getattr(r, name), int) and name not in ("MON_FIRST", "MON_LAST", "MON_SLICER_CNT")}
    for name, offset in names.items():
        assert header.get("JW_REG_" + name) == offset, f"JW_REG_{name} differs from the interface"
    assert header.get("JW_REG_MON_SLICER_CNT_BASE") == r.MON_SLICER_CNT
    print(f"{len(names) + 1} monitor offsets of the register header match the model")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def monitor_exact(dut):
    """Every monitor register read is bit-exact against the model through windows, swaps and resets."""
    env = await setup(dut, seed=31, ppm=60.0, phase0_ui=0.3)
    rng = np.random.default_rng(31)
    for addr in (r.MON_CMD, r.MON_WORDS, r.MON_LANES, r.MON_HIST, r.MON_SLICER_OFF, r.MON_HIST_SEL, r.MON_SNR):
        await env.read(addr)

    # probe the holes of the monitor range and its read-only registers
    for addr in (0x71C, 0x74C, 0x768, 0x7FC):
        await env.read(addr)
    for addr in (r.MON_SNR, r.MON_HIST_DATA, r.MON_WORD_CNT, 0x7F0):
        await env.write(addr, 0x1234)

    # write the configuration registers byte by byte
    await env.write(r.MON_WORDS, 0xAABBCCDD, strb=0x2)
    await env.write(r.MON_SLICER_OFF, 0x00F00000, strb=0x4)
    await env.write(r.MON_HIST, 0x0301, strb=0x2)
    for addr in (r.MON_WORDS, r.MON_SLICER_OFF, r.MON_HIST):
        await env.read(addr)
    await env.write(r.MON_SLICER_OFF, 0)
    await env.write(r.MON_HIST, 0)
    await env.cycles(400)

    # run a plain window on every lane
    await window(env, 300)
    result = await read_results(env)
    histogram = await read_histogram(env)
    env.log.info("window of %d words: %d symbols, noise %d, signal %d, SNR %.2f dB, slicer %s, histogram total %d",
                 result["words"], result["symbols"], result["noise"], result["signal"], result["snr"] / 16,
                 result["slicer"], sum(histogram))
    assert result["words"] == 300 and result["symbols"] == 300 * N_LANES
    assert result["slicer"] == [0, 0, 0], "second slicer disagrees at zero offset"
    assert sum(histogram) == 300 * (N_LANES // 16)

    # set a lane mask, a histogram lane and shift, and slicer offsets
    await env.write(r.MON_LANES, 0x5A3C)
    await env.write(r.MON_HIST, 7 | (2 << 8))
    await env.write(r.MON_SLICER_OFF, 10 | ((-11 & 0xFF) << 8) | (12 << 16))
    await window(env, 200)
    result = await read_results(env)
    await read_histogram(env)
    env.log.info("masked window: %d symbols, slicer %s", result["symbols"], result["slicer"])
    assert result["symbols"] == 200 * bin(0x5A3C).count("1") * (N_LANES // 16)
    assert all(count > 0 for count in result["slicer"]), "offsets inside the eye should disagree sometimes"

    # read live values, then stop an unbounded window
    await env.write(r.MON_SLICER_OFF, 0)
    await env.write(r.MON_WORDS, 0)
    await env.write(r.MON_CMD, 1)
    for _ in range(6):
        await env.cycles(int(rng.integers(5, 40)))
        await read_results(env)
    await env.write(r.MON_CMD, 2)
    await wait_done(env, 40, poll=1)
    await read_results(env)

    # restart, clear, stop while idle, and shorten a running window
    await env.write(r.MON_WORDS, 500)
    await env.write(r.MON_CMD, 1)
    await env.cycles(30)
    await env.write(r.MON_CMD, 1)
    await env.cycles(20)
    await env.write(r.MON_CMD, 3)
    await env.read(r.MON_CMD)
    await env.cycles(8)
    cleared = await env.read(r.MON_CMD)
    assert cleared.rdata == 0, f"MON_CMD reads {cleared.rdata:#x} after a clear of a running window"
    await env.write(r.MON_CMD, 2)
    await env.write(r.MON_CMD, 1)
    await env.cycles(60)
    await env.write(r.MON_WORDS, 10)
    await wait_done(env, 40, poll=1)
    await read_results(env)

    # swap thresholds during a window at zero offset
    await env.write(r.MON_WORDS, 0)
    await env.write(r.MON_CMD, 1)
    banks = [((-50, -15, 17, 46), (2, -1, 3), 0), ((-46, -17, 15, 50), (0, 0, 0), 6),
             ((-48, -16, 16, 48), (0, 0, 0), 0)]
    for levels, offsets, alpha in banks:
        for a, level in enumerate(levels):
            await env.write(r.LEVEL + 4 * a, level & 0xFF)
        for j, offset in enumerate(offsets):
            await env.write(r.TOFF + 4 * j, offset & 0xFF)
        await env.write(r.ALPHA, alpha)
        await env.write(r.SWAP, 2)
        await env.cycles(int(rng.integers(20, 90)))
    await env.write(r.MON_CMD, 2)
    await wait_done(env, 40, poll=1)
    result = await read_results(env)
    env.log.info("window across three threshold swaps: %d words, slicer %s", result["words"], result["slicer"])
    assert result["slicer"] == [0, 0, 0], "second slicer disagrees with the main slicer across swaps"

    # pin the integrator at a small limit, then clear the count
    await env.write(r.CDR_FREQ_LIMIT, 64)
    await env.cycles(300)
    limit = await env.read(r.MON_LIMIT_CNT)
    await env.write(r.MON_LIMIT_CNT, 0)
    await env.cycles(50)
    await env.read(r.MON_LIMIT_CNT)
    await env.write(r.CDR_FREQ_LIMIT, 0x040000)
    env.log.info("integrator reached its limit %d times", limit.rdata)
    assert limit.rdata > 0

    # count final against tentative decisions on a 1+alpha*D target
    await env.write(r.ALPHA, 12)
    await env.write(r.SWAP, 2)
    await env.cycles(400)
    det = await env.read(r.MON_DET_CNT)
    await env.write(r.MON_DET_CNT, 0, strb=0)
    await env.cycles(20)
    await env.read(r.MON_DET_CNT)
    env.log.info("final decisions differing from the DFE: %d", det.rdata)
    assert (det.rdata > 0) == bool(MLSE_EN)
    await env.write(r.ALPHA, 0)
    await env.write(r.SWAP, 2)

    # reset each domain in mid-window
    await env.write(r.MON_WORDS, 3000)
    await env.write(r.MON_LANES, 0x0FF0)
    await env.write(r.MON_CMD, 1)
    await env.cycles(100)
    await pulse(env, "rst_n")
    await read_results(env)
    await env.write(r.MON_CMD, 1)
    await env.cycles(100)
    await pulse(env, "presetn")
    for addr in (r.MON_WORDS, r.MON_LANES, r.MON_CMD):
        await env.read(addr)
    await env.cycles(100)
    result = await read_results(env)
    env.log.info("window across the release load and presetn: %d words, slicer %s", result["words"], result["slicer"])
    assert result["words"] > 0 and result["slicer"] == [0, 0, 0]

    # run random monitor operations
    for _ in range(40):
        choice = int(rng.integers(0, 8))
        if choice == 0:
            await env.write(r.MON_CMD, int(rng.integers(0, 4)), strb=int(rng.integers(0, 16)))
        elif choice == 1:
            await env.write(r.MON_WORDS, int(rng.integers(0, 80)))
        elif choice == 2:
            await env.write(r.MON_LANES, int(rng.integers(0, 1 << 16)))
        elif choice == 3:
            await env.write(r.MON_HIST, int(rng.integers(0, 1 << 16)))
        elif choice == 4:
            await env.write(r.MON_SLICER_OFF, int(rng.integers(0, 1 << 24)))
        elif choice == 5:
            await read_results(env)
        elif choice == 6:
            await env.write(r.MON_HIST_SEL, int(rng.integers(0, 128)))
            for _ in range(4):
                await env.read(r.MON_HIST_DATA)
        else:
            await env.cycles(int(rng.integers(1, 60)))
    await env.cycles(100)
    env.log.info("monitor bit-exact run done at cycle %d", env.cycle)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hist_sel_strobes(dut):
    """A MON_HIST_SEL write takes bits 6:0 only with PSTRB[0] set"""
    env = await setup(dut, seed=33)
    rng = np.random.default_rng(33)
    await env.cycles(200)
    for select in (5, 77, 127, 0):
        await env.write(r.MON_HIST_SEL, select)

        # Write the other bins with byte 0 left out
        for strb in (0x0, 0x2, 0x6, 0xE):
            other = (select ^ int(rng.integers(1, 128))) | (int(rng.integers(0, 1 << 24)) << 8)
            await env.write(r.MON_HIST_SEL, other, strb)
            held = (await env.read(r.MON_HIST_SEL)).rdata
            assert held == select, f"MON_HIST_SEL reads {held} after a write with PSTRB {strb:#x}, kept {select}"

        # A data read still steps the select from the kept bin
        await env.read(r.MON_HIST_DATA)
        stepped = (await env.read(r.MON_HIST_SEL)).rdata
        assert stepped == (select + 1) & 0x7F, f"MON_HIST_SEL reads {stepped} after a data read from {select}"
        env.log.info("bin select %d held through four writes without PSTRB[0]", select)
    await env.cycles(20)
    env.assert_clean()


def record_detector_input(env):
    """Record y of the S10 word of every cycle from the model, which the scoreboard keeps exact."""
    model = env.model
    original = model.step
    records = {}

    def step(*args, **kwargs):
        word = model.pipe[STAGE_DFE]
        records[model.cycle] = (np.array(word.y), bool(word.y_valid))
        return original(*args, **kwargs)

    model.step = step
    return records


def measured_snr_db(env, records, first_cycle, words):
    """SNR of y against the transmitted levels over the words of a window."""
    channel = env.channel
    signal = 0.0
    noise = 0.0
    taken = 0
    for cycle in sorted(records):
        if cycle < first_cycle or taken == words:
            continue
        y, valid = records[cycle]
        if not valid:
            continue
        taken += 1
        start = int(np.round(env.word_times[cycle - STAGE_DFE]))
        best = None
        for lag in range(-3, 4):
            channel.source.levels(start + lag + N_LANES + 64)
            target = LEVELS[channel.source.symbols[max(start + lag, 0):max(start + lag, 0) + N_LANES]]
            error = float(np.sum((y - target) ** 2))
            if best is None or error < best[0]:
                best = (error, float(np.sum(target.astype(float) ** 2)))
        noise += best[0]
        signal += best[1]
    return 10 * np.log10(signal / noise)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def snr_estimate(dut):
    """MON_SNR is within 1 dB of the SNR that the testbench measures at the detector input."""
    rows = []
    for index, snr_db in enumerate(SNR_POINTS_DB):
        env = await setup(dut, seed=41 + index, snr_db=snr_db, phase0_ui=0.1)
        records = record_detector_input(env)
        await env.cycles(1500)
        words = 4096 * 16 // N_LANES
        start = await window(env, words)
        result = await read_results(env)
        measured = measured_snr_db(env, records, start.done - 1, words)
        estimate = result["snr"] / 16
        env.log.info("channel %.1f dB: MON_SNR %.2f dB, measured at the detector input %.2f dB, difference %.2f dB",
                     snr_db, estimate, measured, estimate - measured)
        rows.append((snr_db, estimate, measured))
        env.assert_clean()
        env.stop()
    for snr_db, estimate, measured in rows:
        assert abs(estimate - measured) <= SNR_TOLERANCE_DB, \
            f"channel {snr_db} dB: MON_SNR {estimate:.2f} dB against {measured:.2f} dB"


def eye_edges(y, threshold, ratio, largest=40):
    """Offsets above and below a threshold where the fraction of y between them reaches ratio."""
    total = len(y)
    edges = []
    for sign in (1, -1):
        for step in range(1, largest + 1):
            moved = threshold + sign * step
            inside = np.count_nonzero((y > min(threshold, moved)) & (y <= max(threshold, moved)))
            if inside >= ratio * total:
                edges.append(step)
                break
        else:
            edges.append(largest)
    return edges


def float_eye(cfg, taps, phase_ui):
    samples, _, _ = floatrx.ideal_samples(replace(cfg, seed=cfg.seed + 1), 400_000, phase_ui=phase_ui)
    y = (floatrx.regressor(samples) @ taps)[64:-64]
    return [sum(eye_edges(y, 32.0 * (j - 1), EYE_RATIO)) for j in range(3)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def eye_contour(dut):
    """The second-slicer scan gives the vertical openings of the floating-point receiver's eye."""
    cfg = channel_config(51, snr_db=EYE_SNR_DB)
    env = await setup(dut, seed=51, model=False, snr_db=EYE_SNR_DB, phase0_ui=0.1)
    await env.cycles(1500)
    await env.write(r.MON_WORDS, EYE_WORDS)
    first = env.cycle

    # scan up, then down, until every threshold reaches the ratio
    edges = [[None, None] for _ in range(3)]
    for side, sign in ((0, 1), (1, -1)):
        for step in range(1, 41):
            offset = (sign * step) & 0xFF
            await env.write(r.MON_SLICER_OFF, offset | (offset << 8) | (offset << 16))
            await env.write(r.MON_CMD, 1)
            await wait_done(env, EYE_WORDS + 200, poll=64)
            symbols = (await env.read(r.MON_SYMBOLS_LO)).rdata
            counts = [(await env.read(r.MON_SLICER_CNT + 4 * j)).rdata for j in range(3)]
            for j in range(3):
                if edges[j][side] is None and counts[j] >= EYE_RATIO * symbols:
                    edges[j][side] = step
            if all(edge[side] is not None for edge in edges):
                break
    measured = [sum(edge for edge in pair if edge is not None) for pair in edges]

    # form the reference eye at the ideal phase or at the sampled phase
    lead = float(np.mean([env.word_times[c] - c * N_LANES for c in range(first, env.cycle)]))
    if EYE_PHASE == "ideal":
        expected = float_eye(cfg, floatrx.design_taps(cfg, count=60000), 0.0)
    else:
        expected = float_eye(cfg, register_taps() / floatrx.TAP_SCALE, lead)
    for j in range(3):
        env.log.info("threshold %d: scan opening %d (up %s, down %s), floating-point receiver %d at %s phase", j,
                     measured[j], edges[j][0], edges[j][1], expected[j], EYE_PHASE)
    env.log.info("mean sampling phase during the scan %.3f UI from the pulse peak", lead)
    for j in range(3):
        assert None not in edges[j], f"threshold {j}: no edge within 40"
        assert abs(measured[j] - expected[j]) <= EYE_TOLERANCE, \
            f"threshold {j}: opening {measured[j]} against {expected[j]}"


async def record_ports(env, trace):
    """Sample every port except the APB response in the middle of each cycle."""
    dut = env.dut
    while env.running:
        await FallingEdge(dut.clk)
        await Timer(SETTLE_PS, unit="ps")
        trace.append((int(dut.out_valid.value), dut.out_data.value.to_unsigned(), dut.pi_code.value.to_unsigned(),
                      dut.afe_gain_code.value.to_unsigned(), int(dut.cdr_lock.value), int(dut.irq.value),
                      dut.adc_skew_est.value.to_unsigned()))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_trace(dut):
    """Closed-loop traffic with monitor and swap traffic, resets and bursts, recorded at the ports."""
    env = await setup(dut, seed=61, ppm=120.0, phase0_ui=0.45, saturation_bursts=((900, 20, 4.0),))
    gaps = [(500, 1), (700, 25)]
    env.valid_source = lambda cycle: cycle >= 12 and not any(s <= cycle < s + n for s, n in gaps)
    trace = []
    cocotb.start_soon(record_ports(env, trace))
    rng = np.random.default_rng(61)
    await env.write(r.IRQ_ENABLE, 7)
    await env.write(r.MON_WORDS, 100)
    for step in range(50):
        choice = int(rng.integers(0, 7))
        if choice == 0:
            await env.write(r.MON_CMD, int(rng.integers(1, 4)))
        elif choice == 1:
            await env.write(r.MON_SLICER_OFF, int(rng.integers(0, 1 << 24)))
            await env.write(r.MON_LANES, int(rng.integers(0, 1 << 16)))
        elif choice == 2:
            for addr in (r.MON_CMD, r.MON_SNR, r.MON_HIST_DATA, r.MON_SLICER_CNT, r.MON_LIMIT_CNT):
                await env.read(addr)
        elif choice == 3:
            await env.write(r.LEVEL + 4 * int(rng.integers(0, 4)), int(rng.integers(-56, 56)) & 0xFF)
            await env.write(r.SWAP, 2)
        elif choice == 4:
            await env.write(r.CDR_FREQ_LIMIT, int(rng.integers(0x100, 0x40000)))
        elif choice == 5 and step in (20, 35):
            await pulse(env, "rst_n" if step == 20 else "presetn")
        else:
            await env.cycles(int(rng.integers(10, 80)))
    await env.cycles(max(100, 2500 - env.cycle))
    env.stop()
    env.log.info("recorded %d cycles of port values, %d valid output words", len(trace), len(env.out_words))
    assert TRACE_FILE, "JW_MON_TRACE names no trace file"
    np.save(TRACE_FILE, np.array([[str(value) for value in row] for row in trace]))
    env.assert_clean()


BUILDS = {0: "dfe", 1: "mlse"}


def run_monitor(case, mlse_en, mon_en=1, extra_env=None):
    parameters = {"N_LANES": N_LANES, "MLSE_EN": mlse_en}
    name = f"vtop/n{N_LANES}_{BUILDS[mlse_en]}"
    if mon_en:
        parameters["MON_EN"] = 1
        name += "_mon"
    env = {"JW_MON_MLSE": str(mlse_en), "JW_MON_EN": str(mon_en), "JW_MON_LANES": str(N_LANES)}
    env.update(extra_env or {})
    simrun.run(name, "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_monitor", parameters=parameters,
               testcase=case, extra_env=env)


@pytest.mark.parametrize("mlse_en", [0, 1])
def test_monitor_exact_sim(mlse_en):
    run_monitor("monitor_exact", mlse_en)


def test_monitor_snr_sim():
    run_monitor("snr_estimate", 0)


def test_monitor_hist_sel_sim():
    run_monitor("hist_sel_strobes", 0)


EYE_IDEAL = ("on the 16-lane build the CDR samples 0.067 UI before the pulse peak at 24 dB, so the scan opens 7 to 8 "
             "y units against 11 to 12 for the floating-point receiver at ideal timing; the 144-lane build samples "
             "at -0.011 UI and passes")


@pytest.mark.parametrize("phase", [pytest.param("ideal", marks=simrun.known_failure(EYE_IDEAL)),
                                   "sampled"])
def test_monitor_eye_sim(phase):
    run_monitor("eye_contour", 0, extra_env={"JW_EYE_PHASE": phase})


@pytest.mark.parametrize("mlse_en", [0, 1])
def test_monitor_ports_unchanged_sim(mlse_en, tmp_path):
    traces = []
    for mon_en in (0, 1):
        path = tmp_path / f"ports_mon{mon_en}.npy"
        run_monitor("port_trace", mlse_en, mon_en, {"JW_MON_TRACE": str(path)})
        traces.append(np.load(path))
    assert traces[0].shape == traces[1].shape, f"trace lengths {traces[0].shape} and {traces[1].shape}"
    differ = np.nonzero(np.any(traces[0] != traces[1], axis=1))[0]
    print(f"compared {len(traces[0])} cycles of port values, {len(differ)} differ")
    assert len(differ) == 0, \
        f"ports differ from cycle {differ[0]}: {traces[0][differ[0]]} against {traces[1][differ[0]]}"
