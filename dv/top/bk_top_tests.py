# =============================================================================
# bk_top_tests.py : sensor-die top-level cocotb tests
# =============================================================================

import copy
import json
import math
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

from bk_model import Context, ambient_gate, ambient_sum, corrected, decode_echo, \
    decode_header, reg_gate, reg_skew
from bk_model.config import (ID_VALUE, IRQ_COL_DROP, IRQ_STOPPED, REG_ADMIT,
                             REG_CHAN_EN, REG_CNT_OFFERED, REG_CNT_SEL,
                             REG_COL_DROPS, REG_COLUMNS, REG_CTRL, REG_DITHER,
                             REG_ID, REG_IRQ_RAW, REG_LASER_IDLE, REG_SHOTS,
                             REG_CNT_CLEAR, REG_TIMING, REG_XT_CTRL, REG_XT_STEP,
                             IRQ_CAL_DONE, ZRADIUS_RESET,
                             REG_XT_WDATA, REG_XT_WSEL,
                             CTRL_ABORT, CTRL_COMMIT, IRQ_COMMIT, IRQ_COMMIT_ERR,
                             IRQ_OVERRUN, REG_IRQ_EN, REG_OVERRUNS, REG_PASS_MIN, REG_STATUS,
                             REG_AMBIENT, REG_PEAK, REG_TMPL_COARSE, TMPL_COARSE_RESET,
                             dsp_work, commit_accepted, pass_min, reg_tmpl, reg_walk,
                             tmpl_words)
from bk_model.float_model import ambient_bound_lsb, corrected_float
from bk_top_env import (RATE_BUCKET_DEPTH, RATE_MIN_INTERVAL, RATE_REFILL_CYC, SEQ_IDLE,
                        SHOT_CYCLES, ShotStim, TopEnv, trigger_timing)
from bk_top_fields import JOB_COARSE, JOB_REF, JOB_ZOOM, REC_END_DROP, SEG_BINS
from stim import photon_mc as mc
from stim.photon_mc import PhotonMC, expected_bin, range_to_lsb
from tests.cases import top_scenes as scenes

# =============================================================================
# Common settings
# =============================================================================

SHOTS_DEFAULT   = pass_min(32)   # PASS_MIN at 32 channels, legal at 8 too
COLUMNS_DEFAULT = 4
CYCLES_COLUMN   = 30000          # one column period with margin at 32 channels
STALL_COLUMNS   = 8
DRAIN_CYCLES    = 80000
LFSR_SEED       = 0xACE1
FIGURES_DIR     = Path(os.environ.get("BK_FIGURES_DIR", "."))


def shots_reg(coarse, zoom=None):
    return ((zoom or coarse) << 16) | coarse


def base_regs(shots=SHOTS_DEFAULT, columns=COLUMNS_DEFAULT, g=4, hist_start=512,
              dead=512, extra=None, zoom=None):
    regs = {REG_SHOTS: shots_reg(shots, zoom), REG_COLUMNS: columns,
            REG_ADMIT: (1 << 8) | g, REG_TIMING: (dead << 16) | hist_start}
    regs.update(extra or {})
    return regs


def mc_source(env, scene, seed):
    photons = PhotonMC(scene, seed)

    def source(index, position):
        return ShotStim(lanes=photons.shot(env.num_ch))
    return source


def record_figures(name, figures):
    """Measured figures of a test, for the results table."""
    FIGURES_DIR.mkdir(parents=True, exist_ok=True)
    (FIGURES_DIR / f"{name}.json").write_text(json.dumps(figures, indent=2))


async def conclude(env, name=None, figures=None, finish=True):
    """End-of-test register checks, figures and, unless told not to, the verdict."""
    env.watchdog(40000)
    figures = dict(figures or {})
    try:
        await env.final_checks(figures=figures)
    finally:
        if name is not None:
            record_figures(name, figures)
    if finish:
        env.finish()


async def start(dut, seed, regs, backpressure=0.3, dither=True, limit_cycles=200000):
    env = TopEnv(dut, seed=seed, backpressure=backpressure)
    env.watchdog(limit_cycles)
    await env.wait_reset_done()
    await env.clocks(2)
    assert await env.read(REG_ID) == ID_VALUE
    await env.configure(regs)
    assert commit_accepted(env.shadow, env.num_ch), \
        "initial commit refused for a pass below PASS_MIN, the test would run at the reset context"
    if dither:
        await env.write(REG_DITHER, (LFSR_SEED << 16) | 1)
    return env


def echoes_of(env):
    """Received echoes by column sequence and channel."""
    result = {}
    for frame in env.frames:
        header = decode_header(frame[0])
        per_channel = {}
        for beat in frame[1:]:
            echo = decode_echo(beat)
            per_channel.setdefault(echo.channel, []).append(echo)
        result[header.sequence] = per_channel
    return result


RANGE_W = 19


def signed_range(echo):
    """Range field of an echo as a signed value (1/16 LSB)."""
    value = echo.range & ((1 << RANGE_W) - 1)
    return value - (1 << RANGE_W) if value >> (RANGE_W - 1) else value


def echo_bins(echo, hist_start=512, ref_start=768, offset=0):
    """Range bin of an echo, for a reference pulse REF_OFFSET after REF_START.

    The range counts from the reference time, so the distance from the
    emission to the start of range bin 0 is added back. An echo flagged
    no-reference is measured from the trigger.
    """
    t0 = 0 if echo.no_ref else 16 * (ref_start + mc.REF_OFFSET)
    return (signed_range(echo) + offset + t0 - 16 * hist_start - 16384) >> 8


def model_echoes(env):
    """Predicted echoes by column sequence and channel."""
    result = {}
    for seq, beats in env.sb.expected.items():
        per_channel = {}
        for beat in beats[1:]:
            echo = decode_echo(beat)
            per_channel.setdefault(echo.channel, []).append(echo)
        result[seq] = per_channel
    return result


# =============================================================================
# 1 Quiet scene
# =============================================================================

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_quiet_scene(dut):
    env = await start(dut, mc.SEED_QUIET_SCENE, base_regs())
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_QUIET_SCENE))
    await env.run_columns(3, 4 * CYCLES_COLUMN, DRAIN_CYCLES)

    # every target channel reports its target within two bins
    missed, phantom = [], []
    for seq, per_channel in echoes_of(env).items():
        for ch, light in scene.channels.items():
            got = [echo_bins(e) for e in per_channel.get(ch, [])]
            for target in light.targets:
                want = expected_bin(scene, ch, target.range_m) - 64
                if not any(abs(b - want) <= 2 for b in got):
                    missed.append((seq, ch, target.range_m, got))
            if not light.targets and got:
                phantom.append((seq, ch, got))
    record_figures("quiet_scene", {"columns": len(env.frames), "misses": len(missed),
                                   "echoes_on_target_free_channels": len(phantom)})
    env.check(not missed, f"targets missed: {missed[:8]}")
    await conclude(env)


# =============================================================================
# 2 Flood shares
# =============================================================================

