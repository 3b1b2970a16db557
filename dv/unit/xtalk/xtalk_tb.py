# =============================================================================
# xtalk_tb.py : cocotb tests of the crosstalk canceller
# =============================================================================

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import bk_layout
import bk_model as bk
from bk_model.config import COARSE_BINS, PRE_BINS, RANGE_BINS, REF_BINS, XT_MU_MAX
from bk_model.float_model import FloatNLMS, nlms_figures, nlms_within_bounds
from bk_model.glass import GlassScene
from bk_model.pileup import PileupOut

NUM_CH = int(os.environ.get("BK_NUM_CH", "32"))
NUM_CTX = 4
REF_PAIRS = REF_BINS // 2
COARSE_PAIRS = COARSE_BINS // 2
RANGE_PAIRS = RANGE_BINS // 2
JOB_REF, JOB_COARSE, JOB_ZOOM = 0, 1, 2
ZOOM_PAIRS = 48

# =============================================================================
# Beat layouts, fields MSB first
# =============================================================================

JOB_W = bk_layout.JOB_W
LAM_BEAT = [("job", JOB_W), ("pair", 9), ("lambda", 32), ("live", 24), ("nodata", 2),
            ("sat", 2), ("amb_sum", 22), ("last", 1)]
XT_BEAT = [("job", JOB_W), ("pair", 9), ("resid", 32), ("base", 32), ("live", 24),
           ("nodata", 2), ("sat", 2), ("double_talk", 1), ("last", 1)]


def pair_word(values, width):
    """[even, odd] into a packed [1:0] array, element 1 high."""
    mask = (1 << width) - 1
    return ((int(values[1]) & mask) << width) | (int(values[0]) & mask)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def split_pair(word, width, is_signed=False):
    even, odd = word & ((1 << width) - 1), word >> width
    if is_signed:
        return [signed(even, width), signed(odd, width)]
    return [even, odd]


def ctx_fields(ctx):
    """ctx_t field values of a model Context."""
    names = [name for name, _ in bk_layout.CTX]
    values = {name: getattr(ctx, name) for name in names if hasattr(ctx, name)}
    values["tmpl_coarse"] = list(ctx.tmpl_coarse)
    values["tmpl_zoom"] = list(ctx.tmpl_zoom)
    values["ref_enable"] = int(ctx.ref_enable)
    values["xt_adapt"] = int(ctx.xt_adapt)
    return values


# =============================================================================
# Columns
# =============================================================================

class Column:
    """Pile-up output of one column as the canceller receives it."""

    def __init__(self, ctx, ctx_index, ref_out, channels, drop=False, no_ref=False,
                 addr=0, seq=0, raw=None):
        self.ctx = ctx
        self.ctx_index = ctx_index
        self.ref_out = ref_out
        self.channels = channels
        self.drop = drop
        self.no_ref = no_ref
        self.addr = addr
        self.seq = seq
        self.raw = raw or {}

    def job(self, kind, ch, last_channel):
        return bk_layout.pack(bk_layout.JOB, {
            "kind": kind, "ch": ch, "ctx": self.ctx_index, "drop": int(self.drop),
            "no_ref": int(self.no_ref), "overrun": 0,
            "col_first": int(kind == JOB_REF), "col_last": int(last_channel),
            "col_addr": self.addr, "col_seq": self.seq})

    def ref_beats(self):
        job = self.job(JOB_REF, 0, False)
        out = self.ref_out
        for pair in range(REF_PAIRS):
            bins = (2 * pair, 2 * pair + 1)
            yield bk_layout.pack(LAM_BEAT, {
                "job": job, "pair": pair,
                "lambda": pair_word([out.lambda_q[b] for b in bins], 16),
                "live": pair_word([out.live[b] for b in bins], 12),
                "nodata": pair_word([out.nodata[b] for b in bins], 1),
                "sat": pair_word([out.sat[b] for b in bins], 1),
                "amb_sum": 0, "last": int(pair == REF_PAIRS - 1)})

    def coarse_beats(self, ch):
        job = self.job(JOB_COARSE, ch, ch == NUM_CH - 1)
        out, amb_sum = self.channels[ch]
        for pair in range(COARSE_PAIRS):
            bins = (2 * pair, 2 * pair + 1)
            yield bk_layout.pack(LAM_BEAT, {
                "job": job, "pair": pair,
                "lambda": pair_word([out.lambda_q[b] for b in bins], 16),
                "live": pair_word([out.live[b] for b in bins], 12),
                "nodata": pair_word([out.nodata[b] for b in bins], 1),
                "sat": pair_word([out.sat[b] for b in bins], 1),
                "amb_sum": amb_sum if pair >= PRE_BINS // 2 else 0,
                "last": int(pair == COARSE_PAIRS - 1)})

    def beats(self):
        yield from self.ref_beats()
        for ch in range(NUM_CH):
            yield from self.coarse_beats(ch)


def random_pileup(rng, scale, nodata_rate=0.03):
    """Random pile-up output of 768 bins with an ambient sum that fits 22 bits."""
    amb = rng.choice([0, 3, 40, 300, rng.randrange(0, 4000)]) if scale is None else scale
    noise = 1 + amb // 4
    rate = np.array([max(0, min(32767, amb + int(rng.gauss(0, noise)))) for _ in range(COARSE_BINS)],
                    dtype=np.int64)
    for _ in range(rng.randrange(0, 4)):
        rate[PRE_BINS + rng.randrange(0, 40)] = rng.choice([500, 3000, 20000, 32767])
    live = np.array([rng.choice([128, 4095, rng.randrange(0, 4096)]) for _ in range(COARSE_BINS)],
                    dtype=np.int64)
    nodata = np.array([rng.random() < nodata_rate for _ in range(COARSE_BINS)])
    sat = np.array([rng.random() < 0.02 for _ in range(COARSE_BINS)])
    rate[nodata] = 0
    out = PileupOut(rate, live, nodata, sat, live)
    amb_sum = int(np.where(nodata, 0, rate)[:PRE_BINS].sum())
    if rng.random() < 0.1:
        amb_sum = rng.randrange(0, 1 << 22)
    return out, amb_sum


