# =============================================================================
# test_admit_service.py : self-tests of the admission cycle model
# =============================================================================

import random
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from bk_model.admit_service import (EntryRecord, Marker, Offer, Reading, admit_service,  # noqa: E402
                                    flood_share, readings)
from bk_model.ingress import REGION_SPAN  # noqa: E402

FIRST_MARKER = 20


class Run:
    """Markers, offers and records on a cycle grid, played through the model."""

    def __init__(self, eng_ch=16, g=4, quantum=1):
        self.eng_ch = eng_ch
        self.contexts = [{"g": g, "quantum": quantum} for _ in range(4)]
        self.markers = {}
        self.offers = {}
        self.entries = {}

    def marker(self, cycle, parity, live=1, bank=0):
        self.markers[cycle] = Marker(live, parity, bank, 0)

    def offer(self, cycle, ch, bin_, parity, bank=0):
        self.offers.setdefault(cycle, []).append(Offer(ch, bin_, parity, bank))

    def entry(self, cycle, ch, start, slot, parity, bank=0):
        self.entries.setdefault(cycle, []).append(
            EntryRecord(ch, REGION_SPAN, start, slot, parity, bank))

    def play(self, length, reading=Reading()):
        return admit_service(self.eng_ch, self.contexts, self.markers, self.offers,
                             self.entries, length, reading)


def flood_run(eng_ch, g, quantum, flooded, light=0, shots=24, seed=1):
    """Flooded channels offer every 4 cycles, the others light events per shot."""
    rng = random.Random(seed)
    run = Run(eng_ch, g, quantum)
    starts = []
    cycle = FIRST_MARKER
    for k in range(shots):
        run.marker(cycle, k % 2)
        starts.append(cycle)
        cycle += 112 + rng.randrange(8)
    run.marker(cycle, (shots - 1) % 2, live=0)
    starts.append(cycle)
    for k, (begin, end) in enumerate(zip(starts, starts[1:])):
        for ch in range(eng_ch):
            if ch < flooded:
                times = range(begin + 1 + ch % 4, end + 1, 4)
            else:
                times = sorted(rng.sample(range(begin + 2, end, 4), light))
            for t in times:
                run.offer(t, ch, (t - begin) % 768, k % 2)
    result = run.play(cycle + 400)
    steady = starts[2:-3]
    return [sum(result.kept[(m, ch)] for m in steady) / len(steady) for ch in range(flooded)]


# =============================================================================
# Shares by the rules
# =============================================================================

# G = 4, quantum 1 and 16 channels give a pool of 112 - 16 * 4 = 48 events.
# A lone flooded channel is held at the cap, 16 flooded channels share the
# pool as 4 + 48 / 16 = 7 and 8 beside 8 channels within G as 4 + 48 / 8 = 10.
RULE_SHARES = [
    (16, 4, 1, 1, 0, 16.0),
    (16, 4, 1, 16, 0, 7.0),
    (16, 4, 1, 8, 2, 10.0),
    (16, 0, 1, 16, 0, 7.0),
    (16, 2, 1, 16, 0, 7.0),
    (4, 4, 1, 1, 0, 16.0),
    (4, 4, 1, 4, 0, 16.0),
]


@pytest.mark.parametrize("eng_ch,g,quantum,flooded,light,share", RULE_SHARES)
def test_rule_shares(eng_ch, g, quantum, flooded, light, share):
    assert flood_share(eng_ch, g, flooded, light) == share
    for kept in flood_run(eng_ch, g, quantum, flooded, light):
        assert kept == pytest.approx(share)


def test_large_quantum_pool_total():
    # 8 flooded at G = 2 and quantum 15 beside 8 channels of 3 events, pool 80
    shares = flood_run(16, 2, 15, 8, light=3)
    assert max(shares) > min(shares) + 1
    assert all(2 <= kept <= 16 for kept in shares)


# =============================================================================
# Cycle behaviour
# =============================================================================


def test_offer_latency():
    run = Run()
    run.marker(FIRST_MARKER, 0)
    run.offer(FIRST_MARKER + 5, 3, 77, 0, bank=1)
    result = run.play(FIRST_MARKER + 40)
    assert result.upd == {FIRST_MARKER + 8: (1, 3, 77)}


def test_guaranteed_round_robin():
    run = Run(g=2)
    run.marker(FIRST_MARKER, 0)
    start = FIRST_MARKER + 4
    for ch in (2, 5, 9):
        run.offer(start, ch, 10 + ch, 0)
        run.offer(start + 4, ch, 20 + ch, 0)
    result = run.play(start + 40)
    channels = [ch for _, ch, _ in (result.upd[t] for t in sorted(result.upd))]
    assert channels == [2, 5, 9, 2, 5, 9]
    assert all(kind == "guaranteed" for kind, _ in result.grants.values())


