# =============================================================================
# dsp_sched_tb.py : cocotb tests of the DSP scheduler and bank reader
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from bk_layout import (CTX_DEFAULT, JOB, JOB_W, T0_STATS, col_info_word,
                       ctx_array, ctx_word, pack, unpack)

JOB_REF, JOB_COARSE, JOB_ZOOM = 0, 1, 2
SEG_SPAN_ENTRY, SEG_GATE_ENTRY, SEG_BINS, SEG_ZENTRY = range(4)
RD_BEAT = [("job", JOB_W), ("seg", 2), ("pair", 9), ("hist1", 12),
           ("hist0", 12), ("trunc1", 12), ("trunc0", 12), ("last", 1)]

HIST_RD_LAT = 2
RELEASE_WAIT = 4
REF_STREAM_PAIRS = 32
REF_PAIRS = 48
REF_COARSE_BINS = 64
REF_ZOOM_BINS = 32
REF_ZS_W = 10
REF_ZS_MAX = 960
COARSE_SEGMENTS = [(SEG_SPAN_ENTRY, 432, 16), (SEG_GATE_ENTRY, 448, 16),
                   (SEG_BINS, 0, 384)]
ZOOM_SEGMENTS = [(SEG_ZENTRY, 464, 48), (SEG_BINS, 384, 48)]
COARSE_BEATS = 416
ZOOM_BEATS = 96

# t0 is registered twice after the last reference pair returns
T0_DELAY = HIST_RD_LAT + 2


def unpack_beat(word):
    beat = unpack(RD_BEAT, word)
    beat["job"] = unpack(JOB, beat["job"])
    return beat


def column(addr, seq, ctx, drop=0, overrun=0):
    return dict(valid=1, addr=addr, seq=seq, ctx=ctx, drop=drop,
                overrun=overrun)


def period(bank, coarse=None, zoom=None):
    return dict(bank=bank, coarse=coarse, zoom=zoom)


def info_word(per):
    return col_info_word(per["bank"], per["coarse"] or {},
                         per["zoom"] or {})


# =============================================================================
# Reference window, written from the specification
# =============================================================================

def window_of(bins, ctx_coarse, ctx_zoom):
    """Window start, t0 sums and both no-reference flags of one period."""
    coarse = bins[:REF_COARSE_BINS]
    zoom = bins[REF_COARSE_BINS:REF_COARSE_BINS + REF_ZOOM_BINS]
    largest = max(coarse)
    peak = coarse.index(largest)
    start = min(REF_ZS_MAX, max(0, 16 * peak - 24))
    total = sum(zoom)
    moment = sum(g * (2 * b + 1) for b, g in enumerate(zoom))
    no_ref_coarse = int(largest < ctx_coarse["ref_min"] or
                        not ctx_coarse["ref_enable"])
    no_ref_zoom = int(max(zoom) < ctx_zoom["ref_min"] or total == 0 or
                      not ctx_zoom["ref_enable"])
    return dict(start=start, sum=total, moment=moment,
                no_ref_coarse=no_ref_coarse, no_ref_zoom=no_ref_zoom)


# =============================================================================
# Engine and reference models
# =============================================================================

def mix(*values):
    word = 0x9E3779B9
    for value in values:
        word = ((word ^ value) * 0x01000193 + 0x7F4A7C15) & 0xFFFFFFFF
    return word


