"""Register block unit test."""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_time

import simrun

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "jw_rxdsp_regs.h"
PACKAGE = ROOT / "rtl" / "jw_rxdsp_pkg.sv"

PERIOD_NS = 10
UNIT_LANES = 16
# Build parameters of the simulation, passed in by the pytest functions below
BUILD_LANES = int(os.environ.get("JW_TEST_LANES", UNIT_LANES))
BUILD_MLSE_EN = int(os.environ.get("JW_TEST_MLSE_EN", 1))
# adc_data to out_data with the MLSE built, which is how long a swap mark is in flight
OUT_LAT = 57
APB_WAIT_LIMIT = OUT_LAT + 8
TEST_TIMEOUT_US = 400

# Register map as the interface document gives it: name, offset, type, field resets
CONTROL_REGS = [
    ("ID", 0x000, "RO", None),
    ("BUILD", 0x004, "RO", None),
    ("LANES", 0x008, "RO", None),
    ("SCRATCH", 0x00C, "RW", {}),
    ("IRQ_STATUS", 0x010, "W1C", {}),
    ("IRQ_ENABLE", 0x014, "RW", {}),
    ("STATUS", 0x018, "RO", {}),
    ("SWAP", 0x020, "CMD", {}),
    ("EST_CTRL", 0x040, "RW", {}),
    ("AGC_CTRL", 0x044, "RW", {"HOLD_SAT": 1, "WINDOW": 4, "STEP": 1}),
    ("AGC_TARGET", 0x048, "RW", {"TARGET": 32, "TOLERANCE": 2}),
    ("AGC_CODE", 0x04C, "LIVE", {"CODE": 32}),
    ("BL_CTRL", 0x050, "RW", {"HOLD_SAT": 1, "SHIFT": 4}),
    ("BL_VALUE", 0x054, "RO", {}),
    ("ADC_SAT_CNT", 0x058, "CNT", {}),
    ("FFE_SAT_CNT", 0x05C, "CNT", {}),
    ("ERR_SAT_CNT", 0x060, "CNT", {}),
    ("EST_OFFSET_CFG", 0x068, "RW", {}),
    ("EST_GAIN_CFG", 0x06C, "RW", {}),
    ("EST_SKEW_CFG", 0x070, "RW", {"DEC": 6}),
    ("AGC_OVERLOAD", 0x074, "RW", {"RUN": 2048}),
    ("ALPHA", 0x21C, "RW", {}),
    ("TAU", 0x220, "RW", {}),
    ("THR_MODE", 0x224, "RW", {}),
    ("ADAPT_CTRL", 0x300, "RW", {"STEP_SHIFT": 10, "DECIM_SHIFT": 2}),
    ("ADAPT_FREEZE", 0x304, "RW", {}),
    ("ADAPT_LANES", 0x308, "RW", {}),
    ("ADAPT_ANCHOR", 0x30C, "RW", {"MAIN": 128}),
    ("LEVEL_MEAN", 0x310, "RW", {}),
    ("LEVEL_CTRL", 0x314, "RW", {"LEVEL_SHIFT": 8, "ALPHA_SHIFT": 10, "ALPHA_MAX": 48}),
    ("LEVEL_LANES", 0x318, "RW", {}),
    ("LEVEL_UPD_CNT", 0x31C, "CNT", {}),
    ("ALPHA_SEARCH", 0x320, "RW", {"ENABLE": 1, "LAG_BIAS": 0 if BUILD_MLSE_EN else 6, "REVERSALS": 4,
                                   "START_WORDS": 512}),
    ("ALPHA_SEARCH_TIME", 0x324, "RW", {"BLOCK": 139, "SETTLE": 32}),
    ("ALPHA_SEARCH_STATUS", 0x328, "RO", {}),
    ("CDR_CTRL", 0x400, "RW", {}),
    ("CDR_GAIN", 0x404, "RW", {"KP_SHIFT": 0, "KI_SHIFT": 8, "ACQ_KI_SHIFT": 7}),
    ("CDR_TR_MIN", 0x408, "RW", {"VALUE": 16}),
    ("CDR_FREQ_LIMIT", 0x40C, "RW", {"VALUE": 0x042000}),
    ("CDR_FD_CTRL", 0x410, "RW", {"M_SHIFT": 1, "LAST_GEAR": 4, "WINDOW": 4, "MEAN_SHIFT": 3, "GAIN": 9,
                                  "SHIFT": 4}),
    ("CDR_FD_TURN", 0x414, "RW", {"HYST": 384, "GEAR_TURNS": 4, "CAPTURE_COUNT": 3}),
    ("LOCK_CTRL", 0x418, "RW", {"WINDOW": 7, "LOCK_COUNT": 3, "LOSS_COUNT": 4, "CLIP_SHIFT": 12}),
    ("LOCK_MIN_WORDS", 0x41C, "RW", {"VALUE": 64}),
    ("LOCK_FREQ_THR", 0x424, "RW", {"VALUE": 8192}),
    ("LOCK_E_THR", 0x428, "RW", {"VALUE": 12}),
    ("LOCK_E_MAX", 0x42C, "RW", {"VALUE": 512}),
    ("CDR_FREQ", 0x430, "RO", {}),
    ("CDR_PHASE", 0x434, "RO", {}),
    ("CDR_FD_CAPTURE", 0x438, "RW", {"Q_FRAC": 7, "SLEW_CYCLES": 11, "Q_FLOOR": 125}),
    ("CDR_ACQ", 0x43C, "RW", {"FORM_COUNT": 2, "CAPTURE_TIMEOUT": 32, "RELOCK_TIMEOUT": 96}),
    ("CDR_FD_STATUS", 0x440, "RO", {}),
    ("OUT_CTRL", 0x500, "RW", {}),
    ("PRBS_ERR_CNT", 0x504, "CNT", {}),
    ("PRBS_LOS_CNT", 0x508, "CNT", {}),
    ("PRBS_LOS_THR", 0x50C, "RW", {"VALUE": 32}),
]

# Arrays: name, base, count, type
ARRAY_REGS = [
    ("TAP_SHADOW", 0x100, 24, "RW"),
    ("TAP_ACTIVE", 0x180, 24, "RO"),
    ("LEVEL", 0x200, 4, "RW"),
    ("TOFF", 0x210, 3, "RW"),
    ("OFFSET", 0x2000, None, "LANE"),
    ("GAIN", 0x2800, None, "LANE"),
    ("SKEW", 0x3000, None, "LANE"),
]
THR_ACTIVE_BASE = 0x280

# Fields: register -> field -> (lsb, width)
FIELDS = {
    "BUILD": {"MLSE_EN": (0, 1), "MON_EN": (1, 1), "MLSE_WARM": (8, 8), "MLSE_LOOK": (16, 8)},
    "LANES": {"COUNT": (0, 16)},
    "SCRATCH": {"VALUE": (0, 32)},
    "IRQ_STATUS": {"LOCK_LOST": (0, 1), "FREQ_LIMIT": (1, 1), "PRBS_LOS": (2, 1), "AGC_OVERLOAD": (3, 1)},
    "IRQ_ENABLE": {"LOCK_LOST": (0, 1), "FREQ_LIMIT": (1, 1), "PRBS_LOS": (2, 1), "AGC_OVERLOAD": (3, 1)},
    "STATUS": {"CDR_LOCK": (0, 1), "CAPTURED": (1, 1), "FREQ_LIMIT": (2, 1), "PRBS_SYNC": (3, 1),
               "TRACKING": (4, 1)},
    "SWAP": {"TAP": (0, 1), "THR": (1, 1)},
    "EST_CTRL": {"OFFSET_EN": (0, 1), "GAIN_EN": (1, 1), "SKEW_EN": (2, 1),
                 "OFFSET_FREEZE": (4, 1), "GAIN_FREEZE": (5, 1), "SKEW_FREEZE": (6, 1)},
    "EST_OFFSET_CFG": {"STEP": (0, 3), "DEC": (8, 4)},
    "EST_GAIN_CFG": {"STEP": (0, 3), "DEC": (8, 4)},
    "EST_SKEW_CFG": {"STEP": (0, 3), "DEC": (8, 4)},
    "AGC_CTRL": {"ENABLE": (0, 1), "FREEZE": (1, 1), "HOLD_SAT": (2, 1), "WINDOW": (4, 4),
                 "STEP": (8, 3)},
    "AGC_TARGET": {"TARGET": (0, 6), "TOLERANCE": (8, 6)},
    "AGC_CODE": {"CODE": (0, 6)},
    "AGC_OVERLOAD": {"RUN": (0, 16)},
    "BL_CTRL": {"ENABLE": (0, 1), "FREEZE": (1, 1), "HOLD_SAT": (2, 1), "SHIFT": (4, 4)},
    "BL_VALUE": {"VALUE": (0, 20)},
    "ADC_SAT_CNT": {"VALUE": (0, 32)},
    "FFE_SAT_CNT": {"VALUE": (0, 32)},
    "ERR_SAT_CNT": {"VALUE": (0, 32)},
    "TAP_SHADOW": {"VALUE": (0, 9)},
    "TAP_ACTIVE": {"VALUE": (0, 9)},
    "LEVEL": {"VALUE": (0, 8)},
    "TOFF": {"VALUE": (0, 8)},
    "ALPHA": {"VALUE": (0, 6)},
    "TAU": {"VALUE": (0, 8)},
    "THR_MODE": {"MANUAL": (0, 1)},
    "ADAPT_CTRL": {"FFE_EN": (0, 1), "LEVEL_EN": (1, 1), "ALPHA_EN": (2, 1),
                   "STEP_SHIFT": (8, 4), "DECIM_SHIFT": (12, 4), "LEAK_SHIFT": (16, 8)},
    "ADAPT_FREEZE": {"TAPS": (0, 24)},
    "ADAPT_LANES": {"FIRST": (0, 8), "STRIDE": (8, 8)},
    "ADAPT_ANCHOR": {"MAIN": (0, 9)},
    "LEVEL_MEAN": {"VALUE": (0, 8)},
    "LEVEL_CTRL": {"LEVEL_SHIFT": (0, 4), "ALPHA_SHIFT": (4, 4), "DEC_SHIFT": (8, 3),
                   "LEVEL_FREEZE": (16, 1), "ALPHA_FREEZE": (17, 1), "ALPHA_MAX": (24, 6)},
    "LEVEL_LANES": {"FIRST": (0, 8), "STRIDE": (8, 8)},
    "LEVEL_UPD_CNT": {"VALUE": (0, 32)},
    "ALPHA_SEARCH": {"ENABLE": (0, 1), "LAG_BIAS": (4, 4), "REVERSALS": (8, 4), "START_WORDS": (16, 16)},
    "ALPHA_SEARCH_TIME": {"BLOCK": (0, 16), "SETTLE": (16, 16)},
    "ALPHA_SEARCH_STATUS": {"CENTRE": (0, 6), "STATE": (8, 2), "REVERSALS": (12, 4), "BLOCKS": (16, 16)},
    "CDR_CTRL": {"ENABLE": (0, 1), "ACQ_ENABLE": (1, 1), "HOLD_SAT": (2, 1)},
    "CDR_GAIN": {"KP_SHIFT": (0, 5), "KI_SHIFT": (8, 5), "ACQ_KI_SHIFT": (16, 5), "ACQ_KP_SHIFT": (21, 3),
                 "ACQ_KP_GAIN": (24, 3), "KP_GAIN": (28, 3)},
    "CDR_TR_MIN": {"VALUE": (0, 8)},
    "CDR_FREQ_LIMIT": {"VALUE": (0, 23)},
    "CDR_FD_CTRL": {"M_SHIFT": (0, 3), "LAST_GEAR": (4, 3), "WINDOW": (8, 4), "MEAN_SHIFT": (12, 3),
                    "GAIN": (16, 5), "SHIFT": (24, 4)},
    "CDR_FD_TURN": {"HYST": (0, 16), "GEAR_TURNS": (16, 4), "CAPTURE_COUNT": (24, 4)},
    "LOCK_CTRL": {"WINDOW": (0, 5), "LOCK_COUNT": (8, 8), "LOSS_COUNT": (16, 8), "CLIP_SHIFT": (24, 5)},
    "LOCK_MIN_WORDS": {"VALUE": (0, 16)},
    "LOCK_FREQ_THR": {"VALUE": (0, 24)},
    "LOCK_E_THR": {"VALUE": (0, 7)},
    "LOCK_E_MAX": {"VALUE": (0, 24)},
    "CDR_FREQ": {"VALUE": (0, 24)},
    "CDR_PHASE": {"FRAC": (0, 16), "CODE": (16, 7)},
    "CDR_FD_CAPTURE": {"Q_FRAC": (0, 4), "SLEW_CYCLES": (8, 4), "Q_FLOOR": (16, 8)},
    "CDR_FD_STATUS": {"GEAR": (0, 3), "RUNNING": (8, 1), "SLEWING": (9, 1)},
    "CDR_ACQ": {"FORM_COUNT": (0, 8), "CAPTURE_TIMEOUT": (8, 8), "RELOCK_TIMEOUT": (16, 8)},
    "OUT_CTRL": {"PRECODE_EN": (0, 1), "PRBS_GEN_EN": (1, 1), "PRBS_CHK_EN": (2, 1)},
    "PRBS_ERR_CNT": {"VALUE": (0, 32)},
    "PRBS_LOS_CNT": {"VALUE": (0, 32)},
    "PRBS_LOS_THR": {"VALUE": (0, 9)},
    "OFFSET": {"VALUE": (0, 7)},
    "GAIN": {"VALUE": (0, 9)},
    "SKEW": {"VALUE": (0, 8)},
}

