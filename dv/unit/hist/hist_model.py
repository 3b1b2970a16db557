# =============================================================================
# hist_model.py : count-array models of the histogram engines
# =============================================================================

COUNT_MAX = 4095
EV_BINS = 864
TR_BINS = 1024
EV_PAIRS = EV_BINS // 2
TR_PAIRS = TR_BINS // 2
REF_BINS = 96
REF_PAIRS = REF_BINS // 2


class EngineModel:
    """Event and truncation counts of one engine, two banks each."""

    def __init__(self, eng_ch):
        self.eng_ch = eng_ch
        self.clear_all()

    def clear_all(self):
        self.event = [[[0] * EV_BINS for _ in range(self.eng_ch)] for _ in range(2)]
        self.trunc = [[[0] * TR_BINS for _ in range(self.eng_ch)] for _ in range(2)]

    @staticmethod
    def _bump(counts, index):
        counts[index] = min(COUNT_MAX, counts[index] + 1)

    def add_event(self, bank, ch, hbin):
        self._bump(self.event[bank][ch], hbin)

    def add_trunc(self, bank, ch, hbin):
        self._bump(self.trunc[bank][ch], hbin)

    def read_clear(self, bank, ch, pair):
        """Counts of the pair as (event even, event odd, trunc even, trunc odd)."""
        ev = self.event[bank][ch]
        tr = self.trunc[bank][ch]
        lo, hi = 2 * pair, 2 * pair + 1
        if pair < EV_PAIRS:
            ev_pair = (ev[lo], ev[hi])
            ev[lo] = ev[hi] = 0
        else:
            ev_pair = (0, 0)
        tr_pair = (tr[lo], tr[hi])
        tr[lo] = tr[hi] = 0
        return ev_pair + tr_pair


class RefModel:
    """Reference histogram counts, two banks."""

    def __init__(self):
        self.clear_all()

    def clear_all(self):
        self.counts = [[0] * REF_BINS for _ in range(2)]

    def add(self, bank, rbin):
        self.counts[bank][rbin] = min(COUNT_MAX, self.counts[bank][rbin] + 1)

    def read_clear(self, bank, pair):
        c = self.counts[bank]
        out = (c[2 * pair], c[2 * pair + 1])
        c[2 * pair] = c[2 * pair + 1] = 0
        return out


class BankState:
    """Release and cleared flags as the hand-off rules define them.

    pipe is the number of cycles after its presentation cycle during which an
    update still occupies the unit.
    """

    def __init__(self, pipe):
        self.pipe = pipe
        self.reset()

    def reset(self):
        self.cleared = [1, 1]
        self.done_pend = [0, 0]
        self.acq_prev = 0
        self.last_upd = [-10**9, -10**9]

    def released(self, cycle, ready, acq, pending, upd_banks):
        rel = []
        for b in range(2):
            busy = b in upd_banks or cycle - self.last_upd[b] <= self.pipe
            rel.append(int(ready and acq != b and not pending[b] and not busy))
        return rel

    def advance(self, cycle, acq, upd_banks, rd_bank, done):
        """Apply one cycle of inputs; cleared then holds the next cycle's value."""
        for b in upd_banks:
            self.last_upd[b] = cycle
        for b in range(2):
            pend = self.done_pend[b] or done[b]
            nxt = self.cleared[b]
            if pend and rd_bank != b:
                nxt, pend = 1, 0
            if b in upd_banks:
                nxt, pend = 0, 0
            self.cleared[b], self.done_pend[b] = nxt, int(pend)
        self.acq_prev = acq
