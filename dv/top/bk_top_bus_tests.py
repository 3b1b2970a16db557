# =============================================================================
# bk_top_bus_tests.py : APB4 read and write timing at the sensor-die pins
# =============================================================================

import os
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bk_model.config import (CTRL_COMMIT, ID_VALUE, REG_CNT_SEL, REG_COLUMNS,
                             REG_CTRL, REG_DITHER, REG_ID, REG_IRQ_EN,
                             REG_PASS_MIN, REG_SHOTS, REG_STATUS, REG_XT_CAL,
                             REG_XT_WDATA, REG_XT_WSEL, SHADOW_RESET,
                             commit_accepted, pass_min)
from bk_model.config import IRQ_COL_READY, IRQ_PORT_ERR, REG_IRQ_EN, REG_IRQ_RAW, REG_IRQ_STATUS
from bk_idle_polls import POLL_LIMIT, Poll, StatusPoller, idle_commit_sweep, wait_until
from bk_top_env import COUNTER_REGS, REF_LANE, ShotStim, TopEnv
from bk_top_env import PORT_ERR_LATENCY, SHOT_CYCLES
from bk_model import Context, ingress_shot, ref_shot
from bk_model.config import CAP, REG_CNT_CLEAR
from stim.photon_mc import PhotonMC, arrival_offset
from tests.cases import top_scenes as scenes

# =============================================================================
# Settings
# =============================================================================

SEED_WRITE_READ     = 201
SEED_RESET_EDGES    = 202
SEED_COUNTER_SWITCH = 203
SEED_WEIGHT_FETCH   = 204
SEED_IDLE_COMMIT    = 205
SEED_WEIGHT_PAST    = 206
SEED_PORT_ERR_AGAIN = 207
SEED_CLEAR_SWEEP    = 208
SEED_CLEAR_READ     = 209

NUM_CH          = int(os.environ.get("BK_NUM_CH", "32"))
SHOTS           = pass_min(32)
CYCLES_COLUMN   = 30000
DRAIN_CYCLES    = 80000
CLEAR_PER_CH    = 256           # init-clear cycles per channel
STATUS_STATE    = 0x7
STATE_CLEAR     = 0
STATE_IDLE      = 1
WEIGHT_MASK     = 0xFFFF
RESET_LENGTH    = 6

# read-write registers with their field bits and reset values
RW_FIELDS = {
    REG_IRQ_EN:  (0x000001FF, 0),
    REG_DITHER:  (0xFFFF0001, 0x00010000),
    REG_CNT_SEL: (0x0000003F, 0),
    REG_XT_CAL:  (0x000000FF, 16),
    REG_SHOTS:   (0x0FFF0FFF, SHADOW_RESET[REG_SHOTS]),
    REG_COLUMNS: (0x0000007F, SHADOW_RESET[REG_COLUMNS]),
    0x11C:       (0xFFFFFFFF, 0xFFFFFFFF),
    0x124:       (0xFFFFFFFF, 0x01002000),
    0x140:       (0xFFFFFFFF, 0),
    0x200:       (0xFFFF03FF, 0),
}

# addresses outside the register map of the sensor die, two of them not word aligned
UNMAPPED = (0x01C, 0x064, 0x0FC, 0x12C, 0x1FC, 0x300, 0x31C, 0xFFC, 0x019, 0x002)


# =============================================================================
# APB4 master at the pins
# =============================================================================

@dataclass
class Access:
    """One APB4 transfer and what the slave answered."""
    write:   bool
    address: int
    data:    int = 0
    strobe:  int = 0xF
    idle:    int = 0             # idle cycles before the setup phase
    setup:   int | None = None   # cycle of the setup phase
    done:    int | None = None   # cycle of the access phase with o_pready high
    rdata:   int | None = None
    error:   int | None = None
    waits:   list = field(default_factory=list)


def write(address, data, strobe=0xF, idle=0):
    return Access(True, address, data, strobe, idle)


def read(address, idle=0):
    return Access(False, address, idle=idle)


