# =============================================================================
# bk_top_env.py : sensor-die testbench environment
# =============================================================================

import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb import Apb4Bus, ApbHost
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from bk_model import Context
from bk_model.config import (CTRL_ABORT, CTRL_COMMIT, CTRL_ENABLE, CTRL_STOP,
                             REG_CTRL, REG_STATUS, SHADOW_RESET)
from bk_top_fields import (COL_INFO_FIELDS, HUPD_FIELDS, OFFER_FIELDS,
                           RD_BEAT_FIELDS, SHOT_FIELDS, unpack, unpack_array)
from bk_top_scoreboard import Scoreboard
from stim.photon_mc import arrival_offset

PLAY_DEPTH  = 32
ENTRY_W     = 32
SEQ_IDLE    = 1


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


@dataclass
class Column:
    """One column since reset, in start order."""
    serial:       int
    strobe_cycle: int | None
    regs:         dict
    shots:        list = field(default_factory=list)
    info:         dict | None = None
    done_cycle:   int | None = None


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

        self.apb = ApbHost(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
        self.apb.log.setLevel("WARNING")
        self.axis = AxiStreamSink(AxiStreamBus.from_prefix(dut, "axis"), dut.clk,
                                  dut.rst_n, reset_active_level=False)
        self.axis.log.setLevel("WARNING")
        self.set_backpressure(backpressure)

        self.h = {name: getattr(dut, name) for name in (
            "rst_n", "laser_trig", "column", "mon_active", "mon_seq_shot_start",
            "mon_seq_shot", "mon_col_done", "mon_col_info", "mon_col_boundary",
            "mon_ing_shot_start", "mon_offer_valid", "mon_offer", "mon_upd_valid",
            "mon_upd", "mon_tr_valid", "mon_tr", "mon_rd_fire", "mon_rd_beat",
            "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
            "apb_pstrb", "stim_events", "stim_count", "force_valid", "force_time",
            "reset_request", "cycle_count_r")}

        self.cycle = 0
        self.source = None
        self.sb = Scoreboard(self)
        self.frames = []
        self.errors = self.sb.errors
        self._reset_state()
        self.shadow = dict(SHADOW_RESET)
        self.current_regs = dict(SHADOW_RESET)
        self.commit_pending = False
        self.running = False
        self.watchdog_limit = None

        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._axis_reader())

    # -------------------------------------------------------------------------
    def _reset_state(self):
        self.shots = []
        self.columns = []
        self.seq_shots = []
        self.strobes = []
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
        await self.apb.write(address, data, strb=strobe, error_expected=error)

    async def read(self, address, error=False):
        value = await self.apb.read(address, error_expected=error)
        return value if isinstance(value, int) else int.from_bytes(value, "little")

    async def write_at(self, cycle, address, data):
        """Write with its access phase in the given monitor cycle."""
        h = self.h
        await FallingEdge(self.dut.clk)
        while self.now() < cycle - 1:
            await FallingEdge(self.dut.clk)
        if self.now() != cycle - 1:
            raise RuntimeError(f"cycle {cycle} already passed (now {self.now()})")
        h["apb_psel"].value = 1
        h["apb_penable"].value = 0
        h["apb_pwrite"].value = 1
        h["apb_paddr"].value = address
        h["apb_pwdata"].value = data
        h["apb_pstrb"].value = 0xF
        await FallingEdge(self.dut.clk)
        h["apb_penable"].value = 1
        await FallingEdge(self.dut.clk)
        h["apb_psel"].value = 0
        h["apb_penable"].value = 0
        h["apb_pwrite"].value = 0

    async def clocks(self, count):
        await ClockCycles(self.dut.clk, count, rising=False)
        self.cycle = self.now()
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

    async def stop(self):
        await self.write(REG_CTRL, 1 << CTRL_STOP)

    async def abort(self):
        await self.write(REG_CTRL, 1 << CTRL_ABORT)

    async def wait_idle(self, limit_cycles):
        """Poll STATUS until the sequencer is idle."""
        start = self.cycle
        status = None
        while self.cycle - start < limit_cycles:
            status = await self.read(REG_STATUS)
            if status & 0x7 == SEQ_IDLE:
                self.running = False
                return status
            await self.clocks(64)
        raise AssertionError(f"sequencer not idle within {limit_cycles} cycles "
                             f"(STATUS {status:#010x})")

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
        """Wait until every started column is checked and its records are in."""
        start = self.cycle
        while True:
            checked = all(column.serial in self.sb.results for column in self.columns)
            if checked and len(self.frames) >= len(self.sb.expected):
                return all(seq in self.sb.received for seq in self.sb.expected)
            if self.cycle - start > limit_cycles:
                return False
            await self.clocks(64)

    async def run_columns(self, count, limit_cycles, drain_cycles=60000):
        """Run until count columns have started, stop, drain and wait for records."""
        await self.wait_columns_started(count, limit_cycles)
        await self.stop()
        if not await self.wait_delivered(drain_cycles):
            unchecked = [c.serial for c in self.columns if c.serial not in self.sb.results]
            missing = self.sb.missing_columns()
            if not self.sb.missing_allowed or unchecked:
                self.sb.error(f"after stop: columns {unchecked} not read, "
                              f"{missing} not delivered within {drain_cycles} cycles")
        try:
            await self.wait_idle(drain_cycles // 4)
        except AssertionError as failure:
            self.sb.error(str(failure))
        await self.clocks(200)

    async def settle(self, drain_cycles):
        """After a stop: records in, then idle; failures are recorded, not raised."""
        if not await self.wait_delivered(drain_cycles):
            self.sb.error(f"columns not delivered within {drain_cycles} cycles after stop")
        try:
            await self.wait_idle(drain_cycles // 4)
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
        if len(self.seq_shots) >= len(self.shots):
            self._bind_seq(shot, self.seq_shots[len(self.shots) - 1])
        self.write_pending = True

    # =========================================================================
    # Monitors
    # =========================================================================

    def now(self):
        """Cycle number of the current clock period."""
        return self.h["cycle_count_r"].value.to_unsigned()

    async def _monitor(self):
        # Sleep through quiet cycles: Python per cycle costs more than the model.
        h = self.h
        clk = self.dut.clk
        was_reset = True
        busy = True
        while True:
            if not busy and not self.write_pending and not h["mon_active"].value:
                await RisingEdge(h["mon_active"])
            await FallingEdge(clk)
            self.cycle = self.now()
            busy = bool(h["mon_active"].value)
            if self.watchdog_limit is not None and self.cycle > self.watchdog_limit:
                self.watchdog_limit = None
                self.sb.error(f"cycle watchdog expired at cycle {self.cycle}")
                raise AssertionError(f"cycle watchdog expired at cycle {self.cycle}")

            if not h["rst_n"].value:
                if not was_reset:
                    self._on_reset()
                was_reset = True
                continue
            was_reset = False

            if self.write_pending:
                self.write_pending = False
                position = self._predict_position()
                self._load_next(len(self.shots), position)
                self._write_stim()

            if not h["mon_active"].value:
                continue

            # boundary strobe comes before a write in the same cycle
            if h["mon_col_boundary"].value:
                self._on_strobe()
            if h["apb_psel"].value and h["apb_penable"].value and h["apb_pwrite"].value:
                self._on_apb_write(h["apb_paddr"].value.to_unsigned(),
                                   h["apb_pwdata"].value.to_unsigned(),
                                   h["apb_pstrb"].value.to_unsigned())
            if h["laser_trig"].value:
                self._on_trigger()
            if h["mon_seq_shot_start"].value:
                self._on_seq_shot(unpack(h["mon_seq_shot"].value.to_unsigned(), SHOT_FIELDS))
            if h["mon_col_done"].value:
                self._on_col_done(unpack(h["mon_col_info"].value.to_unsigned(),
                                         COL_INFO_FIELDS))
            offer_valid = h["mon_offer_valid"].value.to_unsigned()
            if offer_valid:
                offers = unpack_array(h["mon_offer"].value.to_unsigned(), OFFER_FIELDS,
                                      self.num_ch)
                for ch in range(self.num_ch):
                    if offer_valid >> ch & 1:
                        self.sb.on_offer(ch, offers[ch])
            upd_valid = h["mon_upd_valid"].value.to_unsigned()
            if upd_valid:
                upds = unpack_array(h["mon_upd"].value.to_unsigned(), HUPD_FIELDS, 2)
                for engine in range(2):
                    if upd_valid >> engine & 1:
                        self.sb.on_upd(engine, upds[engine])
            tr_valid = h["mon_tr_valid"].value.to_unsigned()
            if tr_valid:
                trs = unpack_array(h["mon_tr"].value.to_unsigned(), HUPD_FIELDS, 2)
                for engine in range(2):
                    if tr_valid >> engine & 1:
                        self.sb.on_tr(engine, trs[engine])
            if h["mon_rd_fire"].value:
                self.sb.on_beat(unpack(h["mon_rd_beat"].value.to_unsigned(),
                                       RD_BEAT_FIELDS))

    def _predict_position(self):
        """Position in its column of the shot after the last trigger."""
        if not self.columns:
            return 0
        column = self.columns[-1]
        shots = Context.from_registers(column.regs, self.num_ch).shots_coarse
        return len(column.shots) % shots

    def _on_reset(self):
        self.sb.on_reset()
        self._reset_state()
        self.shadow = dict(SHADOW_RESET)
        self.current_regs = dict(SHADOW_RESET)
        self.commit_pending = False
        self.running = False

    def _on_strobe(self):
        if self.commit_pending:
            self.current_regs = dict(self.shadow)
            self.commit_pending = False
        self.strobes.append((self.cycle, dict(self.current_regs)))

    def _on_apb_write(self, address, data, strobe):
        if address == REG_CTRL:
            if data >> CTRL_COMMIT & 1:
                if self.running:
                    self.commit_pending = True
                else:
                    self.current_regs = dict(self.shadow)
            if data >> CTRL_ENABLE & 1:
                self.running = True
            return
        if address >= 0x100:
            mask = 0
            for byte in range(4):
                if strobe >> byte & 1:
                    mask |= 0xFF << (8 * byte)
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
        if fields["first"] or not self.columns:
            regs = self.strobes[-1][1] if self.strobes else dict(self.current_regs)
            strobe_cycle = self.strobes[-1][0] if self.strobes else None
            self.columns.append(Column(serial=len(self.columns), strobe_cycle=strobe_cycle,
                                       regs=regs))
            previous = self.columns[-2] if len(self.columns) > 1 else None
            gap = shot.trig_cycle - previous.shots[-1].trig_cycle if previous else None
            self.log.info("column %d starts at cycle %d (strobe %s, bank %d, ctx %d, "
                          "previous column %s shots, %s cycles after its last trigger)",
                          len(self.columns) - 1, shot.trig_cycle, strobe_cycle,
                          fields["bank"], fields["ctx"],
                          len(previous.shots) if previous else "-", gap)
        self.columns[-1].shots.append(shot)

    def _on_col_done(self, info):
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

    def finish(self):
        """Run the remaining column checks and fail on any error."""
        self.sb.finish()
        if self.sb.errors:
            shown = "\n".join(self.sb.errors[:20])
            raise AssertionError(f"{len(self.sb.errors)} check(s) failed:\n{shown}")
