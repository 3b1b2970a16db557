# =============================================================================
# peak_tb.py : directed and random tests of bk_peak
# =============================================================================

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_model import Context, PileupOut, detect
from bk_model.records import Echo, Header, encode_echo, encode_header

NUM_CTX = 4
PAIRS = 384
BINS = 2 * PAIRS
RANGE_PAIR0 = 32

REC_START, REC_ECHO, REC_END, REC_END_DROP = range(4)
KIND_NAMES = {REC_START: "START", REC_ECHO: "ECHO", REC_END: "END", REC_END_DROP: "END_DROP"}
JOB_REF, JOB_COARSE, JOB_ZOOM = range(3)

# =============================================================================
# Packing of bk_pkg records, fields MSB first
# =============================================================================

CHAN_CFG_W = 31
CTX_TAIL = [
    ("shots_coarse", 12), ("shots_zoom", 12), ("columns", 7), ("g", 3),
    ("quantum", 4), ("hist_start", 10), ("dead_time", 10), ("ref_start", 14),
    ("ref_min", 12), ("ref_enable", 1), ("pre_len_log2", 3), ("guard", 6),
    ("live_floor", 12), ("k", 8), ("radius", 4),
]
CTX_W = 32 * CHAN_CFG_W + sum(w for _, w in CTX_TAIL)
JOB = [("kind", 2), ("ch", 5), ("ctx", 2), ("drop", 1), ("no_ref", 1),
       ("overrun", 1), ("col_first", 1), ("col_last", 1), ("col_addr", 6),
       ("col_seq", 16)]
BEAT = [("job", sum(w for _, w in JOB)), ("pair", 9), ("lambda1", 16), ("lambda0", 16),
        ("live1", 12), ("live0", 12), ("nodata", 2), ("sat", 2), ("amb", 22), ("last", 1)]


def pack(fields, values):
    word = 0
    for name, w in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << w), f"{name}={value}"
        word = (word << w) | value
    return word


def pack_ctx_array(ctxs):
    word = 0
    for ctx in reversed(ctxs):
        tail = {name: int(getattr(ctx, name)) for name, _ in CTX_TAIL}
        word = (word << CTX_W) | pack(CTX_TAIL, tail)
    return word


# =============================================================================
# Jobs
# =============================================================================

class Job:
    """One coarse job: the pile-up output of one channel and its descriptor."""

    def __init__(self, ch, ctx, ctx_index, amb, lam, live, nodata, sat, **desc):
        self.ch = ch
        self.ctx = ctx
        self.ctx_index = ctx_index
        self.amb = amb
        self.lam = lam
        self.live = live
        self.nodata = nodata
        self.sat = sat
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
        # the ambient sum is valid from the first range pair only
        amb = self.amb if pair >= RANGE_PAIR0 else self.junk.randrange(1 << 22)
        return pack(BEAT, {
            "job": job, "pair": pair,
            "lambda1": self.lam[odd] & 0xFFFF, "lambda0": self.lam[even] & 0xFFFF,
            "live1": self.live[odd], "live0": self.live[even],
            "nodata": (self.nodata[odd] << 1) | self.nodata[even],
            "sat": (self.sat[odd] << 1) | self.sat[even],
            "amb": amb, "last": int(pair == PAIRS - 1)})

    def expected(self):
        """Echo beats of this job from the reference model."""
        if self.drop or self.kind != JOB_COARSE:
            return []
        out = PileupOut(
            lambda_q=np.array(self.lam, dtype=np.int64),
            live=np.array(self.live, dtype=np.int64),
            nodata=np.array(self.nodata, dtype=bool),
            sat=np.array(self.sat, dtype=bool),
            live_raw=np.array(self.live, dtype=np.int64))
        beats = []
        for index, echo in enumerate(detect(self.ctx, self.ch, out, self.amb)):
            beats.append((REC_ECHO, encode_echo(Echo(
                channel=self.ch, index=index, range=echo.range, intensity=echo.intensity,
                confidence=echo.confidence, saturated=echo.saturated,
                coarse_only=True, no_ref=bool(self.no_ref), double_talk=False))))
        return beats


def flat_job(ch, ctx, ctx_index, base=100, amb=None, live=128, **desc):
    lam = [base] * BINS
    amb = ctx.pre_len * base if amb is None else amb
    return Job(ch, ctx, ctx_index, amb, lam, [live] * BINS, [0] * BINS, [0] * BINS, **desc)


