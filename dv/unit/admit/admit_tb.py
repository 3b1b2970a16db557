# =============================================================================
# admit_tb.py : cocotb tests of the admission arbiter
# =============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from bk_clear_rule import PULSE_DELAY, cleared_trace, sampled
from unit.admit.admit_model import (
    CAP, ENTRY_LATE_MAX, REGION_GATE, REGION_SPAN, REGION_ZOOM0, Checker, StimulusBuilder,
    pack_ctx, pack_entry, pack_offer, pack_shot,
)

ENG_CH = int(os.environ.get("ADMIT_ENG_CH", "16"))
CH_BASE = int(os.environ.get("ADMIT_CH_BASE", "16"))
OFFER_W = 12
ENTRY_W = 20

# -----------------------------------------------------------------------------
# Driver
# -----------------------------------------------------------------------------


def schedule(stim):
    """Per-cycle input words."""
    markers = {s.marker: s for s in stim.shots}
    offers = {}
    for offer in stim.offers:
        mask, word = offers.get(offer.cycle, (0, 0))
        parity = stim.shots[offer.shot].parity
        mask |= 1 << offer.ch
        word |= pack_offer(offer.bin, parity, offer.bank) << (OFFER_W * offer.ch)
        offers[offer.cycle] = (mask, word)
    entries = {}
    for entry in stim.entries:
        mask, word = entries.get(entry.cycle, (0, 0))
        parity = stim.shots[entry.shot].parity
        assert not (mask >> entry.ch) & 1
        mask |= 1 << entry.ch
        word |= pack_entry(entry.region, entry.start, entry.slot, parity,
                           entry.bank) << (ENTRY_W * entry.ch)
        entries[entry.cycle] = (mask, word)
    return markers, offers, entries


def start_clock(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())


async def reset(dut):
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    dut.i_shot_start.value = 0
    dut.i_shot.value = 0
    dut.i_offer_valid.value = 0
    dut.i_offer.value = 0
    dut.i_entry_valid.value = 0
    dut.i_entry.value = 0
    dut.i_cnt_sel.value = 0
    dut.i_cnt_clear.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def play(dut, stim, clear_at=None, sel=None, trace=None):
    """Drives the stimulus cycle by cycle and feeds the checker.

    With sel, the counters of that selection are appended to trace in every
    cycle, as a host read would sample them. clear_at is the cycle of a
    clearing write, whose pulse comes PULSE_DELAY later.
    """
    checker = Checker(stim, dut._log)
    await reset(dut)
    dut.i_ctx.value = pack_ctx(stim.ctx)
    if sel is not None:
        dut.i_cnt_sel.value = sel
    markers, offers, entries = schedule(stim)
    for t in range(stim.length):
        await RisingEdge(dut.i_clk)
        shot = markers.get(t)
        dut.i_shot_start.value = 1 if shot else 0
        if shot:
            dut.i_shot.value = pack_shot(shot.live, shot.parity, shot.bank, shot.ctx,
                                         zoom=shot.zoom)
        mask, word = offers.get(t, (0, 0))
        dut.i_offer_valid.value = mask
        if mask:
            dut.i_offer.value = word
        mask, word = entries.get(t, (0, 0))
        dut.i_entry_valid.value = mask
        if mask:
            dut.i_entry.value = word
        dut.i_cnt_clear.value = 1 if clear_at is not None and t == clear_at + PULSE_DELAY else 0
        await ReadOnly()
        upd = dut.o_upd.value.to_unsigned() if dut.o_upd_valid.value == 1 else None
        tr = dut.o_tr.value.to_unsigned() if dut.o_tr_valid.value == 1 else None
        checker.cycle(t, upd, tr, dut.o_pending.value.to_unsigned())
        if sel is not None:
            trace.append(tuple(getattr(dut, f"o_cnt_{name}").value.to_unsigned()
                               for name in COUNTER_NAMES))
    await RisingEdge(dut.i_clk)
    dut.i_offer_valid.value = 0
    dut.i_entry_valid.value = 0
    dut.i_shot_start.value = 0
    dut.i_cnt_clear.value = 0
    checker.check_final()
    await ReadOnly()
    if dut.o_pending.value.to_unsigned() != 0:
        checker.error("o_pending still set after the drain")
    return checker


