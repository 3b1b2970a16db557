# =============================================================================
# admit_model.py : stimulus and checkers of the admission unit
# =============================================================================

import random
from dataclasses import dataclass, field

import bk_layout
from bk_model.admit_service import EntryRecord, Marker, Reading, admit_service
from bk_model.admit_service import Offer as ServiceOffer

# -----------------------------------------------------------------------------
# Constants of the datapath specification
# -----------------------------------------------------------------------------

SLOTS_PER_SHOT = 112
CAP = 16
SHOT_CYC = 112
TR_SPAN_BASE = 864
TR_GATE_BASE = 896
TR_ZENTRY_BASE = 928
REGION_SPAN = 0
REGION_GATE = 1
REGION_ZOOM0 = 2
ENTRY_SLOTS = 32
ENTRY_LATE_MAX = 5   # entry records may trail the ending marker by this many cycles
WRITE_TO_UPD = 2     # last o_upd cycle, after an offer, of a grant made before its write

# -----------------------------------------------------------------------------
# Packed layouts of bk_pkg
# -----------------------------------------------------------------------------

CTX_FIELDS = bk_layout.view_fields(bk_layout.CTX, bk_layout.CTX_VIEWS["admit"])
CTX_W = sum(w for _, w in CTX_FIELDS)


def ctx_offsets():
    offsets = {}
    pos = CTX_W
    for name, width in CTX_FIELDS:
        pos -= width
        offsets[name] = (pos, width)
    return offsets


CTX_OFF = ctx_offsets()


def pack_ctx(ctx_list):
    """ctx_list: four dicts with g and quantum."""
    value = 0
    for index, ctx in enumerate(ctx_list):
        word = 0
        for name in ("g", "quantum"):
            pos, width = CTX_OFF[name]
            word |= (ctx[name] & ((1 << width) - 1)) << pos
        value |= word << (CTX_W * index)
    return value


def pack_shot(live, parity, bank, ctx, first=0, zoom=0):
    return (live << 6) | (zoom << 5) | (parity << 4) | (bank << 3) | (ctx << 1) | first


def pack_offer(bin_, parity, bank):
    return (bin_ << 2) | (parity << 1) | bank


def pack_entry(region, start, slot, parity, bank):
    return (region << 17) | (start << 7) | (slot << 2) | (parity << 1) | bank


def unpack_hupd(value):
    return (value >> 14) & 1, (value >> 10) & 0xF, value & 0x3FF


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


@dataclass
class Shot:
    index: int
    marker: int          # cycle of the start marker
    live: int
    parity: int
    bank: int
    ctx: int
    g: int = 0
    quantum: int = 1
    end: int = 0         # cycle of the next marker
    zoom: int = 0


@dataclass
class Offer:
    cycle: int
    ch: int
    shot: int
    idx: int
    bin: int
    bank: int
    guaranteed: bool


@dataclass
class Entry:
    cycle: int
    ch: int
    shot: int
    region: int
    start: int
    slot: int
    bank: int


@dataclass
class Stimulus:
    eng_ch: int
    ctx: list
    shots: list = field(default_factory=list)
    offers: list = field(default_factory=list)
    entries: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    length: int = 0


