# =============================================================================
# glass.py : cover-glass scene drawn at histogram level
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .config import COARSE_BINS, ENTRY_SLOTS, PRE_BINS, REF_BINS, TAPS
from .pileup import ambient_sum, corrected_from_counts, corrected_ref

# reference pulse, rate per shot in the bins around xt_align
REF_SHAPE = (0.05, 0.45, 0.30, 0.08)
REF_LEAD  = 1


@dataclass
class GlassColumn:
    """Counts and pile-up outputs of one column of the scene."""
    energy:     float
    ref_counts: np.ndarray
    ref_out:    object
    channels:   dict        # channel to (PileupOut, A_sum)
    true_rate:  np.ndarray  # [channel, range bin] expected rate per shot


class GlassScene:
    """Cover-glass crosstalk with ambient light, one laser energy per column.

    Channel c sees the reference pulse through its own impulse response
    taps[c] (rate units, up to TAPS long) over the first range bins, plus a
    flat ambient rate and optional targets. Counts are binomial per bin
    with p = 1 - exp(-rate), which is the pile-up unit's estimator with no
    dead time, so the context must have dead_time = 0.
    """

    def __init__(self, ctx, taps, ambient=0.004, energy_spread=0.1, targets=None, seed=1):
        if ctx.dead_time != 0:
            raise ValueError("the scene draws counts without dead time")
        self.ctx = ctx
        self.taps = {ch: np.asarray(values, dtype=np.float64) for ch, values in taps.items()}
        self.ambient = ambient
        self.energy_spread = energy_spread
        self.targets = targets or {}
        self.rng = np.random.default_rng(seed)

    def ref_rate(self, energy):
        """Expected reference rate of the 64 reference bins."""
        rate = np.zeros(REF_BINS)
        for offset, value in enumerate(REF_SHAPE):
            j = self.ctx.xt_align - REF_LEAD + offset
            if 0 <= j < REF_BINS:
                rate[j] = energy * value
        return rate

    def channel_rate(self, ch, energy):
        """Expected rate of the 768 coarse bins of a channel."""
        rate = np.full(COARSE_BINS, self.ambient)
        ref = self.ref_rate(energy)
        for r in range(TAPS + 32):
            for k, tap in enumerate(self.taps.get(ch, ())):
                j = self.ctx.xt_align + r - k
                if 0 <= j < REF_BINS:
                    rate[PRE_BINS + r] += tap * ref[j]
        for bin_, value in self.targets.get(ch, ()):
            rate[PRE_BINS + bin_] += value
        return rate

    def column(self, num_ch):
        """Draw one column."""
        ctx = self.ctx
        shots = ctx.shots_coarse
        energy = 1.0 + self.energy_spread * self.rng.uniform(-1.0, 1.0)
        ref_counts = self.rng.binomial(shots, 1.0 - np.exp(-self.ref_rate(energy)))
        channels = {}
        true_rate = np.zeros((num_ch, COARSE_BINS - PRE_BINS))
        empty = np.zeros(ENTRY_SLOTS, dtype=np.int64)
        for ch in range(num_ch):
            rate = self.channel_rate(ch, energy)
            true_rate[ch] = rate[PRE_BINS:]
            counts = self.rng.binomial(shots, 1.0 - np.exp(-rate))
            out = corrected_from_counts(ctx, ch, counts, np.zeros(COARSE_BINS, np.int64),
                                        empty, empty)
            channels[ch] = (out, ambient_sum(ctx, out))
        return GlassColumn(energy, ref_counts, corrected_ref(ctx, ref_counts), channels, true_rate)

    def noise_floor(self, ch, bins):
        """Variance of lambda - A - sum w x with the true weights, per bin, at energy 1.

        The estimator variance of a bin is (e^lambda - 1) / N, the
        regressor bins add theirs through the taps and the ambient estimate
        adds its own over P bins.
        """
        shots = self.ctx.shots_coarse
        rate = self.channel_rate(ch, 1.0)[PRE_BINS:PRE_BINS + bins]
        ref = self.ref_rate(1.0)
        floor = np.expm1(rate) / shots + np.expm1(self.ambient) / (shots * self.ctx.pre_len)
        taps = self.taps.get(ch, np.zeros(0))
        for r in range(bins):
            for k, tap in enumerate(taps):
                j = self.ctx.xt_align + r - k
                if 0 <= j < REF_BINS:
                    floor[r] += tap * tap * np.expm1(ref[j]) / shots
        return floor
