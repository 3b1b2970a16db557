# =============================================================================
# bk_host_bus_tests.py : AXI4-Lite handshake and read timing at the pins
# =============================================================================

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bk_host_env import (REG_DMA_IRQ_EN, REG_DMA_STATUS, REG_EXP_BASE,
                         REG_EXP_DROPS, REG_EXP_MASK, REG_REC_BASE,
                         REG_REC_HEAD, RESP_OKAY, RESP_SLVERR, RING_REC, HostEnv)
from bk_idle_polls import POLL_LIMIT, Poll, StatusPoller, idle_commit_sweep, wait_until
from bk_model.config import (ID_VALUE, REG_CNT_SEL, REG_COLUMNS, REG_DITHER,
                             REG_ID, REG_IRQ_EN, REG_LASER_IDLE, REG_PASS_MIN,
                             REG_SHOTS, REG_STATUS, REG_XT_CAL, pass_min)
from bk_model.config import REG_CNT_CLEAR
from bk_top_bus_tests import CLEAR_LANE, CLEAR_READ_AT, CLEAR_ROUNDS, clear_model, clear_source
from bk_top_bus_tests import (CYCLES_COLUMN, DRAIN_CYCLES, SEED_CLEAR_SWEEP, clear_sweep,
                              sweep_lanes, sweep_plan, sweep_source)
from bk_top_env import COUNTER_REGS, SEQ_IDLE, STATUS_STATE

# =============================================================================
# Settings
# =============================================================================

SEED_SAME_CYCLE  = 211
SEED_READ_HOLD   = 212
SEED_PAGES       = 213
SEED_RANDOM      = 214
SEED_IDLE_COMMIT = 215
SEED_CLEAR_READ  = 216

CLEAR_PER_CH     = 256
MISMATCHES_SHOWN = 6
OUTPUTS          = ("arready", "awready", "wready", "rvalid", "bvalid")


def rw_fields(num_ch):
    """Read-write registers of both pages with their field bits."""
    return {
        REG_IRQ_EN:     0x000001FF,
        REG_DITHER:     0xFFFF0001,
        REG_CNT_SEL:    0x0000003F,
        REG_XT_CAL:     0x000000FF,
        REG_COLUMNS:    0x0000007F,
        0x124:          0xFFFFFFFF,
        0x140:          0xFFFFFFFF,
        0x200:          0xFFFF03FF,
        REG_DMA_IRQ_EN: 0x00000077,
        REG_EXP_MASK:   (1 << num_ch) - 1,
        REG_REC_BASE:   0xFFFFFFF0,
        REG_EXP_BASE:   0xFFFFFFF0,
    }


# read-only registers that hold still while the block is idle
STILL_READ_ONLY = (REG_ID, REG_STATUS, REG_LASER_IDLE, REG_PASS_MIN, REG_DMA_STATUS,
                   REG_EXP_DROPS, REG_REC_HEAD)

# outside both maps, one of them not word aligned
UNMAPPED = (0x01C, 0x064, 0x350, 0x3FC, 0x301)


# =============================================================================
# Slave model from the cycle rules of the AXI4-Lite slave
# =============================================================================

class RegisterImage:
    """Register values as the tables give them, with the response of each access."""

    def __init__(self, masks, values):
        self.masks = dict(masks)
        self.values = dict(values)

    def read(self, address):
        if address in self.values:
            return self.values[address], RESP_OKAY
        return 0, RESP_SLVERR

    def write(self, address, data, strobe):
        if address not in self.values:
            return RESP_SLVERR
        if address in self.masks:
            lanes = 0
            for byte in range(4):
                if strobe >> byte & 1:
                    lanes |= 0xFF << (8 * byte)
            old = self.values[address]
            self.values[address] = ((old & ~lanes) | (data & lanes)) & self.masks[address]
        return RESP_OKAY


