# =============================================================================
# pileup_tb.py : cocotb tests of the pile-up and ambient unit
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent))

import pileup_model as pm  # noqa: E402
import bk_model  # noqa: E402

LAMBDA_LIMIT = 0.70   # LSB per bin against float64

COVER_POINTS = ["data", "hits_cover_live", "hist_full", "out_of_gate",
                "below_floor", "live_negative", "span_entry", "gate_entry",
                "dead_window", "truncated", "reference"]
SEED = int(os.environ.get("PILEUP_SEED", "2026"))
PAIRS = pm.COARSE_BINS // 2
REF_PAIRS = pm.REF_BINS // 2
ZOOM_PAIRS = pm.ZOOM_TOTAL // 2
ZOOM_COVER = ["zoom_data", "zoom_entry", "zoom_dead_window", "zoom_trunc_carry",
              "zoom_sat", "zoom_nodata", "zoom_store"]


def job_pairs(job):
    if getattr(job, "ref", False):
        return REF_PAIRS
    if getattr(job, "zoom", False):
        return ZOOM_PAIRS
    return PAIRS


def set_contexts(dut, contexts):
    dut.i_ctx.value = pm.pack_contexts(contexts)
    dut.i_chan_ctx.value = pm.pack_channels(contexts, int(dut.NUM_CH.value))


# =============================================================================
# Harness
# =============================================================================