class Engines:
    """Returns known data per address, changed each time a bank is done."""

    def __init__(self, num_ch):
        self.num_ch = num_ch
        self.generation = [0, 0]
        self.ref_data = {}

    def word(self, kind, bank, eng, local, pair, gen=None):
        gen = self.generation[bank] if gen is None else gen
        return [mix(kind, bank, gen, eng, local, pair, k) & 0xFFF
                for k in range(2)]

    def ref_bins(self, bank, gen=None):
        gen = self.generation[bank] if gen is None else gen
        if (bank, gen) in self.ref_data:
            return self.ref_data[(bank, gen)]
        coarse = [mix(7, bank, gen, b) & 0x3 for b in range(REF_COARSE_BINS)]
        zoom = [mix(8, bank, gen, b) & 0x3F for b in range(REF_ZOOM_BINS)]
        return coarse + zoom

    def ref_word(self, bank, pair):
        bins = self.ref_bins(bank)
        return bins[2 * pair:2 * pair + 2]

    def expected(self, per, gen, ctxs):
        """Beats, engine reads and reference results of one period."""
        bank, coarse, zoom = per["bank"], per["coarse"], per["zoom"]
        half = self.num_ch // 2
        bins = self.ref_bins(bank, gen)
        ctx_coarse = ctxs[coarse["ctx"]] if coarse else CTX_DEFAULT
        ctx_zoom = ctxs[zoom["ctx"]] if zoom else CTX_DEFAULT
        window = window_of(bins, ctx_coarse, ctx_zoom)
        beats, reads = [], []

        if coarse:
            for pair in range(REF_STREAM_PAIRS):
                job = dict(kind=JOB_REF, ch=0, ctx=coarse["ctx"],
                           drop=coarse["drop"], no_ref=0,
                           overrun=coarse["overrun"], col_first=0,
                           col_last=0, per_last=0, bank=bank,
                           col_addr=coarse["addr"], col_seq=coarse["seq"])
                beats.append(dict(job=job, seg=SEG_BINS, pair=pair,
                                  hist0=bins[2 * pair],
                                  hist1=bins[2 * pair + 1], trunc0=0,
                                  trunc1=0,
                                  last=int(pair == REF_STREAM_PAIRS - 1)))

        jobs = []
        if zoom:
            jobs.append((JOB_ZOOM, zoom, ZOOM_SEGMENTS,
                         window["no_ref_zoom"]))
        if coarse:
            jobs.append((JOB_COARSE, coarse, COARSE_SEGMENTS,
                         window["no_ref_coarse"]))
        for index, (kind, col, segments, no_ref) in enumerate(jobs):
            final = index == len(jobs) - 1
            for ch in range(self.num_ch):
                eng, local = divmod(ch, half)
                for seg, base, count in segments:
                    for pair in range(count):
                        address = (bank, eng, local, base + pair, gen)
                        hist = self.word(1, *address)
                        trunc = self.word(2, *address)
                        if seg != SEG_BINS:
                            hist = [0, 0]
                        job = dict(kind=kind, ch=ch, ctx=col["ctx"],
                                   drop=col["drop"], no_ref=no_ref,
                                   overrun=col["overrun"],
                                   col_first=int(ch == 0),
                                   col_last=int(ch == self.num_ch - 1),
                                   per_last=int(final and
                                                ch == self.num_ch - 1),
                                   bank=bank, col_addr=col["addr"],
                                   col_seq=col["seq"])
                        beats.append(dict(job=job, seg=seg, pair=pair,
                                          hist0=hist[0], hist1=hist[1],
                                          trunc0=trunc[0], trunc1=trunc[1],
                                          last=int(seg == SEG_BINS and
                                                   pair == count - 1)))
                        reads.append((eng, bank, local, base + pair))
        return beats, reads, window


# =============================================================================
# Bench
# =============================================================================

DEFAULT_CTXS = [{}, {}, {"ref_enable": 0}, {"ref_min": 0}]


