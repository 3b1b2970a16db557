# =============================================================================
# ingress.py : TDC lane model for one channel and shot
# =============================================================================

import bisect
from dataclasses import dataclass, field

from .config import REF_BINS, SPAN_LSB

REGION_SPAN  = 0
REGION_GATE  = 1
REGION_ZOOM0 = 2

# zoom geometry
RANGE_LSB     = 1024    # range bin 0 after HIST_START
ZOOM_BASE     = 768     # event-layout bin of zoom window 0
ZOOM_BINS     = 32
ZOOM_WINDOWS  = 3
ZOOM_SPAN_LSB = 64
REF_ZOOM_BINS = 32

PORT_SPACING = 4


@dataclass(frozen=True)
class Entry:
    """Entry record: region, event-layout start bin, slot (offset minus one)."""
    region: int
    start_bin: int
    slot: int

    @property
    def offset(self):
        return self.slot + 1


@dataclass
class LaneResult:
    """Outcome of one lane over one shot.

    offered       event-layout bins in arrival order
    entries       Entry records in the order their regions are passed
    order_errors  events dropped for a timestamp that did not increase
    port_errors   events closer than four cycles to the previous one
    last_arrival  arrival cycle of the last checked event, or the value
                  passed in when the shot had none; feed it to the next shot
    """
    offered:      list = field(default_factory=list)
    entries:      list = field(default_factory=list)
    order_errors: int = 0
    port_errors:  int = 0
    last_arrival: int | None = None


def tuple_of(entry):
    """(region, start_bin, slot) of an Entry or a plain tuple."""
    if hasattr(entry, "region"):
        return (entry.region, entry.start_bin, entry.slot)
    return tuple(entry)


def _port_checks(events, prev_arrival, result):
    """Order and port-contract checks; yields the events that pass the order check.

    Only events that pass the order check take part in the four-cycle rule and
    move the previous-arrival cycle.
    """
    last_ts = None
    last_arrival = prev_arrival
    for arrival, ts in events:
        if last_ts is not None and ts <= last_ts:
            result.order_errors += 1
            continue
        last_ts = ts
        if last_arrival is not None and arrival - last_arrival < PORT_SPACING:
            result.port_errors += 1
        last_arrival = arrival
        yield ts
    result.last_arrival = last_arrival


def coarse_bin(ctx, ch, ts):
    """Coarse bin of a raw timestamp, or None outside the 768-bin span."""
    offset = ts - ctx.chan[ch].skew - ctx.hist_start
    if 0 <= offset < SPAN_LSB:
        return offset >> 4
    return None


def entry_offset(t_last, dead_time, region_lsb):
    """Live-from offset o of a region, or None when no record is due."""
    if t_last + dead_time <= region_lsb:
        return None
    return (t_last + dead_time - region_lsb + 15) >> 4


def ingress_shot(ctx, ch, events, prev_arrival=None):
    """Lane model of channel ch over one coarse shot.

    events are (arrival_cycle, timestamp) pairs in arrival order, all
    attributed to this shot. prev_arrival is the arrival cycle of the
    channel's previous checked event in an earlier shot (None if there was
    none), because the four-cycle rule spans shots.
    """
    result = LaneResult(last_arrival=prev_arrival)
    cfg = ctx.chan[ch]
    if not cfg.enable:
        return result

    # regions as (region, start bin, start time after skew)
    regions = [(REGION_SPAN, 0, ctx.hist_start)]
    gate_bin = ctx.gate_region(ch)
    if gate_bin is not None:
        regions.append((REGION_GATE, gate_bin, ctx.hist_start + 16 * gate_bin))
    pending = list(regions)

    last_t = None
    last_offered = False

    def pass_regions(t_now):
        while pending and (t_now is None or t_now >= pending[0][2]):
            region, start_bin, region_lsb = pending.pop(0)
            if last_t is None or last_offered:
                continue
            offset = entry_offset(last_t, ctx.dead_time, region_lsb)
            if offset is not None:
                result.entries.append(Entry(region, start_bin, offset - 1))

    for ts in _port_checks(events, prev_arrival, result):
        t = ts - cfg.skew
        pass_regions(t)

        bin_ = coarse_bin(ctx, ch, ts)
        offered = bin_ is not None and ctx.in_gate(ch, bin_)
        if offered:
            result.offered.append(bin_)
        last_t = t
        last_offered = offered

    pass_regions(None)
    return result


