# =============================================================================
# host_tb.py : cocotb tests of the host unit
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamSink

import bk_layout
from bk_model.records import Echo, Header, encode_echo, encode_header

# =============================================================================
# Register map, as specified
# =============================================================================

REG_ID, REG_CTRL, REG_STATUS = 0x000, 0x004, 0x008
REG_IRQ_RAW, REG_IRQ_EN, REG_IRQ_STATUS = 0x00C, 0x010, 0x014
REG_DITHER, REG_LASER_IDLE = 0x018, 0x020
REG_OVERRUNS, REG_COL_DROPS, REG_COL_DONE = 0x024, 0x028, 0x02C
REG_CNT_SEL, REG_CNT_CLEAR = 0x030, 0x04C
REG_XT_CAL, REG_XT_WSEL, REG_XT_WDATA, REG_REC_ERRS = 0x050, 0x054, 0x058, 0x05C
REG_PASS_MIN, REG_SHOTS, REG_COLUMNS = 0x060, 0x100, 0x104
CNT_REGS = {0x034: "i_cnt_offered", 0x038: "i_cnt_accepted", 0x03C: "i_cnt_trunc",
            0x040: "i_cnt_notkept", 0x044: "i_cnt_order", 0x048: "i_cnt_port"}

CTRL_ENABLE, CTRL_STOP, CTRL_ABORT, CTRL_COMMIT, CTRL_CAL = 1, 2, 4, 8, 16
IRQ_COL_READY, IRQ_COL_DROP, IRQ_OVERRUN = 1, 2, 4
IRQ_STOPPED, IRQ_PORT_ERR, IRQ_COMMIT = 8, 16, 32
IRQ_REC_ERR, IRQ_CAL_DONE, IRQ_COMMIT_ERR = 64, 128, 256
IRQ_ALL = 0x1FF
STATUS_CALIBRATED, STATUS_CAL_RUNNING = 1 << 17, 1 << 18

SEQ_INIT, SEQ_IDLE, SEQ_RUN = 0, 1, 2
REC_START, REC_ECHO, REC_END, REC_END_DROP = 0, 1, 2, 3

ID_VALUE = 0x424B0100

REG_TMPL_C, REG_TMPL_Z, REG_WALK = 0x140, 0x160, 0x180
TMPL_RESET_C = [0] * 6 + [0x2000, 0x4000, 0x2000] + [0] * 7
TMPL_RESET_Z = [0] * 5 + [0x2000, 0x4000, 0x4000, 0x4000, 0x2000] + [0] * 6
WALK_RESET = [0] * 16


def tmpl_fields(name, taps, n):
    return [(f"{name}{2 * n}", 0, 16, taps[2 * n]), (f"{name}{2 * n + 1}", 16, 16, taps[2 * n + 1])]


# shadow registers: offset -> [(field, lsb, width, reset)]
SHADOW = {
    0x100: [("shots_coarse", 0, 12, 128), ("shots_zoom", 16, 12, 128)],
    0x104: [("columns", 0, 7, 1)],
    0x108: [("g", 0, 3, 4), ("quantum", 8, 4, 1)],
    0x10C: [("hist_start", 0, 10, 512), ("dead_time", 16, 10, 512)],
    0x110: [("ref_start", 0, 14, 768), ("ref_min", 16, 12, 4), ("ref_enable", 31, 1, 1)],
    0x114: [("pre_len_log2", 0, 3, 6), ("guard", 8, 6, 0), ("live_floor", 16, 12, 8)],
    0x118: [("k", 0, 8, 0x50), ("radius", 8, 4, 2), ("zradius", 12, 4, 4)],
    0x11C: [("chan_en", 0, 32, 0xFFFFFFFF)],
    0x120: [("xt_range", 0, 6, 32), ("xt_adapt", 8, 1, 1), ("xt_hold", 16, 4, 4),
            ("xt_dt_gain", 24, 8, 0x08)],
    0x124: [("xt_mu", 0, 16, 0x2000), ("xt_eps", 16, 16, 0x0100)],
    0x128: [("xt_align", 0, 6, 32)],
}
for _n in range(8):
    SHADOW[REG_TMPL_C + 4 * _n] = tmpl_fields("tc", TMPL_RESET_C, _n)
    SHADOW[REG_TMPL_Z + 4 * _n] = tmpl_fields("tz", TMPL_RESET_Z, _n)
    SHADOW[REG_WALK + 4 * _n] = tmpl_fields("wk", WALK_RESET, _n)
CHAN_SKEW = [("skew", 0, 10, 0), ("offset", 16, 16, 0)]
CHAN_GATE = [("gate_start", 0, 10, 0), ("gate_end", 16, 10, 703)]

# live read-write registers: offset -> (mask, reset)
LIVE_RW = {REG_IRQ_EN: (0x1FF, 0), REG_DITHER: (0xFFFF0001, 0x10000), REG_CNT_SEL: (0x3F, 0),
           REG_XT_CAL: (0xFF, 16), REG_XT_WSEL: (0x0F1F, 0)}


def pass_min(num_ch):
    """Least shot count of a pass, from the worst DSP work of a period."""
    work = 512 * num_ch + 32 * max(num_ch, 26) + 1365
    return -(-work // 224)


def shots_word(coarse, zoom):
    return zoom << 16 | coarse


def field_mask(fields):
    return sum(((1 << w) - 1) << lsb for _, lsb, w, _ in fields)


def field_reset(fields):
    return sum(rst << lsb for _, lsb, _, rst in fields)


def field_get(word, fields, name):
    for fname, lsb, w, _ in fields:
        if fname == name:
            return (word >> lsb) & ((1 << w) - 1)
    raise KeyError(name)


def strobe_merge(old, new, strb, mask):
    lanes = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
    return ((old & ~lanes) | (new & lanes)) & mask


class RegModel:
    """Shadow and live register values as written."""

    def __init__(self, num_ch):
        self.num_ch = num_ch
        self.words = {}
        self.masks = {}
        for off, fields in SHADOW.items():
            self.words[off] = field_reset(fields)
            self.masks[off] = field_mask(fields)
        for ch in range(num_ch):
            for off, fields in ((0x200 + 8 * ch, CHAN_SKEW), (0x204 + 8 * ch, CHAN_GATE)):
                self.words[off] = field_reset(fields)
                self.masks[off] = field_mask(fields)
        for off, (mask, rst) in LIVE_RW.items():
            self.words[off] = rst
            self.masks[off] = mask

    def write(self, off, data, strb=0xF):
        if off in self.words:
            self.words[off] = strobe_merge(self.words[off], data, strb, self.masks[off])

    def context(self):
        """Context a commit must produce, with the clamps of the register table."""
        w = self.words
        ctx = {}
        for off, fields in SHADOW.items():
            for name, _, _, _ in fields:
                ctx[name] = field_get(w[off], fields, name)
        ctx["shots_coarse"] = ctx["shots_coarse"] or 1
        ctx["shots_zoom"] = ctx["shots_zoom"] or 1
        ctx["columns"] = min(max(ctx["columns"], 1), 64)
        ctx["g"] = min(ctx["g"], 4)
        ctx["quantum"] = max(ctx["quantum"], 1)
        ctx["dead_time"] = min(ctx["dead_time"], 512)
        ctx["hist_start"] = max(ctx["hist_start"], ctx["dead_time"])
        ctx["pre_len_log2"] = min(ctx["pre_len_log2"], 6)
        ctx["guard"] = min(ctx["guard"], 64 - (1 << ctx["pre_len_log2"]))
        ctx["radius"] = max(ctx["radius"], 1)
        ctx["zradius"] = max(ctx["zradius"], 1)
        ctx["xt_range"] = min(ctx["xt_range"], 32)
        ctx["xt_mu"] = min(max(ctx["xt_mu"], 1), 0xFFF0)
        ctx["xt_eps"] = ctx["xt_eps"] or 1
        ctx["tmpl_coarse"] = bk_layout.taps_word([ctx.pop(f"tc{t}") for t in range(16)])
        ctx["tmpl_zoom"] = bk_layout.taps_word([ctx.pop(f"tz{t}") for t in range(16)])
        ctx["walk"] = bk_layout.taps_word([ctx.pop(f"wk{t}") for t in range(16)])
        chan_en = ctx.pop("chan_en")
        chans = []
        for ch in range(self.num_ch):
            skew = w[0x200 + 8 * ch] & 0x3FF
            gate = w[0x204 + 8 * ch]
            chans.append({"offset": w[0x200 + 8 * ch] >> 16,
                          "skew": skew,
                          "gate_start": min(gate & 0x3FF, 703),
                          "gate_end": min((gate >> 16) & 0x3FF, 703),
                          "enable": chan_en >> ch & 1})
        ctx["chan"] = chans
        return ctx


def taps_of(word):
    """Signed taps of a tap_t [15:0] word, tap 0 first."""
    taps = []
    for t in range(16):
        tap = word >> (16 * t) & 0xFFFF
        taps.append(tap - 0x10000 if tap & 0x8000 else tap)
    return taps


# =============================================================================
# Canceller stand-in
# =============================================================================

def weight_of(ch, tap):
    """Signed weight the stand-in returns for a channel and tap."""
    value = (ch * 2741 + tap * 977 + 0x1234) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Responder:
    """Weight read register of the canceller, as its unit document states it.

    A fetch pulse clears the valid level at the next edge. The weight and the
    valid level are set latency + 2 edges after the pulse, where a latency of
    1 is the fastest the canceller answers. A new pulse restarts the fetch,
    and a channel at or above NUM_CH reads zero.
    """

    def __init__(self, dut, num_ch, latency=1):
        self.dut = dut
        self.num_ch = num_ch
        self.latency = latency
        self.fetches = []
        self.done = []
        dut.i_wdata.value = 0
        dut.i_wdata_valid.value = 0
        cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        wdata, valid = 0, 0
        pending = None
        while True:
            await RisingEdge(d.i_clk)
            d.i_wdata.value = wdata
            d.i_wdata_valid.value = valid
            await ReadOnly()

            # register values after the next edge
            if not int(d.i_rst_n.value):
                wdata, valid, pending = 0, 0, None
            elif int(d.o_wsel_write.value):
                ch, tap = int(d.o_wsel_ch.value), int(d.o_wsel_tap.value)
                self.fetches.append((ch, tap))
                latency = self.latency() if callable(self.latency) else self.latency
                pending = [max(latency, 1) + 1, ch, tap]
                valid = 0
            elif pending is not None:
                pending[0] -= 1
                if pending[0] == 0:
                    _, ch, tap = pending
                    wdata = (weight_of(ch, tap) if ch < self.num_ch else 0) & 0xFFFF
                    valid = 1
                    self.done.append((ch, tap))
                    pending = None


# =============================================================================
# Testbench
# =============================================================================

class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.num_ch = int(os.environ.get("BK_NUM_CH", "32"))
        self.model = RegModel(self.num_ch)
        cocotb.start_soon(Clock(dut.i_clk, 15625, unit="ps", period_high=7812).start())
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.i_clk)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.i_clk,
                                  dut.i_rst_n, reset_active_level=False, byte_size=64)
        for name in ("i_col_boundary", "i_ctx_busy", "i_bank_clear", "i_idle_cycles",
                     "i_overrun", "i_stopped", "i_port_err", "i_rec_valid", "i_rec_kind",
                     "i_rec_data", "i_cal_pending", "i_calibrated", "i_cal_busy",
                     "i_cal_done", "i_lost_valid", "i_lost_count", *CNT_REGS.values()):
            getattr(dut, name).value = 0
        dut.i_seq_state.value = SEQ_RUN
        dut.i_rst_n.value = 0
        self.responder = Responder(dut, self.num_ch)
        self.stream = StreamModel(self)
        self.frames = []
        cocotb.start_soon(self.stream.run())

    async def reset(self, cycles=4):
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.i_clk)

    async def settle(self):
        # The bus driver returns inside the access phase and releases the bus
        # on the next edge, so wait until the write has landed and the bus is
        # free before driving anything else.
        await RisingEdge(self.dut.i_clk)
        await Timer(1, unit="ns")

    async def read(self, addr):
        data = await self.apb.read(addr)
        await self.settle()
        return int.from_bytes(data, "little")

    async def write(self, addr, data, strb=0xF):
        await self.apb.write(addr, data, strb=strb)
        await self.settle()
        self.model.write(addr, data, strb)

    def pulse(self, name, value=1):
        """Drive a port for the current cycle only."""
        sig = getattr(self.dut, name)
        sig.value = value

        async def drop():
            await RisingEdge(self.dut.i_clk)
            sig.value = 0

        cocotb.start_soon(drop())

    async def manual(self, addr, write, data=0, strb=0xF, hook=None):
        """One APB transfer driven cycle by cycle; hook runs in the first cycle
        of the access phase, and self.waits counts its wait states."""
        d = self.dut
        d.s_apb_psel.value = 1
        d.s_apb_penable.value = 0
        d.s_apb_pwrite.value = int(write)
        d.s_apb_paddr.value = addr
        d.s_apb_pwdata.value = data
        d.s_apb_pstrb.value = strb if write else 0
        await RisingEdge(d.i_clk)
        d.s_apb_penable.value = 1
        if hook:
            hook()
        await ReadOnly()
        self.waits = 0
        while not int(d.s_apb_pready.value) and self.waits < 8:
            await RisingEdge(d.i_clk)
            await ReadOnly()
            self.waits += 1
        result = (int(d.s_apb_prdata.value), int(d.s_apb_pslverr.value),
                  int(d.s_apb_pready.value))
        await RisingEdge(d.i_clk)
        d.s_apb_psel.value = 0
        d.s_apb_penable.value = 0
        d.s_apb_pwrite.value = 0
        d.s_apb_paddr.value = 0
        d.s_apb_pwdata.value = 0
        d.s_apb_pstrb.value = 0
        if write and result[2] and not result[1]:
            self.model.write(addr, data, strb)
        return result

    def ctx(self, slot):
        """Context slot as the model's dict, channel entries under "chan"."""
        value = int(self.dut.o_ctx.value) >> (slot * bk_layout.CTX_W)
        ctx = bk_layout.unpack(bk_layout.CTX, value & ((1 << bk_layout.CTX_W) - 1))
        chans = int(self.dut.o_chan_ctx.value) >> (slot * self.num_ch * bk_layout.CHAN_CFG_W)
        ctx["chan"] = []
        for ch in range(self.num_ch):
            word = chans >> (ch * bk_layout.CHAN_CFG_W) & ((1 << bk_layout.CHAN_CFG_W) - 1)
            ctx["chan"].append(bk_layout.unpack(bk_layout.CHAN_CFG, word))
        return ctx

    def cur(self):
        return int(self.dut.o_ctx_cur.value)