class Bench:

    def __init__(self, dut, num_ch, ready_prob=1.0, seed=1, ctxs=None):
        self.dut = dut
        self.num_ch = num_ch
        self.model = Engines(num_ch)
        self.ctxs = [dict(CTX_DEFAULT, **c) for c in (ctxs or DEFAULT_CTXS)]
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.cycle = 0
        self.released = [1, 1]
        self.pending = {}
        self.cmds = {}
        self.reads = []
        self.ref_reads = []
        self.beats = []
        self.bank_done = []
        self.col_done = {}
        self.busy = []
        self.zs = [(0, [0, 0])]
        self.t0 = []
        self.rst_n = 1
        self.reset_outputs = []

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_ctx.value = ctx_array([ctx_word(**c) for c in self.ctxs], view="dsp")
        dut.i_abort.value = 0
        dut.i_col_done.value = 0
        dut.i_col_info.value = 0
        dut.i_released.value = 3
        dut.i_rd_valid.value = 0
        dut.i_rd_hist.value = 0
        dut.i_rd_trunc.value = 0
        dut.i_ref_rd_valid.value = 0
        dut.i_ref_rd_hist.value = 0
        dut.i_ready.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self._loop())

    def post(self, cycle, per=None, abort=False):
        entry = self.cmds.setdefault(cycle, {})
        if per is not None:
            entry["period"] = per
            self.col_done[cycle] = per
        if abort:
            entry["abort"] = True

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            now = self.cycle

            dut.i_rst_n.value = self.rst_n
            if not self.rst_n:
                # the engines are reset with the reader and lose their reads
                self.pending.clear()
            cmd = self.cmds.pop(now, {})
            dut.i_col_done.value = int("period" in cmd)
            if "period" in cmd:
                dut.i_col_info.value = info_word(cmd["period"])
            dut.i_abort.value = int(cmd.get("abort", False))
            dut.i_released.value = self.released[0] | (self.released[1] << 1)
            ready = int(self.rng.random() < self.ready_prob)
            dut.i_ready.value = ready

            valid, hist, trunc = 0, 0, 0
            ref_valid, ref_hist = 0, 0
            for item in self.pending.pop(now, []):
                if item[0] == "ref":
                    ref_valid = 1
                    values = item[1]
                    ref_hist = values[0] | (values[1] << 12)
                else:
                    _, eng, h, t = item
                    valid |= 1 << eng
                    hist |= (h[0] | (h[1] << 12)) << (24 * eng)
                    trunc |= (t[0] | (t[1] << 12)) << (24 * eng)
            dut.i_rd_valid.value = valid
            dut.i_rd_hist.value = hist
            dut.i_rd_trunc.value = trunc
            dut.i_ref_rd_valid.value = ref_valid
            dut.i_ref_rd_hist.value = ref_hist

            await ReadOnly()
            if not self.rst_n:
                self.reset_outputs.append(
                    (now, int(dut.o_valid.value), int(dut.o_rd_valid.value),
                     int(dut.o_ref_rd_valid.value), int(dut.o_bank_done.value),
                     int(dut.o_t0_valid.value), int(dut.o_ref_zs.value)))
            due = now + HIST_RD_LAT
            rd_valid = int(dut.o_rd_valid.value)
            if rd_valid:
                assert rd_valid in (1, 2), "both engines read in one cycle"
                # data is taken at the read, the clear follows it
                eng = rd_valid >> 1
                address = (int(dut.o_rd_bank.value), eng,
                           int(dut.o_rd_ch.value), int(dut.o_rd_pair.value))
                item = ("eng", eng, self.model.word(1, *address),
                        self.model.word(2, *address))
                self.pending.setdefault(due, []).append(item)
                self.reads.append((now, eng, address[0], address[2],
                                   address[3]))
            if int(dut.o_ref_rd_valid.value):
                bank = int(dut.o_ref_rd_bank.value)
                pair = int(dut.o_ref_rd_pair.value)
                self.pending.setdefault(due, []).append(
                    ("ref", self.model.ref_word(bank, pair)))
                self.ref_reads.append((now, bank, pair))
            if int(dut.o_valid.value) and ready:
                beat = unpack_beat(int(dut.o_beat.value))
                beat["cycle"] = now
                self.beats.append(beat)
            done = int(dut.o_bank_done.value)
            if done:
                bank = 0 if done == 1 else 1
                self.bank_done.append((now, bank))
                # the engine clears the bank behind the reader
                self.model.generation[bank] += 1
            word = int(dut.o_ref_zs.value)
            mask = (1 << REF_ZS_W) - 1
            zs = [word & mask, (word >> REF_ZS_W) & mask]
            if zs != self.zs[-1][1]:
                self.zs.append((now, zs))
            if int(dut.o_t0_valid.value):
                stats = unpack(T0_STATS, int(dut.o_t0.value))
                stats["cycle"] = now
                self.t0.append(stats)
            self.busy.append(int(dut.o_busy.value))

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.i_clk)

    async def wait_until(self, predicate, limit=400000):
        start = self.cycle
        while not predicate():
            assert self.cycle - start < limit, "time-out waiting for condition"
            await RisingEdge(self.dut.i_clk)

    async def idle(self):
        await self.wait_until(lambda: not self.cmds)
        await self.wait_cycles(5)
        await self.wait_until(lambda: not any(self.busy[-3:]))
        await self.wait_cycles(T0_DELAY + 2)


