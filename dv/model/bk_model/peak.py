# =============================================================================
# peak.py : coarse threshold, suppression and echo values
# =============================================================================

from dataclasses import dataclass

from .config import COARSE_BINS, PRE_BINS

ECHOES_MAX     = 4
INTENSITY_MAX  = 65535
CONFIDENCE_MAX = 255


@dataclass(frozen=True)
class PeakEcho:
    """One detected coarse echo of a channel."""
    bin:         int     # range bin r
    v:           int     # P * lambda - A_sum
    live:        int
    range:       int     # 1/16 TDC LSB from the start of range bin 0
    intensity:   int
    confidence:  int
    saturated:   bool
    coarse_only: bool = True
    double_talk: bool = False


def ambient_removed(ctx, pileup_out, amb_sum):
    """v of every coarse bin as a list (P * lambda - A_sum)."""
    return [ctx.pre_len * int(value) - amb_sum for value in pileup_out.lambda_q]


def passes_threshold(ctx, v, live, amb_sum):
    """v > 0 and L * v^2 > k^2 * A_sum * P * 8."""
    return v > 0 and live * v * v > ctx.k * ctx.k * amb_sum * ctx.pre_len * 8


def confidence(ctx, v, live, amb_sum):
    """Largest c in 0..255 with c^2 * A_sum * P * 2^11 <= L * v^2."""
    if amb_sum == 0:
        return CONFIDENCE_MAX
    scale = amb_sum * ctx.pre_len * (1 << 11)
    bound = live * v * v
    low, high = 0, CONFIDENCE_MAX
    while low < high:
        middle = (low + high + 1) >> 1
        if middle * middle * scale <= bound:
            low = middle
        else:
            high = middle - 1
    return low


def intensity(ctx, v):
    """min(65535, (N * v) >> (pre_len_log2 + 11))."""
    return min(INTENSITY_MAX, (ctx.shots_coarse * v) >> (ctx.pre_len_log2 + 11))


def find_peaks(ctx, pileup_out, amb_sum):
    """Coarse bins that pass the threshold and suppression, with their v."""
    v = ambient_removed(ctx, pileup_out, amb_sum)
    data = [PRE_BINS <= i and not pileup_out.nodata[i] for i in range(COARSE_BINS)]
    radius = ctx.radius
    peaks = []
    for i in range(PRE_BINS, COARSE_BINS):
        if not data[i] or not passes_threshold(ctx, v[i], int(pileup_out.live[i]), amb_sum):
            continue
        before = range(max(PRE_BINS, i - radius), i)
        after = range(i + 1, min(COARSE_BINS, i + radius + 1))
        if all(v[i] > v[j] for j in before if data[j]) and \
           all(v[i] >= v[j] for j in after if data[j]):
            peaks.append((i, v[i]))
    return peaks


def detect(ctx, ch, pileup_out, amb_sum):
    """Up to four echoes of channel ch, in order of increasing range bin."""
    peaks = find_peaks(ctx, pileup_out, amb_sum)
    strongest = sorted(peaks, key=lambda peak: (-peak[1], peak[0]))[:ECHOES_MAX]
    echoes = []
    for coarse, value in sorted(strongest):
        live = int(pileup_out.live[coarse])
        range_bin = coarse - PRE_BINS
        echoes.append(PeakEcho(
            bin=range_bin,
            v=value,
            live=live,
            range=range_bin * 256 + 128,
            intensity=intensity(ctx, value),
            confidence=confidence(ctx, value, live, amb_sum),
            saturated=bool(pileup_out.sat[coarse]),
        ))
    return echoes
