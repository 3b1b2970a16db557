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
