# =============================================================================
# shot_seq_tb.py : cocotb tests of the shot sequencer
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit.seq.bk_fields import (COL_INFO, SEQ_ABORTING, SEQ_IDLE, SEQ_INIT,
                                SEQ_RUN, SEQ_STOPPING, SHOT, default_ctx,
                                pack_ctx_array, unpack)

SHOT_CYC = 112
COMMANDS = ("i_enable", "i_stop", "i_abort", "i_stop_on_strobe",
            "i_abort_on_strobe", "i_abort_on_trig")


# =============================================================================
# Reference models
# =============================================================================

def lfsr_dithers(seed, count):
    """Dither after each trigger: three Fibonacci steps of x^16+x^14+x^13+x^11+1."""
    state = seed if seed else 1
    out = []
    for _ in range(count):
        for _ in range(3):
            feedback = ((state >> 15) ^ (state >> 13) ^ (state >> 12)
                        ^ (state >> 10)) & 1
            state = ((state << 1) | feedback) & 0xFFFF
        out.append(state & 7)
    return out


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Drives commands and a bank-clear model, and records every event."""

    def __init__(self, dut, ctxs=None, clear_delay=300):
        self.dut = dut
        self.cycle = 0
        self.ctxs = ctxs or [default_ctx() for _ in range(4)]
        self.clear_delay = clear_delay
        self.cleared = [1, 1]
        self.clear_at = [None, None]
        self.init_done = 1
        self.ctx_cur = 0
        self.ctx_plan = {}
        self.cmds = {}
        self.trigs = []
        self.strobes = []
        self.shots = []
        self.done = []
        self.overruns = []
        self.stopped = []
        self.states = []
        self.stops_seen = []
        self.aborts_seen = []
        self.busy = {}
        self.idle = 0
        self.acq_bank = []
        self.rst_n = 1
        self.in_reset = []
        self.rises = {0: [0], 1: [0]}

    def pulse(self, name, cycle):
        self.cmds.setdefault(cycle, set()).add(name)

    def hold(self, name, first, last):
        for cycle in range(first, last + 1):
            self.pulse(name, cycle)

    async def reset(self, cycles=5):
        dut = self.dut
        dut.i_rst_n.value = 0
        for name in COMMANDS:
            getattr(dut, name).value = 0
        dut.i_dither_en.value = 0
        dut.i_dither_seed.value = 0
        dut.i_ctx.value = pack_ctx_array(self.ctxs)
        dut.i_ctx_cur.value = 0
        dut.i_init_done.value = 0
        dut.i_bank_clear.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self._loop())

    def set_ctx(self, index, ctx):
        self.ctxs[index] = ctx
        self.dut.i_ctx.value = pack_ctx_array(self.ctxs)

    def delay_for(self, info):
        if callable(self.clear_delay):
            return self.clear_delay(info)
        return self.clear_delay

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            now = self.cycle

            dut.i_rst_n.value = self.rst_n
            active = self.cmds.pop(now, set())
            for name in COMMANDS:
                getattr(dut, name).value = 1 if name in active else 0
            for bank in range(2):
                if self.clear_at[bank] is not None and self.clear_at[bank] <= now:
                    self.cleared[bank] = 1
                    self.clear_at[bank] = None
                    self.rises[bank].append(now)
            dut.i_bank_clear.value = self.cleared[0] | (self.cleared[1] << 1)
            dut.i_init_done.value = self.init_done
            if now in self.ctx_plan:
                self.ctx_cur = self.ctx_plan.pop(now)
            dut.i_ctx_cur.value = self.ctx_cur

            await ReadOnly()
            self._sample(now)

    def _sample(self, now):
        dut = self.dut
        if not self.rst_n:
            self.in_reset.append(now)
        state = int(dut.o_state.value)
        if not self.states or self.states[-1][1] != state:
            self.states.append((now, state))
        if int(dut.o_col_boundary.value):
            self.strobes.append(now)
        if int(dut.o_laser_trig.value):
            self.trigs.append((now, int(dut.o_column.value)))
        if int(dut.o_shot_start.value):
            shot = unpack(SHOT, int(dut.o_shot.value))
            shot["cycle"] = now
            shot["acq_bank"] = int(dut.o_acq_bank.value)
            self.shots.append(shot)
            # the engine drops its cleared flag once the bank is acquiring
            if shot["live"] and shot["first"]:
                self.cleared[shot["bank"]] = 0
        if int(dut.o_col_done.value):
            info = unpack(COL_INFO, int(dut.o_col_info.value))
            info["cycle"] = now
            self.done.append(info)
            self.clear_at[info["bank"]] = now + self.delay_for(info)
        if int(dut.o_overrun.value):
            self.overruns.append(now)
        if int(dut.o_stopped.value):
            self.stopped.append(now)
        if int(dut.o_stop_seen.value):
            self.stops_seen.append(now)
        if int(dut.o_abort_seen.value):
            self.aborts_seen.append(now)
        self.busy[now] = int(dut.o_ctx_busy.value)
        self.idle = int(dut.o_idle_cycles.value)

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.i_clk)

    async def wait_until(self, predicate, limit=200000):
        start = self.cycle
        while not predicate():
            assert self.cycle - start < limit, "time-out waiting for condition"
            await RisingEdge(self.dut.i_clk)

    def state_at(self, cycle):
        value = None
        for when, state in self.states:
            if when <= cycle:
                value = state
        return value

    def live_shots(self):
        return [s for s in self.shots if s["live"]]

    def columns(self):
        """Live shots grouped by column, split at first flags."""
        groups = []
        for shot in self.live_shots():
            if shot["first"]:
                groups.append([])
            groups[-1].append(shot)
        return groups


async def start_run(bench, dither=False, seed=0):
    dut = bench.dut
    dut.i_dither_en.value = int(dither)
    dut.i_dither_seed.value = seed
    await bench.wait_until(lambda: bench.state_at(bench.cycle) == SEQ_IDLE)
    bench.pulse("i_enable", bench.cycle + 2)
    await bench.wait_until(lambda: len(bench.trigs) > 0)


def intervals(trigs):
    return [b[0] - a[0] for a, b in zip(trigs, trigs[1:])]


def check_boundaries(bench):
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"]]
    assert bench.strobes[:len(firsts)] == [c - 2 for c in firsts], \
        f"strobes {bench.strobes[:8]} firsts {firsts[:8]}"


# =============================================================================
# Trigger spacing
# =============================================================================

@cocotb.test()
async def spacing_no_dither(dut):
    """Triggers 112 cycles apart, columns, banks, parity and col_done."""
    ctxs = [default_ctx(shots_coarse=5, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=200)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 40)

    assert set(intervals(bench.trigs)) == {SHOT_CYC}, intervals(bench.trigs)
    check_boundaries(bench)
    assert bench.idle == 0

    groups = bench.columns()
    for index, group in enumerate(groups[:-1]):
        assert len(group) == 5
        assert all(s["bank"] == index % 2 for s in group)
        assert all(s["acq_bank"] == index % 2 for s in group)
        assert all(s["ctx"] == 0 and s["zoom"] == 0 for s in group)
    columns = [c for _, c in bench.trigs]
    assert columns[:30] == [(i // 5) % 3 for i in range(30)]
    parities = [s["parity"] for s in bench.live_shots()]
    assert all(a != b for a, b in zip(parities, parities[1:]))

    # col_done one cycle after the next column's first trigger
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"]]
    for index, info in enumerate(bench.done):
        assert info["cycle"] == firsts[index + 1] + 1
        assert info["seq"] == index
        assert info["addr"] == index % 3
        assert info["bank"] == index % 2
        assert info["drop"] == 0 and info["overrun"] == 0
    assert len(bench.overruns) == 0


@cocotb.test()
async def spacing_dither(dut):
    """Dither from the 16-bit LFSR, and a zero seed that loads as one."""
    ctxs = [default_ctx(shots_coarse=7, columns=4) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=150)
    await bench.reset()
    for seed in (0xACE1, 0x0000):
        first = len(bench.trigs)
        await start_run(bench, dither=True, seed=seed)
        await bench.wait_until(lambda: len(bench.trigs) >= first + 60)
        expected = [SHOT_CYC + d for d in lfsr_dithers(seed, 59)]
        got = intervals(bench.trigs[first:])[:59]
        assert got == expected, f"seed {seed:#x}: {got[:10]} vs {expected[:10]}"
        assert len(set(got)) > 4
        check_boundaries(bench)
        assert bench.idle == 0
        runs = len(bench.stopped)
        bench.pulse("i_abort", bench.cycle + 1)
        await bench.wait_until(lambda: len(bench.stopped) > runs)


# =============================================================================
# Boundary hold
# =============================================================================

@cocotb.test()
async def boundary_hold(dut):
    """A boundary waits for an uncleared bank, counts idle and overrun once."""
    ctxs = [default_ctx(shots_coarse=4, columns=2) for _ in range(4)]
    long_hold = 2000

    def delay(info):
        return long_hold if info["seq"] == 1 else 100

    bench = Bench(dut, ctxs, clear_delay=delay)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.done) >= 5)

    assert set(intervals(bench.trigs)) != {SHOT_CYC}
    check_boundaries(bench)
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"]]
    # column 1 (bank 1) is cleared late, so column 3 waits for it
    done1 = bench.done[1]["cycle"]
    clear_cycle = done1 + long_hold
    trig3 = firsts[3]
    last2 = [s["cycle"] for s in bench.columns()[2]][-1]
    # cleared flag seen in clear_cycle, strobe one cycle later, trigger two after
    assert bench.strobes[3] == clear_cycle + 1, (bench.strobes[3], clear_cycle)
    assert trig3 == clear_cycle + 3
    assert len(bench.overruns) == 1
    assert last2 + SHOT_CYC - 3 <= bench.overruns[0] <= last2 + SHOT_CYC
    assert bench.idle == trig3 - (last2 + SHOT_CYC), (bench.idle, trig3, last2)
    flags = [info["overrun"] for info in bench.done]
    assert flags[:5] == [0, 0, 0, 1, 0], flags


# =============================================================================
# Context binding and column addressing
# =============================================================================

@cocotb.test()
async def ctx_binding(dut):
    """The column binds to the context current one cycle after the strobe."""
    ctxs = [default_ctx(shots_coarse=3, columns=4),
            default_ctx(shots_coarse=5, columns=4),
            default_ctx(shots_coarse=6, columns=4),
            default_ctx(shots_coarse=7, columns=4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 2)
    strobe = bench.strobes[1]
    assert bench.cycle == strobe
    # current slot is 1 in the strobe cycle, 2 one cycle later, 3 after that
    bench.ctx_plan[strobe + 1] = 2
    bench.ctx_plan[strobe + 2] = 3
    await bench.wait_until(lambda: len(bench.done) >= 3)
    groups = bench.columns()
    assert len(groups[0]) == 3 and all(s["ctx"] == 0 for s in groups[0])
    assert len(groups[1]) == 6 and all(s["ctx"] == 2 for s in groups[1])
    assert len(groups[2]) == 7 and all(s["ctx"] == 3 for s in groups[2])
    assert bench.done[1]["ctx"] == 2
    # slot 2 is busy while its column runs and until its bank is cleared
    first1 = groups[1][0]["cycle"]
    assert bench.busy[first1 + 1] & 0b0100
    cleared = bench.done[1]["cycle"] + 100
    assert not bench.busy[cleared + 3] & 0b0100, hex(bench.busy[cleared + 3])
    assert bench.busy[cleared - 3] & 0b0100


@cocotb.test()
async def column_wrap(dut):
    """Addresses step with the new column's count and wrap when out of range."""
    ctxs = [default_ctx(shots_coarse=2, columns=4),
            default_ctx(shots_coarse=2, columns=2),
            default_ctx(shots_coarse=2, columns=64),
            default_ctx(shots_coarse=2, columns=1)]
    bench = Bench(dut, ctxs, clear_delay=50)
    await bench.reset()
    await start_run(bench)
    # three columns 0, 1, 2 on four columns, then two columns
    await bench.wait_until(lambda: len(bench.strobes) >= 4)
    bench.ctx_plan[bench.cycle + 1] = 1
    await bench.wait_until(lambda: len(bench.strobes) >= 7)
    bench.ctx_plan[bench.cycle + 1] = 2
    await bench.wait_until(lambda: len(bench.done) >= 75)
    addrs = [info["addr"] for info in bench.done]
    assert addrs[:7] == [0, 1, 2, 0, 1, 0, 1], addrs[:8]
    assert addrs[7:72] == [(2 + i) % 64 for i in range(65)], addrs[7:20]