async def read_counters(dut, sel):
    await RisingEdge(dut.i_clk)
    dut.i_cnt_sel.value = sel
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    return (dut.o_cnt_offered.value.to_unsigned(), dut.o_cnt_accepted.value.to_unsigned(),
            dut.o_cnt_trunc.value.to_unsigned(), dut.o_cnt_notkept.value.to_unsigned())


async def check_counters(dut, checker, since=None):
    for ch in range(ENG_CH):
        got = await read_counters(dut, CH_BASE + ch)
        expect = checker.counters(ch, since)
        if got != expect:
            checker.error(f"ch {ch}: counters (offered, accepted, trunc, not kept) "
                          f"{got}, checker {expect}")
    for sel in (CH_BASE - 1, CH_BASE + ENG_CH, 32):
        if 0 <= sel < 64:
            got = await read_counters(dut, sel)
            if got != (0, 0, 0, 0):
                checker.error(f"i_cnt_sel {sel} outside the engine reads {got}")


def finish(checker):
    assert not checker.errors, f"{len(checker.errors)} rule violations, first: {checker.errors[0]}"


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------


def contexts(g=4, quantum=1):
    return [{"g": g, "quantum": quantum} for _ in range(4)]


def flood(builder, channels, spacing=4, phases=None):
    first = builder.stim.shots[0].marker + 1
    last = builder.stim.shots[-1].marker
    for ch in channels:
        phase = phases[ch] if phases else builder.rng.randrange(spacing)
        t = first + phase
        while t <= last:
            builder.offer(ch, t, spacing)
            t += spacing


def light(builder, channels, count):
    for shot in builder.stim.shots[:-1]:
        if not shot.live:
            continue
        for ch in channels:
            cycles = sorted(builder.rng.sample(range(shot.marker + 2, shot.end), count * 6))
            placed = 0
            for t in cycles:
                if placed < count and builder.offer(ch, t):
                    placed += 1


def shot_run(builder, shots, ctx_of=lambda k: 0, dither=True):
    for k in range(shots):
        builder.shot(ctx=ctx_of(k), period=112 + (builder.rng.randrange(8) if dither else 0))
    builder.shot(live=0)


