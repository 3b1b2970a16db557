# =============================================================================
# column.py : expected histograms and records of one column
# =============================================================================

from dataclasses import dataclass, field

from .admission import check_shot, outcome_from_kept, predict_all_kept
from .config import NUM_CH
from .hist import ColumnHist
from .ingress import ingress_shot, ref_shot
from .peak import detect
from .pileup import ambient_sum, corrected, corrected_ref
from .records import column_beats
from .stream import residual

REF_LANE = 32
CNT_MAX  = (1 << 32) - 1


@dataclass
class Counters:
    """Per-lane event counters (32-bit saturating in the design)."""
    offered:  int = 0
    accepted: int = 0
    trunc:    int = 0
    notkept:  int = 0
    order:    int = 0
    port:     int = 0

    def saturated(self):
        return Counters(*(min(CNT_MAX, value) for value in
                          (self.offered, self.accepted, self.trunc,
                           self.notkept, self.order, self.port)))


@dataclass
class ShotResult:
    """What one shot did: lane results, outcomes and rule violations."""
    lanes:    dict = field(default_factory=dict)
    ref:      object = None
    outcomes: dict = field(default_factory=dict)
    errors:   list = field(default_factory=list)


@dataclass
class ColumnInfo:
    """Column fields that reach the header beat."""
    addr:    int = 0
    seq:     int = 0
    overrun: bool = False


class ColumnModel:
    """Coarse pass of one column: expected histograms, echoes and beats.

    ports maps lane (0..31, REF_LANE) to the arrival cycle of its last
    checked event. Pass the same dict to consecutive columns, because the
    four-cycle rule spans shots and columns. counters maps lane to Counters
    and may be shared the same way.
    """

    def __init__(self, ctx, info=None, ports=None, counters=None):
        self.ctx = ctx
        self.info = info or ColumnInfo()
        self.num_ch = ctx.num_ch
        self.ports = ports if ports is not None else {}
        self.counters = counters if counters is not None else {}
        for lane in list(range(NUM_CH)) + [REF_LANE]:
            self.counters.setdefault(lane, Counters())
        self.hist = ColumnHist(NUM_CH)
        self.shots = 0
        self.errors = []
        self.unknown = set()
        self.residuals = None

    # -------------------------------------------------------------------------
    def add_shot(self, events, ref_events=(), observed=None):
        """Run one coarse shot.

        events maps channel to (arrival_cycle, timestamp) pairs of the shot.
        observed is None when predict_all_kept applies, else it maps channel
        to the observed Outcome (or to a kept count, giving the Outcome that
        keeps that prefix, or to None when the outcome is not known, which
        marks the channel unknown for the rest of the column). Channels not
        in observed must be predictable. Violations of the admission rules
        go to the result and to self.errors, and the histograms follow the
        observed outcome.
        """
        result = ShotResult()
        observed = observed or {}

        # ingress
        for ch in range(NUM_CH):
            result.lanes[ch] = ingress_shot(self.ctx, ch, events.get(ch, []), self.ports.get(ch))
        result.ref = ref_shot(self.ctx, list(ref_events), self.ports.get(REF_LANE))

        # admission
        open_lanes = {ch: lane for ch, lane in result.lanes.items() if ch not in observed}
        predicted = predict_all_kept(self.ctx, open_lanes)
        if predicted is None:
            heavy = [ch for ch, lane in open_lanes.items() if len(lane.offered) > self.ctx.g]
            raise ValueError(f"shot {self.shots}: channels {heavy} offer more than G "
                             "and have no observed outcome")
        result.outcomes.update(predicted)
        for ch, seen in observed.items():
            lane = result.lanes[ch]
            if seen is None:
                self.unknown.add(ch)
                continue
            if isinstance(seen, int):
                seen = outcome_from_kept(lane, min(seen, len(lane.offered)))
            for text in check_shot(lane, seen.kept, self.ctx.g, seen.trunc_bin,
                                   seen.entries_written):
                result.errors.append(f"shot {self.shots} ch {ch}: {text}")
            result.outcomes[ch] = seen

        # histograms and counters
        for ch, lane in result.lanes.items():
            self.ports[ch] = lane.last_arrival
        self.ports[REF_LANE] = result.ref.last_arrival
        for ch, lane in result.lanes.items():
            count = self.counters[ch]
            count.offered += len(lane.offered)
            count.order += lane.order_errors
            count.port += lane.port_errors
        for ch, outcome in result.outcomes.items():
            lane = result.lanes[ch]
            self.hist.add_shot(ch, outcome.kept, outcome.trunc_bin, outcome.entries_written)
            count = self.counters[ch]
            count.accepted += len(outcome.kept)
            count.notkept += len(lane.offered) - len(outcome.kept)
            count.trunc += int(outcome.trunc_bin is not None)
        self.hist.add_ref(result.ref.offered)
        ref_count = self.counters[REF_LANE]
        ref_count.offered += len(result.ref.offered)
        ref_count.accepted += len(result.ref.offered)
        ref_count.order += result.ref.order_errors
        ref_count.port += result.ref.port_errors

        self.errors.extend(result.errors)
        self.shots += 1
        return result

    # -------------------------------------------------------------------------
    def ref_max(self):
        """Largest reference count of the column."""
        return int(self.hist.ref.max())

    def no_ref(self):
        """Reference job result: largest count below ref_min, or reference disabled."""
        return (not self.ctx.ref_enable) or self.ref_max() < self.ctx.ref_min

    def cancel(self, canceller, drop=False):
        """Run the column through a Canceller; later echoes use its residuals."""
        ref_out = corrected_ref(self.ctx, self.hist.ref)
        channels = {}
        for ch in range(self.num_ch):
            pileup_out = corrected(self.ctx, ch, self.hist)
            channels[ch] = (pileup_out, ambient_sum(self.ctx, pileup_out))
        result = canceller.column(self.ctx, ref_out.lambda_q, ref_out.nodata, channels,
                                  drop=drop, no_ref=self.no_ref())
        self.residuals = result.residuals
        return result

    def channel_dsp(self, ch):
        """Pile-up output, ambient sum and echoes of one channel."""
        pileup_out, amb_sum, stream = self.channel_stream(ch)
        return pileup_out, amb_sum, detect(self.ctx, stream)

    def channel_stream(self, ch):
        """Pile-up output, ambient sum and residual stream of one channel.

        The residual is the one set in self.residuals by a canceller run, or
        the stream of a canceller that predicts zero when there is none.
        """
        pileup_out = corrected(self.ctx, ch, self.hist)
        amb_sum = ambient_sum(self.ctx, pileup_out)
        stream = self.residuals.get(ch) if self.residuals else None
        if stream is None:
            stream = residual(self.ctx, pileup_out, amb_sum)
        return pileup_out, amb_sum, stream

    def echoes(self):
        """Echo lists of every known channel of the column that has echoes."""
        result = {}
        for ch in range(self.num_ch):
            if ch in self.unknown:
                continue
            echoes = self.channel_dsp(ch)[2]
            if echoes:
                result[ch] = echoes
        return result

    def beats(self):
        """Expected record beats of the column, header first.

        Raises ValueError when a channel's admission outcome was not known.
        """
        if self.unknown:
            raise ValueError(f"channels {sorted(self.unknown)} have unknown outcomes")
        return column_beats(self.info, self.no_ref(), self.echoes())

    def known_echo_beats(self):
        """Expected echo beats of the known channels, without the header."""
        return column_beats(self.info, self.no_ref(), self.echoes())[1:]