class RefBins(list):
    """Reference bins of one shot, with the lane's error counts attached."""

    def __init__(self, last_arrival=None):
        super().__init__()
        self.order_errors = 0
        self.port_errors = 0
        self.last_arrival = last_arrival

    @property
    def offered(self):
        return list(self)


def ref_shot(ctx, events, prev_arrival=None):
    """Reference bins (0 to 63) written by one shot, in arrival order.

    The result is a list that also carries order_errors, port_errors and
    last_arrival. A disabled reference lane drops every event without
    counting it, as a disabled channel lane does.
    """
    result = RefBins(prev_arrival)
    if not ctx.ref_enable:
        return result
    for ts in _port_checks(events, prev_arrival, result):
        offset = ts - ctx.ref_start
        if 0 <= offset < 16 * REF_BINS:
            result.append(offset >> 4)
    return result


def attribute_shots(port_events, trigger_cycles):
    """Split one lane's (arrival_cycle, timestamp) events into shots.

    Shot n runs from the cycle after trigger n up to and including the cycle
    of trigger n + 1, so an event in a trigger cycle belongs to the ending
    shot. Events up to the first trigger belong to no shot and are left out.
    """
    shots = [[] for _ in trigger_cycles]
    for arrival, ts in port_events:
        index = bisect.bisect_left(trigger_cycles, arrival) - 1
        if index >= 0:
            shots[index].append((arrival, ts))
    return shots


# =============================================================================
# Zoom shots
# =============================================================================

def window_time(ctx, start):
    """W_w = HIST_START + 1024 + 2 s_w, the window start after skew removal."""
    return ctx.hist_start + RANGE_LSB + 2 * start


def zoom_entry_offset(t_last, dead_time, region_lsb):
    """Live-from offset o of a zoom window, or None when no record is due."""
    if t_last + dead_time <= region_lsb:
        return None
    return min(ZOOM_BINS, (t_last + dead_time - region_lsb + 1) >> 1)


def zoom_shot(ctx, ch, windows, events, prev_arrival=None):
    """Lane model of channel ch over one zoom shot.

    windows is the channel's plan, three (valid, start) pairs with the valid
    windows first in increasing start. Events inside a valid window are
    offered with bin 768 + 32 w + ((t - W_w) >> 1). Unlike the coarse
    regions, a window checks its last earlier port event whether it was
    offered or not.
    """
    result = LaneResult(last_arrival=prev_arrival)
    cfg = ctx.chan[ch]
    if not cfg.enable:
        return result

    spans = []
    for w, (valid, start) in enumerate(windows):
        if valid:
            spans.append((w, window_time(ctx, start)))
    pending = [(REGION_ZOOM0 + w, ZOOM_BASE + ZOOM_BINS * w, lsb) for w, lsb in spans]
    last_t = None

    def pass_regions(t_now):
        while pending and (t_now is None or t_now >= pending[0][2]):
            region, start_bin, region_lsb = pending.pop(0)
            if last_t is None:
                continue
            offset = zoom_entry_offset(last_t, ctx.dead_time, region_lsb)
            if offset is not None:
                result.entries.append(Entry(region, start_bin, offset - 1))

    for ts in _port_checks(events, prev_arrival, result):
        t = ts - cfg.skew
        pass_regions(t)
        for w, lsb in spans:
            if lsb <= t < lsb + ZOOM_SPAN_LSB:
                result.offered.append(ZOOM_BASE + ZOOM_BINS * w + ((t - lsb) >> 1))
                break
        last_t = t

    pass_regions(None)
    return result


def ref_zoom_shot(ctx, ref_window, events, prev_arrival=None):
    """Reference zoom bins (0 to 31, memory bins 64 to 95) of one zoom shot.

    ref_window is Z, the reference window start in LSB after REF_START.
    """
    result = RefBins(prev_arrival)
    if not ctx.ref_enable:
        return result
    for ts in _port_checks(events, prev_arrival, result):
        offset = ts - ctx.ref_start - ref_window
        if 0 <= offset < 2 * REF_ZOOM_BINS:
            result.append(offset >> 1)
    return result
