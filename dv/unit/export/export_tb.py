# =============================================================================
# export_tb.py : export path tests under memory latency
# =============================================================================

import json
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.simtime import get_sim_time
from cocotbext.axi import AxiBus, AxiRam

from bk_model.records import Echo, Header, encode_echo, encode_header

# =============================================================================
# Settings
# =============================================================================

NUM_CH       = int(os.environ.get("BK_NUM_CH", "32"))
LATENCY      = int(os.environ.get("BK_LATENCY", "64"))
READ_LATENCY = int(os.environ.get("BK_READ_LATENCY", LATENCY))
RESP_LATENCY = int(os.environ.get("BK_RESP_LATENCY", LATENCY))
KEEPS_UP     = os.environ.get("BK_KEEPS_UP") == "1"

EXP_BEATS    = 416
ENTRY_PAIRS  = 16
SEG_BINS     = 2
KIND_COARSE  = 1

RING_BASE    = 0x0001_0000
BUF_BASE     = 0x0010_0000
BUF_STRIDE   = 0x2000
RING_SIZE    = 128
FILL_BYTE    = 0xA5

COLUMNS      = int(os.environ.get("BK_COLUMNS", "2"))
PERIOD       = 18816              # shortest period at 32 channels
SEQ_BASE     = 0x1230
SEED         = 0x5EED_1234
MASK32       = 0xFFFF_FFFF

REG_DMA_CTRL   = 0x300
REG_DMA_STATUS = 0x304
REG_REC_DROPS  = 0x314
REG_EXP_DROPS  = 0x318
REG_EXP_MASK   = 0x31C
REG_REC_BASE   = 0x320
REG_REC_SIZE   = 0x324
REG_REC_HEAD   = 0x328
REG_REC_TAIL   = 0x32C
REG_EXP_BASE   = 0x330
REG_EXP_SIZE   = 0x334
REG_EXP_TAIL   = 0x33C
REG_REC_DESCS  = 0x340
REG_EXP_DESCS  = 0x344
CTRL_REC_RUN   = 1 << 0
CTRL_EXP_RUN   = 1 << 1
STATUS_HALTED  = 1 << 9           # EXP_HALTED
REC_HALTED     = 1 << 1

# record ring beside the export ring, one buffer too short
REC_RING_BASE  = 0x0000_8000
REC_BUF_BASE   = 0x0800_0000
REC_RING_SIZE  = 16
REC_OWNED      = REC_RING_SIZE - 1
REC_COLUMNS    = REC_OWNED + 2
REC_BUF_BYTES  = 1032
REC_SHORT      = 3


# =============================================================================
# Expected beats
# =============================================================================

def mix(value):
    """32-bit integer hash of the player."""
    x = value & MASK32
    x ^= x >> 16
    x = (x * 0x7FEB352D) & MASK32
    x ^= x >> 15
    x = (x * 0x846CA68B) & MASK32
    x ^= x >> 16
    return x


def coarse_position(index):
    if index < ENTRY_PAIRS:
        return 0, index
    if index < 2 * ENTRY_PAIRS:
        return 1, index - ENTRY_PAIRS
    return SEG_BINS, index - 2 * ENTRY_PAIRS


def expected_export(seed, column, ch):
    """Export beats of one coarse job as the player sends it."""
    beats = []
    for index in range(EXP_BEATS):
        segment, pair = coarse_position(index)
        key = seed ^ ((column & 0xFF) << 24 | ch << 19 | segment << 17 | pair << 8
                      | KIND_COARSE)
        first = mix(key)
        second = mix(first)
        trunc_even, trunc_odd = first & 0xFFF, first >> 12 & 0xFFF
        hist_even = second & 0xFFF if segment == SEG_BINS else 0
        hist_odd = second >> 12 & 0xFFF if segment == SEG_BINS else 0
        beats.append(ch << 59 | segment << 57 | pair << 48 | trunc_odd << 36
                     | trunc_even << 24 | hist_odd << 12 | hist_even)
    return beats


def column_address(column):
    return (column * 5 + 3) & 0x3F


def buffer_address(index):
    # offsets move the 4 KB boundary through the bursts
    return BUF_BASE + BUF_STRIDE * index + (0x40 + 0x48 * index) % 0x1000


# =============================================================================
# Environment
# =============================================================================