async def flood_run(dut, name, seed, flooded):
    env = await start(dut, seed, base_regs(), limit_cycles=160000)
    flooded = [ch for ch in flooded if ch < env.num_ch]
    scene = scenes.flood_scene(env.num_ch, set(flooded))
    await env.enable(mc_source(env, scene, seed))
    await env.run_columns(2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    share = env.sb.kept_per_shot(flooded)
    per_engine = {}
    for engine in range(2):
        chans = [ch for ch in flooded if ch // env.eng_ch == engine]
        if chans:
            per_engine[engine] = round(env.sb.kept_per_shot(chans), 3)
    offered = np.mean([row[ch] for r in env.sb.results.values() for row in r.offered
                       for ch in flooded])
    figures = {"flooded": len(flooded), "kept_per_shot": round(share, 3),
               "per_engine": per_engine, "offered_per_shot": round(float(offered), 3)}
    dut._log.info("%s: %s", name, figures)
    await conclude(env, name, figures)
    return env, share


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_flood_all(dut):
    await flood_run(dut, "flood_all", mc.SEED_FLOOD_ALL, range(32))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_flood_eight(dut):
    await flood_run(dut, "flood_eight", mc.SEED_FLOOD_EIGHT, range(8))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_flood_one(dut):
    await flood_run(dut, "flood_one", mc.SEED_FLOOD_ONE, [5])


# =============================================================================
# 3 Retroreflector at 4095 shots
# =============================================================================

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_retro_saturation(dut):
    shots = 4095
    env = await start(dut, mc.SEED_RETRO, base_regs(shots=shots, zoom=SHOTS_DEFAULT), dither=False,
                      limit_cycles=shots * 240 + 150000)
    scene = scenes.retro_scene(env.num_ch, retro_ch=2, range_m=30.0, quiet_channels=(9, 20))

    # centre the return in its bin
    t = scene.hist_start + 1024 + range_to_lsb(30.0)
    scene.channels[2].targets[0].range_m += (8 - (t % 16)) * mc.LSB_S * mc.C_LIGHT / 2
    await env.enable(mc_source(env, scene, mc.SEED_RETRO))
    await env.wait_columns_started(1, 10000)
    await env.stop()
    await env.wait_columns_started(1, 1000)
    while not env.sb.results:
        await env.clocks(1000)
    await env.settle(DRAIN_CYCLES)

    result = env.sb.results[0]
    peak_bin = int(np.argmax(result.model.hist.events[2]))
    count = int(result.model.hist.events[2][peak_bin])
    echoes = echoes_of(env).get(0, {}).get(2, [])
    saturated = [e for e in echoes if e.saturated]
    want = expected_bin(scene, 2, scene.channels[2].targets[0].range_m) - 64
    record_figures("retro_saturation", {"peak_count": count, "echoes": len(echoes),
                                        "saturated_echoes": len(saturated),
                                        "echo_bins": [echo_bins(e) for e in echoes]})
    env.check(count == 4095, f"retroreflector bin holds {count}, expected 4095")

    # The box template peaks one zoom bin before the saturated one, so the
    # flag comes from the peak's neighbour.
    env.check(len(echoes) == 1 and not echoes[0].coarse_only
              and abs(echo_bins(echoes[0]) - want) <= 1,
              f"retroreflector not reported once from its zoom window near bin {want}: {echoes}")
    env.check(len(echoes) == 1 and echoes[0].saturated,
              f"retroreflector echo not flagged saturated: {echoes}")
    await conclude(env)


# =============================================================================
# 4 Event in the trigger cycle
# =============================================================================

def trigger_edge_source(env, scene, seed, channels, shots):
    photons = PhotonMC(scene, seed)

    def source(index, position):
        stim = ShotStim(lanes=photons.shot(env.num_ch))
        # late stamp arriving in the next trigger cycle, inside the span
        for ch in channels:
            stamps = stim.lanes.get(ch, [])
            if stamps and stamps[-1] >= 12000:
                continue
            late = 12100 + (index * 7 + ch) % 300
            stim.carry[ch] = late
        return stim
    return source


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_trigger_cycle_event(dut):
    env = await start(dut, mc.SEED_TRIGGER_EDGE, base_regs(), limit_cycles=120000)
    scene = scenes.quiet_scene(env.num_ch)
    channels = [ch for ch in (0, 3, 17, 30) if ch < env.num_ch]
    await env.enable(trigger_edge_source(env, scene, mc.SEED_TRIGGER_EDGE, channels,
                                         SHOTS_DEFAULT))
    await env.run_columns(2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    carried = sum(1 for shot in env.shots if shot.carry and shot.carry_cycle is not None)
    boundary = sum(1 for column in env.columns[1:] if column.shots
                   for prev in [env.shots[column.shots[0].index - 1]] if prev.carry)
    record_figures("trigger_cycle_event", {"shots_with_carry": carried,
                                           "column_boundaries_with_carry": boundary})
    env.check(carried > 100 and boundary >= 1,
              f"trigger-cycle events in {carried} shots, {boundary} at column boundaries")
    await conclude(env)


# =============================================================================
# 5 Same bin across a bank swap
# =============================================================================

def bank_swap_source(env, channels):
    def source(index, position):
        stim = ShotStim()
        for ch in channels:
            # bin 0 in the trigger cycle, bin 0 again eight cycles into the new shot
            stim.lanes[ch] = [521 + (ch % 4)]
            stim.carry[ch] = 526
        stim.lanes[env.num_ch] = [768 + mc.REF_OFFSET]
        return stim
    return source


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_bank_swap_same_bin(dut):
    env = await start(dut, mc.SEED_BANK_SWAP, base_regs(), dither=False,
                      limit_cycles=200000)
    channels = list(range(env.num_ch))
    await env.enable(bank_swap_source(env, channels))
    await env.run_columns(3, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    # each column's bin 0 holds the events of its own shots only
    for seq, result in sorted(env.sb.results.items()):
        count = int(result.model.hist.events[0][0])
        env.check(count > 0, f"column {seq}: no bin-0 events")
    await conclude(env)


# =============================================================================
# 6 Commit and write on the boundary cycle
# =============================================================================

async def predicted_strobe(env):
    """Earliest cycle of the next boundary strobe, from the current period's triggers.

    With dither off the next trigger comes at least 112 cycles after the last
    one. A boundary that is held later makes a miss, which the context model
    still predicts exactly, and the variant is tried again at the next one.
    A period holds the coarse shots of its column and, from the third period
    of a run, the zoom shots of the column two periods back.
    """
    period = env.periods[-1]
    coarse = Context.from_registers(period.regs, env.num_ch).shots_coarse
    target = env.zoom_column(period)
    zoom = Context.from_registers(target.regs, env.num_ch).shots_zoom if target else 0
    while len(env.periods[-1].shots) < coarse + zoom:
        await env.clocks(1)
    return env.periods[-1].shots[-1].trig_cycle + 112 - 2


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_commit_on_boundary(dut):
    """Commits on the strobe cycle change both shot counts and the column count."""
    least = pass_min(int(os.environ.get("BK_NUM_CH", "32")))
    length = period_cycles(least + 24)
    env = await start(dut, mc.SEED_COMMIT_EDGE, base_regs(shots=least), dither=False,
                      limit_cycles=16 * length + DRAIN_CYCLES)
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_COMMIT_EDGE))

    # Each variant commits (coarse, zoom, columns). The SHOTS value written in
    # the strobe of the first variant is carried by the commit of the second.
    sets = {"write_in_strobe": (least + 16, least + 8, 3),
            "commit_in_strobe": (least + 8, least + 24, 5),
            "commit_before_strobe": (least, least + 16, 4)}
    carried = sets["commit_in_strobe"][:2]
    variants = list(sets)
    hits, tries, applied = {}, [], {}
    boundary = 0
    while len(hits) < len(variants) and boundary < 10:
        while env.commit_pending:
            await env.clocks(16)
        await env.wait_columns_started(len(env.columns) + 1, 2 * length)
        await env.clocks(200)
        variant = next(v for v in variants if v not in hits)
        coarse, zoom, columns = sets[variant]
        if variant == "write_in_strobe":
            # a commit pending at the strobe must not take the write of that cycle
            await env.write(REG_SHOTS, shots_reg(coarse, zoom))
            await env.write(REG_COLUMNS, columns)
            await env.write(REG_CTRL, 1 << CTRL_COMMIT)
            strobe = await predicted_strobe(env)
            await env.write_at(strobe, REG_SHOTS, shots_reg(*carried))
        elif variant == "commit_in_strobe":
            await env.write(REG_COLUMNS, columns)
            strobe = await predicted_strobe(env)
            await env.write_at(strobe, REG_CTRL, 1 << CTRL_COMMIT)
        else:
            await env.write(REG_SHOTS, shots_reg(coarse, zoom))
            await env.write(REG_COLUMNS, columns)
            strobe = await predicted_strobe(env)
            await env.write_at(strobe - 1, REG_CTRL, 1 << CTRL_COMMIT)
        await env.clocks(20)
        hit = any(cycle == strobe for cycle, _ in env.strobes)
        tries.append((variant, strobe, hit))
        if hit:
            hits[variant] = strobe
        boundary += 1

    # a commit in the strobe cycle applies at the boundary after it
    while env.commit_pending:
        await env.clocks(16)
    for variant, strobe in hits.items():
        later = [cycle for cycle, _ in env.strobes if cycle > strobe]
        if variant == "commit_in_strobe":
            applied[variant] = later[0] if later else None
        else:
            applied[variant] = strobe
    await env.run_columns(len(env.columns) + 2, 2 * length, DRAIN_CYCLES)

    zoom = zoom_counts(env)
    wrong, seen = [], {}
    for column in env.columns:
        ctx = Context.from_registers(column.regs, env.num_ch)
        want = (ctx.shots_coarse, ctx.shots_zoom, ctx.columns)
        observed = (len(column.shots), zoom.get(column.serial), ctx.columns)
        if observed[:2] != want[:2]:
            wrong.append((column.serial, observed, want))
        seen[column.strobe_cycle] = observed
    missed = {variant: (cycle, seen.get(cycle)) for variant, cycle in applied.items()
              if seen.get(cycle) != sets[variant]}
    record_figures("commit_on_boundary", {
        "pass_min": least, "coarse_shots": [len(c.shots) for c in env.columns],
        "zoom_shots": zoom, "addresses": [c.shots[0].column for c in env.columns if c.shots],
        "tries": tries, "applied": applied, "strobes": [cycle for cycle, _ in env.strobes]})
    env.check(len(hits) == len(variants), f"variants not aligned with a strobe: {tries}")
    env.check(not wrong, f"columns whose shot counts are not their context's: {wrong}")
    env.check(not missed, f"columns after the commits without the committed set: {missed}")
    await conclude(env)


# =============================================================================
# 7 Host stall drops whole columns
# =============================================================================

@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_host_stall_drop(dut):
    least = pass_min(int(os.environ.get("BK_NUM_CH", "32")))
    env = await start(dut, mc.SEED_HOST_STALL, base_regs(shots=least), limit_cycles=320000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    drops_before = await env.read(REG_COL_DROPS)

    # Hold tready low until column 7 starts. The records of column j start in
    # period j + 3, so columns 0 and 1 fill both slots and at least columns 2
    # and 3 find none.
    env.stall(True)
    await env.enable(mc_source(env, scene, mc.SEED_HOST_STALL))
    await env.wait_columns_started(STALL_COLUMNS, (STALL_COLUMNS + 1) * CYCLES_COLUMN)
    released = env.cycle
    env.set_backpressure(0.3)
    await env.run_columns(STALL_COLUMNS + 3, 4 * CYCLES_COLUMN, DRAIN_CYCLES)

    drops = await env.read(REG_COL_DROPS) - drops_before
    missing = env.sb.missing_columns()
    raw = await env.read(REG_IRQ_RAW)
    # At PASS_MIN no boundary waits for the DSP path, so a late trigger
    # anywhere in the interleaved periods means accumulation paused.
    late, measured = interleaved_gaps(env)
    late_in_stall = [(cycle, extra) for cycle, extra in late if cycle < released]
    record_figures("host_stall_drop", {"pass_min": least, "dropped": drops,
                                       "missing": missing, "released_cycle": released,
                                       "triggers_measured": measured,
                                       "late_in_stall": late_in_stall[:6],
                                       "late": late[:6]})

    env.check(drops >= 2, f"{drops} columns dropped under the stall, at least 2 expected")
    env.check(drops == len(missing), f"COL_DROPS {drops}, columns missing {missing}")
    env.check(raw >> IRQ_COL_DROP & 1, "COL_DROP interrupt not raised")
    env.check(0 in env.sb.received and 1 in env.sb.received,
              "the two buffered columns are not delivered after the stall")
    env.check(missing == list(range(2, 2 + len(missing))),
              f"dropped columns {missing} are not the run from column 2")
    last = max(env.sb.expected)
    env.check(last in env.sb.received, "the columns after the stall are not delivered")
    env.check(not late_in_stall,
              f"{len(late_in_stall)} triggers late during the stall: {late_in_stall[:6]}")
    env.check(not late, f"{len(late)} triggers late while both passes run: {late[:6]}")
    await conclude(env)


# =============================================================================
# 8 Stop, abort and re-enable
# =============================================================================

@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_stop_abort_reenable(dut):
    env = await start(dut, mc.SEED_STOP_ABORT, base_regs(), limit_cycles=300000)
    scene = scenes.quiet_scene(env.num_ch)
    source = mc_source(env, scene, mc.SEED_STOP_ABORT)
    await env.enable(source)

    # stop in mid-column delivers every started column
    await env.wait_columns_started(2, 3 * CYCLES_COLUMN)
    await env.clocks(5000)
    await env.stop()
    await env.wait_idle(DRAIN_CYCLES)
    await env.wait_frames(len(env.columns), DRAIN_CYCLES)
    assert await env.read(REG_IRQ_RAW) >> IRQ_STOPPED & 1
    await env.write(REG_IRQ_RAW, 1 << IRQ_STOPPED)
    stopped_columns = len(env.columns)
    assert len(env.frames) == stopped_columns, \
        f"{len(env.frames)} columns delivered of {stopped_columns} started"

    # abort in mid-column drops the columns in flight whole
    env.sb.missing_allowed = True
    drops_before = await env.read(REG_COL_DROPS)
    await env.write(REG_CTRL, 1)
    env.running = True
    await env.wait_columns_started(stopped_columns + 2, 3 * CYCLES_COLUMN)
    await env.clocks(4000)
    await env.abort()
    await env.wait_idle(DRAIN_CYCLES)
    await env.clocks(2000)
    aborted_drops = await env.read(REG_COL_DROPS) - drops_before
    started = len(env.columns)

    # re-enable runs normally
    await env.write(REG_CTRL, 1)
    env.running = True
    await env.run_columns(started + 2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    missing = env.sb.missing_columns()
    delivered = sorted(env.sb.received)
    record_figures("stop_abort_reenable", {"stopped_columns": stopped_columns,
                                           "aborted_drops": aborted_drops,
                                           "missing": missing, "delivered": delivered})
    env.check(aborted_drops >= 1, "abort dropped no column")
    after = [seq for seq in range(started, len(env.columns)) if seq not in env.sb.received]
    env.check(not after, f"columns {after} after re-enable not delivered")
    await conclude(env)


# =============================================================================
# 9 Reset in mid-traffic
# =============================================================================

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    env = await start(dut, mc.SEED_RESET, base_regs(), limit_cycles=250000)
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_RESET))
    await env.wait_columns_started(2, 3 * CYCLES_COLUMN)
    await env.clocks(3000)

    # reset, then an APB read and a TDC event in the first cycle after it
    h = env.h
    h["reset_request"].value = 1
    await env.clocks(6)
    h["reset_request"].value = 0
    # rst_n rises at the next edge, so this cycle is the last one in reset
    await FallingEdge(dut.clk)
    assert h["rst_n"].value, "reset did not end when expected"
    # the first cycle with the reset released is the setup phase
    await first_cycle_access(env)

    # normal run after reset
    await env.configure(base_regs())
    await env.enable(mc_source(env, scene, mc.SEED_RESET + 1000))
    await env.run_columns(2, 12000 + 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.check(len(env.frames) >= 2, f"{len(env.frames)} columns delivered after reset")
    await conclude(env)


# Resets as short as one cycle, which section 1.2 of the interface
# specification allows, each 10 to 100 cycles after a trigger of column 1,
# with an APB read and a TDC event in the first cycle after it. Each comes
# once LASER_IDLE is nonzero, so the reset changes the idle count.
SEED_RESET_SHORT    = 221
RESET_SHORT_LENGTHS = (1, 1, None, None)      # None draws 1 to 3 cycles
RESET_SHORT_DELAY   = (10, 100)
RESET_SHORT_COLUMN  = 1
RESET_SHORT_LANE    = 4
IDLE_READ_EVERY     = 200         # cycles between LASER_IDLE reads until one is nonzero
IDLE_WAIT_LIMIT     = 200000


async def reset_pulse(env, length, before=None):
    """i_rst_n low for exactly length cycles from the next one; returns the first low cycle.

    before() is called in the cycle before the reset, as the request is deposited.
    """
    dut = env.dut
    h = env.h
    await FallingEdge(dut.clk)
    if not h["rst_n"].value:
        raise AssertionError(f"reset already low in cycle {env.now()}")
    first = env.now() + 1
    if before is not None:
        before()
    h["reset_request"].value = 1
    low = []
    for _ in range(length):
        await FallingEdge(dut.clk)
        low.append(int(h["rst_n"].value))
    h["reset_request"].value = 0
    await FallingEdge(dut.clk)
    if low != [0] * length or not h["rst_n"].value:
        raise AssertionError(f"rst_n {low} in the {length} cycles from {first}, then "
                             f"{int(h['rst_n'].value)}")
    return first


async def first_cycle_access(env):
    """An APB read of ID set up and a TDC event in the first cycle after a reset.

    Called at the falling edge of that cycle. The read's access phase must
    be ready and return ID, and the event must not be offered.
    """
    dut = env.dut
    h = env.h
    lane = RESET_SHORT_LANE
    h["apb_psel"].value = 1
    h["apb_penable"].value = 0
    h["apb_pwrite"].value = 0
    h["apb_paddr"].value = REG_ID
    h["force_valid"].value = 1 << lane
    h["force_time"].value = 300 << (16 * lane)
    await FallingEdge(dut.clk)
    h["apb_penable"].value = 1
    h["force_valid"].value = 0
    await Timer(2, "ns")
    ready = int(dut.apb_pready.value)
    data = dut.apb_prdata.value.to_unsigned()
    await RisingEdge(dut.clk)
    h["apb_psel"].value = 0
    h["apb_penable"].value = 0
    env.check(ready == 1, "APB access in the first cycle after reset not ready")
    env.check(data == ID_VALUE, f"ID read {data:#x} in the first cycle after reset")
    await env.clocks(4)
    await env.write(REG_CNT_SEL, lane)
    await env.clocks(2)
    offered = await env.read(REG_CNT_OFFERED)
    env.check(offered == 0, f"event in the first cycle after reset offered ({offered})")


async def idle_counted(env, where, limit=IDLE_WAIT_LIMIT):
    """LASER_IDLE read until it is nonzero, each read against the idle cycles of the triggers.

    The count only grows until the next reset, so a reset after a nonzero
    read meets a nonzero count. A read that meets a trigger is taken again.
    """
    end = env.now() + limit
    while env.now() < end:
        start = env.now()
        value = await env.read(REG_LASER_IDLE)
        stop = env.now()
        env.bind_pending_seq()
        shots = [shot for shot in env.shots if shot.trig_cycle <= stop]
        if any(shot.trig_cycle >= start for shot in shots):
            await env.clocks(8)
            continue
        unbound = [shot.trig_cycle for shot in shots if shot.period is None]
        counted = {shot.trig_cycle for shot in shots
                   if shot.period is not None and shot.period.column is not None}
        want = trigger_timing(env.runs, counted)["idle"]
        env.check(not unbound and value == want,
                  f"{where}: LASER_IDLE {value} read in cycles {start} to {stop}, the "
                  f"triggers before give {want} (unbound triggers {unbound})")
        if value:
            env.log.info("%s: LASER_IDLE %d in cycle %d", where, value, start)
            return value
        await env.clocks(IDLE_READ_EVERY)
    env.sb.error(f"{where}: LASER_IDLE still 0 after {limit} cycles, no idle cycle counted "
                 "before the reset")
    return 0


async def reset_after_trigger(env, rng, length, where, before=None):
    """One reset of length cycles 10 to 100 cycles after a trigger of column 1,
    once idle cycles are counted."""
    await idle_counted(env, where)
    base = len(env.shots)
    pick = int(rng.integers(1, 30))
    delay = int(rng.integers(RESET_SHORT_DELAY[0], RESET_SHORT_DELAY[1] + 1))
    while True:
        shots = [shot for shot in env.shots[base:] if shot.column == RESET_SHORT_COLUMN]
        if len(shots) >= pick:
            break
        await env.clocks(4)
    shot = shots[pick - 1]
    if env.now() > shot.trig_cycle + delay - 3:
        raise AssertionError(f"{where}: trigger of cycle {shot.trig_cycle} seen too late")
    while env.now() < shot.trig_cycle + delay - 2:
        await FallingEdge(env.dut.clk)
    column = env.h["column"].value.to_unsigned()
    first = await reset_pulse(env, length, before)
    env.check(first - shot.trig_cycle == delay and column == RESET_SHORT_COLUMN,
              f"{where}: reset from cycle {first}, {first - shot.trig_cycle} after the "
              f"trigger of cycle {shot.trig_cycle}, with o_column {column}")
    later = [s.trig_cycle for s in env.shots if shot.trig_cycle < s.trig_cycle < first]
    env.check(not later, f"{where}: triggers {later} between the trigger and the reset")
    env.log.info("%s: reset of %d cycles from cycle %d, %d after the trigger of column %d "
                 "in cycle %d", where, length, first, delay, column, shot.trig_cycle)
    return first


def fresh_scoreboard(env):
    """Scoreboard started again after a reset, with the errors so far.

    The scoreboard keeps the columns it has checked across a reset, and the
    sequence numbers restart at 0, so a column checked before an earlier
    reset would be taken for a second read of the same column.
    """
    from bk_top_scoreboard import Scoreboard
    errors = env.sb.errors
    env.sb = Scoreboard(env)
    env.sb.errors = errors
    env.errors = errors
    env.frames = []
    env.frame_end_cycles = []


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_reset_short(dut):
    """Resets of one to three cycles after a trigger of column 1, then a run against the model."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    regs = base_regs(shots=pass_min(num_ch), columns=3)
    env = await start(dut, SEED_RESET_SHORT, regs, limit_cycles=400000)
    rng = np.random.default_rng(SEED_RESET_SHORT)
    scene = scenes.quiet_scene(env.num_ch)
    resets = []
    for episode, length in enumerate(RESET_SHORT_LENGTHS):
        length = length or int(rng.integers(1, 4))
        await env.enable(mc_source(env, scene, SEED_RESET_SHORT + 100 * episode))
        first = await reset_after_trigger(env, rng, length, f"reset {episode}")
        await first_cycle_access(env)
        fresh_scoreboard(env)
        resets.append((length, first))
        await env.configure(regs)
        await env.write(REG_DITHER, (LFSR_SEED << 16) | 1)

    # normal run after the last reset
    await env.enable(mc_source(env, scene, SEED_RESET_SHORT + 1000))
    await env.run_columns(2, 12000 + 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.check(len(env.frames) >= 2, f"{len(env.frames)} columns delivered after reset")
    await conclude(env, "reset_short", {"resets": resets})


# =============================================================================
# 10 Design-review cases
# =============================================================================

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_pre_gate_ambient(dut):
    """Entry records keep the pre-pulse ambient right at 20 Mcps."""
    await _pre_gate_ambient(dut, "pre_gate_ambient", mc.SEED_PRE_GATE, stride=4,
                            columns=2)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pre_gate_ambient_wide(dut):
    """The same measurement on all 32 channels over three columns (96 samples)."""
    await _pre_gate_ambient(dut, "pre_gate_ambient_wide", mc.SEED_PRE_GATE_WIDE,
                            stride=1, columns=3)


async def _pre_gate_ambient(dut, name, seed, stride, columns):
    hist_start = 1023
    env = await start(dut, seed, base_regs(hist_start=hist_start),
                      limit_cycles=(columns + 1) * 75000)
    flooded = set(range(0, env.num_ch, stride))
    scene = scenes.flood_scene(env.num_ch, flooded, rate_mcps=scenes.BRIGHT_MCPS,
                               hist_start=hist_start)
    await env.enable(mc_source(env, scene, seed))
    await env.run_columns(columns, (columns + 1) * CYCLES_COLUMN, DRAIN_CYCLES)

    truth = scenes.BRIGHT_MCPS * 1e6 * 16 * mc.LSB_S   # photons per bin and shot
    measured, without_entries, bound_errors = [], [], []
    for result in env.sb.results.values():
        ctx = result.ctx
        first, last = ambient_gate(ctx)
        for ch in flooded:
            out = corrected(ctx, ch, result.model.hist)
            amb = ambient_sum(ctx, out) / (ctx.pre_len * 2048)
            measured.append(amb)
            rate = corrected_float(ctx, ch, result.model.hist)[first:last + 1]
            exact = np.nansum(rate) * 2048
            if abs(ambient_sum(ctx, out) - exact) > ambient_bound_lsb(ctx):
                bound_errors.append((ch, ambient_sum(ctx, out), exact))
            hist = result.model.hist
            plain = corrected_float(ctx.copy(), ch, _without_entries(hist, ch))[first:last + 1]
            without_entries.append(float(np.nanmean(plain)))
    error = float(np.mean(measured)) / truth - 1.0
    error_plain = float(np.mean(without_entries)) / truth - 1.0
    spread = float(np.std(measured)) / truth
    record_figures(name, {"truth_per_bin": truth,
                                        "mean_error": round(error, 4),
                                        "spread": round(spread, 4),
                                        "error_without_entries": round(error_plain, 4),
                                        "samples": len(measured)})
    dut._log.info("ambient error %.2f%% (spread %.2f%%), without entries %.2f%%",
                  100 * error, 100 * spread, 100 * error_plain)
    env.check(not bound_errors, f"A_sum outside the float bound: {bound_errors[:4]}")
    env.target(abs(error) < 0.05, f"ambient mean error {error:.3f}")
    await conclude(env)


def _without_entries(hist, ch):
    import copy
    plain = copy.deepcopy(hist)
    plain.span[ch][:] = 0
    plain.gate[ch][:] = 0
    return plain


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_flood_echo_live_floor(dut):
    """20 Mcps on every channel: echo near 100 m found, no spike becomes a peak."""
    env = await start(dut, mc.SEED_FLOOD_ECHO, base_regs(shots=128), limit_cycles=200000)
    targets = set(range(0, env.num_ch, 2))
    scene = scenes.flood_scene(env.num_ch, set(range(env.num_ch)),
                               rate_mcps=scenes.BRIGHT_MCPS, target_m=100.0,
                               target_channels=targets)
    await env.enable(mc_source(env, scene, mc.SEED_FLOOD_ECHO))
    await env.run_columns(2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    want = expected_bin(scene, 0, 100.0) - 64
    low_live = []
    tally = {}
    for source_name, columns in (("design", echoes_of(env)), ("model", model_echoes(env))):
        found, phantom = 0, []
        for seq, per_channel in columns.items():
            result = env.sb.results.get(seq)
            for ch in range(env.num_ch):
                bins = [echo_bins(e) for e in per_channel.get(ch, [])]
                if ch in targets and any(abs(b - want) <= 2 for b in bins):
                    found += 1
                others = [b for b in bins if abs(b - want) > 2]
                if others:
                    phantom.append((seq, ch, others))
                if source_name == "design" and result is not None:
                    out = corrected(result.ctx, ch, result.model.hist)
                    for b in bins:
                        if not 0 <= b < RANGE_BINS:
                            low_live.append((seq, ch, b))
                        elif out.live[64 + b] < max(result.ctx.live_floor, 1):
                            low_live.append((seq, ch, b))
        tally[source_name] = (found, phantom)
    found, phantom = tally["design"]
    total = len(targets) * len(env.frames)
    record_figures("flood_echo_live_floor", {
        "found": found, "of": total, "phantom": len(phantom),
        "model_found": tally["model"][0], "model_phantom": len(tally["model"][1])})
    env.check(not low_live, f"echoes on bins under the live floor: {low_live[:4]}")
    env.check(found == total, f"100 m echo found in {found} of {total} channel-columns")
    await conclude(env)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_clear_many_columns(dut):
    """Truncation and entry memories cleared for both engines over many columns."""
    env = await start(dut, mc.SEED_CLEAR_MANY, base_regs(hist_start=1000),
                      limit_cycles=350000)
    flooded = set(range(0, env.num_ch, 3))
    scene = scenes.flood_scene(env.num_ch, flooded, rate_mcps=scenes.SUNLIGHT_MCPS,
                               hist_start=1000)
    await env.enable(mc_source(env, scene, mc.SEED_CLEAR_MANY))
    await env.run_columns(8, 10 * CYCLES_COLUMN, DRAIN_CYCLES)
    trunc = [int(r.model.hist.trunc.sum()) for r in env.sb.results.values()]
    entries = [int(r.model.hist.span.sum()) for r in env.sb.results.values()]
    record_figures("clear_many_columns", {"columns": len(env.sb.results),
                                          "trunc_per_column": trunc,
                                          "span_entries_per_column": entries})
    env.check(len(env.sb.results) >= 8, f"{len(env.sb.results)} columns checked")
    env.check(min(trunc) > 0 and min(entries) > 0, "a column without truncations or entries")
    await conclude(env)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_context_in_flight(dut):
    """A commit of N, G and gates with a column in flight leaves that column alone."""
    env = await start(dut, mc.SEED_CONTEXT_FLIGHT, base_regs(), limit_cycles=200000)
    scene = scenes.flood_scene(env.num_ch, set(range(0, env.num_ch, 5)),
                               rate_mcps=scenes.SUNLIGHT_MCPS)
    await env.enable(mc_source(env, scene, mc.SEED_CONTEXT_FLIGHT))
    await env.wait_columns_started(1, 10000)
    await env.clocks(3000)
    await env.write(REG_SHOTS, shots_reg(96))
    await env.write(REG_ADMIT, (2 << 8) | 2)
    for ch in range(0, env.num_ch, 2):
        await env.write(reg_gate(ch), (400 << 16) | 20)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    await env.run_columns(3, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    seen = [len(column.shots) for column in env.columns[:3]]
    record_figures("context_in_flight", {"shots_per_column": seen})
    env.check(seen == [SHOTS_DEFAULT, 96, 96], f"shots per column {seen}")
    await conclude(env)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_stop_disable_channel(dut):
    """Disabling a flooded channel with queued events still releases the bank."""
    env = await start(dut, mc.SEED_CHANNEL_DISABLE, base_regs(), limit_cycles=250000)
    flooded = {3, 19}
    scene = scenes.flood_scene(env.num_ch, flooded, rate_mcps=scenes.SUNLIGHT_MCPS)
    await env.enable(mc_source(env, scene, mc.SEED_CHANNEL_DISABLE))
    await env.wait_columns_started(1, 10000)
    await env.write(REG_CHAN_EN, 0xFFFFFFFF & ~((1 << 3) | (1 << 19)))
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    await env.wait_columns_started(3, 4 * CYCLES_COLUMN)
    await env.stop()
    await env.wait_idle(DRAIN_CYCLES)
    await env.wait_frames(env.sb.expected_frame_count(), DRAIN_CYCLES)
    first_run = len(env.columns)

    await env.write(REG_CTRL, 1)
    env.running = True
    await env.run_columns(first_run + 2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.check(len(env.frames) == len(env.columns),
              f"{len(env.frames)} columns delivered of {len(env.columns)}")
    await conclude(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_bright_saturated_echo(dut):
    """A target firing on every live shot at 128 shots is a saturated echo."""
    env = await start(dut, mc.SEED_BRIGHT_128, base_regs(shots=128), limit_cycles=170000)
    scene = scenes.quiet_scene(env.num_ch)
    scene.channels[6].targets = [mc.Target(40.0, photons=10.0, pulse_ns=0.2)]
    t = scene.hist_start + 1024 + range_to_lsb(40.0)
    scene.channels[6].targets[0].range_m += (8 - (t % 16)) * mc.LSB_S * mc.C_LIGHT / 2
    await env.enable(mc_source(env, scene, mc.SEED_BRIGHT_128))
    await env.run_columns(2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    want = expected_bin(scene, 6, scene.channels[6].targets[0].range_m) - 64
    for seq, per_channel in echoes_of(env).items():
        echoes = per_channel.get(6, [])
        near = [e for e in echoes if abs(echo_bins(e) - want) <= 1]
        env.check(near, f"column {seq}: bright target not reported ({echoes})")
        env.check(any(e.saturated for e in near), f"column {seq}: echo not flagged saturated")
    await conclude(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_late_gate(dut):
    """A gate opening at 10 m keeps the pre-pulse ambient and gives no phantom echo."""
    gate_bin = int(range_to_lsb(10.0)) >> 4
    gated = [ch for ch in (1, 2, 12, 21, 27) if ch < 32]
    extra = {reg_gate(ch): (703 << 16) | gate_bin for ch in gated}
    env = await start(dut, mc.SEED_LATE_GATE, base_regs(extra=extra), limit_cycles=120000)
    gated = [ch for ch in gated if ch < env.num_ch]
    scene = scenes.late_gate_scene(env.num_ch, set(gated))
    await env.enable(mc_source(env, scene, mc.SEED_LATE_GATE))
    await env.run_columns(2, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    want = expected_bin(scene, 0, 60.0) - 64
    for seq, per_channel in echoes_of(env).items():
        result = env.sb.results[seq]
        for ch in gated:
            bins = [echo_bins(e) for e in per_channel.get(ch, [])]
            env.check(all(b >= gate_bin for b in bins),
                      f"column {seq} ch {ch}: echoes before the gate at {gate_bin}: {bins}")
            out = corrected(result.ctx, ch, result.model.hist)
            env.check(ambient_sum(result.ctx, out) > 0, f"ch {ch}: no pre-pulse ambient")
            env.check(result.model.hist.gate[ch].sum() > 0, f"ch {ch}: no gate entry records")
    await conclude(env)


# =============================================================================
# 11 Detection rule: false echoes and the strongest echo
# =============================================================================

K_DEFAULT       = 0x50
TAIL_K5         = 2.9e-7       # one-sided Gaussian tail at k = 5, datapath 6.6
RANGE_BINS      = 704
XT_RANGE        = 32


def poisson_limit(mean, probability=1e-3):
    """Smallest count m with P(X > m) below probability for a Poisson mean."""
    term = math.exp(-mean)
    total = term
    count = 0
    while 1.0 - total >= probability:
        count += 1
        term *= mean / count
        total += term
    return count


def all_echoes(env):
    """(sequence, channel, echo) of every received echo."""
    return [(seq, ch, echo) for seq, per_channel in echoes_of(env).items()
            for ch, echoes in per_channel.items() for echo in echoes]


async def false_echo_run(dut, name, seed, rate_mcps, columns):
    regs = base_regs(shots=128, columns=4)
    regs[REG_SHOTS] = shots_reg(128, ZOOM_SHORT)
    env = await start(dut, seed, regs, limit_cycles=(columns + 4) * 40000)
    scene = scenes.dark_scene(env.num_ch, rate_mcps)
    await env.enable(mc_source(env, scene, seed))
    await env.run_columns(columns, (columns + 2) * CYCLES_COLUMN, DRAIN_CYCLES)
    channel_columns = len(env.frames) * env.num_ch
    echoes = all_echoes(env)
    bound = TAIL_K5 * RANGE_BINS * channel_columns
    limit = poisson_limit(bound)
    figures = {"ambient_mcps": rate_mcps, "channel_columns": channel_columns,
               "false_echoes": len(echoes), "per_channel_column": len(echoes) / max(1, channel_columns),
               "specified_mean": bound, "allowed": limit,
               "first": [(seq, ch, echo_bins(echo)) for seq, ch, echo in echoes[:8]]}
    env.check(channel_columns >= columns * env.num_ch,
              f"{channel_columns} channel-columns received")
    env.check(len(echoes) <= limit,
              f"{len(echoes)} false echoes in {channel_columns} channel-columns, at most "
              f"{limit} for a mean of {bound:.3g} at the specified {TAIL_K5:g} per bin")
    await conclude(env, name, figures)


# The false-echo and canceller runs count echoes of the coarse pass (the
# first R bins are never zoomed), so their zoom passes are the shortest
# that a commit takes.
ZOOM_SHORT = pass_min(int(os.environ.get("BK_NUM_CH", "32")))

# columns that fit in about three minutes of simulation
FALSE_ECHO_COLUMNS_QUIET  = 10
FALSE_ECHO_COLUMNS_BRIGHT = 6


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_false_echo_quiet(dut):
    """No target at 2 Mcps on every channel: false echoes against the rate of section 6.6."""
    await false_echo_run(dut, "false_echo_quiet", mc.SEED_FALSE_QUIET, scenes.QUIET_MCPS,
                         FALSE_ECHO_COLUMNS_QUIET)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_false_echo_bright(dut):
    """No target at 20 Mcps on every channel: false echoes against the rate of section 6.6."""
    await false_echo_run(dut, "false_echo_bright", mc.SEED_FALSE_BRIGHT, scenes.BRIGHT_MCPS,
                         FALSE_ECHO_COLUMNS_BRIGHT)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_strongest_100m(dut):
    """At 20 Mcps a target at 100 m is the strongest echo of its channel in every column."""
    regs = base_regs(shots=128, columns=4)
    env = await start(dut, mc.SEED_STRONGEST_100M, regs, limit_cycles=350000)
    scene = scenes.target_scene(env.num_ch, scenes.BRIGHT_MCPS, 100.0)
    await env.enable(mc_source(env, scene, mc.SEED_STRONGEST_100M))
    await env.run_columns(4, 6 * CYCLES_COLUMN, DRAIN_CYCLES)
    want = expected_bin(scene, 0, 100.0) - 64
    weak, missing = [], []
    for seq, per_channel in echoes_of(env).items():
        for ch in range(env.num_ch):
            echoes = per_channel.get(ch, [])
            near = [e for e in echoes if abs(echo_bins(e) - want) <= 2]
            if not near:
                missing.append((seq, ch, [echo_bins(e) for e in echoes]))
                continue
            strongest = max(echoes, key=lambda e: e.intensity)
            if strongest not in near:
                weak.append((seq, ch, echo_bins(strongest), strongest.intensity,
                             max(e.intensity for e in near)))
    figures = {"channel_columns": len(env.frames) * env.num_ch, "missing": len(missing),
               "not_strongest": len(weak)}
    env.check(not missing, f"100 m target missing in {len(missing)} channel-columns: "
                           f"{missing[:4]}")
    env.check(not weak, f"100 m target not the strongest echo: {weak[:4]}")
    await conclude(env, "strongest_100m", figures)


# =============================================================================
# 12 Sequencer: interleave, laser idle and the per-column rate limit
# =============================================================================

def dim_scene(num_ch):
    """Little light, so the run costs the simulator and not the monitor."""
    channels = {ch: mc.Channel(ambient_mcps=0.1, targets=[mc.Target(40.0, photons=0.5)])
                for ch in range(num_ch)}
    return mc.Scene(channels=channels)


def interleaved_gaps(env, run_index=0):
    """Trigger gaps beyond 112 + d in periods that carry both passes."""
    from bk_top_env import dithers
    run = env.runs[run_index]
    draws = dithers(run)
    cycles = [cycle for cycle, _ in run.triggers]
    full = {shot.trig_cycle for period in env.periods
            if period.run == run_index and period.column is not None
            and env.zoom_column(period) is not None for shot in period.shots}
    late = []
    for index in range(1, len(cycles)):
        if cycles[index] in full and cycles[index - 1] in full:
            extra = cycles[index] - cycles[index - 1] - 112 - draws[index - 1]
            if extra:
                late.append((cycles[index], extra))
    return late, len(full)


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def test_laser_never_idles(dut):
    """128 coarse and 128 zoom shots, four columns, two sweeps and the wrap, dither on."""
    columns = 4
    env = await start(dut, mc.SEED_LASER_SWEEP, base_regs(shots=128, columns=columns),
                      limit_cycles=(3 * columns + 4) * 31000)
    await env.enable(mc_source(env, dim_scene(env.num_ch), mc.SEED_LASER_SWEEP))
    await env.run_columns(2 + 2 * columns + 1, (2 * columns + 4) * 31000, DRAIN_CYCLES)
    late, measured = interleaved_gaps(env)
    figures = {"triggers_measured": measured, "late_triggers": len(late),
               "idle_in_interleave": sum(extra for _, extra in late),
               "first_late": late[:6]}
    env.check(measured >= 2 * columns * 256, f"only {measured} interleaved triggers")
    env.check(not late, f"{len(late)} triggers late while both passes run: {late[:6]}")
    await conclude(env, "laser_never_idles", figures)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_column_count_change(dut):
    """A commit changes the column count in mid-run; addresses and zoom passes follow."""
    regs = base_regs(columns=4)
    env = await start(dut, mc.SEED_COLUMN_CHANGE, regs, limit_cycles=600000)
    await env.enable(mc_source(env, dim_scene(env.num_ch), mc.SEED_COLUMN_CHANGE))
    await env.wait_columns_started(5, 8 * CYCLES_COLUMN)
    await env.write(REG_COLUMNS, 3)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    await env.wait_columns_started(10, 8 * CYCLES_COLUMN)
    await env.write(REG_COLUMNS, 6)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    await env.run_columns(17, 10 * CYCLES_COLUMN, DRAIN_CYCLES)
    addresses = [column.shots[0].column for column in env.columns if column.shots]
    await conclude(env, "column_count_change", {"addresses": addresses})


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_few_columns(dut):
    """Column counts 1, 2 and 3: the rate limit may hold the trigger but is never exceeded."""
    env = await start(dut, mc.SEED_FEW_COLUMNS, base_regs(columns=1),
                      limit_cycles=1100000)
    source = mc_source(env, dim_scene(env.num_ch), mc.SEED_FEW_COLUMNS)

    # At one or two columns both passes of a period fire one address, so the
    # rate limit of one trigger per 256 cycles sets the length of the running
    # period and of the two zoom-only periods that a stop leaves.
    drain = DRAIN_CYCLES + 4 * SHOTS_DEFAULT * 256
    started = 0
    for count in (1, 2, 3):
        if count > 1:
            await env.write(REG_COLUMNS, count)
            await env.write(REG_CTRL, 1 << CTRL_COMMIT)
            await env.write(REG_CTRL, 1)
        else:
            await env.enable(source)
        started += 6
        await env.run_columns(started, 12 * CYCLES_COLUMN, drain)
        started = len(env.columns)
    from bk_top_env import trigger_timing
    timing = trigger_timing(env.runs)
    figures = {"idle_per_run": timing["per_run"],
               "triggers_per_column": {c: len(t) for c, t in timing["by_column"].items()}}
    await conclude(env, "few_columns", figures)


# The token bucket of column 0 runs empty after about 115,000 cycles of
# firing at the 224-cycle interval, and a trigger of a period then waits for
# its column's next refill (datapath specification, section 2.3). The phase
# of the refill tick is not specified, so the test fits it, and the order of
# a refill and a trigger at a full bucket, to the triggers inside the periods
# and then holds every trigger, the first of each period included, to the
# earliest cycle that the limit allows.
SEED_RATE_EMPTY  = 220
RATE_READ_AFTER  = 40            # LASER_IDLE read this long after a period's first trigger
RATE_EMPTY_AFTER = 125000        # the bucket of column 0 is empty from here on


class RateModel:
    """Token bucket and interval of one column, from section 2.3 of the datapath specification.

    A refill is due in every cycle c with c % RATE_REFILL_CYC == phase and can
    be taken by a trigger in c. At a full bucket the refill of a trigger
    cycle is lost when lost_at_full is set, and kept otherwise.
    """

    def __init__(self, phase, lost_at_full):
        self.phase = phase
        self.lost_at_full = lost_at_full
        self.tokens = RATE_BUCKET_DEPTH
        self.applied = None          # refills applied up to this cycle
        self.last = None             # cycle of the last trigger

    def _refills(self, first, last):
        """Refill cycles in first..last."""
        if last < first:
            return 0
        start = first + (self.phase - first) % RATE_REFILL_CYC
        return 0 if start > last else (last - start) // RATE_REFILL_CYC + 1

    def _due(self, cycle):
        return cycle % RATE_REFILL_CYC == self.phase

    def _before(self, cycle):
        """Tokens at the start of cycle, before its own refill."""
        if self.applied is None:
            return self.tokens
        return min(RATE_BUCKET_DEPTH, self.tokens + self._refills(self.applied + 1, cycle - 1))

    def earliest(self, cycle):
        """First cycle from cycle on in which the limit lets the column fire."""
        if self.last is not None:
            cycle = max(cycle, self.last + RATE_MIN_INTERVAL)
        if self._before(cycle) or self._due(cycle):
            return cycle
        return cycle + (self.phase - cycle) % RATE_REFILL_CYC

    def fire(self, cycle):
        """A trigger in cycle; False when the limit does not allow it."""
        allowed = self.earliest(cycle) == cycle
        tokens = self._before(cycle)
        if self._due(cycle):
            tokens = min(RATE_BUCKET_DEPTH, tokens + 1) if self.lost_at_full \
                else min(RATE_BUCKET_DEPTH + 1, tokens + 1)
        self.tokens = min(RATE_BUCKET_DEPTH, max(0, tokens - 1))
        self.applied = cycle
        self.last = cycle
        return allowed


def rate_replay(triggers, phase, lost_at_full):
    """The limit's earliest cycle for every trigger after the first, each from the ones before."""
    model = RateModel(phase, lost_at_full)
    earliest = [triggers[0]]
    model.fire(triggers[0])
    for cycle in triggers[1:]:
        earliest.append(model.earliest(model.last + SHOT_CYCLES))
        model.fire(cycle)
    return earliest


def rate_chain(first, count, phase, lost_at_full):
    """Trigger cycles that the limit alone gives one column firing count times from first."""
    model = RateModel(phase, lost_at_full)
    cycles = [first]
    model.fire(first)
    while len(cycles) < count:
        cycles.append(model.earliest(cycles[-1] + SHOT_CYCLES))
        model.fire(cycles[-1])
    return cycles


async def idle_reads(env, reads, done):
    """LASER_IDLE read shortly after the first trigger of every period."""
    seen = 0
    while not done.is_set():
        await env.clocks(16)
        periods = [period for period in env.periods if period.shots]
        while seen < len(periods) and not done.is_set():
            first = periods[seen].shots[0].trig_cycle
            seen += 1
            if env.cycle > first + RATE_READ_AFTER:
                continue
            await env.clocks(first + RATE_READ_AFTER - env.cycle)
            start = env.cycle
            value = await env.read(REG_LASER_IDLE)
            reads.append((first, start, env.cycle, value))


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_rate_limit_empty_bucket(dut):
    """One column without dither until its bucket is empty: every trigger at the earliest
    cycle of the rate limit, the first of a period included, and LASER_IDLE only what it forces."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    rng = np.random.default_rng(SEED_RATE_EMPTY)
    if num_ch == 32:
        coarse, zoom = (int(value) for value in rng.integers(84, 87, size=2))
    else:
        coarse = zoom = 64
    env = await start(dut, SEED_RATE_EMPTY, base_regs(shots=coarse, zoom=zoom, columns=1),
                      dither=False, limit_cycles=420000)
    await env.enable(mc_source(env, dim_scene(num_ch), SEED_RATE_EMPTY))

    reads = []
    done = Event()
    reader = cocotb.start_soon(idle_reads(env, reads, done))
    while env.cycle < RATE_EMPTY_AFTER:
        await env.clocks(1000)
    drain = DRAIN_CYCLES + 3 * zoom * RATE_REFILL_CYC
    await env.run_columns(len(env.columns) + 1, (coarse + zoom) * RATE_REFILL_CYC + 4000, drain)
    done.set()
    await reader

    # the trigger port, the periods and the counted triggers
    env.check(len(env.runs) == 1, f"{len(env.runs)} runs")
    triggers = [cycle for cycle, _ in env.runs[0].triggers]
    columns = {column for _, column in env.runs[0].triggers}
    env.check(columns == {0}, f"triggers fire columns {sorted(columns)}")
    firsts = {period.shots[0].trig_cycle: period for period in env.periods if period.shots}
    counted = env.coarse_trigger_cycles()
    inside = [index for index, cycle in enumerate(triggers) if index and cycle not in firsts]

    # refill phase and order that explain the triggers inside the periods
    fits = []
    for phase in range(RATE_REFILL_CYC):
        for lost_at_full in (False, True):
            earliest = rate_replay(triggers, phase, lost_at_full)
            if all(triggers[index] == earliest[index] for index in inside):
                fits.append((phase, lost_at_full))
    held_inside = [index for index in inside
                   if triggers[index] - triggers[index - 1] > RATE_MIN_INTERVAL]
    env.check(len(held_inside) >= 20, f"only {len(held_inside)} triggers inside a period "
              "waited for a refill, the bucket did not run empty")
    if not fits:
        env.sb.error("no refill phase lets every trigger inside a period come at the "
                     "earliest cycle of the rate limit")
        phase, lost_at_full = 0, False
    else:
        phase, lost_at_full = fits[0]
    phases = sorted({fit[0] for fit in fits})
    env.check(len(phases) <= 1, f"refill phases {phases} all fit, the run does not pin one")

    # every trigger against the limit, the first of each period included
    earliest = rate_replay(triggers, phase, lost_at_full)
    late = []
    held_firsts = []
    for index in range(1, len(triggers)):
        cycle, want = triggers[index], earliest[index]
        period = firsts.get(cycle)
        if period is not None and want - triggers[index - 1] > RATE_MIN_INTERVAL:
            held_firsts.append((period.serial, cycle))
        if cycle != want:
            kind = "zoom-only " if period is not None and period.column is None else ""
            where = f"first trigger of {kind}period {period.serial}" if period is not None \
                else f"trigger {index}"
            late.append(f"{where} in cycle {cycle}, {cycle - triggers[index - 1]} cycles "
                        f"after the one before, the limit allows cycle {want} "
                        f"({want - triggers[index - 1]} after)")
    for text in late[:8]:
        env.sb.error(f"rate limit: {text}")
    if len(late) > 8:
        env.sb.error(f"rate limit: {len(late) - 8} more triggers off the earliest cycle")
    env.check(len(held_firsts) >= 2, f"only {len(held_firsts)} first triggers of a period "
              f"wait for a refill ({held_firsts})")

    # LASER_IDLE from the triggers that the limit alone gives
    chain = rate_chain(triggers[0], len(triggers), phase, lost_at_full)
    idle = [0]
    for index in range(1, len(chain)):
        step = chain[index] - chain[index - 1] - SHOT_CYCLES if triggers[index] in counted else 0
        idle.append(idle[-1] + step)
    checked = []
    for first, begin, end, value in reads:
        index = triggers.index(first)
        if index + 1 < len(triggers) and triggers[index + 1] <= end:
            env.sb.error(f"LASER_IDLE read in cycles {begin} to {end} meets the trigger in "
                         f"cycle {triggers[index + 1]}")
            continue
        checked.append(first)
        env.check(value == idle[index],
                  f"LASER_IDLE {value} after the first trigger of a period in cycle {first}, "
                  f"the limit alone forces {idle[index]}")
    unread = [cycle for _, cycle in held_firsts if cycle not in checked]
    env.check(len(checked) > 0 and not unread,
              f"LASER_IDLE read after {len(checked)} first triggers of a period, not after "
              f"the held ones in cycles {unread}")
    read = await env.read(REG_LASER_IDLE)
    env.check(read == idle[-1], f"LASER_IDLE {read} at the end, the limit alone forces "
              f"{idle[-1]}")

    figures = {"passes": [coarse, zoom], "triggers": len(triggers),
               "refill_phase": phase, "refill_lost_at_full": lost_at_full,
               "fits": len(fits), "held_inside": len(held_inside),
               "first_held_inside": triggers[held_inside[0]] if held_inside else None,
               "held_first_triggers": held_firsts, "late_triggers": len(late),
               "idle_reads": len(checked), "laser_idle": read}
    env.log.info("rate limit figures %s", figures)
    await conclude(env, "rate_limit_empty_bucket", figures)


# =============================================================================
# 13 Crosstalk canceller
# =============================================================================

def xt_ctrl(range_bins=XT_RANGE, adapt=1, hold=4, dt_gain=0x08):
    return (dt_gain << 24) | (hold << 16) | (adapt << 8) | range_bins


def xt_step(mu=0x2000, eps=0x0100):
    return (eps << 16) | mu


def near_echoes(env, seqs, limit=XT_RANGE):
    """Received echoes inside the first limit range bins, by column."""
    found = []
    for seq, per_channel in echoes_of(env).items():
        if seq in seqs:
            for ch, echoes in per_channel.items():
                found += [(seq, ch, echo_bins(e)) for e in echoes if echo_bins(e) < limit]
    return found


async def glass_run(dut, seed, scene_of, columns, cal_columns, shots=SHOTS_DEFAULT,
                    extra=None, limit_cycles=None, before_run=None, zoom=None):
    regs = base_regs(shots=shots, columns=4, extra=extra)
    regs[REG_SHOTS] = shots_reg(shots, zoom or ZOOM_SHORT)
    env = await start(dut, seed, regs,
                      limit_cycles=limit_cycles or (columns + 4) * CYCLES_COLUMN)
    scene = scene_of(env.num_ch)
    await env.calibrate(cal_columns)
    if before_run is not None:
        await before_run(env)
    await env.enable(mc_source(env, scene, seed))
    return env, scene


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_xt_glass_calibrate(dut):
    """Calibration over target-free columns, then the glass return is cancelled."""
    cal = 4
    env, _ = await glass_run(dut, mc.SEED_XT_GLASS,
                             lambda n: scenes.glass_scene(n, 0.25), 10, cal)
    await env.run_columns(10, 12 * CYCLES_COLUMN, DRAIN_CYCLES)
    before = near_echoes(env, range(cal))
    after = near_echoes(env, range(cal, len(env.columns)))
    figures = {"glass_echoes_during_calibration": len(before),
               "near_echoes_after": len(after), "columns": len(env.frames)}
    env.check(before, "the glass return gave no echo before the canceller learned it")
    env.check(not after, f"echoes in the first {XT_RANGE} bins after calibration: {after[:6]}")
    await conclude(env, "xt_glass_calibrate", figures)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_xt_frozen(dut):
    """With adaptation off after calibration the weights stay as calibrated."""
    cal = 3
    env, _ = await glass_run(dut, mc.SEED_XT_FROZEN,
                             lambda n: scenes.glass_scene(n, 0.3), 9, cal)
    await env.wait_columns_started(cal + 1, 6 * CYCLES_COLUMN)
    await env.write(REG_XT_CTRL, xt_ctrl(adapt=0))
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    await env.run_columns(9, 10 * CYCLES_COLUMN, DRAIN_CYCLES)
    results = [env.sb.results[seq] for seq in sorted(env.sb.results)]
    frozen = [r for r in results if not r.ctx.xt_adapt and r.xtalk is not None]

    # The commit lands a column or two after calibration ends, and those
    # columns still adapt, so the reference is the last column before it.
    adapting = [r for r in results if r.ctx.xt_adapt and r.xtalk is not None]
    calibrated = adapting[-1].xtalk.weights if adapting else None
    await conclude(env, "xt_frozen", {"frozen_columns": len(frozen)}, finish=False)
    env.check(frozen, "no column ran with adaptation off")
    if calibrated is not None and env.weights:
        moved = [ch for ch, taps in env.weights.items()
                 if taps != [int(w) for w in calibrated[ch]]]
        env.check(not moved, f"weights moved after calibration with adaptation off: {moved}")
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_xt_near_target(dut):
    """A target inside the crosstalk region freezes its channel and is still detected."""
    cal = 3
    near = [ch for ch in (1, 6, 13, 22, 30)]
    env, scene = await glass_run(dut, mc.SEED_XT_NEAR_TARGET,
                                 lambda n: scenes.glass_scene(n, 0.25), 10, cal)
    near = [ch for ch in near if ch < env.num_ch]
    await env.wait_columns_started(cal + 1, 6 * CYCLES_COLUMN)
    for ch in near:
        scene.channels[ch].targets = [mc.Target(3.0, photons=0.5)]
    first_with_target = len(env.columns) + 1
    await env.run_columns(10, 10 * CYCLES_COLUMN, DRAIN_CYCLES)
    want = expected_bin(scene, 0, 3.0) - 64
    # The detector must fire in the target's first column, before the
    # target can be learned. Later columns may be held by the hold-over
    # alone, which sets no flag.
    unflagged, missed, trials = [], [], 0
    for seq, per_channel in echoes_of(env).items():
        if seq < first_with_target:
            continue
        for ch in near:
            trials += 1
            echoes = [e for e in per_channel.get(ch, []) if abs(echo_bins(e) - want) <= 2]
            if not echoes:
                missed.append((seq, ch))
            elif seq == first_with_target and not all(e.double_talk for e in per_channel[ch]):
                unflagged.append((seq, ch))
    held = [r.xtalk.weights for seq, r in sorted(env.sb.results.items())
            if seq == first_with_target - 1 and r.xtalk is not None]
    await conclude(env, "xt_near_target", {"channel_columns": trials, "missed": len(missed),
                                           "unflagged": len(unflagged)}, finish=False)
    env.check(not missed, f"near target not detected: {missed[:6]}")
    env.check(not unflagged, f"first target column without double_talk: {unflagged[:6]}")
    if held and env.weights:
        moved = [ch for ch in near if env.weights[ch] != [int(w) for w in held[0][ch]]]
        env.check(not moved, f"channels with a near target adapted: {moved}")
    env.finish()


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_xt_wide_object(dut):
    """A wide object at 2.4 m, 0.2 photons per shot, held over 40 columns and still found."""
    cal, held = 3, 40
    # 128 shots, the shot count of the requirements' targets: at 64 shots the
    # object gives about ten counts, under the k = 5 threshold even unfrozen
    env, scene = await glass_run(dut, mc.SEED_XT_WIDE_OBJECT,
                                 lambda n: scenes.glass_scene(n, 0.25), cal + held + 2, cal,
                                 shots=128, limit_cycles=(cal + held + 6) * CYCLES_COLUMN)
    await env.wait_columns_started(cal + 1, 6 * CYCLES_COLUMN)
    for light in scene.channels.values():
        light.targets = [mc.Target(2.4, photons=0.2)]
    first = len(env.columns) + 1
    await env.run_columns(first + held, (held + 4) * CYCLES_COLUMN, DRAIN_CYCLES)
    want = expected_bin(scene, 0, 2.4) - 64
    received = echoes_of(env)
    last = max(received)
    found = [ch for ch in range(env.num_ch)
             if any(abs(echo_bins(e) - want) <= 2 for e in received[last].get(ch, []))]
    per_column = {seq: sum(1 for ch in range(env.num_ch)
                           if any(abs(echo_bins(e) - want) <= 2 for e in received[seq].get(ch, [])))
                  for seq in sorted(received) if seq >= first}
    figures = {"columns_with_object": last - first + 1, "found_in_last": len(found),
               "found_per_column": per_column}
    env.check(last - first + 1 >= held, f"object held over {last - first + 1} columns")
    env.target(len(found) == env.num_ch,
               f"object found on {len(found)} of {env.num_ch} channels in the last column")
    await conclude(env, "xt_wide_object", figures)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_xt_long_glass(dut):
    """A perfectly predicted glass return over 100 columns: false echoes in the first R bins."""
    cal, columns = 4, 100
    env, _ = await glass_run(dut, mc.SEED_XT_LONG_GLASS,
                             lambda n: scenes.glass_scene(n, 0.25), columns + cal, cal,
                             shots=32, limit_cycles=(columns + cal + 6) * CYCLES_COLUMN)
    await env.run_columns(cal + columns, (columns + cal + 2) * CYCLES_COLUMN, DRAIN_CYCLES)
    after = near_echoes(env, range(cal, len(env.columns)))
    channel_columns = (len(env.frames) - cal) * env.num_ch
    bound = TAIL_K5 * XT_RANGE * channel_columns
    limit = poisson_limit(bound)
    figures = {"channel_columns": channel_columns, "near_echoes": len(after),
               "specified_mean": bound, "allowed": limit}
    env.check(len(after) <= limit, f"{len(after)} echoes in the first {XT_RANGE} bins over "
                                   f"{channel_columns} channel-columns, at most {limit}")
    await conclude(env, "xt_long_glass", figures)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_xt_ranges(dut):
    """Echoes on the matched-filter output at several ranges and ambient loads."""
    ranges = (4.0, 30.0, 90.0, 170.0)
    loads = (scenes.QUIET_MCPS, scenes.BRIGHT_MCPS)
    regs = base_regs(shots=128, columns=4)
    env = await start(dut, mc.SEED_XT_RANGES, regs, limit_cycles=400000)
    channels = {}
    for ch in range(env.num_ch):
        channels[ch] = mc.Channel(ambient_mcps=loads[(ch // 4) % 2],
                                  targets=[mc.Target(ranges[ch % 4], photons=1.0)])
    scene = mc.Scene(channels=channels)
    await env.enable(mc_source(env, scene, mc.SEED_XT_RANGES))
    await env.run_columns(4, 6 * CYCLES_COLUMN, DRAIN_CYCLES)
    missed = []
    for seq, per_channel in echoes_of(env).items():
        for ch in range(env.num_ch):
            want = expected_bin(scene, ch, ranges[ch % 4]) - 64
            if not any(abs(echo_bins(e) - want) <= 2 for e in per_channel.get(ch, [])):
                missed.append((seq, ch, ranges[ch % 4], loads[(ch // 4) % 2]))
    env.target(not missed, f"targets missed: {missed[:6]}")
    await conclude(env, "xt_ranges", {"missed": len(missed)})


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_xt_large_mu(dut):
    """mu near 2 with a large reference regressor keeps the weights bounded."""
    def scene_of(num_ch):
        scene = scenes.glass_scene(num_ch, 0.5)
        scene.ref_photons = 400.0
        return scene
    extra = {REG_XT_STEP: xt_step(mu=0xFFFF, eps=1)}
    env, _ = await glass_run(dut, mc.SEED_XT_LARGE_MU, scene_of, 8, 3, extra=extra)
    await env.run_columns(8, 10 * CYCLES_COLUMN, DRAIN_CYCLES)
    await conclude(env, "xt_large_mu", {}, finish=False)
    railed = [(ch, taps) for ch, taps in env.weights.items()
              if any(w in (-32768, 32767) for w in taps)]
    env.check(not railed, f"weights at the format limit: {railed[:3]}")
    env.finish()


# Lanes of the MAC array in the build under test. With fewer than 32 the
# work of a period can exceed W, so the run below takes both passes at the
# PASS_MIN of 32 channels, which covers the work of 8 lanes at 8 channels.
MAC_LANES      = int(os.environ.get("BK_MAC_LANES", "32"))
SEED_XT_LANES  = 190
LANES_CAL      = 3
LANES_COLUMNS  = 6

# The matched filter issues one pair every 32 / LANES cycles, and a coarse
# job takes 353 such slots with its energy sequence (MAC array description,
# section 4.5).
FILTER_PAIRS_COARSE = 353


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_xt_glass_lanes(dut):
    """Glass calibration and cancellation, with targets, on the lanes of the build."""
    beats = 32 // MAC_LANES

    def scene_of(num_ch):
        targets = {ch: [mc.Target(40.0 + 6.0 * (ch % 8), photons=0.6)] for ch in range(num_ch)}
        return scenes.glass_scene(num_ch, 0.25, targets=targets)

    env, _ = await glass_run(dut, SEED_XT_LANES, scene_of, LANES_COLUMNS, LANES_CAL,
                             zoom=SHOTS_DEFAULT)
    await env.run_columns(LANES_COLUMNS, (LANES_COLUMNS + 2) * CYCLES_COLUMN, DRAIN_CYCLES)

    before = near_echoes(env, range(LANES_CAL))
    after = near_echoes(env, range(LANES_CAL, len(env.columns)))
    late, measured = interleaved_gaps(env)
    spans = dsp_spans(env)
    filter_least = FILTER_PAIRS_COARSE * beats * env.num_ch
    overruns = await env.read(REG_OVERRUNS)
    raw = await env.read(REG_IRQ_RAW)
    flagged = [decode_header(frame[0]).sequence for frame in env.frames
               if decode_header(frame[0]).overrun]
    zoomed = {seq: sum(1 for echoes in per_channel.values()
                       for echo in echoes if not echo.coarse_only)
              for seq, per_channel in echoes_of(env).items()}
    figures = {"mac_lanes": MAC_LANES, "columns": len(env.frames),
               "glass_echoes_during_calibration": len(before), "near_echoes_after": len(after),
               "triggers_measured": measured, "late_triggers": len(late),
               "overruns": overruns, "dsp_cycles": spans,
               "worst_dsp": max(spans.values(), default=None),
               "least_filter_cycles": filter_least, "zoom_echoes": zoomed}

    env.check(len(env.frames) >= LANES_COLUMNS, f"only {len(env.frames)} columns delivered")
    env.check(before, "the glass return gave no echo before the canceller learned it")
    env.check(not after, f"echoes in the first {XT_RANGE} bins after calibration: {after[:6]}")
    env.check(all(zoomed.values()), f"columns without a zoom echo: {zoomed}")
    env.check(not late, f"{len(late)} triggers late while both passes run: {late[:6]}")
    env.check(overruns == 0, f"OVERRUNS {overruns}")
    env.check(not raw >> IRQ_OVERRUN & 1, f"OVERRUN interrupt raised (IRQ_RAW {raw:#x})")
    env.check(not flagged, f"columns with the overrun flag: {flagged}")

    # The filter's own pace shows that the build runs on the lanes it names.
    # Only periods with both passes are held to it, because the coarse-only
    # period of a start ends at the bank reader, a few pairs ahead of the filter.
    full = {period.serial for period in env.periods
            if period.column is not None and env.zoom_column(period) is not None}
    timed = {serial: span for serial, span in spans.items() if serial in full}
    env.check(timed, "no period with both passes timed")
    env.check(all(span >= filter_least for span in timed.values()),
              f"DSP time under the {filter_least} cycles of the coarse filter jobs at "
              f"{MAC_LANES} lanes: {timed}")
    await conclude(env, "xt_glass_lanes", figures)


# Disabled channels in the DSP path. The reference pulse lies inside
# reference bin 32, which xt_align puts under range bin 0.
REF_PULSE_LSB      = 768 + mc.REF_OFFSET + 8
GLASS_BIN0_LSB     = 8               # glass in range bin 0, after the emission
PRE_ECHO_BINS      = (40, 64)        # pre-pulse bins of the calibration light

SEED_XT_DISABLED   = 191
DISABLED_SHOTS     = 40
DISABLED_CAL       = 3
DISABLED_COLUMNS   = 4               # columns run in the context that disables
DISABLED_MASK      = 0x55555555

SEED_XT_REENABLED  = 192
REENABLED_CAL      = 16
REENABLED_OFF      = 6               # columns with channel 1 disabled
REENABLED_ON       = 6               # columns after it is enabled again
REENABLED_CH       = 1


def pre_pulse_source(env, seed, hist_start=512):
    """One event per channel and shot in a random pre-pulse bin, none in range."""
    rng = np.random.default_rng(seed)
    low, high = PRE_ECHO_BINS

    def source(index, position):
        lanes = {ch: [hist_start + 16 * int(rng.integers(low, high)) + int(rng.integers(16))]
                 for ch in range(env.num_ch)}
        lanes[env.num_ch] = [REF_PULSE_LSB]
        return ShotStim(lanes=lanes)
    return source


def bin0_glass_source(env, scene, seed):
    """The scene's light with the reference pulse and the glass at fixed times."""
    photons = PhotonMC(scene, seed)

    def source(index, position):
        lanes = {}
        for ch, light in scene.channels.items():
            stamps = photons.detect(photons.photon_times(ch, light))
            if stamps:
                lanes[ch] = stamps
        lanes[env.num_ch] = [REF_PULSE_LSB]
        return ShotStim(lanes=lanes)
    return source


async def wait_cal_done(env, limit_cycles):
    """Poll IRQ_RAW until CAL_DONE is raised."""
    start_cycle = env.cycle
    while not (await env.read(REG_IRQ_RAW)) >> IRQ_CAL_DONE & 1:
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"CAL_DONE not raised within {limit_cycles} cycles")
        await env.clocks(256)


async def commit_chan_en(env, mask, limit_cycles, per_column=None):
    """Write CHAN_EN and commit, then wait for the first column that runs with it.

    per_column, if given, is awaited at every column start while waiting.
    Returns that column's serial.
    """
    mask &= (1 << env.num_ch) - 1
    await env.write(REG_CHAN_EN, mask)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    start_cycle = env.cycle
    seen = len(env.columns)
    while True:
        if per_column is not None and len(env.columns) > seen:
            await per_column()
        for column in env.columns[seen:]:
            if column.regs.get(REG_CHAN_EN, 0xFFFFFFFF) & ((1 << env.num_ch) - 1) == mask:
                return column.serial
        seen = len(env.columns)
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"no column ran with CHAN_EN {mask:#x} within "
                                 f"{limit_cycles} cycles")
        await env.clocks(16)


def frame_headers(env):
    """Received header by column sequence."""
    return {decode_header(frame[0]).sequence: decode_header(frame[0]) for frame in env.frames}


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_xt_disabled_no_echo(dut):
    """Channels disabled after a calibration on pre-pulse light alone report no echo."""
    shots = max(DISABLED_SHOTS, pass_min(int(os.environ.get("BK_NUM_CH", "32"))))
    period = period_cycles(shots)
    regs = base_regs(shots=shots, columns=3,
                     extra={REG_XT_CTRL: xt_ctrl(XT_RANGE, adapt=1, hold=0, dt_gain=0),
                            REG_PEAK: (ZRADIUS_RESET << 12) | (1 << 8) | 0x08})
    env = await start(dut, SEED_XT_DISABLED, regs, dither=False,
                      limit_cycles=(DISABLED_CAL + DISABLED_COLUMNS + 8) * period
                      + 2 * DRAIN_CYCLES)
    await env.calibrate(DISABLED_CAL)
    await env.enable(pre_pulse_source(env, SEED_XT_DISABLED))
    await wait_cal_done(env, (DISABLED_CAL + 3) * period)
    first = await commit_chan_en(env, DISABLED_MASK, 3 * period)
    await env.run_columns(first + DISABLED_COLUMNS, (DISABLED_COLUMNS + 2) * period,
                          DRAIN_CYCLES)

    disabled = [ch for ch in range(env.num_ch) if not DISABLED_MASK >> ch & 1]
    results = env.sb.results
    calibrated = [r for r in results.values() if r.xtalk is not None and r.xtalk.cal_done]
    negative = int((calibrated[0].xtalk.weights < 0).sum()) if calibrated else None
    headers = frame_headers(env)
    received = echoes_of(env)
    expected = model_echoes(env)
    columns = [seq for seq in sorted(results) if seq >= first]
    counts = {seq: headers[seq].count for seq in columns if seq in headers}
    beats = {seq: [f"{beat:#018x}" for beat in frame[1:]
                   if decode_echo(beat).channel in disabled]
             for frame in env.frames for seq in [decode_header(frame[0]).sequence]
             if seq in columns}
    figures = {"shots": shots, "first_disabled_column": first, "columns": columns,
               "negative_taps_after_calibration": negative,
               "taps": env.num_ch * 16, "header_counts": counts,
               "disabled_echo_beats": {seq: found for seq, found in beats.items() if found}}

    env.check(calibrated, "no calibration column ended")
    env.check(negative, "the calibration left no negative weight, so the case is not made")
    env.check(len(columns) >= DISABLED_COLUMNS,
              f"{len(columns)} columns ran with CHAN_EN {DISABLED_MASK:#x}")
    for seq in columns:
        ctx = results[seq].ctx
        env.check(not any(ctx.chan[ch].enable for ch in disabled),
                  f"column {seq}: its context enables a channel of {disabled}")
        env.check(seq in headers, f"column {seq} not delivered")
        env.check(counts.get(seq) == 0, f"column {seq}: header count {counts.get(seq)}, "
                                        "expected 0")
        env.check(not beats.get(seq), f"column {seq}: echo beats of disabled channels "
                                      f"{beats.get(seq, [])[:4]}")
        modelled = [ch for ch in expected.get(seq, {}) if ch in disabled]
        env.check(not modelled, f"column {seq}: the model reports disabled channels {modelled}")
        extra = sorted(ch for ch in received.get(seq, {}) if ch not in disabled)
        env.check(not extra, f"column {seq}: echoes on enabled channels {extra}")
    await conclude(env, "xt_disabled_no_echo", figures)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_xt_reenabled_no_glass(dut):
    """A channel disabled for six columns after calibration shows no glass echo when back."""
    shots = 128
    period = period_cycles(shots)
    ch = REENABLED_CH
    regs = base_regs(shots=shots, columns=3)
    columns_total = REENABLED_CAL + REENABLED_OFF + REENABLED_ON + 4
    env = await start(dut, SEED_XT_REENABLED, regs, dither=False,
                      limit_cycles=columns_total * period + 2 * DRAIN_CYCLES)
    scene = scenes.glass_scene(env.num_ch, 0.5, delay_lsb=GLASS_BIN0_LSB)
    await env.calibrate(REENABLED_CAL)
    await env.enable(bin0_glass_source(env, scene, SEED_XT_REENABLED))
    await wait_cal_done(env, (REENABLED_CAL + 3) * period)
    calibrated_read = await env.read_weight(ch, 0)

    # tap 0 of the channel at the start of every column, which shows the
    # weights after the batch of the column two before
    trace = {}

    async def read_tap():
        column = len(env.columns) - 1
        if column not in trace:
            trace[column] = await env.read_weight(ch, 0)

    mask = 0xFFFFFFFF & ~(1 << ch)
    first_off = await commit_chan_en(env, mask, 3 * period, read_tap)
    while len(env.columns) < first_off + REENABLED_OFF:
        await env.wait_columns_started(len(env.columns) + 1, 2 * period)
        await read_tap()
    first_on = await commit_chan_en(env, 0xFFFFFFFF, 3 * period, read_tap)
    while len(env.columns) < first_on + REENABLED_ON:
        await env.wait_columns_started(len(env.columns) + 1, 2 * period)
        await read_tap()
    await env.run_columns(first_on + REENABLED_ON, 2 * period, DRAIN_CYCLES)

    results = env.sb.results
    off = [seq for seq in sorted(results) if first_off <= seq < first_on]
    back = [seq for seq in sorted(results) if seq >= first_on]
    received = echoes_of(env)
    expected = model_echoes(env)
    echoes_back = {seq: [signed_range(e) for e in received.get(seq, {}).get(ch, [])]
                   for seq in back}
    model_tap = {seq: int(r.xtalk.weights[ch][0]) for seq, r in results.items()
                 if r.xtalk is not None}
    held = model_tap.get(first_off - 1)
    trace_model = {column: model_tap.get(column - 2) for column in trace}
    cal_done = [seq for seq, r in results.items() if r.xtalk is not None and r.xtalk.cal_done]
    calibrated = model_tap.get(cal_done[0]) if cal_done else None
    figures = {"first_disabled_column": first_off, "first_enabled_column": first_on,
               "tap0_read_at_cal_done": calibrated_read, "tap0_model_calibrated": calibrated,
               "tap0_read_at_column_start": trace, "tap0_model_after_batch": model_tap,
               "channel_ranges_after_enable": echoes_back,
               "echoes_after_enable": {seq: sorted(received.get(seq, {})) for seq in back}}

    env.check(calibrated_read == calibrated, f"tap 0 of channel {ch} read at CAL_DONE: "
                                             f"{calibrated_read}, model {calibrated}")
    env.check(len(off) >= REENABLED_OFF, f"{len(off)} columns ran with channel {ch} disabled")
    env.check(len(back) >= REENABLED_ON, f"{len(back)} columns ran after it was enabled")
    for seq in off:
        env.check(not results[seq].ctx.chan[ch].enable,
                  f"column {seq}: channel {ch} enabled in its context")
        env.check(model_tap.get(seq) == held,
                  f"column {seq}: model tap 0 of channel {ch} {model_tap.get(seq)}, "
                  f"{held} when it was disabled")
    env.check(held is not None, f"the model has no canceller result for column "
                                f"{first_off - 1}, before channel {ch} was disabled")
    compared = 0
    for column, value in sorted(trace.items()):
        want = trace_model[column]
        if want is not None:
            compared += 1
            env.check(value == want, f"tap 0 of channel {ch} read at the start of column "
                                     f"{column}: {value}, model {want} after column "
                                     f"{column - 2}")
    env.check(compared >= REENABLED_OFF + REENABLED_ON - 2,
              f"tap 0 of channel {ch} compared with the model at the start of {compared} "
              f"columns, at least {REENABLED_OFF + REENABLED_ON - 2} expected")
    for seq in back:
        env.check(seq in received, f"column {seq} not delivered")
        env.check(not echoes_back[seq], f"column {seq}: channel {ch} echoes at ranges "
                                        f"{echoes_back[seq]}")
        env.check(ch not in expected.get(seq, {}),
                  f"column {seq}: the model reports channel {ch}")
    await conclude(env, "xt_reenabled_no_glass", figures)


# =============================================================================
# 14 DSP time and counters
# =============================================================================

COLUMN_PERIOD = 28672


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_dsp_worst_column(dut):
    """Four echoes on every channel: a period's DSP work ends within a column period."""
    regs = base_regs(shots=128, columns=4)
    env = await start(dut, mc.SEED_DSP_WORST, regs, limit_cycles=400000)
    scene = scenes.four_echo_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_DSP_WORST))
    await env.run_columns(4, 6 * CYCLES_COLUMN, DRAIN_CYCLES)

    # The DSP work of a period starts with the reference job of its coarse
    # column and ends with the later of that column's last coarse beat and
    # the last record of its zoom column.
    spans, short = {}, []
    for period in env.periods:
        info = period.info
        if info is None or not info["coarse"]["valid"]:
            continue
        coarse = info["coarse"]["seq"]
        start_cycle = env.sb.ref_cycles.get(coarse)
        ends = [env.sb.coarse_end_cycles.get(coarse)]
        if info["zoom"]["valid"]:
            ends.append(env.record_marks.get(info["zoom"]["seq"], (None, None))[1])
        if start_cycle is not None and all(end is not None for end in ends):
            spans[period.serial] = max(ends) - start_cycle
    for seq, per_channel in echoes_of(env).items():
        count = sum(len(echoes) for echoes in per_channel.values())
        if count != 4 * env.num_ch:
            short.append((seq, count))
    figures = {"dsp_cycles": spans, "worst": max(spans.values(), default=None),
               "column_period": COLUMN_PERIOD, "columns_not_full": short}
    env.check(spans, "no column timed")
    env.check(all(span <= COLUMN_PERIOD for span in spans.values()),
              f"DSP time over the column period: {spans}")
    env.check(not short, f"columns without four echoes on every channel: {short}")
    await conclude(env, "dsp_worst_column", figures)


