# =============================================================================
# xtalk.py : crosstalk canceller, bit-exact
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .config import NUM_CH, PRE_BINS, REF_BINS, TAPS, XT_CAL_RESET, XT_R_MAX
from .stream import ambient, residual, sat16

X_MIN      = -(TAPS - 1)
X_LEN      = XT_R_MAX + TAPS - 1
W_FRAC     = 14
DEN_LEAD   = 37
DN_SHIFT   = 22
G_SHIFT    = 24


# =============================================================================
# Reference job
# =============================================================================

@dataclass
class Regressor:
    """What the reference job derives for one column.

    x     x[m] for m in -15..31, stored at index m + 15
    x_max largest x[m] for m in -15..R-1
    p, den, z, dn, q  per sample i in 0..R-1
    """
    bins:  int
    x:     np.ndarray
    x_max: int
    p:     list
    den:   list
    z:     list
    dn:    list
    q:     list

    def at(self, m):
        """x[m], zero outside -15..31."""
        if X_MIN <= m < X_MIN + X_LEN:
            return int(self.x[m - X_MIN])
        return 0

    def window(self, i):
        """x[i - k] for k in 0..15."""
        return [self.at(i - k) for k in range(TAPS)]


def regressor_values(ctx, ref_lambda, ref_nodata):
    """x[-15..31] from the reference lambdas, zero outside 0..63 and on no-data bins."""
    x = np.zeros(X_LEN, dtype=np.int64)
    for m in range(X_MIN, X_MIN + X_LEN):
        j = ctx.xt_align + m
        if 0 <= j < REF_BINS and not ref_nodata[j]:
            x[m - X_MIN] = int(ref_lambda[j])
    return x


def normalize(den):
    """(z, dn) with the leading one of den << z at bit 37 and dn = (den << z) >> 22."""
    z = DEN_LEAD - (den.bit_length() - 1)
    return z, (den << z) >> DN_SHIFT


