# =============================================================================
# mfilt_tb.py : tests of the matched filter on the shared MAC array
# =============================================================================

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from bk_layout import JOB, JOB_W, ctx_array, ctx_word, pack, unpack
from bk_model import Context
from bk_model.peak import correlate, matched_filter, tap_max, template_energy
from bk_model.stream import Residual
from mac_model import Beat, MacModel, pack_ctl, pack_lanes, unpack_lanes, ACC_W, SUM_W

LANES   = int(os.environ.get("BK_MAC_LANES", "32"))
MAC_LAT = int(os.environ.get("BK_MAC_LAT", "5"))
BEATS   = 32 // LANES
PAIRS   = 352
ZOOM_PAIRS = 48
ZOOM_BINS = 32
NUM_CTX = 4

JOB_REF, JOB_COARSE, JOB_ZOOM = range(3)

XT_BEAT = [("job", JOB_W), ("pair", 9), ("resid1", 16), ("resid0", 16), ("base1", 16),
           ("base0", 16), ("live1", 12), ("live0", 12), ("nodata", 2), ("sat", 2),
           ("double_talk", 1), ("last", 1)]
MF_BEAT = [("job", JOB_W), ("pair", 9), ("mf1", 24), ("mf0", 24), ("base1", 16), ("base0", 16),
           ("live1", 12), ("live0", 12), ("nodata", 2), ("sat", 2), ("energy", 21),
           ("tap_max", 16), ("double_talk", 1), ("last", 1)]


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


# =============================================================================
# Jobs
# =============================================================================

class Job:
    """One job of residual pairs and its expected filtered pairs.

    A coarse job has 352 pairs. A zoom job has 48, three windows of 16 pairs
    that are filtered each on its own.
    """

    def __init__(self, rng, serial, ctx_slot, templates, kind=JOB_COARSE, style="random"):
        self.serial = serial
        self.kind = kind
        self.ctx_slot = ctx_slot
        self.pairs = ZOOM_PAIRS if kind == JOB_ZOOM else PAIRS
        self.job = pack(JOB, {"kind": kind, "ch": serial % 32, "ctx": ctx_slot,
                              "bank": serial % 2, "col_seq": serial, "col_addr": serial % 64})
        bins = 2 * self.pairs
        if style == "edges":
            # large values at every window edge, small ones inside
            resid = [rng.randrange(-50, 50) for _ in range(bins)]
            for start in range(0, bins, ZOOM_BINS):
                for offset in (0, 1, ZOOM_BINS - 2, ZOOM_BINS - 1):
                    resid[start + offset] = rng.choice([-32768, 32767, rng.randrange(-32768, 32768)])
        elif style == "extreme":
            resid = rng.choice([[-32768] * bins, [32767] * bins,
                                [(-32768, 32767)[i % 2] for i in range(bins)]])
        elif style == "sparse":
            resid = [0] * bins
            for _ in range(6):
                resid[rng.randrange(bins)] = rng.randrange(-32768, 32768)
        else:
            resid = [rng.randrange(-32768, 32768) if rng.random() < 0.3
                     else rng.randrange(-600, 3000) for _ in range(bins)]
        self.residual = Residual(
            resid=np.array(resid, dtype=np.int64),
            base=np.array([rng.randrange(65536) for _ in range(bins)], dtype=np.int64),
            live=np.array([rng.randrange(4096) for _ in range(bins)], dtype=np.int64),
            nodata=np.array([rng.random() < 0.05 for _ in range(bins)], dtype=bool),
            sat=np.array([rng.random() < 0.05 for _ in range(bins)], dtype=bool),
            double_talk=rng.random() < 0.5)
        taps = templates[ctx_slot][1 if kind == JOB_ZOOM else 0]
        if kind == JOB_ZOOM:
            self.filtered = zoom_filter(taps, self.residual)
        else:
            self.filtered = matched_filter(Context().copy(tmpl_coarse=tuple(taps)), self.residual)

    def beat(self, pair):
        r = self.residual
        even, odd = 2 * pair, 2 * pair + 1
        return pack(XT_BEAT, {
            "job": self.job, "pair": pair,
            "resid1": int(r.resid[odd]) & 0xFFFF, "resid0": int(r.resid[even]) & 0xFFFF,
            "base1": int(r.base[odd]), "base0": int(r.base[even]),
            "live1": int(r.live[odd]), "live0": int(r.live[even]),
            "nodata": (int(r.nodata[odd]) << 1) | int(r.nodata[even]),
            "sat": (int(r.sat[odd]) << 1) | int(r.sat[even]),
            "double_talk": int(r.double_talk), "last": int(pair == self.pairs - 1)})

    def expected(self, pair):
        want = self.filtered.pair(pair)
        return {"job": self.job, "pair": pair, "mf0": want["mf"][0], "mf1": want["mf"][1],
                "base0": want["base"][0], "base1": want["base"][1],
                "live0": want["live"][0], "live1": want["live"][1],
                "nodata": (int(want["nodata"][1]) << 1) | int(want["nodata"][0]),
                "sat": (int(want["sat"][1]) << 1) | int(want["sat"][0]),
                "energy": want["energy"], "tap_max": want["tap_max"],
                "double_talk": int(want["double_talk"]),
                "last": int(pair == self.pairs - 1)}


