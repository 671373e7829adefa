"""Top-level cocotb environment for jw_rxdsp"""

import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Timer

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from model.fixed import MLSE_LOOK, MLSE_WARM  # noqa: E402
from model.regs import AGC_CTRL, RegisterFile  # noqa: E402
CLOCK_PS = 2710
SETTLE_PS = 10
FIRST_VALID = 12
ADC_W = 6
OUT_LAT = {False: 12, True: 57}
AGC_SETTLE_CYCLES = 308

# register map from the interface document
LANE_ARRAYS = {"OFFSET": (0x2000, 7, True, 0), "GAIN": (0x2800, 9, False, 256), "SKEW": (0x3000, 8, True, 0)}
LANE_SPAN = 0x800
MON_SPAN = range(0x700, 0x800)


@dataclass
class Register:
    name: str
    offset: int
    kind: str
    mask: int = 0
    reset: int = 0
    live: bool = False


def _top_level_parts(text):
    """Split a field list at the commas outside parentheses."""
    parts, depth, current = [], 0, ""
    for char in text:
        depth += (char == "(") - (char == ")")
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    return parts + [current]


def _fields(text):
    """Return (mask, reset) of a field description such as '4:0 kp_shift (2), 12:8 ki_shift (10)'."""
    mask = 0
    reset = 0
    pending = []
    for part in _top_level_parts(text):
        found = re.match(r"\s*(\d+)(?::(\d+))?\s*(.*)", part, re.S)
        if not found:
            continue
        high = int(found.group(1))
        low = int(found.group(2)) if found.group(2) else high
        width_mask = ((1 << (high - low + 1)) - 1) << low
        mask |= width_mask
        pending.append((low, width_mask))
        value = re.search(r"\((-?0x[0-9A-Fa-f]+|-?\d+)[,)]", found.group(3))
        if value:
            number = int(value.group(1), 0)
            for pending_low, pending_mask in pending:
                reset |= (number << pending_low) & pending_mask
            pending = []
    return mask, reset


