"""Register map: storage, write effects, configuration fields and readback."""

from .fixed import MLSE_LOOK, MLSE_WARM, N_TAPS, wrap_signed
from .tables import DEFAULT_LEVELS, ThrBank

ID_VALUE = 0x4A570001

# control and status
ID = 0x000
BUILD = 0x004
LANES = 0x008
SCRATCH = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
STATUS = 0x018
SWAP = 0x020

# ADC front, AGC and baseline
EST_CTRL = 0x040
AGC_CTRL = 0x044
AGC_TARGET = 0x048
AGC_CODE = 0x04C
BL_CTRL = 0x050
BL_VALUE = 0x054
ADC_SAT_CNT = 0x058
FFE_SAT_CNT = 0x05C
ERR_SAT_CNT = 0x060
SAT_LANE_LIMIT = 0x064
EST_OFFSET_CFG = 0x068
EST_GAIN_CFG = 0x06C
EST_SKEW_CFG = 0x070
AGC_OVERLOAD = 0x074

# banks
TAP_SHADOW = 0x100
TAP_ACTIVE = 0x180
LEVEL = 0x200
TOFF = 0x210
ALPHA = 0x21C
TAU = 0x220
THR_MODE = 0x224
THR_ACTIVE = 0x280

# adaptation storage
ADAPT_CTRL = 0x300
ADAPT_FREEZE = 0x304
ADAPT_LANES = 0x308
ADAPT_ANCHOR = 0x30C
LEVEL_MEAN = 0x310
LEVEL_CTRL = 0x314
LEVEL_LANES = 0x318
LEVEL_UPD_CNT = 0x31C
ALPHA_SEARCH = 0x320
ALPHA_SEARCH_TIME = 0x324
ALPHA_SEARCH_STATUS = 0x328

# CDR
CDR_CTRL = 0x400
CDR_GAIN = 0x404
CDR_TR_MIN = 0x408
CDR_FREQ_LIMIT = 0x40C
CDR_FD_CTRL = 0x410
CDR_FD_TURN = 0x414
LOCK_CTRL = 0x418
LOCK_MIN_WORDS = 0x41C
LOCK_FREQ_THR = 0x424
LOCK_E_THR = 0x428
LOCK_E_MAX = 0x42C
CDR_FREQ = 0x430
CDR_PHASE = 0x434
CDR_FD_CAPTURE = 0x438
CDR_ACQ = 0x43C
CDR_FD_STATUS = 0x440

# output
OUT_CTRL = 0x500
PRBS_ERR_CNT = 0x504
PRBS_LOS_CNT = 0x508
PRBS_LOS_THR = 0x50C

# monitors, mapped only when MON_EN = 1
MON_CMD = 0x700
MON_WORDS = 0x704
MON_LANES = 0x708
MON_HIST = 0x70C
MON_SLICER_OFF = 0x710
MON_HIST_SEL = 0x714
MON_HIST_DATA = 0x718
MON_WORD_CNT = 0x720
MON_SYMBOLS_LO = 0x724
MON_SYMBOLS_HI = 0x728
MON_NOISE_LO = 0x72C
MON_NOISE_HI = 0x730
MON_SIGNAL_LO = 0x734
MON_SIGNAL_HI = 0x738
MON_SNR = 0x73C
MON_SLICER_CNT = 0x740
MON_LIMIT_CNT = 0x760
MON_DET_CNT = 0x764
MON_FIRST = 0x700
MON_LAST = 0x7FF

# per-lane arrays
OFFSET = 0x2000
GAIN = 0x2800
SKEW = 0x3000
LANE_FIELD = {OFFSET: ("offset", 7, True), GAIN: ("gain", 9, False), SKEW: ("skew", 8, True)}

IRQ_LOCK_LOST = 0
IRQ_FREQ_LIMIT = 1
IRQ_PRBS_LOS = 2
IRQ_AGC_OVERLOAD = 3
IRQ_MASK = 0xF