class Harness:
    """Drives rd_beat_t beats and takes lam_beat_t beats, one call per cycle.

    Inputs are written at the falling edge and the handshakes are judged
    once they have settled, ahead of the next rising edge.
    """

    def __init__(self, dut, rng, valid_gap=0.0, ready_stall=0.0):
        self.dut = dut
        self.rng = rng
        self.valid_gap = valid_gap
        self.ready_stall = ready_stall
        self.cycles = 0
        self.max_error = 0.0
        self.data_bins = 0
        self.cover = dict.fromkeys(COVER_POINTS + ZOOM_COVER, 0)
        self.store = {}

    async def start(self, contexts):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        set_contexts(dut, contexts)
        dut.i_valid.value = 0
        dut.i_beat.value = 0
        dut.i_ready.value = 0
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        self.store = {}
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    async def run(self, beats, expect_out, stop_after=None):
        dut = self.dut
        rng = self.rng
        index = 0
        valid = False
        out = []
        cycles = 0
        limit = len(beats) * 30 + 2000
        while len(out) < expect_out:
            if not valid and index < len(beats) and rng.random() >= self.valid_gap:
                dut.i_beat.value = beats[index]
                valid = True
            dut.i_valid.value = int(valid)
            ready = rng.random() >= self.ready_stall
            dut.i_ready.value = int(ready)
            await ReadOnly()

            took_input = valid and int(dut.o_ready.value) == 1
            took_output = ready and int(dut.o_valid.value) == 1
            beat_out = int(dut.o_beat.value) if took_output else None

            await FallingEdge(dut.i_clk)
            cycles += 1
            if took_input:
                index += 1
                valid = False
            if took_output:
                out.append(beat_out)
            if stop_after is not None and cycles >= stop_after:
                break
            assert cycles < limit, f"time-out with {len(out)} of {expect_out} beats"
        dut.i_valid.value = 0
        self.cycles += cycles
        return out

    async def run_jobs(self, jobs, contexts):
        beats = []
        for job in jobs:
            beats.extend(job.beats()[1])
        out = await self.run(beats, sum(job_pairs(job) for job in jobs))
        start = 0
        for job in jobs:
            end = start + job_pairs(job)
            self.check(job, contexts[job.ctx_index], out[start:end])
            start = end

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def check(self, job, ctx, out):
        if getattr(job, "zoom", False):
            self.check_zoom(job, ctx, out)
            return
        model = pm.float_model(job, ctx)
        exact = pm.exact_lambda(model)
        job_word = job.beats()[0]
        amb_exact = int(np.sum(exact[model["ambient"]]))
        pre_len = 1 << min(ctx.pre_len_log2, 6)

        ref = getattr(job, "ref", False)
        pairs = job_pairs(job)
        self.tally(job, ctx, model)
        fields = [pm.unpack(word, pm.LAM_BEAT_FIELDS) for word in out]
        assert len(fields) == pairs
        for pair, beat in enumerate(fields):
            kind = "ref" if ref else f"ch {job.ch}"
            where = f"{kind} seq {job.seq} pair {pair}"
            assert beat["job"] == job_word, where
            assert beat["pair"] == pair, where
            assert beat["last"] == int(pair == pairs - 1), where
            for b in range(2):
                i = 2 * pair + b
                lam = beat[f"lambda{b}"]
                lam = lam - (1 << 16) if lam >= 1 << 15 else lam
                nodata = (beat["nodata"] >> b) & 1
                sat = (beat["sat"] >> b) & 1
                bin_where = f"{where} bin {i} L {model['live_raw'][i]} H {model['hits'][i]}"
                assert beat[f"live{b}"] == model["live"][i], f"live at {bin_where}"
                assert nodata == int(model["nodata"][i]), f"nodata at {bin_where}"
                assert sat == int(model["sat"][i]), f"sat at {bin_where}"
                assert lam == exact[i], f"lambda {lam} != {exact[i]} at {bin_where}"
                error = abs(lam - model["lambda"][i])
                assert error <= LAMBDA_LIMIT, f"lambda error {error:.3f} at {bin_where}"
                if not model["zero"][i]:
                    self.data_bins += 1
                    self.max_error = max(self.max_error, error)
            if ref:
                self.check_ref_model(job, ctx, beat, pair, where)
            if pair >= 32 and not ref:
                assert beat["amb_sum"] == amb_exact, f"amb_sum at {where}"
                assert abs(beat["amb_sum"] - model["amb_sum"]) <= LAMBDA_LIMIT * pre_len, where
            else:
                assert beat["amb_sum"] == 0, f"amb_sum before range bins at {where}"
        if not ref:
            self.store[(job.bank, job.ch)] = amb_exact

    def check_zoom(self, job, ctx, out):
        """Zoom job beats: 48 pairs, the stored A_sum of its bank and channel."""
        model = pm.zoom_float_model(job, ctx)
        exact = pm.exact_lambda(model)
        job_word = job.beats()[0]
        amb_want = self.store.get((job.bank, job.ch), 0)
        self.tally_zoom(job, ctx, model, amb_want)
        fields = [pm.unpack(word, pm.LAM_BEAT_FIELDS) for word in out]
        assert len(fields) == ZOOM_PAIRS
        for pair, beat in enumerate(fields):
            where = f"zoom ch {job.ch} bank {job.bank} seq {job.seq} pair {pair}"
            assert beat["job"] == job_word, where
            assert beat["pair"] == pair, where
            assert beat["last"] == int(pair == ZOOM_PAIRS - 1), where
            assert beat["amb_sum"] == amb_want, \
                f"amb_sum {beat['amb_sum']} != {amb_want} at {where}"
            for b in range(2):
                i = 2 * pair + b
                lam = beat[f"lambda{b}"]
                lam = lam - (1 << 16) if lam >= 1 << 15 else lam
                nodata = (beat["nodata"] >> b) & 1
                sat = (beat["sat"] >> b) & 1
                bin_where = (f"{where} window {i // 32} bin {i % 32} "
                             f"L {model['live_raw'][i]} H {model['hits'][i]}")
                assert beat[f"live{b}"] == model["live"][i], f"live at {bin_where}"
                assert nodata == int(model["nodata"][i]), f"nodata at {bin_where}"
                assert sat == int(model["sat"][i]), f"sat at {bin_where}"
                assert lam == exact[i], f"lambda {lam} != {exact[i]} at {bin_where}"
                error = abs(lam - model["lambda"][i])
                assert error <= LAMBDA_LIMIT, f"lambda error {error:.3f} at {bin_where}"
                if not model["zero"][i]:
                    self.data_bins += 1
                    self.max_error = max(self.max_error, error)

    def tally_zoom(self, job, ctx, model, amb_want):
        data = ~model["nodata"]
        trunc = job.trunc.astype(np.int64)
        counts = {
            "zoom_data": data.sum(),
            "zoom_entry": int(job.entry.sum() > 0),
            "zoom_dead_window": int(any(np.all(model["nodata"][w * 32:(w + 1) * 32])
                                        for w in range(3))),
            "zoom_trunc_carry": int(trunc[:64].sum() > 0 and job.hist[32:].sum() > 0),
            "zoom_sat": (model["sat"]).sum(),
            "zoom_nodata": model["nodata"].sum(),
            "zoom_store": int(amb_want != 0),
        }
        for name, value in counts.items():
            self.cover[name] += int(value)

    def check_ref_model(self, job, ctx, beat, pair, where):
        """Reference bins against the bit-exact model of the model package."""
        model_ctx = bk_model.Context(shots_coarse=ctx.shots_coarse,
                                     dead_time=min(ctx.dead_time, 512),
                                     live_floor=ctx.live_floor)
        expect = bk_model.ref_beats(model_ctx, job.hist)[pair]
        for b in range(2):
            lam = beat[f"lambda{b}"]
            lam = lam - (1 << 16) if lam >= 1 << 15 else lam
            got = (lam, beat[f"live{b}"], (beat["nodata"] >> b) & 1, (beat["sat"] >> b) & 1)
            want = (int(expect["lambda"][b]), int(expect["live"][b]),
                    int(expect["nodata"][b]), int(expect["sat"][b]))
            assert got == want, f"bk_model reference bin at {where} bin {2 * pair + b}: {got} != {want}"

    def tally(self, job, ctx, model):
        data = ~model["nodata"]
        if getattr(job, "ref", False):
            self.cover["reference"] += 1
            self.cover["data"] += int(data.sum())
            self.cover["hits_cover_live"] += int((data & (model["hits"] >= model["live_raw"])).sum())
            self.cover["hist_full"] += int((job.hist == pm.COUNT_MAX).sum())
            return
        out_gate = model["nodata"] & (model["live_raw"] >= max(ctx.live_floor, 1))
        gate_start, gate_end = ctx.gates[job.ch]
        gate_region = gate_start > 0 and gate_end >= gate_start
        counts = {
            "data": data.sum(),
            "hits_cover_live": (data & (model["hits"] >= model["live_raw"])).sum(),
            "hist_full": (job.hist == pm.COUNT_MAX).sum(),
            "out_of_gate": out_gate.sum(),
            "below_floor": ((model["live_raw"] >= 1)
                            & (model["live_raw"] < ctx.live_floor)).sum(),
            "live_negative": (model["live_raw"] < 0).sum(),
            "span_entry": int(job.span.sum() > 0),
            "gate_entry": int(gate_region and job.gate.sum() > 0),
            "dead_window": int(ctx.dead_time >= 16 and job.hist.sum() > 0),
            "truncated": int(job.trunc.sum() > 0),
        }
        for name, value in counts.items():
            self.cover[name] += int(value)

    def report(self, name, required=()):
        self.dut._log.info(
            "%s: max |lambda - float64| = %.4f LSB over %d data bins, %d cycles",
            name, self.max_error, self.data_bins, self.cycles)
        self.dut._log.info("%s: cover %s", name, self.cover)
        for point in required:
            assert self.cover[point] > 0, f"cover point {point} not reached"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def log_grid(dut):
    """Every L of a grid against M = L - h for h over 0..L, float64 bound."""
    rng = np.random.default_rng(SEED)
    shots = sorted(set([1, 2, 3, 4, 5, 7, 8, 15, 16, 17, 100, 255, 256, 511, 512,
                        1023, 1024, 1500, 2047, 2048, 2049, 3000, 4094, 4095]
                       + list(rng.integers(1, 4096, 16))))
    harness = Harness(dut, rng, valid_gap=0.1, ready_stall=0.2)
    await harness.start([pm.Context() for _ in range(4)])

    # one context per shot count, so jobs run in batches of four
    for start in range(0, len(shots), 4):
        batch = shots[start:start + 4]
        contexts = [pm.Context(shots_coarse=int(total), dead_time=0) for total in batch]
        while len(contexts) < 4:
            contexts.append(pm.Context())
        set_contexts(dut, contexts)
        jobs = []
        for ctx_index, total in enumerate(batch):
            hits = np.round(np.linspace(0, total, pm.COARSE_BINS)).astype(np.int64)
            if total > 1:
                hits[1::7] = rng.integers(1, total, hits[1::7].size)
            hits[-4:] = np.minimum(total + np.arange(4), pm.COUNT_MAX)
            hist = np.minimum(hits, pm.COUNT_MAX)
            jobs.append(pm.Job(ch=int(rng.integers(32)), ctx_index=ctx_index, hist=hist,
                               trunc=np.zeros(pm.COARSE_BINS, dtype=np.int64),
                               span=np.zeros(32, dtype=np.int64),
                               gate=np.zeros(32, dtype=np.int64), seq=start + ctx_index))
        await harness.run_jobs(jobs, contexts)
    harness.report("log_grid", ["data", "hits_cover_live", "hist_full"])


