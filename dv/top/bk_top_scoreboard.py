# =============================================================================
# bk_top_scoreboard.py : invariant checks and record scoreboard
# =============================================================================

from collections import defaultdict
from dataclasses import dataclass, field

import numpy as np

from bk_model import ColumnInfo, ColumnModel, Context, Counters, check_pool
from bk_model.admission import entries_due
from bk_model.config import CAP, COARSE_BINS, COUNT_MAX, ENTRY_SLOTS, REF_BINS
from bk_model.ingress import REGION_SPAN, ingress_shot, ref_shot
from bk_model.pileup import ambient_sum, corrected

try:
    from bk_model.pileup import corrected_ref
    from bk_model.xtalk import Canceller
except ImportError as missing:      # the canceller model is required, see _cancel
    Canceller = None
    CANCELLER_MISSING = str(missing)
from bk_model.records import check_column, decode_echo, decode_header
from bk_top_fields import (JOB_COARSE, JOB_FIELDS, JOB_REF, SEG_BINS,
                           SEG_GATE_ENTRY, SEG_SPAN_ENTRY, TR_GATE_BASE,
                           TR_SPAN_BASE, unpack)

ERRORS_MAX = 200
REF_LANE   = 32
PAIRS      = {SEG_SPAN_ENTRY: ENTRY_SLOTS // 2, SEG_GATE_ENTRY: ENTRY_SLOTS // 2,
              SEG_BINS: COARSE_BINS // 2}


# =============================================================================
# Bank read of one job
# =============================================================================

@dataclass
class JobRead:
    """Counts one DSP job read from the bank, in bin order."""
    job:    dict
    events: np.ndarray = field(default_factory=lambda: np.zeros(COARSE_BINS, np.int64))
    trunc:  np.ndarray = field(default_factory=lambda: np.zeros(COARSE_BINS, np.int64))
    span:   np.ndarray = field(default_factory=lambda: np.zeros(ENTRY_SLOTS, np.int64))
    gate:   np.ndarray = field(default_factory=lambda: np.zeros(ENTRY_SLOTS, np.int64))
    ref:    np.ndarray = field(default_factory=lambda: np.zeros(REF_BINS, np.int64))
    beats:  dict = field(default_factory=lambda: defaultdict(list))


@dataclass
class ColumnResult:
    """What one checked column gave."""
    serial:   int
    ctx:      Context
    kept:     list              # per shot: per channel kept count
    offered:  list              # per shot: per channel offered count
    model:    ColumnModel
    dropped:  bool
    expected: list | None
    xtalk:    object = None     # canceller result of the column


class Scoreboard:
    """Collects the taps, checks the invariants and predicts the records."""

    def __init__(self, env):
        self.env = env
        self.errors = []
        self.results = {}
        self.expected = {}
        self.received = {}
        self.compared = set()
        self.missing_allowed = False
        self.extra_checks = []
        self.reset_stream_state()
        self._reset_model_state()

    def _reset_model_state(self):
        """Model state that a reset of the design returns to its initial value."""
        self.ports = {}
        self.counters = {lane: Counters() for lane in list(range(32)) + [REF_LANE]}
        self.canceller = Canceller(num_ch=self.env.num_ch) if Canceller else None
        self.cal_taken = 0
        self.next_period = 0
        self.clears_done = 0
        self.ref_cycles = {}

    def reset_stream_state(self):
        self.upd = defaultdict(list)
        self.tr = defaultdict(list)
        self.offers = defaultdict(list)
        self.jobs = {}
        self.done_jobs = defaultdict(dict)
        self.col_infos = []

    def error(self, text):
        if len(self.errors) < ERRORS_MAX:
            self.errors.append(text)
        self.env.log.error(text)

    # =========================================================================
    # Tap callbacks
    # =========================================================================

    def on_reset(self):
        """Columns in flight at a reset are abandoned unchecked."""
        self.env.log.info("reset: %d column(s) in flight abandoned",
                          len([c for c in self.env.columns if c.serial not in self.results]))
        self._reset_model_state()

    def on_offer(self, ch, fields):
        self.offers[(ch, fields["bank"])].append(fields["bin"])

    def on_upd(self, engine, fields):
        if fields["ch"] >= self.env.eng_ch:
            self.error(f"engine {engine} update for local channel {fields['ch']}")
            return
        ch = engine * self.env.eng_ch + fields["ch"]
        self.upd[(ch, fields["bank"])].append(fields["bin"])

    def on_tr(self, engine, fields):
        ch = engine * self.env.eng_ch + fields["ch"]
        self.tr[(ch, fields["bank"])].append(fields["bin"])

    def on_col_done(self, info):
        self.col_infos.append(info)

    def on_beat(self, beat, cycle=None):
        job = unpack(beat["job"], JOB_FIELDS)
        key = (job["col_seq"], job["kind"], job["ch"])
        if job["kind"] == JOB_REF and job["col_seq"] not in self.ref_cycles:
            self.ref_cycles[job["col_seq"]] = cycle
        read = self.jobs.get(key)
        if read is None:
            read = JobRead(job=job)
            self.jobs[key] = read
        seg, pair = beat["seg"], beat["pair"]
        read.beats[seg].append(pair)
        if job["kind"] == JOB_REF:
            if 2 * pair + 1 < REF_BINS:
                read.ref[2 * pair] = beat["hist0"]
                read.ref[2 * pair + 1] = beat["hist1"]
        elif job["kind"] == JOB_COARSE:
            if seg == SEG_BINS and pair < PAIRS[SEG_BINS]:
                read.events[2 * pair:2 * pair + 2] = (beat["hist0"], beat["hist1"])
                read.trunc[2 * pair:2 * pair + 2] = (beat["trunc0"], beat["trunc1"])
            elif seg == SEG_SPAN_ENTRY and pair < PAIRS[seg]:
                read.span[2 * pair:2 * pair + 2] = (beat["trunc0"], beat["trunc1"])
            elif seg == SEG_GATE_ENTRY and pair < PAIRS[seg]:
                read.gate[2 * pair:2 * pair + 2] = (beat["trunc0"], beat["trunc1"])
            else:
                self.error(f"column {job['col_seq']} ch {job['ch']}: beat seg {seg} pair {pair}")
        if beat["last"]:
            del self.jobs[key]
            self._job_done(job, read)

    def _job_done(self, job, read):
        seq = job["col_seq"]
        if seq in self.results:
            # the bank of a zoom-only period is read and cleared under the
            # zoom column's number with drop set; anything else is a repeat
            if not job["drop"]:
                self.error(f"column {seq} read again (job kind {job['kind']} ch {job['ch']})")
            return
        self.env.log.debug("job done: %s, beats per segment %s", job,
                          {seg: len(pairs) for seg, pairs in read.beats.items()})
        if job["kind"] == JOB_COARSE:
            for seg, pairs in PAIRS.items():
                if read.beats[seg] != list(range(pairs)):
                    seen = read.beats[seg]
                    self.error(f"column {seq} ch {job['ch']}: segment {seg} read "
                               f"{len(seen)} pairs out of order or incomplete")
        self.done_jobs[seq][(job["kind"], job["ch"])] = read
        jobs = self.done_jobs[seq]
        coarse = sum(1 for kind, _ in jobs if kind == JOB_COARSE)
        if coarse == self.env.num_ch:
            self._check_column(seq)

    def on_frame(self, beats):
        for text in check_column(beats):
            self.error(f"record stream: {text}")
        try:
            header = decode_header(beats[0])
        except ValueError as failure:
            kinds = "".join(str(beat >> 62) for beat in beats)
            pending = [seq for seq in sorted(self.expected) if seq not in self.received]
            guess = pending[0] if pending else None
            self.error(f"record stream: column without a header ({failure}); "
                       f"{len(beats)} beats of kinds {kinds}; taken as column {guess}")
            if guess is not None:
                self.received[guess] = beats
                want = self.expected[guess]
                if beats != want[1:]:
                    self.error(f"column {guess} (no header): echo beats differ too; "
                               f"{_describe_difference(beats, want[1:])}")
                self.compared.add(guess)
            return
        if header.sequence in self.received:
            self.error(f"column {header.sequence} delivered twice")
        self.received[header.sequence] = beats
        self._compare_frame(header.sequence)

    # =========================================================================
    # Column check
    # =========================================================================

    def _column(self, serial):
        self.env.bind_pending_seq()
        for column in self.env.columns:
            if column.serial == serial:
                return column
        return None

    def _check_column(self, seq):
        column = self._column(seq)
        jobs = self.done_jobs.pop(seq)
        if column is None:
            self.error(f"bank read of column {seq}, which never started")
            return
        num_ch = self.env.num_ch
        ctx = Context.from_registers(column.regs, num_ch)
        info = self._info_for(seq, jobs)
        bank = column.shots[0].seq["bank"] if column.shots and column.shots[0].seq else None
        if bank is None:
            self.error(f"column {seq}: no sequencer shot fields")
            return

        # earlier zoom-only periods first, so ports and counters stay in time order
        period = column.period
        self.account_periods(period.serial)
        self.next_period = period.serial + 1

        # events per shot in firing order; zoom shots offer nothing yet
        sequence = []
        for shot in period.shots:
            sequence.append((shot, _shot_events(shot)))
        shots = [events for shot, events in sequence if not shot.zoom]
        zoom_ctx = self._zoom_context(period, ctx)

        # ingress model on a copy of the port state
        ports = dict(self.ports)
        lanes = []
        for shot, events in sequence:
            row = {}
            use = zoom_ctx if shot.zoom else ctx
            for ch in range(num_ch):
                row[ch] = ingress_shot(use, ch, events.get(ch, []), ports.get(ch))
                ports[ch] = row[ch].last_arrival
            if not shot.zoom:
                lanes.append(row)

        # observed offers and admission outcome
        kept = [dict() for _ in shots]
        for ch in range(num_ch):
            offered_model = [b for row in lanes for b in row[ch].offered]
            offered_seen = self.offers.pop((ch, bank), [])
            if offered_seen != offered_model:
                self.error(f"column {seq} ch {ch}: ingress offered {len(offered_seen)} events, "
                           f"model {len(offered_model)}; first difference at "
                           f"{_first_difference(offered_seen, offered_model)}")
            upd = self.upd.pop((ch, bank), [])
            trs = self.tr.pop((ch, bank), [])
            counts = self._decompose(seq, ch, ctx, [row[ch] for row in lanes], upd, trs)
            if counts is None:
                counts = [min(len(row[ch].offered), ctx.g) for row in lanes]
            for index, count in enumerate(counts):
                kept[index][ch] = count
            self._sum_check(seq, ch, jobs.get((JOB_COARSE, ch)), len(upd))

        # pool bound per engine and shot
        totals = {}
        for index, row in enumerate(kept):
            for engine in range(2):
                chans = range(engine * ctx.eng_ch, (engine + 1) * ctx.eng_ch)
                totals[(seq, index, engine)] = sum(max(0, row[ch] - ctx.g) for ch in chans)
        for text in check_pool(totals, ctx.g, ctx.eng_ch):
            self.error(f"pool: {text}")

        # model on the observed outcome
        model = ColumnModel(ctx, info=ColumnInfo(addr=info["addr"], seq=seq,
                                                 overrun=bool(info["overrun"])),
                            ports=self.ports, counters=self.counters)
        index = 0
        for shot, events in sequence:
            self._apply_clears(shot.trig_cycle)
            if shot.zoom:
                self._zoom_shot(zoom_ctx, events)
                continue
            channel_events = {ch: events.get(ch, []) for ch in range(num_ch)}
            try:
                model.add_shot(channel_events, events.get(num_ch, []), observed=kept[index])
            except ValueError as failure:
                self.error(f"column {seq}: model: {failure}")
            index += 1
        for text in model.errors:
            self.error(f"column {seq}: {text}")
        dropped = bool(info["drop"])
        xtalk = self._cancel(seq, ctx, model, dropped)

        # bank read against the model
        for ch in range(num_ch):
            read = jobs.get((JOB_COARSE, ch))
            if read is None:
                self.error(f"column {seq} ch {ch}: no coarse job read")
                continue
            for name, seen, want in (("events", read.events, model.hist.events[ch]),
                                     ("trunc", read.trunc, model.hist.trunc[ch]),
                                     ("span entries", read.span, model.hist.span[ch]),
                                     ("gate entries", read.gate, model.hist.gate[ch])):
                if not np.array_equal(seen, want):
                    diff = np.nonzero(seen != want)[0][:4]
                    pairs = ", ".join(f"bin {b}: read {seen[b]} model {want[b]}" for b in diff)
                    self.error(f"column {seq} ch {ch}: {name} differ ({pairs})")
        ref = jobs.get((JOB_REF, 0))
        if ref is not None and not np.array_equal(ref.ref, model.hist.ref):
            diff = np.nonzero(ref.ref != model.hist.ref)[0][:4]
            self.error(f"column {seq}: reference histogram differs at bins {list(diff)}")

        self.env.log.info("column %d checked: %d shots, %d error(s) so far", seq,
                          len(shots), len(self.errors))
        expected = None
        if not dropped:
            try:
                expected = model.beats()
            except ValueError as failure:
                self.error(f"column {seq}: no record prediction: {failure}")
        self.results[seq] = ColumnResult(serial=seq, ctx=ctx, kept=[
            [row[ch] for ch in range(num_ch)] for row in kept], offered=[
            [len(row[ch].offered) for ch in range(num_ch)] for row in lanes],
            model=model, dropped=dropped, expected=expected, xtalk=xtalk)
        if expected is not None:
            self.expected[seq] = expected
            self._compare_frame(seq)
        for check in self.extra_checks:
            check(self.results[seq])

    # =========================================================================
    # Zoom shots, counters and the canceller
    # =========================================================================

    def _zoom_context(self, period, fallback):
        column = self.env.zoom_column(period)
        if column is None:
            return fallback
        return Context.from_registers(column.regs, self.env.num_ch)

    def _zoom_shot(self, ctx, events):
        """A zoom shot offers nothing, but runs the order and port checks and their counters."""
        for ch in range(self.env.num_ch):
            lane = ingress_shot(ctx, ch, events.get(ch, []), self.ports.get(ch))
            self.ports[ch] = lane.last_arrival
            self.counters[ch].order += lane.order_errors
            self.counters[ch].port += lane.port_errors
        ref = ref_shot(ctx, events.get(self.env.num_ch, []), self.ports.get(REF_LANE))
        self.ports[REF_LANE] = ref.last_arrival
        self.counters[REF_LANE].order += ref.order_errors
        self.counters[REF_LANE].port += ref.port_errors

    def _apply_clears(self, trig_cycle):
        """CNT_CLEAR writes before this trigger zero every model counter."""
        clears = self.env.counter_clears
        while self.clears_done < len(clears) and clears[self.clears_done] < trig_cycle:
            for lane in self.counters:
                self.counters[lane] = Counters()
            self.clears_done += 1

    def account_periods(self, upto=None):
        """Counters of the periods without a coarse column before period upto."""
        periods = self.env.periods
        upto = len(periods) if upto is None else upto
        for period in periods[self.next_period:upto]:
            if period.column is not None:
                if period.column.serial not in self.results:
                    self.error(f"period {period.serial}: column {period.column.serial} "
                               "not checked before a later one")
                continue
            ctx = self._zoom_context(period, Context.from_registers(period.regs,
                                                                    self.env.num_ch))
            for shot in period.shots:
                self._apply_clears(shot.trig_cycle)
                self._zoom_shot(ctx, _shot_events(shot))
            period.counted = True
        self.next_period = max(self.next_period, upto)

    def _cancel(self, seq, ctx, model, dropped):
        """Chain the model's canceller through the columns in order; residuals to the model."""
        if self.canceller is None:
            self.error(f"column {seq}: the model has no canceller ({CANCELLER_MISSING}), "
                       "so records cannot be predicted")
            return None
        start = self.ref_cycles.get(seq)
        writes = self.env.cal_writes
        while self.cal_taken < len(writes) and (start is None or writes[self.cal_taken][0] < start):
            self.canceller.calibrate(writes[self.cal_taken][1])
            self.cal_taken += 1
        ref_out = corrected_ref(ctx, model.hist.ref)
        channels = {}
        for ch in range(self.env.num_ch):
            out = corrected(ctx, ch, model.hist)
            channels[ch] = (out, ambient_sum(ctx, out))
        result = self.canceller.column(ctx, ref_out.lambda_q, ref_out.nodata, channels,
                                       drop=dropped, no_ref=model.no_ref())
        model.residuals = result.residuals
        return result

    def final_counters(self):
        """Model counters once every period is accounted, by lane."""
        self.account_periods()
        self._apply_clears(float("inf") if not self.env.running else self.env.cycle)
        return {lane: counters.saturated() for lane, counters in self.counters.items()}

    def _info_for(self, seq, jobs):
        # a zoom-only period reports its zoom column with quiet set
        for info in self.col_infos:
            if info["seq"] == seq and not info["quiet"]:
                return info
        job = next(iter(jobs.values())).job
        seen = [(info["seq"], info["addr"], info["drop"]) for info in self.col_infos]
        self.error(f"column {seq}: no column-done strobe seen, using the job descriptor "
                   f"(column records seen: {seen})")
        return {"addr": job["col_addr"], "seq": seq, "overrun": job["overrun"],
                "drop": job["drop"], "ctx": job["ctx"], "bank": 0}

    def _sum_check(self, seq, ch, read, accepted):
        """Histogram sum of a channel equals its accepted events."""
        if read is None:
            return
        total = int(read.events.sum())
        if read.events.max(initial=0) >= COUNT_MAX:
            if total > accepted:
                self.error(f"column {seq} ch {ch}: histogram sum {total} above "
                           f"{accepted} accepted with saturation")
        elif total != accepted:
            self.error(f"column {seq} ch {ch}: histogram sum {total}, accepted {accepted}")

    # =========================================================================
    # Admission outcome from the update streams
    # =========================================================================

    def _decompose(self, seq, ch, ctx, lanes, upd, trs):
        """Kept count per shot that explains the update and truncation streams.

        The update stream of a channel must split into one prefix of the
        offered events per shot, at least min(G, offered) long, and the
        truncation stream into each shot's truncation bin and due entries.
        """
        reachable = {(0, 0): None}
        history = []
        for index, lane in enumerate(lanes):
            offered = lane.offered
            step = {}
            low = min(ctx.g, len(offered))
            for state in reachable:
                position, tr_position = state
                for count in range(low, min(len(offered), CAP) + 1):
                    if upd[position:position + count] != offered[:count]:
                        break
                    records = _finalization(lane, count)
                    if trs[tr_position:tr_position + len(records)] != records:
                        continue
                    step.setdefault((position + count, tr_position + len(records)),
                                    (state, count))
            if not step:
                self.error(self._explain(seq, ch, index, ctx, lane, reachable, upd, trs))
                return None
            history.append(step)
            reachable = step
        final = (len(upd), len(trs))
        if final not in reachable:
            ends = sorted(reachable)[:3]
            self.error(f"column {seq} ch {ch}: {len(upd)} updates and {len(trs)} truncation "
                       f"records, only {ends} explained by the offered events")
            return None
        counts = []
        state = final
        for step in reversed(history):
            state, count = step[state]
            counts.append(count)
        return list(reversed(counts))

    def _explain(self, seq, ch, index, ctx, lane, reachable, upd, trs):
        position, tr_position = min(reachable)
        offered = lane.offered
        seen = upd[position:position + len(offered) + 1]
        return (f"column {seq} ch {ch} shot {index}: offered {offered} (G {ctx.g}), "
                f"next updates {seen}, next truncation records "
                f"{trs[tr_position:tr_position + 4]}; no prefix of at least "
                f"{min(ctx.g, len(offered))} events fits")

    # =========================================================================
    # Records
    # =========================================================================

    def _compare_frame(self, seq):
        if seq in self.compared or seq not in self.received or seq not in self.expected:
            return
        self.compared.add(seq)
        seen, want = self.received[seq], self.expected[seq]
        if seen == want:
            return
        self.error(f"column {seq}: {len(seen)} beats received, {len(want)} expected; "
                   f"{_describe_difference(seen, want)}")
        result = self.results.get(seq)
        if result is not None:
            for text in _explain_echoes(result, seen, want)[:6]:
                self.env.log.warning("column %d: %s", seq, text)

    def expected_frame_count(self):
        """Columns that will be delivered once the checked ones are all in."""
        return len(self.expected)

    def finish(self):
        self.env.bind_pending_seq()
        for seq, beats in self.received.items():
            if seq not in self.expected:
                result = self.results.get(seq)
                if result is not None and result.dropped:
                    self.error(f"column {seq} was read with drop set but was delivered")
                elif result is None:
                    self.error(f"column {seq} delivered but its bank read was not seen")
        for seq in self.expected:
            if seq not in self.received and not self.missing_allowed:
                self.error(f"column {seq} never delivered")
        for seq in sorted(self.done_jobs):
            self.error(f"column {seq}: bank read incomplete at the end of the test")

    def missing_columns(self):
        return sorted(seq for seq in self.expected if seq not in self.received)

    # =========================================================================
    # Figures
    # =========================================================================

    def kept_per_shot(self, channels, skip_first=0):
        """Mean kept events per shot of the given channels over checked columns."""
        values = []
        for seq in sorted(self.results):
            result = self.results[seq]
            for row in result.kept[skip_first:]:
                values.extend(row[ch] for ch in channels)
        return float(np.mean(values)) if values else float("nan")


def _shot_events(shot):
    """Events of one shot by lane as (arrival cycle, timestamp), as the model wants them."""
    events = defaultdict(list)
    for lane, entries in shot.lanes.items():
        for offset, ts in entries:
            events[lane].append((shot.trig_cycle + offset, ts))
    if shot.carry_cycle is not None:
        for lane, ts in shot.carry.items():
            events[lane].append((shot.carry_cycle, ts))
    return events


def _finalization(lane, count):
    """Truncation-stream bins of a shot that keeps count offered events."""
    offered = lane.offered
    trunc = offered[count] if count < len(offered) else None
    records = [] if trunc is None else [trunc]
    for entry in entries_due(lane.entries, trunc):
        base = TR_SPAN_BASE if entry.region == REGION_SPAN else TR_GATE_BASE
        records.append(base + entry.slot)
    return records


def _first_difference(seen, want):
    for index, (a, b) in enumerate(zip(seen, want)):
        if a != b:
            return f"index {index}: seen {a}, model {b}"
    return f"index {min(len(seen), len(want))} (lengths {len(seen)} and {len(want)})"


def _describe(beat):
    kind = beat >> 62
    try:
        return str(decode_header(beat)) if kind == 2 else str(decode_echo(beat))
    except ValueError as failure:
        return str(failure)


def _describe_difference(seen, want):
    for index in range(max(len(seen), len(want))):
        a = seen[index] if index < len(seen) else None
        b = want[index] if index < len(want) else None
        if a != b:
            return (f"beat {index}: received {None if a is None else _describe(a)}, "
                    f"model {None if b is None else _describe(b)}")
    return "equal"


def _echo_keys(beats):
    keys = {}
    for beat in beats:
        if beat >> 62 == 1:
            echo = decode_echo(beat)
            keys[(echo.channel, echo.range >> 8)] = echo
    return keys


def _explain_echoes(result, seen, want):
    """Model figures at the bins where received and predicted echoes differ."""
    from bk_model.peak import matched_filter
    got, expected = _echo_keys(seen), _echo_keys(want)
    texts = []
    ctx = result.ctx
    for key in sorted(set(got) | set(expected)):
        a, b = got.get(key), expected.get(key)
        if a == b:
            continue
        ch, range_bin = key
        _, amb_sum, stream = result.model.channel_stream(ch)
        filtered = matched_filter(ctx, stream)
        texts.append(f"ch {ch} range bin {range_bin}: received {a}, model {b}; model "
                     f"F {int(filtered.mf[range_bin])}, L {int(filtered.live[range_bin])}, "
                     f"b {int(filtered.base[range_bin])}, A_sum {amb_sum}, "
                     f"double_talk {stream.double_talk}")
    return texts
