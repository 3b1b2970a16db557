# =============================================================================
# echo_study.py : close echoes and flood second echo on the model
# =============================================================================

import argparse
import sys
import time
from contextlib import contextmanager
from dataclasses import dataclass, field

import numpy as np

from . import targets, zoom
from .column import ColumnModel
from .config import NUM_CH
from .ingress import ZOOM_BINS, zoom_shot, ingress_shot
from .peak import detect_filtered, matched_filter
from .targets import observed_kept, shot_events, study_context

photon_mc = targets.photon_mc

CLOSE_FIRST_M   = 60.0
CLOSE_PHOTONS   = 1.5
CLOSE_MCPS      = 2.0
SEPARATIONS     = (1, 2, 3)
FLOOD_M         = (60.0, 61.5)
FLOOD_PHOTONS   = 1.0
FLOOD_MCPS      = 20.0
MATCH_M         = 0.15
SEED_CLOSE      = photon_mc.SEED_CLOSE_ECHOES
SEED_FLOOD      = photon_mc.SEED_FLOOD_SECOND
BIN_M           = photon_mc.lsb_to_range(16)
PLANNERS        = ("spec", "bins", "extent")


def centred(range_m, hist_start=512):
    """The distance moved to the centre of its coarse bin."""
    t = hist_start + 1024 + photon_mc.range_to_lsb(range_m)
    return range_m + (8 - (t % 16)) * photon_mc.LSB_S * photon_mc.C_LIGHT / 2


# =============================================================================
# Planner variants
# =============================================================================

def bins_start(group, first_range):
    """Window centred on the bin centres of the group's ends, without their offsets."""
    return min(zoom.ZPOS_MAX, max(8 * first_range, 4 * (group[0].bin + group[-1].bin) - 12))


def extent_start(group, first_range, filtered, ctx):
    """Window centred on the passing run around the group, at most two bins past its ends."""
    from .peak import passes_array
    data = ~np.asarray(filtered.nodata, dtype=bool)
    passing = passes_array(ctx.k, filtered.mf, filtered.base, filtered.live, filtered.energy,
                           filtered.tap_max) & data
    low, high = group[0].bin, group[-1].bin
    while low > max(first_range, high - 2) and passing[low - 1]:
        low -= 1
    while high < min(len(passing) - 1, low + 2) and passing[high + 1]:
        high += 1
    return min(zoom.ZPOS_MAX, max(8 * first_range, 4 * (low + high) - 12))


class StudyColumn(ColumnModel):
    """ColumnModel with a selectable planner; 'spec' is datapath 8.5 unchanged."""

    planner = "spec"

    def _channel_plan(self, ch):
        if self.planner == "spec":
            return super()._channel_plan(ch)
        empty = zoom.plan_windows([])
        if self.dropped or ch >= self.num_ch or not self.ctx.chan[ch].enable:
            return empty, []
        _, _, stream = self.channel_stream(ch)
        filtered = matched_filter(self.ctx, stream)
        echoes = detect_filtered(self.ctx, filtered)
        if not echoes:
            return empty, []
        first_range = self.ctx.xt_bins
        candidates = [zoom.coarse_candidate(echo, filtered, stream.double_talk) for echo in echoes]
        groups = zoom.group_echoes(candidates, first_range)
        strongest = sorted(groups, key=lambda g: (-max(e.mf for e in g), g[0].bin))[:3]
        chosen = sorted(strongest, key=lambda g: g[0].bin)
        if self.planner == "bins":
            wanted = [bins_start(g, first_range) for g in chosen]
        else:
            wanted = [extent_start(g, first_range, filtered, self.ctx) for g in chosen]
        windows = zoom.plan_windows(zoom.place_windows(wanted, first_range))
        coarse_only = [cand for cand in candidates
                       if not zoom.is_zoomed(cand.bin, windows, first_range)]
        return windows, coarse_only


def column_class(planner):
    return type(f"Column_{planner}", (StudyColumn,), {"planner": planner})


@contextmanager
def oracle_ambient(value_q):
    """Replace Az by a fixed Q4.11 value."""
    saved = zoom.zoom_ambient
    zoom.zoom_ambient = lambda ctx, amb_sum: value_q
    try:
        yield
    finally:
        zoom.zoom_ambient = saved


# =============================================================================
# One column
# =============================================================================

@dataclass
class ChannelResult:
    echoes:  list
    windows: list
    stream:  object
    filt:    object
    stamps:  list = field(default_factory=list)   # zoom-shot stamps of the channel per shot


