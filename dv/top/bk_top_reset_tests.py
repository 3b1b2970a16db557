# =============================================================================
# bk_top_reset_tests.py : sensor-die outputs in the first reset cycle
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

REG_CTRL = 0x004
CTRL_ENABLE = 1


async def apb_write(dut, addr, data):
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_trigger_low_in_reset(dut):
    """The trigger is low in every cycle with the reset low, like PREADY and
    TVALID. The reset falls just after a trigger edge, as it does from a
    reset synchronizer."""
    # power-on reset of the testbench, seen low and then high
    while dut.rst_n.value:
        await FallingEdge(dut.clk)
    while not dut.rst_n.value:
        await FallingEdge(dut.clk)
    await apb_write(dut, REG_CTRL, CTRL_ENABLE)

    seen = False
    for _ in range(20000):
        await RisingEdge(dut.clk)
        await Timer(1, "ns")
        if dut.laser_trig.value:
            seen = True
            dut.reset_request.value = 1
            dut.rst_n.value = 0
            await Timer(1, "ns")
            await ReadOnly()
            break
    assert seen, "no trigger after the enable"
    trig = int(dut.laser_trig.value)
    pready = int(dut.apb_pready.value)
    tvalid = int(dut.dut_tvalid.value)
    dut._log.info("first reset cycle: trigger %d, pready %d, tvalid %d", trig, pready, tvalid)
    assert pready == 0 and tvalid == 0, "PREADY or TVALID high with the reset low"
    assert trig == 0, "trigger high with the reset low"


REG_SHOTS = 0x100
REG_COLUMNS = 0x104
CTRL_COMMIT = 8
PASS_MIN_CH8 = 29


async def trigger_of(dut, column, limit):
    """Cycle count up to the next trigger of a column."""
    for cycle in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.laser_trig.value and int(dut.column.value) == column:
            return cycle
    raise AssertionError(f"no trigger of column {column} in {limit} cycles")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reset_one_cycle(dut):
    """A reset of one cycle, 37 cycles after a trigger of column 1, in the
    second period of a run with idle cycles counted. No assertion may fire,
    and the sequencer starts again from column 0."""
    while dut.rst_n.value:
        await FallingEdge(dut.clk)
    while not dut.rst_n.value:
        await FallingEdge(dut.clk)
    await apb_write(dut, REG_SHOTS, PASS_MIN_CH8 | (PASS_MIN_CH8 << 16))
    await apb_write(dut, REG_COLUMNS, 3)
    await apb_write(dut, REG_CTRL, CTRL_COMMIT)
    await apb_write(dut, REG_CTRL, CTRL_ENABLE)

    await trigger_of(dut, 1, 40000)
    for _ in range(37):
        await FallingEdge(dut.clk)
    assert int(dut.column.value) == 1

    # the testbench takes the request at the next edge
    dut.reset_request.value = 1
    await FallingEdge(dut.clk)
    dut.reset_request.value = 0
    low = int(dut.rst_n.value) == 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        low += int(dut.rst_n.value) == 0
    assert low == 1, f"reset low for {low} cycles"
    assert int(dut.column.value) == 0

    # enable again during the init clear, the first column is 0
    await apb_write(dut, REG_CTRL, CTRL_ENABLE)
    await trigger_of(dut, 0, 40000)
    await trigger_of(dut, 0, 1000)
