# =============================================================================
# stream.py : ambient rate and residual stream of a coarse job
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .config import PRE_BINS, RANGE_BINS

LAMBDA_MIN = -32768
LAMBDA_MAX = 32767
BASE_MAX   = 65535


def sat16(value):
    """Clamp to -32768..32767, scalars or arrays."""
    if isinstance(value, np.ndarray):
        return np.clip(value, LAMBDA_MIN, LAMBDA_MAX)
    return max(LAMBDA_MIN, min(LAMBDA_MAX, int(value)))


def ambient(ctx, amb_sum):
    """A in Q4.11, (A_sum + P / 2) >> pre_len_log2, A_sum itself when P = 1."""
    if ctx.pre_len_log2 == 0:
        return int(amb_sum)
    return (int(amb_sum) + (ctx.pre_len >> 1)) >> ctx.pre_len_log2


@dataclass
class Residual:
    """Canceller output of one coarse job, arrays over the 704 range bins.

    resid        e_r, signed Q4.11 (0 where nodata)
    base         b_r, unsigned Q5.11
    live         L_r, 0..4095
    nodata, sat  flags of the bin
    double_talk  the channel's detector result for the column
    """
    resid:       np.ndarray
    base:        np.ndarray
    live:        np.ndarray
    nodata:      np.ndarray
    sat:         np.ndarray
    double_talk: bool = False

    def pair(self, index):
        """Fields of range pair index as [even, odd] lists, the xt_beat_t order."""
        bins = (2 * index, 2 * index + 1)
        return {"pair": index,
                "resid": [int(self.resid[b]) for b in bins],
                "base": [int(self.base[b]) for b in bins],
                "live": [int(self.live[b]) for b in bins],
                "nodata": [bool(self.nodata[b]) for b in bins],
                "sat": [bool(self.sat[b]) for b in bins],
                "double_talk": self.double_talk,
                "last": index == RANGE_BINS // 2 - 1}


def residual(ctx, pileup_out, amb_sum, prediction=None, double_talk=False):
    """Residual stream of one channel from its pile-up output.

    prediction holds y_r for the first R range bins (shorter or None means
    zero beyond its end, as the canceller predicts zero there).
    """
    rate = np.asarray(pileup_out.lambda_q[PRE_BINS:], dtype=np.int64)
    nodata = np.asarray(pileup_out.nodata[PRE_BINS:], dtype=bool)
    amb = ambient(ctx, amb_sum)

    y = np.zeros(RANGE_BINS, dtype=np.int64)
    if prediction is not None:
        values = np.asarray(prediction, dtype=np.int64)
        y[:len(values)] = values

    resid = np.where(nodata, 0, sat16(rate - amb - y))
    base = np.minimum(BASE_MAX, amb + np.maximum(0, y))
    return Residual(resid=resid.astype(np.int64),
                    base=base.astype(np.int64),
                    live=np.asarray(pileup_out.live[PRE_BINS:], dtype=np.int64),
                    nodata=nodata,
                    sat=np.asarray(pileup_out.sat[PRE_BINS:], dtype=bool),
                    double_talk=bool(double_talk))
