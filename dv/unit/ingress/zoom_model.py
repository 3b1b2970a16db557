# =============================================================================
# zoom_model.py : zoom-shot lane and reference model for the ingress tests
# =============================================================================

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Constants of the datapath specification
# -----------------------------------------------------------------------------

PRE_LSB = 1024             # 64 pre-pulse bins of 16 LSB
WINDOW_LSB = 64            # 32 zoom bins of 2 LSB
ZOOM_BIN0 = 768            # first zoom bin of the event layout
ZOOM_BINS = 32
REGION_ZOOM0 = 2
REF_ZOOM_BIN0 = 64
PORT_SPACING = 4


@dataclass
class ZoomResult:
    """One lane over one zoom shot, in the shape of the coarse model's result."""
    offered:      list = field(default_factory=list)
    entries:      list = field(default_factory=list)   # (region, start bin, slot)
    order_errors: int = 0
    port_errors:  int = 0
    last_arrival: int | None = None


def port_checks(events, prev_arrival, result):
    """Yields the timestamps that pass the order check, counting both errors."""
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


def window_starts(ctx, plan):
    """W_w after skew removal for the valid windows of a plan."""
    return [ctx.hist_start + PRE_LSB + 2 * start for valid, start in plan if valid]


def zoom_offset(t_last, dead_time, start):
    """Live-from offset o of a window, or None when no record is due."""
    if t_last + dead_time <= start:
        return None
    return min(32, (t_last + dead_time - start + 1) >> 1)


def zoom_shot(ctx, ch, plan, events, prev_arrival=None):
    """Lane of channel ch over one zoom shot with the plan [(valid, start)] * 3."""
    result = ZoomResult(last_arrival=prev_arrival)
    cfg = ctx.chan[ch]
    if not cfg.enable:
        return result
    starts = window_starts(ctx, plan)
    pending = list(range(len(starts)))
    last_t = None

    def pass_windows(t_now):
        while pending and (t_now is None or t_now >= starts[pending[0]]):
            window = pending.pop(0)
            if last_t is None:
                continue
            offset = zoom_offset(last_t, ctx.dead_time, starts[window])
            if offset is not None:
                result.entries.append((REGION_ZOOM0 + window, ZOOM_BIN0 + ZOOM_BINS * window,
                                       offset - 1))

    for ts in port_checks(events, prev_arrival, result):
        t = ts - cfg.skew
        pass_windows(t)
        for window, start in enumerate(starts):
            if start <= t < start + WINDOW_LSB:
                result.offered.append(ZOOM_BIN0 + ZOOM_BINS * window + ((t - start) >> 1))
        last_t = t
    pass_windows(None)
    return result


def ref_zoom_shot(ctx, window_start, events, prev_arrival=None):
    """Reference bins 64 to 95 written by one zoom shot, in arrival order."""
    result = ZoomResult(last_arrival=prev_arrival)
    if not ctx.ref_enable:
        return result
    for ts in port_checks(events, prev_arrival, result):
        offset = ts - ctx.ref_start - window_start
        if 0 <= offset < WINDOW_LSB:
            result.offered.append(REF_ZOOM_BIN0 + (offset >> 1))
    return result
