# =============================================================================
# shot_seq_tb.py : cocotb tests of the shot sequencer
# =============================================================================

import bisect
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit.seq.bk_fields import (COL_INFO, SEQ_ABORTING, SEQ_IDLE, SEQ_INIT, SEQ_RUN,
                                SEQ_STOPPING, SHOT, default_ctx, pack_ctx_array,
                                unpack, unpack_col_info, width)

SHOT_CYC = 112
COMMANDS = ("i_enable", "i_stop", "i_abort", "i_stop_on_strobe",
            "i_abort_on_strobe", "i_abort_on_trig")
NEVER = 1 << 60

RECORDED = []

# interval, bucket depth and refill period of the build under test
RATE = tuple(int(v) for v in os.environ.get("BK_SEQ_RATE", "224,64,256").split(","))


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


class RateModel:
    """Minimum interval and token bucket per column, in bench cycles.

    A trigger in cycle T is decided in T - 1 and needs a token in its bucket
    then, the first trigger of a period as well as any other. The refill
    tick falls in every cycle c with c % refill == refill - 1, counted from
    the end of reset, and counts from the cycle after it.
    """

    def __init__(self, interval, depth, refill):
        self.interval, self.depth, self.refill = interval, depth, refill
        self.last = {}
        self.tokens = {}

    def ticks(self, first, end):
        """Tick cycles in [first, end)."""
        if end <= first:
            return 0
        r = self.refill
        return end // r - first // r

    def tokens_at(self, col, cycle):
        value, since = self.tokens.get(col, (self.depth, 0))
        return min(self.depth, value + self.ticks(since, cycle))

    def earliest(self, col, cycle):
        """Earliest trigger of col at or after cycle."""
        t = max(cycle, self.last.get(col, -NEVER) + self.interval)
        while self.tokens_at(col, t - 1) < 1:
            t += 1
        return t

    def fire(self, col, t):
        decide = t - 1
        tick = self.ticks(decide, decide + 1)
        self.tokens[col] = (min(self.depth, self.tokens_at(col, decide) + tick) - 1, t)
        self.last[col] = t


def record(dut, text, *args):
    """Log a measured figure and keep it in the run folder."""
    if not RECORDED:
        open("figures.txt", "w").close()
        RECORDED.append(True)
    line = text % args
    dut._log.info(line)
    with open("figures.txt", "a") as handle:
        handle.write(line + "\n")


def col_ref(column, drop, overrun=0):
    """Expected col_ref_t of a column, zero apart from drop when absent."""
    if column is None:
        return dict(valid=0, addr=0, seq=0, ctx=0, drop=drop, overrun=0)
    return dict(valid=1, addr=column["addr"], seq=column["seq"], ctx=column["ctx"],
                drop=drop, overrun=overrun)


def shot_counts(ctx):
    """Coarse and zoom shots of a context, zero acting as one."""
    return max(1, ctx["shots_coarse"]), max(1, ctx["shots_zoom"])


class ScheduleModel:
    """The interleave, timing and column records of the written rules.

    The model walks the observed shot starts of one run in order. Every
    expected event is computed from the previous trigger, the dither, the
    bench's bank-clear edges, the rate model and the commands, then compared.
    """

    def __init__(self, bench, rate, seq_start=0):
        self.bench = bench
        self.rate = rate
        self.seq = seq_start
        self.periods = []

    def check_run(self, run):
        bench = self.bench
        lo, hi = run["enable"], run.get("stopped", bench.cycle)
        shots = [s for s in bench.shots if lo <= s["cycle"] <= hi]
        stop = min([c for c in bench.stops_seen if lo <= c <= hi], default=NEVER)
        abort = min([c for c in bench.aborts_seen if lo <= c <= hi], default=NEVER)
        dithers = lfsr_dithers(run["seed"], len(shots) + 1) if run.get("dither") \
            else [0] * (len(shots) + 1)

        period = None
        queued = None
        lost = []
        first_period = True
        last_addr = 0
        next_bank = 0
        prev = None
        live = 0
        idle = 0
        done = []

        # sorted copies, searched by bisection because a run can hold tens of
        # thousands of periods
        strobes = sorted(set(bench.strobes))
        rises = {bank: sorted(bench.rises[bank]) for bank in (0, 1)}

        def last_before(values, cycle):
            index = bisect.bisect_left(values, cycle)
            assert index > 0, f"nothing before cycle {cycle}"
            return values[index - 1]

        def earliest():
            return prev + SHOT_CYC + dithers[live - 1]

        def delay(t, coarse):
            # a trigger of a period with a coarse pass adds its delay
            return t - earliest() if coarse else 0

        # the zoom column adds the hold of its own coarse boundary
        def close(cycle):
            dropped = int(abort <= cycle - 1)
            zoom = period["zoom"]
            done.append(dict(
                cycle=cycle, bank=period["bank"],
                coarse=col_ref(period["coarse"], dropped, period["overrun"]),
                zoom=col_ref(zoom, dropped, (zoom or {}).get("held", 0) | period["overrun"])))

        index = 0
        while True:
            shot = shots[index] if index < len(shots) else None
            if shot is None and abort == NEVER:
                assert "stopped" not in run or (period is None and queued is None), \
                    f"run ended with passes left at {hi}"
                break
            left = period is not None and (period["coarse_left"] or period["zoom_left"])

            # next shot of the running period
            if left:
                zoom = period["zoom_left"] > 0 and (period["turn_zoom"] or
                                                    period["coarse_left"] == 0)
                info = period["zoom"] if zoom else period["coarse"]
                t = self.rate.earliest(info["addr"], earliest())
                if t <= abort:
                    if shot is None:
                        break
                    expect = dict(cycle=t, live=1, first=0, zoom=int(zoom),
                                  column=info["addr"], ctx=info["ctx"],
                                  bank=period["bank"])
                    got = {k: shot[k] for k in expect}
                    assert got == expect, f"shot {got} expected {expect}"
                    idle += delay(t, period["coarse"] is not None)
                    self.rate.fire(info["addr"], t)
                    period["zoom_left" if zoom else "coarse_left"] -= 1
                    period["turn_zoom"] = not zoom
                    period["shots"].append((t, int(zoom), info["addr"]))
                    prev, live, index = t, live + 1, index + 1
                    continue

            # abort: end marker after the period in flight
            if abort < NEVER and (shot is None or shot["cycle"] > abort):
                # the running coarse column and the queued one never fire a zoom pass
                count = int(period is not None and period["coarse"] is not None) \
                    + int(queued is not None)
                if count:
                    lost.append((abort + 1, count))
                if period is not None:
                    t = max(earliest(), abort + 2)
                    assert shot is not None and not shot["live"] and shot["cycle"] == t, \
                        f"abort marker {shot} expected at {t}"
                    assert shot["bank"] != period["bank"]
                    close(t + 1)
                    index += 1
                assert index == len(shots), shots[index:]
                break

            if shot is None:
                break

            # period boundary
            if shot["live"]:
                assert shot["first"], f"unexpected shot {shot}"
                t_obs = shot["cycle"]
                strobe = last_before(strobes, t_obs)
                coarse_on = strobe - 1 < stop
                assert coarse_on or queued is not None, f"period at {t_obs} without passes"
                bound = bench.ctx_at(strobe + 1)
                ahead = bench.ctx_at(strobe - 1)

                def address(slot):
                    if first_period:
                        return 0
                    step = last_addr + 1
                    return step if step < bench.ctxs[slot]["columns"] else 0

                lead_ahead = queued["addr"] if queued else address(ahead)
                lead = queued["addr"] if queued else address(bound)
                bank = next_bank
                if prev is None:
                    t_strobe, held = t_obs, False
                else:
                    rise = last_before(rises[bank], t_obs)
                    t_strobe = max(earliest(), rise + 3,
                                   self.rate.earliest(lead_ahead, earliest()))
                    if t_strobe - 3 == stop:
                        t_strobe += 1
                    # after a skipped period the running-state check saw the other bank
                    held = (rise > earliest() - 3 and earliest() - 3 <= min(rise - 1, stop)
                            and period is not None)
                t = max(t_strobe, self.rate.earliest(lead, t_strobe))
                assert t_obs == t, f"first shot at {t_obs}, expected {t} (strobe {strobe})"
                assert strobe == t_strobe - 2, f"strobe {strobe} expected {t_strobe - 2}"
                pulses = [o for o in bench.overruns if prev is not None and prev < o < t]
                assert len(pulses) == int(held), (t, pulses, held)
                if prev is not None:
                    idle += delay(t, coarse_on)
                if period is not None:
                    close(t + 1)

                coarse = None
                if coarse_on:
                    coarse = dict(addr=address(bound), seq=self.seq, ctx=bound,
                                  held=int(held))
                    self.seq = (self.seq + 1) & 0xFFFF
                    last_addr = coarse["addr"]
                zoom = queued
                queued = period["coarse"] if period is not None else None
                n_coarse = shot_counts(bench.ctxs[bound])[0] if coarse else 0
                n_zoom = shot_counts(bench.ctxs[zoom["ctx"]])[1] if zoom else 0
                period = dict(coarse=coarse, zoom=zoom, bank=bank, overrun=int(held),
                              coarse_left=n_coarse, zoom_left=n_zoom,
                              turn_zoom=zoom is not None, shots=[], first=t)
                self.periods.append(period)
                next_bank ^= 1
                first_period = False

                info = zoom if zoom else coarse
                expect = dict(cycle=t, live=1, first=1, zoom=int(zoom is not None),
                              column=info["addr"], ctx=info["ctx"], bank=bank)
                got = {k: shot[k] for k in expect}
                assert got == expect, f"first shot {got} expected {expect}"
                self.rate.fire(lead, t)
                period["zoom_left" if zoom else "coarse_left"] -= 1
                period["turn_zoom"] = zoom is None
                period["shots"].append((t, int(zoom is not None), lead))
                prev, live, index = t, live + 1, index + 1
                continue

            # end marker of a stopped run, or a period skipped in the drain
            assert period is not None and queued is None and stop < NEVER, \
                f"unexpected marker {shot}"
            t = max(earliest(), stop + 2)
            assert shot["cycle"] == t, f"marker at {shot['cycle']}, expected {t}"
            assert shot["bank"] != period["bank"] and shot["first"] == 0
            close(t + 1)
            if period["coarse"] is not None:
                queued = period["coarse"]
                next_bank ^= 1
            period = None
            index += 1

        # column records, one per period
        observed = [d for d in bench.done if lo <= d["cycle"] <= hi]
        keys = ("cycle", "bank", "coarse", "zoom")
        got = [{k: d[k] for k in keys} for d in observed]
        done = [d for d in done if d["cycle"] <= hi]
        assert got == done, f"col_done {got} expected {done}"
        check_zoom_columns(observed)
        seen_lost = [e for e in bench.lost if lo <= e[0] <= hi]
        assert seen_lost == lost, f"lost columns {seen_lost} expected {lost}"
        if "stopped" in run:
            check_columns_end(observed, seen_lost)
            measured = bench.idle_at(hi) - bench.idle_at(lo)
            assert measured == idle, f"idle {measured}, expected {idle}"
        return dict(idle=idle, triggers=live, periods=len(done))