class SlaveModel:
    """One held request per channel, one cycle in flight per channel, reads first.

    outputs() gives what the slave shows in a cycle from the state at its
    start, and step() applies the inputs of that cycle.
    """

    def __init__(self, image):
        self.image = image
        self.read_address = None
        self.write_address = None
        self.write_data = None
        self.read_in_flight = None
        self.write_in_flight = None
        self.read_response = None
        self.write_response = None
        self.performed = []          # (index, "read" or "write", address)

    def outputs(self):
        shown = {"arready": int(self.read_address is None),
                 "awready": int(self.write_address is None),
                 "wready":  int(self.write_data is None),
                 "rvalid":  int(self.read_response is not None),
                 "bvalid":  int(self.write_response is not None)}
        if self.read_response is not None:
            shown["rdata"], shown["rresp"] = self.read_response
        if self.write_response is not None:
            shown["bresp"] = self.write_response
        return shown

    def step(self, index, inputs):
        # at most one request performed, the read first
        read_now = (self.read_address is not None and self.read_in_flight is None
                    and self.read_response is None)
        write_now = (not read_now and self.write_address is not None
                     and self.write_data is not None and self.write_in_flight is None
                     and self.write_response is None)

        # responses accepted in this cycle
        if self.read_response is not None and inputs["rready"]:
            self.read_response = None
        if self.write_response is not None and inputs["bready"]:
            self.write_response = None

        # each response rises the cycle after its cycle in flight
        if self.read_in_flight is not None:
            self.read_response = self.read_in_flight
        if self.write_in_flight is not None:
            self.write_response = self.write_in_flight
        self.read_in_flight = None
        self.write_in_flight = None
        if read_now:
            self.read_in_flight = self.image.read(self.read_address)
            self.performed.append((index, "read", self.read_address))
            self.read_address = None
        if write_now:
            data, strobe = self.write_data
            self.write_in_flight = self.image.write(self.write_address, data, strobe)
            self.performed.append((index, "write", self.write_address))
            self.write_address = None
            self.write_data = None

        # requests taken in this cycle
        if inputs["arvalid"] and inputs["arready"]:
            self.read_address = inputs["araddr"]
        if inputs["awvalid"] and inputs["awready"]:
            self.write_address = inputs["awaddr"]
        if inputs["wvalid"] and inputs["wready"]:
            self.write_data = (inputs["wdata"], inputs["wstrb"])


# =============================================================================
# AXI4-Lite master at the pins
# =============================================================================

@dataclass
class Traffic:
    """Requests of one run, each offered from its cycle and held until taken."""
    reads:  list = field(default_factory=list)     # (cycle, address)
    writes: list = field(default_factory=list)     # (cycle, address)
    datas:  list = field(default_factory=list)     # (cycle, data, strobe)
    rready: object = None                          # cycle -> level
    bready: object = None


class AxilPins:
    """Drives the AXI4-Lite inputs of the block one cycle at a time.

    Inputs change just after the rising edge and outputs are sampled at the
    falling edge. Every output is compared with the slave model in every
    cycle.
    """

    def __init__(self, env, image):
        self.env = env
        self.dut = env.dut
        self.image = image

    def _drive(self, values):
        dut = self.dut
        for name, value in values.items():
            getattr(dut, "drv_" + name).value = value

    async def run(self, traffic, where, limit=4000, start=None, unchecked=()):
        """Run the traffic to its last response; returns the trace and the model.

        start is the cycle of the first row. The outputs named in unchecked
        are not compared with the model.
        """
        dut = self.dut
        env = self.env
        model = SlaveModel(self.image)
        reads = list(traffic.reads)
        writes = list(traffic.writes)
        datas = list(traffic.datas)
        rready = traffic.rready or (lambda cycle: 1)
        bready = traffic.bready or (lambda cycle: 1)
        trace = []
        mismatches = []
        expected_reads = len(reads)
        expected_writes = len(writes)
        answered = {"r": 0, "b": 0}

        await FallingEdge(dut.clk)
        if start is not None:
            while env.now() < start - 1:
                await FallingEdge(dut.clk)
            if env.now() != start - 1:
                raise RuntimeError(f"{where}: cycle {start} already passed (now {env.now()})")
        dut.drv_select.value = 1
        index = 0
        while True:
            await RisingEdge(dut.clk)
            inputs = {
                "arvalid": int(bool(reads) and reads[0][0] <= index),
                "araddr":  reads[0][1] if reads else 0,
                "awvalid": int(bool(writes) and writes[0][0] <= index),
                "awaddr":  writes[0][1] if writes else 0,
                "wvalid":  int(bool(datas) and datas[0][0] <= index),
                "wdata":   datas[0][1] if datas else 0,
                "wstrb":   datas[0][2] if datas else 0,
                "rready":  int(rready(index)),
                "bready":  int(bready(index)),
            }
            self._drive(inputs)

            await FallingEdge(dut.clk)
            seen = {name: int(getattr(dut, "dut_" + name).value) for name in OUTPUTS}
            seen["rdata"] = dut.dut_rdata.value.to_unsigned()
            seen["rresp"] = dut.dut_rresp.value.to_unsigned()
            seen["bresp"] = dut.dut_bresp.value.to_unsigned()
            want = model.outputs()
            differ = [name for name in want
                      if name not in unchecked and seen[name] != want[name]]
            if differ:
                mismatches.append(f"cycle {index}: " + ", ".join(
                    f"{name} {seen[name]:#x} expected {want[name]:#x}" for name in differ))
            trace.append({"cycle": env.now(), **inputs, **seen})

            # handshakes as the block saw them
            inputs.update(arready=seen["arready"], awready=seen["awready"],
                          wready=seen["wready"])
            if inputs["arvalid"] and seen["arready"]:
                reads.pop(0)
            if inputs["awvalid"] and seen["awready"]:
                writes.pop(0)
            if inputs["wvalid"] and seen["wready"]:
                datas.pop(0)
            if seen["rvalid"] and inputs["rready"]:
                answered["r"] += 1
            if seen["bvalid"] and inputs["bready"]:
                answered["b"] += 1
            model.step(index, inputs)
            index += 1
            if (not reads and not writes and not datas and answered["r"] >= expected_reads
                    and answered["b"] >= expected_writes):
                break
            if index >= limit:
                mismatches.append(f"not done after {limit} cycles: {len(reads)} reads, "
                                  f"{len(writes)} write addresses, {len(datas)} write data "
                                  f"left, responses {answered}")
                break

        # a few quiet cycles, so no response is left behind
        self._drive({"arvalid": 0, "awvalid": 0, "wvalid": 0, "rready": 1, "bready": 1})
        for _ in range(4):
            await FallingEdge(dut.clk)
            extra = int(dut.dut_rvalid.value) or int(dut.dut_bvalid.value)
            if extra:
                mismatches.append("a response after the last expected one")
                break
        dut.drv_select.value = 0
        for text in mismatches[:MISMATCHES_SHOWN]:
            env.sb.error(f"{where}: {text}")
        if len(mismatches) > MISMATCHES_SHOWN:
            env.sb.error(f"{where}: {len(mismatches) - MISMATCHES_SHOWN} more mismatches")
        return trace, model


