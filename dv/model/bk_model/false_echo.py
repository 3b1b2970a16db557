# =============================================================================
# false_echo.py : false-echo counts of the detection rule, vectorized
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .config import CAP, COARSE_BINS, COUNT_MAX, ENTRY_SLOTS, PRE_BINS, SPAN_LSB
from .cordic import cordic_ln_array
from .peak import ECHOES_MAX, correlate, passes_array, tap_max, template_energy
from .pileup import ambient_gate
from .stream import BASE_MAX, ambient, sat16

LSB_S = 125e-12


# =============================================================================
# Detections
# =============================================================================

def detections(rng, rows, mcps, span_lsb, dead_lsb, width=64):
    """Port stamps of ambient light with non-paralysable dead time, rows x width, -1 padded.

    The law is that of the photon Monte Carlo: Poisson photons over
    [0, span) and a detector ready again at the integer stamp plus the dead
    time. After the dead time the wait for the next photon is exponential,
    so each stamp is floor(previous stamp + dead + Exp(rate)).
    """
    rate = mcps * 1e6 * LSB_S
    stamps = np.full((rows, width), -1, dtype=np.int64)
    time = rng.exponential(1.0 / rate, rows)
    alive = time < span_lsb
    for column in range(width):
        stamp = np.floor(time).astype(np.int64)
        stamps[alive, column] = stamp[alive]
        time = stamp + dead_lsb + rng.exponential(1.0 / rate, rows)
        alive &= time < span_lsb
        if not alive.any():
            return stamps
    raise ValueError("more detections per shot than the stamp array holds")


# =============================================================================
# Ingress, admission and histograms
# =============================================================================

@dataclass
class Counts:
    """Coarse counts of a batch of channel-columns, arrays [column, bin]."""
    events: np.ndarray
    trunc:  np.ndarray
    span:   np.ndarray


def histograms(ctx, stamps, columns, kept_max):
    """Counts of channel-columns from stamps [columns * shots, width].

    Every lane has skew 0 and the full gate. Admission keeps the first
    kept_max offered events of a shot (a fixed share of the budget), the
    next offered event is the truncation bin, and the span entry record is
    always written because its region starts at bin 0.
    """
    shots = stamps.shape[0] // columns
    offset = stamps - ctx.hist_start
    valid = stamps >= 0
    offered = valid & (offset >= 0) & (offset < SPAN_LSB)
    bins = np.where(offered, offset >> 4, 0)
    rank = np.cumsum(offered, axis=1) - 1
    kept = offered & (rank < min(kept_max, CAP))
    first_lost = offered & (rank == min(kept_max, CAP))

    column_of = np.repeat(np.arange(columns), shots)[:, None]
    events = np.bincount((column_of * COARSE_BINS + bins)[kept],
                         minlength=columns * COARSE_BINS).reshape(columns, COARSE_BINS)
    trunc = np.bincount((column_of * COARSE_BINS + bins)[first_lost],
                        minlength=columns * COARSE_BINS).reshape(columns, COARSE_BINS)

    # span entry from the last port event before the histogram start
    before = valid & (offset < 0)
    last = np.where(before, stamps, -1).max(axis=1)
    reach = last + ctx.dead_time - ctx.hist_start
    entry = (last >= 0) & (reach > 0)
    slot = ((reach + 15) >> 4) - 1
    rows = np.arange(stamps.shape[0]) // shots
    span = np.bincount((rows * ENTRY_SLOTS + slot)[entry],
                       minlength=columns * ENTRY_SLOTS).reshape(columns, ENTRY_SLOTS)
    return Counts(np.minimum(events, COUNT_MAX), np.minimum(trunc, COUNT_MAX),
                  np.minimum(span, COUNT_MAX))


# =============================================================================
# Pile-up and detection
# =============================================================================

def corrected_batch(ctx, counts):
    """lambda, L and no-data flags of every coarse bin, as pileup.corrected does."""
    h, t = counts.events, counts.trunc
    columns = h.shape[0]
    trunc_before = np.cumsum(t, axis=1) - t
    cum_h = np.concatenate((np.zeros((columns, 1), np.int64), np.cumsum(h, axis=1)), axis=1)
    index = np.arange(COARSE_BINS)
    low = np.maximum(0, index - ctx.dead_window)
    dead_hits = cum_h[:, index] - cum_h[:, low]
    entry = np.zeros_like(h)
    entry[:, :ENTRY_SLOTS] = np.cumsum(counts.span[:, ::-1], axis=1)[:, ::-1]
    live = ctx.shots_coarse - trunc_before - dead_hits - entry
    hits = h + t

    nodata = live < max(ctx.live_floor, 1)
    full = ~nodata & (hits >= live)
    active = ~nodata & (hits > 0)
    remain = np.where(full, 1, live - hits)
    rate = np.zeros_like(h)
    rate[active] = cordic_ln_array(live[active], remain[active])
    return rate, np.clip(live, 0, COUNT_MAX), nodata


