"""Gate-level cases of the synthesized block"""

import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from rxenv import CLOCK_PS, RxEnv
from model import floatrx
from model.channel import Channel, ChannelConfig, PulseShape

N_LANES = int(os.environ.get("JW_GATE_LANES", "16"))
MLSE_EN = int(os.environ.get("JW_GATE_MLSE", "1"))
CONTROL = ("out_valid", "pready", "pslverr", "cdr_lock", "irq", "pi_code", "afe_gain_code")
WATCHDOG_MS = 600
CYCLES = 100


def known(handle):
    """Return the value of a port as an integer, or None when a bit is X or Z."""
    text = str(handle.value)
    if any(bit not in "01" for bit in text):
        return None
    return int(text, 2)


class _Sample:
    def __init__(self, number):
        self.number = number

    def __int__(self):
        return self.number

    def to_unsigned(self):
        return self.number


class _Port:
    def __init__(self, ports, name, handle):
        self.ports = ports
        self.name = name
        self.handle = handle

    @property
    def value(self):
        return self.ports.sample(self.name, self.handle)


class GatePorts:
    """Pass the DUT to the environment, reading outputs with X and Z bits recorded and taken as 0."""

    OUTPUTS = {"out_valid", "out_data", "pi_code", "afe_gain_code", "cdr_lock", "irq", "pready", "prdata",
               "pslverr", "adc_skew_est"}

    def __init__(self, dut):
        self._dut = dut
        self.env = None
        self.last_valid = None
        self.unknown = []

    def __getattr__(self, name):
        handle = getattr(self._dut, name)
        if name in self.OUTPUTS:
            return _Port(self, name, handle)
        return handle

    def sample(self, name, handle):
        text = str(handle.value)
        bad = sum(bit not in "01" for bit in text)
        if name == "out_valid":
            self.last_valid = None if bad else int(text, 2)
        if bad:
            cycle = self.env.cycle if self.env else -1
            comparing = bool(self.env and self.env.compare)
            self.unknown.append((cycle, comparing, name, bad, self.last_valid))
        return _Sample(int(text.replace("x", "0").replace("X", "0").replace("z", "0").replace("Z", "0"), 2))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_from_x(dut):
    """From X, with both resets held for four cycles, every control output is known after reset."""
    rng = np.random.default_rng(3)
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "adc_valid"):
        getattr(dut, name).value = 0
    dut.adc_data.value = int.from_bytes(rng.bytes(6 * N_LANES // 8), "little")
    dut.clk.value = 0

    # check that the netlist starts from X, then assert both resets before the first edge
    await Timer(CLOCK_PS // 2, unit="ps")
    before = [name for name in CONTROL if known(getattr(dut, name)) is None]
    dut._log.info("before reset, unknown control outputs: %s", ", ".join(before) or "none")
    assert before, "every control output is known before reset, so the run does not start from X"
    dut.rst_n.value = 0
    dut.presetn.value = 0
    await Timer(CLOCK_PS // 2, unit="ps")
    Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)

    # hold both resets, then release them and run traffic
    first_known = None
    failures = []
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle == 4:
            dut.rst_n.value = 1
            dut.presetn.value = 1
        if cycle >= 12:
            dut.adc_valid.value = 1
            dut.adc_data.value = int.from_bytes(rng.bytes(6 * N_LANES // 8), "little")
        await Timer(10, unit="ps")
        unknown = [name for name in CONTROL if known(getattr(dut, name)) is None]
        if not unknown and first_known is None:
            first_known = cycle
        if cycle >= 4 and unknown:
            failures.append(f"cycle {cycle}: {', '.join(unknown)}")
        if cycle in (0, 3, 5, 8, CYCLES - 1):
            dut._log.info("cycle %d: %s", cycle, ", ".join(f"{name}={getattr(dut, name).value}" for name in CONTROL
                                                            if name not in ("pi_code", "afe_gain_code")) +
                          f", pi_code={known(dut.pi_code)}, afe_gain_code={known(dut.afe_gain_code)}")
    dut._log.info("every control output known from cycle %s (resets released in cycle 4)", first_known)
    data_unknown = known(dut.out_data) is None
    dut._log.info("out_data in cycle %d (out_valid %s): %s", CYCLES - 1, dut.out_valid.value,
                  "unknown bits" if data_unknown else "known")
    for line in failures[:8]:
        dut._log.error(line)
    assert not failures, f"control outputs unknown after reset in {len(failures)} cycles"
    assert known(dut.out_valid) == 1 and not data_unknown, f"no known output word after {CYCLES - 12} cycles of traffic"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stream_against_model(dut):
    """Closed-loop traffic with tap loading, CDR start and a swap matches the model on every cycle."""
    ports = GatePorts(dut)
    shape = PulseShape(pole1_ui=1.0, pole2_ui=0.3)
    cfg = ChannelConfig(n_lanes=N_LANES, seed=21, shape=shape, amplitude=5.5, snr_db=26.0, ppm=150.0,
                        phase0_ui=0.37)
    env = RxEnv(ports, N_LANES, MLSE_EN, channel=Channel(cfg), seed=21, log_every=50)
    ports.env = env
    await env.start()

    # load the designed taps, start the CDR and change the output settings under traffic
    taps = floatrx.quantize_taps(floatrx.design_taps(ChannelConfig(n_lanes=N_LANES, seed=1, shape=shape,
                                                                   amplitude=5.5, snr_db=26.0), count=60000))
    await env.program_taps(taps)
    await env.write(0x404, 0 | (11 << 8))
    await env.write(0x400, 1)
    await env.write(0x500, 1)
    for addr in (0x018, 0x430, 0x058):
        await env.read(addr)
    await env.cycles(max(40, 320 - env.cycle))
    env.stop()

    # judge X reads of compared cycles, where out_data counts only in valid words
    bad = [entry for entry in ports.unknown if entry[1] and not (entry[2] == "out_data" and entry[4] == 0)]
    env.log.info("ran %d cycles, %d valid words, %d accesses, %d unknown port reads in compared cycles",
                 env.cycle, len(env.out_words), len(env.accesses), len(bad))
    for cycle, _, name, count, _ in bad[:8]:
        env.log.error("cycle %d: %s has %d unknown bits", cycle, name, count)
    assert not bad, f"{len(bad)} port reads with unknown bits"
    assert len(env.out_words) > 200, "too few valid words"
    env.assert_clean()
