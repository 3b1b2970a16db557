# =============================================================================
# float_model.py : float64 reference for the logarithm and rates
# =============================================================================

import numpy as np

from .config import COARSE_BINS, LAMBDA_FRAC
from .cordic import cordic_ln_array
from .pileup import live_terms

LSB = 2.0 ** -LAMBDA_FRAC

# limit on |cordic_ln - 2^11 ln(L / M)| in Q4.11 LSB, measured 0.667 over every pair
LAMBDA_BOUND_LSB = 0.70


def lambda_float(live, hits):
    """ln(L / (L - H)) in float64 with the saturation rule (H >= L uses L - H = 1).

    Accepts scalars or arrays; L must be at least 1. Returns the rate per
    shot, not Q4.11.
    """
    live = np.asarray(live, dtype=np.float64)
    hits = np.asarray(hits, dtype=np.float64)
    remain = np.where(hits >= live, 1.0, live - hits)
    return np.where(hits > 0, np.log(live / remain), 0.0)


def ln_ratio_float(live, remain):
    """2^11 ln(L / M) in float64, the value cordic_ln rounds."""
    return np.log(np.asarray(live, np.float64) / np.asarray(remain, np.float64)) / LSB


def corrected_float(ctx, ch, colhist):
    """Float64 corrected rate of every coarse bin of channel ch, NaN where no data."""
    h = np.asarray(colhist.events[ch], dtype=np.int64)
    t = np.asarray(colhist.trunc[ch], dtype=np.int64)
    trunc_before, dead_hits, entry = live_terms(ctx, ch, h, t, colhist.span[ch],
                                                colhist.gate[ch])
    live = ctx.shots_coarse - trunc_before - dead_hits - entry
    gate = np.array([ctx.in_gate(ch, i) for i in range(COARSE_BINS)])
    nodata = ~gate | (live < max(ctx.live_floor, 1))
    rate = lambda_float(np.maximum(live, 1), h + t)
    return np.where(nodata, np.nan, rate)


def lambda_error_lsb(lambda_q, live, hits):
    """|lambda_q - 2^11 lambda_float| in LSB, elementwise."""
    return np.abs(np.asarray(lambda_q, np.float64) - lambda_float(live, hits) / LSB)


def ambient_bound_lsb(ctx):
    """Bound of |A_sum - 2^11 sum of float rates| over the pre-pulse gate."""
    return ctx.pre_len * LAMBDA_BOUND_LSB


def threshold_float(ctx, rate, live, ambient):
    """Float form of the threshold, lambda - A > k sqrt(A / L)."""
    k = ctx.k / 16.0
    return rate - ambient > k * np.sqrt(ambient / live)


def snr_float(rate, live, ambient):
    """(lambda - A) / sqrt(A / L), the figure the confidence bounds."""
    return (rate - ambient) / np.sqrt(ambient / live)


def lambda_error_exhaustive(chunk=512):
    """Largest and RMS error of cordic_ln over every pair 1 <= M <= L <= 4095.

    Takes about ten seconds, so the self-tests sample instead.
    """
    worst, square, count, where = 0.0, 0.0, 0, None
    for first in range(1, 4096, chunk):
        lives = np.arange(first, min(4096, first + chunk))
        live = np.repeat(lives, lives)
        remain = np.concatenate([np.arange(1, value + 1) for value in lives])
        error = np.abs(cordic_ln_array(live, remain) - ln_ratio_float(live, remain))
        index = int(error.argmax())
        if error[index] > worst:
            worst, where = float(error[index]), (int(live[index]), int(remain[index]))
        square += float((error ** 2).sum())
        count += len(error)
    return worst, float(np.sqrt(square / count)), where, count


def corrected_error_lsb(ctx, ch, colhist, lambda_q):
    """Largest |lambda_q - 2^11 float rate| over the data bins of a channel.

    lambda_q is an observed or modelled array of 768 Q4.11 values; compare
    the result with LAMBDA_BOUND_LSB.
    """
    rate = corrected_float(ctx, ch, colhist)
    data = ~np.isnan(rate)
    if not data.any():
        return 0.0
    return float(np.abs(np.asarray(lambda_q, np.float64)[data] - rate[data] / LSB).max())