def detect_batch(ctx, counts, k=None):
    """Threshold crossings, peaks and echoes of every channel-column, no canceller.

    Returns (passing, echoes per column, data bins per column), passing as
    [column, range bin] booleans restricted to data bins.
    """
    k = ctx.k if k is None else k
    rate, live, nodata = corrected_batch(ctx, counts)
    first, last = ambient_gate(ctx)
    amb_sum = np.where(nodata, 0, rate)[:, first:last + 1].sum(axis=1)
    amb = np.array([ambient(ctx, value) for value in amb_sum])[:, None]

    rate, live, nodata = rate[:, PRE_BINS:], live[:, PRE_BINS:], nodata[:, PRE_BINS:]
    resid = np.where(nodata, 0, sat16(rate - amb))
    base = np.broadcast_to(np.minimum(BASE_MAX, amb), resid.shape)
    taps = ctx.tmpl_coarse
    mf = np.array([correlate(row, taps) for row in resid])
    data = ~nodata
    passing = passes_array(k, mf, base, live, template_energy(taps), tap_max(taps)) & data

    peak = passing.copy()
    for distance in range(1, ctx.radius + 1):
        shifted = np.full_like(mf, np.iinfo(np.int64).min)
        shifted[:, distance:] = np.where(data[:, :-distance], mf[:, :-distance], shifted[:, distance:])
        peak &= mf > shifted
        shifted = np.full_like(mf, np.iinfo(np.int64).min)
        shifted[:, :-distance] = np.where(data[:, distance:], mf[:, distance:], shifted[:, :-distance])
        peak &= mf >= shifted
    echoes = np.minimum(peak.sum(axis=1), ECHOES_MAX)
    return passing, echoes, data.sum(axis=1)


# =============================================================================
# Counting run
# =============================================================================

@dataclass
class Rates:
    """False-echo figures of one ambient level and k."""
    mcps:         float
    k:            int
    columns:      int
    data_bins:    int
    crossings:    int
    echoes:       int

    @property
    def crossing_rate(self):
        return self.crossings / self.data_bins

    @property
    def echo_rate(self):
        return self.echoes / self.data_bins


def false_echo_rates(ctx, mcps, ks, columns, seed, batch=200, kept_max=None,
                     span_lsb=None, dead_lsb=512):
    """Counts over channel-columns of ambient light only, for every k in ks."""
    rng = np.random.default_rng(seed)
    span_lsb = span_lsb or (112 - 4) * 125
    if kept_max is None:
        kept_max = ctx.g + ctx.pool // ctx.eng_ch
    totals = {k: Rates(mcps, k, 0, 0, 0, 0) for k in ks}
    done = 0
    while done < columns:
        size = min(batch, columns - done)
        stamps = detections(rng, size * ctx.shots_coarse, mcps, span_lsb, dead_lsb)
        counts = histograms(ctx, stamps, size, kept_max)
        for k in ks:
            passing, echoes, data = detect_batch(ctx, counts, k)
            total = totals[k]
            total.columns += size
            total.data_bins += int(data.sum())
            total.crossings += int(passing.sum())
            total.echoes += int(echoes.sum())
        done += size
    return totals


def gaussian_tail(k):
    """One-sided Gaussian tail of k (Q4.4)."""
    from math import erfc, sqrt
    return 0.5 * erfc(k / 16.0 / sqrt(2.0))


def main():
    import argparse
    from .config import Context

    parser = argparse.ArgumentParser(description="false echoes of the detection rule")
    parser.add_argument("--columns", type=int, default=20000)
    parser.add_argument("--mcps", type=float, nargs="+", default=[2.0, 20.0])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    ctx = Context.reset()
    print(f"{'Mcps':>6} {'k':>5} {'columns':>8} {'data bins':>11} {'crossings':>9} "
          f"{'per bin':>9} {'echoes':>7} {'per bin':>9} {'tail':>9}")
    for index, mcps in enumerate(args.mcps):
        rates = false_echo_rates(ctx, mcps, (0x50, 0x30), args.columns, args.seed + index)
        for k, rate in rates.items():
            print(f"{mcps:6.1f} {k / 16:5.2f} {rate.columns:8d} {rate.data_bins:11d} "
                  f"{rate.crossings:9d} {rate.crossing_rate:9.2e} {rate.echoes:7d} "
                  f"{rate.echo_rate:9.2e} {gaussian_tail(k):9.2e}", flush=True)


if __name__ == "__main__":
    main()