# Configuration fields driven by each register field
CFG_MAP = {
    ("AGC_CTRL", "ENABLE"): "agc_enable",
    ("AGC_CTRL", "FREEZE"): "agc_freeze",
    ("AGC_CTRL", "HOLD_SAT"): "agc_hold_sat",
    ("AGC_CTRL", "WINDOW"): "agc_window",
    ("AGC_CTRL", "STEP"): "agc_step",
    ("AGC_TARGET", "TARGET"): "agc_target",
    ("AGC_TARGET", "TOLERANCE"): "agc_tolerance",
    ("AGC_OVERLOAD", "RUN"): "agc_overload_run",
    ("BL_CTRL", "ENABLE"): "bl_enable",
    ("BL_CTRL", "FREEZE"): "bl_freeze",
    ("BL_CTRL", "HOLD_SAT"): "bl_hold_sat",
    ("BL_CTRL", "SHIFT"): "bl_shift",
    ("CDR_CTRL", "ENABLE"): "cdr_enable",
    ("CDR_CTRL", "ACQ_ENABLE"): "cdr_acq_enable",
    ("CDR_CTRL", "HOLD_SAT"): "cdr_hold_sat",
    ("CDR_GAIN", "KP_SHIFT"): "cdr_kp_shift",
    ("CDR_GAIN", "KI_SHIFT"): "cdr_ki_shift",
    ("CDR_GAIN", "ACQ_KI_SHIFT"): "cdr_acq_ki_shift",
    ("CDR_GAIN", "ACQ_KP_GAIN"): "cdr_acq_kp_gain",
    ("CDR_GAIN", "ACQ_KP_SHIFT"): "cdr_acq_kp_shift",
    ("CDR_GAIN", "KP_GAIN"): "cdr_kp_gain",
    ("CDR_TR_MIN", "VALUE"): "cdr_tr_min",
    ("CDR_FREQ_LIMIT", "VALUE"): "cdr_freq_limit",
    ("CDR_FD_CTRL", "M_SHIFT"): "fd_m_shift",
    ("CDR_FD_CTRL", "LAST_GEAR"): "fd_last_gear",
    ("CDR_FD_CTRL", "WINDOW"): "fd_window",
    ("CDR_FD_CTRL", "MEAN_SHIFT"): "fd_mean_shift",
    ("CDR_FD_CTRL", "GAIN"): "fd_gain",
    ("CDR_FD_CTRL", "SHIFT"): "fd_shift",
    ("CDR_FD_TURN", "HYST"): "fd_hyst",
    ("CDR_FD_TURN", "GEAR_TURNS"): "fd_gear_turns",
    ("CDR_FD_TURN", "CAPTURE_COUNT"): "fd_capture_count",
    ("LOCK_CTRL", "WINDOW"): "lock_window",
    ("LOCK_CTRL", "LOCK_COUNT"): "lock_count",
    ("LOCK_CTRL", "LOSS_COUNT"): "loss_count",
    ("LOCK_CTRL", "CLIP_SHIFT"): "lock_clip_shift",
    ("LOCK_MIN_WORDS", "VALUE"): "lock_min_words",
    ("CDR_FD_CAPTURE", "Q_FRAC"): "fd_q_frac",
    ("CDR_FD_CAPTURE", "SLEW_CYCLES"): "fd_slew_cycles",
    ("CDR_FD_CAPTURE", "Q_FLOOR"): "fd_q_floor",
    ("CDR_ACQ", "FORM_COUNT"): "form_count",
    ("CDR_ACQ", "CAPTURE_TIMEOUT"): "capture_timeout",
    ("CDR_ACQ", "RELOCK_TIMEOUT"): "relock_timeout",
    ("LOCK_FREQ_THR", "VALUE"): "lock_freq_thr",
    ("LOCK_E_THR", "VALUE"): "lock_e_thr",
    ("LOCK_E_MAX", "VALUE"): "lock_e_max",
    ("OUT_CTRL", "PRECODE_EN"): "precode_enable",
    ("OUT_CTRL", "PRBS_GEN_EN"): "prbs_gen_enable",
    ("OUT_CTRL", "PRBS_CHK_EN"): "prbs_chk_enable",
    ("PRBS_LOS_THR", "VALUE"): "prbs_los_thr",
}

# Level configuration fields driven by each register field
LEVEL_CFG_MAP = {
    ("ADAPT_CTRL", "LEVEL_EN"): "level_enable",
    ("ADAPT_CTRL", "ALPHA_EN"): "alpha_enable",
    ("LEVEL_CTRL", "LEVEL_FREEZE"): "level_freeze",
    ("LEVEL_CTRL", "ALPHA_FREEZE"): "alpha_freeze",
    ("LEVEL_CTRL", "LEVEL_SHIFT"): "level_shift",
    ("LEVEL_CTRL", "ALPHA_SHIFT"): "alpha_shift",
    ("LEVEL_CTRL", "DEC_SHIFT"): "dec_shift",
    ("LEVEL_CTRL", "ALPHA_MAX"): "alpha_max",
    ("ALPHA_SEARCH", "ENABLE"): "search_enable",
    ("ALPHA_SEARCH", "LAG_BIAS"): "lag_bias",
    ("ALPHA_SEARCH", "REVERSALS"): "reversals",
    ("ALPHA_SEARCH", "START_WORDS"): "start_words",
    ("ALPHA_SEARCH_TIME", "BLOCK"): "block_words",
    ("ALPHA_SEARCH_TIME", "SETTLE"): "settle_words",
}

COUNTER_COMMANDS = {
    "ADC_SAT_CNT": ("clear_adc_sat", "adc_sat_count"),
    "FFE_SAT_CNT": ("clear_ffe_sat", "ffe_sat_count"),
    "ERR_SAT_CNT": ("clear_err_sat", "err_sat_count"),
    "PRBS_ERR_CNT": ("clear_prbs_err", "prbs_err_count"),
    "PRBS_LOS_CNT": ("clear_prbs_los", "prbs_los_count"),
    "LEVEL_UPD_CNT": ("clear_level_upd", "level_upd_count"),
}

DEFAULT_LEVELS = [-48, -16, 16, 48]
MAIN_TAP = 4
TAP_ONE = 128
N_TAPS = 24
LANE_RESET = {"OFFSET": 0, "GAIN": 256, "SKEW": 0}
LANE_SEL = {"OFFSET": 0, "GAIN": 1, "SKEW": 2}
LANE_SIGNED = {"OFFSET": True, "GAIN": False, "SKEW": True}


def field_mask(reg):
    mask = 0
    for lsb, width in FIELDS[reg].values():
        mask |= ((1 << width) - 1) << lsb
    return mask


def pack_fields(reg, values):
    word = 0
    for name, value in values.items():
        lsb, width = FIELDS[reg][name]
        word |= (value & ((1 << width) - 1)) << lsb
    return word


def sign_extend(value, width, to=32):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value & ((1 << to) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def strobe_merge(old, data, strobe):
    merged = 0
    for byte in range(4):
        source = data if (strobe >> byte) & 1 else old
        merged |= source & (0xFF << (8 * byte))
    return merged


# Package and header readers

def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


class Layout:
    """Bit layout of a packed type read from the package."""

    def __init__(self, fields):
        self.fields = {}
        position = sum(width for _, width, _, _ in fields)
        self.width = position
        for name, width, element, signed in fields:
            position -= width
            self.fields[name] = (position, width, element, signed)

    def get(self, word, name, index=None):
        lsb, width, element, signed = self.fields[name]
        if index is not None:
            lsb, width = lsb + index * element, element
        value = (word >> lsb) & ((1 << width) - 1)
        return to_signed(value, width) if signed else value

    def put(self, word, name, value, index=None):
        lsb, width, element, _ = self.fields[name]
        if index is not None:
            lsb, width = lsb + index * element, element
        mask = ((1 << width) - 1) << lsb
        return (word & ~mask) | ((value << lsb) & mask)


class Package:
    """Widths and packed layouts of jw_rxdsp_pkg."""

    def __init__(self, path):
        text = _strip_comments(path.read_text())
        self.consts = {}
        for match in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
            self.consts[match.group(1)] = self._eval(match.group(2))
        self.types = {"logic": (1, 1, False)}
        self.layouts = {}
        for match in re.finditer(r"typedef\s+([^;{]+?)\s+(\w+)\s*;", text):
            width, element, signed = self._member_width(match.group(1).strip())
            self.types[match.group(2)] = (width, element, signed)
        for match in re.finditer(r"typedef\s+enum\s+([^{]+?)\s*\{[^}]*\}\s*(\w+)\s*;", text):
            self.types[match.group(2)] = self._member_width(match.group(1).strip())
        for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
            fields = []
            for member in match.group(1).split(";"):
                member = member.strip()
                if not member:
                    continue
                declaration, name = member.rsplit(None, 1)
                width, element, signed = self._member_width(declaration)
                fields.append((name, width, element, signed))
            layout = Layout(fields)
            self.layouts[match.group(2)] = layout
            self.types[match.group(2)] = (layout.width, layout.width, False)

    def _eval(self, expression):
        expression = expression.replace("/", "//")
        # Write a conditional of the form ((a > b) ? c : d) the Python way
        expression = re.sub(r"\(\s*\(([^()]+)\)\s*\?\s*([^():]+?)\s*:\s*([^()]+?)\s*\)",
                            r"((\2) if (\1) else (\3))", expression)
        return int(eval(expression, {"__builtins__": {}}, dict(self.consts)))

    def _member_width(self, declaration):
        match = re.fullmatch(r"(\w+)(\s+signed)?\s*((?:\[[^\]]+\]\s*)*)", declaration)
        base, signed, dims = match.group(1), bool(match.group(2)), match.group(3)
        width, _, base_signed = self.types[base]
        ranges = re.findall(r"\[([^:\]]+):([^\]]+)\]", dims)
        if base == "logic":
            count = 1
            for high, low in ranges:
                count *= abs(self._eval(high) - self._eval(low)) + 1
            return count, 1, signed
        count = 1
        for high, low in ranges:
            count *= abs(self._eval(high) - self._eval(low)) + 1
        return width * count, width, base_signed or signed


class Header:
    """Offsets and fields read from the software header."""

    def __init__(self, path):
        self.values = {}
        self.macros = {}
        for line in path.read_text().splitlines():
            match = re.match(r"#define\s+(JW_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", line)
            if match:
                self.values[match.group(1)] = int(match.group(2), 0)
                continue
            match = re.match(r"#define\s+(JW_\w+)\((\w+)\)\s+(.+)$", line)
            if match:
                self.macros[match.group(1)] = (match.group(2), match.group(3))

    def __getitem__(self, name):
        return self.values[name]

    def call(self, name, argument):
        parameter, body = self.macros[name]
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
        body = re.sub(rf"\b{parameter}\b", str(argument), body)
        body = re.sub(r"\bJW_\w+\b", lambda m: str(self.values[m.group(0)]), body)
        return int(eval(body, {"__builtins__": {}}, {}))

    def reg(self, name, index=None):
        if index is None:
            return self.values[f"JW_REG_{name}"]
        return self.call(f"JW_REG_{name}", index)


PKG = Package(PACKAGE)
HDR = Header(HEADER)
CFG = PKG.layouts["jw_cfg_t"]
LEVEL_CFG = PKG.layouts["jw_level_cfg_t"]
SEARCH_STATUS = PKG.layouts["jw_search_status_t"]
STATUS = PKG.layouts["jw_status_t"]
CMD = PKG.layouts["jw_cmd_t"]
THR = PKG.layouts["jw_thr_bank_t"]
TAP_W = PKG.consts["TAP_W"]


def taps_word(taps):
    word = 0
    for k, tap in enumerate(taps):
        word |= (tap & ((1 << TAP_W) - 1)) << (TAP_W * k)
    return word


def taps_list(word):
    return [to_signed(word >> (TAP_W * k), TAP_W) for k in range(N_TAPS)]


def thr_word(bank):
    word = 0
    for a, level in enumerate(bank["level"]):
        word = THR.put(word, "level", level, a)
    for j, offset in enumerate(bank["toff"]):
        word = THR.put(word, "thr_offset", offset, j)
    word = THR.put(word, "alpha", bank["alpha"])
    word = THR.put(word, "tau", bank["tau"])
    return THR.put(word, "thr_manual", bank["manual"])


def thr_bank(word):
    return {
        "level": [THR.get(word, "level", a) for a in range(4)],
        "toff": [THR.get(word, "thr_offset", j) for j in range(3)],
        "alpha": THR.get(word, "alpha"),
        "tau": THR.get(word, "tau"),
        "manual": THR.get(word, "thr_manual"),
    }


DEFAULT_TAPS = [TAP_ONE if k == MAIN_TAP else 0 for k in range(N_TAPS)]
DEFAULT_BANK = {"level": list(DEFAULT_LEVELS), "toff": [0, 0, 0], "alpha": 0, "tau": 0,
                "manual": 0}


def random_taps(rng):
    return [rng.randint(-256, 255) for _ in range(N_TAPS)]


def random_bank(rng):
    return {"level": [rng.randint(-128, 127) for _ in range(4)],
            "toff": [rng.randint(-128, 127) for _ in range(3)],
            "alpha": rng.randint(0, 63), "tau": rng.randint(-128, 127),
            "manual": rng.randint(0, 1)}


def thr_bank_offsets(base):
    """(offset, field, index, width) of each word of a threshold bank."""
    words = [(base + 4 * a, "level", a, 8) for a in range(4)]
    words += [(base + 0x10 + 4 * j, "toff", j, 8) for j in range(3)]
    words += [(base + 0x1C, "alpha", None, 6), (base + 0x20, "tau", None, 8),
              (base + 0x24, "manual", None, 1)]
    return words


# RegisterBench

class Transfer:
    def __init__(self, first, done, rdata, error):
        self.first = first
        self.done = done
        self.rdata = rdata
        self.error = error

    @property
    def waits(self):
        return self.done - self.first


class RegisterBench:
    """Clock, APB master, fake lane responder and fake swap path around jw_apb_regs."""

    def __init__(self, dut, seed, lanes=BUILD_LANES):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = lanes
        self.log = {}
        self.swap_done_pending = {"tap": set(), "thr": set()}
        self.lane_reply = {}
        self.lane_mem = {}
        self.status = 0
        self.auto_done = True
        self.errors = []
        self.clock_start = 0
        self._reset_lane_mem()

    def _reset_lane_mem(self):
        self.lane_mem = {name: [value] * self.lanes for name, value in LANE_RESET.items()}

    def cycle(self):
        return int((get_sim_time("ns") - self.clock_start) // PERIOD_NS)

    async def start(self):
        dut = self.dut
        dut.rst_apb_n.value = 0
        dut.apb_released_i.value = 0
        dut.rst_dp_n.value = 0
        dut.dp_released_i.value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.tap_swap_done_i.value = 0
        dut.restore_i.value = 0
        dut.thr_swap_done_i.value = 0
        dut.thr_update_i.value = 0
        dut.lane_rdata_i.value = 0
        dut.tap_active_i.value = taps_word(DEFAULT_TAPS)
        dut.thr_active_i.value = thr_word(DEFAULT_BANK)
        self.set_status(agc_code=32)
        # Settle the resets and their copies before the first edge. The checkers sample the
        # random start values there, and the bench drives the two as separate ports.
        await Timer(1, unit="ns")
        self.clock_start = get_sim_time("ns")
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._fake_datapath())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_apb_n.value = 1
        dut.apb_released_i.value = 1
        dut.rst_dp_n.value = 1
        dut.dp_released_i.value = 1
        self.reset_end = self.cycle()
        dut._log.info("reset released, first cycle %d", self.reset_end)

    def set_status(self, **fields):
        for name, value in fields.items():
            self.status = STATUS.put(self.status, name, value)
        self.dut.status_i.value = self.status

    async def _fake_datapath(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            now = self.cycle()
            if self.auto_done:
                for bank in ("tap", "thr"):
                    done = getattr(dut, f"{bank}_swap_done_i")
                    done.value = int(now in self.swap_done_pending[bank])
                    self.swap_done_pending[bank].discard(now)
            reply = self.lane_reply.pop(now, None)
            dut.lane_rdata_i.value = reply if reply is not None else self.rng.getrandbits(9)

            await FallingEdge(dut.clk)
            sample = {
                "pready": int(dut.pready.value),
                "pslverr": int(dut.pslverr.value),
                "prdata": int(dut.prdata.value),
                "psel": int(dut.psel.value),
                "penable": int(dut.penable.value),
                "pwrite": int(dut.pwrite.value),
                "tap_swap": int(dut.tap_swap_o.value),
                "thr_swap": int(dut.thr_swap_o.value),
                "lane_rd": int(dut.lane_rd_o.value),
                "lane_wr": int(dut.lane_wr_o.value),
                "lane_sel": int(dut.lane_sel_o.value),
                "lane_index": int(dut.lane_index_o.value),
                "lane_wdata": int(dut.lane_wdata_o.value),
                "cmd": int(dut.cmd_o.value),
                "irq": int(dut.irq_o.value),
                "rst_apb_n": int(dut.rst_apb_n.value),
                "rst_dp_n": int(dut.rst_dp_n.value),
                "tap_done": int(dut.tap_swap_done_i.value),
                "thr_done": int(dut.thr_swap_done_i.value),
                "tap_stage": dut.tap_stage_o.value.to_unsigned(),
                "thr_stage": dut.thr_stage_o.value.to_unsigned(),
            }
            self.log[now] = sample

            # Check the response rules every cycle
            if not sample["rst_apb_n"] and sample["pready"]:
                self.errors.append(f"cycle {now}: PREADY during rst_apb_n")
            if sample["pslverr"] and not sample["pready"]:
                self.errors.append(f"cycle {now}: PSLVERR without PREADY")
            completing_read = sample["psel"] and sample["penable"] and sample["pready"] \
                and not sample["pwrite"]
            if sample["prdata"] and not completing_read:
                self.errors.append(f"cycle {now}: PRDATA not zero outside a completing read")

            # Answer lane reads two cycles later and apply lane writes at the end of the cycle
            names = list(LANE_SEL)
            if sample["lane_rd"]:
                sel, index = sample["lane_sel"], sample["lane_index"]
                value = self.lane_mem[names[sel]][index] if sel < 3 and index < self.lanes else 0
                self.lane_reply[now + 2] = value
            if sample["lane_wr"] and sample["rst_dp_n"]:
                sel, index = sample["lane_sel"], sample["lane_index"]
                self.lane_mem[names[sel]][index] = sample["lane_wdata"]
            if not sample["rst_dp_n"]:
                self._reset_lane_mem()

            # Return swap marks after the output latency, and drop them in a data-path reset
            if sample["rst_dp_n"]:
                if sample["tap_swap"]:
                    self.swap_done_pending["tap"].add(now + OUT_LAT)
                if sample["thr_swap"]:
                    self.swap_done_pending["thr"].add(now + OUT_LAT)
            else:
                self.swap_done_pending["tap"].clear()
                self.swap_done_pending["thr"].clear()

    def check_clean(self):
        assert not self.errors, "; ".join(self.errors[:5])

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, cycle):
        while self.cycle() < cycle:
            await RisingEdge(self.dut.clk)

    async def transfer(self, addr, write, data=0, strobe=0xF, wait_limit=APB_WAIT_LIMIT):
        """Run one APB transfer, setup phase in the current cycle, and return its timing."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data if write else self.rng.getrandbits(32)
        dut.pstrb.value = strobe if write else 0
        dut.pprot.value = self.rng.getrandbits(3)
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        first = self.cycle()
        while True:
            await FallingEdge(dut.clk)
            ready = int(dut.pready.value)
            if ready:
                result = Transfer(first, self.cycle(), int(dut.prdata.value),
                                  int(dut.pslverr.value))
            await RisingEdge(dut.clk)
            if ready:
                break
            assert self.cycle() - first <= wait_limit, f"no PREADY for 0x{addr:04x}"
        dut.psel.value = 0
        dut.penable.value = 0
        return result

    async def write(self, addr, data, strobe=0xF, error=0):
        result = await self.transfer(addr, True, data, strobe)
        assert result.error == error, f"write 0x{addr:04x}: PSLVERR {result.error}"
        return result

    async def read(self, addr, error=0):
        result = await self.transfer(addr, False)
        assert result.error == error, f"read 0x{addr:04x}: PSLVERR {result.error}"
        if error:
            assert result.rdata == 0, f"errored read 0x{addr:04x} returned data"
        return result

    async def read_value(self, addr):
        return (await self.read(addr)).rdata

    # Read flop outputs after this cycle's edge has settled
    async def cfg(self):
        await ReadWrite()
        return self.dut.cfg_o.value.to_unsigned()

    async def tap_stage(self):
        await ReadWrite()
        return taps_list(self.dut.tap_stage_o.value.to_unsigned())

    async def thr_stage(self):
        await ReadWrite()
        return thr_bank(self.dut.thr_stage_o.value.to_unsigned())

    async def wait_idle(self):
        """Wait until no swap mark is in flight."""
        for _ in range(2 * OUT_LAT):
            if await self.read_value(HDR.reg("SWAP")) == 0:
                return
        raise AssertionError("swap marks never returned")

    async def write_taps(self, taps):
        for k, tap in enumerate(taps):
            await self.write(HDR.reg("TAP_SHADOW", k), tap & 0x1FF)

    async def write_bank(self, bank):
        for offset, name, index, width in thr_bank_offsets(HDR.reg("LEVEL_BASE")):
            value = bank[name][index] if index is not None else bank[name]
            await self.write(offset, value & ((1 << width) - 1))

    async def pulse_reset(self, name, cycles=3):
        """Assert a synchronized reset right after a clock edge and release it the same way."""
        drive_reset(self.dut, name, 0)
        await self.cycles(cycles)
        drive_reset(self.dut, name, 1)
        return self.cycle()

    def events(self, key, start, end):
        return [c for c in range(start, end) if self.log.get(c, {}).get(key)]


# The synchronizer gives every reset a data copy from its own flop, and the two are always equal
RELEASED = {"rst_apb_n": "apb_released_i", "rst_dp_n": "dp_released_i"}


def drive_reset(dut, name, value):
    getattr(dut, name).value = value
    getattr(dut, RELEASED[name]).value = value


async def start_tb(dut, seed):
    tb = RegisterBench(dut, seed)
    await tb.start()
    return tb


def control_reset_value(name, tb):
    _, _, kind, resets = next(r for r in CONTROL_REGS if r[0] == name)
    if name == "ID":
        return 0x4A570001
    if name == "BUILD":
        return pack_fields("BUILD", {"MLSE_EN": BUILD_MLSE_EN,
                                     "MON_EN": 0,
                                     "MLSE_WARM": PKG.consts["MLSE_WARM"],
                                     "MLSE_LOOK": PKG.consts["MLSE_LOOK"]})
    if name == "LANES":
        return tb.lanes
    return pack_fields(name, resets)


# Tests

SYNC_TOP = os.environ.get("COCOTB_TOPLEVEL", "") == "jw_reset_sync"


def register_test(function):
    return cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us", skip=SYNC_TOP)(function)


@register_test
async def test_header_matches_document(dut):
    """The header carries the documented offsets and fields."""
    tb = await start_tb(dut, 1)
    for name, offset, _, _ in CONTROL_REGS:
        assert HDR.reg(name) == offset, f"header offset of {name}"
    for name, base, count, _ in ARRAY_REGS:
        assert HDR[f"JW_REG_{name}_BASE"] == base, f"header base of {name}"
        assert HDR[f"JW_REG_{name}_STRIDE"] == 4, f"header stride of {name}"
        if count is not None:
            assert HDR[f"JW_REG_{name}_COUNT"] == count, f"header count of {name}"
        for index in (0, 1, 7):
            assert HDR.reg(name, index) == base + 4 * index
    assert HDR["JW_REG_THR_ACTIVE_BASE"] == THR_ACTIVE_BASE
    assert HDR.call("JW_REG_THR_ACTIVE", HDR.reg("TAU")) == THR_ACTIVE_BASE + 0x20
    assert HDR["JW_ID_VALUE"] == 0x4A570001
    for reg, fields in FIELDS.items():
        for field, (lsb, width) in fields.items():
            assert HDR[f"JW_{reg}_{field}_SHIFT"] == lsb, f"shift of {reg}.{field}"
            assert HDR[f"JW_{reg}_{field}_MASK"] == ((1 << width) - 1) << lsb, \
                f"mask of {reg}.{field}"
    dut._log.info("header: %d offsets and %d fields checked", len(HDR.values),
                  sum(len(f) for f in FIELDS.values()))
    tb.check_clean()


@register_test
async def test_reset_values(dut):
    """Every register reads its documented reset value at the header offset."""
    tb = await start_tb(dut, 2)

    # The release load marks both banks, so SWAP reads both in flight at first
    assert await tb.read_value(HDR.reg("SWAP")) == 0b11
    assert tb.events("tap_swap", tb.reset_end, tb.reset_end + 1) == [tb.reset_end]
    assert tb.events("thr_swap", tb.reset_end, tb.reset_end + 1) == [tb.reset_end]
    assert dut.irq_o.value == 0

    for name, _, kind, _ in CONTROL_REGS:
        if name == "SWAP":
            continue
        value = await tb.read_value(HDR.reg(name))
        expected = control_reset_value(name, tb)
        assert value == expected, f"{name} reads 0x{value:08x}, expected 0x{expected:08x}"
    dut._log.info("control registers read their reset values")

    for k in range(N_TAPS):
        tap = DEFAULT_TAPS[k]
        assert await tb.read_value(HDR.reg("TAP_SHADOW", k)) == tap & 0x1FF
        assert await tb.read_value(HDR.reg("TAP_ACTIVE", k)) == sign_extend(tap, 9)
    for offset, name, index, width in thr_bank_offsets(HDR.reg("LEVEL_BASE")):
        value = DEFAULT_BANK[name][index] if index is not None else DEFAULT_BANK[name]
        assert await tb.read_value(offset) == value & ((1 << width) - 1)
        active = await tb.read_value(HDR.call("JW_REG_THR_ACTIVE", offset))
        expected = value & 0x3F if name == "alpha" else sign_extend(value, width) \
            if name != "manual" else value
        assert active == expected, f"THR_ACTIVE {name}"
    for name in LANE_SEL:
        for lane in (0, tb.lanes - 1):
            assert await tb.read_value(HDR.reg(name, lane)) == LANE_RESET[name]
    dut._log.info("bank and per-lane registers read their reset values")

    cfg = await tb.cfg()
    for (reg, field), cfg_name in CFG_MAP.items():
        expected = (control_reset_value(reg, tb) >> FIELDS[reg][field][0]) & \
            ((1 << FIELDS[reg][field][1]) - 1)
        assert CFG.get(cfg, cfg_name) == expected, f"cfg_o.{cfg_name} after reset"
    assert (await tb.tap_stage()) == DEFAULT_TAPS
    assert (await tb.thr_stage()) == DEFAULT_BANK
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_rw_registers(dut):
    """Read-write registers store their fields and drive the configuration."""
    tb = await start_tb(dut, 3)
    rw = [name for name, _, kind, _ in CONTROL_REGS if kind == "RW"]
    model = {name: control_reset_value(name, tb) for name in rw}

    for name in rw:
        offset, mask = HDR.reg(name), field_mask(name)
        for value in (0xFFFFFFFF, 0x00000000, tb.rng.getrandbits(32)):
            result = await tb.write(offset, value)
            assert result.waits == 0, f"{name} write waited"
            model[name] = value & mask
            assert await tb.read_value(offset) == model[name], f"{name} readback"
        cfg = await tb.cfg()
        for (reg, field), cfg_name in CFG_MAP.items():
            if reg == name:
                lsb, width = FIELDS[reg][field]
                assert CFG.get(cfg, cfg_name) == (model[name] >> lsb) & ((1 << width) - 1), \
                    f"cfg_o.{cfg_name}"
    for name in rw:
        assert await tb.read_value(HDR.reg(name)) == model[name], f"{name} disturbed"
    dut._log.info("%d read-write registers checked", len(rw))

    # The configuration changes at the end of the completing cycle
    before = CFG.get((await tb.cfg()), "cdr_tr_min")
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = HDR.reg("CDR_TR_MIN")
    dut.pwdata.value = before ^ 0x5A
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    assert dut.pready.value == 1
    assert CFG.get((await tb.cfg()), "cdr_tr_min") == before
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    assert CFG.get((await tb.cfg()), "cdr_tr_min") == before ^ 0x5A
    await RisingEdge(dut.clk)

    # Shadow bank words
    taps = random_taps(tb.rng)
    await tb.write_taps(taps)
    for k in range(N_TAPS):
        assert await tb.read_value(HDR.reg("TAP_SHADOW", k)) == taps[k] & 0x1FF
        assert (await tb.write(HDR.reg("TAP_SHADOW", k), 0xFFFFFFFF)).waits == 0
        assert await tb.read_value(HDR.reg("TAP_SHADOW", k)) == 0x1FF
    for offset, name, index, width in thr_bank_offsets(HDR.reg("LEVEL_BASE")):
        await tb.write(offset, 0xFFFFFFFF)
        assert await tb.read_value(offset) == (1 << width) - 1, f"{name} mask"
        value = tb.rng.getrandbits(32)
        await tb.write(offset, value)
        assert await tb.read_value(offset) == value & ((1 << width) - 1), f"{name} value"
    assert (await tb.tap_stage()) == DEFAULT_TAPS, "shadow writes reached the staging copy"
    assert (await tb.thr_stage()) == DEFAULT_BANK, "shadow writes reached the staging copy"
    dut._log.info("shadow banks checked")
    tb.check_clean()


@register_test
async def test_byte_strobes(dut):
    """PSTRB selects bytes, and command registers take unstrobed bytes as zeros."""
    tb = await start_tb(dut, 4)
    await tb.wait_idle()
    scratch = HDR.reg("SCRATCH")
    model = 0
    for strobe in range(16):
        value = tb.rng.getrandbits(32)
        await tb.write(scratch, value, strobe)
        model = strobe_merge(model, value, strobe)
        assert await tb.read_value(scratch) == model, f"SCRATCH strobe {strobe:04b}"

    tap = HDR.reg("TAP_SHADOW", 7)
    await tb.write(tap, 0x000)
    await tb.write(tap, 0x1FF, 0b0001)
    assert await tb.read_value(tap) == 0x0FF
    await tb.write(tap, 0x1FF, 0b0010)
    assert await tb.read_value(tap) == 0x1FF
    await tb.write(tap, 0x000, 0b1101)
    assert await tb.read_value(tap) == 0x100
    level = HDR.reg("LEVEL", 2)
    await tb.write(level, 0x77, 0b1110)
    assert await tb.read_value(level) == DEFAULT_LEVELS[2] & 0xFF
    await tb.write(HDR.reg("CDR_GAIN"), 0x1F1F, 0b0010)
    assert await tb.read_value(HDR.reg("CDR_GAIN")) == 0x00071F00
    dut._log.info("byte writes of storage registers checked")

    # IRQ_STATUS clears only from strobed bytes
    tb.set_status(cdr_lock_lost=1, prbs_sync_lost=1)
    await tb.cycles(1)
    tb.set_status(cdr_lock_lost=0, prbs_sync_lost=0)
    await tb.cycles(1)
    assert await tb.read_value(HDR.reg("IRQ_STATUS")) == 0b101
    await tb.write(HDR.reg("IRQ_STATUS"), 0xFFFFFFFF, 0b1110)
    assert await tb.read_value(HDR.reg("IRQ_STATUS")) == 0b101
    await tb.write(HDR.reg("IRQ_STATUS"), 0b100, 0b0001)
    assert await tb.read_value(HDR.reg("IRQ_STATUS")) == 0b001

    # SWAP without byte 0 requests nothing
    result = await tb.write(HDR.reg("SWAP"), 0b11, 0b1110)
    assert result.waits == 0
    assert not tb.events("tap_swap", result.first, result.done + 1)
    assert not tb.events("thr_swap", result.first, result.done + 1)
    assert await tb.read_value(HDR.reg("SWAP")) == 0

    # AGC_CODE without byte 0 writes nothing, a counter clears on any write
    result = await tb.write(HDR.reg("AGC_CODE"), 0x15, 0b1110)
    assert not CMD.get(tb.log[result.done]["cmd"], "agc_code_write")
    result = await tb.write(HDR.reg("PRBS_ERR_CNT"), 0, 0b0000)
    assert CMD.get(tb.log[result.done]["cmd"], "clear_prbs_err")
    dut._log.info("byte writes of command registers checked")
    tb.check_clean()


async def snapshot(tb):
    """Everything an errored access must leave alone."""
    state = {}
    for name, _, kind, _ in CONTROL_REGS:
        if kind in ("RW", "W1C", "CMD"):
            state[name] = await tb.read_value(HDR.reg(name))
    for k in range(N_TAPS):
        state[f"tap{k}"] = await tb.read_value(HDR.reg("TAP_SHADOW", k))
    for offset, name, index, _ in thr_bank_offsets(HDR.reg("LEVEL_BASE")):
        state[f"{name}{index}"] = await tb.read_value(offset)
    state["cfg"] = await tb.cfg()
    state["tap_stage"] = await tb.tap_stage()
    state["thr_stage"] = await tb.thr_stage()
    state["lanes"] = {name: list(values) for name, values in tb.lane_mem.items()}
    return state


@register_test
async def test_errors(dut):
    """Unmapped addresses and writes to read-only registers give PSLVERR and change nothing."""
    tb = await start_tb(dut, 5)
    await tb.wait_idle()
    await tb.write(HDR.reg("SCRATCH"), 0x12345678)
    await tb.write_taps(random_taps(tb.rng))
    before = await snapshot(tb)

    unmapped = [0x01C, 0x024, 0x03C, 0x078, 0x0FC, 0x160, 0x17C, 0x1E0, 0x228, 0x27C, 0x2A8,
                0x32C, 0x3FC, 0x420, 0x444, 0x4FC, 0x510, 0x600, 0x700, 0x780, 0x7FC, 0x800, 0x1000,
                0x1FFC, 0x3800, 0x3FFC]
    for name in LANE_SEL:
        unmapped += [HDR.reg(name, tb.lanes), HDR.reg(name, 511)]
    read_only = ["ID", "BUILD", "LANES", "STATUS", "BL_VALUE", "CDR_FREQ", "CDR_PHASE", "CDR_FD_STATUS",
                 "ALPHA_SEARCH_STATUS"]
    read_only_offsets = [HDR.reg(name) for name in read_only]
    read_only_offsets += [HDR.reg("TAP_ACTIVE", k) for k in (0, 11, 23)]
    read_only_offsets += [offset for offset, _, _, _ in thr_bank_offsets(THR_ACTIVE_BASE)]

    start = tb.cycle()
    for offset in unmapped:
        result = await tb.write(offset, 0xFFFFFFFF, error=1)
        assert result.waits == 0
        result = await tb.read(offset, error=1)
        assert result.waits == 0
    for offset in read_only_offsets:
        result = await tb.write(offset, 0xFFFFFFFF, error=1)
        assert result.waits == 0
        await tb.read(offset)
    end = tb.cycle()
    dut._log.info("%d unmapped and %d read-only offsets answered PSLVERR", len(unmapped),
                  len(read_only_offsets))

    for key in ("tap_swap", "thr_swap", "lane_rd", "lane_wr", "cmd"):
        assert not tb.events(key, start, end), f"errored access drove {key}"
    assert await snapshot(tb) == before, "errored access changed state"
    tb.check_clean()


@register_test
async def test_back_to_back(dut):
    """Accesses of every kind follow each other with no idle cycle."""
    tb = await start_tb(dut, 6)
    await tb.wait_idle()
    tb.lane_mem["SKEW"][3] = 0x85
    steps = [
        ("w", HDR.reg("SCRATCH"), 0xCAFEF00D, 0, 0),
        ("r", HDR.reg("SCRATCH"), 0xCAFEF00D, 0, 0),
        ("w", HDR.reg("LEVEL", 0), 0x11, 0, 0),
        ("r", HDR.reg("LEVEL", 0), 0x11, 0, 0),
        ("r", HDR.reg("SKEW", 3), sign_extend(0x85, 8), 2, 0),
        ("w", HDR.reg("GAIN", 5), 0x1AB, 0, 0),
        ("r", HDR.reg("GAIN", 5), 0x1AB, 2, 0),
        ("r", 0x700, 0, 0, 1),
        ("w", HDR.reg("ID"), 0, 0, 1),
        ("r", HDR.reg("TAP_ACTIVE", 4), TAP_ONE, 0, 0),
        ("w", HDR.reg("SCRATCH"), 0x0BADBEEF, 0, 0),
        ("r", HDR.reg("SCRATCH"), 0x0BADBEEF, 0, 0),
    ]
    previous = None
    for kind, offset, value, waits, error in steps:
        if kind == "w":
            result = await tb.write(offset, value, error=error)
        else:
            result = await tb.read(offset, error=error)
            assert result.rdata == value, f"read 0x{offset:04x} gave 0x{result.rdata:08x}"
        assert result.waits == waits, f"0x{offset:04x} waited {result.waits}"
        if previous is not None:
            assert result.first == previous.done + 2, "idle cycle between accesses"
        previous = result
    dut._log.info("%d back-to-back accesses checked", len(steps))
    tb.check_clean()


@register_test
async def test_lane_access(dut):
    """Per-lane reads wait two cycles, writes pulse lane_wr_o in the completing cycle."""
    tb = await start_tb(dut, 7)
    await tb.wait_idle()
    widths = {"OFFSET": 7, "GAIN": 9, "SKEW": 8}
    for name in LANE_SEL:
        tb.lane_mem[name] = [tb.rng.getrandbits(widths[name]) for _ in range(tb.lanes)]

    # Reads
    for name in LANE_SEL:
        for lane in range(tb.lanes):
            result = await tb.read(HDR.reg(name, lane))
            raw = tb.lane_mem[name][lane]
            expected = sign_extend(raw, widths[name]) if LANE_SIGNED[name] else raw
            assert result.rdata == expected, f"{name}[{lane}]"
            assert result.waits == 2, f"{name}[{lane}] completed after {result.waits} waits"
            assert tb.events("lane_rd", result.first, result.done + 1) == [result.first]
            sample = tb.log[result.first]
            assert (sample["lane_sel"], sample["lane_index"]) == (LANE_SEL[name], lane)
    dut._log.info("per-lane reads checked")

    # Full writes
    for name in LANE_SEL:
        for lane in (0, 5, tb.lanes - 1):
            value = tb.rng.getrandbits(32)
            result = await tb.write(HDR.reg(name, lane), value)
            assert result.waits == 0
            assert tb.events("lane_wr", result.first, result.done + 1) == [result.done]
            sample = tb.log[result.done]
            assert (sample["lane_sel"], sample["lane_index"]) == (LANE_SEL[name], lane)
            assert sample["lane_wdata"] == value & ((1 << widths[name]) - 1)
            readback = await tb.read_value(HDR.reg(name, lane))
            raw = value & ((1 << widths[name]) - 1)
            assert readback == (sign_extend(raw, widths[name]) if LANE_SIGNED[name] else raw)

    # Byte 0 missing: no write for OFFSET and SKEW
    for name in ("OFFSET", "SKEW"):
        old = tb.lane_mem[name][2]
        result = await tb.write(HDR.reg(name, 2), 0xFFFF, 0b1110)
        assert result.waits == 0
        assert not tb.events("lane_wr", result.first, result.done + 1)
        assert tb.lane_mem[name][2] == old

    # A partial GAIN write reads the lane first and keeps the other byte
    for strobe, data in ((0b0001, 0x0000005A), (0b0010, 0x00000100), (0b0010, 0x00000000)):
        old = tb.lane_mem["GAIN"][9]
        result = await tb.write(HDR.reg("GAIN", 9), data, strobe)
        expected = strobe_merge(old, data, strobe) & 0x1FF
        assert result.waits == 2
        assert tb.events("lane_rd", result.first, result.done + 1) == [result.first]
        assert tb.events("lane_wr", result.first, result.done + 1) == [result.done]
        assert tb.log[result.done]["lane_wdata"] == expected
        assert tb.lane_mem["GAIN"][9] == expected
    result = await tb.write(HDR.reg("GAIN", 9), 0x1FF, 0b1100)
    assert result.waits == 0 and not tb.events("lane_wr", result.first, result.done + 1)
    dut._log.info("per-lane writes checked")

    # Lanes beyond N_LANES answer PSLVERR without a lane read
    for name in LANE_SEL:
        for lane in (tb.lanes, tb.lanes + 1, 511):
            result = await tb.read(HDR.reg(name, lane), error=1)
            assert result.waits == 0
            assert not tb.events("lane_rd", result.first, result.done + 1)
            result = await tb.write(HDR.reg(name, lane), 0x1FF, error=1)
            assert not tb.events("lane_wr", result.first, result.done + 1)
    tb.check_clean()


@register_test
async def test_swap_timing(dut):
    """A swap marks its completing cycle, copies the shadow, and a second one waits."""
    tb = await start_tb(dut, 8)
    await tb.wait_idle()
    swap = HDR.reg("SWAP")

    taps_a = random_taps(tb.rng)
    bank_a = random_bank(tb.rng)
    await tb.write_taps(taps_a)
    await tb.write_bank(bank_a)
    assert (await tb.tap_stage()) == DEFAULT_TAPS

    # Tap swap alone
    result = await tb.write(swap, 0b01)
    c = result.done
    assert result.waits == 0
    assert tb.events("tap_swap", c - 2, c + 2) == [c]
    assert not tb.events("thr_swap", c - 2, c + 2)
    assert taps_list(tb.log[c]["tap_stage"]) == DEFAULT_TAPS, "staging changed before the edge"
    assert (await tb.tap_stage()) == taps_a
    assert (await tb.thr_stage()) == DEFAULT_BANK
    assert await tb.read_value(swap) == 0b01

    # Shadow writes never wait, a second tap swap waits for the mark
    taps_b = random_taps(tb.rng)
    for k, tap in enumerate(taps_b):
        result = await tb.write(HDR.reg("TAP_SHADOW", k), tap & 0x1FF)
        assert result.waits == 0
    assert (await tb.tap_stage()) == taps_a
    result = await tb.write(swap, 0b01)
    assert tb.events("tap_done", c, result.done) == [c + OUT_LAT]
    assert result.done == c + OUT_LAT + 1, f"second swap completed at {result.done - c}"
    assert tb.events("tap_swap", c + 1, result.done + 1) == [result.done]
    assert (await tb.tap_stage()) == taps_b
    dut._log.info("second tap swap waited %d cycles", result.waits)
    c_tap = result.done

    # A threshold swap does not wait for the tap bank
    result = await tb.write(swap, 0b10)
    assert result.waits == 0
    c_thr = result.done
    assert tb.events("thr_swap", c_thr, c_thr + 1) == [c_thr]
    assert (await tb.thr_stage()) == bank_a
    assert await tb.read_value(swap) == 0b11

    # A swap of both banks waits until both are idle and marks one word
    result = await tb.write(swap, 0b11)
    assert result.done == max(c_tap, c_thr) + OUT_LAT + 1
    assert tb.events("tap_swap", c_thr + 1, result.done + 1) == [result.done]
    assert tb.events("thr_swap", c_thr + 1, result.done + 1) == [result.done]

    # Polling SWAP shows the mark clear in the cycle after its return
    c_both = result.done
    while True:
        result = await tb.read(swap)
        if result.rdata == 0:
            break
        assert result.rdata == 0b11
    assert result.done > c_both + OUT_LAT
    assert result.done <= c_both + OUT_LAT + 3

    # The committed copies hold the last swapped sets, not the shadow
    await tb.write_taps(random_taps(tb.rng))
    await tb.write_bank(random_bank(tb.rng))
    await tb.pulse_reset("rst_dp_n")
    await FallingEdge(dut.clk)
    assert int(dut.tap_swap_o.value) and int(dut.thr_swap_o.value)
    await RisingEdge(dut.clk)
    assert (await tb.tap_stage()) == taps_b
    assert (await tb.thr_stage()) == bank_a
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_dp_reset_in_flight(dut):
    """A data-path reset clears the marks in flight and the release load restarts them."""
    tb = await start_tb(dut, 9)
    await tb.wait_idle()
    swap = HDR.reg("SWAP")
    taps_a = random_taps(tb.rng)
    await tb.write_taps(taps_a)
    result = await tb.write(swap, 0b01)
    c = result.done
    await tb.cycles(10)

    # Reset while the mark is in flight
    dut.rst_dp_n.value = 0
    dut.dp_released_i.value = 0
    await tb.cycles(1)
    assert await tb.read_value(swap) == 0, "in-flight bits survived rst_dp_n"
    assert (await tb.tap_stage()) == DEFAULT_TAPS
    assert await tb.read_value(HDR.reg("TAP_SHADOW", 0)) == taps_a[0] & 0x1FF
    dut.rst_dp_n.value = 1
    dut.dp_released_i.value = 1
    release = tb.cycle()
    await FallingEdge(dut.clk)
    assert int(dut.tap_swap_o.value) and int(dut.thr_swap_o.value)
    await RisingEdge(dut.clk)
    assert (await tb.tap_stage()) == taps_a, "release load did not use the committed taps"
    assert (await tb.thr_stage()) == DEFAULT_BANK
    assert not tb.events("tap_swap", c + 1, release)

    # A shadow write then a second swap, which waits for the release marks only
    taps_b = random_taps(tb.rng)
    result = await tb.write(HDR.reg("TAP_SHADOW", 3), taps_b[3] & 0x1FF)
    assert result.waits == 0
    result = await tb.write(swap, 0b01)
    assert result.done == release + OUT_LAT + 1, \
        f"second swap completed {result.done - release} cycles after release"
    assert (await tb.tap_stage())[3] == taps_b[3]
    dut._log.info("swap after a data-path reset completed at release + %d",
                  result.done - release)

    # A swap waiting in PREADY when rst_dp_n falls completes during the reset
    await tb.write(swap, 0b01)
    taps_c = random_taps(tb.rng)
    await tb.write_taps(taps_c)
    task = cocotb.start_soon(tb.write(swap, 0b01))
    await tb.cycles(5)
    assert not task.done()
    dut.rst_dp_n.value = 0
    dut.dp_released_i.value = 0
    await tb.cycles(3)
    assert task.done()
    result = task.result()
    assert not tb.events("tap_swap", result.first, result.done + 1)
    dut.rst_dp_n.value = 1
    dut.dp_released_i.value = 1
    await tb.cycles(1)
    assert (await tb.tap_stage()) == taps_c, "release load missed the swap committed during reset"
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_apb_reset_in_flight(dut):
    """A register-block reset keeps the staging copies and the marks in flight."""
    tb = await start_tb(dut, 10)
    await tb.wait_idle()
    swap = HDR.reg("SWAP")
    taps_a = random_taps(tb.rng)
    bank_a = random_bank(tb.rng)
    await tb.write_taps(taps_a)
    await tb.write_bank(bank_a)
    await tb.write(HDR.reg("SCRATCH"), 0x5555AAAA)
    result = await tb.write(swap, 0b11)
    c = result.done
    await tb.cycles(5)

    # Start an access during the reset, its access phase in the first cycle after it
    dut.rst_apb_n.value = 0
    dut.apb_released_i.value = 0
    await tb.cycles(3)
    assert (await tb.tap_stage()) == taps_a and (await tb.thr_stage()) == bank_a
    task = cocotb.start_soon(tb.transfer(HDR.reg("SCRATCH"), False))
    await RisingEdge(dut.clk)
    dut.rst_apb_n.value = 1
    dut.apb_released_i.value = 1
    first = tb.cycle()
    await task
    result = task.result()
    assert result.first == first and result.done == first, "first access after presetn waited"
    assert result.rdata == 0 and result.error == 0
    assert (await tb.tap_stage()) == taps_a and (await tb.thr_stage()) == bank_a
    assert await tb.read_value(swap) == 0b11, "presetn cleared the marks in flight"
    assert await tb.read_value(HDR.reg("TAP_SHADOW", 0)) == DEFAULT_TAPS[0]
    assert await tb.read_value(HDR.reg("LEVEL", 0)) == DEFAULT_LEVELS[0] & 0xFF

    # The marks return and the staging copies never moved
    await tb.until(c + OUT_LAT + 1)
    assert await tb.read_value(swap) == 0
    assert (await tb.tap_stage()) == taps_a and (await tb.thr_stage()) == bank_a

    # A later data-path reset loads the committed copies, which presetn returned to defaults
    await tb.pulse_reset("rst_dp_n")
    await tb.cycles(1)
    assert (await tb.tap_stage()) == DEFAULT_TAPS and (await tb.thr_stage()) == DEFAULT_BANK

    # presetn in the middle of a waiting per-lane read restarts the lane read after it
    tb.lane_mem["SKEW"][1] = 0x7F
    task = cocotb.start_soon(tb.transfer(HDR.reg("SKEW", 1), False))
    await tb.cycles(2)
    dut.rst_apb_n.value = 0
    dut.apb_released_i.value = 0
    await tb.cycles(2)
    dut.rst_apb_n.value = 1
    dut.apb_released_i.value = 1
    end = tb.cycle()
    await task
    result = task.result()
    assert result.done == end + 2 and result.rdata == 0x7F
    assert tb.events("lane_rd", end, result.done + 1) == [end]

    # A write whose access phase overlaps presetn waits and lands after the reset
    task = cocotb.start_soon(tb.write(HDR.reg("SCRATCH"), 0x0000BEEF))
    await RisingEdge(dut.clk)
    dut.rst_apb_n.value = 0
    dut.apb_released_i.value = 0
    await tb.cycles(3)
    dut.rst_apb_n.value = 1
    dut.apb_released_i.value = 1
    end = tb.cycle()
    await task
    assert task.result().done == end, "access held over presetn did not complete after it"
    assert await tb.read_value(HDR.reg("SCRATCH")) == 0x0000BEEF
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_release_uses_committed(dut):
    """The release load copies the committed sets, never a half-written shadow."""
    tb = await start_tb(dut, 11)
    await tb.wait_idle()
    taps_a = random_taps(tb.rng)
    bank_a = random_bank(tb.rng)
    await tb.write_taps(taps_a)
    await tb.write_bank(bank_a)
    await tb.write(HDR.reg("SWAP"), 0b11)
    await tb.wait_idle()

    # Half-write new shadows
    taps_b = random_taps(tb.rng)
    for k in range(0, N_TAPS, 2):
        await tb.write(HDR.reg("TAP_SHADOW", k), taps_b[k] & 0x1FF)
    await tb.write(HDR.reg("LEVEL", 1), 0x33)
    release = await tb.pulse_reset("rst_dp_n", 4)
    await FallingEdge(dut.clk)
    assert int(dut.tap_swap_o.value) and int(dut.thr_swap_o.value)
    await RisingEdge(dut.clk)
    assert (await tb.tap_stage()) == taps_a
    assert (await tb.thr_stage()) == bank_a
    assert tb.events("tap_swap", release, release + OUT_LAT) == [release]
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_swap_at_release(dut):
    """A swap completing in the first cycle after rst_dp_n wins over the release load."""
    tb = await start_tb(dut, 12)
    await tb.wait_idle()
    bank_a = random_bank(tb.rng)
    await tb.write_bank(bank_a)
    await tb.write(HDR.reg("SWAP"), 0b10)
    await tb.wait_idle()
    taps_b = random_taps(tb.rng)
    bank_b = random_bank(tb.rng)
    await tb.write_taps(taps_b)
    await tb.write_bank(bank_b)

    # Setup phase in the last reset cycle, access phase in the first cycle after it
    dut.rst_dp_n.value = 0
    dut.dp_released_i.value = 0
    await tb.cycles(3)
    task = cocotb.start_soon(tb.write(HDR.reg("SWAP"), 0b01))
    await RisingEdge(dut.clk)
    dut.rst_dp_n.value = 1
    dut.dp_released_i.value = 1
    release = tb.cycle()
    await task
    result = task.result()
    assert result.done == release
    assert tb.events("tap_swap", release, release + 1) == [release]
    assert tb.events("thr_swap", release, release + 1) == [release]
    assert (await tb.tap_stage()) == taps_b, "the release load won over the swap"
    assert (await tb.thr_stage()) == bank_a
    assert await tb.read_value(HDR.reg("SWAP")) == 0b11
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_first_cycle_after_reset(dut):
    """An access phase in the first cycle after each reset completes there."""
    tb = await start_tb(dut, 13)
    await tb.wait_idle()
    for resets in (("rst_apb_n",), ("rst_dp_n",), ("rst_apb_n", "rst_dp_n")):
        for signal in resets:
            drive_reset(dut, signal, 0)
        await tb.cycles(3)
        task = cocotb.start_soon(tb.write(HDR.reg("SCRATCH"), 0x600D0000 + len(resets)))
        await RisingEdge(dut.clk)
        for signal in resets:
            drive_reset(dut, signal, 1)
        first = tb.cycle()
        await task
        assert task.result().done == first, f"write after {resets} waited"
        assert await tb.read_value(HDR.reg("SCRATCH")) == 0x600D0000 + len(resets)
        dut._log.info("write in the first cycle after %s completed", " and ".join(resets))
        await tb.wait_idle()

    # A read phase in the first cycle after rst_dp_n, and a lane read
    dut.rst_dp_n.value = 0
    dut.dp_released_i.value = 0
    await tb.cycles(2)
    task = cocotb.start_soon(tb.transfer(HDR.reg("GAIN", 4), False))
    await RisingEdge(dut.clk)
    dut.rst_dp_n.value = 1
    dut.dp_released_i.value = 1
    first = tb.cycle()
    await task
    result = task.result()
    assert result.first == first and result.done == first + 2
    assert result.rdata == LANE_RESET["GAIN"]
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_interrupts(dut):
    """Sticky status bits, write-1-to-clear, the event winning, and irq_o."""
    tb = await start_tb(dut, 14)
    await tb.wait_idle()
    irq_status, irq_enable = HDR.reg("IRQ_STATUS"), HDR.reg("IRQ_ENABLE")
    sources = ["cdr_lock_lost", "cdr_freq_at_limit", "prbs_sync_lost", "agc_overload"]

    for bit, source in enumerate(sources):
        await tb.write(irq_enable, 0)
        tb.set_status(**{source: 1})
        await RisingEdge(dut.clk)
        pulse = tb.cycle() - 1
        tb.set_status(**{source: 0})
        await tb.cycles(2)
        assert await tb.read_value(irq_status) == 1 << bit
        assert not tb.events("irq", pulse, tb.cycle())
        result = await tb.write(irq_enable, 1 << bit)
        await FallingEdge(dut.clk)
        assert tb.log[result.done]["irq"] == 0 and int(dut.irq_o.value) == 1
        await RisingEdge(dut.clk)
        result = await tb.write(irq_enable, 0b1111 ^ (1 << bit))
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == 0
        await RisingEdge(dut.clk)
        await tb.write(irq_enable, 0b1111)
        result = await tb.write(irq_status, 1 << bit)
        assert tb.log[result.done]["irq"] == 1
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == 0
        await RisingEdge(dut.clk)
        assert await tb.read_value(irq_status) == 0
    dut._log.info("each interrupt source sets, raises irq_o and clears")

    # An event in the cycle of the clear keeps the bit set
    await tb.write(irq_enable, 0b1111)
    tb.set_status(cdr_freq_at_limit=1)
    await RisingEdge(dut.clk)
    tb.set_status(cdr_freq_at_limit=0)
    await tb.cycles(1)
    task = cocotb.start_soon(tb.write(irq_status, 0b1111))
    await RisingEdge(dut.clk)
    tb.set_status(cdr_freq_at_limit=1)
    await task
    assert task.result().done == tb.cycle() - 1
    tb.set_status(cdr_freq_at_limit=0)
    assert await tb.read_value(irq_status) == 0b0010
    assert int(dut.irq_o.value) == 1

    # irq_o follows the enabled sticky bits every cycle
    model_status = 0b010
    enable = 0b1111
    for step in range(60):
        events = tb.rng.getrandbits(4) if tb.rng.random() < 0.3 else 0
        tb.set_status(cdr_lock_lost=events & 1, cdr_freq_at_limit=(events >> 1) & 1,
                      prbs_sync_lost=(events >> 2) & 1, agc_overload=(events >> 3) & 1)
        if step % 7 == 3:
            tb.set_status(cdr_lock_lost=0, cdr_freq_at_limit=0, prbs_sync_lost=0, agc_overload=0)
            clear = tb.rng.getrandbits(4)
            result = await tb.write(irq_status, clear)
            model_status &= ~clear
        elif step % 11 == 5:
            tb.set_status(cdr_lock_lost=0, cdr_freq_at_limit=0, prbs_sync_lost=0, agc_overload=0)
            enable = tb.rng.getrandbits(4)
            await tb.write(irq_enable, enable)
        else:
            await RisingEdge(dut.clk)
            model_status |= events
            tb.set_status(cdr_lock_lost=0, cdr_freq_at_limit=0, prbs_sync_lost=0, agc_overload=0)
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == int(bool(model_status & enable)), f"irq_o at step {step}"
        await RisingEdge(dut.clk)
        assert await tb.read_value(irq_status) == model_status
    tb.check_clean()


@register_test
async def test_status_reads(dut):
    """Live values read as they are in the completing cycle, sign-extended where signed."""
    tb = await start_tb(dut, 15)
    await tb.wait_idle()
    for _ in range(5):
        values = {
            "cdr_lock": tb.rng.getrandbits(1), "cdr_captured": tb.rng.getrandbits(1),
            "cdr_freq_at_limit": 0, "cdr_freq": tb.rng.getrandbits(24),
            "cdr_phase": tb.rng.getrandbits(23), "bl_value": tb.rng.getrandbits(20),
            "agc_code": tb.rng.getrandbits(6), "prbs_sync": tb.rng.getrandbits(1),
            "adc_sat_count": tb.rng.getrandbits(32), "ffe_sat_count": tb.rng.getrandbits(32),
            "err_sat_count": tb.rng.getrandbits(32), "prbs_err_count": tb.rng.getrandbits(32),
            "prbs_los_count": tb.rng.getrandbits(32), "level_upd_count": tb.rng.getrandbits(32),
            "cdr_fd_gear": tb.rng.getrandbits(3), "cdr_fd_running": tb.rng.getrandbits(1),
            "cdr_slewing": tb.rng.getrandbits(1),
        }
        tb.set_status(**values)
        expected = {
            "CDR_FREQ": sign_extend(values["cdr_freq"], 24),
            "CDR_PHASE": values["cdr_phase"],
            "BL_VALUE": sign_extend(values["bl_value"], 20),
            "AGC_CODE": values["agc_code"],
            "STATUS": pack_fields("STATUS", {"CDR_LOCK": values["cdr_lock"],
                                             "CAPTURED": values["cdr_captured"],
                                             "PRBS_SYNC": values["prbs_sync"]}),
            "CDR_FD_STATUS": pack_fields("CDR_FD_STATUS", {"GEAR": values["cdr_fd_gear"],
                                                           "RUNNING": values["cdr_fd_running"],
                                                           "SLEWING": values["cdr_slewing"]}),
        }
        for reg, (_, status_name) in COUNTER_COMMANDS.items():
            expected[reg] = values[status_name]
        for reg, value in expected.items():
            assert await tb.read_value(HDR.reg(reg)) == value, reg
        taps = random_taps(tb.rng)
        bank = random_bank(tb.rng)
        dut.tap_active_i.value = taps_word(taps)
        dut.thr_active_i.value = thr_word(bank)
        for k in range(N_TAPS):
            assert await tb.read_value(HDR.reg("TAP_ACTIVE", k)) == sign_extend(taps[k], 9)
        for offset, name, index, width in thr_bank_offsets(THR_ACTIVE_BASE):
            value = bank[name][index] if index is not None else bank[name]
            want = value if name in ("alpha", "manual") else sign_extend(value, width)
            assert await tb.read_value(offset) == want, f"THR_ACTIVE {name}"

    # STATUS bit 2 follows the at-limit pulse
    tb.set_status(cdr_freq_at_limit=1)
    assert (await tb.read_value(HDR.reg("STATUS"))) & 0b100
    tb.set_status(cdr_freq_at_limit=0)

    # The value in the completing cycle is returned
    tb.set_status(cdr_freq=0x000111)
    task = cocotb.start_soon(tb.read(HDR.reg("CDR_FREQ")))
    await RisingEdge(dut.clk)
    tb.set_status(cdr_freq=0x000222)
    await task
    assert task.result().rdata == 0x000222
    dut._log.info("status reads checked")
    tb.check_clean()


@register_test
async def test_alpha_search_registers(dut):
    """The level and search fields drive level_cfg_o, and ALPHA_SEARCH_STATUS reads the live search status."""
    tb = await start_tb(dut, 16)
    await tb.wait_idle()

    # reset values, then random values of every register with a level or search field
    registers = sorted({reg for reg, _ in LEVEL_CFG_MAP})
    values = {reg: control_reset_value(reg, tb) for reg in registers}
    for round_index in range(4):
        for reg in registers:
            if round_index:
                values[reg] = tb.rng.getrandbits(32) & field_mask(reg)
                await tb.write(HDR.reg(reg), values[reg])
        await ReadWrite()
        cfg = tb.dut.level_cfg_o.value.to_unsigned()
        for (reg, field), name in LEVEL_CFG_MAP.items():
            lsb, width = FIELDS[reg][field]
            expected = (values[reg] >> lsb) & ((1 << width) - 1)
            assert LEVEL_CFG.get(cfg, name) == expected, f"level_cfg_o.{name} after round {round_index}"
        await RisingEdge(dut.clk)
    dut._log.info("%d level configuration fields checked over 4 rounds", len(LEVEL_CFG_MAP))

    # the status struct packs centre, state, reversals and blocks from the least significant end
    for _ in range(8):
        fields = {"centre": tb.rng.getrandbits(6), "state": tb.rng.randrange(3),
                  "reversals": tb.rng.getrandbits(4), "blocks": tb.rng.getrandbits(16)}
        word = 0
        for name, value in fields.items():
            word = SEARCH_STATUS.put(word, name, value)
        tb.set_status(alpha_search=word)
        expected = pack_fields("ALPHA_SEARCH_STATUS", {"CENTRE": fields["centre"], "STATE": fields["state"],
                                                       "REVERSALS": fields["reversals"],
                                                       "BLOCKS": fields["blocks"]})
        assert await tb.read_value(HDR.reg("ALPHA_SEARCH_STATUS")) == expected, f"status {fields}"
    tb.set_status(alpha_search=0)
    dut._log.info("ALPHA_SEARCH_STATUS reads checked")
    tb.check_clean()


@register_test
async def test_swap_meets_presetn(dut):
    """A SWAP write that meets rst_apb_n ends with PSLVERR in the first cycle after it and swaps nothing."""
    tb = await start_tb(dut, 18)
    await tb.wait_idle()
    swap = HDR.reg("SWAP")

    # a request held behind a swap of the same bank, for each bank and both
    for bits in (0b01, 0b10, 0b11):
        await tb.write_taps(random_taps(tb.rng))
        await tb.write_bank(random_bank(tb.rng))
        first_swap = await tb.write(swap, bits)
        task = cocotb.start_soon(tb.transfer(swap, True, bits))
        await tb.cycles(3)
        assert not task.done(), "the second request did not wait"
        start = tb.cycle()
        dut.rst_apb_n.value = 0
        dut.apb_released_i.value = 0
        await tb.cycles(3)
        dut.rst_apb_n.value = 1
        dut.apb_released_i.value = 1
        end = tb.cycle()
        await ReadWrite()
        pending = int(dut.thr_pending_o.value)
        await task
        result = task.result()
        dut._log.info("SWAP %#x held from cycle %d across rst_apb_n (%d to %d): done %d, PSLVERR %d, "
                      "thr_pending_o %d in the first cycle after", bits, result.first, start, end - 1,
                      result.done, result.error, pending)
        assert result.done == end and result.error == 1, "the held request did not end with PSLVERR"
        assert pending == 0, "the errored request holds level updates off"
        assert not tb.events("tap_swap", first_swap.done + 1, end + 2)
        assert not tb.events("thr_swap", first_swap.done + 1, end + 2)
        await tb.wait_idle()

    # setup phase in the last cycle of the reset, access phase in the first cycle after it
    await tb.write_bank(random_bank(tb.rng))
    dut.rst_apb_n.value = 0
    dut.apb_released_i.value = 0
    await tb.cycles(3)
    task = cocotb.start_soon(tb.transfer(swap, True, 0b10))
    await RisingEdge(dut.clk)
    dut.rst_apb_n.value = 1
    dut.apb_released_i.value = 1
    first = tb.cycle()
    await task
    result = task.result()
    dut._log.info("SWAP set up in the last reset cycle: first %d, done %d, PSLVERR %d", result.first,
                  result.done, result.error)
    assert result.first == first and result.done == first and result.error == 1
    assert not tb.events("thr_swap", first - 1, first + 2)

    # setup phase in the first cycle after the reset completes normally
    dut.rst_apb_n.value = 0
    dut.apb_released_i.value = 0
    await tb.cycles(3)
    dut.rst_apb_n.value = 1
    dut.apb_released_i.value = 1
    first = tb.cycle()
    result = await tb.write(swap, 0b10)
    dut._log.info("SWAP set up in the first cycle after the reset (%d): done %d", first, result.done)
    assert result.done == first + 1 and tb.events("thr_swap", first, first + 3) == [result.done]
    await tb.wait_idle()
    assert (await tb.thr_stage()) == DEFAULT_BANK, "the swap after the reset did not take the reset shadow"
    tb.check_clean()


@register_test
async def test_swap_pending_registered(dut):
    """A threshold swap request reaches the level update logic from a flop, not from the APB pins."""
    tb = await start_tb(dut, 17)
    await tb.wait_idle()
    swap = HDR.reg("SWAP")

    # setup phase of a threshold swap request, then its access phase
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = swap
    dut.pwdata.value = 0b10
    dut.pstrb.value = 0x1
    await ReadWrite()
    in_setup = int(dut.thr_pending_o.value)
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await ReadWrite()
    in_access = int(dut.thr_pending_o.value)

    # Drop the pins within the access cycle and restore them before the edge. The bound APB checker
    # samples at the edge, so the transfer stays legal, and a registered request does not follow.
    await FallingEdge(dut.clk)
    dut.pwdata.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    await cocotb.triggers.Timer(1, unit="ns")
    after_change = int(dut.thr_pending_o.value)
    dut.psel.value = 1
    dut.penable.value = 1
    dut.pwdata.value = 0b10
    await cocotb.triggers.Timer(1, unit="ns")
    ready = int(dut.pready.value)
    dut._log.info("thr_pending_o: %d in the setup phase, %d in the access phase, %d with the pins dropped "
                  "within the cycle", in_setup, in_access, after_change)
    assert in_setup == 0, "the request blocks updates in its setup phase"
    assert in_access == 1, "the request does not block updates in its access phase"
    assert after_change == 1, "thr_pending_o follows the APB pins within the cycle"
    assert ready == 1, "the request to an idle bank waits"

    # The access completes at this edge and the request no longer blocks updates
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await ReadWrite()
    assert int(dut.thr_pending_o.value) == 0, "the completed request still blocks updates"
    await tb.wait_idle()
    tb.check_clean()


@register_test
async def test_commands(dut):
    """Counter clears and AGC code writes pulse cmd_o in the completing cycle only."""
    tb = await start_tb(dut, 16)
    await tb.wait_idle()
    for reg, (command, _) in COUNTER_COMMANDS.items():
        result = await tb.write(HDR.reg(reg), tb.rng.getrandbits(32))
        assert result.waits == 0
        pulses = [c for c in range(result.done - 1, result.done + 2)
                  if CMD.get(tb.log.get(c, {}).get("cmd", 0), command)]
        assert pulses == [result.done], f"{command} pulsed in {pulses}"
        others = [c for c in range(result.done - 1, result.done + 2)
                  if tb.log.get(c, {}).get("cmd", 0) & ~CMD.put(0, command, 1)]
        assert not others, f"{reg} write drove other commands"
    for code in (0, 63, 17):
        result = await tb.write(HDR.reg("AGC_CODE"), 0xFFFFFF00 | code)
        sample = tb.log[result.done]["cmd"]
        assert CMD.get(sample, "agc_code_write") == 1
        assert CMD.get(sample, "agc_code_value") == code
        assert await tb.read_value(HDR.reg("AGC_CODE")) == 32, "AGC_CODE must read the live code"
        assert not CMD.get(tb.log[result.done + 1]["cmd"], "agc_code_write")
    dut._log.info("command pulses checked")
    tb.check_clean()


@register_test
async def test_identity(dut):
    """ID, BUILD and LANES follow the build parameters."""
    tb = await start_tb(dut, 17)
    lanes = tb.lanes
    assert await tb.read_value(HDR.reg("ID")) == 0x4A570001
    assert await tb.read_value(HDR.reg("BUILD")) == control_reset_value("BUILD", tb)
    assert await tb.read_value(HDR.reg("LANES")) == lanes
    assert await tb.read_value(HDR.reg("GAIN", lanes - 1)) == LANE_RESET["GAIN"]
    await tb.read(HDR.reg("GAIN", lanes), error=1)
    dut._log.info("identity of a %d-lane build with MLSE_EN=%d checked", lanes, BUILD_MLSE_EN)
    await tb.wait_idle()
    tb.check_clean()


def synchronized(dut):
    """Reads the synchronized reset and checks that its data copy agrees"""
    value = int(dut.rst_sync_n.value)
    copy = int(dut.rst_released.value)
    assert copy == value, f"rst_released {copy} differs from rst_sync_n {value}"
    return value


@cocotb.test(timeout_time=10, timeout_unit="us", skip=not SYNC_TOP)
async def test_reset_sync(dut):
    """The synchronizer and its data copy assert and release at the second edge, por_n clears at once."""
    dut.por_n.value = 0
    dut.rst_pin_n.value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert synchronized(dut) == 0
    dut.por_n.value = 1
    dut.rst_pin_n.value = 1
    history = []
    for _ in range(4):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        history.append(synchronized(dut))
    assert history == [0, 1, 1, 1], f"release after {history}"
    dut.rst_pin_n.value = 0
    history = []
    for _ in range(3):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        history.append(synchronized(dut))
    assert history == [1, 0, 0], f"assertion after {history}"
    dut.rst_pin_n.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert synchronized(dut) == 1
    dut.por_n.value = 0
    await cocotb.triggers.Timer(1, unit="ns")
    assert synchronized(dut) == 0, "por_n must clear the output without a clock"
    dut._log.info("reset synchronizer checked")


def test_apb_regs_sim():
    simrun.run("regs/unit", "jw_apb_regs", simrun.read_filelist("regs_unit.f"), "test_apb_regs",
               parameters={"N_LANES": UNIT_LANES, "MLSE_EN": 1, "MON_EN": 0},
               extra_env={"JW_TEST_LANES": str(UNIT_LANES), "JW_TEST_MLSE_EN": "1"})


def test_apb_regs_small_build_sim():
    simrun.run("regs/dfe", "jw_apb_regs", simrun.read_filelist("regs_unit.f"), "test_apb_regs",
               parameters={"N_LANES": 32, "MLSE_EN": 0, "MON_EN": 0},
               testcase="test_identity",
               extra_env={"JW_TEST_LANES": "32", "JW_TEST_MLSE_EN": "0"})


def test_reset_sync_sim():
    simrun.run("regs/sync", "jw_reset_sync", simrun.read_filelist("regs_unit.f"),
               "test_apb_regs", testcase="test_reset_sync")


def test_apb_regs_search_dfe_sim():
    simrun.run("regs/dfe", "jw_apb_regs", simrun.read_filelist("regs_unit.f"), "test_apb_regs",
               parameters={"N_LANES": 32, "MLSE_EN": 0, "MON_EN": 0},
               testcase="test_alpha_search_registers",
               extra_env={"JW_TEST_LANES": "32", "JW_TEST_MLSE_EN": "0"})
