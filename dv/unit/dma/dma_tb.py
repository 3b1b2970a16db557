# =============================================================================
# dma_tb.py : cocotb tests of the DMA rings against a slow memory
# =============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# =============================================================================
# Register map and fields, as specified
# =============================================================================

REG_DMA_CTRL, REG_DMA_STATUS, REG_DMA_IRQ_RAW = 0x300, 0x304, 0x308
REG_EXP_DROPS, REG_EXP_MASK = 0x318, 0x31C
REG_EXP_BASE, REG_EXP_SIZE, REG_EXP_HEAD, REG_EXP_TAIL = 0x330, 0x334, 0x338, 0x33C
REG_EXP_DESCS = 0x344

CTRL_EXP_RUN, CTRL_EXP_RESTART = 1 << 1, 1 << 9
STATUS_EXP_BUSY, STATUS_EXP_HALTED = 1 << 8, 1 << 9
IRQ_EXP_DONE, IRQ_EXP_DROP, IRQ_EXP_ERR = 1 << 4, 1 << 5, 1 << 6
ERR_USED, ERR_TOP = 4, 5

EXP_BEATS = 416
EXP_BYTES = EXP_BEATS * 8
DONE_BIT = 1 << 63

RING_BASE = 0x0001_0000
BUF_BASE = 0x0100_0000
COLUMN_GAP = 15000
NUM_CH = int(os.environ.get("BK_NUM_CH", "32"))


def buffer_address(index):
    """Buffers at varying offsets, so most exports cross a 4 KB boundary."""
    return BUF_BASE + 0x2000 * index + 0x400 + 0x48 * (index % 16)


# =============================================================================
# Independent description of an export
# =============================================================================

def tap_value(col, seq, ch, beat):
    return (seq * 7 + ch * 131 + beat * 5 + col) & 0xFFFF


def export_beat(col, seq, ch, beat):
    """One export beat as the interface specification lays it out."""
    value = tap_value(col, seq, ch, beat)
    if beat < 16:
        seg, pair = 0, beat
    elif beat < 32:
        seg, pair = 1, beat - 16
    else:
        seg, pair = 2, beat - 32
    hist_even = value & 0xFFF if seg == 2 else 0
    hist_odd = (value >> 4) & 0xFFF if seg == 2 else 0
    trunc_even = (value >> 2) & 0xFFF
    trunc_odd = ~value & 0xFFF
    return (ch << 59 | seg << 57 | pair << 48 | trunc_odd << 36 | trunc_even << 24 |
            hist_odd << 12 | hist_even)


def export_status(col, seq, ch):
    return DONE_BIT | 1 << 61 | ch << 40 | col << 32 | seq << 16 | EXP_BEATS


# =============================================================================
# Environment
# =============================================================================

