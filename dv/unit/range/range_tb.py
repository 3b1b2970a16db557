# =============================================================================
# range_tb.py : directed and random tests of bk_range
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_layout import (CTX_DEFAULT, ITEM_CAND, ITEM_JOB_END, T0_STATS, chan_array, ctx_array,
                       ctx_word, item_word, pack)
from range_ref import (JOB_COARSE, JOB_ZOOM, REC_ECHO, Cand, RangeRef, period)

NUM_CH = int(os.environ.get("BK_NUM_CH", "32"))
KIND_NAMES = ["START", "ECHO", "END", "END_DROP"]
ZOOM_PAIRS = 48


# =============================================================================
# Harness
# =============================================================================

class Harness:
    def __init__(self, dut, ctxs=None, offsets=None):
        self.dut = dut
        self.ctxs = ctxs or [dict(hist_start=512, ref_start=768, walk=[0] * 16)]
        self.ctxs = self.ctxs + [self.ctxs[-1]] * (4 - len(self.ctxs))
        self.offsets = offsets or [[0] * NUM_CH]
        self.offsets = self.offsets + [self.offsets[-1]] * (4 - len(self.offsets))
        self.ref = RangeRef(self.ctxs, self.offsets, NUM_CH)
        self.records = []
        self.done = []
        self.cycle = 0
        self.stalls = 0
        self.accepted = []

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_item_valid.value = 0
        dut.i_item.value = 0
        dut.i_t0_valid.value = 0
        dut.i_t0.value = 0
        words = []
        for ctx in self.ctxs:
            words.append(ctx_word(hist_start=ctx["hist_start"], ref_start=ctx["ref_start"],
                                  walk=[w & 0xFFFF for w in ctx["walk"]]))
        dut.i_ctx.value = ctx_array(words, view="range")
        dut.i_chan_ctx.value = chan_array(
            [[{"offset": off} for off in offsets] for offsets in self.offsets], NUM_CH,
            view="range")
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if int(dut.i_rst_n.value):
                if int(dut.o_rec_valid.value):
                    self.records.append((int(dut.o_rec_kind.value), int(dut.o_rec_data.value),
                                         self.cycle))
                if int(dut.o_per_done.value):
                    self.done.append(self.cycle)

    async def t0(self, stats):
        dut = self.dut
        full = {"sum": 0, "moment": 0, "start": 0, "no_ref": 0}
        full.update(stats)
        self.ref.push_t0(full)
        dut.i_t0.value = pack(T0_STATS, full)
        dut.i_t0_valid.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_t0_valid.value = 0

    async def item(self, word):
        """One item transfer, waiting for ready."""
        dut = self.dut
        dut.i_item_valid.value = 1
        dut.i_item.value = word
        while True:
            await Timer(1, unit="ns")
            ready = int(dut.o_item_ready.value)
            await FallingEdge(dut.i_clk)
            if ready:
                break
            self.stalls += 1
        dut.i_item_valid.value = 0

    async def send_job(self, job, rng=None, gap=0.0, pace=0):
        """Items of one job; pace is the upstream length of the job in cycles."""
        start = self.cycle
        fields = job.fields()
        for cand in job.cands:
            while rng is not None and rng.random() < gap:
                await FallingEdge(self.dut.i_clk)
            await self.item(item_word(ITEM_CAND, fields, cand={
                "zoom": int(job.kind == JOB_ZOOM), "pos": cand.pos, "p": cand.p, "q": cand.q,
                "f": cand.f, "intensity": cand.intensity, "confidence": cand.confidence,
                "sat": cand.sat}))
        while self.cycle - start < pace - 1:
            await FallingEdge(self.dut.i_clk)
        await self.item(item_word(ITEM_JOB_END, fields, double_talk=job.double_talk))
        self.accepted.append(self.cycle)
        self.ref.job(job)

    async def send_period(self, jobs, stats=None, rng=None, gap=0.0, pace=0):
        """A period's reference sums (when it has a zoom column) and its jobs."""
        if stats is not None:
            await self.t0(stats)
        for job in jobs:
            await self.send_job(job, rng, gap, pace if job.kind == JOB_ZOOM else 0)
        return self.accepted[-1]

    async def drain(self, cycles=100):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    def check(self, periods_closed=None):
        faults = []
        want = self.ref.records
        got = [(kind, data) for kind, data, _ in self.records]
        for index in range(max(len(want), len(got))):
            g = got[index] if index < len(got) else None
            w = want[index] if index < len(want) else None
            if g != w:
                faults.append(f"record {index}: got {describe(g)}, expected {describe(w)}")
        if periods_closed is not None and len(self.done) != periods_closed:
            faults.append(f"{len(self.done)} period-done pulses, expected {periods_closed}")
        return faults


