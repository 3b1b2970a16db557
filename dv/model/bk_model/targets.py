# =============================================================================
# targets.py : model-only range and ambient target study
# =============================================================================

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from .column import ColumnModel
from .config import CAP, NUM_CH, Context
from .ingress import ingress_shot, zoom_shot

DV = Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from stim import photon_mc  # noqa: E402

SHOT_CYCLES  = 112
TRIALS       = 100
SIGNAL       = 1.0
PULSE_NS     = 1.0
REF_DISTANCE = 256          # emission to reference pulse, LSB, for the reset context
BIN_SCALE    = 16           # range LSB per TDC LSB
SEED_BASE    = 7000

# The requirement targets, in metres and as a fraction of the ambient.
BIAS_LIMIT        = 0.02
STD_LIMIT         = 0.03
FLOOD_BIAS_LIMIT  = 0.05
AMBIENT_LIMIT     = 0.05

CONDITIONS = (
    ("20 m, 2 Mcps", 20.0, 2.0),
    ("100 m, 2 Mcps", 100.0, 2.0),
    ("180 m, 2 Mcps", 180.0, 2.0),
    ("100 m, 20 Mcps", 100.0, 20.0),
)


# =============================================================================
# Admission outcome
# =============================================================================

def max_min_kept(offered, g, pool, cap=CAP):
    """Kept counts of one engine and shot under an ideal max-min share of the pool.

    offered maps channel to its offered count. Every channel keeps up to G,
    then the pool is shared by water-filling up to the cap, the remainder
    going to the lowest channels. The design's deficit round robin reaches
    this share only approximately, because arrival times and FIFO space
    also decide which events are kept.
    """
    kept = {ch: min(count, g) for ch, count in offered.items()}
    want = {ch: min(count, cap) - kept[ch] for ch, count in offered.items()}
    left = pool
    while left > 0:
        active = sorted(ch for ch, more in want.items() if more > 0)
        if not active:
            break
        share = left // len(active)
        if share == 0:
            for ch in active[:left]:
                kept[ch] += 1
                want[ch] -= 1
            break
        for ch in active:
            step = min(share, want[ch])
            kept[ch] += step
            want[ch] -= step
            left -= step
    return kept