@cocotb.test()
async def log_random(dut):
    """Random (L, H) pairs through truncation sums, float64 bound."""
    rng = np.random.default_rng(SEED + 1)
    harness = Harness(dut, rng, valid_gap=0.2, ready_stall=0.3)
    contexts = [pm.Context(shots_coarse=4095, dead_time=0) for _ in range(4)]
    await harness.start(contexts)
    jobs = []
    for number in range(8):
        # a truncation in every bin walks L down from 4095
        trunc = np.where(rng.random(pm.COARSE_BINS) < 0.5, rng.integers(0, 11, pm.COARSE_BINS), 0)
        live = 4095 - np.concatenate(([0], np.cumsum(trunc)[:-1]))
        hist = np.minimum((rng.random(pm.COARSE_BINS) * live).astype(np.int64), pm.COUNT_MAX)
        jobs.append(pm.Job(ch=number, ctx_index=number % 4, hist=hist, trunc=trunc,
                           span=np.zeros(32, dtype=np.int64),
                           gate=np.zeros(32, dtype=np.int64), seq=number))
    await harness.run_jobs(jobs, contexts)
    harness.report("log_random", ["data", "truncated"])


def photon_contexts(rng):
    gates = [(int(rng.integers(0, 200)), int(rng.integers(300, 704))) for _ in range(32)]
    gates[0] = (0, 703)
    gates[1] = (5, 703)
    gates[2] = (0, 100)
    gates[3] = (40, 30)
    return [
        pm.Context(shots_coarse=128, dead_time=512, pre_len_log2=6, guard=0,
                   live_floor=4, gates=gates),
        pm.Context(shots_coarse=1000, dead_time=200, pre_len_log2=5, guard=8,
                   live_floor=0, gates=gates),
        pm.Context(shots_coarse=4095, dead_time=24, pre_len_log2=4, guard=60,
                   live_floor=16, gates=gates),
        pm.Context(shots_coarse=300, dead_time=0, pre_len_log2=3, guard=3,
                   live_floor=2, gates=gates),
    ]