class StreamModel:
    """Cycle model of the record buffer from the interface specification."""

    def __init__(self, tb):
        self.tb = tb
        self.clear()

    def clear(self):
        self.held = 0
        self.column = None
        self.echoes = 0
        self.expected = []
        self.drops = 0
        self.errors = 0
        self.overflows = 0
        self.done = 0
        self.ready = 0
        self.beat_cycles = []
        self.cycle = 0
        self.last_stall = None

    async def run(self):
        d = self.tb.dut
        # sample mid-cycle, after every testbench write of the cycle
        while True:
            await FallingEdge(d.i_clk)
            await ReadOnly()
            self.cycle += 1
            if not int(d.i_rst_n.value):
                assert not int(d.m_axis_tvalid.value), "stream valid during reset"
                self.held = 0
                self.column = None
                self.last_stall = None
                continue
            valid = int(d.m_axis_tvalid.value)
            ready = int(d.m_axis_tready.value)
            if valid:
                beat = (int(d.m_axis_tdata.value), int(d.m_axis_tlast.value))
                if self.last_stall is not None:
                    assert beat == self.last_stall, "stream beat changed while stalled"
                self.last_stall = None if ready else beat
            else:
                assert self.last_stall is None, "stream valid dropped while stalled"
            if valid and ready:
                self.beat_cycles.append(self.cycle)
                if int(d.m_axis_tlast.value):
                    self.held -= 1
                    self.done += 1
            if int(d.i_rec_valid.value):
                self.record(int(d.i_rec_kind.value), int(d.i_rec_data.value))
            # columns the sequencer lost add to the same count
            if int(d.i_lost_valid.value):
                self.drops += int(d.i_lost_count.value)

    def record(self, kind, data):
        # A protocol error drops the open column whole, then the record is
        # taken as if no column were open. A record outside a column is lost.
        # The 129th echo of a column, kept or dropped, is an error once.
        if kind == REC_ECHO and self.column is not None:
            self.echoes += 1
            if self.echoes == 129:
                self.errors += 1
                self.overflows += 1
                if isinstance(self.column, list):
                    self.held -= 1
                    self.drops += 1
                    self.column = "drop"
        if kind == REC_START and self.column is not None:
            self.errors += 1
            if isinstance(self.column, list):
                self.held -= 1
                self.drops += 1
            self.column = None
        elif kind != REC_START and self.column is None:
            self.errors += 1
            return
        if kind == REC_START:
            self.echoes = 0
            if self.held < 2:
                self.held += 1
                self.column = [data]
            else:
                self.column = "drop"
                self.drops += 1
        elif kind == REC_ECHO:
            if isinstance(self.column, list):
                self.column.append(data)
        elif kind == REC_END:
            if isinstance(self.column, list):
                header = self.column[0] & ~(0xFF << 48) | (len(self.column) - 1) << 48
                self.expected.append([header] + self.column[1:])
                self.ready += 1
            self.column = None
        elif kind == REC_END_DROP:
            if isinstance(self.column, list):
                self.held -= 1
                self.drops += 1
            self.column = None


def make_column(rng, seq, count):
    header = encode_header(Header(column=rng.randrange(64), count=0, sequence=seq,
                                  overrun=rng.random() < 0.2, no_ref=rng.random() < 0.2))
    echoes = []
    for i in range(count):
        echoes.append(encode_echo(Echo(channel=i // 4, index=i % 4,
                                       range=rng.randrange(1 << 19),
                                       intensity=rng.randrange(1 << 16),
                                       confidence=rng.randrange(256),
                                       saturated=rng.random() < 0.5,
                                       coarse_only=rng.random() < 0.5)))
    return header, echoes


async def send_records(tb, records):
    """Drive (kind, data) records, one per cycle; None leaves a cycle idle."""
    d = tb.dut
    for rec in records:
        if rec is None:
            d.i_rec_valid.value = 0
        else:
            d.i_rec_valid.value = 1
            d.i_rec_kind.value = rec[0]
            d.i_rec_data.value = rec[1]
        await RisingEdge(d.i_clk)
    d.i_rec_valid.value = 0


def column_records(header, echoes, rng=None, gap=0.0, end=REC_END):
    recs = [(REC_START, header)]
    for echo in echoes:
        while rng and rng.random() < gap:
            recs.append(None)
        recs.append((REC_ECHO, echo))
    recs.append((end, 0))
    return recs


def random_pauses(rng, p):
    while True:
        yield rng.random() < p


async def collect(tb, n, limit=20000):
    for _ in range(limit):
        while not tb.sink.empty():
            frame = tb.sink.recv_nowait()
            tb.frames.append([int(x) for x in frame.tdata])
        if len(tb.frames) >= n:
            break
        await RisingEdge(tb.dut.i_clk)
    return tb.frames


async def check_stream(tb, extra_cycles=50):
    await tb.cycles(extra_cycles)
    await collect(tb, len(tb.stream.expected))
    await tb.cycles(extra_cycles)
    frames = await collect(tb, 0, limit=1)
    assert len(frames) == len(tb.stream.expected), \
        f"{len(frames)} columns delivered, {len(tb.stream.expected)} expected"
    for i, (got, exp) in enumerate(zip(frames, tb.stream.expected)):
        assert got == exp, f"column {i}: got {len(got)} beats {got[:2]}, expected {exp[:2]}"
    assert await tb.read(REG_COL_DROPS) == tb.stream.drops
    assert await tb.read(REG_COL_DONE) == tb.stream.done
    assert await tb.read(REG_REC_ERRS) == tb.stream.errors
    return frames


async def start(dut):
    tb = Tb(dut)
    await tb.reset()
    return tb


# =============================================================================
# Registers
# =============================================================================

@cocotb.test()
async def reset_values(dut):
    """Every register reads its specified reset value."""
    tb = await start(dut)
    dut.i_seq_state.value = SEQ_INIT
    await tb.cycles(1)
    assert await tb.read(REG_ID) == ID_VALUE
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_STATUS) == 1 << 8
    for off in (REG_IRQ_RAW, REG_IRQ_EN, REG_IRQ_STATUS, REG_LASER_IDLE, REG_OVERRUNS,
                REG_COL_DROPS, REG_COL_DONE, REG_CNT_SEL, REG_CNT_CLEAR, *CNT_REGS,
                REG_XT_WSEL, REG_XT_WDATA, REG_REC_ERRS):
        assert await tb.read(off) == 0, f"register 0x{off:03x}"
    assert await tb.read(REG_DITHER) == 0x10000
    assert await tb.read(REG_XT_CAL) == 16
    assert await tb.read(REG_PASS_MIN) == pass_min(tb.num_ch)
    assert int(dut.o_cal_cols.value) == 16
    for off, fields in SHADOW.items():
        assert await tb.read(off) == field_reset(fields), f"register 0x{off:03x}"
    for ch in range(tb.num_ch):
        assert await tb.read(0x200 + 8 * ch) == 0
        assert await tb.read(0x204 + 8 * ch) == 703 << 16
    reset_ctx = RegModel(tb.num_ch).context()
    for slot in range(4):
        assert tb.ctx(slot) == reset_ctx, f"slot {slot}"
    assert taps_of(tb.ctx(0)["tmpl_coarse"]) == TMPL_RESET_C
    assert taps_of(tb.ctx(0)["tmpl_zoom"]) == TMPL_RESET_Z
    assert taps_of(tb.ctx(0)["walk"]) == WALK_RESET
    assert tb.ctx(0)["zradius"] == 4 and tb.ctx(0)["radius"] == 2
    assert await tb.read(0x118) == 0x4250
    assert await tb.read(REG_TMPL_Z + 8) == 0x20000000
    assert await tb.read(REG_TMPL_Z + 12) == 0x40004000
    assert await tb.read(REG_TMPL_Z + 16) == 0x00004000 | 0x2000 << 16
    assert all(ch["offset"] == 0 for ch in tb.ctx(0)["chan"])
    assert tb.ctx(0)["xt_range"] == 32 and tb.ctx(0)["xt_mu"] == 0x2000
    assert tb.cur() == 0
    assert int(dut.o_irq.value) == 0
    assert int(dut.o_dither_en.value) == 0
    assert int(dut.o_dither_seed.value) == 1
    assert int(dut.m_axis_tvalid.value) == 0


