# =============================================================================
# ingress_tb.py : directed and random tests of bk_ingress
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import bk_layout
from bk_clear_rule import PULSE_DELAY, cleared_trace, sampled
from bk_model import ChanCfg, Context, ingress_shot, ref_shot
from zoom_model import ref_zoom_shot, zoom_shot

NUM_CH = int(os.environ.get("BK_NUM_CH", "32"))
REF = NUM_CH
CNT_SEL_REF = 32
NUM_CTX = 4
LANE_LATENCY = 2

# =============================================================================
# Packing of bk_pkg records
# =============================================================================

OFFER_W = 12
ENTRY_W = 20
ZWIN_W = 14
WINDOWS = 3
REF_ZS_W = 10
NO_PLAN = ((0, 0),) * WINDOWS


def ctx_fields(ctx):
    """ctx_t word of a model context, of which the ingress view keeps its own fields."""
    return bk_layout.ctx_word(hist_start=ctx.hist_start, dead_time=ctx.dead_time,
                              ref_start=ctx.ref_start, ref_enable=int(ctx.ref_enable))


def chan_fields(ctx):
    return [{"skew": cfg.skew, "gate_start": cfg.gate_start, "gate_end": cfg.gate_end,
             "enable": int(cfg.enable)} for cfg in ctx.chan[:NUM_CH]]


def pack_ctx_array(ctxs):
    return bk_layout.ctx_array([ctx_fields(ctx) for ctx in ctxs], view="ingress")


def pack_chan_array(ctxs):
    return bk_layout.chan_array([chan_fields(ctx) for ctx in ctxs], NUM_CH, view="ingress")


def pack_shot(live, zoom, parity, bank, ctx, first=0):
    return (live << 6) | (zoom << 5) | (parity << 4) | (bank << 3) | (ctx << 1) | first


def pack_plans(plans):
    """zplan_t [1:0][NUM_CH-1:0] from plans[bank][ch] = [(valid, start)] * 3."""
    value = 0
    for bank in range(2):
        for ch in range(NUM_CH):
            for w, (valid, start) in enumerate(plans[bank][ch]):
                value |= ((valid << 13) | start) << (ZWIN_W * (w + WINDOWS * (ch + NUM_CH * bank)))
    return value


def empty_plans():
    return [[NO_PLAN] * NUM_CH for _ in range(2)]


# =============================================================================
# Harness
# =============================================================================

# cycles after which an idle lane has nothing left in flight
QUIET_CYCLES = 6


class Shot:
    def __init__(self, cycle, live, ctx, parity, bank, zoom=0):
        self.cycle = cycle
        self.live = live
        self.ctx = ctx
        self.parity = parity
        self.bank = bank
        self.zoom = zoom


class Expected:
    def __init__(self, offered, entries):
        self.offered = offered
        self.entries = entries


