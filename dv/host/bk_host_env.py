# =============================================================================
# bk_host_env.py : host-attached testbench environment
# =============================================================================

import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam
from cocotbext.axi.constants import AxiResp

from bk_model.config import REG_CTRL, REG_STATUS
from bk_top_env import LIVE_RESET, PLAN_TAPS, TopEnv

# =============================================================================
# DMA registers, descriptor and beat fields
# =============================================================================

REG_DMA_CTRL       = 0x300
REG_DMA_STATUS     = 0x304
REG_DMA_IRQ_RAW    = 0x308
REG_DMA_IRQ_EN     = 0x30C
REG_DMA_IRQ_STATUS = 0x310
REG_REC_DROPS      = 0x314
REG_EXP_DROPS      = 0x318
REG_EXP_MASK       = 0x31C
REG_REC_BASE       = 0x320
REG_REC_SIZE       = 0x324
REG_REC_HEAD       = 0x328
REG_REC_TAIL       = 0x32C
REG_EXP_BASE       = 0x330
REG_EXP_SIZE       = 0x334
REG_EXP_HEAD       = 0x338
REG_EXP_TAIL       = 0x33C
REG_REC_DESCS      = 0x340
REG_EXP_DESCS      = 0x344

CTRL_REC_RUN     = 0
CTRL_EXP_RUN     = 1
CTRL_REC_RESTART = 8
CTRL_EXP_RESTART = 9

IRQ_REC_DONE = 0
IRQ_REC_DROP = 1
IRQ_REC_ERR  = 2
IRQ_EXP_DONE = 4
IRQ_EXP_DROP = 5
IRQ_EXP_ERR  = 6

RING_REC = 0
RING_EXP = 1

ERR_NONE  = 0
ERR_DESC  = 1
ERR_DATA  = 2
ERR_WBACK = 3
ERR_USED  = 4

# DMA_STATUS fields, from the bit of the ring's busy flag
STATUS_HALTED   = 1
STATUS_ERR_SRC  = 2
STATUS_ERR_RESP = 5
STATUS_ERR_BITS = 0x7E

EXP_BEATS  = 416
FILL_BYTE  = 0xA5
PAGE_BYTES = 4096
ADDR_SPAN  = 1 << 32

RESP_OKAY   = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# sticky rule bits of the testbench
RULE_NAMES = {
    0:  "outputs low during reset",
    1:  "AXI4-Lite ready in the first cycle after reset",
    2:  "bready and rready high out of reset",
    3:  "write address held until taken",
    4:  "write data held until taken",
    5:  "read address held until taken",
    6:  "AXI4-Lite write response held until taken",
    7:  "AXI4-Lite read response held until taken",
    8:  "wstrb 0xFF on every beat",
    9:  "write address fields and length",
    10: "write burst within one 4 KB page",
    11: "read address fields and length",
    12: "bready and rready low in the first cycle after reset",
    13: "one-cycle laser trigger",
    14: "delay line queue never full",
}


@dataclass
class Status:
    """Fields of a written-back status word."""
    done:     int
    short:    int
    kind:     int
    reserved: int
    channel:  int
    column:   int
    sequence: int
    beats:    int


def decode_status(word):
    return Status(done=word >> 63 & 1, short=word >> 62 & 1, kind=word >> 61 & 1,
                  reserved=(word >> 45 & 0xFFFF) | (word >> 38 & 0x3) << 16,
                  channel=word >> 40 & 0x1F, column=word >> 32 & 0x3F,
                  sequence=word >> 16 & 0xFFFF, beats=word & 0xFFFF)