def add_bump(job, range_bin, height, width=1):
    centre = 64 + range_bin
    for offset in range(-width, width + 1):
        index = centre + offset
        if 64 <= index < BINS:
            job.lam[index] += height // (1 + abs(offset))


def random_job(rng, ch, ctx, ctx_index, **desc):
    base = rng.choice([0, 20, 150, 400, rng.randrange(0, 2000)])
    lam = [max(-32768, min(32767, base + int(rng.gauss(0, 1 + base // 8)))) for _ in range(BINS)]
    amb = max(0, ctx.pre_len * base + rng.randrange(-50, 50))
    amb = min(amb, (1 << 22) - 1)
    live = [rng.choice([ctx.shots_coarse, rng.randrange(0, 4096)]) for _ in range(BINS)]
    nodata = [int(rng.random() < 0.03) for _ in range(BINS)]
    sat = [int(rng.random() < 0.02) for _ in range(BINS)]
    job = Job(ch, ctx, ctx_index, amb, lam, live, nodata, sat, **desc)
    for _ in range(rng.randrange(0, 8)):
        add_bump(job, rng.randrange(704), rng.choice([50, 300, 2000, 12000]), rng.randrange(0, 3))
    for i in range(BINS):
        job.lam[i] = max(-32768, min(32767, job.lam[i]))
    if rng.random() < 0.2:
        # plateau of equal values, ties are resolved by bin
        start = 64 + rng.randrange(600)
        for i in range(start, start + rng.randrange(2, 30)):
            job.lam[i] = base + 500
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
        dut.i_ctx.value = pack_ctx_array(self.ctxs)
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


def make_ctx(k=0x50, radius=2, pre_len_log2=6, shots=128):
    ctx = Context()
    ctx.k = k
    ctx.radius = radius
    ctx.pre_len_log2 = pre_len_log2
    ctx.shots_coarse = shots
    return ctx


def report(dut, faults):
    for fault in faults[:30]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def single_peak(dut):
    """One echo in one channel, with values worked out by hand."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    job = flat_job(5, ctxs[0], 0, base=100, live=128)
    add_bump(job, 300, 2000)
    jobs = column([job], col_addr=3, col_seq=9, no_ref=1)
    await h.send(jobs)
    await h.drain()

    faults = h.compare(jobs)
    # v = 64 * 2100 - 6400 = 128000, intensity = 128 * 128000 >> 17 = 125,
    # confidence: c^2 * 6400 * 64 * 2048 <= 128 * 128000^2 holds up to c = 50,
    # with equality at 50
    word = encode_echo(Echo(channel=5, index=0, range=300 * 256 + 128, intensity=125,
                            confidence=50, no_ref=True))
    if (REC_ECHO, word) not in h.records:
        faults.append("worked example echo missing")
    report(dut, faults)


@cocotb.test()
async def echoes_one_bin_apart(dut):
    """Neighbouring echoes under radius 1 and 3."""
    ctxs = [make_ctx(radius=1), make_ctx(radius=3), make_ctx(), make_ctx()]
    h = Harness(dut, ctxs)
    await h.start()
    jobs = []
    for ctx_index in (0, 1):
        job = flat_job(ctx_index, ctxs[ctx_index], ctx_index, base=50)
        for r, height in ((100, 900), (102, 800), (200, 700), (201, 700), (400, 600), (403, 650)):
            job.lam[64 + r] += height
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
        job = flat_job(ctx_index, ctxs[ctx_index], ctx_index, base=30)
        for r in (50, 90, 130, 170, 210, 250):
            job.lam[64 + r] += 1000
        for r in range(400, 420):
            job.lam[64 + r] += 1000
        job.nodata[64 + 600] = 1
        job.lam[64 + 601] += 1000
        job.lam[64 + 599] += 1000
        jobs.append(job)
    jobs.append(flat_job(3, ctxs[0], 0, base=200))
    jobs = column(jobs, col_addr=4, col_seq=5)
    await h.send(jobs)
    await h.drain()
    report(dut, h.compare(jobs))


@cocotb.test()
async def no_ambient_and_saturation(dut):
    """Zero ambient gives confidence 255, large N and v give the largest intensity."""
    ctxs = [make_ctx(shots=4095, k=0xFF), make_ctx(pre_len_log2=0, k=0x10), make_ctx(), make_ctx()]
    h = Harness(dut, ctxs)
    await h.start()
    job = flat_job(7, ctxs[0], 0, base=0, amb=0, live=4095)
    add_bump(job, 10, 32767)
    add_bump(job, 700, 200)
    job.sat[64 + 10] = 1
    job2 = flat_job(8, ctxs[1], 1, base=300, live=4095)
    add_bump(job2, 20, 32000)
    job2.lam[64 + 703] = 32767
    job2.sat[64 + 703] = 1
    jobs = column([job, job2], col_addr=63, col_seq=0xFFFF, overrun=1)
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    echoes = [data for kind, data in h.records if kind == REC_ECHO]
    # N * v stays below 65536 << (pre_len_log2 + 11) for every legal N and
    # lambda, so the clamp cannot be reached; the largest values are checked
    if not any(((data >> 16) & 0xFFFF) >= 63000 for data in echoes):
        faults.append("no intensity near the top of the range seen")
    if not any(((data >> 8) & 0xFF) == 255 for data in echoes):
        faults.append("no confidence of 255 seen")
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
    dut._log.info(f"start-of-column waits {h.first_stalls}, "
                  f"echo records {sum(1 for k, _ in h.records if k == REC_ECHO)}")
    report(dut, faults)


@cocotb.test()
async def random_jobs(dut):
    """Random contexts, data and input gaps against the model."""
    rng = random.Random(20261220)
    ctxs = [make_ctx(k=rng.randrange(256), radius=rng.randrange(1, 16),
                     pre_len_log2=rng.randrange(7), shots=rng.randrange(1, 4096))
            for _ in range(NUM_CTX)]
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
    dut._log.info(f"echo records {sum(1 for k, _ in h.records if k == REC_ECHO)}")
    report(dut, faults)


@cocotb.test()
async def reset_midstream(dut):
    """Reset in mid-job, then a column that starts in the first cycle after it."""
    ctxs = [make_ctx() for _ in range(NUM_CTX)]
    h = Harness(dut, ctxs)
    await h.start()
    rng = random.Random(5)
    first = column([random_job(rng, 1, ctxs[0], 0)], 1, 1)
    add_bump(first[0], 50, 5000)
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
    add_bump(jobs[0], 100, 5000)
    await h.send(jobs)
    await h.drain()
    faults += h.compare(jobs)
    report(dut, faults)


@cocotb.test()
async def random_dense(dut):
    """Many peaks per job, every radius, no input gaps."""
    rng = random.Random(77)
    ctxs = [make_ctx(k=rng.randrange(0, 64), radius=r, pre_len_log2=rng.randrange(7),
                     shots=rng.randrange(1, 4096)) for r in (1, 5, 9, 15)]
    h = Harness(dut, ctxs)
    await h.start()
    jobs = []
    crowded = 0
    for col in range(6):
        picks = sorted(rng.sample(range(32), rng.randrange(2, 6)))
        col_jobs = []
        for i, ch in enumerate(picks):
            ctx_index = rng.randrange(NUM_CTX)
            job = random_job(rng, ch, ctxs[ctx_index], ctx_index)
            for _ in range(rng.randrange(5, 25)):
                add_bump(job, rng.randrange(704), rng.choice([400, 800, 1600]), rng.randrange(0, 2))
            for index in range(BINS):
                job.lam[index] = max(-32768, min(32767, job.lam[index]))
            col_jobs.append(job)
            crowded += int(len(job.expected()) == 4)
        jobs += column(col_jobs, col_addr=col, col_seq=col)
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    if h.stalls:
        faults.append(f"{h.stalls} stall cycles inside columns")
    dut._log.info(f"jobs with four echoes {crowded}, "
                  f"echo records {sum(1 for k, _ in h.records if k == REC_ECHO)}")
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
        add_bump(job, rng.randrange(704), 4000)
    jobs = column(jobs, col_addr=12, col_seq=13)
    jobs[1].kind = JOB_ZOOM
    await h.send(jobs)
    await h.drain()
    faults = h.compare(jobs)
    if any(((data >> 57) & 0x1F) == 1 for kind, data in h.records if kind == REC_ECHO):
        faults.append("echo written for the zoom job")
    report(dut, faults)
