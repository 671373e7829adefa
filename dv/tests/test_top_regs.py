"""Top-level register tests"""

import os
import re

import numpy as np
import pytest

import cocotb

import simrun
from rxenv import LANE_ARRAYS, OUT_LAT, ROOT, RxEnv, parse_header

N_LANES = 16
MLSE_EN = int(os.environ.get("JW_REGS_MLSE", "0"))
WATCHDOG_US = 200
SWAP, TAP_SHADOW, TAP_ACTIVE, LEVEL, THR_ACTIVE = 0x020, 0x100, 0x180, 0x200, 0x280
ADAPT_CTRL, LEVEL_UPD_CNT = 0x300, 0x31C
SCRATCH, AGC_CODE, BL_VALUE, ADC_SAT_CNT, CDR_FREQ = 0x00C, 0x04C, 0x054, 0x058, 0x430
OFFSET, GAIN = 0x2000, 0x2800
GAIN_RESET = 0x100

UNMAPPED = (0x01C, 0x024, 0x03C, 0x078, 0x0FC, 0x160, 0x1E0, 0x228, 0x27C, 0x2A8, 0x2FC, 0x32C, 0x3FC,
            0x420, 0x444, 0x4FC, 0x510, 0x600, 0x700, 0x77C, 0x7FC, 0x1000, 0x1FFC, 0x3800, 0x3FFC)


def random_traffic(env):
    """Drive PAM4-like random words so that the data path is busy during register tests."""
    levels = np.array([-15, -5, 5, 15])

    def source(cycle):
        return levels[env.rng.integers(0, 4, env.n_lanes)] + env.rng.integers(-3, 4, env.n_lanes)

    env.data_source = source


# Alpha search rows whose field text the row parser of the environment does not read: offset, name, fields
SEARCH_ROWS = ((0x320, "ALPHA_SEARCH", ("search_enable", "lag_bias", "reversals", "start_words")),
               (0x324, "ALPHA_SEARCH_TIME", ("block_words", "settle_words")))


def row_reset(name, fields, mlse_en):
    """The reset of a register on a build, read field by field from its row of the interface document.

    A field reset given per build, as lag_bias has, is taken for the build asked for.
    """
    text = " ".join((ROOT / "doc" / "interface.rst").read_text().split())
    row = re.search(rf"``{name}`` - RW - (.*?) \* - ", text).group(1)
    starts = list(re.finditer(rf"(?:^|, )(\d+)(?::(\d+))? ({'|'.join(fields)})\b", row))
    assert [found.group(3) for found in starts] == list(fields), f"fields of {name} not found in its row"
    value = 0
    for index, field in enumerate(starts):
        end = starts[index + 1].start() if index + 1 < len(starts) else len(row)
        body = row[field.end():end]
        low = int(field.group(2) or field.group(1))
        pair = re.search(r"\((\d+) with ``MLSE_EN`` = (\d), (\d+) with ``MLSE_EN`` = (\d)\)", body)
        if pair:
            resets = {int(pair.group(2)): int(pair.group(1)), int(pair.group(4)): int(pair.group(3))}
            reset = resets[int(mlse_en)]
        else:
            reset = int(re.findall(r"\((\d+)\)", body)[-1])
        value |= reset << low
    return value


async def setup(dut, seed=1, traffic=True):
    env = RxEnv(dut, N_LANES, MLSE_EN, seed=seed)

    for offset, name, fields in SEARCH_ROWS:
        env.regs[offset].reset = row_reset(name, fields, MLSE_EN)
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


async def reset_pulse(env, pin, low_cycles=3, lead=0):
    """Hold a reset pin low; return the first cycle after its internal reset, lead cycles ahead of it."""
    setattr(env, pin, 0)
    await env.cycles(low_cycles)
    setattr(env, pin, 1)
    await env.cycles(2 - lead)
    assert env.internal_reset(pin) == (lead > 0)
    return env.cycle + lead


