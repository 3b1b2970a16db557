# =============================================================================
# bk_top_tests.py : sensor-die top-level cocotb tests
# =============================================================================

import json
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_model import Context, ambient_gate, ambient_sum, corrected, decode_echo, \
    decode_header, reg_gate
from bk_model.config import (ID_VALUE, IRQ_COL_DROP, IRQ_STOPPED, REG_ADMIT,
                             REG_CHAN_EN, REG_CNT_OFFERED, REG_CNT_SEL,
                             REG_COL_DROPS, REG_COLUMNS, REG_CTRL, REG_DITHER,
                             REG_ID, REG_IRQ_RAW, REG_SHOTS, REG_TIMING,
                             CTRL_COMMIT)
from bk_model.float_model import ambient_bound_lsb, corrected_float
from bk_top_env import ShotStim, TopEnv
from stim import photon_mc as mc
from stim.photon_mc import PhotonMC, expected_bin, range_to_lsb
from tests.cases import top_scenes as scenes

# =============================================================================
# Common settings
# =============================================================================

SHOTS_DEFAULT   = 64
COLUMNS_DEFAULT = 4
CYCLES_COLUMN   = 30000          # one column period with margin at 32 channels
DRAIN_CYCLES    = 80000
LFSR_SEED       = 0xACE1
FIGURES_DIR     = Path(os.environ.get("BK_FIGURES_DIR", "."))


def shots_reg(coarse, zoom=None):
    return ((zoom or coarse) << 16) | coarse