@cocotb.test()
async def photon_histograms(dut):
    """Poisson histograms with dead time, truncation and entry counts."""
    rng = np.random.default_rng(SEED + 2)
    contexts = photon_contexts(rng)
    harness = Harness(dut, rng, valid_gap=0.15, ready_stall=0.25)
    await harness.start(contexts)
    cases = [
        # ch, ctx, ambient per bin, targets, keep limit
        (0, 0, 0.04, [(300, 1.0)], 7),
        (1, 0, 0.004, [(100, 1.0), (101, 0.5)], 16),
        (5, 0, 0.04, [(70, 2.0)], 10),
        (2, 1, 0.04, [(90, 0.7)], 12),
        (3, 1, 0.02, [(200, 1.0)], 8),
        (6, 1, 0.08, [(400, 3.0)], 4),
        (0, 2, 0.0, [(150, 50.0), (300, 0.5)], 16),
        (7, 2, 0.04, [(500, 1.0)], 9),
        (1, 3, 0.04, [(250, 1.0)], 7),
        (8, 3, 0.1, [(66, 1.0)], 16),
    ]
    jobs = []
    for seq, (ch, ctx_index, ambient, targets, keep) in enumerate(cases):
        job = pm.photon_job(rng, ch, ctx_index, contexts[ctx_index], ambient, targets, keep)
        job.seq = seq
        jobs.append(job)
    await harness.run_jobs(jobs, contexts)

    retro = [job for job in jobs if np.any(job.hist == pm.COUNT_MAX)]
    assert retro, "no job reached h = 4095"
    # a physical live-shot count is never negative
    harness.report("photon_histograms",
                   [p for p in COVER_POINTS if p not in ("live_negative", "reference")])