def strip(beat):
    copy = dict(beat)
    copy["job"] = dict(beat["job"])
    copy.pop("cycle", None)
    copy["job"].pop("drop", None)
    return copy


def expect_run(bench, periods, start_gen=(0, 0), start_zs=(0, 0)):
    """Expected beats, reads and reference results of periods read in order."""
    gen = list(start_gen)
    zs = list(start_zs)
    beats, reads, ref_reads, t0, zs_states = [], [], [], [], [list(zs)]
    for per in periods:
        bank = per["bank"]
        got_beats, got_reads, window = bench.model.expected(
            per, gen[bank], bench.ctxs)
        beats += got_beats
        reads += got_reads
        ref_reads += [(bank, pair) for pair in range(REF_PAIRS)]
        if per["zoom"]:
            t0.append(dict(sum=window["sum"], moment=window["moment"],
                           start=zs[bank], no_ref=window["no_ref_zoom"]))
        if per["coarse"]:
            zs[bank] = window["start"]
            if zs != zs_states[-1]:
                zs_states.append(list(zs))
        gen[bank] += 1
    return dict(beats=beats, reads=reads, ref_reads=ref_reads, t0=t0,
                zs=zs_states)


def check_run(bench, expect, beats=None, check_drop=True):
    """Compare everything the unit produced with the expected run."""
    got = bench.beats if beats is None else beats
    assert len(got) == len(expect["beats"]), (len(got), len(expect["beats"]))
    for index, (a, b) in enumerate(zip(got, expect["beats"])):
        if check_drop:
            assert a["job"]["drop"] == b["job"]["drop"], f"beat {index} drop"
        a, b = strip(a), strip(b)
        assert a == b, f"beat {index}: {a} != {b}"
    assert [r[1:] for r in bench.reads] == expect["reads"]
    assert [r[1:] for r in bench.ref_reads] == expect["ref_reads"]
    t0 = [{k: v for k, v in s.items() if k != "cycle"} for s in bench.t0]
    assert t0 == expect["t0"], (t0, expect["t0"])
    assert [zs for _, zs in bench.zs] == expect["zs"], (bench.zs, expect["zs"])


def job_runs(beats):
    """Groups consecutive beats of the same job."""
    runs = []
    for beat in beats:
        key = (beat["job"]["kind"], beat["job"]["ch"], beat["job"]["col_seq"])
        if not runs or runs[-1][0] != key:
            runs.append((key, []))
        runs[-1][1].append(beat)
    return runs


