"""Cycle-accurate model of jw_rxdsp."""

from collections import deque

import numpy as np

from . import regs as r
from . import adapt
from . import level
from .cdr import CdrLoop, phase_detector
from .dfe import dfe_word
from .ffe import HISTORY, default_taps, ffe_word
from .fixed import (MLSE_LAT, N_PRE, N_TAPS, OUT_LAT_DFE, OUT_LAT_MLSE, PH_FRAC, STAGE_DFE,
                    STAGE_IN, STAGE_X, STAGE_XC, STAGE_Y, wrap_signed)
from .front import Agc, correct, full_scale, lane_marks, subtract_baseline, baseline_update
from .front_est import FrontEstimators, contributing, mean_removed, settings, terms
from .mlse import mlse_word
from .monitor import Monitor
from .output import PrbsChecker, PrbsGenerator, bits_to_int, gray_bits
from .tables import ThrBank, make_tables

COUNT_MAX = (1 << 32) - 1
DEFAULT_REF = make_tables(ThrBank()).ref

# Stages at which each step is evaluated: the value computed at the end of cycle t_m + k is
# held by the stage register k + 1.
FFE_CYCLE = STAGE_X + 1
AGC_CYCLE = STAGE_X + 2
BL_CYCLE = STAGE_DFE + 2
CDR_FILTER_CYCLE = STAGE_DFE + 4
SAT_OVER_CYCLE = STAGE_DFE - 1
EST_TERM_CYCLE = STAGE_DFE + 1
EST_DEC_CYCLE = STAGE_DFE + 2
EST_APPLY_CYCLE = STAGE_DFE + 3

# Counters add word m at the end of these cycles after t_m.
ADC_COUNT_CYCLE = STAGE_X
FFE_COUNT_CYCLE = STAGE_Y + 1
ERR_COUNT_CYCLE = STAGE_DFE + 2

# The PRBS checker compares in Sdet + 1 and updates its counters in Sdet + 3.
PRBS_COMPARE = 1
PRBS_UPDATE = 3

# The phase accumulator takes the increment of word m at the end of t_m + 15, so pi_code
# reflects word m in this stage.
CDR_PI_STAGE = CDR_FILTER_CYCLE + 2


def count_add(count, value):
    """Add to a 32-bit counter that stops at its top value."""
    return min(count + int(value), COUNT_MAX)


class Word:
    """One word and everything computed from it along the pipeline."""

    __slots__ = ("samples", "valid", "sat", "full_scale", "tap_mark", "thr_mark", "xc", "x",
                 "x_valid", "y", "y_valid", "y_clip", "d", "e", "e_clip", "d_prev", "p_sum",
                 "q_sum", "ntr", "cdr_valid", "cdr_tracking", "ne", "mlse_ref", "det", "det_valid", "bits", "prbs_pending",
                 "out_data", "upd_mark", "fs", "sat_lane", "nsat", "sat_over", "est", "est_u",
                 "est_apply")

    def __init__(self, n_lanes):
        zeros = np.zeros(n_lanes, dtype=np.int64)
        self.samples = zeros
        self.valid = False
        self.sat = False
        self.full_scale = 0
        self.tap_mark = False
        self.thr_mark = False
        self.xc = zeros
        self.x = zeros
        self.x_valid = False
        self.y = zeros
        self.y_valid = False
        self.y_clip = zeros.astype(bool)
        self.d = zeros
        self.e = zeros
        self.e_clip = zeros.astype(bool)
        self.d_prev = 0
        self.p_sum = 0
        self.q_sum = 0
        self.ntr = 0
        self.cdr_valid = False
        self.cdr_tracking = True
        self.ne = 0
        self.mlse_ref = DEFAULT_REF
        self.det = zeros
        self.det_valid = False
        self.bits = np.zeros(2 * n_lanes, dtype=np.int64)
        self.prbs_pending = (False, 0, 0)
        self.out_data = 0
        self.upd_mark = False
        self.fs = zeros.astype(bool)
        self.sat_lane = zeros.astype(bool)
        self.nsat = 0
        self.sat_over = False
        self.est = None
        self.est_u = None
        self.est_apply = None


