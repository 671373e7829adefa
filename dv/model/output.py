"""Precoding removal, Gray demapping and PRBS31."""

import numpy as np

GRAY_BITS = np.array([[0, 0], [0, 1], [1, 1], [1, 0]], dtype=np.int64)
PRBS_LEN = 31
PRBS_TAP = 28
COUNT_MAX = (1 << 32) - 1


def gray_bits(d, carry, precode):
    """Return the bits of one word in time order (MSB then LSB per lane) and the new carry."""
    d = np.asarray(d, dtype=np.int64)
    if precode:
        previous = np.concatenate([[carry], d[:-1]])
        g = (d + previous) % 4
    else:
        g = d
    return GRAY_BITS[g].reshape(-1), int(d[-1])


def bits_to_int(bits):
    """Bit j of the result is bits[j]."""
    packed = np.packbits(np.asarray(bits) != 0, bitorder="little")
    return int.from_bytes(packed.tobytes(), "little")


def int_to_bits(value, count):
    value = int(value)
    return np.array([(value >> j) & 1 for j in range(count)], dtype=np.int64)


def prbs_extend(history, count):
    """Continue b[k] = b[k-28] ^ b[k-31] for count bits after the 31-bit history (oldest first)."""
    bits = np.zeros(PRBS_LEN + count, dtype=np.int64)
    bits[:PRBS_LEN] = history

    # step 28 bits at a time, the shortest lag of the recurrence
    for start in range(PRBS_LEN, PRBS_LEN + count, PRBS_TAP):
        stop = min(start + PRBS_TAP, PRBS_LEN + count)
        bits[start:stop] = bits[start - PRBS_TAP:stop - PRBS_TAP] ^ bits[start - PRBS_LEN:stop - PRBS_LEN]
    return bits[PRBS_LEN:]


class PrbsGenerator:
    def __init__(self):
        self.history = [1] * PRBS_LEN

    def peek(self, count):
        return prbs_extend(self.history, count)

    def advance(self, count):
        bits = self.peek(count)
        self.history = np.concatenate([np.asarray(self.history, dtype=np.int64), bits])[-PRBS_LEN:]
        return bits


def prbs_mismatches(history, bits):
    """Mismatches of every bit of a word predicted from the 31 bits before it."""
    stream = np.concatenate([np.asarray(history, dtype=np.int64), np.asarray(bits)])
    k = np.arange(PRBS_LEN, len(stream))
    predicted = stream[k - PRBS_TAP] ^ stream[k - PRBS_LEN]
    return int(np.count_nonzero(predicted != stream[k]))


class PrbsChecker:
    """Self-synchronizing checker, split into its compare cycle and its update cycle.

    compare() runs with the first-stage word (Sdet + 1) and apply() with the same word two
    cycles later (Sdet + 3), where the counters, the sync bit and the loss event change.
    """

    def __init__(self):
        self.history = [0] * PRBS_LEN
        self.previous_ok = False
        self.sync = False
        self.err_count = 0
        self.los_count = 0

    def compare(self, bits, valid, enable, los_thr):
        """Return the pending result (counted, errs, los_thr) of one word and load the history."""
        counted = bool(valid and enable and self.previous_ok)
        errs = prbs_mismatches(self.history, bits) if counted else 0
        if valid:
            self.history = list(np.asarray(bits)[-PRBS_LEN:])
        self.previous_ok = bool(valid and enable)
        return counted, errs, int(los_thr)

    def apply(self, pending):
        """Update counters and sync from a pending result; returns True on a loss of sync."""
        counted, errs, los_thr = pending
        if not counted:
            return False
        lost = False
        self.err_count = min(self.err_count + errs, COUNT_MAX)
        if errs > los_thr:
            if self.sync:
                self.los_count = min(self.los_count + 1, COUNT_MAX)
                lost = True
            self.sync = False
        elif errs == 0:
            self.sync = True
        return lost
