# =============================================================================
# admission.py : admission prediction and outcome rules
# =============================================================================

from dataclasses import dataclass, field

from .config import CAP, SLOTS_PER_SHOT
from .ingress import tuple_of


@dataclass
class Outcome:
    """Admission outcome of one channel and shot.

    kept             bins kept and written, a prefix of the offered bins
    trunc_bin        truncation bin written, or None
    entries_written  entry records written to the truncation memory
    """
    kept:            list = field(default_factory=list)
    trunc_bin:       int | None = None
    entries_written: list = field(default_factory=list)


def entries_due(entries, trunc_bin):
    """Entry records written at finalization for a given truncation bin."""
    if trunc_bin is None:
        return list(entries)
    return [entry for entry in entries if entry.start_bin <= trunc_bin]


def outcome_from_kept(lane, kept_count):
    """Outcome implied by keeping the first kept_count offered events."""
    offered = lane.offered
    kept = list(offered[:kept_count])
    trunc_bin = offered[kept_count] if kept_count < len(offered) else None
    return Outcome(kept, trunc_bin, entries_due(lane.entries, trunc_bin))


def predict_all_kept(ctx, lanes):
    """Outcomes when the rules keep every offered event, else None.

    lanes maps channel to the LaneResult of one shot. A channel that offers
    at most G events keeps them all whatever the other channels offer, so
    pass only such channels; if any lane offers more, None is returned and
    that channel's observed outcome must be checked with check_shot instead.
    """
    if any(len(lane.offered) > ctx.g for lane in lanes.values()):
        return None
    return {ch: outcome_from_kept(lane, len(lane.offered)) for ch, lane in lanes.items()}


def check_shot(offered, kept_bins, g, trunc_bin_written, entries_written, entries=None):
    """Rule violations of one observed channel-shot outcome, as strings.

    offered is the LaneResult of the shot or its list of offered bins (then
    entries gives its entry records). An empty list means the outcome obeys
    every rule.
    """
    if hasattr(offered, "offered"):
        entries = offered.entries if entries is None else entries
        offered = offered.offered
    entries = list(entries or [])
    kept_bins = list(kept_bins)
    errors = []

    if kept_bins != offered[:len(kept_bins)]:
        errors.append(f"kept {kept_bins} is not a prefix of offered {offered}")
    if len(kept_bins) < min(g, len(offered)):
        errors.append(f"kept {len(kept_bins)} of {len(offered)} offered, guarantee {g}")
    if len(kept_bins) > CAP:
        errors.append(f"kept {len(kept_bins)} above the cap of {CAP}")

    expect_trunc = offered[len(kept_bins)] if len(kept_bins) < len(offered) else None
    if trunc_bin_written != expect_trunc:
        errors.append(f"truncation bin {trunc_bin_written}, expected {expect_trunc}")

    expect_entries = entries_due(entries, expect_trunc)
    if sorted(map(tuple_of, entries_written)) != sorted(map(tuple_of, expect_entries)):
        errors.append(f"entries written {list(entries_written)}, expected {expect_entries}")
    return errors


def check_pool(kept_nonguaranteed_per_engine_shot, g, eng_ch):
    """Violations of the pool limit 112 - ENG_CH * G per engine and shot.

    The argument is an iterable of per-shot totals, or a dict from any key
    (for example (engine, shot)) to the total.
    """
    pool = SLOTS_PER_SHOT - eng_ch * g
    totals = kept_nonguaranteed_per_engine_shot
    items = totals.items() if hasattr(totals, "items") else enumerate(totals)
    return [f"{key}: {total} non-guaranteed kept, pool {pool}"
            for key, total in items if total > pool]


def nonguaranteed_kept(kept_count, g):
    """Kept events of a channel-shot that drew on the pool."""
    return max(0, kept_count - g)