def test_pool_turn_and_quantum():
    # G = 0 so every event draws on the pool. After reset the turn is held by
    # the last channel with a deficit of zero, so channel 1 is served first.
    run = Run(g=0, quantum=3)
    run.marker(FIRST_MARKER, 0)
    for k in range(6):
        for ch in (1, 6):
            run.offer(FIRST_MARKER + 2 + k, ch, 8 * ch + k, 0)
    result = run.play(FIRST_MARKER + 60)
    channels = [result.upd[t][1] for t in sorted(result.upd)]
    assert channels[:12] == [1, 1, 1, 6, 6, 6, 1, 1, 1, 6, 6, 6]


def test_cap_drop_and_truncation():
    run = Run()
    run.marker(FIRST_MARKER, 0)
    for k in range(18):
        run.offer(FIRST_MARKER + 1 + 4 * k, 0, 100 + k, 0)
    end = FIRST_MARKER + 112
    run.marker(end, 1)
    result = run.play(end + 40)
    assert len(result.upd) == 16
    assert result.trunc[(FIRST_MARKER, 0)] == (116, 0)
    assert result.outcome[(FIRST_MARKER + 1 + 4 * 16, 0)] == "budget"
    assert result.outcome[(FIRST_MARKER + 1 + 4 * 17, 0)] == "ended"
    assert result.tr == {end + 11: (0, 0, 116)}


def test_marker_cycle_offer_and_tail_removal():
    # The offer in the marker cycle belongs to the ending shot. Channels 2 to
    # 15 offer late in the shot, so channel 1's non-guaranteed events wait for
    # the turn and are still queued when its first event of the new shot
    # arrives. The pool of 96 is not used up.
    run = Run(g=1)
    run.marker(FIRST_MARKER, 0)
    end = FIRST_MARKER + 112
    for ch in range(2, 16):
        for t in range(end - 16, end, 4):
            run.offer(t, ch, t - FIRST_MARKER, 0)
    for k in range(4):
        run.offer(end - 12 + 4 * k, 1, 500 + k, 0)
    run.marker(end, 1)
    new_first = end + 3
    run.offer(new_first, 1, 600, 1)
    result = run.play(end + 200)
    tail = [(end - 12 + 4 * k, 1) for k in range(1, 4)]
    removed = [key for key in tail if result.outcome[key] == "removed"]
    assert (end, 1) in removed
    ending_upd = [t for t, (_, ch, bin_) in result.upd.items() if ch == 1 and 500 <= bin_ < 600]
    assert max(ending_upd) <= new_first + 2
    first_removed = 500 + (min(removed)[0] - (end - 12)) // 4
    assert result.trunc[(FIRST_MARKER, 1)] == (first_removed, 0)
    assert any(bin_ == 600 for _, ch, bin_ in result.upd.values() if ch == 1)


def test_space_refusal():
    # Back-to-back offers closer than the port contract on channel 0 while
    # channels 1 to 15 hold the engine with guaranteed events.
    run = Run()
    run.marker(FIRST_MARKER, 0)
    for ch in range(1, 16):
        for k in range(4):
            run.offer(FIRST_MARKER + 1 + k, ch, 4 * ch + k, 0)
    for k in range(12):
        run.offer(FIRST_MARKER + 2 + k, 0, 200 + k, 0)
    result = run.play(FIRST_MARKER + 200)
    refused = [key for key, why in result.outcome.items() if key[1] == 0 and why == "space"]
    assert refused
    first = min(refused)[0]
    assert result.trunc[(FIRST_MARKER, 0)][0] == 200 + first - (FIRST_MARKER + 2)


def test_entry_records_after_truncation():
    run = Run()
    run.marker(FIRST_MARKER, 0)
    for k in range(17):
        run.offer(FIRST_MARKER + 1 + 4 * k, 2, 300 + k, 0)
    end = FIRST_MARKER + 112
    run.entry(FIRST_MARKER + 3, 2, 250, 7, 0)
    run.entry(end + 2, 2, 400, 9, 0)
    run.marker(end, 1)
    result = run.play(end + 40)
    assert [result.tr[t] for t in sorted(result.tr)] == [(0, 2, 316), (0, 2, 864 + 7)]


def test_readings_cover_tr_start():
    every = readings(4)
    assert every[0] == Reading()
    assert len(set(every)) == len(every) == 4 * 2 * 2
