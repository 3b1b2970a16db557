# =============================================================================
# admit_service.py : cycle model of the admission service order
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

from .config import CAP, FIFO_DEPTH, SLOTS_PER_SHOT
from .hist import TR_GATE_BASE, TR_SPAN_BASE, TR_ZENTRY_BASE
from .ingress import REGION_GATE, REGION_SPAN, REGION_ZOOM0

# =============================================================================
# Constants of the admission unit
# =============================================================================

G_MAX          = 4
ENTRY_WAIT     = 8
TR_COARSE_BASE = 0
ZOOM_SLOTS     = 32

# =============================================================================
# Port values
# =============================================================================


@dataclass(frozen=True)
class Marker:
    live:   int
    parity: int
    bank:   int
    ctx:    int


@dataclass(frozen=True)
class Offer:
    ch:     int
    bin:    int
    parity: int
    bank:   int


@dataclass(frozen=True)
class EntryRecord:
    ch:     int
    region: int
    start:  int
    slot:   int
    parity: int
    bank:   int


def entry_tr_bin(region, slot):
    """Truncation-layout bin of an entry record."""
    if region == REGION_SPAN:
        return TR_SPAN_BASE + slot
    if region == REGION_GATE:
        return TR_GATE_BASE + slot
    return TR_ZENTRY_BASE + ZOOM_SLOTS * (region - REGION_ZOOM0) + slot


def pick_after(requests, last, count):
    """Lowest requester above last, else the lowest requester."""
    for step in range(1, count + 1):
        ch = (last + step) % count
        if requests[ch]:
            return ch
    return None


# =============================================================================
# Shot and queue state
# =============================================================================


@dataclass
class _Lane:
    offered:   int = 0
    kept:      int = 0
    ended:     bool = False
    trunc:     tuple | None = None
    entries:   list = field(default_factory=list)
    finalized: bool = False


@dataclass
class _Shot:
    marker:  int
    g:       int
    pool:    int
    lanes:   list
    drawn:   int = 0
    end_reg: int | None = None


@dataclass
class _Item:
    shot:       _Shot
    ch:         int
    bin:        int
    bank:       int
    guaranteed: bool
    cycle:      int


@dataclass
class ServiceResult:
    """Predicted outputs of one run.

    upd and tr map the cycle in which the output register is valid to
    (bank, local channel, bin). outcome maps (offer cycle, channel) to kept,
    space, budget, removed, retired, ended or stale. kept and trunc map
    (marker cycle of the shot, channel) to the kept count and to the
    truncation (bin, bank) or None. notes lists inputs outside the port
    contract.
    """
    upd:     dict = field(default_factory=dict)
    tr:      dict = field(default_factory=dict)
    outcome: dict = field(default_factory=dict)
    kept:    dict = field(default_factory=dict)
    trunc:   dict = field(default_factory=dict)
    grants:  dict = field(default_factory=dict)
    notes:   list = field(default_factory=list)


# =============================================================================
# Engine
# =============================================================================


@dataclass(frozen=True)
class Reading:
    """Timing choices on the o_tr side, the default being the one of section 5.

    The other values are kept for the model's self-tests.

    tr_last is the channel taken as the last o_tr winner after reset.
    final_after_grant lets a grant, drop or removal in a cycle empty the
    queue for the finalization test of that cycle, and final_after_pop lets
    the item that leaves on o_tr in a cycle empty the buffer for it.
    """
    tr_last:           int | None = None
    final_after_grant: bool = False
    final_after_pop:   bool = False


def readings(eng_ch):
    """Every reading, the default first."""
    default = Reading()
    result = [default]
    for tr_last in [None] + list(range(eng_ch - 1)):
        for after_grant in (False, True):
            for after_pop in (False, True):
                reading = Reading(tr_last, after_grant, after_pop)
                if reading != default:
                    result.append(reading)
    return result