def column(trace, name, first=0, last=None):
    return [row[name] for row in trace[first:last]]


async def prepare(dut, seed):
    """Environment idle after the initial clear, and the register image read back."""
    env = HostEnv(dut, seed=seed, backpressure=0.0)
    env.watchdog(80000)
    await env.wait_reset_done()
    await env.clocks(CLEAR_PER_CH * env.num_ch + 16)
    env.sample()
    await env.wait_idle(4000)
    masks = rw_fields(env.num_ch)
    values = {}
    for address in list(masks) + list(STILL_READ_ONLY):
        values[address] = await env.read(address)
    env.check(values[REG_ID] == ID_VALUE and values[REG_PASS_MIN] == pass_min(env.num_ch),
              f"ID {values[REG_ID]:#x}, PASS_MIN {values[REG_PASS_MIN]}")
    return env, RegisterImage(masks, values)


async def restore(env, image, start_values):
    """Read-write registers back to their values before the test."""
    for address, value in start_values.items():
        if image.values[address] != value:
            await env.write(address, value)
    await env.finish_host()


# =============================================================================
# 1 Read and write of one register in one cycle
# =============================================================================

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_axil_same_register(dut):
    """Read and write of one register offered together: old value read, write in the next cycle."""
    env, image = await prepare(dut, SEED_SAME_CYCLE)
    start_values = {address: image.values[address] for address in image.masks}
    pins = AxilPins(env, image)
    cases = ((REG_DITHER, 0x4321ABC1), (REG_REC_BASE, 0x00ABCDE0), (REG_CNT_SEL, 0x2A),
             (REG_EXP_MASK, 0xA5), (0x124, 0xC0DE1234), (REG_DMA_IRQ_EN, 0x55))
    for address, data in cases:
        old = image.values[address]
        data &= image.masks[address]
        new = data

        # read and write taken in cycle 0, a second read offered from cycle 1
        traffic = Traffic(reads=[(0, address), (1, address)], writes=[(0, address)],
                          datas=[(0, data, 0xF)])
        where = f"read and write of {address:#05x}"
        trace, model = await pins.run(traffic, where)
        rows = {
            "arready": [1, 0, 1, 0, 0, 1, 1],
            "awready": [1, 0, 0, 1, 1, 1, 1],
            "wready":  [1, 0, 0, 1, 1, 1, 1],
            "rvalid":  [0, 0, 0, 1, 0, 0, 1],
            "bvalid":  [0, 0, 0, 0, 1, 0, 0],
        }
        for name, want in rows.items():
            seen = column(trace, name, 0, len(want))
            env.check(seen == want, f"{where}: {name} {seen} in cycles 0 to {len(want) - 1}, "
                      f"{want} expected")
        env.check(trace[3]["rdata"] == old and trace[3]["rresp"] == RESP_OKAY,
                  f"{where}: first read {trace[3]['rdata']:#x}, value before the write "
                  f"{old:#x} expected")
        env.check(trace[4]["bresp"] == RESP_OKAY, f"{where}: BRESP {trace[4]['bresp']}")
        env.check(trace[6]["rdata"] == new, f"{where}: second read {trace[6]['rdata']:#x}, "
                  f"written value {new:#x} expected")
        env.check(model.performed[:3] == [(1, "read", address), (2, "write", address),
                                          (4, "read", address)],
                  f"{where}: model performed {model.performed}")

        # the response of the first read waits, the write still goes in cycle 2
        data = (data ^ 0x0F0F0F0F) & image.masks[address]
        traffic = Traffic(reads=[(0, address)], writes=[(0, address)],
                          datas=[(0, data, 0xF)], rready=lambda cycle: cycle >= 8)
        trace, _ = await pins.run(traffic, where + ", rready low until cycle 8")
        env.check(column(trace, "bvalid", 0, 6) == [0, 0, 0, 0, 1, 0] and
                  column(trace, "rvalid", 0, 9) == [0, 0, 0, 1, 1, 1, 1, 1, 1] and
                  all(row["rdata"] == new for row in trace[3:9]),
                  f"{where}, rready low: bvalid {column(trace, 'bvalid', 0, 6)}, rvalid "
                  f"{column(trace, 'rvalid', 0, 9)}, rdata "
                  f"{[hex(row['rdata']) for row in trace[3:9]]}, {new:#x} held expected")

    await restore(env, image, start_values)


