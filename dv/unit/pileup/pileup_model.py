# =============================================================================
# pileup_model.py : pile-up reference models and histogram stimulus
# =============================================================================

import math
from dataclasses import dataclass, field

import numpy as np
from bk_layout import CTX, CTX_VIEWS, JOB, JOB_W, chan_array, ctx_word, view_fields

COARSE_BINS = 768
PRE_BINS = 64
ENTRY_SLOTS = 32
COUNT_MAX = 4095
LSB = 2048.0

# =============================================================================
# Packed layouts, most significant field first
# =============================================================================

JOB_FIELDS = JOB

RD_BEAT_FIELDS = [("job", JOB_W), ("seg", 2), ("pair", 9), ("hist1", 12),
                  ("hist0", 12), ("trunc1", 12), ("trunc0", 12), ("last", 1)]

LAM_BEAT_FIELDS = [("job", JOB_W), ("pair", 9), ("lambda1", 16), ("lambda0", 16),
                   ("live1", 12), ("live0", 12), ("nodata", 2), ("sat", 2),
                   ("amb_sum", 22), ("last", 1)]

REF_BINS = 64
ZOOM_WINDOWS = 3
ZOOM_BINS = 32
ZOOM_TOTAL = ZOOM_WINDOWS * ZOOM_BINS
JOB_REF = 0
JOB_COARSE = 1
JOB_ZOOM = 2
SEG_SPAN_ENTRY = 0
SEG_GATE_ENTRY = 1
SEG_BINS = 2
SEG_ZENTRY = 3


def width(fields):
    return sum(bits for _, bits in fields)


def pack(values, fields):
    result = 0
    for name, bits in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << bits), (name, value)
        result = (result << bits) | value
    return result


def unpack(value, fields):
    result = {}
    position = width(fields)
    for name, bits in fields:
        position -= bits
        result[name] = (value >> position) & ((1 << bits) - 1)
    return result


@dataclass
class Context:
    shots_coarse: int = 128
    shots_zoom: int = 128
    dead_time: int = 512
    pre_len_log2: int = 6
    guard: int = 0
    live_floor: int = 0
    gates: list = field(default_factory=lambda: [(0, 703)] * 32)

    def word(self):
        return ctx_word(shots_coarse=self.shots_coarse, shots_zoom=self.shots_zoom,
                        dead_time=self.dead_time,
                        pre_len_log2=self.pre_len_log2, guard=self.guard,
                        live_floor=self.live_floor, radius=1)

    def chans(self):
        return [{"gate_start": start, "gate_end": end}
                for start, end in self.gates]


def pack_contexts(contexts):
    """pileup_ctx_t [NUM_CTX-1:0] of the contexts, slot 0 first."""
    fields = view_fields(CTX, CTX_VIEWS["pileup"])
    value = 0
    for ctx in reversed(contexts):
        value = (value << width(fields)) | pack(unpack(ctx.word(), CTX), fields)
    return value


def pack_channels(contexts, num_ch):
    """pileup_chan_t [NUM_CTX-1:0][num_ch-1:0] of the contexts."""
    return chan_array([ctx.chans() for ctx in contexts], num_ch, view="pileup")