def early_source(env, seed):
    """Quiet light that ends 9,000 LSB into the shot, so the shot's tail is free of events."""
    scene = scenes.quiet_scene(env.num_ch)
    scene.span_lsb = 9000
    for light in scene.channels.values():
        light.targets = [t for t in light.targets if t.range_m < 40.0]
    return mc_source(env, scene, seed)


async def clear_in_tail(env):
    """CNT_CLEAR 100 cycles after the next trigger, where no counter can move."""
    count = len(env.shots)
    while len(env.shots) == count:
        await env.clocks(1)
    await env.write_at(env.shots[-1].trig_cycle + 100, REG_CNT_CLEAR, 1)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_counter_clear(dut):
    """CNT_CLEAR in mid-run and in the last shot before a bank swap; counters against the model."""
    regs = base_regs(columns=4)
    env = await start(dut, mc.SEED_COUNTER_CLEAR, regs, limit_cycles=400000)
    await env.enable(early_source(env, mc.SEED_COUNTER_CLEAR))
    await env.wait_columns_started(3, 4 * CYCLES_COLUMN)
    await env.clocks(1500)
    await clear_in_tail(env)

    # the last shot of a period, so the next trigger swaps the banks
    while len(env.periods[-1].shots) < 2 * SHOTS_DEFAULT - 1:
        await env.clocks(8)
    await clear_in_tail(env)
    await env.run_columns(6, 6 * CYCLES_COLUMN, DRAIN_CYCLES)
    await conclude(env, "counter_clear", {"clears": env.counter_clears})


