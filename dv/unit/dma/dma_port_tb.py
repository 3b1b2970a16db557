# =============================================================================
# dma_port_tb.py : DMA write port and ring restart, directed cases
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

DMA_CTRL, DMA_STATUS, REC_DROPS = 0x300, 0x304, 0x314
REC_BASE, REC_SIZE, REC_HEAD, REC_TAIL = 0x320, 0x324, 0x328, 0x32C
REC_DESCS = 0x340
REC_RUN, REC_RESTART = 1 << 0, 1 << 8
STATUS_REC_BUSY, STATUS_REC_HALTED = 1 << 0, 1 << 1
RING_BASE = 0x1000
BUF_BASE = 0x10000
SLVERR = 2


def header(column, seq, count):
    return (0b10 << 62) | (column << 56) | (count << 48) | (seq << 32)


def column(col, seq, count):
    return [header(col, seq, count)] + [(0b01 << 62) | (seq << 16) | n for n in range(count)]


class Tb:
    def __init__(self, dut, aw_waits_for_w=False):
        self.dut = dut
        self.aw_waits_for_w = aw_waits_for_w
        self.mem = {}
        self.aw_seen = 0
        self.aw_valid_cycles = 0
        self.w_seen = 0
        self.bursts = []        # (id, addr, beats) in address order
        self.responses = []     # (id, index) of bursts whose data are complete
        self.b_hold = False
        self.b_error = set()    # burst indices answered with SLVERR
        self.popped = []        # (cycle, beat) taken from the record stream
        self.cycle = 0
        for n in range(8):
            self.mem[RING_BASE + 16 * n] = BUF_BASE + 0x1000 * n
            self.mem[RING_BASE + 16 * n + 8] = 0x800

    async def reset(self):
        d = self.dut
        cocotb.start_soon(Clock(d.i_clk, 10, unit="ns").start())
        d.i_rst_n.value = 0
        for name in ("i_reg_req", "i_reg_write", "i_reg_addr", "i_reg_wdata", "i_reg_strb",
                     "i_rec_tvalid", "i_rec_tdata", "i_rec_tlast", "i_tap_valid", "i_tap_beat",
                     "i_axi_awready", "i_axi_wready", "i_axi_bid", "i_axi_bresp",
                     "i_axi_bvalid", "i_axi_arready", "i_axi_rid", "i_axi_rdata",
                     "i_axi_rresp", "i_axi_rlast", "i_axi_rvalid"):
            getattr(d, name).value = 0
        for _ in range(5):
            await RisingEdge(d.i_clk)
        d.i_rst_n.value = 1
        await RisingEdge(d.i_clk)
        cocotb.start_soon(self.counter())
        cocotb.start_soon(self.read_port())
        cocotb.start_soon(self.write_port())

    async def counter(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            self.cycle += 1

    async def reg_write(self, addr, data):
        d = self.dut
        d.i_reg_req.value = 1
        d.i_reg_write.value = 1
        d.i_reg_addr.value = addr
        d.i_reg_wdata.value = data
        d.i_reg_strb.value = 0xF
        await RisingEdge(d.i_clk)
        d.i_reg_req.value = 0
        d.i_reg_write.value = 0
        d.i_reg_strb.value = 0
        # the error of the held address comes from a flop in this cycle
        await Timer(1, "ns")
        assert not int(d.o_reg_err.value), f"register 0x{addr:03x}: error response to a write"

    async def reg_read(self, addr):
        d = self.dut
        d.i_reg_req.value = 1
        d.i_reg_write.value = 0
        d.i_reg_addr.value = addr
        await RisingEdge(d.i_clk)
        d.i_reg_req.value = 0
        # data and error come from flops in the cycle after the request
        await Timer(1, "ns")
        assert not int(d.o_reg_err.value), f"register 0x{addr:03x}: error response to a read"
        return int(d.o_reg_rdata.value)

    async def read_port(self):
        """Two-beat descriptor reads from the memory, always OKAY."""
        d = self.dut
        d.i_axi_arready.value = 1
        while True:
            await RisingEdge(d.i_clk)
            await ReadOnly()
            if d.o_axi_arvalid.value and d.i_axi_arready.value:
                ident = int(d.o_axi_arid.value)
                addr = int(d.o_axi_araddr.value)
                await RisingEdge(d.i_clk)
                for beat in range(2):
                    d.i_axi_rvalid.value = 1
                    d.i_axi_rid.value = ident
                    d.i_axi_rdata.value = self.mem.get(addr + 8 * beat, 0)
                    d.i_axi_rresp.value = 0
                    d.i_axi_rlast.value = beat == 1
                    await RisingEdge(d.i_clk)
                d.i_axi_rvalid.value = 0
                d.i_axi_rlast.value = 0

    async def write_port(self):
        """Legal AXI4 subordinate that stores the data and answers in order.
        With aw_waits_for_w it raises AWREADY only while WVALID is high, which
        the AXI4 write dependencies allow."""
        d = self.dut
        d.i_axi_wready.value = 1
        pending = []
        beat = 0
        while True:
            await RisingEdge(d.i_clk)
            d.i_axi_bvalid.value = 0
            if self.responses and not self.b_hold:
                ident, index = self.responses.pop(0)
                d.i_axi_bvalid.value = 1
                d.i_axi_bid.value = ident
                d.i_axi_bresp.value = SLVERR if index in self.b_error else 0
            await Timer(2, unit="ns")
            wvalid = int(d.o_axi_wvalid.value)
            d.i_axi_awready.value = wvalid if self.aw_waits_for_w else 1
            await ReadOnly()
            if d.o_axi_awvalid.value:
                self.aw_valid_cycles += 1
            if d.o_axi_awvalid.value and d.i_axi_awready.value:
                self.aw_seen += 1
                burst = (int(d.o_axi_awid.value), int(d.o_axi_awaddr.value),
                         int(d.o_axi_awlen.value) + 1)
                pending.append(len(self.bursts))
                self.bursts.append(burst)
            if d.o_axi_wvalid.value:
                self.w_seen += 1
                index = pending[0]
                ident, addr, beats = self.bursts[index]
                self.mem[addr + 8 * beat] = int(d.o_axi_wdata.value)
                beat += 1
                if d.o_axi_wlast.value:
                    assert beat == beats, "wlast on the wrong beat"
                    pending.pop(0)
                    beat = 0
                    self.responses.append((ident, index))

    async def stream(self, beats_list, gate=None):
        """Columns back to back on the record stream, tlast on each last beat.
        gate(n) must return True before column n is presented."""
        d = self.dut
        beats = [(n, word, i == len(col) - 1) for n, col in enumerate(beats_list)
                 for i, word in enumerate(col)]
        index = 0
        while index < len(beats):
            await RisingEdge(d.i_clk)
            await Timer(1, unit="ns")
            n, word, last = beats[index]
            if gate is not None and not gate(n):
                d.i_rec_tvalid.value = 0
                continue
            d.i_rec_tvalid.value = 1
            d.i_rec_tdata.value = word
            d.i_rec_tlast.value = last
            await ReadOnly()
            if d.o_rec_tready.value:
                self.popped.append((self.cycle, word))
                index += 1
        await RisingEdge(d.i_clk)
        d.i_rec_tvalid.value = 0

    async def setup_ring(self, size=8, tail=7):
        await self.reg_write(REC_BASE, RING_BASE)
        await self.reg_write(REC_SIZE, size)
        await self.reg_write(REC_TAIL, tail)
        await self.reg_write(DMA_CTRL, REC_RUN)

    def status_word(self, n):
        return self.mem.get(RING_BASE + 16 * n + 8, 0)


async def one_column(dut, aw_waits_for_w):
    tb = Tb(dut, aw_waits_for_w)
    await tb.reset()
    await tb.setup_ring()
    cocotb.start_soon(tb.stream([column(3, 7, 0)]))
    for _ in range(300):
        await RisingEdge(dut.i_clk)
    head = await tb.reg_read(REC_HEAD)
    dut._log.info("HEAD %d, cycles with AWVALID %d, AW handshakes %d, cycles with WVALID %d",
                  head, tb.aw_valid_cycles, tb.aw_seen, tb.w_seen)
    return head, tb


@cocotb.test()
async def awready_independent(dut):
    """A subordinate whose AWREADY does not wait for WVALID gets the column."""
    head, _ = await one_column(dut, aw_waits_for_w=False)
    assert head == 1, f"HEAD {head}, the column was not written back"


@cocotb.test()
async def awready_after_wvalid(dut):
    """AXI4 lets a subordinate wait for WVALID before AWREADY, and the
    manager must not wait for AWREADY before WVALID."""
    head, tb = await one_column(dut, aw_waits_for_w=True)
    assert head == 1, (f"HEAD {head} after 300 cycles: AWVALID high in "
                       f"{tb.aw_valid_cycles} cycles with {tb.aw_seen} handshakes, "
                       f"WVALID high in {tb.w_seen} cycles")


@cocotb.test()
async def restart_during_refused_drain(dut):
    """RESTART while a refused column drains acts as if the ring were idle,
    so the column right behind it is written at HEAD."""
    await restart_case(dut, gap=0)


@cocotb.test()
async def restart_then_late_column(dut):
    """The same with the next column three cycles after the drain."""
    await restart_case(dut, gap=3)


async def restart_case(dut, gap):
    """Column A (two bursts) gets SLVERR on its first burst with its second
    response held. Column B (129 beats) starts after the error and is refused.
    A's last response retires it, and RESTART is written while B drains.
    Column C follows B after gap cycles."""
    tb = Tb(dut)
    await tb.reset()
    await tb.setup_ring()
    a, b, c = column(1, 10, 20), column(2, 11, 128), column(3, 12, 2)
    tb.b_hold = True
    tb.b_error = {0}
    released = {0: True, 1: False}

    def gate(n):
        if n == 2 and gap:
            ends = [cycle for cycle, word in tb.popped if word == b[-1]]
            return bool(ends) and tb.cycle >= ends[0] + gap
        return released[min(n, 1)]

    cocotb.start_soon(tb.stream([a, b, c], gate=gate))

    # both bursts of A sent, then the error on the first
    while len(tb.responses) < 2:
        await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    tb.b_hold = False
    while len(tb.responses) != 1:
        await RisingEdge(dut.i_clk)
    tb.b_hold = True
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    status = await tb.reg_read(DMA_STATUS)
    assert status & STATUS_REC_HALTED, f"ring not halted, DMA_STATUS 0x{status:x}"

    # B refused and draining
    released[1] = True
    while not any(word == b[0] for _, word in tb.popped):
        await RisingEdge(dut.i_clk)
    for _ in range(5):
        await RisingEdge(dut.i_clk)

    # A retires, then RESTART with RUN kept
    tb.b_hold = False
    while tb.responses:
        await RisingEdge(dut.i_clk)
    while (await tb.reg_read(DMA_STATUS)) & STATUS_REC_BUSY:
        pass
    drained = sum(1 for _, word in tb.popped if word in b)
    assert drained < len(b) - 10, "B drained before the restart was written"
    await tb.reg_write(DMA_CTRL, REC_RUN | REC_RESTART)
    status = await tb.reg_read(DMA_STATUS)
    assert not status & STATUS_REC_HALTED, f"RESTART not taken, DMA_STATUS 0x{status:x}"

    for _ in range(600):
        await RisingEdge(dut.i_clk)
    head = await tb.reg_read(REC_HEAD)
    drops = await tb.reg_read(REC_DROPS)
    descs = await tb.reg_read(REC_DESCS)
    c_written = any(word == c[1] for word in tb.mem.values())
    b_end = [cycle for cycle, word in tb.popped if word == b[-1]]
    c_start = [cycle for cycle, word in tb.popped if word == c[0]]
    dut._log.info("B's last beat at cycle %s, C's header at %s, HEAD %d, REC_DROPS %d, "
                  "REC_DESCS %d, C written %s", b_end, c_start, head, drops, descs, c_written)
    assert drops == 2 and descs == 1 and head == 1 and c_written, (
        f"C not written after the restart: HEAD {head}, REC_DROPS {drops} (2 expected), "
        f"REC_DESCS {descs}")