def signed_word(value, width):
    """A field of width bits as a read returns it, sign-extended to 32 bits."""
    value &= (1 << width) - 1
    return (value - (1 << width)) & 0xFFFFFFFF if value >> (width - 1) else value


async def write_shadow(env, bank, rng):
    """Write random values into the tap or threshold shadow; return them as a read of the active copy gives them."""
    if bank == 0:
        values = [int(v) for v in rng.integers(-60, 60, 24)]
        values[4] = 128
        base, width = TAP_SHADOW, 9
    else:
        values = [int(v) for v in sorted(rng.choice(np.arange(-60, 60), 4, replace=False))]
        base, width = LEVEL, 8
    for index, value in enumerate(values):
        await env.write(base + 4 * index, value & ((1 << width) - 1))
    return [signed_word(value, width) for value in values]


async def bank_readback(env, bank):
    """Read the active copy of a bank: TAP_ACTIVE, or the levels of THR_ACTIVE."""
    base, count = (TAP_ACTIVE, 24) if bank == 0 else (THR_ACTIVE, 4)
    return [(await env.read(base + 4 * index)).rdata for index in range(count)]


def reset_bank(bank):
    """The active copy that a swap of a shadow at its reset values would give."""
    if bank == 0:
        return [128 if index == 4 else 0 for index in range(24)]
    return [signed_word(level, 8) for level in (-48, -16, 16, 48)]


async def idle_banks(env):
    while env.model.swap_in_flight(0) or env.model.swap_in_flight(1):
        await env.cycles(1)


async def held_swap_meets_presetn(env, bank, rng, behind):
    """Hold a swap request in PREADY behind a swap or a level update, then pulse presetn over it."""
    name = ("tap", "threshold")[bank]
    await idle_banks(env)
    if behind == "swap":
        await write_shadow(env, bank, rng)
        await env.write(SWAP, 1 << bank)
    else:
        await env.write(ADAPT_CTRL, 0x2A02)
        while not env.model.swap_in_flight(1):
            await env.cycles(1)

    # post the request and pull presetn in the same cycle, so that it waits into the reset
    held = env.post(True, SWAP, 1 << bank)
    first = await reset_pulse(env, "presetn")
    await held.event.wait()
    env.log.info("%s swap held behind a %s: setup in cycle %d, presetn asserted in cycles %d to %d, completed in "
                 "cycle %d with PSLVERR %d", name, behind, held.start, first - 3, first - 1, held.done,
                 int(held.error))
    assert held.met_reset and held.first < first - 3, f"the {name} swap request did not wait into presetn"
    assert held.error and held.done == first, f"the held {name} swap ended in cycle {held.done} " \
        f"with PSLVERR {int(held.error)}, expected PSLVERR in cycle {first}"

    # nothing swapped: no new mark, and the active copy is not the shadow that presetn restored
    await env.cycles(OUT_LAT[env.mlse_en] + 4)
    swap_bits = (await env.read(SWAP)).rdata
    active = await bank_readback(env, bank)
    env.log.info("after presetn: SWAP %#x, active %s copy %s", swap_bits, name, [hex(v) for v in active])
    assert swap_bits == 0, f"SWAP reads {swap_bits:#x} after the errored request"
    assert active != reset_bank(bank), f"the errored request swapped the reset {name} shadow in"