# =============================================================================
# 15 Targets of the requirements
# =============================================================================

BIAS_LIMIT_M        = 0.02
STD_LIMIT_M         = 0.03
FLOOD_BIAS_LIMIT_M  = 0.05
AMBIENT_LIMIT       = 0.05
LATENCY_LIMIT       = 9600         # cycles, 150 us at 64 MHz
TARGET_TRIALS       = 100
TARGET_RANGES_M     = (20.0, 100.0, 180.0)
MATCH_M             = 1.0          # echo taken as the target's within this distance
PERIOD_CYCLES       = 31000        # 256 shots with dither, with margin


def report_figure(dut, name, figures):
    """One parseable log line per measured figure set, and the figures file."""
    dut._log.info("FIGURE %s %s", name, json.dumps(figures, sort_keys=True))
    record_figures(name, figures)


def emission_offset(hist_start=512, ref_start=768):
    """Emission-to-reference distance of the stimulus in 1/16 LSB.

    The stimulus places range bin 0 at the emission, HIST_START + 1024 LSB
    after the trigger, and the reference pulse REF_OFFSET after REF_START.
    An offset register holding the difference makes the range field read the
    round-trip time, which is the calibration an integrator does.
    """
    return 16 * (hist_start + 1024 - ref_start - mc.REF_OFFSET)