@cocotb.test()
async def arithmetic_limits(dut):
    """Arbitrary counts and contexts at the limits of every sum."""
    rng = np.random.default_rng(SEED + 3)
    harness = Harness(dut, rng, valid_gap=0.3, ready_stall=0.4)
    base = photon_contexts(rng)
    await harness.start(base)
    for round_index in range(6):
        contexts = []
        for _ in range(4):
            gates = [(int(rng.integers(0, 1024)), int(rng.integers(0, 1024)))
                     for _ in range(32)]
            contexts.append(pm.Context(
                shots_coarse=int(rng.choice([1, 2, 50, 4095, int(rng.integers(1, 4096))])),
                dead_time=int(rng.choice([0, 16, 31, 511, 512, 1023, int(rng.integers(0, 1024))])),
                pre_len_log2=int(rng.integers(0, 8)),
                guard=int(rng.integers(0, 64)),
                live_floor=int(rng.choice([0, 1, 4095, int(rng.integers(0, 64))])),
                gates=gates))
        set_contexts(dut, contexts)
        jobs = []
        for number in range(4):
            job = pm.random_job(rng, int(rng.integers(32)), int(rng.integers(4)),
                                max_count=int(rng.choice([3, 15, pm.COUNT_MAX])))
            job.seq = round_index * 4 + number
            jobs.append(job)
        await harness.run_jobs(jobs, contexts)
    harness.report("arithmetic_limits", [p for p in COVER_POINTS if p != "reference"])


@cocotb.test()
async def full_throughput(dut):
    """One pair per cycle with i_ready held high and no input gaps."""
    rng = np.random.default_rng(SEED + 4)
    contexts = photon_contexts(rng)
    harness = Harness(dut, rng)
    await harness.start(contexts)
    jobs = [pm.photon_job(rng, ch, ch % 4, contexts[ch % 4], 0.04, [(200, 1.0)], 12)
            for ch in range(3)]
    for seq, job in enumerate(jobs):
        job.seq = seq
    beats = sum(len(job.beats()[1]) for job in jobs)
    await harness.run_jobs(jobs, contexts)
    latency = harness.cycles - beats
    dut._log.info("%d beats in %d cycles", beats, harness.cycles)
    harness.report("full_throughput")
    assert latency <= 30, f"{harness.cycles} cycles for {beats} beats"