# =============================================================================
# Bench
# =============================================================================

class Trace:
    """A value noted when it changes, read back for any later cycle."""

    def __init__(self):
        self.cycles, self.values = [0], [0]

    def note(self, cycle, value):
        if value != self.values[-1]:
            self.cycles.append(cycle)
            self.values.append(value)

    def __getitem__(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]


class Bench:
    """Drives commands and a bank-clear model, and records every event."""

    def __init__(self, dut, ctxs=None, clear_delay=300, close_delay=None):
        self.dut = dut
        self.cycle = 0
        self.ctxs = ctxs or [default_ctx() for _ in range(4)]
        self.clear_delay = clear_delay
        self.cleared = [1, 1]
        self.clear_at = [None, None]
        # With close_delay, a period stays in the DSP path after its
        # col_done for that long, and its bank counts as cleared only once
        # it has left, as the core combines the two.
        self.close_delay = close_delay
        self.flight = [0, 0]
        self.close_at = [None, None]
        self.init_done = 1
        self.ctx_cur = 0
        self.ctx_plan = {}
        self.ctx_hist = [(0, 0)]
        self.cmds = {}
        self.trigs = []
        self.strobes = []
        self.shots = []
        self.done = []
        self.overruns = []
        self.stopped = []
        self.lost = []
        self.states = []
        self.stops_seen = []
        self.aborts_seen = []
        self.busy = Trace()
        self.version = 0
        self.driven = {}
        self.idle = 0
        self.idle_hist = [(0, 0)]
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
        self.driven = {"i_rst_n": 1, "i_ctx_cur": 0, "i_bank_clear": 0, "i_init_done": 0}
        self.driven.update({name: 0 for name in COMMANDS})
        cocotb.start_soon(self._loop())

    def set_ctx(self, index, ctx):
        self.ctxs[index] = ctx
        self.dut.i_ctx.value = pack_ctx_array(self.ctxs)

    def delay_for(self, info):
        if callable(self.clear_delay):
            return self.clear_delay(info)
        return self.clear_delay

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            now = self.cycle

            self._drive("i_rst_n", self.rst_n)
            active = self.cmds.pop(now, set())
            for name in COMMANDS:
                self._drive(name, 1 if name in active else 0)
            ready = [0, 0]
            for bank in range(2):
                edge = False
                if self.clear_at[bank] is not None and self.clear_at[bank] <= now:
                    self.cleared[bank] = 1
                    self.clear_at[bank] = None
                    edge = True
                if self.close_at[bank] is not None and self.close_at[bank] <= now:
                    self.flight[bank] = 0
                    self.close_at[bank] = None
                    edge = True
                ready[bank] = self.cleared[bank] & (1 - self.flight[bank])
                if edge and ready[bank]:
                    self.rises[bank].append(now)
            self._drive("i_bank_clear", ready[0] | (ready[1] << 1))
            self._drive("i_init_done", self.init_done)
            if now in self.ctx_plan:
                self.ctx_cur = self.ctx_plan.pop(now)
            if self.ctx_cur != self.ctx_hist[-1][1]:
                self.ctx_hist.append((now, self.ctx_cur))
            self._drive("i_ctx_cur", self.ctx_cur)

            await ReadOnly()
            if int(dut.o_activity.value) or not self.states:
                self._sample(now)

    def _sample(self, now):
        dut = self.dut
        self.version += 1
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
            shot["column"] = int(dut.o_column.value)
            shot["acq_bank"] = int(dut.o_acq_bank.value)
            self.shots.append(shot)
            # the engine drops its cleared flag once the bank is acquiring
            if shot["live"] and shot["first"]:
                self.cleared[shot["bank"]] = 0
        if int(dut.o_col_done.value):
            info = unpack_col_info(int(dut.o_col_info.value))
            info["cycle"] = now
            self.done.append(info)
            self.clear_at[info["bank"]] = now + self.delay_for(info)
            if self.close_delay is not None:
                self.flight[info["bank"]] = 1
                self.close_at[info["bank"]] = now + self.close_delay
        if int(dut.o_overrun.value):
            self.overruns.append(now)
        if int(dut.o_stopped.value):
            self.stopped.append(now)
        if int(dut.o_lost_valid.value):
            self.lost.append((now, int(dut.o_lost_count.value)))
        if int(dut.o_stop_seen.value):
            self.stops_seen.append(now)
        if int(dut.o_abort_seen.value):
            self.aborts_seen.append(now)
        self.busy.note(now, int(dut.o_ctx_busy.value))
        idle = int(dut.o_idle_cycles.value)
        if idle != self.idle:
            self.idle_hist.append((now, idle))
        self.idle = idle

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.i_clk)

    async def wait_until(self, predicate, limit=400000):
        # the predicate is evaluated after every sampled cycle and otherwise
        # every 64 cycles, because the record lists grow long
        start = self.cycle
        seen = None
        while True:
            if seen != self.version or self.cycle % 64 == 0:
                seen = self.version
                if predicate():
                    return
            assert self.cycle - start < limit, "time-out waiting for condition"
            await RisingEdge(self.dut.i_clk)

    def state_at(self, cycle):
        value = None
        for when, state in self.states:
            if when <= cycle:
                value = state
        return value

    def ctx_at(self, cycle):
        return [v for c, v in self.ctx_hist if c <= cycle][-1]

    def idle_at(self, cycle):
        return [v for c, v in self.idle_hist if c <= cycle][-1]

    def live_shots(self):
        return [s for s in self.shots if s["live"]]

    def periods(self):
        """Live shots grouped by period, split at first flags."""
        groups = []
        for shot in self.live_shots():
            if shot["first"]:
                groups.append([])
            groups[-1].append(shot)
        return groups


