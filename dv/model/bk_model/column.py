# =============================================================================
# column.py : expected histograms and records of one column
# =============================================================================

from dataclasses import dataclass, field

from .admission import check_shot, outcome_from_kept, predict_all_kept
from .config import NUM_CH
from .hist import ColumnHist
from .ingress import ZOOM_WINDOWS, ingress_shot, ref_shot, ref_zoom_shot, zoom_shot
from .peak import detect, detect_filtered, matched_filter
from .pileup import ambient_sum, corrected, corrected_ref
from .records import Echo, Header, column_beats, encode_echo, encode_header
from .stream import residual
from . import zoom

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
    """One column through its coarse and zoom passes: histograms, echoes and beats.

    ports maps lane (0..31, REF_LANE) to the arrival cycle of its last
    checked event. Pass the same dict to consecutive columns, because the
    four-cycle rule spans shots and columns. counters maps lane to Counters
    and may be shared the same way.

    Use add_shot for every coarse shot, then cancel, then add_zoom_shot for
    every zoom shot (the plan is fixed by the first call of zoom_plan or
    add_zoom_shot), then beats or echoes.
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
        self.zoom_shots = 0
        self.errors = []
        self.unknown = set()
        self.residuals = None
        self.dropped = False
        self._plan = None
        self._streams = {}

    # =========================================================================
    # Shots
    # =========================================================================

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
        if self._plan is not None:
            raise ValueError("coarse shot after the zoom plan was fixed")
        result = ShotResult()
        for ch in range(NUM_CH):
            result.lanes[ch] = ingress_shot(self.ctx, ch, events.get(ch, []), self.ports.get(ch))
        result.ref = ref_shot(self.ctx, list(ref_events), self.ports.get(REF_LANE))
        self._admit(result, observed or {}, self.shots)
        self.hist.add_ref(result.ref.offered)
        self.shots += 1
        self._streams.clear()
        return result

    def add_zoom_shot(self, events, ref_events=(), observed=None):
        """Run one zoom shot through the column's plan.

        Arguments as for add_shot. A channel whose plan is not known (its
        coarse outcome was unknown) is marked unknown and its events are
        only counted at the port.
        """
        plan = self.zoom_plan()
        result = ShotResult()
        observed = dict(observed or {})
        for ch in range(NUM_CH):
            windows = plan.windows[ch]
            if windows is None:
                windows = [(False, 0)] * ZOOM_WINDOWS
                observed.setdefault(ch, None)
            result.lanes[ch] = zoom_shot(self.ctx, ch, windows, events.get(ch, []),
                                         self.ports.get(ch))
        result.ref = ref_zoom_shot(self.ctx, plan.ref_start, list(ref_events),
                                   self.ports.get(REF_LANE))
        self._admit(result, observed, f"zoom {self.zoom_shots}")
        self.hist.add_ref_zoom(result.ref.offered)
        self.zoom_shots += 1
        return result

    def _admit(self, result, observed, label):
        """Admission, histograms and counters of one shot of either pass."""
        open_lanes = {ch: lane for ch, lane in result.lanes.items() if ch not in observed}
        predicted = predict_all_kept(self.ctx, open_lanes)
        if predicted is None:
            heavy = [ch for ch, lane in open_lanes.items() if len(lane.offered) > self.ctx.g]
            raise ValueError(f"shot {label}: channels {heavy} offer more than G "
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
                result.errors.append(f"shot {label} ch {ch}: {text}")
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
        # The reference lane has no admission, so only its order and port
        # errors are counted (interface section 6.1).
        ref_count = self.counters[REF_LANE]
        ref_count.order += result.ref.order_errors
        ref_count.port += result.ref.port_errors
        self.errors.extend(result.errors)

    # =========================================================================
    # Coarse jobs
    # =========================================================================

    def ref_max(self):
        """Largest reference coarse count of the column."""
        return int(self.hist.ref.max())

    def no_ref(self):
        """Coarse reference result: largest count below ref_min, or reference disabled."""
        return (not self.ctx.ref_enable) or self.ref_max() < self.ctx.ref_min

    def cancel(self, canceller, drop=False, marks=None):
        """Run the column through a Canceller; later echoes use its residuals.

        drop marks the column dropped: it gets empty plans and no records.
        marks, a DropMarks, gives the drop flags of the beats the canceller
        took when an abort marked only part of the column, and drop alone
        stands for every beat otherwise.
        """
        ref_out = corrected_ref(self.ctx, self.hist.ref)
        channels = {}
        for ch in range(self.num_ch):
            pileup_out = corrected(self.ctx, ch, self.hist)
            channels[ch] = (pileup_out, ambient_sum(self.ctx, pileup_out))
        result = canceller.column(self.ctx, ref_out.lambda_q, ref_out.nodata, channels,
                                  drop=drop, no_ref=self.no_ref(), marks=marks)
        self.residuals = result.residuals
        self.dropped = bool(drop)
        self._streams.clear()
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
        if ch not in self._streams:
            pileup_out = corrected(self.ctx, ch, self.hist)
            amb_sum = ambient_sum(self.ctx, pileup_out)
            stream = self.residuals.get(ch) if self.residuals else None
            if stream is None:
                stream = residual(self.ctx, pileup_out, amb_sum)
            self._streams[ch] = (pileup_out, amb_sum, stream)
        return self._streams[ch]

    def coarse_filtered(self, ch):
        """Matched-filter output of the channel's coarse job."""
        return matched_filter(self.ctx, self.channel_stream(ch)[2])

    def ambient_sum(self, ch):
        """A_sum of the channel's coarse job, sent with every beat of its zoom job."""
        return self.channel_stream(ch)[1]

    def coarse_echoes(self):
        """Coarse echoes of every known enabled channel that has echoes, in order of bin."""
        result = {}
        for ch in range(self.num_ch):
            if ch in self.unknown or not self.ctx.chan[ch].enable:
                continue
            echoes = self.channel_dsp(ch)[2]
            if echoes:
                result[ch] = echoes
        return result

    def coarse_beats(self):
        """Beats of the coarse echoes alone, header first, ranges from range bin 0.

        Raises ValueError when a channel's admission outcome was not known.
        """
        if self.unknown:
            raise ValueError(f"channels {sorted(self.unknown)} have unknown outcomes")
        return column_beats(self.info, self.no_ref(), self.coarse_echoes())

    def known_echo_beats(self):
        """Coarse echo beats of the known channels, without the header."""
        return column_beats(self.info, self.no_ref(), self.coarse_echoes())[1:]

    # =========================================================================
    # Zoom plan
    # =========================================================================

    def _channel_plan(self, ch):
        """(windows, echo list) of one channel from its coarse job."""
        empty = zoom.plan_windows([])
        if self.dropped or ch >= self.num_ch or not self.ctx.chan[ch].enable:
            return empty, []
        _, _, stream = self.channel_stream(ch)
        filtered = matched_filter(self.ctx, stream)
        echoes = detect_filtered(self.ctx, filtered)
        if not echoes:
            return empty, []
        first_range = self.ctx.xt_bins
        candidates = [zoom.coarse_candidate(echo, filtered, stream.double_talk) for echo in echoes]
        windows = zoom.plan_windows(zoom.plan_channel(candidates, first_range))
        coarse_only = [cand for cand in candidates
                       if not zoom.is_zoomed(cand.bin, windows, first_range)]
        return windows, coarse_only

    def zoom_plan(self):
        """Plans of the column (datapath 8.4, 8.5), fixed at the first call.

        windows[ch] is three (valid, start) pairs in plan order, or None for
        a channel whose coarse outcome is unknown. ref_start is Z in LSB.
        """
        if self._plan is None:
            windows, lists = [], {}
            for ch in range(NUM_CH):
                if ch in self.unknown:
                    windows.append(None)
                    continue
                channel_windows, coarse_only = self._channel_plan(ch)
                windows.append(channel_windows)
                lists[ch] = coarse_only
            self._plan = zoom.ZoomPlan(windows, zoom.reference_window(self.hist.ref), lists)
        return self._plan

    def echo_list(self, ch):
        """Coarse-only echoes of a channel as zoom.Candidate, in order of range."""
        if ch in self.unknown:
            raise ValueError(f"channel {ch} has an unknown outcome")
        return list(self.zoom_plan().echo_list[ch])

    def double_talk(self, ch):
        """The channel's canceller flag, stored with its echo list."""
        return bool(self.channel_stream(ch)[2].double_talk)

    # =========================================================================
    # Zoom jobs
    # =========================================================================

    def zoom_stream(self, ch):
        """Pile-up output of the channel's zoom job, 96 bins in layout order."""
        return zoom.zoom_corrected(self.ctx, self.hist.zoom_events[ch], self.hist.zoom_trunc[ch],
                                   self.hist.zoom_entries[ch])

    def zoom_lam_beats(self, ch):
        """Expected pile-up output beats of the zoom job, A_sum on every beat."""
        out = self.zoom_stream(ch)
        amb = self.ambient_sum(ch)
        pairs = zoom.ZOOM_LAYOUT // 2
        beats = []
        for pair in range(pairs):
            even, odd = out[2 * pair], out[2 * pair + 1]
            beats.append({"pair": pair,
                          "lambda": [even[0], odd[0]],
                          "live": [even[1], odd[1]],
                          "nodata": [even[2], odd[2]],
                          "sat": [even[3], odd[3]],
                          "amb_sum": amb,
                          "last": pair == pairs - 1})
        return beats

    def zoom_residual(self, ch):
        """Canceller output of the channel's zoom job."""
        return zoom.zoom_residual(self.ctx, self.zoom_stream(ch), self.ambient_sum(ch))

    def zoom_filtered(self, ch):
        """Matched-filter output of the channel's zoom job, every window on its own."""
        return zoom.zoom_filter(self.ctx, self.zoom_residual(ch))

    def zoom_candidates(self, ch):
        """Zoom peaks of the channel (the four strongest) as zoom.Candidate."""
        windows = self.zoom_plan().windows[ch]
        if windows is None:
            raise ValueError(f"channel {ch} has an unknown outcome")
        return zoom.zoom_candidates(self.ctx, self.zoom_filtered(ch), windows,
                                    self.double_talk(ch))

    def ref_stats(self):
        """S0, S1, Z and the no-reference flag of the zoom column."""
        return zoom.ref_stats(self.ctx, self.hist.ref_zoom, self.zoom_plan().ref_start)

    def zoom_no_ref(self):
        """No-reference flag of the zoom column, which every record carries."""
        return self.ref_stats().no_ref

    def t0(self):
        """Reference time in 1/16 LSB (datapath 8.4), 0 when the flag is set."""
        return zoom.reference_time(self.ctx, self.ref_stats())

    # =========================================================================
    # Records
    # =========================================================================

    def selected(self, ch):
        """The reported candidates of a channel in record order."""
        if ch in self.unknown:
            raise ValueError(f"channel {ch} has an unknown outcome")
        if self.dropped or ch >= self.num_ch:
            return []
        candidates = self.zoom_candidates(ch) + self.echo_list(ch)
        return zoom.select(candidates, self.ctx.hist_start)

    def channel_records(self, ch, t0=None, no_ref=None):
        """Echo records of one channel in order."""
        t0 = self.t0() if t0 is None else t0
        no_ref = self.zoom_no_ref() if no_ref is None else no_ref
        double_talk = self.double_talk(ch)
        return [Echo(channel=ch, index=index, range=zoom.echo_range(self.ctx, ch, cand, t0),
                     intensity=cand.intensity, confidence=cand.confidence,
                     saturated=cand.saturated, coarse_only=not cand.zoom, no_ref=no_ref,
                     double_talk=double_talk)
                for index, cand in enumerate(self.selected(ch))]

    def echoes(self, channels=None):
        """Decoded echo records per channel after the zoom pass, channels with echoes only.

        Raises ValueError when an asked channel's outcome was not known, or
        when t0 is not predictable.
        """
        channels = range(self.num_ch) if channels is None else channels
        t0, no_ref = self.t0(), self.zoom_no_ref()
        result = {}
        for ch in channels:
            records = self.channel_records(ch, t0, no_ref)
            if records:
                result[ch] = records
        return result

    def beats(self):
        """Record beats of the column after its zoom pass, header first.

        A dropped column has none. Raises ValueError when a channel's
        admission outcome was not known.
        """
        if self.dropped:
            return []
        if self.unknown:
            raise ValueError(f"channels {sorted(self.unknown)} have unknown outcomes")
        records = [echo for ch, echoes in sorted(self.echoes().items()) for echo in echoes]
        header = Header(column=self.info.addr, count=len(records), sequence=self.info.seq,
                        overrun=bool(self.info.overrun), no_ref=self.zoom_no_ref())
        return [encode_header(header)] + [encode_echo(echo) for echo in records]

    def known_beats(self):
        """Echo beats after the zoom pass of the known channels, without the header."""
        known = [ch for ch in range(self.num_ch) if ch not in self.unknown]
        records = [echo for ch, echoes in sorted(self.echoes(known).items()) for echo in echoes]
        return [encode_echo(echo) for echo in records]