def describe(record):
    if record is None:
        return "nothing"
    kind, data = record
    return f"{KIND_NAMES[kind]} {data:016x}"


def report(dut, faults):
    for fault in faults[:30]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


def zoom_col(seq, cands=None, **fields):
    col = {"addr": seq % 64, "seq": seq, "cands": cands or {}}
    col.update(fields)
    return col


def coarse_col(seq, cands=None, double_talk=None, **fields):
    col = {"addr": seq % 64, "seq": seq, "cands": cands or {},
           "double_talk": double_talk or [0] * NUM_CH}
    col.update(fields)
    return col


def stats(s0=100, s1=None, start=0, no_ref=0):
    return {"sum": s0, "moment": 31 * s0 if s1 is None else s1, "start": start, "no_ref": no_ref}


def random_cand(rng, zoom):
    q = rng.choice([1, 2, 3, rng.randrange(1, 1 << 10), rng.randrange(1, 1 << 26)])
    p = rng.choice([0, q, -q, rng.randrange(-q, q + 1)])
    if q == (1 << 26) - 1 and rng.random() < 0.5:
        p = max(-(1 << 24), min((1 << 24) - 1, p))
    p = max(-(1 << 24), min((1 << 24) - 1, p))
    pos = rng.randrange(5632) if zoom else rng.randrange(704)
    return Cand(pos=pos, p=p, q=q, intensity=rng.choice([0, 1, rng.randrange(65536), 65535,
                                                          rng.randrange(64)]),
                f=rng.choice([1, 2, 100, rng.randrange(1, 1 << 23), (1 << 23) - 1,
                              rng.randrange(1, 64)]),
                confidence=rng.randrange(256), sat=rng.randrange(2))


def distinct_cands(rng, zoom, count):
    cands, used = [], set()
    while len(cands) < count:
        cand = random_cand(rng, zoom)
        if cand.pos not in used:
            used.add(cand.pos)
            cands.append(cand)
    return cands


def random_col_cands(rng, zoom, dense=False):
    out = {}
    for ch in range(NUM_CH):
        count = 4 if dense else rng.choice([0, 0, 1, 2, 3, 4])
        out[ch] = distinct_cands(rng, zoom, count)
    return out


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def interp_signs(dut):
    """p < 0, p = 0, |p| = q and rounding at G = 128 and G = 16."""
    tb = Harness(dut)
    await tb.start()
    cases = [(0, 1), (0, 5), (1, 1), (-1, 1), (3, 3), (-3, 3), (1, 2), (-1, 2), (1, 3),
             (-1, 3), (2, 5), (-2, 5), (1, 4), (-1, 4), ((1 << 24) - 1, (1 << 26) - 1),
             (-(1 << 24), (1 << 24)), ((1 << 24) - 1, (1 << 24) - 1), (-7, 1000), (7, 1000),
             (1, (1 << 26) - 1), (-1, (1 << 26) - 1), (5, 31), (-5, 31)]
    coarse, zoom = {}, {}
    for ch in range(NUM_CH):
        p, q = cases[ch % len(cases)]
        coarse[ch] = [Cand(pos=100 + ch, p=p, q=q, intensity=1000 + ch)]
        zp, zq = cases[(ch + 5) % len(cases)]
        zoom[ch] = [Cand(pos=3000 + ch * 40, p=zp, q=zq, intensity=2000 + ch)]
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, coarse)))
    await tb.send_period(period(1, NUM_CH, coarse=coarse_col(1)))
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, zoom, no_ref=1),
                                coarse=coarse_col(2)), stats(no_ref=1))
    await tb.drain()
    report(dut, tb.check(3))