# =============================================================================
# Stop and abort
# =============================================================================

async def drain(bench):
    await bench.wait_until(lambda: len(bench.stopped) > 0)
    await bench.wait_cycles(500)


def check_marker(bench, dither=None):
    markers = [s for s in bench.shots if not s["live"]]
    assert len(markers) == 1, markers
    marker = markers[0]
    last = bench.trigs[-1][0]
    assert marker["cycle"] >= last + SHOT_CYC
    assert marker["cycle"] == last + SHOT_CYC + (dither or 0)
    assert marker["first"] == 0
    # the acquisition bank moves off the last bank only once the other is clear
    assert marker["bank"] != bench.live_shots()[-1]["bank"]
    assert bench.done[-1]["cycle"] == marker["cycle"] + 1
    return marker


@cocotb.test()
async def stop_mid_column(dut):
    """Stop completes the column, ends with a marker and goes idle."""
    ctxs = [default_ctx(shots_coarse=6, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=300)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 9)
    stop_cycle = bench.cycle + 3
    bench.pulse("i_stop", stop_cycle)
    await drain(bench)

    groups = bench.columns()
    assert len(groups) == 2 and all(len(g) == 6 for g in groups)
    assert all(t < stop_cycle + 6 * SHOT_CYC for t, _ in bench.trigs)
    check_marker(bench)
    assert [i["drop"] for i in bench.done] == [0, 0]
    assert bench.state_at(stop_cycle + 1) == SEQ_STOPPING
    last_done = bench.done[-1]["cycle"]
    assert bench.stopped[0] == last_done + 300 + 1, (bench.stopped, last_done)
    assert bench.state_at(bench.stopped[0]) == SEQ_IDLE
    assert bench.state_at(bench.stopped[0] - 1) == SEQ_STOPPING
    assert len(bench.stopped) == 1

    # enable from idle starts again at column 0 and bank 0
    ntrig = len(bench.trigs)
    bench.pulse("i_enable", bench.cycle + 1)
    await bench.wait_until(lambda: len(bench.trigs) >= ntrig + 8)
    restart = bench.live_shots()[ntrig]
    assert restart["first"] and restart["bank"] == 0
    assert bench.trigs[ntrig][1] == 0
    await bench.wait_until(lambda: len(bench.done) >= 3)
    assert bench.done[2]["seq"] == 2


