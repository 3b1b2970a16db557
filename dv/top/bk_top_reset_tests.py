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


async def apb_read(dut, addr):
    """One read; returns its value and the cycle of its setup phase."""
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = addr
    setup = int(dut.cycle_count_r.value)
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    await Timer(2, "ns")
    data = dut.apb_prdata.value.to_unsigned()
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return data, setup


REG_SHOTS = 0x100
REG_COLUMNS = 0x104
REG_LASER_IDLE = 0x020
CTRL_COMMIT = 8
PASS_MIN_CH8 = 29
SHOT_CYCLES = 112
TRIGGERS_TRIED = 40


async def trigger_log(dut, cycles):
    """Cycle of every trigger, as cycle_count_r shows it in the trigger cycle."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.laser_trig.value:
            cycles.append(int(dut.cycle_count_r.value))


def idle_before(cycles, cycle):
    """Idle cycles of the triggers up to a cycle, each delay beyond 112 without dither."""
    taken = [c for c in cycles if c <= cycle]
    return sum(max(0, b - a - SHOT_CYCLES) for a, b in zip(taken, taken[1:]))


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
    """A reset of one cycle, 37 cycles after a trigger of column 1, the first
    one after which LASER_IDLE reads nonzero. The count must equal the idle
    cycles of the triggers before the read. No assertion may fire, and the
    sequencer starts again from column 0."""
    while dut.rst_n.value:
        await FallingEdge(dut.clk)
    while not dut.rst_n.value:
        await FallingEdge(dut.clk)
    await apb_write(dut, REG_SHOTS, PASS_MIN_CH8 | (PASS_MIN_CH8 << 16))
    await apb_write(dut, REG_COLUMNS, 3)
    await apb_write(dut, REG_CTRL, CTRL_COMMIT)
    triggers = []
    logger = cocotb.start_soon(trigger_log(dut, triggers))
    await apb_write(dut, REG_CTRL, CTRL_ENABLE)

    idle = 0
    for _ in range(TRIGGERS_TRIED):
        await trigger_of(dut, 1, 40000)
        await FallingEdge(dut.clk)
        idle, setup = await apb_read(dut, REG_LASER_IDLE)
        want = idle_before(triggers, setup)
        dut._log.info("LASER_IDLE %d read in cycle %d, triggers give %d", idle, setup, want)
        assert idle == want, f"LASER_IDLE {idle} in cycle {setup}, the triggers give {want}"
        if idle:
            break
    assert idle, f"LASER_IDLE still 0 after {TRIGGERS_TRIED} triggers of column 1"
    for _ in range(37 - 4):
        await FallingEdge(dut.clk)
    assert int(dut.column.value) == 1
    logger.cancel()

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
