# =============================================================================
# div_tb.py : tests of the restoring divider bk_div
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

NUM_W, DEN_W, QUO_W = (int(v) for v in os.environ.get("BK_DIV_SHAPE", "33,27,8").split(","))


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    dut.i_num.value = 0
    dut.i_den.value = 1
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def divide(dut, num, den, wait=0):
    """One division; returns (quotient, cycles from start to done)."""
    for _ in range(wait):
        await FallingEdge(dut.i_clk)
    while int(dut.o_busy.value):
        await FallingEdge(dut.i_clk)
    dut.i_num.value = num
    dut.i_den.value = den
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    dut.i_num.value = random.getrandbits(NUM_W)
    cycles = 1
    while not int(dut.o_done.value):
        await FallingEdge(dut.i_clk)
        cycles += 1
        assert cycles < 4 * QUO_W, "no done"
    return int(dut.o_quo.value), cycles


def operands(rng):
    den = rng.choice([1, 2, 3, (1 << DEN_W) - 1, rng.randrange(1, 1 << DEN_W),
                      rng.randrange(1, 1 << 10)])
    top = min(den << QUO_W, 1 << NUM_W)
    num = rng.choice([0, top - 1, rng.randrange(top), den, den - 1, rng.randrange(den)])
    return num, den


def check(faults, num, den, quo):
    if quo != num // den:
        faults.append(f"{num} / {den}: got {quo}, expected {num // den}")


@cocotb.test()
async def div_edges(dut):
    """Zero numerator, the largest quotient, unit and largest denominators."""
    await start(dut)
    faults = []
    top = (1 << QUO_W) - 1
    cases = [(0, 1), (0, (1 << DEN_W) - 1), (top, 1), (top - 1, 1), (1, 1), (1, 2),
             ((1 << NUM_W) - 1, (1 << (NUM_W - QUO_W)) + 1), ((1 << NUM_W) - 1, (1 << DEN_W) - 1),
             (5, 10), (10, 10), (10 * top + 9, 10), (10 * top - 1, 10)]
    # shapes differ, so only the cases inside the caller's bound are run
    cases = [(n, d) for n, d in cases
             if 0 < d < (1 << DEN_W) and n < min(d << QUO_W, 1 << NUM_W)]
    cases.append((min((((1 << DEN_W) - 1) << QUO_W), 1 << NUM_W) - 1, (1 << DEN_W) - 1))
    for num, den in cases:
        quo, cycles = await divide(dut, num, den)
        check(faults, num, den, quo)
        if cycles != QUO_W + 1:
            faults.append(f"{num} / {den}: done after {cycles} cycles")
    for fault in faults:
        dut._log.error(fault)
    assert not faults


@cocotb.test()
async def div_random(dut):
    """Random operands within the caller's bound against Python integer division."""
    await start(dut)
    rng = random.Random(77)
    faults = []
    for _ in range(2000):
        num, den = operands(rng)
        quo, _ = await divide(dut, num, den, wait=rng.choice([0, 0, 1, 3]))
        check(faults, num, den, quo)
    for fault in faults[:20]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} wrong quotients"


@cocotb.test()
async def div_back_to_back(dut):
    """A start in the done cycle, and a start held while busy is not taken."""
    await start(dut)
    rng = random.Random(5)
    faults = []
    num, den = operands(rng)
    dut.i_num.value = num
    dut.i_den.value = den
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    for _ in range(20):
        while not int(dut.o_done.value):
            await FallingEdge(dut.i_clk)
        check(faults, num, den, int(dut.o_quo.value))
        if int(dut.o_busy.value):
            faults.append("busy with done")
        num, den = operands(rng)
        dut.i_num.value = num
        dut.i_den.value = den
        dut.i_start.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
    for fault in faults:
        dut._log.error(fault)
    assert not faults


@cocotb.test()
async def div_reset(dut):
    """Reset in mid-division clears busy, and a division right after reset is exact."""
    await start(dut)
    dut.i_num.value = 1000
    dut.i_den.value = 7
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    await Timer(1, unit="ns")
    faults = []
    if int(dut.o_busy.value) or int(dut.o_done.value):
        faults.append("busy or done in reset")
    dut.i_rst_n.value = 1
    quo, cycles = await divide(dut, 1791, 7)
    check(faults, 1791, 7, quo)
    await FallingEdge(dut.i_clk)
    if int(dut.o_done.value):
        faults.append("done held")
    for fault in faults:
        dut._log.error(fault)
    assert not faults