@cocotb.test()
async def t0_cases(dut):
    """S0 = 0, no_ref, largest moments and window starts."""
    ctxs = [dict(hist_start=512, ref_start=768, walk=[0] * 16),
            dict(hist_start=0, ref_start=16383, walk=[0] * 16),
            dict(hist_start=1023, ref_start=0, walk=[0] * 16)]
    tb = Harness(dut, ctxs)
    await tb.start()
    rng = random.Random(5)
    cases = [(stats(s0=0, s1=0), 0), (stats(no_ref=1), 0), (stats(s0=1, s1=63, start=960), 1),
             (stats(s0=131040, s1=131040 * 63, start=960), 1), (stats(s0=3, s1=1), 2),
             (stats(s0=7, s1=100, start=17), 0), (stats(s0=2, s1=3), 2),
             (stats(s0=131040, s1=131040), 1), (stats(s0=0, s1=0, start=960), 2)]
    bank = 0
    for index, (st, ctx) in enumerate(cases):
        zoom = {ch: distinct_cands(rng, True, 1) for ch in range(NUM_CH)}
        col = zoom_col(index, zoom, ctx=ctx, no_ref=st["no_ref"])
        await tb.send_period(period(bank, NUM_CH, zoom=col), st)
        bank ^= 1
    await tb.drain()
    report(dut, tb.check(len(cases)))


@cocotb.test()
async def sat19_ends(dut):
    """Ranges clamped at 262143 and -262144, and just inside both ends."""
    walk_hi = [-32768] * 16
    ctxs = [dict(hist_start=1023, ref_start=0, walk=walk_hi),
            dict(hist_start=0, ref_start=16383, walk=[32767] * 16)]
    offsets = [[-32768] * NUM_CH, [32767] * NUM_CH]
    tb = Harness(dut, ctxs, offsets)
    await tb.start()
    # te - 0 + 32768 + 32768 exceeds the top, and near-top positions land inside
    zoom = {ch: [Cand(pos=5631 - 40 * ch, p=ch % 3 - 1, q=1, intensity=100)]
            for ch in range(NUM_CH)}
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, zoom, ctx=0, no_ref=1)),
                         stats(no_ref=1))
    # large t0 with a late window start drives the range below the bottom
    zoom = {ch: [Cand(pos=64 * ch, p=-(ch % 2), q=1, intensity=100)] for ch in range(NUM_CH)}
    await tb.send_period(period(1, NUM_CH, zoom=zoom_col(1, zoom, ctx=1)),
                         stats(s0=50, s1=50 * 63, start=960))
    await tb.drain()
    ranges = [((data >> 32) & 0x7FFFF) for kind, data, _ in tb.records if kind == REC_ECHO]
    ranges = [r - (1 << 19) if r >> 18 else r for r in ranges]
    faults = tb.check(2)
    if (1 << 18) - 1 not in ranges or -(1 << 18) not in ranges:
        faults.append(f"both clamps not reached: max {max(ranges)}, min {min(ranges)}")
    report(dut, faults)


@cocotb.test()
async def walk_edges(dut):
    """Walk index at F edges from 0 to 2^23 - 1, intensities unrelated."""
    walk = [1000 * (i + 1) * (-1) ** i for i in range(16)]
    tb = Harness(dut, [dict(hist_start=512, ref_start=768, walk=walk)],
                 [[(ch * 37) - 500 for ch in range(NUM_CH)]])
    await tb.start()
    levels = [0, 1, 2, 3, 4, 7, 8, 255, 256, 16383, 16384, 32767, 32768, 65535, 65536,
              1 << 22, (1 << 23) - 1]
    zoom, coarse = {}, {}
    for ch in range(NUM_CH):
        zoom[ch] = [Cand(pos=1000 + 10 * ch, p=1, q=4, f=levels[ch % len(levels)],
                         intensity=65535 - ch)]
        coarse[ch] = [Cand(pos=500 + ch, p=-1, q=4, f=levels[(ch + 5) % len(levels)],
                           intensity=ch)]
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, coarse)))
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, zoom)), stats(s0=10, s1=200))
    await tb.drain()
    report(dut, tb.check(2))


