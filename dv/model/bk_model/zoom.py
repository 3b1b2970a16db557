# =============================================================================
# zoom.py : zoom planner, zoom job, interpolation and range
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .config import COUNT_MAX, RANGE_BINS
from .cordic import cordic_ln_array
from .ingress import REF_ZOOM_BINS, ZOOM_BINS, ZOOM_WINDOWS
from .peak import (ECHOES_MAX, Filtered, confidence, correlate, intensity, passes_threshold,
                   tap_max, template_energy)
from .pileup import PileupOut, suffix_sums
from .stream import Residual, ambient, sat16

ZOOM_LAYOUT   = ZOOM_WINDOWS * ZOOM_BINS
ZPOS_MAX      = 5600
REF_ZS_MAX    = 960
GAIN_ZOOM     = 16      # half a zoom bin in 1/16 LSB
GAIN_COARSE   = 128     # half a coarse bin in 1/16 LSB
PRE_UNITS     = 16384   # 64 pre-pulse bins in 1/16 LSB
RANGE_MIN     = -(1 << 18)
RANGE_MAX     = (1 << 18) - 1
WALK_LAST     = 15
DUPLICATE_GAP = 256     # 8 zoom bins in 1/16 LSB


# =============================================================================
# Planner
# =============================================================================

def group_echoes(echoes, first_range):
    """Groups of echoes at r >= R, each taking the echoes up to two bins above its first.

    An echo needs bin, mf (its F) and u (its coarse sub-bin offset), as a
    coarse Candidate has.
    """
    eligible = sorted((echo for echo in echoes if echo.bin >= first_range), key=lambda e: e.bin)
    groups = []
    for echo in eligible:
        if groups and echo.bin <= groups[-1][0].bin + 2:
            groups[-1].append(echo)
        else:
            groups.append([echo])
    return groups


def wanted_start(group, first_range):
    """d = min(5600, max(8 R, 4 (r_a + r_b) - 12 + ((u_a + u_b) >>> 6)))."""
    shift = (int(group[0].u) + int(group[-1].u)) >> 6
    want = 4 * (group[0].bin + group[-1].bin) - 12 + shift
    return min(ZPOS_MAX, max(8 * first_range, want))


def place_windows(wanted, first_range):
    """Window starts for the wanted starts of groups in range order, split and dropped."""
    starts = []
    for j, want in enumerate(wanted):
        if j == 0 or want >= starts[j - 1] + ZOOM_BINS:
            starts.append(want)
            continue
        middle = (starts[j - 1] + want + ZOOM_BINS) >> 1
        low = starts[j - 2] + ZOOM_BINS if j >= 2 else 8 * first_range
        starts[j - 1] = max(middle - ZOOM_BINS, low)
        starts.append(starts[j - 1] + ZOOM_BINS)
    return [start for start in starts if start <= ZPOS_MAX]


def plan_channel(echoes, first_range):
    """Window starts of one channel from its coarse candidates, in increasing order."""
    groups = group_echoes(echoes, first_range)
    strongest = sorted(groups, key=lambda g: (-max(e.mf for e in g), g[0].bin))[:ZOOM_WINDOWS]
    chosen = sorted(strongest, key=lambda g: g[0].bin)
    return place_windows([wanted_start(g, first_range) for g in chosen], first_range)


def plan_windows(starts):
    """Three (valid, start) pairs, invalid windows as (False, 0)."""
    windows = [(True, int(start)) for start in starts]
    return windows + [(False, 0)] * (ZOOM_WINDOWS - len(windows))


def is_zoomed(range_bin, windows, first_range):
    """An echo at r >= R whose bin centre lies more than 1 ns inside a valid window."""
    if range_bin < first_range:
        return False
    centre = 8 * range_bin + 4
    return any(valid and start + 4 < centre < start + 28 for valid, start in windows)


@dataclass
class ZoomPlan:
    """Plans of a column: windows[ch] three (valid, start) pairs, ref_start Z in LSB."""
    windows:   list
    ref_start: int
    echo_list: dict = field(default_factory=dict)


