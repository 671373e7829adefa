"""ADC-front estimator smoke run at the top level."""

import numpy as np

import cocotb

import simrun
from rxenv import RxEnv

N_LANES = 16
MLSE_EN = 0
WATCHDOG_US = 400

EST_CTRL = 0x040
EST_OFFSET_CFG = 0x068
EST_GAIN_CFG = 0x06C
CDR_CTRL = 0x400
CDR_GAIN = 0x404
CDR_TR_MIN = 0x408
STATUS = 0x018
OFFSET = 0x2000
GAIN = 0x2800

# Sub-ADC errors put into the samples: lane 5 reads 3 LSB high, lane 9 has 5/4 of the gain
OFFSET_LANE = 5
OFFSET_ERROR = 3
GAIN_LANE = 9
GAIN_ERROR = 1.25
LEVELS = np.array([-24, -8, 8, 24])


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def estimators_follow_lane_errors(dut):
    """With the CDR captured, the offset and gain of two disturbed lanes move against their errors."""
    env = RxEnv(dut, N_LANES, MLSE_EN, model=False, seed=51)

    def source(cycle):
        samples = LEVELS[env.rng.integers(0, 4, N_LANES)].astype(float)
        samples += env.rng.normal(0.0, 1.0, N_LANES)
        samples[OFFSET_LANE] += OFFSET_ERROR
        samples[GAIN_LANE] *= GAIN_ERROR
        return np.clip(np.round(samples), -31, 30).astype(int)

    env.data_source = source
    await env.start()

    # Capture the CDR on fixed-phase data with a loop too slow to move
    await env.write(CDR_TR_MIN, 2)
    await env.write(CDR_GAIN, 31 | (31 << 8))
    await env.write(CDR_CTRL, 1)
    for _ in range(40):
        await env.cycles(50)
        status = (await env.read(STATUS)).rdata
        if status & 2:
            break
    assert status & 2, "the CDR did not capture"
    env.log.info("captured at cycle %d", env.cycle)

    # Run the offset and gain estimators
    await env.write(EST_OFFSET_CFG, 2)
    await env.write(EST_GAIN_CFG, 2)
    await env.write(EST_CTRL, 0b011)
    history = []
    for block in range(8):
        await env.cycles(400)
        offsets = [to_signed((await env.read(OFFSET + 4 * lane)).rdata, 32) for lane in range(N_LANES)]
        gains = [(await env.read(GAIN + 4 * lane)).rdata for lane in range(N_LANES)]
        history.append((offsets[OFFSET_LANE], gains[GAIN_LANE]))
        env.log.info("cycle %d: offsets %s", env.cycle, offsets)
        env.log.info("cycle %d: gains %s", env.cycle, gains)
    env.log.info("offset of lane %d and gain of lane %d by block: %s", OFFSET_LANE, GAIN_LANE, history)
    env.stop()

    # A smoke check of direction only: the offset falls toward -24 eighths of an LSB, the gain toward 205
    assert history[-1][0] <= -3, f"offset of lane {OFFSET_LANE} did not move down: {history}"
    assert history[-1][1] <= 236, f"gain of lane {GAIN_LANE} did not move down: {history}"
    assert not env.apb_errors, env.apb_errors[:3]


def test_front_est_top_sim():
    simrun.run("vtop/n16_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_front_est_top",
               parameters={"N_LANES": N_LANES, "MLSE_EN": MLSE_EN})
