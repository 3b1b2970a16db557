# =============================================================================
# cordic.py : hyperbolic CORDIC logarithm, bit-exact
# =============================================================================

import math

import numpy as np

MANT_BITS  = 12
XY_SHIFT   = 7       # mantissa units 2^-11 to variable units 2^-18
Z_FRAC     = 18
OUT_SHIFT  = 6       # 2^-17 to Q4.11
LN2        = 90852   # round(ln 2 * 2^17)

# hyperbolic shift schedule, 4 and 13 repeated
SCHEDULE = (1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15)

ATANH = {s: int(math.floor(math.atanh(2.0 ** -s) * (1 << Z_FRAC) + 0.5))
         for s in range(1, 16)}

# variable widths, for the range checks of the self-tests
X_WIDTH = 20
Y_WIDTH = 21
Z_WIDTH = 20


def normalize(value):
    """12-bit mantissa with bit 11 set and the leading-one position."""
    position = value.bit_length() - 1
    return value << (MANT_BITS - 1 - position), position


def vectoring(x, y, trace=None):
    """Hyperbolic vectoring from (x, y, 0); returns z in units of 2^-18."""
    z = 0
    for shift in SCHEDULE:
        if y >= 0:
            x, y, z = x - (y >> shift), y - (x >> shift), z + ATANH[shift]
        else:
            x, y, z = x + (y >> shift), y + (x >> shift), z - ATANH[shift]
        if trace is not None:
            trace.append((x, y, z))
    return z


def cordic_ln(live, remain, trace=None):
    """Lane result ln(L / M) in Q4.11 for integers 1 <= M <= L <= 4095.

    No shortcut is taken for M = L; the pile-up unit bypasses H = 0 itself.
    """
    if not 1 <= remain <= live <= 4095:
        raise ValueError(f"operands out of range: L={live} M={remain}")
    mant_live, exp_live = normalize(live)
    mant_remain, exp_remain = normalize(remain)
    z = vectoring((mant_live + mant_remain) << XY_SHIFT,
                  (mant_live - mant_remain) << XY_SHIFT, trace)
    total = (exp_live - exp_remain) * LN2 + z
    return (total + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT


def cordic_ln_array(live, remain):
    """Vectorized cordic_ln over int64 arrays, same arithmetic."""
    live = np.asarray(live, dtype=np.int64)
    remain = np.asarray(remain, dtype=np.int64)

    def norm(value):
        position = np.floor(np.log2(value)).astype(np.int64)
        return value << (MANT_BITS - 1 - position), position

    mant_live, exp_live = norm(live)
    mant_remain, exp_remain = norm(remain)
    x = (mant_live + mant_remain) << XY_SHIFT
    y = (mant_live - mant_remain) << XY_SHIFT
    z = np.zeros_like(x)
    for shift in SCHEDULE:
        up = y >= 0
        x, y, z = (np.where(up, x - (y >> shift), x + (y >> shift)),
                   np.where(up, y - (x >> shift), y + (x >> shift)),
                   np.where(up, z + ATANH[shift], z - ATANH[shift]))
    total = (exp_live - exp_remain) * LN2 + z
    return (total + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT
