"""CDR phase detector, loop filter, capture and lock."""

import numpy as np

from .fixed import PH_FRAC, PH_W, PI_STEP_MAX

COUNT_MAX = (1 << 32) - 1


def phase_detector(d, e, d_prev, e_prev, tables, e_thr, sat_lane=None, sat_prev=False):
    """Return P, NTR and NE of one S10 word, leaving out the terms of marked lanes."""
    d = np.asarray(d, dtype=np.int64)
    e = np.asarray(e, dtype=np.int64)
    marked = np.zeros(len(d), dtype=bool) if sat_lane is None else np.asarray(sat_lane, dtype=bool)
    d_before = np.concatenate([[d_prev], d[:-1]])
    e_before = np.concatenate([[e_prev], e[:-1]])
    marked_before = np.concatenate([[bool(sat_prev)], marked[:-1]])
    transition = (d != d_before) & ~marked & ~marked_before
    term = (tables.tau_level[d] - e_before) * tables.level[d]
    p_sum = int(np.where(transition, term, 0).sum())
    return p_sum, int(transition.sum()), int(((np.abs(e) > e_thr) & ~marked).sum())


class CdrLoop:
    """Loop filter, phase accumulator and lock detector state.

    The update of a cycle with cdr_enable clear writes 0 to every loop and lock register, so
    they read 0 from the cycle after the first disabled cycle, and it raises no event.
    lock_lost is a registered pulse, high in the cycle after the judging cycle in which
    cdr_lock clears.
    """

    def __init__(self):
        self.reset_loop()
        self.phase = 0

    def reset_loop(self):
        self.freq = 0
        self.direction = 0
        self.inc = 0
        self.at_limit = False
        self.lock_lost = False
        self.clear_lock()

    def clear_lock(self):
        self.window_count = 0
        self.nw = 0
        self.sabs = 0
        self.spd = 0
        self.ne = 0
        self.lim = False
        self.f_start = 0
        self.captured = False
        self.capture_run = 0
        self.lock = False
        self.lock_run = 0

    @property
    def pi_code(self):
        return self.phase >> PH_FRAC

    def loop_step(self, p_sum, ntr, valid, cfg):
        """Return ok, inc, f1, the new freq and direction, and at_limit of one update."""
        if not cfg["cdr_enable"]:
            return {"ok": False, "inc": 0, "f1": 0, "freq": 0, "direction": 0, "at_limit": False}
        ok = bool(valid) and ntr >= cfg["cdr_tr_min"]
        pd = p_sum if ok else 0
        step_max = PI_STEP_MAX << PH_FRAC
        inc = min(max((pd >> cfg["cdr_kp_shift"]) + self.freq, -step_max), step_max)
        if cfg["cdr_acq_enable"] and not self.captured:
            sweep = -cfg["cdr_sweep_step"] if self.direction else cfg["cdr_sweep_step"]
        else:
            sweep = 0
        f1 = self.freq + (((pd >> cfg["cdr_ki_shift"]) + sweep) if ok else 0)
        limit = cfg["cdr_freq_limit"]
        direction = self.direction
        if sweep != 0 and f1 >= cfg["cdr_sweep_limit"]:
            direction = 1
        if sweep != 0 and f1 <= -cfg["cdr_sweep_limit"]:
            direction = 0
        return {"ok": ok, "inc": inc, "f1": f1, "freq": min(max(f1, -limit), limit),
                "direction": direction, "at_limit": f1 >= limit or f1 <= -limit}

    def filter(self, p_sum, ntr, ne_word, valid, cfg):
        """Loop update at the end of the cycle of the word's P (t_m + 13).

        Returns the events of this cycle: at_limit of this update, and lock_lost as the
        registered pulse holds it during this cycle.
        """
        events = {"at_limit": False, "lock_lost": self.lock_lost}
        direction = self.direction
        update = self.loop_step(p_sum, ntr, valid, cfg)
        self.inc = update["inc"]
        self.freq = update["freq"]
        self.direction = update["direction"]
        self.at_limit = update["at_limit"]
        self.lock_lost = False
        if not cfg["cdr_enable"]:
            self.clear_lock()
            return events
        events["at_limit"] = self.at_limit

        # window counts
        if update["ok"]:
            self.nw += 1
            self.sabs = min(self.sabs + abs(p_sum), COUNT_MAX)
            self.spd = min(max(self.spd + p_sum, -COUNT_MAX), COUNT_MAX)
            self.ne = min(self.ne + ne_word, COUNT_MAX)
        self.lim = self.lim or self.at_limit

        # judge the window in its last cycle
        window = cfg["lock_window"]
        if self.window_count >= (1 << window) - 1:
            self.lock_lost = self.judge(cfg, direction)
            self.window_count = 0
            self.nw = 0
            self.sabs = 0
            self.spd = 0
            self.ne = 0
            self.lim = False
            self.f_start = self.freq
        else:
            self.window_count += 1
        return events

    def judge(self, cfg, direction):
        """Apply one finished window to capture and lock; returns True on loss of lock.

        direction is the sweep direction before the judging cycle's update.
        """
        window = cfg["lock_window"]
        if self.nw < cfg["lock_min_words"]:
            return False
        pd_ok = (self.sabs >> window) <= cfg["lock_pd_thr"]
        sweeping = cfg["cdr_acq_enable"] and not self.captured and cfg["cdr_sweep_step"] != 0
        pull = self.spd if direction else -self.spd
        cap_ok = pull >= cfg["cdr_capture_thr"] << window if sweeping else pd_ok
        f_ok = abs(self.freq - self.f_start) <= cfg["lock_freq_thr"] and not self.lim
        e_ok = self.ne <= cfg["lock_e_max"]
        good = self.captured and pd_ok and f_ok and e_ok
        lock_count = max(cfg["lock_count"], 1)
        loss_count = max(cfg["loss_count"], 1)

        # capture run
        if not self.captured:
            self.capture_run = self.capture_run + 1 if cap_ok else 0
            if self.capture_run >= lock_count:
                self.captured = True
                self.capture_run = 0
        else:
            self.capture_run = self.capture_run + 1 if not pd_ok else 0
            if self.capture_run >= loss_count:
                self.captured = False
                self.capture_run = 0

        # lock run
        lost = False
        if not self.lock:
            self.lock_run = self.lock_run + 1 if good else 0
            if self.lock_run >= lock_count:
                self.lock = True
                self.lock_run = 0
        else:
            self.lock_run = self.lock_run + 1 if not good else 0
            if self.lock_run >= loss_count:
                self.lock = False
                self.lock_run = 0
                lost = True
        return lost

    def advance_phase(self, inc):
        """Phase accumulator update at the end of t_m + 14."""
        self.phase = (self.phase + inc) % (1 << PH_W)
