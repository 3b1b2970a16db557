# =============================================================================
# photon_mc.py : photon Monte Carlo for the TDC ports
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Time base and sensor constants
# =============================================================================

C_LIGHT       = 299_792_458.0  # m/s
LSB_S         = 125e-12
CYCLE_LSB     = 125
SHOT_CYCLES   = 112
TDC_LATENCY   = 4              # cycles from photon to port event
DEAD_LSB      = 512            # SPAD and TDC dead time
RANGE_OFFSET  = 1024           # LSB from HIST_START to range bin 0
REF_OFFSET    = 512            # LSB from REF_START to the reference pulse
REF_SIGMA_LSB = 2.0

# Every photon of a shot must arrive before the next trigger.
SHOT_SPAN_LSB = (SHOT_CYCLES - TDC_LATENCY) * CYCLE_LSB

# =============================================================================
# Named seeds
# =============================================================================

SEED_QUIET_SCENE     = 101
SEED_FLOOD_ALL       = 102
SEED_FLOOD_EIGHT     = 103
SEED_FLOOD_ONE       = 104
SEED_RETRO           = 105
SEED_TRIGGER_EDGE    = 106
SEED_BANK_SWAP       = 107
SEED_COMMIT_EDGE     = 108
SEED_HOST_STALL      = 109
SEED_STOP_ABORT      = 110
SEED_RESET           = 111
SEED_PRE_GATE        = 112
SEED_LIVE_FLOOR      = 113
SEED_CLEAR_MANY      = 114
SEED_CONTEXT_FLIGHT  = 115
SEED_CHANNEL_DISABLE = 116
SEED_BRIGHT_128      = 117
SEED_LATE_GATE       = 118
SEED_FLOOD_ECHO      = 119
SEED_PRE_GATE_WIDE   = 120
SEED_FALSE_QUIET     = 121
SEED_FALSE_BRIGHT    = 122
SEED_STRONGEST_100M  = 123
SEED_LASER_SWEEP     = 124
SEED_COLUMN_CHANGE   = 125
SEED_FEW_COLUMNS     = 126
SEED_XT_GLASS        = 127
SEED_XT_FROZEN       = 128
SEED_XT_NEAR_TARGET  = 129
SEED_XT_WIDE_OBJECT  = 130
SEED_XT_LONG_GLASS   = 131
SEED_XT_RANGES       = 132
SEED_XT_LARGE_MU     = 133
SEED_DSP_WORST       = 134
SEED_COUNTER_CLEAR   = 135
SEED_TARGET_RANGE    = 136
SEED_TARGET_FLOOD    = 137
SEED_ISOLATION_SCENE = 138
SEED_ISOLATION_BLIND = 139
SEED_TARGET_LATENCY  = 140
SEED_CLOSE_ECHOES    = 141
SEED_FOUR_GROUPS     = 142
SEED_XT_REGION_ECHO  = 143
SEED_FLOOD_SECOND    = 144
SEED_COMMIT_FLIGHT   = 145
SEED_STOP_MID_RUN    = 146
SEED_FLOOD_STRONG    = 147


def range_to_lsb(distance_m):
    """Round-trip time of a target in TDC LSB."""
    return 2.0 * distance_m / C_LIGHT / LSB_S


def lsb_to_range(time_lsb):
    """Distance of a round-trip time in TDC LSB."""
    return time_lsb * LSB_S * C_LIGHT / 2.0


# =============================================================================
# Scene
# =============================================================================

@dataclass
class Target:
    """One reflecting surface seen by a channel."""
    range_m:  float
    photons:  float          # mean signal photons per shot
    pulse_ns: float = 1.0    # pulse width, FWHM


@dataclass
class Glass:
    """Cover-glass return: a copy of the reference pulse a fixed delay after the emission.

    The return shares the jitter of the shot's reference stamp, so its
    histogram is the reference histogram shifted by delay_lsb and scaled.
    """
    photons:   float          # mean photons per shot
    delay_lsb: int = 16       # after the start of range bin 0