async def start_run(bench, dither=False, seed=0):
    """Enable from idle and return the run record for the model."""
    dut = bench.dut
    dut.i_dither_en.value = int(dither)
    dut.i_dither_seed.value = seed
    await bench.wait_until(lambda: bench.state_at(bench.cycle) == SEQ_IDLE)
    enable = bench.cycle + 2
    bench.pulse("i_enable", enable)
    count = len(bench.trigs)
    await bench.wait_until(lambda: len(bench.trigs) > count)
    return dict(enable=enable, seed=seed, dither=dither)


async def finish(bench, run):
    """Wait for the stopped pulse of a run and note it."""
    count = len([c for c in bench.stopped if c >= run["enable"]])
    await bench.wait_until(lambda: len([c for c in bench.stopped
                                        if c >= run["enable"]]) > count)
    run["stopped"] = [c for c in bench.stopped if c >= run["enable"]][0]
    return run


def intervals(trigs):
    return [b[0] - a[0] for a, b in zip(trigs, trigs[1:])]


def passes(group):
    """Zoom flag and column of every shot of a period."""
    return [(s["zoom"], s["column"]) for s in group]


def interleave(zoom_col, zoom_shots, coarse_col, coarse_shots):
    """Written order: zoom first, alternate, then the rest of the longer pass."""
    out, turn_zoom = [], True
    while zoom_shots or coarse_shots:
        if zoom_shots and (turn_zoom or not coarse_shots):
            out.append((1, zoom_col))
            zoom_shots -= 1
            turn_zoom = False
        else:
            out.append((0, coarse_col))
            coarse_shots -= 1
            turn_zoom = True
    return out


def check_strobes(bench):
    """Every strobe two cycles before a period's first trigger."""
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"]]
    assert bench.strobes[:len(firsts)] == [c - 2 for c in firsts], \
        f"strobes {bench.strobes[:8]} firsts {firsts[:8]}"


REF_KEYS = ("addr", "seq", "ctx")


def check_zoom_columns(dones):
    """The zoom column of period k is the coarse column of period k - 2.

    When a stop falls into the first period, period 1 is skipped and the
    next record carries column 0 as its zoom column.
    """
    for k, info in enumerate(dones):
        zoom = info["zoom"]
        skipped = k == 1 and not info["coarse"]["valid"]
        source = 0 if skipped else k - 2
        if source < 0:
            assert not zoom["valid"], (k, info)
            continue
        coarse = dones[source]["coarse"]
        assert zoom["valid"] == coarse["valid"], (k, info, dones[source])
        assert info["bank"] == dones[source]["bank"], (k, info, dones[source])
        if zoom["valid"]:
            assert {key: zoom[key] for key in REF_KEYS} == \
                {key: coarse[key] for key in REF_KEYS}, (k, zoom, coarse)


def check_columns_end(dones, lost):
    """Every column started in a run ends once, in a record or as lost.

    A column ends as the zoom column of a record, dropped or not, or it is
    counted in the lost pulses. Nothing else may end it, and no column ends
    twice.
    """
    started = [d["coarse"]["seq"] for d in dones if d["coarse"]["valid"]]
    zoomed = [d["zoom"]["seq"] for d in dones if d["zoom"]["valid"]]
    assert len(set(zoomed)) == len(zoomed), f"zoom columns repeated: {zoomed}"
    assert set(zoomed) <= set(started), (zoomed, started)
    missing = len(started) - len(zoomed)
    counted = sum(count for _, count in lost)
    assert counted == missing, f"{counted} columns lost, {missing} without a zoom record"


def lost_counts(bench):
    return [count for _, count in bench.lost]


def period_drops(bench):
    """Drop flag of every record, checked equal on both columns."""
    drops = []
    for info in bench.done:
        assert info["coarse"]["drop"] == info["zoom"]["drop"], info
        drops.append(info["coarse"]["drop"])
    return drops


def valids(bench):
    """Valid flags of the coarse and the zoom column of every record."""
    return [(info["coarse"]["valid"], info["zoom"]["valid"]) for info in bench.done]


def check_model(bench, runs, seq_start=0):
    model = ScheduleModel(bench, RateModel(*RATE), seq_start)
    return [model.check_run(run) for run in runs], model


# =============================================================================
# Trigger spacing and interleave
# =============================================================================

@cocotb.test()
async def spacing_no_dither(dut):
    """Triggers 112 cycles apart, interleave, banks, parity and col_done."""
    ctxs = [default_ctx(shots_coarse=5, shots_zoom=5, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=200)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 70)
    check_model(bench, [run])

    assert set(intervals(bench.trigs)) == {SHOT_CYC}, intervals(bench.trigs)
    check_strobes(bench)
    assert bench.idle == 0

    # two coarse-only periods, then column k with column k-2's zoom pass
    groups = bench.periods()
    assert passes(groups[0]) == interleave(None, 0, 0, 5)
    assert passes(groups[1]) == interleave(None, 0, 1, 5)
    for k, group in enumerate(groups[2:-1], start=2):
        assert passes(group) == interleave((k - 2) % 3, 5, k % 3, 5), (k, passes(group))
    for k, group in enumerate(groups[:-1]):
        assert all(s["bank"] == k % 2 and s["acq_bank"] == k % 2 for s in group)
        assert all(s["ctx"] == 0 for s in group)
    parities = [s["parity"] for s in bench.live_shots()]
    assert all(a != b for a, b in zip(parities, parities[1:]))

    # col_done one cycle after the next period's first trigger
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"]]
    for k, info in enumerate(bench.done):
        coarse, zoom = info["coarse"], info["zoom"]
        assert info["cycle"] == firsts[k + 1] + 1
        assert (coarse["valid"], coarse["seq"], coarse["addr"], info["bank"]) == \
            (1, k, k % 3, k % 2)
        if k >= 2:
            assert (zoom["valid"], zoom["seq"], zoom["addr"]) == (1, k - 2, (k - 2) % 3)
        else:
            assert zoom == dict(valid=0, addr=0, seq=0, ctx=0, drop=0, overrun=0), zoom
        assert not any(c["drop"] or c["overrun"] for c in (coarse, zoom))
    assert len(bench.overruns) == 0


@cocotb.test()
async def spacing_dither(dut):
    """Dither from the 16-bit LFSR, and a zero seed that loads as one."""
    ctxs = [default_ctx(shots_coarse=7, shots_zoom=7, columns=4) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=150)
    await bench.reset()
    runs = []
    for seed in (0xACE1, 0x0000):
        first = len(bench.trigs)
        run = await start_run(bench, dither=True, seed=seed)
        await bench.wait_until(lambda: len(bench.trigs) >= first + 60)
        expected = [SHOT_CYC + d for d in lfsr_dithers(seed, 59)]
        got = intervals(bench.trigs[first:])[:59]
        assert got == expected, f"seed {seed:#x}: {got[:10]} vs {expected[:10]}"
        assert len(set(got)) > 4
        assert bench.idle == 0
        bench.pulse("i_abort", bench.cycle + 1)
        runs.append(await finish(bench, run))
    check_model(bench, runs)
    check_strobes(bench)


# =============================================================================
# Boundary hold
# =============================================================================

@cocotb.test()
async def boundary_hold(dut):
    """A boundary waits for an uncleared bank, counts idle and overrun once."""
    ctxs = [default_ctx(shots_coarse=4, shots_zoom=4, columns=2) for _ in range(4)]
    long_hold = 2000

    def delay(info):
        return long_hold if info["coarse"]["valid"] and info["coarse"]["seq"] == 1 else 100

    bench = Bench(dut, ctxs, clear_delay=delay)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.done) >= 6)
    check_model(bench, [run])

    check_strobes(bench)
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"]]
    # period 1 (bank 1) is cleared late, so period 3 waits for it
    clear_cycle = bench.done[1]["cycle"] + long_hold
    last2 = bench.periods()[2][-1]["cycle"]
    assert bench.strobes[3] == clear_cycle + 1, (bench.strobes[3], clear_cycle)
    assert firsts[3] == clear_cycle + 3
    assert len(bench.overruns) == 1
    assert last2 + SHOT_CYC - 3 <= bench.overruns[0] <= last2 + SHOT_CYC
    assert bench.idle == firsts[3] - (last2 + SHOT_CYC), (bench.idle, firsts[3], last2)
    # column 3 is flagged at its coarse pass and again at its zoom pass
    assert [info["coarse"]["overrun"] for info in bench.done][:6] == [0, 0, 0, 1, 0, 0]
    assert [info["zoom"]["overrun"] for info in bench.done][:6] == [0, 0, 0, 1, 0, 1]
    assert [info["zoom"]["seq"] for info in bench.done][3:6] == [1, 2, 3]


