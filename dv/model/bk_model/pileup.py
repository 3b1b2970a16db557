# =============================================================================
# pileup.py : live-shot count, corrected rate and ambient sum
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .config import COARSE_BINS, COUNT_MAX, ENTRY_SLOTS, PRE_BINS, REF_BINS
from .cordic import cordic_ln_array


@dataclass
class PileupOut:
    """Per-bin pile-up outputs of one channel, arrays of 768 coarse bins.

    lambda_q  signed Q4.11 corrected rate (0 where nodata)
    live      L_i clamped to 0..4095
    nodata    bin carries no data
    sat       bin flagged saturated
    live_raw  L_i before the clamp (for diagnosis)
    """
    lambda_q: np.ndarray
    live:     np.ndarray
    nodata:   np.ndarray
    sat:      np.ndarray
    live_raw: np.ndarray

    def __len__(self):
        return len(self.lambda_q)

    def __getitem__(self, index):
        """(lambda_q, live, nodata, sat) of one bin."""
        return (int(self.lambda_q[index]), int(self.live[index]),
                bool(self.nodata[index]), bool(self.sat[index]))

    def pair(self, index):
        """Output fields of pair index as the lam_beat_t arrays [even, odd]."""
        return [self[2 * index], self[2 * index + 1]]


def suffix_sums(counts):
    """E contribution by distance d from the region start: sum of slots d..31."""
    counts = np.asarray(counts, dtype=np.int64)
    return np.cumsum(counts[::-1])[::-1]


def live_terms(ctx, ch, h, t, span, gate):
    """T, S and E terms of every coarse bin as int64 arrays."""
    h = np.asarray(h, dtype=np.int64)
    t = np.asarray(t, dtype=np.int64)

    # truncations strictly before the bin
    cum_t = np.concatenate(([0], np.cumsum(t)))
    trunc_before = cum_t[:COARSE_BINS]

    # histogrammed events over the W previous bins
    cum_h = np.concatenate(([0], np.cumsum(h)))
    index = np.arange(COARSE_BINS)
    low = np.maximum(0, index - ctx.dead_window)
    dead_hits = cum_h[index] - cum_h[low]

    # shots still dead from entry records
    entry = np.zeros(COARSE_BINS, dtype=np.int64)
    entry[:ENTRY_SLOTS] += suffix_sums(span)
    gate_bin = ctx.gate_region(ch)
    if gate_bin is not None:
        stop = min(COARSE_BINS, gate_bin + ENTRY_SLOTS)
        entry[gate_bin:stop] += suffix_sums(gate)[:stop - gate_bin]
    return trunc_before, dead_hits, entry


def corrected(ctx, ch, colhist):
    """Bit-exact pile-up output of channel ch from the column histograms."""
    h = colhist.events[ch]
    t = colhist.trunc[ch]
    return corrected_from_counts(ctx, ch, h, t, colhist.span[ch], colhist.gate[ch])


def corrected_from_counts(ctx, ch, h, t, span, gate):
    """corrected() on explicit count arrays."""
    h = np.asarray(h, dtype=np.int64)
    t = np.asarray(t, dtype=np.int64)
    trunc_before, dead_hits, entry = live_terms(ctx, ch, h, t, span, gate)
    live_raw = ctx.shots_coarse - trunc_before - dead_hits - entry
    hits = h + t

    floor = max(ctx.live_floor, 1)
    in_gate = np.array([ctx.in_gate(ch, i) for i in range(COARSE_BINS)])
    nodata = ~in_gate | (live_raw < floor)
    full = ~nodata & (hits >= live_raw)
    sat = (h >= COUNT_MAX) | full

    # logarithm lanes, H = 0 bypassed to zero
    active = ~nodata & (hits > 0)
    remain = np.where(full, 1, live_raw - hits)
    lambda_q = np.zeros(COARSE_BINS, dtype=np.int64)
    if active.any():
        lambda_q[active] = cordic_ln_array(live_raw[active], remain[active])

    live = np.clip(live_raw, 0, COUNT_MAX)
    return PileupOut(lambda_q, live, nodata, sat, live_raw)


def corrected_ref(ctx, ref_counts):
    """Pile-up output of the 64 reference bins (no truncation, no entries, no gate)."""
    h = np.asarray(ref_counts, dtype=np.int64)[:REF_BINS]
    cum_h = np.concatenate(([0], np.cumsum(h)))
    index = np.arange(REF_BINS)
    low = np.maximum(0, index - ctx.dead_window)
    live_raw = ctx.shots_coarse - (cum_h[index] - cum_h[low])

    nodata = live_raw < max(ctx.live_floor, 1)
    full = ~nodata & (h >= live_raw)
    sat = (h >= COUNT_MAX) | full
    active = ~nodata & (h > 0)
    remain = np.where(full, 1, live_raw - h)
    lambda_q = np.zeros(REF_BINS, dtype=np.int64)
    if active.any():
        lambda_q[active] = cordic_ln_array(live_raw[active], remain[active])
    return PileupOut(lambda_q, np.clip(live_raw, 0, COUNT_MAX), nodata, sat, live_raw)


def ref_beats(ctx, ref_counts):
    """Expected pile-up output beats of the reference job, one dict per pair."""
    out = corrected_ref(ctx, ref_counts)
    beats = []
    for pair in range(REF_BINS // 2):
        even, odd = out[2 * pair], out[2 * pair + 1]
        beats.append({"pair": pair,
                      "lambda": [even[0], odd[0]],
                      "live": [even[1], odd[1]],
                      "nodata": [even[2], odd[2]],
                      "sat": [even[3], odd[3]],
                      "amb_sum": 0,
                      "last": pair == REF_BINS // 2 - 1})
    return beats


def ambient_gate(ctx):
    """First and last coarse bin of the pre-pulse gate."""
    length = ctx.pre_len
    guard = min(ctx.guard, PRE_BINS - length)
    return PRE_BINS - guard - length, PRE_BINS - guard - 1


def ambient_sum(ctx, pileup_out):
    """A_sum, the sum of Q4.11 lambda over the pre-pulse gate, no-data bins as zero."""
    first, last = ambient_gate(ctx)
    values = np.where(pileup_out.nodata, 0, pileup_out.lambda_q)
    return int(values[first:last + 1].sum())


def lam_beats(ctx, ch, colhist):
    """Expected pile-up output beats of a coarse job, one dict per pair.

    amb_sum is zero on pairs 0 to 31 and the full sum from pair 32 on.
    """
    out = corrected(ctx, ch, colhist)
    amb = ambient_sum(ctx, out)
    beats = []
    for pair in range(COARSE_BINS // 2):
        even, odd = out[2 * pair], out[2 * pair + 1]
        beats.append({"pair": pair,
                      "lambda": [even[0], odd[0]],
                      "live": [even[1], odd[1]],
                      "nodata": [even[2], odd[2]],
                      "sat": [even[3], odd[3]],
                      "amb_sum": amb if pair >= PRE_BINS // 2 else 0,
                      "last": pair == COARSE_BINS // 2 - 1})
    return beats
