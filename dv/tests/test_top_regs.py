"""Top-level register tests"""

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import LANE_ARRAYS, RxEnv, parse_header

N_LANES = 16
MLSE_EN = 0
WATCHDOG_US = 200

UNMAPPED = (0x01C, 0x024, 0x03C, 0x074, 0x0FC, 0x160, 0x1E0, 0x228, 0x27C, 0x2A8, 0x2FC, 0x320, 0x3FC,
            0x43C, 0x4FC, 0x510, 0x600, 0x700, 0x77C, 0x7FC, 0x1000, 0x1FFC, 0x3800, 0x3FFC)


def random_traffic(env):
    """Drive PAM4-like random words so that the data path is busy during register tests."""
    levels = np.array([-15, -5, 5, 15])

    def source(cycle):
        return levels[env.rng.integers(0, 4, env.n_lanes)] + env.rng.integers(-3, 4, env.n_lanes)

    env.data_source = source


async def setup(dut, seed=1, traffic=True):
    env = RxEnv(dut, N_LANES, MLSE_EN, seed=seed)
    if traffic:
        random_traffic(env)
    else:
        env.valid_source = lambda cycle: False
    await env.start()
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_values(dut):
    """Every register of the header reads its documented reset value."""
    env = await setup(dut, traffic=False)
    header = parse_header()

    # check the header against the interface document
    for offset, reg in env.regs.items():
        if reg.name.startswith(("TAP_", "LEVEL", "TOFF", "THR_ACTIVE")):
            continue
        key = "JW_REG_" + reg.name
        assert header.get(key) == offset, f"{key} is {header.get(key)}, document says {offset:#x}"
    for name, base in (("TAP_SHADOW", 0x100), ("TAP_ACTIVE", 0x180), ("LEVEL", 0x200), ("TOFF", 0x210),
                       ("THR_ACTIVE", 0x280), ("OFFSET", 0x2000), ("GAIN", 0x2800), ("SKEW", 0x3000)):
        assert header.get(f"JW_REG_{name}_BASE") == base, f"JW_REG_{name}_BASE"

    # wait for the release load to leave the pipeline, then read every register
    await env.cycles(40)
    env.log.info("reading %d registers and %d lane values", len(env.regs), 3 * N_LANES)
    header_offsets = {value for key, value in header.items() if key.startswith("JW_REG_") and
                      not key.endswith(("_STRIDE", "_COUNT"))}
    for offset, reg in sorted(env.regs.items()):
        if not reg.name.startswith(("TAP_", "LEVEL", "TOFF", "THR_ACTIVE")):
            assert offset in header_offsets
        access = await env.read(offset)
        assert not access.error, f"{reg.name} answered PSLVERR"
        assert access.rdata == reg.reset, f"{reg.name} reads {access.rdata:#x}, reset value {reg.reset:#x}"
    for name, (base, width, signed, reset) in LANE_ARRAYS.items():
        for lane in range(N_LANES):
            access = await env.read(base + 4 * lane)
            assert access.rdata == reset, f"{name}[{lane}] reads {access.rdata:#x}"
    await env.cycles(10)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_write_strobes(dut):
    """RW registers take PSTRB byte by byte and read back their field mask."""
    env = await setup(dut, seed=2)
    rng = np.random.default_rng(2)
    shadow = {offset: reg.reset for offset, reg in env.regs.items()}
    writable = [reg for reg in env.regs.values() if reg.kind == "RW" and reg.name != "AGC_CODE"]
    env.log.info("writing %d RW registers with random strobes", len(writable))
    for round_index in range(3):
        for reg in writable:
            data = int(rng.integers(0, 1 << 32))
            # Keep the level adaptation off, because the model does not contain it yet
            if reg.name == "ADAPT_CTRL":
                data &= ~0x6
            strb = int(rng.integers(0, 16)) if round_index else 0xF
            bytes_mask = sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)
            shadow[reg.offset] = ((shadow[reg.offset] & ~bytes_mask) | (data & bytes_mask)) & reg.mask
            access = await env.write(reg.offset, data, strb)
            assert not access.error
            access = await env.read(reg.offset)
            assert access.rdata == shadow[reg.offset], \
                f"{reg.name}: read {access.rdata:#x}, expected {shadow[reg.offset]:#x} after strobe {strb:#x}"

    # per-lane arrays with strobes, sign-extended on read
    for name, (base, width, signed, reset) in LANE_ARRAYS.items():
        for lane in rng.choice(N_LANES, 6, replace=False):
            data = int(rng.integers(0, 1 << 16))
            await env.write(base + 4 * int(lane), data, 0x1)
            value = ((reset & ~0xFF) | (data & 0xFF)) & ((1 << width) - 1)
            if signed and value >> (width - 1):
                value |= (0xFFFFFFFF << width) & 0xFFFFFFFF
            access = await env.read(base + 4 * int(lane))
            assert access.rdata == value, f"{name}[{lane}] read {access.rdata:#x}, expected {value:#x}"
    await env.cycles(20)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def errors_and_counters(dut):
    """Unmapped and read-only accesses answer PSLVERR and change nothing; counters clear on write."""
    env = await setup(dut, seed=3)
    await env.write(0x00C, 0x12345678)
    for addr in UNMAPPED + tuple(base + 4 * N_LANES for base, *_ in LANE_ARRAYS.values()):
        access = await env.write(addr, 0xFFFFFFFF)
        assert access.error, f"write {addr:#x} gave no PSLVERR"
        access = await env.read(addr)
        assert access.error and access.rdata == 0, f"read {addr:#x}"
    for offset, reg in env.regs.items():
        if reg.kind == "RO":
            before = await env.read(offset)
            access = await env.write(offset, ~before.rdata & 0xFFFFFFFF)
            assert access.error, f"write to read-only {reg.name} gave no PSLVERR"
    access = await env.read(0x00C)
    assert access.rdata == 0x12345678

    # let the saturation counter run, then clear it with an empty strobe
    env.data_source = lambda cycle: np.full(N_LANES, 31)
    await env.cycles(30)
    access = await env.read(0x058)
    assert access.rdata > 0, "ADC saturation counter did not count"
    env.data_source = lambda cycle: np.zeros(N_LANES, dtype=int)
    await env.cycles(5)
    await env.write(0x058, 0, 0x0)
    access = await env.read(0x058)
    assert access.rdata == 0, f"ADC_SAT_CNT reads {access.rdata} after a clear"
    await env.cycles(10)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def back_to_back_and_waits(dut):
    """Back-to-back mixed accesses, per-lane reads in their third cycle, and swaps that wait."""
    env = await setup(dut, seed=4)
    rng = np.random.default_rng(4)
    posted = []
    for _ in range(200):
        choice = rng.integers(0, 6)
        lane = int(rng.integers(0, N_LANES))
        base = list(LANE_ARRAYS.values())[int(rng.integers(0, 3))][0]
        if choice == 0:
            posted.append(env.post(True, base + 4 * lane, int(rng.integers(0, 512))))
        elif choice == 1:
            posted.append(env.post(False, base + 4 * lane))
        elif choice == 2:
            posted.append(env.post(True, 0x100 + 4 * int(rng.integers(0, 24)), int(rng.integers(-40, 40)) & 0x1FF))
        elif choice == 3:
            posted.append(env.post(True, 0x020, int(rng.integers(1, 4))))
        elif choice == 4:
            posted.append(env.post(False, int(rng.choice([0x020, 0x018, 0x058, 0x180 + 16, 0x430]))))
        else:
            posted.append(env.post(True, 0x200 + 4 * int(rng.integers(0, 4)), int(rng.integers(0, 256))))
    await posted[-1].event.wait()
    waits = [a.done - a.first for a in posted]
    env.log.info("200 accesses done, longest wait %d cycles", max(waits))
    assert any(a.write and a.addr == 0x020 and a.done > a.first for a in posted), "no swap request waited"
    await env.cycles(80)
    env.assert_clean()


@pytest.mark.parametrize("case", [
    "reset_values",
    "read_write_strobes",
    "errors_and_counters",
    "back_to_back_and_waits",
])
def test_top_regs_sim(case):
    simrun.run("vtop/n16_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_regs",
               parameters={"N_LANES": N_LANES, "MLSE_EN": MLSE_EN}, testcase=case)