# =============================================================================
# Context binding and column addressing
# =============================================================================

@cocotb.test()
async def ctx_binding(dut):
    """A column binds at the strobe and keeps its context for its zoom pass."""
    ctxs = [default_ctx(shots_coarse=3, shots_zoom=2, columns=4),
            default_ctx(shots_coarse=5, shots_zoom=1, columns=4),
            default_ctx(shots_coarse=6, shots_zoom=4, columns=4),
            default_ctx(shots_coarse=2, shots_zoom=7, columns=4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 2)
    strobe = bench.strobes[1]
    assert bench.cycle == strobe
    # current slot is 1 in the strobe cycle, 2 one cycle later, 3 after that
    bench.ctx_plan[strobe + 1] = 2
    bench.ctx_plan[strobe + 2] = 3
    await bench.wait_until(lambda: len(bench.done) >= 5)
    check_model(bench, [run])

    groups = bench.periods()
    assert passes(groups[0]) == interleave(None, 0, 0, 3)
    assert passes(groups[1]) == interleave(None, 0, 1, 6)
    # columns 0 and 1 fire their zoom passes with their own contexts
    assert passes(groups[2]) == interleave(0, 2, 2, 2)
    assert passes(groups[3]) == interleave(1, 4, 3, 2)
    assert [s["ctx"] for s in groups[3]] == [2, 3, 2, 3, 2, 2]
    assert bench.done[1]["coarse"]["ctx"] == 2
    assert [info["zoom"]["ctx"] for info in bench.done[2:5]] == [0, 2, 3]

    # slot 2 is busy from column 1's first shot until its zoom bank is cleared
    first1 = groups[1][0]["cycle"]
    cleared = bench.done[3]["cycle"] + 100
    assert all(bench.busy[c] & 0b0100 for c in range(first1 + 1, cleared))
    assert not bench.busy[cleared + 3] & 0b0100, hex(bench.busy[cleared + 3])


@cocotb.test()
async def ctx_held_to_close(dut):
    """A slot stays busy after its bank's clear until the period leaves the DSP path."""
    ctxs = [default_ctx(shots_coarse=20, shots_zoom=20, columns=4) for _ in range(4)]
    clear, close = 100, 2500
    bench = Bench(dut, ctxs, clear_delay=clear, close_delay=close)
    await bench.reset()
    run = await start_run(bench)

    # a commit at every strobe into the lowest free slot, as the host does
    taken = {}
    while len(bench.done) < 9:
        count = len(bench.strobes)
        await bench.wait_until(lambda: len(bench.strobes) > count or len(bench.done) >= 9)
        if len(bench.strobes) == count:
            break
        strobe = bench.strobes[-1]
        assert bench.cycle == strobe
        busy = bench.busy[strobe]
        free = [s for s in range(4) if s != bench.ctx_cur and not busy >> s & 1]
        assert free, f"no free slot at the strobe of cycle {strobe}, busy {busy:04b}"
        taken[strobe] = free
        bench.ctx_plan[strobe + 1] = free[0]
    check_model(bench, [run])

    # With a commit from the first strobe on, every strobe from the fourth
    # finds exactly one free slot, that of the zoom column of the period
    # that last used the new period's bank.
    for strobe in sorted(taken)[3:]:
        assert len(taken[strobe]) == 1, (strobe, taken[strobe])
    for info in bench.done[2:8]:
        slot = info["zoom"]["ctx"]
        assert info["zoom"]["valid"]
        ended = info["cycle"] + close
        # busy through the engines' clear and up to the period's close
        assert all(bench.busy[c] >> slot & 1 for c in range(info["cycle"], ended)), info
        assert not bench.busy[ended + 3] >> slot & 1, (info, hex(bench.busy[ended + 3]))


@cocotb.test()
async def column_commit(dut):
    """A column-count commit never redirects a zoom pass."""
    ctxs = [default_ctx(shots_coarse=2, shots_zoom=2, columns=4),
            default_ctx(shots_coarse=2, shots_zoom=2, columns=2),
            default_ctx(shots_coarse=2, shots_zoom=2, columns=64),
            default_ctx(shots_coarse=2, shots_zoom=2, columns=1)]
    bench = Bench(dut, ctxs, clear_delay=50)
    await bench.reset()
    run = await start_run(bench)
    # columns 0 to 3 on four columns, then two columns from period 4 on
    await bench.wait_until(lambda: len(bench.strobes) >= 5)
    bench.ctx_plan[bench.cycle + 1] = 1
    await bench.wait_until(lambda: len(bench.strobes) >= 9)
    bench.ctx_plan[bench.cycle + 1] = 2
    await bench.wait_until(lambda: len(bench.done) >= 75)
    check_model(bench, [run])

    addrs = [info["coarse"]["addr"] for info in bench.done]
    assert addrs[:8] == [0, 1, 2, 3, 0, 1, 0, 1], addrs[:8]
    assert addrs[8:72] == [(2 + i) % 64 for i in range(64)], addrs[8:20]
    zooms = [[c for z, c in passes(g) if z] for g in bench.periods()]
    # periods 4 and 5 still fire the stored columns 2 and 3
    assert zooms[4] == [2, 2] and zooms[5] == [3, 3], zooms[:8]
    assert zooms[6] == [0, 0] and zooms[9] == [1, 1], zooms[:10]
    assert [info["zoom"]["addr"] for info in bench.done[4:8]] == [2, 3, 0, 1]


# =============================================================================
# Stop and abort
# =============================================================================

def check_delivered(bench, periods):
    """Every started column has fired its full zoom pass, in its own context."""
    started = [p["coarse"] for p in periods if p["coarse"]]
    zoomed = {}
    for period in periods:
        if period["zoom"]:
            count = len([s for s in period["shots"] if s[1]])
            zoomed[period["zoom"]["seq"]] = count
    for column in started:
        want = shot_counts(bench.ctxs[column["ctx"]])[1]
        assert zoomed.get(column["seq"]) == want, (column, zoomed)
    return len(started)


def check_marker(bench, run):
    markers = [s for s in bench.shots
               if not s["live"] and run["enable"] <= s["cycle"] <= run["stopped"]]
    assert len(markers) >= 1, markers
    marker = markers[-1]
    assert bench.done[-1]["cycle"] == marker["cycle"] + 1
    return markers


@cocotb.test()
async def stop_mid_run(dut):
    """Stop finishes the period, runs zoom-only periods and goes idle."""
    ctxs = [default_ctx(shots_coarse=6, shots_zoom=6, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=300)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 30)
    stop_cycle = bench.cycle + 3
    bench.pulse("i_stop", stop_cycle)
    await finish(bench, run)
    await bench.wait_cycles(500)
    _, model = check_model(bench, [run])

    # periods 0 to 3 carry columns 0 to 3, periods 4 and 5 are zoom-only
    groups = bench.periods()
    assert len(groups) == 6, [passes(g) for g in groups]
    assert passes(groups[3]) == interleave(1, 6, 0, 6)
    assert passes(groups[4]) == interleave(2, 6, None, 0)
    assert passes(groups[5]) == interleave(0, 6, None, 0)
    assert check_delivered(bench, model.periods) == 4
    assert len(check_marker(bench, run)) == 1
    # the zoom-only periods name columns 2 and 3 and are not dropped
    assert period_drops(bench) == [0] * 6
    assert not bench.lost
    assert valids(bench) == [(1, 0), (1, 0), (1, 1), (1, 1), (0, 1), (0, 1)]
    assert [(i["zoom"]["seq"], i["zoom"]["addr"]) for i in bench.done[4:]] == [(2, 2), (3, 0)]
    assert all(i["coarse"] == dict(valid=0, addr=0, seq=0, ctx=0, drop=0, overrun=0)
               for i in bench.done[4:])
    assert bench.state_at(stop_cycle + 1) == SEQ_STOPPING
    last_done = bench.done[-1]["cycle"]
    assert bench.stopped[0] == last_done + 300 + 1, (bench.stopped, last_done)
    assert bench.state_at(bench.stopped[0]) == SEQ_IDLE
    assert bench.state_at(bench.stopped[0] - 1) == SEQ_STOPPING
    assert len(bench.stopped) == 1
    assert bench.busy[bench.cycle] == 0

    # enable from idle starts again at column 0 and bank 0, coarse only
    ntrig = len(bench.trigs)
    run2 = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= ntrig + 8)
    restart = bench.live_shots()[ntrig]
    assert restart["first"] and restart["bank"] == 0 and restart["zoom"] == 0
    assert bench.trigs[ntrig][1] == 0
    await bench.wait_until(lambda: len(bench.done) >= 8)
    assert bench.done[6]["coarse"]["seq"] == 4 and not bench.done[6]["zoom"]["valid"]
    check_model(bench, [run, run2])