def report_shares(dut, name, checker, stim, channels):
    steady = [s.index for s in stim.shots[2:-2] if s.live]
    shares = checker.shares(steady, channels)
    text = " ".join(f"{v:.2f}" for v in shares)
    dut._log.info(f"shares {name}: channels {list(channels)} mean kept per shot: {text}")
    return shares


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def flood_single(dut):
    """One channel flooded, the rest idle."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(), "admit-flood-single")
    shot_run(builder, 24)
    flood(builder, [0])
    stim = builder.finish()
    checker = await play(dut, stim)
    report_shares(dut, "single", checker, stim, [0])
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def flood_all(dut):
    """Every channel flooded."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(), "admit-flood-all")
    shot_run(builder, 24)
    flood(builder, range(ENG_CH))
    stim = builder.finish()
    checker = await play(dut, stim)
    report_shares(dut, "all", checker, stim, range(ENG_CH))
    await check_counters(dut, checker)
    finish(checker)

    # Events start 16 cycles after each trigger, as with a TDC latency and
    # HIST_START ahead of the first bin.
    builder = StimulusBuilder(ENG_CH, contexts(), "admit-flood-all-late")
    shot_run(builder, 24)
    for shot in builder.stim.shots[:-1]:
        for ch in range(ENG_CH):
            t = shot.marker + 17 + ch % 4
            while t <= shot.end:
                builder.offer(ch, t)
                t += 4
    stim = builder.finish()
    checker = await play(dut, stim)
    report_shares(dut, "all, 16-cycle gap after the trigger", checker, stim, range(ENG_CH))
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def flood_half(dut):
    """Half the channels flooded, the others within G."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(), "admit-flood-half")
    shot_run(builder, 24)
    half = ENG_CH // 2
    flood(builder, range(half))
    light(builder, range(half, ENG_CH), 2)
    stim = builder.finish()
    checker = await play(dut, stim)
    report_shares(dut, "half", checker, stim, range(half))
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def g_sweep(dut):
    """G from 0 to 4 under full flood."""
    start_clock(dut)
    for g_set in ([0, 1, 2, 3], [4, 4, 4, 4]):
        ctx = [{"g": g, "quantum": 1} for g in g_set]
        builder = StimulusBuilder(ENG_CH, ctx, f"admit-g-sweep-{g_set[0]}")
        shot_run(builder, 24, ctx_of=lambda k: k % 4)
        flood(builder, range(ENG_CH))
        stim = builder.finish()
        checker = await play(dut, stim)
        for g in sorted(set(g_set)):
            shots = [s.index for s in stim.shots[2:-2] if s.live and s.g == g]
            shares = checker.shares(shots, range(ENG_CH))
            dut._log.info(f"shares G={g} all flooded: mean {sum(shares) / len(shares):.2f} "
                          f"min {min(shares):.2f} max {max(shares):.2f}")
        await check_counters(dut, checker)
        finish(checker)


@cocotb.test()
async def quantum(dut):
    """Deficit round robin with quantum above one."""
    start_clock(dut)
    for q in (1, 3, 15):
        builder = StimulusBuilder(ENG_CH, contexts(g=2, quantum=q), f"admit-quantum-{q}")
        shot_run(builder, 16)
        half = ENG_CH // 2
        flood(builder, range(half))
        light(builder, range(half, ENG_CH), 3)
        stim = builder.finish()
        checker = await play(dut, stim)
        report_shares(dut, f"quantum {q} G=2 half", checker, stim, range(half))
        await check_counters(dut, checker)
        finish(checker)


@cocotb.test()
async def marker_cycle(dut):
    """Offers in the cycle of the shot marker and the cycle after."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=2), "admit-marker-cycle")
    shot_run(builder, 12)
    for shot in builder.stim.shots[1:]:
        for ch in range(ENG_CH):
            builder.offer(ch, shot.marker - 8)
            if ch % 2 == 0:
                builder.offer(ch, shot.marker)
            else:
                builder.offer(ch, shot.marker + 1)
            builder.offer(ch, shot.marker + 5)
    stim = builder.finish()
    checker = await play(dut, stim)
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def end_marker(dut):
    """A live=0 marker ends the run, then a restart on either parity."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=3), "admit-end-marker")
    for _ in range(6):
        builder.shot()
    builder.shot(live=0, period=300)
    builder.shot(parity=builder.parity, bank=1)
    for _ in range(4):
        builder.shot(bank=1)
    builder.shot(live=0, period=200)
    for _ in range(3):
        builder.shot(bank=0)
    builder.shot(live=0)
    flood(builder, range(ENG_CH))
    add_entries(builder, range(ENG_CH))
    stim = builder.finish()
    checker = await play(dut, stim)
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def fifo_full(dut):
    """Back-to-back arrivals that fill one queue while the rest hold the engine."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=4), "admit-fifo-full")
    shot_run(builder, 10)
    for shot in builder.stim.shots[:-1]:
        for ch in range(1, ENG_CH):
            for k in range(6):
                builder.offer(ch, shot.marker + 1 + 4 * k + (ch % 4))
        for k in range(14):
            builder.offer(0, shot.marker + 3 + k, spacing=1)
    stim = builder.finish()
    checker = await play(dut, stim)
    full = sum(1 for (c, _), o in checker.first_notkept.items() if c == 0 and o.idx < 12)
    dut._log.info(f"fifo_full: channel 0 truncated early in {full} shots")
    if full == 0:
        checker.error("fifo_full stimulus never truncated channel 0 early")
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def overlap(dut):
    """Ending-shot tail served across the marker or discarded by a new-shot write."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=2), "admit-overlap")
    shot_run(builder, 16, dither=False)
    half = ENG_CH // 2
    for shot in builder.stim.shots[:-1]:
        for ch in range(ENG_CH):
            if shot.index % 2 == 1 and ch < half:
                builder.offer(ch, shot.marker + 4)
                builder.offer(ch, shot.marker + 8)
            # a burst closer than the port contract fills every queue at the marker
            for t in range(shot.end - 7, shot.end + 1):
                builder.offer(ch, t, spacing=1)
    stim = builder.finish()
    checker = await play(dut, stim)
    await check_counters(dut, checker)
    finish(checker)


@cocotb.test()
async def budget_drop(dut):
    """A head at the cap dropped while guaranteed heads of other channels hold the engine."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=4), "admit-budget-drop")
    shot_run(builder, 8, dither=False)
    for shot in builder.stim.shots[:-1:2]:
        for k in range(16):
            builder.offer(0, shot.marker + 1 + 4 * k)
        builder.offer(0, shot.end - 1)
        # a burst closer than the port contract keeps guaranteed heads queued past the marker
        for ch in range(1, ENG_CH):
            for t in range(shot.end - 4, shot.end):
                builder.offer(ch, t, spacing=1)
    stim = builder.finish()
    checker = await play(dut, stim)
    await check_counters(dut, checker)
    finish(checker)


