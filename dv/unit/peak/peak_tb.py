# =============================================================================
# peak_tb.py : directed and random tests of bk_peak
# =============================================================================

import math
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_layout import JOB, JOB_W, ctx_array, ctx_word, pack
from bk_model import Context, Filtered, detect_filtered, tap_max, template_energy
from bk_model.records import Echo, Header, encode_echo, encode_header

NUM_CTX = 4
PAIRS = 352
BINS = 2 * PAIRS
MF_MAX = (1 << 23) - 1
MF_MIN = -(1 << 23)

REC_START, REC_ECHO, REC_END, REC_END_DROP = range(4)
KIND_NAMES = {REC_START: "START", REC_ECHO: "ECHO", REC_END: "END", REC_END_DROP: "END_DROP"}
JOB_REF, JOB_COARSE, JOB_ZOOM = range(3)

# mf_beat_t, fields MSB first
BEAT = [("job", JOB_W), ("pair", 9), ("mf1", 24), ("mf0", 24), ("base1", 16), ("base0", 16),
        ("live1", 12), ("live0", 12), ("nodata", 2), ("sat", 2), ("energy", 21),
        ("tap_max", 16), ("double_talk", 1), ("last", 1)]

SINGLE_TAP = (0,) * 7 + (0x4000,) + (0,) * 8
DEFAULT_TAPS = (0,) * 6 + (0x2000, 0x4000, 0x2000) + (0,) * 7


# =============================================================================
# Jobs
# =============================================================================