@cocotb.test()
async def register_strobes(dut):
    """Read-write registers take byte strobes and keep only their fields."""
    tb = await start(dut)
    rng = random.Random(11)
    offsets = list(SHADOW) + list(LIVE_RW)
    offsets += [0x200 + 8 * ch + k for ch in range(tb.num_ch) for k in (0, 4)]
    for _ in range(300):
        off = rng.choice(offsets)
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await tb.write(off, data, strb)
        if rng.random() < 0.5:
            probe = rng.choice(offsets)
            assert await tb.read(probe) == tb.model.words[probe], f"0x{probe:03x}"
    for off in offsets:
        assert await tb.read(off) == tb.model.words[off], f"0x{off:03x}"

    # read-only registers ignore writes without an error
    for off in (REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_LASER_IDLE, REG_COL_DONE, 0x034,
                REG_XT_WDATA, REG_REC_ERRS, REG_PASS_MIN):
        before = await tb.read(off)
        await tb.write(off, 0xFFFFFFFF)
        assert await tb.read(off) == before


@cocotb.test()
async def unmapped_addresses(dut):
    """Addresses outside the map raise PSLVERR and writes to them do nothing."""
    tb = await start(dut)
    unmapped = [0x01C, 0x064, 0x0FC, 0x12C, 0x13C, 0x142, 0x182, 0x1A0, 0x1FC,
                0x200 + 8 * tb.num_ch, 0x204 + 8 * tb.num_ch, 0x3FC, 0x400, 0xFFC, 0x002,
                0x101, 0x203]
    before = {off: await tb.read(off) for off in list(SHADOW) + list(LIVE_RW)}
    for off in unmapped:
        await tb.apb.write(off, 0xFFFFFFFF, error_expected=True)
        await tb.settle()
        await tb.apb.read(off, error_expected=True)
        await tb.settle()
        rdata, err, ready = await tb.manual(off, False)
        assert err == 1 and ready == 1
    for off, value in before.items():
        assert await tb.read(off) == value
    # mapped addresses answer without an error
    for off in (REG_ID, 0x11C, REG_WALK, REG_WALK + 28, 0x204 + 8 * (tb.num_ch - 1)):
        rdata, err, ready = await tb.manual(off, False)
        assert err == 0 and ready == 1


@cocotb.test()
async def counters_and_commands(dut):
    """Command pulses, counter selection, dither outputs and status fields."""
    tb = await start(dut)
    seen = {"o_enable": 0, "o_stop": 0, "o_abort": 0, "o_cnt_clear": 0}

    async def count_pulses():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            for name in seen:
                seen[name] += int(getattr(dut, name).value)

    cocotb.start_soon(count_pulses())
    await tb.write(REG_CTRL, CTRL_ENABLE)
    await tb.write(REG_CTRL, CTRL_STOP | CTRL_ABORT)
    await tb.write(REG_CTRL, CTRL_ENABLE, strb=0x2)
    await tb.write(REG_CNT_CLEAR, 1)
    await tb.write(REG_CNT_CLEAR, 2)
    await tb.cycles(3)
    assert seen == {"o_enable": 1, "o_stop": 1, "o_abort": 1, "o_cnt_clear": 1}, seen
    assert await tb.read(REG_CTRL) == 0

    await tb.write(REG_CNT_SEL, 0xFFFFFF20 | 1)
    assert int(dut.o_cnt_sel.value) == 33
    for i, (off, name) in enumerate(CNT_REGS.items()):
        getattr(dut, name).value = 0x1000 * (i + 1) + 7
    dut.i_idle_cycles.value = 0xDEADBEEF
    await tb.cycles(1)
    for i, off in enumerate(CNT_REGS):
        assert await tb.read(off) == 0x1000 * (i + 1) + 7
    assert await tb.read(REG_LASER_IDLE) == 0xDEADBEEF

    await tb.write(REG_DITHER, 0x00000001)
    assert int(dut.o_dither_en.value) == 1
    assert int(dut.o_dither_seed.value) == 1
    assert await tb.read(REG_DITHER) == 1
    await tb.write(REG_DITHER, 0xBEEF0000)
    assert int(dut.o_dither_en.value) == 0
    assert int(dut.o_dither_seed.value) == 0xBEEF

    dut.i_seq_state.value = 3
    dut.i_bank_clear.value = 2
    dut.i_ctx_busy.value = 0b0100
    await tb.cycles(1)
    assert await tb.read(REG_STATUS) == 3 | 2 << 4 | 0b0101 << 8 | 0 << 12 | 1 << 16
    dut.i_seq_state.value = SEQ_INIT
    await tb.cycles(1)
    assert await tb.read(REG_STATUS) == 0 | 2 << 4 | 0b0101 << 8


# =============================================================================
# Commits and contexts
# =============================================================================

async def write_odd_shadow(tb):
    """Shadow values that need every clamp of the register table but the shot clamp."""
    await tb.write(REG_SHOTS, shots_word(pass_min(tb.num_ch), 4095))
    await tb.write(0x104, 100)
    await tb.write(0x108, 0x0007)
    await tb.write(0x10C, 0x03FF0123)
    await tb.write(0x110, 0x0FFF3FFF)
    await tb.write(0x114, 0x0ABC0507)
    await tb.write(0x118, 0x00000077)
    await tb.write(0x11C, 0xA5A55A5A)
    await tb.write(0x200 + 8 * 5, 0x8001FFFF)
    await tb.write(0x200 + 8 * 7, 0x7FFF0000)
    await tb.write(0x204 + 8 * 5, 1000 << 16 | 800)
    await tb.write(0x204 + 8 * 6, 12 << 16 | 700)
    await tb.write(0x120, 0xA50F013F)
    await tb.write(0x124, 0x00000000)
    await tb.write(0x128, 0xFFFFFFFF)
    for n in range(8):
        await tb.write(REG_TMPL_C + 4 * n, (0x8001 + 0x1111 * n) << 16 | (0x7FFF - 0x0F0F * n))
        await tb.write(REG_TMPL_Z + 4 * n, (0xC000 - 0x0101 * n) << 16 | (0x0123 * n))
        await tb.write(REG_WALK + 4 * n, (0xFFF0 - 0x1234 * n) << 16 | (0x0011 * n + 0x7FF0))


@cocotb.test()
async def commit_at_boundary(dut):
    """A commit applies at the boundary strobe, with the strobe-cycle rules."""
    tb = await start(dut)
    reset_ctx = RegModel(tb.num_ch).context()

    # pending commit applied at the strobe, clamped, reads as written
    await write_odd_shadow(tb)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.cycles(5)
    assert await tb.read(REG_CTRL) == CTRL_COMMIT
    assert tb.cur() == 0 and tb.ctx(0) == reset_ctx
    await RisingEdge(dut.i_clk)
    tb.pulse("i_col_boundary")
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    first = tb.cur()
    assert first != 0
    assert tb.ctx(first) == tb.model.context()
    assert tb.ctx(0) == reset_ctx
    await RisingEdge(dut.i_clk)
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT
    assert await tb.read(0x104) == 100
    assert await tb.read(REG_SHOTS) == shots_word(pass_min(tb.num_ch), 4095)

    # shadow write in the strobe cycle goes to the next commit
    low = pass_min(tb.num_ch)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    expected = tb.model.context()
    await tb.manual(REG_SHOTS, True, shots_word(low + 1, low + 2),
                    hook=lambda: tb.pulse("i_col_boundary"))
    await ReadOnly()
    second = tb.cur()
    assert second not in (first,)
    assert tb.ctx(second) == expected
    assert tb.ctx(second)["shots_coarse"] == low
    await RisingEdge(dut.i_clk)
    assert await tb.read(REG_CTRL) == 0

    # commit written in the strobe cycle waits for the next boundary
    await tb.manual(REG_CTRL, True, CTRL_COMMIT, hook=lambda: tb.pulse("i_col_boundary"))
    await ReadOnly()
    assert tb.cur() == second
    await RisingEdge(dut.i_clk)
    assert await tb.read(REG_CTRL) == CTRL_COMMIT
    await tb.cycles(3)
    assert tb.cur() == second

    # commit written the cycle before the strobe applies at it
    await RisingEdge(dut.i_clk)
    tb.pulse("i_col_boundary")
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    third = tb.cur()
    assert third != second
    assert tb.ctx(third)["shots_coarse"] == low + 1
    assert tb.ctx(third)["shots_zoom"] == low + 2
    await RisingEdge(dut.i_clk)

    await tb.write(0x108, 0x0302)
    await tb.manual(REG_CTRL, True, CTRL_COMMIT)
    tb.pulse("i_col_boundary")
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    fourth = tb.cur()
    assert fourth != third
    assert tb.ctx(fourth)["g"] == 2 and tb.ctx(fourth)["quantum"] == 3


@cocotb.test()
async def commit_waits_for_slot(dut):
    """A commit stays pending while every slot is current or busy."""
    tb = await start(dut)
    await tb.write(0x104, 7)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    dut.i_ctx_busy.value = 0b1111
    before = [tb.ctx(s) for s in range(4)]
    for _ in range(3):
        await RisingEdge(dut.i_clk)
        tb.pulse("i_col_boundary")
        await tb.cycles(4)
    assert tb.cur() == 0
    assert [tb.ctx(s) for s in range(4)] == before
    assert await tb.read(REG_CTRL) == CTRL_COMMIT
    assert await tb.read(REG_IRQ_RAW) & IRQ_COMMIT == 0

    # only slot 2 frees up
    dut.i_ctx_busy.value = 0b1011
    await RisingEdge(dut.i_clk)
    tb.pulse("i_col_boundary")
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert tb.cur() == 2
    assert tb.ctx(2)["columns"] == 7
    for s in (0, 1, 3):
        assert tb.ctx(s) == before[s]
    await RisingEdge(dut.i_clk)
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_IRQ_RAW) & IRQ_COMMIT

    # idle applies at once, but still needs a free slot
    dut.i_seq_state.value = SEQ_IDLE
    dut.i_ctx_busy.value = 0b1111
    await tb.write(0x104, 9)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.cycles(5)
    assert tb.cur() == 2
    assert await tb.read(REG_CTRL) == CTRL_COMMIT
    dut.i_ctx_busy.value = 0
    await tb.cycles(2)
    assert tb.cur() != 2
    assert tb.ctx(tb.cur())["columns"] == 9
    assert await tb.read(REG_CTRL) == 0


async def strobe(tb, hook=None):
    """One boundary strobe, and the edge that takes it."""
    await RisingEdge(tb.dut.i_clk)
    tb.pulse("i_col_boundary")
    if hook:
        hook()
    await RisingEdge(tb.dut.i_clk)
    await ReadOnly()
    await RisingEdge(tb.dut.i_clk)