class Harness:
    """Drives markers and events at falling edges and records every output."""

    def __init__(self, dut, ctxs, plans=None, ref_zs=(0, 0)):
        self.dut = dut
        self.ctxs = ctxs
        # zoom plans and reference window starts, (cycle, plans, ref_zs)
        self.plan_changes = [(0, plans or empty_plans(), tuple(ref_zs))]
        self.shots = []          # Shot, in cycle order
        self.events = {}         # cycle -> list of (lane, ts)
        self.cycle = 0
        self.out_markers = []
        self.offers = []         # (cycle, ch, bin, parity, bank)
        self.entries = []        # (cycle, ch, region, start, slot, parity, bank)
        self.refs = []           # (cycle, bin, bank)
        self.port_err_pulses = 0
        self.port_err_cycles = []
        self.clears = set()      # cycles of clearing writes, pulsed PULSE_DELAY later
        self.trace_sel = None    # selection whose counters are recorded each cycle
        self.trace = []          # (order, port) per cycle
        self.errors = []
        self.last_activity = -100

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        self.idle_inputs()
        dut.i_ctx.value = pack_ctx_array(self.ctxs)
        dut.i_chan_ctx.value = pack_chan_array(self.ctxs)
        self.drive_plans(self.plan_changes[0])
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.cycle = 0

    def idle_inputs(self):
        dut = self.dut
        dut.i_tdc_valid.value = 0
        dut.i_tdc_time.value = 0
        dut.i_ref_valid.value = 0
        dut.i_ref_time.value = 0
        dut.i_shot_start.value = 0
        dut.i_shot.value = 0
        dut.i_cnt_sel.value = 0
        dut.i_cnt_clear.value = 0

    def add_shot(self, cycle, live=1, ctx=0, parity=0, bank=0, zoom=0):
        self.shots.append(Shot(cycle, live, ctx, parity, bank, zoom))
        self.shots.sort(key=lambda s: s.cycle)

    def add_event(self, cycle, lane, ts):
        self.events.setdefault(cycle, []).append((lane, ts))

    def change_plans(self, cycle, plans, ref_zs):
        """New plans from a cycle on, which must be clear of every marker."""
        assert all(abs(s.cycle - cycle) > 2 for s in self.shots)
        self.plan_changes.append((cycle, plans, tuple(ref_zs)))
        self.plan_changes.sort(key=lambda change: change[0])

    def plans_at(self, cycle):
        current = self.plan_changes[0]
        for change in self.plan_changes:
            if change[0] <= cycle:
                current = change
        return current[1], current[2]

    def drive_plans(self, change):
        _, plans, ref_zs = change
        self.dut.i_plan.value = pack_plans(plans)
        self.dut.i_ref_zs.value = ref_zs[0] | (ref_zs[1] << REF_ZS_W)

    def drive(self, cycle):
        dut = self.dut
        marker = [s for s in self.shots if s.cycle == cycle]
        if marker or cycle in self.events:
            self.last_activity = cycle
        for change in self.plan_changes:
            if change[0] == cycle and cycle > 0:
                self.drive_plans(change)
        if marker:
            s = marker[0]
            dut.i_shot_start.value = 1
            dut.i_shot.value = pack_shot(s.live, s.zoom, s.parity, s.bank, s.ctx)
        else:
            dut.i_shot_start.value = 0
        valid = 0
        times = 0
        ref_valid = 0
        for lane, ts in self.events.get(cycle, []):
            if lane == REF:
                ref_valid = 1
                dut.i_ref_time.value = ts
            else:
                valid |= 1 << lane
                times |= ts << (16 * lane)
        dut.i_tdc_valid.value = valid
        dut.i_tdc_time.value = times
        dut.i_ref_valid.value = ref_valid
        dut.i_cnt_clear.value = int(cycle - PULSE_DELAY in self.clears)
        if self.trace_sel is not None:
            dut.i_cnt_sel.value = self.trace_sel

    def sample(self, cycle):
        dut = self.dut
        if int(dut.o_shot_start.value):
            self.out_markers.append(cycle)
        pending = int(dut.o_pending.value)
        # nothing in flight a few cycles after the last event or marker
        if pending and cycle - self.last_activity > QUIET_CYCLES:
            self.errors.append(f"cycle {cycle}: pending {pending:02b} with nothing in flight")
        offer_valid = int(dut.o_offer_valid.value)
        entry_valid = int(dut.o_entry_valid.value)
        if offer_valid:
            word = int(dut.o_offer.value)
            for ch in range(NUM_CH):
                if (offer_valid >> ch) & 1:
                    field = (word >> (OFFER_W * ch)) & 0xFFF
                    bank = field & 1
                    self.offers.append((cycle, ch, field >> 2, (field >> 1) & 1, bank))
                    if not (pending >> bank) & 1:
                        self.errors.append(f"cycle {cycle}: offer of bank {bank} not pending")
        if entry_valid:
            word = int(dut.o_entry.value)
            for ch in range(NUM_CH):
                if (entry_valid >> ch) & 1:
                    field = (word >> (ENTRY_W * ch)) & 0xFFFFF
                    bank = field & 1
                    self.entries.append((cycle, ch, field >> 17, (field >> 7) & 0x3FF,
                                         (field >> 2) & 0x1F, (field >> 1) & 1, bank))
                    if not (pending >> bank) & 1:
                        self.errors.append(f"cycle {cycle}: entry of bank {bank} not pending")
        if int(dut.o_ref_valid.value):
            word = int(dut.o_ref_upd.value)
            self.refs.append((cycle, word & 0x7F, word >> 7))
        if int(dut.o_port_err.value):
            self.port_err_pulses += 1
            self.port_err_cycles.append(cycle)
        if self.trace_sel is not None:
            self.trace.append((int(dut.o_cnt_order.value), int(dut.o_cnt_port.value)))

    async def run(self, cycles):
        end = self.cycle + cycles
        while self.cycle < end:
            self.sample(self.cycle)
            self.drive(self.cycle)
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
        self.idle_inputs()

    async def read_counters(self, lane):
        return await self.read_selection(CNT_SEL_REF if lane == REF else lane)

    async def read_selection(self, sel):
        dut = self.dut
        dut.i_cnt_sel.value = sel
        await FallingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        self.cycle += 2
        return int(dut.o_cnt_order.value), int(dut.o_cnt_port.value)

    # -------------------------------------------------------------------------
    def expected(self):
        """Model outcome per (shot index, lane), plus error totals per lane."""
        result = {}
        prev = [None] * (NUM_CH + 1)
        totals = [[0, 0] for _ in range(NUM_CH + 1)]
        for index, shot in enumerate(self.shots):
            if not shot.live or index + 1 >= len(self.shots):
                continue
            stop = self.shots[index + 1].cycle
            window = [c for c in sorted(self.events) if shot.cycle < c <= stop]
            ctx = self.ctxs[shot.ctx]
            plans, ref_zs = self.plans_at(shot.cycle)
            for lane in range(NUM_CH + 1):
                evs = [(c, ts) for c in window for ln, ts in self.events[c] if ln == lane]
                if lane == REF and shot.zoom:
                    lane_result = ref_zoom_shot(ctx, ref_zs[shot.bank], evs, prev[lane])
                    offered = list(lane_result.offered)
                    entries = []
                elif lane == REF:
                    lane_result = ref_shot(ctx, evs, prev[lane])
                    offered = list(lane_result)
                    entries = []
                elif shot.zoom:
                    lane_result = zoom_shot(ctx, lane, plans[shot.bank][lane], evs, prev[lane])
                    offered = list(lane_result.offered)
                    entries = list(lane_result.entries)
                else:
                    lane_result = ingress_shot(ctx, lane, evs, prev[lane])
                    offered = list(lane_result.offered)
                    entries = [(e.region, e.start_bin, e.slot) for e in lane_result.entries]
                prev[lane] = lane_result.last_arrival
                totals[lane][0] += lane_result.order_errors
                totals[lane][1] += lane_result.port_errors
                lane_result = Expected(offered, entries)
                result[(index, lane)] = lane_result
        return result, totals

    def shot_of_output(self, cycle):
        """Shot index of an output in this cycle, by the marker rule."""
        return sum(1 for m in self.out_markers if m < cycle) - 1

    def check(self):
        """Compares the recorded outputs with the model, returns a list of faults."""
        faults = list(self.errors)
        result, _ = self.expected()

        # forwarded markers
        want = [s.cycle + LANE_LATENCY for s in self.shots]
        if self.out_markers != want[:len(self.out_markers)] or len(self.out_markers) != len(want):
            faults.append(f"markers out {self.out_markers}, expected {want}")

        got_offers = {}
        for cycle, ch, bin_, parity, bank in self.offers:
            index = self.shot_of_output(cycle)
            if index < 0:
                faults.append(f"offer before any shot at cycle {cycle}")
                continue
            shot = self.shots[index]
            if (parity, bank) != (shot.parity, shot.bank):
                faults.append(f"offer ch {ch} cycle {cycle} tagged {parity}/{bank}, shot {index}")
            if not any(ln == ch for ln, _ in self.events.get(cycle - LANE_LATENCY, [])):
                faults.append(f"offer ch {ch} cycle {cycle} has no event {LANE_LATENCY} cycles before")
            got_offers.setdefault((index, ch), []).append(bin_)

        got_entries = {}
        for cycle, ch, region, start, slot, parity, bank in self.entries:
            index = self.shot_of_output(cycle)
            if index >= 0 and self.shots[index].parity != parity:
                index -= 1
            if index < 0 or (self.shots[index].parity, self.shots[index].bank) != (parity, bank):
                faults.append(f"entry ch {ch} cycle {cycle} tagged {parity}/{bank} matches no shot")
                continue
            got_entries.setdefault((index, ch), []).append((region, start, slot))

        got_refs = {}
        for cycle, bin_, bank in self.refs:
            index = self.shot_of_output(cycle)
            if index < 0 or self.shots[index].bank != bank:
                faults.append(f"reference update cycle {cycle} bank {bank} matches no shot")
                continue
            got_refs.setdefault(index, []).append(bin_)

        for (index, lane), res in result.items():
            if lane == REF:
                if got_refs.get(index, []) != res.offered:
                    faults.append(f"shot {index} reference bins {got_refs.get(index, [])}, "
                                  f"expected {res.offered}")
                continue
            if got_offers.get((index, lane), []) != res.offered:
                faults.append(f"shot {index} ch {lane} offers {got_offers.get((index, lane), [])}, "
                              f"expected {res.offered}")
            # zoom records must also come in window order
            got = got_entries.get((index, lane), [])
            if self.shots[index].zoom:
                want_entries = res.entries
            else:
                want_entries = sorted(res.entries)
                got = sorted(got)
            if got != want_entries:
                faults.append(f"shot {index} ch {lane} entries {got_entries.get((index, lane), [])}, "
                              f"expected {want_entries}")

        for key in got_offers:
            if key not in result:
                faults.append(f"offers for shot/channel {key} that the model does not expect")
        for key in got_entries:
            if key not in result:
                faults.append(f"entries for shot/channel {key} that the model does not expect")
        return faults

    async def check_counters(self):
        faults = []
        _, totals = self.expected()
        for lane in range(NUM_CH + 1):
            order, port = await self.read_counters(lane)
            if [order, port] != totals[lane]:
                faults.append(f"lane {lane} counters order {order} port {port}, "
                              f"expected {totals[lane]}")
        return faults, totals


