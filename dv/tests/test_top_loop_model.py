"""Channel, linearized loop and cold-start lock on the model"""

import argparse
import json
import multiprocessing
import os
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import simrun  # noqa: E402
from model import cdr_linear, floatrx, regs  # noqa: E402
from model.channel import (LONG_REACH_CTLE_AMPLITUDE, LONG_REACH_CTLE_SHAPE,  # noqa: E402
                           OPTICAL_CTLE_AMPLITUDE, OPTICAL_CTLE_SHAPE, OPTICAL_LEVELS,
                           TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, UNIFORM_LEVELS, Channel,
                           ChannelConfig, PulseShape)
from model.top import TopModel  # noqa: E402

SHAPE = PulseShape(pole1_ui=1.0, pole2_ui=0.3)

# Targets of the requirements and the start-up budget
LOCK_UI = 2_000_000
MARGIN = 0.2
RMS_TARGET = 2.0
HOLD_CYCLES = 2048

# Cold start as the top-level tests run it
N_LANES = 144
SNR_DB = 23.0
POR_CYCLES = 4
FIRST_VALID = 12
AGC_WRITE = 6
AGC_ENABLE = regs.RW_REGS[regs.AGC_CTRL][1] | 0x1

# Enable the CDR about 300 cycles after the first valid word, once the AGC code is within one
# step of its final value on both profiles, and the adaptation only once the CDR runs.
ACQ_WRITE = 318
ENABLE_WRITE = 320
ADAPT_WRITE = 322
PROFILES = {
    "testbench": (TESTBENCH_CTLE_SHAPE, TESTBENCH_CTLE_AMPLITUDE, UNIFORM_LEVELS),
    "long_reach": (LONG_REACH_CTLE_SHAPE, LONG_REACH_CTLE_AMPLITUDE, UNIFORM_LEVELS),
    "optical": (OPTICAL_CTLE_SHAPE, OPTICAL_CTLE_AMPLITUDE, OPTICAL_LEVELS),
}
OFFSETS = (-200.0, -100.0, 0.0, 100.0, 200.0)
PHASES = 16
RESULTS = Path(__file__).resolve().parents[2] / "build" / "lock_runs"


def test_channel_unwraps_code_steps():
    channel = Channel(ChannelConfig(n_lanes=16, shape=SHAPE, amplitude=5.5, code_delay=2))
    for code in (120, 126, 3, 9, 3, 125):
        channel.word(code)
    print("unwrapped phases", channel.sample_phase)
    assert channel.sample_phase == [120, 120, 120, 126, 131, 137]


def test_linear_loop_matches_integer_loop():
    """The integer loop at the reset tracking gains has the jitter transfer of the linearized loop."""
    cfg = ChannelConfig(shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE, snr_db=SNR_DB)
    taps = floatrx.quantize_taps(floatrx.design_taps(cfg, count=100000))
    kd = cdr_linear.detector_gain(cfg, taps, words=150)
    zero = cdr_linear.lock_point(cfg, taps, words=75)
    loop = cdr_linear.tracking_loop(kd)
    print(f"detector gain {kd:.0f}, tracking zero {zero:+.1f} steps, crossover {loop.margins()[0] / 1e6:.2f} MHz")
    assert loop.stable()

    # Start at the tracking zero, because the loop runs without acquisition and the detector's
    # mean over a slip is positive, so a start beyond the unstable zero slips for good.
    for freq in (1.0e6, 4.0e6):
        run = ChannelConfig(shape=TESTBENCH_CTLE_SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE, snr_db=SNR_DB,
                            seed=4, phase0_ui=zero / 128, sj_amp_ui=0.04, sj_freq_hz=freq)
        codes, _, _, _, _ = cdr_linear.acquire(run, taps, cycles=6000)
        steps = ((np.diff(codes) + 64) % 128) - 64
        phase = np.concatenate([[codes[0]], codes[0] + np.cumsum(steps)])[2500:]
        wander = float(np.max(np.abs(phase - phase.mean())))
        measured = 20 * np.log10(abs(cdr_linear.fit_tone(phase, freq)) / (0.04 * 128))
        predicted = float(loop.transfer_db(freq))
        print(f"{freq / 1e6:.1f} MHz: integer loop {measured:.2f} dB, linear loop {predicted:.2f} dB, "
              f"code within {wander:.0f} steps of its mean")
        assert wander < 32, "the integer loop slips"
        assert abs(measured - predicted) < 0.5