async def calibrate_offsets(env, hist_start=512, ref_start=768):
    """Write the emission-to-reference offset of every channel and commit."""
    offset = emission_offset(hist_start, ref_start)
    for ch in range(env.num_ch):
        await env.write(reg_skew(ch), (offset & 0xFFFF) << 16)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    return offset


def echo_distance(echo):
    """Distance of a calibrated echo in metres."""
    return mc.lsb_to_range(signed_range(echo) / 16.0)


def nearest_echo(echoes, distance_m, window_m=MATCH_M):
    """The echo closest to a distance, or None when none is within the window."""
    near = [e for e in echoes if abs(echo_distance(e) - distance_m) <= window_m]
    return min(near, key=lambda e: abs(echo_distance(e) - distance_m)) if near else None


def centred(range_m, hist_start=512):
    """The distance moved to the centre of its coarse bin."""
    t = hist_start + 1024 + range_to_lsb(range_m)
    return range_m + (8 - (t % 16)) * mc.LSB_S * mc.C_LIGHT / 2


def range_errors(env, truth_of):
    """Errors in metres by truth distance, and the trials without an echo near the truth."""
    errors, misses = {}, []
    for seq, per_channel in echoes_of(env).items():
        for ch in range(env.num_ch):
            truth = truth_of(ch)
            if truth is None:
                continue
            echo = nearest_echo(per_channel.get(ch, []), truth)
            if echo is None:
                misses.append((seq, ch, truth))
                continue
            errors.setdefault(truth, []).append(echo_distance(echo) - truth)
    return errors, misses


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_target_range(dut):
    """Range bias and spread at 20, 100 and 180 m: 1 ns pulse, one photon per shot, 2 Mcps."""
    env = await start(dut, mc.SEED_TARGET_RANGE, base_regs(shots=128, columns=4),
                      limit_cycles=60 * PERIOD_CYCLES)
    await calibrate_offsets(env)
    channels = {ch: mc.Channel(ambient_mcps=scenes.QUIET_MCPS,
                               targets=[mc.Target(TARGET_RANGES_M[ch % 3], photons=1.0,
                                                  pulse_ns=1.0)])
                for ch in range(env.num_ch)}
    scene = mc.Scene(channels=channels)
    fewest = min(sum(1 for ch in range(env.num_ch) if ch % 3 == index)
                 for index in range(len(TARGET_RANGES_M)))
    columns = -(-TARGET_TRIALS // fewest)
    env.watchdog((columns + 8) * PERIOD_CYCLES)
    await env.enable(mc_source(env, scene, mc.SEED_TARGET_RANGE))
    await env.run_columns(columns, (columns + 4) * PERIOD_CYCLES, DRAIN_CYCLES)

    errors, misses = range_errors(env, lambda ch: TARGET_RANGES_M[ch % 3])
    figures = {"columns": len(env.frames), "misses": len(misses), "ranges": {}}
    for distance in TARGET_RANGES_M:
        values = np.array(errors.get(distance, []))
        trials = len(values)
        bias = float(values.mean()) if trials else float("nan")
        spread = float(values.std(ddof=1)) if trials > 1 else float("nan")
        figures["ranges"][f"{distance:g}"] = {"trials": trials, "bias_m": round(bias, 4),
                                              "std_m": round(spread, 4)}
        env.check(trials >= TARGET_TRIALS, f"{distance:g} m: {trials} trials")
        env.check(abs(bias) <= BIAS_LIMIT_M, f"{distance:g} m: bias {bias:.4f} m")
        env.check(spread <= STD_LIMIT_M, f"{distance:g} m: standard deviation {spread:.4f} m")
    report_figure(dut, "target_range", figures)
    env.check(not misses, f"{len(misses)} trials without an echo near the target: "
                          f"{misses[:6]}")
    await conclude(env)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_target_flood(dut):
    """20 Mcps and a 100 m target: corrected ambient against truth and the range bias."""
    env = await start(dut, mc.SEED_TARGET_FLOOD, base_regs(shots=128, columns=4),
                      limit_cycles=20 * PERIOD_CYCLES)
    await calibrate_offsets(env)
    scene = scenes.target_scene(env.num_ch, scenes.BRIGHT_MCPS, 100.0)
    columns = -(-TARGET_TRIALS // env.num_ch)
    env.watchdog((columns + 8) * PERIOD_CYCLES)
    await env.enable(mc_source(env, scene, mc.SEED_TARGET_FLOOD))
    await env.run_columns(columns, (columns + 4) * PERIOD_CYCLES, DRAIN_CYCLES)

    # ambient of every coarse job, from the counts the design read
    truth = scenes.BRIGHT_MCPS * 1e6 * 16 * mc.LSB_S
    measured = []
    for result in env.sb.results.values():
        ctx = result.ctx
        for ch in range(env.num_ch):
            out = corrected(ctx, ch, result.model.hist)
            measured.append(ambient_sum(ctx, out) / (ctx.pre_len * 2048))
    ambient_error = float(np.mean(measured)) / truth - 1.0 if measured else float("nan")
    spread = float(np.std(measured)) / truth if measured else float("nan")

    errors, misses = range_errors(env, lambda ch: 100.0)
    values = np.array(errors.get(100.0, []))
    bias = float(values.mean()) if len(values) else float("nan")
    figures = {"ambient_samples": len(measured), "ambient_mean_error": round(ambient_error, 4),
               "ambient_spread": round(spread, 4), "range_trials": len(values),
               "range_bias_m": round(bias, 4),
               "range_std_m": round(float(values.std(ddof=1)), 4) if len(values) > 1 else None,
               "misses": len(misses)}
    report_figure(dut, "target_flood", figures)
    env.check(len(measured) >= TARGET_TRIALS, f"{len(measured)} ambient samples")
    env.check(abs(ambient_error) <= AMBIENT_LIMIT, f"ambient mean error {ambient_error:.4f}")
    env.check(len(values) >= TARGET_TRIALS, f"{len(values)} range trials")
    env.check(abs(bias) <= FLOOD_BIAS_LIMIT_M, f"range bias {bias:.4f} m at 20 Mcps")
    env.check(not misses, f"{len(misses)} trials without the 100 m echo: {misses[:6]}")
    await conclude(env)


# -----------------------------------------------------------------------------
# Isolation
# -----------------------------------------------------------------------------

BLINDED = (2, 5, 9, 14, 17, 20, 27, 30)
ISOLATION_COLUMNS = 3


class ReplaySource:
    """Shots drawn once and replayed from the start of every run.

    The 24 channels come from their own generator and are cut to G stamps
    per shot, so they never offer more than G events. The blinded channels
    come from a second generator, so their draws do not move the others.
    """

    def __init__(self, env, blinded, g):
        self.env = env
        self.blinded = blinded
        self.g = g
        others = {ch: mc.Channel(ambient_mcps=0.5,
                                 targets=[mc.Target(scenes.QUIET_RANGES_M[ch % 4], photons=1.0)])
                  for ch in range(env.num_ch) if ch not in blinded}
        flood = {ch: mc.Channel(ambient_mcps=scenes.SUNLIGHT_MCPS,
                                targets=[mc.Target(30.0, photons=20.0)]) for ch in blinded}
        self.quiet = PhotonMC(mc.Scene(channels=others), mc.SEED_ISOLATION_SCENE)
        self.flood = PhotonMC(mc.Scene(channels=flood), mc.SEED_ISOLATION_BLIND)
        self.drawn = []
        self.base = 0

    def __call__(self, index, position):
        number = index - self.base
        while len(self.drawn) <= number:
            lanes = self.quiet.shot(self.env.num_ch)
            for ch in list(lanes):
                if ch < self.env.num_ch:
                    lanes[ch] = lanes[ch][:self.g]
            bright = self.flood.shot(self.env.num_ch)
            for ch in self.blinded:
                if ch in bright:
                    lanes[ch] = bright[ch]
            self.drawn.append(lanes)
        return ShotStim(lanes={lane: list(stamps) for lane, stamps in self.drawn[number].items()})


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_target_isolation(dut):
    """Eight channels blinded, then the same eight disabled: the other 24 report the same."""
    env = await start(dut, mc.SEED_ISOLATION_SCENE, base_regs(shots=128, columns=4),
                      limit_cycles=4 * (ISOLATION_COLUMNS + 4) * PERIOD_CYCLES)
    blinded = [ch for ch in BLINDED if ch < env.num_ch]
    others = [ch for ch in range(env.num_ch) if ch not in blinded]
    source = ReplaySource(env, set(blinded), g=4)

    # blinded run
    await env.enable(source)
    await env.run_columns(ISOLATION_COLUMNS, (ISOLATION_COLUMNS + 4) * PERIOD_CYCLES,
                          DRAIN_CYCLES)
    first = list(env.columns)

    # the same shots with the eight disabled
    mask = 0
    for ch in others:
        mask |= 1 << ch
    await env.write(REG_CHAN_EN, mask)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    source.base = len(env.shots)
    await env.reenable()
    await env.run_columns(2 * len(first), (ISOLATION_COLUMNS + 4) * PERIOD_CYCLES,
                          DRAIN_CYCLES)
    second = env.columns[len(first):]

    def echo_beats(seq):
        frame = env.sb.received.get(seq)
        if frame is None:
            return None
        return [beat for beat in frame[1:] if decode_echo(beat).channel in others]

    differ, compared, heavy = [], 0, []
    for a, b in zip(first, second):
        beats_a, beats_b = echo_beats(a.serial), echo_beats(b.serial)
        if beats_a is None or beats_b is None:
            differ.append((a.serial, b.serial, "not delivered"))
            continue
        compared += 1
        if beats_a != beats_b:
            differ.append((a.serial, b.serial, _describe_change(beats_a, beats_b)))
    for result in env.sb.results.values():
        for row in list(result.offered) + list(result.zoom_offered):
            heavy += [(result.serial, ch, row[ch]) for ch in others if row[ch] > 4]
    figures = {"columns_compared": compared, "differing": len(differ),
               "echo_beats_first_run": sum(len(echo_beats(c.serial) or []) for c in first),
               "shots_over_g": len(heavy)}
    report_figure(dut, "target_isolation", figures)
    env.check(compared >= ISOLATION_COLUMNS, f"{compared} column pairs compared")
    env.check(not heavy, f"shots of the 24 channels offering more than G: {heavy[:6]}")
    env.check(not differ, f"records of the 24 channels differ: {differ[:4]}")
    await conclude(env)


def _describe_change(beats_a, beats_b):
    for index in range(max(len(beats_a), len(beats_b))):
        a = decode_echo(beats_a[index]) if index < len(beats_a) else None
        b = decode_echo(beats_b[index]) if index < len(beats_b) else None
        if a != b:
            return f"echo {index}: blinded run {a}, disabled run {b}"
    return "equal"


# -----------------------------------------------------------------------------
# Latency and laser idle with four echoes on every channel
# -----------------------------------------------------------------------------

def final_zoom_shots(env):
    """Trigger cycle of every column's last zoom shot."""
    last = {}
    for period in env.periods:
        column = env.zoom_column(period)
        zoom = [shot.trig_cycle for shot in period.shots if shot.zoom]
        if column is not None and zoom:
            last[column.serial] = max(zoom)
    return last


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def test_target_latency(dut):
    """Four echoes on all 32 channels: no laser idle, records out within 150 us."""
    columns = 7
    env = await start(dut, mc.SEED_TARGET_LATENCY, base_regs(shots=128, columns=4),
                      backpressure=0.0, limit_cycles=(columns + 8) * PERIOD_CYCLES)
    scene = scenes.four_echo_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_TARGET_LATENCY))

    # LASER_IDLE over the periods that carry both passes
    await env.wait_columns_started(3, 4 * PERIOD_CYCLES)
    idle_start = await env.read(REG_LASER_IDLE)
    await env.wait_columns_started(columns, (columns + 2) * PERIOD_CYCLES)
    idle_end = await env.read(REG_LASER_IDLE)
    await env.run_columns(columns, PERIOD_CYCLES, DRAIN_CYCLES)

    late, measured = interleaved_gaps(env)
    zoom_end = final_zoom_shots(env)
    latency, short = {}, []
    for index, frame in enumerate(env.frames):
        seq = decode_header(frame[0]).sequence
        if index < len(env.frame_end_cycles) and seq in zoom_end:
            latency[seq] = env.frame_end_cycles[index] - zoom_end[seq]
        echoes = sum(1 for beat in frame[1:])
        if echoes != 4 * env.num_ch:
            short.append((seq, echoes))
    worst = max(latency.values(), default=None)
    figures = {"laser_idle_steady": idle_end - idle_start, "late_triggers": len(late),
               "triggers_measured": measured, "latency_cycles": latency,
               "worst_latency_cycles": worst, "limit_cycles": LATENCY_LIMIT,
               "columns_not_full": short}
    report_figure(dut, "target_latency", figures)
    env.check(idle_end == idle_start, f"LASER_IDLE rose by {idle_end - idle_start} while "
                                      "both passes ran")
    env.check(not late, f"{len(late)} triggers late while both passes run: {late[:6]}")
    env.check(len(latency) >= columns - 1, f"latency measured on {len(latency)} columns")
    env.check(worst is not None and worst <= LATENCY_LIMIT,
              f"last record {worst} cycles after the final zoom shot")
    env.check(not short, f"columns without four echoes on every channel: {short}")
    await conclude(env)


# =============================================================================
# 16 Zoom and ranging corner cases
# =============================================================================

CLOSE_SEPARATIONS = (1, 2, 3)      # coarse bins between the two echoes
CLOSE_FIRST_M = 60.0
ZOOM_MATCH_M = 0.15


def zoom_bin(range_m, hist_start=512):
    """Zoom bin from the start of range bin 0 of a return."""
    return range_to_lsb(range_m) / 2.0


def window_of(plan, ch, position):
    """Index of the valid window of a plan that holds a zoom position, or None."""
    for index, (valid, start_bin) in enumerate(plan.windows[ch]):
        if valid and start_bin <= position < start_bin + 32:
            return index
    return None


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_close_echoes(dut):
    """Two echoes one, two and three coarse bins apart: one window for up to two, both found."""
    env = await start(dut, mc.SEED_CLOSE_ECHOES, base_regs(shots=128, columns=4),
                      limit_cycles=10 * PERIOD_CYCLES)
    await calibrate_offsets(env)
    first = centred(CLOSE_FIRST_M)
    bin_m = mc.lsb_to_range(16)
    pairs = {}
    channels = {}
    for ch in range(env.num_ch):
        separation = CLOSE_SEPARATIONS[ch % 3]
        pairs[ch] = (separation, first, first + separation * bin_m)
        channels[ch] = mc.Channel(ambient_mcps=scenes.QUIET_MCPS,
                                  targets=[mc.Target(pairs[ch][1], photons=1.5),
                                           mc.Target(pairs[ch][2], photons=1.5)])
    await env.enable(mc_source(env, mc.Scene(channels=channels), mc.SEED_CLOSE_ECHOES))
    await env.run_columns(3, 5 * PERIOD_CYCLES, DRAIN_CYCLES)

    failures, missing = [], []
    counted = {separation: 0 for separation in CLOSE_SEPARATIONS}
    for seq, per_channel in echoes_of(env).items():
        result = env.sb.results.get(seq)
        for ch in range(env.num_ch):
            separation, near, far = pairs[ch]
            echoes = [e for e in per_channel.get(ch, []) if not e.coarse_only]
            found = [nearest_echo(echoes, d, ZOOM_MATCH_M) for d in (near, far)]
            if None in found:
                missing.append((seq, ch, separation,
                                [round(echo_distance(e), 3) for e in per_channel.get(ch, [])]))
                continue
            if result is None or result.plan is None:
                failures.append((seq, ch, separation, "no plan"))
                continue
            windows = [window_of(result.plan, ch, zoom_bin(d)) for d in (near, far)]
            shared = windows[0] is not None and windows[0] == windows[1]
            if (separation <= 2) != shared:
                failures.append((seq, ch, separation, f"windows {windows}"))
                continue
            counted[separation] += 1
    report_figure(dut, "close_echoes", {"resolved": {str(k): v for k, v in counted.items()},
                                        "missing": len(missing), "failures": len(failures)})
    env.target(not missing, f"close echoes with an echo missing: {missing[:6]}")
    env.check(not failures, f"close echoes not resolved as specified: {failures[:6]}")
    await conclude(env)


FOUR_GROUP_TARGETS = ((20.0, 1.5), (55.0, 2.0), (100.0, 0.5), (160.0, 1.2))


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_four_groups(dut):
    """Four echoes too far apart for three windows: the weakest is reported coarse-only."""
    env = await start(dut, mc.SEED_FOUR_GROUPS, base_regs(shots=128, columns=4),
                      limit_cycles=10 * PERIOD_CYCLES)
    await calibrate_offsets(env)
    targets = [(centred(d), photons) for d, photons in FOUR_GROUP_TARGETS]
    weakest = min(targets, key=lambda item: item[1])[0]
    channels = {ch: mc.Channel(ambient_mcps=scenes.QUIET_MCPS,
                               targets=[mc.Target(d, photons=p) for d, p in targets])
                for ch in range(env.num_ch)}
    await env.enable(mc_source(env, mc.Scene(channels=channels), mc.SEED_FOUR_GROUPS))
    await env.run_columns(3, 5 * PERIOD_CYCLES, DRAIN_CYCLES)

    failures, coarse_errors = [], []
    for seq, per_channel in echoes_of(env).items():
        for ch in range(env.num_ch):
            echoes = per_channel.get(ch, [])
            coarse = [e for e in echoes if e.coarse_only]
            if len(echoes) != 4 or len(coarse) != 1:
                failures.append((seq, ch, len(echoes), len(coarse)))
                continue
            coarse_errors.append(echo_distance(coarse[0]) - weakest)
            zoomed = [e for e in echoes if not e.coarse_only]
            for d, _ in targets:
                if d != weakest and nearest_echo(zoomed, d, ZOOM_MATCH_M) is None:
                    failures.append((seq, ch, f"no zoom echo at {d:.2f} m"))
    wrong = [error for error in coarse_errors if abs(error) > 0.3]
    report_figure(dut, "four_groups", {
        "failures": len(failures), "coarse_only_trials": len(coarse_errors),
        "coarse_only_error_mean_m": round(float(np.mean(coarse_errors)), 4)
        if coarse_errors else None, "coarse_only_off_target": len(wrong)})
    env.check(not failures, f"channel-columns not reporting three zoomed and one coarse-only "
                            f"echo: {failures[:6]}")
    env.check(not wrong, f"coarse-only echo not the weakest target: {wrong[:6]}")
    await conclude(env)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_xt_region_target(dut):
    """A target inside the crosstalk region gets no window and is reported coarse-only."""
    env = await start(dut, mc.SEED_XT_REGION_ECHO, base_regs(shots=128, columns=4),
                      limit_cycles=10 * PERIOD_CYCLES)
    await calibrate_offsets(env)
    distance = centred(3.0)
    scene = scenes.target_scene(env.num_ch, scenes.QUIET_MCPS, distance, photons=1.5)
    await env.enable(mc_source(env, scene, mc.SEED_XT_REGION_ECHO))
    await env.run_columns(2, 4 * PERIOD_CYCLES, DRAIN_CYCLES)
    failures, errors = [], []
    for seq, per_channel in echoes_of(env).items():
        result = env.sb.results.get(seq)
        for ch in range(env.num_ch):
            echo = nearest_echo(per_channel.get(ch, []), distance, 0.3)
            if echo is None or not echo.coarse_only:
                failures.append((seq, ch, echo))
                continue
            errors.append(echo_distance(echo) - distance)
            if result is not None and result.plan is not None \
                    and window_of(result.plan, ch, zoom_bin(distance)) is not None:
                failures.append((seq, ch, "zoom window over the crosstalk region"))
    report_figure(dut, "xt_region_target", {
        "trials": len(errors), "failures": len(failures),
        "error_mean_m": round(float(np.mean(errors)), 4) if errors else None})
    env.check(not failures, f"target in the crosstalk region: {failures[:6]}")
    await conclude(env)


SECOND_ECHO_M = (60.0, 60.0 + 1.5)    # 10 ns apart
INTENSITY_RATIO_LIMIT = 0.10
STRONG_SECOND_PHOTONS = 1.75