def default_ctxs():
    return [Context() for _ in range(NUM_CTX)]


def report(dut, faults):
    for fault in faults[:40]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} mismatches"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def entry_records_directed(dut):
    """Span and gate entry records with values worked out by hand."""
    ctx = Context()
    ctx.hist_start = 256
    ctx.dead_time = 256
    ctx.chan[0] = ChanCfg(skew=0, gate_start=100, gate_end=200, enable=True)
    ctx.chan[1] = ChanCfg(skew=40, gate_start=0, gate_end=703, enable=True)
    h = Harness(dut, [ctx] + default_ctxs()[1:])
    await h.start()

    h.add_shot(10, parity=1, bank=0)
    # channel 0: before the span, pre-pulse, range before the gate, inside it
    h.add_event(12, 0, 100)
    h.add_event(20, 0, 600)
    h.add_event(30, 0, 2680)
    h.add_event(40, 0, 3000)
    # channel 1: last event before the span ends the shot dead into it
    h.add_event(14, 1, 250)
    h.add_shot(130, parity=0, bank=0)
    h.add_shot(250, live=0)
    await h.run(270)

    faults = h.check()
    # span: t_last 100, o = (100 + 256 - 256 + 15) >> 4 = 7
    # gate: R = 256 + 164 * 16 = 2880, o = (2680 + 256 - 2880 + 15) >> 4 = 4
    # channel 1 at the shot end: t = 210, o = (210 + 256 - 256 + 15) >> 4 = 14
    want = {
        0: [(0, 0, 6), (1, 164, 3)],
        1: [(0, 0, 13)],
    }
    for ch, records in want.items():
        got = sorted((r, s, o) for _, c, r, s, o, _, _ in h.entries if c == ch)
        if got != records:
            faults.append(f"ch {ch} entries {got}, worked example {records}")
    offers = [(c, b) for _, c, b, _, _ in h.offers]
    if offers != [(0, 21), (0, 171)]:
        faults.append(f"offers {offers}, worked example [(0, 21), (0, 171)]")
    report(dut, faults)


@cocotb.test()
async def trigger_cycle_attribution(dut):
    """An event in the trigger cycle belongs to the ending shot."""
    ctx = Context()
    ctx.hist_start = 512
    ctx.dead_time = 512
    h = Harness(dut, [ctx] + default_ctxs()[1:])
    await h.start()

    h.add_shot(5, parity=0, bank=0)
    h.add_event(20, 3, 100)
    h.add_event(117, 3, 1000)       # trigger cycle of the next shot
    h.add_event(118, 3, 2000)       # first cycle of the new shot
    h.add_event(117, 4, 200)        # span entry due at the shot end
    h.add_shot(117, parity=1, bank=1)
    h.add_event(122, 5, 400)
    h.add_event(200, 5, 900)        # passes the span region
    h.add_shot(230, live=0)         # end marker, no shot follows
    h.add_event(231, 3, 700)        # ignored
    h.add_event(240, 3, 800)        # ignored
    await h.run(260)

    faults = h.check()
    tags = [(c, p, b) for _, c, _, p, b in h.offers if c == 3]
    if tags != [(3, 0, 0), (3, 1, 1)]:
        faults.append(f"channel 3 offers tagged {tags}, expected ending then new shot")
    if not any(c == 4 for _, c, *_ in h.entries):
        faults.append("no end-of-shot entry record for channel 4")
    if int(dut.o_pending.value) != 0:
        faults.append("pending still set after the drain")
    report(dut, faults)