def zoom_filter(taps, residual):
    """Zoom filter output: each 32-bin window correlated alone, e zero outside it."""
    e = np.asarray(residual.resid, dtype=np.int64)
    mf = np.concatenate([correlate(e[start:start + ZOOM_BINS], taps)
                         for start in range(0, len(e), ZOOM_BINS)])
    filtered = matched_filter(Context().copy(tmpl_coarse=tuple(taps)), residual)
    filtered.mf = mf
    filtered.energy = template_energy(taps)
    filtered.tap_max = tap_max(taps)
    return filtered


def random_templates(rng):
    """Coarse and zoom templates of every context slot, the reset ones in slot 0."""
    reset_coarse = [0] * 6 + [0x2000, 0x4000, 0x2000] + [0] * 7
    reset_zoom = [0] * 6 + [0x4000] * 4 + [0] * 6
    slots = [(reset_coarse, reset_zoom)]
    slots.append(([-32768] * 16, [32767] * 16))
    for _ in range(NUM_CTX - 2):
        slots.append(([rng.randrange(-32768, 32768) for _ in range(16)],
                      [rng.randrange(-8000, 8000) for _ in range(16)]))
    return slots


# =============================================================================
# Harness
# =============================================================================

class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.templates = random_templates(self.rng)
        self.cycle = 0
        self.faults = []
        self.outputs = []            # (cycle, fields)
        self.other = MacModel(LANES)
        self.other_due = []          # (cycle, Result)
        self.other_results = 0
        self.ready_level = 1.0
        self.accepted = []           # cycles of input pairs taken

    def fault(self, text):
        if len(self.faults) < 30:
            self.faults.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_valid.value = 0
        dut.i_beat.value = 0
        dut.i_ready.value = 1
        dut.i_other_valid.value = 0
        dut.i_other_ctl.value = 0
        dut.i_other_a.value = 0
        dut.i_other_b.value = 0
        words = [ctx_word(tmpl_coarse=coarse, tmpl_zoom=zoom) for coarse, zoom in self.templates]
        dut.i_ctx.value = ctx_array(words, view="mfilt")
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        """Output transfers and the second client's results, once per cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if not dut.i_rst_n.value:
                continue
            ready = int(self.rng.random() < self.ready_level)
            dut.i_ready.value = ready
            await Timer(1, unit="ns")
            if int(dut.o_valid.value) and ready:
                self.outputs.append((self.cycle, unpack(MF_BEAT, dut.o_beat.value.to_unsigned())))
            self.check_other()

    def check_other(self):
        dut = self.dut
        valid = dut.o_other_valid.value.to_unsigned()
        due = [item for item in self.other_due if item[0] == self.cycle]
        self.other_due = [item for item in self.other_due if item[0] > self.cycle]
        halves = {result.half: result for _, result in due}
        for half in range(2):
            if (valid >> half & 1) != (half in halves):
                self.fault(f"client 1 half {half}: o_valid {valid >> half & 1}, "
                           f"{'a' if half in halves else 'no'} result due")
        if halves:
            tag = dut.o_tag.value.to_unsigned()
            lanes = unpack_lanes(dut.o_lane.value.to_unsigned(), ACC_W, LANES)
            sums = unpack_lanes(dut.o_sum.value.to_unsigned(), SUM_W, 2)
            for half, result in halves.items():
                self.other_results += 1
                span = lanes[half * LANES // 2:(half + 1) * LANES // 2]
                if tag != result.tag or span != result.lanes or sums[half] != result.total:
                    self.fault(f"client 1 half {half} tag {result.tag:#x}: got tag {tag:#x} "
                               f"sum {sums[half]}, expected sum {result.total}")

    # -------------------------------------------------------------------------
    async def send(self, jobs, gap=0.0, start_pair=0):
        """Drive the pairs of the jobs in order with random idle cycles."""
        dut = self.dut
        for job in jobs:
            for pair in range(start_pair, job.pairs):
                while self.rng.random() < gap:
                    dut.i_valid.value = 0
                    await FallingEdge(dut.i_clk)
                dut.i_valid.value = 1
                dut.i_beat.value = job.beat(pair)
                while True:
                    ready = int(dut.o_ready.value)
                    await FallingEdge(dut.i_clk)
                    if ready:
                        self.accepted.append(self.cycle)
                        break
            start_pair = 0
        dut.i_valid.value = 0

    async def other_client(self, count, gap_max=40):
        """Sequences of client 1: one pair filter on half 0, single products on half 1."""
        dut = self.dut
        rng = self.rng
        for number in range(count):
            if getattr(self, "other_stop", False):
                break
            for _ in range(rng.randrange(0, gap_max)):
                await FallingEdge(dut.i_clk)
            length = rng.randrange(1, 17)
            for index in range(length):
                beat = Beat(first=(1 if index == 0 else 0) | 2,
                            last=(1 if index == length - 1 else 0) | 2,
                            tag=0x8000 | (number << 4) | index,
                            a=[rng.randrange(-32768, 32768) for _ in range(LANES)],
                            b=[rng.randrange(-32768, 32768) for _ in range(LANES)])
                dut.i_other_valid.value = 1
                dut.i_other_ctl.value = pack_ctl(beat.first, beat.last, beat.tag)
                dut.i_other_a.value = pack_lanes(beat.a, 16)
                dut.i_other_b.value = pack_lanes(beat.b, 16)
                while True:
                    # the monitor has counted this cycle once the settle time is over
                    await Timer(1, unit="ns")
                    issue = self.cycle
                    ready = int(dut.o_other_ready.value)
                    await FallingEdge(dut.i_clk)
                    if ready:
                        for result in self.other.step(beat):
                            self.other_due.append((issue + MAC_LAT, result))
                        break
            dut.i_other_valid.value = 0

    async def drain(self, cycles=3000):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    def compare(self, jobs):
        want = [job.expected(pair) for job in jobs for pair in range(job.pairs)]
        where = [(number, pair) for number, job in enumerate(jobs) for pair in range(job.pairs)]
        seen = [fields for _, fields in self.outputs]
        if len(seen) != len(want):
            self.fault(f"{len(seen)} output pairs, {len(want)} expected")
        for index, (got, exp) in enumerate(zip(seen, want)):
            got = dict(got)
            got["mf0"] = _signed(got["mf0"], 24)
            got["mf1"] = _signed(got["mf1"], 24)
            if got != exp:
                names = [name for name in exp if got.get(name) != exp[name]]
                self.fault(f"output {index} (job {where[index][0]} pair {where[index][1]}): "
                           + ", ".join(f"{n} {got.get(n)} expected {exp[n]}" for n in names))
                if len(self.faults) >= 30:
                    break


def report(h):
    assert not h.faults, "\n".join(h.faults)


def make_jobs(h, count, styles=("random",), zoom_every=0):
    jobs = []
    for serial in range(count):
        kind = JOB_ZOOM if zoom_every and serial % zoom_every == zoom_every - 1 else JOB_COARSE
        jobs.append(Job(h.rng, serial, serial % NUM_CTX, h.templates, kind=kind,
                        style=styles[serial % len(styles)]))
    return jobs


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def mfilt_jobs(dut):
    """Random jobs in every context slot, a zoom job, gaps and output backpressure."""
    h = Harness(dut, 31)
    await h.start()
    h.ready_level = 0.7
    jobs = make_jobs(h, 6, styles=("random", "sparse", "extreme"), zoom_every=4)
    await h.send(jobs, gap=0.2)
    await h.drain()
    h.compare(jobs)
    report(h)


@cocotb.test()
async def mfilt_back_to_back(dut):
    """Jobs with no gap and the output always ready: one pair every 32 / LANES cycles."""
    h = Harness(dut, 32)
    await h.start()
    jobs = make_jobs(h, 3)
    await h.send(jobs)
    await h.drain()
    h.compare(jobs)
    starts = [h.outputs[index * PAIRS][0] for index in range(len(jobs))
              if index * PAIRS < len(h.outputs)]
    spacing = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info("job starts %s, spacing %s, %d beats per pair", starts, spacing, BEATS)
    if any(space != 353 * BEATS for space in spacing):
        h.fault(f"jobs {spacing} cycles apart, {353 * BEATS} expected")
    report(h)


@cocotb.test()
async def mfilt_shared_array(dut):
    """The canceller's client takes the array between pairs; both streams stay exact."""
    h = Harness(dut, 33)
    await h.start()
    h.ready_level = 0.9
    jobs = make_jobs(h, 4)
    other = cocotb.start_soon(h.other_client(60))
    await h.send(jobs, gap=0.05)
    await other
    await h.drain()
    h.compare(jobs)
    if h.other_results < 60:
        h.fault(f"only {h.other_results} results of client 1 compared")
    report(h)


