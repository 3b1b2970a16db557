# =============================================================================
# test_scoreboard_model.py : scoreboard self-check on model-built traffic
# =============================================================================

import logging
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for _path in (DV, DV / "common", DV / "top", DV / "model"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

import bk_layout  # noqa: E402
import bk_top_env as top_env  # noqa: E402
from bk_model import ColumnInfo, ColumnModel, Context, Counters, decode_echo  # noqa: E402
from bk_model.config import (CAP, COARSE_BINS, ENTRY_SLOTS, REF_BINS,  # noqa: E402
                             REG_ADMIT, REG_COLUMNS, REG_SHOTS, SHADOW_RESET,
                             pass_min)
from bk_model.xtalk import Canceller  # noqa: E402
from bk_top_fields import (COL_REF_FIELDS, JOB_COARSE, JOB_FIELDS,  # noqa: E402
                           JOB_REF, JOB_ZOOM, SEG_BINS, SEG_GATE_ENTRY,
                           SEG_SPAN_ENTRY, SEG_ZENTRY, SHOT_FIELDS,
                           ZWIN_FIELDS, col_info, plan_array, plan_windows,
                           width)
from bk_top_scoreboard import (REF_LANE, ZOOM_PAIRS, Scoreboard,  # noqa: E402
                               _entry_bin)
from stim import photon_mc as mc  # noqa: E402

NUM_CH      = 8
SHOTS       = pass_min(8)
COLUMNS     = 4
SHOT_GAP    = 120
PERIOD_GAP  = 400
SEED        = 7
FLOODED     = 5
FLOOD_KEPT  = 6
ABORT_SHOTS = 5


# =============================================================================
# Stand-in environment
# =============================================================================

def make_env(num_ch=NUM_CH):
    """TopEnv without a simulator: the period bookkeeping and the scoreboard."""
    env = object.__new__(top_env.TopEnv)
    env.num_ch = num_ch
    env.eng_ch = num_ch // 2
    env.lanes = num_ch + 1
    env.log = logging.getLogger("scoreboard_model")
    env.cycle = 0
    env.sb = Scoreboard(env)
    env.frames = []
    env.frame_end_cycles = []
    env.errors = env.sb.errors
    env._reset_state()
    env.shadow = dict(SHADOW_RESET)
    env.current_regs = dict(SHADOW_RESET)
    env.live = dict(top_env.LIVE_RESET)
    env.commit_pending = False
    env.running = False
    env.watchdog_limit = None
    env.irq_cleared = 0
    env.weights = {}
    return env


def pack(values, fields):
    """Packed struct value from named fields, most significant first."""
    word = 0
    for name, bits in fields:
        word = (word << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return word


def pack_plans(plans):
    """zplan_t [len(plans)-1:0] from one list of (valid, start) windows per channel."""
    word = 0
    for windows in reversed(plans):
        for valid, start in reversed(windows):
            word = (word << width(ZWIN_FIELDS)) | pack({"valid": int(valid), "start": start},
                                                       ZWIN_FIELDS)
    return word


def scene(num_ch=NUM_CH):
    channels = {}
    for ch in range(num_ch):
        targets = [mc.Target(30.0 + 12.5 * ch, photons=2.0)]
        if ch % 2:
            targets.append(mc.Target(150.0 + 3.0 * ch, photons=1.5))
        ambient = 20.0 if ch == FLOODED else 1.0
        channels[ch] = mc.Channel(ambient_mcps=ambient, targets=targets)
    return mc.Scene(channels=channels)


# =============================================================================
# Synthetic monitor traffic from an independent run of the model
# =============================================================================

class Driver:
    """Fires periods into the environment and feeds the taps the model's results."""

    def __init__(self, env, columns=COLUMNS, shots=SHOTS, corrupt=None, cal=None):
        self.env = env
        self.cal = cal or {}
        self.weights_before = {}
        self.num_ch = env.num_ch
        self.columns = columns
        self.corrupt = corrupt or {}
        self.photons = mc.PhotonMC(scene(env.num_ch), SEED)
        self.regs = dict(SHADOW_RESET)
        self.regs.update({REG_SHOTS: (shots << 16) | shots, REG_COLUMNS: columns,
                          REG_ADMIT: (1 << 8) | 4})
        env.current_regs = dict(self.regs)
        env.shadow = dict(self.regs)
        env.runs.append(top_env.Run(serial=0, enable_cycle=0, dither=False, seed=1))
        env.running = True
        self.cycle = 100
        self.shot_index = 0
        self.ports = {}
        self.counters = {lane: Counters() for lane in list(range(32)) + [REF_LANE]}
        self.canceller = Canceller(num_ch=env.num_ch)
        self.truth = {}
        self.records = {}

    def run(self, started, abort=None):
        """Columns 0 to started - 1, then the zoom-only periods of a stop.

        A period without a pass (the second one when only one column was
        started) is skipped, as the sequencer does. With abort, the run ends
        after ABORT_SHOTS shots of that period, both of its columns dropped.
        """
        late = self.corrupt.get("late_coarse")
        for period in range(started + 2):
            coarse = period if period < started else None
            zoom = period - 2 if period >= 2 else None
            self.period(period, coarse, zoom, period == abort)
            if period == abort or (late and period == late[0]):
                self.env.runs[-1].aborted = True
                break
        self.env.running = False

    def period(self, index, coarse, zoom, dropped=False):
        env = self.env
        self.dropped = dropped
        if coarse is None and zoom is None:
            return
        bank = (coarse if coarse is not None else zoom) & 1
        env.cycle = self.cycle
        env.strobes.append((self.cycle, dict(self.regs)))
        self.cycle += 2
        if coarse is not None:
            self.truth[coarse] = ColumnModel(
                Context.from_registers(self.regs, self.num_ch),
                info=ColumnInfo(addr=self.address(coarse), seq=coarse,
                                overrun=self.corrupt.get("overrun") == coarse),
                ports=self.ports, counters=self.counters)
        kinds = []
        shots = Context.from_registers(self.regs, self.num_ch).shots_coarse
        for _ in range(shots):
            if coarse is not None:
                kinds.append(False)
            if zoom is not None:
                kinds.append(True)
        if dropped:
            kinds = kinds[:ABORT_SHOTS]
        for position, is_zoom in enumerate(kinds):
            serial = zoom if is_zoom else coarse
            self.fire(serial, is_zoom, position == 0, bank)
        self.cycle += PERIOD_GAP

        # column-done strobe
        def ref(serial, overrun=0):
            if serial is None:
                return {"valid": 0, "addr": 0, "seq": 0, "ctx": 0, "drop": 0, "overrun": 0}
            return {"valid": 1, "addr": self.address(serial), "seq": serial, "ctx": 0,
                    "drop": int(dropped), "overrun": overrun}
        env.cycle = self.cycle
        env._on_col_done({"bank": bank, "coarse": ref(coarse),
                          "zoom": ref(zoom, self.overrun(zoom))})

        # DSP work: reference job, zoom jobs, coarse jobs
        if index in self.cal:
            env.cal_writes.append((self.cycle - 1, self.cal[index]))
            self.canceller.calibrate(self.cal[index])
        if coarse is not None:
            model = self.truth[coarse]
            self.weights_before[coarse] = self.canceller.weights.copy()
            model.cancel(self.canceller, drop=dropped)
            model.zoom_plan()
            ref_counts = model.hist.ref
            for pair in range(REF_BINS // 2):
                self.beat(JOB_REF, 0, coarse, bank, 0, pair,
                          ref_counts[2 * pair:2 * pair + 2], (0, 0), pair == REF_BINS // 2 - 1)
        if zoom is not None:
            model = self.truth[zoom]
            for ch in range(self.num_ch):
                per_last = coarse is None and ch == self.num_ch - 1
                events = model.hist.zoom_events[ch].copy()
                if self.corrupt.get("zoom_bin") == (zoom, ch):
                    events[40] += 1
                for pair in range(ZOOM_PAIRS):
                    low = slice(2 * pair, 2 * pair + 2)
                    self.beat(JOB_ZOOM, ch, zoom, bank, SEG_ZENTRY, pair, (0, 0),
                              model.hist.zoom_entries[ch][low], False, per_last)
                for pair in range(ZOOM_PAIRS):
                    low = slice(2 * pair, 2 * pair + 2)
                    self.beat(JOB_ZOOM, ch, zoom, bank, SEG_BINS, pair, events[low],
                              model.hist.zoom_trunc[ch][low], pair == ZOOM_PAIRS - 1,
                              per_last)
        if coarse is not None:
            model = self.truth[coarse]
            for ch in range(self.num_ch):
                segments = ((SEG_SPAN_ENTRY, None, model.hist.span[ch]),
                            (SEG_GATE_ENTRY, None, model.hist.gate[ch]),
                            (SEG_BINS, model.hist.events[ch], model.hist.trunc[ch]))
                for seg, events, trunc in segments:
                    pairs = (COARSE_BINS if seg == SEG_BINS else ENTRY_SLOTS) // 2
                    for pair in range(pairs):
                        low = slice(2 * pair, 2 * pair + 2)
                        hist = (0, 0) if events is None else events[low]
                        self.beat(JOB_COARSE, ch, coarse, bank, seg, pair, hist, trunc[low],
                                  seg == SEG_BINS and pair == pairs - 1,
                                  ch == self.num_ch - 1)
                self.plan(coarse, ch, bank)

        # records of the zoom column
        if zoom is not None and not dropped:
            beats = list(self.truth[zoom].beats())
            self.records[zoom] = list(beats)
            if self.corrupt.get("record") == zoom and len(beats) > 1:
                beats[1] ^= 1 << 20
            if self.corrupt.get("swap") == zoom and len(beats) > 2:
                beats[1], beats[2] = beats[2], beats[1]
            env.frames.append(beats)
            env.sb.on_frame(beats)
        self.cycle += PERIOD_GAP

    def address(self, serial):
        """Column address that the stand-in design gives a column."""
        address = serial % self.columns
        return address + 1 if self.corrupt.get("column") == serial else address

    def overrun(self, serial):
        """Overrun flag that the stand-in design gives a column's zoom pass."""
        return int(serial is not None and self.corrupt.get("overrun") == serial)

    def plan(self, serial, ch, bank):
        """Job end item of a coarse job at the peak detector, with the plan it wrote."""
        if self.corrupt.get("no_plan") == (serial, ch):
            return
        late = self.corrupt.get("late_coarse")
        drop = self.dropped or (late is not None and serial == late[0] and ch > late[1])
        windows = [(False, 0)] * 3 if drop else list(self.truth[serial].zoom_plan().windows[ch])
        if self.corrupt.get("plan") == (serial, ch):
            valid, start = windows[0]
            windows[0] = (valid, start + 1)
        job = {"kind": JOB_COARSE, "ch": ch, "bank": bank, "col_addr": self.address(serial),
               "col_seq": serial, "drop": int(drop)}
        self.env.cycle = self.cycle
        self.env.sb.on_plan(job, windows, self.cycle)
        if self.corrupt.get("extra_plan") == (serial, ch):
            self.env.sb.on_plan(dict(job, col_seq=serial + 40), windows, self.cycle)

    def fire(self, serial, is_zoom, first, bank):
        env = self.env
        env.cycle = self.cycle
        stamps = self.photons.shot(self.num_ch)
        lanes = {lane: [(mc.arrival_offset(ts), ts) for ts in values]
                 for lane, values in stamps.items()}
        column = serial % self.columns
        if is_zoom and self.corrupt.get("port_column") == serial:
            column = (column + 1) % self.columns
        shot = top_env.Shot(index=self.shot_index, trig_cycle=self.cycle,
                            column=column, lanes=lanes, carry={})
        env.shots.append(shot)
        env.runs[-1].triggers.append((self.cycle, shot.column))
        env.seq_shots.append({"live": 1, "zoom": int(is_zoom), "parity": self.shot_index & 1,
                              "bank": bank, "ctx": 0, "first": int(first)})
        if is_zoom:
            plans = [list(windows) for windows in self.truth[serial].zoom_plan().windows]
            read = self.corrupt.get("read_plan")
            if read is not None and read[0] == serial and self.shot_index % 4 == 3:
                plans[read[1]][2] = (True, 5600)
            env.seq_shots[-1]["plans"] = pack_plans(plans[:self.num_ch])
        env._bind_seq(shot, env.seq_shots[-1])
        self.shot_index += 1

        # the model's outcome: the flooded channel truncated, the others kept up to the cap
        events = {lane: [(self.cycle + offset, ts) for offset, ts in values]
                  for lane, values in lanes.items()}
        channel_events = {ch: events.get(ch, []) for ch in range(self.num_ch)}
        keep = {ch: FLOOD_KEPT if ch == FLOODED else CAP for ch in range(self.num_ch)}
        model = self.truth[serial]
        call = model.add_zoom_shot if is_zoom else model.add_shot
        result = call(channel_events, events.get(self.num_ch, []), observed=keep)
        assert not result.errors, result.errors

        # offer, update and truncation taps
        for ch in range(self.num_ch):
            lane = result.lanes[ch]
            outcome = result.outcomes[ch]
            engine, local = divmod(ch, env.eng_ch)
            for bin_ in lane.offered:
                env.sb.on_offer(ch, {"bin": bin_, "parity": self.shot_index & 1, "bank": bank})
            for bin_ in outcome.kept:
                env.sb.on_upd(engine, {"bank": bank, "ch": local, "bin": bin_})
            trunc = [] if outcome.trunc_bin is None else [outcome.trunc_bin]
            for bin_ in trunc + [_entry_bin(entry) for entry in outcome.entries_written]:
                env.sb.on_tr(engine, {"bank": bank, "ch": local, "bin": bin_})
        self.cycle += SHOT_GAP

    def beat(self, kind, ch, serial, bank, seg, pair, hist, trunc, last, per_last=False):
        model = self.truth[serial]
        no_ref = model.zoom_no_ref() if kind == JOB_ZOOM else model.no_ref()
        if kind == JOB_ZOOM and self.corrupt.get("no_ref") == serial:
            no_ref = not no_ref
        job = {"kind": kind, "ch": ch, "bank": bank, "col_addr": self.address(serial),
               "col_seq": serial, "no_ref": int(no_ref), "col_first": int(ch == 0),
               "overrun": self.overrun(serial) if kind == JOB_ZOOM else 0,
               "col_last": int(ch == self.num_ch - 1), "per_last": int(per_last),
               "drop": int(self.dropped)}
        late = self.corrupt.get("late_drop")
        if late and kind == JOB_ZOOM and (serial, ch, seg) == (late[0], late[1], SEG_BINS) \
                and pair >= late[2]:
            if pair == late[2] and late[3]:
                self.env.abort_cycles.append(self.cycle - 1)
            job["drop"] = 1

        # an abort during the coarse jobs, after the column-done strobe
        late = self.corrupt.get("late_coarse")
        if late and kind == JOB_COARSE and serial == late[0] \
                and (ch, seg == SEG_BINS and pair >= late[2]) >= (late[1], True):
            if (ch, seg, pair) == (late[1], SEG_BINS, late[2]):
                self.env.abort_cycles.append(self.cycle - 1)
            job["drop"] = 1
        self.env.cycle = self.cycle
        self.env.sb.on_beat({"job": pack(job, JOB_FIELDS), "seg": seg, "pair": pair,
                             "hist0": int(hist[0]), "hist1": int(hist[1]),
                             "trunc0": int(trunc[0]), "trunc1": int(trunc[1]),
                             "last": int(last)}, self.cycle)
        self.cycle += 1


def run_board(started=COLUMNS, corrupt=None, abort=None, cal=None):
    env = make_env()
    driver = Driver(env, corrupt=corrupt, cal=cal)
    driver.run(started, abort)
    return env, driver


# =============================================================================
# Tests
# =============================================================================

def test_tap_layouts_match_shared():
    """The monitor field lists agree with the shared package layouts."""
    assert JOB_FIELDS == bk_layout.JOB and width(JOB_FIELDS) == bk_layout.JOB_W
    assert SHOT_FIELDS == bk_layout.SHOT
    assert COL_REF_FIELDS == bk_layout.COL_REF
    coarse = {"valid": 1, "addr": 37, "seq": 0xBEEF, "ctx": 2, "drop": 0, "overrun": 1}
    zoom = {"valid": 1, "addr": 35, "seq": 0xBEED, "ctx": 1, "drop": 1, "overrun": 0}
    info = col_info(bk_layout.col_info_word(1, coarse, zoom))
    assert info == {"bank": 1, "coarse": coarse, "zoom": zoom}


def test_plan_layout():
    """Plan words decode window 0 from the low bits, channel 0 first."""
    assert ZWIN_FIELDS == bk_layout.ZWIN
    plans = [[(True, 100), (True, 140), (False, 0)], [(False, 0)] * 3,
             [(True, 5600), (False, 0), (False, 0)]]
    word = pack_plans(plans)
    assert plan_array(word, 3) == plans
    assert plan_windows(word & ((1 << 42) - 1)) == plans[0]
    assert word & ((1 << 14) - 1) == (1 << 13) | 100


def test_clean_run_passes():
    """Four columns and the zoom-only drain of a stop: no error, every column compared."""
    env, driver = run_board()
    board = env.sb
    board.finish()
    assert board.errors == []
    assert board.plans_compared == COLUMNS * NUM_CH and board.plans_unpredicted == []
    assert any(valid for seen in board.plans_seen.values() for valid, _ in seen.windows)
    assert sorted(board.expected) == list(range(COLUMNS))
    assert sorted(board.compared) == list(range(COLUMNS))
    assert all(board.results[seq].zoom_checked for seq in range(COLUMNS))
    assert env.sequence_errors() == []

    # records carry zoom echoes and the coarse-only ones of the plan
    echoes = [decode_echo(beat) for beats in driver.records.values() for beat in beats[1:]]
    assert any(not echo.coarse_only for echo in echoes)
    assert {echo.channel for echo in echoes} >= set(range(NUM_CH)) - {FLOODED}

    # the flooded channel truncates in every coarse shot
    assert all(model.hist.trunc[FLOODED].sum() == SHOTS for model in driver.truth.values())

    # counters of the two model runs agree
    counters = board.final_counters()
    for lane in list(range(NUM_CH)) + [REF_LANE]:
        assert counters[lane] == driver.counters[lane].saturated(), lane


def test_zoom_only_stop_first_columns():
    """A stop after one column: its zoom pass runs in two zoom-only periods."""
    env, _ = run_board(started=1)
    env.sb.finish()
    assert env.sb.errors == []
    assert sorted(env.sb.compared) == [0]
    assert env.sequence_errors() == []


def test_abort_drops_columns():
    """An abort in period 3: column 0 delivered, 1 and 3 read dropped, 2 never zoomed."""
    env, driver = run_board(abort=3)
    board = env.sb
    board.finish()
    assert board.errors == []
    assert sorted(board.expected) == [0] and sorted(board.compared) == [0]
    assert board.results[1].zoom_checked and board.results[1].expected is None
    assert board.results[3].dropped
    assert 2 in board.results and not board.results[2].zoom_checked
    assert all(board.plans_seen[(3, ch)].drop for ch in range(NUM_CH))
    assert board.plans_compared == COLUMNS * NUM_CH
    assert sorted(driver.records) == [0]
    assert env.sequence_errors() == []


@pytest.mark.parametrize("pending", [False, True])
def test_abort_in_coarse_jobs_canceller(pending):
    """An abort during column 2's coarse jobs, after its column-done strobe kept it.

    Its reference job is clean, so a pending command is taken (weights
    cleared, calibration running), and its last coarse beat is marked, so
    the column adapts nothing and counts for no calibration.
    """
    cal = {0: 2, 2: 3} if pending else {0: 2}
    env, driver = run_board(corrupt={"late_coarse": (2, 3, 100)}, cal=cal)
    board = env.sb
    board.finish()
    assert board.errors == []
    assert 2 in board.results and not board.results[2].dropped
    assert [(seq, ch) for seq, ch, _ in board.plans_unpredicted] == [(2, 3)]
    result = board.results[2].xtalk
    assert result.dropped and result.adapting == [] and result.cal_start == pending
    canceller = board.canceller
    assert canceller.calibrated and canceller.cal_done_count == 1
    assert canceller.cal_pending is None and canceller.calibrating == pending
    if pending:
        assert canceller.cal_left == 3 and not canceller.weights.any()
    else:
        learned = driver.weights_before[2]
        assert learned.any() and (canceller.weights == learned).all()
        assert (driver.canceller.weights != learned).any()


@pytest.mark.parametrize("corrupt, text", [
    ({"zoom_bin": (1, 3)}, "column 1 ch 3: zoom events differ"),
    ({"record": 2}, "column 2:"),
    ({"no_ref": 3}, "column 3 ch 0: zoom job no_ref"),
    ({"swap": 2}, "2 beats differ (beats 1, 2)"),
    ({"late_drop": (2, 5, 20, True)}, "column 2 was read with drop set but was delivered"),
    ({"late_drop": (2, 5, 20, False)}, "carries drop from seg 2 pair 20"),
    ({"plan": (1, 2)}, "column 1 ch 2: plan at the peak detector"),
    ({"plan": (0, FLOODED)}, f"column 0 ch {FLOODED}: plan at the peak detector"),
    ({"no_plan": (2, 6)}, "column 2: no plan at the peak detector for channels [6]"),
    ({"extra_plan": (1, 0)}, "column 41 ch 0: plan at the peak detector at cycle"),
    ({"read_plan": (2, 4)}, "of column 2 ch 4: ingress reads plan"),
    ({"column": 2}, "column 2: column-done strobe names zoom column address 3, model 2"),
    ({"column": 2}, "beat 0: received Header(column=3, count="),
    ({"column": 1}, "column 1 ch 0: coarse job col_addr 2, expected 1"),
    ({"overrun": 3}, "column 3: column-done strobe has zoom overrun 1, model 0"),
    ({"overrun": 3}, "column 3 ch 0: zoom job overrun 1, expected 0"),
    ({"overrun": 3}, "sequence=3, overrun=True"),
])
def test_fault_is_reported(corrupt, text):
    env, _ = run_board(corrupt=corrupt)
    env.sb.finish()
    assert any(text in error for error in env.sb.errors), env.sb.errors[:4]


def test_zoom_address_at_port_is_reported():
    """Zoom shots of column 2 on another o_column than the model's address."""
    env, _ = run_board(corrupt={"port_column": 2})
    env.sb.finish()
    assert env.sb.errors == []
    errors = env.sequence_errors()
    assert any("of column 2 fire another address than the model's 2" in error
               for error in errors), errors


def retime(env, late=None, delay=0):
    """Triggers 112 cycles apart, as without holds or dither, and one period late."""
    cycle = PERIOD_GAP
    for shot in env.shots:
        if late is not None and shot is late.shots[0]:
            cycle += delay
        shot.trig_cycle = cycle
        cycle += top_env.SHOT_CYCLES
    env.runs[-1].triggers = [(shot.trig_cycle, shot.column) for shot in env.shots]


def test_port_timing_of_held_boundary():
    """A period whose first trigger is late with the rate limit free is a held boundary."""
    env, _ = run_board()
    retime(env)
    timing = top_env.boundary_timing(env)
    assert timing["errors"] == [] and timing["checked"] == COLUMNS - 2
    retime(env, env.periods[3], 40)
    errors = top_env.boundary_timing(env)["errors"]
    assert len(errors) == 1 and errors[0].startswith("period 3: first trigger"), errors


def test_rate_free():
    """Interval and bucket bound of the rate limit that the port timing check uses."""
    interval, depth, refill = (top_env.RATE_MIN_INTERVAL, top_env.RATE_BUCKET_DEPTH,
                               top_env.RATE_REFILL_CYC)
    assert top_env.rate_free([], 0)
    assert not top_env.rate_free([1000], 1000 + interval - 1)
    assert top_env.rate_free([1000], 1000 + interval)
    steady = [interval * index for index in range(4 * depth)]
    assert top_env.rate_free(steady, interval * len(steady))
    drained = [interval * index for index in range(10 * depth)]
    assert not top_env.rate_free(drained, interval * len(drained))
    assert top_env.rate_free(drained, drained[-1] + 20 * refill)