@cocotb.test()
async def error_counters(dut):
    """Order and port-contract counts, reference selection, clear."""
    h = Harness(dut, default_ctxs())
    await h.start()

    h.add_shot(2, parity=0, bank=0)
    h.add_event(10, 7, 500)
    h.add_event(12, 7, 400)         # order error, not too close to an accepted one
    h.add_event(13, 7, 600)         # 3 cycles after 10: port error
    h.add_event(30, 7, 900)
    h.add_event(31, 7, 950)         # port error
    h.add_event(10, REF, 800)
    h.add_event(11, REF, 900)       # port error on the reference lane
    h.add_event(20, REF, 850)       # order error
    h.add_shot(115, parity=1, bank=0)
    h.add_event(116, 7, 100)        # new shot: 100 after 950 is in order
    h.add_shot(230, live=0)
    await h.run(250)

    faults = h.check()
    counter_faults, totals = await h.check_counters()
    faults += counter_faults
    if totals[7] != [1, 2] or totals[REF] != [1, 1]:
        faults.append(f"model totals {totals[7]} {totals[REF]} differ from the worked case")
    if h.port_err_pulses == 0:
        faults.append("o_port_err never pulsed")

    # selections that name no channel of a smaller build read zero
    for sel in range(NUM_CH, CNT_SEL_REF):
        order, port = await h.read_selection(sel)
        if order or port:
            faults.append(f"selection {sel} reads {order} {port}, expected 0 0")

    # clear wins and empties every counter
    dut.i_cnt_clear.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_cnt_clear.value = 0
    for lane in (7, REF):
        order, port = await h.read_counters(lane)
        if order or port:
            faults.append(f"lane {lane} counters {order} {port} after clear")
    # unused selection reads zero
    order, port = await h.read_selection(40)
    if order or port:
        faults.append("selection 40 reads non-zero")
    report(dut, faults)


@cocotb.test()
async def zoom_and_disabled(dut):
    """Disabled lanes and zoom shots offer nothing and count nothing."""
    ctx = Context()
    ctx.chan[2] = ChanCfg(skew=0, gate_start=0, gate_end=703, enable=False)
    ctx.ref_enable = False
    h = Harness(dut, [ctx] + default_ctxs()[1:])
    await h.start()

    h.add_shot(3, parity=0, bank=1)
    h.add_event(10, 2, 500)
    h.add_event(11, 2, 400)         # would be an order and a port error
    h.add_event(10, REF, 800)
    h.add_event(10, 6, 600)
    h.add_shot(118, parity=1, bank=1, zoom=1)
    h.add_event(120, 6, 100)
    h.add_event(130, 6, 2000)
    h.add_event(131, 6, 1990)       # order error in a zoom shot
    h.add_event(132, 6, 2100)       # port error in a zoom shot
    h.add_shot(240, live=0)
    await h.run(260)

    faults = h.check()
    if any(c == 2 for _, c, *_ in h.offers) or h.refs:
        faults.append("disabled lane produced output")
    if any(c == 6 and cyc > 120 for cyc, c, *_ in h.offers):
        faults.append("zoom shot offered an event")
    counter_faults, totals = await h.check_counters()
    faults += counter_faults
    if totals[2] != [0, 0] or totals[6] != [1, 1]:
        faults.append(f"model totals {totals[2]} {totals[6]} differ from the worked case")
    report(dut, faults)


@cocotb.test()
async def reset_midstream(dut):
    """Reset in mid-shot, then a marker and an event in the first cycle after it."""
    ctx = Context()
    ctx.hist_start = 256
    ctx.dead_time = 256
    h = Harness(dut, [ctx] * NUM_CTX)
    await h.start()
    h.add_shot(2, parity=0, bank=0)
    for cycle in range(10, 60, 3):
        h.add_event(cycle, 9, cycle * 40)
        h.add_event(cycle, REF, 100)
    await h.run(40)

    dut.i_rst_n.value = 0
    h.idle_inputs()
    for _ in range(2):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    faults = []
    # first cycle after reset: an event without a live shot and a marker
    dut.i_tdc_valid.value = 1 << 9
    dut.i_tdc_time.value = 1000 << (16 * 9)
    dut.i_shot_start.value = 1
    dut.i_shot.value = pack_shot(1, 0, 1, 1, 0)
    await FallingEdge(dut.i_clk)
    dut.i_shot_start.value = 0
    dut.i_tdc_valid.value = 1 << 9
    dut.i_tdc_time.value = 1500 << (16 * 9)
    seen = []
    for cycle in range(6):
        await FallingEdge(dut.i_clk)
        dut.i_tdc_valid.value = 0
        if int(dut.o_offer_valid.value):
            seen.append((cycle, int(dut.o_offer.value) >> (OFFER_W * 9) & 0xFFF))
        if int(dut.o_entry_valid.value):
            faults.append("entry record after reset")
    # only the event of the new shot: bin (1500 - 256) >> 4 = 77, parity 1, bank 1
    if seen != [(1, (77 << 2) | 3)]:
        faults.append(f"offers after reset {seen}")
    for lane in (9, REF):
        order, port = await h.read_counters(lane)
        if order or port:
            faults.append(f"lane {lane} counters not cleared by reset")
    report(dut, faults)