@cocotb.test()
async def commit_refused(dut):
    """A commit with a pass below PASS_MIN is refused whole and raises COMMIT_ERR."""
    tb = await start(dut)
    low = pass_min(tb.num_ch)
    await tb.write(REG_IRQ_EN, IRQ_COMMIT_ERR)
    before = [tb.ctx(s) for s in range(4)]

    # each pass on its own, and the clamp of 0 to 1, at a boundary
    for coarse, zoom in ((low - 1, 4095), (4095, low - 1), (0, 0), (1, low)):
        await tb.write(REG_SHOTS, shots_word(coarse, zoom))
        await tb.write(REG_COLUMNS, 7)
        await tb.write(REG_CTRL, CTRL_COMMIT)
        assert await tb.read(REG_CTRL) == CTRL_COMMIT
        await strobe(tb)
        assert tb.cur() == 0
        assert [tb.ctx(s) for s in range(4)] == before
        assert await tb.read(REG_CTRL) == 0
        assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR
        assert await tb.read(REG_IRQ_STATUS) == IRQ_COMMIT_ERR
        assert int(dut.o_irq.value) == 1
        assert await tb.read(REG_SHOTS) == shots_word(coarse, zoom)

        # bit 8 clears only under byte strobe 1
        await tb.write(REG_IRQ_RAW, IRQ_ALL, strb=0x1)
        assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR
        await tb.write(REG_IRQ_RAW, IRQ_COMMIT_ERR, strb=0x2)
        assert await tb.read(REG_IRQ_RAW) == 0
        assert int(dut.o_irq.value) == 0

    # the enable of bit 8 needs byte strobe 1
    await tb.write(REG_IRQ_EN, 0, strb=0x1)
    assert await tb.read(REG_IRQ_EN) == IRQ_COMMIT_ERR
    await tb.write(REG_IRQ_EN, 0, strb=0x2)
    assert await tb.read(REG_IRQ_EN) == 0

    # while idle the refusal comes at once
    dut.i_seq_state.value = SEQ_IDLE
    await tb.write(REG_SHOTS, shots_word(low, low - 1))
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.cycles(2)
    assert tb.cur() == 0 and [tb.ctx(s) for s in range(4)] == before
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR
    await tb.write(REG_IRQ_RAW, IRQ_ALL)
    dut.i_seq_state.value = SEQ_RUN

    # a commit waiting for a slot is checked only when it is taken
    dut.i_ctx_busy.value = 0b1110
    await tb.write(REG_CTRL, CTRL_COMMIT)
    for _ in range(2):
        await strobe(tb)
    assert await tb.read(REG_CTRL) == CTRL_COMMIT
    assert await tb.read(REG_IRQ_RAW) == 0
    dut.i_ctx_busy.value = 0b1010
    await strobe(tb)
    assert tb.cur() == 0 and [tb.ctx(s) for s in range(4)] == before
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR
    await tb.write(REG_IRQ_RAW, IRQ_ALL)
    dut.i_ctx_busy.value = 0

    # a legal SHOTS written in the strobe cycle comes too late for the check
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.manual(REG_SHOTS, True, shots_word(low, low),
                    hook=lambda: tb.pulse("i_col_boundary"))
    await tb.cycles(1)
    assert tb.cur() == 0 and [tb.ctx(s) for s in range(4)] == before
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR
    await tb.write(REG_IRQ_RAW, IRQ_ALL)

    # a commit written in the strobe cycle of a refusal waits for the next boundary
    await tb.write(REG_SHOTS, shots_word(low - 1, low))
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.manual(REG_CTRL, True, CTRL_COMMIT, hook=lambda: tb.pulse("i_col_boundary"))
    await tb.cycles(1)
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR
    assert await tb.read(REG_CTRL) == CTRL_COMMIT
    await tb.write(REG_SHOTS, shots_word(low, low))
    await strobe(tb)
    assert tb.cur() != 0
    assert tb.ctx(tb.cur()) == tb.model.context()
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR | IRQ_COMMIT


@cocotb.test()
async def commit_at_minimum(dut):
    """Both passes exactly at PASS_MIN commit like any other setting."""
    tb = await start(dut)
    low = pass_min(tb.num_ch)
    await tb.write(REG_SHOTS, shots_word(low, low))
    await tb.write(REG_COLUMNS, 3)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await strobe(tb)
    first = tb.cur()
    assert first != 0
    assert tb.ctx(first) == tb.model.context()
    assert tb.ctx(first)["shots_coarse"] == low and tb.ctx(first)["shots_zoom"] == low
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT

    # one shot less on either pass is refused, the context at the minimum stays
    for coarse, zoom in ((low - 1, low), (low, low - 1)):
        await tb.write(REG_IRQ_RAW, IRQ_ALL)
        await tb.write(REG_SHOTS, shots_word(coarse, zoom))
        await tb.write(REG_CTRL, CTRL_COMMIT)
        await strobe(tb)
        assert tb.cur() == first
        assert tb.ctx(first)["shots_coarse"] == low and tb.ctx(first)["shots_zoom"] == low
        assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT_ERR

    # idle, at the minimum, applies at once
    await tb.write(REG_IRQ_RAW, IRQ_ALL)
    dut.i_seq_state.value = SEQ_IDLE
    await tb.write(REG_SHOTS, shots_word(low, 4095))
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.cycles(2)
    assert tb.cur() != first
    assert tb.ctx(tb.cur()) == tb.model.context()
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT


@cocotb.test()
async def low_clamps(dut):
    """Zero in every field with a lower clamp commits as the clamped value."""
    tb = await start(dut)
    low = pass_min(tb.num_ch)
    await tb.write(REG_SHOTS, shots_word(low, low))
    await tb.write(REG_COLUMNS, 0)
    await tb.write(0x108, 0x0003)
    await tb.write(0x118, 0x00000033)
    await tb.write(0x124, 0x00000000)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await strobe(tb)
    slot = tb.cur()
    assert slot != 0
    expected = tb.model.context()
    assert expected["columns"] == 1 and expected["quantum"] == 1
    assert expected["radius"] == 1 and expected["zradius"] == 1
    assert expected["xt_mu"] == 1 and expected["xt_eps"] == 1
    assert tb.ctx(slot) == expected
    assert await tb.read(REG_COLUMNS) == 0
    assert await tb.read(REG_IRQ_RAW) == IRQ_COMMIT

    # the upper end of COLUMNS, and one past it
    for columns, clamped in ((64, 64), (65, 64), (0x7F, 64), (1, 1)):
        await tb.write(REG_COLUMNS, columns)
        await tb.write(REG_CTRL, CTRL_COMMIT)
        await strobe(tb)
        assert tb.ctx(tb.cur())["columns"] == clamped

    # a zero seed loads as one, zero calibration columns count as one
    await tb.write(REG_DITHER, 0x00000001)
    assert int(dut.o_dither_seed.value) == 1
    await tb.write(REG_XT_CAL, 0)
    assert int(dut.o_cal_cols.value) == 1


# =============================================================================
# Interrupts
# =============================================================================

@cocotb.test()
async def irq_w1c(dut):
    """IRQ_RAW clears by writing ones, and an event in the clear cycle wins."""
    tb = await start(dut)
    events = [("i_overrun", IRQ_OVERRUN), ("i_stopped", IRQ_STOPPED),
              ("i_port_err", IRQ_PORT_ERR)]
    for name, bit in events:
        await RisingEdge(dut.i_clk)
        tb.pulse(name)
        await tb.cycles(2)
        assert await tb.read(REG_IRQ_RAW) & bit
    assert int(dut.o_irq.value) == 0
    await tb.write(REG_IRQ_EN, IRQ_OVERRUN)
    assert int(dut.o_irq.value) == 1
    assert await tb.read(REG_IRQ_STATUS) == IRQ_OVERRUN

    # clear with a same-cycle event on one of the bits
    raw = IRQ_OVERRUN | IRQ_STOPPED | IRQ_PORT_ERR
    await tb.manual(REG_IRQ_RAW, True, raw, hook=lambda: tb.pulse("i_overrun"))
    assert await tb.read(REG_IRQ_RAW) == IRQ_OVERRUN
    assert int(dut.o_irq.value) == 1

    # strobe lane 0 off, nothing clears
    await tb.write(REG_IRQ_RAW, raw, strb=0xE)
    assert await tb.read(REG_IRQ_RAW) == IRQ_OVERRUN
    await tb.write(REG_IRQ_RAW, IRQ_OVERRUN)
    assert await tb.read(REG_IRQ_RAW) == 0
    assert int(dut.o_irq.value) == 0
    assert await tb.read(REG_OVERRUNS) == 2

    # event in the clear cycle of another bit leaves both right
    await RisingEdge(dut.i_clk)
    tb.pulse("i_stopped")
    await tb.cycles(2)
    await tb.manual(REG_IRQ_RAW, True, IRQ_STOPPED, hook=lambda: tb.pulse("i_port_err"))
    assert await tb.read(REG_IRQ_RAW) == IRQ_PORT_ERR


# =============================================================================
# Record buffer
# =============================================================================

@cocotb.test()
async def column_full(dut):
    """A column of 128 echoes leaves whole at one beat per cycle."""
    tb = await start(dut)
    rng = random.Random(3)
    await tb.write(REG_IRQ_EN, IRQ_COL_READY)
    header, echoes = make_column(rng, 1, 128)
    await send_records(tb, column_records(header, echoes))
    frames = await check_stream(tb)
    assert len(frames) == 1 and len(frames[0]) == 129
    assert frames[0][0] >> 48 & 0xFF == 128
    cycles = tb.stream.beat_cycles
    assert cycles[-1] - cycles[0] == 128, "stream not at one beat per cycle"
    assert await tb.read(REG_IRQ_RAW) & IRQ_COL_READY

    # empty column, tlast on the header
    header, _ = make_column(rng, 2, 0)
    await send_records(tb, column_records(header, []))
    frames = await check_stream(tb)
    assert frames[-1] == [header]


@cocotb.test()
async def back_to_back(dut):
    """Back-to-back columns under random backpressure arrive in order."""
    tb = await start(dut)
    rng = random.Random(5)
    tb.sink.set_pause_generator(random_pauses(rng, 0.3))
    records = []
    for seq in range(24):
        count = rng.choice([0, 1, 2, 4, 31, 64, 127, 128])
        header, echoes = make_column(rng, seq, count)
        records += column_records(header, echoes, rng, gap=0.1)
        records += [None] * rng.choice([0, 0, 1, 40, 200])
    await send_records(tb, records)
    await check_stream(tb, extra_cycles=400)
    assert tb.stream.ready == len(tb.stream.expected)


@cocotb.test()
async def drop_when_full(dut):
    """With both slots held, a column is dropped whole, never in part."""
    tb = await start(dut)
    rng = random.Random(7)
    await tb.write(REG_IRQ_EN, IRQ_COL_DROP)
    tb.sink.pause = True
    cols = [make_column(rng, seq, n) for seq, n in enumerate((10, 128, 50, 3))]
    records = []
    for header, echoes in cols[:3]:
        records += column_records(header, echoes)
    await send_records(tb, records)
    assert tb.stream.drops == 1
    assert int(dut.o_irq.value) == 1

    # third column went whole; the stream resumes, then a new column fits
    tb.sink.pause = False
    await tb.cycles(300)
    await send_records(tb, column_records(*cols[3]))
    frames = await check_stream(tb)
    assert [f[0] >> 32 & 0xFFFF for f in frames] == [0, 1, 3]
    assert await tb.read(REG_COL_DROPS) == 1

    # a column starting while the buffer drains
    tb.sink.pause = True
    for seq in (4, 5):
        await send_records(tb, column_records(*make_column(rng, seq, 2)))
    header, echoes = make_column(rng, 6, 5)
    tb.sink.pause = False
    await send_records(tb, [None] * 2 + column_records(header, echoes))
    await check_stream(tb)


@cocotb.test()
async def start_on_release(dut):
    """A START in the cycle that the last beat of a full buffer is taken keeps its column."""
    tb = await start(dut)
    rng = random.Random(19)
    tb.sink.pause = True
    await send_records(tb, column_records(*make_column(rng, 0, 0)))
    await send_records(tb, column_records(*make_column(rng, 1, 6)))
    await tb.cycles(10)
    assert int(dut.m_axis_tvalid.value) and int(dut.m_axis_tlast.value)
    tb.sink.pause = False
    header, echoes = make_column(rng, 2, 4)
    for _ in range(20):
        await RisingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        if int(dut.m_axis_tready.value):
            break
    assert int(dut.m_axis_tvalid.value) and int(dut.m_axis_tlast.value)
    await send_records(tb, column_records(header, echoes))
    assert tb.stream.drops == 0
    frames = await check_stream(tb)
    assert [f[0] >> 32 & 0xFFFF for f in frames] == [0, 1, 2]