def reference_window(ref_counts):
    """Z = min(960, max(0, 16 m - 24)) with m the first largest reference coarse bin."""
    m = int(np.argmax(np.asarray(ref_counts)))
    return min(REF_ZS_MAX, max(0, 16 * m - 24))


# =============================================================================
# Interpolation and candidates
# =============================================================================

def interpolate(centre, before, after, gain):
    """(p, q, u) of a peak; before or after None when outside or without data.

    u = floor((2 G |p| + q) / (2 q)), negated for p < 0, in 1/16 LSB.
    """
    if before is None or after is None:
        p, q = 0, 1
    else:
        p = int(after) - int(before)
        q = 2 * int(centre) - int(before) - int(after)
    if q <= 0 or abs(p) > q:
        raise ValueError(f"interpolation outside suppression: p {p}, q {q}")
    u = (2 * gain * abs(p) + q) // (2 * q)
    return p, q, -u if p < 0 else u


@dataclass(frozen=True)
class Candidate:
    """One echo before selection (cand_t), zoom peak or coarse-only echo.

    pos is s_w + d for a zoom peak and the range bin r for a coarse-only echo,
    f the filter output of the peak bin (Q12.11 per shot).
    """
    zoom:        bool
    pos:         int
    p:           int
    q:           int
    u:           int
    f:           int
    intensity:   int
    confidence:  int
    saturated:   bool
    window:      int = -1
    bin:         int = -1
    double_talk: bool = False

    @property
    def mf(self):
        """F under its earlier name."""
        return self.f

    def centre(self, hist_start):
        """te - u, the bin centre time in 1/16 LSB from the trigger after skew removal."""
        if self.zoom:
            return 16 * hist_start + PRE_UNITS + 32 * self.pos + GAIN_ZOOM
        return 16 * hist_start + PRE_UNITS + 256 * self.pos + GAIN_COARSE

    def time(self, hist_start):
        """te in 1/16 LSB."""
        return self.centre(hist_start) + self.u


def neighbour(values, data, index, low, high):
    """values[index] when low <= index <= high and the bin carries data, else None."""
    if low <= index <= high and data[index]:
        return int(values[index])
    return None


def coarse_candidate(echo, filtered, double_talk=False):
    """Coarse-only candidate of a coarse PeakEcho, interpolated on the coarse filter."""
    data = ~np.asarray(filtered.nodata, dtype=bool)
    r = echo.bin
    before = neighbour(filtered.mf, data, r - 1, 0, RANGE_BINS - 1)
    after = neighbour(filtered.mf, data, r + 1, 0, RANGE_BINS - 1)
    p, q, u = interpolate(echo.mf, before, after, GAIN_COARSE)
    return Candidate(zoom=False, pos=r, p=p, q=q, u=u, f=echo.mf, intensity=echo.intensity,
                     confidence=echo.confidence, saturated=echo.saturated, bin=r,
                     double_talk=double_talk)


# =============================================================================
# Zoom job
# =============================================================================

def zoom_corrected(ctx, events, trunc, entries):
    """Pile-up output of a zoom job over the 96 zoom bins in layout order."""
    h = np.asarray(events, dtype=np.int64)
    t = np.asarray(trunc, dtype=np.int64)
    entries = np.asarray(entries, dtype=np.int64)

    # truncations of every earlier zoom bin
    trunc_before = np.concatenate(([0], np.cumsum(t)))[:ZOOM_LAYOUT]

    # events of the same window over the Wz bins before
    reach = max(0, (ctx.dead_time >> 1) - 1)
    dead_hits = np.zeros(ZOOM_LAYOUT, dtype=np.int64)
    entry = np.zeros(ZOOM_LAYOUT, dtype=np.int64)
    for w in range(ZOOM_WINDOWS):
        part = slice(ZOOM_BINS * w, ZOOM_BINS * (w + 1))
        cum_h = np.concatenate(([0], np.cumsum(h[part])))
        index = np.arange(ZOOM_BINS)
        dead_hits[part] = cum_h[index] - cum_h[np.maximum(0, index - reach)]
        entry[part] = suffix_sums(entries[part])

    live_raw = ctx.shots_zoom - trunc_before - dead_hits - entry
    hits = h + t
    nodata = live_raw < max(ctx.live_floor, 1)
    full = ~nodata & (hits >= live_raw)
    sat = (h >= COUNT_MAX) | full

    active = ~nodata & (hits > 0)
    remain = np.where(full, 1, live_raw - hits)
    lambda_q = np.zeros(ZOOM_LAYOUT, dtype=np.int64)
    if active.any():
        lambda_q[active] = cordic_ln_array(live_raw[active], remain[active])
    return PileupOut(lambda_q, np.clip(live_raw, 0, COUNT_MAX), nodata, sat, live_raw)