@cocotb.test()
async def mfilt_dense_sharing(dut):
    """Client 1 holds the array nearly always, so the energy sequence of a job
    waits for its grant and the filter runs in the gaps."""
    h = Harness(dut, 35)
    await h.start()
    jobs = make_jobs(h, 3)
    other = cocotb.start_soon(h.other_client(100000, gap_max=3))
    await h.send(jobs)

    # client 1 ends after its current sequence, so the array is not left locked
    h.other_stop = True
    await other
    await h.drain()
    h.compare(jobs)
    report(h)


@cocotb.test()
async def mfilt_reset_mid_job(dut):
    """Reset in mid-job: nothing of the old job leaves, pairs before a pair 0 are dropped."""
    h = Harness(dut, 34)
    await h.start()
    first = make_jobs(h, 1)
    driver = cocotb.start_soon(h.send(first, gap=0.1))
    for _ in range(200):
        await FallingEdge(dut.i_clk)
    driver.cancel()
    dut.i_rst_n.value = 0
    dut.i_valid.value = 1
    for _ in range(3):
        await FallingEdge(dut.i_clk)
        if int(dut.o_valid.value):
            h.fault("o_valid high in reset")
        if int(dut.o_ready.value):
            h.fault("o_ready high in reset")
    dut.i_valid.value = 0
    h.outputs.clear()
    dut.i_rst_n.value = 1

    # the tail of a job without its pair 0, then whole jobs
    tail = make_jobs(h, 1)
    await h.send(tail, start_pair=300)
    jobs = make_jobs(h, 2)
    await h.send(jobs)
    await h.drain()
    h.compare(jobs)
    report(h)