async def second_echo_run(dut, seed, photons):
    """Two echoes 10 ns apart under 20 Mcps, the first of one photon per shot."""
    env = await start(dut, seed, base_regs(shots=128, columns=4),
                      limit_cycles=10 * PERIOD_CYCLES)
    await calibrate_offsets(env)
    first, second = (centred(d) for d in SECOND_ECHO_M)
    channels = {ch: mc.Channel(ambient_mcps=scenes.BRIGHT_MCPS,
                               targets=[mc.Target(first, photons=1.0),
                                        mc.Target(second, photons=photons)])
                for ch in range(env.num_ch)}
    await env.enable(mc_source(env, mc.Scene(channels=channels), seed))
    await env.run_columns(3, 5 * PERIOD_CYCLES, DRAIN_CYCLES)

    pairs, missing = [], []
    for seq, per_channel in echoes_of(env).items():
        for ch in range(env.num_ch):
            echoes = [e for e in per_channel.get(ch, []) if not e.coarse_only]
            a, b = (nearest_echo(echoes, d, ZOOM_MATCH_M) for d in (first, second))
            if a is None or b is None or a.intensity == 0:
                missing.append((seq, ch))
                continue
            pairs.append((a.intensity, b.intensity))
    return env, pairs, missing


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_flood_second_echo(dut):
    """A second echo 10 ns behind a first one under 20 Mcps: both intensities right."""
    env, pairs, missing = await second_echo_run(dut, mc.SEED_FLOOD_SECOND, 1.0)

    # Equal photon counts, so the truth ratio of the two intensities is 1.
    ratios = [b / a for a, b in pairs]
    mean = float(np.mean(ratios)) if ratios else float("nan")
    report_figure(dut, "flood_second_echo", {
        "trials": len(ratios), "missing": len(missing), "ratio_mean": round(mean, 4),
        "ratio_spread": round(float(np.std(ratios)), 4) if ratios else None})
    env.target(not missing, f"one of the two echoes missing: {missing[:6]}")
    env.target(abs(mean - 1.0) <= INTENSITY_RATIO_LIMIT,
               f"second to first intensity {mean:.3f}, truth 1")
    await conclude(env)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_flood_second_echo_strong(dut):
    """The same pair with a second echo of 1.75 photons: both found, ratio of means right."""
    # Chosen on the model over 1,920 trials of other seeds. At 1.75 photons
    # it misses the second echo in 5 trials and reads the ratio of mean
    # intensities 4.4% under the truth. A stronger echo leaves fewer live
    # shots in its own bin, so it is missed no less often and read lower
    # (10.2% under at 2 photons), and at 1.5 photons 21 trials miss it.
    env, pairs, missing = await second_echo_run(dut, mc.SEED_FLOOD_STRONG,
                                                STRONG_SECOND_PHOTONS)
    truth = STRONG_SECOND_PHOTONS / 1.0
    means = [float(np.mean([pair[index] for pair in pairs])) if pairs else float("nan")
             for index in (0, 1)]
    ratio = means[1] / means[0] if pairs else float("nan")
    report_figure(dut, "flood_second_echo_strong", {
        "trials": len(pairs), "missing": len(missing), "truth_ratio": truth,
        "intensity_means": [round(value, 2) for value in means],
        "ratio_of_means": round(ratio, 4)})
    env.check(not missing, f"one of the two echoes missing: {missing[:6]}")
    env.check(abs(ratio / truth - 1.0) <= INTENSITY_RATIO_LIMIT,
              f"ratio of mean intensities {ratio:.3f}, truth {truth:.3f}")
    await conclude(env)


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def test_commit_in_flight(dut):
    """Shot counts and the column count change with columns in flight; each keeps its own."""
    env = await start(dut, mc.SEED_COMMIT_FLIGHT, base_regs(shots=128, columns=4),
                      limit_cycles=14 * PERIOD_CYCLES)
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_COMMIT_FLIGHT))
    await env.wait_columns_started(3, 4 * PERIOD_CYCLES)
    await env.clocks(3000)
    await env.write(REG_SHOTS, shots_reg(96, SHOTS_DEFAULT))
    await env.write(REG_COLUMNS, 3)
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    await env.run_columns(7, 8 * PERIOD_CYCLES, DRAIN_CYCLES)
    coarse = [len(column.shots) for column in env.columns]
    zoom = {}
    for period in env.periods:
        column = env.zoom_column(period)
        if column is not None:
            zoom[column.serial] = sum(1 for shot in period.shots if shot.zoom)
    addresses = [column.shots[0].column for column in env.columns if column.shots]
    figures = {"coarse_shots": coarse, "zoom_shots": zoom, "addresses": addresses}
    report_figure(dut, "commit_in_flight", figures)
    env.check(128 in coarse and 96 in coarse, f"coarse shot counts {coarse}")
    env.check(128 in zoom.values() and SHOTS_DEFAULT in zoom.values(),
              f"zoom shot counts {zoom}")
    env.check(len(env.frames) == len(env.columns),
              f"{len(env.frames)} columns delivered of {len(env.columns)}")
    await conclude(env)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_stop_mid_run(dut):
    """A stop in mid-period: two zoom-only periods deliver every started column."""
    env = await start(dut, mc.SEED_STOP_MID_RUN, base_regs(columns=4),
                      limit_cycles=12 * PERIOD_CYCLES)
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_STOP_MID_RUN))
    await env.wait_columns_started(4, 6 * PERIOD_CYCLES)
    await env.clocks(5000)
    await env.stop()
    await env.settle(DRAIN_CYCLES)
    started = [column.serial for column in env.columns]
    delivered = sorted(env.sb.received)
    zoom_only = [period.serial for period in env.periods
                 if period.info is not None and not period.info["coarse"]["valid"]]
    raw = await env.read(REG_IRQ_RAW)
    report_figure(dut, "stop_mid_run", {"started": started, "delivered": delivered,
                                        "zoom_only_periods": zoom_only})
    env.check(delivered == started, f"started {started}, delivered {delivered}")
    env.check(len(zoom_only) == 2, f"zoom-only periods {zoom_only}")
    env.check(raw >> IRQ_STOPPED & 1, "STOPPED interrupt not raised")
    await conclude(env)


# =============================================================================
# 17 Minimum pass length
# =============================================================================

SEED_MIN_PERIOD   = 148
SEED_COMMIT_BELOW = 149
COMMIT_BIT        = 1 << CTRL_COMMIT
IRQ_ALL           = (1 << (IRQ_COMMIT_ERR + 1)) - 1


def period_cycles(shots):
    """Length of a period of two equal passes with dither on, with margin."""
    return 2 * shots * (112 + 7) + 2000


def dsp_spans(env):
    """DSP cycles of every period, from its coarse column's reference job to its last output."""
    spans = {}
    for period in env.periods:
        info = period.info
        if info is None or not info["coarse"]["valid"]:
            continue
        coarse = info["coarse"]["seq"]
        start_cycle = env.sb.ref_cycles.get(coarse)
        ends = [env.sb.coarse_end_cycles.get(coarse)]
        if info["zoom"]["valid"]:
            ends.append(env.record_marks.get(info["zoom"]["seq"], (None, None))[1])
        if start_cycle is not None and all(end is not None for end in ends):
            spans[period.serial] = max(ends) - start_cycle
    return spans


def zoom_counts(env):
    """Zoom shots fired for each column, by column serial."""
    counts = {}
    for period in env.periods:
        column = env.zoom_column(period)
        if column is not None:
            counts[column.serial] = sum(1 for shot in period.shots if shot.zoom)
    return counts


async def read_pass_min(env, least):
    """PASS_MIN reads the model's value and ignores a write."""
    value = await env.read(REG_PASS_MIN)
    env.check(value == least, f"PASS_MIN reads {value:#x}, model {least}")
    await env.write(REG_PASS_MIN, 0)
    value = await env.read(REG_PASS_MIN)
    env.check(value == least, f"PASS_MIN reads {value:#x} after a write, model {least}")


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def test_min_period(dut):
    """Both passes at PASS_MIN, four echoes on every channel: the laser never waits."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    columns = 7
    length = period_cycles(least)
    # dither off, so every shot interval is the shortest one
    env = await start(dut, SEED_MIN_PERIOD, base_regs(shots=least, columns=4), dither=False,
                      limit_cycles=(columns + 8) * length + DRAIN_CYCLES)
    await read_pass_min(env, least)

    # the commit of start() is taken once the initial clear ends
    await env.wait_idle(2 * length)
    env.check(env.commits and env.commits[-1][1], f"commit at PASS_MIN refused: {env.commits}")

    # Each pass gets the signal of an 84-shot pass, because at 29 shots the
    # four targets of 0.6 photons are not reported on every channel.
    scene = scenes.four_echo_scene(env.num_ch, photons=0.6 * pass_min(32) / least)
    await env.enable(mc_source(env, scene, SEED_MIN_PERIOD))

    # LASER_IDLE over the periods that carry both passes
    await env.wait_columns_started(3, 4 * length)
    idle_start = await env.read(REG_LASER_IDLE)
    await env.wait_columns_started(columns, (columns + 2) * length)
    idle_end = await env.read(REG_LASER_IDLE)
    await env.run_columns(columns, length, DRAIN_CYCLES)

    late, measured = interleaved_gaps(env)
    full = {period.serial for period in env.periods
            if period.column is not None and env.zoom_column(period) is not None}
    spans = dsp_spans(env)
    overruns = await env.read(REG_OVERRUNS)
    raw = await env.read(REG_IRQ_RAW)
    flagged = [decode_header(frame[0]).sequence for frame in env.frames
               if decode_header(frame[0]).overrun]
    short = [(seq, sum(len(echoes) for echoes in per_channel.values()))
             for seq, per_channel in echoes_of(env).items()
             if sum(len(echoes) for echoes in per_channel.values()) != 4 * env.num_ch]
    figures = {"pass_min": least, "dsp_work": dsp_work(num_ch), "columns": len(env.columns),
               "periods_with_both_passes": len(full), "triggers_measured": measured,
               "late_triggers": len(late), "worst_hold": max((e for _, e in late), default=0),
               "laser_idle_steady": idle_end - idle_start, "overruns": overruns,
               "dsp_cycles": spans, "worst_dsp": max(spans.values(), default=None),
               "shortest_period": 224 * least, "columns_not_full": short}
    record_figures("min_period", figures)

    env.check(len(full) >= 4, f"only {len(full)} periods carry both passes")
    env.check(measured >= 4 * 2 * least, f"only {measured} interleaved triggers")
    env.check(not late, f"{len(late)} triggers late while both passes run: {late[:6]}")
    env.check(idle_end == idle_start, f"LASER_IDLE rose by {idle_end - idle_start} while "
                                      "both passes ran")
    env.check(overruns == 0, f"OVERRUNS {overruns}, no boundary may be held at PASS_MIN")
    env.check(not raw >> IRQ_OVERRUN & 1, f"OVERRUN interrupt raised (IRQ_RAW {raw:#x})")
    env.check(not flagged, f"columns with the overrun flag: {flagged}")
    env.check(spans, "no period timed")
    env.check(all(span <= dsp_work(num_ch) for span in spans.values()),
              f"DSP time over W = {dsp_work(num_ch)}: {spans}")
    env.check(not short, f"columns without four echoes on every channel: {short}")
    await conclude(env)


async def expect_commit(env, where, applied, pending=False):
    """CTRL.COMMIT and the COMMIT and COMMIT_ERR bits after a commit was taken."""
    ctrl = await env.read(REG_CTRL)
    raw = await env.read(REG_IRQ_RAW)
    env.check(bool(ctrl & COMMIT_BIT) == pending,
              f"{where}: CTRL.COMMIT reads {ctrl >> CTRL_COMMIT & 1}, expected {int(pending)}")
    env.check(bool(raw >> IRQ_COMMIT & 1) == applied,
              f"{where}: IRQ_RAW.COMMIT {raw >> IRQ_COMMIT & 1}, applied {applied}")
    env.check(bool(raw >> IRQ_COMMIT_ERR & 1) != applied,
              f"{where}: IRQ_RAW.COMMIT_ERR {raw >> IRQ_COMMIT_ERR & 1}, applied {applied}")
    env.check(env.commits and env.commits[-1][1] == applied,
              f"{where}: the model's commits {env.commits[-3:]}, applied {applied} expected")
    await env.write(REG_IRQ_RAW, IRQ_ALL)


async def commit_taken(env, limit_cycles):
    """Wait for the next boundary strobe after a pending commit, then a few cycles."""
    count = len(env.strobes)
    start_cycle = env.cycle
    while len(env.strobes) == count:
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"no boundary strobe within {limit_cycles} cycles")
        await env.clocks(16)
    await env.clocks(4)
    return env.strobes[-1][0]


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def test_commit_below_min(dut):
    """Commits with a pass one shot below PASS_MIN are refused, idle and running."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    first, last = (least, least), (least + 8, least + 8)
    length = period_cycles(least + 8)
    env = await start(dut, SEED_COMMIT_BELOW, base_regs(shots=least, columns=4),
                      dither=False, limit_cycles=16 * length + DRAIN_CYCLES)
    # the commit of start() stays pending through the initial clear
    await env.wait_idle(20000)
    await read_pass_min(env, least)
    await expect_commit(env, "commit at PASS_MIN", True)

    # refused at once while idle, SHOTS reads as written
    for coarse, zoom in ((least - 1, least + 8), (least + 8, least - 1)):
        await env.write(REG_SHOTS, shots_reg(coarse, zoom))
        await env.write(REG_CTRL, COMMIT_BIT)
        await env.clocks(2)
        value = await env.read(REG_SHOTS)
        env.check(value == shots_reg(coarse, zoom), f"SHOTS reads {value:#x}")
        await expect_commit(env, f"idle commit of {coarse} and {zoom} shots", False)

    # COMMIT_ERR sits in byte 1 of IRQ_RAW and IRQ_EN
    await env.write(REG_SHOTS, shots_reg(least - 1, least))
    await env.write(REG_CTRL, COMMIT_BIT)
    await env.write(REG_IRQ_EN, 1 << IRQ_COMMIT_ERR)
    await env.clocks(2)
    env.check(int(dut.irq.value) == 1, "o_irq low with COMMIT_ERR raised and enabled")
    await env.write(REG_IRQ_RAW, 1 << IRQ_COMMIT_ERR, strobe=0x1)
    raw = await env.read(REG_IRQ_RAW)
    env.check(raw >> IRQ_COMMIT_ERR & 1, "COMMIT_ERR cleared by a write without byte strobe 1")
    await env.write(REG_IRQ_RAW, 1 << IRQ_COMMIT_ERR, strobe=0x2)
    raw = await env.read(REG_IRQ_RAW)
    env.check(not raw >> IRQ_COMMIT_ERR & 1, "COMMIT_ERR not cleared by its W1C")
    env.check(int(dut.irq.value) == 0, "o_irq high after COMMIT_ERR was cleared")
    await env.write(REG_IRQ_EN, 0)

    scene = dim_scene(env.num_ch)
    await env.enable(mc_source(env, scene, SEED_COMMIT_BELOW))

    # refused at a boundary, coarse pass short
    await env.wait_columns_started(2, 3 * length)
    await env.clocks(200)
    await env.write(REG_SHOTS, shots_reg(least - 1, least + 8))
    strobes = len(env.strobes)
    await env.write(REG_CTRL, COMMIT_BIT)
    ctrl = await env.read(REG_CTRL)
    if len(env.strobes) == strobes:
        env.check(ctrl & COMMIT_BIT, "CTRL.COMMIT reads 0 while the commit is pending")
    await commit_taken(env, length)
    await expect_commit(env, "running commit of a short coarse pass", False)

    # refused at a boundary, zoom pass short, with a legal SHOTS write in
    # the strobe cycle that the check must not see
    tries = []
    while len(tries) < 4:
        await env.wait_columns_started(len(env.columns) + 1, 2 * length)
        await env.clocks(200)
        await env.write(REG_SHOTS, shots_reg(least + 8, least - 1))
        await env.write(REG_CTRL, COMMIT_BIT)
        strobe = await predicted_strobe(env)
        await env.write_at(strobe, REG_SHOTS, shots_reg(*last))
        await env.clocks(20)
        hit = any(cycle == strobe for cycle, _ in env.strobes)
        tries.append((strobe, hit))
        if hit:
            break
        await env.write(REG_IRQ_RAW, IRQ_ALL)
    env.check(tries[-1][1], f"SHOTS write not aligned with a strobe: {tries}")
    await expect_commit(env, "running commit of a short zoom pass, SHOTS written in the "
                             "strobe", False)

    # the legal set that the strobe write left, with a new column count
    await env.write(REG_COLUMNS, 3)
    await env.write(REG_CTRL, COMMIT_BIT)
    await commit_taken(env, length)
    await expect_commit(env, "running commit of the legal set", True)
    applied_at = next(cycle for cycle, applied in env.commits
                      if applied and cycle > env.runs[0].enable_cycle)
    await env.run_columns(len(env.columns) + 3, 4 * length, DRAIN_CYCLES)

    # refused and then applied at once, idle again
    await env.write(REG_SHOTS, shots_reg(least, least - 1))
    await env.write(REG_CTRL, COMMIT_BIT)
    await env.clocks(2)
    await expect_commit(env, "idle commit after the run", False)
    await env.write(REG_SHOTS, shots_reg(*first))
    await env.write(REG_CTRL, COMMIT_BIT)
    await env.clocks(2)
    await expect_commit(env, "idle legal commit after the run", True)

    # columns before the legal commit keep the first set, later ones take the last
    coarse = [len(column.shots) for column in env.columns]
    zoom = zoom_counts(env)
    wrong = []
    for column in env.columns:
        want = last if column.strobe_cycle is not None and column.strobe_cycle >= applied_at \
            else first
        seen = (len(column.shots), zoom.get(column.serial))
        if seen != want:
            wrong.append((column.serial, seen, want))
    record_figures("commit_below_min", {
        "pass_min": least, "coarse_shots": coarse, "zoom_shots": zoom, "tries": tries,
        "applied_at": applied_at, "commits": env.commits})
    env.check(not wrong, f"columns whose shot counts are not the applied set: {wrong}")
    env.check(least + 8 in coarse and least in coarse, f"coarse shot counts {coarse}")
    env.check(least - 1 not in coarse and least - 1 not in zoom.values(),
              f"a refused count was used: coarse {coarse}, zoom {zoom}")
    await conclude(env)


# =============================================================================
# 18 Commits in the initial clear and at every boundary
# =============================================================================

SEED_COMMIT_CLEAR = 150
SEED_COMMIT_CHAIN = 151
STATUS_STATE      = 0x7
STATUS_CLEAR_DONE = 1 << 16


async def reset_with_write(env, address, data):
    """Reset, then a write whose access phase is the first cycle after it.

    Returns that cycle and the ready and error outputs seen in it.
    """
    h = env.h
    dut = env.dut
    h["reset_request"].value = 1
    await env.clocks(6)
    h["reset_request"].value = 0

    # rst_n rises at the next edge, so this cycle is the last one in reset
    h["apb_psel"].value = 1
    h["apb_penable"].value = 0
    h["apb_pwrite"].value = 1
    h["apb_paddr"].value = address
    h["apb_pwdata"].value = data
    h["apb_pstrb"].value = 0xF
    await RisingEdge(dut.clk)
    h["apb_penable"].value = 1
    await FallingEdge(dut.clk)
    first = env.now()
    released = int(h["rst_n"].value)
    ready = int(dut.apb_pready.value)
    error = int(dut.apb_pslverr.value)
    await RisingEdge(dut.clk)
    h["apb_psel"].value = 0
    h["apb_penable"].value = 0
    h["apb_pwrite"].value = 0
    env.check(released, f"reset still asserted in cycle {first}")
    return first, ready, error


async def read_at(env, cycle, address):
    """Read with its setup phase, which samples the register, in the given monitor cycle."""
    h = env.h
    dut = env.dut
    if env.now() < cycle - 8:
        await env.clocks(cycle - 8 - env.now())
    await FallingEdge(dut.clk)
    while env.now() < cycle - 1:
        await FallingEdge(dut.clk)
    if env.now() != cycle - 1:
        raise RuntimeError(f"cycle {cycle} already passed (now {env.now()})")
    await RisingEdge(dut.clk)
    h["apb_psel"].value = 1
    h["apb_penable"].value = 0
    h["apb_pwrite"].value = 0
    h["apb_paddr"].value = address
    h["apb_pstrb"].value = 0
    await RisingEdge(dut.clk)
    h["apb_penable"].value = 1
    await FallingEdge(dut.clk)
    value = dut.apb_prdata.value.to_unsigned()
    await RisingEdge(dut.clk)
    h["apb_psel"].value = 0
    h["apb_penable"].value = 0
    return value


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_commit_in_clear(dut):
    """A commit written in the initial clear waits for idle and takes the shadow set of then."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    coarse, zoom = least + 8, least + 4
    length = period_cycles(coarse)
    env = TopEnv(dut, seed=SEED_COMMIT_CLEAR)
    env.watchdog(4 * 12000 + 6 * length + DRAIN_CYCLES)

    # rst_n can read high before the power-on reset starts
    await env.clocks(40)
    await env.wait_reset_done()

    # Four resets, each followed by a SHOTS write in its first cycle and a
    # commit. The clear ends at a different probe each time, because APB
    # reads are two cycles apart: STATUS before and in the first idle
    # cycle, CTRL.COMMIT in that cycle and the next.
    probes = ((-1, REG_STATUS), (0, REG_STATUS), (0, REG_CTRL), (1, REG_CTRL))
    seen, first_cycles = [], []
    for offset, address in probes:
        first, ready, error = await reset_with_write(env, REG_SHOTS, shots_reg(coarse, zoom))
        first_cycles.append(first)
        env.check(ready == 1 and error == 0,
                  f"SHOTS write in the first cycle after reset: pready {ready}, "
                  f"pslverr {error}")
        await env.write(REG_CTRL, COMMIT_BIT)

        # shadow write after the commit, still inside the clear
        await env.write(REG_COLUMNS, 2)
        value = await env.read(REG_SHOTS)
        env.check(value == shots_reg(coarse, zoom), f"SHOTS reads {value:#x} after reset")
        ctrl = await env.read(REG_CTRL)
        status = await env.read(REG_STATUS)
        raw = await env.read(REG_IRQ_RAW)
        env.check(ctrl & COMMIT_BIT, "CTRL.COMMIT reads 0 during the clear")
        env.check(status & STATUS_STATE == 0 and not status & STATUS_CLEAR_DONE,
                  f"STATUS {status:#x} during the clear")
        env.check(not raw >> IRQ_COMMIT & 1, "COMMIT raised during the clear")
        env.check(env.clear_end is not None and env.cycle < env.clear_end - 8,
                  f"clear predicted to end at {env.clear_end}, now {env.cycle}")
        idle = env.clear_end
        value = await read_at(env, idle + offset, address)
        seen.append((offset, address, value))
        await env.clocks(4)
        raw = await env.read(REG_IRQ_RAW)
        env.check(raw >> IRQ_COMMIT & 1 and not raw >> IRQ_COMMIT_ERR & 1,
                  f"IRQ_RAW {raw:#x} after the clear, COMMIT expected")
        env.check(env.commits and env.commits[-1] == (idle, True),
                  f"model commits {env.commits}, one at cycle {idle} expected")

    # the probes, cycle by cycle around the first idle cycle
    want = {(-1, REG_STATUS): 0, (0, REG_STATUS): 1, (0, REG_CTRL): 1, (1, REG_CTRL): 0}
    for offset, address, value in seen:
        field = value & STATUS_STATE if address == REG_STATUS else value >> CTRL_COMMIT & 1
        name = "STATUS state" if address == REG_STATUS else "CTRL.COMMIT"
        env.check(field == want[(offset, address)],
                  f"{name} reads {field} in cycle {offset:+d} of the first idle cycle, "
                  f"{want[(offset, address)]} expected")

    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, SEED_COMMIT_CLEAR))
    await env.run_columns(2, 3 * length, DRAIN_CYCLES)

    zoom_seen = zoom_counts(env)
    counts = [(len(c.shots), zoom_seen.get(c.serial)) for c in env.columns]
    addresses = [c.shots[0].column for c in env.columns if c.shots]
    record_figures("commit_in_clear", {
        "pass_min": least, "first_cycles": first_cycles, "clear_end": env.clear_end,
        "probes": [(o, a, v) for o, a, v in seen], "shots": counts,
        "addresses": addresses, "commits": env.commits})
    env.check(counts == [(coarse, zoom)] * len(env.columns) and len(counts) == 2,
              f"columns fired (coarse, zoom) {counts}, {(coarse, zoom)} expected")
    env.check(addresses == [0, 1], f"column addresses {addresses}, COLUMNS 2 expected")
    await conclude(env)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_commit_every_boundary(dut):
    """Back-to-back commits at five boundaries rotate through the four context slots."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    columns = 5
    length = period_cycles(least + 4 * columns)
    env = await start(dut, SEED_COMMIT_CHAIN, base_regs(shots=least, columns=4),
                      limit_cycles=(columns + 4) * length + DRAIN_CYCLES)
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, SEED_COMMIT_CHAIN))

    # a new set is written and committed right after each strobe, so a
    # commit is pending at every boundary from the second on
    sets = {}
    for index in range(1, columns):
        count = len(env.strobes)
        while len(env.strobes) == count:
            await env.clocks(16)
        coarse, zoom = least + 4 * index, least + 2 * index
        await env.write(REG_SHOTS, shots_reg(coarse, zoom))
        await env.write(REG_CTRL, COMMIT_BIT)
        sets[index] = (coarse, zoom)
    await env.wait_columns_started(columns, 2 * length)
    await env.clocks(2000)
    strobes = len(env.strobes)
    await env.stop()

    # a commit after the last zoom-only strobe waits for idle
    while len(env.strobes) < strobes + 2:
        await env.clocks(64)
    await env.clocks(200)
    await env.write(REG_SHOTS, shots_reg(least + 1, least + 1))
    await env.write(REG_CTRL, COMMIT_BIT)
    ctrl = await env.read(REG_CTRL)
    env.check(ctrl & COMMIT_BIT, "CTRL.COMMIT reads 0 while the sequencer stops")
    await env.settle(DRAIN_CYCLES)
    ctrl = await env.read(REG_CTRL)
    env.check(not ctrl & COMMIT_BIT, "CTRL.COMMIT still pending in idle")

    zoom_seen = zoom_counts(env)
    wrong = []
    for column in env.columns:
        ctx = Context.from_registers(column.regs, env.num_ch)
        want = sets.get(column.serial, (least, least))
        seen = (len(column.shots), zoom_seen.get(column.serial))
        if seen != want or (ctx.shots_coarse, ctx.shots_zoom) != want:
            wrong.append((column.serial, seen, want))
    slots = [column.slot for column in env.columns]
    record_figures("commit_every_boundary", {
        "pass_min": least, "slots": slots, "waits": env.commit_waits,
        "commits": env.commits, "shots": {c.serial: (len(c.shots), zoom_seen.get(c.serial))
                                          for c in env.columns}})
    env.check(len(env.columns) == columns, f"{len(env.columns)} columns started")
    env.check(not wrong, f"columns (serial, fired, committed): {wrong}")
    env.check(slots == [1, 0, 2, 3, 1], f"context slots {slots}")
    env.check(not env.commit_waits, f"commits waited for a slot at {env.commit_waits}")
    env.check(env.slot_current == 0, f"slot {env.slot_current} current after the idle commit")
    await conclude(env)


