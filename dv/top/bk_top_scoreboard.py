# =============================================================================
# bk_top_scoreboard.py : invariant checks and record scoreboard
# =============================================================================

import copy
from collections import defaultdict
from dataclasses import dataclass, field

import numpy as np

from bk_model import ColumnInfo, ColumnModel, Context, Counters, check_pool
from bk_model.admission import entries_due
from bk_model.config import CAP, COARSE_BINS, COUNT_MAX, ENTRY_SLOTS, REF_BINS
from bk_model.ingress import REGION_SPAN, REGION_GATE, ingress_shot, ref_shot

try:
    from bk_model.xtalk import Canceller, DropMarks
except ImportError as missing:      # the canceller model is required, see _check_coarse
    Canceller = DropMarks = None
    CANCELLER_MISSING = str(missing)
from bk_model.records import check_column, decode_echo, decode_header
from bk_top_fields import (EV_ZOOM_BASE, JOB_COARSE, JOB_FIELDS, JOB_REF,
                           JOB_ZOOM, REC_END, SEG_BINS, SEG_GATE_ENTRY,
                           SEG_SPAN_ENTRY, SEG_ZENTRY, TR_GATE_BASE,
                           TR_SPAN_BASE, TR_ZENTRY_BASE, ZOOM_WINDOWS,
                           plan_array, unpack)

