# =============================================================================
# common_tb.py : tests of the RAM wrappers and the skid buffer
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

DEPTH_1P, WIDTH_1P = 24, 12
DEPTH_2P, WIDTH_2P = 40, 20
SKID_W = 16
SKID_DEPTH = 2

INPUTS = ("i_1p_en", "i_1p_we", "i_1p_addr", "i_1p_wdata",
          "i_a_en", "i_a_we", "i_a_addr", "i_a_wdata",
          "i_b_en", "i_b_we", "i_b_addr", "i_b_wdata",
          "i_push", "i_data", "i_ready")


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 15625, unit="ps", period_high=7812).start())
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


def report(dut, faults):
    for fault in faults[:20]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


# =============================================================================
# Reference models
# =============================================================================

class RamModel:
    """Words as written, and the read register of each port.

    A read returns the word before any write of the same cycle, and the read
    register keeps its word until the port reads again. A word never written
    is unknown, so it is not checked.
    """

    def __init__(self, ports):
        self.mem = {}
        self.rdata = [None] * ports

    def cycle(self, accesses):
        """One clock edge; accesses holds (en, we, addr, wdata) per port."""
        before = dict(self.mem)
        for port, (en, we, addr, wdata) in enumerate(accesses):
            if en and not we:
                self.rdata[port] = before.get(addr)
        for en, we, addr, wdata in accesses:
            if en and we:
                self.mem[addr] = wdata


class SkidModel:
    """Two-entry FIFO that pops on valid and ready."""

    def __init__(self):
        self.entries = deque()

    def outputs(self):
        valid = len(self.entries) > 0
        return valid, len(self.entries) == SKID_DEPTH, self.entries[0] if valid else None

    def cycle(self, push, data, ready):
        if self.entries and ready:
            self.entries.popleft()
        if push:
            self.entries.append(data)
        assert len(self.entries) <= SKID_DEPTH


# =============================================================================
# RAM wrappers
# =============================================================================

def pick_addr(rng, depth, hot):
    """Mostly a few hot words, so reads meet recent writes."""
    return rng.choice(hot) if rng.random() < 0.6 else rng.randrange(depth)


@cocotb.test()
async def ram_1p_random(dut):
    """Single-port RAM against its model, reads holding through idle cycles."""
    await start(dut)
    rng = random.Random(101)
    model = RamModel(1)
    hot = [0, 1, DEPTH_1P - 1, rng.randrange(DEPTH_1P)]
    faults = []
    for cycle in range(4000):
        got = int(dut.o_1p_rdata.value) if model.rdata[0] is not None else None
        if got != model.rdata[0]:
            faults.append(f"cycle {cycle}: read {got}, expected {model.rdata[0]}")

        # every address first, then random traffic
        if cycle < DEPTH_1P:
            access = (1, 1, cycle, rng.getrandbits(WIDTH_1P))
        else:
            access = (int(rng.random() < 0.7), int(rng.random() < 0.4),
                      pick_addr(rng, DEPTH_1P, hot), rng.getrandbits(WIDTH_1P))
        for name, value in zip(("i_1p_en", "i_1p_we", "i_1p_addr", "i_1p_wdata"), access):
            getattr(dut, name).value = value
        model.cycle([access])
        await FallingEdge(dut.i_clk)
    report(dut, faults)


@cocotb.test()
async def ram_2p_random(dut):
    """Two-port RAM against its model, with reads and writes of one word in a cycle."""
    await start(dut)
    rng = random.Random(202)
    model = RamModel(2)
    hot = [0, DEPTH_2P - 1, rng.randrange(DEPTH_2P)]
    faults = []
    ports = (("i_a_en", "i_a_we", "i_a_addr", "i_a_wdata"),
             ("i_b_en", "i_b_we", "i_b_addr", "i_b_wdata"))
    for cycle in range(6000):
        for port, name in enumerate(("o_a_rdata", "o_b_rdata")):
            if model.rdata[port] is None:
                continue
            got = int(getattr(dut, name).value)
            if got != model.rdata[port]:
                faults.append(f"cycle {cycle} {name}: {got}, expected {model.rdata[port]}")

        # port A fills the low half and port B the high half first
        if cycle < DEPTH_2P // 2:
            accesses = [(1, 1, cycle, rng.getrandbits(WIDTH_2P)),
                        (1, 1, DEPTH_2P // 2 + cycle, rng.getrandbits(WIDTH_2P))]
        else:
            accesses = [(int(rng.random() < 0.7), int(rng.random() < 0.4),
                         pick_addr(rng, DEPTH_2P, hot), rng.getrandbits(WIDTH_2P))
                        for _ in ports]
            if rng.random() < 0.2:
                accesses[1] = (*accesses[1][:2], accesses[0][2], accesses[1][3])

        # two writes to one word in a cycle are outside the contract
        (a_en, a_we, a_addr, _), (b_en, b_we, b_addr, b_wdata) = accesses
        if a_en and a_we and b_en and b_we and a_addr == b_addr:
            accesses[1] = (b_en, 0, b_addr, b_wdata)
        for names, access in zip(ports, accesses):
            for name, value in zip(names, access):
                getattr(dut, name).value = value
        model.cycle(accesses)
        await FallingEdge(dut.i_clk)
    report(dut, faults)


# =============================================================================
# Skid buffer
# =============================================================================

async def skid_run(dut, rng, cycles, push_rate, ready_rate, model, faults):
    """Random traffic that pushes only while a slot is free or one leaves."""
    for cycle in range(cycles):
        valid, full, data = model.outputs()
        got = (int(dut.o_valid.value), int(dut.o_full.value))
        if got != (int(valid), int(full)):
            faults.append(f"cycle {cycle}: valid, full {got}, expected {int(valid)}, {int(full)}")
        if valid and int(dut.o_data.value) != data:
            faults.append(f"cycle {cycle}: data {int(dut.o_data.value):#x}, expected {data:#x}")

        ready = int(rng.random() < ready_rate)
        push = int(rng.random() < push_rate and (not full or (valid and ready)))
        word = rng.getrandbits(SKID_W)
        dut.i_ready.value = ready
        dut.i_push.value = push
        dut.i_data.value = word
        model.cycle(push, word, ready and valid)
        await FallingEdge(dut.i_clk)
    dut.i_push.value = 0
    dut.i_ready.value = 0


@cocotb.test()
async def skid_random(dut):
    """Order, full flag and held output under every mix of push and ready rates."""
    await start(dut)
    rng = random.Random(303)
    model = SkidModel()
    faults = []
    for push_rate, ready_rate in ((0.9, 0.3), (0.5, 0.5), (0.3, 0.9), (1.0, 1.0), (1.0, 0.0)):
        await skid_run(dut, rng, 1500, push_rate, ready_rate, model, faults)

    # push and pop in one cycle while full keeps it full
    await skid_run(dut, rng, 200, 1.0, 0.5, model, faults)
    report(dut, faults)


@cocotb.test()
async def skid_reset(dut):
    """A reset empties the buffer, whatever it held."""
    await start(dut)
    rng = random.Random(404)
    faults = []
    for _ in range(20):
        model = SkidModel()
        await skid_run(dut, rng, rng.randrange(1, 12), 0.8, 0.3, model, faults)
        dut.i_rst_n.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        if int(dut.o_valid.value) or int(dut.o_full.value):
            faults.append("buffer not empty after reset")
    report(dut, faults)
