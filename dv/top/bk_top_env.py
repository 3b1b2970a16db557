# =============================================================================
# bk_top_env.py : sensor-die testbench environment
# =============================================================================

import os
import random
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbHost
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from bk_model import Context, boundary_may_hold, next_address
from bk_model.config import (CTRL_ABORT, CTRL_CAL, CTRL_COMMIT, CTRL_ENABLE,
                             CTRL_STOP, IRQ_CAL_DONE, IRQ_OVERRUN, IRQ_PORT_ERR,
                             REG_CNT_ACCEPT, REG_CNT_CLEAR, REG_CNT_NOTKEPT,
                             REG_CNT_OFFERED, REG_CNT_ORDER, REG_CNT_PORT,
                             REG_CNT_SEL, REG_CNT_TRUNC, REG_COL_DONE,
                             REG_COL_DROPS, REG_CTRL, REG_DITHER, REG_IRQ_RAW,
                             REG_LASER_IDLE, REG_OVERRUNS, REG_REC_ERRS,
                             REG_STATUS, REG_XT_CAL, REG_XT_WDATA, REG_XT_WSEL,
                             SHADOW_RESET, commit_accepted)
from bk_top_fields import (HUPD_FIELDS, JOB_FIELDS, OFFER_FIELDS, RD_BEAT_FIELDS,
                           REC_END, REC_END_DROP, REC_START, SHOT_FIELDS,
                           col_info, plan_windows, unpack, width)
from bk_top_scoreboard import Scoreboard
from bk_verdict import TargetMiss
from stim.photon_mc import arrival_offset

PLAY_DEPTH  = 32
ENTRY_W     = 32
SEQ_INIT    = 0
SEQ_IDLE    = 1
SEQ_RUN     = 2                 # running, stopping or aborting
REF_LANE    = 32
TAPS        = 16

# live read-write registers the environment follows
LIVE_RESET = {REG_DITHER: 0x00010000, REG_XT_CAL: 16, REG_CNT_SEL: 0}

# monitor log of the harness and its rare-tap word
LOG_DEPTH   = 64
LOG_PTR_MASK = 0xFFFF
EV_RESET, EV_STROBE, EV_APB_WRITE, EV_TRIGGER, EV_SEQ_SHOT, EV_COL_DONE, EV_RECORD, \
    EV_AXIS_LAST, EV_PLAN = (1 << bit for bit in range(9))
PLAN_TAPS   = ("mon_plan_job", "mon_plan", "mon_zoom_plans")
OFFER_W     = width(OFFER_FIELDS)
HUPD_W      = width(HUPD_FIELDS)
BEAT_W      = width(RD_BEAT_FIELDS)

# shot timing and the per-column rate limit (synthesis defaults)
SHOT_CYCLES       = 112
RATE_MIN_INTERVAL = 224
RATE_BUCKET_DEPTH = 64
RATE_REFILL_CYC   = 256
DSP_MARGIN        = 20000       # DSP work of the last period at 32 channels
MAC_LANES         = 32          # both harnesses keep the top level's default

# STATUS fields
STATUS_STATE      = 0x7
STATUS_IN_USE     = 8
STATUS_CURRENT    = 12
STATUS_CLEAR_DONE = 16
STATUS_CALIBRATED = 17
STATUS_CAL_BUSY   = 18

# context slots and the initial clear
NUM_CTX      = 4
CLEAR_CYCLES = 512              # per channel of an engine

# Adaptation batch at R = 32 and 32 MAC lanes, from the column end, and an
# allowance for the stream from the bank reader to the canceller. The batch
# holds the slot of its column, and the time it ends is given only as a
# bound, so an idle commit inside the bound is not predicted.
BATCH_CYCLES = {8: 840, 32: 1050}
BATCH_STREAM = 256

# Cycles from a shot's last event to PORT_ERR in IRQ_RAW, with margin. A
# W1C of the bit closer than this to a shot with errors leaves it unknown.
PORT_ERR_LATENCY = 32

# counter registers in the order of the model's Counters fields
COUNTER_REGS = (("offered", REG_CNT_OFFERED), ("accepted", REG_CNT_ACCEPT),
                ("trunc", REG_CNT_TRUNC), ("notkept", REG_CNT_NOTKEPT),
                ("order", REG_CNT_ORDER), ("port", REG_CNT_PORT))


# =============================================================================
# Records kept per shot and column
# =============================================================================

@dataclass
class Shot:
    """One fired shot: trigger cycle and what the player drove for it."""
    index:      int
    trig_cycle: int
    column:     int
    lanes:      dict                       # lane -> [(offset, ts)]
    carry:      dict                       # lane -> ts driven at the next trigger
    carry_cycle: int | None = None
    seq:        dict | None = None         # sequencer shot fields
    period:     object = None

    @property
    def zoom(self):
        return bool(self.seq and self.seq["zoom"])


@dataclass
class Period:
    """One column period: the coarse pass of one column and the zoom pass of another."""
    serial:       int
    run:          int
    index:        int                      # period number within its run
    strobe_cycle: int | None
    regs:         dict
    shots:        list = field(default_factory=list)
    column:       object = None            # Column of the coarse pass, if any
    info:         dict | None = None       # column-done fields at the period's end
    done_cycle:   int | None = None
    settled:      bool = False             # run through the models by the scoreboard
    slot:         int | None = None        # current context slot after its strobe
    slots_seen:   set = field(default_factory=set)


@dataclass
class Column:
    """One column since reset, in start order, holding its coarse shots."""
    serial:       int
    strobe_cycle: int | None
    regs:         dict
    shots:        list = field(default_factory=list)
    info:         dict | None = None
    done_cycle:   int | None = None
    period:       Period | None = None
    slot:         int | None = None        # context slot predicted at the bind
    addr:         int | None = None        # column address predicted at the bind


@dataclass
class Run:
    """Triggers between an enable and the sequencer's return to idle."""
    serial:     int
    enable_cycle: int
    dither:     bool
    seed:       int
    triggers:   list = field(default_factory=list)     # (cycle, column)
    aborted:    bool = False


@dataclass
class ShotStim:
    """Stimulus of one shot: stamps per lane and stamps for the next trigger cycle."""
    lanes: dict = field(default_factory=dict)   # lane -> [ts]
    carry: dict = field(default_factory=dict)   # lane -> ts


