# =============================================================================
# dsp_sched_tb.py : cocotb tests of the DSP scheduler and bank reader
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from bk_layout import JOB, JOB_W, ctx_array, ctx_word, pack, unpack

JOB_REF, JOB_COARSE = 0, 1
SEG_SPAN_ENTRY, SEG_GATE_ENTRY, SEG_BINS = range(3)
COL_INFO = [("addr", 6), ("seq", 16), ("ctx", 2), ("bank", 1), ("drop", 1),
            ("overrun", 1), ("quiet", 1)]
RD_BEAT = [("job", JOB_W), ("seg", 2), ("pair", 9), ("hist1", 12),
           ("hist0", 12), ("trunc1", 12), ("trunc0", 12), ("last", 1)]

HIST_RD_LAT = 2
RELEASE_WAIT = 4
REF_PAIRS = 32
SEGMENTS = [(SEG_SPAN_ENTRY, 432, 16), (SEG_GATE_ENTRY, 448, 16),
            (SEG_BINS, 0, 384)]
BEATS_PER_CH = 416


def unpack_beat(word):
    beat = unpack(RD_BEAT, word)
    beat["job"] = unpack(JOB, beat["job"])
    return beat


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
        self.ref_peak = {}

    def word(self, kind, bank, eng, local, pair):
        gen = self.generation[bank]
        return [mix(kind, bank, gen, eng, local, pair, k) & 0xFFF
                for k in range(2)]

    def ref_word(self, bank, pair):
        gen = self.generation[bank]
        values = [mix(7, bank, gen, pair, k) & 0x3 for k in range(2)]
        peak = self.ref_peak.get((bank, gen))
        if peak is not None and peak[0] == pair:
            values[peak[1]] = peak[2]
        return values

    def expected(self, info, no_ref):
        half = self.num_ch // 2
        beats, reads = [], []
        for pair in range(REF_PAIRS):
            hist = self.ref_word(info["bank"], pair)
            job = dict(kind=JOB_REF, ch=0, ctx=info["ctx"], no_ref=0,
                       overrun=info["overrun"], col_first=0, col_last=0,
                       col_addr=info["addr"], col_seq=info["seq"])
            beats.append(dict(job=job, seg=SEG_BINS, pair=pair,
                              hist0=hist[0], hist1=hist[1], trunc0=0,
                              trunc1=0, last=int(pair == REF_PAIRS - 1)))
        for ch in range(self.num_ch):
            eng, local = divmod(ch, half)
            for seg, base, count in SEGMENTS:
                for pair in range(count):
                    hist = self.word(1, info["bank"], eng, local, base + pair)
                    trunc = self.word(2, info["bank"], eng, local, base + pair)
                    if seg != SEG_BINS:
                        hist = [0, 0]
                    job = dict(kind=JOB_COARSE, ch=ch, ctx=info["ctx"],
                               no_ref=no_ref, overrun=info["overrun"],
                               col_first=int(ch == 0),
                               col_last=int(ch == self.num_ch - 1),
                               col_addr=info["addr"], col_seq=info["seq"])
                    beats.append(dict(job=job, seg=seg, pair=pair,
                                      hist0=hist[0], hist1=hist[1],
                                      trunc0=trunc[0], trunc1=trunc[1],
                                      last=int(seg == SEG_BINS and
                                               pair == count - 1)))
                    reads.append((eng, info["bank"], local, base + pair))
        return beats, reads


# =============================================================================
# Bench
# =============================================================================