# --- cold-start lock on the cycle-accurate model

def case_name(profile, ppm, phase_index):
    return f"{profile}_{ppm:+.0f}ppm_phase{phase_index:02d}"


def case_seed(profile, ppm, phase_index):
    return 7000 + 1000 * list(PROFILES).index(profile) + 100 * OFFSETS.index(ppm) + phase_index


def cold_start_writes(settings=()):
    """APB writes of the cold start by cycle: AGC, register settings, acquisition, the enable, the adaptation."""
    ctrl = regs.RW_REGS[regs.ADAPT_CTRL][1] | 0x7
    writes = {AGC_WRITE: (regs.AGC_CTRL, AGC_ENABLE, 0xF)}
    writes.update({AGC_WRITE + 1 + index: (addr, value, 0xF) for index, (addr, value) in enumerate(settings)})
    assert AGC_WRITE + 1 + len(settings) <= ACQ_WRITE, "too many settings before the cold start"
    writes.update({ACQ_WRITE: (regs.CDR_CTRL, 2, 0xF), ENABLE_WRITE: (regs.CDR_CTRL, 3, 0xF),
                   ADAPT_WRITE: (regs.ADAPT_CTRL, ctrl, 0xF)})
    return writes


def status_of(model):
    cdr = model.cdr
    return int(cdr.captured), int(cdr.tracking), int(cdr.lock)


def wrapped_steps(value):
    return float((value + 64.0) % 128.0 - 64.0)