@cocotb.test()
async def random_shots(dut):
    """Random contexts and events on every lane against the model."""
    rng = random.Random(20261220)
    ctxs = []
    for _ in range(NUM_CTX):
        ctx = Context()
        ctx.dead_time = rng.choice([0, 16, 200, 512, rng.randrange(0, 513)])
        ctx.hist_start = rng.randrange(ctx.dead_time, 1024)
        ctx.ref_start = rng.randrange(0, 3000)
        ctx.ref_enable = rng.random() < 0.8
        for ch in range(NUM_CH):
            start = rng.choice([0, 0, rng.randrange(0, 704)])
            end = rng.choice([703, rng.randrange(0, 704)])
            ctx.chan[ch] = ChanCfg(skew=rng.randrange(0, 1024), gate_start=start,
                                   gate_end=end, enable=rng.random() < 0.9)
        ctxs.append(ctx)
    h = Harness(dut, ctxs)
    await h.start()

    cycle = 2
    parity = 0
    bank = 0
    for shot in range(14):
        live = 0 if shot == 7 else 1
        h.add_shot(cycle, live=live, ctx=rng.randrange(NUM_CTX), parity=parity, bank=bank)
        length = 112 + rng.randrange(8)
        for lane in range(NUM_CH + 1):
            arrival = cycle + rng.randrange(0, 6)
            ts = rng.randrange(0, 600)
            while True:
                arrival += rng.choice([1, 2, 3, 4, 5, 8, 12, 20])
                if arrival > cycle + length:
                    break
                ts += rng.choice([-30, 0, 40, 130, 300, 600, 1500])
                ts = max(0, min(65535, ts))
                h.add_event(arrival, lane, ts)
        cycle += length
        parity ^= 1
        if rng.random() < 0.3:
            bank ^= 1
    h.add_shot(cycle, live=0)
    await h.run(cycle + 20)

    faults = h.check()
    counter_faults, totals = await h.check_counters()
    faults += counter_faults
    if sum(t[0] for t in totals) == 0 or sum(t[1] for t in totals) == 0:
        faults.append("random stimulus produced no order or no port errors")
    if not h.entries:
        faults.append("random stimulus produced no entry records")
    dut._log.info(f"offers {len(h.offers)}, entries {len(h.entries)}, "
                  f"reference updates {len(h.refs)}")
    report(dut, faults)


# =============================================================================
# Zoom shots
# =============================================================================

def zoom_ctx(dead_time, hist_start=256):
    ctx = Context()
    ctx.hist_start = hist_start
    ctx.dead_time = dead_time
    return ctx


def plan_of(*starts, valid=None):
    """Plan with the given window starts, valid unless told otherwise."""
    valid = valid or [1] * len(starts)
    windows = [(v, s) for v, s in zip(valid, starts)]
    return tuple(windows + [(0, 0)] * (WINDOWS - len(windows)))


def events_at(h, lane, first_cycle, times, spacing=4):
    """Events of one lane, one every spacing cycles from first_cycle."""
    for k, ts in enumerate(times):
        h.add_event(first_cycle + spacing * k, lane, ts)


def lane_offers(h, ch, shot_cycle, end_cycle):
    return [b for cyc, c, b, _, _ in h.offers if c == ch and shot_cycle < cyc <= end_cycle]


def lane_entries(h, ch, shot_cycle, end_cycle):
    return [(r, s, o) for cyc, c, r, s, o, _, _ in h.entries
            if c == ch and shot_cycle < cyc <= end_cycle]


@cocotb.test()
async def zoom_window_edges(dut):
    """Events at W - 1, W, W + 63 and W + 64 of three windows, with and without skew."""
    plans = empty_plans()
    # W_w = 256 + 1024 + 2 s_w: 1480, 1680 and 1880
    plans[0][0] = plan_of(100, 200, 300)
    plans[0][1] = plan_of(100, 200, 300)
    ctx = zoom_ctx(dead_time=0)
    ctx.chan[1] = ChanCfg(skew=37, gate_start=0, gate_end=703, enable=True)
    h = Harness(dut, [ctx] + default_ctxs()[1:], plans=plans)
    await h.start()

    h.add_shot(3, parity=0, bank=0, zoom=1)
    times = [1479, 1480, 1543, 1544, 1679, 1680, 1743, 1744, 1879, 1880, 1943, 1944]
    events_at(h, 0, 6, times)
    events_at(h, 1, 7, [t + 37 for t in times])
    h.add_shot(115, parity=1, bank=0)
    h.add_shot(230, live=0)
    await h.run(250)

    faults = h.check()
    want = [768, 799, 800, 831, 832, 863]
    for ch in (0, 1):
        got = lane_offers(h, ch, 3, 117)
        if got != want:
            faults.append(f"ch {ch} offers {got}, worked example {want}")
    if h.entries:
        faults.append(f"entry records with D = 0: {h.entries}")
    report(dut, faults)


@cocotb.test()
async def zoom_entry_records(dut):
    """Records after offered and not-offered events, several per cycle, dead through a window."""
    plans = empty_plans()
    for ch in range(8):
        plans[0][ch] = plan_of(100, 200, 300)         # W = 1480, 1680, 1880
    ctxs = [zoom_ctx(200), zoom_ctx(512), zoom_ctx(100), zoom_ctx(0)]
    h = Harness(dut, ctxs, plans=plans)
    await h.start()

    # shot 0, D = 200
    h.add_shot(3, parity=0, bank=0, zoom=1, ctx=0)
    events_at(h, 0, 10, [1400, 1500])     # not offered, then offered in window 0
    # shot 1, D = 512
    h.add_shot(115, parity=1, bank=0, zoom=1, ctx=1)
    events_at(h, 1, 120, [1380, 1950])    # one event passes all three windows
    h.add_event(130, 2, 1380)             # three records at the shot end
    # shot 2, D = 100
    h.add_shot(227, parity=0, bank=0, zoom=1, ctx=2)
    events_at(h, 3, 230, [1600, 1700])    # not offered, between windows 0 and 1
    events_at(h, 4, 231, [1380, 1900])    # t_last + D equals W_0
    h.add_shot(339, parity=1, bank=0, zoom=1, ctx=2)
    events_at(h, 4, 342, [1381, 1900])    # one LSB later
    h.add_shot(451, live=0)
    await h.run(470)

    faults = h.check()
    # shot 0: W0 o = min(32, (1400 + 200 - 1480 + 1) >> 1) = 32, passed by 1500
    #         W1 at the shot end, offered last event: (1500 + 200 - 1680 + 1) >> 1 = 10
    # shot 1: W0 and W1 saturate, W2 (1380 + 512 - 1880 + 1) >> 1 = 6
    # shot 2: W1 (1600 + 100 - 1680 + 1) >> 1 = 10 at the event 1700, none for
    #         W2 because the last event before it (1700) ends at 1800
    # shot 3: W0 (1381 + 100 - 1480 + 1) >> 1 = 1
    worked = [
        (0, 3, 115, [(2, 768, 31), (3, 800, 9)]),
        (1, 115, 227, [(2, 768, 31), (3, 800, 31), (4, 832, 5)]),
        (2, 115, 227, [(2, 768, 31), (3, 800, 31), (4, 832, 5)]),
        (3, 227, 339, [(3, 800, 9)]),
        (4, 227, 339, []),
        (4, 339, 451, [(2, 768, 0)]),
    ]
    for ch, begin, end, want in worked:
        got = lane_entries(h, ch, begin, end + LANE_LATENCY + 4)
        if got != want:
            faults.append(f"ch {ch} shot at {begin}: entries {got}, worked example {want}")
    offers = lane_offers(h, 0, 3, 117)
    if offers != [778]:
        faults.append(f"ch 0 offers {offers}, worked example [778]")
    report(dut, faults)