class Bench:

    def __init__(self, dut, num_ch, ready_prob=1.0, seed=1):
        self.dut = dut
        self.num_ch = num_ch
        self.model = Engines(num_ch)
        self.ctxs = [ctx_word(), ctx_word(),
                     ctx_word(ref_enable=0),
                     ctx_word(ref_min=0)]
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
        self.rst_n = 1
        self.reset_outputs = []

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_ctx.value = ctx_array(self.ctxs)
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

    def col_info(self, addr, seq, ctx, bank, drop=0, overrun=0):
        return dict(addr=addr, seq=seq, ctx=ctx, bank=bank, drop=drop,
                    overrun=overrun)

    def post(self, cycle, info=None, abort=False):
        entry = self.cmds.setdefault(cycle, {})
        if info is not None:
            entry["info"] = info
            self.col_done[cycle] = info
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
            dut.i_col_done.value = int("info" in cmd)
            if "info" in cmd:
                dut.i_col_info.value = pack(COL_INFO, cmd["info"])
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
                     int(dut.o_ref_rd_valid.value), int(dut.o_bank_done.value)))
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
            self.busy.append(int(dut.o_busy.value))

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.i_clk)

    async def wait_until(self, predicate, limit=200000):
        start = self.cycle
        while not predicate():
            assert self.cycle - start < limit, "time-out waiting for condition"
            await RisingEdge(self.dut.i_clk)

    async def idle(self):
        await self.wait_until(lambda: not self.cmds)
        await self.wait_cycles(5)
        await self.wait_until(lambda: not any(self.busy[-3:]))


def strip(beat):
    copy = dict(beat)
    copy["job"] = dict(beat["job"])
    copy.pop("cycle", None)
    copy["job"].pop("drop", None)
    return copy


def column_beats(bench, seq):
    return [b for b in bench.beats if b["job"]["col_seq"] == seq]


def check_column(bench, info, no_ref, generation):
    """Compare reads and beats of one column with the engine model."""
    saved = bench.model.generation[info["bank"]]
    bench.model.generation[info["bank"]] = generation
    beats, reads = bench.model.expected(info, no_ref)
    bench.model.generation[info["bank"]] = saved
    got = [strip(b) for b in column_beats(bench, info["seq"])]
    assert len(got) == len(beats), (len(got), len(beats))
    for index, (a, b) in enumerate(zip(got, beats)):
        b["job"].pop("drop", None)
        assert a == b, f"beat {index}: {a} != {b}"
    got_reads = [r[1:] for r in bench.reads if r[2] == info["bank"]]
    return got_reads, reads


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def order_and_contents(dut):
    """Job order, read addresses and beat contents against the model."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch)
    await bench.reset()
    await bench.wait_cycles(3)
    bench.model.ref_peak[(0, 0)] = (17, 1, 4)
    first = bench.col_info(addr=5, seq=9, ctx=1, bank=0, overrun=1)
    second = bench.col_info(addr=6, seq=10, ctx=0, bank=1)
    start = bench.cycle + 2
    bench.post(start, first)
    await bench.wait_until(lambda: len(bench.bank_done) >= 1)
    bench.post(bench.cycle + 50, second)
    await bench.idle()

    assert [b for _, b in bench.bank_done] == [0, 1]
    reads0, expect0 = check_column(bench, first, no_ref=0, generation=0)
    reads1, expect1 = check_column(bench, second, no_ref=1, generation=0)
    assert reads0 == expect0 and reads1 == expect1
    refs = [(bank, pair) for _, bank, pair in bench.ref_reads]
    assert refs == [(0, p) for p in range(REF_PAIRS)] + \
        [(1, p) for p in range(REF_PAIRS)]

    # reference first, then one beat per cycle with ready high
    first_ref = bench.ref_reads[0][0]
    assert first_ref >= start + RELEASE_WAIT
    col0 = column_beats(bench, 9)
    cycles = [b["cycle"] for b in col0]
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles)))
    assert all(b["job"]["drop"] == 0 for b in bench.beats)
    assert bench.bank_done[0][0] == bench.reads[len(expect0) - 1][0] + 1
    total = bench.bank_done[0][0] - start
    dut._log.info("column of %d channels: bank done %d cycles after col_done,"
                  " last beat after %d", num_ch, total, cycles[-1] - start)
    assert total == RELEASE_WAIT + 1 + REF_PAIRS + num_ch * BEATS_PER_CH, total


@cocotb.test()
async def backpressure(dut):
    """Random ready keeps every beat, in order, across queued columns."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch, ready_prob=0.55, seed=7)
    await bench.reset()
    await bench.wait_cycles(3)
    first = bench.col_info(addr=1, seq=20, ctx=3, bank=0)
    second = bench.col_info(addr=2, seq=21, ctx=2, bank=1, overrun=1)
    bench.post(bench.cycle + 2, first)
    bench.post(bench.cycle + 40, second)
    await bench.idle()
    # ref_min 0 always finds a reference, ref_enable 0 never does
    reads0, expect0 = check_column(bench, first, no_ref=0, generation=0)
    reads1, expect1 = check_column(bench, second, no_ref=1, generation=0)
    assert reads0 == expect0 and reads1 == expect1
    assert len(bench.beats) == 2 * (REF_PAIRS + num_ch * BEATS_PER_CH)