def check_t0_timing(bench):
    """Every t0 pulse follows the last reference read of its period."""
    last_ref = [c for c, _, pair in bench.ref_reads if pair == REF_PAIRS - 1]
    for stats in bench.t0:
        assert any(stats["cycle"] == c + T0_DELAY for c in last_ref), \
            (stats["cycle"], last_ref)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def order_and_contents(dut):
    """Job order, read addresses, beats and reference results of a run."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch)
    await bench.reset()
    await bench.wait_cycles(3)

    # peak of 4 (ref_min) at coarse bin 35 of the first period
    bins = bench.model.ref_bins(0, 0)
    bins[35] = 4
    bench.model.ref_data[(0, 0)] = bins
    col0 = column(addr=5, seq=9, ctx=1, overrun=1)
    col1 = column(addr=6, seq=10, ctx=0)
    col2 = column(addr=7, seq=11, ctx=3)
    periods = [period(0, coarse=col0),
               period(1, coarse=col1),
               period(0, coarse=col2, zoom=col0),
               period(1, zoom=col1)]

    posted = []
    for index, per in enumerate(periods):
        at = bench.cycle + 2
        posted.append(at)
        bench.post(at, per)
        await bench.wait_until(lambda: len(bench.bank_done) > index)
    await bench.idle()

    expect = expect_run(bench, periods)
    check_run(bench, expect)
    assert [b for _, b in bench.bank_done] == [0, 1, 0, 1]
    check_t0_timing(bench)
    # bin 35 gives 16 * 35 - 24, held for the zoom pass of the column
    assert expect["zs"][1] == [536, 0]
    assert expect["t0"][0]["start"] == 536

    # with ready high a job streams one beat per cycle
    for _, run in job_runs(bench.beats):
        cycles = [b["cycle"] for b in run]
        assert cycles == list(range(cycles[0], cycles[0] + len(cycles)))
    assert all(b["job"]["drop"] == 0 for b in bench.beats)

    # read time of a full period
    full = posted[2]
    done = bench.bank_done[2][0]
    total = done - full
    dut._log.info("period with both columns at %d channels: bank done %d "
                  "cycles after col_done", num_ch, total)
    assert total == RELEASE_WAIT + 1 + REF_PAIRS + \
        num_ch * (ZOOM_BEATS + COARSE_BEATS), total
    zoom_only = bench.bank_done[3][0] - posted[3]
    assert zoom_only == RELEASE_WAIT + 1 + REF_PAIRS + num_ch * ZOOM_BEATS
    coarse_only = bench.bank_done[0][0] - posted[0]
    assert coarse_only == RELEASE_WAIT + 1 + REF_PAIRS + num_ch * COARSE_BEATS

    # the last beat of a period leaves two cycles after its bank-done strobe
    ends = [b["cycle"] for b in bench.beats if b["job"]["per_last"] and
            b["last"]]
    assert ends == [c + HIST_RD_LAT for c, _ in bench.bank_done]


@cocotb.test()
async def backpressure(dut):
    """Random ready keeps every beat, in order, across queued periods."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch, ready_prob=0.55, seed=7)
    await bench.reset()
    await bench.wait_cycles(3)
    col0 = column(addr=1, seq=20, ctx=3)
    col1 = column(addr=2, seq=21, ctx=2, overrun=1)
    col2 = column(addr=3, seq=22, ctx=0)
    periods = [period(0, coarse=col0),
               period(1, coarse=col1),
               period(0, coarse=col2, zoom=col0),
               period(1, zoom=col1)]
    bench.post(bench.cycle + 2, periods[0])
    bench.post(bench.cycle + 40, periods[1])
    await bench.wait_until(lambda: len(bench.bank_done) >= 1)
    bench.post(bench.cycle + 3, periods[2])
    await bench.wait_until(lambda: len(bench.bank_done) >= 2)
    bench.post(bench.cycle + 3, periods[3])
    await bench.idle()
    # ref_min 0 finds a reference unless the window is empty, ref_enable 0
    # never does
    expect = expect_run(bench, periods)
    check_run(bench, expect)
    assert [t["no_ref"] for t in bench.t0] == [0, 1]
    check_t0_timing(bench)


