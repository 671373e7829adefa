"""Top-level cases for the loop corners and the interrupt sources"""

import os

import pytest

import cocotb

import simrun
from rxenv import RxEnv, cdr_defaults, config_writes
from model.channel import TESTBENCH_CTLE_AMPLITUDE, TESTBENCH_CTLE_SHAPE, Channel, ChannelConfig
from model import floatrx

N_LANES = 16
MLSE_EN = int(os.environ.get("JW_COVER_MLSE", "0"))
OUT_LAT = 57 if MLSE_EN else 12
WATCHDOG_US = 400

IRQ_STATUS, IRQ_ENABLE, STATUS = 0x010, 0x014, 0x018
CDR_CTRL, CDR_FREQ_LIMIT, CDR_FREQ = 0x400, 0x40C, 0x430
LOCK_E_THR, LOCK_E_MAX = 0x428, 0x42C
OUT_CTRL, PRBS_LOS_CNT, PRBS_LOS_THR = 0x500, 0x508, 0x50C
STATUS_LOCK, STATUS_LIMIT, STATUS_PRBS_SYNC = 0x1, 0x4, 0x8
IRQ_LOCK_LOST, IRQ_FREQ_LIMIT, IRQ_PRBS_LOS = 0x1, 0x2, 0x4

# The detector on the FFE input has no stable zero on the raw testbench pulse, so the cases run on
# the profile behind its CTLE, the signal that the ADC sees
SHAPE = TESTBENCH_CTLE_SHAPE