class StimulusBuilder:
    """Builds shot markers, offers and entry records on a cycle grid."""

    def __init__(self, eng_ch, ctx, seed, start=20):
        self.rng = random.Random(seed)
        self.stim = Stimulus(eng_ch=eng_ch, ctx=ctx)
        self.cycle = start
        self.parity = 1
        self.bank = 0
        self.last_offer = [-100] * eng_ch
        self.busy_entry = set()

    def shot(self, ctx=0, live=1, period=None, bank=None, parity=None, zoom=0):
        if period is None:
            period = SHOT_CYC
        if self.stim.shots:
            self.stim.shots[-1].end = self.cycle
        if live:
            self.parity = (1 - self.parity) if parity is None else parity
        if bank is not None:
            self.bank = bank
        shot = Shot(index=len(self.stim.shots), marker=self.cycle, live=live,
                    parity=self.parity, bank=self.bank, ctx=ctx, zoom=zoom,
                    g=self.stim.ctx[ctx]["g"], quantum=self.stim.ctx[ctx]["quantum"])
        self.stim.shots.append(shot)
        self.cycle += period
        return shot

    def finish(self, tail=400):
        if self.stim.shots:
            self.stim.shots[-1].end = self.cycle
        self.stim.length = self.cycle + tail
        self.stim.offers.sort(key=lambda o: (o.cycle, o.ch))
        self.stim.entries.sort(key=lambda e: (e.cycle, e.ch))
        # offer index and guaranteed marking within each channel's shot
        count = {}
        for offer in self.stim.offers:
            key = (offer.ch, offer.shot)
            offer.idx = count.get(key, 0)
            offer.guaranteed = offer.idx < self.stim.shots[offer.shot].g
            count[key] = offer.idx + 1
        return self.stim

    def shot_at(self, cycle):
        """Shot an offer at this cycle belongs to (a marker cycle belongs to the ending shot)."""
        owner = None
        for shot in self.stim.shots:
            if shot.marker < cycle:
                owner = shot
        return owner

    def offer(self, ch, cycle, spacing=4, bin_=None):
        owner = self.shot_at(cycle)
        if owner is None or not owner.live:
            return False
        if cycle > owner.end and owner.end:
            return False
        if cycle - self.last_offer[ch] < spacing:
            return False
        self.last_offer[ch] = cycle
        offset = cycle - owner.marker
        if bin_ is None:
            bin_ = min(383, max(0, offset * 3 + self.rng.randrange(3))) * 2 + owner.parity
        self.stim.offers.append(Offer(cycle=cycle, ch=ch, shot=owner.index, idx=0,
                                      bin=bin_, bank=owner.bank, guaranteed=False))
        return True

    def entry(self, ch, shot, cycle, region, start, slot):
        while (ch, cycle) in self.busy_entry:
            cycle += 1
        self.busy_entry.add((ch, cycle))
        self.stim.entries.append(Entry(cycle=cycle, ch=ch, shot=shot.index, region=region,
                                       start=start, slot=slot, bank=shot.bank))


def entry_base(region):
    """Truncation-layout bin of slot 0 of a region."""
    if region == REGION_SPAN:
        return TR_SPAN_BASE
    if region == REGION_GATE:
        return TR_GATE_BASE
    return TR_ZENTRY_BASE + ENTRY_SLOTS * (region - REGION_ZOOM0)


def predict_service(stim, reading=Reading()):
    """Outputs of the cycle model of the admission unit for a stimulus."""
    markers = {s.marker: Marker(s.live, s.parity, s.bank, s.ctx) for s in stim.shots}
    offers = {}
    for offer in stim.offers:
        parity = stim.shots[offer.shot].parity
        offers.setdefault(offer.cycle, []).append(
            ServiceOffer(offer.ch, offer.bin, parity, offer.bank))
    entries = {}
    for entry in stim.entries:
        parity = stim.shots[entry.shot].parity
        entries.setdefault(entry.cycle, []).append(
            EntryRecord(entry.ch, entry.region, entry.start, entry.slot, parity, entry.bank))
    return admit_service(stim.eng_ch, stim.ctx, markers, offers, entries, stim.length, reading)


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------