# plain read-write registers: (field mask, reset value)
RW_REGS = {
    SCRATCH: (0xFFFFFFFF, 0),
    IRQ_ENABLE: (IRQ_MASK, 0),
    EST_CTRL: (0x77, 0),
    SAT_LANE_LIMIT: (0x1FF, 36),
    EST_OFFSET_CFG: (0xF07, 0),
    EST_GAIN_CFG: (0xF07, 0),
    EST_SKEW_CFG: (0xF07, 0x600),
    AGC_OVERLOAD: (0xFFFF, 2048),
    AGC_CTRL: (0x7F7, 0x144),
    AGC_TARGET: (0x3F3F, 0x220),
    BL_CTRL: (0xF7, 0x44),
    ALPHA: (0x3F, 0),
    TAU: (0xFF, 0),
    THR_MODE: (0x1, 0),
    ADAPT_CTRL: (0xFFFF07, 0x2A00),
    ADAPT_FREEZE: (0xFFFFFF, 0),
    ADAPT_LANES: (0xFFFF, 0),
    ADAPT_ANCHOR: (0x1FF, 128),
    LEVEL_MEAN: (0xFF, 0),
    LEVEL_CTRL: (0x3F0307FF, 0x300000A8),
    LEVEL_LANES: (0xFFFF, 0),
    ALPHA_SEARCH: (0xFFFF0FF1, 1 | (4 << 8) | (512 << 16)),
    ALPHA_SEARCH_TIME: (0xFFFFFFFF, 139 | (32 << 16)),
    CDR_CTRL: (0x7, 0x0),
    CDR_GAIN: (0x77FF1F1F, 0x00070800),
    CDR_TR_MIN: (0xFF, 16),
    CDR_FREQ_LIMIT: (0x7FFFFF, 0x042000),
    CDR_FD_CTRL: (0x0F1F7F77, 0x04093441),
    CDR_FD_TURN: (0x0F0FFFFF, 0x03040180),
    LOCK_CTRL: (0x1FFFFF1F, 0x0C040307),
    LOCK_MIN_WORDS: (0xFFFF, 64),
    LOCK_FREQ_THR: (0xFFFFFF, 8192),
    LOCK_E_THR: (0x7F, 12),
    LOCK_E_MAX: (0xFFFFFF, 512),
    CDR_FD_CAPTURE: (0x00FF0F0F, 7 | (11 << 8) | (125 << 16)),
    CDR_ACQ: (0xFFFFFF, 2 | (32 << 8) | (96 << 16)),
    OUT_CTRL: (0x7, 0),
    PRBS_LOS_THR: (0x1FF, 32),
}
for _k in range(N_TAPS):
    RW_REGS[TAP_SHADOW + 4 * _k] = (0x1FF, 128 if _k == 4 else 0)
for _a in range(4):
    RW_REGS[LEVEL + 4 * _a] = (0xFF, DEFAULT_LEVELS[_a] & 0xFF)
for _j in range(3):
    RW_REGS[TOFF + 4 * _j] = (0xFF, 0)

MON_RW_REGS = {
    MON_WORDS: (0xFFFFFFFF, 65536),
    MON_LANES: (0xFFFF, 0xFFFF),
    MON_HIST: (0x30F, 0),
    MON_SLICER_OFF: (0xFFFFFF, 0),
    MON_HIST_SEL: (0x7F, 0),
}
MON_RO_REGS = {MON_HIST_DATA, MON_WORD_CNT, MON_SYMBOLS_LO, MON_SYMBOLS_HI, MON_NOISE_LO, MON_NOISE_HI,
               MON_SIGNAL_LO, MON_SIGNAL_HI, MON_SNR}
MON_RO_REGS |= {MON_SLICER_CNT + 4 * j for j in range(3)}
MON_COUNTERS = (MON_LIMIT_CNT, MON_DET_CNT)

COUNTERS = (ADC_SAT_CNT, FFE_SAT_CNT, ERR_SAT_CNT, PRBS_ERR_CNT, PRBS_LOS_CNT, LEVEL_UPD_CNT)
RO_REGS = {ID, BUILD, LANES, STATUS, BL_VALUE, CDR_FREQ, CDR_PHASE, CDR_FD_STATUS, ALPHA_SEARCH_STATUS}
RO_REGS |= {TAP_ACTIVE + 4 * k for k in range(N_TAPS)}
RO_REGS |= {THR_ACTIVE + offset for offset in range(0, 0x28, 4)}

# Read-only registers whose value comes from the data path
DATAPATH_STATUS = {STATUS, BL_VALUE, CDR_FREQ, CDR_PHASE, CDR_FD_STATUS, ALPHA_SEARCH_STATUS}
DATAPATH_STATUS |= {TAP_ACTIVE + 4 * k for k in range(N_TAPS)}
DATAPATH_STATUS |= {THR_ACTIVE + offset for offset in range(0, 0x28, 4)}


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def lane_address(addr, n_lanes):
    """Return (base, lane) for a per-lane array address, or None."""
    for base in LANE_FIELD:
        if base <= addr < base + 0x800:
            lane = (addr - base) >> 2
            return (base, lane) if lane < n_lanes else (base, None)
    return None


# The lag bias of the alpha search resets to 0 with the MLSE built and to 6 without it
LAG_BIAS_RESET = {True: 0, False: 6}
LAG_BIAS_LOW = 4


