# =============================================================================
# peak.py : matched filter, count-domain threshold and echo values
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .config import RANGE_BINS, TAP_CENTER, TAPS

ECHOES_MAX     = 4
INTENSITY_MAX  = 65535
CONFIDENCE_MAX = 255
TAP_FRAC       = 14
TAP_MAG_MAX    = 32767
M_BYPASS       = 1 << 31


# =============================================================================
# Matched filter
# =============================================================================

@dataclass
class Filtered:
    """Matched-filter output of one coarse job, arrays over the 704 range bins.

    mf           F_r, signed Q12.11
    base, live   b_r and L_r passed through
    nodata, sat  flags passed through
    energy       S2, Q7.14
    tap_max      T, Q2.14
    double_talk  passed through
    """
    mf:          np.ndarray
    base:        np.ndarray
    live:        np.ndarray
    nodata:      np.ndarray
    sat:         np.ndarray
    energy:      int
    tap_max:     int
    double_talk: bool = False

    def pair(self, index):
        """Fields of range pair index as [even, odd] lists, the mf_beat_t order."""
        bins = (2 * index, 2 * index + 1)
        return {"pair": index,
                "mf": [int(self.mf[b]) for b in bins],
                "base": [int(self.base[b]) for b in bins],
                "live": [int(self.live[b]) for b in bins],
                "nodata": [bool(self.nodata[b]) for b in bins],
                "sat": [bool(self.sat[b]) for b in bins],
                "energy": self.energy,
                "tap_max": self.tap_max,
                "double_talk": self.double_talk,
                "last": index == RANGE_BINS // 2 - 1}


def template_energy(taps):
    """S2 = (sum of t[k]^2 + 2^13) >> 14."""
    return (sum(int(t) * int(t) for t in taps) + (1 << (TAP_FRAC - 1))) >> TAP_FRAC


def tap_max(taps):
    """T = max |t[k]|, with |-32768| clamped to 32767."""
    return min(TAP_MAG_MAX, max(abs(int(t)) for t in taps))


def correlate(resid, taps):
    """F_r = (sum of t[k] * e[r + k - 7] + 2^13) >>> 14, e zero outside 0..703."""
    e = np.asarray(resid, dtype=np.int64)
    padded = np.zeros(len(e) + TAPS - 1, dtype=np.int64)
    padded[TAP_CENTER:TAP_CENTER + len(e)] = e
    total = np.zeros(len(e), dtype=np.int64)
    for k, tap in enumerate(taps):
        total += int(tap) * padded[k:k + len(e)]
    return (total + (1 << (TAP_FRAC - 1))) >> TAP_FRAC


def matched_filter(ctx, residual):
    """Filtered stream of a job from its stream.Residual and ctx.tmpl_coarse."""
    taps = ctx.tmpl_coarse
    return Filtered(mf=correlate(residual.resid, taps),
                    base=np.asarray(residual.base, dtype=np.int64),
                    live=np.asarray(residual.live, dtype=np.int64),
                    nodata=np.asarray(residual.nodata, dtype=bool),
                    sat=np.asarray(residual.sat, dtype=bool),
                    energy=template_energy(taps),
                    tap_max=tap_max(taps),
                    double_talk=residual.double_talk)


# =============================================================================
# Threshold and echo values
# =============================================================================

def margin(k, tap_mag):
    """Mg = (kq^2 * T) >> 13, k^2 / 4 counts in Q.11 scaled by the largest tap."""
    return (k * k * tap_mag) >> 13


def excess(k, mf, live, tap_mag):
    """M_r = F_r * L_r - Mg."""
    return int(mf) * int(live) - margin(k, tap_mag)


def passes_threshold(k, mf, base, live, energy, tap_mag):
    """M > 0 and M^2 * 2^11 > kq^2 * S2 * b * L; M of 2^31 or more passes."""
    m = excess(k, mf, live, tap_mag)
    if m <= 0:
        return False
    if m >= M_BYPASS:
        return True
    return m * m << 11 > k * k * energy * int(base) * int(live)


def passes_array(k, mf, base, live, energy, tap_mag):
    """passes_threshold over arrays of any shape.

    Both sides reach 2^75, so they are compared in float64 and every bin
    whose sides lie within a relative 1e-9 is decided again in integers.
    """
    mf = np.asarray(mf, dtype=np.int64)
    live = np.asarray(live, dtype=np.int64)
    m = mf * live - margin(k, tap_mag)
    left = np.square(m.astype(np.float64)) * 2048.0
    right = float(k * k * energy) * np.asarray(base, np.float64) * live.astype(np.float64)
    result = (m > 0) & ((m >= M_BYPASS) | (left > right))
    close = (m > 0) & (m < M_BYPASS) & (np.abs(left - right) <= 1e-9 * np.maximum(left, right))
    for index in zip(*np.nonzero(close)):
        result[index] = passes_threshold(k, mf[index], np.asarray(base)[index], live[index],
                                         energy, tap_mag)
    return result


def confidence(k, mf, base, live, energy, tap_mag):
    """Largest c in 0..255 with c^2 * S2 * b * L <= M^2 * 2^11, 255 when b = 0."""
    if base == 0:
        return CONFIDENCE_MAX
    m = excess(k, mf, live, tap_mag)
    bound = m * m << 11
    scale = energy * int(base) * int(live)
    low, high = 0, CONFIDENCE_MAX
    while low < high:
        middle = (low + high + 1) >> 1
        if middle * middle * scale <= bound:
            low = middle
        else:
            high = middle - 1
    return low


def intensity(shots, mf):
    """min(65535, (N * F) >> 11)."""
    return min(INTENSITY_MAX, (int(shots) * int(mf)) >> 11)


# =============================================================================
# Detection
# =============================================================================

@dataclass(frozen=True)
class PeakEcho:
    """One detected coarse echo of a channel."""
    bin:         int     # range bin r
    mf:          int     # F_r
    live:        int
    base:        int
    range:       int     # 1/16 TDC LSB from the start of range bin 0
    intensity:   int
    confidence:  int
    saturated:   bool
    coarse_only: bool = True
    double_talk: bool = False


def find_peaks(k, radius, filtered):
    """(bin, F) of every range bin that passes the threshold and suppression."""
    mf = filtered.mf
    data = ~np.asarray(filtered.nodata, dtype=bool)
    passing = passes_array(k, mf, filtered.base, filtered.live, filtered.energy,
                           filtered.tap_max)
    peaks = []
    for r in np.flatnonzero(passing & data):
        r = int(r)
        before = [j for j in range(max(0, r - radius), r) if data[j]]
        after = [j for j in range(r + 1, min(RANGE_BINS, r + radius + 1)) if data[j]]
        if all(mf[r] > mf[j] for j in before) and all(mf[r] >= mf[j] for j in after):
            peaks.append((r, int(mf[r])))
    return peaks


def detect_filtered(ctx, filtered):
    """Up to four echoes from a matched-filter output, in order of increasing bin."""
    k = ctx.k
    peaks = find_peaks(k, ctx.radius, filtered)
    strongest = sorted(peaks, key=lambda peak: (-peak[1], peak[0]))[:ECHOES_MAX]
    echoes = []
    for r, value in sorted(strongest):
        live = int(filtered.live[r])
        base = int(filtered.base[r])
        echoes.append(PeakEcho(
            bin=r,
            mf=value,
            live=live,
            base=base,
            range=r * 256 + 128,
            intensity=intensity(ctx.shots_coarse, value),
            confidence=confidence(k, value, base, live, filtered.energy, filtered.tap_max),
            saturated=bool(filtered.sat[r]),
            double_talk=filtered.double_talk,
        ))
    return echoes


def detect(ctx, residual):
    """Up to four echoes of a channel from its stream.Residual."""
    return detect_filtered(ctx, matched_filter(ctx, residual))
