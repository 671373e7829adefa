"""Level tables derived from a threshold bank."""

from dataclasses import dataclass, field

import numpy as np

from .fixed import LEVEL_W, sat

N_LEVELS = 4
N_THR = 3
DEFAULT_LEVELS = (-48, -16, 16, 48)


@dataclass
class ThrBank:
    """Threshold bank as software programs it."""

    level: tuple = DEFAULT_LEVELS
    toff: tuple = (0, 0, 0)
    alpha: int = 0
    tau: int = 0
    manual: int = 0

    def copy(self):
        return ThrBank(tuple(self.level), tuple(self.toff), self.alpha, self.tau, self.manual)


@dataclass
class Tables:
    """Derived tables used by the DFE, the CDR and the MLSE."""

    ref: np.ndarray = field(default_factory=lambda: np.zeros((4, 4), dtype=np.int64))
    spec_thr: np.ndarray = field(default_factory=lambda: np.zeros((3, 4), dtype=np.int64))
    level: np.ndarray = field(default_factory=lambda: np.zeros(4, dtype=np.int64))
    tau_level: np.ndarray = field(default_factory=lambda: np.zeros(4, dtype=np.int64))


def alpha_level(alpha, level):
    """Return aL[b] = (alpha*L[b] + 32) >>> 6."""
    return (int(alpha) * np.asarray(level, dtype=np.int64) + 32) >> 6


_TABLE_CACHE = {}


def make_tables(bank):
    """Derive ref, spec_thr, level and tau_level from a bank, once per distinct bank."""
    key = (tuple(int(v) for v in bank.level), tuple(int(v) for v in bank.toff), int(bank.alpha), int(bank.tau),
           bool(bank.manual))
    tables = _TABLE_CACHE.get(key)
    if tables is None:
        tables = _derive_tables(bank)

        # share the arrays read-only, so that a caller that modifies one fails instead of changing the cache
        for array in (tables.ref, tables.spec_thr, tables.level, tables.tau_level):
            array.setflags(write=False)
        if len(_TABLE_CACHE) > 4096:
            _TABLE_CACHE.clear()
        _TABLE_CACHE[key] = tables
    return tables


def _derive_tables(bank):
    level = np.array(bank.level, dtype=np.int64)
    toff = np.array(bank.toff, dtype=np.int64)
    a_level = alpha_level(bank.alpha, level)

    # thresholds
    if bank.manual:
        thr = toff.copy()
    else:
        thr = sat(((level[:-1] + level[1:]) >> 1) + toff, LEVEL_W)

    # references and speculative thresholds
    ref = level[:, None] + a_level[None, :]
    spec_thr = thr[:, None] + a_level[None, :]
    tau_level = sat((int(bank.tau) * level + 32) >> 6, LEVEL_W)
    return Tables(ref=ref, spec_thr=spec_thr, level=level.copy(), tau_level=tau_level)


DEFAULT_TABLES = make_tables(ThrBank())


def pack_tables(tables):
    """Pack the tables as the jw_thr_tables_t struct (ref_val in the top bits)."""
    value = 0
    offset = 0
    for a in range(4):
        value |= (int(tables.tau_level[a]) & 0xFF) << (offset + 8 * a)
    offset += 32
    for a in range(4):
        value |= (int(tables.level[a]) & 0xFF) << (offset + 8 * a)
    offset += 32
    for j in range(3):
        for b in range(4):
            value |= (int(tables.spec_thr[j][b]) & 0x1FF) << (offset + 9 * (4 * j + b))
    offset += 108
    for a in range(4):
        for b in range(4):
            value |= (int(tables.ref[a][b]) & 0x1FF) << (offset + 9 * (4 * a + b))
    return value


def pack_flags(valid=0, sat=0, tap_mark=0, thr_mark=0):
    """Pack jw_flags_t (valid in the top bit)."""
    return (int(valid) << 3) | (int(sat) << 2) | (int(tap_mark) << 1) | int(thr_mark)


def unpack_flags(value):
    value = int(value)
    return {"valid": (value >> 3) & 1, "sat": (value >> 2) & 1, "tap_mark": (value >> 1) & 1,
            "thr_mark": value & 1}