@cocotb.test()
async def rank_by_f(dut):
    """Echoes ranked on F with intensities in the opposite order."""
    tb = Harness(dut)
    await tb.start()
    zoom, coarse = {}, {}
    for ch in range(NUM_CH):
        r = 200 + 8 * ch
        fs = [1000 + 37 * ((ch + k) % 6) for k in range(6)]
        coarse[ch] = [Cand(pos=r, p=1, q=3, f=fs[0], intensity=60000 - fs[0]),
                      Cand(pos=r + 5, p=-1, q=3, f=fs[1], intensity=60000 - fs[1])]
        zoom[ch] = [Cand(pos=8 * r + 16 + 4 * k, p=0, q=1, f=fs[2 + k],
                         intensity=60000 - fs[2 + k]) for k in range(4)]
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, coarse)))
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, zoom)), stats())
    await tb.drain()
    faults = tb.check(2)
    indices = [(data >> 55) & 3 for kind, data, _ in tb.records if kind == REC_ECHO]
    if len(indices) != 4 * NUM_CH:
        faults.append(f"{len(indices)} echoes, expected {4 * NUM_CH}")
    report(dut, faults)


@cocotb.test()
async def ordering_ties(dut):
    """Equal F goes to the earlier bin centre, across zoom peaks and listed echoes."""
    tb = Harness(dut)
    await tb.start()
    zoom, coarse = {}, {}
    for ch in range(NUM_CH):
        level = 500 + (ch % 4)
        r = 300 + ch
        coarse[ch] = [Cand(pos=r, p=(ch % 3) - 1, q=2, f=level, intensity=ch),
                      Cand(pos=r + 6, p=0, q=1, f=level, intensity=7)]
        zoom[ch] = [Cand(pos=8 * r + 16, p=-1, q=2, f=level, intensity=9),
                    Cand(pos=8 * r + 40, p=1, q=2, f=level, intensity=3),
                    Cand(pos=8 * r + 80, p=0, q=1, f=level + (ch % 2), intensity=1)]
    await tb.send_period(period(1, NUM_CH, coarse=coarse_col(0, coarse)))
    await tb.send_period(period(1, NUM_CH, zoom=zoom_col(0, zoom)), stats())
    await tb.drain()
    report(dut, tb.check(2))


@cocotb.test()
async def equal_intensity(dut):
    """Equal intensities with F apart by less than one intensity step rank on F."""
    # Candidates of a four-target scene (channel 4 of its second column). Both
    # 138-intensity peaks have F >> 4 = 138, and the later one has the larger F.
    tb = Harness(dut, offsets=[[4096] * NUM_CH])
    await tb.start()
    listed = [Cand(pos=333, p=30, q=906, f=919, intensity=57, confidence=255)]
    peaks = [Cand(pos=531, p=174, q=532, f=2209, intensity=138, confidence=255),
             Cand(pos=1468, p=-636, q=754, f=3189, intensity=199, confidence=255),
             Cand(pos=4267, p=110, q=500, f=2221, intensity=138, confidence=255)]
    coarse = {ch: listed for ch in range(NUM_CH)}
    zoom = {ch: peaks for ch in range(NUM_CH)}
    await tb.send_period(period(1, NUM_CH, coarse=coarse_col(1, coarse)))
    await tb.send_period(period(1, NUM_CH, zoom=zoom_col(1, zoom)),
                         stats(s0=100, s1=781, start=504))
    await tb.drain()
    faults = tb.check(2)

    # ranges of that scene's top-level model, 100 m coarse-only last
    ranges = [((data >> 32) & 0x7FFFF, (data >> 16) & 0xFFFF)
              for kind, data, _ in tb.records if kind == REC_ECHO][4 * 4:4 * 5]
    want = [(46982, 199), (136567, 138), (17016, 138), (85383, 57)]
    if ranges != want:
        faults.append(f"channel 4 ranges and intensities {ranges}, expected {want}")
    report(dut, faults)