@cocotb.test()
async def zoom_invalid_and_disabled(dut):
    """Invalid windows, an empty plan, a disabled channel and the plan of the shot's bank."""
    plans = empty_plans()
    plans[0][0] = plan_of(100, 200, 300, valid=[1, 0, 0])
    plans[0][1] = plan_of(100, 200, 300, valid=[0, 0, 0])
    plans[0][2] = plan_of(100, 200, 300)
    plans[1][3] = plan_of(200, 300)
    plans[0][3] = plan_of(0, 5600)
    ctx = zoom_ctx(512)
    ctx.chan[2] = ChanCfg(skew=0, gate_start=0, gate_end=703, enable=False)
    h = Harness(dut, [ctx] + default_ctxs()[1:], plans=plans)
    await h.start()

    times = [1400, 1500, 1700, 1900, 1901]
    h.add_shot(3, parity=0, bank=0, zoom=1)
    for ch in range(3):
        events_at(h, ch, 6, times)
    events_at(h, 3, 6, [1280, 1343, 12480, 12543])
    h.add_shot(115, parity=1, bank=1, zoom=1)
    events_at(h, 3, 118, [1500, 1680, 1743, 1880])
    h.add_shot(227, live=0)
    await h.run(250)

    faults = h.check()
    got = lane_offers(h, 0, 3, 117)
    if got != [778]:
        faults.append(f"ch 0 offers {got}, only window 0 is valid")
    if any(c == 0 and r != 2 for _, c, r, *_ in h.entries):
        faults.append("ch 0 record for an invalid window")
    if any(c in (1, 2) for _, c, *_ in h.offers + h.entries):
        faults.append("empty plan or disabled channel produced output")
    # window 5600 of bank 0 covers t 12480 to 12543
    want = [768, 799, 800, 831]
    got = lane_offers(h, 3, 3, 117)
    if got != want:
        faults.append(f"ch 3 bank 0 offers {got}, expected {want}")
    # bank 1 windows start at 1680 and 1880 as windows 0 and 1
    want = [768, 799, 800]
    got = lane_offers(h, 3, 117, 240)
    if got != want:
        faults.append(f"ch 3 bank 1 offers {got}, expected {want}")
    counter_faults, totals = await h.check_counters()
    faults += counter_faults
    if totals[2] != [0, 0]:
        faults.append(f"disabled channel totals {totals[2]}")
    report(dut, faults)


@cocotb.test()
async def zoom_reference_window(dut):
    """Reference zoom bins at the window edges of both banks, and a coarse shot."""
    ctx = Context()
    ctx.ref_start = 768
    h = Harness(dut, [ctx] + default_ctxs()[1:], ref_zs=(24, 960))
    await h.start()

    h.add_shot(3, parity=0, bank=0, zoom=1)
    events_at(h, REF, 6, [791, 792, 793, 855, 856])
    h.add_shot(115, parity=1, bank=1, zoom=1)
    events_at(h, REF, 118, [1727, 1728, 1791, 1792])
    h.add_shot(227, parity=0, bank=1)
    events_at(h, REF, 230, [767, 768, 1791, 1792])
    h.add_shot(339, live=0)
    await h.run(360)

    faults = h.check()
    want = [(64, 0), (64, 0), (95, 0), (64, 1), (95, 1), (0, 1), (63, 1)]
    got = [(b, k) for _, b, k in h.refs]
    if got != want:
        faults.append(f"reference updates {got}, worked example {want}")
    report(dut, faults)


@cocotb.test()
async def zoom_queue_depth(dut):
    """Three records at a shot end and three more at the second event of the next shot."""
    plans = empty_plans()
    plans[0][5] = plan_of(100, 200, 300)
    plans[1][5] = plan_of(100, 200, 300)
    h = Harness(dut, [zoom_ctx(512)] + default_ctxs()[1:], plans=plans)
    await h.start()

    h.add_shot(3, parity=0, bank=0, zoom=1)
    h.add_event(20, 5, 1380)
    h.add_shot(115, parity=1, bank=1, zoom=1)
    # closer than the port contract, so the queue sees both shots at once
    h.add_event(116, 5, 1380)
    h.add_event(117, 5, 1950)
    h.add_shot(227, live=0)
    await h.run(250)

    faults = h.check()
    records = [(r, s, o, b) for _, c, r, s, o, _, b in h.entries if c == 5]
    want = [(2, 768, 31, 0), (3, 800, 31, 0), (4, 832, 5, 0),
            (2, 768, 31, 1), (3, 800, 31, 1), (4, 832, 5, 1)]
    if records != want:
        faults.append(f"records {records}, worked example {want}")
    report(dut, faults)