async def access_after_presetn(env, bank):
    """A SWAP write whose setup phase is in the first cycle after presetn completes normally."""
    await idle_banks(env)
    first = await reset_pulse(env, "presetn")
    access = env.post(True, SWAP, 1 << bank)
    await access.event.wait()
    env.log.info("SWAP %#x posted for the first cycle after presetn (%d): setup %d, done %d, PSLVERR %d",
                 1 << bank, first, access.start, access.done, int(access.error))
    assert access.start == first and access.done == first + 1 and not access.error and not access.met_reset
    await env.cycles(OUT_LAT[env.mlse_en] + 4)
    assert await bank_readback(env, bank) == reset_bank(bank), "the swap after presetn did not take the shadow"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def swap_held_across_presetn(dut):
    """A threshold swap held in PREADY across presetn ends with PSLVERR, and the next access completes normally."""
    env = await setup(dut, seed=5)
    rng = np.random.default_rng(5)
    env.log.info("MLSE_EN %d: threshold swap held behind a swap", MLSE_EN)
    await held_swap_meets_presetn(env, 1, rng, "swap")
    await access_after_presetn(env, 1)

    env.log.info("threshold swap held behind a level update")
    await held_swap_meets_presetn(env, 1, rng, "level update")
    updates = (await env.read(LEVEL_UPD_CNT)).rdata
    env.log.info("LEVEL_UPD_CNT %d after the reset", updates)
    assert updates >= 1
    await access_after_presetn(env, 1)
    await env.cycles(80)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_swap_held_across_resets(dut):
    """A tap swap held across presetn ends with PSLVERR; held across rst_n it completes and the release load carries it."""
    env = await setup(dut, seed=6)
    rng = np.random.default_rng(6)
    env.log.info("MLSE_EN %d: tap swap held across presetn", MLSE_EN)
    await held_swap_meets_presetn(env, 0, rng, "swap")
    await access_after_presetn(env, 0)

    # change one tap of the shadow between the swap in flight and the request held behind it
    env.log.info("tap swap held across rst_n")
    taps = await write_shadow(env, 0, rng)
    await env.write(SWAP, 1)
    taps[3] = signed_word(-77, 9)
    await env.write(TAP_SHADOW + 12, -77 & 0x1FF)
    held = env.post(True, SWAP, 1)
    first = await reset_pulse(env, "rst_n", low_cycles=4)
    await held.event.wait()
    reset_start = first - 4
    env.log.info("held tap swap: access from cycle %d, data-path reset in cycles %d to %d, completed in cycle %d "
                 "with PSLVERR %d", held.first, reset_start, first - 1, held.done, int(held.error))
    assert held.first < reset_start, "the tap swap request did not wait into rst_n"
    assert not held.error and held.done == reset_start, "the held swap did not complete in the first reset cycle"
    await env.cycles(OUT_LAT[env.mlse_en] + 4)
    assert await bank_readback(env, 0) == taps, "the release load did not carry the held swap"

    # a request set up in the first cycle after rst_n waits for the release load
    await write_shadow(env, 0, rng)
    first = await reset_pulse(env, "rst_n")
    access = env.post(True, SWAP, 1)
    await access.event.wait()
    env.log.info("SWAP set up in the first cycle after rst_n (%d): done %d", first, access.done)
    assert access.start == first and not access.error
    assert access.done == first + OUT_LAT[env.mlse_en] + 1, "the swap did not wait for the release load"

    # a request whose access phase is the first cycle after rst_n wins over the release load
    await env.cycles(OUT_LAT[env.mlse_en] + 4)
    winner = await write_shadow(env, 0, rng)
    first = await reset_pulse(env, "rst_n", lead=1)
    access = env.post(True, SWAP, 1)
    await access.event.wait()
    env.log.info("SWAP with its access phase in the first cycle after rst_n (%d): done %d", first, access.done)
    assert access.done == first and not access.error
    await env.cycles(OUT_LAT[env.mlse_en] + 4)
    assert await bank_readback(env, 0) == winner, "the release load won over the swap"
    await env.cycles(20)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def level_count_clear(dut):
    """A LEVEL_UPD_CNT write clears the update count, with any strobe and while updates are issued"""
    env = await setup(dut, seed=7)
    rng = np.random.default_rng(7)

    # Run the level adaptation until it has issued a few updates
    await env.write(ADAPT_CTRL, 0x2A02)
    count = 0
    for _ in range(40):
        await env.cycles(50)
        count = (await env.read(LEVEL_UPD_CNT)).rdata
        if count >= 4:
            break
    env.log.info("LEVEL_UPD_CNT %d with the level adaptation running", count)
    assert count >= 4, "the level adaptation issued fewer than 4 updates"

    # Clear at random times under adaptation; the scoreboard checks every read against the model
    cleared = 0
    for trial in range(30):
        await env.cycles(int(rng.integers(0, 40)))
        strb = int(rng.choice([0x0, 0x1, 0x6, 0xF]))
        before = (await env.read(LEVEL_UPD_CNT)).rdata
        await env.write(LEVEL_UPD_CNT, int(rng.integers(0, 1 << 32)), strb)
        after = (await env.read(LEVEL_UPD_CNT)).rdata
        cleared += int(after < before)
    env.log.info("%d of 30 clears under adaptation read below the count before them", cleared)
    assert cleared > 0, "no clear lowered the count"

    # Stop the adaptation, then a clear with an empty strobe must read 0
    await env.write(ADAPT_CTRL, 0x2A00)
    await env.cycles(OUT_LAT[env.mlse_en] + 40)
    await env.write(LEVEL_UPD_CNT, 0xFFFFFFFF, 0x0)
    after = (await env.read(LEVEL_UPD_CNT)).rdata
    env.log.info("LEVEL_UPD_CNT %d after a clear with the adaptation stopped", after)
    assert after == 0, f"LEVEL_UPD_CNT reads {after} after a clear"
    await env.cycles(20)
    env.assert_clean()