@cocotb.test()
async def reset_midstream(dut):
    """Reset in the middle of a job, then a job from the first cycle after."""
    rng = np.random.default_rng(SEED + 5)
    contexts = photon_contexts(rng)
    harness = Harness(dut, rng, valid_gap=0.1, ready_stall=0.3)
    await harness.start(contexts)
    first = pm.photon_job(rng, 4, 1, contexts[1], 0.04, [(120, 1.0)], 8)
    await harness.run(first.beats()[1], 10_000, stop_after=150)

    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    await FallingEdge(dut.i_clk)
    assert int(dut.o_valid.value) == 0, "output valid during reset"
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    second = pm.photon_job(rng, 9, 2, contexts[2], 0.04, [(220, 1.0)], 8)
    second.seq = 1
    harness.valid_gap = 0.0
    await harness.run_jobs([second], contexts)
    harness.report("reset_midstream")


@cocotb.test()
async def ambient_bias(dut):
    """Corrected ambient at 20 Mcps with a 64 ns dead time and a keep limit."""
    rng = np.random.default_rng(SEED + 6)
    rate = 0.04   # 20 Mcps in 2 ns bins
    gates = [(int(rng.integers(1, 100)), 703) for _ in range(32)]
    contexts = [pm.Context(shots_coarse=4095, dead_time=512, pre_len_log2=6, guard=0,
                           live_floor=0, gates=gates) for _ in range(4)]
    harness = Harness(dut, rng, valid_gap=0.05, ready_stall=0.1)
    await harness.start(contexts)
    jobs = []
    for seq, keep in enumerate([7, 16]):
        job = pm.photon_job(rng, seq, seq, contexts[seq], rate, [(300, 1.0)], keep)
        job.seq = seq
        jobs.append(job)
    beats = []
    for job in jobs:
        beats.extend(job.beats()[1])
    out = await harness.run(beats, len(jobs) * PAIRS)
    for number, job in enumerate(jobs):
        beats_out = out[number * PAIRS:(number + 1) * PAIRS]
        harness.check(job, contexts[job.ctx_index], beats_out)
        amb_sum = pm.unpack(beats_out[-1], pm.LAM_BEAT_FIELDS)["amb_sum"]
        estimate = amb_sum / (64 * pm.LSB)
        truth = -np.log(1.0 - (1.0 - np.exp(-rate)))
        raw = job.hist[:64].sum() / (4095 * 64)
        dut._log.info("keep %d: ambient %.5f per bin and shot, truth %.5f, "
                      "uncorrected %.5f, entry counts %d", [7, 16][number], estimate,
                      truth, raw, int(job.span.sum()))
        assert abs(estimate / truth - 1.0) < 0.05, "corrected ambient off by 5% or more"
    harness.report("ambient_bias")


@cocotb.test()
async def reference_jobs(dut):
    """Reference jobs of JOB_REF beats between coarse jobs, as columns arrive."""
    rng = np.random.default_rng(SEED + 7)
    num_ch = int(dut.NUM_CH.value)
    contexts = photon_contexts(rng)
    contexts[3] = pm.Context(shots_coarse=4095, dead_time=1023, pre_len_log2=6,
                             live_floor=100, gates=contexts[3].gates)
    harness = Harness(dut, rng, valid_gap=0.1, ready_stall=0.3)
    await harness.start(contexts)

    # pulses from a few counts to every shot, so the dead-time window, the
    # saturated flag and the floor all act on reference bins
    cases = [(0, 20, 0.05), (1, 5, 1.0), (2, 40, 3.0), (3, 60, 30.0), (0, 0, 80.0),
             (3, 31, 0.5), (1, 62, 2.0), (2, 10, 0.0)]
    jobs = []
    for seq, (ctx_index, pulse_bin, pulse) in enumerate(cases):
        ref = pm.reference_job(rng, ctx_index, contexts[ctx_index], pulse_bin, pulse)
        ref.seq = seq
        jobs.append(ref)
        # a coarse job that ends on large counts ahead of the next reference
        # job shows that no dead-time sum leaks across jobs
        ch = int(rng.integers(num_ch))
        coarse = pm.photon_job(rng, ch, ctx_index, contexts[ctx_index], 0.04,
                               [(700, 40.0)], 16)
        coarse.seq = seq
        jobs.append(coarse)
    full = pm.RefJob(ctx_index=1, hist=np.full(pm.REF_BINS, pm.COUNT_MAX),
                     junk=np.full(pm.REF_BINS, pm.COUNT_MAX), seq=len(cases))
    jobs.append(full)
    await harness.run_jobs(jobs, contexts)

    harness.report("reference_jobs", ["reference", "data", "hits_cover_live", "hist_full"])