def zoom_ambient(ctx, amb_sum):
    """Az = (A + 4) >> 3, one eighth of the coarse ambient."""
    return (ambient(ctx, amb_sum) + 4) >> 3


def zoom_residual(ctx, pileup_out, amb_sum):
    """Canceller pass of a zoom job: e = sat16(lambda - Az), base Az, no prediction."""
    amb = zoom_ambient(ctx, amb_sum)
    rate = np.asarray(pileup_out.lambda_q, dtype=np.int64)
    nodata = np.asarray(pileup_out.nodata, dtype=bool)
    resid = np.where(nodata, 0, sat16(rate - amb)).astype(np.int64)
    return Residual(resid=resid,
                    base=np.full(ZOOM_LAYOUT, min(65535, amb), dtype=np.int64),
                    live=np.asarray(pileup_out.live, dtype=np.int64),
                    nodata=nodata,
                    sat=np.asarray(pileup_out.sat, dtype=bool),
                    double_talk=False)


def zoom_filter(ctx, resid):
    """Matched filter of every window on its own with the zoom template."""
    taps = ctx.tmpl_zoom
    mf = np.zeros(ZOOM_LAYOUT, dtype=np.int64)
    for w in range(ZOOM_WINDOWS):
        part = slice(ZOOM_BINS * w, ZOOM_BINS * (w + 1))
        mf[part] = correlate(resid.resid[part], taps)
    return Filtered(mf=mf,
                    base=np.asarray(resid.base, dtype=np.int64),
                    live=np.asarray(resid.live, dtype=np.int64),
                    nodata=np.asarray(resid.nodata, dtype=bool),
                    sat=np.asarray(resid.sat, dtype=bool),
                    energy=template_energy(taps),
                    tap_max=tap_max(taps),
                    double_talk=False)


def zoom_peaks(ctx, filtered, windows):
    """(window, bin, F) of every zoom peak of the valid windows, before the four strongest."""
    k = ctx.k
    radius = ctx.zradius
    peaks = []
    for w, (valid, _) in enumerate(windows):
        if not valid:
            continue
        base = ZOOM_BINS * w
        mf = filtered.mf[base:base + ZOOM_BINS]
        data = ~filtered.nodata[base:base + ZOOM_BINS]
        for d in range(1, ZOOM_BINS - 1):
            if not data[d]:
                continue
            if not passes_threshold(k, mf[d], filtered.base[base + d], filtered.live[base + d],
                                    filtered.energy, filtered.tap_max):
                continue
            before = [j for j in range(max(0, d - radius), d) if data[j]]
            after = [j for j in range(d + 1, min(ZOOM_BINS, d + radius + 1)) if data[j]]
            if all(mf[d] > mf[j] for j in before) and all(mf[d] >= mf[j] for j in after):
                peaks.append((w, d, int(mf[d])))
    return peaks