def run_case(profile, ppm, phase_index, hold_cycles=HOLD_CYCLES, settings=(), jitter=(0.0, 0.0), phase=None,
             seed=None):
    """Cold start on one profile, offset and phase; returns the lock figures and the window trace.

    settings are (address, value) register writes made before the cold start, for trial values, and
    jitter the amplitude in UI and frequency in Hz of a sinusoidal jitter. phase in UI and seed
    replace those of the phase index for a start off the grid.
    """
    shape, amplitude, levels = PROFILES[profile]
    name = case_name(profile, ppm, phase_index) if phase is None else f"{profile}_{ppm:+.1f}ppm_{phase:.3f}ui"
    phase = phase_index / PHASES if phase is None else phase
    seed = case_seed(profile, ppm, phase_index) if seed is None else seed
    channel = Channel(ChannelConfig(n_lanes=N_LANES, seed=seed, shape=shape, amplitude=amplitude,
                                    snr_db=SNR_DB, ppm=ppm, phase0_ui=phase, tx_levels=levels,
                                    sj_amp_ui=jitter[0], sj_freq_hz=jitter[1]))
    model = TopModel(n_lanes=N_LANES, mlse_en=False)
    model.window_trace = []
    fd_windows = []
    writes = cold_start_writes(settings)
    limit = FIRST_VALID + LOCK_UI // N_LANES
    changes = []
    status = (0, 0, 0)
    lock_cycle = None
    locks = []
    slews = 0
    started = time.time()

    # step the model and the channel until lock, then hold
    cycle = 0
    while cycle < (limit if lock_cycle is None else lock_cycle + hold_cycles):
        reset = int(cycle >= POR_CYCLES)
        out = model.outputs()
        samples = channel.word(out["pi_code"], out["afe_gain_code"])
        slewing = model.cdr.slewing
        out = model.step(reset, reset, int(cycle >= FIRST_VALID), samples, writes.get(cycle))

        # attach the window trace again, because a data-path reset builds a new CDR
        model.cdr.fd.trace = fd_windows
        slews += int(model.cdr.slewing and not slewing)
        locks.append(out["cdr_lock"])
        if lock_cycle is None and out["cdr_lock"]:
            lock_cycle = cycle
        now = status_of(model)
        if now != status:
            changes.append((cycle + 1, now))
            status = now
        cycle += 1

    # collect the figures
    # lock time runs from the first valid word, so the AGC wait is charged to the budget
    def ui(at):
        return None if at is None else (at - FIRST_VALID) * N_LANES

    def first(bit):
        return next((at for at, state in changes if at > ENABLE_WRITE and state[bit]), None)

    def phase_error(at):
        return wrapped_steps(channel.sample_phase[at] - channel.ideal_phase_steps(at))

    if jitter[0]:
        name += f"_jitter{jitter[0]:.2f}ui_{jitter[1] / 1e6:.2f}mhz"
    result = {"case": name, "profile": profile, "ppm": ppm, "phase": phase, "jitter": list(jitter),
              "seed": seed, "lock_ui": ui(lock_cycle), "capture_ui": ui(first(0)), "tracking_ui": ui(first(1)),
              "changes": [(ui(at), state) for at, state in changes]}

    # where each capture settled, as the phase error a window after it
    captures = [at for index, (at, state) in enumerate(changes)
                if state[0] and (index == 0 or not changes[index - 1][1][0])]
    settle = 1 << model.regs.cfg()["lock_window"]
    result["captures"] = len(captures)
    result["capture_phases"] = [round(phase_error(min(at + settle, len(channel.sample_phase) - 1)), 1)
                                for at in captures]
    result["slews"] = slews
    if lock_cycle is not None:
        start, stop = lock_cycle, lock_cycle + hold_cycles
        phases = np.asarray(channel.sample_phase[start:stop], dtype=float)
        ideal = np.array([channel.ideal_phase_steps(c) for c in range(start, stop)])
        error = phases - ideal
        result["rms"] = float(np.sqrt(np.mean((error - error.mean()) ** 2)))
        result["lock_phase"] = round(wrapped_steps(float(error.mean())), 1)
        result["held"] = bool(all(locks[start:stop]))
        result["margin"] = 1.0 - result["lock_ui"] / LOCK_UI
        result["stage"] = None
    else:
        result["stage"] = "capture" if result["capture_ui"] is None else (
            "form change" if result["tracking_ui"] is None else "lock")
    result["windows"] = model.window_trace
    result["fd_windows"] = fd_windows
    result["final_freq"] = model.cdr.freq
    result["seconds"] = round(time.time() - started, 1)
    return result


def failures(result):
    """Targets missed by one case."""
    missed = []
    if result["lock_ui"] is None:
        missed.append(f"no lock within {LOCK_UI} UI, stopped at {result['stage']}")
    else:
        if result["margin"] < MARGIN:
            missed.append(f"lock at {result['lock_ui']} UI leaves {100 * result['margin']:.1f} % of the budget")
        if result["rms"] > RMS_TARGET:
            missed.append(f"RMS phase error {result['rms']:.2f} steps")
        if not result["held"]:
            missed.append("lock not held")
    return missed


def describe(result):
    captures = f"{result['captures']} captures settling at {result['capture_phases']} steps, {result['slews']} slews"
    if result["lock_ui"] is None:
        return (f"{result['case']}: no lock, capture at {result['capture_ui']} UI, form change at "
                f"{result['tracking_ui']} UI, {captures}, stopped at {result['stage']}")
    return (f"{result['case']}: capture {result['capture_ui']} UI, form change {result['tracking_ui']} UI, "
            f"lock {result['lock_ui']} UI ({100 * result['margin']:.1f} % left) at {result['lock_phase']:+.1f} steps, "
            f"RMS {result['rms']:.2f} steps, held {result['held']}, {captures}, {result['seconds']} s")


# A subset that fits the CI time: both far ends of every profile
CI_CASES = [("testbench", -200.0, 0), ("testbench", 200.0, 8), ("long_reach", -200.0, 8),
            ("long_reach", 200.0, 4), ("optical", -200.0, 12), ("optical", 200.0, 2)]