@cocotb.test()
async def repeat_window(dut):
    """Zoom peaks within 256 of a listed bin centre are dropped, beyond it kept."""
    # Bin centre differences are multiples of 16, so 256 is followed by 272.
    # Window contexts one and two HIST_START steps later reach 256 and 272.
    ctxs = [dict(hist_start=500, ref_start=768, walk=[0] * 16),
            dict(hist_start=501, ref_start=768, walk=[0] * 16),
            dict(hist_start=502, ref_start=768, walk=[0] * 16),
            dict(hist_start=500, ref_start=768, walk=[0] * 16)]
    tb = Harness(dut, ctxs)
    await tb.start()
    coarse = {}
    for ch in range(NUM_CH):
        r = 100 + 16 * (ch % 32)
        coarse[ch] = [Cand(pos=r, p=ch % 2, q=1, f=5000, intensity=100)]
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, coarse)))

    # gap = 16 (HIST_START step) + 32 (pos - 8 r) - 112, u pushes te across
    steps = {1: [(11, -1), (-5, 1), (12, -1), (-6, 1)],     # 256, -256, 288, -288
             2: [(10, 0), (-4, 0), (11, -1), (-6, 1)],      # 240, -208, 272, -272
             3: [(11, 0), (-4, 0), (12, 1), (-5, -1)]}      # 240, -240, 272, -272
    step_of = {1: 1, 2: 2, 3: 0}
    seq = 0
    for ctx, offsets in steps.items():
        assert step_of[ctx] == ctxs[ctx]["hist_start"] - ctxs[0]["hist_start"]
        zoom = {}
        for ch in range(NUM_CH):
            r = 100 + 16 * (ch % 32)
            zoom[ch] = [Cand(pos=8 * r + k, p=sign, q=1, f=9000 - 10 * n, intensity=n)
                        for n, (k, sign) in enumerate(offsets)]
        await tb.send_period(period(0, NUM_CH, zoom=zoom_col(seq, zoom, ctx=ctx)),
                             stats(s0=20, s1=400))
        seq += 1
    await tb.drain()
    faults = tb.check(4)
    zoom_echoes = sum(1 for kind, data, _ in tb.records
                      if kind == REC_ECHO and not (data >> 51) & 1)
    if zoom_echoes != 3 * 2 * NUM_CH:
        faults.append(f"{zoom_echoes} zoom echoes, expected {6 * NUM_CH}")
    report(dut, faults)


@cocotb.test()
async def more_than_four(dut):
    """Four zoom peaks and four listed echoes, four reported."""
    rng = random.Random(11)
    tb = Harness(dut)
    await tb.start()
    coarse = random_col_cands(rng, False, dense=True)
    zoom = random_col_cands(rng, True, dense=True)
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, coarse)))
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, zoom), coarse=coarse_col(1)),
                         stats(s0=1000, s1=20000))
    await tb.drain()
    echoes = sum(1 for kind, _, _ in tb.records if kind == REC_ECHO)
    faults = tb.check(2)
    if echoes != 4 * NUM_CH:
        faults.append(f"{echoes} echoes, expected {4 * NUM_CH}")
    report(dut, faults)


@cocotb.test()
async def dropped_columns(dut):
    """A dropped zoom column sends START and END_DROP, a dropped coarse job empties its list."""
    rng = random.Random(3)
    tb = Harness(dut)
    await tb.start()
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, random_col_cands(rng, False))))
    await tb.send_period(period(1, NUM_CH, coarse=coarse_col(1, random_col_cands(rng, False))))
    # zoom of column 0 dropped, coarse column 2 dropped
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, random_col_cands(rng, True), drop=1,
                                                         overrun=1),
                                coarse=coarse_col(2, random_col_cands(rng, False), drop=1)),
                         stats())
    await tb.send_period(period(1, NUM_CH, zoom=zoom_col(1, random_col_cands(rng, True)),
                                coarse=coarse_col(3)), stats(s0=9, s1=99))
    # column 2 was dropped at its coarse pass: its zoom column finds empty lists
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(2, random_col_cands(rng, True))),
                         stats(s0=12, s1=300, start=40))
    await tb.drain()
    kinds = [kind for kind, _, _ in tb.records]
    faults = tb.check(5)
    if kinds[:2] != [0, 3]:
        faults.append(f"dropped column records {kinds[:2]}")
    report(dut, faults)