class AdmitService:
    """One admission engine, stepped once per cycle with its port inputs."""

    def __init__(self, eng_ch, contexts, reading=Reading()):
        self.eng_ch = eng_ch
        self.contexts = contexts
        self.reading = reading
        self.result = ServiceResult()

        # shot slots by parity
        self.slots = [None, None]
        self.current = None
        self.quantum = 1

        self.queues = [deque() for _ in range(eng_ch)]
        self.buffers = [deque() for _ in range(eng_ch)]

        # arbitration after reset
        self.last_guaranteed = eng_ch - 1
        self.holder = eng_ch - 1
        self.deficit = 0
        self.last_tr = eng_ch - 1 if reading.tr_last is None else reading.tr_last

        # input and output registers
        self.in_marker = None
        self.in_offers = ()
        self.in_entries = ()
        self.upd_r = None
        self.tr_r = None

    def step(self, cycle, marker=None, offers=(), entries=()):
        """Inputs present at the ports in this cycle, outputs valid in it."""
        outputs = (self.upd_r, self.tr_r)
        if self.upd_r is not None:
            self.result.upd[cycle] = self.upd_r
        if self.tr_r is not None:
            self.result.tr[cycle] = self.tr_r
        self._evaluate(cycle)
        self.in_marker = marker
        self.in_offers = tuple(sorted(offers, key=lambda offer: offer.ch))
        self.in_entries = tuple(entries)
        return outputs

    # -------------------------------------------------------------------------
    # Shot bookkeeping
    # -------------------------------------------------------------------------

    def _ending(self):
        if self.current is None:
            return None
        return self.slots[1 - self.current]

    def _end(self, shot, ch, item, removal):
        lane = shot.lanes[ch]
        if not lane.ended or removal:
            lane.trunc = (item.bin, item.bank)
        lane.ended = True

    def _remove(self, ch, items, reason):
        """Takes queued items of one shot out of a channel's queue."""
        if not items:
            return
        queue = self.queues[ch]
        gone = {id(item) for item in items}
        self.queues[ch] = deque(item for item in queue if id(item) not in gone)
        self._end(items[0].shot, ch, items[0], removal=True)
        for item in items:
            self.result.outcome[(item.cycle, ch)] = reason

    def _finalize(self, shot, ch):
        lane = shot.lanes[ch]
        lane.finalized = True
        self.result.kept[(shot.marker, ch)] = lane.kept
        self.result.trunc[(shot.marker, ch)] = lane.trunc
        buffer = self.buffers[ch]
        if lane.trunc is not None:
            bin_, bank = lane.trunc
            buffer.append((bank, ch, TR_COARSE_BASE + bin_))
        for record in lane.entries:
            if lane.trunc is not None and record.start > lane.trunc[0]:
                continue
            buffer.append((record.bank, ch, entry_tr_bin(record.region, record.slot)))

    def _retire(self, shot):
        for ch in range(self.eng_ch):
            queued = [item for item in self.queues[ch] if item.shot is shot]
            self._remove(ch, queued, "retired")
            if not shot.lanes[ch].finalized:
                self._finalize(shot, ch)

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------

    def _evaluate(self, cycle):
        count = self.eng_ch
        heads = [queue[0] if queue else None for queue in self.queues]
        occupancy = [len(queue) for queue in self.queues]
        queued = [{id(item.shot) for item in queue} for queue in self.queues]
        buffered = [bool(buffer) for buffer in self.buffers]
        ending = self._ending()
        tails = [sum(1 for item in queue if item.shot is ending and not item.guaranteed)
                 for queue in self.queues]

        def exhausted(item):
            return item.shot.drawn >= item.shot.pool

        def capped(item):
            return item.shot.lanes[item.ch].kept >= CAP

        # service
        grant = None
        pool_grant = False
        guaranteed = [head is not None and head.guaranteed for head in heads]
        if any(guaranteed):
            grant = pick_after(guaranteed, self.last_guaranteed, count)
            self.last_guaranteed = grant
        else:
            eligible = [head is not None and not exhausted(head) and not capped(head)
                        for head in heads]
            if eligible[self.holder] and self.deficit > 0:
                grant = self.holder
                self.deficit -= 1
            else:
                chosen = pick_after(eligible, self.holder, count)
                if chosen is not None:
                    self.holder = chosen
                    self.deficit = self.quantum - 1
                    grant = chosen
            pool_grant = grant is not None

        # budget drops at the head
        drops = [ch for ch, head in enumerate(heads)
                 if head is not None and not head.guaranteed
                 and (exhausted(head) or capped(head))]

        # grant
        self.upd_r = None
        if grant is not None:
            item = self.queues[grant].popleft()
            item.shot.lanes[grant].kept += 1
            if pool_grant:
                item.shot.drawn += 1
            self.upd_r = (item.bank, grant, item.bin)
            if item.shot is ending and not item.guaranteed:
                tails[grant] -= 1
            self.result.outcome[(item.cycle, grant)] = "kept"
            self.result.grants[cycle] = ("pool" if pool_grant else "guaranteed", grant)

        for ch in drops:
            shot = heads[ch].shot
            self._remove(ch, [item for item in self.queues[ch] if item.shot is shot], "budget")

        # o_tr pick from the buffers at the start of the cycle
        self.tr_r = None
        requests = [bool(buffer) for buffer in self.buffers]
        chosen = pick_after(requests, self.last_tr, count)
        if chosen is not None:
            self.last_tr = chosen
            self.tr_r = self.buffers[chosen].popleft()

        # arrivals
        for offer in self.in_offers:
            self._arrive(cycle, offer, ending, tails, occupancy)

        # entry records
        for record in self.in_entries:
            shot = self.slots[record.parity]
            if shot is None or shot.lanes[record.ch].finalized:
                self.result.notes.append(f"cycle {cycle}: entry record of ch {record.ch} "
                                         f"for a finalized or empty slot")
                continue
            shot.lanes[record.ch].entries.append(record)

        # finalization of the ending shot
        for shot in self.slots:
            if shot is None or shot.end_reg is None or cycle < shot.end_reg + ENTRY_WAIT:
                continue
            for ch in range(count):
                lane = shot.lanes[ch]
                if self.reading.final_after_grant:
                    waiting = any(item.shot is shot for item in self.queues[ch])
                else:
                    waiting = id(shot) in queued[ch]
                busy = bool(self.buffers[ch]) if self.reading.final_after_pop else buffered[ch]
                if lane.finalized or waiting or busy:
                    continue
                self._finalize(shot, ch)

        # marker
        if self.in_marker is not None:
            self._marker(cycle, self.in_marker)

    def _arrive(self, cycle, offer, ending, tails, occupancy):
        ch = offer.ch
        key = (cycle - 1, ch)
        shot = self.slots[offer.parity]
        if self.current is None or shot is not self.slots[self.current]:
            if shot is not None:
                shot.lanes[ch].offered += 1
            self.result.outcome[key] = "stale"
            self.result.notes.append(f"cycle {cycle - 1}: offer of ch {ch} for a slot "
                                     f"that is not the current shot")
            return
        lane = shot.lanes[ch]
        is_guaranteed = lane.offered < shot.g
        lane.offered += 1
        item = _Item(shot=shot, ch=ch, bin=offer.bin, bank=offer.bank,
                     guaranteed=is_guaranteed, cycle=cycle - 1)

        # a budget drop of this shot in the same cycle has ended it too
        if lane.ended:
            self.result.outcome[key] = "ended"
            return

        # ending shot's non-guaranteed tail
        if ending is not None:
            tail = [entry for entry in self.queues[ch]
                    if entry.shot is ending and not entry.guaranteed]
            self._remove(ch, tail, "removed")

        if occupancy[ch] - tails[ch] >= FIFO_DEPTH:
            self._end(shot, ch, item, removal=False)
            self.result.outcome[key] = "space"
            return
        self.queues[ch].append(item)

    def _marker(self, cycle, marker):
        if not marker.live:
            if self.current is None:
                return
            shot = self.slots[self.current]
            shot.end_reg = cycle
            other = 1 - self.current
            if self.slots[other] is not None:
                self._retire(self.slots[other])
                self.slots[other] = None
            self.current = None
            return

        context = self.contexts[marker.ctx]
        g = min(context["g"], G_MAX)
        quantum = max(context["quantum"], 1)
        if self.current is not None:
            self.slots[self.current].end_reg = cycle
        old = self.slots[marker.parity]
        if old is not None:
            self._retire(old)
        lanes = [_Lane() for _ in range(self.eng_ch)]
        self.slots[marker.parity] = _Shot(marker=cycle - 1, g=g,
                                          pool=SLOTS_PER_SHOT - self.eng_ch * g, lanes=lanes)
        self.current = marker.parity
        self.quantum = quantum

    def close(self):
        """Records the kept counts of shots that were never finalized."""
        for shot in self.slots:
            if shot is None:
                continue
            for ch in range(self.eng_ch):
                lane = shot.lanes[ch]
                if not lane.finalized:
                    self.result.kept[(shot.marker, ch)] = lane.kept
                    self.result.trunc[(shot.marker, ch)] = lane.trunc
        return self.result


# =============================================================================
# Whole run
# =============================================================================


def admit_service(eng_ch, contexts, markers, offers, entries, length, reading=Reading()):
    """Predicted outputs of one engine over cycles 0 to length - 1.

    contexts holds four dicts with g and quantum. markers maps a cycle to
    its Marker, offers and entries map a cycle to lists of Offer and
    EntryRecord. Cycle 0 is the first cycle after reset.
    """
    engine = AdmitService(eng_ch, contexts, reading)
    for cycle in range(length):
        engine.step(cycle, markers.get(cycle), offers.get(cycle, ()), entries.get(cycle, ()))
    return engine.close()


def flood_share(eng_ch, g, flooded, light=0):
    """Kept events per flooded channel and shot by the rules alone.

    flooded channels offer more than they can keep, the others offer light
    events each (at most the cap). The pool 112 - ENG_CH * G goes to the
    channels that still want events, in equal shares, up to the cap.
    """
    pool = SLOTS_PER_SHOT - eng_ch * g
    pool -= (eng_ch - flooded) * max(0, light - g)
    if flooded == 0:
        return 0.0
    share = g + pool / flooded
    return float(min(CAP, share))
