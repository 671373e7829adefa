"""CDR phase detector, frequency detector, loop filter, capture and lock."""

import numpy as np

from .fixed import CDR_NORM_MSB_MIN, FREQ_W, PH_FRAC, PH_W, PI_STEP_MAX, PKG

COUNT_MAX = (1 << 32) - 1
CLIP_MAX = (1 << 31) - 1
RUN_WORDS_MAX = (1 << 24) - 1
TIMER_MAX = (1 << 8) - 1

# Slew after a dropped capture or a side run: fd_slew_cycles steps of CDR_SLEW_STEP, then
# CDR_SLEW_WAIT cycles that let the words of the slew leave the detector
CDR_SLEW_STEP = PKG.get("CDR_SLEW_STEP", 4)
CDR_SLEW_WAIT = PKG.get("CDR_SLEW_WAIT", 20)

# Frequency detector widths
FD_SCALED_MAX = (1 << 15) - 1
FD_DRIVE_MAX = (1 << (FREQ_W - 1)) - 1
FD_GS_MAX = 7
FD_CRUN_MAX = 15

# Share of the vectors of a window at the last gear, in sixteenths, that may make a double step in a still window
FD_DOUBLE_FRAC = PKG.get("FD_DOUBLE_FRAC", 5)

NO_TERMS = {"ok": False, "ne": 0, "freq": 0, "clip": 0}


def msb(value):
    """Position of the leading one of a positive count."""
    return int(value).bit_length() - 1