@cocotb.test()
async def per_done_periods(dut):
    """Period done after a coarse-only and after a zoom-only period, never early."""
    rng = random.Random(8)
    tb = Harness(dut)
    await tb.start()
    ends = []
    ends.append(await tb.send_period(
        period(0, NUM_CH, coarse=coarse_col(0, random_col_cands(rng, False)))))
    await tb.drain(40)
    ends.append(await tb.send_period(
        period(0, NUM_CH, zoom=zoom_col(0, random_col_cands(rng, True, dense=True))), stats()))
    await tb.drain(60)
    faults = tb.check(2)
    if len(tb.done) == 2:
        last_record = tb.records[-1][2]
        if tb.done[0] < ends[0]:
            faults.append("coarse-only period done before its last job end")
        if tb.done[1] < last_record:
            faults.append(f"zoom-only period done at {tb.done[1]}, last record at {last_record}")
    report(dut, faults)


@cocotb.test()
async def back_to_back(dut):
    """Periods without gaps, the next reference sums queued early."""
    rng = random.Random(21)
    tb = Harness(dut, [dict(hist_start=rng.randrange(1024), ref_start=rng.randrange(16384),
                            walk=[rng.randrange(-32768, 32768) for _ in range(16)])
                       for _ in range(4)],
                 [[rng.randrange(-32768, 32768) for _ in range(NUM_CH)] for _ in range(4)])
    await tb.start()
    cols = 8
    for k in range(cols + 2):
        zoom = None
        if k >= 2:
            zoom = zoom_col(k - 2, random_col_cands(rng, True), ctx=(k - 2) % 4,
                            drop=int(rng.random() < 0.15), overrun=rng.randrange(2),
                            no_ref=int(rng.random() < 0.2))
        coarse = None
        if k < cols:
            coarse = coarse_col(k, random_col_cands(rng, False), ctx=k % 4,
                                double_talk=[rng.randrange(2) for _ in range(NUM_CH)],
                                drop=int(rng.random() < 0.1))
        st = None
        if zoom is not None:
            s0 = rng.choice([0, 1, rng.randrange(131041)])
            st = stats(s0=s0, s1=rng.randrange(63 * s0 + 1), start=rng.randrange(961),
                       no_ref=zoom["no_ref"])
        await tb.send_period(period(k % 2, NUM_CH, zoom=zoom, coarse=coarse), st)
    await tb.drain(200)
    report(dut, tb.check(cols + 2))


@cocotb.test()
async def random_periods(dut):
    """Random columns, gaps and contexts."""
    for run, seed in enumerate((101, 202)):
        rng = random.Random(seed)
        tb = Harness(dut, [dict(hist_start=rng.randrange(1024), ref_start=rng.randrange(16384),
                                walk=[rng.randrange(-32768, 32768) for _ in range(16)])
                           for _ in range(4)],
                     [[rng.randrange(-32768, 32768) for _ in range(NUM_CH)] for _ in range(4)])
        await tb.start(clock=(run == 0))
        for k in range(6):
            zoom = zoom_col(k, random_col_cands(rng, True, rng.random() < 0.3), ctx=k % 4,
                            no_ref=int(rng.random() < 0.2)) if k >= 2 else None
            coarse = coarse_col(k, random_col_cands(rng, False, rng.random() < 0.3),
                                ctx=(k + 2) % 4,
                                double_talk=[rng.randrange(2) for _ in range(NUM_CH)])
            st = None
            if zoom is not None:
                s0 = rng.choice([0, rng.randrange(1, 200), rng.randrange(131041)])
                st = stats(s0=s0, s1=rng.randrange(63 * s0 + 1), start=rng.randrange(961),
                           no_ref=zoom["no_ref"])
            await tb.send_period(period(k % 2, NUM_CH, zoom=zoom, coarse=coarse), st, rng,
                                 gap=0.3)
        await tb.drain(200)
        report(dut, tb.check(6))
        dut.i_rst_n.value = 0
        await tb.drain(3)