def reference_job(ctx, ref_lambda, ref_nodata):
    """Regressor, x_max and the per-sample step terms of a column."""
    bins = ctx.xt_bins
    x = regressor_values(ctx, ref_lambda, ref_nodata)
    x_max = int(x[:TAPS - 1 + bins].max())
    result = Regressor(bins, x, x_max, [], [], [], [], [])
    for i in range(bins):
        p = sum(value * value for value in result.window(i))
        den = (ctx.xt_eps << 8) + p
        z, dn = normalize(den)
        result.p.append(p)
        result.den.append(den)
        result.z.append(z)
        result.dn.append(dn)
        result.q.append((ctx.xt_mu << 16) // dn)
    return result


# =============================================================================
# Arithmetic
# =============================================================================

def filter_sum(weights, window):
    """(sum of w[k] * x[i-k] + 2^13) >>> 14, not saturated."""
    total = sum(int(w) * int(x) for w, x in zip(weights, window))
    return (total + (1 << (W_FRAC - 1))) >> W_FRAC


def round_shift(value, shift):
    """value * 2^shift, a right shift rounding half up and a left shift exact."""
    if shift >= 0:
        return value << shift
    return (value + (1 << (-shift - 1))) >> -shift


def step_gain(q, z, e):
    """g = sat16(round(q * e * 2^(z - 24)))."""
    return sat16(round_shift(q * e, z - G_SHIFT))


def update(weights, g, window):
    """w[k] = sat16(w[k] + ((g * x[i-k] + 2^14) >>> 15))."""
    return [sat16(int(w) + ((g * x + (1 << 14)) >> 15)) for w, x in zip(weights, window)]


# =============================================================================
# Freeze detectors
# =============================================================================

def double_talk_bin(ctx, stream, x_max):
    """First of the R bins where e_r * 16 > dt_gain * x_max, or None."""
    if ctx.xt_dt_gain == 0 or x_max <= 0:
        return None
    for r in range(ctx.xt_bins):
        if not stream.nodata[r] and int(stream.resid[r]) * 16 > ctx.xt_dt_gain * x_max:
            return r
    return None


def residual_bin(ctx, stream):
    """First of the R bins whose residual passes the single-bin threshold, or None."""
    k2 = ctx.k * ctx.k
    for r in range(ctx.xt_bins):
        if stream.nodata[r]:
            continue
        live = int(stream.live[r])
        m = int(stream.resid[r]) * live - 2 * k2
        if m > 0 and m * m > 8 * k2 * int(stream.base[r]) * live:
            return r
    return None


def double_talk_fires(ctx, stream, x_max):
    """Geigel detector over the first R bins."""
    return double_talk_bin(ctx, stream, x_max) is not None


def residual_fires(ctx, stream):
    """Residual detector over the first R bins."""
    return residual_bin(ctx, stream) is not None


# =============================================================================
# Canceller
# =============================================================================

@dataclass
class ColumnResult:
    """Canceller output of one column.

    residuals    channel to stream.Residual (the forwarded stream)
    fired        channel to (double_talk, residual) detector results
    first_fire   channel to the first bin where either detector fired, or None
    adapting     channels that adapt in the batch
    desired      channel to d_i = lambda_i - A of the first R bins (0 on no data)
    calibrating  the column is a calibration column
    cal_start    the reference job took a calibration command (weights zeroed)
    cal_done     the column is the last calibration column (CAL_DONE)
    dropped      the column ended with drop and changed no state after its
                 reference job
    weights      weights after the batch, array [channel, tap]
    """
    regressor:   Regressor
    residuals:   dict = field(default_factory=dict)
    fired:       dict = field(default_factory=dict)
    first_fire:  dict = field(default_factory=dict)
    adapting:    list = field(default_factory=list)
    desired:     dict = field(default_factory=dict)
    calibrating: bool = False
    cal_start:   bool = False
    cal_done:    bool = False
    dropped:     bool = False
    weights:     np.ndarray = None


@dataclass(frozen=True)
class DropMarks:
    """Drop flags of one column's beats as they reach the canceller.

    An abort marks the beats from some point of the column on, so the
    reference job can be clean while the coarse jobs after it are marked.

    reference  the first beat of the reference job carries drop, so the job
               takes no calibration command
    channels   coarse jobs that carry drop on any beat
    end        the last beat of the last channel's coarse job carries drop,
               so the column ends without batch, hold-over update or
               calibration count
    """
    reference: bool = False
    channels:  frozenset = frozenset()
    end:       bool = False

    @classmethod
    def whole(cls, drop, num_ch):
        """Every beat of the column marked, or none."""
        if not drop:
            return cls()
        return cls(True, frozenset(range(num_ch)), True)

    def check(self, num_ch):
        """Raise ValueError unless the marks run from one point to the column end."""
        marked = [ch in self.channels for ch in range(num_ch)]
        order = [self.reference] + marked + [self.end]
        if any(first and not later for first, later in zip(order, order[1:])):
            raise ValueError(f"drop marks do not run to the column end: reference "
                             f"{int(self.reference)}, channels {sorted(self.channels)}, "
                             f"end {int(self.end)}")


class Canceller:
    """Canceller state across columns: weights, hold-over counts, calibration.

    Use column() once per column, or reference(), coarse() for every channel
    and batch() in that order.
    """

    def __init__(self, num_ch=NUM_CH):
        self.num_ch = num_ch
        self.weights = np.zeros((num_ch, TAPS), dtype=np.int64)
        self.hold = [0] * num_ch
        self.calibrated = False
        self.cal_pending = None
        self.cal_left = 0
        self.cal_done_count = 0
        self.current = None

    # -------------------------------------------------------------------------
    def calibrate(self, columns=XT_CAL_RESET):
        """CTRL.CAL with XT_CAL = columns; taken by the next column not dropped."""
        self.cal_pending = max(int(columns) & 0xFF, 1)

    @property
    def calibrating(self):
        """STATUS bit 18, a calibration is taken and not finished."""
        return self.cal_left > 0

    def weight(self, ch, tap):
        """What XT_WDATA returns for XT_WSEL (ch, tap), 16-bit two's complement."""
        if ch >= self.num_ch:
            return 0
        return int(self.weights[ch, tap]) & 0xFFFF

    # -------------------------------------------------------------------------
    def reference(self, ctx, ref_lambda, ref_nodata, drop=False, no_ref=False):
        """Reference job of a column; starts it and takes a pending calibration.

        drop is the flag of the job's first beat.
        """
        regressor = reference_job(ctx, ref_lambda, ref_nodata)
        result = ColumnResult(regressor)
        self.current = (ctx, result, drop, no_ref)
        if drop:
            return result
        if self.cal_pending is not None:
            self.weights[:] = 0
            self.cal_left = self.cal_pending
            self.cal_pending = None
            result.cal_start = True
        # a no-reference column neither adapts nor counts toward XT_CAL
        result.calibrating = self.cal_left > 0 and not no_ref
        return result

    def coarse(self, ch, pileup_out, amb_sum, drop=None):
        """Coarse job of one channel; returns its Residual (range bins).

        A dropped job predicts zero and sets no detector. drop defaults to
        that of the reference job. A job that an abort marks part-way is
        taken as dropped whole, which differs from the unit only in the
        residuals of its first beats, and those are never used because the
        column then ends dropped.
        """
        ctx, result, ref_drop, no_ref = self.current
        if drop is None:
            drop = ref_drop
        if drop:
            stream = residual(ctx, pileup_out, amb_sum)
            result.residuals[ch] = stream
            return stream
        regressor = result.regressor
        bins = regressor.bins
        amb = ambient(ctx, amb_sum)

        prediction = [sat16(filter_sum(self.weights[ch], regressor.window(r))) for r in range(bins)]
        rate = np.asarray(pileup_out.lambda_q[PRE_BINS:], dtype=np.int64)
        nodata = np.asarray(pileup_out.nodata[PRE_BINS:], dtype=bool)
        stream = residual(ctx, pileup_out, amb_sum, prediction)

        geigel_bin = double_talk_bin(ctx, stream, regressor.x_max)
        excess_bin = residual_bin(ctx, stream)
        geigel, excess = geigel_bin is not None, excess_bin is not None
        stream.double_talk = geigel or excess
        result.fired[ch] = (geigel, excess)
        fired_bins = [r for r in (geigel_bin, excess_bin) if r is not None]
        result.first_fire[ch] = min(fired_bins) if fired_bins else None
        result.residuals[ch] = stream
        result.desired[ch] = [0 if nodata[r] else int(rate[r]) - amb for r in range(bins)]

        # outside calibration a disabled channel keeps its weights
        enabled = ctx.chan[ch].enable
        if result.calibrating:
            result.adapting.append(ch)
        elif (enabled and not no_ref and self.calibrated and ctx.xt_adapt
              and not (geigel or excess) and self.hold[ch] == 0):
            result.adapting.append(ch)
        return stream

    def batch(self, drop=None):
        """Adaptation batch and the end-of-column state; returns the ColumnResult.

        drop is the flag of the column's last coarse beat, by default that of
        the reference job. With it the column changes no state, but a
        calibration command its reference job took stays taken.
        """
        ctx, result, ref_drop, _ = self.current
        self.current = None
        if drop is None:
            drop = ref_drop
        if ref_drop and not drop:
            raise ValueError("column ends without drop after a reference job with drop")
        if drop:
            result.dropped = True
            result.calibrating = False
            result.adapting = []
            result.weights = self.weights.copy()
            return result

        regressor = result.regressor
        adapting = sorted(result.adapting)
        for i in range(regressor.bins):
            window = regressor.window(i)
            for ch in adapting:
                y = filter_sum(self.weights[ch], window)
                e = sat16(result.desired[ch][i] - y)
                g = step_gain(regressor.q[i], regressor.z[i], e)
                self.weights[ch] = update(self.weights[ch], g, window)

        for ch in range(self.num_ch):
            if result.calibrating:
                self.hold[ch] = 0
            elif ch in result.fired and any(result.fired[ch]):
                self.hold[ch] = ctx.xt_hold
            elif self.hold[ch] > 0:
                self.hold[ch] -= 1

        if result.calibrating:
            self.cal_left -= 1
            if self.cal_left == 0:
                self.calibrated = True
                self.cal_done_count += 1
                result.cal_done = True
        result.weights = self.weights.copy()
        return result

    # -------------------------------------------------------------------------
    def column(self, ctx, ref_lambda, ref_nodata, channels, drop=False, no_ref=False,
               marks=None):
        """One column: reference job, coarse jobs in channel order, batch.

        channels maps channel to (PileupOut of 768 bins, A_sum). marks, a
        DropMarks, gives the drop flags the beats carried, and without it
        drop marks every beat or none.
        """
        if marks is None:
            marks = DropMarks.whole(drop, self.num_ch)
        marks.check(self.num_ch)
        self.reference(ctx, ref_lambda, ref_nodata, marks.reference, no_ref)
        for ch in sorted(channels):
            pileup_out, amb_sum = channels[ch]
            self.coarse(ch, pileup_out, amb_sum, drop=ch in marks.channels)
        return self.batch(marks.end)