@cocotb.test()
async def stop_first_period(dut):
    """A stop in the first period still fires column 0's zoom pass."""
    ctxs = [default_ctx(shots_coarse=6, shots_zoom=5, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=400)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 3)
    bench.pulse("i_stop", bench.cycle + 5)
    await finish(bench, run)
    _, model = check_model(bench, [run])

    # no period 1: the zoom pass waits for bank 0 to be processed
    groups = bench.periods()
    assert len(groups) == 2
    assert passes(groups[0]) == interleave(None, 0, 0, 6)
    assert passes(groups[1]) == interleave(0, 5, None, 0)
    assert [s["bank"] for s in groups[1]] == [0] * 5
    assert check_delivered(bench, model.periods) == 1
    markers = check_marker(bench, run)
    assert len(markers) == 2 and markers[0]["bank"] == 1
    assert groups[1][0]["cycle"] == bench.done[0]["cycle"] + 400 + 3
    assert period_drops(bench) == [0, 0]
    assert valids(bench) == [(1, 0), (0, 1)]
    assert not bench.lost
    assert [(i["zoom"]["seq"], i["zoom"]["addr"], i["bank"]) for i in bench.done] == \
        [(0, 0, 0), (0, 0, 0)]
    assert not bench.overruns and bench.idle == 0


@cocotb.test()
async def stop_in_strobe(dut):
    """A stop in the strobe cycle lets that column start as the last one."""
    ctxs = [default_ctx(shots_coarse=4, shots_zoom=4, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=200)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 2)
    bench.hold("i_stop_on_strobe", bench.cycle + 1, bench.cycle + 2000)
    await finish(bench, run)
    _, model = check_model(bench, [run])
    assert bench.stops_seen == bench.strobes[2:5]
    assert check_delivered(bench, model.periods) == 3
    assert len(bench.periods()) == 5
    assert len(check_marker(bench, run)) == 1
    assert period_drops(bench) == [0] * 5
    assert valids(bench) == [(1, 0), (1, 0), (1, 1), (0, 1), (0, 1)]


@cocotb.test()
async def stop_before_strobe(dut):
    """A stop one cycle before a strobe starts no further column."""
    ctxs = [default_ctx(shots_coarse=3, shots_zoom=3, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=200)
    await bench.reset()
    runs = []
    # the stop lands in the decision cycle of the strobe of period 1, then 3
    for triggers, strobes in ((3, 2), (12, 5)):
        first_trig, first_strobe = len(bench.trigs), len(bench.strobes)
        run = await start_run(bench)
        await bench.wait_until(lambda: len(bench.trigs) >= first_trig + triggers)
        bench.pulse("i_stop", bench.trigs[-1][0] + SHOT_CYC - 3)
        runs.append(await finish(bench, run))
        assert len(bench.strobes) - first_strobe == strobes
    _, model = check_model(bench, runs)
    assert check_delivered(bench, model.periods) == 1 + 3


@cocotb.test()
async def abort_mid_column(dut):
    """Abort stops at the next shot, drops the period and goes idle."""
    ctxs = [default_ctx(shots_coarse=8, shots_zoom=8, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 11)
    abort_cycle = bench.cycle + 20
    bench.pulse("i_abort", abort_cycle)
    bench.pulse("i_stop", abort_cycle)
    await finish(bench, run)
    check_model(bench, [run])
    assert bench.trigs[-1][0] < abort_cycle
    assert len(bench.trigs) == 11
    assert len(check_marker(bench, run)) == 1
    assert period_drops(bench) == [0, 1]
    assert valids(bench) == [(1, 0), (1, 0)]
    # columns 0 and 1 never fire their zoom passes
    assert bench.lost == [(abort_cycle + 1, 2)], bench.lost
    assert bench.state_at(abort_cycle + 1) == SEQ_ABORTING
    assert bench.state_at(bench.stopped[0]) == SEQ_IDLE


@cocotb.test()
async def abort_in_zoom(dut):
    """Abort during the interleave drops the period and every queued pass."""
    ctxs = [default_ctx(shots_coarse=5, shots_zoom=5, columns=4) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 10 + 7)
    bench.pulse("i_abort", bench.cycle + 30)
    await finish(bench, run)
    check_model(bench, [run])
    assert len(bench.trigs) == 17
    assert [i["coarse"]["addr"] for i in bench.done] == [0, 1, 2]
    assert period_drops(bench) == [0, 0, 1]
    # column 1 waits for its zoom pass and is dropped without a period
    assert bench.done[2]["zoom"]["valid"] and bench.done[2]["zoom"]["addr"] == 0
    # columns 1 and 2 are lost, column 0 ends in the dropped record
    assert lost_counts(bench) == [2]
    await bench.wait_cycles(300)
    assert bench.busy[bench.cycle] == 0


@cocotb.test()
async def abort_in_trigger(dut):
    """A trigger in the abort cycle fires and every period in flight drops."""
    ctxs = [default_ctx(shots_coarse=4, shots_zoom=4, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 2)
    # armed during the boundary, so the first shot of period 1 is the last
    bench.hold("i_abort_on_trig", bench.cycle + 1, bench.cycle + 3000)
    await finish(bench, run)
    check_model(bench, [run])
    assert bench.aborts_seen == [bench.trigs[4][0]]
    assert len(bench.trigs) == 5
    assert len(check_marker(bench, run)) == 1
    assert [i["coarse"]["seq"] for i in bench.done] == [0, 1]
    assert period_drops(bench) == [1, 1]
    assert bench.lost == [(bench.aborts_seen[0] + 1, 2)], bench.lost


@cocotb.test()
async def abort_in_strobe(dut):
    """An abort in the strobe cycle keeps the strobed period from starting."""
    ctxs = [default_ctx(shots_coarse=4, shots_zoom=4, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=250)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= 1)
    bench.hold("i_abort_on_strobe", bench.cycle + 1, bench.cycle + 3000)
    await finish(bench, run)
    check_model(bench, [run])
    assert len(bench.trigs) == 4
    assert len(bench.strobes) == 2
    assert len(check_marker(bench, run)) == 1
    assert [i["coarse"]["seq"] for i in bench.done] == [0]
    assert period_drops(bench) == [1]
    # the strobed column never binds, so only column 0 is lost
    assert bench.lost == [(bench.aborts_seen[0] + 1, 1)], bench.lost
    assert bench.busy[bench.cycle] == 0


@cocotb.test()
async def abort_in_drain(dut):
    """An abort during the drain of a stop loses the columns still waiting."""
    ctxs = [default_ctx(shots_coarse=4, shots_zoom=4, columns=3) for _ in range(4)]
    # every boundary waits for its bank, so the drain has gaps to abort in
    bench = Bench(dut, ctxs, clear_delay=1500)
    await bench.reset()
    runs = []

    # while the first zoom-only period waits for its bank: columns 2 and 3
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.periods()) >= 4)
    bench.pulse("i_stop", bench.cycle + 5)
    last = bench.periods()[3][0]["cycle"] + 8 * SHOT_CYC
    await bench.wait_until(lambda: bench.cycle >= last + 50)
    assert len(bench.periods()) == 4
    bench.pulse("i_abort", bench.cycle + 1)
    runs.append(await finish(bench, run))
    assert lost_counts(bench) == [2]
    assert bench.done[-1]["coarse"]["seq"] == 3 and bench.done[-1]["coarse"]["drop"]

    # inside the first zoom-only period: column 3 only
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.periods()) >= 4 + 4)
    bench.pulse("i_stop", bench.cycle + 5)
    await bench.wait_until(lambda: len(bench.periods()) >= 4 + 5)
    bench.pulse("i_abort", bench.cycle + 2 * SHOT_CYC)
    runs.append(await finish(bench, run))
    assert lost_counts(bench) == [2, 1]
    info = bench.done[-1]
    assert not info["coarse"]["valid"] and info["zoom"]["valid"] and info["zoom"]["drop"]

    # after the last marker nothing is left to lose
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.periods()) >= 9 + 3)
    bench.pulse("i_stop", bench.cycle + 5)
    await bench.wait_until(lambda: len(bench.periods()) >= 9 + 5)
    markers = len([s for s in bench.shots if not s["live"]])
    await bench.wait_until(lambda: len([s for s in bench.shots if not s["live"]]) > markers)
    bench.pulse("i_abort", bench.cycle + 20)
    runs.append(await finish(bench, run))
    assert lost_counts(bench) == [2, 1]
    assert not bench.done[-1]["zoom"]["drop"]

    # a stop in the first period, then an abort while column 0 waits for bank 0
    run = await start_run(bench)
    await bench.wait_cycles(3 * SHOT_CYC)
    bench.pulse("i_stop", bench.cycle + 1)
    markers = len([s for s in bench.shots if not s["live"]])
    await bench.wait_until(lambda: len([s for s in bench.shots if not s["live"]]) > markers)
    bench.pulse("i_abort", bench.cycle + 100)
    runs.append(await finish(bench, run))
    assert lost_counts(bench) == [2, 1, 1]
    check_model(bench, runs)


