# =============================================================================
# top_scenes.py : light scenes of the top-level tests
# =============================================================================

from stim.photon_mc import Channel, Glass, Scene, Target

SUNLIGHT_MCPS  = 100.0   # full sunlight on the SPAD
BRIGHT_MCPS    = 20.0    # ambient of the 20 Mcps target
QUIET_MCPS     = 2.0
QUIET_RANGES_M = (15.0, 60.0, 120.0, 190.0)

# cover glass two coarse bins after the emission, inside the canceller's 32 bins
GLASS_DELAY_LSB    = 32
FOUR_ECHO_RANGES_M = (20.0, 55.0, 100.0, 160.0)


def quiet_scene(num_ch, hist_start=512):
    """Targets at four ranges, 2 Mcps, every eighth channel without a target."""
    channels = {}
    for ch in range(num_ch):
        targets = []
        if ch % 8 != 7:
            targets.append(Target(QUIET_RANGES_M[ch % 4], photons=1.0, pulse_ns=1.0))
        channels[ch] = Channel(ambient_mcps=QUIET_MCPS, targets=targets)
    return Scene(channels=channels, hist_start=hist_start)


def flood_scene(num_ch, flooded, rate_mcps=SUNLIGHT_MCPS, hist_start=512,
                quiet_mcps=QUIET_MCPS, target_m=None, target_channels=()):
    """Flooded channels at rate_mcps, the rest at quiet_mcps."""
    channels = {}
    for ch in range(num_ch):
        rate = rate_mcps if ch in flooded else quiet_mcps
        targets = []
        if target_m is not None and ch in target_channels:
            targets.append(Target(target_m, photons=1.0, pulse_ns=1.0))
        channels[ch] = Channel(ambient_mcps=rate, targets=targets)
    return Scene(channels=channels, hist_start=hist_start)


def retro_scene(num_ch, retro_ch, range_m, quiet_channels=()):
    """One channel firing on every shot, a few quiet channels, the rest dark."""
    channels = {retro_ch: Channel(ambient_mcps=0.0,
                                  targets=[Target(range_m, photons=40.0, pulse_ns=0.05)])}
    for ch in quiet_channels:
        channels[ch] = Channel(ambient_mcps=QUIET_MCPS,
                               targets=[Target(60.0, photons=1.0)])
    return Scene(channels=channels)


def late_gate_scene(num_ch, gated, near_m=5.0, far_m=60.0):
    """Gated channels see a target before the gate and one inside it."""
    channels = {}
    for ch in range(num_ch):
        targets = [Target(far_m, photons=1.0)]
        if ch in gated:
            targets.insert(0, Target(near_m, photons=2.0))
        channels[ch] = Channel(ambient_mcps=QUIET_MCPS, targets=targets)
    return Scene(channels=channels)


def dark_scene(num_ch, rate_mcps):
    """Ambient light only, no target on any channel."""
    channels = {ch: Channel(ambient_mcps=rate_mcps) for ch in range(num_ch)}
    return Scene(channels=channels)


def target_scene(num_ch, rate_mcps, range_m, photons=1.0):
    """The same target on every channel over uniform ambient."""
    channels = {ch: Channel(ambient_mcps=rate_mcps, targets=[Target(range_m, photons=photons)])
                for ch in range(num_ch)}
    return Scene(channels=channels)


def glass_scene(num_ch, photons, rate_mcps=QUIET_MCPS, delay_lsb=GLASS_DELAY_LSB,
                targets=None):
    """Cover-glass return on every channel, with optional targets per channel."""
    channels = {}
    for ch in range(num_ch):
        light = Channel(ambient_mcps=rate_mcps, glass=Glass(photons, delay_lsb))
        light.targets = list((targets or {}).get(ch, []))
        channels[ch] = light
    return Scene(channels=channels)


def four_echo_scene(num_ch, rate_mcps=QUIET_MCPS, photons=0.6):
    """Four well separated targets on every channel, each bright enough to report."""
    channels = {ch: Channel(ambient_mcps=rate_mcps,
                            targets=[Target(r, photons=photons) for r in FOUR_ECHO_RANGES_M])
                for ch in range(num_ch)}
    return Scene(channels=channels)