def add_entries(builder, channels):
    for shot in builder.stim.shots[:-1]:
        if not shot.live:
            continue
        for ch in channels:
            if builder.rng.random() < 0.7:
                cycle = shot.end + builder.rng.randrange(ENTRY_LATE_MAX + 1)
                builder.entry(ch, shot, cycle, REGION_SPAN, 0, builder.rng.randrange(32))
            if builder.rng.random() < 0.6:
                start = 64 + builder.rng.randrange(200)
                cycle = shot.marker + 3 + builder.rng.randrange(shot.end - shot.marker
                                                                + ENTRY_LATE_MAX - 3)
                builder.entry(ch, shot, cycle, REGION_GATE, start, builder.rng.randrange(32))


@cocotb.test()
async def random_traffic(dut):
    """Random rates, G, quantum, dither, banks, entries and stops on named seeds."""
    start_clock(dut)
    for seed in ("admit-random-1", "admit-random-2", "admit-random-3"):
        builder = StimulusBuilder(ENG_CH, [], seed)
        rng = builder.rng
        builder.stim.ctx = [{"g": rng.randrange(5), "quantum": 1 + rng.randrange(15)}
                            for _ in range(4)]
        bank = 0
        for k in range(60):
            if k % 12 == 0:
                bank ^= 1
            if rng.random() < 0.05:
                builder.shot(live=0, period=112 + rng.randrange(200))
            builder.shot(ctx=rng.randrange(4), period=112 + rng.randrange(8), bank=bank)
        builder.shot(live=0)
        rates = [rng.choice([0.0, 0.05, 0.1, 0.25, 0.25]) for _ in range(ENG_CH)]
        for ch in range(ENG_CH):
            t = builder.stim.shots[0].marker + 1
            while t <= builder.stim.shots[-1].marker:
                if rng.random() < rates[ch] * 4 and builder.offer(ch, t):
                    t += 4
                else:
                    t += 1
        add_entries(builder, range(ENG_CH))
        stim = builder.finish()
        checker = await play(dut, stim)
        dut._log.info(f"{seed}: contexts {stim.ctx}, {len(stim.offers)} offers, "
                      f"{sum(checker.kept.values())} kept")
        await check_counters(dut, checker)
        finish(checker)