def observed_kept(ctx, lanes):
    """Kept count of every channel of a shot, engines of ENG_CH channels each."""
    result = {}
    for engine in range(ctx.num_ch // ctx.eng_ch):
        channels = range(engine * ctx.eng_ch, (engine + 1) * ctx.eng_ch)
        offered = {ch: len(lanes[ch].offered) for ch in channels}
        result.update(max_min_kept(offered, ctx.g, ctx.pool))
    return result


# =============================================================================
# One column of trials
# =============================================================================

@dataclass
class ColumnTrials:
    """Per-channel results of one simulated column."""
    ranges:      list = field(default_factory=list)   # metres, NaN when no echo
    coarse_only: list = field(default_factory=list)
    ambient:     list = field(default_factory=list)   # corrected ambient per coarse bin and shot


def study_context():
    """Reset context with the channel offset at the emission-to-reference distance."""
    ctx = Context.reset()
    for cfg in ctx.chan:
        cfg.offset = BIN_SCALE * REF_DISTANCE
    return ctx


def shot_events(stamps, base):
    """(arrival cycle, stamp) pairs of one lane."""
    return [(base + photon_mc.arrival_offset(ts), ts) for ts in stamps]


def run_column(ctx, distance_m, mcps, seed):
    """One column of 32 channels, each a trial, through both passes."""
    scene = photon_mc.Scene(channels={ch: photon_mc.Channel(
        ambient_mcps=mcps, targets=[photon_mc.Target(distance_m, SIGNAL, PULSE_NS)])
        for ch in range(NUM_CH)})
    source = photon_mc.PhotonMC(scene, seed)
    model = ColumnModel(ctx)
    cycle = 0

    def draw():
        nonlocal cycle
        lanes = source.shot(NUM_CH)
        events = {ch: shot_events(stamps, cycle) for ch, stamps in lanes.items() if ch < NUM_CH}
        ref = shot_events(lanes.get(NUM_CH, []), cycle)
        cycle += SHOT_CYCLES
        return events, ref

    for _ in range(ctx.shots_coarse):
        events, ref = draw()
        lanes = {ch: ingress_shot(ctx, ch, events.get(ch, [])) for ch in range(NUM_CH)}
        model.add_shot(events, ref, observed=observed_kept(ctx, lanes))

    plan = model.zoom_plan()
    for _ in range(ctx.shots_zoom):
        events, ref = draw()
        lanes = {ch: zoom_shot(ctx, ch, plan.windows[ch], events.get(ch, []))
                 for ch in range(NUM_CH)}
        model.add_zoom_shot(events, ref, observed=observed_kept(ctx, lanes))
    if model.errors:
        raise RuntimeError(model.errors[:3])

    result = ColumnTrials()
    echoes = model.echoes()
    for ch in range(NUM_CH):
        found = echoes.get(ch)
        if found:
            result.ranges.append(photon_mc.lsb_to_range(found[0].range / BIN_SCALE))
            result.coarse_only.append(found[0].coarse_only)
        else:
            result.ranges.append(float("nan"))
            result.coarse_only.append(False)
        result.ambient.append(model.ambient_sum(ch) / (ctx.pre_len * 2048))
    assert model.hist.ref.sum() > 0
    return result


def run_condition(distance_m, mcps, trials=TRIALS, seed=SEED_BASE, ctx=None):
    """Ranges, coarse-only flags and ambients of a number of trials."""
    ctx = ctx or study_context()
    ranges, coarse, ambients = [], [], []
    column = 0
    while len(ranges) < trials:
        part = run_column(ctx, distance_m, mcps, seed + column)
        ranges.extend(part.ranges)
        coarse.extend(part.coarse_only)
        ambients.extend(part.ambient)
        column += 1
    return (np.array(ranges[:trials]), np.array(coarse[:trials]), np.array(ambients[:trials]))


# =============================================================================
# Report
# =============================================================================

@dataclass
class Figures:
    """Figures of one condition."""
    name:        str
    truth:       float
    found:       int
    coarse_only: int
    bias:        float
    std:         float
    ambient:     float = float("nan")
    amb_spread:  float = float("nan")


def figures(name, distance_m, mcps, ranges, coarse, ambients):
    """Bias and standard deviation over the trials that reported an echo."""
    ok = ~np.isnan(ranges)
    error = ranges[ok] - distance_m
    truth = mcps * 1e6 * 16 * photon_mc.LSB_S
    ambient = ambients / truth - 1.0
    return Figures(name, distance_m, int(ok.sum()), int(coarse[ok].sum()),
                   float(error.mean()) if ok.any() else float("nan"),
                   float(error.std(ddof=1)) if ok.sum() > 1 else float("nan"),
                   float(ambient.mean()), float(ambient.std(ddof=1)))


def main(argv=None):
    parser = argparse.ArgumentParser(description="range and ambient targets on the model")
    parser.add_argument("--trials", type=int, default=TRIALS)
    parser.add_argument("--seed", type=int, default=SEED_BASE)
    args = parser.parse_args(argv)

    rows = []
    for number, (name, distance_m, mcps) in enumerate(CONDITIONS):
        ranges, coarse, ambients = run_condition(distance_m, mcps, args.trials,
                                                 args.seed + 100 * number)
        rows.append((mcps, figures(name, distance_m, mcps, ranges, coarse, ambients)))

    print(f"{'condition':16s} {'found':>6s} {'coarse':>6s} {'bias cm':>8s} {'std cm':>7s} "
          f"{'ambient':>8s} {'spread':>7s}")
    missed = []
    for mcps, row in rows:
        print(f"{row.name:16s} {row.found:6d} {row.coarse_only:6d} {100 * row.bias:8.2f} "
              f"{100 * row.std:7.2f} {100 * row.ambient:7.2f}% {100 * row.amb_spread:6.2f}%")
        limit = FLOOD_BIAS_LIMIT if mcps > 10 else BIAS_LIMIT
        if not abs(row.bias) <= limit:
            missed.append(f"{row.name}: bias {100 * row.bias:.2f} cm")
        if mcps < 10 and not row.std <= STD_LIMIT:
            missed.append(f"{row.name}: std {100 * row.std:.2f} cm")
        if mcps > 10 and not abs(row.ambient) <= AMBIENT_LIMIT:
            missed.append(f"{row.name}: ambient {100 * row.ambient:.2f} %")
        if row.found < args.trials:
            missed.append(f"{row.name}: {args.trials - row.found} trials without an echo")
    for text in missed:
        print(f"missed  {text}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