SEED_COMMIT_ENABLE = 180
STATE_RUNNING      = 2
STATUS_GUARD       = 4              # cycles between a polled read and its sampling cycle


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_commit_enable_in_clear(dut):
    """COMMIT and ENABLE in the initial clear, COLUMNS written again after both."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    coarse, zoom = least + 6, least + 2
    columns = 4
    length = period_cycles(coarse)
    env = TopEnv(dut, seed=SEED_COMMIT_ENABLE)
    env.watchdog(12000 + (columns + 4) * length + DRAIN_CYCLES)
    await env.clocks(40)
    await env.wait_reset_done()
    await env.clocks(2)

    # The second COLUMNS write follows the commit and the enable but
    # precedes the end of the clear, so the committed set holds it.
    await env.write(REG_SHOTS, shots_reg(coarse, zoom))
    await env.write(REG_COLUMNS, 2)
    await env.write(REG_CTRL, COMMIT_BIT)
    await env.enable(mc_source(env, scenes.quiet_scene(env.num_ch), SEED_COMMIT_ENABLE))
    await env.write(REG_COLUMNS, 3)
    ctrl = await env.read(REG_CTRL)
    raw = await env.read(REG_IRQ_RAW)
    clear_end = env.clear_end
    env.check(clear_end is not None and env.cycle < clear_end - 200,
              f"writes end at cycle {env.cycle}, clear predicted to end at {clear_end}")
    env.check(ctrl & COMMIT_BIT, "CTRL.COMMIT reads 0 during the clear")
    env.check(not raw >> IRQ_COMMIT & 1, f"IRQ_RAW {raw:#x} during the clear")

    # STATUS polled up to the clear end, then read in its first cycle after
    polls = []
    while env.cycle < clear_end - 120:
        polls.append((env.cycle, await env.read(REG_STATUS)))
        await env.clocks(50)
    first = await read_at(env, clear_end, REG_STATUS)

    # on to the first trigger, the commit taken before the first column binds
    while not env.shots and env.cycle < clear_end + 4 * length:
        polls.append((env.cycle, await env.read(REG_STATUS)))
        await env.clocks(50)
    env.check(env.shots, f"no trigger within {4 * length} cycles of the clear end")
    ctrl = await env.read(REG_CTRL)
    raw = await env.read(REG_IRQ_RAW)
    env.check(not ctrl & COMMIT_BIT, "CTRL.COMMIT still reads 1 after the first trigger")
    env.check(raw >> IRQ_COMMIT & 1 and not raw >> IRQ_COMMIT_ERR & 1,
              f"IRQ_RAW {raw:#x} after the first trigger, COMMIT alone expected")

    await env.run_columns(columns, (columns + 2) * length, DRAIN_CYCLES)

    early = [(cycle, status) for cycle, status in polls
             if cycle < clear_end - STATUS_GUARD
             and (status & STATUS_STATE != 0 or status & STATUS_CLEAR_DONE)]
    late = [(cycle, status) for cycle, status in polls
            if cycle > clear_end + STATUS_GUARD
            and (status & STATUS_STATE != STATE_RUNNING or not status & STATUS_CLEAR_DONE)]
    idle = [cycle for cycle, status in polls if status & STATUS_STATE == SEQ_IDLE]
    zoom_seen = zoom_counts(env)
    counts = [(len(c.shots), zoom_seen.get(c.serial)) for c in env.columns]
    addresses = [c.shots[0].column for c in env.columns if c.shots]
    headers = [decode_header(frame[0]).column for frame in env.frames]
    record_figures("commit_enable_in_clear", {
        "pass_min": least, "clear_end": clear_end, "status_first_cycle": first,
        "polls": len(polls), "shots": counts, "addresses": addresses,
        "header_columns": headers, "commits": env.commits})
    env.check(not early, f"STATUS before the clear end, init clear expected: {early[:4]}")
    env.check(first & STATUS_STATE == STATE_RUNNING and first & STATUS_CLEAR_DONE,
              f"STATUS {first:#x} in cycle {clear_end}, running with the clear done expected")
    env.check(not late, f"STATUS after the clear end, running expected: {late[:4]}")
    env.check(not idle, f"STATUS idle before the stop at cycles {idle[:4]}")
    env.check(counts == [(coarse, zoom)] * columns,
              f"columns fired (coarse, zoom) {counts}, {(coarse, zoom)} expected")
    env.check(addresses == [0, 1, 2, 0], f"column addresses {addresses}, COLUMNS 3 expected")
    env.check(headers == addresses, f"header columns {headers}, fired {addresses}")
    await conclude(env)


# -----------------------------------------------------------------------------
# Context slot reuse behind the DSP path
# -----------------------------------------------------------------------------

SEED_SLOT_REUSE   = 152
SLOT_K            = (0x40, 0x30, 0x48, 0x38, 0x28)
SLOT_AMBIENT      = ((6, 0), (5, 16), (4, 40))          # pre_len, guard
SLOT_XT_RANGE     = (32, 24, 16, 28, 20)
SLOT_ZRADIUS      = (4, 3, 5)
SLOT_TMPL_COARSE  = ((0x2000, 0x4000, 0x2000), (0x1800, 0x4000, 0x1800),
                     (0x2000, 0x3800, 0x2000))
SLOT_TMPL_TAP     = 6                                     # first of the three taps set
SLOT_OFFSET_STEP  = 96                                    # 1/16 LSB
SLOT_WALK_STEP    = 8                                     # 1/16 LSB
SLOT_FIELDS       = ("k", "zradius", "pre_len", "guard", "R", "coarse template", "walk",
                     "offsets")


def slot_settings(index, num_ch):
    """Shadow values of column index, a field of every DSP stage changed.

    Every field cycles with a period of 3, 5, 9 or 11 columns, so the set
    of a column differs from that of the column four earlier, whose context
    slot it takes once the slots rotate.
    """
    pre_len, guard = SLOT_AMBIENT[index % 3]
    regs = {
        REG_AMBIENT: (8 << 16) | (guard << 8) | pre_len,
        REG_PEAK: (SLOT_ZRADIUS[index % 3] << 12) | (2 << 8) | SLOT_K[index % 5],
        REG_XT_CTRL: xt_ctrl(range_bins=SLOT_XT_RANGE[index % 5]),
    }

    # coarse template, taps 6 to 8 (words 3 and 4)
    taps = list(TMPL_COARSE_RESET)
    taps[SLOT_TMPL_TAP:SLOT_TMPL_TAP + 3] = SLOT_TMPL_COARSE[index % 3]
    for pair, word in enumerate(tmpl_words(taps)):
        regs[reg_tmpl(REG_TMPL_COARSE, pair)] = word

    # walk table
    walk = [((index * 5 + entry) % 9 - 4) * SLOT_WALK_STEP for entry in range(16)]
    for pair in range(8):
        regs[reg_walk(pair)] = (walk[2 * pair] & 0xFFFF) | ((walk[2 * pair + 1] & 0xFFFF) << 16)

    # range offset per channel, skew kept at zero
    for ch in range(num_ch):
        offset = ((index * 7 + ch * 3) % 11 - 5) * SLOT_OFFSET_STEP
        regs[reg_skew(ch)] = (offset & 0xFFFF) << 16
    return regs


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_slot_reuse_dsp_tail(dut):
    """Commits at every boundary at PASS_MIN, four echoes: each slot reused behind its column."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    columns = 16
    length = period_cycles(least)

    # dither off, so every period is as short as PASS_MIN allows
    env = await start(dut, SEED_SLOT_REUSE,
                      base_regs(shots=least, columns=4, extra=slot_settings(0, num_ch)),
                      dither=False, limit_cycles=(columns + 6) * length + DRAIN_CYCLES)
    scene = scenes.four_echo_scene(env.num_ch)
    await env.enable(mc_source(env, scene, SEED_SLOT_REUSE))

    # set n is written after strobe n - 1 and taken at strobe n
    missed = []
    for index in range(1, columns):
        await env.wait_columns_started(index, 2 * length)
        for address, value in slot_settings(index, num_ch).items():
            await env.write(address, value)
        await env.write(REG_CTRL, COMMIT_BIT)
        if len(env.strobes) > index:
            missed.append(index)
    await env.run_columns(columns, 3 * length, DRAIN_CYCLES)

    # the committed set of every column and the slot it took
    def changed(ctx):
        return (ctx.k, ctx.zradius, ctx.pre_len_log2, ctx.guard, ctx.xt_range,
                ctx.tmpl_coarse, ctx.walk, [ctx.chan[ch].offset for ch in range(num_ch)])

    wrong, same = [], []
    base = base_regs(shots=least, columns=4)
    contexts = [Context.from_registers(column.regs, num_ch) for column in env.columns]
    for serial, ctx in enumerate(contexts):
        want = Context.from_registers({**base, **slot_settings(serial, num_ch)}, num_ch)
        if ctx != want:
            wrong.append(serial)
        if serial >= 4:
            same += [(serial, field) for field, new, old in
                     zip(SLOT_FIELDS, changed(ctx), changed(contexts[serial - 4])) if new == old]
    slots = [column.slot for column in env.columns]
    reused = [serial for serial in range(4, len(slots)) if slots[serial] == slots[serial - 4]]

    # cycles from the last record of the slot's previous column to the strobe
    # that rewrote the slot
    margins, early = {}, []
    for serial in reused:
        column = env.columns[serial]
        end = env.record_marks.get(serial - 4, (None, None))[1]
        if end is None or column.strobe_cycle is None or end >= column.strobe_cycle:
            early.append((serial, end, column.strobe_cycle))
        else:
            margins[serial] = column.strobe_cycle - end

    received = echoes_of(env)
    echoes = {seq: sum(len(found) for found in per_channel.values())
              for seq, per_channel in sorted(received.items())}
    spans = dsp_spans(env)
    figures = {"pass_min": least, "columns": len(env.columns), "slots": slots,
               "commits": len(env.commits), "waits": env.commit_waits,
               "echoes_per_column": echoes, "dsp_cycles": spans,
               "worst_dsp": max(spans.values(), default=None), "dsp_work": dsp_work(num_ch),
               "reuse_margin_cycles": margins,
               "least_reuse_margin": min(margins.values(), default=None)}
    record_figures("slot_reuse_dsp_tail", figures)

    env.check(len(env.columns) == columns, f"{len(env.columns)} columns started")
    env.check(not missed, f"sets written after the strobe that should take them: {missed}")
    env.check(not wrong, f"columns whose context is not their own set: {wrong}")
    env.check(not same, f"fields equal to those of the slot's previous column: {same}")
    env.check(all(applied for _, applied in env.commits), f"commits refused: {env.commits}")
    env.check(not env.commit_waits, f"commits waited for a slot at {env.commit_waits}")
    env.check(reused == list(range(4, columns)), f"slots {slots}, reused by columns {reused}")
    env.check(not early, f"slots rewritten before the last record of their previous column "
                         f"(column, record end, strobe): {early}")
    env.check(len(env.frames) == len(env.columns),
              f"{len(env.frames)} columns delivered of {len(env.columns)}")
    env.check(all(count >= 3 * env.num_ch for count in echoes.values()),
              f"columns with fewer than three echoes per channel: {echoes}")
    await conclude(env)


SEED_ABORT_ZOOM_TAIL = 153


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_abort_zoom_tail(dut):
    """An abort while the last zoom job of a column is in the DSP path: no column leaves in part."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    length = period_cycles(least)
    env = await start(dut, SEED_ABORT_ZOOM_TAIL, base_regs(shots=least, columns=4),
                      dither=False, limit_cycles=10 * length + DRAIN_CYCLES)
    env.sb.missing_allowed = True
    scene = scenes.four_echo_scene(env.num_ch)
    await env.enable(mc_source(env, scene, SEED_ABORT_ZOOM_TAIL))

    # The DSP work of the period of column 3 reads the zoom jobs of column 1
    # and then the coarse jobs of column 3. The abort follows the first
    # coarse beat, while the zoom job of the last channel is downstream.
    coarse, zoom = 3, 1
    await env.wait_columns_started(coarse + 1, (coarse + 2) * length)
    while coarse not in env.sb.coarse_end_cycles:
        await env.clocks(1)
    abort_cycle = env.cycle
    await env.abort()
    await env.wait_idle(DRAIN_CYCLES)
    await env.clocks(2000)

    read_whole = zoom in env.sb.results and env.sb.results[zoom].zoom_checked
    last_record = env.record_marks.get(zoom, (None, None))[1]
    delivered = sorted(env.sb.received)
    drops = await env.read(REG_COL_DROPS)
    figures = {"abort_cycle": abort_cycle, "zoom_read_whole": read_whole,
               "last_record_of_zoom_column": last_record, "started": len(env.columns),
               "delivered": delivered, "col_drops": drops}
    record_figures("abort_zoom_tail", figures)
    env.check(read_whole, f"zoom jobs of column {zoom} not all read before the abort")
    env.check(last_record is None or last_record > abort_cycle,
              f"last record of column {zoom} at cycle {last_record}, before the abort at "
              f"{abort_cycle}")
    await conclude(env)


SEED_ABORT_ZOOM_SWEEP = 154

# Abort points of the sweep: a zoom pair of the last channel's job at the
# bank reader, or cycles after the reader's last zoom beat of the column.
ABORT_POINTS = [("pair", 36), ("pair", 46), ("after", 0), ("after", 30), ("after", 60),
                ("after", 90), ("after", 120), ("after", 160), ("after", 240)]


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_zoom_sweep(dut):
    """Aborts from inside the last zoom job of a column to its last record: whole or dropped."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    length = period_cycles(least)
    runs = len(ABORT_POINTS)
    env = await start(dut, SEED_ABORT_ZOOM_SWEEP, base_regs(shots=least, columns=4),
                      dither=False, limit_cycles=runs * 6 * length + DRAIN_CYCLES)
    env.sb.missing_allowed = True
    scene = scenes.four_echo_scene(env.num_ch)
    source = mc_source(env, scene, SEED_ABORT_ZOOM_SWEEP)

    # Each run aborts once, while the second column of the run is on its way
    # from the bank reader to the record stream.
    outcomes = []
    for index, (kind, value) in enumerate(ABORT_POINTS):
        first = len(env.columns)
        zoom = first + 1
        if index == 0:
            await env.enable(source)
        else:
            await env.reenable()
        await env.wait_columns_started(first + 4, 5 * length)
        last_job = (zoom, JOB_ZOOM, env.num_ch - 1)

        def read_done():
            result = env.sb.results.get(zoom)
            return result is not None and result.zoom_checked

        if kind == "pair":
            while not read_done() and (last_job not in env.sb.jobs or
                                       len(env.sb.jobs[last_job].beats[SEG_BINS]) < value):
                await env.clocks(1)
        else:
            while not read_done():
                await env.clocks(1)
            await env.clocks(value)
        abort_cycle = env.cycle
        await env.abort()
        await env.wait_idle(DRAIN_CYCLES)
        await env.clocks(2000)
        outcomes.append({"point": f"{kind} {value}", "column": zoom, "abort_cycle": abort_cycle,
                         "delivered": zoom in env.sb.received,
                         "last_record": env.record_marks.get(zoom, (None, None))[1]})

    drops = await env.read(REG_COL_DROPS)
    record_figures("abort_zoom_sweep", {"outcomes": outcomes, "started": len(env.columns),
                                        "delivered": sorted(env.sb.received),
                                        "col_drops": drops})
    env.check(len(outcomes) == runs, f"{len(outcomes)} of {runs} aborts made")
    await conclude(env)


SEED_ABORT_BATCH = 155

# Abort points of the batch sweep, in cycles after the bank reader's last
# coarse beat of the column. At 8 channels the batch ends within about 700
# cycles of that beat, so the last point falls after it.
BATCH_ABORT_POINTS = (0, 140, 280, 420, 560, 700)
BATCH_XT_SETS      = ((32, 0x2000, 0x0100), (24, 0x3400, 0x0200), (28, 0x1400, 0x0080))
BATCH_FETCH_DELAY  = 64          # XT_WSEL write after the last coarse beat, batch started
BATCH_COLUMNS      = 3


def batch_settings(index):
    """Canceller fields of commit index, each differing from the one before."""
    range_bins, mu, eps = BATCH_XT_SETS[index % len(BATCH_XT_SETS)]
    return {REG_XT_CTRL: xt_ctrl(range_bins=range_bins), REG_XT_STEP: xt_step(mu=mu, eps=eps)}


async def commit_at_strobe(env, limit_cycles):
    """Wait for a pending commit to be taken at a boundary strobe."""
    start_cycle = env.cycle
    while env.commit_pending:
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"commit not taken within {limit_cycles} cycles")
        await env.clocks(16)


async def watch_abort_drain(env, end):
    """STATUS and a weight fetch, read in turn from the abort to idle.

    The fetch is made only in a cycle in which no batch runs, so a fetch
    written once the batch has started is done only after the batch, and
    XT_WDATA bit 31 reading 0 shows the batch running up to two cycles
    before the read. Returns the STATUS reads, the XT_WDATA reads and the
    cycle of the XT_WSEL write. A read is listed at the cycle it samples, its
    setup phase, which is the cycle before the one it returns in.
    """
    statuses, fetches = [], []
    fetch_write = None
    idle = False
    while not idle or not fetches or not fetches[-1][1]:
        if fetch_write is None and (idle or env.cycle >= end + BATCH_FETCH_DELAY):
            await env.write(REG_XT_WSEL, 0)
            fetch_write = env.cycle
        if not idle:
            status = await env.read(REG_STATUS)
            statuses.append((env.cycle - 1, status))
            if status & 0x7 == SEQ_IDLE:
                idle = True
                env.on_idle(await env.read(REG_STATUS))
            else:
                env.status_seen(status)
        if fetch_write is not None and (not fetches or not fetches[-1][1]):
            done = await env.read(REG_XT_WDATA) >> 31
            fetches.append((env.cycle - 1, done))
    return statuses, fetches, fetch_write