@cocotb.test()
async def throughput(dut):
    """A zoom column of four peaks and four listed echoes per channel keeps pace."""
    rng = random.Random(31)
    tb = Harness(dut)
    await tb.start()
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, random_col_cands(rng, False,
                                                                                 True))))
    await tb.drain(20)

    # unpaced, every item offered as soon as the last is taken
    first = tb.cycle
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(0, random_col_cands(rng, True, True))),
                         stats())
    await tb.drain(60)
    unpaced = tb.records[-1][2] - first
    stalls = tb.stalls

    # paced at one zoom job per 48 cycles, as the bank reader sends them
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(1, random_col_cands(rng, False,
                                                                                 True))))
    await tb.drain(20)
    tb.stalls = 0
    first = tb.cycle
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(1, random_col_cands(rng, True, True))),
                         stats(), pace=ZOOM_PAIRS)
    await tb.drain(60)
    paced = tb.records[-1][2] - first
    dut._log.info(f"zoom column, 128 echoes: {unpaced} cycles unpaced ({stalls} stall cycles), "
                  f"{paced} cycles at 48 per job ({tb.stalls} stall cycles)")
    faults = tb.check(4)
    if paced > NUM_CH * ZOOM_PAIRS + 100:
        faults.append(f"paced column took {paced} cycles")
    report(dut, faults)


@cocotb.test()
async def reset_midstream(dut):
    """Reset in the middle of a zoom column, then a clean run."""
    rng = random.Random(44)
    tb = Harness(dut)
    await tb.start()
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, random_col_cands(rng, False))))
    await tb.t0(stats())
    jobs = period(0, NUM_CH, zoom=zoom_col(0, random_col_cands(rng, True, True)))
    for job in jobs[:5]:
        await tb.send_job(job)
    dut.i_item_valid.value = 1
    dut.i_rst_n.value = 0
    faults = []
    for _ in range(3):
        await Timer(1, unit="ns")
        if int(dut.o_item_ready.value):
            faults.append("o_item_ready high in reset")
        await FallingEdge(dut.i_clk)
    dut.i_item_valid.value = 0
    dut.i_rst_n.value = 1
    # after reset the lists are empty and the queue holds nothing
    tb.ref = RangeRef(tb.ctxs, tb.offsets, NUM_CH)
    tb.records = []
    tb.done = []
    await tb.send_period(period(1, NUM_CH, coarse=coarse_col(1, random_col_cands(rng, False))))
    await tb.send_period(period(1, NUM_CH, zoom=zoom_col(1, random_col_cands(rng, True)),
                                coarse=coarse_col(2)), stats(s0=5, s1=77))
    await tb.send_period(period(0, NUM_CH, zoom=zoom_col(2, random_col_cands(rng, True))),
                         stats(s0=5, s1=77))
    await tb.drain()
    report(dut, faults + tb.check(3))


@cocotb.test()
async def short_dropped(dut):
    """Dropped zoom columns between kept ones keep the reference queue aligned."""
    rng = random.Random(57)
    tb = Harness(dut)
    await tb.start()
    await tb.send_period(period(0, NUM_CH, coarse=coarse_col(0, random_col_cands(rng, False))))
    await tb.send_period(period(1, NUM_CH, coarse=coarse_col(1, random_col_cands(rng, False))))
    for k in range(2, 8):
        drop = k % 2
        await tb.send_period(period(k % 2, NUM_CH,
                                    zoom=zoom_col(k - 2, random_col_cands(rng, True), drop=drop)),
                             stats(s0=rng.randrange(1, 5000), s1=0 if drop else None))
    await tb.drain()
    report(dut, tb.check(8))
