# =============================================================================
# range_ref.py : reference time, interpolation and echo selection
# =============================================================================

# Written from the datapath specification (reference time, interpolation,
# echo selection and range) without reference to the RTL.

from dataclasses import dataclass, field

RANGE_MAX = (1 << 18) - 1
RANGE_MIN = -(1 << 18)
PRE_TIME = 16384
ECHOES = 4
NEAR = 256
WALK_TOP = 15

REC_START, REC_ECHO, REC_END, REC_END_DROP = range(4)
JOB_REF, JOB_COARSE, JOB_ZOOM = range(3)


def interp_u(p, q, gain):
    """Sub-bin offset in 1/16 LSB, rounded vertex of the parabola."""
    assert q > 0 and abs(p) <= q
    u = (2 * gain * abs(p) + q) // (2 * q)
    return -u if p < 0 else u


def t0_value(ref_start, start, s0, s1, no_ref):
    """Reference time in 1/16 LSB."""
    if no_ref or s0 == 0:
        return 0
    return 16 * (ref_start + start) + (32 * s1 + s0) // (2 * s0)


def walk_index(f):
    """Highest set bit of F, 0 for F of 0 or 1, limited to 15."""
    if f < 2:
        return 0
    return min(WALK_TOP, f.bit_length() - 1)


def sat19(value):
    return max(RANGE_MIN, min(RANGE_MAX, value))


@dataclass
class Cand:
    """An echo candidate as the peak detector hands it over."""
    pos: int
    p: int
    q: int
    intensity: int
    f: int = 1
    confidence: int = 0
    sat: int = 0


@dataclass
class Job:
    kind: int
    ch: int
    ctx: int = 0
    drop: int = 0
    no_ref: int = 0
    overrun: int = 0
    col_first: int = 0
    col_last: int = 0
    per_last: int = 0
    bank: int = 0
    col_addr: int = 0
    col_seq: int = 0
    double_talk: int = 0
    cands: list = field(default_factory=list)

    def fields(self):
        return {"kind": self.kind, "ch": self.ch, "ctx": self.ctx, "drop": self.drop,
                "no_ref": self.no_ref, "overrun": self.overrun, "col_first": self.col_first,
                "col_last": self.col_last, "per_last": self.per_last, "bank": self.bank,
                "col_addr": self.col_addr, "col_seq": self.col_seq}


def encode_header(job):
    return ((0b10 << 62) | ((job.col_addr & 0x3F) << 56) | ((job.col_seq & 0xFFFF) << 32)
            | (job.overrun << 1) | job.no_ref)


def encode_echo(ch, index, double_talk, no_ref, sat, coarse_only, rng, intensity, confidence):
    return ((0b01 << 62) | (ch << 57) | (index << 55) | (double_talk << 54) | (no_ref << 53)
            | (sat << 52) | (coarse_only << 51) | ((rng & 0x7FFFF) << 32) | (intensity << 16)
            | (confidence << 8))


class RangeRef:
    """Echo lists, reference times and records of a stream of jobs."""

    def __init__(self, ctxs, chans, num_ch):
        self.ctxs = ctxs        # list of dicts with hist_start, ref_start, walk
        self.chans = chans      # per context, list of per-channel offsets
        self.num_ch = num_ch
        self.lists = [[[] for _ in range(num_ch)] for _ in range(2)]
        self.double_talk = [[0] * num_ch for _ in range(2)]
        self.t0_queue = []
        self.t0 = 0
        self.records = []

    def push_t0(self, stats):
        self.t0_queue.append(stats)

    def job(self, job):
        ctx = self.ctxs[job.ctx]
        base = 16 * ctx["hist_start"] + PRE_TIME
        if job.kind == JOB_COARSE:
            entries = []
            if not job.drop:
                for cand in job.cands:
                    u = interp_u(cand.p, cand.q, 128)
                    centre = base + 256 * cand.pos + 128
                    entries.append((centre + u, centre, 1, cand))
            self.lists[job.bank][job.ch] = entries
            self.double_talk[job.bank][job.ch] = job.double_talk
            return
        if job.kind != JOB_ZOOM:
            return
        if job.col_first:
            stats = self.t0_queue[0]
            if not job.drop:
                self.t0 = t0_value(ctx["ref_start"], stats["start"], stats["sum"],
                                   stats["moment"], stats["no_ref"])
            self.records.append((REC_START, encode_header(job)))
        if not job.drop:
            listed = self.lists[job.bank][job.ch]
            echoes = list(listed)
            for cand in job.cands:
                u = interp_u(cand.p, cand.q, 16)
                centre = base + 32 * cand.pos + 16
                # a zoom peak near a listed echo repeats it
                if any(abs(centre - other[1]) <= NEAR for other in listed):
                    continue
                echoes.append((centre + u, centre, 0, cand))
            # larger F, then earlier bin centre, then the zoom peak
            echoes.sort(key=lambda e: (-e[3].f, e[1], e[2]))
            offset = self.chans[job.ctx][job.ch]
            for index, (te, _, coarse_only, cand) in enumerate(echoes[:ECHOES]):
                walk = ctx["walk"][walk_index(cand.f)]
                rng = sat19(te - self.t0 - offset - walk)
                self.records.append((REC_ECHO, encode_echo(
                    job.ch, index, self.double_talk[job.bank][job.ch], job.no_ref, cand.sat,
                    coarse_only, rng, cand.intensity, cand.confidence)))
        if job.col_last:
            self.records.append((REC_END_DROP if job.drop else REC_END, 0))
            self.t0_queue.pop(0)


def period(bank, num_ch, zoom=None, coarse=None):
    """Jobs of one period. zoom and coarse are dicts of column fields with
    'cands' (per channel lists) and, for coarse, 'double_talk'."""
    jobs = []
    for kind, col in ((JOB_ZOOM, zoom), (JOB_COARSE, coarse)):
        if col is None:
            continue
        for ch in range(num_ch):
            jobs.append(Job(
                kind=kind, ch=ch, ctx=col.get("ctx", 0), drop=col.get("drop", 0),
                no_ref=col.get("no_ref", 0), overrun=col.get("overrun", 0),
                col_first=int(ch == 0), col_last=int(ch == num_ch - 1), bank=bank,
                col_addr=col.get("addr", 0), col_seq=col.get("seq", 0),
                double_talk=col.get("double_talk", [0] * num_ch)[ch] if kind == JOB_COARSE else 0,
                cands=[] if col.get("drop", 0) else list(col.get("cands", {}).get(ch, []))))
    jobs[-1].per_last = 1
    return jobs