class Checker:
    """Checks the admission rules from the offered stimulus and the outputs."""

    def __init__(self, stim, log):
        self.stim = stim
        self.log = log
        self.eng_ch = stim.eng_ch
        self.errors = []
        self.by_ch = [[o for o in stim.offers if o.ch == c] for c in range(self.eng_ch)]
        self.first_offer = [{} for _ in range(self.eng_ch)]
        for offer in stim.offers:
            self.first_offer[offer.ch].setdefault(offer.shot, offer.cycle)
        self.ptr = [0] * self.eng_ch
        self.kept = {}
        self.kept_offers = []
        self.kept_cycles = []     # o_upd cycle of each entry of kept_offers
        self.first_notkept = {}
        self.closed = set()
        self.tr_seen = [[] for _ in range(self.eng_ch)]
        self.tr_times = [[] for _ in range(self.eng_ch)]
        self.last_zero = [-1, -1]
        self.pending_hist = bytearray()
        self.upd_seen = {}
        self.tr_cycles = {}
        self.service = predict_service(stim)

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    # outputs, sampled once per cycle
    def cycle(self, t, upd, tr, pending):
        if upd is not None:
            self.upd_seen[t] = unpack_hupd(upd)
            self.on_upd(t, *unpack_hupd(upd))
        if tr is not None:
            bank, ch, bin_ = unpack_hupd(tr)
            self.tr_cycles[t] = (bank, ch, bin_)
            if ch >= self.eng_ch:
                self.error(f"cycle {t}: o_tr for channel {ch} out of range")
            else:
                self.tr_seen[ch].append((bin_, bank))
                self.tr_times[ch].append(t)
        while len(self.pending_hist) < t:
            self.pending_hist.append(3)
        self.pending_hist.append(pending & 3)
        for bank in range(2):
            if not (pending >> bank) & 1:
                self.last_zero[bank] = t

    def on_upd(self, t, bank, ch, bin_):
        if ch >= self.eng_ch:
            self.error(f"cycle {t}: o_upd for channel {ch} out of range")
            return
        offers = self.by_ch[ch]
        i = self.ptr[ch]
        while i < len(offers):
            offer = offers[i]
            if offer.cycle >= t:
                break
            key = (ch, offer.shot)
            if key not in self.closed and offer.bin == bin_ and offer.bank == bank:
                self.kept[key] = self.kept.get(key, 0) + 1
                self.kept_offers.append(offer)
                self.kept_cycles.append(t)
                later = [c for s, c in self.first_offer[ch].items() if s > offer.shot]
                if later and not offer.guaranteed and t > min(later) + WRITE_TO_UPD:
                    self.error(f"cycle {t}: ch {ch} shot {offer.shot} event kept after the "
                               f"channel's first new-shot event (offered at {min(later)})")
                self.ptr[ch] = i + 1
                if self.last_zero[bank] > offer.cycle:
                    self.error(f"cycle {t}: o_pending[{bank}] fell at {self.last_zero[bank]} "
                               f"while the event offered at {offer.cycle} was queued")
                return
            self.not_kept(offer, t)
            i += 1
        self.error(f"cycle {t}: o_upd ch {ch} bin {bin_} bank {bank} is not the next "
                   f"offered event of an open shot (prefix rule)")

    def not_kept(self, offer, t):
        key = (offer.ch, offer.shot)
        if key not in self.closed:
            self.closed.add(key)
            self.first_notkept[key] = offer
        if offer.guaranteed:
            self.error(f"cycle {t}: guaranteed event not kept: ch {offer.ch} shot {offer.shot} "
                       f"idx {offer.idx} offered at {offer.cycle}")

    # end of test
    def close(self):
        for ch in range(self.eng_ch):
            for offer in self.by_ch[ch][self.ptr[ch]:]:
                self.not_kept(offer, self.stim.length)
            self.ptr[ch] = len(self.by_ch[ch])

    def expected_tr(self, ch):
        items = []
        shots = sorted({o.shot for o in self.stim.offers if o.ch == ch}
                       | {e.shot for e in self.stim.entries if e.ch == ch})
        for shot in shots:
            first = self.first_notkept.get((ch, shot))
            if first is not None:
                items.append((first.bin, first.bank, shot))
            for entry in self.stim.entries:
                if entry.ch != ch or entry.shot != shot:
                    continue
                if first is not None and entry.start > first.bin:
                    continue
                base = entry_base(entry.region)
                items.append((base + entry.slot, entry.bank, shot))
        return items

    def check_final(self):
        self.close()
        self.compare_service()
        shots = self.stim.shots
        for ch in range(self.eng_ch):
            expect = self.expected_tr(ch)
            if [(b, k) for b, k, _ in expect] != self.tr_seen[ch]:
                self.error(f"ch {ch}: truncation and entry stream differs\n"
                           f"  expected {[(b, k) for b, k, _ in expect][:12]}\n"
                           f"  observed {self.tr_seen[ch][:12]}")
                continue
            # o_pending held from the shot's start until each item left
            for (_, bank, shot), t in zip(expect, self.tr_times[ch]):
                begin = shots[shot].marker + 2
                low = [c for c in range(begin, t + 1)
                       if c < len(self.pending_hist) and not (self.pending_hist[c] >> bank) & 1]
                if low:
                    self.error(f"ch {ch} shot {shot}: o_pending[{bank}] low at {low[0]} "
                               f"before its item left at {t}")
        # cap and pool
        for shot in shots:
            if not shot.live:
                continue
            pool = SLOTS_PER_SHOT - self.eng_ch * shot.g
            pooled = 0
            for ch in range(self.eng_ch):
                kept = self.kept.get((ch, shot.index), 0)
                offered = sum(1 for o in self.by_ch[ch] if o.shot == shot.index)
                if kept > CAP:
                    self.error(f"shot {shot.index} ch {ch}: {kept} kept, above the cap")
                pooled += kept - min(kept, shot.g, offered)
            if pooled > pool:
                self.error(f"shot {shot.index}: {pooled} pool events kept, pool {pool}")

    def counters(self, ch, since=None):
        """Expected counters, counting only what was offered after cycle since."""
        since = -1 if since is None else since
        offered = sum(1 for o in self.by_ch[ch] if o.cycle > since)
        accepted = sum(1 for o in self.kept_offers if o.ch == ch and o.cycle > since)
        trunc = sum(1 for (c, shot) in self.first_notkept
                    if c == ch and self.stim.shots[shot].marker > since)
        return offered, accepted, trunc, offered - accepted

    def shares(self, shots, channels):
        """Mean kept events per shot for each channel over the given shots."""
        result = []
        for ch in channels:
            total = sum(self.kept.get((ch, s), 0) for s in shots)
            result.append(total / max(1, len(shots)))
        return result

    # service order against the cycle model
    def compare_service(self):
        """Compares kept counts, per-channel order and both output streams with the model.

        o_upd is fixed by the specification and compared under one reading.
        The o_tr timing also depends on choices that it leaves open, so that
        stream passes when any reading of them gives it exactly.
        """
        model = self.service
        shots = {shot.marker: shot.index for shot in self.stim.shots if shot.live}
        for note in model.notes:
            self.error(f"stimulus outside the port contract: {note}")

        # kept events per channel and shot
        kept = []
        for (marker, ch), count in sorted(model.kept.items()):
            shot = shots.get(marker)
            observed = self.kept.get((ch, shot), 0)
            if observed != count:
                kept.append(f"shot {shot} ch {ch}: model keeps {count}, design {observed}")

        # kept events of each channel in order
        order = []
        for ch in range(self.eng_ch):
            expect = [(b, n) for _, (b, c, n) in sorted(model.upd.items()) if c == ch]
            seen = [(b, n) for _, (b, c, n) in sorted(self.upd_seen.items()) if c == ch]
            if expect != seen:
                first = next((k for k, (e, o) in enumerate(zip(expect, seen)) if e != o),
                             min(len(expect), len(seen)))
                order.append(f"ch {ch}: kept event {first} differs, model "
                             f"{expect[first:first + 3]}, design {seen[first:first + 3]} "
                             f"({len(expect)} and {len(seen)} kept)")

        upd = stream_diffs("o_upd", model.upd, self.upd_seen)
        tr = stream_diffs("o_tr", model.tr, self.tr_cycles)

        kinds = (("kept count", kept), ("per-channel order", order),
                 ("o_upd cycle by cycle", upd), ("o_tr cycle by cycle", tr))
        for kind, diffs in kinds:
            if diffs:
                self.error(f"service model, {kind}: {len(diffs)} mismatches, first "
                                   f"{'; '.join(diffs[:3])}")
        self.log.info(f"service model: {len(model.upd)} o_upd and {len(model.tr)} o_tr words "
                      f"predicted, {len(self.upd_seen)} and {len(self.tr_cycles)} observed, "
                      f"{sum(1 for _, diffs in kinds if diffs)} of {len(kinds)} comparisons "
                      f"differ")


def stream_diffs(name, expect_map, seen_map):
    """Cycles in which a predicted output stream differs from the observed one."""
    diffs = []
    for t in sorted(set(expect_map) | set(seen_map)):
        expect = expect_map.get(t)
        seen = seen_map.get(t)
        if expect != seen:
            diffs.append(f"cycle {t}: {name} (bank, ch, bin) model {expect}, design {seen}")
    return diffs
