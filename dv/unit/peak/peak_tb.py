# =============================================================================
# peak_tb.py : directed and random tests of bk_peak
# =============================================================================

import math
import random
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_layout import CAND, ITEM_CAND, ITEM_JOB_END, JOB, JOB_W, CAND_W, ctx_array, ctx_word, \
    item_word, pack, unpack
from bk_model import Filtered, detect_filtered, tap_max, template_energy
from bk_model.peak import confidence, intensity, passes_threshold
from plan_spec import coarse_interp, plan_windows, sub_bin, zoom_peaks, zoom_saturated

NUM_CH = 32
NUM_CTX = 4
PAIRS = 352
BINS = 2 * PAIRS
ZPAIRS = 48
ZBINS = 2 * ZPAIRS
MF_MAX = (1 << 23) - 1
MF_MIN = -(1 << 23)

JOB_REF, JOB_COARSE, JOB_ZOOM = range(3)
WINDOWS = 3
ZWIN_W = 14
ZPLAN_W = WINDOWS * ZWIN_W

# mf_beat_t, fields MSB first
BEAT = [("job", JOB_W), ("pair", 9), ("mf1", 24), ("mf0", 24), ("base1", 16), ("base0", 16),
        ("live1", 12), ("live0", 12), ("nodata", 2), ("sat", 2), ("energy", 21),
        ("tap_max", 16), ("double_talk", 1), ("last", 1)]

SINGLE_TAP = (0,) * 7 + (0x4000,) + (0,) * 8
DEFAULT_TAPS = (0,) * 6 + (0x2000, 0x4000, 0x2000) + (0,) * 7
ZOOM_TAPS = (0,) * 5 + (0x2000, 0x4000, 0x4000, 0x4000, 0x2000) + (0,) * 6
NO_PLAN = ((0, 0),) * WINDOWS


@dataclass
class Ctx:
    """The context fields that the detector reads."""
    k: int = 0x50
    radius: int = 2
    zradius: int = 4
    shots_coarse: int = 128
    shots_zoom: int = 128
    xt_range: int = 32


# =============================================================================
# Jobs
# =============================================================================

class Job:
    """One coarse or zoom job: the matched-filter output of one channel and its descriptor."""

    def __init__(self, ch, ctx, ctx_index, mf, base, live, nodata, sat, taps=DEFAULT_TAPS,
                 double_talk=0, kind=JOB_COARSE, **desc):
        self.ch = ch
        self.ctx = ctx
        self.ctx_index = ctx_index
        self.mf = list(mf)
        self.base = list(base)
        self.live = list(live)
        self.nodata = list(nodata)
        self.sat = list(sat)
        self.energy = template_energy(taps)
        self.tap_max = tap_max(taps)
        self.double_talk = double_talk
        self.kind = kind
        self.desc = {"drop": 0, "no_ref": 0, "overrun": 0, "col_first": 0, "col_last": 0,
                     "per_last": 0, "bank": 0, "col_addr": 0, "col_seq": 0}
        self.desc.update(desc)
        self.junk = random.Random(ch * 7919 + self.desc["col_seq"])
        self.plan = NO_PLAN  # plan that a zoom job reads
        self.enabled = True  # channel enabled in the job's context

    @property
    def pairs(self):
        return ZPAIRS if self.kind == JOB_ZOOM else PAIRS

    def job_fields(self):
        fields = dict(self.desc)
        fields.update({"kind": self.kind, "ch": self.ch, "ctx": self.ctx_index})
        return fields

    def beat(self, pair):
        even, odd = 2 * pair, 2 * pair + 1
        last = pair == self.pairs - 1
        # only the last beat's double-talk flag counts
        double_talk = self.double_talk if last else self.junk.randrange(2)
        return pack(BEAT, {
            "job": pack(JOB, self.job_fields()), "pair": pair,
            "mf1": self.mf[odd] & 0xFFFFFF, "mf0": self.mf[even] & 0xFFFFFF,
            "base1": self.base[odd], "base0": self.base[even],
            "live1": self.live[odd], "live0": self.live[even],
            "nodata": (self.nodata[odd] << 1) | self.nodata[even],
            "sat": (self.sat[odd] << 1) | self.sat[even],
            "energy": self.energy, "tap_max": self.tap_max,
            "double_talk": double_talk, "last": int(last)})

    def filtered(self):
        return Filtered(mf=np.array(self.mf, dtype=np.int64),
                        base=np.array(self.base, dtype=np.int64),
                        live=np.array(self.live, dtype=np.int64),
                        nodata=np.array(self.nodata, dtype=bool),
                        sat=np.array(self.sat, dtype=bool),
                        energy=self.energy, tap_max=self.tap_max,
                        double_talk=bool(self.double_talk))

    # -------------------------------------------------------------------------
    def echoes(self):
        """Coarse echoes of the model, in increasing bin."""
        if self.kind != JOB_COARSE or self.desc["drop"] or not self.enabled:
            return []
        return detect_filtered(self.ctx, self.filtered())

    def expected_plan(self):
        """Windows and zoomed bins of the planner, from the spec function."""
        echoes = [(echo.bin, echo.mf, self.offset(echo.bin)) for echo in self.echoes()]
        return plan_windows(echoes, min(self.ctx.xt_range, 32))

    def offset(self, r):
        """Sub-bin offset u of a coarse echo at range bin r."""
        return sub_bin(*coarse_interp(self.mf, self.nodata, r))

    def expected_items(self):
        """Item words of the job, in order (coarse) or as a sorted list (zoom)."""
        job = self.job_fields()
        items = []
        if self.kind == JOB_COARSE:
            double_talk = 0 if self.desc["drop"] else self.double_talk
            _, zoomed = self.expected_plan()
            for echo in self.echoes():
                if echo.bin in zoomed:
                    continue
                p, q = coarse_interp(self.mf, self.nodata, echo.bin)
                items.append(item_word(ITEM_CAND, job, double_talk, {
                    "zoom": 0, "pos": echo.bin, "f": echo.mf, "p": p, "q": q,
                    "intensity": echo.intensity,
                    "confidence": echo.confidence, "sat": int(echo.saturated)}))
            items.append(item_word(ITEM_JOB_END, job, double_talk))
            return items
        if self.kind == JOB_ZOOM:
            if not self.desc["drop"] and self.enabled:
                for peak in zoom_peaks(self, self.plan):
                    items.append(item_word(ITEM_CAND, job, 0, self.zoom_cand(peak)))
            return sorted(items) + [item_word(ITEM_JOB_END, job, 0)]
        return []

    def zoom_cand(self, peak):
        window, d, p, q = peak
        index = 32 * window + d
        f = self.mf[index]
        ctx = self.ctx
        return {"zoom": 1, "pos": self.plan[window][1] + d, "f": f, "p": p, "q": q,
                "intensity": intensity(ctx.shots_zoom, f),
                "confidence": confidence(ctx.k, f, self.base[index], self.live[index],
                                         self.energy, self.tap_max),
                "sat": zoom_saturated(self.sat, window, d)}