def export_beats(ch, hist):
    """Export beats of one channel's coarse job, from the model's histograms."""
    beats = []
    segments = ((0, hist.span[ch], None), (1, hist.gate[ch], None),
                (2, hist.trunc[ch], hist.events[ch]))
    for segment, trunc, events in segments:
        for pair in range(len(trunc) // 2):
            even, odd = int(trunc[2 * pair]), int(trunc[2 * pair + 1])
            hist_even = 0 if events is None else int(events[2 * pair])
            hist_odd = 0 if events is None else int(events[2 * pair + 1])
            beats.append((ch << 59) | (segment << 57) | (pair << 48) | (odd << 36)
                         | (even << 24) | (hist_odd << 12) | hist_even)
    return beats


def decode_export(beat):
    return {"channel": beat >> 59 & 0x1F, "segment": beat >> 57 & 0x3,
            "pair": beat >> 48 & 0x1FF, "trunc_odd": beat >> 36 & 0xFFF,
            "trunc_even": beat >> 24 & 0xFFF, "hist_odd": beat >> 12 & 0xFFF,
            "hist_even": beat & 0xFFF}


def pause_pattern(rng, probability):
    """Endless random pause draws."""
    while True:
        yield rng.random() < probability


# =============================================================================
# Host memory with error injection
# =============================================================================

@dataclass
class Injection:
    """Answer the next matching transfer with an error response."""
    phase:  int                 # ERR_DESC, ERR_DATA or ERR_WBACK
    ring:   int
    resp:   int
    skip:   int = 0             # matching transfers to let through first
    land:   bool = False        # write the status beat before the error response
    span:   tuple = None        # start address range, end excluded
    beats:  tuple = None        # read response of each beat, in place of resp
    hits:   list = field(default_factory=list)


class HostMemory:
    """AxiRam with transaction taps, random backpressure and error injection."""

    # The memory is sparse, so it spans the whole 32-bit address space and
    # one page above it, where the marker after a buffer that ends at the top
    # is kept.
    def __init__(self, env, size=(1 << 32) + PAGE_BYTES):
        dut = env.dut
        self.env = env
        self.ram = AxiRam(AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=size)
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.injections = []
        self.aw_log = []                   # (cycle, id, addr, len, phase)
        self.ar_log = []
        self.b_log = []                    # (cycle, id, resp)
        self.r_bursts = []
        self.w_beats = 0
        self.w_in_burst = 0
        self.r_in_burst = 0
        self.reset_marks = []
        self._write_phase = None
        self._write_injection = None
        self._read_injection = None
        self._tap()

        # A status beat answered with an error is discarded unless the
        # injection asks for it to land, the two outcomes the specification
        # allows.
        ram_write = self.ram.write_if._write

        async def write_or_discard(address, data):
            injection = self._write_injection
            if injection is not None and injection.phase == ERR_WBACK and not injection.land:
                return
            await ram_write(address, data)

        self.ram.write_if._write = write_or_discard

    # -------------------------------------------------------------------------
    def _tap(self):
        write_if, read_if = self.ram.write_if, self.ram.read_if
        aw_recv, w_recv = write_if.aw_channel.recv, write_if.w_channel.recv
        b_send = write_if.b_channel.send
        ar_recv, r_send = read_if.ar_channel.recv, read_if.r_channel.send

        async def aw_tap():
            aw = await aw_recv()
            address, length, ident = int(aw.awaddr), int(aw.awlen), int(aw.awid)
            phase = self.env.classify_write(ident, address, length)
            self.aw_log.append((self.env.now(), ident, address, length, phase))
            self._write_phase = (ident, address, length, phase)
            self._write_injection = self._match(phase, ident, address)
            return aw

        async def w_tap():
            w = await w_recv()
            self.w_beats += 1
            self.w_in_burst = 0 if int(w.wlast) else self.w_in_burst + 1
            return w

        async def b_send_tap(b):
            injection = self._write_injection
            if injection is not None:
                b.bresp = AxiResp(injection.resp)
                injection.hits.append((self.env.now(),) + self._write_phase)
                self.env.log.info("cycle %d: write response %d injected on ring %d, "
                                  "address %#x, len %d", self.env.now(), injection.resp,
                                  *self._write_phase[:3])
                self._write_injection = None
            self.b_log.append((self.env.now(), int(b.bid), int(b.bresp)))
            await b_send(b)

        async def ar_tap():
            ar = await ar_recv()
            address, length, ident = int(ar.araddr), int(ar.arlen), int(ar.arid)
            self.ar_log.append((self.env.now(), ident, address, length, ERR_DESC))
            self._read_injection = self._match(ERR_DESC, ident, address)
            if self._read_injection is not None:
                self._read_injection.hits.append((self.env.now(), ident, address, length))
                self.env.log.info("cycle %d: read response %d injected on ring %d, "
                                  "address %#x", self.env.now(), self._read_injection.resp,
                                  ident, address)
            return ar

        async def r_send_tap(r):
            injection = self._read_injection
            if injection is not None:
                resp = injection.resp
                if injection.beats is not None:
                    resp = injection.beats[min(self.r_in_burst, len(injection.beats) - 1)]
                r.rresp = AxiResp(resp)
            self.r_in_burst = 0 if int(r.rlast) else self.r_in_burst + 1
            if int(r.rlast):
                self.r_bursts.append((self.env.now(), int(r.rid), int(r.rresp)))
                self._read_injection = None
            await r_send(r)

        write_if.aw_channel.recv = aw_tap
        write_if.w_channel.recv = w_tap
        write_if.b_channel.send = b_send_tap
        read_if.ar_channel.recv = ar_tap
        read_if.r_channel.send = r_send_tap

    def _match(self, phase, ring, address):
        for injection in self.injections:
            if injection.span is not None and not \
                    injection.span[0] <= address < injection.span[1]:
                continue
            if injection.phase == phase and injection.ring == ring and not injection.hits:
                if injection.skip:
                    injection.skip -= 1
                    return None
                return injection
        return None

    def inject(self, phase, ring, resp, skip=0, land=False, span=None, beats=None):
        injection = Injection(phase=phase, ring=ring, resp=resp, skip=skip, land=land,
                              span=span, beats=beats)
        self.injections.append(injection)
        return injection

    def backpressure(self, rng, probability):
        """Random pauses on every channel; zero removes them."""
        channels = (self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                    self.ram.write_if.b_channel, self.ram.read_if.ar_channel,
                    self.ram.read_if.r_channel)
        for channel in channels:
            if probability > 0:
                channel.set_pause_generator(pause_pattern(random.Random(rng.random()),
                                                          probability))
            else:
                channel.clear_pause_generator()

    def on_reset(self):
        """Transfers in flight at a reset are abandoned with the subordinate."""
        self.reset_marks.append((len(self.aw_log), len(self.b_log), len(self.ar_log),
                                 len(self.r_bursts)))
        self._write_injection = None
        self._read_injection = None
        self.w_in_burst = 0
        self.r_in_burst = 0

    def responses_consumed(self):
        """Texts for bursts without a delivered response since the last reset."""
        aw0, b0, ar0, r0 = self.reset_marks[-1] if self.reset_marks else (0, 0, 0, 0)
        texts = []
        writes, answers = len(self.aw_log) - aw0, len(self.b_log) - b0
        reads, read_answers = len(self.ar_log) - ar0, len(self.r_bursts) - r0
        if writes != answers:
            texts.append(f"{writes} write bursts, {answers} write responses")
        if reads != read_answers:
            texts.append(f"{reads} read bursts, {read_answers} read responses")
        if not self.ram.write_if.b_channel.idle():
            texts.append("write responses still waiting for bready")
        if not self.ram.read_if.r_channel.idle():
            texts.append("read data still waiting for rready")
        pending = int(self.env.dut.lat_pending.value)
        if pending:
            texts.append(f"{pending} read beats or write responses still in the delay line")
        return texts

    def latency(self, read, write):
        """Cycles from a read address to its data and from a last write beat to its response."""
        self.env.dut.read_latency.value = read
        self.env.dut.write_latency.value = write

    # -------------------------------------------------------------------------
    def read_word(self, address):
        return int.from_bytes(self.ram.read(address, 8), "little")

    def write_word(self, address, value):
        self.ram.write(address, int(value).to_bytes(8, "little"))

    def fill(self, address, length):
        self.ram.write(address, bytes([FILL_BYTE]) * length)


# =============================================================================
# Ring software
# =============================================================================

@dataclass
class Landed:
    """One descriptor the DMA returned."""
    index:  int
    status: Status
    beats:  list
    cycle:  int


class RingSoftware:
    """Driver of one descriptor ring, as host software would run it."""

    def __init__(self, env, ring, base, size, buffers, handback=True):
        self.env = env
        self.ring = ring
        self.base = base
        self.size = size
        self.buffers = buffers            # per descriptor: (address, length)
        self.handback = handback
        self.head = 0                     # next descriptor software expects back
        self.tail = 0
        self.landed = []
        self.word0_high = 0               # reserved half of word 0, ignored by the DMA
        self.pending = 0
        self.arm_marks = {}
        self.on_landed = None
        self.poll_lock = Lock()
        self.regs = ((REG_REC_BASE, REG_REC_SIZE, REG_REC_HEAD, REG_REC_TAIL)
                     if ring == RING_REC else
                     (REG_EXP_BASE, REG_EXP_SIZE, REG_EXP_HEAD, REG_EXP_TAIL))

    @property
    def memory(self):
        return self.env.memory

    def descriptor(self, index):
        # a ring that runs past the top continues at the bottom
        return (self.base + 16 * index) % ADDR_SPAN

    def holds(self, address):
        """True for an address inside the ring's descriptors."""
        return (address - self.base) % ADDR_SPAN < 16 * self.size

    def arm(self, index):
        """Write the descriptor and fill its buffer with the marker byte."""
        address, length = self.buffers[index]
        self.arm_marks[index] = len(self.memory.aw_log)
        self.memory.write_word(self.descriptor(index), address | self.word0_high << 32)
        self.memory.write_word(self.descriptor(index) + 8, length)
        self.memory.fill(address & ~7, length + 8)

    async def program(self, give):
        """Set up the ring registers and hand over the first descriptors."""
        for index in range(self.size):
            self.arm(index)
        base_reg, size_reg, _, _ = self.regs
        await self.env.write(base_reg, self.base)
        await self.env.write(size_reg, self.size)
        self.head = 0
        self.tail = 0
        self.pending = 0
        await self.give(give)

    def owned(self):
        return (self.tail - self.head) % self.size

    async def give(self, count):
        """Hand up to count more descriptors to the DMA.

        A done status can be in memory before the write-back response has
        advanced HEAD, so the room is taken from HEAD, not from the status
        words seen.
        """
        dma_head = await self.head_register()
        room = min(self.size - 1 - (self.tail - dma_head) % self.size,
                   (self.head - 1 - self.tail) % self.size)
        count = min(count, room)
        if count <= 0:
            return
        self.tail = (self.tail + count) % self.size
        self.pending = max(0, self.pending - count)
        await self.env.write(self.regs[3], self.tail)

    async def poll(self):
        """Take every descriptor that HEAD has passed since the last poll.

        A status word can land before its write response, and a failed
        write-back can land as well, so a done bit alone returns nothing.
        """
        # the test and the polling task both poll, and a HEAD read older than
        # the last poll would walk past HEAD
        async with self.poll_lock:
            dma_head = await self.head_register()
            return self._take_until(dma_head)

    def _take_until(self, dma_head):
        taken = []
        while self.head != dma_head and self.head != self.tail:
            word = self.memory.read_word(self.descriptor(self.head) + 8)
            if not word >> 63:
                self.env.sb.error(f"ring {self.ring} descriptor {self.head}: HEAD {dma_head} "
                                  f"passed it, word 1 {word:#x} without the done bit")
            taken.append(self._take(self.head, word))
            self.head = (self.head + 1) % self.size
        return taken

    def _take(self, index, word):
        status = decode_status(word)
        address, length = self.buffers[index]
        beats = [] if status.short else [
            self.memory.read_word((address & ~7) + 8 * n) for n in range(status.beats)]
        landed = Landed(index=index, status=status, beats=beats, cycle=self.env.now())
        self.landed.append(landed)
        self.env.log.info("cycle %d: ring %d descriptor %d returned: column %d seq %d, "
                          "%d beats%s", landed.cycle, self.ring, index, status.column,
                          status.sequence, status.beats, ", short" if status.short else "")
        self.env.check_landed(self, landed, address, length)
        if self.on_landed is not None:
            self.on_landed(self, landed)
        self.arm(index)
        return landed

    async def head_register(self):
        value, resp = await self.env.read_resp(self.regs[2])

        # a poll read flushed by a reset sees no progress
        if resp is None:
            return self.head
        self.env.check(resp == RESP_OKAY, f"HEAD read of ring {self.ring}: response {resp}")
        return value


# =============================================================================
# Environment
# =============================================================================

class HostEnv(TopEnv):
    """Sensor environment with the APB and stream agents replaced by the DMA."""

    def __init__(self, dut, seed=1, backpressure=0.3):
        # the sensor environment's constructor builds APB and stream agents,
        # so its attributes are set here instead
        self.dut = dut
        self.num_ch = int(os.environ.get("BK_NUM_CH", "8"))
        self.eng_ch = self.num_ch // 2
        self.lanes = self.num_ch + 1
        self.rng = random.Random(seed)
        self.log = dut._log

        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.axil.write_if.log.setLevel("WARNING")
        self.axil.read_if.log.setLevel("WARNING")

        self.h = {name: getattr(dut, name) for name in (
            "rst_n", "laser_trig", "column", "mon_active", "mon_seq_shot_start",
            "mon_seq_shot", "mon_col_done", "mon_col_info", "mon_col_boundary",
            "mon_ing_shot_start", "mon_offer_valid", "mon_offer", "mon_upd_valid",
            "mon_upd", "mon_tr_valid", "mon_tr", "mon_rd_fire", "mon_rd_beat",
            "mon_rec_valid", "mon_rec_kind", "mon_rec_data",
            "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
            "apb_pstrb", "stim_events", "stim_count", "force_valid", "force_time",
            "reset_request", "cycle_count_r") + PLAN_TAPS}
        self._log_setup()

        from bk_model.config import SHADOW_RESET
        from bk_top_scoreboard import Scoreboard
        self.cycle = 0
        self.source = None
        self.sb = Scoreboard(self)
        self.frames = []
        self.frame_end_cycles = []
        self.errors = self.sb.errors
        self.misses = []
        self._reset_state()
        self.shadow = dict(SHADOW_RESET)
        self.current_regs = dict(SHADOW_RESET)
        self.live = dict(LIVE_RESET)
        self.commit_pending = False
        self.running = False
        self.watchdog_limit = None
        self.runs = []
        self.irq_cleared = 0
        self.weights = {}

        self.memory = HostMemory(self)
        self.memory.backpressure(self.rng, backpressure)
        self.rings = {}
        self.sequence_seen = []
        self.exports = {}                 # (sequence, channel) -> beats
        self.export_order = []
        self.polling = False
        self.polling_paused = False       # set while a test drives the register bus itself

        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._reset_watch())

    async def wait_reset_done(self):
        """Wait for the power-on reset to end; rst_n is unknown before the first edge."""
        await RisingEdge(self.dut.clk)
        while str(self.dut.rst_n.value) != "1":
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    # =========================================================================
    # Register access
    # =========================================================================

    async def write(self, address, data, strobe=-1, error=False):
        mask = 0xF if strobe == -1 else strobe
        watch = None
        if address == REG_CTRL:
            watch = cocotb.start_soon(self._watch_ctrl(data, mask))
        if strobe not in (-1, 0xF):
            resp = await self.write_direct(address, data, strobe)
        else:
            result = await self.axil.write(address, int(data).to_bytes(4, "little"))
            resp = int(result.resp)
        want = RESP_SLVERR if error else RESP_OKAY
        self.check(resp == want, f"write {address:#05x}: response {resp}, expected {want}")
        if address >= REG_DMA_CTRL:
            self.log.info("cycle %d: wrote %#05x = %#x", self.now(), address, data)
        if watch is not None:
            if await watch is None:
                self.sb.error(f"CTRL write of {data:#x} answered without being performed")
        elif resp == RESP_OKAY and address < REG_DMA_CTRL:
            self._on_apb_write(address, data, mask)
        self.drain()
        return resp

    async def _watch_ctrl(self, data, mask, limit=200):
        """Hand a CTRL write to the model in the cycle the register file performs it.

        The write is performed once its address and data are held, no write
        is in flight, no write response waits and no read is performed in that
        cycle, because a read goes first. Its response rises two cycles later.
        The commit it sets is pending from the next cycle, as on the APB bus.
        Returns the cycle, -1 when a reset abandons the write and None when it
        is not performed within the limit.
        """
        dut = self.dut
        aw_held = w_held = read_held = None
        read_flight = write_flight = False
        ours = False
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                if ours:
                    return -1
                aw_held = None
                read_flight = write_flight = False
                continue
            if aw_held is None:
                aw_held = not dut.dut_awready.value
                w_held = not dut.dut_wready.value
                read_held = not dut.dut_arready.value

            read_now = read_held and not read_flight and not dut.dut_rvalid.value
            write_now = aw_held and w_held and not write_flight and not dut.dut_bvalid.value \
                and not read_now
            if write_now:
                aw_held = w_held = False
                if ours:
                    cycle = self.now()
                    self.sample()
                    self.cycle = cycle
                    self._on_apb_write(REG_CTRL, data, mask)
                    await FallingEdge(dut.clk)
                    self.check(not dut.dut_bvalid.value,
                               f"CTRL write performed in cycle {cycle} with a response "
                               "in the next cycle")
                    await FallingEdge(dut.clk)
                    self.check(bool(dut.dut_bvalid.value),
                               f"CTRL write performed in cycle {cycle} without a response "
                               "two cycles later")
                    return cycle

            read_flight = read_now
            write_flight = write_now
            if read_now:
                read_held = False
            if dut.dut_arvalid.value and dut.dut_arready.value:
                read_held = True
            if dut.dut_awvalid.value and dut.dut_awready.value:
                aw_held = True
                ours = ours or dut.dut_awaddr.value.to_unsigned() == REG_CTRL
            if dut.dut_wvalid.value and dut.dut_wready.value:
                w_held = True
        return None

    async def read(self, address, error=False):
        value, resp = await self.read_resp(address)
        want = RESP_SLVERR if error else RESP_OKAY
        self.check(resp == want, f"read {address:#05x}: response {resp}, expected {want}")
        return value

    async def read_resp(self, address):
        result = await self.axil.read(address, 4)
        self.drain()

        # the AXI4-Lite master drops a read in flight at a reset
        if result is None:
            return None, None
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def read_status(self):
        """STATUS and the cycle it sampled, which is the cycle the slave performs the read in."""
        performed = cocotb.start_soon(self._watch_read(REG_STATUS))
        value = await self.read(REG_STATUS)
        sampled = await performed
        if sampled is None:
            self.sb.error(f"STATUS read answered at cycle {self.now()} without being "
                          "performed")
            sampled = self.now()
        return value, sampled

    async def _watch_read(self, address, limit=200):
        """Cycle in which the slave performs the next read of an address taken from now.

        A read is performed once its address is held, with no read in flight
        and no read response waiting, and the one performed before it may be
        another agent's.
        """
        dut = self.dut
        held = None
        ours = False
        flight = False
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                return None
            if held is None:
                held = not dut.dut_arready.value
            performed = held and not flight and not dut.dut_rvalid.value
            if performed and ours:
                return self.now()
            flight = performed
            if performed:
                held = False
            if dut.dut_arvalid.value and dut.dut_arready.value:
                held = True
                ours = dut.dut_araddr.value.to_unsigned() == address
        return None

    async def write_direct(self, address, data, strobe=0xF, data_delay=0):
        """Write on the directly driven bus; the data may follow the address.

        Handshakes are judged in the middle of the cycle, from the values the
        design samples at the next edge, and the drive changes after that edge.
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.drv_select.value = 1
        dut.drv_awaddr.value = address
        dut.drv_wdata.value = data
        dut.drv_wstrb.value = strobe
        dut.drv_awvalid.value = 1
        dut.drv_wvalid.value = int(data_delay == 0)
        dut.drv_bready.value = 1
        # cocotb applies a write later in the time step, so the drive state is
        # kept here rather than read back from the signals
        aw_done = w_done = False
        w_valid = data_delay == 0
        resp = -1
        for waited in range(200):
            aw_fire = not aw_done and dut.dut_awready.value
            w_fire = not w_done and w_valid and dut.dut_wready.value
            b_fire = bool(dut.dut_bvalid.value)
            resp = int(dut.dut_bresp.value)
            await RisingEdge(dut.clk)
            aw_done = aw_done or bool(aw_fire)
            w_done = w_done or bool(w_fire)
            dut.drv_awvalid.value = int(not aw_done)
            w_valid = not w_done and waited + 1 >= data_delay
            dut.drv_wvalid.value = int(w_valid)
            if b_fire:
                break
            await FallingEdge(dut.clk)
        else:
            self.sb.error(f"direct write {address:#05x}: no response in 200 cycles")
            resp = -1
        dut.drv_awvalid.value = 0
        dut.drv_wvalid.value = 0
        await FallingEdge(dut.clk)
        dut.drv_select.value = 0
        return resp

    # =========================================================================
    # Agents of the sensor environment that have no meaning here
    # =========================================================================

    def set_backpressure(self, probability):
        self.memory.backpressure(self.rng, probability)

    def stall(self, on):
        raise NotImplementedError("the host variant stalls through its descriptor rings")

    # =========================================================================
    # DMA
    # =========================================================================

    def add_ring(self, ring, base, size, buffers, handback=True):
        software = RingSoftware(self, ring, base, size, buffers, handback)
        if ring == RING_REC:
            software.on_landed = self._record_landed
        else:
            software.on_landed = self._export_landed
        self.rings[ring] = software
        return software

    async def start_dma(self, rec_give=None, exp_give=None, mask=0):
        """Program both rings, the export mask and the run bits."""
        run = 0
        for ring, give in ((RING_REC, rec_give), (RING_EXP, exp_give)):
            software = self.rings.get(ring)
            if software is None:
                continue
            await software.program(software.size - 1 if give is None else give)
            run |= 1 << (CTRL_REC_RUN if ring == RING_REC else CTRL_EXP_RUN)
        await self.write(REG_EXP_MASK, mask)
        await self.write(REG_DMA_IRQ_EN, 0x77)
        await self.write(REG_DMA_CTRL, run)
        self.dma_run = run
        if not self.polling:
            self.polling = True
            cocotb.start_soon(self._poll_rings())

    async def _poll_rings(self):
        while True:
            await self.clocks(32)
            if self.polling_paused:
                continue
            for software in list(self.rings.values()):
                software.pending += len(await software.poll())
                if software.pending and software.handback:
                    await software.give(software.pending)

    def classify_write(self, ident, address, length):
        software = self.rings.get(ident)
        if software is not None and length == 0 and address % 16 == 8 and \
                software.holds(address):
            return ERR_WBACK
        return ERR_DATA

    def _record_landed(self, software, landed):
        status = landed.status
        if status.short:
            return
        self.sequence_seen.append(status.sequence)
        self.frames.append(landed.beats)
        self.sb.on_frame(landed.beats)

    def _export_landed(self, software, landed):
        if landed.status.short:
            return
        key = (landed.status.sequence, landed.status.channel)
        if key in self.exports:
            self.sb.error(f"export of column {key[0]} channel {key[1]} landed twice")
        self.exports[key] = landed.beats
        self.export_order.append(key)

    def check_landed(self, software, landed, address, length):
        """Status word, buffer bounds and descriptor word 0 of a returned descriptor."""
        status = landed.status
        name = "record" if software.ring == RING_REC else "export"
        where = f"{name} descriptor {landed.index}"
        self.check(status.kind == software.ring, f"{where}: kind {status.kind}")
        self.check(status.reserved == 0, f"{where}: reserved bits {status.reserved:#x}")
        word0 = self.memory.read_word(software.descriptor(landed.index))
        self.check(word0 == address | software.word0_high << 32,
                   f"{where}: word 0 changed to {word0:#x}")
        address &= ~7
        capacity = (length & ~7) // 8
        if software.ring == RING_REC:
            self.check(status.channel == 0, f"{where}: channel {status.channel}")
        if status.short:
            first = self.memory.ram.read(address, 8)
            self.check(first == bytes([FILL_BYTE]) * 8,
                       f"{where}: short buffer written ({first.hex()})")
            return
        self.check(status.beats <= capacity, f"{where}: {status.beats} beats in "
                   f"a buffer of {capacity}")
        after = self.memory.ram.read(address + 8 * status.beats, 8)
        self.check(after == bytes([FILL_BYTE]) * 8,
                   f"{where}: bytes after beat {status.beats} written ({after.hex()})")
        if software.ring == RING_REC and landed.beats:
            header = landed.beats[0]
            count, sequence, column = header >> 48 & 0xFF, header >> 32 & 0xFFFF, \
                header >> 56 & 0x3F
            self.check(header >> 62 == 2, f"{where}: first beat is not a header")
            self.check(status.beats == count + 1,
                       f"{where}: status {status.beats} beats, header count {count}")
            self.check(status.sequence == sequence and status.column == column,
                       f"{where}: status column {status.column} seq {status.sequence}, "
                       f"header column {column} seq {sequence}")
        if software.ring == RING_EXP:
            self.check(status.beats == EXP_BEATS, f"{where}: {status.beats} beats")
        self.check_bursts(software, landed, address, where)

    def check_bursts(self, software, landed, address, where):
        """Data bursts of a descriptor split at 16 beats and at 4 KB pages."""
        start = address & ~7
        want = []
        position, left = start, landed.status.beats
        while left:
            beats = min(16, left, (PAGE_BYTES - position % PAGE_BYTES) // 8)
            want.append((position, beats - 1))
            position += 8 * beats
            left -= beats
        mark = software.arm_marks.get(landed.index, 0)
        seen = [(entry[2], entry[3]) for entry in self.memory.aw_log[mark:]
                if entry[1] == software.ring and entry[4] == ERR_DATA
                and start <= entry[2] < start + 8 * landed.status.beats]
        self.check(seen == want, f"{where}: data bursts (address, len) {seen[:6]}, "
                   f"expected {want[:6]}")
        status_writes = [entry for entry in self.memory.aw_log[mark:]
                         if entry[1] == software.ring and entry[4] == ERR_WBACK
                         and entry[2] == software.descriptor(landed.index) + 8]
        self.check(len(status_writes) == 1, f"{where}: {len(status_writes)} status "
                   f"write-backs")

    # =========================================================================
    # Checks at the end
    # =========================================================================

    def check_order(self):
        """Record descriptors land in column order."""
        seen = self.sequence_seen
        self.check(all(a < b for a, b in zip(seen, seen[1:])),
                   f"record ring sequence not increasing: {seen}")

    def check_exports(self):
        """Every landed export against the model's histograms of its column."""
        compared = 0
        for (sequence, ch), beats in self.exports.items():
            result = self.sb.results.get(sequence)
            if result is None:
                self.sb.error(f"export of column {sequence} ch {ch}: column not checked")
                continue
            want = export_beats(ch, result.model.hist)
            if beats != want:
                index = next((n for n, (a, b) in enumerate(zip(beats, want)) if a != b),
                             min(len(beats), len(want)))
                seen = decode_export(beats[index]) if index < len(beats) else None
                model = decode_export(want[index]) if index < len(want) else None
                self.sb.error(f"export of column {sequence} ch {ch}: beat {index} "
                              f"landed {seen}, model {model}")
            compared += 1
        return compared

    async def check_rules(self):
        """Sticky bus-rule bits of the testbench."""
        failed = int(self.dut.rule_fail_r.value)
        cycles = int(self.dut.rule_cycle_r.value)
        for rule, name in RULE_NAMES.items():
            if failed >> rule & 1:
                cycle = cycles >> (32 * rule) & 0xFFFFFFFF
                self.sb.error(f"bus rule broken: {name}, first at cycle {cycle}")

    async def finish_host(self):
        self.check_order()
        for text in self.memory.responses_consumed():
            self.sb.error(f"AXI4: {text}")
        await self.check_rules()
        await self.check_overruns()
        self.finish()

    # =========================================================================
    # Reset
    # =========================================================================

    async def _reset_watch(self):
        was_low = True
        while True:
            await RisingEdge(self.dut.clk)
            low = not self.dut.rst_n.value
            if low and not was_low:
                self.memory.on_reset()
                for software in self.rings.values():
                    software.head = software.tail = 0
            was_low = low