@cocotb.test()
async def idle_cut_short(dut):
    """A held boundary cut short by an abort or a stop adds no idle cycles."""
    ctxs = [default_ctx(shots_coarse=4, shots_zoom=4, columns=3) for _ in range(4)]
    slow = {1, 4, 7}

    # period 1 of every run is cleared late, so period 3 waits for bank 1
    def delay(info):
        coarse = info["coarse"]
        return 2000 if coarse["valid"] and coarse["seq"] in slow and not coarse["drop"] else 100

    bench = Bench(dut, ctxs, clear_delay=delay)
    await bench.reset()
    runs = []

    # abort during the hold
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.overruns) >= 1)
    count = len(bench.trigs)
    bench.pulse("i_abort", bench.cycle + 200)
    runs.append(await finish(bench, run))
    assert len(bench.trigs) == count and bench.idle == 0, (bench.trigs[count:], bench.idle)

    # stop during the hold, so only zoom-only periods follow
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.overruns) >= 2)
    bench.pulse("i_stop", bench.cycle + 200)
    runs.append(await finish(bench, run))
    assert bench.idle == 0, bench.idle

    # stop in the strobe that ends the hold: the column starts and counts
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.overruns) >= 3)
    bench.hold("i_stop_on_strobe", bench.cycle + 1, bench.cycle + 3000)
    runs.append(await finish(bench, run))
    strobe = [c for c in bench.stops_seen if c > bench.overruns[2]][0]
    first = [c for c, _ in bench.trigs if c > strobe][0]
    last = [c for c, _ in bench.trigs if c < strobe][-1]
    assert first == strobe + 2 and first > last + SHOT_CYC + 500, (strobe, first, last)
    assert bench.idle == first - (last + SHOT_CYC), (bench.idle, first, last)

    _, model = check_model(bench, runs)
    assert check_delivered(bench, model.periods[3:]) == 3 + 4
    assert len(bench.overruns) == 3


@cocotb.test()
async def enable_in_init(dut):
    """Enable during the init clear starts the run when the clear ends."""
    ctxs = [default_ctx(shots_coarse=3, shots_zoom=3, columns=2) for _ in range(4)]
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
    await bench.wait_until(lambda: len(bench.trigs) >= 14)
    assert set(intervals(bench.trigs)) == {SHOT_CYC}
    assert [c for _, c in bench.trigs][:14] == [0, 0, 0, 1, 1, 1] + [0] * 6 + [1, 1]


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
# Reset
# =============================================================================

@cocotb.test()
async def reset_mid_run(dut):
    """Reset in mid-run stops everything, enable in the first cycle after."""
    ctxs = [default_ctx(shots_coarse=3, shots_zoom=3, columns=2) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=150)
    await bench.reset()
    await start_run(bench)
    await bench.wait_until(lambda: len(bench.done) >= 3)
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
    assert bench.busy[bench.cycle] == 0

    # the sweep ends, the enable taken in the first cycle runs without zoom
    bench.cleared = [1, 1]
    bench.init_done = 1
    await bench.wait_until(lambda: len(bench.done) >= ndone + 3)
    assert bench.trigs[ntrig][1] == 0
    restart = bench.shots[nshots]
    assert restart["live"] and restart["first"] and restart["bank"] == 0
    assert [d["coarse"]["seq"] for d in bench.done[ndone:]] == [0, 1, 2]
    groups = bench.periods()
    again = [g[0]["cycle"] for g in groups].index(restart["cycle"])
    assert passes(groups[again]) == interleave(None, 0, 0, 3)
    assert passes(groups[again + 1]) == interleave(None, 0, 1, 3)
    assert passes(groups[again + 2])[:2] == [(1, 0), (0, 0)]
    assert bench.idle == 0


async def reset_cycles(dut, cycles):
    """Cycles with the reset low among the next ones."""
    low = 0
    for _ in range(cycles):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        low += int(dut.i_rst_n.value) == 0
    # end outside the read-only phase, so that the caller can drive again
    await RisingEdge(dut.i_clk)
    return low


@cocotb.test()
async def reset_one_cycle(dut):
    """A reset of one cycle in mid-run, 10 to 100 cycles after a trigger of column 1."""
    ctxs = [default_ctx(shots_coarse=3, shots_zoom=3, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=150)
    await bench.reset()
    for offset in (10, 37, 100):
        run = await start_run(bench)

        # the second trigger of column 1 waits for its interval and counts idle
        def column_one():
            return [t for t, col in bench.trigs if t >= run["enable"] and col == 1]
        await bench.wait_until(lambda: len(column_one()) >= 2)
        last = column_one()[-1]
        await bench.wait_until(lambda: bench.cycle >= last + offset - 2)
        watch = cocotb.start_soon(reset_cycles(dut, 12))
        await bench.wait_cycles(2)
        assert bench.trigs[-1][0] == last and int(dut.o_column.value) == 1
        assert bench.idle > 0

        # the engines sweep their banks after the reset
        bench.rst_n = 0
        bench.init_done = 0
        await bench.wait_cycles(1)
        bench.rst_n = 1
        assert await watch == 1
        assert int(dut.o_column.value) == 0 and int(dut.o_idle_cycles.value) == 0
        assert bench.state_at(bench.cycle) == SEQ_INIT
        bench.cleared = [1, 1]
        bench.clear_at = [None, None]
        bench.init_done = 1

    # a run after the last reset starts at column 0 on bank 0
    nshots = len(bench.shots)
    run = await start_run(bench)
    await bench.wait_until(lambda: len([d for d in bench.done if d["cycle"] > run["enable"]]) >= 3)
    restart = bench.shots[nshots]
    assert restart["live"] and restart["first"] and restart["bank"] == 0
    assert restart["column"] == 0


# =============================================================================
# Rate limit and idle cycles
# =============================================================================

async def measured_run(bench, periods, dither=True, seed=0x1D0F):
    """Run a number of periods, stop, and check the run against the model."""
    first = len(bench.periods())
    run = await start_run(bench, dither=dither, seed=seed)
    await bench.wait_until(lambda: len(bench.periods()) >= first + periods, limit=4000000)
    bench.pulse("i_stop", bench.cycle + 1)
    return await finish(bench, run)


def idle_between(bench, first, last):
    return bench.idle_at(last) - bench.idle_at(first)


def period_idle(bench, run, start=2):
    """Idle cycles of every period from period start on that began before the stop."""
    stop = min(c for c in bench.stops_seen if c >= run["enable"])
    groups = [g for g in bench.periods() if run["enable"] <= g[0]["cycle"] <= stop]
    return [idle_between(bench, a[0]["cycle"], b[0]["cycle"])
            for a, b in zip(groups[start:], groups[start + 1:])]


@cocotb.test()
async def rate_one_column(dut):
    """With one column the 224-cycle same-column interval binds."""
    ctxs = [default_ctx(shots_coarse=8, shots_zoom=8, columns=1) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=100)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 40)
    bench.pulse("i_abort", bench.cycle + 1)
    await finish(bench, run)
    check_model(bench, [run])
    assert set(intervals(bench.trigs)) == {224}, intervals(bench.trigs)
    check_strobes(bench)


@cocotb.test()
async def abort_in_rate_hold(dut):
    """An abort while the rate limit holds a shot adds nothing for that wait."""
    ctxs = [default_ctx(shots_coarse=8, shots_zoom=8, columns=3) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=300)
    await bench.reset()
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.trigs) >= 12)

    # shot 4 of period 1 waits 224 cycles for its column, the abort lands inside
    last = bench.trigs[11][0]
    bench.pulse("i_abort", last + SHOT_CYC + 50)
    await finish(bench, run)
    check_model(bench, [run])
    assert len(bench.trigs) == 12
    gaps = intervals(bench.trigs)
    assert gaps.count(224) == 10, gaps
    assert bench.idle == sum(gap - SHOT_CYC for gap in gaps), (bench.idle, gaps)