class RegisterFile:
    """Software-visible storage of the register block (reset by presetn)."""

    def __init__(self, mon_en=False, mlse_en=True):
        self.mon_en = bool(mon_en)
        self.mlse_en = bool(mlse_en)
        self.reset()

    def reset(self):
        self.values = {addr: reset for addr, (_, reset) in RW_REGS.items()}
        self.values[ALPHA_SEARCH] |= LAG_BIAS_RESET[self.mlse_en] << LAG_BIAS_LOW
        if self.mon_en:
            self.values.update({addr: reset for addr, (_, reset) in MON_RW_REGS.items()})
        self.irq_status = 0
        self.committed_taps = self.shadow_taps()
        self.committed_thr = self.shadow_thr()

    def kind(self, addr, n_lanes):
        """Classify an address: rw, ro, w1c, cmd, cnt, agc, lane or None (unmapped)."""
        addr &= 0x3FFC
        if MON_FIRST <= addr <= MON_LAST:
            return monitor_kind(addr) if self.mon_en else None
        if addr in RW_REGS:
            return "rw"
        if addr in RO_REGS:
            return "ro"
        if addr == IRQ_STATUS:
            return "w1c"
        if addr == SWAP:
            return "cmd"
        if addr in COUNTERS:
            return "cnt"
        if addr == AGC_CODE:
            return "agc"
        found = lane_address(addr, n_lanes)
        if found is not None and found[1] is not None:
            return "lane"
        return None

    def error(self, addr, write, n_lanes, met_reset=False):
        """True when an access answers PSLVERR.

        met_reset tells that the setup phase or a cycle of the access phase was in a cycle of the
        register-block reset, which ends a SWAP write with an error.
        """
        kind = self.kind(addr, n_lanes)
        if write and met_reset and addr & 0x3FFC == SWAP:
            return True
        return kind is None or (write and kind == "ro")

    def datapath_access(self, addr, write, n_lanes):
        """True when an access reaches data-path state, so that it waits in PREADY while rst_n is asserted.

        Lane values, AGC_CODE, counters, monitor commands and results, and reads of data-path status
        qualify. Configuration, shadows, SWAP, interrupt status and errored accesses do not.
        """
        addr &= 0x3FFC
        kind = self.kind(addr, n_lanes)
        if kind in ("lane", "agc", "cnt"):
            return True
        if MON_FIRST <= addr <= MON_LAST:
            return kind == "cmd" or (kind == "ro" and not write)
        return not write and addr in DATAPATH_STATUS

    def write_rw(self, addr, data, strb):
        mask, _ = RW_REGS[addr] if addr in RW_REGS else MON_RW_REGS[addr]
        keep = strobe_mask(strb)
        self.values[addr] = ((self.values[addr] & ~keep) | (data & keep)) & mask

    # shadow banks
    def shadow_taps(self):
        return [wrap_signed(self.values[TAP_SHADOW + 4 * k], 9) for k in range(N_TAPS)]

    def shadow_thr(self):
        return ThrBank(
            level=tuple(wrap_signed(self.values[LEVEL + 4 * a], 8) for a in range(4)),
            toff=tuple(wrap_signed(self.values[TOFF + 4 * j], 8) for j in range(3)),
            alpha=self.values[ALPHA],
            tau=wrap_signed(self.values[TAU], 8),
            manual=self.values[THR_MODE] & 1,
        )

    def cfg(self):
        """Configuration fields as the data path sees them."""
        v = self.values
        return {
            "agc_enable": field(v[AGC_CTRL], 0, 1),
            "agc_freeze": field(v[AGC_CTRL], 1, 1),
            "agc_hold_sat": field(v[AGC_CTRL], 2, 1),
            "agc_window": field(v[AGC_CTRL], 4, 4),
            "agc_step": field(v[AGC_CTRL], 8, 3),
            "agc_target": field(v[AGC_TARGET], 0, 6),
            "agc_tolerance": field(v[AGC_TARGET], 8, 6),
            "overload_run": field(v[AGC_OVERLOAD], 0, 16),
            "bl_enable": field(v[BL_CTRL], 0, 1),
            "bl_freeze": field(v[BL_CTRL], 1, 1),
            "bl_hold_sat": field(v[BL_CTRL], 2, 1),
            "bl_shift": field(v[BL_CTRL], 4, 4),
            "cdr_enable": field(v[CDR_CTRL], 0, 1),
            "cdr_acq_enable": field(v[CDR_CTRL], 1, 1),
            "cdr_hold_sat": field(v[CDR_CTRL], 2, 1),
            "cdr_kp_shift": field(v[CDR_GAIN], 0, 5),
            "cdr_ki_shift": field(v[CDR_GAIN], 8, 5),
            "cdr_acq_ki_shift": field(v[CDR_GAIN], 16, 5),
            "cdr_acq_kp_shift": field(v[CDR_GAIN], 21, 3),
            "cdr_acq_kp_gain": field(v[CDR_GAIN], 24, 3),
            "cdr_kp_gain": field(v[CDR_GAIN], 28, 3),
            "cdr_tr_min": field(v[CDR_TR_MIN], 0, 8),
            "cdr_freq_limit": field(v[CDR_FREQ_LIMIT], 0, 23),
            "fd_m_shift": field(v[CDR_FD_CTRL], 0, 3),
            "fd_last_gear": field(v[CDR_FD_CTRL], 4, 3),
            "fd_window": field(v[CDR_FD_CTRL], 8, 4),
            "fd_mean_shift": field(v[CDR_FD_CTRL], 12, 3),
            "fd_gain": field(v[CDR_FD_CTRL], 16, 5),
            "fd_shift": field(v[CDR_FD_CTRL], 24, 4),
            "fd_hyst": field(v[CDR_FD_TURN], 0, 16),
            "fd_gear_turns": field(v[CDR_FD_TURN], 16, 4),
            "fd_capture_count": field(v[CDR_FD_TURN], 24, 4),
            "fd_q_frac": field(v[CDR_FD_CAPTURE], 0, 4),
            "fd_slew_cycles": field(v[CDR_FD_CAPTURE], 8, 4),
            "fd_q_floor": field(v[CDR_FD_CAPTURE], 16, 8),
            "lock_window": field(v[LOCK_CTRL], 0, 5),
            "lock_count": field(v[LOCK_CTRL], 8, 8),
            "loss_count": field(v[LOCK_CTRL], 16, 8),
            "lock_clip_shift": field(v[LOCK_CTRL], 24, 5),
            "lock_min_words": field(v[LOCK_MIN_WORDS], 0, 16),
            "lock_freq_thr": field(v[LOCK_FREQ_THR], 0, 24),
            "lock_e_thr": field(v[LOCK_E_THR], 0, 7),
            "lock_e_max": field(v[LOCK_E_MAX], 0, 24),
            "precode_enable": field(v[OUT_CTRL], 0, 1),
            "prbs_gen_enable": field(v[OUT_CTRL], 1, 1),
            "prbs_chk_enable": field(v[OUT_CTRL], 2, 1),
            "prbs_los_thr": field(v[PRBS_LOS_THR], 0, 9),
            "sat_lane_limit": field(v[SAT_LANE_LIMIT], 0, 9),
            "form_count": field(v[CDR_ACQ], 0, 8),
            "capture_timeout": field(v[CDR_ACQ], 8, 8),
            "relock_timeout": field(v[CDR_ACQ], 16, 8),
            "est": {
                name: (field(v[EST_CTRL], bit, 1), field(v[EST_CTRL], bit + 4, 1),
                       field(v[config], 0, 3), field(v[config], 8, 4))
                for bit, (name, config) in enumerate((("offset", EST_OFFSET_CFG),
                                                      ("gain", EST_GAIN_CFG),
                                                      ("skew", EST_SKEW_CFG)))
            },
        }


    def mon_cfg(self):
        """Monitor configuration fields, defaults when the monitors are not built."""
        v = self.values
        words = v.get(MON_WORDS, MON_RW_REGS[MON_WORDS][1])
        hist = v.get(MON_HIST, 0)
        offsets = v.get(MON_SLICER_OFF, 0)
        return {
            "mon_words": words,
            "mon_lane_mask": v.get(MON_LANES, 0xFFFF),
            "hist_lane": field(hist, 0, 4),
            "hist_shift": field(hist, 8, 2),
            "slicer_off": tuple(wrap_signed(field(offsets, 8 * j, 8), 8) for j in range(3)),
            "hist_sel": v.get(MON_HIST_SEL, 0),
        }


def monitor_kind(addr):
    """Kind of a monitor address when the monitors are built."""
    if addr in MON_RW_REGS:
        return "rw"
    if addr in MON_RO_REGS:
        return "ro"
    if addr == MON_CMD:
        return "cmd"
    if addr in MON_COUNTERS:
        return "cnt"
    return None


def build_value(mlse_en, mon_en=0):
    return (int(mlse_en) | (int(mon_en) << 1) | ((MLSE_WARM & 0xFF) << 8)
            | ((MLSE_LOOK & 0xFF) << 16))