def zoom_candidates(ctx, filtered, windows, double_talk=False):
    """The four strongest zoom peaks as candidates, equal F to the lower window and bin."""
    peaks = sorted(zoom_peaks(ctx, filtered, windows), key=lambda peak: (-peak[2], peak[0], peak[1]))
    result = []
    for w, d, value in peaks[:ECHOES_MAX]:
        base = ZOOM_BINS * w
        data = ~filtered.nodata[base:base + ZOOM_BINS]
        mf = filtered.mf[base:base + ZOOM_BINS]
        before = neighbour(mf, data, d - 1, 0, ZOOM_BINS - 1)
        after = neighbour(mf, data, d + 1, 0, ZOOM_BINS - 1)
        p, q, u = interpolate(value, before, after, GAIN_ZOOM)
        live = int(filtered.live[base + d])
        amb = int(filtered.base[base + d])
        result.append(Candidate(
            zoom=True, pos=windows[w][1] + d, p=p, q=q, u=u, f=value,
            intensity=intensity(ctx.shots_zoom, value),
            confidence=confidence(ctx.k, value, amb, live, filtered.energy, filtered.tap_max),
            saturated=zoom_saturated(filtered, w, d), window=w, bin=d, double_talk=double_talk))
    return result


def zoom_saturated(filtered, window, d):
    """Saturated flag of zoom peak d: bin d - 1, d or d + 1 of its window saturated."""
    base = ZOOM_BINS * window
    low = base + max(0, d - 1)
    high = base + min(ZOOM_BINS - 1, d + 1)
    return bool(np.any(filtered.sat[low:high + 1]))


# =============================================================================
# Reference time, selection and range
# =============================================================================

@dataclass(frozen=True)
class RefStats:
    """Reference window sums of a zoom column (t0_stats_t)."""
    sum:    int
    moment: int
    start:  int
    no_ref: bool


def ref_stats(ctx, ref_zoom, ref_start):
    """S0, S1, Z and the no-reference flag of the reference zoom bins."""
    counts = np.asarray(ref_zoom, dtype=np.int64)[:REF_ZOOM_BINS]
    total = int(counts.sum())
    moment = int((counts * (2 * np.arange(REF_ZOOM_BINS) + 1)).sum())
    no_ref = (not ctx.ref_enable) or int(counts.max()) < ctx.ref_min or total == 0
    return RefStats(total, moment, ref_start, no_ref)


def reference_time(ctx, stats):
    """t0 in 1/16 LSB, 0 when the no-reference flag is set."""
    if stats.no_ref:
        return 0
    if stats.sum == 0:
        raise ValueError("empty reference window without the no-reference flag")
    return 16 * (ctx.ref_start + stats.start) + (32 * stats.moment + stats.sum) // (2 * stats.sum)


def walk_index(value):
    """Position of the highest set bit of F, 0 for 0 and 1, at most 15."""
    return min(WALK_LAST, max(0, int(value).bit_length() - 1))


def sat19(value):
    """Clamp to -262144..262143."""
    return max(RANGE_MIN, min(RANGE_MAX, int(value)))


def echo_range(ctx, ch, cand, t0):
    """range = sat19(te - t0 - offset - walk[i])."""
    te = cand.time(ctx.hist_start)
    return sat19(te - t0 - ctx.chan[ch].offset - ctx.walk[walk_index(cand.f)])


def repeats(zoom_centre, coarse_centre):
    """Bin centre times at most 256 apart."""
    return abs(int(zoom_centre) - int(coarse_centre)) <= DUPLICATE_GAP


def is_duplicate(cand, coarse_only, hist_start):
    """A zoom peak that repeats one of the coarse-only echoes."""
    if not cand.zoom:
        return False
    centre = cand.centre(hist_start)
    return any(repeats(centre, other.centre(hist_start)) for other in coarse_only)


def select(candidates, hist_start):
    """The four reported candidates of one channel in record order.

    Zoom peaks that repeat a coarse-only echo are dropped first. Then the
    largest F goes first, equal values to the smaller bin centre time and
    then to the zoom peak.
    """
    coarse_only = [cand for cand in candidates if not cand.zoom]
    kept = [cand for cand in candidates if not is_duplicate(cand, coarse_only, hist_start)]
    ordered = sorted(kept, key=lambda c: (-c.f, c.centre(hist_start), 0 if c.zoom else 1))
    return ordered[:ECHOES_MAX]