class Job:
    """One coarse job: the matched-filter output of one channel and its descriptor."""

    def __init__(self, ch, ctx, ctx_index, mf, base, live, nodata, sat, taps=DEFAULT_TAPS,
                 double_talk=0, **desc):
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
        self.kind = desc.get("kind", JOB_COARSE)
        self.drop = desc.get("drop", 0)
        self.no_ref = desc.get("no_ref", 0)
        self.overrun = desc.get("overrun", 0)
        self.col_first = desc.get("col_first", 0)
        self.col_last = desc.get("col_last", 0)
        self.col_addr = desc.get("col_addr", 0)
        self.col_seq = desc.get("col_seq", 0)
        self.junk = random.Random(ch * 7919 + self.col_seq)

    def beat(self, pair):
        job = pack(JOB, {
            "kind": self.kind, "ch": self.ch, "ctx": self.ctx_index, "drop": self.drop,
            "no_ref": self.no_ref, "overrun": self.overrun, "col_first": self.col_first,
            "col_last": self.col_last, "col_addr": self.col_addr, "col_seq": self.col_seq})
        even, odd = 2 * pair, 2 * pair + 1
        last = pair == PAIRS - 1
        # only the last beat's double-talk flag counts
        double_talk = self.double_talk if last else self.junk.randrange(2)
        return pack(BEAT, {
            "job": job, "pair": pair,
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

    def expected(self):
        """Echo beats of this job from the reference model."""
        if self.drop or self.kind != JOB_COARSE:
            return []
        beats = []
        for index, echo in enumerate(detect_filtered(self.ctx, self.filtered())):
            beats.append((REC_ECHO, encode_echo(Echo(
                channel=self.ch, index=index, range=echo.range, intensity=echo.intensity,
                confidence=echo.confidence, saturated=echo.saturated,
                coarse_only=True, no_ref=bool(self.no_ref),
                double_talk=echo.double_talk))))
        return beats


def flat_job(ch, ctx, ctx_index, level=0, base=100, live=128, **desc):
    return Job(ch, ctx, ctx_index, [level] * BINS, [base] * BINS, [live] * BINS,
               [0] * BINS, [0] * BINS, **desc)


def add_bump(job, range_bin, height, width=1):
    for offset in range(-width, width + 1):
        index = range_bin + offset
        if 0 <= index < BINS:
            job.mf[index] = clamp_mf(job.mf[index] + height // (1 + abs(offset)))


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


def random_job(rng, ch, ctx, ctx_index, **desc):
    level = rng.choice([0, 20, 150, 400, rng.randrange(0, 2000)])
    spread = 1 + level // 4
    mf = [clamp_mf(int(rng.gauss(0, spread))) for _ in range(BINS)]
    base = [rng.choice([0, level, rng.randrange(0, 65536), rng.randrange(0, 300)])
            for _ in range(BINS)]
    live = [rng.choice([ctx.shots_coarse, rng.randrange(1, 4096), 4095]) for _ in range(BINS)]
    nodata = [int(rng.random() < 0.03) for _ in range(BINS)]
    sat = [int(rng.random() < 0.02) for _ in range(BINS)]
    job = Job(ch, ctx, ctx_index, mf, base, live, nodata, sat, taps=random_taps(rng),
              double_talk=rng.randrange(2), **desc)
    for _ in range(rng.randrange(0, 8)):
        add_bump(job, rng.randrange(BINS), rng.choice([50, 300, 2000, 12000, 200000]),
                 rng.randrange(0, 3))
    if rng.random() < 0.2:
        # plateau of equal values, ties are resolved by bin
        start = rng.randrange(BINS - 30)
        for i in range(start, start + rng.randrange(2, 30)):
            job.mf[i] = level + 500
    return job


def column(jobs, col_addr, col_seq, overrun=0, no_ref=0, drop=0):
    """Marks a list of jobs as one column and returns them."""
    for index, job in enumerate(jobs):
        job.col_first = int(index == 0)
        job.col_last = int(index == len(jobs) - 1)
        job.col_addr = col_addr
        job.col_seq = col_seq
        job.overrun = overrun
        job.no_ref = no_ref
        job.drop = drop
    return jobs


def expected_records(jobs):
    records = []
    for job in jobs:
        if job.kind == JOB_COARSE and job.col_first:
            records.append((REC_START, encode_header(Header(
                column=job.col_addr, count=0, sequence=job.col_seq,
                overrun=bool(job.overrun), no_ref=bool(job.no_ref)))))
        records += job.expected()
        if job.kind == JOB_COARSE and job.col_last:
            records.append((REC_END_DROP if job.drop else REC_END, 0))
    return records


# =============================================================================
# Harness
# =============================================================================

class Harness:
    def __init__(self, dut, ctxs):
        self.dut = dut
        self.ctxs = ctxs
        self.records = []
        self.cycle = 0
        self.stalls = 0
        self.first_stalls = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_valid.value = 0
        dut.i_beat.value = 0
        dut.i_ctx.value = ctx_array([ctx_word(shots_coarse=ctx.shots_coarse, k=ctx.k,
                                              radius=ctx.radius) for ctx in self.ctxs])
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
            if int(dut.i_rst_n.value) and int(dut.o_rec_valid.value):
                self.records.append((int(dut.o_rec_kind.value), int(dut.o_rec_data.value)))

    async def send(self, jobs, rng=None, gap=0.0):
        """Drives the beats of the jobs in order, with random idle cycles."""
        dut = self.dut
        for job in jobs:
            for pair in range(PAIRS):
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
                    if pair == 0 and job.col_first:
                        self.first_stalls += 1
                    else:
                        self.stalls += 1
        dut.i_valid.value = 0

    async def drain(self, cycles=200):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    def compare(self, jobs):
        want = expected_records(jobs)
        faults = []
        for index in range(max(len(want), len(self.records))):
            got = self.records[index] if index < len(self.records) else None
            exp = want[index] if index < len(want) else None
            if got != exp:
                faults.append(f"record {index}: got {describe(got)}, expected {describe(exp)}")
        return faults


def describe(record):
    if record is None:
        return "nothing"
    kind, data = record
    return f"{KIND_NAMES[kind]} {data:016x}"


def make_ctx(k=0x50, radius=2, shots=128):
    ctx = Context()
    ctx.k = k
    ctx.radius = radius
    ctx.shots_coarse = shots
    return ctx


def echo_count(records):
    return sum(1 for kind, _ in records if kind == REC_ECHO)


def report(dut, faults):
    for fault in faults[:30]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def worked_example(dut):
    """Threshold and confidence boundaries with values worked out by hand."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    # Single tap: S2 = 16384, T = 16384, kq = 80, so Mg = 6400 * 16384 >> 13
    # = 12800. With L = 128 and F = 200, M = 25600 - 12800 = 12800 and
    # M^2 * 2^11 = 625 * 2^29, while c^2 * S2 * b * L = c^2 * b * 2^21.
    job = flat_job(5, ctxs[0], 0, level=0, base=16, live=128, taps=SINGLE_TAP)
    # b = 16: c^2 * 16 <= 160000 up to c = 100, equality at 100
    job.mf[300] = 200
    # b = 25: kq^2 * 25 = 160000 equals the left side, so no echo
    job.mf[500] = 200
    job.base[500] = 25
    # b = 24: passes, c^2 * 24 <= 160000 up to c = 81
    job.mf[600] = 200
    job.base[600] = 24
    # F = 100 gives M = 0, so no echo
    job.mf[100] = 100
    jobs = column([job], col_addr=3, col_seq=9, no_ref=1)
    await h.send(jobs)
    await h.drain()

    faults = h.compare(jobs)
    # intensity = 128 * 200 >> 11 = 12
    want = [encode_echo(Echo(channel=5, index=0, range=300 * 256 + 128, intensity=12,
                             confidence=100, no_ref=True)),
            encode_echo(Echo(channel=5, index=1, range=600 * 256 + 128, intensity=12,
                             confidence=81, no_ref=True))]
    got = [data for kind, data in h.records if kind == REC_ECHO]
    if got != want:
        faults.append(f"worked example: got {[hex(w) for w in got]}, "
                      f"expected {[hex(w) for w in want]}")
    report(dut, faults)


@cocotb.test()
async def threshold_boundary(dut):
    """Isolated peaks one step below, at and above the threshold and confidence edges."""
    rng = random.Random(4242)
    ctxs = [make_ctx(k=rng.randrange(1, 256), radius=1, shots=rng.randrange(1, 4096))
            for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    jobs = []
    tried = 0
    for number in range(24):
        ctx_index = number % NUM_CTX
        ctx = ctxs[ctx_index]
        job = flat_job(number % 32, ctx, ctx_index, level=0, taps=random_taps(rng))
        energy, tmag = job.energy, job.tap_max
        margin = (ctx.k * ctx.k * tmag) >> 13
        # four peaks per job, so that every decision shows in the records
        for centre in rng.sample(range(2, BINS - 2, 8), 4):
            live = rng.choice([1, 7, 128, rng.randrange(1, 4096), 4095])
            base = rng.choice([1, rng.randrange(1, 65536), 65535])
            c = rng.choice([ctx.k, ctx.k, rng.randrange(256)])
            # M with M^2 * 2^11 near c^2 * S2 * b * L, then F from M
            m = math.isqrt((c * c * energy * base * live) >> 11)
            f = (m + margin) // live + rng.choice([-1, 0, 0, 1])
            job.mf[centre] = clamp_mf(max(f, 1))
            job.live[centre] = live
            job.base[centre] = base
            tried += 1
        jobs.append(job)
    for col in range(0, len(jobs), 4):
        column(jobs[col:col + 4], col_addr=col, col_seq=col)
    await h.send(jobs)
    await h.drain(400)
    faults = h.compare(jobs)
    passed = sum(len(job.expected()) for job in jobs)
    dut._log.info(f"{passed} of {tried} boundary peaks pass in the model, "
                  f"echo records {echo_count(h.records)}")
    if not 0 < passed < tried:
        faults.append("boundary peaks all pass or all fail")
    report(dut, faults)


@cocotb.test()
async def echoes_one_bin_apart(dut):
    """Neighbouring echoes under radius 1 and 3."""
    ctxs = [make_ctx(radius=1), make_ctx(radius=3), make_ctx(), make_ctx()]
    h = Harness(dut, ctxs)
    await h.start()
    jobs = []
    for ctx_index in (0, 1):
        job = flat_job(ctx_index, ctxs[ctx_index], ctx_index, level=50)
        for r, height in ((100, 900), (102, 800), (200, 700), (201, 700), (400, 600),
                          (403, 650)):
            job.mf[r] += height
        jobs.append(job)
    jobs = column(jobs, col_addr=1, col_seq=2)
    await h.send(jobs)
    await h.drain()
    report(dut, h.compare(jobs))


@cocotb.test()
async def ties_and_plateaus(dut):
    """Equal values: the lower bin wins, and only four are kept."""
    ctxs = [make_ctx(radius=2), make_ctx(radius=15), make_ctx(radius=1), make_ctx()]
    h = Harness(dut, ctxs)
    await h.start()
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
    await h.send(jobs)
    await h.drain()
    report(dut, h.compare(jobs))


@cocotb.test()
async def wide_values(dut):
    """Largest F, N, kq, S2 and b: intensity clamp, M of 2^31 and more, b = 0."""
    ctxs = [make_ctx(shots=4095, k=0xFF), make_ctx(k=0x10, shots=4095), make_ctx(), make_ctx()]
    h = Harness(dut, ctxs)
    await h.start()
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
    job3.mf[400] = MF_MAX
    job3.mf[401] = MF_MIN
    jobs = column([job, job2, job3], col_addr=63, col_seq=0xFFFF, overrun=1)
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    echoes = [data for kind, data in h.records if kind == REC_ECHO]
    if not any(((data >> 16) & 0xFFFF) == 0xFFFF for data in echoes):
        faults.append("no clamped intensity seen")
    if not any(((data >> 8) & 0xFF) == 255 for data in echoes):
        faults.append("no confidence of 255 seen")
    report(dut, faults)


@cocotb.test()
async def double_talk_flag(dut):
    """The double-talk flag comes from the last beat of the job."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    jobs = []
    for ch, flag in enumerate((1, 0, 1)):
        job = flat_job(ch, ctxs[0], 0, level=0, double_talk=flag)
        add_bump(job, 100 + 50 * ch, 20000)
        jobs.append(job)
    jobs = column(jobs, col_addr=2, col_seq=3)
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    flags = [(data >> 54) & 1 for kind, data in h.records if kind == REC_ECHO]
    if flags != [1, 0, 1]:
        faults.append(f"double-talk flags {flags}")
    report(dut, faults)


@cocotb.test()
async def dropped_column(dut):
    """A dropped column gives a start record and END_DROP only."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    rng = random.Random(11)
    jobs = column([random_job(rng, ch, ctxs[0], 0) for ch in range(3)], 6, 7, drop=1)
    jobs += column([random_job(rng, ch, ctxs[0], 0) for ch in range(2)], 7, 8)
    await h.send(jobs)
    await h.drain()
    report(dut, h.compare(jobs))


@cocotb.test()
async def back_to_back_columns(dut):
    """Columns without a gap: the next start waits, jobs never stall."""
    ctxs = [make_ctx(radius=r) for r in (1, 2, 4, 15)]
    h = Harness(dut, ctxs)
    await h.start()
    rng = random.Random(3)
    jobs = []
    for col in range(3):
        jobs += column([random_job(rng, ch, ctxs[ch % 4], ch % 4) for ch in range(4)],
                       col_addr=col, col_seq=100 + col)
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    if h.stalls:
        faults.append(f"{h.stalls} stall cycles inside columns")
    dut._log.info(f"start-of-column waits {h.first_stalls}, echo records {echo_count(h.records)}")
    report(dut, faults)


@cocotb.test()
async def random_jobs(dut):
    """Random contexts, templates, data and input gaps against the model."""
    rng = random.Random(20261220)
    ctxs = [make_ctx(k=rng.randrange(256), radius=rng.randrange(1, 16),
                     shots=rng.randrange(1, 4096)) for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    jobs = []
    for col in range(4):
        count = rng.randrange(1, 6)
        picks = sorted(rng.sample(range(32), count))
        jobs += column([random_job(rng, ch, ctxs[i % 4], i % 4) for i, ch in enumerate(picks)],
                       col_addr=rng.randrange(64), col_seq=col, no_ref=rng.randrange(2),
                       overrun=rng.randrange(2))
    await h.send(jobs, rng=rng, gap=0.2)
    await h.drain()
    faults = h.compare(jobs)
    dut._log.info(f"echo records {echo_count(h.records)}")
    report(dut, faults)


@cocotb.test()
async def reset_midstream(dut):
    """Reset in mid-job, then a column that starts in the first cycle after it."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    rng = random.Random(5)
    first = column([random_job(rng, 1, ctxs[0], 0)], 1, 1)
    add_bump(first[0], 50, 50000)
    driver = cocotb.start_soon(h.send(first))
    for _ in range(150):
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
    h.records.clear()
    dut.i_rst_n.value = 1
    jobs = column([random_job(rng, ch, ctxs[0], 0) for ch in (2, 3)], 2, 2)
    add_bump(jobs[0], 100, 50000)
    await h.send(jobs)
    await h.drain()
    faults += h.compare(jobs)
    report(dut, faults)


@cocotb.test()
async def random_dense(dut):
    """Many peaks per job, every radius, no input gaps."""
    rng = random.Random(77)
    ctxs = [make_ctx(k=rng.randrange(0, 64), radius=r, shots=rng.randrange(1, 4096))
            for r in (1, 5, 9, 15)]
    h = Harness(dut, ctxs)
    await h.start()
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
            crowded += int(len(job.expected()) == 4)
        jobs += column(col_jobs, col_addr=col, col_seq=col)
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    if h.stalls:
        faults.append(f"{h.stalls} stall cycles inside columns")
    if crowded == 0:
        faults.append("no job kept four echoes")
    dut._log.info(f"jobs with four echoes {crowded}, echo records {echo_count(h.records)}")
    report(dut, faults)


@cocotb.test()
async def other_job_kinds(dut):
    """Beats of a job that is not a coarse job are taken and ignored."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    rng = random.Random(9)
    jobs = [random_job(rng, ch, ctxs[0], 0) for ch in range(3)]
    for job in jobs:
        add_bump(job, rng.randrange(BINS), 40000)
    jobs = column(jobs, col_addr=12, col_seq=13)
    jobs[1].kind = JOB_ZOOM
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    if any(((data >> 57) & 0x1F) == 1 for kind, data in h.records if kind == REC_ECHO):
        faults.append("echo written for the zoom job")
    report(dut, faults)