class TopEnv:
    """Clock, reset, bus agents, event player, monitors and scoreboard."""

    def __init__(self, dut, seed=1, backpressure=0.3):
        self.dut = dut
        self.num_ch = int(os.environ.get("BK_NUM_CH", "32"))
        self.eng_ch = self.num_ch // 2
        self.lanes = self.num_ch + 1
        self.rng = random.Random(seed)
        self.log = dut._log

        self.apb = ApbHost(Apb4Bus.from_prefix(dut, "apb"), dut.apb_clk)
        self.apb.log.setLevel("WARNING")
        self.axis = AxiStreamSink(AxiStreamBus.from_prefix(dut, "axis"), dut.axis_clk,
                                  dut.rst_n, reset_active_level=False)
        self.axis.log.setLevel("WARNING")
        self.set_backpressure(backpressure)

        self.h = {name: getattr(dut, name) for name in (
            "mon_axis_last",
            "rst_n", "laser_trig", "column", "mon_active", "mon_seq_shot_start",
            "mon_seq_shot", "mon_col_done", "mon_col_info", "mon_col_boundary",
            "mon_ing_shot_start", "mon_offer_valid", "mon_offer", "mon_upd_valid",
            "mon_upd", "mon_tr_valid", "mon_tr", "mon_rd_fire", "mon_rd_beat",
            "mon_rec_valid", "mon_rec_kind", "mon_rec_data",
            "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
            "apb_pstrb", "stim_events", "stim_count", "force_valid", "force_time",
            "reset_request", "cycle_count_r", "apb_clk_request") + PLAN_TAPS}
        self._log_setup()

        self.cycle = 0
        self.source = None
        self.sb = Scoreboard(self)
        self.frames = []
        self.frame_end_cycles = []     # cycle of every tlast transfer, in frame order
        self.errors = self.sb.errors
        self.misses = []
        self._reset_state()
        self.shadow = dict(SHADOW_RESET)
        self.current_regs = dict(SHADOW_RESET)
        self.live = dict(LIVE_RESET)
        self.commit_pending = False
        self.running = False
        self.watchdog_limit = None
        self.runs = []
        self.irq_cleared = 0           # interrupt bits a test cleared by W1C
        self.weights = {}

        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._axis_reader())

    # -------------------------------------------------------------------------
    def _reset_state(self):
        self.shots = []
        self.columns = []
        self.periods = []
        self.seq_shots = []
        self.strobes = []
        self.runs = []
        self.cal_writes = []           # (cycle, XT_CAL value)
        self.counter_clears = []       # cycles of CNT_CLEAR writes
        self.irq_clears = []           # (cycle, bits) of IRQ_RAW W1C writes
        self.record_marks = {}         # column sequence -> (first record cycle, end cycle)
        self.record_ends = {}          # column sequence -> kind of its end record
        self.abort_cycles = []         # access phases of CTRL.ABORT writes
        self.record_open = None
        self.commits = []              # (cycle, applied) of every commit taken
        self.commit_from = None        # first cycle the pending commit can be taken
        self.commit_waits = []         # strobes at which the pending commit found no slot
        self.halt_cycle = None         # last stop or abort write
        self.status_busy_cycle = None  # cycle sampled by the last STATUS read that was not idle
        self.slot_log = [(0, 0)]       # (first cycle STATUS shows it, current slot)
        self.seq_state = SEQ_INIT
        self.clear_end = None          # first idle cycle after the initial clear
        self.enable_kept = False
        self.stop_written = False
        self.slot_current = 0
        self.strobe_slots = {}         # strobe index -> current slot after its commit
        self.next_stim = None
        self.write_pending = False
        self.shot_position = 0
        self.sb.reset_stream_state()

    # =========================================================================
    # Agents
    # =========================================================================

    def set_backpressure(self, probability):
        """Random tready low with the given probability per cycle, drawn in the harness."""
        self.dut.bp_hold.value = 0
        self.dut.bp_seed.value = self.rng.randrange(1, 1 << 16)
        self.dut.bp_level.value = max(0, min(255, int(round(probability * 256))))

    def stall(self, on):
        """Hold tready low (on) or return to no backpressure."""
        self.dut.bp_level.value = 0
        self.dut.bp_hold.value = int(bool(on))

    async def write(self, address, data, strobe=-1, error=False):
        self._apb_clock(1)
        try:
            await self.apb.write(address, data, strb=strobe, error_expected=error)
        finally:
            self._apb_clock(-1)
        self.sample()

    async def read(self, address, error=False):
        self._apb_clock(1)
        try:
            value = await self.apb.read(address, error_expected=error)
        finally:
            self._apb_clock(-1)
        self.sample()
        return value if isinstance(value, int) else int.from_bytes(value, "little")

    def _apb_clock(self, change):
        """Run the APB host's clock while any transfer is outstanding."""
        self.apb_users += change
        self.h["apb_clk_request"].value = int(self.apb_users > 0)

    async def write_at(self, cycle, address, data):
        """Write with its access phase in the given monitor cycle."""
        # Drive after the rising edges, as the APB agent does. Driven at the
        # falling edge, the monitor saw the access phase one cycle late.
        h = self.h
        await FallingEdge(self.dut.clk)
        while self.now() < cycle - 2:
            await FallingEdge(self.dut.clk)
        if self.now() != cycle - 2:
            raise RuntimeError(f"cycle {cycle} already passed (now {self.now()})")
        await RisingEdge(self.dut.clk)
        h["apb_psel"].value = 1
        h["apb_penable"].value = 0
        h["apb_pwrite"].value = 1
        h["apb_paddr"].value = address
        h["apb_pwdata"].value = data
        h["apb_pstrb"].value = 0xF
        await RisingEdge(self.dut.clk)
        h["apb_penable"].value = 1
        await RisingEdge(self.dut.clk)
        h["apb_psel"].value = 0
        h["apb_penable"].value = 0
        h["apb_pwrite"].value = 0

    async def clocks(self, count):
        """Wait for count falling clock edges."""
        clk = self.dut.clk
        if count < 1:
            return
        await FallingEdge(clk)
        if count > 1 and self.period_ps is None:
            start = get_sim_time("ps")
            await FallingEdge(clk)
            self.period_ps = round(get_sim_time("ps") - start)
            count -= 1
        if count > 2:
            # one timer to the middle of the cycle before the last edge
            await Timer((count - 2) * self.period_ps + self.period_ps // 2, "ps")
            count = 2
        for _ in range(count - 1):
            await FallingEdge(clk)
        self.cycle = self.now()
        self.drain()
        if self.watchdog_limit is not None and self.cycle > self.watchdog_limit:
            raise AssertionError(f"cycle watchdog expired at cycle {self.cycle}")

    # =========================================================================
    # Reset and control
    # =========================================================================

    async def wait_reset_done(self):
        """Wait for the power-on reset to end."""
        while not self.h["rst_n"].value:
            await RisingEdge(self.dut.clk)

    async def reset(self, cycles=8):
        """Drive a reset of the given length from the next cycle."""
        self.h["reset_request"].value = 1
        await self.clocks(cycles)
        self.h["reset_request"].value = 0
        while not self.h["rst_n"].value:
            await FallingEdge(self.dut.clk)

    async def configure(self, regs):
        """Write shadow registers (address -> value) and commit them."""
        for address, value in regs.items():
            await self.write(address, value)
        await self.write(REG_CTRL, 1 << CTRL_COMMIT)

    async def enable(self, source):
        """Start the sequencer with a shot source (index, position -> ShotStim)."""
        self.source = source
        self._load_next(0, 0)
        self._write_stim()
        await self.write(REG_CTRL, 1 << CTRL_ENABLE)

    async def reenable(self, source=None):
        """Start another run from idle, optionally with a new shot source."""
        if source is not None:
            self.source = source
        self._load_next(len(self.shots), 0)
        self._write_stim()
        await self.write(REG_CTRL, 1 << CTRL_ENABLE)

    async def stop(self):
        await self.write(REG_CTRL, 1 << CTRL_STOP)

    async def calibrate(self, columns):
        """XT_CAL then CTRL.CAL; the canceller takes it at the next reference job."""
        await self.write(REG_XT_CAL, columns)
        await self.write(REG_CTRL, 1 << CTRL_CAL)

    async def clear_counters(self):
        await self.write(REG_CNT_CLEAR, 1)

    async def read_counters(self, lane):
        """The six event counters of a lane (CNT_SEL 32 is the reference lane)."""
        # no idle cycle: the counters of the new lane are sampled in the access phase
        await self.write(REG_CNT_SEL, lane)
        values = {}
        for name, address in COUNTER_REGS:
            values[name] = await self.read(address)
        return values

    async def read_weight(self, ch, tap, limit=64):
        """One canceller weight through XT_WSEL and XT_WDATA, signed."""
        await self.write(REG_XT_WSEL, (tap << 8) | ch)
        for _ in range(limit):
            data = await self.read(REG_XT_WDATA)
            if data >> 31 & 1:
                value = data & 0xFFFF
                return value - 0x10000 if value & 0x8000 else value
        raise AssertionError(f"XT_WDATA fetch of channel {ch} tap {tap} not done "
                             f"after {limit} reads")

    async def read_weights(self, channels=None):
        """Weights of the given channels (all by default) as {ch: [16 taps]}."""
        channels = range(self.num_ch) if channels is None else channels
        result = {}
        for ch in channels:
            result[ch] = [await self.read_weight(ch, tap) for tap in range(TAPS)]
        return result

    async def abort(self):
        if self.runs:
            self.runs[-1].aborted = True
        await self.write(REG_CTRL, 1 << CTRL_ABORT)

    async def wait_idle(self, limit_cycles):
        """Poll STATUS until the sequencer is idle, each read checked against the model."""
        start = self.cycle
        status = None
        while self.cycle - start < limit_cycles:
            status, sampled = await self.read_status()
            self.status_read(sampled, status)
            if status & STATUS_STATE == SEQ_IDLE:
                return status
            await self.clocks(64)
        raise AssertionError(f"sequencer not idle within {limit_cycles} cycles "
                             f"(STATUS {status:#010x})")

    async def read_status(self):
        """STATUS and the cycle it sampled, which is the setup phase of the read."""
        setup = cocotb.start_soon(self._apb_setup_cycle(REG_STATUS))
        value = await self.read(REG_STATUS)
        sampled = await setup
        if sampled is None:
            self.sb.error(f"STATUS read returned at cycle {self.cycle} without a setup phase "
                          "seen on the bus")
            sampled = self.cycle - 1
        return value, sampled

    async def _apb_setup_cycle(self, address, limit=64):
        h = self.h
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if h["apb_psel"].value and not h["apb_penable"].value \
                    and not h["apb_pwrite"].value \
                    and h["apb_paddr"].value.to_unsigned() == address:
                return self.now()
        return None

    async def wait_columns_started(self, count, limit_cycles):
        start = self.cycle
        while len(self.columns) < count:
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"{len(self.columns)} of {count} columns started "
                                     f"within {limit_cycles} cycles")
            await self.clocks(16)

    async def wait_frames(self, count, limit_cycles):
        start = self.cycle
        while len(self.frames) < count:
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"{len(self.frames)} of {count} columns received "
                                     f"within {limit_cycles} cycles")
            await self.clocks(32)

    async def wait_delivered(self, limit_cycles):
        """Wait until both passes of every started column are checked and its records are in."""
        start = self.cycle
        while True:
            checked = all(column.serial in self.sb.results and self.sb.zoom_resolved(column)
                          for column in self.columns)
            if checked and len(self.frames) >= len(self.sb.expected):
                return all(seq in self.sb.received for seq in self.sb.expected)
            if self.cycle - start > limit_cycles:
                return False
            await self.clocks(64)

    def drain_floor(self):
        """Cycles a stop needs at the current shot counts: the running period and two zoom-only ones.

        Every shot of a zoom-only period fires the same column, so the
        per-column rate limit sets its length rather than the shot time.
        """
        ctx = Context.from_registers(self.current_regs, self.num_ch)
        both = (SHOT_CYCLES + 8) * (ctx.shots_coarse + ctx.shots_zoom)
        zoom_only = RATE_MIN_INTERVAL * ctx.shots_zoom
        return max(both, RATE_MIN_INTERVAL * ctx.shots_coarse) + 2 * zoom_only + DSP_MARGIN

    async def run_columns(self, count, limit_cycles, drain_cycles=60000):
        """Run until count columns have started, stop, drain and wait for records."""
        await self.wait_columns_started(count, limit_cycles)
        await self.stop()
        drain_cycles = max(drain_cycles, self.drain_floor())
        if not await self.wait_delivered(drain_cycles):
            unchecked = [c.serial for c in self.columns if c.serial not in self.sb.results
                         or not (self.sb.zoom_resolved(c) or self.sb.missing_allowed)]
            missing = self.sb.missing_columns()
            if not self.sb.missing_allowed or unchecked:
                self.sb.error(f"after stop: columns {unchecked} not read, "
                              f"{missing} not delivered within {drain_cycles} cycles")
        try:
            await self.wait_idle(drain_cycles)
        except AssertionError as failure:
            self.sb.error(str(failure))
        await self.clocks(200)

    async def settle(self, drain_cycles):
        """After a stop: records in, then idle; failures are recorded, not raised."""
        drain_cycles = max(drain_cycles, self.drain_floor())
        if not await self.wait_delivered(drain_cycles):
            self.sb.error(f"columns not delivered within {drain_cycles} cycles after stop")
        try:
            await self.wait_idle(drain_cycles)
        except AssertionError as failure:
            self.sb.error(str(failure))

    def watchdog(self, limit_cycles):
        """Fail the test when the cycle count passes the limit."""
        self.watchdog_limit = self.cycle + limit_cycles

    # =========================================================================
    # Event player
    # =========================================================================

    def _load_next(self, index, position):
        stim = self.source(index, position) if self.source else ShotStim()
        lanes = {}
        carry_in = self.shots[-1].carry if self.shots else {}
        for lane, ts in carry_in.items():
            lanes.setdefault(lane, []).append((0, ts))
        for lane, stamps in stim.lanes.items():
            for ts in stamps:
                lanes.setdefault(lane, []).append((arrival_offset(ts), ts))
        self.next_stim = (index, stim, lanes)

    def _write_stim(self):
        _, _, lanes = self.next_stim
        events = 0
        counts = 0
        for lane, entries in lanes.items():
            if len(entries) > PLAY_DEPTH:
                raise ValueError(f"lane {lane}: {len(entries)} events exceed the player depth")
            counts |= len(entries) << (6 * lane)
            for slot, (offset, ts) in enumerate(entries):
                events |= ((offset << 16) | ts) << (ENTRY_W * (lane * PLAY_DEPTH + slot))
        self.h["stim_events"].value = events
        self.h["stim_count"].value = counts

    def _on_trigger(self):
        index, stim, _ = self.next_stim
        own = {}
        for lane, stamps in stim.lanes.items():
            own[lane] = [(arrival_offset(ts), ts) for ts in stamps]
        if self.shots:
            self.shots[-1].carry_cycle = self.cycle
        shot = Shot(index=index, trig_cycle=self.cycle,
                    column=self.h["column"].value.to_unsigned(), lanes=own,
                    carry=dict(stim.carry))
        self.shots.append(shot)
        if self.runs:
            self.runs[-1].triggers.append((self.cycle, shot.column))
        else:
            self.sb.error(f"trigger at cycle {self.cycle} without an enable")
        if len(self.seq_shots) >= len(self.shots):
            self._bind_seq(shot, self.seq_shots[len(self.shots) - 1])
        self.write_pending = True

    # =========================================================================
    # Monitors
    # =========================================================================

    def now(self):
        """Cycle number of the current clock period, or of the logged cycle being handled."""
        if self.log_cycle is not None:
            return self.log_cycle
        return self.h["cycle_count_r"].value.to_unsigned()

    def _log_setup(self):
        """Handles of the monitor log, the log's read pointer and the agents' clocks."""
        h = self.h
        for name in ("mon_events", "mon_log_wr_r", "mon_log_rd", "mon_log_lost_r"):
            h[name] = getattr(self.dut, name)
        self.log_entries = [self.dut.mon_log[index] for index in range(LOG_DEPTH)]
        self.log_read = 0
        self.log_lost = False
        self.log_cycle = None
        self.period_ps = None
        self.apb_users = 0
        self.sampled_cycle = None
        self.monitor_busy = True
        self.was_reset = True
        self.offer_mask = (1 << OFFER_W * self.num_ch) - 1

    async def _monitor(self):
        # Python wakes only for a rare tap or a nearly full log, since Python
        # per cycle costs more than the model.
        h = self.h
        clk = self.dut.clk
        while True:
            if not self.monitor_busy and not self.write_pending and not h["mon_active"].value:
                await RisingEdge(h["mon_active"])
            await FallingEdge(clk)
            self.sample()

    def sample(self):
        """Handle the taps of the current cycle, once, at its falling edge.

        The APB host runs on its own clock and can resume before the monitor
        at the edge that ends a transfer, so read and write call this too,
        and a test sees the transfer's cycle handled when they return.
        """
        h = self.h
        cycle = self.now()
        if cycle == self.sampled_cycle:
            return
        self.sampled_cycle = cycle
        self.cycle = cycle
        self.drain()
        events = h["mon_events"].value.to_unsigned()
        self.monitor_busy = bool(events)
        if self.watchdog_limit is not None and self.cycle > self.watchdog_limit:
            self.watchdog_limit = None
            self.sb.error(f"cycle watchdog expired at cycle {self.cycle}")
            raise AssertionError(f"cycle watchdog expired at cycle {self.cycle}")

        if events & EV_RESET:
            if not self.was_reset:
                self._on_reset()
            self.was_reset = True
            return
        if self.was_reset:
            self.clear_end = cycle + CLEAR_CYCLES * self.eng_ch + 1
        self.was_reset = False
        self.advance_clear()

        if self.write_pending:
            self.write_pending = False
            position = self._predict_position()
            self._load_next(len(self.shots), position)
            self._write_stim()

        if not events:
            return

        # boundary strobe comes before a write in the same cycle
        if events & EV_STROBE:
            self._on_strobe()
        if events & EV_APB_WRITE:
            self._on_apb_write(h["apb_paddr"].value.to_unsigned(),
                               h["apb_pwdata"].value.to_unsigned(),
                               h["apb_pstrb"].value.to_unsigned())
        if events & EV_TRIGGER:
            self._on_trigger()
        if events & EV_SEQ_SHOT:
            fields = unpack(h["mon_seq_shot"].value.to_unsigned(), SHOT_FIELDS)
            if fields["live"] and fields["zoom"]:
                fields["plans"] = h["mon_zoom_plans"].value.to_unsigned()
            self._on_seq_shot(fields)
        if events & EV_COL_DONE:
            self._on_col_done(col_info(h["mon_col_info"].value.to_unsigned()))
        if events & EV_RECORD:
            self._on_record(h["mon_rec_kind"].value.to_unsigned(),
                            h["mon_rec_data"].value.to_unsigned())
        if events & EV_AXIS_LAST:
            self.frame_end_cycles.append(self.cycle)
        if events & EV_PLAN:
            self.sb.on_plan(unpack(h["mon_plan_job"].value.to_unsigned(), JOB_FIELDS),
                            plan_windows(h["mon_plan"].value.to_unsigned()), self.cycle)

    def drain(self):
        """Hand every logged cycle to the scoreboard, oldest first.

        The log holds the cycles before the current one, and the rare taps of
        each of them were handled in their own cycle, so the scoreboard sees
        every tap in the order of a per-cycle monitor.
        """
        h = self.h
        written = h["mon_log_wr_r"].value.to_unsigned()
        count = (written - self.log_read) & LOG_PTR_MASK
        if not count:
            return
        if not self.log_lost and h["mon_log_lost_r"].value:
            self.log_lost = True
            self.sb.error(f"monitor log overflowed before cycle {self.cycle}")
        now = self.cycle
        try:
            for pointer in range(self.log_read, self.log_read + count):
                self._on_log(self.log_entries[pointer % LOG_DEPTH].value.to_unsigned())
        finally:
            self.cycle = now
            self.log_cycle = None
        self.log_read = written
        h["mon_log_rd"].value = written

    def _on_log(self, value):
        """One logged cycle: offers, updates, truncations and the bank read beat."""
        sb = self.sb
        self.cycle = self.log_cycle = value & 0xFFFFFFFF
        value >>= 32
        fire = value & 1
        value >>= 1
        beat = value & ((1 << BEAT_W) - 1)
        value >>= BEAT_W
        upd_valid = value & 3
        value >>= 2
        upds = value & ((1 << 2 * HUPD_W) - 1)
        value >>= 2 * HUPD_W
        tr_valid = value & 3
        value >>= 2
        trs = value & ((1 << 2 * HUPD_W) - 1)
        value >>= 2 * HUPD_W
        offer_valid = value & ((1 << self.num_ch) - 1)
        offers = (value >> self.num_ch) & self.offer_mask

        ch = 0
        while offer_valid:
            if offer_valid & 1:
                sb.on_offer(ch, _offer(offers >> (OFFER_W * ch)))
            offer_valid >>= 1
            ch += 1
        for engine in range(2):
            if upd_valid >> engine & 1:
                sb.on_upd(engine, _hupd(upds >> (HUPD_W * engine)))
        for engine in range(2):
            if tr_valid >> engine & 1:
                sb.on_tr(engine, _hupd(trs >> (HUPD_W * engine)))
        if fire:
            sb.on_beat(_rd_beat(beat), self.cycle)

    def _predict_position(self):
        """Position in its period of the shot after the last trigger."""
        if not self.periods:
            return 0
        return len(self.periods[-1].shots)

    def _on_record(self, kind, data):
        """Range estimator records: the cycles of each column's first and last."""
        if kind == REC_START:
            seq = (data >> 32) & 0xFFFF
            self.record_open = seq
            self.record_marks[seq] = (self.cycle, None)
        elif kind in (REC_END, REC_END_DROP):
            seq = self.record_open
            if seq is None:
                self.sb.error(f"record end at cycle {self.cycle} without a start")
                return
            self.record_marks[seq] = (self.record_marks[seq][0], self.cycle)
            self.record_ends[seq] = kind
            self.record_open = None

    def _on_reset(self):
        self.sb.on_reset()
        self._reset_state()
        self.shadow = dict(SHADOW_RESET)
        self.current_regs = dict(SHADOW_RESET)
        self.live = dict(LIVE_RESET)
        self.commit_pending = False
        self.running = False

    # =========================================================================
    # Commits and context slots
    # =========================================================================

    def advance_clear(self, cycle=None):
        """End of the initial clear: the sequencer idles, or starts a kept enable.

        A commit pending through the clear is taken in the first idle cycle
        with the shadow set of that cycle. Every event of this cycle is
        handled after this call, so a shadow write in it misses the copy.
        """
        cycle = self.cycle if cycle is None else cycle
        if self.seq_state != SEQ_INIT or self.clear_end is None or cycle < self.clear_end:
            return
        if self.enable_kept:
            # taken at the first strobe of the run, before its first bind
            self.seq_state = SEQ_RUN
            return
        self.seq_state = SEQ_IDLE
        if self.commit_pending:
            self._take_commit(self.clear_end)

    def status_seen(self, status):
        """A STATUS read through the APB host that returned in this cycle."""
        self.status_read(self.cycle - 1, status)

    on_idle = status_seen

    def status_read(self, sampled, status):
        """One STATUS read against the model, at the cycle it sampled.

        Reads must come in the order of their cycles. A commit taken in a
        cycle shows from the next one, so a read sampled in the first idle
        cycle still shows the context from before the commit taken there.
        """
        where = f"STATUS {status:#010x} sampled in cycle {sampled}"
        state = status & STATUS_STATE
        if self.seq_state == SEQ_INIT and self.clear_end is not None \
                and sampled >= self.clear_end:
            self.advance_clear(sampled)

        # init clear
        if self.clear_end is not None and (state == SEQ_INIT) != (sampled < self.clear_end):
            self.sb.error(f"{where}: state {state}, and the first idle cycle after reset "
                          f"is {self.clear_end}")
        if self.clear_end is None and state == SEQ_IDLE and self.seq_state == SEQ_INIT:
            self.sb.error(f"{where}: idle before the end of the initial clear is known")
        self.check(bool(status >> STATUS_CLEAR_DONE & 1) == (state != SEQ_INIT),
                   f"{where}: init-clear-done bit against state {state}")

        # sequencer state
        if state == SEQ_IDLE and self.seq_state != SEQ_IDLE:
            self._reach_idle(sampled, status)
        elif state not in (SEQ_INIT, SEQ_IDLE):
            self.status_busy_cycle = sampled

        # current context
        slot = self.slot_shown(sampled)
        shown = status >> STATUS_CURRENT & 3
        self.check(shown == slot, f"{where}: current context {shown}, model slot {slot}")
        self.check(status >> (STATUS_IN_USE + slot) & 1,
                   f"{where}: current slot {slot} not shown in use")

    def _reach_idle(self, sampled, status):
        """First idle STATUS read after a run: a commit left pending is taken.

        The first idle cycle lies after the stop or abort, after the last
        read that was not idle and no later than this read. The commit is
        taken in that cycle, or at the cycle after its write when that is
        later. When the reads leave the cycle open, a read that still shows
        the current slot was sampled in the first idle cycle itself.
        """
        self.running = False
        self.seq_state = SEQ_IDLE
        self.stop_written = False
        if not self.commit_pending:
            return
        earliest = max([cycle + 1 for cycle in (self.halt_cycle, self.status_busy_cycle)
                        if cycle is not None] + [self.commit_from])
        kept = status >> STATUS_CURRENT & 3 == self.slot_current
        if earliest >= sampled:
            self._take_commit(earliest, idle_from=earliest)
        elif kept and commit_accepted(self.shadow, self.num_ch):
            self._take_commit(sampled, idle_from=sampled)
        else:
            self._take_commit(sampled - 1, idle_from=earliest, shown_from=sampled)

    def slot_shown(self, cycle):
        """Current slot that STATUS shows in a cycle."""
        for first, slot in reversed(self.slot_log):
            if first <= cycle:
                return slot
        return self.slot_log[0][1]

    def live_slots(self):
        """Slots held at a strobe: the running coarse and zoom columns and the queued one.

        The strobe needs the bank of the new period cleared, which frees the
        columns of the period before the running one.
        """
        run = len(self.runs) - 1
        if not self.periods or self.periods[-1].run != run:
            return set()
        last = self.periods[-1].index
        return {period.column.slot for period in self.periods[-3:]
                if period.run == run and period.index >= last - 2
                and period.column is not None and period.column.slot is not None}

    def _on_strobe(self):
        if self.commit_pending and self.cycle >= self.commit_from:
            live = self.live_slots()
            if not self._take_commit(self.cycle, live):
                self.commit_waits.append(self.cycle)
                self.log.info("commit pending at the strobe of cycle %d finds no free slot "
                              "(current %d, live %s)", self.cycle, self.slot_current,
                              sorted(live))
        self.strobe_slots[len(self.strobes)] = self.slot_current
        self.strobes.append((self.cycle, dict(self.current_regs)))

    def canceller_hold(self, earliest, latest):
        """Slot the canceller holds for a commit taken between two cycles, or None.

        The slot of the last reference job stays held until the batch of its
        column is done. Returns None when the batch is over by the earliest
        cycle, the slot when it cannot have ended by the latest, and -1 when
        the bound leaves it open.
        """
        hold = self.sb.xt_hold
        if hold is None:
            return None
        if hold["end"] is None or latest <= hold["end"]:
            return hold["ctx"]
        if earliest > hold["end"] + BATCH_CYCLES[self.num_ch] + BATCH_STREAM:
            return None
        return -1

    def _take_commit(self, cycle, live=(), idle_from=None, shown_from=None):
        """Shadow set into the lowest free slot, or refused for a pass below PASS_MIN.

        Returns False, with the commit left pending, when no slot is free.
        An idle commit (idle_from, the earliest cycle it can have been taken)
        also avoids the slot of a canceller batch still running. The new slot
        shows in STATUS from the next cycle, or from shown_from when the
        commit cycle is known only as a range.
        """
        free = [slot for slot in range(NUM_CTX)
                if slot != self.slot_current and slot not in live]
        if idle_from is not None:
            held = self.canceller_hold(idle_from, cycle)
            if held is not None and held >= 0:
                free = [slot for slot in free if slot != held]
            elif held is not None and free and free[0] == self.sb.xt_hold["ctx"]:
                self.sb.error(f"commit at idle between cycles {idle_from} and {cycle} into "
                              f"slot {free[0]}, which the batch of column "
                              f"{self.sb.xt_hold['seq']} may still hold, the slot cannot "
                              "be predicted")
        if not free:
            return False
        self.commit_pending = False
        applied = commit_accepted(self.shadow, self.num_ch)
        if applied:
            self.current_regs = dict(self.shadow)
            self.slot_current = free[0]
            self.slot_log.append((cycle + 1 if shown_from is None else shown_from, free[0]))
        else:
            ctx = Context.from_registers(self.shadow, self.num_ch)
            self.log.info("commit at cycle %d refused: %d coarse and %d zoom shots",
                          cycle, ctx.shots_coarse, ctx.shots_zoom)
        self.commits.append((cycle, applied))
        return True

    def _on_apb_write(self, address, data, strobe):
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        if address == REG_CTRL:
            # W1 bits act in the cycle after the write
            if data >> CTRL_COMMIT & 1 and not self.commit_pending:
                self.commit_pending = True
                self.commit_from = self.cycle + 1
                if self.seq_state == SEQ_IDLE:
                    self._take_commit(self.cycle + 1, idle_from=self.cycle + 1)
            if data >> CTRL_ABORT & 1:
                self.abort_cycles.append(self.cycle)
            halt = data & ((1 << CTRL_STOP) | (1 << CTRL_ABORT))
            if halt and self.enable_kept and self.seq_state == SEQ_INIT:
                # a stop or abort cancels an enable kept through the clear
                self.runs.pop()
                self.enable_kept = False
                self.running = False
            elif halt and self.running:
                self.stop_written = True
            if halt:
                self.halt_cycle = self.cycle
            if data >> CTRL_ENABLE & 1 and not self.running:
                dither = self.live[REG_DITHER]
                self.runs.append(Run(serial=len(self.runs), enable_cycle=self.cycle,
                                     dither=bool(dither & 1), seed=dither >> 16))
                self.running = True
                self.stop_written = False
                if self.seq_state == SEQ_INIT:
                    self.enable_kept = True
                else:
                    self.seq_state = SEQ_RUN
            if data >> CTRL_CAL & 1:
                self.cal_writes.append((self.cycle, self.live[REG_XT_CAL] & 0xFF))
            return
        if address == REG_IRQ_RAW:
            self.irq_cleared |= data
            self.irq_clears.append((self.cycle, data & mask))
            return
        if address == REG_CNT_CLEAR:
            if data & 1:
                self.counter_clears.append(self.cycle)
            return
        if address in self.live:
            old = self.live[address]
            self.live[address] = (old & ~mask) | (data & mask)
            return
        if address >= 0x100:
            if self.commit_pending and self.stop_written:
                self.sb.error(f"shadow write {address:#05x} at cycle {self.cycle} while a "
                              "commit may wait for idle after a stop, the copy cannot be "
                              "predicted")
            old = self.shadow.get(address, 0)
            self.shadow[address] = (old & ~mask) | (data & mask)

    def _on_seq_shot(self, fields):
        if not fields["live"]:
            return
        self.seq_shots.append(fields)
        index = len(self.seq_shots) - 1
        if index < len(self.shots):
            self._bind_seq(self.shots[index], fields)

    def _bind_seq(self, shot, fields):
        shot.seq = fields
        run = len(self.runs) - 1
        if fields["first"] or not self.periods or self.periods[-1].run != run:
            regs = self.strobes[-1][1] if self.strobes else dict(self.current_regs)
            strobe_cycle = self.strobes[-1][0] if self.strobes else None
            previous = self.periods[-1] if self.periods else None
            index = previous.index + 1 if previous and previous.run == run else 0
            self.periods.append(Period(serial=len(self.periods), run=run, index=index,
                                       strobe_cycle=strobe_cycle, regs=regs,
                                       slot=self.strobe_slots.get(len(self.strobes) - 1)))
            gap = shot.trig_cycle - previous.shots[-1].trig_cycle if previous else None
            self.log.info("period %d (run %d, index %d) starts at cycle %d (strobe %s, "
                          "bank %d, ctx %d, previous period %s shots, %s cycles after its "
                          "last trigger)", len(self.periods) - 1, run, index,
                          shot.trig_cycle, strobe_cycle, fields["bank"], fields["ctx"],
                          len(previous.shots) if previous else "-", gap)
        period = self.periods[-1]
        period.shots.append(shot)
        shot.period = period
        if fields["zoom"]:
            self._check_slot(period, shot, self.zoom_column(period))
            return
        if period.column is None:
            previous = self.columns[-1] if self.columns else None
            if previous is not None and previous.period.run != run:
                previous = None
            count = Context.from_registers(period.regs, self.num_ch).columns
            column = Column(serial=len(self.columns), strobe_cycle=period.strobe_cycle,
                            regs=period.regs, period=period, slot=period.slot,
                            addr=next_address(previous.addr if previous else None, count))
            period.column = column
            self.columns.append(column)
        self._check_slot(period, shot, period.column)
        period.column.shots.append(shot)

    def _check_slot(self, period, shot, column):
        """The first shot of each pass fires the slot its column was bound to."""
        kind = "zoom" if shot.zoom else "coarse"
        if kind in period.slots_seen or column is None or column.slot is None:
            return
        period.slots_seen.add(kind)
        if shot.seq["ctx"] != column.slot:
            self.sb.error(f"{kind} shot at cycle {shot.trig_cycle} of column {column.serial} "
                          f"fires context {shot.seq['ctx']}, model slot {column.slot}")

    def zoom_column(self, period):
        """Column whose zoom pass a period carries.

        Once the period has ended this is the zoom column its column-done
        strobe names. Before, it is the coarse column two periods back.
        """
        if period.info is not None:
            zoom = period.info["zoom"]
            if not zoom["valid"]:
                return None
            return next((c for c in self.columns if c.serial == zoom["seq"]), None)
        if period.index < 2:
            return None
        earlier = self.periods[period.serial - 2]
        return earlier.column if earlier.run == period.run else None

    def boundary_may_hold(self, period):
        """Whether the model leaves open a hold of the boundary that starts a period.

        That boundary waits for the bank of the period two back, whose DSP
        work runs while the period before fires, so the passes of the
        period before decide.
        """
        if period.index == 0:
            return False
        before = self.periods[period.serial - 1]
        shots = []
        if before.column is not None:
            shots.append(Context.from_registers(before.column.regs, self.num_ch).shots_coarse)
        target = self.zoom_column(before)
        if target is not None:
            shots.append(Context.from_registers(target.regs, self.num_ch).shots_zoom)
        return boundary_may_hold(shots, self.num_ch, MAC_LANES)

    def overrun_flag(self, periods):
        """Model's overrun flag of a column whose passes started these periods.

        None when the model leaves a hold of one of their boundaries open.
        """
        if any(self.boundary_may_hold(period) for period in periods):
            return None
        return False

    def _on_col_done(self, info):
        self.bind_pending_seq()
        period = next((p for p in self.periods if p.info is None), None)
        if period is None:
            self.sb.error(f"column-done strobe at cycle {self.cycle} without a period")
        else:
            period.info = info
            period.done_cycle = self.cycle
            if period.column is not None:
                period.column.info = info["coarse"]
                period.column.done_cycle = self.cycle
        self.sb.on_col_done(info)

    async def _axis_reader(self):
        while True:
            frame = await self.axis.recv()
            data = bytes(frame.tdata)
            beats = [int.from_bytes(data[8 * i:8 * i + 8], "little")
                     for i in range(len(data) // 8)]
            if len(data) % 8:
                self.sb.error(f"frame of {len(data)} bytes is not whole beats")
            self.frames.append(beats)
            self.sb.on_frame(beats)

    def bind_pending_seq(self):
        """Bind sequencer shot fields that arrived before their trigger was seen."""
        for index, shot in enumerate(self.shots):
            if shot.seq is None and index < len(self.seq_shots):
                self._bind_seq(shot, self.seq_shots[index])

    # =========================================================================
    # End of test
    # =========================================================================

    def check(self, condition, text):
        """Record a failed test-specific check; finish() reports them all."""
        if not condition:
            self.sb.error(text)

    def target(self, condition, text):
        """Record a missed statistical target, reported apart from the errors."""
        if not condition:
            self.misses.append(text)
            self.log.warning("target missed: %s", text)

    async def final_checks(self, counters=True, weights=True, figures=None):
        """Register checks at the end of a test, with the sequencer idle.

        Reads every per-channel counter, LASER_IDLE, COL_DONE, COL_DROPS and
        REC_ERRS, the canceller status and every weight, and compares them
        with the model. Measured figures are added to figures.
        """
        figures = figures if figures is not None else {}
        self.bind_pending_seq()
        timing = trigger_timing(self.runs, self.coarse_trigger_cycles())
        for text in timing["errors"] + self.sequence_errors():
            self.sb.error(text)
        idle = await self.read(REG_LASER_IDLE)
        figures["laser_idle"] = idle
        figures["laser_idle_per_run"] = timing["per_run"]
        self.check(idle == timing["idle"], f"LASER_IDLE {idle}, triggers give {timing['idle']}")

        done = await self.read(REG_COL_DONE)
        drops = await self.read(REG_COL_DROPS)
        errors = await self.read(REG_REC_ERRS)
        figures.update(col_done=done, col_drops=drops)
        self.check(done == len(self.frames), f"COL_DONE {done}, {len(self.frames)} columns "
                   "received")
        self.check(drops == len(self.columns) - len(self.frames),
                   f"COL_DROPS {drops}, {len(self.columns)} columns started and "
                   f"{len(self.frames)} delivered")
        self.check(errors == 0, f"REC_ERRS {errors}")

        if counters:
            model = self.sb.final_counters()
            for lane in list(range(self.num_ch)) + [REF_LANE]:
                seen = await self.read_counters(lane)
                want = model[lane]
                for name, _ in COUNTER_REGS:
                    if seen[name] != getattr(want, name):
                        self.sb.error(f"lane {lane} counter {name}: read {seen[name]}, "
                                      f"model {getattr(want, name)}")
            figures["counters_checked"] = self.num_ch + 1

        await self.check_port_err(figures)
        await self.check_overruns(figures)
        await self.check_canceller(weights, figures)
        return figures

    async def check_port_err(self, figures):
        """IRQ_RAW.PORT_ERR against the order and port errors the model counted.

        Every lane counts, the reference lane included. When the last W1C of
        the bit falls inside a shot with errors and no later shot has any,
        the bit is not checked and the log says so.
        """
        self.sb.settle_all()
        clears = [cycle for cycle, bits in self.irq_clears if bits >> IRQ_PORT_ERR & 1]
        last_clear = clears[-1] if clears else None
        after = within = 0
        for start, end in self.sb.error_shots:
            end = (end if end is not None else start + SHOT_CYCLES) + PORT_ERR_LATENCY
            if last_clear is None or start >= last_clear:
                after += 1
            elif end >= last_clear:
                within += 1
        raw = await self.read(REG_IRQ_RAW)
        seen = raw >> IRQ_PORT_ERR & 1
        want = 1 if after else None if within else 0
        figures["port_err"] = {"read": seen, "model": want, "after_clear": after,
                               "at_clear": within, "error_shots": len(self.sb.error_shots)}
        if want is None:
            self.log.info("IRQ_RAW.PORT_ERR reads %d and is not checked: %d shot(s) with errors "
                          "meet its W1C at cycle %d", seen, within, last_clear)
            return
        self.check(seen == want, f"IRQ_RAW.PORT_ERR {seen}, model {want} ({after} shot(s) with "
                   f"an order or port error after the last clear of the bit)")

    async def check_overruns(self, figures=None):
        """OVERRUNS, IRQ_RAW.OVERRUN and the first trigger of every period against the model.

        The model predicts no held boundary in any period, so the counter
        must read 0 and the interrupt must stay low. The ports give the
        same from the triggers wherever the rate limit is out of the way.
        """
        figures = figures if figures is not None else {}
        self.bind_pending_seq()
        open_periods = [period.serial for period in self.periods
                        if self.boundary_may_hold(period)]
        timing = boundary_timing(self, open_periods)
        for text in timing["errors"]:
            self.sb.error(text)
        overruns = await self.read(REG_OVERRUNS)
        raw = await self.read(REG_IRQ_RAW)
        figures["overrun_check"] = {"read": overruns, "irq": raw >> IRQ_OVERRUN & 1,
                                    "boundaries_checked": timing["checked"],
                                    "boundaries_rate_held": timing["rate_held"]}
        self.log.info("OVERRUNS %d, IRQ_RAW.OVERRUN %d, %d boundaries checked at the trigger "
                      "port, %d left to the rate limit", overruns, raw >> IRQ_OVERRUN & 1,
                      timing["checked"], timing["rate_held"])
        if open_periods:
            self.sb.error(f"periods {open_periods[:8]} may start at a held boundary, which the "
                          "model does not predict, so OVERRUNS cannot be checked")
            return
        self.check(overruns == 0, f"OVERRUNS {overruns}, the model holds no boundary")
        self.check(not raw >> IRQ_OVERRUN & 1,
                   f"IRQ_RAW.OVERRUN set (IRQ_RAW {raw:#x}), the model holds no boundary")

    async def check_canceller(self, weights=True, figures=None, label=""):
        """Calibration status, CTRL.CAL, CAL_DONE and every weight against the model.

        Called with the sequencer idle and every read column checked.
        Returns the number of mismatches found.
        """
        figures = figures if figures is not None else {}
        canceller = self.sb.canceller
        if canceller is None:
            return 0
        errors = len(self.sb.errors)
        where = f"{label}: " if label else ""
        pending = self.sb.cal_taken < len(self.cal_writes) or canceller.cal_pending is not None
        status = await self.read(REG_STATUS)
        ctrl = await self.read(REG_CTRL)
        raw = await self.read(REG_IRQ_RAW)
        self.check(bool(status >> STATUS_CALIBRATED & 1) == canceller.calibrated,
                   f"{where}STATUS.XT_CALIBRATED {status >> STATUS_CALIBRATED & 1}, model "
                   f"{int(canceller.calibrated)}")
        self.check(bool(status >> STATUS_CAL_BUSY & 1) == canceller.calibrating,
                   f"{where}STATUS calibration running {status >> STATUS_CAL_BUSY & 1}, model "
                   f"{int(canceller.calibrating)}")
        self.check(bool(ctrl >> CTRL_CAL & 1) == pending,
                   f"{where}CTRL.CAL reads {ctrl >> CTRL_CAL & 1}, command pending {pending}")
        if not self.irq_cleared & (1 << IRQ_CAL_DONE):
            self.check(bool(raw >> IRQ_CAL_DONE & 1) == (canceller.cal_done_count > 0),
                       f"{where}IRQ_RAW.CAL_DONE {raw >> IRQ_CAL_DONE & 1}, model "
                       f"{canceller.cal_done_count} calibration(s) done")
        if weights:
            seen = await self.read_weights()
            worst = 0
            for ch, taps in seen.items():
                want = [int(w) for w in canceller.weights[ch]]
                if taps != want:
                    self.sb.error(f"{where}ch {ch} weights {taps}, model {want}")
                worst = max(worst, max(abs(w) for w in taps))
            figures["weight_max"] = worst
            self.weights = seen
        return len(self.sb.errors) - errors

    def coarse_trigger_cycles(self):
        """Trigger cycles of shots in periods that have a coarse pass."""
        return {shot.trig_cycle for shot in self.shots
                if shot.period is not None and shot.period.column is not None}

    def sequence_errors(self):
        """Pass structure of every period and the column addresses of every shot."""
        errors = []
        last_of_run = {}
        for period in self.periods:
            last_of_run[period.run] = period.serial
        for period in self.periods:
            run = self.runs[period.run] if period.run < len(self.runs) else None
            cut = run is not None and run.aborted and period.serial > last_of_run[period.run] - 3
            coarse = [shot for shot in period.shots if not shot.zoom]
            zoom = [shot for shot in period.shots if shot.zoom]
            name = f"period {period.serial} (run {period.run}, index {period.index})"
            # a stop in the first period drains column 0's zoom pass in a
            # zoom-only period that can be the second of the run
            if period.index < 2 and zoom and coarse:
                errors.append(f"{name}: {len(zoom)} zoom shots in one of the first two periods")
            # the strobe tap times the commits, so it is tied to the trigger port
            lead = period.shots[0].trig_cycle - period.strobe_cycle \
                if period.shots and period.strobe_cycle is not None else None
            if lead is None or lead < 2 or (lead > 2 and period.index != 1):
                errors.append(f"{name}: first trigger {lead} cycles after the boundary strobe")
            if coarse:
                want = Context.from_registers(period.regs, self.num_ch).shots_coarse
                if len(coarse) != want and not cut:
                    errors.append(f"{name}: {len(coarse)} coarse shots, context has {want}")
                wrong = sorted({shot.column for shot in coarse} - {period.column.addr})
                if wrong:
                    errors.append(f"{name}: coarse shots of column {period.column.serial} fire "
                                  f"addresses {wrong}, model {period.column.addr}")
            target = self.zoom_column(period)
            if target is not None and target.shots:
                want = Context.from_registers(target.regs, self.num_ch).shots_zoom
                if len(zoom) != want and not cut:
                    errors.append(f"{name}: {len(zoom)} zoom shots for column {target.serial}, "
                                  f"its context has {want}")
                wrong = [shot.index for shot in zoom if shot.column != target.addr]
                if wrong:
                    errors.append(f"{name}: zoom shots {wrong[:4]} of column {target.serial} "
                                  f"fire another address than the model's {target.addr}")
            elif zoom and period.index >= 2:
                errors.append(f"{name}: zoom shots without a column two periods back")
            # shot-by-shot interleave of equal passes; the spreading of a
            # shorter pass is the sequencer's own rule and not checked here
            kinds = [shot.zoom for shot in period.shots]
            mixed = kinds if coarse and len(coarse) == len(zoom) else []
            if any(mixed[i] == mixed[i + 1] for i in range(len(mixed) - 1)):
                errors.append(f"{name}: coarse and zoom shots do not alternate "
                              f"({''.join('z' if k else 'c' for k in kinds[:24])}...)")
        return errors

    def finish(self):
        """Run the remaining column checks and fail on any error."""
        self.drain()
        self.sb.finish()
        if self.sb.errors:
            shown = self.sb.errors[:20] + [f"target missed: {text}" for text in self.misses]
            raise AssertionError(f"{len(self.sb.errors)} check(s) failed:\n" + "\n".join(shown))

        # a miss fails the test as its own type only when nothing else failed
        if self.misses:
            raise TargetMiss("\n".join(self.misses))


# =============================================================================
# Logged fields
# =============================================================================

def _offer(value):
    """offer_t of the low bits of value."""
    return {"bin": value >> 2 & 0x3FF, "parity": value >> 1 & 1, "bank": value & 1}


def _hupd(value):
    """hupd_t of the low bits of value."""
    return {"bank": value >> 14 & 1, "ch": value >> 10 & 0xF, "bin": value & 0x3FF}


def _rd_beat(value):
    """rd_beat_t of value."""
    return {"job": value >> 60, "seg": value >> 58 & 3, "pair": value >> 49 & 0x1FF,
            "hist1": value >> 37 & 0xFFF, "hist0": value >> 25 & 0xFFF,
            "trunc1": value >> 13 & 0xFFF, "trunc0": value >> 1 & 0xFFF, "last": value & 1}


# =============================================================================
# Trigger timing
# =============================================================================

def lfsr_step(state):
    """One step of the dither LFSR, x^16 + x^14 + x^13 + x^11 + 1."""
    bit = ((state >> 15) ^ (state >> 13) ^ (state >> 12) ^ (state >> 10)) & 1
    return ((state << 1) | bit) & 0xFFFF


def dithers(run):
    """Dither drawn at each trigger of a run."""
    state = run.seed or 1
    values = []
    for _ in run.triggers:
        for _ in range(3):
            state = lfsr_step(state)
        values.append(state & 7 if run.dither else 0)
    return values


def trigger_timing(runs, counted=None):
    """Shot spacing, laser idle cycles and the per-column rate limit from the triggers.

    A trigger's delay beyond 112 + d counts as idle when the trigger is in
    counted (the shots of periods with a coarse pass), or always when counted
    is None. Returns a dict with the predicted LASER_IDLE, the idle cycles
    per run and the violations found.
    """
    errors = []
    idle_total = 0
    per_run = []
    by_column = {}
    for run in runs:
        draws = dithers(run)
        idle = 0
        for index in range(1, len(run.triggers)):
            gap = run.triggers[index][0] - run.triggers[index - 1][0]
            least = SHOT_CYCLES + draws[index - 1]
            if gap < least:
                errors.append(f"run {run.serial}: trigger {index} {gap} cycles after the "
                              f"previous one, at least {least} expected")
            if counted is None or run.triggers[index][0] in counted:
                idle += max(0, gap - least)
        per_run.append(idle)
        idle_total += idle
        for cycle, column in run.triggers:
            by_column.setdefault(column, []).append(cycle)
    errors += rate_violations(by_column)
    return {"idle": min(idle_total, (1 << 32) - 1), "per_run": per_run, "errors": errors,
            "by_column": by_column}


def rate_violations(by_column):
    """Column triggers closer than the minimum interval or beyond the token bucket."""
    errors = []
    for column, cycles in sorted(by_column.items()):
        times = np.array(cycles, dtype=np.int64)
        if len(times) > 1:
            gaps = np.diff(times)
            if gaps.min() < RATE_MIN_INTERVAL:
                where = int(np.argmin(gaps))
                errors.append(f"column {column}: triggers at {times[where]} and "
                              f"{times[where + 1]} are {gaps[where]} cycles apart")
        # any window holding n triggers must be long enough for the bucket
        for lag in range(RATE_BUCKET_DEPTH + 1, len(times)):
            span = times[lag:] - times[:-lag] + 1
            count = lag + 1
            allowed = RATE_BUCKET_DEPTH + span / RATE_REFILL_CYC + 1
            if (count > allowed).any():
                where = int(np.argmax(count > allowed))
                errors.append(f"column {column}: {count} triggers in {span[where]} cycles "
                              f"from cycle {times[where]}, beyond the token bucket")
                break
    return errors


def rate_free(cycles, at):
    """The rate limit lets a column whose earlier triggers are cycles fire at cycle at.

    Before that trigger the bucket holds at least its depth, plus the
    refills since any earlier trigger, less the triggers from that one on.
    The phase of the refill tick is not specified, so each window is given
    one refill fewer than its length allows, and a column found free is
    free.
    """
    earlier = sorted(cycle for cycle in cycles if cycle < at)
    if earlier and at - earlier[-1] < RATE_MIN_INTERVAL:
        return False
    least = RATE_BUCKET_DEPTH
    for index, start in enumerate(earlier):
        refills = max(0, (at - start) // RATE_REFILL_CYC - 1)
        least = min(least, RATE_BUCKET_DEPTH + refills - (len(earlier) - index))
    return least >= 1


def boundary_timing(env, open_periods=()):
    """First triggers of the periods with a coarse pass against a held boundary.

    Without a hold or the rate limit the first trigger of a period comes
    exactly 112 + d after the previous trigger (interface specification,
    section 3). Where the rate limit would let the period's first column
    fire then, a later trigger means that the boundary was held. The second
    period of a run is left out, because a commit at its strobe can move
    the column that the strobe checks against the rate limit, and its bank
    was cleared before the run started. Zoom-only periods wait for the DSP
    by design.
    """
    errors = []
    checked = rate_held = 0
    by_column = {}
    triggers = {}
    for run in env.runs:
        draws = dithers(run)
        for index, (cycle, column) in enumerate(run.triggers):
            by_column.setdefault(column, []).append(cycle)
            if index:
                triggers[cycle] = (column, run.triggers[index - 1][0] + SHOT_CYCLES
                                   + draws[index - 1])
    for period in env.periods:
        if period.index < 2 or period.column is None or not period.shots \
                or period.serial in open_periods:
            continue
        first = period.shots[0].trig_cycle
        if first not in triggers:
            continue
        column, ready = triggers[first]
        if not rate_free(by_column[column], ready):
            rate_held += 1
            continue
        checked += 1
        if first > ready:
            errors.append(f"period {period.serial}: first trigger at cycle {first}, "
                          f"{first - ready} cycles after 112 + d with the rate limit free for "
                          f"column {column}, so its boundary was held, and the model "
                          "holds none")
    return {"errors": errors, "checked": checked, "rate_held": rate_held}