# =============================================================================
# Zoom jobs
# =============================================================================

def zoom_contexts(rng):
    gates = [(int(rng.integers(0, 200)), int(rng.integers(300, 704))) for _ in range(32)]
    return [
        pm.Context(shots_coarse=128, shots_zoom=128, dead_time=512, pre_len_log2=6,
                   live_floor=4, gates=gates),
        pm.Context(shots_coarse=1000, shots_zoom=700, dead_time=40, pre_len_log2=5,
                   guard=8, live_floor=0, gates=gates),
        pm.Context(shots_coarse=300, shots_zoom=4095, dead_time=512, pre_len_log2=4,
                   live_floor=16, gates=gates),
        pm.Context(shots_coarse=64, shots_zoom=200, dead_time=0, pre_len_log2=3,
                   live_floor=2, gates=gates),
    ]


@cocotb.test()
async def zoom_photon(dut):
    """Zoom jobs from a photon model, between coarse jobs of both banks."""
    rng = np.random.default_rng(SEED + 8)
    contexts = zoom_contexts(rng)
    harness = Harness(dut, rng, valid_gap=0.1, ready_stall=0.25)
    await harness.start(contexts)

    # coarse jobs of both banks fill the ambient store of channels 3 and 6
    jobs = []
    for seq, (ch, ctx_index, bank, ambient) in enumerate(
            [(3, 0, 0, 0.04), (3, 1, 1, 0.01), (6, 2, 1, 0.08)]):
        job = pm.photon_job(rng, ch, ctx_index, contexts[ctx_index], ambient, [(300, 1.0)], 12)
        job.seq, job.bank = seq, bank
        jobs.append(job)

    # ch, ctx, bank, window starts, ambient, targets, keep limit
    cases = [
        # plain echo, windows apart, entry counts from a target ahead of window 0
        (3, 0, 0, [100, 300, 600], 0.005, [(90, 0.8), (310, 1.0)], 16),
        # a strong echo in window 0 truncates shots that window 1 then misses
        (3, 1, 1, [100, 132, 164], 0.01, [(105, 3.0), (140, 1.0)], 1),
        # window 2 starts just after a bright return, dead throughout
        (5, 0, 0, [100, 200, 400], 0.0, [(210, 1.0), (395, 60.0)], 16),
        # every shot detects the echo, so h reaches 4095
        (6, 2, 1, [100, 200, 300], 0.002, [(210, 80.0)], 16),
        # adjacent windows with no dead time
        (6, 3, 0, [80, 112, 144], 0.05, [(120, 0.5)], 16),
    ]
    for seq, (ch, ctx_index, bank, starts, ambient, targets, keep) in enumerate(cases):
        job = pm.photon_zoom_job(rng, ch, ctx_index, contexts[ctx_index], starts,
                                 ambient, targets, keep)
        job.seq, job.bank = 10 + seq, bank
        jobs.append(job)

    # a new coarse job of bank 0 replaces that bank's sum for channel 3 only
    job = pm.photon_job(rng, 3, 2, contexts[2], 0.02, [(100, 1.0)], 9)
    job.seq, job.bank = 20, 0
    jobs.append(job)
    for seq, (ch, bank) in enumerate([(3, 0), (3, 1), (6, 1)]):
        zoom = pm.photon_zoom_job(rng, ch, 0, contexts[0], [100, 300, 600], 0.01,
                                  [(320, 1.0)], 16)
        zoom.seq, zoom.bank = 21 + seq, bank
        jobs.append(zoom)
    await harness.run_jobs(jobs, contexts)

    harness.report("zoom_photon", ZOOM_COVER)
    assert harness.store[(0, 3)] != harness.store[(1, 3)], "stimulus: equal sums in both banks"