def random_ref(rng):
    """Random corrected reference bins with a pulse somewhere."""
    rate = np.zeros(REF_BINS, dtype=np.int64)
    centre = rng.randrange(0, REF_BINS)
    height = rng.choice([300, 2048, 9000, 32767])
    for offset in range(-3, 4):
        j = centre + offset
        if 0 <= j < REF_BINS:
            rate[j] = max(0, min(32767, height - abs(offset) * height // 3 + rng.randrange(-50, 50)))
    for j in range(REF_BINS):
        if rng.random() < 0.2:
            rate[j] = rng.randrange(0, 400)
    live = np.array([rng.randrange(0, 4096) for _ in range(REF_BINS)], dtype=np.int64)
    nodata = np.array([rng.random() < 0.05 for _ in range(REF_BINS)])
    sat = np.array([rng.random() < 0.05 for _ in range(REF_BINS)])
    rate[nodata] = 0
    return PileupOut(rate, live, nodata, sat, live)


def glass_channels(ambient, blank=(), extra=None, short=None):
    """Corrected coarse bins of every channel: ambient and a glass return.

    Channels in blank are empty, as the ingress leaves a disabled channel.
    extra overwrites range bins of a channel, short lowers their live counts.
    """
    result = {}
    for ch in range(NUM_CH):
        live = np.full(COARSE_BINS, 128, np.int64)
        flags = np.zeros(COARSE_BINS, bool)
        if ch in blank:
            rate = np.zeros(COARSE_BINS, np.int64)
            result[ch] = (PileupOut(rate, live, flags, flags.copy(), live), 0)
            continue
        rate = np.full(COARSE_BINS, ambient, np.int64)
        rate[PRE_BINS:PRE_BINS + 4] += [300 + 10 * ch, 200, 50, 0]
        for bin_, value in (extra or {}).get(ch, ()):
            rate[PRE_BINS + bin_] = value
        for bin_, value in (short or {}).get(ch, ()):
            live[PRE_BINS + bin_] = value
        result[ch] = (PileupOut(rate, live, flags, flags.copy(), live), ambient * 64)
    return result


def glass_ref():
    """Corrected reference bins with the laser pulse at bin 32."""
    rate = np.zeros(REF_BINS, np.int64)
    rate[31:35] = [100, 1000, 700, 150]
    live = np.full(REF_BINS, 128, np.int64)
    flags = np.zeros(REF_BINS, bool)
    return PileupOut(rate, live, flags, flags.copy(), live)


def random_ctx(rng):
    """Context with random canceller and ambient fields, values as written."""
    raw = {
        "xt_range": rng.choice([0, 1, 5, 16, 31, 32, 32, 40, 63]),
        "xt_adapt": rng.random() < 0.8,
        "xt_hold": rng.randrange(0, 16),
        "xt_dt_gain": rng.choice([0, 0x08, 0x10, rng.randrange(256)]),
        "xt_mu": rng.choice([0, 1, 0x2000, 0x8000, 0xFFF0, 0xFFF1, 0xFFFF, rng.randrange(1 << 16)]),
        "xt_eps": rng.choice([0, 1, 0x100, 0xFFFF, rng.randrange(1 << 16)]),
        "xt_align": rng.randrange(0, 64),
        "pre_len_log2": rng.choice([0, 1, 6, 6, 7]),
        "k": rng.choice([0, 0x30, 0x50, rng.randrange(256)]),
    }
    model = bk.Context.reset().copy(**raw)
    model.xt_range = min(raw["xt_range"], 32)
    model.xt_mu = min(max(raw["xt_mu"], 1), XT_MU_MAX)
    model.xt_eps = max(raw["xt_eps"], 1)
    model.pre_len_log2 = min(raw["pre_len_log2"], 6)
    return model, raw


# =============================================================================
# Harness
# =============================================================================

class Harness:
    """Drives columns, collects the output and keeps the model in step."""

    def __init__(self, dut):
        self.dut = dut
        self.model = bk.Canceller(NUM_CH)
        self.ctx_words = [bk_layout.ctx_word()] * NUM_CTX
        self.chan_en = [(1 << NUM_CH) - 1] * NUM_CTX
        self.out = []
        self.faults = []
        self.ready_rate = 1.0
        self.rng = random.Random(int(os.environ.get("BK_SEED", "1")))
        self.cal_done_pulses = 0
        self.input_stalls = 0
        self.mac_fault = None
        self.busy_tail = None
        self.held_back = []   # disabled channels that the enable kept from adapting, per column

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ("i_valid", "i_beat", "i_cal", "i_cal_cols", "i_wsel_write", "i_wsel_ch",
                     "i_wsel_tap", "i_load"):
            getattr(dut, name).value = 0
        dut.i_ready.value = 1
        dut.i_ctx.value = bk_layout.ctx_array(self.ctx_words, view="xtalk")
        self.set_chan_en(0, self.chan_en[0])
        await self.reset()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.mac_monitor())

    async def reset(self, cycles=3):
        """Reset from a falling edge; the next beat may be offered at once."""
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            if int(dut.o_ready.value) or int(dut.o_valid.value) or int(dut.o_mac_valid.value):
                self.faults.append("o_ready, o_valid or o_mac_valid high in reset")
        dut.i_rst_n.value = 1
        self.model = bk.Canceller(NUM_CH)

    def set_ctx(self, index, values):
        self.ctx_words[index] = bk_layout.ctx_word(**values)
        self.dut.i_ctx.value = bk_layout.ctx_array(self.ctx_words, view="xtalk")

    def set_chan_en(self, index, mask):
        """CHAN_EN of context slot index, one bit per channel."""
        self.chan_en[index] = mask & ((1 << NUM_CH) - 1)
        self.dut.i_ctx_chan_en.value = sum(m << (s * NUM_CH) for s, m in enumerate(self.chan_en))

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            ready = int(self.rng.random() < self.ready_rate)
            dut.i_ready.value = ready
            await Timer(1, unit="ns")
            if not int(dut.i_rst_n.value):
                continue
            if int(dut.o_cal_done.value):
                self.cal_done_pulses += 1
            if ready and int(dut.o_valid.value):
                self.out.append(int(dut.o_beat.value))

    async def mac_monitor(self):
        """The canceller's MAC beats against the array contract (16 beats from first)."""
        dut = self.dut
        count = [None, None]
        recent = []
        while True:
            await FallingEdge(dut.i_clk)
            await Timer(1, unit="ns")
            if not int(dut.i_rst_n.value):
                count = [None, None]
                continue
            if not (int(dut.o_mac_valid.value) and int(dut.xt_mac_ready.value)):
                continue
            ctl = int(dut.xt_mac_ctl.value)
            first, last, tag = (ctl >> 18) & 3, (ctl >> 16) & 3, ctl & 0xFFFF
            recent = (recent + [f"first {first:02b} last {last:02b} kind {tag >> 14} "
                                f"tag {tag & 0x3FFF:#06x}"])[-8:]
            for half in range(2):
                if (first >> half) & 1:
                    count[half] = 1
                elif count[half] is None:
                    count[half] = 17
                else:
                    count[half] += 1
                if count[half] > 16 and not self.mac_fault:
                    self.mac_fault = (f"MAC half {half}: beat without first after reset or "
                                      f"past 16 beats; last beats: {'; '.join(recent)}")
                    self.faults.append(self.mac_fault)
                    self.dut._log.error(self.mac_fault)

    # -------------------------------------------------------------------------
    async def send(self, beats, gap=0.0):
        dut = self.dut
        for beat in beats:
            while gap and self.rng.random() < gap:
                dut.i_valid.value = 0
                await FallingEdge(dut.i_clk)
            dut.i_valid.value = 1
            dut.i_beat.value = beat
            while True:
                await Timer(1, unit="ns")
                ready = int(dut.o_ready.value)
                await FallingEdge(dut.i_clk)
                if ready:
                    break
                self.input_stalls += 1
        dut.i_valid.value = 0

    async def wait_output(self, count, limit=200000):
        for _ in range(limit):
            if len(self.out) >= count:
                return True
            await FallingEdge(self.dut.i_clk)
        return False

    async def wait_idle(self, limit=20000):
        dut = self.dut
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        for cycle in range(limit):
            if not int(dut.o_busy.value):
                self.busy_tail = cycle + 4
                # the monitor samples 1 ns after the edge, so let it see the last cycles
                for _ in range(2):
                    await FallingEdge(dut.i_clk)
                await Timer(2, unit="ns")
                return True
            await FallingEdge(dut.i_clk)
        return False

    async def calibrate(self, columns):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_cal.value = 1
        dut.i_cal_cols.value = columns
        await FallingEdge(dut.i_clk)
        dut.i_cal.value = 0
        self.model.calibrate(columns)

    async def read_weight(self, ch, tap, limit=5000):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_wsel_write.value = 1
        dut.i_wsel_ch.value = ch
        dut.i_wsel_tap.value = tap
        await FallingEdge(dut.i_clk)
        dut.i_wsel_write.value = 0
        for _ in range(limit):
            await FallingEdge(dut.i_clk)
            if int(dut.o_wdata_valid.value):
                return signed(int(dut.o_wdata.value), 16)
        self.faults.append(f"weight read ({ch}, {tap}) never completed")
        return None

    async def check_weights(self, label, channels=None):
        channels = range(NUM_CH) if channels is None else channels
        for ch in channels:
            for tap in range(16):
                got = await self.read_weight(ch, tap)
                want = int(self.model.weights[ch, tap])
                if got != want:
                    self.faults.append(f"{label}: weight ({ch}, {tap}) read {got}, model {want}")

    def check_status(self, label):
        dut = self.dut
        got = (int(dut.o_cal_pending.value), int(dut.o_calibrated.value), int(dut.o_cal_busy.value))
        want = (int(self.model.cal_pending is not None), int(self.model.calibrated),
                int(self.model.calibrating))
        if got != want:
            self.faults.append(f"{label}: (cal_pending, calibrated, cal_busy) {got}, model {want}")
        if self.cal_done_pulses != self.model.cal_done_count:
            self.faults.append(f"{label}: {self.cal_done_pulses} CAL_DONE pulses, "
                               f"model {self.model.cal_done_count}")

    # -------------------------------------------------------------------------
    async def run_column(self, column, gap=0.0, weights=True, label=None):
        """Send a column, compare every output beat, then the weights; returns the ColumnResult."""
        start = len(self.out)
        await self.send(column.beats(), gap)
        return await self.finish_column(column, start, weights, label)

    async def finish_column(self, column, start, weights=True, label=None):
        """Model a column already sent, then compare its output beats, weights and status."""
        label = label or f"column {column.seq}"
        result = self.model_column(column)
        if not await self.wait_output(start + NUM_CH * RANGE_PAIRS):
            self.faults.append(f"{label}: {len(self.out) - start} of {NUM_CH * RANGE_PAIRS} "
                               "output beats")
            return result
        if not await self.wait_idle():
            self.faults.append(f"{label}: o_busy stays high after the column")
        self.compare(column, result, self.out[start:start + NUM_CH * RANGE_PAIRS], label)
        if weights:
            await self.check_weights(label)
        self.check_status(label)
        return result

    def model_column(self, column):
        """The model's column, in which a channel disabled in the column's context adapts
        only during a calibration."""
        model = self.model
        mask = self.chan_en[column.ctx_index]
        disabled = [ch for ch in range(NUM_CH) if not (mask >> ch) & 1]
        if not disabled:
            return model.column(column.ctx, column.ref_out.lambda_q, column.ref_out.nodata,
                                column.channels, drop=column.drop, no_ref=column.no_ref)
        result = model.reference(column.ctx, column.ref_out.lambda_q, column.ref_out.nodata,
                                 column.drop, column.no_ref)
        for ch in sorted(column.channels):
            pileup_out, amb_sum = column.channels[ch]
            model.coarse(ch, pileup_out, amb_sum)
        held = []
        if not result.calibrating and not column.drop:
            # disabled channels that would adapt if they were enabled
            held = [ch for ch in disabled
                    if model.calibrated and column.ctx.xt_adapt and not column.no_ref
                    and not any(result.fired[ch]) and model.hold[ch] == 0]
            result.adapting = [ch for ch in result.adapting if ch not in disabled]
        self.held_back.append(held)
        return model.batch()

    def compare(self, column, result, beats, label):
        faults = []
        bins = column.ctx.xt_bins
        for index, word in enumerate(beats):
            ch, pair = divmod(index, RANGE_PAIRS)
            got = bk_layout.unpack(XT_BEAT, word)
            want = result.residuals[ch].pair(pair)
            if got["job"] != column.job(JOB_COARSE, ch, ch == NUM_CH - 1):
                faults.append(f"ch {ch} pair {pair}: job {got['job']:#x}")
            fields = {
                "pair": (got["pair"], pair),
                "resid": (split_pair(got["resid"], 16, True), want["resid"]),
                "base": (split_pair(got["base"], 16), want["base"]),
                "live": (split_pair(got["live"], 12), want["live"]),
                "nodata": (split_pair(got["nodata"], 1), [int(v) for v in want["nodata"]]),
                "sat": (split_pair(got["sat"], 1), [int(v) for v in want["sat"]]),
                "last": (got["last"], int(pair == RANGE_PAIRS - 1)),
            }
            first = result.first_fire.get(ch)
            talk = int(first is not None and first <= 2 * pair + 1)
            fields["double_talk"] = (got["double_talk"], talk)
            for name, (seen, expected) in fields.items():
                if seen != expected:
                    faults.append(f"ch {ch} pair {pair} ({2 * pair}, {2 * pair + 1}) {name}: "
                                  f"got {seen}, model {expected} (R {bins})")
        for text in faults[:40]:
            self.faults.append(f"{label}: {text}")
        if len(faults) > 40:
            self.faults.append(f"{label}: {len(faults) - 40} more beat faults")

    def report(self):
        for fault in self.faults[:60]:
            self.dut._log.error(fault)
        assert not self.faults, f"{len(self.faults)} faults"


def make_column(rng, ctx, ctx_index, seq, drop=False, no_ref=False, scale=None):
    channels = {ch: random_pileup(rng, scale) for ch in range(NUM_CH)}
    return Column(ctx, ctx_index, random_ref(rng), channels, drop, no_ref, seq % 64, seq)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def random_columns(dut):
    """Reference job and stream of random columns; every beat and every weight."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(31)
    plan = [dict(cal=1), {}, dict(cal=3), {}, dict(drop=True), dict(no_ref=True), {},
            dict(no_ref=True), dict(cal=0, drop=True), {}, {}, dict(drop=True, cal=2),
            dict(no_ref=True), {}, {}]
    for seq, step in enumerate(plan):
        ctx, raw = random_ctx(rng)
        ctx_index = seq % NUM_CTX
        h.set_ctx(ctx_index, {**ctx_fields(ctx), **raw})
        if "cal" in step:
            await h.calibrate(step["cal"])
            h.check_status(f"column {seq} command")
        column = make_column(rng, ctx, ctx_index, seq, drop=step.get("drop", False),
                             no_ref=step.get("no_ref", False))
        result = await h.run_column(column)
        dut._log.info(f"column {seq}: R {ctx.xt_bins}, adapting {len(result.adapting)}, "
                      f"fired {sum(any(f) for f in result.fired.values())}, "
                      f"calibrating {result.calibrating}")
    h.report()


@cocotb.test()
async def glass_scene(dut):
    """Cover glass after calibration against the float64 NLMS and its bound."""
    h = Harness(dut)
    await h.start()
    ctx = bk.Context.reset().copy(dead_time=0, xt_dt_gain=0x10)
    h.set_ctx(0, ctx_fields(ctx))
    rng = np.random.default_rng(7)
    taps = {ch: [0.25 + 0.1 * rng.random(), 0.12 * rng.random(), 0.05 * rng.random()]
            for ch in range(NUM_CH)}
    scene = GlassScene(ctx, taps, seed=7)
    reference = FloatNLMS(NUM_CH)
    calibration, columns = 20, int(os.environ.get("BK_GLASS_COLUMNS", "70"))
    await h.calibrate(calibration)
    exact, floating = [], []
    for seq in range(columns):
        drawn = scene.column(NUM_CH)
        column = Column(ctx, 0, drawn.ref_out, drawn.channels, seq=seq)
        result = await h.run_column(column, weights=seq in (0, calibration - 1, columns - 1))
        residuals = reference.follow(ctx, result)
        start = len(h.out) - NUM_CH * RANGE_PAIRS
        observed = []
        for ch in range(NUM_CH):
            values = []
            for pair in range(3):
                word = h.out[start + ch * RANGE_PAIRS + pair]
                values += split_pair(bk_layout.unpack(XT_BEAT, word)["resid"], 16, True)
            observed.append(values)
        exact.append(observed)
        floating.append([residuals[ch][:6] * 2048 for ch in range(NUM_CH)])
    floor = np.sqrt(np.mean([scene.noise_floor(ch, 6) for ch in range(NUM_CH)])) * 2048
    steady = slice(calibration + 20, None)
    faults = nlms_within_bounds(np.array(exact, float)[steady], np.array(floating)[steady], floor)
    h.faults += [f"glass bound: {text}" for text in faults]
    dut._log.info("glass figures (difference / floor, RMS ratio, float / floor): %s",
                  nlms_figures(np.array(exact, float)[steady], np.array(floating)[steady], floor))
    h.report()


@cocotb.test()
async def large_step(dut):
    """mu written as 0xFFFF and eps 1: a large regressor, then a small one that saturates weights."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(5)
    ctx = bk.Context.reset().copy(xt_mu=XT_MU_MAX, xt_eps=1, xt_dt_gain=0, k=0, xt_align=20)
    h.set_ctx(1, {**ctx_fields(ctx), "xt_mu": 0xFFFF})
    await h.calibrate(8)
    for seq in range(8):
        small = seq >= 2
        channels = {}
        for ch in range(NUM_CH):
            if small:
                rate = np.full(COARSE_BINS, 32767, np.int64)
            else:
                rate = np.array([rng.randrange(-32768, 32768) for _ in range(COARSE_BINS)], np.int64)
            rate[:PRE_BINS] = 0
            live = np.full(COARSE_BINS, 4095, np.int64)
            flags = np.zeros(COARSE_BINS, bool)
            channels[ch] = (PileupOut(rate, live, flags, flags.copy(), live), 0)
        low, high = (1, 400) if small else (20000, 32768)
        ref_rate = np.array([rng.randrange(low, high) for _ in range(REF_BINS)], np.int64)
        flags = np.zeros(REF_BINS, bool)
        ref = PileupOut(ref_rate, np.full(REF_BINS, 4095, np.int64), flags, flags.copy(),
                        np.full(REF_BINS, 4095, np.int64))
        await h.run_column(Column(ctx, 1, ref, channels, seq=seq))
    limit = int((h.model.weights >= 32767).sum())
    dut._log.info(f"weights at +32767 after the batches: {limit}")
    if limit == 0:
        h.faults.append("stimulus: no weight reached its format limit")
    h.report()


@cocotb.test()
async def freezes(dut):
    """Both detectors, each alone, predicted glass under a low Geigel gain, then hold-over."""
    h = Harness(dut)
    await h.start()
    ctx = bk.Context.reset().copy(xt_dt_gain=0x10, xt_hold=2, xt_range=8, k=0x40, xt_mu=0x4000)
    h.set_ctx(0, ctx_fields(ctx))
    ambient = 40

    def channels(extra=None, short=None):
        return glass_channels(ambient, extra=extra, short=short)

    ref = glass_ref()

    await h.calibrate(6)
    seq = 0
    for _ in range(6):
        await h.run_column(Column(ctx, 0, ref, channels(), seq=seq), weights=False)
        seq += 1
    await h.check_weights("after calibration")

    def frozen(result, before, cases):
        for ch, want in cases.items():
            if result.fired[ch] != want:
                h.faults.append(f"stimulus: channel {ch} fired {result.fired[ch]}, meant {want}")
            if any(want) and (h.model.weights[ch] != before[ch]).any():
                h.faults.append(f"model: frozen channel {ch} changed its weights")

    def adapting(result, want, label):
        if result.adapting != want:
            h.faults.append(f"model: {label} adapts {result.adapting}, meant {want}")

    # a target above x_max fires both detectors, one below it the residual
    # alone, and one above x_max in a bin with two live shots the Geigel alone
    fired = {1: (True, True), 3: (False, True), 5: (True, False)}
    others = [ch for ch in range(NUM_CH) if ch not in fired]
    before = h.model.weights.copy()
    result = await h.run_column(Column(ctx, 0, ref, channels({1: [(2, 3000)], 3: [(6, 900)],
                                                              5: [(5, 3000)]}, {5: [(5, 2)]}),
                                       seq=seq))
    seq += 1
    frozen(result, before, fired)
    adapting(result, others, "freeze column")

    # a low Geigel gain puts the glass return of every channel above
    # dt_gain * x_max, but it is predicted, so no channel fires
    ctx_dt = ctx.copy(xt_dt_gain=0x04)
    h.set_ctx(1, ctx_fields(ctx_dt))
    glass = channels()
    x_max = int(ref.lambda_q.max())
    for ch in range(NUM_CH):
        strong = (int(glass[ch][0].lambda_q[PRE_BINS]) - ambient) * 16 > ctx_dt.xt_dt_gain * x_max
        if not strong:
            h.faults.append(f"stimulus: glass of channel {ch} below the Geigel threshold")
    before = h.model.weights.copy()
    result = await h.run_column(Column(ctx_dt, 1, ref, glass, seq=seq))
    seq += 1
    frozen(result, before, {ch: (False, False) for ch in range(NUM_CH)})
    adapting(result, others, "glass column")

    # hold-over of two columns, then every channel adapts again
    for hold in range(2):
        result = await h.run_column(Column(ctx, 0, ref, channels(), seq=seq))
        seq += 1
        adapting(result, others if hold == 0 else list(range(NUM_CH)), f"hold-over column {hold}")
    h.report()


@cocotb.test()
async def one_channel(dut):
    """One adapting channel, so each pair of the batch follows the last update of the one before.

    Every other channel fires both detectors. With a single channel left the
    filter read of a pair comes right behind the weight write of the previous
    pair, and at fewer than 32 lanes the group writes of a pair follow each
    other in consecutive cycles. The weights are checked against the model
    after every column, and the cycles from the last output beat to the end
    of o_busy are logged.
    """
    h = Harness(dut)
    await h.start()
    ctx = bk.Context.reset().copy(xt_dt_gain=0x10, xt_hold=0, xt_range=32, k=0x40,
                                  xt_mu=0x6000, xt_eps=1)
    h.set_ctx(0, ctx_fields(ctx))
    ambient = 40
    rng = random.Random(23)

    def channels(adapting):
        result = {}
        for ch in range(NUM_CH):
            rate = np.full(COARSE_BINS, ambient, np.int64)
            rate[PRE_BINS:PRE_BINS + 32] += [rng.randrange(0, 400) for _ in range(32)]
            if adapting is not None and ch != adapting:
                rate[PRE_BINS + 2] = 3000
            live = np.full(COARSE_BINS, 128, np.int64)
            flags = np.zeros(COARSE_BINS, bool)
            result[ch] = (PileupOut(rate, live, flags, flags.copy(), live), ambient * 64)
        return result

    def reference():
        rate = np.zeros(REF_BINS, np.int64)
        rate[31:35] = [100, 1000, 700, 150]
        rate[35:60] = [rng.randrange(0, 300) for _ in range(25)]
        live = np.full(REF_BINS, 128, np.int64)
        flags = np.zeros(REF_BINS, bool)
        return PileupOut(rate, live, flags, flags.copy(), live)

    await h.calibrate(1)
    await h.run_column(Column(ctx, 0, reference(), channels(None), seq=0), weights=False)
    tails = []
    for seq, (adapting, load) in enumerate([(0, 0), (NUM_CH - 1, 0), (NUM_CH // 2, 1),
                                            (1, 0)], start=1):
        dut.i_load.value = load
        result = await h.run_column(Column(ctx, 0, reference(), channels(adapting), seq=seq),
                                    label=f"column {seq}, channel {adapting} alone")
        if result.adapting != [adapting]:
            h.faults.append(f"stimulus: column {seq} adapts {result.adapting}, meant [{adapting}]")
        if not load:
            tails.append(h.busy_tail)
    dut.i_load.value = 0
    dut._log.info(f"cycles from the last output beat to o_busy low, one channel: {tails}")
    h.report()


@cocotb.test()
async def disabled_channel(dut):
    """A disabled channel keeps its weights outside calibration and adapts during one.

    Context 1 disables three channels, whose histograms are empty as the
    ingress leaves them, while the other channels see the glass return.
    Without the enable the empty channels would adapt towards zero weights.
    """
    h = Harness(dut)
    await h.start()
    ctx = bk.Context.reset().copy(xt_dt_gain=0x10, xt_hold=1, xt_range=8, k=0x40, xt_mu=0x4000)
    disabled = (1, NUM_CH // 2, NUM_CH - 1)
    ctx_off = ctx.copy()
    for ch in disabled:
        ctx_off.chan[ch].enable = False
    h.set_ctx(0, ctx_fields(ctx))
    h.set_ctx(1, ctx_fields(ctx_off))
    h.set_chan_en(1, sum(int(ctx_off.chan[ch].enable) << ch for ch in range(NUM_CH)))
    ambient = 40

    def channels(blank=()):
        return glass_channels(ambient, blank=blank)

    ref = glass_ref()

    # calibration with every channel enabled
    await h.calibrate(4)
    seq = 0
    for _ in range(4):
        await h.run_column(Column(ctx, 0, ref, channels(), seq=seq), weights=False)
        seq += 1
    await h.check_weights("after calibration")
    calibrated = h.model.weights.copy()

    # disabled outside calibration: weights of the disabled channels stay
    start = len(h.held_back)
    for _ in range(3):
        await h.run_column(Column(ctx_off, 1, ref, channels(disabled), seq=seq),
                           label=f"column {seq}, disabled {list(disabled)}")
        seq += 1
    if not any(h.held_back[start:]):
        h.faults.append("stimulus: no disabled channel would have adapted")
    for ch in disabled:
        if (h.model.weights[ch] != calibrated[ch]).any():
            h.faults.append(f"model: disabled channel {ch} changed its weights")
    others = [ch for ch in range(NUM_CH) if ch not in disabled]
    if not any((h.model.weights[ch] != calibrated[ch]).any() for ch in others):
        h.faults.append("stimulus: no enabled channel adapted")

    # a calibration adapts the disabled channels as well
    await h.calibrate(2)
    for _ in range(2):
        await h.run_column(Column(ctx_off, 1, ref, channels(disabled), seq=seq),
                           label=f"column {seq}, calibration, disabled {list(disabled)}")
        seq += 1
    for ch in disabled:
        if not (h.model.weights[ch] != calibrated[ch]).any():
            h.faults.append(f"model: disabled channel {ch} kept its weights in calibration")

    # enabled again
    for _ in range(2):
        await h.run_column(Column(ctx, 0, ref, channels(), seq=seq))
        seq += 1
    dut._log.info(f"disabled channels held back per column: {h.held_back[start:start + 3]}")
    h.report()


@cocotb.test()
async def backpressure(dut):
    """Random output stalls and a busy MAC array from the other client."""
    h = Harness(dut)
    await h.start()
    h.ready_rate = 0.55
    dut.i_load.value = 1
    rng = random.Random(12)
    for seq, cal in enumerate((2, None, None, 1)):
        ctx, raw = random_ctx(rng)
        ctx = ctx.copy(xt_adapt=True)
        raw["xt_adapt"] = 1
        h.set_ctx(seq % NUM_CTX, {**ctx_fields(ctx), **raw})
        if cal is not None:
            await h.calibrate(cal)
        await h.run_column(make_column(rng, ctx, seq % NUM_CTX, seq), gap=0.1)
    dut._log.info(f"input stalls {h.input_stalls}")
    h.report()


@cocotb.test()
async def reset_midcolumn(dut):
    """Reset in the middle of a coarse job, then a column from the first cycle after it."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(14)
    ctx = bk.Context.reset().copy(xt_dt_gain=0, k=0x50)
    h.set_ctx(0, ctx_fields(ctx))
    await h.calibrate(1)
    await h.run_column(make_column(rng, ctx, 0, 0))
    if not h.model.weights.any():
        h.faults.append("stimulus: no weight learned before the reset")

    # stop in the middle of channel 1's job
    column = make_column(rng, ctx, 0, 1)
    beats = list(column.beats())
    await h.send(beats[:REF_PAIRS + COARSE_PAIRS + 100])
    await h.reset(cycles=2)
    h.out.clear()
    h.cal_done_pulses = 0

    # the next column starts in the first cycle after reset
    await h.run_column(make_column(rng, ctx, 0, 2), label="column after reset")
    await h.calibrate(1)
    await h.run_column(make_column(rng, ctx, 0, 3), label="calibration after reset")
    h.report()


# =============================================================================
# Reset during the adaptation batch
# =============================================================================

# Control outputs and their reset values (XT_WDATA resets to zero)
RESET_VALUES = {"o_ready": 0, "o_valid": 0, "o_mac_valid": 0, "o_busy": 0,
                "o_cal_pending": 0, "o_calibrated": 0, "o_cal_busy": 0, "o_cal_done": 0,
                "o_wdata_valid": 0, "o_wdata": 0}

# Batch cycle of the reset (counted from the first cycle of o_busy after the
# column end), reset length, calibration columns ahead of the batch column,
# and the access made in the first cycle after reset. A write round resets
# in a cycle of the timed batch with the store's write strobe high, the last
# one or the first one in its second half.
BATCH_RESETS = [
    ("first", 3, 2, "beat"),
    (300, 2, 1, "read"),
    ("last", 1, 2, "beat"),
    ("last write", 1, 2, "read"),
    ("middle write", 1, 2, "beat"),
]


class BatchScene:
    """Ambient, a glass return in the first 32 range bins and a reference pulse."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.ctx = bk.Context.reset().copy(xt_dt_gain=0x10, xt_hold=0, xt_range=32, k=0x40,
                                           xt_mu=0x4000, xt_eps=1)
        self.ambient = 40

    def column(self, seq):
        rng = self.rng
        channels = {}
        for ch in range(NUM_CH):
            rate = np.full(COARSE_BINS, self.ambient, np.int64)
            rate[PRE_BINS:PRE_BINS + 32] += [rng.randrange(0, 400) for _ in range(32)]
            live = np.full(COARSE_BINS, 128, np.int64)
            flags = np.zeros(COARSE_BINS, bool)
            channels[ch] = (PileupOut(rate, live, flags, flags.copy(), live), self.ambient * 64)
        ref_rate = np.zeros(REF_BINS, np.int64)
        ref_rate[31:35] = [100, 1000, 700, 150]
        ref_rate[35:60] = [rng.randrange(0, 300) for _ in range(25)]
        live = np.full(REF_BINS, 128, np.int64)
        flags = np.zeros(REF_BINS, bool)
        ref = PileupOut(ref_rate, live, flags, flags.copy(), live)
        return Column(self.ctx, 0, ref, channels, addr=seq % 64, seq=seq)


async def watch_after_reset(h, quiet):
    """Fault on any output named in quiet that goes high, while out of reset."""
    dut = h.dut
    seen = set()
    while True:
        await FallingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        if not int(dut.i_rst_n.value):
            continue
        for name, label in list(quiet.items()):
            if int(getattr(dut, name).value) and (name, label) not in seen:
                seen.add((name, label))
                h.faults.append(f"{label}: {name} high after reset before any access that "
                                "allows it")


async def batch_rise(h, label, limit=5000):
    """Wait from the end of a column's input for the first cycle of its batch."""
    dut = h.dut
    await Timer(1, unit="ns")
    if int(dut.o_busy.value):
        h.faults.append(f"{label}: o_busy high when the last input beat was taken, so the "
                        "batch cannot be told from the normalization")
    for cycle in range(limit):
        await FallingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        if int(dut.o_busy.value):
            return cycle + 1
    h.faults.append(f"{label}: no batch within {limit} cycles of the column end")
    return None


async def reset_under_traffic(h, cycles, junk_beat, label):
    """Reset from the current falling edge while every input port offers a transfer.

    A beat, a calibration command and a weight read are held for the whole
    reset, and the output is ready. None may be taken, and every control
    output holds its reset value from the first clock edge of the reset on.
    o_ready is low from the moment i_rst_n falls.
    """
    dut = h.dut
    dut.i_rst_n.value = 0
    dut.i_valid.value = 1
    dut.i_beat.value = junk_beat
    dut.i_cal.value = 1
    dut.i_cal_cols.value = 7
    dut.i_wsel_write.value = 1
    dut.i_wsel_ch.value = 1
    dut.i_wsel_tap.value = 3
    await Timer(1, unit="ns")
    if int(dut.o_ready.value):
        h.faults.append(f"{label}: o_ready high with i_rst_n low, before the first edge")
    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        for name, value in RESET_VALUES.items():
            got = int(getattr(dut, name).value)
            if got != value:
                h.faults.append(f"{label}: reset cycle {cycle}: {name} {got}, reset value {value}")
        if int(dut.o_weight_write.value):
            h.faults.append(f"{label}: reset cycle {cycle}: weight store written")
    dut.i_rst_n.value = 1
    for name in ("i_valid", "i_cal", "i_wsel_write"):
        getattr(dut, name).value = 0
    h.model = bk.Canceller(NUM_CH)
    h.cal_done_pulses = 0


@cocotb.test()
async def reset_batch(dut):
    """Reset at the first, a middle and the last cycle of the adaptation batch.

    Two further rounds reset for one cycle at a weight write. Each round
    calibrates, runs a column whose batch is timed, then resets during the
    batch of the next column with every input port offering a transfer. After reset the outputs must stay quiet, the weights read as
    zero, and the next column and a new calibration match a model started
    from reset. The first cycle after reset carries either the next column's
    first beat or a weight read together with a calibration command.
    """
    h = Harness(dut)
    await h.start()
    scene = BatchScene(43)
    h.set_ctx(0, ctx_fields(scene.ctx))
    quiet = {}
    cocotb.start_soon(watch_after_reset(h, quiet))
    seq = 0
    for round_, (offset, cycles, cal, access) in enumerate(BATCH_RESETS):
        label = f"round {round_} (reset at batch cycle {offset}, {cycles} cycles)"

        # timed batch of a calibration column
        await h.calibrate(cal)
        column = scene.column(seq)
        seq += 1
        start = len(h.out)
        await h.send(column.beats())
        delay = await batch_rise(h, f"{label} timed column")
        length, writes, late = 0, [], []
        while int(dut.o_busy.value):
            if int(dut.o_weight_write.value):
                writes.append(length)
            length += 1
            await FallingEdge(dut.i_clk)
            await Timer(1, unit="ns")

        # every weight write of the batch falls inside o_busy
        for cycle in range(64):
            if int(dut.o_weight_write.value):
                late.append(length + cycle)
            await FallingEdge(dut.i_clk)
            await Timer(1, unit="ns")
        if late:
            h.faults.append(f"{label} timed column: weight writes at batch cycles {late[:8]}, "
                            f"after o_busy fell at cycle {length}")
        await h.finish_column(column, start, label=f"{label} timed column")
        dut._log.info(f"{label}: batch starts {delay} cycles after the last input beat, o_busy "
                      f"stays high for {length} cycles, {len(writes)} weight writes in cycles "
                      f"{writes[:1]} to {writes[-1:]}")

        # the column whose batch is reset
        column = scene.column(seq)
        seq += 1
        start = len(h.out)
        await h.send(column.beats())
        weights_before = h.model.weights.copy()
        if not weights_before.any():
            h.faults.append(f"stimulus: {label}: every weight zero before the reset")
        result = h.model.column(column.ctx, column.ref_out.lambda_q, column.ref_out.nodata,
                                column.channels)
        if not result.adapting:
            h.faults.append(f"stimulus: {label}: no channel adapts in the batch column")
        if await batch_rise(h, f"{label} reset column") is None:
            break
        middle = [cycle for cycle in writes if cycle >= length // 2]
        target = {"first": 0, "last": length - 1, "last write": writes[-1] if writes else 0,
                  "middle write": middle[0] if middle else 0}.get(offset, offset)
        for _ in range(target):
            await FallingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        if not int(dut.o_busy.value):
            h.faults.append(f"{label}: o_busy low at batch cycle {target}, so the reset missed "
                            "the batch")
        if "write" in str(offset) and not int(dut.o_weight_write.value):
            h.faults.append(f"{label}: no weight write at batch cycle {target}")

        # beats that left before the reset, a prefix of the model's stream
        before = h.out[start:]
        h.compare(column, result, before, f"{label} before reset")
        if target >= 8 and len(before) != NUM_CH * RANGE_PAIRS:
            h.faults.append(f"{label}: {len(before)} of {NUM_CH * RANGE_PAIRS} output beats "
                            "before the reset")

        junk = next(scene.column(seq + 100).ref_beats())
        await reset_under_traffic(h, cycles, junk, label)
        h.out.clear()
        for name in ("o_weight_write", "o_wdata_valid", "o_cal_pending", "o_cal_busy",
                     "o_cal_done", "o_calibrated"):
            quiet[name] = label

        if access == "beat":
            # the next column's first beat in the first cycle after reset
            column = scene.column(seq)
            seq += 1
            first = next(column.ref_beats())
            dut.i_valid.value = 1
            dut.i_beat.value = first
            await Timer(1, unit="ns")
            if not int(dut.o_ready.value):
                h.faults.append(f"{label}: beat offered in the first cycle after reset not taken")
            await h.send(column.beats())
            await h.finish_column(column, 0, weights=False, label=f"{label} column after reset")
            quiet.clear()
            await h.check_weights(f"{label} column after reset")

            # a calibration from reset
            await h.calibrate(1)
            await h.run_column(scene.column(seq), label=f"{label} calibration after reset")
            seq += 1
        else:
            # a weight read and a calibration command in the first cycle after reset
            ch, tap = map(int, np.argwhere(weights_before != 0)[0])
            for name in ("o_busy", "o_mac_valid"):
                quiet[name] = label
            dut.i_wsel_write.value = 1
            dut.i_wsel_ch.value = ch
            dut.i_wsel_tap.value = tap
            dut.i_cal.value = 1
            dut.i_cal_cols.value = 1
            await FallingEdge(dut.i_clk)
            dut.i_wsel_write.value = 0
            dut.i_cal.value = 0
            del quiet["o_wdata_valid"]
            del quiet["o_cal_pending"]
            h.model.calibrate(1)
            for _ in range(5000):
                await FallingEdge(dut.i_clk)
                if int(dut.o_wdata_valid.value):
                    break
            else:
                h.faults.append(f"{label}: weight read in the first cycle after reset never "
                                "completed")
            got = signed(int(dut.o_wdata.value), 16)
            if got != 0:
                h.faults.append(f"{label}: weight ({ch}, {tap}) read {got} after reset, "
                                f"{int(weights_before[ch, tap])} before it, expected 0")
            await h.check_weights(f"{label} after reset")
            h.check_status(f"{label} after reset")
            quiet.clear()
            column = scene.column(seq)
            seq += 1
            await h.run_column(column, label=f"{label} calibration after reset")
    h.report()


# =============================================================================
# Zoom jobs
# =============================================================================

class ZoomJob:
    """Pile-up output of one zoom job and the beats the canceller must forward."""

    def __init__(self, rng, ctx, ctx_index, ch, bank, last, seq, drop=False):
        self.ctx = ctx
        self.ctx_index = ctx_index
        self.ch = ch
        self.bank = bank
        self.last = last
        self.seq = seq
        self.drop = drop
        bins = 2 * ZOOM_PAIRS
        scale = rng.choice([0, 5, 40, 300, 3000])
        self.lam = np.array([rng.randrange(-32768, 32768) if rng.random() < 0.1
                             else max(-32768, min(32767, scale + int(rng.gauss(0, 1 + scale))))
                             for _ in range(bins)], dtype=np.int64)
        self.live = np.array([rng.randrange(0, 4096) for _ in range(bins)], dtype=np.int64)
        self.nodata = np.array([rng.random() < 0.08 for _ in range(bins)])
        self.sat = np.array([rng.random() < 0.05 for _ in range(bins)])
        self.lam[self.nodata] = 0
        self.amb_sum = rng.choice([0, 1, 7, 40 * 64, 300 * 64, rng.randrange(0, 1 << 22),
                                   (1 << 22) - 1])

    def job(self):
        return bk_layout.pack(bk_layout.JOB, {
            "kind": JOB_ZOOM, "ch": self.ch, "ctx": self.ctx_index, "drop": int(self.drop),
            "col_first": int(self.ch == 0), "col_last": int(self.last),
            "bank": self.bank, "col_addr": self.seq % 64, "col_seq": self.seq})

    def beats(self):
        job = self.job()
        for pair in range(ZOOM_PAIRS):
            bins = (2 * pair, 2 * pair + 1)
            yield bk_layout.pack(LAM_BEAT, {
                "job": job, "pair": pair,
                "lambda": pair_word([self.lam[b] for b in bins], 16),
                "live": pair_word([self.live[b] for b in bins], 12),
                "nodata": pair_word([self.nodata[b] for b in bins], 1),
                "sat": pair_word([self.sat[b] for b in bins], 1),
                "amb_sum": self.amb_sum, "last": int(pair == ZOOM_PAIRS - 1)})

    def compare(self, beats, label):
        """Forwarded beats against A, Az = (A + 4) >> 3 and e = sat16(lambda - Az)."""
        faults = []
        zoom_amb = (bk.stream.ambient(self.ctx, self.amb_sum) + 4) >> 3
        resid = np.where(self.nodata, 0, bk.stream.sat16(self.lam - zoom_amb))
        # the base field saturates as in the coarse stream
        base = min(65535, zoom_amb)
        for pair, word in enumerate(beats):
            got = bk_layout.unpack(XT_BEAT, word)
            bins = (2 * pair, 2 * pair + 1)
            fields = {
                "job": (got["job"], self.job()),
                "pair": (got["pair"], pair),
                "resid": (split_pair(got["resid"], 16, True), [int(resid[b]) for b in bins]),
                "base": (split_pair(got["base"], 16), [base, base]),
                "live": (split_pair(got["live"], 12), [int(self.live[b]) for b in bins]),
                "nodata": (split_pair(got["nodata"], 1), [int(self.nodata[b]) for b in bins]),
                "sat": (split_pair(got["sat"], 1), [int(self.sat[b]) for b in bins]),
                "double_talk": (got["double_talk"], 0),
                "last": (got["last"], int(pair == ZOOM_PAIRS - 1)),
            }
            for name, (seen, expected) in fields.items():
                if seen != expected:
                    faults.append(f"{label} zoom ch {self.ch} pair {pair} {name}: got {seen}, "
                                  f"model {expected} (A_sum {self.amb_sum}, "
                                  f"pre_len_log2 {self.ctx.pre_len_log2})")
        return faults


def zoom_jobs(rng, ctx, ctx_index, bank, seq, channels=None, drop=False):
    channels = list(range(NUM_CH)) if channels is None else channels
    return [ZoomJob(rng, ctx, ctx_index, ch, bank, ch == channels[-1], seq, drop)
            for ch in channels]


async def run_periods(h, periods, gap=0.0, label="periods"):
    """Send periods back to back, each (column or None, zoom jobs), then check all.

    A period streams its column's reference job, its zoom jobs and then its
    coarse jobs, so zoom beats meet the batch of the previous column and a
    zoom-only period follows a column without waiting for it.
    """
    start = len(h.out)
    beats = []
    for column, zooms in periods:
        if column is not None:
            beats += list(column.ref_beats())
        for zoom in zooms:
            beats += list(zoom.beats())
        if column is not None:
            for ch in range(NUM_CH):
                beats += list(column.coarse_beats(ch))
    await h.send(beats, gap)

    total = sum(len(zooms) * ZOOM_PAIRS + (NUM_CH * RANGE_PAIRS if column else 0)
                for column, zooms in periods)
    if not await h.wait_output(start + total):
        h.faults.append(f"{label}: {len(h.out) - start} of {total} output beats")
        return
    if not await h.wait_idle():
        h.faults.append(f"{label}: o_busy stays high after the periods")

    index = start
    for number, (column, zooms) in enumerate(periods):
        for zoom in zooms:
            h.faults += zoom.compare(h.out[index:index + ZOOM_PAIRS], f"{label} period {number}")
            index += ZOOM_PAIRS
        if column is not None:
            result = h.model.column(column.ctx, column.ref_out.lambda_q, column.ref_out.nodata,
                                    column.channels, drop=column.drop, no_ref=column.no_ref)
            h.compare(column, result, h.out[index:index + NUM_CH * RANGE_PAIRS],
                      f"{label} period {number}")
            index += NUM_CH * RANGE_PAIRS


@cocotb.test()
async def zoom_passthrough(dut):
    """Zoom jobs between reference and coarse jobs and in zoom-only periods.

    Zoom beats are forwarded with the zoom ambient of their own context, and
    the weights, detector results and calibration count follow the model of
    the coarse columns alone.
    """
    h = Harness(dut)
    await h.start()
    rng = random.Random(41)
    ctxs = []
    for index in range(NUM_CTX):
        ctx, raw = random_ctx(rng)
        ctx = ctx.copy(xt_adapt=True)
        raw["xt_adapt"] = 1
        raw["pre_len_log2"] = [6, 0, 3, 7][index]
        ctx.pre_len_log2 = min(raw["pre_len_log2"], 6)
        h.set_ctx(index, {**ctx_fields(ctx), **raw})
        ctxs.append(ctx)

    # calibration over two columns that carry zoom jobs of other contexts
    await h.calibrate(2)
    await run_periods(h, [
        (make_column(rng, ctxs[0], 0, 0), zoom_jobs(rng, ctxs[1], 1, 0, 60)),
        (make_column(rng, ctxs[0], 0, 1), zoom_jobs(rng, ctxs[2], 2, 1, 61, [0, 3, 5])),
    ], label="calibration")
    h.check_status("after calibration")
    await h.check_weights("after calibration")

    # a zoom-only period right behind a column, while its batch runs, then a
    # dropped zoom column and a column without zoom jobs
    await run_periods(h, [
        (make_column(rng, ctxs[1], 1, 2), zoom_jobs(rng, ctxs[3], 3, 0, 62)),
        (None, zoom_jobs(rng, ctxs[0], 0, 1, 63)),
        (None, zoom_jobs(rng, ctxs[2], 2, 0, 64, [1, 2], drop=True)),
        (make_column(rng, ctxs[2], 2, 3), []),
        (make_column(rng, ctxs[3], 3, 4, no_ref=True), zoom_jobs(rng, ctxs[1], 1, 1, 65, [7])),
    ], gap=0.1, label="tracking")
    h.check_status("after tracking")
    await h.check_weights("after tracking")

    # output stalls with zoom jobs on both sides of a column end
    h.ready_rate = 0.6
    await run_periods(h, [
        (make_column(rng, ctxs[0], 0, 5), zoom_jobs(rng, ctxs[3], 3, 0, 66, [0])),
        (None, zoom_jobs(rng, ctxs[1], 1, 1, 67, [NUM_CH - 1])),
        (make_column(rng, ctxs[0], 0, 6), zoom_jobs(rng, ctxs[2], 2, 0, 68, [2, 4])),
    ], gap=0.05, label="stalls")
    h.check_status("after stalls")
    await h.check_weights("after stalls")
    h.report()