@cocotb.test()
async def stop_in_strobe(dut):
    """A stop in the strobe cycle lets that column start as the last one."""
    ctxs = [default_ctx(shots_coarse=4, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=200)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 2)
    bench.hold("i_stop_on_strobe", bench.cycle + 1, bench.cycle + 2000)
    await drain(bench)
    assert len(bench.stops_seen) == 1
    assert bench.stops_seen[0] == bench.strobes[2]
    groups = bench.columns()
    assert len(groups) == 3 and all(len(g) == 4 for g in groups), \
        [len(g) for g in groups]
    check_marker(bench)
    assert len(bench.done) == 3 and all(i["drop"] == 0 for i in bench.done)


@cocotb.test()
async def stop_before_strobe(dut):
    """A stop one cycle before a strobe prevents the boundary."""
    ctxs = [default_ctx(shots_coarse=3, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=200)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 3)
    # the third trigger closes column 0, its boundary strobe is due 110 later
    bench.pulse("i_stop", bench.trigs[2][0] + SHOT_CYC - 3)
    await drain(bench)
    assert len(bench.strobes) == 1
    assert len(bench.columns()) == 1
    check_marker(bench)


@cocotb.test()
async def abort_mid_column(dut):
    """Abort stops at the next shot, drops the column and goes idle."""
    ctxs = [default_ctx(shots_coarse=8, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 11)
    abort_cycle = bench.cycle + 20
    bench.pulse("i_abort", abort_cycle)
    bench.pulse("i_stop", abort_cycle)
    await drain(bench)
    assert bench.trigs[-1][0] < abort_cycle
    assert len(bench.trigs) == 11
    check_marker(bench)
    assert [i["drop"] for i in bench.done] == [0, 1]
    assert bench.state_at(abort_cycle + 1) == SEQ_ABORTING
    assert bench.state_at(bench.stopped[0]) == SEQ_IDLE


@cocotb.test()
async def abort_in_trigger(dut):
    """A trigger in the abort cycle fires and every column in flight drops."""
    ctxs = [default_ctx(shots_coarse=4, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 2)
    # armed during the boundary, so the first shot of column 1 is the last
    bench.hold("i_abort_on_trig", bench.cycle + 1, bench.cycle + 3000)
    await drain(bench)
    assert bench.aborts_seen == [bench.trigs[4][0]]
    assert len(bench.trigs) == 5
    check_marker(bench)
    assert [(i["seq"], i["drop"]) for i in bench.done] == [(0, 1), (1, 1)]


@cocotb.test()
async def abort_in_strobe(dut):
    """An abort in the strobe cycle keeps the strobed column from starting."""
    ctxs = [default_ctx(shots_coarse=4, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 1)
    bench.hold("i_abort_on_strobe", bench.cycle + 1, bench.cycle + 3000)
    await drain(bench)
    assert len(bench.trigs) == 4
    assert len(bench.strobes) == 2
    check_marker(bench)
    assert [(i["seq"], i["drop"]) for i in bench.done] == [(0, 1)]
    assert bench.busy[bench.cycle] == 0


@cocotb.test()
async def enable_in_init(dut):
    """Enable during the init clear starts the run when the clear ends."""
    ctxs = [default_ctx(shots_coarse=3, columns=2) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    bench.init_done = 0
    await bench.reset()
    await bench.wait_cycles(5)
    bench.pulse("i_enable", bench.cycle + 2)
    await bench.wait_cycles(50)
    assert bench.state_at(bench.cycle) == SEQ_INIT and not bench.trigs
    bench.init_done = 1
    await bench.wait_until(lambda: len(bench.trigs) >= 4)
    assert bench.state_at(bench.cycle) == SEQ_RUN
    # enable while running is ignored
    bench.pulse("i_enable", bench.cycle + 1)
    await bench.wait_until(lambda: len(bench.trigs) >= 10)
    assert set(intervals(bench.trigs)) == {SHOT_CYC}
    assert [c for _, c in bench.trigs][:8] == [0, 0, 0, 1, 1, 1, 0, 0]


@cocotb.test()
async def stop_before_first(dut):
    """Stop and abort while idle or before the first column are harmless."""
    bench = Bench(dut, [default_ctx(shots_coarse=2) for _ in range(4)])
    await bench.reset()
    await bench.wait_until(lambda: bench.state_at(bench.cycle) == SEQ_IDLE)
    bench.pulse("i_stop", bench.cycle + 1)
    bench.pulse("i_abort", bench.cycle + 3)
    await bench.wait_cycles(10)
    assert bench.state_at(bench.cycle) == SEQ_IDLE and not bench.stopped
    # enable and stop together: the stop wins and nothing starts
    bench.pulse("i_enable", bench.cycle + 1)
    bench.pulse("i_stop", bench.cycle + 1)
    await bench.wait_cycles(300)
    assert not bench.trigs and bench.state_at(bench.cycle) == SEQ_IDLE
    # enable then stop before the strobe: no column, straight to idle
    bench.pulse("i_enable", bench.cycle + 1)
    bench.pulse("i_stop", bench.cycle + 2)
    await bench.wait_cycles(300)
    assert not bench.trigs and not bench.shots and len(bench.stopped) == 1
    assert bench.state_at(bench.cycle) == SEQ_IDLE


# =============================================================================
# Rate limit
# =============================================================================

@cocotb.test()
async def rate_one_column(dut):
    """With one column the 224-cycle same-column interval binds."""
    ctxs = [default_ctx(shots_coarse=8, columns=1) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 30)
    gaps = intervals(bench.trigs)
    assert set(gaps) == {224}, gaps
    assert bench.idle == sum(g - SHOT_CYC for g in gaps) or \
        bench.idle == sum(g - SHOT_CYC for g in gaps) + \
        (bench.cycle - bench.trigs[-1][0] - SHOT_CYC + 1 if
         bench.cycle - bench.trigs[-1][0] >= SHOT_CYC else 0)
    check_boundaries(bench)


@cocotb.test()
async def rate_two_columns(dut):
    """Across columns the shot timer binds, inside a column the rate limit."""
    ctxs = [default_ctx(shots_coarse=4, columns=2) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 24)
    # A boundary is checked against both possible next addresses (the next
    # one and the wrap to 0), because a commit at the strobe may change the
    # column count.
    firsts = {s["cycle"] for s in bench.live_shots() if s["first"]}
    last = {}
    for index, (t1, col) in enumerate(bench.trigs[:24]):
        if index:
            t0, col0 = bench.trigs[index - 1]
            if t1 in firsts:
                candidates = {0, col0 + 1}
                earliest = max([t0 + SHOT_CYC] + [last[c] + 224 for c in
                                                  candidates if c in last])
            else:
                earliest = max(t0 + SHOT_CYC, last[col] + 224)
            assert t1 == earliest, (index, t0, t1, earliest)
        last[col] = t1


@cocotb.test()
async def rate_bucket(dut):
    """The token bucket limits a column to its depth plus one per refill."""
    ctxs = [default_ctx(shots_coarse=100, columns=1) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 14)
    gaps = intervals(bench.trigs)
    depth, refill = 3, 1000
    assert gaps[:depth - 1] == [224] * (depth - 1), gaps
    assert all(g == refill for g in gaps[depth + 1:]), gaps
    times = [t for t, _ in bench.trigs]
    for i, start in enumerate(times):
        for j in range(i, len(times)):
            span = times[j] - start
            assert j - i + 1 <= depth + span // refill + 1


# =============================================================================
# Reset
# =============================================================================

@cocotb.test()
async def reset_mid_run(dut):
    """Reset in mid-run stops everything, enable in the first cycle after."""
    ctxs = [default_ctx(shots_coarse=3, columns=2) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=150)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.done) >= 2)
    await bench.wait_cycles(37)

    # reset with the engines, which sweep their banks afterwards
    bench.rst_n = 0
    bench.init_done = 0
    await bench.wait_cycles(4)
    first, last = bench.in_reset[0], bench.in_reset[-1]
    bench.rst_n = 1
    release = bench.cycle + 1
    bench.pulse("i_enable", release)
    bench.cleared = [0, 0]
    bench.clear_at = [None, None]
    ntrig, nshots, ndone = len(bench.trigs), len(bench.shots), len(bench.done)
    await bench.wait_cycles(100)
    quiet = range(first + 1, bench.cycle + 1)
    assert not [t for t, _ in bench.trigs if t in quiet]
    assert not [s for s in bench.shots if s["cycle"] in quiet]
    assert not [d for d in bench.done if d["cycle"] in quiet]
    assert not [c for c in bench.strobes if c in quiet]
    assert bench.state_at(last + 1) == SEQ_INIT
    assert release == last + 1
    assert bench.state_at(bench.cycle) == SEQ_INIT

    # the sweep ends, the enable taken in the first cycle runs
    bench.cleared = [1, 1]
    bench.init_done = 1
    await bench.wait_until(lambda: len(bench.done) >= ndone + 2)
    assert bench.trigs[ntrig][1] == 0
    restart = bench.shots[nshots]
    assert restart["live"] and restart["first"] and restart["bank"] == 0
    assert [d["seq"] for d in bench.done[ndone:]] == [0, 1]
    assert bench.idle == 0


# =============================================================================
# Random run
# =============================================================================

@cocotb.test()
async def random_run(dut):
    """Random contexts, clear delays, commits, stops and aborts."""
    rng = random.Random(2026)
    ctxs = [default_ctx(shots_coarse=rng.randint(1, 6),
                        columns=rng.randint(1, 5)) for _ in range(4)]
    bench = Bench(dut, ctxs,
                  clear_delay=lambda info: rng.choice([60, 200, 400, 1500]))
    await bench.reset()
    runs = []
    for _ in range(10):
        seed = rng.randint(0, 0xFFFF)
        dut.i_dither_en.value = 1
        dut.i_dither_seed.value = seed
        await bench.wait_until(lambda: bench.state_at(bench.cycle) == SEQ_IDLE)
        enable = bench.cycle + 2
        bench.pulse("i_enable", enable)
        length = rng.randint(4000, 12000)
        end = enable + length
        # the host commits at some strobes, into a slot that is free
        while bench.cycle < end:
            count = len(bench.strobes)
            await bench.wait_until(lambda: len(bench.strobes) > count or
                                   bench.cycle >= end)
            if len(bench.strobes) > count and rng.random() < 0.4:
                busy = bench.busy[bench.cycle]
                free = [k for k in range(4)
                        if not busy >> k & 1 and k != bench.ctx_cur]
                if free:
                    bench.ctx_plan[bench.cycle + 1] = rng.choice(free)
        kind = rng.choice(["i_stop", "i_abort"])
        bench.pulse(kind, bench.cycle + 1)
        runs.append(dict(enable=enable, seed=seed, kind=kind,
                         cmd=bench.cycle + 1))
        stops = len(bench.stopped)
        await bench.wait_until(lambda: len(bench.stopped) > stops)
        runs[-1]["stopped"] = bench.stopped[-1]
    check_random(bench, runs)
    held = sum(info["overrun"] for info in bench.done)
    dropped = sum(info["drop"] for info in bench.done)
    dut._log.info("%d runs, %d triggers, %d columns, %d held, %d dropped, "
                  "%d slots used", len(runs), len(bench.trigs), len(bench.done),
                  held, dropped, len({s["ctx"] for s in bench.shots}))
    assert held and dropped and len(bench.done) > 50


def check_random(bench, runs):
    strobes = set(bench.strobes)
    last_trig = {}
    for run in runs:
        lo, hi = run["enable"], run["stopped"]
        shots = [s for s in bench.shots if lo <= s["cycle"] <= hi]
        live = [s for s in shots if s["live"]]
        done = [d for d in bench.done if lo <= d["cycle"] <= hi]
        dithers = lfsr_dithers(run["seed"], len(live))
        columns, prev = [], None
        for index, shot in enumerate(live):
            t = shot["cycle"]
            col = [c for tt, c in bench.trigs if tt == t][0]
            if shot["first"]:
                assert t - 2 in strobes
                ctx = bench.ctxs[shot["ctx"]]
                if not columns:
                    addr = 0
                else:
                    step = columns[-1]["addr"] + 1
                    addr = step if step < ctx["columns"] else 0
                assert col == addr, (t, col, addr)
                columns.append(dict(addr=addr, ctx=shot["ctx"],
                                    bank=shot["bank"], first=t, shots=[]))
            column = columns[-1]
            assert shot["ctx"] == column["ctx"] and shot["bank"] == column["bank"]
            column["shots"].append(t)
            if prev is not None:
                earliest = prev + SHOT_CYC + dithers[index - 1]
                if shot["first"]:
                    bank = shot["bank"]
                    rise = max(r for r in bench.rises[bank] if r < t)
                    limit = [last_trig[c] + 224 for c in
                             {0, (columns[-2]["addr"] + 1) % 64}
                             if c in last_trig]
                    expect = max([earliest, rise + 3] + limit)
                    held = rise > earliest - 3
                    pulses = [o for o in bench.overruns if prev < o < t]
                    assert bool(pulses) == held, (t, pulses, rise, earliest)
                    column["overrun"] = int(held)
                else:
                    expect = max(earliest, last_trig[col] + 224)
                assert t == expect, (t, expect, shot)
            else:
                column["overrun"] = 0
            last_trig[col] = t
            prev = t
        # records, one per started column, in order
        assert len(done) == len(columns), (len(done), len(columns))
        abort = run["cmd"] if run["kind"] == "i_abort" else None
        for column, info in zip(columns, done):
            assert info["addr"] == column["addr"]
            assert info["ctx"] == column["ctx"]
            assert info["bank"] == column["bank"]
            assert info["overrun"] == column["overrun"]
            dropped = abort is not None and abort <= info["cycle"] - 1
            assert info["drop"] == int(dropped), (info, abort)
            if not dropped:
                assert len(column["shots"]) == \
                    bench.ctxs[column["ctx"]]["shots_coarse"]
            # the slot stays busy until the column's bank is cleared again
            rise = min(r for r in bench.rises[column["bank"]]
                       if r > info["cycle"])
            for cycle in range(column["first"] + 1, rise):
                assert bench.busy[cycle] >> column["ctx"] & 1, (cycle, column)
        markers = [s for s in shots if not s["live"]]
        assert len(markers) == 1
        assert markers[0]["cycle"] >= live[-1]["cycle"] + SHOT_CYC
    assert len(bench.done) == len({d["seq"] for d in bench.done})
    assert [d["seq"] for d in bench.done] == list(range(len(bench.done)))