async def wait_reset_cycle(env, index):
    """Wait for cycle index of the data-path reset (0 is its first cycle); return that cycle."""
    while not env.internal_reset("rst_n"):
        await env.cycles(1)
    await env.cycles(index)
    return env.cycle


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lane_access_in_reset(dut):
    """Per-lane reads and a one-strobe GAIN write that meet the data-path reset see the lane's own value."""
    env = await setup(dut, seed=8)
    lane = 3
    address = GAIN + 4 * lane
    await env.write(address, 0x102, 0x3)

    # read with the whole access phase in the reset
    await env.cycles(4)
    start = env.cycle
    env.rst_n = 0
    await env.cycles(1)
    inside = env.post(False, address)
    await env.cycles(2)
    env.rst_n = 1
    await inside.event.wait()
    env.log.info("GAIN[%d] read, pin low %d to %d, access from cycle %d, done %d: %#x", lane, start, start + 2,
                 inside.first, inside.done, inside.rdata)
    assert inside.first >= start + 2, "the read did not start in the data-path reset"
    assert inside.rdata == GAIN_RESET, f"GAIN[{lane}] read in the reset gave {inside.rdata:#x}, expected {GAIN_RESET:#x}"
    assert inside.done == start + 7, f"the read completed in cycle {inside.done}, expected {start + 7}"

    # read from before the reset into it
    await env.write(address, 0x102, 0x3)
    await env.cycles(4)
    start = env.cycle
    early = env.post(False, address)
    env.rst_n = 0
    await env.cycles(3)
    env.rst_n = 1
    await early.event.wait()
    env.log.info("GAIN[%d] read from cycle %d, pin low %d to %d, done %d: %#x", lane, early.first, start, start + 2,
                 early.done, early.rdata)
    assert early.first < start + 2, "the read did not start before the data-path reset"
    assert early.rdata == GAIN_RESET, \
        f"GAIN[{lane}] read across the reset gave {early.rdata:#x}, expected {GAIN_RESET:#x}"
    assert early.done == start + 7, f"the read completed in cycle {early.done}, expected {start + 7}"

    # merge one strobe from the last reset cycle
    await env.write(address, 0x102, 0x3)
    await env.cycles(4)
    start = env.cycle
    env.rst_n = 0
    await env.cycles(3)
    env.rst_n = 1
    merge = env.post(True, address, 0x00000005, 0x1)
    await merge.event.wait()
    value = (await env.read(address)).rdata
    env.log.info("GAIN[%d] write of 5 with PSTRB 0001, pin low %d to %d, access from cycle %d, done %d: reads %#x",
                 lane, start, start + 2, merge.first, merge.done, value)
    assert merge.first == start + 4 and not merge.error
    assert merge.done == start + 7, f"the write completed in cycle {merge.done}, expected {start + 7}"
    assert value == 0x105, f"GAIN[{lane}] reads {value:#x} after the one-strobe write, expected 0x105"

    # let the lane's words reach the output under the scoreboard
    await env.cycles(OUT_LAT[env.mlse_en] + 60)
    env.assert_clean()


