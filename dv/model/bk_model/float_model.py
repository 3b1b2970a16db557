# =============================================================================
# float_model.py : float64 reference for the logarithm and rates
# =============================================================================

import numpy as np

from .config import COARSE_BINS, LAMBDA_FRAC, NUM_CH, TAPS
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


# =============================================================================
# NLMS canceller
# =============================================================================

# Bounds after convergence, over the crosstalk bins of every channel, with the
# floor the shot-noise RMS of the residual at the true weights (glass.py):
#   RMS of (bit-exact - float64) residual  <= NLMS_DIFF_FLOOR x floor
#   |RMS bit-exact - RMS float64|           <= NLMS_RMS_RATIO x RMS float64
#   RMS float64 residual                     <= NLMS_FLOOR_RATIO x floor
NLMS_DIFF_FLOOR  = 0.10
NLMS_RMS_RATIO   = 0.01
NLMS_FLOOR_RATIO = 1.25


def nlms_figures(exact, floating, floor):
    """(difference RMS / floor, |RMS ratio - 1|, float RMS / floor) of residual arrays."""
    exact = np.asarray(exact, dtype=np.float64)
    floating = np.asarray(floating, dtype=np.float64)
    rms_exact = np.sqrt(np.mean(exact ** 2))
    rms_float = np.sqrt(np.mean(floating ** 2))
    diff = np.sqrt(np.mean((exact - floating) ** 2))
    return diff / floor, abs(rms_exact / rms_float - 1.0), rms_float / floor


def nlms_within_bounds(exact, floating, floor):
    """Faults of nlms_figures against the three bounds, as text."""
    diff, ratio, level = nlms_figures(exact, floating, floor)
    faults = []
    if diff > NLMS_DIFF_FLOOR:
        faults.append(f"difference RMS {diff:.3f} x floor above {NLMS_DIFF_FLOOR}")
    if ratio > NLMS_RMS_RATIO:
        faults.append(f"RMS ratio off by {ratio:.4f}, above {NLMS_RMS_RATIO}")
    if level > NLMS_FLOOR_RATIO:
        faults.append(f"float64 RMS {level:.3f} x floor above {NLMS_FLOOR_RATIO}")
    return faults


class FloatNLMS:
    """float64 NLMS with real weights, following the decisions of a Canceller.

    follow() takes the bit-exact ColumnResult of a column (regressor,
    ambient-removed rates, adapting channels, calibration start) and runs
    the same prediction and sample-major batch in float64, with
    mu = xt_mu / 2^15 and eps = xt_eps / 2^14. Inputs are the quantized
    Q4.11 values the bit-exact model saw, so the difference between the two
    is the canceller's own arithmetic.
    """

    def __init__(self, num_ch=NUM_CH):
        self.weights = np.zeros((num_ch, TAPS))

    def follow(self, ctx, result):
        """Residuals d - y of the first R bins, in lambda units, per channel."""
        if result.cal_start:
            self.weights[:] = 0.0
        regressor = result.regressor
        bins = regressor.bins
        windows = [np.array(regressor.window(i), dtype=np.float64) * LSB for i in range(bins)]
        desired = {ch: np.array(values, dtype=np.float64) * LSB
                   for ch, values in result.desired.items()}

        residuals = {}
        for ch, d in desired.items():
            prediction = np.array([self.weights[ch] @ window for window in windows])
            residuals[ch] = d - prediction if bins else np.zeros(0)

        mu = ctx.xt_mu / 2.0 ** 15
        eps = ctx.xt_eps / 2.0 ** 14
        adapting = sorted(result.adapting)
        for i, window in enumerate(windows):
            step = mu / (eps + window @ window)
            for ch in adapting:
                error = desired[ch][i] - self.weights[ch] @ window
                self.weights[ch] += step * error * window
        return residuals