def run_column(ctx, scene, seed, column_cls, keep_stamps=False):
    source = photon_mc.PhotonMC(scene, seed)
    model = column_cls(ctx)
    cycle = 0
    stamps = {ch: [] for ch in range(NUM_CH)}

    def draw():
        nonlocal cycle
        lanes = source.shot(NUM_CH)
        events = {ch: shot_events(s, cycle) for ch, s in lanes.items() if ch < NUM_CH}
        ref = shot_events(lanes.get(NUM_CH, []), cycle)
        cycle += targets.SHOT_CYCLES
        return lanes, events, ref

    for _ in range(ctx.shots_coarse):
        _, events, ref = draw()
        lanes = {ch: ingress_shot(ctx, ch, events.get(ch, [])) for ch in range(NUM_CH)}
        model.add_shot(events, ref, observed=observed_kept(ctx, lanes))
    plan = model.zoom_plan()
    for _ in range(ctx.shots_zoom):
        raw, events, ref = draw()
        if keep_stamps:
            for ch in range(NUM_CH):
                stamps[ch].append(raw.get(ch, []))
        lanes = {ch: zoom_shot(ctx, ch, plan.windows[ch], events.get(ch, [])) for ch in range(NUM_CH)}
        model.add_zoom_shot(events, ref, observed=observed_kept(ctx, lanes))
    if model.errors:
        raise RuntimeError(model.errors[:3])
    echoes = model.echoes()
    return [ChannelResult(echoes.get(ch, []), plan.windows[ch], model.zoom_stream(ch),
                          model.zoom_filtered(ch), stamps[ch]) for ch in range(NUM_CH)]


def distance(echo):
    value = echo.range - (1 << 19) if echo.range >= (1 << 18) else echo.range
    return photon_mc.lsb_to_range(value / 16.0)


def nearest(echoes, d):
    near = [e for e in echoes if not e.coarse_only and abs(distance(e) - d) <= MATCH_M]
    return min(near, key=lambda e: abs(distance(e) - d)) if near else None


def window_index(windows, position):
    for index, (valid, start) in enumerate(windows):
        if valid and start <= position < start + ZOOM_BINS:
            return index
    return None


# =============================================================================
# Close echoes
# =============================================================================

def close_scene(separation):
    first = centred(CLOSE_FIRST_M)
    pair = (first, first + separation * BIN_M)
    channels = {ch: photon_mc.Channel(ambient_mcps=CLOSE_MCPS, targets=[
        photon_mc.Target(pair[0], photons=CLOSE_PHOTONS),
        photon_mc.Target(pair[1], photons=CLOSE_PHOTONS)]) for ch in range(NUM_CH)}
    return photon_mc.Scene(channels=channels), pair


def study_close(radius, planner, columns):
    rows = []
    for separation in SEPARATIONS:
        scene, pair = close_scene(separation)
        ctx = study_context()
        ctx.radius = radius
        both, shared_ok, errors = 0, 0, [[], []]
        trials = 0
        for column in range(columns):
            for result in run_column(ctx, scene, SEED_CLOSE + 1000 * separation + column,
                                     column_class(planner)):
                trials += 1
                found = [nearest(result.echoes, d) for d in pair]
                for index, echo in enumerate(found):
                    if echo is not None:
                        errors[index].append(distance(echo) - pair[index])
                if None in found:
                    continue
                both += 1
                where = [window_index(result.windows, photon_mc.range_to_lsb(d) / 2) for d in pair]
                shared = where[0] is not None and where[0] == where[1]
                shared_ok += (separation <= 2) == shared
        rows.append((separation, trials, both, shared_ok,
                     [(len(e), 100 * np.mean(e) if e else np.nan, 100 * np.std(e) if e else np.nan)
                      for e in errors]))
    return rows


# =============================================================================
# Flood second echo
# =============================================================================

def flood_scene():
    pair = tuple(centred(d) for d in FLOOD_M)
    channels = {ch: photon_mc.Channel(ambient_mcps=FLOOD_MCPS, targets=[
        photon_mc.Target(d, photons=FLOOD_PHOTONS) for d in pair]) for ch in range(NUM_CH)}
    return photon_mc.Scene(channels=channels), pair


def true_live(stamps, window_start_lsb, dead):
    """Shots live at the start of every zoom bin of a window, from the detected stamps."""
    live = np.zeros(ZOOM_BINS, dtype=np.int64)
    for shot in stamps:
        shot = np.asarray(shot)
        for d in range(ZOOM_BINS):
            t = window_start_lsb + 2 * d
            before = shot[shot < t]
            live[d] += not (before.size and before[-1] + dead > t)
    return live