@cocotb.test()
async def mfilt_zoom_windows(dut):
    """Zoom jobs with large values at the window edges, between coarse jobs and
    with the other client on the array: no window leaks into its neighbour."""
    h = Harness(dut, 36)
    await h.start()
    h.ready_level = 0.8
    jobs = []
    for serial, (kind, style) in enumerate([
            (JOB_ZOOM, "edges"), (JOB_ZOOM, "extreme"), (JOB_COARSE, "random"),
            (JOB_ZOOM, "edges"), (JOB_ZOOM, "random"), (JOB_ZOOM, "sparse"),
            (JOB_COARSE, "edges"), (JOB_ZOOM, "edges")]):
        jobs.append(Job(h.rng, serial, serial % NUM_CTX, h.templates, kind=kind, style=style))
    other = cocotb.start_soon(h.other_client(40))
    await h.send(jobs, gap=0.1)
    await other
    await h.drain()
    h.compare(jobs)
    report(h)


@cocotb.test()
async def mfilt_zoom_rate(dut):
    """Zoom jobs back to back with the output ready: a pair every 32 / LANES
    cycles, plus one energy sequence per window."""
    h = Harness(dut, 37)
    await h.start()
    jobs = [Job(h.rng, serial, serial % NUM_CTX, h.templates, kind=JOB_ZOOM, style="edges")
            for serial in range(4)]
    await h.send(jobs)
    await h.drain(1000)
    h.compare(jobs)
    starts = [h.outputs[index * ZOOM_PAIRS][0] for index in range(len(jobs))
              if index * ZOOM_PAIRS < len(h.outputs)]
    spacing = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info("zoom job starts %s, spacing %s, %d beats per pair", starts, spacing, BEATS)
    if any(space != (ZOOM_PAIRS + 3) * BEATS for space in spacing):
        h.fault(f"zoom jobs {spacing} cycles apart, {(ZOOM_PAIRS + 3) * BEATS} expected")
    report(h)