@cocotb.test()
async def end_drop(dut):
    """END_DROP frees the slot and counts one drop."""
    tb = await start(dut)
    rng = random.Random(9)
    await tb.write(REG_IRQ_EN, IRQ_COL_DROP)
    header, echoes = make_column(rng, 0, 20)
    await send_records(tb, column_records(header, echoes, end=REC_END_DROP))
    assert tb.stream.drops == 1
    assert await tb.read(REG_IRQ_RAW) == IRQ_COL_DROP
    await tb.write(REG_IRQ_RAW, IRQ_ALL)

    # both slots usable afterwards
    tb.sink.pause = True
    for seq in (1, 2):
        await send_records(tb, column_records(*make_column(rng, seq, 5)))
    assert tb.stream.drops == 1
    # a dropped column ending in END_DROP is counted once
    await send_records(tb, column_records(*make_column(rng, 3, 5), end=REC_END_DROP))
    assert tb.stream.drops == 2
    tb.sink.pause = False
    frames = await check_stream(tb)
    assert [f[0] >> 32 & 0xFFFF for f in frames] == [1, 2]


@cocotb.test()
async def lost_columns(dut):
    """Columns lost to an abort add to COL_DROPS and raise COL_DROP."""
    tb = await start(dut)
    rng = random.Random(23)
    await tb.write(REG_IRQ_EN, IRQ_COL_DROP)

    # one pulse per abort, one or two columns each
    for count, total in ((2, 2), (1, 3)):
        await RisingEdge(dut.i_clk)
        tb.pulse("i_lost_valid")
        tb.pulse("i_lost_count", count)
        await tb.cycles(2)
        assert tb.stream.drops == total
        assert await tb.read(REG_COL_DROPS) == total
        assert await tb.read(REG_IRQ_RAW) == IRQ_COL_DROP
        assert int(dut.o_irq.value) == 1
        await tb.write(REG_IRQ_RAW, IRQ_ALL)
        assert int(dut.o_irq.value) == 0

    # lost columns in every cycle around an END_DROP, one of them coinciding
    # with the buffer's drop, count both
    for offset in range(6):
        seq = 10 + offset
        records = column_records(*make_column(rng, seq, 3), end=REC_END_DROP)
        before = tb.stream.drops

        async def lose():
            for _ in range(len(records) - 3 + offset):
                await RisingEdge(dut.i_clk)
            tb.pulse("i_lost_valid")
            tb.pulse("i_lost_count", 2)

        await RisingEdge(dut.i_clk)
        cocotb.start_soon(lose())
        await send_records(tb, records)
        await tb.cycles(8)
        assert tb.stream.drops == before + 3
        assert await tb.read(REG_COL_DROPS) == tb.stream.drops

    # kept columns still pass whole
    for seq in (20, 21):
        await send_records(tb, column_records(*make_column(rng, seq, 4)))
    frames = await check_stream(tb)
    assert [f[0] >> 32 & 0xFFFF for f in frames] == [20, 21]


@cocotb.test()
async def stall_then_backpressure(dut):
    """tready low over five columns, then random backpressure from mid-column."""
    tb = await start(dut)
    rng = random.Random(23)
    await tb.write(REG_IRQ_EN, IRQ_COL_DROP)
    tb.sink.pause = True

    # an empty column and one of 61 echoes fill both slots, the next three are dropped
    records = []
    for seq, count in enumerate((0, 61, 60, 0, 67)):
        records += column_records(*make_column(rng, seq, count), rng, gap=0.5)
        records += [None] * 200
    await send_records(tb, records)
    assert tb.stream.drops == 3
    assert tb.stream.ready == 2
    assert int(dut.o_irq.value) == 1
    assert int(dut.m_axis_tvalid.value) == 1
    assert int(dut.m_axis_tdata.value) >> 62 == 0b10

    # the stream resumes while the next column is coming in
    records = []
    for seq, count in enumerate((64, 0, 128, 5), start=5):
        records += column_records(*make_column(rng, seq, count), rng, gap=0.5)
        records += [None] * rng.choice([0, 20])
    sender = cocotb.start_soon(send_records(tb, records))
    await tb.cycles(40)
    tb.sink.set_pause_generator(random_pauses(rng, 0.3))
    await sender
    frames = await check_stream(tb, extra_cycles=600)
    sequences = [f[0] >> 32 & 0xFFFF for f in frames]
    assert sequences[:2] == [0, 1] and sequences[-1] == 8
    assert all(f[0] >> 62 == 0b10 for f in frames)


@cocotb.test()
async def random_columns(dut):
    """Random columns, drops and backpressure against the cycle model."""
    tb = await start(dut)
    rng = random.Random(13)
    tb.sink.set_pause_generator(random_pauses(rng, 0.6))
    records = []
    for seq in range(60):
        count = rng.choice([0, 1, 3, 8, 60, 128])
        end = REC_END_DROP if rng.random() < 0.15 else REC_END
        records += column_records(*make_column(rng, seq, count), rng, gap=0.3, end=end)
        records += [None] * rng.choice([0, 1, 5, 20])
    await send_records(tb, records)
    await check_stream(tb, extra_cycles=2000)
    assert tb.stream.drops > 0, "stimulus never filled the buffer"


@cocotb.test()
async def protocol_fault(dut):
    """A START inside an open column, records outside a column and echo overflows."""
    tb = await start(dut)
    rng = random.Random(29)
    await tb.write(REG_IRQ_EN, IRQ_REC_ERR)
    tb.sink.set_pause_generator(random_pauses(rng, 0.5))
    cols = [make_column(rng, seq, n) for seq, n in enumerate((40, 7, 12, 3, 0, 9, 4))]

    # column 1 loses its end, column 2 starts inside it while column 0 leaves
    records = column_records(*cols[0])
    records += column_records(*cols[1])[:-1]
    records += column_records(*cols[2], rng, gap=0.3)
    assert tb.stream.errors == 0
    await send_records(tb, records)
    assert tb.stream.errors == 1 and tb.stream.drops == 1
    assert int(dut.m_axis_tvalid.value), "column 0 no longer leaving"
    await tb.cycles(2)
    assert int(dut.o_irq.value) == 1
    assert await tb.read(REG_IRQ_RAW) & (IRQ_REC_ERR | IRQ_COL_DROP) == IRQ_REC_ERR | IRQ_COL_DROP
    assert await tb.read(REG_REC_ERRS) == 1
    await tb.write(REG_IRQ_RAW, IRQ_ALL)
    assert int(dut.o_irq.value) == 0

    # an end and an echo with no open column are counted and lost
    await send_records(tb, [(REC_END, 0), None, (REC_ECHO, cols[3][1][0]), None,
                            (REC_END_DROP, 0)])
    await tb.cycles(300)
    await send_records(tb, column_records(*cols[3]))
    await tb.cycles(2)
    assert int(dut.o_irq.value) == 1
    frames = await check_stream(tb, extra_cycles=300)
    assert [f[0] >> 32 & 0xFFFF for f in frames] == [0, 2, 3]
    assert await tb.read(REG_REC_ERRS) == 4
    assert await tb.read(REG_COL_DROPS) == 1

    # a START inside a column already dropped for space drops nothing more
    tb.sink.pause = True
    tb.sink.set_pause_generator(None)
    await send_records(tb, column_records(*cols[4]) + column_records(*cols[5]))
    await send_records(tb, column_records(*cols[6])[:-1])
    assert tb.stream.drops == 2
    header, echoes = make_column(rng, 7, 2)
    await send_records(tb, column_records(header, echoes))
    assert tb.stream.drops == 3 and tb.stream.errors == 5
    tb.sink.pause = False
    frames = await check_stream(tb, extra_cycles=300)
    assert [f[0] >> 32 & 0xFFFF for f in frames[3:]] == [4, 5]

    # a column that lost its end takes the echoes of one that lost its start,
    # and the 129th echo drops it whole
    await tb.write(REG_IRQ_RAW, IRQ_ALL)
    first, second = make_column(rng, 9, 100), make_column(rng, 10, 60)
    await send_records(tb, column_records(*first)[:-1] + column_records(*second)[1:])
    assert tb.stream.overflows == 1
    assert tb.stream.drops == 4 and tb.stream.errors == 6
    await tb.cycles(2)
    assert int(dut.o_irq.value) == 1
    assert await tb.read(REG_IRQ_RAW) & (IRQ_REC_ERR | IRQ_COL_DROP) == IRQ_REC_ERR | IRQ_COL_DROP
    frames = await check_stream(tb, extra_cycles=300)
    assert len(frames) == 5

    # a column dropped for space counts its overflow once, and drops nothing more
    tb.sink.pause = True
    await send_records(tb, column_records(*make_column(rng, 11, 3))
                       + column_records(*make_column(rng, 12, 4)))
    header, echoes = make_column(rng, 13, 128)
    await send_records(tb, column_records(header, echoes + echoes[:72]))
    assert tb.stream.overflows == 2
    assert tb.stream.drops == 5 and tb.stream.errors == 7
    tb.sink.pause = False
    frames = await check_stream(tb, extra_cycles=300)
    assert [f[0] >> 32 & 0xFFFF for f in frames[5:]] == [11, 12]

    # both slots still serve whole columns
    header, echoes = make_column(rng, 8, 128)
    await send_records(tb, column_records(header, echoes))
    frames = await check_stream(tb)
    assert len(frames[-1]) == 129


@cocotb.test()
async def random_faults(dut):
    """Random columns with missing ends and starts and stray records against the cycle model."""
    tb = await start(dut)
    rng = random.Random(31)
    tb.sink.set_pause_generator(random_pauses(rng, 0.5))
    records = []
    truncated = False
    for seq in range(60):
        # after a lost end, a lost start merges two columns, which can pass
        # 128 echoes
        headless = truncated and rng.random() < 0.5
        count = rng.choice([30, 128] if headless else [0, 1, 5, 30, 128])
        recs = column_records(*make_column(rng, seq, count), rng, gap=0.2,
                              end=REC_END_DROP if rng.random() < 0.1 else REC_END)
        if headless:
            recs = recs[1:]
        truncated = rng.random() < 0.2
        if truncated:
            recs = recs[:rng.randrange(1, len(recs))]
        records += recs
        for _ in range(rng.choice([0, 0, 1, 2])):
            records.append(None)
            if rng.random() < 0.3:
                records.append((rng.choice([REC_ECHO, REC_END, REC_END_DROP]),
                                rng.getrandbits(64)))
        records += [None] * rng.choice([0, 3, 30])
    records.append((REC_END, 0))
    await send_records(tb, records)
    await check_stream(tb, extra_cycles=2000)
    dut._log.info("%d protocol errors, %d overflows, %d drops", tb.stream.errors,
                  tb.stream.overflows, tb.stream.drops)
    assert tb.stream.errors > 10, "stimulus made too few protocol errors"
    assert tb.stream.overflows > 0, "stimulus never passed 128 echoes"
    assert tb.stream.drops > 0


# =============================================================================
# Protocol errors beside held columns
# =============================================================================

HOLD_MODES = ("queued", "leaving")
IRQ_DROP_ERR = IRQ_COL_DROP | IRQ_REC_ERR


