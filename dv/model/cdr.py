"""CDR phase detector, loop filter, capture and lock."""

import numpy as np

from .fixed import CDR_NORM_MSB_MIN, PH_FRAC, PH_W, PI_STEP_MAX

COUNT_MAX = (1 << 32) - 1
RES_MIN = -(1 << 31)
RES_MAX = (1 << 31) - 1
CLIP_MAX = (1 << 31) - 1
RUN_WORDS_MAX = (1 << 24) - 1
TIMER_MAX = (1 << 8) - 1

NO_TERMS = {"ok": False, "ne": 0, "freq": 0, "turn": False, "down": False, "pull": 0, "clip": 0}


def msb(value):
    """Position of the leading one of a positive count."""
    return int(value).bit_length() - 1


def rsh(value, shift):
    """Right shift that rounds half up."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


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


def phase_detector(d, e, x, d_prev, x_prev, tables, e_thr, sat_lane=None, sat_prev=False,
                   tracking=True):
    """Return P, NTR and NE of one S10 word with its delayed x."""
    terms, used = detector_terms(d, x, d_prev, x_prev, tables, sat_lane, sat_prev, tracking)
    marked = np.zeros(len(terms), dtype=bool) if sat_lane is None else np.asarray(sat_lane, dtype=bool)
    ntr = int(used.sum())
    ne = int(((np.abs(np.asarray(e, dtype=np.int64)) > e_thr) & ~marked).sum())
    return normalize(int(terms.sum()), ntr), ntr, ne


class CdrLoop:
    """Loop filter, phase accumulator, and the lock detector one cycle behind the loop.

    An update of a cycle with cdr_enable clear writes 0 to every loop and lock register,
    except tracking, which every cycle with cdr_acq_enable clear writes to 1, and raises no
    event. lock_lost and restore are registered pulses, high in the cycle after the judging
    cycle that raises them. at_limit is registered with the update, so the flag seen during a
    cycle is that of the update of the cycle before.
    """

    def __init__(self):
        self.reset_loop()
        self.phase = 0

    def reset_loop(self):
        self.freq = 0
        self.direction = 0
        self.inc = 0
        self.at_limit = False
        self.enabled = False
        self.lock_lost = False
        self.restore = False
        self.tracking = False
        self.last_window = None
        self.clear_lock()

    def clear_lock(self):
        self.terms = dict(NO_TERMS)
        self.window_count = 0
        self.nw = 0
        self.ne = 0
        self.res = 0
        self.fclip = 0
        self.turn = False
        self.down_turn = False
        self.sweep_up = False
        self.f_start = 0
        self.captured = False
        self.lock = False
        self.capture_run = 0
        self.run_sum = 0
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

    def loop_step(self, p_sum, ntr, valid, cfg, tracking=True):
        """Return the loop update of one cycle and the terms it registers for the lock detector.

        tracking is the detector form of the word, which sets its transition minimum.
        """
        if not cfg["cdr_enable"]:
            return {"ok": False, "inc": 0, "f1": 0, "freq": 0, "direction": 0, "at_limit": False,
                    "terms": dict(NO_TERMS)}
        acq = bool(cfg["cdr_acq_enable"])
        limit = cfg["cdr_freq_limit"]
        top = min(cfg["cdr_sweep_limit"], limit)
        step = cfg["cdr_sweep_step"]

        # preset in the first enabled cycle
        freq, direction = self.freq, self.direction
        if not self.enabled:
            freq, direction = (-top if acq else 0), 0

        # proportional path and integrator
        minimum = cfg["cdr_tr_min"] if tracking else max(1, cfg["cdr_tr_min"] >> 4)
        ok = bool(valid) and ntr >= minimum
        pd = p_sum if ok else 0
        step_max = PI_STEP_MAX << PH_FRAC
        if tracking:
            prop = rsh(pd << cfg.get("cdr_kp_gain", 0), cfg["cdr_kp_shift"])
        else:
            prop = rsh(pd << cfg["cdr_acq_kp_gain"], cfg.get("cdr_acq_kp_shift", 0))
        inc = min(max(prop + freq, -step_max), step_max)
        if acq and not self.captured:
            sweep = -step if direction else step
        else:
            sweep = 0
        iterm = rsh(pd, cfg["cdr_ki_shift"] if tracking else cfg["cdr_acq_ki_shift"]) if ok else 0
        f1 = freq + iterm + (sweep if ok else 0)
        new_freq = min(max(f1, -limit), limit)
        at_limit = f1 >= limit or f1 <= -limit

        # turn the sweep at either end
        new_direction = direction
        if sweep != 0 and f1 >= top:
            new_direction = 1
        if sweep != 0 and f1 <= -top:
            new_direction = 0

        # terms for the lock detector
        need = (step * cfg["capture_frac"]) >> 4
        pull = ((iterm if direction else -iterm) - need) if ok and sweep != 0 else 0
        terms = {"ok": ok, "ne": 0, "freq": new_freq, "turn": new_direction != direction,
                 "down": bool(new_direction), "pull": pull, "clip": f1 - new_freq}
        return {"ok": ok, "inc": inc, "f1": f1, "freq": new_freq, "direction": new_direction,
                "at_limit": at_limit, "terms": terms}

    def filter(self, p_sum, ntr, ne_word, valid, cfg, tracking=True):
        """Loop update of the word's P (end of t_m + 14) and the lock detector of this cycle.

        Returns the events of this cycle as their registers hold them during this cycle:
        at_limit of the update of the cycle before, lock_lost and restore.
        """
        events = {"at_limit": self.at_limit, "lock_lost": self.lock_lost, "restore": self.restore}
        update = self.loop_step(p_sum, ntr, valid, cfg, tracking)
        self.lock_lost = False
        self.restore = False
        if not cfg["cdr_enable"]:
            self.freq = 0
            self.direction = 0
            self.inc = 0
            self.at_limit = False
            self.enabled = False
            self.clear_lock()
            self.tracking = not cfg["cdr_acq_enable"]
            return events

        # lock detector on the terms registered last cycle, with the flags before this update
        self.detect(cfg)
        if not cfg["cdr_acq_enable"] and not self.tracking:
            self.tracking = True
            self.capture_run = 0
            self.run_sum = 0
            self.form_run = 0

        # loop registers
        self.inc = update["inc"]
        self.freq = update["freq"]
        self.direction = 0 if self.sweep_up else update["direction"]
        self.sweep_up = False
        self.at_limit = update["at_limit"]
        self.enabled = True
        self.terms = dict(update["terms"], ne=int(ne_word))
        return events

    def detect(self, cfg):
        """Add the registered terms to the window totals and judge the window in its last cycle."""
        terms = self.terms
        if terms["ok"]:
            self.nw = min(self.nw + 1, COUNT_MAX)
            self.ne = min(self.ne + terms["ne"], COUNT_MAX)
            self.res = min(max(self.res + terms["pull"], RES_MIN), RES_MAX)
        self.turn = self.turn or terms["turn"]
        self.down_turn = self.down_turn or (terms["turn"] and terms["down"])
        self.fclip = min(max(self.fclip + terms["clip"], -CLIP_MAX), CLIP_MAX)

        if self.window_count >= (1 << cfg["lock_window"]) - 1:
            self.judge(cfg, terms["freq"])
            self.window_count = 0
            self.nw = 0
            self.ne = 0
            self.res = 0
            self.fclip = 0

            # a restore marks the next window as turned, so that it never counts toward capture
            self.turn = self.restore
            self.down_turn = False
            self.f_start = terms["freq"]
        else:
            self.window_count += 1

    def judge(self, cfg, freq):
        """Apply one finished window to capture, form, lock and the timeouts."""
        acq = bool(cfg["cdr_acq_enable"])
        captured, tracking, lock = self.captured, self.tracking, self.lock
        counted = self.nw >= cfg["lock_min_words"]
        f_ok = abs(freq - self.f_start) <= cfg["lock_freq_thr"]
        e_ok = self.ne <= cfg["lock_e_max"]
        cap_ok = not self.turn if acq else f_ok
        good = captured and tracking and f_ok and e_ok
        c_ok = None
        run = None
        lock_count = max(cfg["lock_count"], 1)
        loss_count = max(cfg["loss_count"], 1)
        form_count = max(cfg["form_count"], 1)
        new_captured, new_tracking, new_lock = captured, tracking, lock
        lost = False
        restore = False

        if counted:
            # capture run and its sum, form run
            if not captured:
                if cap_ok:
                    self.capture_run += 1
                    if acq:
                        self.run_sum = min(max(self.run_sum + self.res, RES_MIN), RES_MAX)
                else:
                    self.capture_run = 0
                    self.run_sum = 0
                if self.capture_run >= lock_count:
                    if not acq or self.run_sum > 0:
                        new_captured = True
                    else:
                        self.capture_run = 0
                        self.run_sum = 0
            elif acq and not tracking:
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
                        self.sweep_up = True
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
            if self.relock_active and not captured:
                self.relock_timer = min(self.relock_timer + 1, TIMER_MAX)
                timeout = cfg["relock_timeout"]
                if timeout != 0 and self.relock_timer >= timeout and not setting:
                    restore = True
                    self.relock_active = False

            # a downward pass must run on the committed banks
            if self.down_turn:
                restore = True
        if new_captured and not captured:
            self.capture_timer = 0
            self.relock_active = False
        if lost:
            self.relock_timer = 0
            self.relock_active = True

        # restart the runs of a flag that changes
        if new_captured != captured or new_tracking != tracking:
            self.capture_run = 0
            self.run_sum = 0
            self.form_run = 0
        if new_lock != lock:
            self.clear_lock_run()
            self.loss_run = 0
        self.captured, self.tracking, self.lock = new_captured, new_tracking, new_lock
        self.lock_lost = lost
        self.restore = restore
        self.last_window = {"counted": counted, "turn": self.turn, "down_turn": self.down_turn, "res": self.res, "ne": self.ne,
                            "nw": self.nw, "freq": freq, "fclip": self.fclip, "f_ok": f_ok,
                            "e_ok": e_ok, "c_ok": c_ok, "run": run,
                            "captured": (captured, new_captured), "tracking": (tracking, new_tracking),
                            "lock": (lock, new_lock), "lost": lost, "restore": restore}

    def clear_lock_run(self):
        self.lock_run = 0
        self.run_clip = 0
        self.run_words = 0

    def advance_phase(self, inc):
        """Phase accumulator update at the end of t_m + 15."""
        self.phase = (self.phase + inc) % (1 << PH_W)