@dataclass
class Channel:
    """Light seen by one channel."""
    ambient_mcps: float = 0.0
    targets:      list = field(default_factory=list)
    glass:        Glass | None = None


@dataclass
class Scene:
    """Channels, reference pulse and timing of a stimulus run."""
    channels:     dict = field(default_factory=dict)
    hist_start:   int = 512
    ref_start:    int = 768
    ref_photons:  float = 50.0
    dead_lsb:     int = DEAD_LSB
    span_lsb:     int = SHOT_SPAN_LSB
    skew:         dict = field(default_factory=dict)


# =============================================================================
# Monte Carlo
# =============================================================================

class PhotonMC:
    """Per-shot TDC timestamps from Poisson signal and ambient light."""

    def __init__(self, scene, seed):
        self.scene = scene
        self.rng = np.random.default_rng(seed)

    def target_time(self, ch, target):
        """Mean return time of a target in LSB after the trigger."""
        skew = self.scene.skew.get(ch, 0)
        return self.scene.hist_start + skew + RANGE_OFFSET + range_to_lsb(target.range_m)

    def photon_times(self, ch, light, jitter=0.0):
        """Photon arrival times of one shot in LSB, unsorted, before dead time."""
        span = self.scene.span_lsb
        rng = self.rng
        ambient_per_lsb = light.ambient_mcps * 1e6 * LSB_S
        times = [rng.uniform(0.0, span, rng.poisson(ambient_per_lsb * span))]
        for target in light.targets:
            sigma = target.pulse_ns * 1e-9 / LSB_S / 2.3548
            count = rng.poisson(target.photons)
            times.append(rng.normal(self.target_time(ch, target), sigma, count))
        if light.glass is not None:
            count = rng.poisson(light.glass.photons)
            emission = self.scene.hist_start + self.scene.skew.get(ch, 0) + RANGE_OFFSET
            times.append(np.full(count, emission + light.glass.delay_lsb + jitter + 0.5))
        return np.concatenate(times)

    def detect(self, times):
        """Non-paralysable dead time on sorted photon times, integer LSB stamps."""
        stamps = []
        ready = -np.inf
        for time in np.sort(times):
            if time < 0.0 or time >= self.scene.span_lsb:
                continue
            if time >= ready:
                stamp = int(time)
                stamps.append(stamp)
                ready = stamp + self.scene.dead_lsb
        return stamps

    def reference(self):
        """Reference channel stamp of one shot (the first detected photon)."""
        stamps, _ = self._reference()
        return stamps

    def _reference(self):
        """Reference stamps and the jitter of the pulse in LSB."""
        if self.rng.poisson(self.scene.ref_photons) == 0:
            return [], self.rng.normal(0.0, REF_SIGMA_LSB)
        centre = self.scene.ref_start + REF_OFFSET
        stamp = int(max(0.0, self.rng.normal(centre, REF_SIGMA_LSB)))
        return [stamp], stamp - centre

    def shot(self, num_ch):
        """Timestamps of one shot: dict lane to sorted stamps, lane num_ch is the reference."""
        lanes = {}
        glass = any(light.glass is not None for light in self.scene.channels.values())
        # the draw order of scenes without glass is kept, so their seeds give the old stamps
        reference, jitter = self._reference() if glass else (None, 0.0)
        for ch in range(num_ch):
            light = self.scene.channels.get(ch)
            if light is None:
                continue
            stamps = self.detect(self.photon_times(ch, light, jitter))
            if stamps:
                lanes[ch] = stamps
        if reference is None:
            reference = self.reference()
        if reference:
            lanes[num_ch] = reference
        return lanes


def arrival_offset(stamp):
    """Cycles from the trigger to the port event of a stamp."""
    return TDC_LATENCY + stamp // CYCLE_LSB


def expected_bin(scene, ch, distance_m):
    """Coarse bin a target return falls into, for checks on reported echoes."""
    skew = scene.skew.get(ch, 0)
    t = scene.hist_start + skew + RANGE_OFFSET + range_to_lsb(distance_m)
    return int(t - skew - scene.hist_start) >> 4