def parse_interface(n_lanes, mlse_en, mon_en=False):
    """Return the register map of doc/interface.rst, keyed by offset."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    regs = {}
    rows = re.findall(r"\* - (0x[0-9A-Fa-f]+[^\n]*)\n\s+- ``([A-Z_]+)[^\n]*\n\s+- (\w+)\n\s+- (.*?)(?=\n\s*\* -|\n\n)",
                      text, re.S)
    for offset_text, name, kind, fields_text in rows:
        fields_text = " ".join(fields_text.split())
        base = int(offset_text.split()[0], 16)
        mask, reset = _fields(fields_text)
        if name in LANE_ARRAYS or base in MON_SPAN:
            continue
        if name == "TAP_SHADOW":
            for k in range(24):
                regs[base + 4 * k] = Register(f"TAP_SHADOW{k}", base + 4 * k, "RW", 0x1FF, 128 if k == 4 else 0)
        elif name == "TAP_ACTIVE":
            for k in range(24):
                regs[base + 4 * k] = Register(f"TAP_ACTIVE{k}", base + 4 * k, "RO", 0, 128 if k == 4 else 0)
        elif name == "LEVEL":
            levels = [int(v) for v in re.search(r"\(([-\d, ]+)\)", fields_text).group(1).split(",")]
            for a, level in enumerate(levels):
                regs[base + 4 * a] = Register(f"LEVEL{a}", base + 4 * a, "RW", 0xFF, level & 0xFF)
        elif name == "TOFF":
            for j in range(3):
                regs[base + 4 * j] = Register(f"TOFF{j}", base + 4 * j, "RW", 0xFF, 0)
        elif name == "THR_ACTIVE":
            continue
        elif name == "BUILD":
            build = int(mlse_en) | (int(mon_en) << 1) | (MLSE_WARM << 8) | (MLSE_LOOK << 16)
            regs[base] = Register(name, base, kind, 0, build)
        elif name == "LANES":
            regs[base] = Register(name, base, kind, 0, n_lanes)
        elif name == "STATUS":
            # the detector form flag reads 1 from the second cycle after the data-path reset while
            # acquisition is off, as the STATUS row states
            regs[base] = Register(name, base, kind, mask, 0x10, True)
        elif name == "ID":
            regs[base] = Register(name, base, kind, 0, int(re.search(r"0x[0-9A-F]+", fields_text).group(0), 16))
        else:
            live = kind in ("CNT", "CMD") or name in ("AGC_CODE", "BL_VALUE", "CDR_FREQ", "CDR_PHASE", "STATUS")
            regs[base] = Register(name, base, kind, mask, reset if kind != "RO" else 0, live)

    # mirror the threshold bank into its read-only active copy, sign-extended
    for offset in range(0x200, 0x228, 4):
        source = regs[offset]
        value = source.reset
        if source.mask == 0xFF and value & 0x80:
            value |= 0xFFFFFF00
        regs[offset + 0x80] = Register("THR_ACTIVE_" + source.name, offset + 0x80, "RO", 0, value)
    return regs


def parse_header():
    """Return the register offsets of include/jw_rxdsp_regs.h as a name to value map."""
    text = (ROOT / "include" / "jw_rxdsp_regs.h").read_text()
    values = {}
    for name, number in re.findall(r"#define\s+(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$", text, re.M):
        values[name] = int(number, 0)
    return values


@dataclass
class Access:
    write: bool
    addr: int
    data: int = 0
    strb: int = 0xF
    gap: int = 0
    start: int = None
    first: int = None
    done: int = None
    rdata: int = None
    error: bool = None
    expected: int = None
    resumed: int = None
    met_reset: bool = False
    event: Event = field(default_factory=Event)


class RxEnv:
    """Clock, resets, ADC driver, APB agent and the cycle-by-cycle scoreboard."""

    def __init__(self, dut, n_lanes, mlse_en, channel=None, model=True, seed=1, log_every=2000, mon_en=False):
        self.dut = dut
        self.n_lanes = n_lanes
        self.mlse_en = bool(mlse_en)
        self.mon_en = bool(mon_en)
        self.channel = channel
        self.rng = np.random.default_rng(seed)
        self.log = dut._log
        self.log_every = log_every
        self.regs = parse_interface(n_lanes, mlse_en, mon_en)
        self.register_map = RegisterFile(mon_en=self.mon_en, mlse_en=self.mlse_en)
        self.model = None
        if model:
            from model.top import TopModel
            self.model = TopModel(n_lanes=n_lanes, mlse_en=self.mlse_en, mon_en=self.mon_en)

        # pins of the current cycle
        self.rst_n = 0
        self.presetn = 0
        self.valid_source = lambda cycle: cycle >= FIRST_VALID
        self.data_source = None
        self.cycle = 0
        self.sync = {"rst_n": [0, 0], "presetn": [0, 0]}

        # APB agent
        self.queue = []
        self.read_done = None
        self.current = None
        self.phase = "idle"
        self.accesses = []

        # scoreboard and records
        self.compare = False
        self.mismatches = []
        self.apb_errors = []
        self.trace_pi = []
        self.trace_lock = []
        self.trace_gain = []
        self.out_words = []
        self.word_times = []
        self.last_outputs = {}
        self.log_writes = False
        self.read_skew = False
        self.skew_est = None
        self.after_step = None

    # --- start and time

    async def start(self, por_cycles=4):
        """Start the clock and the cycle loop, then hold both resets for a few cycles."""
        dut = self.dut
        for name, value in (("psel", 0), ("penable", 0), ("pwrite", 0), ("paddr", 0), ("pwdata", 0),
                            ("pstrb", 0), ("pprot", 0), ("adc_valid", 0), ("adc_data", 0),
                            ("rst_n", 0), ("presetn", 0)):
            getattr(dut, name).value = value
        dut.clk.value = 0

        # hold both resets before the first edge so that every flop starts from reset
        await Timer(CLOCK_PS, unit="ps")
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        self.clock.start(start_high=False)
        self.running = True
        cocotb.start_soon(self._loop())
        await self.cycles(por_cycles)
        self.rst_n = 1
        self.presetn = 1
        await self.cycles(4)

    async def settle_agc(self, cycles=AGC_SETTLE_CYCLES):
        """Enable the AGC and wait until it has settled, counted from the first valid word.

        A cold start enables the CDR only after this, so that the acquisition sees the eye at the
        AGC target. Returns the cycle of the first valid word, from which lock time is counted.
        """
        ctrl = (await self.read(AGC_CTRL)).rdata | 0x1
        await self.write(AGC_CTRL, ctrl)
        await self.cycles(max(0, FIRST_VALID + cycles - self.cycle))
        return FIRST_VALID

    def stop(self):
        """Stop the cycle loop and the clock so that another environment can take the DUT."""
        self.running = False
        self.clock.stop()

    async def cycles(self, count):
        """Wait for count cycles of the cycle loop."""
        target = self.cycle + count
        while self.cycle < target:
            await FallingEdge(self.dut.clk)
            await Timer(2 * SETTLE_PS, unit="ps")

    def internal_reset(self, name):
        return self.sync[name][1] == 0

    # --- APB agent

    def post(self, write, addr, data=0, strb=0xF, gap=0):
        access = Access(write, addr, data, strb, gap)
        self.queue.append(access)
        return access

    async def write(self, addr, data, strb=0xF):
        access = self.post(True, addr, data, strb)
        await access.event.wait()
        return access

    async def read(self, addr):
        access = self.post(False, addr)
        await access.event.wait()
        return access

    def _lane_address(self, addr):
        for name, (base, width, signed, reset) in LANE_ARRAYS.items():
            if base <= addr < base + LANE_SPAN:
                lane = (addr - base) >> 2
                return name, lane
        return None, None

    def expected_error(self, access):
        addr = access.addr & 0x3FFC
        if access.write and access.met_reset and addr == 0x020:
            return True
        name, lane = self._lane_address(addr)
        if name is not None:
            return lane >= self.n_lanes
        if addr in MON_SPAN:
            from model.regs import RegisterFile
            return RegisterFile(mon_en=self.mon_en).error(addr, access.write, self.n_lanes)
        reg = self.regs.get(addr)
        if reg is None:
            return True
        return access.write and reg.kind == "RO"

    def _ready_expected(self, access, cycle):
        """Return True, False or None (either) for PREADY of an access in its access phase."""
        if self.internal_reset("presetn"):
            access.resumed = cycle + 1
            return False
        addr = access.addr & 0x3FFC
        name, lane = self._lane_address(addr)

        # Hold data-path accesses through rst_n, then restart the access phase
        if self.internal_reset("rst_n") and self.register_map.datapath_access(addr, access.write, self.n_lanes):
            access.resumed = cycle + 1
            return False
        waited = cycle - max(access.first, access.resumed or 0)
        if not access.write and name is not None:
            if lane >= self.n_lanes:
                return None
            return waited == 2
        if access.write and name == "GAIN" and lane < self.n_lanes and bin(access.strb & 3).count("1") == 1:
            # A GAIN write with one of its two byte strobes merges the other byte like a read
            return waited == 2
        if access.write and addr == 0x020 and not self.expected_error(access):
            requested = access.data & (0xFF if access.strb & 1 else 0)
            if self.model is None:
                return None
            busy = any((requested >> bank) & 1 and self.model.swap_waits(bank) for bank in range(2))
            return not busy
        return waited == 0

    def _apb_cycle(self, pready, prdata, pslverr):
        """Check this cycle's APB response and return the write completing in it."""
        cycle = self.cycle
        completed = None
        self.read_done = None
        access = self.current
        if self.phase == "access":
            expected = self._ready_expected(access, cycle)
            if expected is not None and bool(pready) != expected:
                self._apb_error(f"cycle {cycle}: PREADY {pready} for {access.addr:#x} "
                                       f"{'write' if access.write else 'read'}, expected {int(expected)}")
            if pready:
                access.done = cycle
                access.rdata = prdata
                access.error = bool(pslverr)
                if access.error != self.expected_error(access):
                    self._apb_error(f"cycle {cycle}: PSLVERR {pslverr} for {access.addr:#x}")
                if not access.write:
                    if not access.error:
                        self.read_done = access.addr & 0x3FFC
                    if access.error:
                        access.expected = 0
                    if access.expected is not None and prdata != access.expected:
                        self._apb_error(f"cycle {cycle}: read {access.addr:#x} gave {prdata:#x}, "
                                               f"expected {access.expected:#x}")
                elif not access.error:
                    completed = (access.addr, access.data, access.strb)
                    if self.log_writes:
                        self.log.info("cycle %d: wrote %#x to %#x, strobe %#x", cycle, access.data, access.addr,
                                      access.strb)
                self.accesses.append(access)
                access.event.set()
                self.current = None
                self.phase = "idle"
        completing_read = access is not None and access.done == cycle and not access.write
        if prdata and not completing_read:
            self._apb_error(f"cycle {cycle}: PRDATA {prdata:#x} outside a completing read")
        return completed

    def _apb_error(self, line):
        if len(self.apb_errors) < 8:
            self.log.error(line)
        self.apb_errors.append(line)

    def _apb_drive(self):
        """Drive the APB pins of this cycle from the state left by the previous one."""
        dut = self.dut
        if self.phase == "setup":
            self.phase = "access"
            self.current.first = self.cycle
            dut.penable.value = 1
            return
        if self.phase == "access":
            return
        if self.queue and self.queue[0].gap > 0:
            self.queue[0].gap -= 1
        elif self.queue:
            access = self.queue.pop(0)
            self.current = access
            access.start = self.cycle
            self.phase = "setup"
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(access.write)
            dut.paddr.value = access.addr & 0x3FFF
            dut.pwdata.value = access.data & 0xFFFFFFFF if access.write else int(self.rng.integers(0, 1 << 32))
            dut.pstrb.value = access.strb if access.write else 0
            dut.pprot.value = int(self.rng.integers(0, 8))
            return
        dut.psel.value = 0
        dut.penable.value = 0

    # --- ADC driver

    def _adc_word(self, pi_code, gain_code, valid):
        if self.channel is not None:
            samples = self.channel.word(pi_code, gain_code, self.skew_est)
            self.word_times.append(self.channel.sample_times(self.channel.cycle - 1,
                                                             self.channel.sample_phase[-1])[0])
        elif self.data_source is not None:
            samples = np.asarray(self.data_source(self.cycle), dtype=np.int64)
        else:
            samples = self.rng.integers(-32, 32, self.n_lanes)
        if not valid:
            samples = self.rng.integers(-32, 32, self.n_lanes)
        return samples

    @staticmethod
    def pack(samples):
        raw = (np.asarray(samples, dtype=np.int64) & 0x3F).astype(np.uint8)
        bits = ((raw[:, None] >> np.arange(ADC_W, dtype=np.uint8)) & 1).astype(np.uint8).ravel()
        return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")

    # --- the cycle loop

    async def _loop(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        while self.running:
            outputs = {
                "out_valid": int(dut.out_valid.value),
                "out_data": dut.out_data.value.to_unsigned(),
                "pi_code": dut.pi_code.value.to_unsigned(),
                "afe_gain_code": dut.afe_gain_code.value.to_unsigned(),
                "cdr_lock": int(dut.cdr_lock.value),
                "irq": int(dut.irq.value),
            }
            # read adc_skew_est only when a test needs it, because the port is wide
            need_skew = self.read_skew or (self.channel is not None and self.channel.cfg.skew_trim_ui_per_lsb)
            if need_skew:
                raw = dut.adc_skew_est.value.to_unsigned()
                self.skew_est = unpack_lanes(raw, 8, self.n_lanes)
                outputs["adc_skew_est"] = self.skew_est
            self.last_outputs = outputs

            # drive this cycle's APB, ADC and reset pins
            self._apb_drive()
            rst_n, presetn = self.rst_n, self.presetn
            valid = bool(self.valid_source(self.cycle))
            samples = self._adc_word(outputs["pi_code"], outputs["afe_gain_code"], valid)
            dut.adc_valid.value = int(valid)
            dut.adc_data.value = self.pack(samples)
            dut.rst_n.value = rst_n
            dut.presetn.value = presetn

            # sample the APB response with this cycle's request applied
            await Timer(SETTLE_PS, unit="ps")
            pready = int(dut.pready.value)
            prdata = dut.prdata.value.to_unsigned()
            pslverr = int(dut.pslverr.value)
            access = self.current
            if access is not None and self.internal_reset("presetn"):
                access.met_reset = True
            if self.model is not None and access is not None and not access.write and self.phase == "access":
                name, _ = self._lane_address(access.addr & 0x3FFC)
                if name is None or max(access.first, access.resumed or 0) == self.cycle:
                    access.expected = self.model.read_reg(access.addr & 0x3FFC)
            if self.model is None and access is not None and not access.write:
                access.expected = None
            if self.model is not None:
                swap = (self.phase == "access" and access is not None and access.write
                        and access.addr & 0x3FFC == 0x020 and access.strb & 1 != 0 and not access.met_reset)
                self.model.swap_access = [swap and access.data & 1 != 0, swap and access.data & 2 != 0]
                self.model.thr_swap_access = self.model.swap_access[1]
            write = self._apb_cycle(pready, prdata, pslverr)

            # step the model and compare
            if self.model is not None:
                expected = self.model.step(rst_n, presetn, int(valid), samples, write, apb_read=self.read_done)
                if self.compare:
                    self._check(expected, outputs)
                if self.after_step is not None:
                    self.after_step(write)
            if not rst_n and not presetn:
                self.compare = True
            self._records(outputs)

            # advance the reset synchronizers and the APB agent
            por = not rst_n and not presetn
            for name, pin in (("rst_n", rst_n), ("presetn", presetn)):
                self.sync[name] = [0, 0] if por else [pin, self.sync[name][0]]
            if self.log_every and self.cycle % self.log_every == 0 and self.cycle:
                self.log.info("cycle %d: pi_code %d lock %d gain %d mismatches %d", self.cycle,
                              outputs["pi_code"], outputs["cdr_lock"], outputs["afe_gain_code"],
                              len(self.mismatches))
            self.cycle += 1
            await FallingEdge(dut.clk)

    def _check(self, expected, seen):
        before = len(self.mismatches)
        for name in ("out_valid", "pi_code", "afe_gain_code", "cdr_lock", "irq"):
            if int(expected[name]) != seen[name]:
                self.mismatches.append(f"cycle {self.cycle}: {name} {seen[name]} expected {expected[name]}")
        if "adc_skew_est" in seen and not np.array_equal(expected["adc_skew_est"], seen["adc_skew_est"]):
            lanes = np.nonzero(np.asarray(expected["adc_skew_est"]) != seen["adc_skew_est"])[0]
            self.mismatches.append(f"cycle {self.cycle}: adc_skew_est differs in {len(lanes)} lanes, "
                                   f"first lane {lanes[0]}")
        if expected["out_valid"] and seen["out_valid"] and int(expected["out_data"]) != seen["out_data"]:
            diff = int(expected["out_data"]) ^ seen["out_data"]
            self.mismatches.append(f"cycle {self.cycle}: out_data differs in {bin(diff).count('1')} bits, "
                                   f"first bit {(diff & -diff).bit_length() - 1}")
        for line in self.mismatches[before:max(before, 8)]:
            self.log.error(line)

    def _records(self, outputs):
        self.trace_pi.append(outputs["pi_code"])
        self.trace_lock.append(outputs["cdr_lock"])
        self.trace_gain.append(outputs["afe_gain_code"])
        if outputs["out_valid"]:
            self.out_words.append((self.cycle, outputs["out_data"]))

    # --- helpers for tests

    def assert_clean(self):
        """Fail on any scoreboard or APB mismatch."""
        for line in self.apb_errors[:10]:
            self.log.error(line)
        assert not self.apb_errors, f"{len(self.apb_errors)} APB protocol or data errors"
        assert not self.mismatches, f"{len(self.mismatches)} scoreboard mismatches, first: {self.mismatches[0]}"

    async def program(self, writes):
        for addr, value in writes:
            await self.write(addr, value)

    async def program_taps(self, taps, swap=True):
        for k, tap in enumerate(taps):
            await self.write(0x100 + 4 * k, int(tap) & 0x1FF)
        if swap:
            await self.write(0x020, 1)

    def unwrapped_pi(self):
        """Return the interpolator phase unwrapped by the modulo-128 steps, one value per cycle."""
        codes = np.asarray(self.trace_pi, dtype=np.int64)
        steps = ((np.diff(codes) + 64) % 128) - 64
        return np.concatenate([[codes[0]], codes[0] + np.cumsum(steps)])

    def lock_cycle(self, after=0):
        locks = np.asarray(self.trace_lock[after:])
        found = np.nonzero(locks)[0]
        return None if len(found) == 0 else int(found[0]) + after

    def bit_errors(self, first_cycle, last_cycle=None, search=3):
        """Count output bit errors against the transmitted bits over valid words in a cycle range."""
        channel = self.channel
        n = self.n_lanes
        latency = OUT_LAT[self.mlse_en]
        errors = 0
        bits = 0
        for cycle, data in self.out_words:
            if cycle < first_cycle or (last_cycle is not None and cycle >= last_cycle):
                continue
            word_cycle = cycle - latency
            if word_cycle < 0 or word_cycle >= len(self.word_times):
                continue
            start = int(np.round(self.word_times[word_cycle]))
            rx = unpack(data, 2 * n)
            best = None
            for lag in range(-search, search + 1):
                tx = channel.tx_bits(max(start + lag, 0), n)
                count = int(np.count_nonzero(rx != tx))
                best = count if best is None else min(best, count)
            errors += best
            bits += 2 * n
        return errors, bits

    def aligned_errors(self, first_cycle, last_cycle=None, search=7, count_from=None):
        """Count output bit errors with the alignment to the transmitted bits fixed once.

        The alignment is taken on the first valid word of the range, as the lag with the fewest
        errors, and every later word is compared at that alignment, so a slip of the sampling
        clock by a UI counts as errors. A word with many errors is searched over the other lags
        to tell a slip from a burst. Slips are counted over the whole range, errors and bits only
        from count_from on. Returns a dict with errors, bits, slips and the lag history.
        """
        channel = self.channel
        n = self.n_lanes
        latency = OUT_LAT[self.mlse_en]
        result = {"errors": 0, "bits": 0, "slips": 0, "words": 0, "slip_cycles": [], "offset": None}
        base = None
        offset = 0
        for cycle, data in self.out_words:
            if cycle < first_cycle or (last_cycle is not None and cycle >= last_cycle):
                continue
            word_cycle = cycle - latency
            if word_cycle < 0 or word_cycle >= len(self.word_times):
                continue
            rx = unpack(data, 2 * n)

            # fix the alignment on the first word
            if base is None:
                start = int(np.round(self.word_times[word_cycle]))
                counts = {lag: int(np.count_nonzero(rx != channel.tx_bits(start + lag, n)))
                          for lag in range(-search, search + 1) if start + lag >= 0}
                lag = min(counts, key=lambda key: (counts[key], abs(key)))
                base = start + lag - word_cycle * n
                result["offset"] = base

            # compare at the fixed alignment, then look for a slip on a bad word
            start = word_cycle * n + base
            count = int(np.count_nonzero(rx != channel.tx_bits(max(start, 0), n)))
            if count > n // 4:
                counts = {lag: int(np.count_nonzero(rx != channel.tx_bits(start + lag, n)))
                          for lag in range(-search, search + 1) if lag != 0 and start + lag >= 0}
                lag = min(counts, key=lambda key: (counts[key], abs(key)))
                if counts[lag] < count // 4 and lag != offset:
                    offset = lag
                    result["slips"] += 1
                    result["slip_cycles"].append(cycle)
            elif offset != 0:
                offset = 0
                result["slips"] += 1
                result["slip_cycles"].append(cycle)
            if count_from is None or cycle >= count_from:
                result["errors"] += count
                result["bits"] += 2 * n
                result["words"] += 1
        return result

    def channel_slips(self, first_cycle, last_cycle=None):
        """Count the whole-UI moves of the sampling point against its position at first_cycle."""
        n = self.n_lanes
        stop = len(self.word_times) if last_cycle is None else min(last_cycle, len(self.word_times))
        if first_cycle >= stop:
            return 0
        drift = np.asarray(self.word_times[first_cycle:stop]) - np.arange(first_cycle, stop) * n
        position = np.round(drift - drift[0])
        return int(np.count_nonzero(np.diff(position)))


def unpack_lanes(value, width, count):
    """Split a packed port into signed lane values, lane 0 at the least significant bits."""
    raw = np.frombuffer(int(value).to_bytes((width * count + 7) // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[:width * count].reshape(count, width).astype(np.int64)
    values = bits @ (1 << np.arange(width, dtype=np.int64))
    return np.where(values >= 1 << (width - 1), values - (1 << width), values)


def unpack(value, count):
    raw = np.frombuffer(int(value).to_bytes((count + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count]


# Fields of the shared CDR registers: name, register, low bit and width
CDR_FIELDS = {
    "kp_shift": (0x404, 0, 5), "ki_shift": (0x404, 8, 5), "acq_ki_shift": (0x404, 16, 5),
    "acq_kp_shift": (0x404, 21, 3), "acq_kp_gain": (0x404, 24, 3), "kp_gain": (0x404, 28, 3),
    "tr_min": (0x408, 0, 8), "freq_limit": (0x40C, 0, 23),
    "fd_m_shift": (0x410, 0, 3), "fd_last_gear": (0x410, 4, 3), "fd_window": (0x410, 8, 4),
    "fd_mean_shift": (0x410, 12, 3), "fd_gain": (0x410, 16, 5), "fd_shift": (0x410, 24, 4),
    "fd_hyst": (0x414, 0, 16), "fd_gear_turns": (0x414, 16, 4), "fd_capture_count": (0x414, 24, 4),
    "lock_window": (0x418, 0, 5), "lock_count": (0x418, 8, 8), "loss_count": (0x418, 16, 8),
    "lock_clip_shift": (0x418, 24, 5),
    "lock_min_words": (0x41C, 0, 16), "lock_freq_thr": (0x424, 0, 24), "lock_e_thr": (0x428, 0, 7),
    "lock_e_max": (0x42C, 0, 24), "fd_q_frac": (0x438, 0, 4), "fd_slew_cycles": (0x438, 8, 4),
    "fd_q_floor": (0x438, 16, 8),
    "form_count": (0x43C, 0, 8), "capture_timeout": (0x43C, 8, 8), "relock_timeout": (0x43C, 16, 8),
}
_DOCUMENTED = {}


def documented_resets():
    """Return the reset value of every register of doc/interface.rst, keyed by offset."""
    if not _DOCUMENTED:
        _DOCUMENTED.update({offset: reg.reset for offset, reg in parse_interface(144, False).items()})
    return _DOCUMENTED


def cdr_defaults():
    """Return the documented reset value of every named CDR field."""
    resets = documented_resets()
    return {name: (resets[addr] >> low) & ((1 << width) - 1) for name, (addr, low, width) in CDR_FIELDS.items()}


def config_writes(cfg):
    """Return register writes for a dict of named CDR settings; other fields keep their reset values."""
    unknown = set(cfg) - set(CDR_FIELDS)
    if unknown:
        raise KeyError(f"unknown CDR settings {sorted(unknown)}")
    resets = documented_resets()
    values = {}
    for name, value in cfg.items():
        addr, low, width = CDR_FIELDS[name]
        mask = ((1 << width) - 1) << low
        current = values.get(addr, resets[addr])
        values[addr] = (current & ~mask) | ((int(value) << low) & mask)
    return sorted(values.items())