# =============================================================================
# 2 Back-to-back reads with RREADY low
# =============================================================================

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_axil_read_hold(dut):
    """Reads offered back to back while RREADY is low, cycle by cycle against section 9.3."""
    env, image = await prepare(dut, SEED_READ_HOLD)
    start_values = {address: image.values[address] for address in image.masks}
    pins = AxilPins(env, image)

    # the table of section 9.3, a core read and then a DMA read
    traffic = Traffic(reads=[(0, REG_ID), (0, REG_REC_BASE)], rready=lambda cycle: cycle >= 10)
    trace, _ = await pins.run(traffic, "two reads, rready from cycle 10")
    arready = column(trace, "arready", 0, 14)
    rvalid = column(trace, "rvalid", 0, 14)
    env.check(arready[:4] == [1, 0, 1, 0] and not any(arready[3:12]) and arready[12] == 1,
              f"two reads: arready {arready}, high in cycles 0, 2 and 12 expected")
    env.check(rvalid == [0, 0, 0] + [1] * 8 + [0, 0, 1],
              f"two reads: rvalid {rvalid}, high in cycles 3 to 10 and 13 expected")
    env.check(all(row["rdata"] == ID_VALUE for row in trace[3:11]),
              "two reads: first response not ID held until it is accepted")
    env.check(trace[13]["rdata"] == image.values[REG_REC_BASE],
              f"two reads: second response {trace[13]['rdata']:#x}, REC_BASE "
              f"{image.values[REG_REC_BASE]:#x} expected")

    # three reads with the third held off, and the response accepted at once
    for release in (0, 1, 3, 6):
        traffic = Traffic(reads=[(0, REG_REC_BASE), (0, REG_DITHER), (0, REG_EXP_MASK)],
                          rready=lambda cycle, release=release: cycle >= release)
        await pins.run(traffic, f"three reads, rready from cycle {release}")

    # RREADY toggling under a stream of reads, with a write between them
    levels = [1, 0, 0, 1, 0, 1, 1, 0, 0, 0, 1, 1, 0, 1]
    addresses = [REG_CNT_SEL, REG_EXP_BASE, 0x01C, REG_STATUS, REG_EXP_MASK, 0x3FC,
                 REG_IRQ_EN, REG_DMA_IRQ_EN]
    traffic = Traffic(reads=[(0, address) for address in addresses],
                      writes=[(5, REG_EXP_BASE)], datas=[(9, 0x00123450, 0xF)],
                      rready=lambda cycle: levels[cycle % len(levels)])
    await pins.run(traffic, "reads with rready toggling")
    await restore(env, image, start_values)