class Held:
    """Columns in the buffer ahead of a fault, and the stream counts then."""

    def __init__(self, tb, mode, sequences):
        self.mode = mode
        self.sequences = sequences
        self.first = len(tb.stream.expected) - len(sequences)
        self.beats = len(tb.stream.beat_cycles)
        self.done = tb.stream.done


async def hold_columns(tb, rng, mode, seq, count, tail=()):
    """Fill count slots and return them as Held.

    The first column waits behind a stopped stream, or is leaving at 15%
    ready, which takes about 860 cycles for its 129 beats. A second column
    is queued behind it. tail follows the END of the last column at once.
    """
    if mode == "queued":
        tb.sink.set_pause_generator(None)
        tb.sink.pause = True
        sizes = (6, 5)
    else:
        tb.sink.pause = False
        tb.sink.set_pause_generator(random_pauses(rng, 0.85))
        sizes = (128, 5)
    for n in range(count):
        records = column_records(*make_column(rng, seq + n, sizes[n]))
        if n == count - 1:
            records += list(tail)
        await send_records(tb, records)
        if mode == "leaving" and n == 0:
            beats = len(tb.stream.beat_cycles)
            while len(tb.stream.beat_cycles) == beats:
                await RisingEdge(tb.dut.i_clk)
    return Held(tb, mode, list(range(seq, seq + count)))


def still_held(tb, held):
    if held.mode == "queued":
        assert len(tb.stream.beat_cycles) == held.beats, "queued column started to leave"
    else:
        assert tb.stream.done == held.done, "leaving column completed during the fault"


def release(tb, rng, held):
    tb.sink.set_pause_generator(None)
    tb.sink.pause = False
    if held.mode == "leaving":
        tb.sink.set_pause_generator(random_pauses(rng, 0.3))


async def until_last_beat(tb):
    """Return in the cycle in which the oldest column's last beat is taken."""
    d = tb.dut
    for _ in range(4000):
        await RisingEdge(d.i_clk)
        await Timer(1, unit="ns")
        if int(d.m_axis_tvalid.value) and int(d.m_axis_tlast.value) \
                and int(d.m_axis_tready.value):
            return
    raise AssertionError("last beat of the oldest column never taken")


async def until_first_done(tb, held):
    """Let the oldest held column leave, then stop a queued stream again."""
    if held.mode == "queued":
        tb.sink.pause = False
    for _ in range(4000):
        if tb.stream.done > held.done:
            break
        await RisingEdge(tb.dut.i_clk)
    assert tb.stream.done > held.done, "oldest column never left"
    if held.mode == "queued":
        tb.sink.pause = True


async def delivered(tb, rng, held, extra=()):
    """Release the stream, check every column against the model, and that
    the held columns and then extra are what left."""
    release(tb, rng, held)
    frames = await check_stream(tb, extra_cycles=100)
    tb.sink.set_pause_generator(None)
    got = [f[0] >> 32 & 0xFFFF for f in frames[held.first:]]
    assert got == held.sequences + list(extra), f"columns {got} left"


async def counters_match(tb):
    assert await tb.read(REG_COL_DROPS) == tb.stream.drops
    assert await tb.read(REG_REC_ERRS) == tb.stream.errors


async def irq_raw_drop_err(tb):
    """COL_DROP and REC_ERR bits of IRQ_RAW, then both cleared."""
    raw = await tb.read(REG_IRQ_RAW) & IRQ_DROP_ERR
    await tb.write(REG_IRQ_RAW, IRQ_ALL)
    return raw


@cocotb.test()
async def kept_column_faults(dut):
    """A kept column dropped by its 129th ECHO or a START inside it counts once."""
    tb = await start(dut)
    rng = random.Random(37)
    seq = 0
    # 700 echoes run past any echo count that wraps instead of stopping
    endings = ("start", "start_next_cycle", "start_on_release", "overflow_on_release",
               "start_inside_on_release", "start_after_long", "end_drop")
    counts = {"start_next_cycle": 129, "overflow_on_release": 128, "start_inside_on_release": 5,
              "start_after_long": 700}
    for mode in HOLD_MODES:
        for ending in endings:
            await tb.write(REG_IRQ_RAW, IRQ_ALL)
            held = await hold_columns(tb, rng, mode, seq, 1)
            drops, errors, overflows = tb.stream.drops, tb.stream.errors, tb.stream.overflows
            count = counts.get(ending, 134)
            header, echoes = make_column(rng, seq + 1, count)
            after = make_column(rng, seq + 2, 3)
            seq += 3
            opened = column_records(header, echoes)[:-1]

            # open column, with its 129th echo unless it comes at the release
            if ending == "start_next_cycle":
                await send_records(tb, opened + column_records(*after))
            else:
                await send_records(tb, opened)
            if count > 128:
                assert tb.stream.overflows == overflows + 1
                assert tb.stream.drops == drops + 1
                if ending != "start_next_cycle":
                    assert tb.stream.errors == errors + 1
                    await counters_match(tb)
                    assert await irq_raw_drop_err(tb) == IRQ_DROP_ERR
            else:
                assert tb.stream.drops == drops and tb.stream.errors == errors

            # close it
            if ending in ("start", "start_after_long"):
                await send_records(tb, column_records(*after))
            elif ending == "end_drop":
                await send_records(tb, [(REC_END_DROP, 0)] + column_records(*after))
            elif ending != "start_next_cycle":
                if mode == "queued":
                    release(tb, rng, held)
                await until_last_beat(tb)
                records = column_records(*after)
                if ending == "overflow_on_release":
                    records = [(REC_ECHO, echoes[-1])] + records
                await send_records(tb, records)

            # one drop, and one error each for the overflow and a START inside
            overflow = count > 128 or ending == "overflow_on_release"
            inside = ending != "end_drop"
            assert tb.stream.overflows == overflows + overflow
            assert tb.stream.drops == drops + 1, f"{ending}: drops"
            assert tb.stream.errors == errors + overflow + inside, f"{ending}: errors"
            await counters_match(tb)
            raw = await irq_raw_drop_err(tb)
            expected = {"start": IRQ_REC_ERR, "start_on_release": IRQ_REC_ERR,
                        "start_after_long": IRQ_REC_ERR, "end_drop": 0}.get(ending, IRQ_DROP_ERR)
            assert raw == expected, f"{ending}: IRQ_RAW {raw:#x}"
            if ending in ("start", "start_next_cycle", "end_drop"):
                still_held(tb, held)
            await delivered(tb, rng, held, [seq - 1])


@cocotb.test()
async def dropped_column_faults(dut):
    """A column dropped at its START, then its 129th ECHO, a START inside it or END_DROP."""
    tb = await start(dut)
    rng = random.Random(41)
    seq = 0
    endings = ("start_held", "start_on_release", "start_after_release", "end_drop")
    combos = [(count, ending) for count in (0, 4, 131) for ending in endings]
    combos += [(128, "overflow_on_release"), (700, "start_after_release"), (700, "end_drop")]
    for mode in HOLD_MODES:
        for count, ending in combos:
            await tb.write(REG_IRQ_RAW, IRQ_ALL)
            held = await hold_columns(tb, rng, mode, seq, 2)
            drops, errors, overflows = tb.stream.drops, tb.stream.errors, tb.stream.overflows
            header, echoes = make_column(rng, seq + 2, count)
            after = make_column(rng, seq + 3, 2)
            seq += 4

            # no slot at its START, so the column is dropped there
            await send_records(tb, column_records(header, echoes)[:-1])
            overflow = int(count > 128)
            assert tb.stream.drops == drops + 1
            assert tb.stream.errors == errors + overflow
            assert tb.stream.overflows == overflows + overflow
            await counters_match(tb)
            raw = await irq_raw_drop_err(tb)
            assert raw == IRQ_COL_DROP | (IRQ_REC_ERR if overflow else 0), f"IRQ_RAW {raw:#x}"
            if count < 256:
                still_held(tb, held)

            # close it
            kept = True
            if ending == "end_drop":
                await send_records(tb, [(REC_END_DROP, 0)])
                kept = False
            elif ending == "start_held":
                await send_records(tb, column_records(*after))
                kept = False
            elif ending == "start_after_release":
                await until_first_done(tb, held)
                await send_records(tb, column_records(*after))
            else:
                if mode == "queued":
                    release(tb, rng, held)
                await until_last_beat(tb)
                records = column_records(*after)
                if ending == "overflow_on_release":
                    records = [(REC_ECHO, echoes[-1])] + records
                await send_records(tb, records)

            extra_errors = {"end_drop": 0, "overflow_on_release": 2}.get(ending, 1)
            extra_drops = 1 if ending == "start_held" else 0
            assert tb.stream.drops == drops + 1 + extra_drops, f"{count} {ending}: drops"
            assert tb.stream.errors == errors + overflow + extra_errors, \
                f"{count} {ending}: errors"
            await counters_match(tb)
            raw = await irq_raw_drop_err(tb)
            expected = (IRQ_REC_ERR if extra_errors else 0) | (IRQ_COL_DROP if extra_drops else 0)
            assert raw == expected, f"{count} {ending}: IRQ_RAW {raw:#x}"
            if ending in ("start_held", "end_drop") and count < 256:
                still_held(tb, held)
            await delivered(tb, rng, held, [seq - 1] if kept else [])


@cocotb.test()
async def stray_records(dut):
    """ECHO, END and END_DROP between two columns touch neither, nor a held one."""
    tb = await start(dut)
    rng = random.Random(43)
    seq = 0
    for mode in HOLD_MODES:
        await tb.write(REG_IRQ_RAW, IRQ_ALL)
        drops, errors = tb.stream.drops, tb.stream.errors

        # right behind the held column's END, back to back and spaced
        strays = [(REC_END, rng.getrandbits(64)), (REC_ECHO, rng.getrandbits(64)),
                  (REC_END_DROP, 0), None, (REC_ECHO, rng.getrandbits(64)), None,
                  (REC_END_DROP, 0), (REC_END, 0)]
        held = await hold_columns(tb, rng, mode, seq, 1, tail=strays)
        assert tb.stream.errors == errors + 6 and tb.stream.drops == drops
        await counters_match(tb)
        assert await irq_raw_drop_err(tb) == IRQ_REC_ERR

        # next column straight after a stray, and strays straight after its END
        second = make_column(rng, seq + 1, 9)
        await send_records(tb, [(REC_ECHO, rng.getrandbits(64))] + column_records(*second)
                           + [(REC_END_DROP, 0), (REC_END, 0), (REC_ECHO, rng.getrandbits(64))])
        assert tb.stream.errors == errors + 10 and tb.stream.drops == drops
        assert await irq_raw_drop_err(tb) == IRQ_REC_ERR

        # both slots held, so a stray END_DROP freed none
        third = make_column(rng, seq + 2, 3)
        await send_records(tb, column_records(*third)
                           + [(REC_END_DROP, 0), None, (REC_ECHO, rng.getrandbits(64))])
        assert tb.stream.errors == errors + 12 and tb.stream.drops == drops + 1
        await counters_match(tb)
        assert await irq_raw_drop_err(tb) == IRQ_DROP_ERR
        still_held(tb, held)
        seq += 3
        await delivered(tb, rng, held, [seq - 2])

        # strays in the cycle the oldest column completes free one slot only
        held = await hold_columns(tb, rng, mode, seq, 2)
        drops, errors = tb.stream.drops, tb.stream.errors
        if mode == "queued":
            release(tb, rng, held)
        await until_last_beat(tb)
        tb.sink.set_pause_generator(None)
        tb.sink.pause = True
        fourth, fifth = make_column(rng, seq + 2, 3), make_column(rng, seq + 3, 1)
        await send_records(tb, [(REC_END_DROP, 0), (REC_END, 0)] + column_records(*fourth)
                           + column_records(*fifth))
        assert tb.stream.errors == errors + 2 and tb.stream.drops == drops + 1
        await counters_match(tb)
        seq += 4
        await delivered(tb, rng, held, [seq - 2])