ERRORS_MAX = 200
REF_LANE   = 32
ZOOM_BINS  = 96
ZOOM_PAIRS = ZOOM_BINS // 2
WINDOW_BINS = 32
EMPTY_PLAN = [(False, 0)] * ZOOM_WINDOWS
PAIRS      = {SEG_SPAN_ENTRY: ENTRY_SLOTS // 2, SEG_GATE_ENTRY: ENTRY_SLOTS // 2,
              SEG_BINS: COARSE_BINS // 2}


# =============================================================================
# Bank read of one job
# =============================================================================

@dataclass
class JobRead:
    """Counts of one DSP job read from the bank, in bin order."""
    job:    dict
    events: np.ndarray = field(default_factory=lambda: np.zeros(COARSE_BINS, np.int64))
    trunc:  np.ndarray = field(default_factory=lambda: np.zeros(COARSE_BINS, np.int64))
    span:   np.ndarray = field(default_factory=lambda: np.zeros(ENTRY_SLOTS, np.int64))
    gate:   np.ndarray = field(default_factory=lambda: np.zeros(ENTRY_SLOTS, np.int64))
    ref:    np.ndarray = field(default_factory=lambda: np.zeros(REF_BINS, np.int64))
    zevents: np.ndarray = field(default_factory=lambda: np.zeros(ZOOM_BINS, np.int64))
    ztrunc:  np.ndarray = field(default_factory=lambda: np.zeros(ZOOM_BINS, np.int64))
    zentry:  np.ndarray = field(default_factory=lambda: np.zeros(ZOOM_BINS, np.int64))
    beats:  dict = field(default_factory=lambda: defaultdict(list))
    segments: list = field(default_factory=list)
    drop_cycle: int | None = None   # first beat that carried drop
    drop_pair:  tuple | None = None


@dataclass
class ColumnResult:
    """What one checked column gave, filled at its coarse check and its zoom check."""
    serial:   int
    ctx:      Context
    kept:     list              # per coarse shot: per channel kept count
    offered:  list              # per coarse shot: per channel offered count
    model:    ColumnModel
    dropped:  bool
    expected: list | None
    xtalk:    object = None     # canceller result of the column
    marks:    object = None     # drop flags of the beats the canceller took
    plan:     object = None     # zoom plan of the coarse jobs
    zoom_kept:    list = field(default_factory=list)
    zoom_offered: list = field(default_factory=list)
    zoom_info:    dict | None = None
    zoom_checked: bool = False
    zoom_dropped: bool = False
    marked:       tuple | None = None  # (ch, seg, pair, cycle) of the first beat marked late


@dataclass
class PlanSeen:
    """Plan of one coarse job at the peak detector, with its job end item."""
    windows: list
    drop:    bool
    cycle:   int
    checked: bool = False


class Scoreboard:
    """Collects the taps, checks the invariants and predicts the records.

    A column is checked twice. When the coarse jobs of column j have been
    read, its coarse histograms, counters, canceller pass and zoom plan are
    compared. When its zoom jobs have been read, two periods later, its zoom
    histograms are compared and its records predicted. The shots of one
    period belong to two columns and share one bank, so the tap streams of a
    period are split and run through both models in firing order, once.
    """

    def __init__(self, env):
        self.env = env
        self.errors = []
        self.results = {}
        self.expected = {}
        self.received = {}
        self.compared = set()
        self.missing_allowed = False
        self.extra_checks = []
        self.beat_watchers = []
        self.job_fields = {}
        self.plans_seen = {}           # (column, ch) -> PlanSeen
        self.plans_compared = 0
        self.windows_compared = 0
        self.plans_read = 0            # zoom shots whose ingress plans were compared
        self.plans_unpredicted = []    # (column, ch, reason)
        self.plans_abandoned = set()   # columns whose plans a reset cut short
        self.reset_stream_state()
        self._reset_model_state()

    def _reset_model_state(self):
        """Model state that a reset of the design returns to its initial value."""
        self.ports = {}
        self.counters = {lane: Counters() for lane in list(range(32)) + [REF_LANE]}
        self.canceller = Canceller(num_ch=self.env.num_ch) if Canceller else None
        self.cal_taken = 0
        self.clears_done = 0
        self.ref_cycles = {}
        self.zoom_cycles = {}          # column -> cycle of its first zoom beat
        self.coarse_end_cycles = {}    # column -> cycle of its last coarse beat
        self.coarse_starts = {}        # (column, ch) -> cycle of the coarse job's first beat
        self.xt_hold = None            # canceller's column: slot, sequence, last coarse beat
        self.models = {}
        self.accepted = {}             # (column, pass) -> per channel update count
        self.kept_rows = {}            # (column, pass) -> per shot kept and offered rows
        self.error_shots = []          # (trigger, next trigger) of shots with lane errors
        self.model_errors_seen = {}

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
        for key in [key for key in self.plans_seen if key[0] not in self.results]:
            del self.plans_seen[key]
        for seq in self.results:
            if any((seq, ch) not in self.plans_seen for ch in range(self.env.num_ch)):
                self.plans_abandoned.add(seq)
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
        # every beat of a job carries the same job word, so it is unpacked once
        job = self.job_fields.get(beat["job"])
        if job is None:
            job = self.job_fields[beat["job"]] = unpack(beat["job"], JOB_FIELDS)
        key = (job["col_seq"], job["kind"], job["ch"])
        if job["kind"] == JOB_REF and job["col_seq"] not in self.ref_cycles:
            self.ref_cycles[job["col_seq"]] = cycle
            self.xt_hold = {"ctx": job["ctx"], "seq": job["col_seq"], "end": None}
        if job["kind"] == JOB_ZOOM and job["col_seq"] not in self.zoom_cycles:
            self.zoom_cycles[job["col_seq"]] = cycle
        if job["kind"] == JOB_COARSE:
            self.coarse_end_cycles[job["col_seq"]] = cycle
            if self.xt_hold is not None and self.xt_hold["seq"] == job["col_seq"]:
                self.xt_hold["end"] = cycle
        read = self.jobs.get(key)
        if read is None:
            read = JobRead(job=job)
            self.jobs[key] = read
            if job["kind"] == JOB_COARSE:
                self.coarse_starts[(job["col_seq"], job["ch"])] = cycle
        seg, pair = beat["seg"], beat["pair"]
        self._beat_drop(read, job, seg, pair, cycle)
        for watcher in self.beat_watchers:
            watcher(job, seg, pair, cycle)
        read.beats[seg].append(pair)
        if not read.segments or read.segments[-1] != seg:
            read.segments.append(seg)
        low, high = slice(2 * pair, 2 * pair + 2), (beat["hist0"], beat["hist1"])
        trunc = (beat["trunc0"], beat["trunc1"])
        if job["kind"] == JOB_REF:
            if 2 * pair + 1 < REF_BINS:
                read.ref[low] = high
            else:
                self.error(f"column {job['col_seq']}: reference job streamed pair {pair}, "
                           "only the 32 coarse pairs are streamed")
        elif job["kind"] == JOB_COARSE:
            if seg == SEG_BINS and pair < PAIRS[SEG_BINS]:
                read.events[low] = high
                read.trunc[low] = trunc
            elif seg == SEG_SPAN_ENTRY and pair < PAIRS[seg]:
                read.span[low] = trunc
            elif seg == SEG_GATE_ENTRY and pair < PAIRS[seg]:
                read.gate[low] = trunc
            else:
                self.error(f"column {job['col_seq']} ch {job['ch']}: coarse beat seg {seg} "
                           f"pair {pair}")
        elif job["kind"] == JOB_ZOOM:
            if seg == SEG_ZENTRY and pair < ZOOM_PAIRS:
                read.zentry[low] = trunc
                if high != (0, 0):
                    self.error(f"column {job['col_seq']} ch {job['ch']}: zoom entry pair "
                               f"{pair} carries event counts {high}")
            elif seg == SEG_BINS and pair < ZOOM_PAIRS:
                read.zevents[low] = high
                read.ztrunc[low] = trunc
            else:
                self.error(f"column {job['col_seq']} ch {job['ch']}: zoom beat seg {seg} "
                           f"pair {pair}")
        else:
            self.error(f"column {job['col_seq']}: beat of job kind {job['kind']}")
        if beat["last"]:
            del self.jobs[key]
            self._job_done(job, read)

    def _beat_drop(self, read, job, seg, pair, cycle):
        """Drop flag of every beat of a job, not only of its first.

        An abort marks the beats still in the scheduler's FIFO and every
        later read, so the flag can rise part-way through a job and must
        then stay up. Every other descriptor field stays that of the first
        beat.
        """
        first = read.job
        for name, value in job.items():
            if name != "drop" and value != first[name]:
                self.error(f"column {first['col_seq']} ch {first['ch']}: job {name} changes "
                           f"from {first[name]} to {value} at seg {seg} pair {pair}")
        if job["drop"] and read.drop_cycle is None:
            read.drop_cycle = cycle
            read.drop_pair = (seg, pair)
        elif not job["drop"] and read.drop_cycle is not None:
            self.error(f"column {first['col_seq']} ch {first['ch']}: drop falls at seg {seg} "
                       f"pair {pair}, raised at seg {read.drop_pair[0]} pair "
                       f"{read.drop_pair[1]}")

    def _late_drops(self, seq, jobs, info, stage):
        """Jobs that carry drop on some beat though the column-done strobe kept the pass.

        Only an abort written before the beat can mark it (DSP scheduler
        description, section 6). Returns the first such beat as
        (ch, seg, pair, cycle), or None.
        """
        if info.get("drop"):
            return None
        first = None
        for (kind, ch), read in sorted(jobs.items()):
            if read.drop_cycle is None:
                continue
            if not any(cycle < read.drop_cycle for cycle in self.env.abort_cycles):
                self.error(f"column {seq} ch {ch}: {stage} job kind {kind} carries drop from "
                           f"seg {read.drop_pair[0]} pair {read.drop_pair[1]} at cycle "
                           f"{read.drop_cycle}, with no abort before it")
            if first is None or read.drop_cycle < first[3]:
                first = (ch, *read.drop_pair, read.drop_cycle)
        return first

    def _job_done(self, job, read):
        seq = job["col_seq"]
        stage = "zoom" if job["kind"] == JOB_ZOOM else "coarse"
        result = self.results.get(seq)
        if result is not None and (stage == "coarse" or result.zoom_checked):
            self.error(f"column {seq} read again (job kind {job['kind']} ch {job['ch']})")
            return
        if job["kind"] == JOB_COARSE:
            order = [seg for seg in (SEG_SPAN_ENTRY, SEG_GATE_ENTRY, SEG_BINS)]
            if read.segments != order:
                self.error(f"column {seq} ch {job['ch']}: coarse segments read in order "
                           f"{read.segments}")
            for seg, pairs in PAIRS.items():
                if read.beats[seg] != list(range(pairs)):
                    seen = read.beats[seg]
                    self.error(f"column {seq} ch {job['ch']}: segment {seg} read "
                               f"{len(seen)} pairs out of order or incomplete")
        if job["kind"] == JOB_ZOOM:
            if read.segments != [SEG_ZENTRY, SEG_BINS]:
                self.error(f"column {seq} ch {job['ch']}: zoom segments read in order "
                           f"{read.segments}")
            for seg in (SEG_ZENTRY, SEG_BINS):
                if read.beats[seg] != list(range(ZOOM_PAIRS)):
                    self.error(f"column {seq} ch {job['ch']}: zoom segment {seg} read "
                               f"{len(read.beats[seg])} pairs out of order or incomplete")
        jobs = self.done_jobs[(seq, stage)]
        jobs[(job["kind"], job["ch"])] = read
        if stage == "coarse":
            if sum(1 for kind, _ in jobs if kind == JOB_COARSE) == self.env.num_ch:
                self._check_coarse(seq, self.done_jobs.pop((seq, stage)))
        elif sum(1 for kind, _ in jobs if kind == JOB_ZOOM) == self.env.num_ch:
            self._check_zoom(seq, self.done_jobs.pop((seq, stage)))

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
    # Periods: both passes through the models in firing order
    # =========================================================================

    def _column(self, serial):
        self.env.bind_pending_seq()
        for column in self.env.columns:
            if column.serial == serial:
                return column
        return None

    def _zoom_serial(self, period):
        """Serial of the column whose zoom pass the period fired, or None."""
        info = period.info
        if info is not None:
            return info["zoom"]["seq"] if info["zoom"]["valid"] else None
        column = self.env.zoom_column(period)
        return column.serial if column is not None else None

    def _model_call(self, where, function, *args, **kwargs):
        """Call into the model; a missing or failing call is an error, never a pass."""
        try:
            return function(*args, **kwargs)
        except (AttributeError, TypeError, ValueError, KeyError, IndexError) as failure:
            self.error(f"{where}: model: {type(failure).__name__}: {failure}")
            return None

    def settle_through(self, period):
        """Run every period up to this one through the models, in order."""
        self.env.bind_pending_seq()
        for earlier in self.env.periods[:period.serial + 1]:
            if not earlier.settled:
                self._settle(earlier)

    def _settle(self, period):
        period.settled = True
        num_ch = self.env.num_ch
        name = f"period {period.serial}"
        shots = [shot for shot in period.shots if shot.seq is not None]
        if not shots:
            return
        bank = shots[0].seq["bank"]

        # the two columns of the period and their models
        coarse_col = period.column
        model_c = None
        ctx_c = None
        if coarse_col is not None:
            ctx_c = Context.from_registers(coarse_col.regs, num_ch)
            model_c = ColumnModel(ctx_c, info=ColumnInfo(addr=coarse_col.addr,
                                                         seq=coarse_col.serial),
                                  ports=self.ports, counters=self.counters)
            self.models[coarse_col.serial] = model_c
        zoom_serial = self._zoom_serial(period)
        model_z = self.models.get(zoom_serial) if zoom_serial is not None else None
        zoom_shots = [shot for shot in shots if shot.zoom]
        if zoom_shots and model_z is None:
            self.error(f"{name}: {len(zoom_shots)} zoom shots for column {zoom_serial}, "
                       "which has no checked coarse pass")
            return
        ctx_z = model_z.ctx if model_z is not None else None

        # offered events of every shot, from copies of both models
        trial_c, trial_z = copy.deepcopy((model_c, model_z))
        unknown = {ch: None for ch in range(num_ch)}
        lanes = []
        for shot in shots:
            events = _shot_events(shot)
            channel_events = {ch: events.get(ch, []) for ch in range(num_ch)}
            ref_events = events.get(num_ch, [])
            if shot.zoom:
                outcome = self._model_call(f"{name} zoom shot", trial_z.add_zoom_shot,
                                           channel_events, ref_events, observed=unknown)
            else:
                outcome = self._model_call(f"{name} coarse shot", trial_c.add_shot,
                                           channel_events, ref_events, observed=unknown)
            if outcome is None:
                return
            lanes.append(outcome.lanes)
        shot_g = [(ctx_z if shot.zoom else ctx_c).g for shot in shots]

        # observed offers and admission outcome, per channel over the whole period
        kept = [dict() for _ in shots]
        for ch in range(num_ch):
            offered_model = [b for row in lanes for b in row[ch].offered]
            offered_seen = self.offers.pop((ch, bank), [])
            if offered_seen != offered_model:
                self.error(f"{name} ch {ch}: ingress offered {len(offered_seen)} events, "
                           f"model {len(offered_model)}; first difference at "
                           f"{_first_difference(offered_seen, offered_model)}")
            upd = self.upd.pop((ch, bank), [])
            trs = self.tr.pop((ch, bank), [])
            counts = self._decompose(name, ch, [(row[ch], g) for row, g in zip(lanes, shot_g)],
                                     upd, trs)
            if counts is None:
                counts = [min(len(row[ch].offered), g) for row, g in zip(lanes, shot_g)]
            for index, count in enumerate(counts):
                kept[index][ch] = count
            if coarse_col is not None:
                self.accepted.setdefault((coarse_col.serial, "coarse"), {})[ch] = \
                    sum(1 for b in upd if b < EV_ZOOM_BASE)
            if zoom_serial is not None:
                self.accepted.setdefault((zoom_serial, "zoom"), {})[ch] = \
                    sum(1 for b in upd if b >= EV_ZOOM_BASE)

        # pool bound per engine and shot, with the shot's own G
        for index, (row, g) in enumerate(zip(kept, shot_g)):
            eng_ch = num_ch // 2
            totals = {}
            for engine in range(2):
                chans = range(engine * eng_ch, (engine + 1) * eng_ch)
                totals[(period.serial, index, engine)] = sum(max(0, row[ch] - g) for ch in chans)
            for text in check_pool(totals, g, eng_ch):
                self.error(f"pool: {text}")

        # both models on the observed outcome
        for index, shot in enumerate(shots):
            self._apply_clears(shot.trig_cycle)
            events = _shot_events(shot)
            channel_events = {ch: events.get(ch, []) for ch in range(num_ch)}
            ref_events = events.get(num_ch, [])
            model = model_z if shot.zoom else model_c
            call = model.add_zoom_shot if shot.zoom else model.add_shot
            result = self._model_call(f"{name} shot {index}", call, channel_events, ref_events,
                                      observed=kept[index])
            if result is not None and _lane_errors(result):
                self.error_shots.append((shot.trig_cycle, shot.carry_cycle))
        for serial, model in ((zoom_serial, model_z),
                              (coarse_col.serial if coarse_col else None, model_c)):
            if model is None:
                continue
            seen = self.model_errors_seen.get(serial, 0)
            for text in model.errors[seen:]:
                self.error(f"column {serial}: {text}")
            self.model_errors_seen[serial] = len(model.errors)
        if model_z is not None and zoom_shots:
            self._check_read_plans(name, zoom_serial, model_z, zoom_shots)

        # kept and offered rows per pass
        for serial, zoom in ((coarse_col.serial if coarse_col else None, False),
                             (zoom_serial, True)):
            if serial is None:
                continue
            rows = [(index, shot) for index, shot in enumerate(shots) if shot.zoom == zoom]
            self.kept_rows[(serial, "zoom" if zoom else "coarse")] = (
                [[kept[index][ch] for ch in range(num_ch)] for index, _ in rows],
                [[len(lanes[index][ch].offered) for ch in range(num_ch)] for index, _ in rows])

    def settle_all(self):
        """Run every period that is still open through the models (end of test)."""
        self.env.bind_pending_seq()
        if self.env.periods:
            self.settle_through(self.env.periods[-1])

    # =========================================================================
    # Coarse check of a column
    # =========================================================================

    def _check_coarse(self, seq, jobs):
        column = self._column(seq)
        if column is None:
            self.error(f"bank read of column {seq}, which never started")
            return
        num_ch = self.env.num_ch
        period = column.period
        self.settle_through(period)
        model = self.models.get(seq)
        if model is None:
            self.error(f"column {seq}: no model after its period was run")
            return
        ctx = model.ctx
        info = period.info["coarse"] if period.info else None
        if info is None or not info["valid"] or info["seq"] != seq:
            self.error(f"column {seq}: column-done strobe of its period names coarse column "
                       f"{info}")
            info = {"addr": 0, "drop": 0, "overrun": 0}
        dropped = bool(info["drop"])
        overrun = self._column_fields(seq, info, column.addr, [period], "coarse")
        self._late_drops(seq, jobs, info, "coarse")
        kept, offered = self.kept_rows.get((seq, "coarse"), ([], []))

        # histogram sums and the bank read against the model
        for ch in range(num_ch):
            read = jobs.get((JOB_COARSE, ch))
            if read is None:
                self.error(f"column {seq} ch {ch}: no coarse job read")
                continue
            self._check_job(seq, ch, read.job, period.info, "coarse", model.no_ref(),
                            per_last=ch == num_ch - 1, addr=column.addr, overrun=overrun)
            if dropped and not read.job["drop"]:
                self.error(f"column {seq} ch {ch}: coarse job drop 0 on its first beat, "
                           "column-done strobe has 1")
            self._sum_check(seq, ch, read.events,
                            self.accepted.get((seq, "coarse"), {}).get(ch, 0), "coarse")
            for label, seen, want in (("events", read.events, model.hist.events[ch]),
                                      ("trunc", read.trunc, model.hist.trunc[ch]),
                                      ("span entries", read.span, model.hist.span[ch]),
                                      ("gate entries", read.gate, model.hist.gate[ch])):
                _compare_bins(self, f"column {seq} ch {ch}: {label}", seen, want)
        ref = jobs.get((JOB_REF, 0))
        if ref is not None:
            _compare_bins(self, f"column {seq}: reference histogram", ref.ref[:64],
                          model.hist.ref[:64])
        elif not dropped:
            self.error(f"column {seq}: no reference job streamed before its coarse jobs")

        # canceller, chained over the columns in read order, then the plan
        xtalk = marks = None
        if self.canceller is None:
            self.error(f"column {seq}: the model has no canceller ({CANCELLER_MISSING}), "
                       "so records cannot be predicted")
        else:
            start = self.ref_cycles.get(seq)
            writes = self.env.cal_writes
            while self.cal_taken < len(writes) and (start is None
                                                    or writes[self.cal_taken][0] < start):
                self.canceller.calibrate(writes[self.cal_taken][1])
                self.cal_taken += 1
            marks = self._drop_marks(jobs, dropped)
            xtalk = self._model_call(f"column {seq} canceller", model.cancel, self.canceller,
                                     drop=dropped, marks=marks)
        plan = self._model_call(f"column {seq} zoom plan", model.zoom_plan)

        self.env.log.info("column %d coarse pass checked: %d shots, %d error(s) so far", seq,
                          len(kept), len(self.errors))
        self.results[seq] = ColumnResult(serial=seq, ctx=ctx, kept=kept, offered=offered,
                                         model=model, dropped=dropped, expected=None,
                                         xtalk=xtalk, marks=marks, plan=plan)
        for ch in range(num_ch):
            if (seq, ch) in self.plans_seen:
                self._check_plan(seq, ch)

    def _drop_marks(self, jobs, dropped):
        """Drop flags of the column's beats as the canceller takes them.

        The pile-up unit copies each bin beat's descriptor, so the canceller
        sees the flags of the scheduler's beats. The reference job's first
        beat decides whether it takes a pending calibration, and the last
        beat of the last channel's coarse job whether the column counts
        (crosstalk canceller description, sections 2.4 and 2.6). An abort
        during the coarse jobs marks only the later beats, while the
        column-done strobe of the period, sent before the abort, keeps the
        column.
        """
        ref = jobs.get((JOB_REF, 0))
        last = jobs.get((JOB_COARSE, self.env.num_ch - 1))
        channels = frozenset(ch for (kind, ch), read in jobs.items()
                             if kind == JOB_COARSE and read.drop_cycle is not None)
        return DropMarks(reference=bool(ref.job["drop"]) if ref is not None else dropped,
                         channels=channels,
                         end=last.drop_cycle is not None if last is not None else dropped)

    # =========================================================================
    # Zoom check of a column
    # =========================================================================

    def _zoom_period(self, seq):
        for period in self.env.periods:
            if self._zoom_serial(period) == seq and any(s.zoom for s in period.shots):
                return period
        for period in self.env.periods:
            if period.info is not None and period.info["zoom"]["valid"] \
                    and period.info["zoom"]["seq"] == seq:
                return period
        return None

    def _check_zoom(self, seq, jobs):
        result = self.results.get(seq)
        if result is None:
            self.error(f"zoom jobs of column {seq}, whose coarse pass was not checked")
            return
        num_ch = self.env.num_ch
        period = self._zoom_period(seq)
        if period is None:
            self.error(f"zoom jobs of column {seq} without a period that fired its zoom pass")
            return
        self.settle_through(period)
        model = result.model
        info = period.info["zoom"] if period.info else None
        if info is None or not info["valid"] or info["seq"] != seq:
            self.error(f"column {seq}: column-done strobe of its zoom period names zoom column "
                       f"{info}")
            info = {"addr": 0, "drop": 0, "overrun": 0, "seq": seq}
        column = self._column(seq)
        overrun = self._column_fields(seq, info, column.addr, [column.period, period], "zoom")
        # A beat marked by an abort puts the job's first item at the range
        # estimator after the abort, so the column must end dropped
        # (datapath specification, section 8.3).
        marked = self._late_drops(seq, jobs, info, "zoom")
        dropped = bool(info["drop"]) or result.dropped or marked is not None
        kept, offered = self.kept_rows.get((seq, "zoom"), ([], []))
        result.zoom_kept, result.zoom_offered, result.zoom_info = kept, offered, info
        result.zoom_dropped, result.marked = dropped, marked

        hist = model.hist
        no_ref = None if dropped else self._model_call(f"column {seq} reference window",
                                                       model.zoom_no_ref)
        coarse_too = bool(period.info and period.info["coarse"]["valid"])
        for ch in range(num_ch):
            read = jobs.get((JOB_ZOOM, ch))
            if read is None:
                self.error(f"column {seq} ch {ch}: no zoom job read")
                continue
            job = read.job
            self._check_job(seq, ch, job, period.info, "zoom", no_ref,
                            per_last=ch == num_ch - 1 and not coarse_too, addr=column.addr,
                            overrun=overrun)
            want = info.get("ctx", job["ctx"])
            if job["ctx"] != want:
                self.error(f"column {seq} ch {ch}: zoom job ctx {job['ctx']}, column-done "
                           f"strobe has {want}")
            if info["drop"] and not job["drop"]:
                self.error(f"column {seq} ch {ch}: zoom job drop 0 on its first beat, "
                           "column-done strobe has 1")
            self._sum_check(seq, ch, read.zevents,
                            self.accepted.get((seq, "zoom"), {}).get(ch, 0), "zoom")
            try:
                wanted = (("zoom events", hist.zoom_events[ch]),
                          ("zoom trunc", hist.zoom_trunc[ch]),
                          ("zoom entries", hist.zoom_entries[ch]))
            except AttributeError as failure:
                self.error(f"column {seq}: model has no zoom histograms ({failure})")
                break
            for (label, want), seen in zip(wanted, (read.zevents, read.ztrunc, read.zentry)):
                _compare_bins(self, f"column {seq} ch {ch}: {label}", seen, want)

        # records of the column, with the model's address and overrun flag
        model.info = ColumnInfo(addr=column.addr, seq=seq, overrun=bool(overrun))
        expected = None
        if not dropped:
            expected = self._model_call(f"column {seq} records", model.beats)
        result.expected = expected
        result.zoom_checked = True
        self.env.log.info("column %d zoom pass checked: %d shots, %d error(s) so far", seq,
                          len(kept), len(self.errors))
        if expected is not None:
            self.expected[seq] = expected
            self._compare_frame(seq)
        for check in self.extra_checks:
            check(result)

    # =========================================================================
    # Zoom plans
    # =========================================================================

    def on_plan(self, job, windows, cycle):
        """Plan of a coarse job, read from the peak detector with its job end item."""
        seq, ch = job["col_seq"], job["ch"]
        if ch >= self.env.num_ch:
            self.error(f"column {seq}: coarse job end item of channel {ch} at cycle {cycle}")
            return
        first = self.plans_seen.get((seq, ch))
        if first is not None:
            self.error(f"column {seq} ch {ch}: second plan at cycle {cycle}, the first came "
                       f"at cycle {first.cycle}")
            return
        self.plans_seen[(seq, ch)] = PlanSeen(windows=list(windows), drop=bool(job["drop"]),
                                              cycle=cycle)
        if seq in self.results:
            self._check_plan(seq, ch)

    def _check_plan(self, seq, ch):
        """One plan at the peak detector against the model's plan of its column and channel.

        A job that carries drop writes an empty plan. A job whose bank read
        began at or before an abort and whose job end item came after it can
        have lost the bins of its later beats at the peak detector, so its
        plan is not predicted (datapath specification, section 8.3).
        """
        seen = self.plans_seen[(seq, ch)]
        if seen.checked:
            return
        seen.checked = True
        result = self.results[seq]
        if seen.drop:
            if not result.dropped and not any(cycle < seen.cycle
                                              for cycle in self.env.abort_cycles):
                self.error(f"column {seq} ch {ch}: coarse job end item with drop at cycle "
                           f"{seen.cycle}, with no abort before it")
            want = EMPTY_PLAN
        else:
            read_start = self.coarse_starts.get((seq, ch))
            cut = [cycle for cycle in self.env.abort_cycles
                   if read_start is not None and read_start <= cycle < seen.cycle]
            if cut:
                self._plan_unpredicted(seq, ch, f"abort at cycle {cut[0]} inside the job")
                return
            if result.plan is None:
                return
            want = result.plan.windows[ch]
            if want is None:
                self._plan_unpredicted(seq, ch, "admission outcome unknown")
                return
            want = [(bool(valid), int(start)) for valid, start in want]
        if seen.windows != want:
            self.error(f"column {seq} ch {ch}: plan at the peak detector "
                       f"{_plan_text(seen.windows)} (job drop {int(seen.drop)}, cycle "
                       f"{seen.cycle}), model {_plan_text(want)}")
        self.plans_compared += 1
        self.windows_compared += sum(1 for valid, _ in want if valid)

    def _plan_unpredicted(self, seq, ch, reason):
        self.plans_unpredicted.append((seq, ch, reason))
        self.env.log.info("column %d ch %d: plan not compared, %s", seq, ch, reason)

    def _check_read_plans(self, name, seq, model, shots):
        """Plans that ingress reads at every zoom shot against the model's plan of the column."""
        plan = self._model_call(f"column {seq} zoom plan", model.zoom_plan)
        if plan is None:
            return
        num_ch = self.env.num_ch
        wanted = {ch: [(bool(valid), int(start)) for valid, start in plan.windows[ch]]
                  for ch in range(num_ch) if plan.windows[ch] is not None}
        reported = set()
        checked = None
        for index, shot in enumerate(shots):
            raw = shot.seq.get("plans")
            if raw is None:
                self.error(f"{name} zoom shot {index} of column {seq}: no plan read at ingress")
                continue
            self.plans_read += 1
            if raw == checked:
                continue
            checked = raw
            seen = plan_array(raw, num_ch)
            for ch, want in wanted.items():
                if ch not in reported and seen[ch] != want:
                    reported.add(ch)
                    self.error(f"{name} zoom shot {index} of column {seq} ch {ch}: ingress "
                               f"reads plan {_plan_text(seen[ch])}, model {_plan_text(want)}")

    # =========================================================================
    # Job descriptors
    # =========================================================================

    def _column_fields(self, seq, info, addr, periods, stage):
        """Address and overrun flag of a column-done strobe against the model.

        Returns the model's overrun flag for the column's pass, or None, as
        an error, when the model leaves a held boundary open.
        """
        overrun = self.env.overrun_flag(periods)
        if overrun is None:
            self.error(f"column {seq}: a boundary of periods {[p.serial for p in periods]} "
                       "may be held, so the overrun flag is not predicted")
        if info["addr"] != addr:
            self.error(f"column {seq}: column-done strobe names {stage} column address "
                       f"{info['addr']}, model {addr}")
        if overrun is not None and bool(info["overrun"]) != overrun:
            self.error(f"column {seq}: column-done strobe has {stage} overrun "
                       f"{info['overrun']}, model {int(overrun)}")
        return overrun

    def _check_job(self, seq, ch, job, info, stage, no_ref, per_last, addr, overrun):
        """Fields of a coarse or zoom job descriptor against its period and the model."""
        last_ch = self.env.num_ch - 1
        want = {"col_first": int(ch == 0), "col_last": int(ch == last_ch),
                "per_last": int(per_last), "col_addr": addr}
        if overrun is not None:
            want["overrun"] = int(overrun)
        if info is not None:
            want["bank"] = info["bank"]
        if no_ref is not None and not job["drop"]:
            want["no_ref"] = int(no_ref)
        for key, value in want.items():
            if job[key] != value:
                self.error(f"column {seq} ch {ch}: {stage} job {key} {job[key]}, expected "
                           f"{value}")

    # =========================================================================
    # Counters
    # =========================================================================

    def _apply_clears(self, trig_cycle):
        """CNT_CLEAR writes before this trigger zero every model counter."""
        clears = self.env.counter_clears
        while self.clears_done < len(clears) and clears[self.clears_done] < trig_cycle:
            for lane in self.counters:
                self.counters[lane] = Counters()
            self.clears_done += 1

    def final_counters(self):
        """Model counters once every period is run, by lane."""
        self.settle_all()
        self._apply_clears(float("inf") if not self.env.running else self.env.cycle)
        return {lane: counters.saturated() for lane, counters in self.counters.items()}

    def zoom_resolved(self, column):
        """The column's zoom pass was checked, or it was dropped and has none."""
        result = self.results.get(column.serial)
        if result is None:
            return False
        if result.zoom_checked or result.dropped:
            return True
        run = self.env.runs[column.period.run] if column.period else None
        return run is not None and run.aborted

    def _sum_check(self, seq, ch, events, accepted, label):
        """Histogram sum of a channel equals its accepted events."""
        total = int(events.sum())
        if events.max(initial=0) >= COUNT_MAX:
            if total > accepted:
                self.error(f"column {seq} ch {ch}: {label} histogram sum {total} above "
                           f"{accepted} accepted with saturation")
        elif total != accepted:
            self.error(f"column {seq} ch {ch}: {label} histogram sum {total}, accepted "
                       f"{accepted}")

    # =========================================================================
    # Admission outcome from the update streams
    # =========================================================================

    def _decompose(self, name, ch, shots, upd, trs):
        """Kept count per shot that explains the update and truncation streams.

        shots holds (lane, G) per shot in firing order, both passes mixed. The
        update stream of a channel must split into one prefix of the offered
        events per shot, at least min(G, offered) long, and the truncation
        stream into each shot's truncation bin and due entries.
        """
        reachable = {(0, 0): None}
        history = []
        for index, (lane, g) in enumerate(shots):
            offered = lane.offered
            step = {}
            low = min(g, len(offered))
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
                self.error(self._explain(name, ch, index, g, lane, reachable, upd, trs))
                return None
            history.append(step)
            reachable = step
        final = (len(upd), len(trs))
        if final not in reachable:
            ends = sorted(reachable)[:3]
            self.error(f"{name} ch {ch}: {len(upd)} updates and {len(trs)} truncation "
                       f"records, only {ends} explained by the offered events")
            return None
        counts = []
        state = final
        for step in reversed(history):
            state, count = step[state]
            counts.append(count)
        return list(reversed(counts))

    def _explain(self, name, ch, index, g, lane, reachable, upd, trs):
        position, tr_position = min(reachable)
        offered = lane.offered
        seen = upd[position:position + len(offered) + 1]
        return (f"{name} ch {ch} shot {index}: offered {offered} (G {g}), "
                f"next updates {seen}, next truncation records "
                f"{trs[tr_position:tr_position + 4]}; no prefix of at least "
                f"{min(g, len(offered))} events fits")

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

    def expected_frame_count(self):
        """Columns that will be delivered once the checked ones are all in."""
        return len(self.expected)

    def finish(self):
        self.env.bind_pending_seq()
        ends = self.env.record_ends
        for seq, beats in self.received.items():
            if ends.get(seq, REC_END) != REC_END:
                self.error(f"column {seq} delivered, but the range estimator ended it dropped")
            if seq not in self.expected:
                result = self.results.get(seq)
                if result is not None and (result.dropped or result.zoom_dropped):
                    self.error(f"column {seq} was read with drop set but was delivered"
                               + (f" (first marked beat: ch, seg, pair, cycle {result.marked})"
                                  if result.marked else ""))
                elif result is None or not result.zoom_checked:
                    self.error(f"column {seq} delivered but its zoom read was not seen")
        for seq, result in sorted(self.results.items()):
            if result.zoom_checked and result.zoom_dropped and ends.get(seq) == REC_END:
                self.error(f"column {seq}: zoom jobs read with drop, but the range estimator "
                           "sent a kept end record")
        for seq in self.expected:
            if seq not in self.received and not self.missing_allowed:
                self.error(f"column {seq} never delivered")
        for column in self.env.columns:
            if column.serial in self.results and not self.zoom_resolved(column) \
                    and not self.missing_allowed:
                self.error(f"column {column.serial}: zoom pass never read")
        for key in sorted(self.done_jobs):
            self.error(f"column {key[0]}: {key[1]} bank read incomplete at the end of the test")
        self._finish_plans()

    def _finish_plans(self):
        """Every checked coarse pass handed one plan per channel, and no other plan came."""
        for seq in sorted(self.results):
            if seq in self.plans_abandoned:
                continue
            missing = [ch for ch in range(self.env.num_ch) if (seq, ch) not in self.plans_seen]
            if missing:
                self.error(f"column {seq}: no plan at the peak detector for channels {missing}")
        for (seq, ch), seen in sorted(self.plans_seen.items()):
            if seq not in self.results:
                self.error(f"column {seq} ch {ch}: plan at the peak detector at cycle "
                           f"{seen.cycle}, but the column's coarse pass was not checked")
        self.env.log.info("zoom plans: %d compared at the peak detector with %d valid windows, "
                          "%d not predicted, ingress plans compared at %d zoom shots",
                          self.plans_compared, self.windows_compared,
                          len(self.plans_unpredicted), self.plans_read)

    def missing_columns(self):
        return sorted(seq for seq in self.expected if seq not in self.received)

    # =========================================================================
    # Figures
    # =========================================================================

    def kept_per_shot(self, channels, skip_first=0):
        """Mean kept events per coarse shot of the given channels over checked columns."""
        values = []
        for seq in sorted(self.results):
            result = self.results[seq]
            for row in result.kept[skip_first:]:
                values.extend(row[ch] for ch in channels)
        return float(np.mean(values)) if values else float("nan")


def _compare_bins(board, label, seen, want):
    want = np.asarray(want, dtype=np.int64)
    if seen.shape != want.shape or not np.array_equal(seen, want):
        if seen.shape != want.shape:
            board.error(f"{label}: read {seen.shape[0]} bins, model {want.shape[0]}")
            return
        diff = np.nonzero(seen != want)[0][:4]
        pairs = ", ".join(f"bin {b}: read {seen[b]} model {want[b]}" for b in diff)
        board.error(f"{label} differ ({pairs})")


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


def _lane_errors(result):
    """Order and port-contract errors of one shot over every lane and the reference."""
    lanes = list(result.lanes.values()) + [result.ref]
    return sum(lane.order_errors + lane.port_errors for lane in lanes)


def _finalization(lane, count):
    """Truncation-stream bins of a shot that keeps count offered events."""
    offered = lane.offered
    trunc = offered[count] if count < len(offered) else None
    records = [] if trunc is None else [trunc]
    for entry in entries_due(lane.entries, trunc):
        records.append(_entry_bin(entry))
    return records


def _entry_bin(entry):
    """Truncation-memory bin of an entry record: span, gate or zoom window slot."""
    if entry.start_bin >= EV_ZOOM_BASE:
        window = (entry.start_bin - EV_ZOOM_BASE) // WINDOW_BINS
        return TR_ZENTRY_BASE + WINDOW_BINS * window + entry.slot
    if entry.region == REGION_SPAN:
        return TR_SPAN_BASE + entry.slot
    if entry.region == REGION_GATE:
        return TR_GATE_BASE + entry.slot
    raise ValueError(f"entry record of region {entry.region} at bin {entry.start_bin}")


def _plan_text(windows):
    """Windows of a plan as valid starts, '-' for an invalid window."""
    return "[" + ", ".join(str(start) if valid else f"-{start or ''}"
                           for valid, start in windows) + "]"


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


DESCRIBED_BEATS = 8


def _describe_difference(seen, want):
    """Every differing beat by index, the first few decoded on both sides."""
    differing = []
    for index in range(max(len(seen), len(want))):
        a = seen[index] if index < len(seen) else None
        b = want[index] if index < len(want) else None
        if a != b:
            differing.append((index, a, b))
    if not differing:
        return "equal"
    indices = ", ".join(str(index) for index, _, _ in differing)
    details = "; ".join(f"beat {index}: received {None if a is None else _describe(a)}, "
                        f"model {None if b is None else _describe(b)}"
                        for index, a, b in differing[:DESCRIBED_BEATS])
    more = len(differing) - DESCRIBED_BEATS
    tail = f"; {more} more not decoded" if more > 0 else ""
    return f"{len(differing)} beats differ (beats {indices}); {details}{tail}"