async def setting_run(bench, model, periods, **ctx):
    """Load every slot with one setting, run, stop and check the run."""
    bench.ctxs = [default_ctx(**ctx) for _ in range(4)]
    bench.set_ctx(0, bench.ctxs[0])
    mark = len(model.periods)
    run = await measured_run(bench, periods)
    result = model.check_run(run)
    return run, result, model.periods[mark:]


@cocotb.test()
async def rate_columns(dut):
    """One and two columns are held by the limit, three columns never are."""
    bench = Bench(dut, clear_delay=2000)
    await bench.reset()
    model = ScheduleModel(bench, RateModel(*RATE))
    steady = {}
    for columns, periods in ((1, 24), (2, 8), (3, 8)):
        run, result, done = await setting_run(bench, model, periods, shots_coarse=16,
                                              shots_zoom=16, columns=columns)
        check_delivered(bench, done)
        steady[columns] = period_idle(bench, run)
        record(dut, "%d columns, 16+16 shots: idle per period %s, %d in the run "
                      "over %d triggers", columns, steady[columns], result["idle"],
                      result["triggers"])
    # the bucket binds with one column once its 64 tokens have gone
    assert max(steady[1]) > max(steady[1][:2])
    assert all(x > 0 for x in steady[2])
    assert steady[3] == [0] * len(steady[3])


@cocotb.test()
async def rate_empty_boundary(dut):
    """With the bucket empty, every trigger fires with its token, first shots too."""
    interval, depth, refill = RATE
    ctxs = [default_ctx(shots_coarse=84, shots_zoom=84, columns=1) for _ in range(4)]
    bench = Bench(dut, ctxs, clear_delay=2000)
    await bench.reset()
    run = await measured_run(bench, 8, dither=False)
    trigs = [t for t in bench.trigs if run["enable"] <= t[0] <= run["stopped"]]
    times = [t for t, _ in trigs]
    gaps = intervals(trigs)

    # 224 cycles apart while tokens are left, then one trigger per refill
    empty = next(k for k, gap in enumerate(gaps) if gap != interval)
    assert gaps[:empty] == [interval] * empty, gaps[:empty]
    assert interval < gaps[empty] <= refill, gaps[empty]
    late = [(times[k + 1], gap) for k, gap in enumerate(gaps) if k > empty and gap != refill]
    assert not late, f"triggers not one refill after the last: {late[:8]}"

    # first shots of running and of zoom-only periods once the bucket is empty
    since = times[empty + 1]
    stop = min(c for c in bench.stops_seen if c >= run["enable"])
    firsts = [s["cycle"] for s in bench.live_shots() if s["first"] and s["cycle"] > since]
    running = [c for c in firsts if c <= stop]
    drain = [c for c in firsts if c > stop]
    assert len(running) >= 3 and len(drain) == 2, (running, drain)

    # each counted trigger adds its delay past the shot timer
    for cycle in running:
        added = bench.idle_at(cycle) - bench.idle_at(cycle - 1)
        assert added == refill - SHOT_CYC, (cycle, added)

    # never more than the depth plus one per refill in any window
    for i, start in enumerate(times):
        for j in range(i + depth, len(times)):
            assert j - i + 1 <= depth + (times[j] - start) // refill + 1, (start, times[j])

    results, _ = check_model(bench, [run])
    record(dut, "1 column, 84+84 shots: bucket empty after trigger %d (cycle %d), "
                "%d running and %d zoom-only first shots after it, every trigger %d "
                "cycles after the last, idle %d in the run", empty + 1, since,
           len(running), len(drain), refill, results[0]["idle"])


@cocotb.test()
async def unequal_counts(dut):
    """Unequal pass lengths: written order, and what the limit then holds."""
    bench = Bench(dut, clear_delay=600)
    await bench.reset()
    model = ScheduleModel(bench, RateModel(*RATE))
    for shots_coarse, shots_zoom in ((6, 3), (3, 6), (5, 4), (4, 5), (6, 6)):
        run, result, done = await setting_run(bench, model, 8, shots_coarse=shots_coarse,
                                              shots_zoom=shots_zoom, columns=3)
        check_delivered(bench, done)
        groups = [g for g in bench.periods() if g[0]["cycle"] >= run["enable"]]
        for k, group in enumerate(groups[2:6], start=2):
            assert passes(group) == interleave((k - 2) % 3, shots_zoom, k % 3, shots_coarse)
        steady = period_idle(bench, run)[:4]
        record(dut, "3 columns, %d+%d shots: idle per period %s",
               shots_coarse, shots_zoom, steady)
        # adjacent shots of one pass are held, none across a period boundary
        if shots_coarse > shots_zoom:
            adjacent = shots_coarse - shots_zoom
        else:
            adjacent = max(0, shots_zoom - shots_coarse - 1)
        for group, idle in zip(groups[2:6], steady):
            cols = [s["column"] for s in group]
            assert sum(a == b for a, b in zip(cols, cols[1:])) == adjacent
            assert (idle == 0) == (adjacent == 0), (idle, adjacent)


@cocotb.test()
async def no_idle_sweeps(dut):
    """128 + 128 shots with dither: no idle cycle over two sweeps and the wrap."""
    # the bank is cleared well inside a period, as the DSP budget gives
    bench = Bench(dut, clear_delay=20200)
    await bench.reset()
    model = ScheduleModel(bench, RateModel(*RATE))
    for columns in (3, 8):
        last = 2 + 2 * columns
        run, result, done = await setting_run(bench, model, last + 1, shots_coarse=128,
                                              shots_zoom=128, columns=columns)
        assert check_delivered(bench, done) == last + 1
        groups = [g for g in bench.periods()
                  if run["enable"] <= g[0]["cycle"] <= run["stopped"]]
        firsts = [g[0]["cycle"] for g in groups]
        sweeps = idle_between(bench, firsts[2], firsts[last])
        startup = idle_between(bench, firsts[0], firsts[2])
        wraps = [g for g in groups[2:last + 1] if g[1]["column"] == 0 and not g[1]["zoom"]]
        record(dut, "%d columns, 128+128 shots, dither: idle %d over two sweeps "
                      "(%d cycles, %d wraps), %d in the two start-up periods, "
                      "%d in the whole run with the drain", columns, sweeps,
                      firsts[last] - firsts[2], len(wraps), startup, result["idle"])
        assert sweeps == 0 and len(wraps) >= 2
        assert not [o for o in bench.overruns if firsts[0] <= o <= firsts[last]]


@cocotb.test()
async def idle_settings(dut):
    """Idle cycles per period at unequal 128-shot passes on three columns."""
    bench = Bench(dut, clear_delay=20200)
    await bench.reset()
    model = ScheduleModel(bench, RateModel(*RATE))
    settings = ((3, 128, 64, 4), (3, 64, 128, 4), (3, 129, 128, 4), (3, 128, 129, 4))
    for columns, shots_coarse, shots_zoom, periods in settings:
        run, result, done = await setting_run(bench, model, periods,
                                              shots_coarse=shots_coarse,
                                              shots_zoom=shots_zoom, columns=columns)
        check_delivered(bench, done)
        startup = period_idle(bench, run, start=0)[:2]
        steady = period_idle(bench, run)
        record(dut, "%d columns, %d+%d shots, dither: idle %s in the start-up periods, "
                      "%s per later period", columns, shots_coarse, shots_zoom,
                      startup, steady)
        held = max(0, shots_coarse - shots_zoom, shots_zoom - shots_coarse - 1)
        # a held shot waits 224 cycles instead of 112 plus its dither
        assert steady and all(105 * held <= idle <= 112 * held for idle in steady)


# =============================================================================
# Random run
# =============================================================================