@cocotb.test()
async def release_wait(dut):
    """Reads wait RELEASE_WAIT cycles and then for the bank's release."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch)
    await bench.reset()
    await bench.wait_cycles(3)
    bench.released = [0, 1]
    per = period(0, coarse=column(addr=0, seq=2, ctx=0),
                 zoom=column(addr=62, seq=0, ctx=1))
    bench.post(bench.cycle + 2, per)
    await bench.wait_cycles(200)
    assert not bench.ref_reads and not bench.reads
    assert bench.busy[-1] == 1
    release = bench.cycle + 1
    bench.released = [1, 1]
    await bench.idle()
    assert bench.ref_reads[0][0] > release
    assert bench.ref_reads[0][0] <= release + 2
    check_run(bench, expect_run(bench, [per]))


@cocotb.test()
async def abort_mid_column(dut):
    """Abort keeps reading and clearing, with drop set from then on."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch, ready_prob=0.8, seed=3)
    await bench.reset()
    await bench.wait_cycles(3)
    bins = bench.model.ref_bins(1, 0)
    bins[3] = 9
    bench.model.ref_data[(1, 0)] = bins
    periods = [period(1, coarse=column(addr=3, seq=30, ctx=1),
                      zoom=column(addr=1, seq=28, ctx=1)),
               period(0, coarse=column(addr=4, seq=31, ctx=1),
                      zoom=column(addr=2, seq=29, ctx=0)),
               period(1, coarse=column(addr=5, seq=32, ctx=1),
                      zoom=column(addr=3, seq=30, ctx=1))]
    start = bench.cycle + 2
    bench.post(start, periods[0])
    bench.post(start + 300, periods[1])
    # in the middle of the zoom jobs of the first period
    abort = start + RELEASE_WAIT + REF_PAIRS + num_ch * ZOOM_BEATS // 2
    bench.post(abort, abort=True)
    await bench.wait_until(lambda: len(bench.bank_done) >= 2)
    # a period reported in the cycle of an abort is dropped too
    bench.post(bench.cycle + 20, periods[2], abort=True)
    await bench.idle()

    expect = expect_run(bench, periods)
    check_run(bench, expect, check_drop=False)
    assert [b for _, b in bench.bank_done] == [1, 0, 1]
    assert len(bench.t0) == 3
    first = bench.beats[:REF_STREAM_PAIRS +
                        num_ch * (ZOOM_BEATS + COARSE_BEATS)]
    before = [b for b in first if b["cycle"] < abort]
    after = [b for b in first if b["cycle"] > abort]
    assert before and after
    assert any(b["job"]["kind"] == JOB_ZOOM for b in before)
    assert any(b["job"]["kind"] == JOB_ZOOM for b in after)
    assert all(b["job"]["drop"] == 0 for b in before)
    assert all(b["job"]["drop"] == 1 for b in after)
    rest = bench.beats[len(first):]
    assert rest and all(b["job"]["drop"] == 1 for b in rest)