# =============================================================================
# Zoom and range fields
# =============================================================================

def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


@cocotb.test()
async def zoom_fields(dut):
    """Zoom radius, walk table and channel offsets clamp and commit with the context."""
    tb = await start(dut)
    rng = random.Random(53)
    dut.i_seq_state.value = SEQ_IDLE

    # zoom radius 1 to 15, zero clamps to one, the word reads as written
    for zradius in (0, 1, 2, 4, 15):
        peak = rng.getrandbits(12) | zradius << 12 | rng.getrandbits(16) << 16
        await tb.write(0x118, peak)
        await tb.write(REG_CTRL, CTRL_COMMIT)
        await tb.cycles(2)
        ctx = tb.ctx(tb.cur())
        assert ctx == tb.model.context()
        assert ctx["zradius"] == max(zradius, 1)
        assert ctx["radius"] == max(peak >> 8 & 0xF, 1)
        assert await tb.read(0x118) == peak & 0xFFFF

    # signed walk entries, entry 2n in the low half of word n
    edges = [-0x8000, 0x7FFF, -1, 0, 1, -0x10, 0x10, -0x4000]
    for _ in range(3):
        entries = edges + [rng.randint(-0x8000, 0x7FFF) for _ in range(8)]
        rng.shuffle(entries)
        for n in range(8):
            word = (entries[2 * n + 1] & 0xFFFF) << 16 | entries[2 * n] & 0xFFFF
            await tb.write(REG_WALK + 4 * n, word)
        # a half-word write changes only its entry
        await tb.write(REG_WALK + 12, 0x12340000, strb=0xC)
        entries[7] = 0x1234
        before = tb.ctx(tb.cur())
        await tb.cycles(3)
        assert tb.ctx(tb.cur()) == before
        await tb.write(REG_CTRL, CTRL_COMMIT)
        await tb.cycles(2)
        ctx = tb.ctx(tb.cur())
        assert ctx == tb.model.context()
        assert taps_of(ctx["walk"]) == entries
        for n in range(8):
            word = await tb.read(REG_WALK + 4 * n)
            assert [signed16(word & 0xFFFF), signed16(word >> 16)] == entries[2 * n:2 * n + 2]

    # channel offsets beside the skew, bits 15:10 read as zero
    offsets = [rng.randint(-0x8000, 0x7FFF) for _ in range(tb.num_ch)]
    skews = [rng.getrandbits(10) for _ in range(tb.num_ch)]
    for ch in range(tb.num_ch):
        await tb.write(0x200 + 8 * ch, (offsets[ch] & 0xFFFF) << 16 | 0xFC00 | skews[ch])
    await tb.write(0x200, 0x00000155, strb=0x3)
    skews[0] = 0x155
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await tb.cycles(2)
    ctx = tb.ctx(tb.cur())
    assert ctx == tb.model.context()
    assert [signed16(ch["offset"]) for ch in ctx["chan"]] == offsets
    assert [ch["skew"] for ch in ctx["chan"]] == skews
    for ch in range(tb.num_ch):
        word = await tb.read(0x200 + 8 * ch)
        assert word == (offsets[ch] & 0xFFFF) << 16 | skews[ch]

    # a slot in use keeps its fields while the next commit goes elsewhere
    held = tb.cur()
    dut.i_ctx_busy.value = 1 << held
    dut.i_seq_state.value = SEQ_RUN
    await tb.write(0x118, 0x00000250)
    await tb.write(REG_WALK, 0x00010002)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    await RisingEdge(dut.i_clk)
    tb.pulse("i_col_boundary")
    await tb.cycles(2)
    assert tb.cur() != held
    assert tb.ctx(held) == ctx
    fresh = tb.ctx(tb.cur())
    assert fresh["zradius"] == 1 and taps_of(fresh["walk"])[:2] == [2, 1]


# =============================================================================
# Canceller registers
# =============================================================================

@cocotb.test()
async def xt_context(dut):
    """Canceller fields and template words clamp and commit into a context."""
    tb = await start(dut)
    rng = random.Random(37)
    dut.i_seq_state.value = SEQ_IDLE
    for xt_range, mu, eps in ((0, 0, 0), (31, 1, 0xFFFF), (32, 0xFFFF, 1), (33, 0x8000, 0),
                              (63, 0, 0x0100), (5, 0xFFF0, 7), (6, 0xFFF1, 0), (7, 0xFFEF, 2)):
        await tb.write(0x120, rng.getrandbits(32) & ~0x3F | xt_range)
        await tb.write(0x124, eps << 16 | mu)
        await tb.write(0x128, rng.getrandbits(32))
        for n in range(8):
            await tb.write(rng.choice([REG_TMPL_C, REG_TMPL_Z]) + 4 * n, rng.getrandbits(32),
                           strb=rng.choice([0xF, 0x3, 0xC, 0x5]))
        await tb.write(REG_CTRL, CTRL_COMMIT)
        await tb.cycles(2)
        ctx = tb.ctx(tb.cur())
        assert ctx == tb.model.context()
        assert ctx["xt_range"] == min(xt_range, 32)
        assert ctx["xt_mu"] == min(max(mu, 1), 0xFFF0) and ctx["xt_eps"] == (eps or 1)
        assert await tb.read(0x120) & 0x3F == xt_range
        assert await tb.read(0x124) == eps << 16 | mu
        for n in range(8):
            word = await tb.read(REG_TMPL_C + 4 * n)
            assert taps_of(ctx["tmpl_coarse"])[2 * n] == taps_of(word)[0]
            assert taps_of(ctx["tmpl_coarse"])[2 * n + 1] == taps_of(word)[1]


@cocotb.test()
async def cal_handshake(dut):
    """CTRL.CAL pulses once, reads 1 until taken, and the status and interrupt follow."""
    tb = await start(dut)
    pulses = []

    async def canceller():
        # takes the command after a while, runs, then reports
        cycle = 0
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cycle += 1
            if int(dut.o_cal.value):
                pulses.append((cycle, int(dut.o_cal_cols.value)))
                await FallingEdge(dut.i_clk)
                dut.i_cal_pending.value = 1
                for _ in range(12):
                    await RisingEdge(dut.i_clk)
                await FallingEdge(dut.i_clk)
                dut.i_cal_pending.value = 0
                dut.i_cal_busy.value = 1
                for _ in range(30):
                    await RisingEdge(dut.i_clk)
                await FallingEdge(dut.i_clk)
                dut.i_cal_busy.value = 0
                dut.i_calibrated.value = 1
                tb.pulse("i_cal_done")
                cycle += 43

    cocotb.start_soon(canceller())
    await tb.write(REG_IRQ_EN, IRQ_CAL_DONE)
    await tb.write(REG_XT_CAL, 0)
    assert int(dut.o_cal_cols.value) == 1
    await tb.write(REG_XT_CAL, 0x1FF)
    assert int(dut.o_cal_cols.value) == 0xFF
    await tb.write(REG_XT_CAL, 6)
    assert await tb.read(REG_XT_CAL) == 6

    # lane 0 off, no command
    await tb.write(REG_CTRL, CTRL_CAL, strb=0xE)
    await tb.cycles(3)
    assert pulses == []

    # the read right after the write already sees the command
    await tb.manual(REG_CTRL, True, CTRL_CAL)
    rdata, _, _ = await tb.manual(REG_CTRL, False)
    assert rdata == CTRL_CAL
    assert len(pulses) == 1 and pulses[0][1] == 6
    assert await tb.read(REG_STATUS) & (STATUS_CALIBRATED | STATUS_CAL_RUNNING) == 0
    await tb.cycles(14)
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(REG_STATUS) & (STATUS_CALIBRATED | STATUS_CAL_RUNNING) == \
        STATUS_CAL_RUNNING
    assert int(dut.o_irq.value) == 0
    await tb.cycles(35)
    assert await tb.read(REG_STATUS) & (STATUS_CALIBRATED | STATUS_CAL_RUNNING) == \
        STATUS_CALIBRATED
    assert await tb.read(REG_IRQ_RAW) == IRQ_CAL_DONE
    assert int(dut.o_irq.value) == 1
    assert len(pulses) == 1


@cocotb.test()
async def weight_readback(dut):
    """XT_WDATA shows the canceller's weight register, cleared by every XT_WSEL write."""
    tb = await start(dut)
    rng = random.Random(41)

    def expected(ch, tap):
        return (weight_of(ch, tap) & 0xFFFF) if ch < tb.num_ch else 0

    async def wait_done(limit=40):
        for _ in range(limit):
            value = await tb.read(REG_XT_WDATA)
            if value >> 31:
                return value
        raise AssertionError("XT_WDATA never reported done")

    tb.responder.latency = 5
    await tb.manual(REG_XT_WSEL, True, 3 << 8 | 7)
    rdata, _, _ = await tb.manual(REG_XT_WDATA, False)
    assert rdata >> 31 == 0
    assert await wait_done() == 1 << 31 | expected(7, 3)
    assert tb.responder.fetches == [(7, 3)]
    assert await tb.read(REG_XT_WSEL) == 3 << 8 | 7

    # the first read after a write no longer sees the previous answer
    tb.responder.latency = 1
    await tb.manual(REG_XT_WSEL, True, 3 << 8 | 6)
    rdata, _, _ = await tb.manual(REG_XT_WDATA, False)
    assert rdata >> 31 == 0
    assert await wait_done() == 1 << 31 | expected(6, 3)

    # strobes, lane 1 only moves the tap and still fetches
    await tb.write(REG_XT_WSEL, 0xFFFF0F1F, strb=0x2)
    assert await tb.read(REG_XT_WSEL) == 15 << 8 | 6
    assert await wait_done() == 1 << 31 | expected(6, 15)

    # random selections, every channel of the 5-bit field
    for _ in range(24):
        tb.responder.latency = rng.choice([1, 2, 7])
        ch, tap = rng.randrange(32), rng.randrange(16)
        await tb.write(REG_XT_WSEL, rng.getrandbits(32) & ~0x0F1F | tap << 8 | ch)
        assert await wait_done() == 1 << 31 | expected(ch, tap), (ch, tap)

    # a second write before the first fetch is done restarts it, and bit 31
    # stays clear until the second fetch is done
    tb.responder.latency = 6
    done = len(tb.responder.done)
    await tb.manual(REG_XT_WSEL, True, 2 << 8 | 1)
    await tb.manual(REG_XT_WSEL, True, 9 << 8 | 4)
    while len(tb.responder.done) == done:
        rdata, _, _ = await tb.manual(REG_XT_WDATA, False)
        assert rdata >> 31 == 0 or len(tb.responder.done) > done, "bit 31 set before the fetch"
    assert await wait_done() == 1 << 31 | expected(4, 9)
    assert tb.responder.done[done:] == [(4, 9)]
    await tb.cycles(10)
    assert await tb.read(REG_XT_WDATA) == 1 << 31 | expected(4, 9)
    assert tb.responder.fetches[-2:] == [(1, 2), (4, 9)]


# =============================================================================
# Reset
# =============================================================================