@cocotb.test()
async def release_wait(dut):
    """Reads wait RELEASE_WAIT cycles and then for the bank's release."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch)
    await bench.reset()
    await bench.wait_cycles(3)
    bench.released = [0, 1]
    info = bench.col_info(addr=0, seq=0, ctx=0, bank=0)
    start = bench.cycle + 2
    bench.post(start, info)
    await bench.wait_cycles(200)
    assert not bench.ref_reads and not bench.reads
    assert bench.busy[-1] == 1
    release = bench.cycle + 1
    bench.released = [1, 1]
    await bench.idle()
    assert bench.ref_reads[0][0] > release
    assert bench.ref_reads[0][0] <= release + 2
    check_column(bench, info, no_ref=1, generation=0)


@cocotb.test()
async def abort_mid_column(dut):
    """Abort keeps reading and clearing, with drop set from then on."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch, ready_prob=0.8, seed=3)
    await bench.reset()
    await bench.wait_cycles(3)
    bench.model.ref_peak[(1, 0)] = (3, 0, 9)
    first = bench.col_info(addr=3, seq=30, ctx=1, bank=1)
    second = bench.col_info(addr=4, seq=31, ctx=1, bank=0)
    third = bench.col_info(addr=5, seq=32, ctx=1, bank=1)
    start = bench.cycle + 2
    bench.post(start, first)
    bench.post(start + 300, second)
    abort = start + num_ch * BEATS_PER_CH // 2
    bench.post(abort, abort=True)
    await bench.wait_until(lambda: len(bench.bank_done) >= 2)
    # a column reported in the cycle of an abort is dropped too
    late = bench.cycle + 20
    bench.post(late, third, abort=True)
    await bench.idle()

    reads0, expect0 = check_column(bench, first, no_ref=0, generation=0)
    reads1, expect1 = check_column(bench, second, no_ref=1, generation=0)
    check_column(bench, third, no_ref=1, generation=1)
    assert [b for _, b in bench.bank_done] == [1, 0, 1]
    col0 = column_beats(bench, 30)
    before = [b for b in col0 if b["cycle"] < abort]
    after = [b for b in col0 if b["cycle"] > abort]
    assert before and after
    assert all(b["job"]["drop"] == 0 for b in before)
    assert all(b["job"]["drop"] == 1 for b in after)
    assert all(b["job"]["drop"] == 1 for b in column_beats(bench, 31))
    assert all(b["job"]["drop"] == 1 for b in column_beats(bench, 32))


@cocotb.test()
async def reset_mid_column(dut):
    """Reset in mid-column, then a column reported in the first cycle after."""
    num_ch = int(dut.NUM_CH.value)
    bench = Bench(dut, num_ch, ready_prob=0.7, seed=11)
    await bench.reset()
    await bench.wait_cycles(3)
    bench.post(bench.cycle + 2, bench.col_info(addr=7, seq=40, ctx=0, bank=0))
    await bench.wait_cycles(num_ch * BEATS_PER_CH // 3)
    assert len(bench.beats) > 0 and not bench.bank_done
    bench.rst_n = 0
    await bench.wait_cycles(3)
    bench.rst_n = 1
    # nothing is presented or requested after the first reset edge
    assert all(v == rd == ref == done == 0
               for _, v, rd, ref, done in bench.reset_outputs[1:])
    beats_before = len(bench.beats)
    info = bench.col_info(addr=8, seq=41, ctx=1, bank=1)
    bench.post(bench.cycle + 1, info)
    await bench.idle()
    assert max(bench.col_done) == bench.reset_outputs[-1][0] + 1
    assert len(bench.beats) == beats_before + REF_PAIRS + num_ch * BEATS_PER_CH
    assert [b for _, b in bench.bank_done] == [1]
    check_column(bench, info, no_ref=1, generation=0)