class DmaEnv:
    def __init__(self, dut):
        self.dut = dut
        self.errors = []

    async def start(self, read_lat, resp_lat):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset(read_lat, resp_lat)

    async def reset(self, read_lat, resp_lat):
        dut = self.dut
        for name in ("i_reg_req", "i_reg_write", "i_reg_addr", "i_reg_wdata", "i_col_go",
                     "i_col_addr", "i_col_seq", "i_mem_we", "i_mem_addr", "i_mem_wdata"):
            getattr(dut, name).value = 0
        dut.i_read_lat.value = read_lat
        dut.i_resp_lat.value = resp_lat
        dut.i_rst_n.value = 0
        await self.clocks(4)
        dut.i_rst_n.value = 1
        await self.clocks(2)

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    def check(self, condition, text):
        if not condition:
            self.errors.append(text)
            self.dut._log.error(text)

    async def write(self, address, data):
        dut = self.dut
        dut.i_reg_req.value = 1
        dut.i_reg_write.value = 1
        dut.i_reg_addr.value = address
        dut.i_reg_wdata.value = data
        await RisingEdge(dut.i_clk)
        dut.i_reg_req.value = 0
        dut.i_reg_write.value = 0

    async def read(self, address):
        dut = self.dut
        dut.i_reg_req.value = 1
        dut.i_reg_write.value = 0
        dut.i_reg_addr.value = address
        await ReadOnly()
        value = int(dut.o_reg_rdata.value)
        await RisingEdge(dut.i_clk)
        dut.i_reg_req.value = 0
        return value

    async def poke(self, address, data):
        dut = self.dut
        dut.i_mem_we.value = 1
        dut.i_mem_addr.value = address
        dut.i_mem_wdata.value = data
        await RisingEdge(dut.i_clk)
        dut.i_mem_we.value = 0

    async def peek(self, address):
        """Word at an address, None where nothing was ever written."""
        dut = self.dut
        dut.i_mem_addr.value = address
        await ReadOnly()
        known = int(dut.o_mem_known.value)
        value = int(dut.o_mem_rdata.value)
        await RisingEdge(dut.i_clk)
        return value if known else None

    async def descriptor(self, index, address, length):
        await self.poke(RING_BASE + 16 * index, address)
        await self.poke(RING_BASE + 16 * index + 8, length)

    async def column(self, col, seq):
        dut = self.dut
        dut.i_col_addr.value = col
        dut.i_col_seq.value = seq
        dut.i_col_go.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_col_go.value = 0
        await RisingEdge(dut.i_clk)
        while int(dut.o_col_busy.value):
            await self.clocks(64)

    async def wait_idle(self, limit):
        for _ in range(limit // 64):
            if not await self.read(REG_DMA_STATUS) & STATUS_EXP_BUSY:
                return True
            await self.clocks(64)
        self.check(False, f"export ring busy after {limit} cycles")
        return False

    async def check_export(self, index, col, seq, ch, address=None):
        """Buffer and status word of one export against the description."""
        address = buffer_address(index) if address is None else address
        for beat in range(EXP_BEATS):
            want = export_beat(col, seq, ch, beat)
            got = await self.peek(address + 8 * beat)
            if got != want:
                self.check(False, f"descriptor {index} beat {beat}: {got}, expected {want:#x}")
                return
        after = await self.peek((address + EXP_BYTES) & 0xFFFF_FFFF)
        self.check(after is None, f"descriptor {index}: word after the buffer written")
        status = await self.peek(RING_BASE + 16 * index + 8)
        want = export_status(col, seq, ch)
        self.check(status == want, f"descriptor {index} status {status}, expected {want:#x}")


def finish(env):
    bad = int(env.dut.o_bad_writes.value)
    env.check(bad == 0, f"{bad} write bursts broke the burst rules")
    assert not env.errors, f"{len(env.errors)} check(s) failed: " + "; ".join(env.errors[:8])


# =============================================================================
# Tests
# =============================================================================

async def full_ring(env, size=128):
    for index in range(size):
        await env.descriptor(index, buffer_address(index), EXP_BYTES)
    await env.write(REG_EXP_BASE, RING_BASE)
    await env.write(REG_EXP_SIZE, size)
    await env.write(REG_EXP_TAIL, size - 1)
    await env.write(REG_EXP_MASK, (1 << NUM_CH) - 1)
    await env.write(REG_DMA_CTRL, CTRL_EXP_RUN)


async def full_mask(dut, read_lat, resp_lat, columns=2):
    """Every channel exported in consecutive columns, none may drop."""
    env = DmaEnv(dut)
    await env.start(read_lat, resp_lat)
    size = 128
    await full_ring(env, size)

    spans = []
    for column in range(columns):
        await env.column(column + 1, 100 + column)
        await env.wait_idle(40000)
        first = int(dut.o_first_tap.value) if column == 0 else start
        last_tap = int(dut.o_last_tap.value)
        last_done = int(dut.o_last_done.value)
        spans.append((last_done - first, last_done - last_tap))
        await env.clocks(COLUMN_GAP)
        start = int(dut.o_cycle.value)

    drops = await env.read(REG_EXP_DROPS)
    descs = await env.read(REG_EXP_DESCS)
    head = await env.read(REG_EXP_HEAD)
    exports = columns * NUM_CH
    env.check(drops == 0, f"EXP_DROPS {drops} with Lr {read_lat} and Lb {resp_lat}")
    env.check(descs == exports, f"EXP_DESCS {descs}, expected {exports}")
    env.check(head == exports % size, f"EXP_HEAD {head}, expected {exports % size}")
    for column in range(columns):
        for ch in range(NUM_CH):
            await env.check_export(column * NUM_CH + ch, column + 1, 100 + column, ch)
    for column, (span, tail) in enumerate(spans):
        dut._log.info(f"Lr {read_lat}, Lb {resp_lat}, column {column}: last write-back "
                      f"{span} cycles after the first tap beat ({span / NUM_CH:.1f} per "
                      f"export), {tail} cycles after the last tap beat")
    finish(env)


@cocotb.test()
async def full_mask_latency_64(dut):
    await full_mask(dut, 64, 64)


@cocotb.test()
async def full_mask_latency_2(dut):
    await full_mask(dut, 2, 2, columns=1)


@cocotb.test()
async def buffer_past_top(dut):
    """End of buffer exactly at 2^32 is legal, above it halts with ERR_SRC 5."""
    env = DmaEnv(dut)
    await env.start(64, 64)
    top = 1 << 32
    legal = top - EXP_BYTES
    await env.descriptor(0, legal, EXP_BYTES)
    # done bit and past the top: the done bit is checked first
    await env.descriptor(1, legal + 8, DONE_BIT | EXP_BYTES)
    await env.descriptor(2, buffer_address(2), EXP_BYTES)
    await env.write(REG_EXP_BASE, RING_BASE)
    await env.write(REG_EXP_SIZE, 4)
    await env.write(REG_EXP_TAIL, 3)
    await env.write(REG_EXP_MASK, 1)
    await env.write(REG_DMA_CTRL, CTRL_EXP_RUN)

    await env.column(1, 1)
    await env.wait_idle(20000)
    await env.check_export(0, 1, 1, 0, legal)

    async def halt_case(col, source, where):
        writes = int(dut.o_writes.value)
        drops = await env.read(REG_EXP_DROPS)
        await env.write(REG_DMA_IRQ_RAW, 0x77)
        await env.column(col, col)
        await env.wait_idle(20000)
        status = await env.read(REG_DMA_STATUS)
        env.check(status & STATUS_EXP_HALTED, f"{where}: not halted ({status:#x})")
        env.check((status >> 10) & 7 == source, f"{where}: ERR_SRC {(status >> 10) & 7}")
        env.check((status >> 13) & 3 == 0, f"{where}: ERR_RESP {(status >> 13) & 3}")
        raw = await env.read(REG_DMA_IRQ_RAW)
        env.check(raw & IRQ_EXP_ERR and raw & IRQ_EXP_DROP and not raw & IRQ_EXP_DONE,
                  f"{where}: events {raw:#x}")
        env.check(await env.read(REG_EXP_DROPS) == drops + 1, f"{where}: EXP_DROPS")
        env.check(await env.read(REG_EXP_HEAD) == 1, f"{where}: HEAD moved")
        env.check(int(dut.o_writes.value) == writes, f"{where}: data or status written")

    await halt_case(2, ERR_USED, "done bit and past the top")
    word = await env.peek(RING_BASE + 24)
    env.check(word == DONE_BIT | EXP_BYTES, f"word 1 of descriptor 1 changed to {word:#x}")

    # word 1 rewritten, the buffer still ends 8 bytes above 2^32
    await env.poke(RING_BASE + 24, EXP_BYTES)
    await env.write(REG_DMA_CTRL, CTRL_EXP_RUN | CTRL_EXP_RESTART)
    await halt_case(3, ERR_TOP, "past the top")

    # a short buffer past the top is refused for the top, not written back short
    await env.poke(RING_BASE + 16, top - 8)
    await env.poke(RING_BASE + 24, 16)
    await env.write(REG_DMA_CTRL, CTRL_EXP_RUN | CTRL_EXP_RESTART)
    await halt_case(4, ERR_TOP, "short and past the top")

    # while halted, a later export is dropped without a transfer
    writes = int(dut.o_writes.value)
    await env.column(5, 5)
    await env.wait_idle(20000)
    env.check(int(dut.o_writes.value) == writes, "halted ring wrote")

    # a legal buffer, restart, the next export lands in descriptor 1
    await env.descriptor(1, buffer_address(1), EXP_BYTES)
    await env.write(REG_DMA_CTRL, CTRL_EXP_RUN | CTRL_EXP_RESTART)
    await env.column(6, 6)
    await env.wait_idle(20000)
    await env.check_export(1, 6, 6, 0)
    env.check(await env.read(REG_EXP_HEAD) == 2, "HEAD after the restart")
    finish(env)



@cocotb.test()
async def latency_limits(dut):
    """One column of the full mask at each latency pair, drops counted."""
    env = DmaEnv(dut)
    await env.start(2, 2)
    # keep-up points of the unit description, then points past its limits
    points = [(2, 208, True), (400, 64, True), (2, 240, False), (420, 64, False)]
    for read_lat, resp_lat, keeps_up in points:
        await env.reset(read_lat, resp_lat)
        await full_ring(env)
        await env.column(1, 100)
        await env.wait_idle(80000)
        drops = await env.read(REG_EXP_DROPS)
        descs = await env.read(REG_EXP_DESCS)
        tail = int(dut.o_last_done.value) - int(dut.o_last_tap.value)
        dut._log.info(f"Lr {read_lat}, Lb {resp_lat}: {drops} of {NUM_CH} channels dropped, "
                      f"last write-back {tail} cycles after the last tap beat")
        env.check(drops + descs == NUM_CH, f"Lr {read_lat}, Lb {resp_lat}: {drops} drops and "
                  f"{descs} descriptors for {NUM_CH} channels")
        if keeps_up:
            env.check(drops == 0, f"Lr {read_lat}, Lb {resp_lat}: {drops} channels dropped")
    finish(env)