# The reset loop gains and the 16-lane transition minimum and error limit
CDR_16 = dict(tr_min=4, lock_e_max=cdr_defaults()["lock_e_max"] * 16 // 144)

# frequency word per ppm of offset: 2**16 per step, 128 steps per UI, N_LANES UI per cycle
FREQ_PER_PPM = (1 << 16) * 128 * N_LANES * 1e-6

# A 16-lane word holds about two outer pairs, below the floor of 8 in the normalization, so the
# acquisition form has about a quarter of its 144-lane gain. The lock cases raise both acquisition
# gains by 4 and shift the frequency detector's averages 2 bits less, so that its scaled pair, its
# hysteresis and its drive are those of the full build, and set its Q floor to an eighth, the ratio of
# the cursor sums of the two builds. The 16-lane sub-window averages of Q are noisier, so their peak
# stands further above the mean, and the Q fraction is 4/16. A beat turns 9 times slower per cycle than
# at 144 lanes, so the detector stops at gear 3 with windows of 8 vectors and captures after 2 of them.
ACQUIRE_16 = dict(acq_kp_gain=2, acq_ki_shift=cdr_defaults()["acq_ki_shift"] - 2,
                  fd_shift=cdr_defaults()["fd_shift"] - 2, fd_q_floor=cdr_defaults()["fd_q_floor"] >> 3,
                  fd_q_frac=4, fd_last_gear=3, fd_window=3, fd_capture_count=2)


def channel_config(seed, **extra):
    return ChannelConfig(n_lanes=N_LANES, seed=seed, shape=SHAPE, amplitude=TESTBENCH_CTLE_AMPLITUDE, snr_db=26.0, **extra)


def register_taps():
    return floatrx.quantize_taps(floatrx.design_taps(channel_config(1), count=60000))


def signed(value, width=32):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


async def bring_up(dut, seed, cdr=None, **channel_args):
    """Start on the channel with designed taps and the CDR in acquisition."""
    env = RxEnv(dut, N_LANES, MLSE_EN, channel=Channel(channel_config(seed, **channel_args)), seed=seed,
                log_every=1000)
    await env.start()
    await env.program_taps(register_taps())
    await env.program(config_writes(dict(CDR_16, **(cdr or {}))))

    # acquisition before the enable, so that a disabled cycle clears the form flag
    await env.write(CDR_CTRL, 2)
    await env.write(CDR_CTRL, 3)
    env.cdr_start = env.cycle
    return env


def hold_level(env, first_cycle, last_cycle, level=2):
    """Replace the transmitted symbols of a cycle range by one level, with its Gray bits."""
    source = env.channel.source
    first = first_cycle * N_LANES
    last = last_cycle * N_LANES
    source.levels(last + 64)
    source.symbols[first:last] = level
    gray = {0: (0, 0), 1: (0, 1), 2: (1, 1), 3: (1, 0)}[level]
    source.bits[2 * first:2 * last:2] = gray[0]
    source.bits[2 * first + 1:2 * last:2] = gray[1]


async def wait_for(env, condition, limit, label, every=16):
    """Wait until condition(env) holds, at most until cycle limit; returns the cycle."""
    while env.cycle < limit:
        if await condition(env):
            env.log.info("%s in cycle %d", label, env.cycle)
            return env.cycle
        await env.cycles(every)
    raise AssertionError(f"{label} not seen by cycle {limit}")


async def locked(env):
    return bool((await env.read(STATUS)).rdata & STATUS_LOCK)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def single_level_hold(dut):
    """After lock a run of one level leaves freq and lock where they were and moves the phase at freq, bit-exact."""
    env = await bring_up(dut, 41, cdr=ACQUIRE_16, ppm=60.0, phase0_ui=0.35)
    await wait_for(env, locked, 8000, "lock")

    # lower the noise, so that no decision of the run is wrong and every word is without transitions
    env.channel.noise_sigma *= 0.25
    start = env.cycle + 40
    stop = start + 600
    hold_level(env, start, stop)

    # the words of the run reach the loop 13 cycles after adc_data, and a few words at each end
    # still see a neighbouring symbol of other data through the channel
    await env.cycles(start + 40 - env.cycle)
    first = signed((await env.read(CDR_FREQ)).rdata)
    first_cycle = env.cycle
    await env.cycles(stop - 20 - env.cycle)
    last = signed((await env.read(CDR_FREQ)).rdata)
    last_cycle = env.cycle
    phase = env.unwrapped_pi()
    moved = int(phase[last_cycle - 1] - phase[first_cycle - 1])
    expected = first * (last_cycle - first_cycle) / (1 << 16)
    env.log.info("single level for %d cycles: CDR_FREQ %d then %d, pi_code moved %d steps against %.1f at freq",
                 stop - start, first, last, moved, expected)
    assert first == last, "the integrator moved on words without transitions"
    assert abs(moved - expected) <= 1, "the phase did not move at freq during the run"
    assert all(env.trace_lock[start:]), "lock dropped during the run"

    # data again, then the decisions of the run against the transmitted level
    await env.cycles(400)
    errors, bits = env.bit_errors(start + OUT_LAT + 20, stop + OUT_LAT - 20)
    env.log.info("%d bit errors in %d bits of the run", errors, bits)
    assert bits > 0 and errors == 0
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def limit_with_jitter(dut):
    """Offset at the frequency limit with jitter: freq clamps, FREQ_LIMIT and irq, bit-exact."""
    limit = int(round(150.0 * FREQ_PER_PPM))

    # The frequency detector takes freq to the limit, because the tracking gains of a 16-lane build
    # pull it in from 0 over many thousand cycles.
    env = await bring_up(dut, 42, ppm=-150.0, phase0_ui=0.7, sj_amp_ui=0.1, sj_freq_hz=1.0e6,
                         cdr=dict(ACQUIRE_16, freq_limit=limit))
    await env.write(IRQ_ENABLE, IRQ_FREQ_LIMIT)

    # read freq and the live limit bit over more than one jitter period
    freqs = []
    at_limit = 0
    while env.cycle < 5000:
        freqs.append(signed((await env.read(CDR_FREQ)).rdata))
        at_limit += bool((await env.read(STATUS)).rdata & STATUS_LIMIT)
        await env.cycles(24)
    irq = (await env.read(IRQ_STATUS)).rdata
    env.log.info("limit %d: CDR_FREQ from %d to %d over %d reads, STATUS at the limit in %d, IRQ_STATUS %#x, irq %d",
                 limit, min(freqs), max(freqs), len(freqs), at_limit, irq, env.last_outputs["irq"])
    assert all(abs(freq) <= limit for freq in freqs), "freq passed its limit"
    assert at_limit > 0, "STATUS never showed the integrator at its limit"
    assert irq & IRQ_FREQ_LIMIT and env.last_outputs["irq"], "FREQ_LIMIT did not raise irq"
    env.assert_clean()


async def lock_and_clear(env):
    """Wait for cdr_lock, then clear every interrupt status bit."""
    await wait_for(env, locked, 8000, "lock")
    await env.write(IRQ_STATUS, 0xF)
    await env.cycles(2)
    assert not env.last_outputs["irq"], "irq held after the clear"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lock_loss_irq(dut):
    """LOCK_LOST from the error limit and FREQ_LIMIT from a lowered limit each raise irq, bit-exact."""
    env = await bring_up(dut, 43, cdr=ACQUIRE_16, ppm=60.0, phase0_ui=0.5)
    await env.write(IRQ_ENABLE, IRQ_LOCK_LOST | IRQ_FREQ_LIMIT)
    await lock_and_clear(env)

    # an error limit of 0 fails every window, so lock is lost after loss_count windows
    await env.write(LOCK_E_THR, 0)
    await env.write(LOCK_E_MAX, 0)

    async def lock_lost(env):
        return not env.last_outputs["cdr_lock"]

    lost = await wait_for(env, lock_lost, env.cycle + 6 * 128, "loss of lock", every=4)
    await env.cycles(4)
    irq = (await env.read(IRQ_STATUS)).rdata
    env.log.info("loss of lock at cycle %d: IRQ_STATUS %#x, irq %d", lost, irq, env.last_outputs["irq"])
    assert irq == IRQ_LOCK_LOST and env.last_outputs["irq"], "LOCK_LOST did not raise irq"
    await env.write(IRQ_STATUS, IRQ_LOCK_LOST)

    # a limit below the present freq clamps it at once
    freq = signed((await env.read(CDR_FREQ)).rdata)
    lowered = max(abs(freq) // 2, 1)
    await env.write(CDR_FREQ_LIMIT, lowered)
    await env.cycles(20)
    irq = (await env.read(IRQ_STATUS)).rdata
    freq = signed((await env.read(CDR_FREQ)).rdata)
    env.log.info("limit %d: CDR_FREQ %d, IRQ_STATUS %#x, irq %d", lowered, freq, irq, env.last_outputs["irq"])
    assert abs(freq) <= lowered, "freq passed the lowered limit"
    assert irq == IRQ_FREQ_LIMIT and env.last_outputs["irq"], "FREQ_LIMIT did not raise irq"
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def prbs_loss_irq(dut):
    """A burst on PRBS31 data costs the checker its sync: PRBS_LOS_CNT, PRBS_LOS and irq, bit-exact."""
    env = await bring_up(dut, 44, cdr=ACQUIRE_16, ppm=60.0, phase0_ui=0.5, prbs=True)
    await env.write(PRBS_LOS_THR, 4)
    await env.write(OUT_CTRL, 0x4)
    await env.write(IRQ_ENABLE, IRQ_PRBS_LOS)

    async def in_sync(env):
        return bool((await env.read(STATUS)).rdata & STATUS_PRBS_SYNC)

    # the checker loses and regains sync while the loop pulls in, so clear the status after lock and sync
    await lock_and_clear(env)
    await wait_for(env, in_sync, env.cycle + 4000, "PRBS sync")
    await env.write(IRQ_STATUS, 0xF)
    losses = (await env.read(PRBS_LOS_CNT)).rdata

    # a saturation burst breaks the sync
    burst = env.cycle + 20
    env.channel.cfg.saturation_bursts = ((burst, 8, 4.0),)
    await env.cycles(8 + OUT_LAT + 40)
    irq = (await env.read(IRQ_STATUS)).rdata
    after = (await env.read(PRBS_LOS_CNT)).rdata
    env.log.info("burst at cycle %d: PRBS_LOS_CNT %d then %d, IRQ_STATUS %#x, irq %d", burst, losses, after, irq,
                 env.last_outputs["irq"])
    assert after > losses, "the burst did not cost the sync"
    assert irq & IRQ_PRBS_LOS and env.last_outputs["irq"], "PRBS_LOS did not raise irq"
    env.assert_clean()


CASES = [
    ("single_level_hold", 1),
    ("limit_with_jitter", 0),
    ("lock_loss_irq", 0),
    ("prbs_loss_irq", 0),
]


@pytest.mark.parametrize("case, mlse", CASES)
def test_top_cover_sim(case, mlse):
    simrun.run(f"vtop/n16_{'mlse' if mlse else 'dfe'}", "jw_rxdsp", simrun.read_filelist("top_tb.f"),
               "test_top_cover", parameters={"N_LANES": N_LANES, "MLSE_EN": mlse}, testcase=case,
               extra_env={"JW_COVER_MLSE": str(mlse)})