# =============================================================================
# 3 Core and DMA pages back to back
# =============================================================================

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_axil_page_switch(dut):
    """DMA registers read right after core registers and the other way round."""
    env, image = await prepare(dut, SEED_PAGES)
    start_values = {address: image.values[address] for address in image.masks}
    pins = AxilPins(env, image)

    # values that tell the two pages apart at the same low address bits
    setup = {REG_DITHER: 0x0BAD0001, REG_IRQ_EN: 0x155, REG_CNT_SEL: 0x17,
             REG_XT_CAL: 0x5C, REG_EXP_MASK: 0x3C, REG_REC_BASE: 0x01234560,
             REG_EXP_BASE: 0x0FEDCBA0, REG_DMA_IRQ_EN: 0x66}
    for address, value in setup.items():
        await env.write(address, value)
        image.write(address, value, 0xF)
    pairs = [(REG_ID, 0x300 + REG_ID), (REG_DITHER, REG_EXP_DROPS),
             (0x01C, REG_EXP_MASK), (REG_LASER_IDLE, REG_REC_BASE),
             (REG_CNT_SEL, REG_EXP_BASE), (REG_IRQ_EN, 0x310), (REG_XT_CAL, 0x350),
             (REG_STATUS, 0x308), (REG_CNT_SEL, REG_DMA_IRQ_EN)]
    sequence = [address for core, dma in pairs for address in (core, dma)]
    sequence += [address for core, dma in pairs for address in (dma, core)]
    image.values.update({0x300: 0, 0x308: 0, 0x310: 0})

    for label, rready in (("rready high", None),
                          ("rready low every third cycle", lambda cycle: cycle % 3 != 2)):
        traffic = Traffic(reads=[(0, address) for address in sequence], rready=rready)
        trace, _ = await pins.run(traffic, f"page switch, {label}")

        # data of every response in order
        answers = []
        for row in trace:
            if row["rvalid"] and row["rready"]:
                answers.append((row["rdata"], row["rresp"]))
        want = [image.read(address) for address in sequence]
        env.check(answers == want, f"page switch, {label}: responses "
                  f"{[(hex(d), r) for d, r in answers]}, expected {[(hex(d), r) for d, r in want]}")

    # a write to one page between reads of the other
    traffic = Traffic(reads=[(0, REG_DITHER), (0, REG_REC_BASE), (0, REG_DITHER)],
                      writes=[(1, REG_REC_BASE)], datas=[(1, 0x0ABCDEF0, 0xF)])
    await pins.run(traffic, "DMA write between core reads")
    traffic = Traffic(reads=[(0, REG_REC_BASE), (0, REG_DITHER), (0, REG_REC_BASE)],
                      writes=[(1, REG_DITHER)], datas=[(1, 0x00770001, 0xF)])
    await pins.run(traffic, "core write between DMA reads")
    for address in (0x300, 0x308, 0x310):
        del image.values[address]
    await restore(env, image, start_values)