@cocotb.test()
async def reset_midstream(dut):
    """Reset in mid-stream, then an APB access in the first cycle after it."""
    tb = await start(dut)
    rng = random.Random(17)
    tb.sink.set_pause_generator(random_pauses(rng, 0.5))
    await tb.write(0x104, 33)
    await tb.write(REG_IRQ_EN, IRQ_ALL)
    await tb.write(REG_CTRL, CTRL_COMMIT)
    records = []
    for seq in range(3):
        records += column_records(*make_column(rng, seq, 100))
    sender = cocotb.start_soon(send_records(tb, records))
    await tb.cycles(250)
    sender.cancel()
    assert int(dut.m_axis_tvalid.value) or tb.stream.beat_cycles

    for first_access in ("write", "read_from_reset", "read"):
        # reset with an APB setup phase in its last cycle, or for the last
        # variant in the first cycle after it
        dut.i_rst_n.value = 0
        dut.i_rec_valid.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            assert int(dut.s_apb_pready.value) == 0
            assert int(dut.m_axis_tvalid.value) == 0
        await RisingEdge(dut.i_clk)
        if first_access == "write":
            rdata, err, ready = await tb.manual(REG_IRQ_EN, True, 0x2A,
                                                hook=lambda: setattr(dut.i_rst_n, "value", 1))
        elif first_access == "read_from_reset":
            # a read set up in reset gets one wait state
            rdata, err, ready = await tb.manual(REG_ID, False,
                                                hook=lambda: setattr(dut.i_rst_n, "value", 1))
            assert rdata == ID_VALUE and tb.waits == 1
        else:
            dut.i_rst_n.value = 1
            rdata, err, ready = await tb.manual(REG_ID, False)
            assert rdata == ID_VALUE
        assert ready == 1 and err == 0
        tb.sink.clear()
        tb.stream.clear()
        tb.frames = []

    # reset state, then the write from the first cycle of the first reset is gone
    assert await tb.read(REG_IRQ_EN) == 0
    assert await tb.read(REG_CTRL) == 0
    assert await tb.read(0x104) == 1
    assert tb.cur() == 0
    assert await tb.read(REG_COL_DONE) == 0
    await tb.manual(REG_IRQ_EN, True, 0x15)
    assert await tb.read(REG_IRQ_EN) == 0x15

    # buffer starts empty
    tb.sink.set_pause_generator(random_pauses(rng, 0.2))
    records = []
    for seq in range(4):
        records += column_records(*make_column(rng, seq, 40))
    await send_records(tb, records)
    await check_stream(tb, extra_cycles=300)


@cocotb.test()
async def first_cycle_write(dut):
    """A write in the first cycle after reset takes effect."""
    tb = await start(dut)
    dut.i_rst_n.value = 0
    await tb.cycles(3)
    rdata, err, ready = await tb.manual(REG_IRQ_EN, True, 0x2A,
                                        hook=lambda: setattr(dut.i_rst_n, "value", 1))
    assert ready == 1 and err == 0
    assert await tb.read(REG_IRQ_EN) == 0x2A


@cocotb.test()
async def first_cycle_read(dut):
    """A read set up in the first cycle after reset returns the register."""
    tb = await start(dut)
    await tb.write(REG_IRQ_EN, 0x1F)
    dut.i_rst_n.value = 0
    await tb.cycles(3)
    dut.i_rst_n.value = 1
    rdata, err, ready = await tb.manual(REG_IRQ_EN, False)
    assert (rdata, err, ready) == (0, 0, 1)
    rdata, err, ready = await tb.manual(REG_ID, False)
    assert (rdata, err, ready) == (ID_VALUE, 0, 1)

    assert tb.waits == 0

    # one set up in the last reset cycle gets a wait state in the first cycle
    # after it, and one whose access phase is held through a reset as well
    await tb.write(REG_IRQ_EN, 0x1F)
    dut.i_rst_n.value = 0
    await tb.cycles(3)
    rdata, err, ready = await tb.manual(REG_IRQ_EN, False,
                                        hook=lambda: setattr(dut.i_rst_n, "value", 1))
    assert (rdata, err, ready, tb.waits) == (0, 0, 1, 1)

    async def release():
        await tb.cycles(4)
        dut.i_rst_n.value = 1

    await tb.write(REG_DITHER, 0xBEEF0001)
    rdata, err, ready = await tb.manual(
        REG_DITHER, False, hook=lambda: (setattr(dut.i_rst_n, "value", 0),
                                         cocotb.start_soon(release())))
    assert (rdata, err, ready) == (0x00010000, 0, 1) and tb.waits == 5, tb.waits
    rdata, err, ready = await tb.manual(REG_ID, False)
    assert (rdata, err, ready, tb.waits) == (ID_VALUE, 0, 1, 0)


@cocotb.test()
async def first_cycle_unmapped(dut):
    """Unmapped accesses set up in reset answer with the error of their own address."""
    tb = await start(dut)
    await tb.write(REG_IRQ_EN, 0x1F)
    for write in (True, False):
        # a mapped address on the bus before the reset, the unmapped one from
        # its last cycle
        rdata, err, ready = await tb.manual(REG_IRQ_EN, False)
        assert (rdata, err, ready) == (0x1F, 0, 1)
        dut.i_rst_n.value = 0
        await tb.cycles(3)
        rdata, err, ready = await tb.manual(0x01C, write, 0xFFFFFFFF,
                                            hook=lambda: setattr(dut.i_rst_n, "value", 1))
        waits = 0 if write else 1
        assert (rdata, err, ready, tb.waits) == (0, 1, 1, waits), \
            f"write {write}: data {rdata:#x}, error {err}, ready {ready}, {tb.waits} waits"

        # the next access answers for its own address
        rdata, err, ready = await tb.manual(REG_ID, False)
        assert (rdata, err, ready, tb.waits) == (ID_VALUE, 0, 1, 0)
        await tb.write(REG_IRQ_EN, 0x1F)


# =============================================================================
# Read timing
# =============================================================================

@cocotb.test()
async def read_after_write(dut):
    """A read set up right after the access phase of a write sees the write."""
    tb = await start(dut)
    # values inside the field masks, so they read back as written
    cases = [(REG_IRQ_EN, 0x155, 0x0AA), (REG_DITHER, 0xBEEF0001, 0x12340000),
             (REG_SHOTS, 0x01230456, 0x0FFF0FFF), (0x204, 0x01550066, 0x00AA0099),
             (REG_WALK + 4, 0xCAFE1234, 0x00005678)]
    for off, first, second in cases:
        await tb.manual(off, True, first)
        rdata, err, ready = await tb.manual(off, False)
        assert (rdata, err, ready) == (first, 0, 1), hex(off)

        # two writes in a row, then the read, sees the later one
        await tb.manual(off, True, second)
        await tb.manual(off, True, first)
        await tb.manual(off, True, second)
        rdata, err, ready = await tb.manual(off, False)
        assert (rdata, err, ready) == (second, 0, 1), hex(off)

    # reads in a row, each of its own register
    for off, _, second in cases:
        rdata, err, _ = await tb.manual(off, False)
        assert (rdata, err) == (second, 0), hex(off)


@cocotb.test()
async def unmapped_read_error(dut):
    """An unmapped read gives PSLVERR and data 0 in its access phase."""
    tb = await start(dut)
    await tb.manual(REG_DITHER, True, 0xBEEF0001)
    d = dut
    for off in (0x01C, 0x3FC, 0x002, 0x200 + 8 * tb.num_ch):
        # mapped read before, so stale data would show
        rdata, err, _ = await tb.manual(REG_DITHER, False)
        assert (rdata, err) == (0xBEEF0001, 0)

        d.s_apb_psel.value = 1
        d.s_apb_penable.value = 0
        d.s_apb_pwrite.value = 0
        d.s_apb_paddr.value = off
        d.s_apb_pstrb.value = 0
        await ReadOnly()
        assert int(d.s_apb_pslverr.value) == 0, "PSLVERR in the setup phase"
        await RisingEdge(d.i_clk)
        d.s_apb_penable.value = 1
        await ReadOnly()
        assert int(d.s_apb_pready.value) == 1
        assert int(d.s_apb_pslverr.value) == 1, hex(off)
        assert int(d.s_apb_prdata.value) == 0, hex(off)
        await RisingEdge(d.i_clk)
        d.s_apb_psel.value = 0
        d.s_apb_penable.value = 0
        d.s_apb_paddr.value = 0

        # the next read, set up right away, answers without an error
        rdata, err, ready = await tb.manual(REG_ID, False)
        assert (rdata, err, ready) == (ID_VALUE, 0, 1)


class CounterUnits:
    """The read registers of the event counters, as ingress and admission drive them.

    The clear pulse comes in cycle k + 1 for a write in cycle k. It restarts
    every read register from the increment first shown in k + 2, so reads
    see a clear that wins over an increment first shown in k + 1. An
    increment set for cycle n is first shown in n + 1.
    """

    def __init__(self, tb, start=5):
        self.dut = tb.dut
        self.values = {name: start for name in CNT_REGS.values()}
        self.increments = {}     # cycle -> counter names
        self.pulses = []         # cycles with o_cnt_clear high
        self.cycle = 0
        self.drive()
        cocotb.start_soon(self.run())

    def drive(self):
        for name, value in self.values.items():
            getattr(self.dut, name).value = value

    async def run(self):
        while True:
            await ReadOnly()
            clear = int(self.dut.o_cnt_clear.value)
            if clear:
                self.pulses.append(self.cycle)
                self.values = {name: 0 for name in self.values}
            for name in self.increments.get(self.cycle, ()):
                self.values[name] += 1
            await RisingEdge(self.dut.i_clk)
            self.cycle += 1
            self.drive()


@cocotb.test()
async def counter_clear_timing(dut):
    """CNT_CLEAR acts at the end of its access phase, on both sides of an increment."""
    tb = await start(dut)
    units = CounterUnits(tb)
    await tb.cycles(2)

    # the pulse follows the access phase of every clearing write, and only that
    for data, strb, clears in ((1, 0xF, True), (2, 0xF, False), (1, 0xE, False),
                               (0xFFFFFFFF, 0x1, True)):
        await Timer(1, unit="ns")
        access = units.cycle + 1
        before = len(units.pulses)
        _, err, _ = await tb.manual(REG_CNT_CLEAR, True, data, strb)
        await tb.cycles(2)
        assert err == 0
        assert units.pulses[before:] == ([access + 1] if clears else []), \
            (hex(data), strb, units.pulses[before:], access)

    # A read set up right after the clear returns the cleared value. An
    # increment first shown in the cycle after the access phase or earlier
    # is wiped, a later one is kept.
    for off, name in CNT_REGS.items():
        for shift in range(-3, 4):
            await Timer(1, unit="ns")
            access = units.cycle + 1
            increment = access + shift
            units.increments[increment] = [name]
            await tb.manual(REG_CNT_CLEAR, True, 1)
            rdata, _, _ = await tb.manual(off, False)
            # the read samples the counters in its access phase, access + 2
            shown = int(increment == access + 1)
            assert rdata == shown, (hex(off), shift, rdata, shown)
            await tb.cycles(4)
            rdata, _, _ = await tb.manual(off, False)
            kept = int(increment > access)
            assert rdata == kept, (hex(off), shift, rdata, kept)
            for other in CNT_REGS:
                if other != off:
                    rdata, _, _ = await tb.manual(other, False)
                    assert rdata == 0, (hex(off), shift, hex(other), rdata)
            units.values = {n: 5 for n in units.values}
            units.drive()
            await tb.cycles(2)