def random_plan(rng, hist_room):
    """Valid windows first, in increasing order, never overlapping."""
    count = rng.choice([0, 1, 2, 3, 3, 3])
    starts = []
    s = rng.randrange(0, 200)
    for _ in range(count):
        if s > hist_room:
            break
        starts.append(s)
        s += 32 + rng.choice([0, 0, 1, 5, 40, rng.randrange(300)])
    return plan_of(*starts) if starts else NO_PLAN


@cocotb.test()
async def random_zoom_shots(dut):
    """Random plans, contexts and events in mixed coarse and zoom shots against the models."""
    rng = random.Random(20270311)
    ctxs = []
    for _ in range(NUM_CTX):
        ctx = Context()
        ctx.dead_time = rng.choice([0, 16, 100, 512, rng.randrange(0, 513)])
        ctx.hist_start = rng.randrange(ctx.dead_time, 1024)
        ctx.ref_start = rng.randrange(0, 3000)
        ctx.ref_enable = rng.random() < 0.8
        for ch in range(NUM_CH):
            start = rng.choice([0, 0, rng.randrange(0, 704)])
            end = rng.choice([703, rng.randrange(0, 704)])
            ctx.chan[ch] = ChanCfg(skew=rng.randrange(0, 1024), gate_start=start,
                                   gate_end=end, enable=rng.random() < 0.9)
        ctxs.append(ctx)

    def new_plans():
        return [[random_plan(rng, 1200) for _ in range(NUM_CH)] for _ in range(2)]

    h = Harness(dut, ctxs, plans=new_plans(),
                ref_zs=(rng.randrange(0, 961), rng.randrange(0, 961)))
    await h.start()

    cycle = 2
    parity = 0
    bank = 0
    for shot in range(24):
        live = 0 if shot == 11 else 1
        zoom = int(rng.random() < 0.7)
        ctx_index = rng.randrange(NUM_CTX)
        h.add_shot(cycle, live=live, ctx=ctx_index, parity=parity, bank=bank, zoom=zoom)
        plans, ref_zs = h.plans_at(cycle)
        ctx = ctxs[ctx_index]
        length = 112 + rng.randrange(8)
        for lane in range(NUM_CH + 1):
            # times near the window edges of the lane's plan, sorted, with a few swaps
            spread = (-600, 100)
            if lane == REF:
                anchors = [ctx.ref_start + ref_zs[bank]]
                skew = 0
                spread = (-80, 100)
            else:
                anchors = [ctx.hist_start + 1024 + 2 * s for v, s in plans[bank][lane] if v]
                anchors = anchors or [ctx.hist_start + 1024]
                skew = ctx.chan[lane].skew
            count = rng.randrange(0, 14)
            times = sorted(max(0, min(65535, rng.choice(anchors) + skew
                                      + rng.randrange(*spread)))
                           for _ in range(count))
            if count > 2 and rng.random() < 0.2:
                k = rng.randrange(count - 1)
                times[k], times[k + 1] = times[k + 1], times[k]
            arrival = cycle + rng.randrange(0, 4)
            for ts in times:
                arrival += rng.choice([1, 2, 4, 5, 8])
                if arrival > cycle + length:
                    break
                h.add_event(arrival, lane, ts)
        cycle += length
        parity ^= 1
        if rng.random() < 0.3:
            bank ^= 1
        if shot % 8 == 7:
            h.change_plans(cycle - 50, new_plans(), (rng.randrange(0, 961), rng.randrange(0, 961)))
    h.add_shot(cycle, live=0)
    await h.run(cycle + 20)

    faults = h.check()
    counter_faults, totals = await h.check_counters()
    faults += counter_faults
    zoom_offers = sum(1 for _, _, b, _, _ in h.offers if b >= 768)
    zoom_entries = sum(1 for _, _, r, *_ in h.entries if r >= 2)
    zoom_refs = sum(1 for _, b, _ in h.refs if b >= 64)
    if not zoom_offers or not zoom_entries or not zoom_refs:
        faults.append(f"random stimulus too thin: {zoom_offers} zoom offers, "
                      f"{zoom_entries} zoom records, {zoom_refs} reference zoom updates")
    dut._log.info(f"zoom offers {zoom_offers}, zoom records {zoom_entries}, "
                  f"reference zoom updates {zoom_refs}, offers {len(h.offers)}")
    report(dut, faults)


# =============================================================================
# Counter clear against an increment
# =============================================================================

CLEAR_LANE    = 5
ORDER_EVENT   = 50               # cycle of the swept order error
PORT_EVENT    = 82               # cycle of the swept port-contract error
SWEEP_BEFORE  = 3
SWEEP_AFTER   = 6
CLEAR_MARGIN  = 10               # no other error of the counter this close to a clear
ORDER, PORT   = 0, 1
KIND_NAMES    = ("order", "port")


def clear_sweep_events(h):
    """Errors before, at and after the swept cycles on a channel lane and the reference lane."""
    h.add_shot(2, parity=0, bank=0)
    for lane in (CLEAR_LANE, REF):
        h.add_event(10, lane, 500)
        h.add_event(12, lane, 400)          # order error
        h.add_event(13, lane, 600)          # port error, 3 cycles after 10
        h.add_event(40, lane, 1000)
        h.add_event(ORDER_EVENT, lane, 900)
        h.add_event(80, lane, 1500)
        h.add_event(PORT_EVENT, lane, 1600)
        h.add_event(120, lane, 2000)
        h.add_event(121, lane, 2100)        # port error
        h.add_event(130, lane, 2050)        # order error
    # another lane with an order error before every clear
    h.add_event(11, 0, 300)
    h.add_event(12, 0, 200)
    h.add_shot(200, live=0)


