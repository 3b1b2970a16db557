# =============================================================================
# plan_tb.py : random echo sets through bk_peak_plan alone
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from plan_spec import plan_windows

NUM_CH = 4
ECHOES = 4
RBIN_W = 10
FPOS_W = 23
ZWIN_W = 14
ZPLAN_W = 3 * ZWIN_W


def packed(values, width):
    word = 0
    for value in reversed(values):
        word = (word << width) | value
    return word


def plan_of(value, bank, ch):
    word = (value >> ((bank * NUM_CH + ch) * ZPLAN_W)) & ((1 << ZPLAN_W) - 1)
    return [((word >> (w * ZWIN_W + 13)) & 1, (word >> (w * ZWIN_W)) & 0x1FFF) for w in range(3)]


def random_set(rng):
    """Sorted echoes at least one bin apart, near each other or near the ends."""
    count = rng.randrange(0, ECHOES + 1)
    anchor = rng.choice([rng.randrange(0, 48), rng.randrange(0, 704), rng.randrange(650, 704)])
    bins = set()
    while len(bins) < count:
        bins.add(min(703, max(0, anchor + rng.randrange(-14, 15))))
    strengths = [rng.choice([5000, 5000, rng.randrange(1, 1 << FPOS_W)]) for _ in bins]
    return list(zip(sorted(bins), strengths))


@cocotb.test()
async def plan_sets(dut):
    """Plans and zoomed echoes of random sets, one to four echoes, against the spec function."""
    rng = random.Random(6060)
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    faults = []
    windows_seen = [0] * 4
    for number in range(3000):
        echoes = random_set(rng)
        r_lim = rng.choice([0, 1, 7, 32, rng.randrange(0, 33)])
        bank, ch = rng.randrange(2), rng.randrange(NUM_CH)
        bins = [b for b, _ in echoes] + [rng.randrange(704) for _ in range(ECHOES - len(echoes))]
        strengths = [f for _, f in echoes] + [rng.randrange(1 << FPOS_W)
                                              for _ in range(ECHOES - len(echoes))]
        dut.i_bank.value = bank
        dut.i_ch.value = ch
        dut.i_r_lim.value = r_lim
        dut.i_used.value = (1 << len(echoes)) - 1
        dut.i_bin.value = packed(bins, RBIN_W)
        dut.i_f.value = packed(strengths, FPOS_W)
        dut.i_start.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
        for _ in range(20):
            done = int(dut.o_done.value)
            if done:
                break
            await FallingEdge(dut.i_clk)
        if not done:
            faults.append(f"set {number}: no done")
            break
        windows, zoomed = plan_windows(echoes, r_lim)
        windows_seen[len(windows)] += 1
        want = [(1, s) for s in windows] + [(0, 0)] * (3 - len(windows))
        got = plan_of(int(dut.o_plan.value), bank, ch)
        mask = int(dut.o_zoomed.value)
        got_zoomed = {echoes[i][0] for i in range(len(echoes)) if (mask >> i) & 1}
        if got != want or got_zoomed != zoomed:
            faults.append(f"set {number} {echoes} R {r_lim}: plan {got} zoomed {sorted(got_zoomed)}, "
                          f"expected {want} zoomed {sorted(zoomed)}")
        await FallingEdge(dut.i_clk)
    dut._log.info(f"sets with 0 to 3 windows: {windows_seen}")
    for fault in faults[:20]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"