def study_flood(columns, shots_zoom=128, ambient_q=None, radius=2, diagnose=True):
    scene, pair = flood_scene()
    ctx = study_context()
    ctx.radius = radius
    ctx.shots_zoom = shots_zoom
    ratios, ratios_all, missing, trials = [], [], 0, 0
    per_echo = {0: [], 1: []}
    rel_f = {0: [], 1: []}
    live_gap = []
    for column in range(columns):
        if ambient_q is None:
            results = run_column(ctx, scene, SEED_FLOOD + column, ColumnModel, keep_stamps=diagnose)
        else:
            with oracle_ambient(ambient_q):
                results = run_column(ctx, scene, SEED_FLOOD + column, ColumnModel,
                                     keep_stamps=diagnose)
        for result in results:
            trials += 1
            found = [nearest(result.echoes, d) for d in pair]
            # F of the window bin holding each true position, whether detected or not
            fixed = []
            for index, d in enumerate(pair):
                position = photon_mc.range_to_lsb(d) / 2
                w = window_index(result.windows, position)
                if w is None:
                    fixed.append(None)
                    continue
                start = result.windows[w][1]
                bin_ = int(position - start)
                lo, hi = ZOOM_BINS * w + max(0, bin_ - 1), ZOOM_BINS * w + min(ZOOM_BINS, bin_ + 1)
                value = int(result.filt.mf[lo:hi + 1].max())
                fixed.append(value)
                live = result.stream.live[ZOOM_BINS * w + bin_]
                per_echo[index].append(int(live))
                if diagnose:
                    wstart = scene.hist_start + 1024 + 2 * start
                    truth = true_live(result.stamps, wstart, ctx.dead_time)[bin_]
                    live_gap.append((index, int(live), int(truth)))
            if None not in fixed and fixed[0] > 0:
                ratios_all.append(fixed[1] / fixed[0])
            for index in range(2):
                if fixed[index] is not None:
                    rel_f[index].append(fixed[index])
            if None in found or found[0].intensity == 0:
                missing += 1
                continue
            ratios.append(found[1].intensity / found[0].intensity)
    return {"trials": trials, "missing": missing,
            "ratio_mean": float(np.mean(ratios)), "ratio_std": float(np.std(ratios)),
            "ratio_all_mean": float(np.mean(ratios_all)),
            "ratio_of_means": float(np.mean(rel_f[1]) / np.mean(rel_f[0])),
            "f_mean": [float(np.mean(rel_f[i])) for i in range(2)],
            "live_mean": [float(np.mean(per_echo[i])) for i in range(2)],
            "live_gap": live_gap}


# =============================================================================
# Main
# =============================================================================

def main(argv=None):
    parser = argparse.ArgumentParser(description="close echoes and flood second echo")
    parser.add_argument("--columns", type=int, default=3)
    parser.add_argument("--part", choices=("close", "flood", "targets", "all"), default="all")
    parser.add_argument("--planner", choices=PLANNERS, default=None)
    args = parser.parse_args(argv)
    began = time.time()

    if args.part in ("close", "all"):
        planners = [args.planner] if args.planner else PLANNERS
        for planner in planners:
            for radius in (2, 1):
                for row in study_close(radius, planner, args.columns):
                    separation, trials, both, shared_ok, errs = row
                    text = "  ".join(f"e{i} n{n} bias {b:6.2f} cm std {s:5.2f} cm"
                                     for i, (n, b, s) in enumerate(errs))
                    print(f"close {planner:6s} radius {radius} sep {separation}: trials {trials} "
                          f"both {both} window-rule {shared_ok}  {text}", flush=True)

    if args.part in ("flood", "all"):
        for label, kwargs in (("spec", {}), ("Az oracle 10", {"ambient_q": 10}),
                              ("shots_zoom 2048", {"shots_zoom": 2048, "diagnose": False})):
            out = study_flood(args.columns, **kwargs)
            gap = out.pop("live_gap")
            print(f"flood {label}: " + ", ".join(f"{k} {v}" for k, v in out.items()), flush=True)
            for index in range(2):
                pairs = np.array([(m, t) for i, m, t in gap if i == index])
                if pairs.size:
                    print(f"  echo {index}: model L {pairs[:, 0].mean():.2f} "
                          f"stamp-live L {pairs[:, 1].mean():.2f}", flush=True)

    if args.part == "targets" and args.planner:
        targets.ColumnModel = column_class(args.planner)
        return targets.main([])
    print(f"elapsed {time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