def error_totals(h, last_cycle):
    """Model error counts per lane over the events up to and including a cycle."""
    events = h.events
    h.events = {cycle: lanes for cycle, lanes in events.items() if cycle <= last_cycle}
    try:
        _, totals = h.expected()
    finally:
        h.events = events
    return totals


def error_cycles(h, lane, kind):
    """Arrival cycles of the events that the model counts as errors of one kind."""
    cycles = []
    previous = 0
    for cycle in sorted(h.events):
        count = error_totals(h, cycle)[lane][kind]
        if count > previous:
            cycles += [cycle] * (count - previous)
        previous = count
    return cycles


def boundary_of(states):
    """First clear cycle that drops the swept event, or None unless the states step once."""
    cycles = sorted(states)
    values = [states[cycle] for cycle in cycles]
    steps = sum(1 for a, b in zip(values, values[1:]) if a != b)
    if values[0] != 1 or values[-1] != 0 or steps != 1:
        return None
    return cycles[values.index(0)]


@cocotb.test()
async def counter_clear_sweep(dut):
    """CNT_CLEAR swept over the cycles around an order and a port-contract error."""
    faults = []
    first = True
    boundaries = {}
    for kind, event in ((ORDER, ORDER_EVENT), (PORT, PORT_EVENT)):
        states = {lane: {} for lane in (CLEAR_LANE, REF)}
        pulses = {}
        model = None
        for clear in range(event - SWEEP_BEFORE, event + SWEEP_AFTER + 1):
            h = Harness(dut, default_ctxs())
            await h.start(clock=first)
            first = False
            clear_sweep_events(h)
            h.clears = {clear}
            if model is None:
                model = {(lane, counted): error_cycles(h, lane, counted)
                         for lane in (0, CLEAR_LANE, REF) for counted in (ORDER, PORT)}
            await h.run(230)
            where = f"clear in cycle {clear}"
            faults += [f"{where}: {text}" for text in h.check()]
            pulses[clear] = [c for c in h.port_err_cycles if event <= c <= event + SWEEP_AFTER]

            for lane in range(NUM_CH + 1):
                got = await h.read_counters(lane)
                for counted in (ORDER, PORT):
                    cycles = model.get((lane, counted), [])
                    swept = counted == kind and lane in (CLEAR_LANE, REF)
                    near = [c for c in cycles if abs(c - clear) <= CLEAR_MARGIN]
                    if swept:
                        near = [c for c in near if c != event]
                        if cycles.count(event) != 1:
                            faults.append(f"lane {lane}: the model counts {cycles.count(event)} "
                                          f"{KIND_NAMES[counted]} errors at cycle {event}")
                    if near:
                        faults.append(f"{where}: lane {lane} has {KIND_NAMES[counted]} errors "
                                      f"at {near}, too close to the clear to predict")
                    settled = sum(1 for c in cycles if c > clear and not (swept and c == event))
                    extra = got[counted] - settled
                    if extra not in ((0, 1) if swept else (0,)):
                        faults.append(f"{where}: lane {lane} {KIND_NAMES[counted]} counter "
                                      f"{got[counted]}, model {settled} from the events after "
                                      f"the clear" + (" plus 0 or 1 for the swept event"
                                                      if swept else ""))
                    if swept:
                        states[lane][clear] = extra

        for lane, seen in states.items():
            boundary = boundary_of(seen)
            name = "reference lane" if lane == REF else f"lane {lane}"
            if boundary is None:
                faults.append(f"{name}: {KIND_NAMES[kind]} error at cycle {event} counted "
                              f"after clears in cycles {sorted(seen)} as "
                              f"{[seen[c] for c in sorted(seen)]}, not one boundary")
                continue
            boundaries[(name, KIND_NAMES[kind])] = boundary - event
        pulse = sorted({c for cycles in pulses.values() for c in cycles})
        dut._log.info(f"{KIND_NAMES[kind]} error arriving in cycle {event}: o_port_err in "
                      f"cycles {pulse}")

    # the specification leaves the cycle of the increment open, so it is only logged
    for (name, kind), offset in sorted(boundaries.items()):
        dut._log.info(f"{name} {kind} error in cycle n: a clear in cycle n + {offset} or later "
                      f"drops it, one in n + {offset - 1} or earlier keeps it")
    report(dut, faults)


@cocotb.test()
async def counter_clear_read(dut):
    """Counter reads around CNT_CLEAR, cycle by cycle, from the interface rule."""
    faults = []
    first = True

    async def traced(lane, clear):
        nonlocal first
        h = Harness(dut, default_ctxs())
        await h.start(clock=first)
        first = False
        clear_sweep_events(h)
        h.clears = set() if clear is None else {clear}
        h.trace_sel = CNT_SEL_REF if lane == REF else lane
        await h.run(230)
        return h.trace, h.check()

    for lane in (CLEAR_LANE, REF):
        name = "reference lane" if lane == REF else f"lane {lane}"
        baseline, found = await traced(lane, None)
        faults += [f"{name}, no clear: {text}" for text in found]
        # cycles whose read first shows an increment, after the selection settles
        steps = [t for t in range(4, len(baseline)) if baseline[t] != baseline[t - 1]]
        dut._log.info(f"{name}: counters (order, port) step in cycles {steps}")
        if len(steps) < 4:
            faults.append(f"{name}: only {len(steps)} counter steps in the stimulus")
        for clear in sorted({c for step in steps for c in range(step - 3, step + 2)}):
            got, found = await traced(lane, clear)
            where = f"{name}, clear in cycle {clear}"
            faults += [f"{where}: {text}" for text in found]
            want = cleared_trace(baseline, clear)
            bad = [t for t in range(len(want)) if sampled(t, clear) and got[t] != want[t]]
            if bad:
                t = bad[0]
                faults.append(f"{where}: counters (order, port) read {got[t]} in cycle {t}, "
                              f"rule {want[t]}, {len(bad)} cycles off")
    report(dut, faults)