@cocotb.test()
async def counter_clear(dut):
    """CNT_CLEAR between two bursts and in the middle of traffic."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=2), "admit-counter-clear")
    for _ in range(6):
        builder.shot()
    builder.shot(live=0, period=200)
    quiet_clear = builder.cycle - 100
    for _ in range(6):
        builder.shot(bank=1)
    builder.shot(live=0)
    flood(builder, range(ENG_CH))
    add_entries(builder, range(ENG_CH))
    stim = builder.finish()
    checker = await play(dut, stim, clear_at=quiet_clear)
    await check_counters(dut, checker, since=quiet_clear)
    finish(checker)

    # An offer in cycle t is read first in t + 4, so by the clear rule a clear
    # in cycle k drops the offers up to k - 3 and counts those from k - 2 on.
    builder = StimulusBuilder(ENG_CH, contexts(g=2), "admit-counter-clear-busy")
    shot_run(builder, 6)
    flood(builder, range(ENG_CH), spacing=4, phases=[0] * ENG_CH)
    stim = builder.finish()
    busy_clear = stim.shots[3].marker + 5
    while not any(o.cycle == busy_clear - 2 for o in stim.offers):
        busy_clear += 1
    checker = await play(dut, stim, clear_at=busy_clear)
    for ch in range(ENG_CH):
        got = (await read_counters(dut, CH_BASE + ch))[0]
        expect = sum(1 for o in checker.by_ch[ch] if o.cycle >= busy_clear - 2)
        if got != expect:
            checker.error(f"ch {ch}: offered after a busy clear {got}, expected {expect}")
    finish(checker)


# -----------------------------------------------------------------------------
# Zoom shots
# -----------------------------------------------------------------------------

ZOOM_BIN0 = 768
WINDOW_STARTS = (768, 800, 832)


def zoom_channel(builder, ch, shot, bins, records, record_cycle):
    """Offers of one channel at the given zoom bins and its window records."""
    t = shot.marker + 2 + ch
    for bin_ in bins:
        builder.offer(ch, t, bin_=bin_)
        t += 4
    for window, slot in records:
        builder.entry(ch, shot, record_cycle, REGION_ZOOM0 + window, WINDOW_STARTS[window], slot)
        record_cycle += 1


@cocotb.test()
async def zoom_entries(dut):
    """Zoom records against truncations in an earlier window, at and inside a window, and none."""
    start_clock(dut)
    builder = StimulusBuilder(ENG_CH, contexts(g=4), "admit-zoom-entries")
    for k in range(8):
        builder.shot(zoom=int(k % 4 != 3))
    builder.shot(live=0)
    records = [(0, 31), (1, 9), (2, 5)]
    # 17 offers and more exceed the cap of 16, so the 17th is the truncation bin
    cases = {
        0: [768 + k for k in range(20)],                     # truncated in window 0
        1: [770 + k for k in range(16)] + [800, 801, 802],    # at the start of window 1
        2: [770 + k for k in range(15)] + [805 + k for k in range(4)],  # inside window 1
        3: [768, 780, 801, 833, 850],                        # not truncated
    }
    expect_trunc = {0: 784, 1: 800, 2: 806}
    for shot in builder.stim.shots[:-1]:
        if not shot.zoom:
            continue
        for ch, bins in cases.items():
            early = shot.marker + 3 + 2 * ch if ch % 2 else shot.end + ch % ENTRY_LATE_MAX
            zoom_channel(builder, ch, shot, bins, records, early)
    stim = builder.finish()
    checker = await play(dut, stim)

    zoom_shots = [s.index for s in stim.shots if s.live and s.zoom]
    for ch, bin_ in expect_trunc.items():
        got = [checker.first_notkept[(ch, s)].bin if (ch, s) in checker.first_notkept else None
               for s in zoom_shots]
        if got != [bin_] * len(zoom_shots):
            checker.error(f"ch {ch}: truncation bins {got}, stimulus meant {bin_}")
    if any((3, s) in checker.first_notkept for s in zoom_shots):
        checker.error("ch 3 truncated in a zoom shot")
    # records left per zoom shot, counted from the observed stream
    want = {0: [928 + 31], 1: [928 + 31, 960 + 9], 2: [928 + 31, 960 + 9],
            3: [928 + 31, 960 + 9, 992 + 5]}
    for ch, bins in want.items():
        seen = [b for b, _ in checker.tr_seen[ch] if b >= 928]
        if seen != bins * len(zoom_shots):
            checker.error(f"ch {ch}: zoom entry bins {seen[:6]}, per shot {bins}")
    await check_counters(dut, checker)
    finish(checker)


# -----------------------------------------------------------------------------
# Counter clear against an increment
# -----------------------------------------------------------------------------

SWEEP_CH      = 1
QUIET_CH      = 2
NOTKEPT_SPAN  = 10     # cycles after its offer in which a not-kept count may land
TRUNC_SPAN    = 30     # cycles after the marker ending a shot in which its truncation may count
COUNTER_NAMES = ("offered", "accepted", "trunc", "notkept")


def clear_sweep_stimulus():
    """Bursts of one channel before, at and after the swept cycles, and a lone kept event."""
    builder = StimulusBuilder(ENG_CH, contexts(g=4), "admit-clear-sweep")
    for _ in range(7):
        builder.shot()
    builder.shot(live=0)
    shots = builder.stim.shots

    def burst(ch, shot, count, first=2):
        for k in range(count):
            builder.offer(ch, shot.marker + first + 4 * k)

    burst(SWEEP_CH, shots[0], CAP + 2)
    builder.offer(SWEEP_CH, shots[1].marker + 50)
    burst(SWEEP_CH, shots[2], CAP + 1)      # the last one is not kept and truncates the shot
    burst(SWEEP_CH, shots[4], CAP + 2)
    burst(QUIET_CH, shots[0], 5, first=3)
    burst(QUIET_CH, shots[5], 3, first=3)
    return builder.finish()


def increments(checker, stim, ch):
    """Open span (lo, hi) of clear cycles for every increment of a channel, per counter.

    A clear before lo leaves the increment counted and one after hi drops
    it. A clear drops every increment that a read shows first in the cycle
    after the clear or earlier. An offer in cycle t is read first in t + 4
    and a grant seen on o_upd in cycle u in u + 2, so offered and accepted
    events have an empty span (hi = lo - 1): an offer counts after a clear
    in t + 2 or earlier, and a grant after a clear in u or earlier. The
    cycle in which a truncation or a not-kept event counts is not given, so
    those get a span.
    """
    kept = {id(offer) for offer in checker.kept_offers}
    offers = checker.by_ch[ch]
    upd = [t for offer, t in zip(checker.kept_offers, checker.kept_cycles) if offer.ch == ch]
    return {
        "offered":  [(offer.cycle + 3, offer.cycle + 2) for offer in offers],
        "accepted": [(t + 1, t) for t in upd],
        "trunc":    [(stim.shots[shot].end, stim.shots[shot].end + TRUNC_SPAN)
                     for (c, shot) in checker.first_notkept if c == ch],
        "notkept":  [(offer.cycle, offer.cycle + NOTKEPT_SPAN) for offer in offers
                     if id(offer) not in kept],
    }


def one_boundary(states):
    """First clear cycle that drops the swept increment, or None unless the states step once."""
    cycles = sorted(states)
    values = [states[cycle] for cycle in cycles]
    steps = sum(1 for a, b in zip(values, values[1:]) if a != b)
    if values[0] != 1 or values[-1] != 0 or steps != 1:
        return None
    return cycles[values.index(0)]


@cocotb.test()
async def counter_clear_sweep(dut):
    """CNT_CLEAR swept over the cycles around an increment of each of the four counters."""
    start_clock(dut)
    stim = clear_sweep_stimulus()
    shots = stim.shots
    errors = []

    # the run without a clear, and what the stimulus must give
    checker = await play(dut, stim)
    await check_counters(dut, checker)
    errors += checker.errors
    kept = {shot: checker.kept.get((SWEEP_CH, shot), 0) for shot in (0, 1, 2, 4)}
    ended = sorted(shot for (c, shot) in checker.first_notkept if c == SWEEP_CH)
    quiet = [checker.kept.get((QUIET_CH, shot), 0) for shot in (0, 5)]
    if kept != {0: CAP, 1: 1, 2: CAP, 4: CAP} or ended != [0, 2, 4] or quiet != [5, 3]:
        errors.append(f"stimulus: ch {SWEEP_CH} kept {kept}, truncated in shots {ended}, "
                      f"ch {QUIET_CH} kept {quiet}")
    lone = next(o for o in checker.by_ch[SWEEP_CH] if o.shot == 1)
    lone_upd = next(t for o, t in zip(checker.kept_offers, checker.kept_cycles) if o is lone)
    last = [o for o in checker.by_ch[SWEEP_CH] if o.shot == 2][-1]
    targets = {
        "offered":  ((lone.cycle + 3, lone.cycle + 2), range(lone.cycle - 3, lone.cycle + 7)),
        "accepted": ((lone_upd + 1, lone_upd), range(lone_upd - 4, lone_upd + 6)),
        "notkept":  ((last.cycle, last.cycle + NOTKEPT_SPAN),
                     range(last.cycle - 2, last.cycle + NOTKEPT_SPAN + 1)),
        "trunc":    ((shots[2].end, shots[2].end + TRUNC_SPAN),
                     range(shots[2].end + 1, shots[2].end + 21)),
    }

    boundaries = {}
    for swept, (target, clears) in targets.items():
        states = {}
        for clear in clears:
            checker = await play(dut, stim, clear_at=clear)
            where = f"{swept} sweep, clear in cycle {clear}"
            errors += [f"{where}: {text}" for text in checker.errors]
            for ch in (SWEEP_CH, QUIET_CH, 0):
                got = dict(zip(COUNTER_NAMES, await read_counters(dut, CH_BASE + ch)))
                for name, spans in increments(checker, stim, ch).items():
                    counted = sum(1 for lo, _ in spans if clear < lo)
                    open_ = [(lo, hi) for lo, hi in spans if lo <= clear <= hi]
                    is_target = name == swept and ch == SWEEP_CH
                    if open_ and not (is_target and open_ == [target]):
                        errors.append(f"{where}: ch {ch} {name} increments {open_} too close "
                                      f"to the clear to predict")
                    extra = got[name] - counted
                    if not 0 <= extra <= len(open_):
                        errors.append(f"{where}: ch {ch} {name} reads {got[name]}, checker "
                                      f"{counted} after the clear"
                                      + (f" plus up to {len(open_)}" if open_ else ""))
                    if is_target:
                        lo, hi = target
                        states[clear] = extra if lo <= clear <= hi else int(clear < lo)
        boundary = one_boundary(states)
        if boundary is None:
            errors.append(f"{swept}: kept after clears in cycles {sorted(states)} as "
                          f"{[states[c] for c in sorted(states)]}, not one boundary")
        else:
            boundaries[swept] = boundary

    # what the unit specification leaves open is only logged
    anchors = {"offered": ("offer", lone.cycle), "accepted": ("o_upd", lone_upd),
               "notkept": ("offer", last.cycle), "trunc": ("ending marker", shots[2].end)}
    for name, boundary in boundaries.items():
        anchor, cycle = anchors[name]
        dut._log.info(f"{name}: {anchor} in cycle n, a clear in cycle n + {boundary - cycle} "
                      f"or later drops the increment")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


@cocotb.test()
async def counter_clear_read(dut):
    """Counter reads around CNT_CLEAR, cycle by cycle, from the interface rule."""
    start_clock(dut)
    stim = clear_sweep_stimulus()
    shots = stim.shots
    sel = CH_BASE + SWEEP_CH
    baseline = []
    checker = await play(dut, stim, sel=sel, trace=baseline)
    errors = list(checker.errors)
    lone = next(o for o in checker.by_ch[SWEEP_CH] if o.shot == 1)
    last = [o for o in checker.by_ch[SWEEP_CH] if o.shot == 2][-1]
    windows = {
        "offered":  (lone.cycle, lone.cycle + 20),
        "accepted": (lone.cycle, lone.cycle + 20),
        "notkept":  (last.cycle, last.cycle + NOTKEPT_SPAN + 10),
        "trunc":    (shots[2].end, shots[2].end + TRUNC_SPAN),
    }

    # cycles whose read first shows an increment of the swept events
    steps = {}
    for index, name in enumerate(COUNTER_NAMES):
        lo, hi = windows[name]
        steps[name] = [t for t in range(lo, hi + 1)
                       if baseline[t][index] == baseline[t - 1][index] + 1]
        if len(steps[name]) != 1:
            errors.append(f"stimulus: {name} of ch {SWEEP_CH} steps in cycles {steps[name]} "
                          f"of {lo} to {hi}, not once")

    lone_upd = next(t for o, t in zip(checker.kept_offers, checker.kept_cycles) if o is lone)
    anchors = {"offered": ("offer", lone.cycle), "accepted": ("o_upd", lone_upd),
               "notkept": ("offer", last.cycle), "trunc": ("ending marker", shots[2].end)}
    for name, shown in steps.items():
        anchor, cycle = anchors[name]
        dut._log.info(f"{name}: {anchor} in cycle {cycle}, first read showing it in cycle "
                      f"{shown}")
        for first in shown:
            for clear in range(first - 3, first + 2):
                got = []
                checker = await play(dut, stim, clear_at=clear, sel=sel, trace=got)
                where = f"{name} shown first in cycle {first}, clear in cycle {clear}"
                errors += [f"{where}: {text}" for text in checker.errors]
                want = cleared_trace(baseline, clear)
                bad = [t for t in range(len(want)) if sampled(t, clear) and got[t] != want[t]]
                if bad:
                    t = bad[0]
                    errors.append(f"{where}: counters (offered, accepted, trunc, not kept) read "
                                  f"{got[t]} in cycle {t}, rule {want[t]}, {len(bad)} cycles off")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