async def access_in_reset(env, write, address, data=0, strb=0xF, low_cycles=5):
    """Post an access in the second cycle of a data-path reset; return it and the first cycle after the reset."""
    env.rst_n = 0
    await wait_reset_cycle(env, 1)
    access = env.post(write, address, data, strb)
    await env.cycles(low_cycles - 3)
    env.rst_n = 1
    await env.cycles(2)
    first = env.cycle
    assert not env.internal_reset("rst_n") and access.start < first
    await access.event.wait()
    kind = "write" if write else "read"
    env.log.info("%s %#x set up in cycle %d in the reset, first cycle after it %d: done %d, PSLVERR %d, data %#x",
                 kind, address, access.start, first, access.done, int(access.error),
                 data if write else access.rdata)
    return access, first


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def datapath_access_waits_for_reset(dut):
    """Accesses to data-path state wait in PREADY through rst_n; accesses after it complete normally."""
    env = await setup(dut, seed=9)
    await env.cycles(30)

    # write AGC_CODE in the second reset cycle
    access, first = await access_in_reset(env, True, AGC_CODE, 20, 0x1)
    assert not access.error and access.done == first, \
        f"AGC_CODE write done in cycle {access.done}, expected {first}, the first cycle after the reset"
    code = (await env.read(AGC_CODE)).rdata
    env.log.info("AGC_CODE reads %d after the reset", code)
    assert code == 20, f"AGC_CODE reads {code} after a write held across the reset, expected 20"

    # write and read lane values
    access, first = await access_in_reset(env, True, OFFSET + 4 * 2, 0x11, 0x1)
    assert not access.error and access.done == first, f"OFFSET[2] write done in cycle {access.done}, expected {first}"
    value = (await env.read(OFFSET + 4 * 2)).rdata
    assert value == 0x11, f"OFFSET[2] reads {value:#x} after a write held across the reset, expected 0x11"
    await env.write(GAIN + 4 * 5, 0x0F0, 0x3)
    access, first = await access_in_reset(env, False, GAIN + 4 * 5)
    assert access.done == first + 2 and access.rdata == GAIN_RESET, \
        f"GAIN[5] read done in cycle {access.done} with {access.rdata:#x}, expected cycle {first + 2} with 0x100"

    # clear a counter and read status
    access, first = await access_in_reset(env, True, ADC_SAT_CNT, 0, 0x0)
    assert not access.error and access.done == first, f"ADC_SAT_CNT clear done in cycle {access.done}, expected {first}"
    for address in (BL_VALUE, CDR_FREQ):
        access, first = await access_in_reset(env, False, address)
        assert not access.error and access.done == first, \
            f"read of {address:#x} done in cycle {access.done}, expected {first}"

    # write register-block state in the reset
    access, first = await access_in_reset(env, True, SCRATCH, 0x5A5A5A5A)
    assert access.done < first and not access.error, "SCRATCH write waited for the data-path reset"
    assert (await env.read(SCRATCH)).rdata == 0x5A5A5A5A

    # start accesses right after the reset
    for address, write, data, strb, length in ((AGC_CODE, True, 21, 0x1, 1), (GAIN + 4 * 5, False, 0, 0, 3),
                                               (ADC_SAT_CNT, False, 0, 0, 1)):
        first = await reset_pulse(env, "rst_n")
        access = env.post(write, address, data, strb)
        await access.event.wait()
        env.log.info("%s %#x set up in the first cycle after the reset (%d): done %d", "write" if write else "read",
                     address, first, access.done)
        assert access.start == first and access.done == first + length and not access.error
        if address == AGC_CODE:
            code = (await env.read(AGC_CODE)).rdata
            assert code == 21, f"AGC_CODE reads {code} after a write in the first cycle after the reset, expected 21"
    await env.cycles(20)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mixed_traffic_across_reset(dut):
    """Back-to-back accesses of every kind run across data-path resets; the scoreboard checks every response."""
    env = await setup(dut, seed=10)
    rng = np.random.default_rng(10)
    addresses = [AGC_CODE, BL_VALUE, ADC_SAT_CNT, CDR_FREQ, 0x018, SCRATCH, TAP_SHADOW + 8, TAP_ACTIVE + 16,
                 LEVEL + 4, 0x044, 0x400]
    waited = 0
    for pulse in range(6):
        posted = []
        for _ in range(30):
            if rng.integers(0, 3) == 0:
                base = (OFFSET, GAIN, 0x3000)[int(rng.integers(0, 3))]
                address = base + 4 * int(rng.integers(0, N_LANES))
            else:
                address = int(rng.choice(addresses))
            write = bool(rng.integers(0, 2)) and address not in (BL_VALUE, CDR_FREQ, 0x018, TAP_ACTIVE + 16)
            data = int(rng.integers(0, 64)) if address in (AGC_CODE, 0x044, 0x400) else int(rng.integers(0, 512))
            if address == 0x044:
                data &= ~0x1
            if address == 0x400:
                data = 0
            strb = int(rng.choice([0x1, 0x2, 0x3, 0xF]))
            posted.append(env.post(write, address, data, strb))
        await env.cycles(int(rng.integers(2, 20)))
        await reset_pulse(env, "rst_n", low_cycles=int(rng.integers(1, 6)))
        await posted[-1].event.wait()
        waited += sum(1 for access in posted if access.resumed is not None)
    env.log.info("180 accesses across 6 data-path resets, %d of them waited for a reset", waited)
    assert waited > 0, "no access met a data-path reset"
    await env.cycles(OUT_LAT[env.mlse_en] + 20)
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def adaptation_short_reset(dut):
    """With the tap adaptation updating on every word, a data-path reset of one or two cycles leaves the ports as
    specified and fires no checker."""
    env = await setup(dut, seed=11)
    await env.write(ADAPT_CTRL, 0x0A01)
    for low_cycles in (1, 2, 1, 2):
        await env.cycles(60)
        first = await reset_pulse(env, "rst_n", low_cycles=low_cycles)
        env.log.info("rst_n pin low for %d cycles, first cycle after the reset %d", low_cycles, first)
        await env.cycles(30)
    taps = [(await env.read(TAP_ACTIVE + 4 * k)).rdata for k in range(24)]
    env.log.info("TAP_ACTIVE after the resets: %s", [hex(value) for value in taps])
    await env.cycles(OUT_LAT[env.mlse_en] + 20)
    env.assert_clean()


@pytest.mark.parametrize("case", [
    "reset_values",
    "read_write_strobes",
    "errors_and_counters",
    "back_to_back_and_waits",
    "level_count_clear",
    "lane_access_in_reset",
    "datapath_access_waits_for_reset",
    "mixed_traffic_across_reset",
    "adaptation_short_reset",
])
def test_top_regs_sim(case):
    simrun.run("vtop/n16_dfe", "jw_rxdsp", simrun.read_filelist("top_tb.f"), "test_top_regs",
               parameters={"N_LANES": N_LANES, "MLSE_EN": MLSE_EN}, testcase=case)


@pytest.mark.parametrize("mlse", [0, 1])
@pytest.mark.parametrize("case", [
    "swap_held_across_presetn",
    "tap_swap_held_across_resets",
])
def test_top_regs_resets(case, mlse):
    simrun.run(f"vtop/n16_{'mlse' if mlse else 'dfe'}", "jw_rxdsp", simrun.read_filelist("top_tb.f"),
               "test_top_regs", parameters={"N_LANES": N_LANES, "MLSE_EN": mlse}, testcase=case,
               extra_env={"JW_REGS_MLSE": str(mlse)})