# =============================================================================
# 4 Random traffic
# =============================================================================

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_axil_random_cycles(dut):
    """Random requests on all three channels and random ready levels, every cycle checked."""
    env, image = await prepare(dut, SEED_RANDOM)
    start_values = {address: image.values[address] for address in image.masks}
    pins = AxilPins(env, image)
    rng = random.Random(SEED_RANDOM)
    writable = list(image.masks) + [REG_ID, REG_PASS_MIN] + list(UNMAPPED[:4])
    readable = list(image.values) + list(UNMAPPED)
    overlaps = {"read": 0, "write": 0}

    for batch in range(6):
        count = 60
        reads, writes, datas = [], [], []
        cycle = 0
        for _ in range(count):
            cycle += rng.choice((0, 0, 1, 2, 5))
            reads.append((cycle, rng.choice(readable)))
        cycle = 0
        for _ in range(count // 2):
            cycle += rng.choice((0, 1, 3, 7))
            address = rng.choice(writable)
            data = rng.getrandbits(32)
            if address == REG_DMA_IRQ_EN:
                data &= 0x77
            lag = rng.choice((-3, 0, 0, 0, 2, 6))
            writes.append((cycle, address))
            datas.append((max(0, cycle + lag), data, rng.choice((0xF, 0xF, 0x1, 0x6, 0x8))))
        datas.sort(key=lambda item: item[0])
        low = rng.choice((0.0, 0.3, 0.6))
        levels_r = [int(rng.random() >= low) for _ in range(512)]
        levels_b = [int(rng.random() >= low) for _ in range(512)]
        traffic = Traffic(reads=reads, writes=writes, datas=datas,
                          rready=lambda cycle, levels=levels_r: levels[cycle % 512],
                          bready=lambda cycle, levels=levels_b: levels[cycle % 512])
        _, model = await pins.run(traffic, f"random batch {batch}")
        kinds = [kind for _, kind, _ in model.performed]
        env.log.info("random batch %d: %d reads and %d writes performed in the model",
                     batch, kinds.count("read"), kinds.count("write"))

        # one request in flight while the other kind is performed
        for first, second in zip(model.performed, model.performed[1:]):
            if second[0] == first[0] + 1 and second[1] != first[1]:
                overlaps[first[1]] += 1

    env.log.info("random batches: %d writes performed beside a read in flight, %d reads "
                 "beside a write in flight", overlaps["read"], overlaps["write"])
    env.check(overlaps["read"] > 0 and overlaps["write"] > 0,
              f"random batches: requests performed beside the other kind in flight {overlaps}")
    await restore(env, image, start_values)


# =============================================================================
# 5 STATUS around a commit at idle
# =============================================================================

# record ring of the idle test, one buffer per descriptor
IDLE_RING_BASE  = 0x0001_0000
IDLE_BUF_BASE   = 0x0002_0000
IDLE_RING_SIZE  = 16
IDLE_BUF_BYTES  = 1032


class AxilStatusPoller(StatusPoller):
    """STATUS reads offered in every cycle, so one is performed every third cycle.

    The ready and valid outputs are checked against the rules of section 9.3 of
    the interface specification in every cycle, and each response is listed at
    the cycle its read was performed in, two cycles before the response.
    """

    step = 3

    def hold(self):
        self.env.polling_paused = True

    def release(self):
        self.env.polling_paused = False

    async def poll(self, start, after, limit=POLL_LIMIT):
        env = self.env
        dut = env.dut
        await wait_until(env, start)
        dut.drv_arvalid.value = 0
        dut.drv_awvalid.value = 0
        dut.drv_wvalid.value = 0
        dut.drv_araddr.value = REG_STATUS
        dut.drv_rready.value = 1
        dut.drv_bready.value = 1
        dut.drv_select.value = 1

        poll = Poll()
        offering = True
        waiting = False                  # address offered and not yet taken
        held = flight = False
        due = []                         # (response cycle, performed cycle)
        idle_reads = 0
        while offering or waiting or held or due:
            await RisingEdge(dut.clk)
            offered = offering or waiting
            dut.drv_arvalid.value = int(offered)
            await FallingEdge(dut.clk)
            cycle = env.now()
            poll.irq[cycle] = int(dut.irq.value)
            arready = int(dut.dut_arready.value)
            rvalid = int(dut.dut_rvalid.value)
            answer = bool(due) and due[0][0] == cycle
            env.check(arready == int(not held) and rvalid == int(answer),
                      f"cycle {cycle}: arready {arready} and rvalid {rvalid}, "
                      f"{int(not held)} and {int(answer)} expected")

            if rvalid and answer:
                _, performed = due.pop(0)
                status = dut.dut_rdata.value.to_unsigned()
                poll.reads.append((performed, status))
                if status & STATUS_STATE == SEQ_IDLE:
                    idle_reads += 1
            performed_now = held and not flight and not rvalid
            flight = performed_now
            if performed_now:
                held = False
                due.append((cycle + 2, cycle))
            if offered and arready:
                held = True
            waiting = offered and not arready
            if idle_reads >= after or cycle - start > limit:
                offering = False
            if cycle - start > limit + 16:
                break

        dut.drv_arvalid.value = 0
        await FallingEdge(dut.clk)
        dut.drv_select.value = 0
        env.check(idle_reads >= after, f"STATUS not idle within {limit} cycles of reads "
                                       f"from cycle {start}")
        return poll


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_axil_status_idle_commit(dut):
    """STATUS performed in every cycle around the first idle cycle of a stop and of an abort."""
    env = HostEnv(dut, seed=SEED_IDLE_COMMIT, backpressure=0.0)
    least = pass_min(env.num_ch)
    env.watchdog(24 * (6 * 2 * 224 * least + POLL_LIMIT) + 4 * 40000)
    await env.wait_reset_done()
    await env.clocks(2)
    await env.configure({REG_SHOTS: (least << 16) | least, REG_COLUMNS: 4})
    buffers = [(IDLE_BUF_BASE + 0x2000 * index, IDLE_BUF_BYTES)
               for index in range(IDLE_RING_SIZE)]
    env.add_ring(RING_REC, IDLE_RING_BASE, IDLE_RING_SIZE, buffers)
    await env.start_dma()

    # o_irq carries the DMA interrupt too, so only STOPPED may raise it
    await env.write(REG_DMA_IRQ_EN, 0)
    await env.clocks(CLEAR_PER_CH * env.num_ch)
    await env.wait_idle(4000)

    passes = await idle_commit_sweep(env, AxilStatusPoller(env))
    env.log.info("passes (halt, delay, first idle after the anchor, offsets): %s",
                 [(result.halt, result.delay,
                   None if result.first_idle is None else result.first_idle - result.anchor,
                   sorted(result.offsets)) for result in passes])
    env.watchdog(60000)
    await env.final_checks()
    await env.finish_host()


# =============================================================================
# 6 Counter read right after CNT_CLEAR
# =============================================================================

def note_clear(env, cycle):
    """The model's counters see a CNT_CLEAR performed on the pins in its cycle."""
    env.sample()
    now = env.cycle
    env.cycle = cycle
    env._on_apb_write(REG_CNT_CLEAR, 1, 0xF)
    env.cycle = now


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_axil_read_after_clear(dut):
    """A counter read performed in the cycle after the CNT_CLEAR write returns 0.

    A write takes effect at the end of the cycle in which it is performed
    (interface specification, section 9.3). The read address is offered one
    cycle after the write, so the read is performed in the next cycle. Each
    of the six counters is read so in turn, with nothing in flight on the
    lane, and all six are read before the clear (the model's counts of the
    shot before) and after it (0).
    """
    env = HostEnv(dut, seed=SEED_CLEAR_READ, backpressure=0.0)
    least = pass_min(env.num_ch)
    env.watchdog(400000)
    await env.wait_reset_done()
    await env.clocks(2)
    cases = [(round_index, name, address) for round_index in range(CLEAR_ROUNDS)
             for name, address in COUNTER_REGS]
    coarse = max(least, 2 * len(cases) + 6)
    await env.configure({REG_SHOTS: (least << 16) | coarse, REG_COLUMNS: 4})
    buffers = [(IDLE_BUF_BASE + 0x2000 * index, IDLE_BUF_BYTES)
               for index in range(IDLE_RING_SIZE)]
    env.add_ring(RING_REC, IDLE_RING_BASE, IDLE_RING_SIZE, buffers)
    await env.start_dma()
    await env.write(REG_CNT_SEL, CLEAR_LANE)
    await env.enable(clear_source(env, SEED_CLEAR_READ))

    # the ring polling stays off while the pins carry the accesses
    env.polling_paused = True
    results = []
    for case_index, (round_index, name, address) in enumerate(cases):
        index = 2 * case_index + 2            # a quiet shot after a counted one
        while len(env.shots) <= index:
            await env.clocks(1)
        shot = env.shots[index]
        want = clear_model(env, env.shots[index - 1])
        where = f"round {round_index}, {name} read right after CNT_CLEAR"
        await env.clocks(shot.trig_cycle + CLEAR_READ_AT - env.now())

        before = RegisterImage({}, {reg: want[counter] for counter, reg in COUNTER_REGS})
        traffic = Traffic(reads=[(0, reg) for _, reg in COUNTER_REGS])
        await AxilPins(env, before).run(traffic, f"{where}, reads before")
        for counter, _ in COUNTER_REGS:
            env.check(want[counter] > 0, f"{where}: the model counts no {counter} in the "
                      "shot before, the case does not test it")

        # write in cycle 0, performed in 1; read offered in 1, performed in 2
        cleared = RegisterImage({}, {REG_CNT_CLEAR: 0,
                                     **{reg: 0 for _, reg in COUNTER_REGS}})
        traffic = Traffic(reads=[(1, address)] + [(1, reg) for _, reg in COUNTER_REGS],
                          writes=[(0, REG_CNT_CLEAR)], datas=[(0, 1, 0xF)])
        trace, model = await AxilPins(env, cleared).run(traffic, f"{where}, clear and reads")
        performed = model.performed[:2]
        env.check(performed == [(1, "write", REG_CNT_CLEAR), (2, "read", address)],
                  f"{where}: model performed {performed}")
        clear_cycle = trace[1]["cycle"]
        answer = trace[4]
        env.check(answer["rvalid"] == 1 and answer["rdata"] == 0,
                  f"{where}: CNT_CLEAR performed in cycle {clear_cycle}, {name} performed in "
                  f"{clear_cycle + 1} reads {answer['rdata']}, 0 expected")
        results.append((name, clear_cycle, answer["rdata"]))

        note_clear(env, clear_cycle)
        while len(env.shots) <= index + 1:
            await env.clocks(1)
        env.check(env.shots[index + 1].trig_cycle > trace[-1]["cycle"],
                  f"{where}: the accesses ran into the next trigger")
    env.polling_paused = False
    env.log.info("read right after CNT_CLEAR (counter, clear cycle, value): %s", results)

    await env.run_columns(2, 8 * 224 * coarse, 60000)
    env.watchdog(60000)
    await env.final_checks()
    await env.finish_host()


# =============================================================================
# 7 CNT_CLEAR swept around a counter increment
# =============================================================================

CLEAR_DATA_DELAY = 2             # W after AW in the clears at odd offsets


class AxilSweepBus:
    """CNT_CLEAR writes and counter probes on the AXI4-Lite pins.

    A clear takes effect at the end of the cycle in which it is performed,
    and a counter read samples in the cycle after the one in which it is
    performed (interface specification, sections 6.1 and 9.3). Reads held
    back to back with rready high are performed every third cycle. A swept
    clear at an odd offset offers W two cycles after AW, so it is performed
    three cycles after its address is taken.
    """

    phases = 3

    def __init__(self, env):
        self.env = env

    async def clear(self, cycle, where, variant=0):
        delay = CLEAR_DATA_DELAY if variant % 2 else 0
        traffic = Traffic(writes=[(0, REG_CNT_CLEAR)], datas=[(delay, 1, 0xF)])
        image = RegisterImage({}, {REG_CNT_CLEAR: 0})
        trace, model = await AxilPins(self.env, image).run(traffic, where,
                                                           start=cycle - delay - 1)
        performed = [trace[index]["cycle"] for index, kind, _ in model.performed
                     if kind == "write"]
        self.env.check(performed == [cycle], f"{where}: CNT_CLEAR with W {delay} cycles "
                       f"after AW performed in {performed}, cycle {cycle} planned")
        note_clear(self.env, cycle)

    async def probe(self, address, low, high, phase, where):
        """Reads sampled from cycle low + phase to high; returns the sample cycles and values."""
        count = len(range(low + phase, high + 1, 3))
        traffic = Traffic(reads=[(0, address)] * count)
        image = RegisterImage({}, {address: 0})
        trace, model = await AxilPins(self.env, image).run(
            traffic, where, start=low + phase - 2, unchecked=("rdata",))
        samples = [trace[index]["cycle"] + 1 for index, kind, _ in model.performed
                   if kind == "read"]
        values = [row["rdata"] for row in trace if row["rvalid"] and row["rready"]]
        spaced = [low + phase + 3 * k for k in range(count)]
        self.env.check(samples == spaced and len(values) == count,
                       f"{where}: reads sampled in {samples} with {len(values)} answers, "
                       f"{spaced} expected")
        return samples, values


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_axil_clear_sweep(dut):
    """CNT_CLEAR performed in every cycle around an increment of each of the six counters.

    The stimulus and the rule are those of test_counter_clear_sweep, with the
    clears and the probe reads on the AXI4-Lite pins.
    """
    env = HostEnv(dut, seed=SEED_CLEAR_SWEEP, backpressure=0.0)
    env.watchdog(40 * CYCLES_COLUMN)
    await env.wait_reset_done()
    await env.clocks(2)
    bus = AxilSweepBus(env)
    plan = sweep_plan(bus.phases)
    lanes = sweep_lanes(env.num_ch)
    coarse = plan[-1][0] + 4
    await env.configure({REG_SHOTS: (pass_min(env.num_ch) << 16) | coarse, REG_COLUMNS: 4})
    buffers = [(IDLE_BUF_BASE + 0x2000 * index, IDLE_BUF_BYTES)
               for index in range(IDLE_RING_SIZE)]
    env.add_ring(RING_REC, IDLE_RING_BASE, IDLE_RING_SIZE, buffers)
    await env.start_dma()
    await env.write(REG_CNT_SEL, lanes[plan[0][1]])
    await env.enable(sweep_source(env, plan, lanes, SEED_CLEAR_SWEEP))

    # the ring polling stays off while the pins carry the accesses
    env.polling_paused = True
    figures = await clear_sweep(env, bus, plan, lanes)
    env.polling_paused = False
    env.log.info("clear sweep figures %s", figures)

    await env.run_columns(2, 6 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.watchdog(60000)
    await env.final_checks()
    await env.finish_host()