ALL_CASES = [(profile, ppm, k) for profile in PROFILES for ppm in OFFSETS for k in range(PHASES)]
FULL = os.environ.get("JW_LOCK_FULL") == "1"
CASES = ALL_CASES if FULL else CI_CASES

# Starts of the full set that miss a target at the reset values
KNOWN_LOCK = {}


def marked_cases(cases):
    return [pytest.param(*case, marks=simrun.known_failure(KNOWN_LOCK[case]), id=case_name(*case))
            if case in KNOWN_LOCK else pytest.param(*case, id=case_name(*case)) for case in cases]


@pytest.mark.parametrize("profile,ppm,phase_index", marked_cases(CASES))
def test_cold_start_lock(profile, ppm, phase_index):
    """From c[4] alone and the default levels, lock within the budget and track within 2 steps RMS."""
    result = run_case(profile, ppm, phase_index)
    print(describe(result))
    for window in result["windows"]:
        if window["captured"][0] != window["captured"][1] or window["tracking"][0] != window["tracking"][1] \
                or window["lock"][0] != window["lock"][1]:
            print(f"  window at cycle {window['cycle']}: {window}")
    missed = failures(result)
    if missed:
        raise simrun.CheckFailed("; ".join(missed))


# --- capture with jitter near the frequencies of review finding P2

P2_JITTER_UI = 0.04
P2_JITTER_HZ = (1.04e6, 1.1e6, 2.0e6)
P2_CASES = [pytest.param(ppm, freq, id=f"{ppm:+.0f}ppm_{freq / 1e6:.2f}mhz")
            for ppm in (-200.0, 200.0) for freq in P2_JITTER_HZ]


@pytest.mark.parametrize("ppm,freq", P2_CASES)
def test_capture_with_jitter(ppm, freq):
    """With 0.04 UI of jitter near 1.04, 1.1 and 2 MHz the frequency detector captures and the loop locks
    within the budget with a fifth left."""
    result = run_case("testbench", ppm, 0, jitter=(P2_JITTER_UI, freq))
    print(describe(result))
    if result["lock_ui"] is None or result["margin"] < MARGIN or not result["held"]:
        raise simrun.CheckFailed(f"capture {result['capture_ui']} UI, lock {result['lock_ui']} UI")


# --- cold starts with jitter at 1 MHz from random offsets and phases

JITTER_UI = 0.04
JITTER_HZ = 1.0e6
JITTER_STARTS = 40


def jitter_starts(count=JITTER_STARTS, seed=4711):
    """Return (name, ppm, phase in UI, channel seed) of the cold starts with jitter: +175 ppm from
    0.994 UI, then count starts at 100 to 180 ppm of either sign from random phases."""
    rng = np.random.default_rng(seed)
    starts = [("p175_0994", 175.0, 0.994, 7000)]
    for k in range(count):
        ppm = float(rng.uniform(100.0, 180.0)) * (1 if rng.random() < 0.5 else -1)
        starts.append((f"random{k:02d}", round(ppm, 1), float(rng.random()), 9000 + k))
    return starts


@pytest.mark.parametrize("name,ppm,phase,seed", [pytest.param(*start, id=start[0]) for start in jitter_starts()])
def test_cold_start_with_jitter(name, ppm, phase, seed):
    """With 0.04 UI of jitter at 1 MHz a cold start locks within the budget with a fifth left and holds lock."""
    result = run_case("testbench", ppm, 0, jitter=(JITTER_UI, JITTER_HZ), phase=phase, seed=seed)
    print(describe(result))
    if result["lock_ui"] is None or result["margin"] < MARGIN or not result["held"]:
        raise simrun.CheckFailed(f"capture {result['capture_ui']} UI, lock {result['lock_ui']} UI")


# --- full set outside CI