@cocotb.test()
async def random_run(dut):
    """Random contexts, clear delays, commits, stops and aborts."""
    rng = random.Random(2026)
    ctxs = [default_ctx(shots_coarse=rng.randint(1, 6), shots_zoom=rng.randint(1, 6),
                        columns=rng.randint(1, 5)) for _ in range(4)]
    bench = Bench(dut, ctxs,
                  clear_delay=lambda info: rng.choice([60, 200, 400, 1500]))
    await bench.reset()
    runs = []
    for _ in range(12):
        seed = rng.randint(0, 0xFFFF)
        dut.i_dither_en.value = 1
        dut.i_dither_seed.value = seed
        await bench.wait_until(lambda: bench.state_at(bench.cycle) == SEQ_IDLE)
        enable = bench.cycle + 2
        bench.pulse("i_enable", enable)
        end = enable + rng.randint(300, 12000)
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
        runs.append(await finish(bench, dict(enable=enable, seed=seed, dither=True)))
    results, model = check_model(bench, runs)
    held = sum(info["coarse"]["overrun"] for info in bench.done)
    zoom_held = sum(info["zoom"]["overrun"] for info in bench.done)
    dropped = sum(period_drops(bench))
    zoom_only = sum(1 for p in model.periods if p["coarse"] is None)
    lost = sum(lost_counts(bench))
    record(dut, "%d runs, %d triggers, %d periods, %d held, %d zoom columns held, "
                  "%d dropped, %d zoom-only, %d lost, %d idle", len(runs), len(bench.trigs),
                  len(bench.done), held, zoom_held, dropped, zoom_only, lost,
                  sum(r["idle"] for r in results))
    assert held and zoom_held and dropped and zoom_only and lost and len(bench.done) > 50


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
# Sequence number wrap
# =============================================================================

# o_ev of tb_shot_seq_long, MSB first, and the bit of each event in its flags
EVENT_WORD = [("idle", 32), ("lost_count", 2), ("state", 8), ("column", 8), ("acq_bank", 1),
              ("shot", width(SHOT)), ("col_info", width(COL_INFO)), ("flags", 12),
              ("cycle", 32)]
EV_STROBE, EV_TRIG, EV_SHOT, EV_DONE, EV_OVERRUN, EV_STOPPED, EV_LOST, EV_STOP, \
    EV_ABORT, EV_RISE0, EV_RISE1, EV_STATE = range(12)
COMMAND_INPUTS = {"i_enable": "i_enable_at", "i_stop": "i_stop_at", "i_abort": "i_abort_at"}
NOT_YET = 0xFFFFFFFF
SEQ_SPAN = 1 << 16


class LongBench(Bench):
    """Bench on tb_shot_seq_long, which wakes Python only in cycles with an event.

    The wrapper runs its own clock, numbers the cycles, raises each command
    in the cycle it is given, and clears the banks itself by the rule of
    Bench with a fixed delay, so the records kept here have the form that
    ScheduleModel reads.
    """

    async def reset(self, cycles=5):
        dut = self.dut
        assert len(dut.o_ev) == width(EVENT_WORD), (len(dut.o_ev), width(EVENT_WORD))
        dut.i_rst_n.value = 0
        for name in COMMAND_INPUTS.values():
            getattr(dut, name).value = NOT_YET
        dut.i_clear_delay.value = self.clear_delay
        dut.i_dither_en.value = 0
        dut.i_dither_seed.value = 0
        dut.i_ctx.value = pack_ctx_array(self.ctxs)
        dut.i_ctx_cur.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.o_clk)
        dut.i_rst_n.value = 1

    def pulse(self, name, cycle):
        assert cycle > self.cycle, f"{name} at {cycle} is not ahead of cycle {self.cycle}"
        getattr(self.dut, COMMAND_INPUTS[name]).value = cycle

    async def wait_until(self, predicate, limit=400000):
        start = self.cycle
        while not predicate():
            assert self.cycle - start < limit, "time-out waiting for condition"
            await self.dut.o_event.value_change
            self._sample_event(unpack(EVENT_WORD, self.dut.o_ev.value.to_unsigned()))

    async def wait_cycles(self, count):
        target = self.cycle + count
        await self.wait_until(lambda: self.cycle >= target, limit=count + SEQ_SPAN)

    def _sample_event(self, event):
        now, flags = event["cycle"], event["flags"]
        self.cycle = now
        self.version += 1
        if not self.states or self.states[-1][1] != event["state"]:
            self.states.append((now, event["state"]))
        if flags >> EV_STROBE & 1:
            self.strobes.append(now)
        if flags >> EV_TRIG & 1:
            self.trigs.append((now, event["column"]))
        if flags >> EV_SHOT & 1:
            shot = unpack(SHOT, event["shot"])
            shot["cycle"] = now
            shot["column"] = event["column"]
            shot["acq_bank"] = event["acq_bank"]
            self.shots.append(shot)
        if event["idle"] != self.idle:
            self.idle_hist.append((now, event["idle"]))
            self.idle = event["idle"]
        if flags >> EV_DONE & 1:
            info = unpack_col_info(event["col_info"])
            info["cycle"] = now
            self.done.append(info)
        if flags >> EV_OVERRUN & 1:
            self.overruns.append(now)
        if flags >> EV_STOPPED & 1:
            self.stopped.append(now)
        if flags >> EV_LOST & 1:
            self.lost.append((now, event["lost_count"]))
        if flags >> EV_STOP & 1:
            self.stops_seen.append(now)
        if flags >> EV_ABORT & 1:
            self.aborts_seen.append(now)
        for bank in range(2):
            if flags >> (EV_RISE0 + bank) & 1:
                self.rises[bank].append(now)


WRAP_RUN_A = 65000                 # columns of the first run
WRAP_RUN_C = 300                   # columns of the run after the wrap
WRAP_LIMIT = 20000000              # cycles a run may take


@cocotb.test()
async def seq_wrap(dut):
    """Sequence numbers past 2^16 columns, the wrap, and dropped columns across it."""
    ctxs = [default_ctx(shots_coarse=1, shots_zoom=1, columns=64) for _ in range(4)]
    bench = LongBench(dut, ctxs, clear_delay=20)
    await bench.reset()
    runs = []

    # run A ends with a stop
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= WRAP_RUN_A, limit=WRAP_LIMIT)
    bench.pulse("i_stop", bench.cycle + 1)
    runs.append(await finish(bench, run))
    started = len([d for d in bench.done if d["coarse"]["valid"]])

    # run B aborts after the coarse shot of the column numbered 0, which loses
    # that column and the queued one, 65,535
    first_strobe = len(bench.strobes)
    run = await start_run(bench)
    period = (SEQ_SPAN - started) % SEQ_SPAN
    await bench.wait_until(lambda: len(bench.strobes) > first_strobe + period, limit=WRAP_LIMIT)
    mark = len(bench.shots)
    await bench.wait_until(lambda: any(s["live"] and not s["zoom"] for s in bench.shots[mark:]))
    abort = bench.cycle + 20
    bench.pulse("i_abort", abort)
    runs.append(await finish(bench, run))

    # run C after the wrap ends with a stop
    first_strobe = len(bench.strobes)
    run = await start_run(bench)
    await bench.wait_until(lambda: len(bench.strobes) >= first_strobe + WRAP_RUN_C)
    bench.pulse("i_stop", bench.cycle + 1)
    runs.append(await finish(bench, run))
    results, model = check_model(bench, runs)

    # one number per started column, dropped ones included, modulo 2^16
    coarse = [d["coarse"]["seq"] for d in bench.done if d["coarse"]["valid"]]
    assert coarse == [n % SEQ_SPAN for n in range(len(coarse))], \
        [(n, s) for n, s in enumerate(coarse) if s != n % SEQ_SPAN][:4]
    assert len(coarse) > SEQ_SPAN + 200, len(coarse)

    # the aborted period holds column 0 and the zoom pass of 65,534
    dropped = [d for d in bench.done if d["coarse"]["drop"] or d["zoom"]["drop"]]
    assert len(dropped) == 1, dropped
    assert (dropped[0]["coarse"]["seq"], dropped[0]["zoom"]["seq"]) == (0, SEQ_SPAN - 2), \
        dropped[0]
    assert bench.lost == [(abort + 1, 2)], bench.lost
    after = [d for d in bench.done if d["cycle"] > runs[1]["enable"]]
    zooms = [d["zoom"]["seq"] for d in after if d["zoom"]["valid"]]
    assert SEQ_SPAN - 1 not in zooms and 0 not in zooms, zooms[-8:]
    first_c = [d for d in bench.done if d["cycle"] > runs[2]["enable"]][0]
    assert first_c["coarse"]["seq"] == 1, first_c

    record(dut, "%d columns in %d periods and %d triggers over %d cycles, sequence "
                "numbers 0 to 65,535 then 0 to %d, columns 65,535 and 0 lost to the "
                "abort", len(coarse), sum(r["periods"] for r in results),
           sum(r["triggers"] for r in results), bench.cycle, coarse[-1])