def held_in_batch(statuses, fetches, fetch_write, slot):
    """STATUS reads made while the batch ran, and those without the slot in use."""
    running, missing = [], []
    for cycle, status in statuses:
        later = next((done for read, done in fetches if read - 2 >= cycle), None)
        if cycle > fetch_write + 1 and later == 0:
            running.append(cycle)
            if not status >> (8 + slot) & 1:
                missing.append(cycle)
    return running, missing


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_batch_slot(dut):
    """Aborts in a stop's drain across the canceller's batch, then a commit at once."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    length = period_cycles(least)
    runs = len(BATCH_ABORT_POINTS)
    commits = 0
    env = await start(dut, SEED_ABORT_BATCH,
                      base_regs(shots=least, columns=4, extra=batch_settings(commits)),
                      dither=False, limit_cycles=(runs + 1) * 6 * length + DRAIN_CYCLES)
    env.sb.missing_allowed = True
    await env.calibrate(2)
    source = mc_source(env, scenes.glass_scene(num_ch, 0.25), SEED_ABORT_BATCH)

    # Each run stops in the period of its third column, whose batch then
    # runs in the first zoom-only period. Every column of a run takes a slot
    # of its own, and a commit at the zoom-only strobe moves the current slot
    # off the third column's, so after the abort that slot is held by the
    # column's coarse period and then by its batch alone. A commit written
    # after the abort is taken in the first idle cycle.
    outcomes = []
    for index, offset in enumerate(BATCH_ABORT_POINTS):
        first = len(env.columns)
        if index == 0:
            await env.enable(source)
        else:
            await env.reenable()
        for started in range(1, BATCH_COLUMNS):
            await env.wait_columns_started(first + started, 3 * length)
            commits += 1
            await env.configure(batch_settings(commits))
        await env.wait_columns_started(first + BATCH_COLUMNS, 3 * length)
        last = first + BATCH_COLUMNS - 1
        await env.stop()
        commits += 1
        await env.configure(batch_settings(commits))
        await commit_at_strobe(env, 2 * length)
        slots = [column.slot for column in env.columns[first:]]
        moved = len(set(slots)) == len(slots) and env.slot_current not in slots
        commits += 1
        for address, value in batch_settings(commits).items():
            await env.write(address, value)

        while last not in env.sb.results:
            await env.clocks(1)
        end = env.sb.coarse_end_cycles[last]
        await env.clocks(offset)
        await env.abort()
        abort_cycle = env.halt_cycle
        await env.write(REG_CTRL, COMMIT_BIT)
        statuses, fetches, fetch_write = await watch_abort_drain(env, end)
        slot = env.columns[last].slot
        running, missing = held_in_batch(statuses, fetches, fetch_write, slot)
        fetch_done = fetches[-1][0]
        idle_read, idle_status = statuses[-1]
        in_use = [cycle for cycle, status in statuses if status >> (8 + slot) & 1]
        outcomes.append({
            "offset": offset, "column": last, "column_slot": slot, "slot_moved": moved,
            "coarse_end": end, "abort": abort_cycle, "fetch_write": fetch_write,
            "fetch_done": fetch_done, "batch_end": running[-1] if running else None,
            "slot_last_in_use": max(in_use, default=None), "reads_in_batch": len(running),
            "reads_without_slot": missing, "idle_read": idle_read,
            "in_use_at_idle": idle_status >> 8 & 0xF, "current_at_idle": idle_status >> 12 & 3,
            "slot_after_commit": env.slot_current})
        await env.clocks(500)

    # a last run on the set committed after the final abort
    first = len(env.columns)
    await env.reenable()
    await env.run_columns(first + BATCH_COLUMNS, (BATCH_COLUMNS + 2) * length, DRAIN_CYCLES)
    after = [seq for seq in range(first, len(env.columns)) if seq not in env.sb.received]

    inside = [o["offset"] for o in outcomes
              if o["batch_end"] is not None and o["abort"] < o["batch_end"]]
    record_figures("abort_batch_slot", {"outcomes": outcomes, "aborts_inside_batch": inside,
                                        "commits": env.commits,
                                        "slots": [c.slot for c in env.columns]})
    env.check(len(outcomes) == runs, f"{len(outcomes)} of {runs} aborts made")
    env.check(all(o["slot_moved"] for o in outcomes),
              f"columns of a run sharing a slot, or the current slot among them: {outcomes}")
    env.check(len(inside) >= runs - 2, f"aborts while the batch ran at offsets {inside} only")
    missing = {o["offset"]: (len(o["reads_without_slot"]), o["reads_without_slot"][0],
                             o["reads_without_slot"][-1])
               for o in outcomes if o["reads_without_slot"]}
    env.check(not missing, f"STATUS without the batch's slot in use while the batch ran "
                           f"(offset: reads, first and last cycle): {missing}")
    still = [(o["offset"], o["in_use_at_idle"]) for o in outcomes
             if o["fetch_done"] < o["idle_read"]
             and o["in_use_at_idle"] != 1 << o["current_at_idle"]]
    env.check(not still, f"slots other than the current one in use at idle after the batch "
                         f"(offset, STATUS bits 11:8): {still}")
    env.check(all(applied for _, applied in env.commits), f"commits refused: {env.commits}")
    env.check(not after, f"columns {after} of the last run not delivered")
    await conclude(env)


SEED_ABORT_JOB_START = 160

# Cycles from a bin pair leaving the DSP scheduler to the peak detector:
# pile-up unit 25, canceller stream 7, matched filter 12.
PEAK_LATENCY = 25 + 7 + 12

# first pair of each job that reaches the peak detector, its range pair 0
PEAK_FIRST_PAIR = {JOB_ZOOM: 0, JOB_COARSE: 32}
START_SPREAD    = 8


async def abort_job_start_sweep(dut, name, seed, kind, ch):
    """One run per abort cycle, around the start of a job at the peak detector.

    The DSP work of the third period of a run reads the zoom jobs of the
    run's first column and then the coarse jobs of its third. Each run
    aborts once, START_SPREAD cycles or fewer before or after the cycle in
    which the first range pair of the target job is due at the peak
    detector, taken from its cycle at the scheduler's output.
    """
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    length = period_cycles(least)
    ch %= num_ch
    offsets = list(range(-START_SPREAD, START_SPREAD + 1))
    env = await start(dut, seed, base_regs(shots=least, columns=4), dither=False,
                      limit_cycles=len(offsets) * 6 * length + DRAIN_CYCLES)
    env.sb.missing_allowed = True
    source = mc_source(env, scenes.four_echo_scene(env.num_ch), seed)

    anchor = {}

    def watch(job, seg, pair, cycle):
        key = (job["col_seq"], job["kind"], job["ch"])
        if key == anchor.get("job") and seg == SEG_BINS and pair == anchor["pair"] \
                and "cycle" not in anchor:
            anchor["cycle"] = cycle

    env.sb.beat_watchers.append(watch)
    outcomes = []
    drops_before = 0
    for index, offset in enumerate(offsets):
        first = len(env.columns)
        target = first if kind == JOB_ZOOM else first + 2
        anchor.clear()
        anchor.update(job=(target, kind, ch), pair=PEAK_FIRST_PAIR[kind])
        if index == 0:
            await env.enable(source)
        else:
            await env.reenable()
        run = env.runs[-1]
        await env.wait_columns_started(first + 4, 5 * length)

        # coarse steps while the job is not yet read, then fine ones
        limit = env.cycle + 2 * length
        while "cycle" not in anchor and env.cycle < limit:
            await env.clocks(2 if anchor["job"] in env.sb.jobs else 16)
        if "cycle" not in anchor:
            env.check(False, f"run {run.serial}: first range pair of job {anchor['job']} "
                             "never left the DSP scheduler")
            break
        due = anchor["cycle"] + PEAK_LATENCY
        abort_cycle = due + offset
        run.aborted = True
        await env.write_at(abort_cycle, REG_CTRL, 1 << CTRL_ABORT)
        await env.clocks(4)
        env.check(env.abort_cycles and env.abort_cycles[-1] == abort_cycle,
                  f"run {run.serial}: abort written at {env.abort_cycles[-1:]}, wanted "
                  f"{abort_cycle}")
        await env.wait_idle(DRAIN_CYCLES)
        await env.clocks(2000)

        # the laser fires on time up to the abort and never after it
        interleaved = [shot.trig_cycle for period in env.periods
                       if period.run == run.serial and period.index >= 2
                       for shot in period.shots]
        late = [(a, b) for a, b in zip(interleaved, interleaved[1:]) if b - a > SHOT_CYCLES]
        after = [cycle for cycle, _ in run.triggers if cycle > abort_cycle + 2]
        env.check(len(interleaved) > least, f"run {run.serial}: {len(interleaved)} shots "
                  "fired in the interleaved periods before the abort")
        env.check(not late, f"run {run.serial}: late triggers before the abort {late[:4]}")
        env.check(not after, f"run {run.serial}: triggers after the abort at {after[:4]}")
        last_trigger = run.triggers[-1][0] if run.triggers else None

        # every column of the run delivered or counted in COL_DROPS
        started = list(range(first, len(env.columns)))
        delivered = [seq for seq in started if seq in env.sb.received]
        drops = await env.read(REG_COL_DROPS)
        env.check(drops - drops_before == len(started) - len(delivered),
                  f"run {run.serial}: COL_DROPS rose by {drops - drops_before}, "
                  f"{len(started)} columns started and {len(delivered)} delivered")
        drops_before = drops

        # A job that starts at the peak detector around the abort ends
        # after it, so its zoom column is dropped (datapath section 8.3).
        result = env.sb.results.get(first)
        zoom_read = result is not None and result.zoom_checked
        end_kind = env.record_ends.get(first)
        env.check(zoom_read, f"run {run.serial}: zoom jobs of column {first} not read")
        if kind == JOB_ZOOM:
            env.check(first not in env.sb.received and end_kind == REC_END_DROP,
                      f"run {run.serial}: column {first} delivered {first in env.sb.received}, "
                      f"end record kind {end_kind}, after an abort at the start of its "
                      f"zoom job of channel {ch}")
        outcomes.append({"offset": offset, "peak_start": due, "abort_cycle": abort_cycle,
                         "last_trigger": last_trigger, "zoom_column": first,
                         "delivered": first in env.sb.received, "end_kind": end_kind,
                         "marked": result.marked if result is not None else None,
                         "started": len(started), "col_drops": drops})

    record_figures(name, {"job": f"{'zoom' if kind == JOB_ZOOM else 'coarse'} ch {ch}",
                          "outcomes": outcomes, "started": len(env.columns),
                          "delivered": sorted(env.sb.received)})
    env.check(len(outcomes) == len(offsets), f"{len(outcomes)} of {len(offsets)} aborts made")
    await conclude(env)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_first_zoom_job(dut):
    """Aborts around the start of a column's first zoom job at the peak detector."""
    await abort_job_start_sweep(dut, "abort_first_zoom_job", SEED_ABORT_JOB_START, JOB_ZOOM, 0)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_last_zoom_job(dut):
    """Aborts around the start of a column's last zoom job at the peak detector."""
    await abort_job_start_sweep(dut, "abort_last_zoom_job", SEED_ABORT_JOB_START + 1,
                                JOB_ZOOM, -1)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_first_coarse_job(dut):
    """Aborts around the start of the first coarse job, behind the last zoom job."""
    await abort_job_start_sweep(dut, "abort_first_coarse_job", SEED_ABORT_JOB_START + 2,
                                JOB_COARSE, 0)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_last_coarse_job(dut):
    """Aborts around the start of a column's last coarse job at the peak detector."""
    await abort_job_start_sweep(dut, "abort_last_coarse_job", SEED_ABORT_JOB_START + 3,
                                JOB_COARSE, -1)


SEED_ABORT_XT_CAL = 170

# The abort follows this bin pair of the chosen channel's coarse job at the
# bank reader, so it marks the rest of that job and the later ones while
# the column's reference job has passed clean.
XT_ABORT_CH     = 3
XT_ABORT_PAIR   = 200
XT_ABORT_MU     = 0x8000        # one calibration column learns most of the glass
XT_CAL_FIRST    = 3
XT_CAL_AGAIN    = 2
XT_CAL_COLUMNS  = 3


async def abort_in_coarse_job(env, seq, ch, limit_cycles):
    """Abort once the bank reader has sent pair XT_ABORT_PAIR of a coarse job.

    Returns the cycle of that pair and a copy of the canceller model taken at
    the column's first reference beat, which holds the state after the
    batch of the column before.
    """
    target = (seq, JOB_COARSE, ch)
    seen = {}

    def watch(job, seg, pair, cycle):
        key = (job["col_seq"], job["kind"], job["ch"])
        if key == (seq, JOB_REF, 0) and "before" not in seen:
            seen["before"] = copy.deepcopy(env.sb.canceller)
        if key == target and seg == SEG_BINS and pair == XT_ABORT_PAIR:
            seen.setdefault("cycle", cycle)

    env.sb.beat_watchers.append(watch)
    limit = env.cycle + limit_cycles
    while "cycle" not in seen and env.cycle < limit:
        await env.clocks(2)
    env.sb.beat_watchers.remove(watch)
    if "cycle" not in seen:
        raise AssertionError(f"pair {XT_ABORT_PAIR} of coarse job {target} not read within "
                             f"{limit_cycles} cycles")
    await env.abort()
    return seen["cycle"], seen.get("before")


def abort_landing(env, seq, ch):
    """Where the abort met column seq at the canceller, and what is wrong with it."""
    result = env.sb.results.get(seq)
    if result is None or result.marks is None:
        return None, [f"column {seq}: coarse pass not checked"]
    marks = result.marks
    problems = []
    if result.dropped:
        problems.append(f"column {seq}: column-done strobe already had drop")
    if marks.reference:
        problems.append(f"column {seq}: reference job marked")
    if not marks.end or min(marks.channels, default=None) != ch:
        problems.append(f"column {seq}: first marked coarse job "
                        f"{min(marks.channels, default=None)}, end marked {marks.end}, "
                        f"abort meant for channel {ch}")
    landing = {"reference": marks.reference, "channels": sorted(marks.channels),
               "end": marks.end, "cal_start": bool(result.xtalk and result.xtalk.cal_start),
               "ended_dropped": bool(result.xtalk and result.xtalk.dropped)}
    return landing, problems


async def settle_abort(env, seq, limit_cycles):
    """After an abort: idle, and the aborted column's bank read checked."""
    await env.wait_idle(limit_cycles)
    start_cycle = env.cycle
    while seq not in env.sb.results:
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"coarse jobs of column {seq} not read after the abort")
        await env.clocks(64)
    await env.clocks(200)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_abort_xt_calibration(dut):
    """Aborts in the coarse jobs of a column with a calibration pending and when calibrated."""
    num_ch = int(os.environ.get("BK_NUM_CH", "32"))
    least = pass_min(num_ch)
    length = period_cycles(least)
    regs = base_regs(shots=least, columns=4,
                     extra={REG_XT_CTRL: xt_ctrl(), REG_XT_STEP: xt_step(mu=XT_ABORT_MU)})
    env = await start(dut, SEED_ABORT_XT_CAL, regs, dither=False,
                      limit_cycles=24 * length + 4 * DRAIN_CYCLES)
    env.sb.missing_allowed = True
    targets = {ch: [mc.Target(40.0 + 6.0 * ch, photons=0.6)] for ch in range(num_ch)}
    scene = scenes.glass_scene(num_ch, 0.25, targets=targets)
    ch = XT_ABORT_CH % num_ch
    figures = {}

    # calibration over whole columns, the weights learned
    await env.calibrate(XT_CAL_FIRST)
    await env.enable(mc_source(env, scene, SEED_ABORT_XT_CAL))
    await env.run_columns(XT_CAL_COLUMNS, (XT_CAL_COLUMNS + 2) * length, DRAIN_CYCLES)
    await env.check_canceller(label="after the first calibration")
    learned = {c: list(taps) for c, taps in env.weights.items()}
    env.check(any(any(taps) for taps in learned.values()), "no weight learned by calibration")

    # A command pending, abort in the coarse jobs of the column whose clean
    # reference job takes it: the weights are cleared, the calibration runs
    # and the column does not count (crosstalk canceller description 2.4, 2.6).
    await env.calibrate(XT_CAL_AGAIN)
    pending_col = len(env.columns)
    await env.reenable()
    pair_cycle, _ = await abort_in_coarse_job(env, pending_col, ch, 3 * length)
    await settle_abort(env, pending_col, DRAIN_CYCLES)
    landing, problems = abort_landing(env, pending_col, ch)
    for text in problems:
        env.check(False, f"abort with a command pending: {text}")
    mismatches = await env.check_canceller(label="abort with a command pending")
    figures["pending"] = {"column": pending_col, "pair_cycle": pair_cycle,
                          "abort_cycle": env.abort_cycles[-1], "landing": landing,
                          "model_mismatches": mismatches,
                          "weights_cleared": not any(any(t) for t in env.weights.values())}

    # The calibration finishes in the next run, then an abort in the coarse
    # jobs of a column of the calibrated canceller leaves the weights of the
    # batch before it.
    first = len(env.columns)
    calibrated_col = first + XT_CAL_AGAIN + 1
    await env.reenable()
    pair_cycle, before = await abort_in_coarse_job(env, calibrated_col, ch,
                                                   (XT_CAL_AGAIN + 4) * length)
    await settle_abort(env, calibrated_col, DRAIN_CYCLES)
    landing, problems = abort_landing(env, calibrated_col, ch)
    for text in problems:
        env.check(False, f"abort with the canceller calibrated: {text}")
    mismatches = await env.check_canceller(label="abort with the canceller calibrated")

    # what the column would have done had its last beat been clean, which
    # the test must tell apart from the aborted outcome
    moved = None
    result = env.sb.results.get(calibrated_col)
    if before is not None and result is not None:
        whole = copy.deepcopy(result.model).cancel(before)
        moved = sorted(c for c in range(num_ch)
                       if [int(w) for w in whole.weights[c]] != env.weights.get(c))
    figures["calibrated"] = {"column": calibrated_col, "pair_cycle": pair_cycle,
                             "abort_cycle": env.abort_cycles[-1], "landing": landing,
                             "model_mismatches": mismatches,
                             "channels_a_clean_end_would_move": moved}
    env.check(bool(moved), f"a clean end of column {calibrated_col} would move no weight, so "
                           "the abort is not told apart")

    # a last run on the weights left by the abort, delivered and compared
    first = len(env.columns)
    await env.reenable()
    await env.run_columns(first + XT_CAL_COLUMNS, (XT_CAL_COLUMNS + 2) * length, DRAIN_CYCLES)
    after = [seq for seq in range(first, len(env.columns)) if seq not in env.sb.received]
    figures["last_run"] = {"columns": list(range(first, len(env.columns))),
                           "undelivered": after}
    env.check(not after, f"columns {after} of the last run not delivered")
    await conclude(env, "abort_xt_calibration", figures)


# =============================================================================
# 19 Register fields
# =============================================================================

# field bits and reset values of the read-write registers, from the register
# tables
FIELDS = {
    0x010: (0x000001FF, 0), 0x018: (0xFFFF0001, 0x00010000), 0x030: (0x0000003F, 0),
    0x050: (0x000000FF, 16), 0x054: (0x00000F1F, 0), 0x100: (0x0FFF0FFF, 0x00800080),
    0x104: (0x0000007F, 1), 0x108: (0x00000F07, 0x104), 0x10C: (0x03FF03FF, 0x02000200),
    0x110: (0x8FFF3FFF, 0x80040300), 0x114: (0x0FFF3F07, 0x00080006),
    0x118: (0x0000FFFF, 0x4250), 0x11C: (0xFFFFFFFF, 0xFFFFFFFF),
    0x120: (0xFF0F013F, 0x08040120), 0x124: (0xFFFFFFFF, 0x01002000),
    0x128: (0x0000003F, 32),
}
TEMPLATE_RESETS = {0x14C: 0x40002000, 0x150: 0x2000, 0x168: 0x20000000,
                   0x16C: 0x40004000, 0x170: 0x20004000}
FIELDS.update({0x140 + 4 * n: (0xFFFFFFFF, TEMPLATE_RESETS.get(0x140 + 4 * n, 0))
               for n in range(24)})


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_apb_register_fields(dut):
    """Every read-write field through APB4: ones, zeros, a pattern and byte strobes."""
    env = TopEnv(dut, seed=19, backpressure=0.0)
    env.watchdog(60000)
    await env.wait_reset_done()
    await env.clocks(2)
    fields = dict(FIELDS)
    for ch in range(env.num_ch):
        fields[0x200 + 8 * ch] = (0xFFFF03FF, 0)
        fields[0x204 + 8 * ch] = (0x03FF03FF, 703 << 16)

    read_only = {REG_ID: ID_VALUE, 0x014: 0, REG_OVERRUNS: 0, REG_COL_DROPS: 0,
                 0x02C: 0, 0x05C: 0, REG_PASS_MIN: pass_min(env.num_ch)}
    for address, reset in sorted({**read_only, **{a: f[1] for a, f in fields.items()}}.items()):
        value = await env.read(address)
        env.check(value == reset, f"{address:#05x} reads {value:#010x} after reset, "
                  f"expected {reset:#010x}")

    # The ones and zeros reach the upper and lower clamps of the shadow set,
    # which only a commit applies, and the last pattern a histogram start
    # inside the dead time.
    for data in (0xFFFFFFFF, 0x00000000, 0xA5C3965A, 0x0F0F00F0):
        for address, (mask, _) in sorted(fields.items()):
            await env.write(address, data)
            value = await env.read(address)
            env.check(value == data & mask, f"{address:#05x} written {data:#010x} reads "
                      f"{value:#010x}, expected {data & mask:#010x}")

    for address in (0x100, 0x120, 0x204 + 8 * (env.num_ch - 1)):
        mask = fields[address][0]
        await env.write(address, 0)
        for lane in range(4):
            await env.write(address, 0xFFFFFFFF, strobe=1 << lane)
        value = await env.read(address)
        env.check(value == mask, f"{address:#05x} reads {value:#010x} after four strobed "
                  f"writes, expected {mask:#010x}")

    # past the last channel nothing is mapped
    if env.num_ch < 32:
        for address in (0x200 + 8 * env.num_ch, 0x204 + 8 * env.num_ch):
            await env.write(address, 0xFFFFFFFF, error=True)
            await env.read(address, error=True)

    await env.write(REG_IRQ_RAW, 0x1FF)
    value = await env.read(REG_IRQ_RAW)
    env.check(value == 0, f"IRQ_RAW reads {value:#x} after clearing every bit")

    # back to the reset values, so the context the environment knows holds
    for address, (_, reset) in sorted(fields.items()):
        await env.write(address, reset)
    for address, (_, reset) in sorted(fields.items()):
        value = await env.read(address)
        env.check(value == reset, f"{address:#05x} reads {value:#010x} after restoring "
                  f"{reset:#010x}")
    env.finish()