@dataclass
class Job:
    ch: int
    ctx_index: int
    hist: np.ndarray
    trunc: np.ndarray
    span: np.ndarray
    gate: np.ndarray
    seq: int = 0
    bank: int = 0

    def beats(self):
        job = pack({"kind": JOB_COARSE, "ch": self.ch, "ctx": self.ctx_index,
                    "bank": self.bank, "col_addr": self.seq % 64,
                    "col_seq": self.seq}, JOB_FIELDS)
        beats = []
        for seg, counts in ((SEG_SPAN_ENTRY, self.span), (SEG_GATE_ENTRY, self.gate)):
            for pair in range(16):
                beats.append(pack({"job": job, "seg": seg, "pair": pair,
                                   "trunc0": counts[2 * pair],
                                   "trunc1": counts[2 * pair + 1]}, RD_BEAT_FIELDS))
        for pair in range(COARSE_BINS // 2):
            beats.append(pack({"job": job, "seg": SEG_BINS, "pair": pair,
                               "hist0": self.hist[2 * pair],
                               "hist1": self.hist[2 * pair + 1],
                               "trunc0": self.trunc[2 * pair],
                               "trunc1": self.trunc[2 * pair + 1],
                               "last": int(pair == COARSE_BINS // 2 - 1)},
                              RD_BEAT_FIELDS))
        return job, beats


@dataclass
class RefJob:
    """Reference job: the 64 reference counts, with junk in the trunc fields."""
    ctx_index: int
    hist: np.ndarray
    junk: np.ndarray = None
    seq: int = 0
    ch: int = 0
    ref: bool = True

    def beats(self):
        job = pack({"kind": JOB_REF, "ctx": self.ctx_index,
                    "col_addr": self.seq % 64, "col_seq": self.seq}, JOB_FIELDS)
        junk = np.zeros(REF_BINS, dtype=np.int64) if self.junk is None else self.junk
        beats = []
        for pair in range(REF_BINS // 2):
            beats.append(pack({"job": job, "seg": SEG_BINS, "pair": pair,
                               "hist0": self.hist[2 * pair],
                               "hist1": self.hist[2 * pair + 1],
                               "trunc0": junk[2 * pair],
                               "trunc1": junk[2 * pair + 1],
                               "last": int(pair == REF_BINS // 2 - 1)},
                              RD_BEAT_FIELDS))
        return job, beats


@dataclass
class ZoomJob:
    """Zoom job: entry counts, event and truncation counts of the 96 zoom bins."""
    ch: int
    ctx_index: int
    hist: np.ndarray
    trunc: np.ndarray
    entry: np.ndarray
    seq: int = 0
    bank: int = 0
    zoom: bool = True

    def beats(self):
        job = pack({"kind": JOB_ZOOM, "ch": self.ch, "ctx": self.ctx_index,
                    "bank": self.bank, "col_addr": self.seq % 64,
                    "col_seq": self.seq}, JOB_FIELDS)
        beats = []
        for pair in range(ZOOM_TOTAL // 2):
            beats.append(pack({"job": job, "seg": SEG_ZENTRY, "pair": pair,
                               "hist0": 0, "hist1": 0,
                               "trunc0": self.entry[2 * pair],
                               "trunc1": self.entry[2 * pair + 1]}, RD_BEAT_FIELDS))
        for pair in range(ZOOM_TOTAL // 2):
            beats.append(pack({"job": job, "seg": SEG_BINS, "pair": pair,
                               "hist0": self.hist[2 * pair],
                               "hist1": self.hist[2 * pair + 1],
                               "trunc0": self.trunc[2 * pair],
                               "trunc1": self.trunc[2 * pair + 1],
                               "last": int(pair == ZOOM_TOTAL // 2 - 1)},
                              RD_BEAT_FIELDS))
        return job, beats


# =============================================================================
# Float64 model of the bin equations
# =============================================================================

def zoom_float_model(job, ctx):
    """Per-bin results of a zoom job in float64, from the zoom job rules.

    T runs over every zoom bin before the bin in layout order, S over the
    bins of the same window within Wz = max(0, (D >> 1) - 1) before it, and
    E is the suffix sum of the window's entry counts from slot d.
    """
    h = job.hist.astype(np.int64)
    t = job.trunc.astype(np.int64)
    entry_counts = job.entry.astype(np.int64)
    n = ctx.shots_zoom
    wz = max(0, (ctx.dead_time >> 1) - 1)

    trunc_before = np.concatenate(([0], np.cumsum(t)[:-1]))
    dead = np.zeros(ZOOM_TOTAL, dtype=np.int64)
    entry = np.zeros(ZOOM_TOTAL, dtype=np.int64)
    for window in range(ZOOM_WINDOWS):
        base = window * ZOOM_BINS
        suffix = np.cumsum(entry_counts[base:base + ZOOM_BINS][::-1])[::-1]
        for d in range(ZOOM_BINS):
            low = max(0, d - wz)
            dead[base + d] = h[base + low:base + d].sum()
            entry[base + d] = suffix[d]

    hits = h + t
    live = n - trunc_before - dead - entry
    nodata = live < max(ctx.live_floor, 1)
    cover = hits >= live
    sat = (h == COUNT_MAX) | (~nodata & cover)
    rest = np.where(cover, 1, live - hits)
    zero = nodata | (hits == 0)
    with np.errstate(divide="ignore", invalid="ignore"):
        lam = np.where(zero, 0.0, np.log(np.maximum(live, 1) / np.maximum(rest, 1)))
    return {
        "live": np.clip(live, 0, COUNT_MAX),
        "live_raw": live,
        "rest": rest,
        "zero": zero,
        "nodata": nodata,
        "sat": sat,
        "lambda": lam * LSB,
        "ambient": np.zeros(ZOOM_TOTAL, dtype=bool),
        "amb_sum": 0.0,
        "hits": hits,
    }


def float_model(job, ctx):
    """Per-bin results of the live-shot count and corrected rate in float64.

    A reference job has no truncation, entry counts, gate or ambient, so only
    the dead-time window is taken from its counts.
    """
    ref = getattr(job, "ref", False)
    bins = REF_BINS if ref else COARSE_BINS
    h = job.hist.astype(np.int64)
    t = np.zeros(bins, dtype=np.int64) if ref else job.trunc.astype(np.int64)
    n = ctx.shots_coarse
    dbin = max(0, min(ctx.dead_time >> 4, 32) - 1)
    gate_start, gate_end = (0, bins) if ref else ctx.gates[job.ch]
    index = np.arange(bins)

    trunc_before = np.concatenate(([0], np.cumsum(t)[:-1]))
    prefix = np.concatenate(([0], np.cumsum(h)))
    dead = prefix[index] - prefix[np.maximum(0, index - dbin)]

    entry = np.zeros(bins, dtype=np.int64)
    if not ref:
        span_suffix = np.cumsum(job.span[::-1].astype(np.int64))[::-1]
        gate_suffix = np.cumsum(job.gate[::-1].astype(np.int64))[::-1]
        entry[:ENTRY_SLOTS] += span_suffix
    if not ref and gate_start > 0 and gate_end >= gate_start:
        start = PRE_BINS + gate_start
        for offset in range(ENTRY_SLOTS):
            if start + offset < COARSE_BINS:
                entry[start + offset] += gate_suffix[offset]

    hits = h + t
    live = n - trunc_before - dead - entry
    rbin = index - PRE_BINS
    out_gate = (~np.bool_(ref)) & (index >= PRE_BINS) & ((rbin < gate_start) | (rbin > gate_end))
    nodata = out_gate | (live < max(ctx.live_floor, 1))
    cover = hits >= live
    sat = (h == COUNT_MAX) | (~nodata & cover)
    rest = np.where(cover, 1, live - hits)
    zero = nodata | (hits == 0)
    with np.errstate(divide="ignore", invalid="ignore"):
        lam = np.where(zero, 0.0, np.log(np.maximum(live, 1) / np.maximum(rest, 1)))

    pre_len = 1 << min(ctx.pre_len_log2, 6)
    guard = min(ctx.guard, PRE_BINS - pre_len)
    ambient = (index >= PRE_BINS - guard - pre_len) & (index < PRE_BINS - guard)
    if ref:
        ambient[:] = False

    return {
        "live": np.clip(live, 0, COUNT_MAX),
        "live_raw": live,
        "rest": rest,
        "zero": zero,
        "nodata": nodata,
        "sat": sat,
        "lambda": lam * LSB,
        "ambient": ambient,
        "amb_sum": float(np.sum(lam[ambient]) * LSB) if ambient.any() else 0.0,
        "hits": hits,
    }


# =============================================================================
# Bit-exact logarithm of the unit document
# =============================================================================

SCHEDULE = [1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15]
ANGLE = {s: int(round(math.atanh(2.0 ** -s) * 2 ** 18)) for s in set(SCHEDULE)}
LN2_Q17 = int(round(math.log(2) * 2 ** 17))


def ln_fixed(live, rest):
    """Q4.11 lambda of ln(live / rest) for integer arrays, 1 <= rest <= live."""
    live = np.asarray(live, dtype=np.int64)
    rest = np.asarray(rest, dtype=np.int64)
    a = np.zeros_like(live)
    b = np.zeros_like(rest)
    for bit in range(12):
        a = np.where((live >> bit) & 1 == 1, bit, a)
        b = np.where((rest >> bit) & 1 == 1, bit, b)
    mant_live = live << (11 - a)
    mant_rest = rest << (11 - b)
    x = (mant_live + mant_rest) << 7
    y = (mant_live - mant_rest) << 7
    z = np.zeros_like(x)
    for shift in SCHEDULE:
        up = y >= 0
        xs = x >> shift
        ys = y >> shift
        x, y, z = (np.where(up, x - ys, x + ys), np.where(up, y - xs, y + xs),
                   np.where(up, z + ANGLE[shift], z - ANGLE[shift]))
    return ((a - b) * LN2_Q17 + z + 32) >> 6


def exact_lambda(model):
    zero = model["zero"]
    live = np.where(zero, 1, model["live_raw"])
    rest = np.where(zero, 1, model["rest"])
    return np.where(zero, 0, ln_fixed(live, rest))


# =============================================================================
# Histogram stimulus
# =============================================================================

def photon_job(rng, ch, ctx_index, ctx, ambient_rate, targets, keep_limit,
               lead_bins=32):
    """Histograms of ctx.shots_coarse shots with bin-quantized dead time.

    ambient_rate is the mean photon count per bin, targets a list of
    (bin, mean count), keep_limit the events a shot may keep before its
    next offered event truncates it. Events before bin 0 and range events
    before the gate are detected but not offered.
    """
    n = ctx.shots_coarse
    dbin = min(ctx.dead_time >> 4, 32)
    gate_start, gate_end = ctx.gates[ch]
    rate = np.full(COARSE_BINS + lead_bins, ambient_rate, dtype=float)
    for position, mean in targets:
        rate[position + lead_bins] += mean
    detect = 1.0 - np.exp(-rate)

    hist = np.zeros(COARSE_BINS, dtype=np.int64)
    trunc = np.zeros(COARSE_BINS, dtype=np.int64)
    span = np.zeros(ENTRY_SLOTS, dtype=np.int64)
    gate = np.zeros(ENTRY_SLOTS, dtype=np.int64)

    last = np.full(n, -10_000)
    last_offered = np.zeros(n, dtype=bool)
    kept = np.zeros(n, dtype=np.int64)
    ended = np.zeros(n, dtype=bool)
    limit = keep_limit if np.ndim(keep_limit) else np.full(n, keep_limit)
    region_gate = gate_start > 0 and gate_end >= gate_start

    def entry(start, counts):
        dead = (~last_offered) & (last + dbin + 1 > start) & ~ended
        offset = (last + dbin + 1 - start)[dead]
        np.add.at(counts, offset - 1, 1)

    for position in range(-lead_bins, COARSE_BINS):
        if position == 0:
            entry(0, span)
        if region_gate and position == PRE_BINS + gate_start:
            entry(position, gate)
        live = (position > last + dbin) & ~ended
        hit = live & (rng.random(n) < detect[position + lead_bins])
        if not hit.any():
            continue
        offered = position >= 0 and (
            position < PRE_BINS
            or PRE_BINS + gate_start <= position <= PRE_BINS + gate_end)
        last[hit] = position
        last_offered[hit] = offered
        if offered:
            keep = hit & (kept < limit)
            drop = hit & ~keep
            hist[position] += keep.sum()
            kept[keep] += 1
            trunc[position] += drop.sum()
            ended[drop] = True

    return Job(ch=ch, ctx_index=ctx_index,
               hist=np.minimum(hist, COUNT_MAX), trunc=np.minimum(trunc, COUNT_MAX),
               span=np.minimum(span, COUNT_MAX), gate=np.minimum(gate, COUNT_MAX))


def reference_job(rng, ctx_index, ctx, pulse_bin, pulse, ambient_rate=0.002):
    """Reference counts of ctx.shots_coarse shots with a laser pulse.

    The reference lane sees the outgoing pulse near pulse_bin with a mean
    count of pulse per shot. Dead time is bin-quantized as in photon_job.
    """
    n = ctx.shots_coarse
    dbin = min(ctx.dead_time >> 4, 32)
    rate = np.full(REF_BINS, ambient_rate, dtype=float)
    for offset, share in ((-1, 0.2), (0, 1.0), (1, 0.4), (2, 0.1)):
        if 0 <= pulse_bin + offset < REF_BINS:
            rate[pulse_bin + offset] += pulse * share
    detect = 1.0 - np.exp(-rate)
    hist = np.zeros(REF_BINS, dtype=np.int64)
    last = np.full(n, -10_000)
    for position in range(REF_BINS):
        live = position > last + dbin
        hit = live & (rng.random(n) < detect[position])
        last[hit] = position
        hist[position] += hit.sum()
    junk = rng.integers(0, COUNT_MAX + 1, REF_BINS)
    return RefJob(ctx_index=ctx_index, hist=np.minimum(hist, COUNT_MAX), junk=junk)


def random_job(rng, ch, ctx_index, max_count=COUNT_MAX):
    """Arbitrary counts, not physical, for the limits of the arithmetic."""
    def counts(size, scale):
        kind = rng.integers(4)
        if kind == 0:
            return np.zeros(size, dtype=np.int64)
        if kind == 1:
            return rng.integers(0, min(scale, max_count) + 1, size)
        if kind == 2:
            return np.where(rng.random(size) < 0.05, max_count, rng.integers(0, 4, size))
        return rng.integers(0, max_count + 1, size)
    return Job(ch=ch, ctx_index=ctx_index,
               hist=counts(COARSE_BINS, 40), trunc=counts(COARSE_BINS, 3),
               span=counts(ENTRY_SLOTS, 20), gate=counts(ENTRY_SLOTS, 20))


def photon_zoom_job(rng, ch, ctx_index, ctx, starts, ambient_rate, targets,
                    keep_limit, lead_bins=64):
    """Zoom histograms of ctx.shots_zoom shots, time in zoom bins.

    starts are the three window starts on one zoom-bin time line (at least
    lead_bins, increasing, 32 apart or more), ambient_rate the photon mean
    per zoom bin, targets a list of (zoom-bin time, mean count). Every
    detection leaves the detector dead for D >> 1 further bins. An event in a
    window is offered, and the first one past keep_limit truncates the shot.
    A window start that finds the detector dead gets an entry record unless
    the shot has already been truncated.
    """
    n = ctx.shots_zoom
    dz = ctx.dead_time >> 1
    end = starts[-1] + ZOOM_BINS
    rate = np.full(end, ambient_rate, dtype=float)
    for position, mean in targets:
        rate[position] += mean
    detect = 1.0 - np.exp(-rate)

    hist = np.zeros(ZOOM_TOTAL, dtype=np.int64)
    trunc = np.zeros(ZOOM_TOTAL, dtype=np.int64)
    entry = np.zeros(ZOOM_TOTAL, dtype=np.int64)
    last = np.full(n, -10_000)
    kept = np.zeros(n, dtype=np.int64)
    ended = np.zeros(n, dtype=bool)

    def window_of(position):
        for window, start in enumerate(starts):
            if start <= position < start + ZOOM_BINS:
                return window, position - start
        return None, None

    for position in range(starts[0] - lead_bins, end):
        if position in starts:
            window = starts.index(position)
            dead = (last + dz >= position) & ~ended
            offset = np.minimum(ZOOM_BINS, last[dead] + dz - position + 1)
            np.add.at(entry, window * ZOOM_BINS + offset - 1, 1)
        live = (position > last + dz) & ~ended
        hit = live & (rng.random(n) < detect[position])
        if not hit.any():
            continue
        last[hit] = position
        window, d = window_of(position)
        if window is None:
            continue
        keep = hit & (kept < keep_limit)
        drop = hit & ~keep
        hist[window * ZOOM_BINS + d] += keep.sum()
        kept[keep] += 1
        trunc[window * ZOOM_BINS + d] += drop.sum()
        ended[drop] = True

    return ZoomJob(ch=ch, ctx_index=ctx_index, hist=np.minimum(hist, COUNT_MAX),
                   trunc=np.minimum(trunc, COUNT_MAX), entry=np.minimum(entry, COUNT_MAX))


def random_zoom_job(rng, ch, ctx_index, max_count=COUNT_MAX):
    """Arbitrary zoom counts, not physical, for the limits of the arithmetic."""
    def counts(scale):
        kind = rng.integers(4)
        if kind == 0:
            return np.zeros(ZOOM_TOTAL, dtype=np.int64)
        if kind == 1:
            return rng.integers(0, min(scale, max_count) + 1, ZOOM_TOTAL)
        if kind == 2:
            return np.where(rng.random(ZOOM_TOTAL) < 0.05, max_count,
                            rng.integers(0, 4, ZOOM_TOTAL))
        return rng.integers(0, max_count + 1, ZOOM_TOTAL)
    return ZoomJob(ch=ch, ctx_index=ctx_index, hist=counts(40), trunc=counts(3),
                   entry=counts(20))