def flat_job(ch, ctx, ctx_index, level=0, base=100, live=128, kind=JOB_COARSE, **desc):
    bins = ZBINS if kind == JOB_ZOOM else BINS
    if kind == JOB_ZOOM:
        desc.setdefault("taps", ZOOM_TAPS)
    return Job(ch, ctx, ctx_index, [level] * bins, [base] * bins, [live] * bins,
               [0] * bins, [0] * bins, kind=kind, **desc)


def add_bump(job, index, height, width=1):
    for offset in range(-width, width + 1):
        at = index + offset
        if 0 <= at < len(job.mf):
            job.mf[at] = clamp_mf(job.mf[at] + height // (1 + abs(offset)))


def clamp_mf(value):
    return max(MF_MIN, min(MF_MAX, value))


def random_taps(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return DEFAULT_TAPS
    if kind == 1:
        return SINGLE_TAP
    if kind == 2:
        return tuple(rng.randrange(-32768, 32768) for _ in range(16))
    return tuple(rng.choice([0, 0, rng.randrange(-8000, 20000)]) for _ in range(16))


def random_job(rng, ch, ctx, ctx_index, kind=JOB_COARSE, **desc):
    bins = ZBINS if kind == JOB_ZOOM else BINS
    level = rng.choice([0, 20, 150, 400, rng.randrange(0, 2000)])
    spread = 1 + level // 4
    mf = [clamp_mf(int(rng.gauss(0, spread))) for _ in range(bins)]
    base = [rng.choice([0, level, rng.randrange(0, 65536), rng.randrange(0, 300)])
            for _ in range(bins)]
    shots = ctx.shots_zoom if kind == JOB_ZOOM else ctx.shots_coarse
    live = [rng.choice([shots, rng.randrange(1, 4096), 4095]) for _ in range(bins)]
    nodata = [int(rng.random() < 0.03) for _ in range(bins)]
    sat = [int(rng.random() < 0.02) for _ in range(bins)]
    job = Job(ch, ctx, ctx_index, mf, base, live, nodata, sat, taps=random_taps(rng),
              double_talk=rng.randrange(2), kind=kind, **desc)
    for _ in range(rng.randrange(0, 8)):
        add_bump(job, rng.randrange(bins), rng.choice([50, 300, 2000, 12000, 200000]),
                 rng.randrange(0, 3))
    if rng.random() < 0.2:
        # plateau of equal values, ties are resolved by bin
        start = rng.randrange(bins - 30)
        for i in range(start, start + rng.randrange(2, 30)):
            job.mf[i] = level + 500
    return job


def column(jobs, col_addr=0, col_seq=0, bank=0, overrun=0, no_ref=0, drop=0, per_last=True):
    """Marks a list of jobs of one kind as one column and returns them."""
    for index, job in enumerate(jobs):
        job.desc.update({"col_first": int(index == 0), "col_last": int(index == len(jobs) - 1),
                         "col_addr": col_addr, "col_seq": col_seq, "bank": bank,
                         "overrun": overrun, "no_ref": no_ref, "drop": drop,
                         "per_last": int(per_last and index == len(jobs) - 1)})
    return jobs


# =============================================================================
# Harness
# =============================================================================

ITEM_SHIFT = JOB_W + 1 + CAND_W


def item_kind(word):
    return word >> ITEM_SHIFT


def describe(word):
    if word is None:
        return "nothing"
    kind = item_kind(word)
    job = unpack(JOB, (word >> (1 + CAND_W)) & ((1 << JOB_W) - 1))
    cand = unpack(CAND, word & ((1 << CAND_W) - 1))
    double_talk = (word >> CAND_W) & 1
    if kind == ITEM_JOB_END:
        return f"JOB_END ch {job['ch']} kind {job['kind']} dt {double_talk}"
    return f"CAND ch {job['ch']} kind {job['kind']} dt {double_talk} {cand}"


def plan_of(value, bank, ch):
    word = (value >> ((bank * NUM_CH + ch) * ZPLAN_W)) & ((1 << ZPLAN_W) - 1)
    return tuple(((word >> (w * ZWIN_W + 13)) & 1, (word >> (w * ZWIN_W)) & 0x1FFF)
                 for w in range(WINDOWS))


def chan_en_word(chan_en):
    """logic [NUM_CTX-1:0][NUM_CH-1:0] from one enable mask per context."""
    value = 0
    for slot, mask in enumerate(chan_en):
        value |= (mask & ((1 << NUM_CH) - 1)) << (slot * NUM_CH)
    return value


ALL_ENABLED = ((1 << NUM_CH) - 1,) * NUM_CTX


def spec_plan(windows):
    return tuple((1, start) for start in windows) + ((0, 0),) * (WINDOWS - len(windows))


class Harness:
    def __init__(self, dut, ctxs, ready_rate=1.0, seed=1, chan_en=ALL_ENABLED):
        self.dut = dut
        self.ctxs = ctxs
        self.chan_en = chan_en
        self.items = []       # list of (word, plan snapshot of the item's bank and channel)
        self.stalls = 0
        self.ready_rate = ready_rate
        self.rng = random.Random(seed)
        self.plans = {}       # (bank, ch) -> plan the RTL holds, as the tests track it

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_valid.value = 0
        dut.i_beat.value = 0
        dut.i_item_ready.value = 0
        dut.i_ctx.value = ctx_array([ctx_word(
            shots_coarse=ctx.shots_coarse, shots_zoom=ctx.shots_zoom, k=ctx.k,
            radius=ctx.radius, zradius=ctx.zradius, xt_range=ctx.xt_range)
            for ctx in self.ctxs], view="peak")
        dut.i_ctx_chan_en.value = chan_en_word(self.chan_en)
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            ready = int(self.rng.random() < self.ready_rate)
            dut.i_item_ready.value = ready
            if int(dut.i_rst_n.value) and ready and int(dut.o_item_valid.value):
                word = int(dut.o_item.value)
                job = unpack(JOB, (word >> (1 + CAND_W)) & ((1 << JOB_W) - 1))
                plan = plan_of(int(dut.o_plan.value), job["bank"], job["ch"])
                self.items.append((word, plan))

    async def send(self, jobs, rng=None, gap=0.0):
        """Drives the beats of the jobs in order, with random idle cycles."""
        dut = self.dut
        previous = None
        for job in jobs:
            # A zoom job reads plans of an earlier period, never of the job before it.
            if job.kind == JOB_ZOOM and previous == JOB_COARSE:
                dut.i_valid.value = 0
                await self.drain(120)
            previous = job.kind
            for pair in range(job.pairs):
                while rng is not None and rng.random() < gap:
                    dut.i_valid.value = 0
                    await FallingEdge(dut.i_clk)
                dut.i_valid.value = 1
                dut.i_beat.value = job.beat(pair)
                while True:
                    await Timer(1, unit="ns")
                    ready = int(dut.o_ready.value)
                    await FallingEdge(dut.i_clk)
                    if ready:
                        break
                    self.stalls += 1
        dut.i_valid.value = 0

    async def drain(self, cycles=300):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    def compare(self, jobs):
        """Items and plans of the jobs against the expected ones, job by job."""
        faults = []
        groups = []
        current = []
        for word, plan in self.items:
            current.append((word, plan))
            if item_kind(word) == ITEM_JOB_END:
                groups.append(current)
                current = []
        if current:
            faults.append(f"{len(current)} items after the last JOB_END")
        wanted = [job for job in jobs if job.kind in (JOB_COARSE, JOB_ZOOM)]
        if len(groups) != len(wanted):
            faults.append(f"{len(groups)} jobs ended, expected {len(wanted)}")
        for number, (job, group) in enumerate(zip(wanted, groups)):
            got = [word for word, _ in group]
            want = job.expected_items()
            if job.kind == JOB_ZOOM:
                got = sorted(got[:-1]) + got[-1:]
            if got != want:
                faults.append(f"job {number} (ch {job.ch}, kind {job.kind}):")
                for index in range(max(len(got), len(want))):
                    g = got[index] if index < len(got) else None
                    w = want[index] if index < len(want) else None
                    mark = "  " if g == w else "!="
                    faults.append(f"  {mark} got {describe(g)}")
                    if g != w:
                        faults.append(f"     expected {describe(w)}")
            if job.kind == JOB_COARSE:
                windows, _ = job.expected_plan()
                want_plan = spec_plan(windows)
                got_plan = group[-1][1]
                if got_plan != want_plan:
                    faults.append(f"job {number} (ch {job.ch}): plan {got_plan}, "
                                  f"expected {want_plan}")
        return faults


def link_plans(jobs, plans=None):
    """Gives every zoom job the plan left by the last coarse job of its bank and channel."""
    plans = dict(plans or {})
    for job in jobs:
        key = (job.desc["bank"], job.ch)
        if job.kind == JOB_ZOOM:
            job.plan = plans.get(key, NO_PLAN)
        elif job.kind == JOB_COARSE:
            windows, _ = job.expected_plan()
            plans[key] = spec_plan(windows)
    return plans


def cand_count(h):
    return sum(1 for word, _ in h.items if item_kind(word) == ITEM_CAND)


def report(dut, faults):
    for fault in faults[:60]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


async def run_jobs(dut, ctxs, jobs, ready_rate=1.0, rng=None, gap=0.0, drain=400,
                   chan_en=ALL_ENABLED):
    h = Harness(dut, ctxs, ready_rate=ready_rate, chan_en=chan_en)
    await h.start()
    for job in jobs:
        job.enabled = bool((chan_en[job.ctx_index] >> job.ch) & 1)
    link_plans(jobs)
    await h.send(jobs, rng=rng, gap=gap)
    await h.drain(drain)
    return h, h.compare(jobs)


# =============================================================================
# Coarse detection
# =============================================================================

@cocotb.test()
async def worked_example(dut):
    """Threshold and confidence boundaries with values worked out by hand."""
    ctxs = [Ctx(xt_range=0) for _ in range(NUM_CTX)]
    # Single tap: S2 = 16384, T = 16384, kq = 80, so Mg = 6400 * 16384 >> 13
    # = 12800. With L = 128 and F = 200, M = 25600 - 12800 = 12800 and
    # M^2 * 2^11 = 625 * 2^29, while c^2 * S2 * b * L = c^2 * b * 2^21.
    job = flat_job(5, ctxs[0], 0, level=0, base=16, live=128, taps=SINGLE_TAP)
    job.mf[300] = 200
    job.mf[500] = 200
    job.base[500] = 25
    job.mf[600] = 200
    job.base[600] = 24
    job.mf[100] = 100
    jobs = column([job], col_addr=3, col_seq=9, no_ref=1)
    h, faults = await run_jobs(dut, ctxs, jobs)
    # Both echoes are zoomed. The items carry nothing of them, the plan does.
    # intensity = 128 * 200 >> 11 = 12, confidence 100 and 81
    echoes = [(e.bin, e.intensity, e.confidence) for e in job.echoes()]
    if echoes != [(300, 12, 100), (600, 12, 81)]:
        faults.append(f"model echoes {echoes}")
    plan = h.items[-1][1]
    if plan != ((1, 2388), (1, 4788), (0, 0)):
        faults.append(f"plan {plan}")
    report(dut, faults)


@cocotb.test()
async def threshold_boundary(dut):
    """Isolated peaks one step below, at and above the threshold and confidence edges."""
    rng = random.Random(4242)
    ctxs = [Ctx(k=rng.randrange(1, 256), radius=1, shots_coarse=rng.randrange(1, 4096),
                xt_range=40) for _ in range(NUM_CTX)]
    jobs = []
    tried = 0
    for number in range(24):
        ctx_index = number % NUM_CTX
        ctx = ctxs[ctx_index]
        # every peak in the crosstalk region, so each is an item
        job = flat_job(number % 32, ctx, ctx_index, level=0, taps=random_taps(rng))
        energy, tmag = job.energy, job.tap_max
        margin = (ctx.k * ctx.k * tmag) >> 13
        for centre in rng.sample(range(2, 32, 8), 4):
            live = rng.choice([1, 7, 128, rng.randrange(1, 4096), 4095])
            base = rng.choice([1, rng.randrange(1, 65536), 65535])
            c = rng.choice([ctx.k, ctx.k, rng.randrange(256)])
            m = math.isqrt((c * c * energy * base * live) >> 11)
            f = (m + margin) // live + rng.choice([-1, 0, 0, 1])
            job.mf[centre] = clamp_mf(max(f, 1))
            job.live[centre] = live
            job.base[centre] = base
            tried += 1
        jobs.append(job)
    for col in range(0, len(jobs), 4):
        column(jobs[col:col + 4], col_addr=col, col_seq=col)
    h, faults = await run_jobs(dut, ctxs, jobs)
    passed = sum(len(job.echoes()) for job in jobs)
    dut._log.info(f"{passed} of {tried} boundary peaks pass in the model, items {cand_count(h)}")
    if not 0 < passed < tried:
        faults.append("boundary peaks all pass or all fail")
    report(dut, faults)


@cocotb.test()
async def echoes_one_bin_apart(dut):
    """Neighbouring echoes under radius 1 and 3."""
    ctxs = [Ctx(radius=1), Ctx(radius=3), Ctx(), Ctx()]
    jobs = []
    for ctx_index in (0, 1):
        job = flat_job(ctx_index, ctxs[ctx_index], ctx_index, level=50)
        for r, height in ((100, 900), (102, 800), (200, 700), (201, 700), (400, 600),
                          (403, 650)):
            job.mf[r] += height
        jobs.append(job)
    jobs = column(jobs, col_addr=1, col_seq=2)
    _, faults = await run_jobs(dut, ctxs, jobs)
    report(dut, faults)


@cocotb.test()
async def ties_and_plateaus(dut):
    """Equal values: the lower bin wins, only four are kept, range edges."""
    ctxs = [Ctx(radius=2), Ctx(radius=15), Ctx(radius=1), Ctx()]
    jobs = []
    for ctx_index in range(3):
        job = flat_job(ctx_index, ctxs[ctx_index], ctx_index, level=30)
        for r in (50, 90, 130, 170, 210, 250):
            job.mf[r] += 1000
        for r in range(400, 420):
            job.mf[r] += 1000
        job.nodata[600] = 1
        job.mf[601] += 1000
        job.mf[599] += 1000
        # first and last range bins, with no bin beyond them
        job.mf[0] += 1000
        job.mf[703] += 1000
        jobs.append(job)
    jobs.append(flat_job(3, ctxs[0], 0, level=200))
    jobs = column(jobs, col_addr=4, col_seq=5)
    _, faults = await run_jobs(dut, ctxs, jobs)
    report(dut, faults)


@cocotb.test()
async def wide_values(dut):
    """Largest F, N, kq, S2 and b: intensity clamp, M of 2^31 and more, b = 0."""
    ctxs = [Ctx(shots_coarse=4095, k=0xFF), Ctx(k=0x10, shots_coarse=4095), Ctx(), Ctx()]
    loud = (32767,) * 16
    job = flat_job(7, ctxs[0], 0, level=0, base=0, live=4095, taps=loud)
    job.mf[10] = MF_MAX
    job.sat[10] = 1
    job.mf[700] = 300
    job2 = flat_job(8, ctxs[1], 1, level=0, base=65535, live=4095, taps=loud)
    job2.mf[20] = 5000
    job2.mf[200] = 600000
    job2.mf[703] = MF_MAX
    job2.sat[703] = 1
    job3 = flat_job(9, ctxs[0], 0, level=-1000, base=65535, live=4095,
                    taps=(-32768,) + (0,) * 15)
    job3.mf[30] = MF_MAX
    job3.mf[31] = MF_MIN
    job3.mf[29] = MF_MIN
    jobs = column([job, job2, job3], col_addr=63, col_seq=0xFFFF, overrun=1)
    h, faults = await run_jobs(dut, ctxs, jobs)
    cands = [unpack(CAND, word & ((1 << CAND_W) - 1)) for word, _ in h.items
             if item_kind(word) == ITEM_CAND]
    if not any(c["intensity"] == 0xFFFF for c in cands):
        faults.append("no clamped intensity seen")
    if not any(c["confidence"] == 255 for c in cands):
        faults.append("no confidence of 255 seen")
    report(dut, faults)


@cocotb.test()
async def double_talk_flag(dut):
    """The double-talk flag comes from the last beat of the job, to every item of it."""
    ctxs = [Ctx() for _ in range(NUM_CTX)]
    jobs = []
    for ch, flag in enumerate((1, 0, 1)):
        job = flat_job(ch, ctxs[0], 0, level=0, double_talk=flag)
        add_bump(job, 10 + 5 * ch, 20000)
        jobs.append(job)
    jobs = column(jobs, col_addr=2, col_seq=3)
    h, faults = await run_jobs(dut, ctxs, jobs)
    flags = [(word >> CAND_W) & 1 for word, _ in h.items if item_kind(word) == ITEM_JOB_END]
    if flags != [1, 0, 1]:
        faults.append(f"double-talk flags {flags}")
    report(dut, faults)


@cocotb.test()
async def dropped_column(dut):
    """A dropped coarse column writes empty plans and sends JOB_END items only."""
    ctxs = [Ctx() for _ in range(NUM_CTX)]
    rng = random.Random(11)
    # plans on bank 1 first, so that the dropped column must clear them
    first = column([random_job(rng, ch, ctxs[0], 0) for ch in range(3)], 5, 6, bank=1)
    for job in first:
        add_bump(job, 300 + 20 * job.ch, 200000)
    dropped = column([random_job(rng, ch, ctxs[0], 0) for ch in range(3)], 6, 7, bank=1, drop=1)
    for job in dropped:
        add_bump(job, 300, 200000)
    after = column([random_job(rng, ch, ctxs[0], 0) for ch in range(2)], 7, 8)
    jobs = first + dropped + after
    h, faults = await run_jobs(dut, ctxs, jobs)
    plans = [h.items[i][1] for i in range(len(h.items)) if item_kind(h.items[i][0]) == ITEM_JOB_END]
    if any(plan != NO_PLAN for plan in plans[3:6]):
        faults.append(f"dropped column left plans {plans[3:6]}")
    if all(plan == NO_PLAN for plan in plans[0:3]):
        faults.append("no plan before the dropped column")
    report(dut, faults)


@cocotb.test()
async def disabled_channel(dut):
    """A channel disabled in the job's context gets an empty plan and no echo, coarse or zoom."""
    ctxs = [Ctx(radius=1, zradius=2) for _ in range(NUM_CTX)]
    disabled = (1, 3, 5)
    chan_en = list(ALL_ENABLED)
    chan_en[1] &= ~sum(1 << ch for ch in disabled)
    # plans on bank 1 from context 0, where every channel is enabled
    first = column([echo_job(ch, ctxs[0], 0, [200 + 40 * ch]) for ch in range(6)], 3, 4,
                   bank=1, per_last=False)
    # the next column on bank 1 in context 1, with echoes on every channel,
    # bin 10 coarse-only because it lies below R
    later = column([echo_job(ch, ctxs[1], 1, [10, 150, 260 + 30 * ch, 500]) for ch in range(4)],
                   4, 5, bank=1, per_last=False)
    # zoom jobs in context 1: channels 0 to 3 read the plans of the later
    # column, channel 5 the plan of the first one
    zooms = []
    for ch in (0, 1, 2, 3, 5):
        job = zoom_job(ch, ctxs[1], 1)
        for w in range(WINDOWS):
            job.mf[32 * w + 12] = 3000 + 500 * w
        zooms.append(job)
    column(zooms, 4, 5, bank=1)
    jobs = first + later + zooms
    faults = []
    for job in later:
        if not detect_filtered(job.ctx, job.filtered()):
            faults.append(f"stimulus: coarse job of channel {job.ch} has no echo")
    h, more = await run_jobs(dut, ctxs, jobs, chan_en=chan_en)
    faults += more

    ends = [(word, plan) for word, plan in h.items if item_kind(word) == ITEM_JOB_END]
    cands = [word for word, _ in h.items if item_kind(word) == ITEM_CAND]
    for word in cands:
        job = unpack(JOB, (word >> (1 + CAND_W)) & ((1 << JOB_W) - 1))
        if job["ctx"] == 1 and job["ch"] in disabled:
            faults.append(f"echo of disabled channel {job['ch']}: {describe(word)}")
    if len(ends) == len(jobs):
        for index, job in enumerate(later, start=len(first)):
            plan = ends[index][1]
            if job.ch in disabled and plan != NO_PLAN:
                faults.append(f"disabled channel {job.ch} left plan {plan}")
            if job.ch not in disabled and plan == NO_PLAN:
                faults.append(f"stimulus: enabled channel {job.ch} has no plan")
        if zooms[-1].plan == NO_PLAN:
            faults.append("stimulus: channel 5 has no plan for its zoom job")
    coarse_only = sum(1 for word in cands if unpack(JOB, (word >> (1 + CAND_W))
                                                   & ((1 << JOB_W) - 1))["kind"] == JOB_COARSE)
    if coarse_only == 0:
        faults.append("stimulus: no coarse-only echo")
    dut._log.info(f"items {cand_count(h)}, coarse-only {coarse_only}")
    report(dut, faults)


@cocotb.test()
async def back_to_back_jobs(dut):
    """Coarse columns without a gap never stall while the items are taken."""
    ctxs = [Ctx(radius=r) for r in (1, 2, 4, 15)]
    rng = random.Random(3)
    jobs = []
    for col in range(3):
        jobs += column([random_job(rng, ch, ctxs[ch % 4], ch % 4) for ch in range(4)],
                       col_addr=col, col_seq=100 + col, bank=col % 2)
    h, faults = await run_jobs(dut, ctxs, jobs)
    if h.stalls:
        faults.append(f"{h.stalls} stall cycles")
    dut._log.info(f"items {cand_count(h)}")
    report(dut, faults)


@cocotb.test()
async def random_jobs(dut):
    """Random contexts, templates, data, input gaps and item stalls against the model."""
    rng = random.Random(20261220)
    ctxs = [Ctx(k=rng.randrange(256), radius=rng.randrange(1, 16), zradius=rng.randrange(1, 16),
                shots_coarse=rng.randrange(1, 4096), shots_zoom=rng.randrange(1, 4096),
                xt_range=rng.choice([0, 5, 32, 63])) for _ in range(NUM_CTX)]
    jobs = []
    for col in range(4):
        picks = sorted(rng.sample(range(32), rng.randrange(1, 6)))
        jobs += column([random_job(rng, ch, ctxs[i % 4], i % 4) for i, ch in enumerate(picks)],
                       col_addr=rng.randrange(64), col_seq=col, no_ref=rng.randrange(2),
                       overrun=rng.randrange(2), bank=col % 2)
    h, faults = await run_jobs(dut, ctxs, jobs, ready_rate=0.7, rng=rng, gap=0.2)
    dut._log.info(f"items {cand_count(h)}")
    report(dut, faults)


@cocotb.test()
async def random_dense(dut):
    """Many peaks per job, every radius, no input gaps."""
    rng = random.Random(77)
    ctxs = [Ctx(k=rng.randrange(0, 64), radius=r, shots_coarse=rng.randrange(1, 4096),
                xt_range=rng.randrange(0, 64)) for r in (1, 5, 9, 15)]
    jobs = []
    crowded = 0
    for col in range(6):
        picks = sorted(rng.sample(range(32), rng.randrange(2, 6)))
        col_jobs = []
        for ch in picks:
            ctx_index = rng.randrange(NUM_CTX)
            job = random_job(rng, ch, ctxs[ctx_index], ctx_index)
            for _ in range(rng.randrange(5, 25)):
                add_bump(job, rng.randrange(BINS), rng.choice([4000, 8000, 16000]),
                         rng.randrange(0, 2))
            col_jobs.append(job)
            crowded += int(len(job.echoes()) == 4)
        jobs += column(col_jobs, col_addr=col, col_seq=col, bank=col % 2)
    h, faults = await run_jobs(dut, ctxs, jobs)
    if h.stalls:
        faults.append(f"{h.stalls} stall cycles")
    if crowded == 0:
        faults.append("no job kept four echoes")
    dut._log.info(f"jobs with four echoes {crowded}, items {cand_count(h)}")
    report(dut, faults)


@cocotb.test()
async def reset_midstream(dut):
    """Reset in mid-job clears the plans, then a column starts in the first cycle after it."""
    ctxs = [Ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    rng = random.Random(5)
    first = column([random_job(rng, 1, ctxs[0], 0), random_job(rng, 2, ctxs[0], 0)], 1, 1)
    add_bump(first[0], 50, 50000)
    driver = cocotb.start_soon(h.send(first))
    for _ in range(500):
        await FallingEdge(dut.i_clk)
    driver.cancel()
    dut.i_rst_n.value = 0
    dut.i_valid.value = 1
    faults = []
    for _ in range(3):
        await Timer(1, unit="ns")
        if int(dut.o_ready.value):
            faults.append("o_ready high in reset")
        await FallingEdge(dut.i_clk)
    if int(dut.o_plan.value) != 0:
        faults.append("plans not cleared by reset")
    h.items.clear()
    dut.i_rst_n.value = 1
    jobs = column([random_job(rng, ch, ctxs[0], 0) for ch in (2, 3)], 2, 2)
    add_bump(jobs[0], 100, 50000)
    link_plans(jobs)
    await h.send(jobs)
    await h.drain()
    faults += h.compare(jobs)
    report(dut, faults)


@cocotb.test()
async def ref_jobs_ignored(dut):
    """Beats of a reference job are taken and give no item."""
    ctxs = [Ctx() for _ in range(NUM_CTX)]
    rng = random.Random(9)
    jobs = [random_job(rng, ch, ctxs[0], 0) for ch in range(3)]
    for job in jobs:
        add_bump(job, rng.randrange(BINS), 40000)
    jobs = column(jobs, col_addr=12, col_seq=13)
    ref = random_job(rng, 0, ctxs[0], 0)
    ref.kind = JOB_REF
    jobs.insert(1, ref)
    _, faults = await run_jobs(dut, ctxs, jobs)
    report(dut, faults)


# =============================================================================
# Zoom planner
# =============================================================================

def echo_job(ch, ctx, ctx_index, bins, height=4000, **desc):
    """A coarse job with single-bin echoes of the given heights (radius 1 keeps them apart)."""
    job = flat_job(ch, ctx, ctx_index, level=0, base=20, live=128, **desc)
    for index, r in enumerate(bins):
        job.mf[r] = height + 100 * index if isinstance(height, int) else height[index]
    return job


async def plan_case(dut, cases, ctx=None):
    """cases: list of (ctx, bins, heights, expected windows or None, expected zoomed or None),
    optionally followed by F of further bins {bin: F} and the expected offsets u of the echoes."""
    ctx = ctx or Ctx(radius=1)
    ctxs = [ctx, Ctx(radius=1, xt_range=0), Ctx(radius=1, xt_range=10), Ctx(radius=1)]
    jobs = []
    for number, case in enumerate(cases):
        ctx_index, bins, heights = case[:3]
        job = echo_job(number % NUM_CH, ctxs[ctx_index], ctx_index, bins, heights)
        if len(case) > 5:
            for r, f in case[5].items():
                job.mf[r] = f
        jobs.append(job)
    column(jobs, col_addr=1, col_seq=1)
    h, faults = await run_jobs(dut, ctxs, jobs)
    for job, case in zip(jobs, cases):
        _, bins, _, windows, zoomed = case[:5]
        got = [e.bin for e in job.echoes()]
        if got != sorted(bins):
            faults.append(f"ch {job.ch}: model echoes {got}, case wants {sorted(bins)}")
        if len(case) > 6:
            offsets = [job.offset(r) for r in got]
            if offsets != case[6]:
                faults.append(f"ch {job.ch}: offsets {offsets}, case wants {case[6]}")
        spec_windows, spec_zoomed = job.expected_plan()
        if windows is not None and spec_windows != windows:
            faults.append(f"ch {job.ch}: spec function gives {spec_windows}, case {windows}")
        if zoomed is not None and spec_zoomed != set(zoomed):
            faults.append(f"ch {job.ch}: spec function zooms {spec_zoomed}, case {zoomed}")
    report(dut, faults)


@cocotb.test()
async def plan_single_echo(dut):
    """One echo: the window is centred on it (d = 8 r - 12), or clamped to 8 R and 5600."""
    await plan_case(dut, [
        (0, [100], 4000, [788], [100]),
        (0, [33], 4000, [256], [33]),
        (0, [32], 4000, [256], []),
        (1, [0], 4000, [0], []),
        (1, [1], 4000, [0], [1]),
        (0, [703], 4000, [5600], []),
        (0, [702], 4000, [5600], [702]),
        (0, [700], 4000, [5588], [700]),
    ])


@cocotb.test()
async def plan_shared_window(dut):
    """Echoes two bins apart share one window centred between them."""
    await plan_case(dut, [
        (0, [200, 202], 4000, [1596], [200, 202]),
        (0, [200, 202, 204], 4000, None, None),
        (0, [300, 302], (9000, 3000), [2396], [300, 302]),
        (0, [400, 402, 405], 4000, None, None),
    ])


@cocotb.test()
async def plan_split_midpoint(dut):
    """Echoes three bins apart get two windows split at the midpoint of their centres."""
    # d = 1588 and 1612, M = (1588 + 1612 + 32) >> 1 = 1616, s = 1584 and 1616
    await plan_case(dut, [
        (0, [200, 203], 4000, [1584, 1616], [200, 203]),
        (0, [200, 204], 4000, [1588, 1620], [200, 204]),
        (0, [200, 210], 4000, [1588, 1668], [200, 210]),
        (0, [34, 37], 4000, [256, 288], [34, 37]),
    ])


@cocotb.test()
async def plan_four_echoes(dut):
    """Four groups: the weakest loses its window, equal strengths to the lower range."""
    await plan_case(dut, [
        (0, [100, 200, 300, 400], (5000, 3000, 6000, 7000), [788, 2388, 3188], None),
        (0, [100, 200, 300, 400], (5000, 5000, 5000, 5000), [788, 1588, 2388], None),
        (0, [100, 103, 106, 109], (5000, 4000, 6000, 7000), None, None),
        (0, [100, 102, 300, 302], 4000, [796, 2396], None),
        (0, [100, 103, 105, 108], (8000, 3000, 9000, 2000), None, None),
    ])


@cocotb.test()
async def plan_crosstalk_region(dut):
    """Echoes below R get no window and stay coarse-only."""
    await plan_case(dut, [
        (0, [5, 31], 4000, [], []),
        (0, [31, 33], 4000, [256], [33]),
        (2, [5, 8, 10, 12], 4000, [80], [12]),
        (1, [5, 9], 4000, [28, 60], [5, 9]),
    ])


@cocotb.test()
async def plan_near_ends(dut):
    """Echoes near 703 are clamped to 5600 and pushed out, echoes near R to 8 R."""
    await plan_case(dut, [
        (0, [699, 703], 4000, [5574], [699]),
        (0, [697, 700, 703], 4000, None, None),
        (0, [690, 694, 698, 702], 4000, None, None),
        (0, [32, 35, 38], 4000, None, None),
        (2, [10, 12, 15], 4000, None, None),
    ])


@cocotb.test()
async def plan_offsets(dut):
    """Windows moved by the sub-bin offsets of the first and last echo, then clamped."""
    await plan_case(dut, [
        # flat top to the right: u = 128, 4 (200) - 12 + (256 >>> 6) = 792
        (0, [100], (4000,), [792], [100], {101: 4000}, [128]),
        # p = -3999, q = 4001: u = -128, 788 - 4 = 784
        (0, [100], (4000,), [784], [100], {99: 3999}, [-128]),
        # u_a + u_b = -1, which the arithmetic shift takes to -1: 1608 - 12 - 1
        (0, [200, 202], (4000, 4100), [1595], [200, 202], {199: 100, 201: 60, 203: 60},
         [-1, 0]),
        # 252 + (86 >>> 6) = 253, raised to 8 R = 256
        (0, [33], (4000,), [256], [33], {34: 2000}, [43]),
        # 256 exactly with u = 128
        (0, [33], (4000,), [256], [33], {34: 4000}, [128]),
        # R = 10: 76 - 4 = 72, raised to 80
        (2, [11], (4000,), [80], [11], {10: 3999}, [-128]),
        # 5600 exactly from below and above, and 5605 lowered to 5600
        (0, [701], (4000,), [5600], [701], {702: 4000}, [128]),
        (0, [702], (4000,), [5600], [702], {701: 3999}, [-128]),
        (0, [702], (4000,), [5600], [702], {703: 2000}, [43]),
        # no bin beyond 703, so u = 0 and 5612 is lowered to 5600, not zoomed
        (0, [703], (4000,), [5600], [], {702: 3999}, [0]),
        (0, [700], (4000,), [5592], [700], {701: 4000}, [128]),
    ])


@cocotb.test()
async def plan_random(dut):
    """Random echo sets of one to four echoes, random R, against the spec function."""
    rng = random.Random(8585)
    ctxs = [Ctx(radius=1, xt_range=r) for r in (0, 7, 32, 50)]
    jobs = []
    for number in range(64):
        ctx_index = rng.randrange(NUM_CTX)
        count = rng.randrange(1, 5)
        anchor = rng.choice([rng.randrange(0, 40), rng.randrange(0, 704), rng.randrange(660, 704)])
        bins = set()
        while len(bins) < count:
            r = min(703, max(0, anchor + rng.randrange(-12, 13)))
            if all(abs(r - other) >= 2 for other in bins):
                bins.add(r)
        heights = [rng.choice([3000, 3000, rng.randrange(2000, 9000)]) for _ in bins]
        job = echo_job(number % NUM_CH, ctxs[ctx_index], ctx_index, sorted(bins), heights)
        jobs.append(job)
    for col in range(0, len(jobs), 16):
        column(jobs[col:col + 16], col_addr=col, col_seq=col, bank=(col // 16) % 2)
    h, faults = await run_jobs(dut, ctxs, jobs)
    windows = [len(job.expected_plan()[0]) for job in jobs]
    dut._log.info(f"windows per job: {[windows.count(n) for n in range(4)]} for 0 to 3")
    report(dut, faults)


# =============================================================================
# Zoom detection
# =============================================================================

def zoom_job(ch, ctx, ctx_index, level=0, base=10, live=128, **desc):
    return flat_job(ch, ctx, ctx_index, level=level, base=base, live=live, kind=JOB_ZOOM, **desc)


def planned(ch, ctx, ctx_index, bins, **desc):
    """A coarse job whose echoes give the windows wanted, on the bank given."""
    return echo_job(ch, ctx, ctx_index, bins, 4000, **desc)


async def zoom_case(dut, ctxs, coarse, zooms, ready_rate=1.0):
    column(coarse, col_addr=1, col_seq=1, bank=1, per_last=False)
    column(zooms, col_addr=1, col_seq=1, bank=1)
    h, faults = await run_jobs(dut, ctxs, coarse + zooms, ready_rate=ready_rate)
    return h, faults


@cocotb.test()
async def zoom_two_peaks(dut):
    """Two peaks in one window, with interpolation, intensity and confidence."""
    ctxs = [Ctx(radius=1, zradius=2, shots_zoom=300) for _ in range(NUM_CTX)]
    coarse = [planned(4, ctxs[0], 0, [200])]
    job = zoom_job(4, ctxs[0], 0)
    for d, f in ((10, 3000), (11, 2000), (9, 1000), (20, 4000), (21, 4000), (19, 1500)):
        job.mf[d] = f
    job.sat[20] = 1
    h, faults = await zoom_case(dut, ctxs, coarse, [job])
    peaks = [(w, d) for w, d, _, _ in zoom_peaks(job, job.plan)]
    if sorted(peaks) != [(0, 10), (0, 20)]:
        faults.append(f"spec function finds {peaks}")
    report(dut, faults)


@cocotb.test()
async def zoom_window_edges(dut):
    """Bins 0 and 31 are never peaks but suppress their neighbours."""
    ctxs = [Ctx(radius=1, zradius=1) for _ in range(NUM_CTX)]
    coarse = [planned(6, ctxs[0], 0, [300, 400, 500])]
    job = zoom_job(6, ctxs[0], 0)
    job.mf[0] = 9000       # window 0, bin 0
    job.mf[1] = 5000       # loses to bin 0
    job.mf[31] = 9000      # window 0, bin 31
    job.mf[32] = 8000      # window 1, bin 0, a neighbour in another window
    job.mf[33] = 7000      # window 1, bin 1: a peak, its left neighbour is bin 0
    job.mf[63] = 6000      # window 1, bin 31
    job.mf[64] = 5000      # window 2, bin 0
    job.mf[65] = 5500      # window 2, bin 1, beside a lower bin 0
    job.mf[94] = 5000      # window 2, bin 30, next to bin 31
    job.mf[95] = 4000
    h, faults = await zoom_case(dut, ctxs, coarse, [job])
    peaks = sorted((w, d) for w, d, _, _ in zoom_peaks(job, job.plan))
    if peaks != [(2, 1), (2, 30)]:
        faults.append(f"spec function finds {peaks}")
    report(dut, faults)


@cocotb.test()
async def zoom_invalid_windows(dut):
    """Bins of windows that the plan does not hold are ignored, also with no plan at all."""
    ctxs = [Ctx(radius=1, zradius=3) for _ in range(NUM_CTX)]
    coarse = [planned(0, ctxs[0], 0, [250]), planned(1, ctxs[0], 0, []),
              planned(2, ctxs[0], 0, [100, 600])]
    zooms = []
    for ch in range(3):
        job = zoom_job(ch, ctxs[0], 0)
        for w in range(3):
            job.mf[32 * w + 12] = 3000 + 500 * w
        zooms.append(job)
    # a channel whose bank has no plan yet
    extra = zoom_job(9, ctxs[0], 0)
    extra.mf[40] = 5000
    zooms.append(extra)
    h, faults = await zoom_case(dut, ctxs, coarse, zooms)
    counts = [len(zoom_peaks(job, job.plan)) for job in zooms]
    if counts != [1, 0, 2, 0]:
        faults.append(f"zoom peaks per job {counts}")
    report(dut, faults)


@cocotb.test()
async def zoom_radius(dut):
    """Suppression over zradius bins of the window, data bins only."""
    ctxs = [Ctx(radius=1, zradius=r) for r in (1, 3, 8, 15)]
    coarse = []
    zooms = []
    for ctx_index in range(NUM_CTX):
        ch = 10 + ctx_index
        coarse.append(planned(ch, ctxs[ctx_index], ctx_index, [150]))
        job = zoom_job(ch, ctxs[ctx_index], ctx_index)
        for d, f in ((4, 2000), (6, 2500), (9, 2400), (13, 2600), (16, 2600), (28, 3000)):
            job.mf[d] = f
        job.nodata[27] = 1
        job.mf[27] = 9000
        zooms.append(job)
    h, faults = await zoom_case(dut, ctxs, coarse, zooms)
    counts = [len(zoom_peaks(job, job.plan)) for job in zooms]
    dut._log.info(f"zoom peaks per radius {counts}")
    if len(set(counts)) < 3:
        faults.append(f"radius makes too little difference: {counts}")
    report(dut, faults)


@cocotb.test()
async def zoom_saturated_flag(dut):
    """A zoom peak is saturated with bin d - 1, d or d + 1 of its window, a coarse peak with its own."""
    ctxs = [Ctx(radius=1, zradius=2) for _ in range(NUM_CTX)]

    # (windows, peak bin, saturated bins, no-data bins, expected flag), layout indices
    cases = [
        ([200], 10, [9], [], 1),
        ([200], 10, [11], [], 1),
        ([200], 11, [10], [], 1),
        ([200], 11, [12], [], 1),
        ([200], 10, [10], [], 1),
        ([200], 11, [13], [], 0),
        ([200], 10, [8], [], 0),
        ([200], 12, [13], [13], 1),
        ([200, 400, 600], 33, [31], [], 0),
        ([200, 400, 600], 30, [32], [], 0),
        ([200, 400, 600], 62, [64], [], 0),
        ([200, 400, 600], 62, [63], [], 1),
    ]
    coarse = []
    zooms = []
    for ch, (windows, peak, saturated, nodata, _) in enumerate(cases):
        coarse.append(planned(ch, ctxs[0], 0, windows))
        job = zoom_job(ch, ctxs[0], 0)
        job.mf[peak] = 4000
        for index in saturated:
            job.sat[index] = 1
        for index in nodata:
            job.nodata[index] = 1
        zooms.append(job)

    # coarse-only echoes below R, one beside saturated bins and one saturated
    lone = echo_job(len(cases), ctxs[0], 0, [20, 25])
    lone.sat[19] = 1
    lone.sat[21] = 1
    lone.sat[25] = 1
    coarse.append(lone)

    h, faults = await zoom_case(dut, ctxs, coarse, zooms)
    for job, (_, peak, _, _, flag) in zip(zooms, cases):
        peaks = zoom_peaks(job, job.plan)
        found = [(32 * w + d, zoom_saturated(job.sat, w, d)) for w, d, _, _ in peaks]
        if found != [(peak, flag)]:
            faults.append(f"ch {job.ch}: spec function gives {found}, case ({peak}, {flag})")
    flags = [(echo.bin, int(echo.saturated)) for echo in lone.echoes()]
    if flags != [(20, 0), (25, 1)]:
        faults.append(f"coarse echoes {flags}, case wants [(20, 0), (25, 1)]")
    report(dut, faults)


@cocotb.test()
async def zoom_random(dut):
    """Random zoom jobs on random plans, with item stalls, against the spec function."""
    rng = random.Random(3141)
    ctxs = [Ctx(k=rng.randrange(0, 120), radius=1, zradius=rng.randrange(1, 16),
                shots_zoom=rng.randrange(1, 4096), xt_range=rng.choice([0, 32]))
            for _ in range(NUM_CTX)]
    jobs = []
    for period in range(3):
        bank = period % 2
        channels = sorted(rng.sample(range(NUM_CH), 6))
        coarse = []
        for ch in channels:
            ctx_index = rng.randrange(NUM_CTX)
            bins = sorted(rng.sample(range(0, 704, 3), rng.randrange(0, 5)))
            coarse.append(echo_job(ch, ctxs[ctx_index], ctx_index, bins, 6000))
        zooms = []
        for ch in channels:
            ctx_index = rng.randrange(NUM_CTX)
            job = random_job(rng, ch, ctxs[ctx_index], ctx_index, kind=JOB_ZOOM)
            for _ in range(rng.randrange(0, 10)):
                add_bump(job, rng.randrange(ZBINS), rng.choice([2000, 8000, 30000]),
                         rng.randrange(0, 2))
            zooms.append(job)
        column(coarse, period, period, bank=bank, per_last=False)
        column(zooms, period, period, bank=bank, drop=int(period == 2 and rng.random() < 0.5))
        jobs += coarse + zooms
    h, faults = await run_jobs(dut, ctxs, jobs, ready_rate=0.6, rng=rng, gap=0.1, drain=800)
    dut._log.info(f"items {cand_count(h)}, input stalls {h.stalls}")
    report(dut, faults)


@cocotb.test()
async def zoom_throughput(dut):
    """32 zoom jobs of four peaks each back to back: stall cycles against the input length."""
    ctxs = [Ctx(radius=1, zradius=1) for _ in range(NUM_CTX)]
    coarse = [planned(ch, ctxs[0], 0, [100, 300, 500]) for ch in range(NUM_CH)]
    zooms = []
    for ch in range(NUM_CH):
        job = zoom_job(ch, ctxs[0], 0)
        for d in (5, 12, 40, 70, 80):
            job.mf[d] = 3000 + d
        zooms.append(job)
    column(coarse, bank=0, per_last=False)
    column(zooms, bank=0)
    h = Harness(dut, ctxs)
    await h.start()
    link_plans(coarse + zooms)
    await h.send(coarse)
    await h.drain(200)
    h.stalls = 0
    start = cocotb.utils.get_sim_time(unit="ns")
    await h.send(zooms)
    cycles = int(cocotb.utils.get_sim_time(unit="ns") - start) // 10
    await h.drain(400)
    faults = h.compare(coarse + zooms)
    dut._log.info(f"zoom jobs: {cycles} cycles for {NUM_CH * ZPAIRS} beats, "
                  f"{h.stalls} stall cycles")
    if cycles > NUM_CH * (ZPAIRS + 4):
        faults.append(f"zoom jobs took {cycles} cycles")
    report(dut, faults)