@cocotb.test()
async def reset_mid_column(dut):
    """Reset in mid-period, then a period reported in the first cycle after."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch, ready_prob=0.7, seed=11)
    await bench.reset()
    await bench.wait_cycles(3)
    bins = bench.model.ref_bins(0, 0)
    bins[40] = 50
    bench.model.ref_data[(0, 0)] = bins
    bench.post(bench.cycle + 2,
               period(0, coarse=column(addr=7, seq=40, ctx=0),
                      zoom=column(addr=5, seq=38, ctx=0)))
    await bench.wait_cycles(num_ch * (ZOOM_BEATS + COARSE_BEATS) // 3)
    assert len(bench.beats) > 0 and not bench.bank_done
    assert len(bench.t0) == 1 and bench.zs[-1][1] == [616, 0]
    bench.rst_n = 0
    await bench.wait_cycles(3)
    bench.rst_n = 1
    # nothing is presented or requested after the first reset edge
    assert all(v == rd == ref == done == t0 == zs == 0
               for _, v, rd, ref, done, t0, zs in bench.reset_outputs[1:])
    beats_before = len(bench.beats)
    per = period(1, coarse=column(addr=8, seq=41, ctx=1),
                 zoom=column(addr=6, seq=39, ctx=1))
    bench.post(bench.cycle + 1, per)
    await bench.idle()
    assert max(bench.col_done) == bench.reset_outputs[-1][0] + 1
    assert [b for _, b in bench.bank_done] == [1]
    expect = expect_run(bench, [per])
    bench.beats = bench.beats[beats_before:]
    bench.reads = [r for r in bench.reads if r[0] > bench.reset_outputs[-1][0]]
    bench.ref_reads = [r for r in bench.ref_reads
                       if r[0] > bench.reset_outputs[-1][0]]
    bench.t0 = bench.t0[1:]
    bench.zs = [(0, [0, 0])] + [z for z in bench.zs
                                if z[0] > bench.reset_outputs[-1][0]]
    check_run(bench, expect)


@cocotb.test()
async def reference_window(dut):
    """Window start limits, peak ties, full-scale sums and no-reference flags."""
    num_ch = int(dut.NUM_CH.value)
    ctxs = [{"ref_enable": 0}, {"ref_min": 4095}, {"ref_min": 100},
            {"ref_min": 0}]
    bench = Bench(dut, num_ch, ready_prob=0.9, seed=5, ctxs=ctxs)
    rng = random.Random(21)
    await bench.reset()
    await bench.wait_cycles(3)

    # coarse peak bins (two for a tie), then the zoom bins of the period
    cases = [([0], "random"), ([1], "random"), ([2], "full"), ([61], 99),
             ([62], 100), ([63], "ramp"), ([10, 11], "zero"),
             ([11, 12], 4095), ([63, 0], "random"), ([30], "random"),
             ([5], "random"), ([33], "random")]
    column_ctx = [1, 2, 2, 3, 3, 1, 0, 0, 2, 3]
    ref_data = []
    for peaks, zoom_kind in cases:
        coarse = [rng.randrange(0, 40) for _ in range(REF_COARSE_BINS)]
        for peak in peaks:
            coarse[peak] = 200
        if zoom_kind == "full":
            zoom = [4095] * REF_ZOOM_BINS
        elif zoom_kind == "ramp":
            zoom = list(range(REF_ZOOM_BINS))
        elif zoom_kind == "zero":
            zoom = [0] * REF_ZOOM_BINS
        elif zoom_kind == "random":
            zoom = [rng.randrange(0, 4096) for _ in range(REF_ZOOM_BINS)]
        else:
            # largest zoom count exactly at a chosen value
            zoom = [rng.randrange(0, zoom_kind) for _ in range(REF_ZOOM_BINS)]
            zoom[rng.randrange(REF_ZOOM_BINS)] = zoom_kind
        ref_data.append(coarse + zoom)

    # a run as the sequencer orders it, the last two periods after a stop
    columns = [column(addr=index, seq=100 + index, ctx=ctx)
               for index, ctx in enumerate(column_ctx)]
    periods = []
    gen = [0, 0]
    for index in range(len(cases)):
        bank = index % 2
        coarse = columns[index] if index < len(columns) else None
        zoom = columns[index - 2] if index >= 2 else None
        periods.append(period(bank, coarse=coarse, zoom=zoom))
        bench.model.ref_data[(bank, gen[bank])] = ref_data[index]
        gen[bank] += 1

    for index, per in enumerate(periods):
        bench.post(bench.cycle + 2, per)
        await bench.wait_until(lambda: len(bench.bank_done) > index)
    await bench.idle()

    expect = expect_run(bench, periods)
    check_run(bench, expect)
    check_t0_timing(bench)
    assert expect["t0"][0]["start"] == 0
    assert any(t["sum"] == 32 * 4095 and t["moment"] == 4095 * 1024
               for t in expect["t0"])
    # the fifth zoom column's window is empty, which sets the flag at ref_min 0
    assert [t["no_ref"] for t in expect["t0"]][:6] == [0, 1, 0, 0, 1, 0]
    starts = [window_of(data, CTX_DEFAULT, CTX_DEFAULT)["start"]
              for data in ref_data[:len(columns)]]
    assert starts == [0, 0, 8, 952, 960, 960, 136, 152, 0, 456]
