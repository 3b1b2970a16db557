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
OFFSET_W = 9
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


def random_offset(rng):
    return rng.choice([0, 128, -128, rng.randrange(-128, 129), rng.randrange(-40, 41)])


def random_set(rng):
    """Sorted echoes at least one bin apart, near each other or near the ends."""
    count = rng.randrange(0, ECHOES + 1)
    anchor = rng.choice([rng.randrange(0, 48), rng.randrange(0, 704), rng.randrange(650, 704)])
    bins = set()
    while len(bins) < count:
        bins.add(min(703, max(0, anchor + rng.randrange(-14, 15))))
    strengths = [rng.choice([5000, 5000, rng.randrange(1, 1 << FPOS_W)]) for _ in bins]
    offsets = [random_offset(rng) for _ in bins]
    return list(zip(sorted(bins), strengths, offsets))


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def plan(dut, rng, echoes, r_lim, bank, ch):
    """Runs one set through the planner: (plan of bank and channel, zoomed bins) or None."""
    spare = ECHOES - len(echoes)
    bins = [b for b, _, _ in echoes] + [rng.randrange(704) for _ in range(spare)]
    strengths = [f for _, f, _ in echoes] + [rng.randrange(1 << FPOS_W) for _ in range(spare)]
    offsets = [u for _, _, u in echoes] + [random_offset(rng) for _ in range(spare)]
    dut.i_bank.value = bank
    dut.i_ch.value = ch
    dut.i_r_lim.value = r_lim
    dut.i_used.value = (1 << len(echoes)) - 1
    dut.i_bin.value = packed(bins, RBIN_W)
    dut.i_f.value = packed(strengths, FPOS_W)
    dut.i_u.value = packed([u & ((1 << OFFSET_W) - 1) for u in offsets], OFFSET_W)
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    for _ in range(20):
        if int(dut.o_done.value):
            got = plan_of(int(dut.o_plan.value), bank, ch)
            mask = int(dut.o_zoomed.value)
            zoomed = {echoes[i][0] for i in range(len(echoes)) if (mask >> i) & 1}
            await FallingEdge(dut.i_clk)
            return got, zoomed
        await FallingEdge(dut.i_clk)
    return None


def check(faults, name, result, echoes, r_lim, windows=None):
    """Compares one result with the spec function and, when given, with the case's windows."""
    if result is None:
        faults.append(f"{name}: no done")
        return
    spec_windows, spec_zoomed = plan_windows(echoes, r_lim)
    if windows is not None and spec_windows != windows:
        faults.append(f"{name}: spec function gives {spec_windows}, case {windows}")
    want = [(1, s) for s in spec_windows] + [(0, 0)] * (3 - len(spec_windows))
    got, zoomed = result
    if got != want or zoomed != spec_zoomed:
        faults.append(f"{name} {echoes} R {r_lim}: plan {got} zoomed {sorted(zoomed)}, "
                      f"expected {want} zoomed {sorted(spec_zoomed)}")


def report(dut, faults):
    for fault in faults[:20]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


@cocotb.test()
async def plan_sets(dut):
    """Plans and zoomed echoes of random sets, one to four echoes, against the spec function."""
    rng = random.Random(6060)
    await reset(dut)
    faults = []
    windows_seen = [0] * 4
    for number in range(3000):
        echoes = random_set(rng)
        r_lim = rng.choice([0, 1, 7, 32, rng.randrange(0, 33)])
        bank, ch = rng.randrange(2), rng.randrange(NUM_CH)
        result = await plan(dut, rng, echoes, r_lim, bank, ch)
        check(faults, f"set {number}", result, echoes, r_lim)
        if result is None:
            break
        windows_seen[len(plan_windows(echoes, r_lim)[0])] += 1
    dut._log.info(f"sets with 0 to 3 windows: {windows_seen}")
    report(dut, faults)


@cocotb.test()
async def plan_limits(dut):
    """Offsets at their limits, odd negative sums and the clamps, with hand-worked starts."""
    rng = random.Random(7)
    await reset(dut)
    cases = [
        # (echoes (r, F, u), R, windows)
        ([(100, 5000, 128)], 32, [792]),
        ([(100, 5000, -128)], 32, [784]),
        ([(100, 5000, 127)], 32, [791]),
        ([(100, 5000, -127)], 32, [784]),
        ([(100, 5000, 31)], 32, [788]),
        ([(100, 5000, -1)], 32, [787]),
        # -65 >>> 6 = -2, where a shift of the magnitude would give -1
        ([(200, 5000, -33), (202, 4000, -32)], 32, [1594]),
        ([(200, 5000, -1), (202, 4000, 0)], 32, [1595]),
        ([(200, 5000, 64), (202, 4000, -1)], 32, [1596]),
        ([(200, 5000, 128), (201, 4000, 128), (202, 3000, -128)], 32, [1596]),
        # 8 R with and without the offset
        ([(33, 5000, 128)], 32, [256]),
        ([(33, 5000, 127)], 32, [256]),
        ([(34, 5000, -128)], 32, [256]),
        ([(34, 5000, -127)], 32, [256]),
        ([(1, 5000, -128)], 0, [0]),
        ([(0, 5000, 128), (2, 4000, 128)], 0, [0]),
        # 5600 with and without the offset
        ([(701, 5000, 128)], 32, [5600]),
        ([(701, 5000, 127)], 32, [5599]),
        ([(702, 5000, -128)], 32, [5600]),
        ([(702, 5000, -64)], 32, [5600]),
        ([(703, 5000, -128)], 32, [5600]),
        # a split after the offsets (d = 1592 and 1616, M = 1620), then two
        # windows that just touch
        ([(200, 5000, 128), (203, 4000, 128)], 32, [1588, 1620]),
        ([(200, 5000, -128), (204, 4000, -128)], 32, [1584, 1616]),
    ]
    faults = []
    for number, (echoes, r_lim, windows) in enumerate(cases):
        result = await plan(dut, rng, echoes, r_lim, number % 2, number % NUM_CH)
        check(faults, f"case {number}", result, echoes, r_lim, windows)
    report(dut, faults)