class ExportEnv:
    def __init__(self, dut, latency, write_latency=None):
        self.dut = dut
        self.latency = latency
        self.write_latency = latency if write_latency is None else write_latency
        self.errors = []
        self.period_ps = None
        self.measured = {"read": None, "write": None}
        self.ram = AxiRam(AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=1 << 32)
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")

    def check(self, condition, text):
        if not condition:
            self.errors.append(text)
            self.dut._log.error(text)

    def word(self, address):
        return int.from_bytes(self.ram.read(address, 8), "little")

    async def clocks(self, count):
        """About count cycles, ending on a falling edge."""
        clk = self.dut.clk
        await FallingEdge(clk)
        if self.period_ps is None:
            start = get_sim_time("ps")
            await FallingEdge(clk)
            self.period_ps = round(get_sim_time("ps") - start)
        if count > 2:
            await Timer((count - 2) * self.period_ps + self.period_ps // 2, "ps")
        await FallingEdge(clk)

    async def _edges(self):
        """Cycles from the first read address to its data and from the first last beat to its response.

        The process also keeps the clock trigger primed. Without it the
        memory model, which sleeps until a valid rises, missed one-cycle
        address beats.
        """
        dut = self.dut
        cycle = 0
        read_start = write_start = None
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if None in self.measured.values():
                if read_start is None and dut.mst_arvalid.value and dut.axi_arready.value:
                    read_start = cycle
                if self.measured["read"] is None and read_start is not None \
                        and dut.lat_rvalid.value and dut.mst_rready.value:
                    self.measured["read"] = cycle - read_start
                if write_start is None and dut.mst_wvalid.value and dut.mst_wlast.value \
                        and dut.axi_wready.value:
                    write_start = cycle
                if self.measured["write"] is None and write_start is not None \
                        and dut.lat_bvalid.value and dut.mst_bready.value:
                    self.measured["write"] = cycle - write_start

    async def write_reg(self, address, value):
        """One write on the register bus, held for one rising edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.reg_addr.value = address
        dut.reg_wdata.value = value
        dut.reg_write.value = 1
        dut.reg_req.value = 1
        await FallingEdge(dut.clk)
        dut.reg_req.value = 0
        dut.reg_write.value = 0
        # the error of the address comes from a flop in the next cycle
        await Timer(self.period_ps // 4, "ps")
        error = int(dut.reg_err.value)
        self.check(not error, f"register {address:#05x}: error response to a write")

    async def read_reg(self, address):
        """One read on the register bus; data and error are valid in the next cycle."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.reg_addr.value = address
        dut.reg_write.value = 0
        dut.reg_req.value = 1
        await FallingEdge(dut.clk)
        dut.reg_req.value = 0
        await Timer(self.period_ps // 4, "ps")
        value = int(dut.reg_rdata.value)
        error = int(dut.reg_err.value)
        self.check(not error, f"register {address:#05x}: error response")
        return value

    async def start(self):
        dut = self.dut
        cocotb.start_soon(self._edges())
        dut.read_latency.value = self.latency
        dut.write_latency.value = self.write_latency
        # rst_n is unknown before the first edge
        await RisingEdge(dut.clk)
        while str(dut.rst_n.value) != "1":
            await RisingEdge(dut.clk)
        await self.clocks(2)
        for index in range(RING_SIZE):
            address = buffer_address(index)
            self.ram.write(RING_BASE + 16 * index, address.to_bytes(8, "little"))
            self.ram.write(RING_BASE + 16 * index + 8, (EXP_BEATS * 8).to_bytes(8, "little"))
            self.ram.write(address, bytes([FILL_BYTE]) * (EXP_BEATS * 8 + 8))
        await self.write_reg(REG_EXP_BASE, RING_BASE)
        await self.write_reg(REG_EXP_SIZE, RING_SIZE)
        await self.write_reg(REG_EXP_TAIL, RING_SIZE - 1)
        await self.write_reg(REG_EXP_MASK, (1 << NUM_CH) - 1)
        mask = await self.read_reg(REG_EXP_MASK)
        self.check(mask == (1 << NUM_CH) - 1, f"EXP_MASK reads {mask:#x}")
        await self.write_reg(REG_DMA_CTRL, CTRL_EXP_RUN)
        dut.play_seed.value = SEED
        dut.play_columns.value = COLUMNS
        dut.play_period.value = PERIOD
        dut.play_seq_base.value = SEQ_BASE
        await self.clocks(4)
        dut.play_start.value = 1

    async def wait_drained(self):
        """Until the player is done and the ring idle with its last responses in."""
        dut = self.dut
        limit = COLUMNS * PERIOD + 20 * PERIOD
        waited = 0
        quiet = 0
        while quiet < 4:
            await self.clocks(256)
            waited += 256
            idle = (int(dut.play_done_r.value) and not int(dut.ring_busy.value)
                    and not int(dut.src_valid.value) and not int(dut.lat_pending.value))
            quiet = quiet + 1 if idle else 0
            if waited > limit:
                self.check(False, f"export path busy {waited} cycles after the start")
                return

    async def counters(self):
        dut = self.dut
        counts = {name: int(getattr(dut, name).value) for name in (
            "refused_count_r", "done_count_r", "err_count_r", "coarse_jobs_r", "advanced_r",
            "bus_fault_r")}
        counts["EXP_DROPS"] = await self.read_reg(REG_EXP_DROPS)
        counts["EXP_DESCS"] = await self.read_reg(REG_EXP_DESCS)
        counts["DMA_STATUS"] = await self.read_reg(REG_DMA_STATUS)
        return counts

    def check_landed(self):
        """Every returned descriptor against the player's beats; the keys returned."""
        landed = []
        count = int(self.dut.advanced_r.value)
        for index in range(count):
            descriptor = RING_BASE + 16 * index
            address = buffer_address(index)
            status = self.word(descriptor + 8)
            where = f"descriptor {index}"
            channel, column_field = status >> 40 & 0x1F, status >> 32 & 0x3F
            column = (status >> 16 & 0xFFFF) - SEQ_BASE
            self.check(status >> 61 == 0b101 and status & 0xFFFF == EXP_BEATS
                       and (status >> 45 & 0xFFFF) == 0 and (status >> 38 & 3) == 0,
                       f"{where}: status {status:#018x}")
            self.check(0 <= column < COLUMNS and column_field == column_address(column),
                       f"{where}: column {column}, address {column_field}")
            self.check(self.word(descriptor) == address, f"{where}: word 0 changed")
            if not 0 <= column < COLUMNS:
                continue
            seen = [self.word(address + 8 * n) for n in range(EXP_BEATS)]
            want = expected_export(SEED, column, channel)
            if seen != want:
                first = next(n for n in range(EXP_BEATS) if seen[n] != want[n])
                self.check(False, f"{where}: column {column} channel {channel}, beat {first} "
                           f"is {seen[first]:#018x}, expected {want[first]:#018x}")
            after = self.ram.read(address + 8 * EXP_BEATS, 8)
            self.check(after == bytes([FILL_BYTE]) * 8, f"{where}: written past its beats")
            landed.append((column, channel))
        for index in range(count, RING_SIZE):
            status = self.word(RING_BASE + 16 * index + 8)
            self.check(status == EXP_BEATS * 8, f"descriptor {index} not returned but word 1 "
                       f"is {status:#x}")
        return landed

    def fail_on_errors(self):
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} check(s) failed:\n{shown}")


# =============================================================================
# Record ring
# =============================================================================

def record_columns(rng):
    """Header and echo beats of each column, 0 to 128 echoes."""
    columns = []
    for index in range(REC_COLUMNS):
        count = rng.choice([0, 1, 4, 33, 128, rng.randrange(129)])
        if index == REC_SHORT:
            count = max(count, 4)
        header = Header(column=rng.randrange(64), count=count, sequence=0x4400 + index,
                        overrun=rng.random() < 0.3, no_ref=rng.random() < 0.3)
        echoes = [encode_echo(Echo(channel=n // 4 % NUM_CH, index=n % 4,
                                   range=rng.randrange(1 << 19),
                                   intensity=rng.randrange(1 << 16),
                                   confidence=rng.randrange(256)))
                  for n in range(count)]
        columns.append((header, [encode_header(header)] + echoes))
    return columns


def record_buffer(index):
    return REC_BUF_BASE + 0x1000 * index + (0xFF8 - 0x40 * index) % 0x1000


async def start_records(env):
    """Descriptors of the record ring, the last one kept back, and REC_RUN."""
    for index in range(REC_RING_SIZE):
        address = record_buffer(index)
        length = 8 if index == REC_SHORT else REC_BUF_BYTES
        env.ram.write(REC_RING_BASE + 16 * index, address.to_bytes(8, "little"))
        env.ram.write(REC_RING_BASE + 16 * index + 8, length.to_bytes(8, "little"))
        env.ram.write(address, bytes([FILL_BYTE]) * (REC_BUF_BYTES + 8))
    await env.write_reg(REG_REC_BASE, REC_RING_BASE)
    await env.write_reg(REG_REC_SIZE, REC_RING_SIZE)
    await env.write_reg(REG_REC_TAIL, REC_OWNED)
    await env.write_reg(REG_DMA_CTRL, CTRL_EXP_RUN | CTRL_REC_RUN)


async def send_records(dut, columns, rng):
    """Every column in order, with idle cycles between beats.

    The stream is driven here rather than by a stream source, because the
    ring's tready is combinational and must be sampled where the design
    samples it, after every write of the cycle.
    """
    beats = [(beat, n == len(column) - 1) for _, column in columns
             for n, beat in enumerate(column)]
    position = 0
    offered = False
    while position < len(beats):
        await FallingEdge(dut.clk)
        if not offered:
            if rng.random() < 0.2:
                dut.rec_tvalid.value = 0
                continue
            beat, last = beats[position]
            dut.rec_tdata.value = beat
            dut.rec_tlast.value = int(last)
            dut.rec_tvalid.value = 1
            offered = True
        await ReadOnly()
        if int(dut.rec_tready.value):
            position += 1
            offered = False
    await FallingEdge(dut.clk)
    dut.rec_tvalid.value = 0
    dut.rec_tlast.value = 0


def check_records(env, columns):
    """Each owned descriptor against its column; the columns past them dropped."""
    for index in range(REC_OWNED):
        header, beats = columns[index]
        descriptor = REC_RING_BASE + 16 * index
        address = record_buffer(index)
        where = f"record descriptor {index}"
        status = env.word(descriptor + 8)
        short = index == REC_SHORT
        want = (1 << 63 | int(short) << 62 | header.column << 32 | header.sequence << 16
                | len(beats))
        env.check(status == want, f"{where}: status {status:#018x}, expected {want:#018x}")
        env.check(env.word(descriptor) == address, f"{where}: word 0 changed")
        written = 0 if short else len(beats)
        seen = [env.word(address + 8 * n) for n in range(written)]
        env.check(seen == beats[:written], f"{where}: buffer differs from the column's beats")
        after = env.ram.read(address + 8 * written, 8)
        env.check(after == bytes([FILL_BYTE]) * 8, f"{where}: written past its beats")
    kept_back = env.word(REC_RING_BASE + 16 * REC_OWNED + 8)
    env.check(kept_back == REC_BUF_BYTES, f"descriptor {REC_OWNED} not owned but word 1 "
              f"is {kept_back:#x}")


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def export_no_drop(dut):
    """Every channel of every column exported at the given latency."""
    env = ExportEnv(dut, LATENCY)
    await env.start()
    await env.wait_drained()
    counts = await env.counters()
    landed = env.check_landed()
    jobs = COLUMNS * NUM_CH
    dut._log.info("latency %d: %s, measured %s", LATENCY, counts, env.measured)
    env.check(counts["coarse_jobs_r"] == jobs, f"{counts['coarse_jobs_r']} coarse jobs "
              f"played, {jobs} expected")
    env.check(counts["EXP_DROPS"] == 0 and counts["refused_count_r"] == 0,
              f"EXP_DROPS {counts['EXP_DROPS']}, {counts['refused_count_r']} refused at the "
              f"first beat, at a latency of {LATENCY} cycles")
    env.check(counts["err_count_r"] == 0 and not counts["DMA_STATUS"] & STATUS_HALTED,
              f"ring halted (DMA_STATUS {counts['DMA_STATUS']:#x})")
    env.check(counts["bus_fault_r"] == 0, f"bus rule broken at cycle "
              f"{int(dut.bus_fault_cycle_r.value)}")
    env.check(counts["done_count_r"] == jobs and counts["advanced_r"] == jobs
              and counts["EXP_DESCS"] == jobs,
              f"{counts['done_count_r']} exports written back, HEAD moved "
              f"{counts['advanced_r']}, EXP_DESCS {counts['EXP_DESCS']}, {jobs} expected")
    env.check(landed == sorted(landed), f"exports out of order: {landed[:8]}")
    env.check(env.measured == {"read": LATENCY, "write": LATENCY},
              f"latencies measured {env.measured}, set to {LATENCY}")
    env.fail_on_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def export_latency_point(dut):
    """One latency of the sweep: drops counted, whatever landed checked."""
    env = ExportEnv(dut, LATENCY)
    await env.start()
    await env.wait_drained()
    counts = await env.counters()
    landed = env.check_landed()
    dropped = counts["EXP_DROPS"]
    env.check(len(landed) + dropped == COLUMNS * NUM_CH,
              f"{len(landed)} exports landed and {dropped} dropped of {COLUMNS * NUM_CH}")
    env.check(counts["err_count_r"] == 0 and counts["bus_fault_r"] == 0,
              "ring halted or bus rule broken")
    with open("sweep_point.json", "w") as handle:
        json.dump({"latency": LATENCY, "landed": len(landed), "dropped": dropped}, handle)
    env.fail_on_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def export_latency_limit(dut):
    """Unequal read and response latencies each side of the rate limits."""
    env = ExportEnv(dut, READ_LATENCY, RESP_LATENCY)
    await env.start()
    await env.wait_drained()
    counts = await env.counters()
    landed = env.check_landed()
    dropped = counts["EXP_DROPS"]
    where = f"read latency {READ_LATENCY}, response latency {RESP_LATENCY}"
    dut._log.info("%s: %d landed, %d dropped", where, len(landed), dropped)
    env.check(len(landed) + dropped == COLUMNS * NUM_CH,
              f"{where}: {len(landed)} exports landed and {dropped} dropped of "
              f"{COLUMNS * NUM_CH}")
    if KEEPS_UP:
        env.check(dropped == 0, f"{where}: {dropped} exports dropped")
    env.check(counts["err_count_r"] == 0 and counts["bus_fault_r"] == 0,
              f"{where}: ring halted or bus rule broken")
    env.check(env.measured == {"read": READ_LATENCY, "write": RESP_LATENCY},
              f"latencies measured {env.measured}")
    with open("limit_point.json", "w") as handle:
        json.dump({"read": READ_LATENCY, "write": RESP_LATENCY, "landed": len(landed),
                   "dropped": dropped}, handle)
    env.fail_on_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def export_with_records(dut):
    """Columns of records land on their own ring while every channel is exported."""
    env = ExportEnv(dut, LATENCY)
    rng = random.Random(SEED)
    columns = record_columns(rng)
    await env.start()
    await start_records(env)
    await send_records(dut, columns, rng)
    await env.wait_drained()
    for _ in range(200):
        if await env.read_reg(REG_REC_HEAD) == REC_OWNED:
            break
        await env.clocks(256)

    counts = await env.counters()
    landed = env.check_landed()
    check_records(env, columns)
    jobs = COLUMNS * NUM_CH
    rec = {name: await env.read_reg(address) for name, address in (
        ("REC_HEAD", REG_REC_HEAD), ("REC_DROPS", REG_REC_DROPS), ("REC_DESCS", REG_REC_DESCS))}
    dut._log.info("records %s, exports %s", rec, counts)
    env.check(rec == {"REC_HEAD": REC_OWNED, "REC_DROPS": REC_COLUMNS - REC_OWNED + 1,
                      "REC_DESCS": REC_OWNED},
              f"record ring {rec}, expected HEAD {REC_OWNED}, "
              f"{REC_COLUMNS - REC_OWNED + 1} drops and {REC_OWNED} write-backs")
    env.check(not counts["DMA_STATUS"] & (STATUS_HALTED | REC_HALTED),
              f"a ring halted (DMA_STATUS {counts['DMA_STATUS']:#x})")
    # The columns come far faster than one a period, so an export job may be
    # refused for want of bus time. It must then be counted.
    env.check(len(landed) + counts["EXP_DROPS"] == jobs,
              f"{len(landed)} exports landed and {counts['EXP_DROPS']} dropped of {jobs}")
    env.check(counts["bus_fault_r"] == 0, f"bus rule broken at cycle "
              f"{int(dut.bus_fault_cycle_r.value)}")
    env.fail_on_errors()