def phase_order(count):
    """Phase indices in bit-reversed order, so that a run stopped early still spreads over the UI."""
    bits = max(count - 1, 1).bit_length()
    return sorted(range(count), key=lambda k: int(format(k, f"0{bits}b")[::-1], 2))


def run_one(case):
    return run_case(*case[:3], settings=case[3], jitter=case[4], phase=case[5], seed=case[6])


def main():
    parser = argparse.ArgumentParser(description="Cold-start lock runs on the cycle-accurate model")
    parser.add_argument("--profiles", nargs="+", default=list(PROFILES))
    parser.add_argument("--offsets", nargs="+", type=float, default=list(OFFSETS))
    parser.add_argument("--phases", type=int, default=PHASES, help="phases per offset, spread over the UI")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--output", default=str(RESULTS / "lock_runs.jsonl"))
    parser.add_argument("--write", nargs="*", default=[], metavar="ADDR=VALUE",
                        help="register writes before the cold start, in place of reset values")
    parser.add_argument("--jitter-hz", nargs="*", type=float, default=[],
                        help="run every start with 0.04 UI of jitter at each of these frequencies")
    parser.add_argument("--jitter-starts", action="store_true",
                        help="run the testbench starts with 0.04 UI of jitter at 1 MHz from random offsets and phases "
                             "instead of the grid")
    args = parser.parse_args()
    settings = tuple((int(addr, 0), int(value, 0)) for addr, value in (item.split("=") for item in args.write))

    # run the cases, spreading the phases first
    order = phase_order(PHASES)[:args.phases]
    jitters = [(P2_JITTER_UI, freq) for freq in args.jitter_hz] or [(0.0, 0.0)]
    cases = [(profile, ppm, k, settings, jitter, None, None) for k in order for profile in args.profiles
             for ppm in args.offsets for jitter in jitters]
    if args.jitter_starts:
        cases = [("testbench", ppm, 0, settings, (JITTER_UI, JITTER_HZ), phase, seed)
                 for _, ppm, phase, seed in jitter_starts()]
    output = Path(args.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    print(f"{len(cases)} cold starts on {args.jobs} processes, writes {args.write}, results in {output}", flush=True)
    results = []
    with multiprocessing.Pool(args.jobs) as pool, output.open("a") as log:
        for result in pool.imap_unordered(run_one, cases):
            results.append(result)
            log.write(json.dumps(result) + "\n")
            log.flush()
            print(f"[{len(results)}/{len(cases)}] {describe(result)}", flush=True)

    # summarize the random starts, whose RMS target is not judged here
    if args.jitter_starts:
        locked = [r for r in results if r["lock_ui"] is not None]
        late = [r for r in results if r["lock_ui"] is None or r["margin"] < MARGIN or not r["held"]]
        worst = max((r["lock_ui"] for r in locked), default=None)
        rms = [r["rms"] for r in locked] or [float("nan")]
        print(f"{len(locked)} of {len(results)} locked, worst lock {worst} UI, RMS {min(rms):.2f} to {max(rms):.2f} "
              f"steps; {len(late)} miss the lock target")
        return 1 if late else 0

    # summarize per profile and offset
    print(f"{'profile':12} {'ppm':>5} {'runs':>4} {'locked':>6} {'worst lock UI':>13} {'margin':>7} {'RMS max':>7}")
    for profile in args.profiles:
        for ppm in args.offsets:
            group = [r for r in results if r["profile"] == profile and r["ppm"] == ppm]
            locked = [r for r in group if r["lock_ui"] is not None]
            worst = max((r["lock_ui"] for r in locked), default=None)
            rms = max((r["rms"] for r in locked), default=float("nan"))
            margin = "-" if worst is None or len(locked) < len(group) else f"{100 * (1 - worst / LOCK_UI):.1f} %"
            print(f"{profile:12} {ppm:+5.0f} {len(group):4d} {len(locked):6d} {str(worst):>13} {margin:>7} {rms:7.2f}")
    missed = [r for r in results if failures(r)]
    print(f"{len(missed)} of {len(results)} cases miss a target")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
