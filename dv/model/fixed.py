"""Fixed-point helpers and package parameters."""

import re
from pathlib import Path

import numpy as np

PKG_PATH = Path(__file__).resolve().parents[2] / "rtl" / "jw_rxdsp_pkg.sv"


def read_package(path=PKG_PATH):
    """Return the integer localparams of the package, evaluating simple sums in order."""
    values = {}
    pattern = re.compile(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);")
    for name, expression in pattern.findall(Path(path).read_text()):
        expression = expression.strip()
        if not re.fullmatch(r"[\w\s+\-*()]+", expression):
            continue
        tokens = re.findall(r"[A-Za-z_]\w*", expression)
        if all(token in values for token in tokens):
            values[name] = int(eval(expression, {"__builtins__": {}}, dict(values)))
    return values


PKG = read_package()

N_LANES_DEFAULT = PKG["N_LANES_DEFAULT"]
N_TAPS = PKG["N_TAPS"]
MAIN_TAP = PKG["MAIN_TAP"]
N_PRE = PKG["N_PRE"]
TAP_ONE = PKG["TAP_ONE"]
X_W = PKG["X_W"]
Y_W = PKG["Y_W"]
E_W = PKG["E_W"]
LEVEL_W = PKG["LEVEL_W"]
REF_W = PKG["REF_W"]
MLSE_WIN = PKG["MLSE_WIN"]
MLSE_WARM = PKG["MLSE_WARM"]
MLSE_LOOK = PKG["MLSE_LOOK"]
BM_DIFF_W = PKG["BM_DIFF_W"]
BM_W = PKG["BM_W"]
PM_W = PKG["PM_W"]
MLSE_LAT = PKG["MLSE_LAT"]
BL_ACC_W = PKG["BL_ACC_W"]
BL_FRAC = PKG["BL_FRAC"]
PH_W = PKG["PH_W"]
PH_FRAC = PKG["PH_FRAC"]
FREQ_W = PKG["FREQ_W"]
PI_STEP_MAX = PKG["PI_STEP_MAX"]
CDR_NORM_MSB_MIN = PKG["CDR_NORM_MSB_MIN"]
CNT_W = PKG["CNT_W"]
STAGE_IN = PKG["STAGE_IN"]
STAGE_XC = PKG["STAGE_XC"]
STAGE_X = PKG["STAGE_X"]
STAGE_Y = PKG["STAGE_Y"]
STAGE_DFE = PKG["STAGE_DFE"]
STAGE_PI = PKG["STAGE_PI"]
OUT_LAT_DFE = PKG["OUT_LAT_DFE"]
OUT_LAT_MLSE = PKG["OUT_LAT_MLSE"]


def sat(value, width):
    """Clip to the signed range of width bits (scalars or arrays)."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.minimum(np.maximum(value, low), high)
    return min(max(value, low), high)


def clipped(value, width):
    """True where sat() would change the value."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return (value < low) | (value > high)


def wrap_signed(value, width):
    """Two's-complement reading of the low width bits."""
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def to_signed_array(value, width):
    """Vectorized wrap_signed for integer arrays."""
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >> (width - 1), value - (1 << width), value)


def pack_lanes(values, width):
    """Pack lane values into one integer, lane i at bits width*i."""
    mask = (1 << width) - 1
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & mask) << (width * lane)
    return word


def unpack_lanes(word, width, n_lanes, signed=True):
    """Split an integer into lane values, lane i at bits width*i."""
    mask = (1 << width) - 1
    word = int(word)
    lanes = [(word >> (width * lane)) & mask for lane in range(n_lanes)]
    out = np.array(lanes, dtype=np.int64)
    return to_signed_array(out, width) if signed else out