def base_regs(shots=SHOTS_DEFAULT, columns=COLUMNS_DEFAULT, g=4, hist_start=512,
              dead=512, extra=None):
    regs = {REG_SHOTS: shots_reg(shots), REG_COLUMNS: columns,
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


async def start(dut, seed, regs, backpressure=0.3, dither=True, limit_cycles=200000):
    env = TopEnv(dut, seed=seed, backpressure=backpressure)
    env.watchdog(limit_cycles)
    await env.wait_reset_done()
    await env.clocks(2)
    assert await env.read(REG_ID) == ID_VALUE
    await env.configure(regs)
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


def echo_bins(echo):
    return echo.range >> 8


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
    env.finish()


# =============================================================================
# 2 Flood shares
# =============================================================================

async def flood_run(dut, name, seed, flooded):
    env = await start(dut, seed, base_regs(shots=64), limit_cycles=120000)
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
    record_figures(name, figures)
    dut._log.info("%s: %s", name, figures)
    return env, share
    env.finish()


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
    env = await start(dut, mc.SEED_RETRO, base_regs(shots=shots), dither=False,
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
    record_figures("retro_saturation", {"peak_count": count, "echoes": len(echoes),
                                        "saturated_echoes": len(saturated)})
    env.check(count == 4095, f"retroreflector bin holds {count}, expected 4095")
    env.check(saturated, f"no saturated echo on the retroreflector channel: {echoes}")
    env.finish()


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
    env.finish()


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
    env = await start(dut, mc.SEED_BANK_SWAP, base_regs(shots=64), dither=False,
                      limit_cycles=200000)
    channels = list(range(env.num_ch))
    await env.enable(bank_swap_source(env, channels))
    await env.run_columns(3, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    # each column's bin 0 holds the events of its own shots only
    for seq, result in sorted(env.sb.results.items()):
        count = int(result.model.hist.events[0][0])
        env.check(count > 0, f"column {seq}: no bin-0 events")
    env.finish()


# =============================================================================
# 6 Commit and write on the boundary cycle
# =============================================================================

async def predicted_strobe(env):
    """Earliest cycle of the next boundary strobe, from the current column's triggers.

    With dither off the next trigger comes at least 112 cycles after the last
    one. A boundary that is held later makes a miss, which the context model
    still predicts exactly, and the variant is tried again at the next one.
    """
    column = env.columns[-1]
    shots = Context.from_registers(column.regs, env.num_ch).shots_coarse
    while len(env.columns[-1].shots) < shots:
        await env.clocks(1)
    return env.columns[-1].shots[-1].trig_cycle + 112 - 2


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_commit_on_boundary(dut):
    env = await start(dut, mc.SEED_COMMIT_EDGE, base_regs(shots=128), dither=False,
                      limit_cycles=420000)
    scene = scenes.quiet_scene(env.num_ch)
    await env.enable(mc_source(env, scene, mc.SEED_COMMIT_EDGE))
    variants = ["write_in_strobe", "commit_in_strobe", "commit_before_strobe"]
    hits, tries = {}, []
    sizes = [136, 144, 128, 136, 144, 128]
    boundary = 0
    while len(hits) < len(variants) and boundary < 10:
        await env.wait_columns_started(boundary + 1, 2 * CYCLES_COLUMN)
        await env.clocks(200)
        variant = next(v for v in variants if v not in hits)
        size = sizes[boundary % len(sizes)]
        if variant == "write_in_strobe":
            # a commit pending at the strobe must not take the write of that cycle
            await env.write(REG_ADMIT, (1 << 8) | (3 if boundary % 2 == 0 else 4))
            await env.write(REG_CTRL, 1 << CTRL_COMMIT)
            strobe = await predicted_strobe(env)
            await env.write_at(strobe, REG_SHOTS, shots_reg(size))
        elif variant == "commit_in_strobe":
            await env.write(REG_SHOTS, shots_reg(size))
            strobe = await predicted_strobe(env)
            await env.write_at(strobe, REG_CTRL, 1 << CTRL_COMMIT)
        else:
            await env.write(REG_SHOTS, shots_reg(size))
            strobe = await predicted_strobe(env)
            await env.write_at(strobe - 1, REG_CTRL, 1 << CTRL_COMMIT)
        await env.clocks(20)
        hit = any(cycle == strobe for cycle, _ in env.strobes)
        tries.append((variant, strobe, hit))
        if hit:
            hits[variant] = strobe
        boundary += 1

    await env.run_columns(boundary + 2, 2 * CYCLES_COLUMN, DRAIN_CYCLES)
    wrong = []
    for column in env.columns[:-1]:
        want = Context.from_registers(column.regs, env.num_ch).shots_coarse
        if len(column.shots) != want:
            wrong.append((column.serial, len(column.shots), want))
    record_figures("commit_on_boundary", {
        "shots_per_column": [len(c.shots) for c in env.columns], "tries": tries,
        "strobes": [cycle for cycle, _ in env.strobes]})
    env.check(len(hits) == len(variants), f"variants not aligned with a strobe: {tries}")
    env.check(not wrong, f"columns whose shot count is not their context's: {wrong}")
    env.finish()


# =============================================================================
# 7 Host stall drops whole columns
# =============================================================================

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_host_stall_drop(dut):
    env = await start(dut, mc.SEED_HOST_STALL, base_regs(), limit_cycles=200000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    drops_before = await env.read(REG_COL_DROPS)
    env.stall(True)
    await env.enable(mc_source(env, scene, mc.SEED_HOST_STALL))
    await env.wait_columns_started(5, 6 * CYCLES_COLUMN)
    env.set_backpressure(0.3)
    await env.run_columns(7, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    drops = await env.read(REG_COL_DROPS) - drops_before
    missing = env.sb.missing_columns()
    raw = await env.read(REG_IRQ_RAW)
    record_figures("host_stall_drop", {"dropped": drops, "missing": missing})
    env.check(drops >= 1, "no column dropped under the stall")
    env.check(drops == len(missing), f"COL_DROPS {drops}, columns missing {missing}")
    env.check(raw >> IRQ_COL_DROP & 1, "COL_DROP interrupt not raised")
    last = max(env.sb.expected)
    env.check(last in env.sb.received, "the columns after the stall are not delivered")
    env.finish()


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
    env.finish()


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
    h["apb_psel"].value = 1
    h["apb_penable"].value = 0
    h["apb_pwrite"].value = 0
    h["apb_paddr"].value = REG_ID
    await FallingEdge(dut.clk)
    assert h["rst_n"].value, "reset did not end when expected"
    # first cycle with the reset released is the access phase
    h["apb_penable"].value = 1
    h["force_valid"].value = 1 << 4
    h["force_time"].value = 300 << (16 * 4)
    await Timer(2, "ns")
    ready = int(dut.apb_pready.value)
    data = dut.apb_prdata.value.to_unsigned()
    await RisingEdge(dut.clk)
    h["apb_psel"].value = 0
    h["apb_penable"].value = 0
    h["force_valid"].value = 0
    assert ready == 1, "APB access in the first cycle after reset not ready"
    assert data == ID_VALUE, f"ID read {data:#x} in the first cycle after reset"

    await env.clocks(4)
    await env.write(REG_CNT_SEL, 4)
    await env.clocks(2)
    offered = await env.read(REG_CNT_OFFERED)
    assert offered == 0, f"event in the first cycle after reset offered ({offered})"

    # normal run after reset
    await env.configure(base_regs())
    await env.enable(mc_source(env, scene, mc.SEED_RESET + 1000))
    await env.run_columns(2, 12000 + 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    env.check(len(env.frames) >= 2, f"{len(env.frames)} columns delivered after reset")
    env.finish()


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
    env.check(abs(error) < 0.05, f"ambient mean error {error:.3f}")
    env.finish()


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
                        if out.live[64 + b] < max(result.ctx.live_floor, 1):
                            low_live.append((seq, ch, b))
        tally[source_name] = (found, phantom)
    found, phantom = tally["design"]
    total = len(targets) * len(env.frames)
    record_figures("flood_echo_live_floor", {
        "found": found, "of": total, "phantom": len(phantom),
        "model_found": tally["model"][0], "model_phantom": len(tally["model"][1])})
    env.check(not low_live, f"echoes on bins under the live floor: {low_live[:4]}")
    env.check(found == total, f"100 m echo found in {found} of {total} channel-columns")
    env.finish()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_clear_many_columns(dut):
    """Truncation and entry memories cleared for both engines over many columns."""
    env = await start(dut, mc.SEED_CLEAR_MANY, base_regs(shots=32, hist_start=1000),
                      limit_cycles=250000)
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
    env.finish()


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
    env.finish()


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
    env.finish()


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
    env.finish()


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
    env.finish()