def rsh(value, shift):
    """Right shift that rounds half up."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def clamp(value, limit):
    return min(max(value, -limit), limit)


def normalize(s_sum, ntr):
    """P of a word: the sum per counted transition times 64, to within a factor of 2.

    Words with fewer than 2**CDR_NORM_MSB_MIN transitions get the boost of that count, so that
    the few outer pairs of a closed eye do not outweigh the main lobe.
    """
    if ntr == 0:
        return 0
    return (s_sum << 6) >> max(msb(ntr), CDR_NORM_MSB_MIN)


def detector_terms(d, x, d_prev, x_prev, tables, sat_lane=None, sat_prev=False, tracking=True):
    """Return the per-lane terms of the form in use and the lanes that count."""
    d = np.asarray(d, dtype=np.int64)
    x = np.asarray(x, dtype=np.int64)
    marked = np.zeros(len(d), dtype=bool) if sat_lane is None else np.asarray(sat_lane, dtype=bool)
    d_before = np.concatenate([[d_prev], d[:-1]])
    x_before = np.concatenate([[x_prev], x[:-1]])
    marked_before = np.concatenate([[bool(sat_prev)], marked[:-1]])
    kept = ~marked & ~marked_before
    level = np.asarray(tables.level, dtype=np.int64)
    here, before = level[d], level[d_before]

    # tracking form over every transition, acquisition form over outer pairs
    if tracking:
        offset = np.asarray(tables.tau_level, dtype=np.int64)[d]
        term = x * (before + offset) - x_before * here
        used = kept & (d != d_before)
    else:
        term = x * before - x_before * here
        used = kept & (((d == 3) & (d_before == 0)) | ((d == 0) & (d_before == 3)))
    return np.where(used, term, 0), used


def cursor_sum(d, x, used, tables):
    """Sum of x[i]*A[i] over the lanes that the form uses, without the tau term."""
    level = np.asarray(tables.level, dtype=np.int64)
    terms = np.asarray(x, dtype=np.int64) * level[np.asarray(d, dtype=np.int64)]
    return int(np.where(used, terms, 0).sum())


def phase_detector(d, e, x, d_prev, x_prev, tables, e_thr, sat_lane=None, sat_prev=False,
                   tracking=True):
    """Return P, NTR, NE and Q of one S10 word with its delayed x."""
    terms, used = detector_terms(d, x, d_prev, x_prev, tables, sat_lane, sat_prev, tracking)
    marked = np.zeros(len(terms), dtype=bool) if sat_lane is None else np.asarray(sat_lane, dtype=bool)
    ntr = int(used.sum())
    ne = int(((np.abs(np.asarray(e, dtype=np.int64)) > e_thr) & ~marked).sum())
    q_sum = normalize(cursor_sum(d, x, used, tables), ntr)
    return normalize(int(terms.sum()), ntr), ntr, ne, q_sum


def quadrant(negative_p, negative_q):
    """Quadrant index of a pair of signs, counted in the direction of P then Q."""
    return {(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}[(int(negative_p), int(negative_q))]


FD_FIELDS = ("fd_m_shift", "fd_last_gear", "fd_window", "fd_mean_shift", "fd_gain", "fd_shift", "fd_hyst",
             "fd_gear_turns", "fd_capture_count", "fd_q_frac", "fd_slew_cycles", "fd_q_floor")
FD_Q_FLOOR_UNIT = 1024


class FreqDetector:
    """Rotational frequency detector, one call of step() per cycle.

    step() takes run, the loop's ok flag, P and Q of the word whose P is in the detector output
    register in that cycle, the swap marks of that word, and the fd_* fields of that cycle. It
    returns the drive, drive_valid, capture, side and gear registers as they are during that cycle
    and then advances every register to the end of it, so a word's drive comes out of step() six
    calls later. A cycle with run clear, with a marked word or with a field that differs from the
    copy registered in the cycle before restarts the detector: every register but that copy is
    written 0, and Qpeak the floor of that cycle.
    """

    def __init__(self):
        self.trace = None
        self.dropped = 0
        self.restarts = 0
        self.fields = (0,) * len(FD_FIELDS)
        self.clear()

    def clear(self):
        # F0 input register
        self.in_run = False
        self.in_ok = False
        self.in_p = 0
        self.in_q = 0

        # F1 sub-window with its latched length, and the end register
        self.cyc = 0
        self.sub_gs = 0
        self.sum_p = 0
        self.sum_q = 0
        self.n_ok = 0
        self.end = None

        # F2 means and the vector register
        self.init = False
        self.acc_p = 0
        self.acc_q = 0
        self.vector = None

        # F3 scaled register
        self.scaled = None

        # F4 previous vector, products, quadrant, window and gear
        self.have_prev = False
        self.prev_p = 0
        self.prev_q = 0
        self.prod = None
        self.sign_p = 0
        self.sign_q = 0
        self.net = 0
        self.doubles = 0
        self.wcount = 0
        self.qpeak = 0
        self.gear = 0
        self.crun = 0
        self.srun = 0
        self.capture = False
        self.side = False

        # F5 drive
        self.drive = 0
        self.drive_valid = False

    def outputs(self):
        return {"drive": self.drive, "drive_valid": self.drive_valid, "capture": self.capture,
                "side": self.side, "gear": self.gear, "running": self.in_run}

    def restart(self, cfg):
        self.clear()
        self.qpeak = cfg["fd_q_floor"] * FD_Q_FLOOR_UNIT

    def sub_shift(self, cfg, gear=None):
        """log2 of the sub-window length at a gear, the present one by default."""
        return min(cfg["fd_m_shift"] + (self.gear if gear is None else gear), FD_GS_MAX)

    def step(self, run, ok, p, q, cfg, mark=False):
        out = self.outputs()
        fields = tuple(cfg[name] for name in FD_FIELDS)
        changed = fields != self.fields
        self.fields = fields
        if not run or mark or changed:
            self.restarts += int(run and self.in_run)
            self.restart(cfg)
            return out
        gear = self.gear

        # F5: drive from the cross products
        if self.prod is not None:
            drive = clamp(-rsh(self.prod[0] - self.prod[1], cfg["fd_gain"]), FD_DRIVE_MAX)
            next_drive = (drive, True)
        else:
            next_drive = (0, False)

        # F4: products, quadrant turns, window decision and gear
        next_prod = None
        next_capture = False
        next_side = False
        if self.scaled is not None:
            ps, qs, qa, mq = self.scaled
            if self.have_prev:
                next_prod = (self.prev_p * qs, self.prev_q * ps)
            self.f4_vector(ps, qs, qa, mq, cfg)
            next_capture = self.capture_next
            next_side = self.side_next
        self.prod = next_prod

        # F3: scale the mean-removed pair
        if self.vector is not None:
            pc, qc, qa, mq = self.vector
            shift = cfg["fd_shift"]
            self.scaled = (clamp(pc >> shift, FD_SCALED_MAX), clamp(qc >> shift, FD_SCALED_MAX), qa, mq)
        else:
            self.scaled = None

        # F2: sub-window means and the running means; an unusable sub-window breaks the chain
        self.vector = None
        if self.end is not None:
            end_p, end_q, end_n, gs = self.end
            if 2 * end_n >= 1 << gs:
                self.f2_means(end_p >> gs, end_q >> gs, cfg["fd_mean_shift"])
            else:
                self.have_prev = False
                self.dropped += 1

        # F1: sub-window accumulation, its length latched when it starts
        self.end = None
        if self.in_run:
            gs = self.sub_shift(cfg, gear) if self.cyc == 0 else self.sub_gs
            self.sub_gs = gs
            sum_p = self.sum_p + (self.in_p if self.in_ok else 0)
            sum_q = self.sum_q + (self.in_q if self.in_ok else 0)
            n_ok = self.n_ok + int(self.in_ok)
            if self.cyc >= (1 << gs) - 1:
                self.end = (sum_p, sum_q, n_ok, gs)
                self.cyc, self.sum_p, self.sum_q, self.n_ok = 0, 0, 0, 0
            else:
                self.cyc += 1
                self.sum_p, self.sum_q, self.n_ok = sum_p, sum_q, n_ok

        # F0: input register
        self.in_run, self.in_ok, self.in_p, self.in_q = True, bool(ok), int(p), int(q)

        self.capture = next_capture
        self.side = next_side
        self.drive, self.drive_valid = next_drive
        return out

    def f2_means(self, pa, qa, ms):
        if not self.init:
            self.acc_p = pa << ms
            self.acc_q = qa << ms
            self.init = True
            return
        mp = self.acc_p >> ms
        mq = self.acc_q >> ms
        pc = pa - mp
        qc = qa - mq
        self.acc_p += pc
        self.acc_q += qc
        self.vector = (pc, qc, qa, mq)

    def f4_vector(self, ps, qs, qa, mq, cfg):
        self.capture_next = False
        self.side_next = False
        counted = self.have_prev
        gear = self.gear
        qpeak = self.qpeak
        self.prev_p, self.prev_q, self.have_prev = ps, qs, True
        if gear >= 1:
            self.qpeak = max(self.qpeak, qa)
        if not counted:
            self.sign_p, self.sign_q = int(ps < 0), int(qs < 0)
            return

        # quadrant turns with hysteresis
        h = cfg["fd_hyst"]
        sign_p = 0 if ps > h else 1 if ps < -h else self.sign_p
        sign_q = 0 if qs > h else 1 if qs < -h else self.sign_q
        delta = (quadrant(sign_p, sign_q) - quadrant(self.sign_p, self.sign_q)) % 4
        if delta == 1:
            self.net += 1
        elif delta == 3:
            self.net -= 1
        elif delta == 2:
            self.doubles += 1
        self.sign_p, self.sign_q = sign_p, sign_q

        # window end: gear change, the capture run and the side run, against Qpeak before this vector
        self.wcount += 1
        if self.wcount < (1 << cfg["fd_window"]):
            return
        net, doubles = self.net, self.doubles
        last = gear == cfg["fd_last_gear"]
        allowed = (FD_DOUBLE_FRAC << cfg["fd_window"]) >> 4
        fast = doubles > allowed if last else doubles != 0
        slow = abs(net) <= cfg["fd_gear_turns"] and doubles == 0
        still = last and abs(net) < 4 and doubles <= allowed
        high = 16 * mq >= cfg["fd_q_frac"] * qpeak
        passed = still and high
        side = still and not high
        if fast and gear > 0:
            self.gear = gear - 1
        elif slow and not last:
            self.gear = gear + 1
        count = max(cfg["fd_capture_count"], 1)
        self.capture_next = passed and self.crun + 1 >= count
        self.side_next = side and self.srun + 1 >= count

        # count the run down on a window at the last gear that is not still; a low window clears it
        if passed:
            self.crun = min(self.crun + 1, FD_CRUN_MAX)
        elif last and not side:
            self.crun = max(self.crun - 1, 0)
        else:
            self.crun = 0
        self.srun = min(self.srun + 1, FD_CRUN_MAX) if side else 0
        if self.trace is not None:
            self.trace.append({"gear": gear, "net": net, "double": doubles != 0, "doubles": doubles, "pass": passed,
                               "side": side, "mq": mq, "qpeak": qpeak, "crun": self.crun,
                               "capture": self.capture_next, "side_pulse": self.side_next})
        self.net, self.doubles, self.wcount = 0, 0, 0


class CdrLoop:
    """Loop filter, phase accumulator, frequency detector and the lock detector one cycle behind the loop.

    An update of a cycle with cdr_enable clear writes 0 to every loop, lock and frequency-detector
    register, except tracking, which every cycle with cdr_acq_enable clear writes to 1, and
    raises no event. lock_lost, restore, slew and first_capture are registered pulses, high in the
    cycle after the cycle that raises them. at_limit is registered with the update, so the flag
    seen during a cycle is that of the update of the cycle before.
    """

    def __init__(self):
        self.fd = FreqDetector()
        self.captures = 0
        self.reset_loop()
        self.phase = 0

    def reset_loop(self):
        self.freq = 0
        self.inc = 0
        self.at_limit = False
        self.enabled = False
        self.lock_lost = False
        self.restore = False
        self.slew = False
        self.first_capture = False
        self.slew_count = 0
        self.fresh = True
        self.tracking = False
        self.last_window = None
        self.fd.clear()
        self.clear_lock()

    def clear_lock(self):
        self.terms = dict(NO_TERMS)
        self.window_count = 0
        self.nw = 0
        self.ne = 0
        self.fclip = 0
        self.f_start = 0
        self.captured = False
        self.lock = False
        self.capture_run = 0
        self.form_run = 0
        self.lock_run = 0
        self.run_clip = 0
        self.run_words = 0
        self.loss_run = 0
        self.capture_timer = 0
        self.relock_timer = 0
        self.relock_active = False

    @property
    def pi_code(self):
        return self.phase >> PH_FRAC

    @property
    def slewing(self):
        """The slew request or its counter, which keep the frequency detector stopped."""
        return self.slew or self.slew_count > 0

    @property
    def slew_stepping(self):
        return self.slew_count > CDR_SLEW_WAIT

    @property
    def slew_holding(self):
        return self.slew_count > 0

    def fd_run(self, cfg):
        """run of the frequency detector in this cycle, from the registered captured and slewing."""
        return bool(cfg["cdr_enable"] and cfg["cdr_acq_enable"] and not self.captured and not self.slewing)

    def minimum(self, cfg, tracking):
        return cfg["cdr_tr_min"] if tracking else max(1, cfg["cdr_tr_min"] >> 4)

    def loop_step(self, p_sum, ntr, valid, cfg, tracking=True):
        """Return the loop update of one cycle and the terms it registers for the lock detector.

        tracking is the detector form of the word, which sets its transition minimum. The slew
        and the drive are those registered during the cycle.
        """
        if not cfg["cdr_enable"]:
            return {"ok": False, "inc": 0, "f1": 0, "freq": 0, "at_limit": False, "terms": dict(NO_TERMS)}
        acq = bool(cfg["cdr_acq_enable"])
        limit = cfg["cdr_freq_limit"]
        freq = self.freq if self.enabled else 0
        holding = self.slew_holding

        # proportional path, or the slew against the learned frequency and its wait
        ok = bool(valid) and ntr >= self.minimum(cfg, tracking)
        pd = p_sum if ok else 0
        step_max = PI_STEP_MAX << PH_FRAC
        if self.slew_stepping:
            prop = (-1 if freq >= 0 else 1) * (CDR_SLEW_STEP << PH_FRAC)
        elif holding:
            prop = 0
        elif tracking:
            prop = rsh(pd << cfg.get("cdr_kp_gain", 0), cfg["cdr_kp_shift"])
        else:
            prop = rsh(pd << cfg["cdr_acq_kp_gain"], cfg.get("cdr_acq_kp_shift", 0))
        inc = min(max(prop + freq, -step_max), step_max)

        # integrator: P after capture, the frequency detector before
        iterm = 0
        if ok and not holding and (self.captured or not acq):
            iterm = rsh(pd, cfg["cdr_ki_shift"] if tracking else cfg["cdr_acq_ki_shift"])
        fterm = self.fd.drive if self.fd.drive_valid and not holding else 0
        f1 = freq + iterm + fterm
        new_freq = min(max(f1, -limit), limit)
        at_limit = f1 >= limit or f1 <= -limit
        terms = {"ok": ok, "ne": 0, "freq": new_freq, "clip": f1 - new_freq}
        return {"ok": ok, "inc": inc, "f1": f1, "freq": new_freq, "at_limit": at_limit, "terms": terms}

    def filter(self, p_sum, ntr, ne_word, valid, cfg, tracking=True, q_sum=0, mark=False):
        """Loop update of the word's P (end of t_m + 14), the frequency detector and the lock detector.

        mark tells that the word carries a tap or threshold swap mark. Returns the events of this
        cycle as their registers hold them during this cycle: at_limit of the update of the cycle
        before, lock_lost, restore, slew and first_capture.
        """
        events = {"at_limit": self.at_limit, "lock_lost": self.lock_lost, "restore": self.restore,
                  "slew": self.slew, "first_capture": self.first_capture}
        update = self.loop_step(p_sum, ntr, valid, cfg, tracking)
        run = self.fd_run(cfg)
        self.lock_lost = False
        self.restore = False
        self.slew = False
        self.first_capture = False
        if not cfg["cdr_enable"]:
            self.freq = 0
            self.inc = 0
            self.at_limit = False
            self.enabled = False
            self.slew_count = 0
            self.fresh = True
            self.fd.step(False, False, 0, 0, cfg)
            self.clear_lock()
            self.tracking = not cfg["cdr_acq_enable"]
            return events

        # frequency detector on this cycle's word, with captured and slewing as registered
        capture, side = self.fd.capture, self.fd.side
        self.fd.step(run, update["ok"], p_sum if update["ok"] else 0, q_sum if update["ok"] else 0, cfg, mark)

        # lock detector on the terms registered last cycle, with the flags before this update; a
        # restore request wins over a capture, and a side pulse requests a slew alone
        side = side and bool(cfg["cdr_acq_enable"]) and not self.captured
        self.detect(cfg, capture and not events["restore"])
        self.slew = self.slew or side
        if not cfg["cdr_acq_enable"] and not self.tracking:
            self.tracking = True
            self.capture_run = 0
            self.form_run = 0

        # slew counter
        if events["slew"]:
            self.slew_count = max(cfg["fd_slew_cycles"], 1) + CDR_SLEW_WAIT
        elif self.slew_count:
            self.slew_count -= 1

        # loop registers
        self.inc = update["inc"]
        self.freq = update["freq"]
        self.at_limit = update["at_limit"]
        self.enabled = True
        self.terms = dict(update["terms"], ne=int(ne_word))
        return events

    def detect(self, cfg, capture):
        """Add the registered terms to the window totals, judge the window in its last cycle, and
        take a capture pulse of the frequency detector."""
        terms = self.terms
        if terms["ok"]:
            self.nw = min(self.nw + 1, COUNT_MAX)
            self.ne = min(self.ne + terms["ne"], COUNT_MAX)
        self.fclip = min(max(self.fclip + terms["clip"], -CLIP_MAX), CLIP_MAX)
        pulse = bool(capture) and bool(cfg["cdr_acq_enable"]) and not self.captured

        if self.window_count >= (1 << cfg["lock_window"]) - 1:
            self.judge(cfg, terms["freq"], pulse)
            self.window_count = 0
            self.nw = 0
            self.ne = 0
            self.fclip = 0
            self.f_start = terms["freq"]
        else:
            self.window_count += 1
            if pulse:
                self.set_captured()
                self.capture_run = 0
                self.form_run = 0

    def set_captured(self):
        """Capture: the capture timer restarts, the relock timer stops, a fresh capture is the first."""
        self.captured = True
        self.captures += 1
        self.capture_timer = 0
        self.relock_active = False
        if self.fresh:
            self.first_capture = True
        self.fresh = False

    def judge(self, cfg, freq, pulse=False):
        """Apply one finished window and a capture pulse of the same cycle to capture, form, lock and the timeouts."""
        acq = bool(cfg["cdr_acq_enable"])
        captured, tracking, lock = self.captured, self.tracking, self.lock
        counted = self.nw >= cfg["lock_min_words"]
        f_ok = abs(freq - self.f_start) <= cfg["lock_freq_thr"]
        e_ok = self.ne <= cfg["lock_e_max"]
        good = captured and tracking and f_ok and e_ok
        c_ok = None
        run = None
        lock_count = max(cfg["lock_count"], 1)
        loss_count = max(cfg["loss_count"], 1)
        form_count = max(cfg["form_count"], 1)
        new_captured, new_tracking, new_lock = captured or pulse, tracking, lock
        lost = False
        restore = False
        slew = False

        if counted:
            # capture run without acquisition, form run
            if not captured and not acq:
                self.capture_run = self.capture_run + 1 if f_ok else 0
                if self.capture_run >= lock_count:
                    new_captured = True
            elif captured and acq and not tracking:
                self.form_run = self.form_run + 1 if e_ok else 0
                if self.form_run >= form_count:
                    new_tracking = True

            # lock and loss runs
            if not lock:
                if good:
                    self.lock_run += 1
                    self.run_clip = min(max(self.run_clip + self.fclip, -CLIP_MAX), CLIP_MAX)
                    self.run_words = min(self.run_words + self.nw, RUN_WORDS_MAX)
                else:
                    self.clear_lock_run()

                # the clamp residue of the whole run, in units of P per informative word
                if self.lock_run >= lock_count:
                    run = (self.run_clip, self.run_words)
                    c_ok = (abs(self.run_clip) << cfg["cdr_ki_shift"]) <= (self.run_words << cfg["lock_clip_shift"])
                    if c_ok:
                        new_lock = True
                    else:
                        self.clear_lock_run()
            else:
                self.loss_run = self.loss_run + 1 if not good else 0
                if self.loss_run >= loss_count:
                    new_lock = False
                    lost = True
                    if acq:
                        new_captured = False
                        new_tracking = False
        setting = (new_captured and not captured) or (new_lock and not lock)

        # timeouts, counted window or not
        if acq:
            if captured and not lock:
                self.capture_timer = min(self.capture_timer + 1, TIMER_MAX)
                timeout = cfg["capture_timeout"]
                if timeout != 0 and self.capture_timer >= timeout and not setting:
                    new_captured = False
                    new_tracking = False
                    restore = True
                    slew = True
            if self.relock_active and not captured:
                self.relock_timer = min(self.relock_timer + 1, TIMER_MAX)
                timeout = cfg["relock_timeout"]
                if timeout != 0 and self.relock_timer >= timeout and not setting:
                    restore = True
                    self.relock_active = False
        if new_captured and not captured:
            self.set_captured()
        if lost:
            self.relock_timer = 0
            self.relock_active = True

        # restart the runs of a flag that changes
        if new_captured != captured or new_tracking != tracking:
            self.capture_run = 0
            self.form_run = 0
        if new_lock != lock:
            self.clear_lock_run()
            self.loss_run = 0
        self.captured, self.tracking, self.lock = new_captured, new_tracking, new_lock
        self.lock_lost = lost
        self.restore = restore
        self.slew = slew
        if restore:
            self.fresh = True
        self.last_window = {"counted": counted, "ne": self.ne, "nw": self.nw, "freq": freq, "fclip": self.fclip,
                            "f_ok": f_ok, "e_ok": e_ok, "c_ok": c_ok, "run": run, "pulse": pulse,
                            "captured": (captured, new_captured), "tracking": (tracking, new_tracking),
                            "lock": (lock, new_lock), "lost": lost, "restore": restore, "slew": slew}

    def clear_lock_run(self):
        self.lock_run = 0
        self.run_clip = 0
        self.run_words = 0

    def advance_phase(self, inc):
        """Phase accumulator update at the end of t_m + 15."""
        self.phase = (self.phase + inc) % (1 << PH_W)