class ApbPins:
    """APB4 master that drives one phase per cycle.

    The inputs change just after the rising edge, as a registered master
    drives them, and the outputs are sampled at the falling edge, where
    they have settled for the edge that ends the cycle.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    def _drive(self, access, enable):
        h = self.env.h
        if access is None:
            for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr",
                         "apb_pwdata", "apb_pstrb"):
                h[name].value = 0
            return
        h["apb_psel"].value = 1
        h["apb_penable"].value = int(enable)
        h["apb_pwrite"].value = int(access.write)
        h["apb_paddr"].value = access.address
        h["apb_pwdata"].value = access.data if access.write else 0
        h["apb_pstrb"].value = access.strobe if access.write else 0

    async def run(self, accesses, start=None, on_cycle=None, limit=4000):
        """Run the transfers back to back and return the trace, one row a cycle.

        start is the cycle of the first setup phase. on_cycle(index) is
        called as each cycle's inputs are driven.
        """
        dut = self.dut
        h = self.env.h

        # Wait two edges first, because the agent of the environment lowers
        # its select at the edge after its last transfer.
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if start is not None:
            now = h["cycle_count_r"].value.to_unsigned()
            if now >= start:
                raise RuntimeError(f"setup cycle {start} already passed (now {now})")
            if start - now > 16:
                await self.env.clocks(start - now - 8)
            while h["cycle_count_r"].value.to_unsigned() < start - 1:
                await FallingEdge(dut.clk)

        queue = list(accesses)
        trace = []
        current = None
        phase = None
        gap = 0
        while queue or current is not None:
            await RisingEdge(dut.clk)
            if current is None:
                current = queue.pop(0)
                gap = current.idle
                phase = None
            if gap:
                gap -= 1
                self._drive(None, False)
                shown = "idle"
            elif phase in ("setup", "access"):
                self._drive(current, True)
                phase = shown = "access"
            else:
                self._drive(current, False)
                phase = shown = "setup"
            if on_cycle is not None:
                on_cycle(len(trace))

            await FallingEdge(dut.clk)
            row = {"cycle":  h["cycle_count_r"].value.to_unsigned(),
                   "rst_n":  int(h["rst_n"].value),
                   "phase":  shown,
                   "write":  current.write,
                   "pready": int(dut.apb_pready.value),
                   "prdata": dut.apb_prdata.value.to_unsigned(),
                   "pslverr": int(dut.apb_pslverr.value)}
            trace.append(row)
            if shown == "setup":
                current.setup = row["cycle"]
            elif shown == "access":
                if row["pready"]:
                    current.done = row["cycle"]
                    current.rdata = row["prdata"]
                    current.error = row["pslverr"]
                    current = None
                else:
                    current.waits.append(row["cycle"])
            if len(trace) > limit:
                raise AssertionError(f"APB transfers not done within {limit} cycles")

        await RisingEdge(dut.clk)
        self._drive(None, False)
        await FallingEdge(dut.clk)
        self.env.sample()
        return trace


# =============================================================================
# Checks of a trace
# =============================================================================

def check_no_waits(env, accesses, where):
    """Every transfer completes in the cycle after its setup phase."""
    for access in accesses:
        env.check(access.done is not None and access.done == access.setup + 1,
                  f"{where}: {describe(access)} set up in cycle {access.setup}, "
                  f"done in {access.done}, waits {access.waits}")


def check_quiet_prdata(env, trace, where):
    """PRDATA is 0 in every cycle out of reset but the last access cycle of a read."""
    for row in trace:
        reading = row["phase"] == "access" and not row["write"] and row["pready"]
        if row["rst_n"] and not reading:
            env.check(row["prdata"] == 0,
                      f"{where}: PRDATA {row['prdata']:#x} in cycle {row['cycle']} "
                      f"({row['phase']}, {'write' if row['write'] else 'read'})")


def check_reads(env, accesses, expected, where):
    """Read data and PSLVERR of every read against a value by access index."""
    for index, access in enumerate(accesses):
        if access.write or index not in expected:
            continue
        want, error = expected[index]
        env.check(access.rdata == want and access.error == error,
                  f"{where}: {describe(access)} in cycle {access.done} read "
                  f"{access.rdata:#010x} PSLVERR {access.error}, expected {want:#010x} "
                  f"PSLVERR {error}")


def check_writes(env, accesses, where, error=0):
    for access in accesses:
        if access.write:
            env.check(access.error == error,
                      f"{where}: {describe(access)} in cycle {access.done} PSLVERR "
                      f"{access.error}, expected {error}")


def describe(access):
    if access.write:
        return f"write {access.address:#05x} = {access.data:#010x}/{access.strobe:x}"
    return f"read {access.address:#05x}"


def merged(old, data, strobe, mask):
    lanes = 0
    for byte in range(4):
        if strobe >> byte & 1:
            lanes |= 0xFF << (8 * byte)
    return ((old & ~lanes) | (data & lanes)) & mask


class RegisterImage:
    """Values the read-write registers must hold, from the register tables."""

    def __init__(self):
        self.values = {address: reset for address, (_, reset) in RW_FIELDS.items()}

    def write(self, address, data, strobe=0xF):
        mask = RW_FIELDS[address][0]
        self.values[address] = merged(self.values[address], data, strobe, mask)
        return self.values[address]


# =============================================================================
# 1 Write, read and error cycles
# =============================================================================

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_apb_write_read(dut):
    """Writes followed at once by reads, read-only and unmapped addresses, cycle by cycle."""
    env = TopEnv(dut, seed=SEED_WRITE_READ, backpressure=0.0)
    env.watchdog(40000)
    # rst_n can read high before the power-on reset starts
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(4)
    pins = ApbPins(env)
    image = RegisterImage()

    # write then read of the same register, the table of section 4
    patterns = (0xA5C3965A, 0x5A3C69A5, 0xFFFFFFFF, 0x00000000)
    for pattern in patterns:
        accesses, expected = [], {}
        for address in sorted(RW_FIELDS):
            data = (pattern ^ (address * 0x01010101)) & 0xFFFFFFFF
            accesses.append(write(address, data))
            expected[len(accesses)] = (image.write(address, data), 0)
            accesses.append(read(address))
        trace = await pins.run(accesses)
        where = f"write then read, pattern {pattern:#010x}"
        check_no_waits(env, accesses, where)
        check_writes(env, accesses, where)
        check_reads(env, accesses, expected, where)
        check_quiet_prdata(env, trace, where)
        first = trace[:4]
        env.check([row["phase"] for row in first] == ["setup", "access", "setup", "access"]
                  and [row["pready"] for row in first[1::2]] == [1, 1],
                  f"{where}: first four cycles {first}")

    # one byte lane at a time, each read at once
    accesses, expected = [], {}
    for address in (REG_DITHER, REG_SHOTS, 0x200):
        for lane in range(4):
            data = 0x11223344 * (lane + 1) & 0xFFFFFFFF
            accesses.append(write(address, data, strobe=1 << lane))
            expected[len(accesses)] = (image.write(address, data, 1 << lane), 0)
            accesses.append(read(address))
    trace = await pins.run(accesses)
    check_no_waits(env, accesses, "byte lanes")
    check_reads(env, accesses, expected, "byte lanes")
    check_quiet_prdata(env, trace, "byte lanes")

    # a read takes the value before a write that follows it at once
    accesses, expected = [], {}
    for address in (REG_DITHER, REG_CNT_SEL, 0x124):
        expected[len(accesses)] = (image.values[address], 0)
        accesses.append(read(address))
        data = (image.values[address] + 0x00030001) & 0xFFFFFFFF
        accesses.append(write(address, data))
        expected[len(accesses)] = (image.write(address, data), 0)
        accesses.append(read(address))
    trace = await pins.run(accesses)
    check_no_waits(env, accesses, "read then write")
    check_reads(env, accesses, expected, "read then write")
    check_quiet_prdata(env, trace, "read then write")

    # read-only registers ignore writes without an error
    accesses = [write(REG_ID, 0x12345678), read(REG_ID),
                write(REG_PASS_MIN, 0xFFF), read(REG_PASS_MIN), read(REG_ID)]
    expected = {1: (ID_VALUE, 0), 3: (pass_min(env.num_ch), 0), 4: (ID_VALUE, 0)}
    trace = await pins.run(accesses)
    check_no_waits(env, accesses, "read-only")
    check_writes(env, accesses, "read-only")
    check_reads(env, accesses, expected, "read-only")
    check_quiet_prdata(env, trace, "read-only")

    # unmapped addresses answer PSLVERR, read 0 and keep the mapped registers
    unmapped = list(UNMAPPED)
    if env.num_ch < 32:
        unmapped.append(0x200 + 8 * env.num_ch)
    accesses, expected = [], {}
    for address in unmapped:
        accesses.append(write(address, 0xFFFFFFFF))
        expected[len(accesses)] = (0, 1)
        accesses.append(read(address))
        expected[len(accesses)] = (image.values[REG_DITHER], 0)
        accesses.append(read(REG_DITHER))
    trace = await pins.run(accesses)
    check_no_waits(env, accesses, "unmapped")
    check_writes(env, accesses, "unmapped", error=1)
    check_reads(env, accesses, expected, "unmapped")
    check_quiet_prdata(env, trace, "unmapped")
    accesses = [read(address) for address in sorted(RW_FIELDS)]
    await pins.run(accesses)
    check_reads(env, accesses, {index: (image.values[access.address], 0)
                                for index, access in enumerate(accesses)},
                "after the unmapped writes")

    # weight fetches with the sequencer idle
    await env.wait_idle(CLEAR_PER_CH * env.num_ch + 4000)
    weights = env.sb.canceller.weights
    await fetch_weight(env, pins, [(0, 3)], weights, "first fetch")
    await fetch_weight(env, pins, [(env.num_ch - 1, 15)], weights, "after a done fetch")
    await fetch_weight(env, pins, [(2, 1), (5, 9)], weights, "restarted fetch")
    if env.num_ch < 32:
        await fetch_weight(env, pins, [(31, 0)], weights, "channel past the last")

    # back to the reset values
    for address, (_, reset) in RW_FIELDS.items():
        await env.write(address, reset)
    env.finish()


async def fetch_weight(env, pins, selections, weights, where, limit=100, check_data=True):
    """XT_WSEL writes back to back, then XT_WDATA reads until the fetch is done.

    The first read is set up in the cycle after the last write and must
    show bit 31 low. Once bit 31 reads high it stays high.
    """
    accesses = [write(REG_XT_WSEL, (tap << 8) | ch) for ch, tap in selections]
    accesses += [read(REG_XT_WDATA) for _ in range(limit)]
    trace = await pins.run(accesses)
    check_no_waits(env, accesses, where)
    check_quiet_prdata(env, trace, where)
    reads = [access.rdata for access in accesses if not access.write]
    flags = [value >> 31 for value in reads]
    env.check(flags[0] == 0, f"{where}: XT_WDATA {reads[0]:#010x} in the cycle after the "
              "XT_WSEL write, bit 31 low expected")
    done = flags.index(1) if 1 in flags else None
    env.check(done is not None, f"{where}: fetch not done within {limit} reads")
    if done is None:
        return None
    env.check(all(flags[done:]), f"{where}: bit 31 fell again after the fetch, {flags}")
    ch, tap = selections[-1]
    if check_data:
        want = int(weights[ch][tap]) & WEIGHT_MASK if ch < env.num_ch else 0
        env.check(all(value & WEIGHT_MASK == want for value in reads[done:]),
                  f"{where}: channel {ch} tap {tap} reads {reads[done]:#010x}, "
                  f"weight {want:#06x} expected")
    env.log.info("%s: fetch done at read %d, XT_WDATA %#010x", where, done, reads[done])
    return reads[done]


# =============================================================================
# 2 Accesses at the end of a reset
# =============================================================================

async def reset_case(env, pins, accesses, setup_index, label):
    """A reset released so that the setup phase of accesses[0] falls where asked.

    setup_index counts from that setup phase: 0 sets it up in the last reset
    cycle, negative values earlier, 1 in the first cycle after reset.
    DITHER and CNT_SEL are written before the reset, so a value kept
    through it shows.
    Returns the trace and the index of the first cycle after reset.
    """
    await env.write(REG_DITHER, 0x5A5A0001)
    await env.write(REG_CNT_SEL, 0x15)
    h = env.h
    h["reset_request"].value = 1
    await env.clocks(RESET_LENGTH)
    lead = 4
    accesses[0].idle = lead + setup_index
    release = lead

    def on_cycle(index):
        if index == release:
            h["reset_request"].value = 0

    trace = await pins.run(accesses, on_cycle=on_cycle)
    first = release + 1
    env.check(trace[release]["rst_n"] == 0 and trace[first]["rst_n"] == 1,
              f"{label}: reset released at the wrong cycle, rst_n "
              f"{[row['rst_n'] for row in trace[:first + 2]]}")
    for row in trace[:first]:
        env.check(row["pready"] == 0, f"{label}: PREADY high in reset, cycle {row['cycle']}")
    check_quiet_prdata(env, trace, label)
    return trace, first


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_apb_reset_edges(dut):
    """Reads and writes set up in the last reset cycle, or earlier, and in the first after it."""
    env = TopEnv(dut, seed=SEED_RESET_EDGES, backpressure=0.0)
    env.watchdog(12 * (CLEAR_PER_CH * NUM_CH + 2000))
    # rst_n can read high before the power-on reset starts
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(4)
    pins = ApbPins(env)
    dither_reset = RW_FIELDS[REG_DITHER][1]
    new_value = 0x12340001

    # read set up in the last reset cycle
    accesses = [read(REG_DITHER), write(REG_DITHER, new_value), read(REG_DITHER),
                read(REG_CNT_SEL)]
    trace, first = await reset_case(env, pins, accesses, 0, "read set up in reset")
    wait = trace[first]
    env.check(wait["phase"] == "access" and wait["pready"] == 0 and wait["prdata"] == 0,
              f"read set up in reset: first cycle after reset {wait}, one wait state "
              "with PRDATA 0 expected")
    env.check(accesses[0].done == wait["cycle"] + 1, f"read set up in reset done in cycle "
              f"{accesses[0].done}, the second after reset ({wait['cycle'] + 1}) expected")
    check_reads(env, accesses, {0: (dither_reset, 0), 2: (new_value, 0), 3: (0, 0)},
                "read set up in reset")
    check_no_waits(env, accesses[1:], "after the read set up in reset")
    await status_around_clear(env, pins, wait["cycle"], (-2, 0, 2), "clear end, even")

    # read whose access phase spans the last reset cycles
    accesses = [read(REG_DITHER), read(REG_ID)]
    trace, first = await reset_case(env, pins, accesses, -3, "access phase in reset")
    env.check([row["phase"] for row in trace[first - 4:first + 2]] ==
              ["setup", "access", "access", "access", "access", "access"],
              f"access phase in reset: phases {[row['phase'] for row in trace[:first + 2]]}")
    env.check(trace[first]["pready"] == 0 and accesses[0].done == trace[first]["cycle"] + 1,
              f"access phase in reset: PREADY {trace[first]['pready']} in the first cycle "
              f"after reset, done in cycle {accesses[0].done}")
    check_reads(env, accesses, {0: (dither_reset, 0), 1: (ID_VALUE, 0)},
                "access phase in reset")
    check_no_waits(env, accesses[1:], "after the access phase in reset")
    await status_around_clear(env, pins, trace[first]["cycle"], (-3, -1, 1),
                              "clear end, odd")

    # write set up in the last reset cycle completes in the first cycle after it
    accesses = [write(REG_DITHER, new_value), read(REG_DITHER), read(REG_CNT_SEL)]
    trace, first = await reset_case(env, pins, accesses, 0, "write set up in reset")
    env.check(accesses[0].done == trace[first]["cycle"] and accesses[0].error == 0,
              f"write set up in reset done in cycle {accesses[0].done}, the first after "
              f"reset ({trace[first]['cycle']}) expected")
    check_reads(env, accesses, {1: (new_value, 0), 2: (0, 0)}, "write set up in reset")
    check_no_waits(env, accesses[1:], "after the write set up in reset")

    # write whose access phase starts in the last reset cycle
    accesses = [write(REG_DITHER, new_value), read(REG_DITHER)]
    trace, first = await reset_case(env, pins, accesses, -1, "write access in reset")
    env.check(trace[first - 1]["phase"] == "access" and trace[first - 1]["pready"] == 0
              and accesses[0].done == trace[first]["cycle"],
              f"write access in reset: done in cycle {accesses[0].done}, the first after "
              f"reset ({trace[first]['cycle']}) expected")
    check_reads(env, accesses, {1: (new_value, 0)}, "write access in reset")

    # read set up in the first cycle after reset has no wait state
    accesses = [read(REG_DITHER), read(REG_ID), write(REG_DITHER, new_value),
                read(REG_DITHER)]
    trace, first = await reset_case(env, pins, accesses, 1, "read set up after reset")
    env.check(accesses[0].setup == trace[first]["cycle"],
              f"read set up after reset: setup in cycle {accesses[0].setup}, "
              f"{trace[first]['cycle']} expected")
    check_no_waits(env, accesses, "read set up after reset")
    check_reads(env, accesses, {0: (dither_reset, 0), 1: (ID_VALUE, 0), 3: (new_value, 0)},
                "read set up after reset")
    await status_around_clear(env, pins, trace[first]["cycle"], (-1, 1, 3),
                              "clear end, after a first-cycle read")

    # unmapped read set up in the last reset cycle
    accesses = [read(0x01C), read(REG_DITHER)]
    trace, first = await reset_case(env, pins, accesses, 0, "unmapped read set up in reset")
    env.check(trace[first]["pready"] == 0 and accesses[0].done == trace[first]["cycle"] + 1,
              f"unmapped read set up in reset: done in cycle {accesses[0].done}")
    check_reads(env, accesses, {0: (0, 1), 1: (dither_reset, 0)},
                "unmapped read set up in reset")

    # the block still runs from here: a commit into the lowest free slot
    before = await env.read(REG_STATUS) >> 12 & 3
    await env.write(REG_COLUMNS, 2)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    env.check(commit_accepted(env.shadow, env.num_ch), "commit of the reset shadow set refused")

    # A STATUS read set up in the first idle cycle shows the slot from before
    # the commit taken in that cycle, so the poll starts after it.
    await env.clocks(env.clear_end + 4 - env.now())
    status = await env.wait_idle(4000)
    slot = min(slot for slot in range(4) if slot != before)
    env.check(status >> 12 & 3 == slot, f"STATUS {status:#x} after the commit from context "
              f"{before}, context {slot} expected")
    value = await env.read(REG_COLUMNS)
    env.check(value == 2, f"COLUMNS reads {value} after the commit")
    env.finish()


async def status_around_clear(env, pins, first_cycle, offsets, where):
    """STATUS reads set up back to back around the first idle cycle after a reset.

    Counting the first cycle after reset as 0, the sequencer is in the init
    clear up to cycle 256 NUM_CH and idle from the next one. A read returns
    the state of the cycle of its setup phase, so the offsets (from the first
    idle cycle) must be two apart for reads set up back to back.
    """
    idle = first_cycle + CLEAR_PER_CH * env.num_ch + 1
    accesses = [read(REG_STATUS) for _ in offsets]
    await pins.run(accesses, start=idle + offsets[0])
    check_no_waits(env, accesses, where)
    for offset, access in zip(offsets, accesses):
        state = access.rdata & STATUS_STATE
        want = STATE_IDLE if offset >= 0 else STATE_CLEAR
        env.check(access.setup == idle + offset and state == want,
                  f"{where}: STATUS set up in cycle {access.setup} ({offset:+d} from the "
                  f"first idle cycle {idle}) reads state {state}, {want} expected")


# =============================================================================
# 3 Counter lane switch under traffic
# =============================================================================

# Target lanes carry events only in the first shots of the run, so their
# counters are settled when they are read. Busy lanes carry events in
# every shot, so their counters move while they are read.
TARGET_SHOTS = 30


def lane_choice(num_ch):
    """Target and busy lanes. Lane 0, which CNT_SEL selects after reset, is a target."""
    targets = [0, num_ch // 2 - 2, num_ch - 3]
    busy = [1, num_ch // 2 + 1, num_ch - 1]
    return targets, busy


def pattern(index, count, port_every, order_every):
    """Stamps of one synthetic lane: count events 520 LSB apart, a port-contract
    error after the first every port_every shots, and an order error at the
    next trigger every order_every shots."""
    stamps = [2300 + 520 * event for event in range(count)]
    if index % port_every == 0:
        stamps.append(2300 + 260)
    carry = 2000 if index % order_every == 0 else None
    return sorted(stamps), carry


def counter_source(env, seed):
    """Glass and quiet ambient on most channels, synthetic patterns on the others."""
    targets, busy = lane_choice(env.num_ch)
    scene = scenes.glass_scene(env.num_ch, 0.25)
    for ch in targets + busy:
        scene.channels.pop(ch, None)
    photons = PhotonMC(scene, seed)

    def source(index, position):
        stim = ShotStim(lanes=photons.shot(env.num_ch))
        if index < TARGET_SHOTS:
            for rank, ch in enumerate(targets):
                count = (5, 14, 18)[rank] + index % (4 - rank)
                stamps, carry = pattern(index, count, rank + 2, (5, 7, 3)[rank])
                stim.lanes[ch] = stamps
                if carry is not None:
                    stim.carry[ch] = carry

            # reference lane: two late events two cycles apart, and an order error
            reference = stim.lanes.get(env.num_ch, [])
            if index % 2 == 0:
                reference = reference + [1900, 2150]
            stim.lanes[env.num_ch] = reference
            if index % 4 == 1:
                stim.carry[env.num_ch] = 1000
        for rank, ch in enumerate(busy):
            count = 10 + (index + ch) % (9 - rank)
            stamps, carry = pattern(index, count, 2, 3 + rank)
            stim.lanes[ch] = stamps
            if carry is not None:
                stim.carry[ch] = carry
        return stim
    return source


async def switch_reads(env, pins, lanes, start, gap=0):
    """CNT_SEL written with each of lanes back to back, then the six counters read.

    The first read follows the last write after gap idle cycles, at once by
    default. start is the counter read first. Returns the values by name.
    """
    order = [COUNTER_REGS[(start + step) % len(COUNTER_REGS)] for step in range(6)]
    accesses = [write(REG_CNT_SEL, lane) for lane in lanes]
    reads = [read(address) for _, address in order]
    reads[0].idle = gap
    trace = await pins.run(accesses + reads)
    where = f"CNT_SEL {lanes}"
    check_no_waits(env, accesses + reads[1:], where)
    check_writes(env, accesses, where)
    check_quiet_prdata(env, trace, where)
    for access in reads:
        env.check(access.error == 0, f"{where}: {describe(access)} PSLVERR {access.error}")
    return {name: access.rdata for (name, _), access in zip(order, reads)}


async def alternating_reads(env, pins, lanes):
    """One counter read right after each of a chain of CNT_SEL writes."""
    accesses, picks = [], []
    for step, lane in enumerate(lanes):
        name, address = COUNTER_REGS[step % len(COUNTER_REGS)]
        if lane == REF_LANE:
            name, address = COUNTER_REGS[4 + step % 2]
        accesses += [write(REG_CNT_SEL, lane), read(address)]
        picks.append((lane, name))
    trace = await pins.run(accesses)
    check_no_waits(env, accesses, "alternating lanes")
    check_quiet_prdata(env, trace, "alternating lanes")
    return [(lane, name, access.rdata) for (lane, name), access in zip(picks, accesses[1::2])]


async def counter_run(dut, name, busy_selects):
    """Counter reads right after CNT_SEL writes in mid-run, checked against the model.

    With busy_selects the writes also select lanes whose counters move, and
    the reads of those lanes are bracketed by reads before and after.
    Without it CNT_SEL only ever selects settled lanes, and a busy lane
    only makes the traffic.
    """
    env = TopEnv(dut, seed=SEED_COUNTER_SWITCH)
    env.watchdog(8 * CYCLES_COLUMN + 2 * DRAIN_CYCLES)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)
    regs = {REG_SHOTS: (SHOTS << 16) | SHOTS, REG_COLUMNS: 4}
    await env.configure(regs)
    pins = ApbPins(env)
    targets, busy = lane_choice(env.num_ch)
    settled = targets + [REF_LANE]
    await env.enable(counter_source(env, SEED_COUNTER_SWITCH))
    await env.wait_columns_started(2, 3 * CYCLES_COLUMN)

    # three rounds spread over the run
    target_reads = []               # (lane, counters read)
    busy_reads = {lane: [] for lane in busy}
    chains = []
    others = busy if busy_selects else settled
    for round_index in range(3):
        for rank, lane in enumerate(settled):
            for start in range(len(COUNTER_REGS)):
                pool = [other for other in others if other != lane]
                first = pool[(rank + start + round_index) % len(pool)]
                seen = await switch_reads(env, pins, [first, lane], start)
                target_reads.append((lane, seen))

        # a busy lane read settled before and after the switch brackets it
        if busy_selects:
            for rank, lane in enumerate(busy):
                first = settled[(rank + round_index) % len(settled)]
                before = await switch_reads(env, pins, [lane], rank, gap=4)
                during = await switch_reads(env, pins, [first, lane], rank)
                after = await switch_reads(env, pins, [], rank)
                busy_reads[lane].append((before, during, after))
        chain = settled + busy + settled[::-1] if busy_selects else settled + settled[::-1]
        chains += await alternating_reads(env, pins, chain)

        await env.clocks(2500 + 977 * round_index)

    await env.run_columns(4, 4 * CYCLES_COLUMN, DRAIN_CYCLES)

    # the reads against the model once every period is run
    model = env.sb.final_counters()
    for lane, seen in target_reads:
        want = model[lane]
        for counter, _ in COUNTER_REGS:
            if seen[counter] != getattr(want, counter):
                env.sb.error(f"lane {lane} {counter} read {seen[counter]} right after the "
                             f"CNT_SEL write, model {getattr(want, counter)}")
    for lane, rounds in busy_reads.items():
        for counter, _ in COUNTER_REGS if rounds else ():
            values = [seen[counter] for triple in rounds for seen in triple]
            final = getattr(model[lane], counter)
            env.check(values == sorted(values) and values[-1] <= final,
                      f"busy lane {lane} {counter} read before, right after and after the "
                      f"switch {values}, final {final}")
    for lane, counter, value in chains:
        want = getattr(model[lane], counter)
        if lane in settled:
            env.check(value == want, f"lane {lane} {counter} read {value} in a chain of "
                      f"CNT_SEL writes, model {want}")
        else:
            env.check(value <= want, f"busy lane {lane} {counter} read {value} in a chain, "
                      f"above the final {want}")

    # the stimulus must tell the lanes apart
    for lane in targets:
        counters = model[lane]
        env.check(counters.offered and counters.order and counters.port,
                  f"target lane {lane} counters {counters} leave a counter at 0")
    env.check(any(model[lane].notkept and model[lane].trunc for lane in targets),
              "no target lane has events not kept")
    env.check(model[REF_LANE].order and model[REF_LANE].port,
              f"reference lane counters {model[REF_LANE]}")
    env.check(len({model[lane].offered for lane in settled + busy}) == len(settled + busy),
              "two lanes have the same offered count")

    figures = {"target_counters": {lane: vars(model[lane]) for lane in settled},
               "busy_reads": busy_reads}
    env.watchdog(60000)
    await env.final_checks(figures=figures)
    env.check(figures["port_err"]["read"] == 1,
              f"IRQ_RAW.PORT_ERR after order and port errors: {figures['port_err']}")
    env.log.info("%s figures %s", name, figures)
    env.finish()


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_apb_counter_switch(dut):
    """CNT_SEL moved between busy and settled lanes in mid-run, counters read at once."""
    await counter_run(dut, "apb_counter_switch", busy_selects=True)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_apb_counter_settled(dut):
    """CNT_SEL moved between settled lanes in mid-run, counters read at once."""
    await counter_run(dut, "apb_counter_settled", busy_selects=False)


# =============================================================================
# 4 Weight fetch under traffic
# =============================================================================

async def fetch_in_run(env, pins, selection, limit_cycles=30000):
    """XT_WSEL write with an XT_WDATA read at once, then reads until the fetch is done."""
    ch, tap = selection
    accesses = [write(REG_XT_WSEL, (tap << 8) | ch), read(REG_XT_WDATA)]
    await pins.run(accesses)
    first = accesses[1].rdata
    start = env.now()
    flags = []
    while env.now() - start < limit_cycles:
        reads = [read(REG_XT_WDATA) for _ in range(8)]
        await pins.run(reads)
        flags += [access.rdata >> 31 for access in reads]
        if 1 in flags:
            break
    done = flags.index(1) if 1 in flags else None
    later = flags[done:] if done is not None else []
    return first, done, later


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_apb_weight_fetch(dut):
    """XT_WSEL written and XT_WDATA read at once in mid-run and at idle, weights from the model."""
    env = TopEnv(dut, seed=SEED_WEIGHT_FETCH)
    env.watchdog(8 * CYCLES_COLUMN + 2 * DRAIN_CYCLES)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)
    await env.configure({REG_SHOTS: (SHOTS << 16) | SHOTS, REG_COLUMNS: 4})
    await env.calibrate(2)
    pins = ApbPins(env)
    photons = PhotonMC(scenes.glass_scene(env.num_ch, 0.25), SEED_WEIGHT_FETCH)
    await env.enable(lambda index, position: ShotStim(lanes=photons.shot(env.num_ch)))
    await env.wait_columns_started(2, 3 * CYCLES_COLUMN)

    # in mid-run only bit 31 is checked, the weights move with the adaptation
    for round_index in range(4):
        selection = (round_index * 7 % env.num_ch, round_index * 5 % 16)
        first, done, later = await fetch_in_run(env, pins, selection)
        env.check(first >> 31 == 0, f"mid-run fetch {selection}: XT_WDATA {first:#010x} in the "
                  "cycle after the XT_WSEL write, bit 31 low expected")
        env.check(done is not None and all(later),
                  f"mid-run fetch {selection}: bit 31 after the first read {later[:16]}, "
                  f"done at read {done}")
        await env.clocks(1800 + 733 * round_index)

    await env.run_columns(4, 4 * CYCLES_COLUMN, DRAIN_CYCLES)

    # at idle the weights are those of the model
    weights = env.sb.canceller.weights
    nonzero = [(ch, tap) for ch in range(env.num_ch) for tap in range(16)
               if int(weights[ch][tap])]
    env.check(len(nonzero) >= 4, f"only {len(nonzero)} weights are not zero after calibration")
    picks = nonzero[:: max(1, len(nonzero) // 4)][:4]
    fetched = []
    for ch, tap in picks:
        fetched.append(await fetch_weight(env, pins, [(ch, tap)], weights,
                                          f"idle fetch of channel {ch} tap {tap}"))
    if len(picks) >= 2:
        await fetch_weight(env, pins, [picks[0], picks[1]], weights, "idle restarted fetch")
        await fetch_weight(env, pins, [picks[1]], weights, "same selection again")
    env.log.info("weights fetched %s at %s", fetched, picks)

    env.watchdog(60000)
    await env.final_checks()
    env.finish()


# =============================================================================
# 5 STATUS around a commit at idle
# =============================================================================

class ApbStatusPoller(StatusPoller):
    """STATUS reads set up back to back, every second cycle, with o_irq in every cycle."""

    step = 2

    async def poll(self, start, after, limit=POLL_LIMIT):
        env = self.env
        dut = env.dut
        h = env.h
        await wait_until(env, start)
        poll = Poll()
        idle_reads = 0
        while idle_reads < after and env.now() - start < limit:
            await RisingEdge(dut.clk)
            h["apb_psel"].value = 1
            h["apb_penable"].value = 0
            h["apb_pwrite"].value = 0
            h["apb_paddr"].value = REG_STATUS
            h["apb_pwdata"].value = 0
            h["apb_pstrb"].value = 0
            await FallingEdge(dut.clk)
            setup = env.now()
            poll.irq[setup] = int(dut.irq.value)

            await RisingEdge(dut.clk)
            h["apb_penable"].value = 1
            await FallingEdge(dut.clk)
            poll.irq[env.now()] = int(dut.irq.value)
            env.check(int(dut.apb_pready.value) == 1,
                      f"STATUS read set up in cycle {setup} has a wait state")
            status = dut.apb_prdata.value.to_unsigned()
            poll.reads.append((setup, status))
            if status & STATUS_STATE == STATE_IDLE:
                idle_reads += 1

        await RisingEdge(dut.clk)
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr"):
            h[name].value = 0
        await FallingEdge(dut.clk)
        env.sample()
        env.check(idle_reads >= after, f"STATUS not idle within {limit} cycles of reads "
                                       f"from cycle {start}")
        return poll


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_apb_status_idle_commit(dut):
    """STATUS set up in every cycle around the first idle cycle of a stop and of an abort."""
    env = TopEnv(dut, seed=SEED_IDLE_COMMIT, backpressure=0.0)
    least = pass_min(env.num_ch)
    env.watchdog(16 * (6 * 2 * 224 * least + POLL_LIMIT) + 4 * DRAIN_CYCLES)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)

    # the commit of the clear shows from the cycle after the first idle cycle
    await env.configure({REG_SHOTS: (least << 16) | least, REG_COLUMNS: 4})
    await env.wait_idle(4 * CLEAR_PER_CH * env.num_ch)

    passes = await idle_commit_sweep(env, ApbStatusPoller(env))
    env.log.info("passes (halt, delay, first idle after the anchor, offsets): %s",
                 [(result.halt, result.delay,
                   None if result.first_idle is None else result.first_idle - result.anchor,
                   sorted(result.offsets)) for result in passes])


# =============================================================================
# 6 Weight fetch of a channel past the last
# =============================================================================

PAST_CHANNELS = (8, 15, 31)
EDGE_TAPS     = (0, 15)
FETCH_DONE    = 1 << 31


async def fetch_past(env, pins, selections, want, where):
    """XT_WSEL writes back to back and the whole XT_WDATA word once the fetch is done."""
    weights = env.sb.canceller.weights
    value = await fetch_weight(env, pins, selections, weights, where, check_data=False)
    if value is None:
        return None
    env.check(value == FETCH_DONE | want, f"{where}: XT_WDATA {value:#010x}, expected "
              f"{FETCH_DONE | want:#010x}")
    return value


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_apb_weight_past_last(dut):
    """XT_WSEL of channels at or above NUM_CH after a calibration: the weight reads 0."""
    env = TopEnv(dut, seed=SEED_WEIGHT_PAST)
    env.watchdog(8 * CYCLES_COLUMN + 2 * DRAIN_CYCLES)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)
    if env.num_ch != 8:
        raise AssertionError(f"the channels past the last need the 8-channel build, "
                             f"not {env.num_ch}")
    shots = pass_min(env.num_ch)
    await env.configure({REG_SHOTS: (shots << 16) | shots, REG_COLUMNS: 4})
    await env.calibrate(2)
    pins = ApbPins(env)
    photons = PhotonMC(scenes.glass_scene(env.num_ch, 0.25), SEED_WEIGHT_PAST)
    await env.enable(lambda index, position: ShotStim(lanes=photons.shot(env.num_ch)))
    await env.run_columns(4, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    canceller = env.sb.canceller
    env.check(canceller.calibrated, "the model canceller is not calibrated after the run")

    # The taps at both ends, and the largest weight of the channel that a
    # truncated channel number would reach, so the alias can show.
    aliases = []
    for ch in PAST_CHANNELS:
        alias = ch % env.num_ch
        peak = max(range(16), key=lambda tap: abs(int(canceller.weights[alias][tap])))
        for tap in sorted(set(EDGE_TAPS + (peak,))):
            aliases.append((ch, alias, tap, canceller.weight(alias, tap)))
    telling = [entry for entry in aliases if entry[3]]
    env.check(len(telling) >= len(PAST_CHANNELS),
              f"only {len(telling)} of the fetches past the last channel have a nonzero "
              f"weight at the channel they alias, {aliases}")

    for ch, alias, tap, weight in aliases:
        want = canceller.weight(ch, tap)
        env.check(want == 0, f"model weight of channel {ch} tap {tap} is {want:#06x}")

        # the alias first, so a held weight would show in the next fetch
        await fetch_past(env, pins, [(alias, tap)], weight,
                         f"channel {alias} tap {tap} before channel {ch}")
        seen = await fetch_past(env, pins, [(ch, tap)], want, f"channel {ch} tap {tap}")
        if seen is not None and weight:
            env.check(seen & WEIGHT_MASK != weight, f"channel {ch} tap {tap} reads the "
                      f"weight {weight:#06x} of channel {alias}")

        # restarted fetches, the last selection decides
        await fetch_past(env, pins, [(alias, tap), (ch, tap)], want,
                         f"channel {alias} then {ch} tap {tap} back to back")
        await fetch_past(env, pins, [(ch, tap), (alias, tap)], weight,
                         f"channel {ch} then {alias} tap {tap} back to back")
    env.log.info("fetches past the last channel (channel, alias, tap, alias weight): %s",
                 aliases)

    env.watchdog(60000)
    await env.final_checks()
    env.finish()


# =============================================================================
# 7 PORT_ERR raised again after its clear
# =============================================================================

ERROR_LANE    = 3
PORT_ERR_BIT  = 1 << IRQ_PORT_ERR
SETTLE_CYCLES = PORT_ERR_LATENCY + 8

# shot index -> (lane, kind), lane None for the reference lane
ERROR_SHOTS = {8: (ERROR_LANE, "port"), 20: (None, "order"),
               32: (ERROR_LANE, "order"), 44: (None, "port")}


def error_source(env, seed):
    """Glass return on every channel but one, and a single lane error in a few shots.

    Two stamps 260 LSB apart arrive two cycles apart (port contract), and a
    stamp at the next trigger below the last one of the shot is out of order.
    """
    scene = scenes.glass_scene(env.num_ch, 0.25)
    scene.channels.pop(ERROR_LANE, None)
    photons = PhotonMC(scene, seed)

    def source(index, position):
        stim = ShotStim(lanes=photons.shot(env.num_ch))
        if index not in ERROR_SHOTS:
            return stim
        lane, kind = ERROR_SHOTS[index]
        lane = env.num_ch if lane is None else lane
        stamps = list(stim.lanes.get(lane, []))
        if kind == "port":
            stamps += [2300, 2560]
        else:
            stamps += [2300]
            stim.carry[lane] = 2000
        stim.lanes[lane] = sorted(stamps)
        return stim
    return source


async def wait_shot_over(env, index):
    """Until the shot after index has fired and its errors have had time to show."""
    while len(env.shots) <= index + 1:
        await env.clocks(16)
    end = env.shots[index + 1].trig_cycle + SETTLE_CYCLES
    if env.cycle < end:
        await env.clocks(end - env.cycle)


async def irq_read(env, reads, label):
    """IRQ_RAW, IRQ_STATUS and the o_irq pin, kept with the cycles they span."""
    first = env.cycle
    raw = await env.read(REG_IRQ_RAW)
    status = await env.read(REG_IRQ_STATUS)
    reads.append({"label": label, "first": first, "last": env.cycle, "raw": raw,
                  "status": status, "pin": int(env.dut.irq.value)})


def port_err_expected(env, first, last):
    """PORT_ERR from the model's error shots and the clears before a read, None when open.

    A shot's errors raise the bit within PORT_ERR_LATENCY cycles of its end.
    """
    clears = [cycle for cycle, bits in env.irq_clears
              if bits & PORT_ERR_BIT and cycle <= first]
    cleared = clears[-1] if clears else None
    raised = open_ = 0
    for start, end in env.sb.error_shots:
        end = (end if end is not None else start + SHOT_CYCLES) + PORT_ERR_LATENCY
        if start > last or (cleared is not None and end < cleared):
            continue
        if (cleared is None or start > cleared) and end < first:
            raised += 1
        else:
            open_ += 1
    if raised:
        return 1
    return None if open_ else 0


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_irq_port_err_again(dut):
    """IRQ_RAW.PORT_ERR cleared by W1C in mid-run and raised again by each later lane error."""
    env = TopEnv(dut, seed=SEED_PORT_ERR_AGAIN)
    env.watchdog(8 * CYCLES_COLUMN + 2 * DRAIN_CYCLES)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)
    shots = pass_min(env.num_ch)
    await env.configure({REG_SHOTS: (shots << 16) | shots, REG_COLUMNS: 2})
    await env.write(REG_IRQ_EN, PORT_ERR_BIT)
    await env.enable(error_source(env, SEED_PORT_ERR_AGAIN))

    reads = []
    await irq_read(env, reads, "before the first error")
    last = max(ERROR_SHOTS)
    for index in sorted(ERROR_SHOTS):
        await wait_shot_over(env, index)
        await irq_read(env, reads, f"after the error of shot {index}")
        if index == last:
            break

        # a W1C of another bit leaves PORT_ERR set
        await env.write(REG_IRQ_RAW, 1 << IRQ_COL_READY)
        await irq_read(env, reads, f"after a W1C of COL_READY behind shot {index}")
        await env.write(REG_IRQ_RAW, PORT_ERR_BIT)
        await irq_read(env, reads, f"after the W1C of PORT_ERR behind shot {index}")
    await env.run_columns(2, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.sb.settle_all()

    # the model's error shots must be exactly the planned ones
    planned = sorted(env.shots[index].trig_cycle for index in ERROR_SHOTS)
    modelled = sorted(start for start, _ in env.sb.error_shots)
    env.check(modelled == planned, f"model counts lane errors in the shots triggered at "
              f"{modelled}, the stimulus plans {planned}")

    for read_ in reads:
        want = port_err_expected(env, read_["first"], read_["last"])
        where = f"{read_['label']} (cycles {read_['first']} to {read_['last']})"
        if want is None:
            env.sb.error(f"{where}: an error shot meets the read or the clear, PORT_ERR "
                         f"cannot be predicted")
            continue
        env.check(read_["raw"] >> IRQ_PORT_ERR & 1 == want,
                  f"{where}: IRQ_RAW {read_['raw']:#05x}, PORT_ERR {want} expected")
        env.check(read_["status"] == want * PORT_ERR_BIT,
                  f"{where}: IRQ_STATUS {read_['status']:#05x} with only PORT_ERR enabled, "
                  f"PORT_ERR {want} expected")
        env.check(read_["pin"] == want, f"{where}: o_irq {read_['pin']}, {want} expected")
    env.log.info("PORT_ERR reads %s", [(r["label"], r["raw"] >> IRQ_PORT_ERR & 1, r["pin"])
                                       for r in reads])

    env.watchdog(60000)
    figures = {}
    await env.final_checks(figures=figures)
    env.check(figures["port_err"]["read"] == 1 and figures["port_err"]["model"] == 1,
              f"IRQ_RAW.PORT_ERR at the end: {figures['port_err']}")
    env.finish()


# =============================================================================
# 8 CNT_CLEAR swept around a counter increment
# =============================================================================

SWEEP_LANE  = 2
SWEEP_FAR   = 20                 # a lane of the second engine at 32 channels
SWEEP_FIRST = 2                  # first swept shot, every second shot from there
READ_AFTER  = 50                 # cycles after the next trigger for the counter reads
TAIL_CLEAR  = 100                # last clear, where no counter can move
PROBE_CLEAR = 8                  # clear before a probe shot, cycles after its trigger
LONE_STAMP  = 2300
PAIR_STAMPS = (2300, 2560)       # arrive two cycles apart
RUN_STAMPS  = tuple(2300 + 500 * k for k in range(CAP + 1))   # 4 cycles apart
CARRY_STAMP = 2000

# group -> (swept counters, stamps, anchor, clear offsets from the anchor).
# The anchor is the arrival of the last stamp, or the next trigger ("next").
SWEEPS = {
    "lone":  (("offered", "accepted"), (LONE_STAMP,), "last", range(-2, 10)),
    "pair":  (("port",), PAIR_STAMPS, "last", range(-4, 7)),
    "carry": (("order",), (LONE_STAMP,), "next", range(-4, 7)),
    "run":   (("notkept",), RUN_STAMPS, "last", range(-1, 10)),
    "end":   (("trunc",), RUN_STAMPS, "next", range(6, 17)),
}


def sweep_lanes(num_ch):
    """Swept lane of each group, by CNT_SEL value.

    At 32 channels the admission counters are swept on a lane of the second
    engine, and the order and port counters on the reference lane.
    """
    if num_ch == 32:
        return {"lone": SWEEP_FAR, "pair": REF_LANE, "carry": REF_LANE,
                "run": SWEEP_FAR, "end": SWEEP_FAR}
    return {group: SWEEP_LANE for group in SWEEPS}


def stim_lane(env, lane):
    return env.num_ch if lane == REF_LANE else lane


def sweep_plan(phases):
    """(shot index, group, offset) of every swept shot.

    Each swept counter first gets one probe shot per read phase (offset
    "probe" and the phase), which find the first read sample that shows its
    increment, and then one shot per clear offset.
    """
    plan = []
    for group, (counters, _, _, offsets) in SWEEPS.items():
        for name in counters:
            for phase in range(phases):
                plan.append((SWEEP_FIRST + 2 * len(plan), group, ("probe", name, phase)))
        for offset in offsets:
            plan.append((SWEEP_FIRST + 2 * len(plan), group, offset))
    return plan


def sweep_source(env, plan, lanes, seed):
    """Light that ends 9,000 LSB into the shot on the other engine, the swept stamps on one lane.

    The engine of a swept channel lane carries no other light, so no other
    head competes with the lane's events and every increment lands in the
    same cycle of its shot.
    """
    scene = scenes.quiet_scene(env.num_ch)
    scene.span_lsb = 9000
    for light in scene.channels.values():
        light.targets = [t for t in light.targets if t.range_m < 40.0]
    for lane in set(lanes.values()):
        if lane < env.num_ch:
            engine = lane // env.eng_ch
            for ch in range(engine * env.eng_ch, (engine + 1) * env.eng_ch):
                scene.channels.pop(ch, None)
    photons = PhotonMC(scene, seed)
    groups = {index: group for index, group, _ in plan}

    def source(index, position):
        stim = ShotStim(lanes=photons.shot(env.num_ch))
        if index in groups:
            group = groups[index]
            lane = stim_lane(env, lanes[group])
            stim.lanes[lane] = list(SWEEPS[group][1])
            if group == "carry":
                stim.carry[lane] = CARRY_STAMP
        return stim
    return source


def sweep_model(env, shot, group, lane):
    """The swept lane's counters for one shot, from the ingress model and the cap.

    The reference lane has no admission and counts only order and port errors.
    """
    ctx = Context.from_registers(env.current_regs, env.num_ch)
    stamps = SWEEPS[group][1]
    events = [(shot.trig_cycle + arrival_offset(ts), ts) for ts in stamps]
    if group == "carry":
        events.append((shot.carry_cycle, CARRY_STAMP))
    if lane == REF_LANE:
        ref = ref_shot(ctx, events)
        return {"offered": 0, "accepted": 0, "trunc": 0, "notkept": 0,
                "order": ref.order_errors, "port": ref.port_errors}
    result = ingress_shot(ctx, lane, events)
    offered = len(result.offered)
    kept = min(offered, CAP)
    return {"offered": offered, "accepted": kept, "trunc": int(kept < offered),
            "notkept": offered - kept, "order": result.order_errors,
            "port": result.port_errors}


class ApbSweepBus:
    """CNT_CLEAR writes and counter probes on the APB4 pins.

    A clear takes effect at the end of its access phase, and a counter read
    samples in its access phase (interface specification, sections 4 and
    6.1). Back-to-back reads sample every second cycle.
    """

    phases = 2

    def __init__(self, env):
        self.env = env
        self.pins = ApbPins(env)

    async def clear(self, cycle, where, variant=0):
        await self.env.write_at(cycle, REG_CNT_CLEAR, 1)

    async def probe(self, address, low, high, phase, where):
        """Reads sampled from cycle low + phase to high; returns the sample cycles and values."""
        first = low + phase - 1
        accesses = [read(address) for _ in range(first, high, 2)]
        await self.pins.run(accesses, start=first)
        check_no_waits(self.env, accesses, where)
        return [access.done for access in accesses], [access.rdata for access in accesses]


async def probe_increment(env, bus, shot, group, name, phase, anchor):
    """Back-to-back reads of one counter over the swept window, after a clear early in the shot.

    The first read sample S that shows the increment gives I = S - 1.
    Returns S, or None when the reads do not show exactly one step from 0 to 1.
    """
    offsets = SWEEPS[group][3]
    address = dict(COUNTER_REGS)[name]
    where = f"{group} probe of {name}, phase {phase}"
    await bus.clear(shot.trig_cycle + PROBE_CLEAR, where)
    samples, values = await bus.probe(address, anchor + offsets[0], anchor + offsets[-1] + 2,
                                      phase, where)
    if values[0] != 0 or values[-1] != 1 or sorted(values) != values:
        env.sb.error(f"{where}: reads sampled in cycles {samples[0] - anchor:+d} to "
                     f"{samples[-1] - anchor:+d} from the anchor give {values}, one step "
                     "from 0 to 1 expected")
        return None
    return samples[values.index(1)]


async def clear_sweep(env, bus, plan, lanes):
    """Run the swept shots of a running sweep stimulus and check every clear.

    A write takes effect at the end of the cycle that the bus gives it, and
    the clear wins against an increment in the same cycle (interface
    specification, sections 4, 8 and 9.3). With I the cycle before the first
    read sample that shows an increment, a clear in I or later therefore
    wipes it and a clear in I - 1 or earlier keeps it. Probe shots of the
    same stimulus find I. Returns the figures of the sweep.
    """
    # clear placed by the predicted trigger spacing, checked after the shot
    steps = []
    probes = {}
    for index, group, offset in plan:
        lane = lanes[group]
        while len(env.shots) <= index:
            await env.clocks(1)
        shot = env.shots[index]
        gap = shot.trig_cycle - env.shots[index - 1].trig_cycle
        stamps, anchor = SWEEPS[group][1], SWEEPS[group][2]
        if anchor == "next":
            cycle = shot.trig_cycle + gap
        else:
            cycle = shot.trig_cycle + arrival_offset(stamps[-1])
        if isinstance(offset, tuple):
            _, name, phase = offset
            await env.write(REG_CNT_SEL, lane)
            sample = await probe_increment(env, bus, shot, group, name, phase, cycle)
            probes.setdefault((group, name), {})[phase] = \
                None if sample is None else sample - cycle
        else:
            await bus.clear(cycle + offset, f"{group} sweep, clear at {offset:+d}",
                            variant=offset)
        while len(env.shots) <= index + 1:
            await env.clocks(1)
        following = env.shots[index + 1].trig_cycle
        if anchor == "next" and following != cycle:
            env.sb.error(f"{group} sweep, shot {index}: next trigger at {following}, "
                         f"predicted {cycle}, the clear is misplaced")
        await env.clocks(following + READ_AFTER - env.cycle)
        if not isinstance(offset, tuple):
            steps.append((index, group, offset, await env.read_counters(lane)))

    # a last clear in a quiet tail, so the end-of-test counters follow the model
    await bus.clear(env.shots[-1].trig_cycle + TAIL_CLEAR, "tail clear")

    # cycle I of each swept counter from its probes, one cycle apart
    increments = {}
    for (group, name), samples in probes.items():
        if None in samples.values():
            continue
        first = min(samples.values())
        if sorted(samples.values()) != list(range(first, first + bus.phases)):
            env.sb.error(f"{group} sweep: probes of {name} see the increment first at "
                         f"{sorted(samples.values())} from the anchor, {bus.phases} "
                         "successive cycles expected")
            continue
        increments[(group, name)] = first - 1

    # every read against the model's count of its shot, the swept counters one step
    states = {}
    for index, group, offset, seen in steps:
        lane = lanes[group]
        want = sweep_model(env, env.shots[index], group, lane)
        for name, _ in COUNTER_REGS:
            swept = name in SWEEPS[group][0]
            env.check(want[name] == (1 if swept else want[name]),
                      f"{group} sweep on lane {lane}: the model counts {want[name]} {name} "
                      f"in shot {index}")
            low = want[name] - 1 if swept else 0
            env.check(low <= seen[name] <= want[name],
                      f"{group} sweep on lane {lane}, clear at {offset:+d}: {name} reads "
                      f"{seen[name]}, model {want[name]} in the shot of the clear")
            if swept:
                states.setdefault((group, name), {})[offset] = seen[name] - low
    found = {}
    for (group, name), seen in states.items():
        offsets = sorted(seen)
        values = [seen[offset] for offset in offsets]
        wiped = [offset for offset in offsets if seen[offset] == 0]
        found[f"{group} {name}"] = wiped[0] if wiped else None
        if (group, name) not in increments:
            env.sb.error(f"{group} sweep: cycle I of {name} not found, the clears at "
                         f"{offsets[0]:+d} to {offsets[-1]:+d} kept it as {values}")
            continue
        cycle_i = increments[(group, name)]
        if not offsets[0] <= cycle_i - 1 or not cycle_i <= offsets[-1]:
            env.sb.error(f"{group} sweep: I of {name} at {cycle_i:+d} lies outside the "
                         f"clears at {offsets[0]:+d} to {offsets[-1]:+d}")
        wrong = [offset for offset in offsets if seen[offset] != int(offset < cycle_i)]
        if wrong:
            env.sb.error(f"{group} sweep: {name} kept after clears at {offsets[0]:+d} to "
                         f"{offsets[-1]:+d} as {values}, with I at {cycle_i:+d} a clear in I "
                         f"or later must wipe it and one in I - 1 or earlier keep it, "
                         f"wrong at {wrong}")
    env.log.info("cycle I and first clear offset that drops the increment, by sweep: %s",
                 {key: (increments.get(tuple(key.split())), value)
                  for key, value in found.items()})
    return {"lanes": lanes, "clear_offsets": found,
            "increment_cycles": {f"{g} {n}": i for (g, n), i in increments.items()}}


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_counter_clear_sweep(dut):
    """CNT_CLEAR written in every cycle around an increment of each of the six counters.

    At 32 channels the admission counters are swept on a lane of the second
    engine and the order and port counters on the reference lane.
    """
    env = TopEnv(dut, seed=SEED_CLEAR_SWEEP)
    env.watchdog(40 * CYCLES_COLUMN)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)
    bus = ApbSweepBus(env)
    plan = sweep_plan(bus.phases)
    lanes = sweep_lanes(env.num_ch)
    coarse = plan[-1][0] + 4
    await env.configure({REG_SHOTS: (pass_min(env.num_ch) << 16) | coarse, REG_COLUMNS: 4})
    await env.write(REG_CNT_SEL, lanes[plan[0][1]])
    await env.enable(sweep_source(env, plan, lanes, SEED_CLEAR_SWEEP))
    figures = await clear_sweep(env, bus, plan, lanes)
    await env.run_columns(2, 6 * CYCLES_COLUMN, DRAIN_CYCLES)

    env.watchdog(60000)
    await env.final_checks(figures=figures)
    env.finish()


# =============================================================================
# 9 Counter read right after CNT_CLEAR
# =============================================================================

CLEAR_LANE    = SWEEP_LANE
CLEAR_STAMPS  = tuple(sorted(RUN_STAMPS + (2560,)))    # cap, not kept, two port errors
CLEAR_ROUNDS  = 2
CLEAR_READ_AT = 100              # setup of the first read, cycles after a quiet trigger


def clear_source(env, seed):
    """The counted stamps on one lane in every odd shot, with an order error at the next trigger.

    Light ends 9,000 LSB into every shot, so the clears, set up in the tail
    of a shot, meet no event on any lane.
    """
    scene = scenes.quiet_scene(env.num_ch)
    scene.span_lsb = 9000
    for light in scene.channels.values():
        light.targets = [t for t in light.targets if t.range_m < 40.0]
    engine = CLEAR_LANE // env.eng_ch
    for ch in range(engine * env.eng_ch, (engine + 1) * env.eng_ch):
        scene.channels.pop(ch, None)
    photons = PhotonMC(scene, seed)

    def source(index, position):
        stim = ShotStim(lanes=photons.shot(env.num_ch))
        if index % 2:
            stim.lanes[CLEAR_LANE] = list(CLEAR_STAMPS)
            stim.carry[CLEAR_LANE] = CARRY_STAMP
        return stim
    return source


def clear_model(env, shot):
    """The lane's counters after one odd shot, from the ingress model and the cap."""
    ctx = Context.from_registers(env.current_regs, env.num_ch)
    events = [(shot.trig_cycle + arrival_offset(ts), ts) for ts in CLEAR_STAMPS]
    events.append((shot.carry_cycle, CARRY_STAMP))
    lane = ingress_shot(ctx, CLEAR_LANE, events)
    offered = len(lane.offered)
    kept = min(offered, CAP)
    return {"offered": offered, "accepted": kept, "trunc": int(kept < offered),
            "notkept": offered - kept, "order": lane.order_errors, "port": lane.port_errors}


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_apb_read_after_clear(dut):
    """A counter read set up right after the access phase of CNT_CLEAR returns 0.

    A write takes effect at the end of its access phase (interface
    specification, section 4), so a read whose setup phase follows it
    directly sees the cleared counters. Each of the six counters is read so
    in turn, with nothing in flight on the lane, and all six are read before
    the clear (the model's counts of the shot before) and after it (0).
    """
    env = TopEnv(dut, seed=SEED_CLEAR_READ)
    env.watchdog(20 * CYCLES_COLUMN)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)
    cases = [(round_index, name, address) for round_index in range(CLEAR_ROUNDS)
             for name, address in COUNTER_REGS]
    coarse = max(pass_min(env.num_ch), 2 * len(cases) + 6)
    await env.configure({REG_SHOTS: (pass_min(env.num_ch) << 16) | coarse, REG_COLUMNS: 4})
    await env.write(REG_CNT_SEL, CLEAR_LANE)
    pins = ApbPins(env)
    await env.enable(clear_source(env, SEED_CLEAR_READ))

    results = []
    for case_index, (round_index, name, address) in enumerate(cases):
        index = 2 * case_index + 2            # a quiet shot after a counted one
        while len(env.shots) <= index:
            await env.clocks(1)
        shot = env.shots[index]
        want = clear_model(env, env.shots[index - 1])
        before = [read(reg) for _, reg in COUNTER_REGS]
        clear = write(REG_CNT_CLEAR, 1)
        right_after = read(address)
        after = [read(reg) for _, reg in COUNTER_REGS]
        accesses = before + [clear, right_after] + after
        trace = await pins.run(accesses, start=shot.trig_cycle + CLEAR_READ_AT)
        where = f"round {round_index}, {name} read right after CNT_CLEAR"
        check_no_waits(env, accesses, where)
        check_writes(env, [clear], where)
        check_quiet_prdata(env, trace, where)
        env.check(right_after.setup == clear.done + 1,
                  f"{where}: read set up in cycle {right_after.setup}, clear access phase "
                  f"in {clear.done}")
        for (counter, _), access in zip(COUNTER_REGS, before):
            env.check(access.rdata == want[counter] and want[counter] > 0,
                      f"{where}: {counter} reads {access.rdata} before the clear, model "
                      f"{want[counter]} from the shot before")
        env.check(right_after.rdata == 0,
                  f"{where}: CNT_CLEAR access phase in cycle {clear.done}, {name} set up in "
                  f"{right_after.setup} reads {right_after.rdata}, 0 expected")
        for (counter, _), access in zip(COUNTER_REGS, after):
            env.check(access.rdata == 0,
                      f"{where}: {counter} set up in cycle {access.setup} reads "
                      f"{access.rdata} after the clear, 0 expected")
        results.append((name, clear.done, right_after.rdata))
        while len(env.shots) <= index + 1:
            await env.clocks(1)
        env.check(env.shots[index + 1].trig_cycle > after[-1].done,
                  f"{where}: the reads ran into the next trigger")
    env.log.info("read right after CNT_CLEAR (counter, clear cycle, value): %s", results)

    await env.run_columns(2, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.watchdog(60000)
    await env.final_checks()
    env.finish()