@cocotb.test()
async def zoom_limits(dut):
    """Arbitrary zoom counts and contexts, mixed with coarse and reference jobs."""
    rng = np.random.default_rng(SEED + 9)
    num_ch = int(dut.NUM_CH.value)
    harness = Harness(dut, rng, valid_gap=0.3, ready_stall=0.4)
    await harness.start(zoom_contexts(rng))
    for round_index in range(5):
        contexts = []
        for _ in range(4):
            gates = [(int(rng.integers(0, 1024)), int(rng.integers(0, 1024)))
                     for _ in range(32)]
            contexts.append(pm.Context(
                shots_coarse=int(rng.choice([1, 50, 4095, int(rng.integers(1, 4096))])),
                shots_zoom=int(rng.choice([1, 2, 64, 4095, int(rng.integers(1, 4096))])),
                dead_time=int(rng.choice([0, 2, 3, 63, 64, 65, 512, 1023,
                                          int(rng.integers(0, 1024))])),
                pre_len_log2=int(rng.integers(0, 8)),
                guard=int(rng.integers(0, 64)),
                live_floor=int(rng.choice([0, 1, 4095, int(rng.integers(0, 64))])),
                gates=gates))
        set_contexts(dut, contexts)
        jobs = []
        for number in range(6):
            ch = int(rng.integers(num_ch))
            ctx_index = int(rng.integers(4))
            kind = number % 3
            if kind == 0:
                job = pm.random_job(rng, ch, ctx_index, max_count=int(rng.choice([15, pm.COUNT_MAX])))
            elif kind == 1:
                job = pm.random_zoom_job(rng, ch, ctx_index,
                                         max_count=int(rng.choice([3, 15, pm.COUNT_MAX])))
            else:
                job = pm.reference_job(rng, ctx_index, contexts[ctx_index], 20, 1.0)
            job.seq = round_index * 6 + number
            if not getattr(job, "ref", False):
                job.bank = int(rng.integers(2))
            jobs.append(job)
        await harness.run_jobs(jobs, contexts)

    # a reset clears the ambient store
    await harness.reset()
    zoom = pm.random_zoom_job(rng, 1, 0)
    await harness.run_jobs([zoom], contexts)
    harness.report("zoom_limits", ["zoom_data", "zoom_entry", "zoom_nodata"])


@cocotb.test()
async def zoom_throughput(dut):
    """Zoom jobs back to back: one bin pair per cycle, entry beats one per cycle."""
    rng = np.random.default_rng(SEED + 10)
    contexts = zoom_contexts(rng)
    harness = Harness(dut, rng)
    await harness.start(contexts)
    jobs = []
    for ch in range(4):
        job = pm.photon_zoom_job(rng, ch, ch % 4, contexts[ch % 4], [100, 300, 500], 0.02,
                                 [(310, 1.0)], 16)
        job.seq = ch
        jobs.append(job)
    beats = sum(len(job.beats()[1]) for job in jobs)
    await harness.run_jobs(jobs, contexts)
    dut._log.info("%d beats in %d cycles", beats, harness.cycles)
    harness.report("zoom_throughput")
    assert harness.cycles - beats <= 30, f"{harness.cycles} cycles for {beats} beats"