class TopModel:
    """Cycle-accurate model: step() takes one cycle of input pins.

    Where the specification leaves a cycle open, the model takes these choices. An event
    sets its IRQ_STATUS bit at the end of the cycle in which the unit raises it, and the irq
    pin is a flop loaded with the OR of the enabled sticky bits, so it rises in the cycle
    after the event. AGC_OVERLOAD is raised by the overload flop, in the cycle after the AGC
    step that ends an overload run. at_limit is registered with the loop update, and FREQ_LIMIT is
    raised in the cycle after an update whose at_limit is true, which is also the cycle in which
    STATUS bit 2 and the monitor read the flag. LOCK_LOST is raised in the
    cycle after the judging cycle, and PRBS_LOS in Sdet + 3. A bank restore requested in a
    cycle wins over a restore taken at the end of that cycle, so the bank stays pending. The
    update of a cycle in which
    cdr_enable is clear writes 0 to every CDR loop and lock register and raises no event, so
    those registers read 0 from the cycle after. The counters stop at 2^32-1. A GAIN write
    with one strobe keeps the other byte as the lane read it in the first access cycle, two
    cycles before it completes. A write or event in the cycle at whose end the internal reset
    of a domain asserts leaves nothing in that domain.
    """

    def __init__(self, n_lanes=144, mlse_en=True, mon_en=False):
        assert n_lanes % 16 == 0
        self.n_lanes = n_lanes
        self.mlse_en = bool(mlse_en)
        self.mon_en = bool(mon_en)
        self.det_stage = STAGE_DFE + (MLSE_LAT if self.mlse_en else 0)
        self.out_lat = OUT_LAT_MLSE if self.mlse_en else OUT_LAT_DFE
        self.out_stage = self.det_stage + 2
        self.ffe_back = -(-HISTORY // n_lanes)
        self.ffe_ahead = -(-N_PRE // n_lanes)
        # Keep the word of the last estimator update one cycle longer, so that a test can see
        # which update met a software write.
        self.depth = max(self.det_stage + PRBS_UPDATE, CDR_FILTER_CYCLE + 1,
                         FFE_CYCLE + self.ffe_back, EST_APPLY_CYCLE + 1)
        self.depth = max(self.depth, adapt.LAST_STAGE + 1, level.LAST_STAGE + 1)
        self.cycle = 0
        self.sync_dp = [0, 0]
        self.sync_apb = [0, 0]
        self.sync_por = [0, 0]
        self.regs = r.RegisterFile(mon_en=self.mon_en, mlse_en=self.mlse_en)
        self.cdr = CdrLoop()
        self.reset_datapath()
        self.gain_history = deque(maxlen=3)
        self.irq_pin = 0
        self.dp_was_reset = True
        self.thr_swap_access = False
        self.swap_access = [False, False]
        self.level_trace = None
        self.window_trace = None

    # reset values
    def reset_datapath(self):
        n = self.n_lanes
        self.pipe = [Word(n) for _ in range(self.depth + 1)]
        self.front_est = FrontEstimators(n)
        self.cdr_sat_last = False
        self.stage_taps = list(default_taps())
        self.stage_thr = ThrBank()
        self.in_flight = [0, 0]
        self.taps = default_taps()
        self.tap_epoch = 0
        self.ffe_adapt = adapt.FfeAdapt(n)
        default_tables = make_tables(ThrBank())
        self.thr_active = ThrBank()
        self.dfe_tables = default_tables
        self.cdr_tables = default_tables
        self.mlse_tables = default_tables
        self.dfe_carry = 0
        self.cdr_x_last = 0
        self.restore_pending = [False, False]
        self.out_carry = 0
        self.bl_acc = 0
        self.agc = Agc()
        phase = self.cdr.phase
        self.cdr = CdrLoop()
        self.cdr.phase = phase
        self.prbs_gen = PrbsGenerator()
        self.prbs_chk = PrbsChecker()
        self.counters = {r.ADC_SAT_CNT: 0, r.FFE_SAT_CNT: 0, r.ERR_SAT_CNT: 0, r.LEVEL_UPD_CNT: 0}
        self.monitor = Monitor(n, self.mlse_en) if self.mon_en else None
        self.level_adapt = level.LevelAdapt(n)

    # per-lane values, the integer parts of the estimator accumulators
    @property
    def offset(self):
        return self.front_est.value("offset")

    @property
    def gain(self):
        return self.front_est.value("gain")

    @property
    def skew(self):
        return self.front_est.value("skew")

    # queries
    def swap_in_flight(self, bank):
        """True while a swap of bank (0 taps, 1 thresholds) is in flight in this cycle.

        Call it before step() of the cycle, as for read_reg().
        """
        return self.in_flight[bank] > 0

    def swap_waits(self, bank):
        """True when a swap request of bank waits in PREADY in this cycle (call before step())."""
        return self.swap_in_flight(bank)

    def in_reset(self):
        return self.sync_dp[1] == 0, self.sync_apb[1] == 0

    def at_limit_now(self):
        """Registered at_limit of the loop update of the cycle before (STATUS bit 2)."""
        if self.in_reset()[0]:
            return False
        return self.cdr.at_limit

    def fd_status_word(self):
        """CDR_FD_STATUS: the gear, whether the frequency detector ran in the cycle before, and the slew."""
        if self.in_reset()[0]:
            return 0
        cdr = self.cdr
        return cdr.fd.gear | (int(cdr.fd.in_run) << 8) | (int(cdr.slewing) << 9)

    def status_word(self):
        cdr = self.cdr
        return (int(cdr.lock) | (int(cdr.captured) << 1) | (int(self.at_limit_now()) << 2)
                | (int(self.prbs_chk.sync) << 3) | (int(cdr.tracking) << 4))

    def read_reg(self, addr):
        """What an APB read of addr completing in this cycle returns (0 for an errored access).

        Call it before step() of that cycle.
        """
        addr &= 0x3FFC
        reg = self.regs
        kind = reg.kind(addr, self.n_lanes)
        if kind is None:
            return 0
        if kind == "rw":
            return reg.values[addr]
        if kind == "lane":
            base, lane = r.lane_address(addr, self.n_lanes)
            name, width, signed = r.LANE_FIELD[base]
            value = int(getattr(self, name)[lane])
            return value & 0xFFFFFFFF if signed else value
        if r.MON_FIRST <= addr <= r.MON_LAST:
            return self.read_monitor(addr)
        if addr == r.ID:
            return r.ID_VALUE
        if addr == r.BUILD:
            return r.build_value(self.mlse_en, self.mon_en)
        if addr == r.LANES:
            return self.n_lanes
        if addr == r.IRQ_STATUS:
            return reg.irq_status
        if addr == r.STATUS:
            return self.status_word()
        if addr == r.SWAP:
            return int(self.swap_in_flight(0)) | (int(self.swap_in_flight(1)) << 1)
        if addr == r.AGC_CODE:
            return self.agc.code
        if addr == r.BL_VALUE:
            return self.bl_acc & 0xFFFFFFFF
        if addr in self.counters:
            return self.counters[addr]
        if addr == r.PRBS_ERR_CNT:
            return self.prbs_chk.err_count
        if addr == r.PRBS_LOS_CNT:
            return self.prbs_chk.los_count
        if addr == r.CDR_FREQ:
            return self.cdr.freq & 0xFFFFFFFF
        if addr == r.CDR_PHASE:
            return self.cdr.phase
        if addr == r.ALPHA_SEARCH_STATUS:
            return self.level_adapt.search.status()
        if addr == r.CDR_FD_STATUS:
            return self.fd_status_word()
        if r.TAP_ACTIVE <= addr < r.TAP_ACTIVE + 4 * N_TAPS:
            return int(self.taps[(addr - r.TAP_ACTIVE) >> 2]) & 0xFFFFFFFF
        if r.THR_ACTIVE <= addr < r.THR_ACTIVE + 0x28:
            bank = self.thr_active
            index = (addr - r.THR_ACTIVE) >> 2
            values = list(bank.level) + list(bank.toff) + [bank.alpha, bank.tau, bank.manual]
            return int(values[index]) & 0xFFFFFFFF
        return 0

    def read_monitor(self, addr):
        mon = self.monitor
        wide = {r.MON_SYMBOLS_LO: mon.symbols, r.MON_NOISE_LO: mon.noise, r.MON_SIGNAL_LO: mon.signal}
        if addr in wide:
            return wide[addr] & 0xFFFFFFFF
        if addr - 4 in wide:
            return wide[addr - 4] >> 32
        if r.MON_SLICER_CNT <= addr < r.MON_SLICER_CNT + 12:
            return mon.slicer[(addr - r.MON_SLICER_CNT) >> 2]
        values = {
            r.MON_CMD: mon.status(),
            r.MON_HIST_DATA: mon.hist_data,
            r.MON_WORD_CNT: mon.words,
            r.MON_SNR: mon.snr & 0xFFFFFFFF,
            r.MON_LIMIT_CNT: mon.limit_count,
            r.MON_DET_CNT: mon.det_count,
        }
        return values[addr]

    def outputs(self):
        out = self.pipe[self.out_stage]
        return {
            "out_valid": int(out.det_valid),
            "out_data": int(out.out_data),
            "pi_code": self.cdr.phase >> PH_FRAC,
            "afe_gain_code": self.agc.code,
            "cdr_lock": int(self.cdr.lock),
            "irq": int(self.irq_pin),
            "adc_skew_est": self.front_est.skew_est.tolist(),
        }

    # one cycle
    def step(self, rst_n, presetn, adc_valid, adc_data, apb_write=None, apb_read=None):
        """Return the outputs during this cycle, then advance to the end of it.

        apb_write is (addr, data, strb) of a write whose access completes in this cycle, and
        apb_read the address of a read that completes in it without an error. A write that
        completes with PSLVERR, such as a SWAP write that met presetn, is not passed, because it
        changes no state.
        """
        por = not rst_n and not presetn
        if por:
            self.sync_dp = [0, 0]
            self.sync_apb = [0, 0]
            self.sync_por = [0, 0]
            self.regs.reset()
            self.cdr.phase = 0
            self.reset_datapath()
            self.irq_pin = 0
        dp_reset_now, apb_reset_now = self.in_reset()
        outputs = self.outputs()
        self.gain_history.append(self.gain.copy())

        # synchronizers
        next_dp = [0, 0] if por else [int(bool(rst_n)), self.sync_dp[0]]
        next_apb = [0, 0] if por else [int(bool(presetn)), self.sync_apb[0]]
        next_por = [0, 0] if por else [1, self.sync_por[0]]
        dp_reset_next = next_dp[1] == 0
        apb_reset_next = next_apb[1] == 0
        por_reset = self.sync_por[1] == 0 or next_por[1] == 0
        release = not dp_reset_now and self.dp_was_reset

        # decode the APB write
        cfg = self.regs.cfg()
        swap_request = [False, False]
        write = None
        if apb_write is not None:
            assert not apb_reset_now, "APB write completed while presetn is in reset"
            addr, data, strb = apb_write
            addr &= 0x3FFC
            if not self.regs.error(addr, True, self.n_lanes):
                write = (addr, int(data) & 0xFFFFFFFF, int(strb) & 0xF)
                if addr == r.SWAP:
                    bits = int(data) & r.strobe_mask(strb) & 0xFF
                    for bank in range(2):
                        if (bits >> bank) & 1:
                            assert not self.swap_waits(bank), \
                                f"swap of bank {bank} completed while in flight"
                            swap_request[bank] = True

        # data path, then its reset
        events = {"lock_lost": False, "at_limit": False, "prbs_los": False, "agc_overload": False,
                  "first_capture": False}
        if not dp_reset_now:
            events = self.datapath_cycle(cfg, adc_valid, adc_data, swap_request, release, write)
            if write is not None:
                self.datapath_write(write)
        if dp_reset_now or dp_reset_next:
            self.reset_datapath()
        if por_reset:
            self.cdr.phase = 0
        self.dp_was_reset = dp_reset_now

        # register block, then its reset
        if not apb_reset_now:
            self.register_cycle(write, swap_request, events)
            if apb_read is not None and self.mon_en and apb_read & 0x3FFC == r.MON_HIST_DATA:
                select = self.regs.values[r.MON_HIST_SEL]
                self.regs.values[r.MON_HIST_SEL] = (select + 1) & 0x7F
        if apb_reset_now or apb_reset_next:
            self.regs.reset()
            self.irq_pin = 0

        self.sync_dp = next_dp
        self.sync_apb = next_apb
        self.sync_por = next_por
        self.cycle += 1
        return outputs

    def register_cycle(self, write, swap_request, events):
        reg = self.regs

        # sticky bits of this cycle's events
        set_bits = 0
        if events["lock_lost"]:
            set_bits |= 1 << r.IRQ_LOCK_LOST
        if events["at_limit"]:
            set_bits |= 1 << r.IRQ_FREQ_LIMIT
        if events["prbs_los"]:
            set_bits |= 1 << r.IRQ_PRBS_LOS
        if events["agc_overload"]:
            set_bits |= 1 << r.IRQ_AGC_OVERLOAD

        # write effects
        status = reg.irq_status
        if write is not None:
            addr, data, strb = write
            kind = reg.kind(addr, self.n_lanes)
            if kind == "rw":
                reg.write_rw(addr, data, strb)
            elif kind == "w1c":
                status &= ~(data & r.strobe_mask(strb) & r.IRQ_MASK)
            if addr == r.SWAP:
                if swap_request[0]:
                    reg.committed_taps = reg.shadow_taps()
                if swap_request[1]:
                    reg.committed_thr = reg.shadow_thr()
        reg.irq_status = status | set_bits

        # load the irq flop
        self.irq_pin = int((reg.irq_status & reg.values[r.IRQ_ENABLE]) != 0)

    def datapath_cycle(self, cfg, adc_valid, adc_data, swap_request, release, write=None):
        """Advance the data path by one cycle; returns the events for the status register."""
        n = self.n_lanes
        pipe = self.pipe
        events = {"lock_lost": False, "at_limit": False, "prbs_los": False,
                  "agc_overload": self.agc.overload}
        tracking_now = self.cdr.tracking
        staged_tables = make_tables(self.stage_thr)
        baseline_now = self.bl_acc
        captured_now = self.cdr.captured
        offset_now, gain_now = self.offset, self.gain

        # FFE adaptation, with the state and fields of this cycle
        search = self.level_adapt.search
        tap_update = self.ffe_adapt.cycle(pipe, self.regs.values, cfg["cdr_enable"], self.cdr.captured,
                                          self.stage_taps, search.state == level.SEARCH_PRE, search.step)

        # level adaptation: TB, the staged tables of this cycle and an update
        swap_access = self.thr_swap_access and not self.in_reset()[1]
        if self.level_trace is not None:
            ready = self.level_adapt.would_issue(self.regs.values, self.stage_thr, False, False,
                                                 self.restore_pending[1])
            self.level_trace.append((self.cycle, ready, self.in_flight[1] > 0, swap_access))
        restart = self.cdr.restore or self.cdr.first_capture
        issued, upd_mark_now, table_bank, staged_tables = self.level_adapt.cycle(
            pipe, self.regs.values, cfg["cdr_enable"], self.cdr.captured, self.stage_thr,
            self.in_flight[1] > 0, swap_access, self.restore_pending[1], self.cdr.lock, restart)
        if issued:
            self.counters[r.LEVEL_UPD_CNT] = count_add(self.counters[r.LEVEL_UPD_CNT], 1)

        # PRBS checker counters and sync (Sdet + 3)
        word = pipe[self.det_stage + PRBS_UPDATE]
        events["prbs_los"] = self.prbs_chk.apply(word.prbs_pending)

        # output second stage and checker compare (Sdet + 1)
        first = pipe[self.det_stage + PRBS_COMPARE]
        if cfg["prbs_gen_enable"]:
            first.out_data = bits_to_int(self.prbs_gen.peek(2 * n))
        else:
            first.out_data = bits_to_int(first.bits)
        if first.det_valid:
            self.prbs_gen.advance(2 * n)
        first.prbs_pending = self.prbs_chk.compare(first.bits, first.det_valid,
                                                   cfg["prbs_chk_enable"], cfg["prbs_los_thr"])

        # output first stage (Sdet)
        detected = pipe[self.det_stage]
        if self.mlse_en:
            det, det_valid = detected.det, detected.det_valid
        else:
            det, det_valid = detected.d, detected.y_valid
        detected.det, detected.det_valid = det, det_valid
        detected.bits, self.out_carry = gray_bits(det, self.out_carry, cfg["precode_enable"])

        # MLSE decides word m one cycle after it leaves the DFE (t_m + 11)
        if self.mlse_en:
            word = pipe[STAGE_DFE + 1]
            word.det = mlse_word(pipe[STAGE_DFE + 2].y, word.y, pipe[STAGE_DFE].y,
                                 pipe[STAGE_DFE + 2].d, word.d, word.mlse_ref)
            word.det_valid = pipe[STAGE_DFE + 2].y_valid and word.y_valid and \
                pipe[STAGE_DFE].y_valid

        # phase accumulator (t_m + 15) then loop filter (t_m + 14)
        self.cdr.advance_phase(self.cdr.inc)
        word = pipe[CDR_FILTER_CYCLE]
        loop_events = self.cdr.filter(word.p_sum, word.ntr, word.ne, word.cdr_valid, cfg,
                                      word.cdr_tracking, word.q_sum, word.tap_mark or word.thr_mark)
        events["at_limit"] = loop_events["at_limit"]
        events["lock_lost"] = loop_events["lock_lost"]
        events["first_capture"] = loop_events["first_capture"]
        restore_request = loop_events["restore"]
        if self.cdr.last_window is not None:
            if self.window_trace is not None:
                self.window_trace.append(dict(self.cdr.last_window, cycle=self.cycle))
            self.cdr.last_window = None

        # front estimator accumulators (t_m + 13)
        word = pipe[EST_APPLY_CYCLE]
        if word.est is not None:
            self.front_est.update(word.est_u, word.est, word.est_apply)

        # front estimator decimation (t_m + 12)
        word = pipe[EST_DEC_CYCLE]
        if word.est is not None:
            word.est_apply = self.front_est.decimate(word.est)

        # front estimator terms and settings (t_m + 11)
        word = pipe[EST_TERM_CYCLE]
        before, after = pipe[EST_TERM_CYCLE + 1], pipe[EST_TERM_CYCLE - 1]
        lane_terms = terms(word.d, word.e, before.d[-1], after.d[0])
        lanes = contributing(word.sat_lane, before.sat_lane[-1], after.sat_lane[0])
        word.est = settings(cfg["est"], word.y_valid, before.y_valid, after.y_valid, captured_now,
                            word.nsat, cfg["sat_lane_limit"], lanes)
        word.est_u = {name: mean_removed(lane_terms[name], lanes[name]) for name in lane_terms}

        # baseline loop (t_m + 12)
        word = pipe[BL_CYCLE]
        considered = word.y_valid and cfg["bl_enable"] and not cfg["bl_freeze"] and \
            not (cfg["bl_hold_sat"] and word.sat_over)
        kept = ~word.sat_lane & ~np.concatenate([[pipe[BL_CYCLE + 1].sat_lane[-1]], word.sat_lane[:-1]])
        error_sum = int(word.e[kept].sum())
        self.bl_acc = baseline_update(self.bl_acc, error_sum, cfg["bl_enable"],
                                      considered, cfg["bl_shift"])

        # error saturation counter (t_m + 12)
        word = pipe[ERR_COUNT_CYCLE]
        if word.y_valid:
            self.counters[r.ERR_SAT_CNT] = count_add(self.counters[r.ERR_SAT_CNT],
                                                     word.e_clip.sum())

        # detector input at S10: CDR and MLSE tables, phase detector
        word = pipe[STAGE_DFE]
        if word.thr_mark or word.upd_mark:
            self.cdr_tables = staged_tables
            self.mlse_tables = staged_tables
        word.mlse_ref = self.mlse_tables.ref
        word.p_sum, word.ntr, word.ne, word.q_sum = phase_detector(word.d, word.e, word.x, word.d_prev,
                                                       self.cdr_x_last, self.cdr_tables,
                                                       cfg["lock_e_thr"], word.sat_lane,
                                                       self.cdr_sat_last, tracking_now)
        word.cdr_valid = word.y_valid and not (cfg["cdr_hold_sat"] and word.sat_over)
        word.cdr_tracking = tracking_now
        self.cdr_x_last = int(word.x[-1])
        self.cdr_sat_last = bool(word.sat_lane[-1])

        # lane count against the limit (t_m + 9)
        word = pipe[SAT_OVER_CYCLE]
        word.nsat = int(word.sat_lane.sum())
        word.sat_over = word.nsat > cfg["sat_lane_limit"]

        # FFE saturation counter (t_m + 8)
        word = pipe[FFE_COUNT_CYCLE]
        if word.y_valid:
            self.counters[r.FFE_SAT_CNT] = count_add(self.counters[r.FFE_SAT_CNT],
                                                     word.y_clip.sum())

        # DFE on the S7 word
        word = pipe[STAGE_Y]
        word.upd_mark = upd_mark_now
        if word.thr_mark or word.upd_mark:
            self.dfe_tables = staged_tables
            self.thr_active = table_bank.copy()
        word.d_prev = self.dfe_carry
        word.d, word.e, word.e_clip, self.dfe_carry = dfe_word(word.y, self.dfe_tables,
                                                               self.dfe_carry)

        # AGC (t_m + 5)
        word = pipe[AGC_CYCLE]
        clipping = cfg["agc_hold_sat"] and word.full_scale > cfg["sat_lane_limit"]
        running = word.x_valid and cfg["agc_enable"] and not cfg["agc_freeze"]
        self.agc.update(int(np.abs(word.x).sum()), cfg["agc_enable"], running and not clipping,
                        cfg["agc_window"], cfg["agc_target"], cfg["agc_tolerance"],
                        cfg["agc_step"], n, clipped=running and clipping,
                        overload_run=cfg["overload_run"])

        # FFE: y of word m in cycle t_m + 4 with the taps of that cycle
        word = pipe[FFE_CYCLE]
        before = [pipe[FFE_CYCLE + k].x for k in range(self.ffe_back, 0, -1)]
        word.y, word.y_clip = ffe_word(before, word.x, pipe[FFE_CYCLE - 1].x, self.taps)
        word.y_valid = all(pipe[FFE_CYCLE + k].x_valid
                           for k in range(-self.ffe_ahead, self.ffe_back + 1))
        word.sat_lane = lane_marks(pipe[FFE_CYCLE + 1].fs[-1], word.fs, pipe[FFE_CYCLE - 1].fs[0])

        # ADC saturation counter (t_m + 3)
        word = pipe[ADC_COUNT_CYCLE]
        if word.valid:
            self.counters[r.ADC_SAT_CNT] = count_add(self.counters[r.ADC_SAT_CNT],
                                                     word.full_scale)

        # FFE tap load on the marked S3 word
        word = pipe[STAGE_X]
        if word.tap_mark:
            self.taps = np.array(self.stage_taps, dtype=np.int64)
            self.tap_epoch ^= 1
        elif tap_update is not None and tap_update.epoch == self.tap_epoch:
            self.taps = tap_update.taps.copy()
        if tap_update is not None and (word.tap_mark or tap_update.epoch != self.tap_epoch):
            self.ffe_adapt.dropped += 1

        # baseline subtract (S3)
        word = pipe[STAGE_XC]
        word.x = subtract_baseline(word.xc, baseline_now, cfg["bl_enable"])
        word.x_valid = word.valid

        # offset and gain (S2)
        word = pipe[STAGE_IN]
        word.xc = correct(word.samples, offset_now, gain_now)
        fs = full_scale(word.samples)
        word.fs = fs
        word.sat = bool(fs.any())
        word.full_scale = int(fs.sum())

        # swap requests, the release load and the bank restores
        held = [self.swap_access[bank] and not self.in_reset()[1] for bank in range(2)]
        restoring = [self.restore_pending[bank] and self.in_flight[bank] == 0 and not held[bank]
                     for bank in range(2)]
        marks = [False, False]
        if swap_request[0]:
            self.stage_taps = self.regs.shadow_taps()
        elif release or restoring[0]:
            self.stage_taps = list(self.regs.committed_taps)
        if swap_request[1]:
            self.stage_thr = self.regs.shadow_thr()
        elif release or restoring[1]:
            self.stage_thr = self.regs.committed_thr.copy()
        for bank in range(2):
            if swap_request[bank] or release or restoring[bank]:
                marks[bank] = True
            if swap_request[bank] or restoring[bank]:
                self.restore_pending[bank] = False
            if restore_request:
                self.restore_pending[bank] = True
        self.in_flight = [max(count - 1, 0) for count in self.in_flight]
        for bank in range(2):
            if marks[bank]:
                self.in_flight[bank] = self.out_lat
        if marks[1]:
            self.level_adapt.thr_marked()
        if issued:
            self.in_flight[1] = self.out_lat - level.UPDATE_WORD_AGE

        # input register (S1)
        new = Word(n)
        if adc_valid:
            new.samples = np.asarray(adc_data, dtype=np.int64).copy()
        else:
            new.samples = pipe[STAGE_IN].samples
        new.valid = bool(adc_valid)
        new.tap_mark, new.thr_mark = marks

        # step the monitors with this cycle's command or counter clear
        if self.monitor is not None:
            command = None
            clear = None
            if write is not None and write[0] == r.MON_CMD:
                command = write[1] & r.strobe_mask(write[2]) & 0x3
            elif write is not None and write[0] in r.MON_COUNTERS:
                clear = "limit" if write[0] == r.MON_LIMIT_CNT else "det"
            self.monitor.step(pipe, self.det_stage, staged_tables, self.regs.mon_cfg(), events["at_limit"],
                              command, clear)

        # shift the pipeline
        self.pipe = [None, new] + pipe[1:self.depth]
        return events

    def datapath_write(self, write):
        """Data-path side of an APB write, applied after this cycle's update."""
        addr, data, strb = write
        kind = self.regs.kind(addr, self.n_lanes)
        if kind == "lane":
            base, lane = r.lane_address(addr, self.n_lanes)
            name, width, signed = r.LANE_FIELD[base]
            array = getattr(self, name)
            mask = (1 << width) - 1
            if base == r.GAIN:
                keep = r.strobe_mask(strb & 0x3) & mask
                current = int(self.gain_history[0][lane]) if strb & 0x3 != 0x3 else 0
            else:
                keep = mask if strb & 1 else 0
                current = int(array[lane]) & mask
            raw = (current & ~keep) | (data & keep)
            if keep:
                self.front_est.write(name, lane, wrap_signed(raw, width) if signed else raw)
        elif kind == "agc" and strb & 1:
            self.agc.write_code(data & 0x3F)
        elif kind == "cnt":
            if addr in self.counters:
                self.counters[addr] = 0
            elif addr == r.PRBS_ERR_CNT:
                self.prbs_chk.err_count = 0
            elif addr == r.PRBS_LOS_CNT:
                self.prbs_chk.los_count = 0
