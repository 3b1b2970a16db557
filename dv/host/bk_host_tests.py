# =============================================================================
# bk_host_tests.py : host-attached variant cocotb tests
# =============================================================================

import os
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import Edge, Event, FallingEdge, First, RisingEdge, Timer

from bk_host_env import (CTRL_EXP_RESTART, CTRL_EXP_RUN, CTRL_REC_RESTART, CTRL_REC_RUN, ERR_DATA,
                         ERR_DESC, ERR_USED, ERR_WBACK, EXP_BEATS, FILL_BYTE, IRQ_EXP_DONE, IRQ_EXP_ERR,
                         IRQ_EXP_DROP, IRQ_REC_DONE, IRQ_REC_DROP, IRQ_REC_ERR, PAGE_BYTES,
                         REG_DMA_CTRL, REG_DMA_IRQ_EN, REG_DMA_IRQ_RAW,
                         REG_DMA_IRQ_STATUS, REG_DMA_STATUS, REG_EXP_BASE,
                         REG_EXP_DESCS, REG_EXP_DROPS, REG_EXP_HEAD, REG_EXP_MASK,
                         REG_EXP_SIZE, REG_EXP_TAIL, REG_REC_BASE, REG_REC_DESCS,
                         REG_REC_DROPS, REG_REC_HEAD, REG_REC_SIZE, REG_REC_TAIL,
                         RESP_DECERR, RESP_OKAY, RESP_SLVERR, RING_EXP, RING_REC,
                         STATUS_ERR_BITS, STATUS_ERR_RESP, STATUS_ERR_SRC, STATUS_HALTED,
                         HostEnv, decode_export, decode_status, export_beats)
from bk_host_bus_tests import RegisterImage, SlaveModel
from bk_model.config import (ID_VALUE, REG_ADMIT, REG_COL_DROPS, REG_COLUMNS, REG_ID,
                             REG_DITHER, REG_IRQ_EN, REG_IRQ_RAW, REG_PASS_MIN,
                             REG_SHOTS, REG_TIMING, commit_accepted, pass_min)
from bk_top_env import ShotStim
from bk_top_fields import JOB_COARSE, JOB_FIELDS, unpack
from bk_top_scoreboard import Scoreboard
from stim.photon_mc import PhotonMC
from tests.cases import top_scenes as scenes

# =============================================================================
# Common settings
# =============================================================================

NUM_CH         = int(os.environ.get("BK_NUM_CH", "8"))

# Passes of 32 shots at 8 channels and of PASS_MIN at 32, with the cycle
# limits scaled to the pass length
SHOTS          = max(32, pass_min(NUM_CH))
CYCLES_COLUMN  = 375 * SHOTS      # one column with margin, 12,000 at 8 channels
DRAIN_CYCLES   = 1250 * SHOTS
WATCHDOG       = 6250 * SHOTS
LFSR_SEED      = 0xACE1

SEED_RECORDS   = 201
SEED_EXPORT    = 202
SEED_STALL     = 203
SEED_ERRORS    = 204
SEED_RESET     = 205
SEED_LATENCY   = 206
SEED_TOP       = 207

RESP_EXOKAY    = 1

REC_RING_BASE  = 0x0001_0000
EXP_RING_BASE  = 0x0001_8000
REC_BUF_BASE   = 0x0002_0000
EXP_BUF_BASE   = 0x0010_0000
REC_BUF_BYTES  = 1032
EXP_BUF_BYTES  = EXP_BEATS * 8

# Record buffers sit at varying distances below a 4 KB boundary, so a column
# of a few beats is already split there.
REC_PAGE_OFFSETS = (0xFE8, 0xFC0, 0x000, 0xF80, 0xFF8, 0x800, 0xFD0, 0x100)


def shots_reg(coarse, zoom=None):
    return ((zoom or coarse) << 16) | coarse


def base_regs(shots=SHOTS, columns=4):
    return {REG_SHOTS: shots_reg(shots), REG_COLUMNS: columns,
            REG_ADMIT: (1 << 8) | 4, REG_TIMING: (512 << 16) | 512}


def rec_buffers(size, lengths=None):
    return [(REC_BUF_BASE + 0x2000 * n + REC_PAGE_OFFSETS[n % len(REC_PAGE_OFFSETS)],
             (lengths or {}).get(n, REC_BUF_BYTES)) for n in range(size)]


def exp_buffers(size):
    return [(EXP_BUF_BASE + 0x2000 * n + 0x400 + 0x48 * n, EXP_BUF_BYTES)
            for n in range(size)]


def mc_source(env, scene, seed):
    photons = PhotonMC(scene, seed)

    def source(index, position):
        return ShotStim(lanes=photons.shot(env.num_ch))
    return source


async def start(dut, seed, regs=None, backpressure=0.3, limit_cycles=WATCHDOG):
    env = HostEnv(dut, seed=seed, backpressure=backpressure)
    env.watchdog(limit_cycles)
    await env.wait_reset_done()
    await env.clocks(2)
    ident = await env.read(0x000)
    env.check(ident == ID_VALUE, f"ID reads {ident:#010x}")
    await env.configure(regs or base_regs())
    assert commit_accepted(env.shadow, env.num_ch), \
        "initial commit refused for a pass below PASS_MIN, the test would run at the reset context"
    await env.write(REG_DITHER, (LFSR_SEED << 16) | 1)
    return env


async def wait_for(env, condition, limit_cycles, text, step=32):
    start_cycle = env.cycle
    while not condition():
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"{text} not reached within {limit_cycles} cycles")
        await env.clocks(step)


async def wait_dma_idle(env, limit_cycles=DRAIN_CYCLES):
    """Wait until neither ring is busy."""
    start_cycle = env.cycle
    while True:
        status = await env.read(REG_DMA_STATUS)
        if not status & 0x101:
            return status
        if env.cycle - start_cycle > limit_cycles:
            raise AssertionError(f"DMA busy for {limit_cycles} cycles (STATUS {status:#x})")
        await env.clocks(64)


def export_starts(env):
    """Cycle, column and channel of the first beat of every coarse job on the tap."""
    starts = []
    on_beat = env.sb.on_beat

    def tap(beat, cycle=None, *more):
        job = unpack(beat["job"], JOB_FIELDS)
        if job["kind"] == JOB_COARSE and beat["seg"] == 0 and beat["pair"] == 0 \
                and not job["drop"]:
            starts.append((env.now() if cycle is None else cycle, job["col_seq"], job["ch"]))
        on_beat(beat, cycle, *more)
    env.sb.on_beat = tap
    return starts


# =============================================================================
# 1 Records land in order
# =============================================================================

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_records_in_order(dut):
    env = await start(dut, SEED_RECORDS)
    scene = scenes.quiet_scene(env.num_ch)

    # five descriptors, so the ring wraps; one buffer address and one length
    # carry low bits, and word 0 carries a reserved half, all to be ignored
    buffers = rec_buffers(5)
    buffers[1] = (buffers[1][0] + 5, buffers[1][1])
    buffers[3] = (buffers[3][0], buffers[3][1] + 7)
    rec = env.add_ring(RING_REC, REC_RING_BASE, 5, buffers)
    rec.word0_high = 0xDEAD0001
    await env.start_dma()
    await env.enable(mc_source(env, scene, SEED_RECORDS))
    await env.run_columns(7, 8 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    await rec.poll()

    landed = [d for d in rec.landed if not d.status.short]
    env.check(len(landed) == len(env.sb.expected),
              f"{len(landed)} descriptors landed, {len(env.sb.expected)} columns expected")
    env.check(len(env.frames) >= 7, f"only {len(env.frames)} columns landed")
    used = {d.index for d in landed}
    env.check(used == set(range(5)), f"descriptors used {sorted(used)} of 5")
    drops = await env.read(REG_REC_DROPS)
    env.check(drops == 0, f"REC_DROPS {drops} without a stall")
    core_drops = await env.read(REG_COL_DROPS)
    env.check(core_drops == 0, f"COL_DROPS {core_drops}, the ring should never stall the core")
    descs = await env.read(REG_REC_DESCS)
    env.check(descs == len(rec.landed), f"REC_DESCS {descs}, {len(rec.landed)} landed")
    head = await env.read(REG_REC_HEAD)
    env.check(head == rec.head, f"REC_HEAD {head}, software head {rec.head}")
    tail = await env.read(REG_REC_TAIL)
    env.check(tail == rec.tail, f"REC_TAIL {tail}, software tail {rec.tail}")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> IRQ_REC_DONE & 1, f"REC_DONE not raised (DMA_IRQ_RAW {raw:#x})")
    env.check(not raw >> IRQ_REC_DROP & 1, f"REC_DROP raised (DMA_IRQ_RAW {raw:#x})")
    status = await env.read(REG_DMA_IRQ_STATUS)
    env.check(status == raw & 0x77, f"DMA_IRQ_STATUS {status:#x}, raw {raw:#x}")
    env.check(int(dut.irq.value) == 1, "o_irq low with REC_DONE raised and enabled")
    await env.write(REG_DMA_IRQ_RAW, raw)
    await env.clocks(2)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw == 0, f"DMA_IRQ_RAW {raw:#x} after W1C")
    env.check(int(dut.irq.value) == 0, "o_irq high with every DMA event cleared and the "
              "core interrupts disabled")

    # the core interrupt reaches o_irq on its own
    core_raw = await env.read(REG_IRQ_RAW)
    env.check(core_raw & 1, f"core COL_READY not raised (IRQ_RAW {core_raw:#x})")
    await env.write(REG_IRQ_EN, 1)
    await env.clocks(2)
    env.check(int(dut.irq.value) == 1, "o_irq low with the core COL_READY enabled")
    await env.write(REG_IRQ_EN, 0)
    await env.clocks(2)
    env.check(int(dut.irq.value) == 0, "o_irq high after the core enable was cleared")
    await env.finish_host()


# =============================================================================
# 2 Exported histograms
# =============================================================================

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_export_histograms(dut):
    env = await start(dut, SEED_EXPORT, backpressure=0.2)
    scene = scenes.quiet_scene(env.num_ch)
    mask = 0x6D & ((1 << env.num_ch) - 1)
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, 6, exp_buffers(6))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, SEED_EXPORT))
    await env.run_columns(4, 5 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    await exp.poll()

    compared = env.check_exports()
    columns = len(env.sb.results)
    masked = bin(mask).count("1")
    drops = await env.read(REG_EXP_DROPS)
    descs = await env.read(REG_EXP_DESCS)
    outside = sorted({ch for _, ch in env.exports if not mask >> ch & 1})
    env.log.info("%d exports landed and compared, %d dropped, %d columns", compared,
                 drops, columns)
    env.check(compared >= 1, "no export landed")
    env.check(not outside, f"channels outside the mask exported: {outside}")
    env.check(len(env.exports) + drops == masked * columns,
              f"{len(env.exports)} exports landed and {drops} dropped, "
              f"{masked} channels x {columns} columns")
    env.check(descs == len(exp.landed), f"EXP_DESCS {descs}, {len(exp.landed)} landed")
    for column in {seq for seq, _ in env.exports}:
        order = [ch for seq, ch in env.export_order if seq == column]
        env.check(order == sorted(order), f"column {column}: exports in order {order}")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> IRQ_EXP_DONE & 1, f"EXP_DONE not raised (DMA_IRQ_RAW {raw:#x})")
    env.check(bool(raw >> IRQ_EXP_DROP & 1) == (drops > 0),
              f"EXP_DROP {raw >> IRQ_EXP_DROP & 1} with {drops} drops")
    await env.finish_host()


async def check_export_accounting(env, mask):
    """Landed exports equal the model, landed plus dropped equal the jobs."""
    compared = env.check_exports()
    columns = len(env.sb.results)
    masked = bin(mask).count("1")
    drops = await env.read(REG_EXP_DROPS)
    env.log.info("%d exports landed and compared, %d dropped, %d columns", compared,
                 drops, columns)
    env.check(len(env.exports) + drops == masked * columns,
              f"{len(env.exports)} exports landed and {drops} dropped, "
              f"{masked} channels x {columns} columns")
    outside = sorted({ch for _, ch in env.exports if not mask >> ch & 1})
    env.check(not outside, f"channels outside the mask exported: {outside}")
    return compared, drops


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_export_drops(dut):
    env = await start(dut, SEED_EXPORT + 10, backpressure=0.5)
    scene = scenes.quiet_scene(env.num_ch)
    mask = (1 << env.num_ch) - 1
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    exp.handback = False
    await env.start_dma(mask=mask, exp_give=1)
    await env.enable(mc_source(env, scene, SEED_EXPORT + 10))

    # one descriptor: one export, the rest of the jobs dropped whole
    await env.wait_columns_started(3, 4 * CYCLES_COLUMN)
    env.check(len(exp.landed) == 1, f"{len(exp.landed)} exports with one descriptor")
    drops = await env.read(REG_EXP_DROPS)
    env.check(drops >= env.num_ch - 1, f"EXP_DROPS {drops} after a column with one "
              f"descriptor")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> IRQ_EXP_DROP & 1, f"EXP_DROP not raised ({raw:#x})")
    for index in range(1, exp.size):
        address, length = exp.buffers[index]
        word = env.memory.read_word(exp.descriptor(index) + 8)
        env.check(word == length, f"export descriptor {index} not given but written back")
        env.check(env.memory.ram.read(address, 8) == bytes([FILL_BYTE]) * 8,
                  f"export descriptor {index} not given but its buffer is written")

    # descriptors back, exports resume
    exp.handback = True
    await exp.give(exp.size)
    landed_before = len(exp.landed)
    started = len(env.columns)
    await env.run_columns(started + 2, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    await exp.poll()
    env.check(len(exp.landed) > landed_before, "no export after the descriptors came back")
    await check_export_accounting(env, mask)
    descs = await env.read(REG_EXP_DESCS)
    env.check(descs == len(exp.landed), f"EXP_DESCS {descs}, {len(exp.landed)} landed")
    await env.finish_host()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_export_mask_change(dut):
    env = await start(dut, SEED_EXPORT + 20, backpressure=0.2)
    scene = scenes.quiet_scene(env.num_ch)
    half = env.num_ch // 2
    first_mask = (1 << half) - 1
    second_mask = ((1 << env.num_ch) - 1) ^ first_mask

    # first beat of every coarse job from the bank-read tap
    starts = []
    on_beat = env.sb.on_beat

    def tap(beat, *more):
        job = unpack(beat["job"], JOB_FIELDS)
        if job["kind"] == JOB_COARSE and beat["seg"] == 0 and beat["pair"] == 0 \
                and not job["drop"]:
            starts.append((env.now(), job["col_seq"], job["ch"]))
        on_beat(beat, *more)
    env.sb.on_beat = tap

    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    env.add_ring(RING_EXP, EXP_RING_BASE, 6, exp_buffers(6))
    await env.start_dma(mask=first_mask)
    await env.enable(mc_source(env, scene, SEED_EXPORT + 20))

    # the mask changes while one channel's job is read
    await wait_for(env, lambda: any(seq == 1 and ch == half - 1 for _, seq, ch in starts),
                   3 * CYCLES_COLUMN, "coarse job of the last channel in the first mask",
                   step=1)
    write_start = env.now()
    await env.write(REG_EXP_MASK, second_mask)
    write_end = env.now()
    await env.run_columns(4, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for software in env.rings.values():
        await software.poll()

    wanted = set()
    for cycle, seq, ch in starts:
        if write_start <= cycle <= write_end:
            env.sb.error(f"job of column {seq} ch {ch} started during the mask write")
            continue
        mask = first_mask if cycle < write_start else second_mask
        if mask >> ch & 1:
            wanted.add((seq, ch))
    unexpected = sorted(set(env.exports) - wanted)
    env.check(not unexpected, f"exports outside the mask at their first beat: {unexpected}")
    drops = await env.read(REG_EXP_DROPS)
    env.check(len(env.exports) + drops == len(wanted),
              f"{len(env.exports)} exports landed and {drops} dropped, {len(wanted)} jobs "
              f"in the mask at their first beat")
    env.check_exports()
    await env.finish_host()


# =============================================================================
# 3 Stalled ring
# =============================================================================

@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_ring_stall_drops(dut):
    env = await start(dut, SEED_STALL, limit_cycles=260000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    size = 8
    short_index = 2
    rec = env.add_ring(RING_REC, REC_RING_BASE, size, rec_buffers(size, {short_index: 15}))
    rec.handback = False
    await env.start_dma(rec_give=3)
    await env.enable(mc_source(env, scene, SEED_STALL))

    # Three descriptors, the third of 15 bytes, one beat once bits 2:0 are
    # dropped. The records of column j arrive in period j + 3, so by the start
    # of column 8 at least columns 3 and 4 have found no descriptor.
    await env.wait_columns_started(9, 10 * CYCLES_COLUMN)
    landed = list(rec.landed)
    env.check(len(landed) == 3, f"{len(landed)} descriptors returned of the 3 given")
    for index in range(3, size):
        address, length = rec.buffers[index]
        word = env.memory.read_word(rec.descriptor(index) + 8)
        env.check(word == length, f"descriptor {index} not owned by the DMA but its "
                  f"word 1 is {word:#x}")
        first = env.memory.ram.read(address, 8)
        env.check(first == bytes([FILL_BYTE]) * 8,
                  f"descriptor {index} not owned by the DMA but its buffer is written")
    short = [d for d in landed if d.index == short_index]
    env.check(len(short) == 1, "the 15-byte descriptor was not returned")
    if short:
        status = short[0].status
        want = env.sb.expected.get(status.sequence)
        env.check(want is not None, f"column {status.sequence} of the 15-byte descriptor "
                  f"has no model records")
        if want is not None and len(want) > 1:
            env.check(status.short == 1, f"column {status.sequence} of {len(want)} beats "
                      f"in a 15-byte buffer not marked short")
            env.check(status.beats == len(want),
                      f"short status gives {status.beats} beats, model {len(want)}")
        elif want is not None:
            env.check(status.short == 0, f"header-only column {status.sequence} marked "
                      f"short in a 15-byte buffer")
    stalled_drops = await env.read(REG_REC_DROPS)
    env.check(stalled_drops >= 2, f"REC_DROPS {stalled_drops} after the stall")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> IRQ_REC_DROP & 1, f"REC_DROP not raised (DMA_IRQ_RAW {raw:#x})")

    # descriptors back, later columns land
    rec.handback = True
    await rec.give(size)
    started = len(env.columns)
    await env.run_columns(started + 3, 5 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    await rec.poll()

    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    core_drops = await env.read(REG_COL_DROPS)
    env.check(core_drops == 0, f"COL_DROPS {core_drops}: accumulation waited for the DMA")
    descs = await env.read(REG_REC_DESCS)
    env.check(descs == len(rec.landed), f"REC_DESCS {descs}, {len(rec.landed)} descriptors "
              f"returned including the short one")
    late = [seq for seq in env.sb.expected if seq >= started]
    env.check(late and all(seq in env.sb.received for seq in late),
              f"columns {late} after the stall did not all land")
    await env.finish_host()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_run_cleared(dut):
    env = await start(dut, SEED_STALL + 10, backpressure=0.6)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    rec = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    await env.start_dma()
    await env.enable(mc_source(env, scene, SEED_STALL + 10))
    await wait_for(env, lambda: rec.landed, 5 * CYCLES_COLUMN, "first column")

    # RUN cleared with a column's data on the bus
    mark = len(env.memory.aw_log)
    await wait_for(env, lambda: any(entry[1] == RING_REC and entry[4] == ERR_DATA
                                    for entry in env.memory.aw_log[mark:]),
                   3 * CYCLES_COLUMN, "record data burst", step=1)
    in_flight = rec.head
    landed_before = len(rec.landed)
    await env.write(REG_DMA_CTRL, 0)
    columns = len(env.columns)
    await env.wait_columns_started(columns + 2, 3 * CYCLES_COLUMN)
    await env.clocks(CYCLES_COLUMN // 2)
    await wait_dma_idle(env)
    env.check(len(rec.landed) == landed_before + 1 and rec.landed[-1].index == in_flight,
              f"after RUN was cleared {len(rec.landed) - landed_before} descriptors "
              f"landed, expected only descriptor {in_flight}")
    drops = await env.read(REG_REC_DROPS)
    env.check(drops >= 1, "no column dropped while REC_RUN is 0")

    # RUN set again
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RUN)
    started = len(env.columns)
    await env.run_columns(started + 2, 4 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    await rec.poll()
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    late = [seq for seq in env.sb.expected if seq >= started]
    env.check(late and all(seq in env.sb.received for seq in late),
              f"columns {late} after RUN was set again did not all land")
    await env.finish_host()


# =============================================================================
# 4 Bus errors
# =============================================================================

RING_FIELDS = {
    RING_REC: {"name": "record", "shift": 0, "err": IRQ_REC_ERR, "drop": IRQ_REC_DROP,
               "drops": REG_REC_DROPS, "restart": CTRL_REC_RESTART},
    RING_EXP: {"name": "export", "shift": 8, "err": IRQ_EXP_ERR, "drop": IRQ_EXP_DROP,
               "drops": REG_EXP_DROPS, "restart": CTRL_EXP_RESTART},
}


def landed_count(software):
    return len([d for d in software.landed if not d.status.short])


async def wait_halted(env, shift, where):
    """Wait until the ring is halted and no longer busy; None on a timeout."""
    start_cycle = env.cycle
    while True:
        status = await env.read(REG_DMA_STATUS)
        if status >> (shift + STATUS_HALTED) & 1 and not status >> shift & 1:
            return status
        if env.cycle - start_cycle > DRAIN_CYCLES:
            env.sb.error(f"{where}: ring not halted and idle (STATUS {status:#x})")
            return None
        await env.clocks(32)


def check_error_fields(env, status, shift, source, resp, where):
    err_src = status >> (shift + STATUS_ERR_SRC) & 7
    err_resp = status >> (shift + STATUS_ERR_RESP) & 3
    env.check(err_src == source, f"{where}: ERR_SRC {err_src}, expected {source} "
              f"(DMA_STATUS {status:#x})")
    env.check(err_resp == resp, f"{where}: ERR_RESP {err_resp}, expected {resp} "
              f"(DMA_STATUS {status:#x})")


async def restart(env, software, where):
    """Clear the events, restart the halted ring and check the error fields clear."""
    fields = RING_FIELDS[software.ring]
    shift = fields["shift"]
    await env.write(REG_DMA_IRQ_RAW, 0x77)
    await wait_dma_idle(env)
    await env.write(REG_DMA_CTRL, env.dma_run | (1 << fields["restart"]))
    await env.clocks(2)
    status = await env.read(REG_DMA_STATUS)
    env.check(status >> shift & STATUS_ERR_BITS == 0,
              f"{where}: STATUS {status:#x} after the restart")
    ctrl = await env.read(REG_DMA_CTRL)
    env.check(ctrl == env.dma_run, f"{where}: DMA_CTRL reads {ctrl:#x}")


async def error_case(env, software, phase, resp):
    """One injected error on a ring, the halt, the restart."""
    ring = software.ring
    fields = RING_FIELDS[ring]
    shift = fields["shift"]
    name = {ERR_DESC: "descriptor read", ERR_DATA: "data write",
            ERR_WBACK: "status write-back"}[phase]
    where = f"{fields['name']} ring {name} error {resp}"
    before = landed_count(software)
    drops_before = await env.read(fields["drops"])
    injection = env.memory.inject(phase, ring, resp)

    await wait_for(env, lambda: injection.hits, 4 * CYCLES_COLUMN, where)
    status = await wait_halted(env, shift, where)
    if status is None:
        return
    check_error_fields(env, status, shift, phase, resp, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> fields["err"] & 1, f"{where}: ERR event not raised ({raw:#x})")
    env.check(raw >> fields["drop"] & 1, f"{where}: DROP event not raised ({raw:#x})")
    env.check(int(env.dut.irq.value) == 1, f"{where}: o_irq low")
    head = await software.head_register()
    env.check(head == software.head, f"{where}: HEAD {head}, failed descriptor "
              f"{software.head}")

    # ring and memory as the specification lists them
    address, length = software.buffers[software.head]
    word = env.memory.read_word(software.descriptor(software.head) + 8)
    if phase in (ERR_DESC, ERR_DATA):
        env.check(word == length, f"{where}: descriptor {software.head} word 1 is {word:#x}")
    if phase == ERR_DESC:
        first = env.memory.ram.read(address, 8)
        env.check(first == bytes([FILL_BYTE]) * 8, f"{where}: buffer written")
    if phase == ERR_WBACK and ring == RING_REC:
        header = env.memory.read_word(address)
        count, sequence = header >> 48 & 0xFF, header >> 32 & 0xFFFF
        beats = [env.memory.read_word(address + 8 * n) for n in range(count + 1)]
        want = env.sb.expected.get(sequence)
        if want is None:
            await env.clocks(4000)
            want = env.sb.expected.get(sequence)
        env.check(want is not None and beats == want,
                  f"{where}: buffer does not hold the whole column {sequence}")
    env.check(landed_count(software) == before,
              f"{where}: {landed_count(software) - before} descriptors landed")

    # halted: whole jobs dropped, no transfer of the ring
    writes = len([a for a in env.memory.aw_log if a[1] == ring])
    reads = len([a for a in env.memory.ar_log if a[1] == ring])
    drops = await env.read(fields["drops"])
    env.check(drops >= drops_before + 1, f"{where}: DROPS {drops_before} to {drops}")
    columns = len(env.columns)
    await env.wait_columns_started(columns + 2, 3 * CYCLES_COLUMN)
    await env.clocks(CYCLES_COLUMN // 2)
    await wait_dma_idle(env)
    later_drops = await env.read(fields["drops"])
    env.check(later_drops > drops, f"{where}: nothing dropped while halted")
    env.check(len([a for a in env.memory.aw_log if a[1] == ring]) == writes and
              len([a for a in env.memory.ar_log if a[1] == ring]) == reads,
              f"{where}: the halted ring made transfers")
    status = await env.read(REG_DMA_STATUS)
    env.check(status >> (shift + STATUS_HALTED) & 1, f"{where}: halt cleared without a restart")

    # word 1 and the buffer written again, then the restart
    software.arm(software.head)
    await restart(env, software, where)
    await wait_for(env, lambda: landed_count(software) > before, 3 * CYCLES_COLUMN,
                   f"{where}: landing after the restart")
    first = [d for d in software.landed if not d.status.short][before]
    env.check(first.index == head, f"{where}: first landing after the restart in "
              f"descriptor {first.index}, HEAD was {head}")


async def error_run(dut, phase, ring=RING_REC):
    seed = SEED_ERRORS + phase + 10 * ring
    env = await start(dut, seed, backpressure=0.4, limit_cycles=400000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x11 if ring == RING_EXP else 0
    rec = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    if ring == RING_EXP:
        env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    software = env.rings[ring]
    await wait_for(env, lambda: software.landed, 5 * CYCLES_COLUMN, "first landing")
    responses = (RESP_SLVERR, RESP_DECERR)
    if phase == ERR_DATA and ring == RING_REC:
        responses += (RESP_EXOKAY,)
    for resp in responses:
        await error_case(env, software, phase, resp)
    await env.run_columns(len(env.columns) + 1, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for each in env.rings.values():
        await each.poll()
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    if ring == RING_EXP:
        await check_export_accounting(env, mask)
    await env.finish_host()


async def used_descriptor_case(env, software):
    """A write-back error whose status landed, a restart on the used descriptor."""
    ring = software.ring
    fields = RING_FIELDS[ring]
    shift = fields["shift"]
    where = f"{fields['name']} ring used descriptor"
    before = landed_count(software)
    injection = env.memory.inject(ERR_WBACK, ring, RESP_SLVERR, land=True)
    await wait_for(env, lambda: injection.hits, 4 * CYCLES_COLUMN, where)
    status = await wait_halted(env, shift, where)
    if status is None:
        return
    check_error_fields(env, status, shift, ERR_WBACK, RESP_SLVERR, f"{where}, write-back")
    head = await software.head_register()
    env.check(head == software.head, f"{where}: HEAD {head}, failed descriptor "
              f"{software.head}")
    descriptor = software.descriptor(head)
    word = env.memory.read_word(descriptor + 8)
    env.check(word >> 63 & 1, f"{where}: status word did not land ({word:#x})")
    env.check(landed_count(software) == before,
              f"{where}: descriptor taken before HEAD passed it")

    # restart with the status word still in word 1
    reads = len(env.memory.ar_log)
    writes = len([a for a in env.memory.aw_log if a[1] == ring])
    drops = await env.read(fields["drops"])
    await restart(env, software, f"{where}, first restart")
    await wait_for(env, lambda: any(a[1] == ring for a in env.memory.ar_log[reads:]),
                   4 * CYCLES_COLUMN, f"{where}: descriptor read after the restart")
    status = await wait_halted(env, shift, where)
    if status is None:
        return
    check_error_fields(env, status, shift, ERR_USED, 0, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> fields["err"] & 1, f"{where}: ERR event not raised ({raw:#x})")
    env.check(raw >> fields["drop"] & 1, f"{where}: DROP event not raised ({raw:#x})")
    later_drops = await env.read(fields["drops"])
    env.check(later_drops > drops, f"{where}: DROPS {drops} to {later_drops}")
    head_after = await software.head_register()
    env.check(head_after == head, f"{where}: HEAD moved from {head} to {head_after}")
    descriptor_reads = [a[2] for a in env.memory.ar_log[reads:] if a[1] == ring]
    env.check(descriptor_reads == [descriptor],
              f"{where}: reads {[hex(a) for a in descriptor_reads]}, expected one of "
              f"{descriptor:#x}")
    env.check(len([a for a in env.memory.aw_log if a[1] == ring]) == writes,
              f"{where}: the ring wrote after reading a used descriptor")
    word_after = env.memory.read_word(descriptor + 8)
    env.check(word_after == word, f"{where}: word 1 changed from {word:#x} to "
              f"{word_after:#x}")

    # word 1 rewritten, the next job lands in the descriptor at HEAD
    software.arm(head)
    await restart(env, software, f"{where}, second restart")
    await wait_for(env, lambda: landed_count(software) > before, 4 * CYCLES_COLUMN,
                   f"{where}: landing after word 1 was rewritten")
    first = [d for d in software.landed if not d.status.short][before]
    env.check(first.index == head, f"{where}: first landing after the restart in "
              f"descriptor {first.index}, HEAD was {head}")


async def used_descriptor_run(dut, ring):
    seed = SEED_ERRORS + 50 + 10 * ring
    env = await start(dut, seed, backpressure=0.4, limit_cycles=400000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x11 if ring == RING_EXP else 0
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    if ring == RING_EXP:
        env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    software = env.rings[ring]
    await wait_for(env, lambda: software.landed, 5 * CYCLES_COLUMN, "first landing")
    await used_descriptor_case(env, software)
    await env.run_columns(len(env.columns) + 1, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for each in env.rings.values():
        await each.poll()
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    if ring == RING_EXP:
        await check_export_accounting(env, mask)
    await env.finish_host()


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_used_descriptor(dut):
    await used_descriptor_run(dut, RING_REC)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_export_used(dut):
    await used_descriptor_run(dut, RING_EXP)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_descriptor_read(dut):
    await error_run(dut, ERR_DESC)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_data_write(dut):
    await error_run(dut, ERR_DATA)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_status_writeback(dut):
    await error_run(dut, ERR_WBACK)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_export_data(dut):
    await error_run(dut, ERR_DATA, RING_EXP)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_export_descriptor(dut):
    await error_run(dut, ERR_DESC, RING_EXP)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_error_export_writeback(dut):
    await error_run(dut, ERR_WBACK, RING_EXP)


# =============================================================================
# 5 AXI4-Lite register map
# =============================================================================

# reset values of the registers that stay put while the block is idle
RESET_VALUES = {
    0x000: ID_VALUE, 0x004: 0, 0x00C: 0, 0x010: 0, 0x014: 0, 0x018: 0x00010000,
    0x024: 0, 0x028: 0, 0x02C: 0, 0x030: 0, 0x034: 0, 0x038: 0, 0x03C: 0,
    0x040: 0, 0x044: 0, 0x048: 0, 0x04C: 0, 0x050: 16, 0x054: 0, 0x05C: 0,
    0x100: 0x00800080, 0x104: 1, 0x108: 0x104, 0x10C: 0x02000200, 0x110: 0x80040300,
    0x114: 0x00080006, 0x118: 0x4250, 0x11C: 0xFFFFFFFF, 0x120: 0x08040120,
    0x124: 0x01002000, 0x128: 32,
    0x140: 0, 0x144: 0, 0x148: 0, 0x14C: 0x40002000, 0x150: 0x2000, 0x154: 0,
    0x158: 0, 0x15C: 0,
    0x160: 0, 0x164: 0, 0x168: 0x20000000, 0x16C: 0x40004000, 0x170: 0x20004000,
    0x174: 0, 0x178: 0, 0x17C: 0,
}
RESET_VALUES.update({0x180 + 4 * n: 0 for n in range(8)})
RESET_VALUES.update({0x300 + 4 * n: 0 for n in range(18)})

LIVE_RO = (0x008, 0x020, 0x058)

UNMAPPED = (0x01C, 0x064, 0x0FC, 0x12C, 0x13C, 0x1A0, 0x1FC, 0x348, 0x3FC,
            0x2FC + 0x104, 0x301, 0x302, 0x303, 0x005)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_axil_register_map(dut):
    env = HostEnv(dut, seed=7, backpressure=0.0)
    env.watchdog(60000)
    await env.wait_reset_done()
    await env.clocks(2)
    num_ch = env.num_ch

    # every register answers OKAY, reset values as listed
    channels = {0x200 + 8 * ch: 0 for ch in range(num_ch)}
    channels.update({0x204 + 8 * ch: 703 << 16 for ch in range(num_ch)})
    expected = {**RESET_VALUES, **channels, REG_PASS_MIN: pass_min(num_ch)}
    for address, want in sorted(expected.items()):
        value = await env.read(address)
        env.check(value == want, f"reset value of {address:#05x}: {value:#010x}, "
                  f"expected {want:#010x}")
    for address in LIVE_RO:
        await env.read(address)

    # unmapped and unaligned addresses
    for address in UNMAPPED:
        value, resp = await env.read_resp(address)
        env.check(resp == RESP_SLVERR, f"read of unmapped {address:#05x}: response {resp}")
        env.check(value == 0, f"read of unmapped {address:#05x}: data {value:#x}")
        if not address & 3:
            await env.write(address, 0xFFFFFFFF, error=True)
    for address in (0x301, 0x31D, 0x32E):
        resp = await env.write_direct(address, 0xFFFFFFFF)
        env.check(resp == RESP_SLVERR, f"write to unaligned {address:#05x}: response {resp}")
    for address in (0x300, 0x31C, 0x320, 0x32C):
        value = await env.read(address)
        env.check(value == 0, f"{address:#05x} changed to {value:#x} by an erroring write")

    # read-write registers hold what is written, within their fields
    mask_bits = (1 << num_ch) - 1
    cases = [(REG_EXP_MASK, 0xFFFFFFFF, mask_bits), (REG_REC_BASE, 0x12345678, 0x12345670),
             (REG_REC_SIZE, 0xFFFF0010, 0x10), (REG_EXP_BASE, 0x0ABCDEF8, 0x0ABCDEF0),
             (REG_EXP_SIZE, 0x20, 0x20), (REG_DMA_IRQ_EN, 0x77, 0x77),
             (REG_IRQ_EN, 0x1FF, 0x1FF), (REG_DITHER, 0x55AA0001, 0x55AA0001),
             (REG_SHOTS, 0x00200010, 0x00200010), (0x204, 0x01000010, 0x01000010)]
    for address, data, want in cases:
        await env.write(address, data)
        value = await env.read(address)
        env.check(value == want, f"{address:#05x} written {data:#x}, reads {value:#x}, "
                  f"expected {want:#x}")
    await env.write(REG_REC_TAIL, 0x10)
    value = await env.read(REG_REC_TAIL)
    env.check(value == 0, f"REC_TAIL {value:#x} after writing SIZE")
    await env.write(REG_REC_TAIL, 5)
    value = await env.read(REG_REC_TAIL)
    env.check(value == 5, f"REC_TAIL reads {value} after writing 5")
    for address in (REG_REC_HEAD, REG_DMA_STATUS, REG_REC_DROPS, 0x000, REG_PASS_MIN):
        before = await env.read(address)
        await env.write(address, 0x1234)
        after = await env.read(address)
        env.check(before == after, f"read-only {address:#05x} changed from {before:#x} "
                  f"to {after:#x}")

    # ring geometry is locked while the ring runs, RESTART acts only when halted
    await env.write(REG_REC_BASE, 0x4000)
    await env.write(REG_REC_SIZE, 4)
    await env.write(REG_REC_TAIL, 2)
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RUN)
    await env.write(REG_REC_BASE, 0x8000)
    await env.write(REG_REC_SIZE, 6)
    values = [await env.read(address) for address in (REG_REC_BASE, REG_REC_SIZE,
                                                      REG_REC_TAIL, REG_REC_HEAD)]
    env.check(values == [0x4000, 4, 2, 0], f"REC BASE, SIZE, TAIL, HEAD {values} after "
              f"writes while REC_RUN is 1, expected [0x4000, 4, 2, 0]")
    await env.write(REG_DMA_CTRL, (1 << CTRL_REC_RUN) | (1 << CTRL_REC_RESTART))
    ctrl = await env.read(REG_DMA_CTRL)
    status = await env.read(REG_DMA_STATUS)
    env.check(ctrl == 1 << CTRL_REC_RUN and status == 0,
              f"RESTART of a running ring: DMA_CTRL {ctrl:#x}, DMA_STATUS {status:#x}")
    await env.write(REG_DMA_CTRL, 0)
    await env.write(REG_REC_SIZE, 6)
    values = [await env.read(address) for address in (REG_REC_SIZE, REG_REC_TAIL)]
    env.check(values == [6, 0], f"REC SIZE, TAIL {values} after writing SIZE while "
              f"stopped, expected [6, 0]")

    await env.finish_host()


# field bits of the read-write registers, from the register tables
FIELD_MASKS = {
    0x010: 0x000001FF, 0x018: 0xFFFF0001, 0x030: 0x0000003F, 0x050: 0x000000FF,
    0x054: 0x00000F1F, 0x100: 0x0FFF0FFF, 0x104: 0x0000007F, 0x108: 0x00000F07,
    0x10C: 0x03FF03FF, 0x110: 0x8FFF3FFF, 0x114: 0x0FFF3F07, 0x118: 0x0000FFFF,
    0x11C: 0xFFFFFFFF, 0x120: 0xFF0F013F, 0x124: 0xFFFFFFFF, 0x128: 0x0000003F,
}
FIELD_MASKS.update({0x140 + 4 * n: 0xFFFFFFFF for n in range(24)})
CHAN_SKEW_MASK = 0xFFFF03FF
CHAN_GATE_MASK = 0x03FF03FF


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_axil_register_fields(dut):
    env = HostEnv(dut, seed=9, backpressure=0.0)
    env.watchdog(60000)
    await env.wait_reset_done()
    await env.clocks(2)
    masks = dict(FIELD_MASKS)
    channels = {}
    for ch in range(env.num_ch):
        masks[0x200 + 8 * ch] = CHAN_SKEW_MASK
        masks[0x204 + 8 * ch] = CHAN_GATE_MASK
        channels[0x200 + 8 * ch] = 0
        channels[0x204 + 8 * ch] = 703 << 16

    # Ones, zeros and patterns in every field. The ones and zeros reach the
    # upper and lower clamps of the shadow set, which only a commit applies,
    # and the last pattern a histogram start inside the dead time.
    for data in (0xFFFFFFFF, 0x00000000, 0xA5C3965A, 0x0F0F00F0):
        for address, mask in sorted(masks.items()):
            await env.write(address, data)
            value = await env.read(address)
            env.check(value == data & mask, f"{address:#05x} written {data:#010x} reads "
                      f"{value:#010x}, expected {data & mask:#010x}")

    # byte strobes keep the other lanes
    for address, mask in ((0x100, 0x0FFF0FFF), (0x120, 0xFF0F013F), (0x204, CHAN_GATE_MASK)):
        await env.write(address, 0)
        for lane in range(4):
            await env.write(address, 0xFFFFFFFF, strobe=1 << lane)
        value = await env.read(address)
        env.check(value == mask, f"{address:#05x} reads {value:#010x} after four strobed "
                  f"writes, expected {mask:#010x}")

    # IRQ_RAW clears by writing ones and holds nothing here
    await env.write(REG_IRQ_RAW, 0x1FF)
    value = await env.read(REG_IRQ_RAW)
    env.check(value == 0, f"IRQ_RAW reads {value:#x} after clearing every bit")

    # back to the reset values, so the context the environment knows holds
    resets = {**{address: 0 for address in masks}, **channels, **RESET_VALUES}
    for address in sorted(masks):
        await env.write(address, resets[address])
    for address in sorted(masks):
        want = resets[address]
        value = await env.read(address)
        env.check(value == want, f"{address:#05x} reads {value:#010x} after restoring "
                  f"{want:#010x}")
    await env.finish_host()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_axil_handshakes(dut):
    env = HostEnv(dut, seed=8, backpressure=0.0)
    env.watchdog(60000)
    await env.wait_reset_done()
    await env.clocks(2)

    # one further request per channel while a response waits
    await one_request_per_channel(env)

    # byte strobes
    await env.write(REG_EXP_BASE, 0)
    resp = await env.write_direct(REG_EXP_BASE, 0x11223340, strobe=0b0101)
    value = await env.read(REG_EXP_BASE)
    env.check(resp == RESP_OKAY and value == 0x00220040,
              f"EXP_BASE after a strobed write: {value:#x}, response {resp}")

    # the address may come before its data
    await env.write(REG_EXP_BASE, 0x100)
    waiter = cocotb.start_soon(env.write_direct(REG_EXP_BASE, 0x200, data_delay=8))
    await env.clocks(4)
    await waiter
    value = await env.read(REG_EXP_BASE)
    env.check(value == 0x200, f"EXP_BASE {value:#x} after a write with late data")

    # read and write ready in one cycle: the read sees the old value
    for read_address, write_address in ((REG_EXP_BASE, REG_EXP_BASE),
                                        (REG_DITHER, REG_EXP_BASE),
                                        (REG_EXP_BASE, REG_DITHER)):
        old = await env.read(read_address)
        previous = await env.read(write_address)
        data = (previous + 0x1000) & 0x0FFFFFF0 if write_address == REG_EXP_BASE \
            else (((previous >> 16) ^ 0x0010) << 16) | 1
        observed = await same_cycle(env, read_address, write_address, data)
        env.check(observed == old, f"read of {read_address:#05x} with a write to "
                  f"{write_address:#05x} in the same cycle returned {observed:#x}, "
                  f"value before the write {old:#x}")
        new = await env.read(write_address)
        env.check(new == data, f"{write_address:#05x} reads {new:#x} after the same-cycle "
                  f"write of {data:#x}")
    await env.finish_host()


async def axil_cycles(env, count, drive):
    """Drive the slave directly for count cycles; drive(cycle, seen) sets the
    inputs of each cycle. Returns the outputs seen in every cycle."""
    dut = env.dut
    seen = []
    await FallingEdge(dut.clk)
    dut.drv_select.value = 1
    for cycle in range(count):
        drive(cycle, seen)
        await Timer(1, "ns")
        seen.append({name: int(getattr(dut, "dut_" + name).value)
                     for name in ("arready", "awready", "wready", "rvalid", "rdata", "rresp",
                                  "bvalid", "bresp")})
        await FallingEdge(dut.clk)
    for name in ("arvalid", "awvalid", "wvalid"):
        getattr(dut, "drv_" + name).value = 0
    dut.drv_rready.value = 1
    dut.drv_bready.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.drv_select.value = 0
    return seen


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_axil_read_in_flight(dut):
    """Back-to-back reads with rready low: one read in flight or waiting at a time."""
    env = HostEnv(dut, seed=9, backpressure=0.0)
    env.watchdog(20000)
    await env.wait_reset_done()
    await env.clocks(2)
    await env.write(REG_DITHER, 0x55AA0001)
    release = 10

    dut = env.dut
    state = {"taken": 0}

    def drive(cycle, seen):
        # two addresses, each held until taken
        if cycle > 0 and dut.drv_arvalid.value and seen[-1]["arready"]:
            state["taken"] += 1
        dut.drv_araddr.value = REG_ID if state["taken"] == 0 else REG_DITHER
        dut.drv_arvalid.value = int(state["taken"] < 2)
        dut.drv_rready.value = int(cycle >= release)

    seen = await axil_cycles(env, 24, drive)
    arready = [c["arready"] for c in seen]
    rvalid = [c["rvalid"] for c in seen]
    env.log.info("arready %s", arready)
    env.log.info("rvalid  %s", rvalid)

    # address taken in cycle 0, performed in 1, rvalid from cycle 3
    env.check(arready[:3] == [1, 0, 1], f"arready {arready[:3]} in cycles 0 to 2, "
              f"[1, 0, 1] expected")
    env.check(rvalid[:4] == [0, 0, 0, 1], f"rvalid {rvalid[:4]} in cycles 0 to 3, "
              f"[0, 0, 0, 1] expected")
    env.check(seen[3]["rdata"] == ID_VALUE and seen[3]["rresp"] == RESP_OKAY,
              f"first read data {seen[3]['rdata']:#x}")

    # second address taken in cycle 2, held while the response waits
    env.check(all(a == 0 for a in arready[3:release + 2]),
              f"arready {arready[3:release + 2]} in cycles 3 to {release + 1}, low expected")
    env.check(all(v == 1 for v in rvalid[3:release + 1]) and
              all(c["rdata"] == ID_VALUE for c in seen[3:release + 1]),
              "first response not held until rready")

    # first response accepted in the release cycle, second read performed in
    # the next, its response two cycles later
    env.check(rvalid[release + 1:release + 4] == [0, 0, 1],
              f"rvalid {rvalid[release + 1:release + 4]} in cycles {release + 1} to "
              f"{release + 3}, [0, 0, 1] expected")
    env.check(arready[release + 2] == 1, f"arready low in cycle {release + 2}")
    env.check(seen[release + 3]["rdata"] == 0x55AA0001 and
              seen[release + 3]["rresp"] == RESP_OKAY,
              f"second read data {seen[release + 3]['rdata']:#x}, DITHER expected")
    env.check(rvalid[release + 4:] == [0] * len(rvalid[release + 4:]),
              "a third response appeared")
    await env.finish_host()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_axil_read_write_cycles(dut):
    """A read and a write ready in one cycle: read first, the write in the next cycle."""
    env = HostEnv(dut, seed=10, backpressure=0.0)
    env.watchdog(20000)
    await env.wait_reset_done()
    await env.clocks(2)
    dut = env.dut
    # The last two cases put an unmapped address of the other page beside a
    # mapped one, so each response must carry the error of its own address.
    for read_address, write_address, old, new in (
            (REG_DITHER, REG_DITHER, 0x12340001, 0x43210000),
            (REG_EXP_BASE, REG_DITHER, None, 0x0F0F0001),
            (0x3FC, REG_EXP_BASE, None, 0x00002000),
            (REG_EXP_BASE, 0x1FC, None, 0x00003000)):
        write_error = write_address == 0x1FC
        if old is not None:
            await env.write(write_address, old)
        before = await env.read(read_address, error=read_address == 0x3FC)

        def drive(cycle, seen):
            dut.drv_araddr.value = read_address
            dut.drv_awaddr.value = write_address
            dut.drv_wdata.value = new
            dut.drv_wstrb.value = 0xF
            for name in ("arvalid", "awvalid", "wvalid"):
                getattr(dut, "drv_" + name).value = int(cycle == 0)
            dut.drv_rready.value = 1
            dut.drv_bready.value = 1

        seen = await axil_cycles(env, 8, drive)
        rvalid = [c["rvalid"] for c in seen]
        bvalid = [c["bvalid"] for c in seen]
        where = f"read {read_address:#05x} with write {write_address:#05x}"
        env.log.info("%s: rvalid %s bvalid %s", where, rvalid, bvalid)

        # all taken in cycle 0, read performed in 1, write in 2
        env.check(rvalid == [0, 0, 0, 1, 0, 0, 0, 0], f"{where}: rvalid {rvalid}")
        env.check(bvalid == [0, 0, 0, 0, 1, 0, 0, 0], f"{where}: bvalid {bvalid}")
        if read_address == 0x3FC:
            env.check(seen[3]["rresp"] == RESP_SLVERR and seen[3]["rdata"] == 0,
                      f"{where}: response {seen[3]['rresp']} data {seen[3]['rdata']:#x}")
        else:
            env.check(seen[3]["rresp"] == RESP_OKAY and seen[3]["rdata"] == before,
                      f"{where}: read {seen[3]['rdata']:#x}, value before the write "
                      f"{before:#x}")
        env.check(seen[4]["bresp"] == (RESP_SLVERR if write_error else RESP_OKAY),
                  f"{where}: write response {seen[4]['bresp']}")
        if not write_error:
            value = await env.read(write_address)
            env.check(value == new, f"{where}: {write_address:#05x} reads {value:#x}, {new:#x} "
                      f"expected")
    await env.finish_host()


async def one_request_per_channel(env):
    """Hold bready and rready low and count the requests each channel takes."""
    dut = env.dut
    requests = 3
    release = 16
    datas = (0x3000, 0x4000, 0x5000)
    await FallingEdge(dut.clk)
    dut.drv_select.value = 1
    dut.drv_bready.value = 0
    dut.drv_rready.value = 0
    dut.drv_awaddr.value = REG_EXP_BASE
    dut.drv_wdata.value = datas[0]
    dut.drv_wstrb.value = 0xF
    dut.drv_araddr.value = REG_EXP_BASE
    dut.drv_awvalid.value = 1
    dut.drv_wvalid.value = 1
    dut.drv_arvalid.value = 1
    taken = {"ar": 0, "aw": 0, "w": 0}
    answers = {"r": [], "b": []}
    held = None
    readies = []
    for cycle in range(64):
        valid = {name: count < requests for name, count in taken.items()}
        fire = {"ar": valid["ar"] and dut.dut_arready.value,
                "aw": valid["aw"] and dut.dut_awready.value,
                "w": valid["w"] and dut.dut_wready.value}
        response = {"r": dut.dut_rvalid.value and cycle >= release,
                    "b": dut.dut_bvalid.value and cycle >= release}
        readies.append((int(dut.dut_arready.value), int(dut.dut_awready.value),
                        int(dut.dut_wready.value), int(dut.dut_rvalid.value),
                        int(dut.dut_bvalid.value)))
        await RisingEdge(dut.clk)
        for name, fired in fire.items():
            taken[name] += int(bool(fired))
        for name, answered in response.items():
            if answered:
                answers[name].append(cycle)
        if cycle == release - 1:
            held = dict(taken)
            dut.drv_bready.value = 1
            dut.drv_rready.value = 1
        # a valid stays up until its last request is taken
        dut.drv_arvalid.value = int(taken["ar"] < requests)
        dut.drv_awvalid.value = int(taken["aw"] < requests)
        dut.drv_wvalid.value = int(taken["w"] < requests)
        dut.drv_wdata.value = datas[min(taken["w"], requests - 1)]
        await FallingEdge(dut.clk)
        if all(count == requests for count in taken.values()) and \
                all(len(cycles) == requests for cycles in answers.values()):
            break
    counts = {name: len(cycles) for name, cycles in answers.items()}
    env.check(taken == {"ar": requests, "aw": requests, "w": requests} and
              counts == {"r": requests, "b": requests},
              f"requests taken {taken}, responses {counts}")

    # requests taken at the last edge are answered here, not to the agent
    for _ in range(8):
        await FallingEdge(dut.clk)
    dut.drv_select.value = 0

    # While a response waits, each channel takes exactly one further request,
    # and that request is performed only after the response is accepted.
    env.log.info("handshake cycles (arready, awready, wready, rvalid, bvalid) %s",
                 list(enumerate(readies)))
    env.check(held == {"ar": 2, "aw": 2, "w": 2},
              f"requests taken while rready and bready were low until cycle {release}: "
              f"{held}, expected two per channel")
    for name, cycles in answers.items():
        env.check(not cycles or cycles[0] == release,
                  f"first {name} response accepted in cycle {cycles[:1]}, expected {release}")
        env.check(len(cycles) < 2 or cycles[1] >= release + 2,
                  f"second {name} response in cycle {cycles[1:2]}, its request performed "
                  f"before the first response was accepted in cycle {release}")
    value = await env.read(REG_EXP_BASE)
    env.check(value == datas[-1], f"EXP_BASE {value:#x} after the held writes, expected "
              f"{datas[-1]:#x}")


async def same_cycle(env, read_address, write_address, data):
    """Present a read and a write together; return the read data."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.drv_select.value = 1
    dut.drv_bready.value = 1
    dut.drv_rready.value = 1
    dut.drv_araddr.value = read_address
    dut.drv_awaddr.value = write_address
    dut.drv_wdata.value = data
    dut.drv_wstrb.value = 0xF
    dut.drv_arvalid.value = 1
    dut.drv_awvalid.value = 1
    dut.drv_wvalid.value = 1
    rdata = None
    wrote = False
    taken = {"ar": False, "aw": False, "w": False}
    for _ in range(50):
        fire = {"ar": not taken["ar"] and dut.dut_arready.value,
                "aw": not taken["aw"] and dut.dut_awready.value,
                "w": not taken["w"] and dut.dut_wready.value}
        if dut.dut_rvalid.value and rdata is None:
            rdata = int(dut.dut_rdata.value)
        if dut.dut_bvalid.value:
            wrote = True
        await RisingEdge(dut.clk)
        for name, fired in fire.items():
            taken[name] = taken[name] or bool(fired)
        dut.drv_arvalid.value = int(not taken["ar"])
        dut.drv_awvalid.value = int(not taken["aw"])
        dut.drv_wvalid.value = int(not taken["w"])
        if rdata is not None and wrote:
            break
        await FallingEdge(dut.clk)
    dut.drv_arvalid.value = 0
    dut.drv_awvalid.value = 0
    dut.drv_wvalid.value = 0
    await FallingEdge(dut.clk)
    dut.drv_select.value = 0
    env.check(rdata is not None and wrote, "same-cycle read and write not both answered")
    return rdata


# =============================================================================
# 6 Reset in mid-burst
# =============================================================================

@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_reset_mid_burst(dut):
    env = await start(dut, SEED_RESET, backpressure=0.5, limit_cycles=300000)
    scene = scenes.quiet_scene(env.num_ch)
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    await env.start_dma(mask=(1 << env.num_ch) - 1)
    await env.enable(mc_source(env, scene, SEED_RESET))

    # reset with an export burst half sent
    await wait_for(env, lambda: env.memory.w_in_burst >= 2 and
                   env.memory.aw_log and env.memory.aw_log[-1][1] == RING_EXP,
                   3 * CYCLES_COLUMN, "export burst in flight", step=1)
    dut.probe_araddr.value = 0x000
    dut.probe_awaddr.value = REG_EXP_MASK
    dut.probe_wdata.value = 0x5
    dut.probe_arm.value = 1
    dut.reset_request.value = 1
    await env.clocks(6)
    dut.reset_request.value = 0
    while not dut.rst_n.value:
        await FallingEdge(dut.clk)
    await env.clocks(8)
    env.check(int(dut.probe_ar_first_r.value) == 1, "read not taken in the first cycle "
              "after reset")
    env.check(int(dut.probe_aw_first_r.value) == 1 and int(dut.probe_w_first_r.value) == 1,
              "write not taken in the first cycle after reset")
    env.check(int(dut.probe_r_done_r.value) == 1 and
              int(dut.probe_rdata_r.value) == ID_VALUE and
              int(dut.probe_rresp_r.value) == RESP_OKAY,
              f"first-cycle read of ID returned {int(dut.probe_rdata_r.value):#x}")
    env.check(int(dut.probe_b_done_r.value) == 1 and int(dut.probe_bresp_r.value) == 0,
              "first-cycle write not answered with OKAY")
    dut.probe_arm.value = 0
    await env.clocks(2)

    # registers and rings after reset
    mask = await env.read(REG_EXP_MASK)
    env.check(mask == 0x5, f"EXP_MASK {mask:#x} after the first-cycle write")
    for address in (REG_DMA_CTRL, REG_DMA_STATUS, REG_DMA_IRQ_RAW, REG_REC_DROPS,
                    REG_EXP_DROPS, REG_REC_BASE, REG_REC_SIZE, REG_REC_HEAD, REG_REC_TAIL,
                    REG_EXP_BASE, REG_EXP_SIZE, REG_EXP_HEAD, REG_EXP_TAIL, REG_REC_DESCS,
                    REG_EXP_DESCS):
        value = await env.read(address)
        env.check(value == 0, f"{address:#05x} reads {value:#x} after reset")
    aw_after_reset = len(env.memory.aw_log)
    await env.clocks(200)
    env.check(len(env.memory.aw_log) == aw_after_reset, "write burst after reset "
              "without a running ring")

    # a fresh scoreboard, because sequence numbers restart at reset
    errors = env.sb.errors
    env.sb = Scoreboard(env)
    env.sb.errors = errors
    env.errors = errors
    env.frames = []
    env.sequence_seen = []
    env.exports = {}
    env.export_order = []
    env.rings = {}
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    env.set_backpressure(0.2)
    await env.configure(base_regs())
    await env.start_dma(mask=0x2)
    await env.enable(mc_source(env, scene, SEED_RESET + 1000))
    await env.run_columns(2, 12000 + 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for software in env.rings.values():
        await software.poll()
    env.check(len(env.frames) >= 2, f"{len(env.frames)} columns landed after reset")
    env.check_exports()
    await env.finish_host()


# =============================================================================
# 7 Memory latency
# =============================================================================

LATENCY_CYCLES = 64


async def watch_delay_line(env, seen):
    """Largest number of beats the delay line held, sampled every 16 cycles."""
    while True:
        await env.clocks(16)
        seen[0] = max(seen[0], int(env.dut.lat_pending.value))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_latency_full_mask(dut):
    shots = pass_min(int(os.environ.get("BK_NUM_CH", "8")))
    env = await start(dut, SEED_LATENCY, regs=base_regs(shots=shots), backpressure=0.0)
    env.memory.latency(LATENCY_CYCLES, LATENCY_CYCLES)
    held = [0]
    cocotb.start_soon(watch_delay_line(env, held))
    scene = scenes.quiet_scene(env.num_ch)
    mask = (1 << env.num_ch) - 1
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, 16, exp_buffers(16))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, SEED_LATENCY))
    await env.run_columns(5, 6 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100 + 2 * LATENCY_CYCLES)
    for software in env.rings.values():
        await software.poll()

    # every export and every column, nothing dropped
    compared = env.check_exports()
    columns = len(env.sb.results)
    exp_drops = await env.read(REG_EXP_DROPS)
    rec_drops = await env.read(REG_REC_DROPS)
    core_drops = await env.read(REG_COL_DROPS)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.log.info("latency %d: %d columns, %d exports compared, EXP_DROPS %d, REC_DROPS %d, "
                 "at most %d beats held in the delay line", LATENCY_CYCLES, columns, compared,
                 exp_drops, rec_drops, held[0])
    env.check(held[0] > 0, "the delay line never held a beat")
    env.check(columns >= 4, f"only {columns} columns checked")
    env.check(exp_drops == 0, f"EXP_DROPS {exp_drops} with the full mask at a latency of "
              f"{LATENCY_CYCLES} cycles")
    env.check(not raw >> IRQ_EXP_DROP & 1, f"EXP_DROP raised (DMA_IRQ_RAW {raw:#x})")
    env.check(rec_drops == 0, f"REC_DROPS {rec_drops}")
    env.check(not raw >> IRQ_REC_DROP & 1, f"REC_DROP raised (DMA_IRQ_RAW {raw:#x})")
    env.check(core_drops == 0, f"COL_DROPS {core_drops}")
    env.check(len(env.exports) == env.num_ch * columns,
              f"{len(env.exports)} exports landed, {env.num_ch} channels x {columns} columns")
    missing = env.sb.missing_columns()
    env.check(not missing, f"columns not landed in the record ring: {missing}")
    descs = await env.read(REG_EXP_DESCS)
    env.check(descs == len(exp.landed), f"EXP_DESCS {descs}, {len(exp.landed)} landed")
    await env.finish_host()


# =============================================================================
# 8 Buffers at the top of the address space
# =============================================================================

TOP         = 1 << 32
ERR_TOP     = 5
GUARD_BYTES = 0x1000               # low memory that a wrapped address would reach
DONE_BIT    = 1 << 63


def guard_fill(env):
    env.memory.fill(0, GUARD_BYTES)


def guard_intact(env):
    return env.memory.ram.read(0, GUARD_BYTES) == bytes([FILL_BYTE]) * GUARD_BYTES


def put_buffer(software, index, address, length, done=False):
    """Descriptor index rewritten with the given buffer, word 1 optionally still done."""
    software.buffers[index] = (address, length)
    software.arm(index)
    if done:
        software.memory.write_word(software.descriptor(index) + 8, DONE_BIT | length)


async def top_refused(env, software, source, where, give=False):
    """The descriptor at HEAD is read once and halts the ring with nothing written."""
    ring = software.ring
    fields = RING_FIELDS[ring]
    shift = fields["shift"]
    done_event = IRQ_REC_DONE if ring == RING_REC else IRQ_EXP_DONE
    index = software.head
    descriptor = software.descriptor(index)
    address, _ = software.buffers[index]
    word1 = env.memory.read_word(descriptor + 8)
    first = env.memory.ram.read(address & ~7, 8)
    drops_before = await env.read(fields["drops"])
    landed_before = len(software.landed)
    reads = len(env.memory.ar_log)
    writes = len([a for a in env.memory.aw_log if a[1] == ring])
    await env.write(REG_DMA_IRQ_RAW, 0x77)
    if give:
        await software.give(1)
    else:
        await restart(env, software, f"{where}, restart")
    await wait_for(env, lambda: any(a[1] == ring for a in env.memory.ar_log[reads:]),
                   4 * CYCLES_COLUMN, f"{where}: descriptor read")

    # The job that read the descriptor must halt the ring; later steps
    # assume it, so a ring that goes on ends the test here.
    start_cycle = env.cycle
    while True:
        status = await env.read(REG_DMA_STATUS)
        if status >> (shift + STATUS_HALTED) & 1 and not status >> shift & 1:
            break
        if env.cycle - start_cycle > CYCLES_COLUMN:
            env.sb.error(f"{where}: ring not halted {CYCLES_COLUMN} cycles after the "
                         f"descriptor read (DMA_STATUS {status:#x}, {len(software.landed)}"
                         f" descriptors returned, {landed_before} before)")
            env.finish()
        await env.clocks(32)
    check_error_fields(env, status, shift, source, 0, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> fields["err"] & 1, f"{where}: ERR event not raised ({raw:#x})")
    env.check(raw >> fields["drop"] & 1, f"{where}: DROP event not raised ({raw:#x})")
    env.check(not raw >> done_event & 1, f"{where}: DONE event raised ({raw:#x})")
    drops = await env.read(fields["drops"])
    env.check(drops > drops_before, f"{where}: DROPS {drops_before} to {drops}")
    head = await software.head_register()
    env.check(head == index, f"{where}: HEAD {head}, descriptor {index}")
    env.check(len(software.landed) == landed_before, f"{where}: descriptor returned")
    descriptor_reads = [a[2] for a in env.memory.ar_log[reads:] if a[1] == ring]
    env.check(descriptor_reads == [descriptor],
              f"{where}: reads {[hex(a) for a in descriptor_reads]}, expected one of "
              f"{descriptor:#x}")
    wrote = [a for a in env.memory.aw_log if a[1] == ring][writes:]
    env.check(not wrote, f"{where}: ring wrote {[(hex(a[2]), a[3]) for a in wrote[:4]]}")
    env.check(env.memory.read_word(descriptor + 8) == word1,
              f"{where}: word 1 changed to {env.memory.read_word(descriptor + 8):#x}")
    env.check(env.memory.ram.read(address & ~7, 8) == first, f"{where}: buffer written")
    env.check(guard_intact(env), f"{where}: low memory written")


async def top_landed(env, software, where, give=False, drops_from=None):
    """The descriptor at HEAD is used and returned.

    Returns the landing and, with drops_from, that counter as read after the
    restart and before the job.
    """
    index = software.head
    before = len(software.landed)
    await env.write(REG_DMA_IRQ_RAW, 0x77)
    if give:
        await software.give(1)
    else:
        await restart(env, software, f"{where}, restart")
    drops_before = await env.read(drops_from) if drops_from is not None else None
    await wait_for(env, lambda: len(software.landed) > before, 4 * CYCLES_COLUMN,
                   f"{where}: landing")
    landed = software.landed[before]
    env.check(landed.index == index, f"{where}: landed in descriptor {landed.index}, "
              f"HEAD was {index}")
    status = await env.read(REG_DMA_STATUS)
    shift = RING_FIELDS[software.ring]["shift"]
    env.check(not status >> (shift + STATUS_HALTED) & 1,
              f"{where}: ring halted (DMA_STATUS {status:#x})")
    return landed, drops_before


async def top_run(dut, ring):
    env = await start(dut, SEED_TOP + ring, backpressure=0.2, limit_cycles=400000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    guard_fill(env)
    mask = 0x11 if ring == RING_EXP else 0
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    if ring == RING_EXP:
        env.add_ring(RING_EXP, EXP_RING_BASE, 8, exp_buffers(8))
    software = env.rings[ring]
    software.handback = False
    name = RING_FIELDS[ring]["name"]
    size = REC_BUF_BYTES if ring == RING_REC else EXP_BUF_BYTES

    # Descriptor 0 ends exactly at the top once bits 2:0 of its address and
    # length are cleared; taken with those bits, its end would be above it.
    software.buffers[0] = ((TOP - size) | 5, size | 3)
    await env.start_dma(mask=mask, **{"rec_give" if ring == RING_REC else "exp_give": 1})
    await env.enable(mc_source(env, scene, SEED_TOP + ring))
    await wait_for(env, lambda: software.landed, 5 * CYCLES_COLUMN, f"{name}: first landing")
    landed = software.landed[0]
    where = f"{name} ring, buffer ending at the top"
    env.check(landed.index == 0 and not landed.status.short,
              f"{where}: descriptor {landed.index} returned, short {landed.status.short}")
    if ring == RING_EXP:
        bursts = [(a[2], a[3]) for a in env.memory.aw_log if a[1] == ring and a[4] == ERR_DATA]
        env.check(bursts and bursts[-1][0] + 8 * (bursts[-1][1] + 1) == TOP,
                  f"{where}: last data burst {[(hex(a), n) for a, n in bursts[-1:]]} does "
                  f"not end at the top")

    # one beat above the top: refused, then with the done bit, then short
    put_buffer(software, 1, TOP - size + 8, size)
    await top_refused(env, software, ERR_TOP, f"{name} ring, buffer one beat above the top",
                      give=True)
    put_buffer(software, 1, TOP - size + 8, size, done=True)
    await top_refused(env, software, ERR_USED, f"{name} ring, buffer above the top with "
                      f"the done bit set")
    put_buffer(software, 1, TOP - 8, 16)
    await top_refused(env, software, ERR_TOP, f"{name} ring, two-beat buffer above the top")

    # a short buffer that ends at the top is written back short
    if ring == RING_EXP:
        # The short export is drained after its write-back, so the events
        # and the count are read once the ring is idle, before channel 4.
        where = f"{name} ring, short buffer at the top"
        put_buffer(software, 1, TOP - 16, 16)
        landed, drops_before = await top_landed(env, software, where,
                                                drops_from=REG_EXP_DROPS)
        env.check(landed.status.short == 1 and landed.status.beats == EXP_BEATS,
                  f"{where}: status short {landed.status.short}, beats "
                  f"{landed.status.beats}")
        while (await env.read(REG_DMA_STATUS)) >> 8 & 1:
            await env.clocks(16)
        raw = await env.read(REG_DMA_IRQ_RAW)
        env.check(raw >> IRQ_EXP_DONE & 1 and raw >> IRQ_EXP_DROP & 1,
                  f"{where}: DONE and DROP not both raised ({raw:#x})")
        drops = await env.read(REG_EXP_DROPS)
        env.check(drops == drops_before + 1, f"{where}: EXP_DROPS {drops_before} to {drops}")
        put_buffer(software, 2, *exp_buffers(8)[2])
        await top_landed(env, software, f"{name} ring, buffer after the short one", give=True)
    else:
        put_buffer(software, 1, *rec_buffers(8)[1])
        await top_landed(env, software, f"{name} ring, rewritten descriptor")

    # back to ordinary work
    software.handback = True
    await software.give(software.size)
    await env.run_columns(len(env.columns) + 1, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for each in env.rings.values():
        await each.poll()
    env.check(guard_intact(env), f"{name} ring: low memory written")
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    if ring == RING_EXP:
        await check_export_accounting(env, mask)
    await env.finish_host()


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_top_of_space_record(dut):
    await top_run(dut, RING_REC)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_top_of_space_export(dut):
    await top_run(dut, RING_EXP)


# -----------------------------------------------------------------------------
# A descriptor ring that runs past the top
# -----------------------------------------------------------------------------

SEED_WRAP     = 210
WRAP_ABOVE    = 2                 # descriptors of the ring below 2^32
WRAP_SIZE     = 5
WRAP_BASE     = TOP - 16 * WRAP_ABOVE


def ring_writes_inside(env, software, where):
    """Every write of a ring goes to one of its buffers or to a status word."""
    status_words = {software.descriptor(n) + 8 for n in range(software.size)}
    spans = [(address & ~7, (address & ~7) + (length & ~7))
             for address, length in software.buffers]
    for cycle, ident, address, length, phase in env.memory.aw_log:
        if ident != software.ring:
            continue
        if phase == ERR_WBACK:
            env.check(address in status_words, f"{where}: status write at {address:#x} "
                      f"in cycle {cycle}")
            continue
        end = address + 8 * (length + 1)
        env.check(any(low <= address and end <= high for low, high in spans),
                  f"{where}: data burst {address:#x} to {end:#x} in cycle {cycle} "
                  "outside every buffer")


async def ring_wrap_run(dut, ring):
    env = await start(dut, SEED_WRAP + ring, backpressure=0.2, limit_cycles=300000)
    scene = scenes.quiet_scene(env.num_ch)
    mask = 0x11 if ring == RING_EXP else 0
    name = RING_FIELDS[ring]["name"]
    where = f"{name} ring past the top"

    # Both rings cannot run past the top at once without sharing descriptors,
    # so the other ring sits in low memory as usual.
    guard_fill(env)
    env.memory.fill(TOP - PAGE_BYTES, PAGE_BYTES)
    if ring == RING_REC:
        software = env.add_ring(RING_REC, WRAP_BASE, WRAP_SIZE, rec_buffers(WRAP_SIZE))
        columns = WRAP_SIZE + WRAP_ABOVE + 1
    else:
        env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
        software = env.add_ring(RING_EXP, WRAP_BASE, WRAP_SIZE, exp_buffers(WRAP_SIZE))
        columns = (WRAP_SIZE + WRAP_ABOVE + 2) // 2
    addresses = [software.descriptor(n) for n in range(WRAP_SIZE)]
    assert addresses[WRAP_ABOVE - 1] == TOP - 16 and addresses[WRAP_ABOVE] == 0, addresses

    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, SEED_WRAP + ring))
    await env.run_columns(columns, (columns + 2) * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for each in env.rings.values():
        await each.poll()

    # descriptors used in ring order, across the top and back to the base
    landed = [d.index for d in software.landed]
    env.check(landed == [n % WRAP_SIZE for n in range(len(landed))],
              f"{where}: descriptors returned in the order {landed}")
    env.check(len(landed) > WRAP_SIZE + WRAP_ABOVE,
              f"{where}: {len(landed)} descriptors returned, the ring did not pass the "
              "top twice")

    # descriptor reads and status write-backs at the wrapped addresses
    reads = [(entry[2], entry[3]) for entry in env.memory.ar_log if entry[1] == ring]
    want_reads = [(addresses[n % WRAP_SIZE], 1) for n in range(len(landed))]
    env.check(reads == want_reads, f"{where}: descriptor reads (address, len) "
              f"{[(hex(a), n) for a, n in reads]}, expected "
              f"{[(hex(a), n) for a, n in want_reads]}")
    wbacks = [entry[2] for entry in env.memory.aw_log
              if entry[1] == ring and entry[4] == ERR_WBACK]
    want_wbacks = [addresses[n] + 8 for n in landed]
    env.check(wbacks == want_wbacks, f"{where}: status writes "
              f"{[hex(a) for a in wbacks]}, expected {[hex(a) for a in want_wbacks]}")
    for each in env.rings.values():
        ring_writes_inside(env, each, f"{RING_FIELDS[each.ring]['name']} ring")
    below = 16 * (WRAP_SIZE - WRAP_ABOVE)
    env.check(env.memory.ram.read(below, GUARD_BYTES - below) ==
              bytes([FILL_BYTE]) * (GUARD_BYTES - below),
              f"{where}: low memory after the wrapped descriptors written")
    env.check(env.memory.ram.read(TOP - PAGE_BYTES, PAGE_BYTES - 16 * WRAP_ABOVE) ==
              bytes([FILL_BYTE]) * (PAGE_BYTES - 16 * WRAP_ABOVE),
              f"{where}: memory below the ring base written")

    # no error, no halt and nothing dropped on either ring
    status = await env.read(REG_DMA_STATUS)
    env.check(status == 0, f"{where}: DMA_STATUS {status:#x}")
    raw = await env.read(REG_DMA_IRQ_RAW)
    errors = 1 << IRQ_REC_ERR | 1 << IRQ_EXP_ERR | 1 << IRQ_REC_DROP | 1 << IRQ_EXP_DROP
    env.check(not raw & errors, f"{where}: DMA_IRQ_RAW {raw:#x}")
    for register, text in ((REG_REC_DROPS, "REC_DROPS"), (REG_EXP_DROPS, "EXP_DROPS"),
                           (REG_COL_DROPS, "COL_DROPS")):
        value = await env.read(register)
        env.check(value == 0, f"{where}: {text} {value}")
    for each in env.rings.values():
        head_reg, descs_reg = ((REG_REC_HEAD, REG_REC_DESCS) if each.ring == RING_REC
                               else (REG_EXP_HEAD, REG_EXP_DESCS))
        head = await env.read(head_reg)
        descs = await env.read(descs_reg)
        env.check(head == each.head and descs == len(each.landed),
                  f"ring {each.ring}: HEAD {head} and DESCS {descs}, software head "
                  f"{each.head} after {len(each.landed)} returned")

    # buffers against the model
    missing = env.sb.missing_columns()
    env.check(not missing, f"{where}: columns not landed {missing}")
    if ring == RING_EXP:
        compared, drops = await check_export_accounting(env, mask)
        env.check(compared == len(env.exports) == len(landed) and not drops,
                  f"{where}: {compared} exports compared, {len(landed)} returned, "
                  f"{drops} dropped")
    env.log.info("%s: %d descriptors returned, %d descriptor reads, %d columns",
                 where, len(landed), len(reads), len(env.sb.results))
    await env.finish_host()


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ring_wrap_record(dut):
    await ring_wrap_run(dut, RING_REC)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ring_wrap_export(dut):
    await ring_wrap_run(dut, RING_EXP)


# =============================================================================
# 9 Ring engine races
# =============================================================================

SEED_RACE      = 208
HOLD_CYCLES    = 16000            # two periods at PASS_MIN
HANG_CYCLES    = 4000             # a waiting job must be written back within this
EXPORT_LR      = 300
NEW_RING_BASE  = 0x0004_0000      # above every old descriptor and buffer
NEW_BUF_BASE   = 0x0005_0000
REC_END        = 2                # END kind of the range estimator's records
HEADER_DELAY   = 3                # cycles from a column END record to its header


def race_regs():
    return base_regs(shots=pass_min(int(os.environ.get("BK_NUM_CH", "8"))))


def head_count(env):
    return env.dut.mon_head_count_r.value.to_unsigned()


def ring_reads(env, ring, mark=0):
    return [entry for entry in env.memory.ar_log[mark:] if entry[1] == ring]


async def write_resp(env, address, data):
    """AXI4-Lite write that returns its response instead of checking it."""
    result = await env.axil.write(address, int(data).to_bytes(4, "little"))
    env.log.info("cycle %d: wrote %#05x = %#x, response %d", env.now(), address, data,
                 int(result.resp))
    return int(result.resp)


async def ring_idle(env, shift, limit_cycles, where):
    """Wait for the ring's busy bit to clear, counting cycles; False on a hang."""
    start_cycle = env.now()
    while True:
        status = await env.read(REG_DMA_STATUS)
        if not status >> shift & 1:
            return True
        if env.now() - start_cycle > limit_cycles:
            env.sb.error(f"{where}: ring still busy {limit_cycles} cycles later "
                         f"(DMA_STATUS {status:#x})")
            return False
        await env.clocks(16)


def untouched(env, software, index):
    """Word 1 and the first buffer word of a descriptor as software armed them."""
    address, length = software.buffers[index]
    word = env.memory.read_word(software.descriptor(index) + 8)
    first = env.memory.ram.read(address & ~7, 8)
    return word == length and first == bytes([FILL_BYTE]) * 8


async def finish_race(env, mask=0, columns=1):
    """Run a few more columns, then the usual ring accounting."""
    await env.run_columns(len(env.columns) + columns, (columns + 2) * CYCLES_COLUMN,
                          DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for software in env.rings.values():
        await software.poll()
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    if mask:
        await check_export_accounting(env, mask)
    await env.finish_host()


# -----------------------------------------------------------------------------
# A record descriptor read that waits behind an export read
# -----------------------------------------------------------------------------

async def write_in_header_cycle(env, address, data, idle_data, offset, limit_cycles):
    """Present a register write whose data follow so that it is performed offset cycles
    after the first cycle of the next record header; returns (header cycle, write
    cycle), or None after writing idle_data instead.

    The header follows the column's END record by HEADER_DELAY cycles while the
    stream is idle, so the data are released from that record.
    """
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.drv_select.value = 1
    dut.drv_rready.value = 0
    dut.drv_bready.value = 1
    dut.drv_awaddr.value = address
    dut.drv_wdata.value = data
    dut.drv_wstrb.value = 0xF
    dut.drv_awvalid.value = 1
    dut.drv_wvalid.value = 0
    while not dut.dut_awready.value:
        await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.drv_awvalid.value = 0

    # sleep until the END record
    ended = await First(Edge(dut.mon_end_toggle_r),
                        Timer(limit_cycles * env.period_ps, "ps"))
    if isinstance(ended, Timer):
        release = env.now()
        dut.drv_wdata.value = idle_data
    else:
        release = dut.mon_end_cycle_r.value.to_unsigned() + HEADER_DELAY - 1 + offset
    await FallingEdge(dut.clk)

    w_valid = w_done = False
    header_cycle = write_cycle = None
    for _ in range(200):
        now = env.now()
        if header_cycle is None and dut.mon_stream_head.value and not dut.mon_head_waiting_r.value:
            header_cycle = now
        # the response rises two cycles after the write is performed
        if write_cycle is None and dut.dut_bvalid.value:
            write_cycle = now - 2
        w_valid = w_valid or now >= release
        dut.drv_wvalid.value = int(w_valid and not w_done)
        w_fire = w_valid and not w_done and dut.dut_wready.value
        b_fire = bool(dut.dut_bvalid.value)
        await RisingEdge(dut.clk)
        w_done = w_done or bool(w_fire)
        dut.drv_wvalid.value = int(w_valid and not w_done)
        if b_fire and (header_cycle is not None or isinstance(ended, Timer)):
            break
        await FallingEdge(dut.clk)
    else:
        env.sb.error(f"direct write {address:#05x}: no response or no header")
    dut.drv_wvalid.value = 0
    await FallingEdge(dut.clk)
    dut.drv_select.value = 0
    if isinstance(ended, Timer):
        env.log.info("cycle %d: wrote %#05x = %#x after no header", env.now(), address,
                     idle_data)
        return None
    env.log.info("cycle %d: wrote %#05x = %#x in cycle %s, header in cycle %s",
                 env.now(), address, data, write_cycle, header_cycle)
    return header_cycle, write_cycle


async def hold_record_read(env, address, data, idle_data, offset,
                           limit_cycles=3 * CYCLES_COLUMN):
    """Keep an export descriptor read waiting on the read address channel and write a
    register offset cycles after the first cycle of the next record header.

    Returns the header and write cycles with the channel still held, or None.
    """
    dut = env.dut
    channel = env.memory.ram.read_if.ar_channel
    start_cycle = env.now()
    while env.now() - start_cycle < limit_cycles:
        channel.pause = True
        await FallingEdge(dut.clk)
        if not dut.mst_arvalid.value:
            continue

        # a record read that came first is let through
        if int(dut.mst_arid.value) != RING_EXP:
            channel.pause = False
            for _ in range(64):
                await FallingEdge(dut.clk)
                if not (dut.mst_arvalid.value and int(dut.mst_arid.value) == RING_REC):
                    break
            continue

        cycles = await write_in_header_cycle(env, address, data, idle_data, offset,
                                             HOLD_CYCLES)
        if cycles is not None:
            return cycles
        channel.pause = False
        await env.clocks(64)
    channel.pause = False
    return None


async def waiting_read_run(dut, seed, move_tail, offset):
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0, limit_cycles=200000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = (1 << env.num_ch) - 1
    rec = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: rec.landed, 5 * CYCLES_COLUMN, "first column")
    rec.handback = not move_tail
    env.polling_paused = True
    await env.clocks(100)
    tail_before = await env.read(REG_REC_TAIL)
    index = await env.read(REG_REC_HEAD)
    drops_before = await env.read(REG_REC_DROPS)

    # written in or after the header cycle, with the descriptor read held back
    if move_tail:
        write = (REG_REC_TAIL, index, tail_before)
    else:
        run = (1 << CTRL_REC_RUN) | (1 << CTRL_EXP_RUN)
        write = (REG_DMA_CTRL, 1 << CTRL_EXP_RUN, run)
    cycles = await hold_record_read(env, *write, offset)
    env.polling_paused = False
    if cycles is None:
        env.sb.error("no record header while an export read held the read address channel")
        env.finish()
    header_cycle, written = cycles
    env.check(written == header_cycle + offset, f"write performed in cycle {written}, "
              f"expected {offset} after the header cycle {header_cycle}")
    header = dut.mon_head_data_r.value.to_unsigned()
    sequence = header >> 32 & 0xFFFF
    where = f"column {sequence} on descriptor {index}, header in cycle {header_cycle}, "
    where += f"TAIL moved back from {tail_before} to {index}" if move_tail else "REC_RUN cleared"
    held = dut.mst_arvalid.value and int(dut.mst_arid.value) == RING_EXP
    reads = [a for a in ring_reads(env, RING_REC) if a[0] >= header_cycle]
    env.check(held and not reads, f"{where}: record read issued before the write "
              f"(export read held {bool(held)}, record reads {reads})")
    env.log.info("%s, write performed in cycle %d, read address channel released",
                 where, written)
    env.memory.ram.read_if.ar_channel.pause = False

    # no hang: the ring goes idle
    if not await ring_idle(env, 0, HANG_CYCLES, where):
        env.finish()
    if move_tail and offset == 0:
        await tail_in_take_cycle(env, rec, index, sequence, tail_before, drops_before, where)
        await finish_race(env, mask)
        return

    # the column is written back
    head = await env.read(REG_REC_HEAD)
    env.check(head == (index + 1) % rec.size, f"{where}: REC_HEAD {head}, expected "
              f"{(index + 1) % rec.size}")
    await rec.poll()
    returned = [(d.index, d.status.sequence) for d in rec.landed]
    env.check((index, sequence) in returned, f"{where}: column not returned in its "
              f"descriptor, returned {returned[-3:]}")
    reads = ring_reads(env, RING_REC)
    env.check(reads and reads[-1][2] == rec.descriptor(index),
              f"{where}: last record read at {reads[-1][2] if reads else None:#x}")

    if move_tail:
        # HEAD may not pass TAIL: the write onto the job's descriptor is ignored
        tail = await env.read(REG_REC_TAIL)
        env.check(tail == tail_before, f"{where}: REC_TAIL {tail}, expected the write "
                  f"ignored ({tail_before})")
        await rec.poll()
        rec.handback = True
        await rec.give(rec.size)
    else:
        # the ring is stopped and idle, so BASE and SIZE are performed
        await rec.poll()
        env.polling_paused = True
        await env.write(REG_REC_BASE, NEW_RING_BASE)
        await env.write(REG_REC_SIZE, 4)
        values = [await env.read(address) for address in (REG_REC_BASE, REG_REC_SIZE,
                                                          REG_REC_HEAD, REG_REC_TAIL)]
        env.check(values == [NEW_RING_BASE, 4, 0, 0], f"{where}: REC BASE, SIZE, HEAD, "
                  f"TAIL {[hex(v) for v in values]} after writing them with the ring idle")
        await rec.program(rec.size - 1)
        env.polling_paused = False
        await env.write(REG_DMA_CTRL, (1 << CTRL_REC_RUN) | (1 << CTRL_EXP_RUN))
    await finish_race(env, mask)


async def tail_in_take_cycle(env, rec, index, sequence, tail_before, drops_before, where):
    """TAIL taken back in the cycle the column is taken: the column is drained and
    dropped, and the write is performed."""
    head = await env.read(REG_REC_HEAD)
    tail = await env.read(REG_REC_TAIL)
    env.check(head == index and tail == index, f"{where}: REC_HEAD {head}, REC_TAIL "
              f"{tail}, expected both {index}")
    drops = await env.read(REG_REC_DROPS)
    env.check(drops == drops_before + 1, f"{where}: REC_DROPS {drops_before} to {drops}")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> IRQ_REC_DROP & 1, f"{where}: REC_DROP not raised ({raw:#x})")
    await rec.poll()
    env.check(sequence not in {d.status.sequence for d in rec.landed},
              f"{where}: column returned")
    env.check(untouched(env, rec, index), f"{where}: descriptor {index} or its buffer "
              f"written")

    # descriptors handed over again
    rec.tail = index
    rec.handback = True
    await rec.give(rec.size)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_run_cleared_read_waiting(dut):
    await waiting_read_run(dut, SEED_RACE, move_tail=False, offset=0)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tail_back_read_waiting(dut):
    await waiting_read_run(dut, SEED_RACE + 1, move_tail=True, offset=1)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tail_back_take_cycle(dut):
    await waiting_read_run(dut, SEED_RACE + 1, move_tail=True, offset=0)


# -----------------------------------------------------------------------------
# Record ring moved while a refused column drains
# -----------------------------------------------------------------------------

def new_rec_buffers(size):
    return [(NEW_BUF_BASE + 0x2000 * n + 0x40, REC_BUF_BYTES) for n in range(size)]


async def performed_cycle(env, seen):
    """Cycle of the next register write, two before its response appears."""
    dut = env.dut
    while not dut.dut_bvalid.value:
        await FallingEdge(dut.clk)
    seen.append(env.now() - 2)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ring_moved_during_drain(dut):
    seed = SEED_RACE + 2
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0, limit_cycles=200000)
    scene = scenes.four_echo_scene(env.num_ch)
    env.sb.missing_allowed = True
    old = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    await env.start_dma()
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: old.landed, 5 * CYCLES_COLUMN, "first column")

    # ring stopped and seen idle
    old.handback = False
    await env.write(REG_DMA_CTRL, 0)
    status = await wait_dma_idle(env)
    env.check(not status & 1, f"REC_BUSY set after the wait (DMA_STATUS {status:#x})")
    await old.poll()
    new = env.add_ring(RING_REC, NEW_RING_BASE, 8, new_rec_buffers(8), handback=False)
    for index in range(new.size):
        new.arm(index)

    # BASE written while the next column is drained
    reached = False
    for attempt in range(3):
        heads = head_count(env)
        await wait_for(env, lambda: head_count(env) != heads, 2 * CYCLES_COLUMN,
                       "record header", step=1)
        mark = len(env.memory.ar_log), len(env.memory.aw_log)
        seen = []
        watcher = cocotb.start_soon(performed_cycle(env, seen))
        resp = await write_resp(env, REG_REC_BASE, NEW_RING_BASE)
        await watcher
        head_cycle = dut.mon_head_cycle_r.value.to_unsigned()
        await wait_for(env, lambda: dut.mon_last_cycle_r.value.to_unsigned() >= head_cycle,
                       CYCLES_COLUMN, "last beat of the drained column", step=4)
        last_cycle = dut.mon_last_cycle_r.value.to_unsigned()
        base = await env.read(REG_REC_BASE)
        env.log.info("attempt %d: header at %d, last beat at %d, BASE write at %d, "
                     "response %d, REC_BASE %#x", attempt, head_cycle, last_cycle, seen[0],
                     resp, base)
        if head_cycle <= seen[0] < last_cycle:
            reached = True
            break
        await env.write(REG_REC_BASE, REC_RING_BASE)
    env.check(reached, "BASE write never performed during the drain of a refused column")
    # the drain does not set REC_BUSY, so the write is performed
    where = "REC_BASE written while a refused column drains"
    env.check(resp == RESP_OKAY and base == NEW_RING_BASE,
              f"{where}: response {resp}, REC_BASE reads {base:#x}")

    # the rest of the move, then columns in the new ring only
    await env.write(REG_REC_SIZE, new.size)
    await new.give(new.size - 1)
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RUN)
    new.handback = True
    await wait_for(env, lambda: len(new.landed) >= 2, 4 * CYCLES_COLUMN,
                   "two columns in the new ring")
    stray = [(hex(a[2]), a[3]) for a in env.memory.ar_log[mark[0]:]
             if a[1] == RING_REC and a[2] < NEW_RING_BASE]
    stray += [(hex(a[2]), a[3]) for a in env.memory.aw_log[mark[1]:]
              if a[1] == RING_REC and a[2] < NEW_RING_BASE]
    env.check(not stray, f"{where}: transfers below the new ring after the move {stray[:6]}")
    env.check(all(untouched(env, old, index) for index in range(old.size)),
              f"{where}: an old descriptor or buffer was written after the move")
    await finish_race(env)


# -----------------------------------------------------------------------------
# EXP_RUN cleared while an export waits with its descriptor read ahead
# -----------------------------------------------------------------------------

def buffer_index(software, address):
    for index, (start, length) in enumerate(software.buffers):
        if start & ~7 <= address < (start & ~7) + length:
            return index
    return None


class ExportTracker:
    """The export being sent and the export descriptor reads, from the bus logs."""

    def __init__(self, env, software):
        self.env = env
        self.software = software
        self.aw_at = len(env.memory.aw_log)
        self.ar_at = len(env.memory.ar_log)
        self.r_at = len(env.memory.r_bursts)
        self.sending = None
        self.addressed = 0
        self.last_read = None
        self.reads = 0
        self.returned = 0

    def update(self):
        memory = self.env.memory
        for entry in memory.aw_log[self.aw_at:]:
            if entry[1] == RING_EXP and entry[4] == ERR_DATA:
                index = buffer_index(self.software, entry[2])
                if index != self.sending:
                    self.sending, self.addressed = index, 0
                self.addressed += entry[3] + 1
        self.aw_at = len(memory.aw_log)
        for entry in memory.ar_log[self.ar_at:]:
            if entry[1] == RING_EXP:
                self.reads += 1
                self.last_read = entry[2]
        self.ar_at = len(memory.ar_log)
        for entry in memory.r_bursts[self.r_at:]:
            if entry[1] == RING_EXP:
                self.returned += 1
        self.r_at = len(memory.r_bursts)

    def next_read_back(self):
        """The export after the one being sent has its descriptor, and data remain."""
        if self.sending is None:
            return False
        following = (self.sending + 1) % self.software.size
        return (self.last_read == self.software.descriptor(following)
                and self.returned >= self.reads and self.addressed < EXP_BEATS - 16)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_export_run_cleared_waiting(dut):
    seed = SEED_RACE + 3
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0, limit_cycles=200000)
    env.memory.latency(EXPORT_LR, 2)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = (1 << env.num_ch) - 1
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, 8, exp_buffers(8))

    starts = export_starts(env)

    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: exp.landed, 4 * CYCLES_COLUMN, "first export")
    await exp.poll()
    drops_before = await env.read(REG_EXP_DROPS)
    await env.write(REG_DMA_IRQ_RAW, 0x77)

    # wait for an export with its descriptor back behind the one being sent
    tracker = ExportTracker(env, exp)
    start_cycle = env.now()
    while True:
        await FallingEdge(dut.clk)
        tracker.update()
        if tracker.next_read_back() and starts and starts[-1][2] > 0:
            break
        if env.now() - start_cycle > 3 * CYCLES_COLUMN:
            env.sb.error("no export found waiting with its descriptor read ahead")
            env.finish()
    sending = tracker.sending
    waiting = (sending + 1) % exp.size
    _, column, channel = starts[-1]
    where = (f"EXP_RUN cleared with column {column} channel {channel} waiting on "
             f"descriptor {waiting}, descriptor {sending} being sent")
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RUN)
    cleared = env.now()
    env.log.info("%s, %d beats of it addressed", where, tracker.addressed)
    tracker.update()
    env.check(tracker.sending == sending, f"{where}: the waiting export started before "
              f"the write")

    # the export being sent lands, the waiting one is drained and counted
    if not await ring_idle(env, 8, HANG_CYCLES, where):
        env.finish()
    await exp.poll()
    head = await env.read(REG_EXP_HEAD)
    env.check(head == waiting, f"{where}: EXP_HEAD {head}, expected {waiting}")
    env.check(exp.landed and exp.landed[-1].index == sending,
              f"{where}: last export returned in descriptor "
              f"{exp.landed[-1].index if exp.landed else None}")
    env.check(untouched(env, exp, waiting), f"{where}: descriptor {waiting} or its "
              f"buffer written")
    env.check((column, channel) not in env.exports, f"{where}: waiting export landed")
    await env.clocks(CYCLES_COLUMN // 2)
    later = [(seq, ch) for cycle, seq, ch in starts if cycle > cleared]
    drops = await env.read(REG_EXP_DROPS)
    env.check(drops - drops_before == 1 + len(later),
              f"{where}: EXP_DROPS {drops_before} to {drops}, expected the waiting export "
              f"and {len(later)} started while EXP_RUN was 0")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> IRQ_EXP_DROP & 1, f"{where}: EXP_DROP not raised ({raw:#x})")

    await env.write(REG_DMA_CTRL, (1 << CTRL_REC_RUN) | (1 << CTRL_EXP_RUN))
    await finish_race(env, mask)


# -----------------------------------------------------------------------------
# TAIL moved past HEAD while columns are in progress
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tail_past_head(dut):
    seed = SEED_RACE + 5
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0, limit_cycles=200000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    rec = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8), handback=False)
    given = 3

    # write responses held, so two columns stay in progress
    responses = env.memory.ram.write_if.b_channel
    responses.pause = True
    await env.start_dma(rec_give=given)
    await env.enable(mc_source(env, scene, seed))

    def two_in_progress():
        written = {buffer_index(rec, entry[2]) for entry in env.memory.aw_log
                   if entry[1] == RING_REC and entry[4] == ERR_DATA}
        return {0, 1} <= written
    await wait_for(env, two_in_progress, 4 * CYCLES_COLUMN, "data of two columns")

    head = await env.read(REG_REC_HEAD)
    where = f"TAIL written 1 with HEAD {head} and columns on descriptors 0 and 1"
    await env.write(REG_REC_TAIL, 1)
    tail = await env.read(REG_REC_TAIL)
    env.check(tail == given, f"{where}: REC_TAIL {tail}, expected the write ignored "
              f"({given})")
    responses.pause = False
    if not await ring_idle(env, 0, HANG_CYCLES, where):
        env.finish()

    # more columns than the ring was given
    heads = head_count(env)
    await wait_for(env, lambda: head_count(env) >= heads + 3, 4 * CYCLES_COLUMN,
                   "three more columns")
    await wait_dma_idle(env)
    head = await env.read(REG_REC_HEAD)
    tail = await env.read(REG_REC_TAIL)
    env.check(head == given and tail == given,
              f"{where}: REC_HEAD {head}, REC_TAIL {tail} after later columns, expected "
              f"both {given}")
    written = [index for index in range(given, rec.size) if not untouched(env, rec, index)]
    env.check(not written, f"{where}: descriptors {written} written, never handed over")
    await rec.poll()
    env.check([d.index for d in rec.landed] == list(range(given)),
              f"{where}: descriptors returned {[d.index for d in rec.landed]}")
    await finish_race(env)


# =============================================================================
# 10 Export across an abort
# =============================================================================

SEED_EXPORT_ABORT = 220
ABORT_WINDOW      = range(-6, 4)   # abort cycle less the first tap beat of the target job
ABORT_RUNS_SPARE  = 4
ABORT_LAG         = 2              # cycles from the write call to its access, measured again per run
ABORT_FLAG_CYCLE  = 2              # first cycle after the abort whose new beats carry drop
LATE_IRQ_CYCLES   = 1000
IRQ_EXP_BITS      = (1 << IRQ_EXP_DONE) | (1 << IRQ_EXP_DROP) | (1 << IRQ_EXP_ERR)


class CoarseStarts:
    """Tap cycles of the coarse jobs, each with the cycle of the tap beat before it."""

    def __init__(self, env):
        self.first = {}                # (column, channel) -> first beat
        self.clean = {}                # (column, channel) -> last beat without drop
        self.flagged = {}              # (column, channel) -> cycle of the first beat with drop
        self.previous = None
        env.sb.beat_watchers.append(self.watch)

    def watch(self, job, seg, pair, cycle):
        key = (job["col_seq"], job["ch"])
        if job["kind"] == JOB_COARSE:
            self.first.setdefault(key, (cycle, self.previous))
            if job["drop"]:
                self.flagged.setdefault(key, cycle)
            else:
                self.clean[key] = (cycle, self.previous)
        self.previous = cycle

    def check_flags(self, env, columns, abort_cycle, where):
        """Drop flags of the coarse beats around the abort."""
        flagged = abort_cycle + ABORT_FLAG_CYCLE
        for seq in columns:
            for ch in range(env.num_ch):
                key = (seq, ch)
                if key in self.flagged:
                    env.check(self.flagged[key] >= flagged,
                              f"{where}: column {seq} ch {ch} beat taken at cycle "
                              f"{self.flagged[key]} carries drop, before cycle "
                              f"{ABORT_FLAG_CYCLE} after the abort")
                if key in self.clean:
                    cycle, previous = self.clean[key]
                    env.check(previous is None or previous + 1 < flagged,
                              f"{where}: column {seq} ch {ch} beat taken at cycle {cycle} "
                              f"after a beat at {previous} carries no drop")


def abort_outcome(first, previous, abort_cycle):
    """What the abort rule leaves a job: kept as without an abort, gone, or either.

    The tap shows a beat in the cycle it is taken. A job first taken from
    cycle 2 on may have been offered earlier and waited, but no earlier than
    the cycle after the beat before it was taken.
    """
    flagged = abort_cycle + ABORT_FLAG_CYCLE
    if first < flagged:
        return "kept"
    if previous is not None and previous + 1 >= flagged:
        return "gone"
    return "either"


async def until_cycle(env, cycle):
    """Return at the falling edge of the given monitor cycle; False if it has passed."""
    if env.now() < cycle - 1:
        await env.clocks(cycle - 1 - env.now())
    while env.now() < cycle:
        await FallingEdge(env.dut.clk)
    return env.now() == cycle


def export_matches(env, key, where):
    """A landed export against the model's histograms of its column."""
    sequence, ch = key
    result = env.sb.results.get(sequence)
    if result is None:
        env.sb.error(f"{where}: export of column {sequence} ch {ch} landed, column not checked")
        return False
    beats, want = env.exports[key], export_beats(ch, result.model.hist)
    if beats == want:
        return True
    index = next((n for n, (a, b) in enumerate(zip(beats, want)) if a != b),
                 min(len(beats), len(want)))
    seen = decode_export(beats[index]) if index < len(beats) else None
    model = decode_export(want[index]) if index < len(want) else None
    env.sb.error(f"{where}: export of column {sequence} ch {ch}, {len(beats)} beats, beat "
                 f"{index} landed {seen}, model {model}")
    return False


class RunMarks:
    """Counters and logs at the start of one run."""

    async def take(self, env, software):
        self.descs = await env.read(REG_EXP_DESCS)
        self.drops = await env.read(REG_EXP_DROPS)
        self.landed = len(software.landed)
        self.aw = len(env.memory.aw_log)
        self.order = len(env.export_order)
        return self


async def check_export_run(env, software, marks, rules, where):
    """Exports of one run: whole or absent, counted, written back and matching the model.

    rules gives every selected job of the run as (outcome, text), with the
    outcomes of abort_outcome.
    """
    landed = software.landed[marks.landed:]
    exported = {(d.status.sequence, d.status.channel) for d in landed}
    first_column = min(seq for seq, _ in rules)
    stray = sorted(key for key in env.exports if key[0] >= first_column and key not in rules)
    env.check(not stray, f"{where}: exports of jobs outside the mask {stray}")

    # each job by the rule, data as the model gives them
    for key, (outcome, text) in rules.items():
        if outcome == "kept":
            env.check(key in exported, f"{where}: column {key[0]} ch {key[1]} {text}, "
                      "expected exported whole, not exported")
        elif outcome == "gone":
            env.check(key not in exported, f"{where}: column {key[0]} ch {key[1]} {text}, "
                      "expected not exported, exported")
        if key in exported:
            export_matches(env, key, where)
    for descriptor in landed:
        status = descriptor.status
        column = env.columns[status.sequence] if status.sequence < len(env.columns) else None
        address = column.shots[0].column if column is not None and column.shots else None
        env.check(status.column == address, f"{where}: export of column {status.sequence} "
                  f"ch {status.channel} with column address {status.column}, expected "
                  f"{address}")
    for seq in sorted({seq for seq, _ in rules}):
        order = [ch for column, ch in env.export_order[marks.order:] if column == seq]
        env.check(order == sorted(order), f"{where}: column {seq} exported in order {order}")

    # counts and interrupts
    descs = await env.read(REG_EXP_DESCS) - marks.descs
    drops = await env.read(REG_EXP_DROPS) - marks.drops
    counted = sum(1 for key, (outcome, _) in rules.items()
                  if outcome == "kept" or (outcome == "either" and key in exported))
    env.check(descs == len(landed), f"{where}: EXP_DESCS rose by {descs}, {len(landed)} "
              f"descriptors returned")
    env.check(descs + drops == counted, f"{where}: EXP_DESCS and EXP_DROPS rose by {descs} "
              f"and {drops}, {counted} jobs offered before the abort took effect")
    env.check(drops == 0, f"{where}: EXP_DROPS rose by {drops} with descriptors and buffer "
              f"room for every job")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(bool(raw >> IRQ_EXP_DONE & 1) == bool(landed),
              f"{where}: EXP_DONE {raw >> IRQ_EXP_DONE & 1} with {len(landed)} exports")
    env.check(not raw & ((1 << IRQ_EXP_DROP) | (1 << IRQ_EXP_ERR)),
              f"{where}: DMA_IRQ_RAW {raw:#x}, EXP_DROP or EXP_ERR raised")
    status = await env.read(REG_DMA_STATUS)
    env.check(not status >> 8 & 0x7F, f"{where}: DMA_STATUS {status:#x}, export ring busy "
              f"or halted")

    # bus writes only into the buffers and descriptors of landed exports
    used = {d.index for d in landed}
    writes = [entry for entry in env.memory.aw_log[marks.aw:] if entry[1] == RING_EXP]
    data = [entry for entry in writes if entry[4] == ERR_DATA]
    outside = [hex(entry[2]) for entry in data if buffer_index(software, entry[2]) not in used]
    beats = sum(entry[3] + 1 for entry in data)
    wbacks = [entry for entry in writes if entry[4] == ERR_WBACK]
    env.check(not outside, f"{where}: export data written at {outside[:4]}, outside the "
              f"buffers of the exports that landed")
    env.check(beats == EXP_BEATS * len(landed), f"{where}: {beats} export beats written for "
              f"{len(landed)} exports")
    env.check(len(wbacks) == len(landed), f"{where}: {len(wbacks)} export write-backs for "
              f"{len(landed)} exports")
    head = await env.read(REG_EXP_HEAD)
    env.check(head == software.head, f"{where}: EXP_HEAD {head}, software head "
              f"{software.head}")
    owned = [(software.head + n) % software.size for n in range(software.owned())]
    written = [index for index in owned if not untouched(env, software, index)]
    env.check(not written, f"{where}: owned export descriptors {written} written")

    # nothing late
    await env.write(REG_DMA_IRQ_RAW, IRQ_EXP_BITS)
    await env.clocks(LATE_IRQ_CYCLES)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(not raw & IRQ_EXP_BITS, f"{where}: DMA_IRQ_RAW {raw:#x} "
              f"{LATE_IRQ_CYCLES} cycles after the ring went idle")
    return exported


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_export_abort_sweep(dut):
    seed = SEED_EXPORT_ABORT
    runs = len(ABORT_WINDOW) + ABORT_RUNS_SPARE
    env = await start(dut, seed, regs=race_regs(), backpressure=0.2,
                      limit_cycles=(runs + 6) * 2 * CYCLES_COLUMN)
    env.memory.latency(LATENCY_CYCLES, LATENCY_CYCLES)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    target = env.num_ch // 2 - 1
    channels = (0, target - 1, target, env.num_ch - 2)
    mask = sum(1 << ch for ch in channels)
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, 8, exp_buffers(8))
    starts = CoarseStarts(env)
    await env.start_dma(mask=mask)
    await env.write(REG_DMA_IRQ_RAW, 0x77)

    # One run per abort cycle. Column 0 of a run is exported whole, and the
    # abort falls around the first beat of the target channel's coarse job
    # of column 1, predicted from the job of the channel before it. That
    # channel is exported too, so a target taken before the abort waits in
    # the buffer behind it.
    left = list(ABORT_WINDOW)
    lag, spacing = ABORT_LAG, EXP_BEATS
    outcomes = []
    while left and len(outcomes) < runs:
        first = len(env.columns)
        column = first + 1
        marks = await RunMarks().take(env, exp)
        if outcomes:
            await env.reenable()
        else:
            await env.enable(mc_source(env, scene, seed))
        anchor_key = (column, target - 1)
        await wait_for(env, lambda: anchor_key in starts.first, 4 * CYCLES_COLUMN,
                       f"coarse job of column {column} ch {target - 1}", step=16)

        # the register bus stays quiet up to the abort, so its delay holds
        env.polling_paused = True
        anchor = starts.first[anchor_key][0]
        wanted = anchor + spacing + left[0]
        if not await until_cycle(env, wanted - lag):
            env.sb.error(f"abort for offset {left[0]} due at cycle {wanted - lag}, "
                         f"now {env.now()}")
        issued = env.now()
        await env.abort()
        abort_cycle = env.abort_cycles[-1]
        lag = abort_cycle - issued
        env.polling_paused = False

        await env.wait_idle(DRAIN_CYCLES)
        await wait_for(env, lambda: all(seq in env.sb.results
                                        for seq in range(first, len(env.columns))),
                       2 * CYCLES_COLUMN, "coarse jobs of every aborted column")
        await wait_dma_idle(env)
        await env.clocks(100)
        for software in env.rings.values():
            await software.poll()

        target_first = starts.first.get((column, target))
        if target_first is None:
            env.sb.error(f"run {len(outcomes)}: coarse job of column {column} ch {target} "
                         "never read")
            break
        offset = abort_cycle - target_first[0]
        spacing = target_first[0] - anchor
        where = f"abort at cycle {abort_cycle}, offset {offset}"
        rules = {}
        for seq in range(first, len(env.columns)):
            for ch in channels:
                seen = starts.first.get((seq, ch))
                rules[(seq, ch)] = ("gone", "never read") if seen is None else (
                    abort_outcome(*seen, abort_cycle),
                    f"first tap beat at cycle {seen[0]}, beat before at {seen[1]}")
        starts.check_flags(env, range(first, len(env.columns)), abort_cycle, where)
        exported = await check_export_run(env, exp, marks, rules, where)
        rule = rules[(column, target)][0]
        outcomes.append({"offset": offset, "rule": rule,
                         "exported": (column, target) in exported})

        # the bus view: first data burst of each export against the abort
        bursts = {}
        for descriptor in exp.landed[marks.landed:]:
            cycles = [entry[0] for entry in env.memory.aw_log[marks.aw:]
                      if entry[1] == RING_EXP and entry[4] == ERR_DATA
                      and buffer_index(exp, entry[2]) == descriptor.index]
            key = (descriptor.status.sequence, descriptor.status.channel)
            bursts[key] = cycles[0] - abort_cycle if cycles else None
        env.log.info("abort offset %d (write delay %d, job spacing %d): column %d ch %d %s "
                     "by the rule, %s; jobs (key, rule, first data burst after the abort) %s",
                     offset, lag, spacing, column, target, rule,
                     "exported" if (column, target) in exported else "not exported",
                     [(key, outcome, bursts.get(key)) for key, (outcome, _) in rules.items()])
        if offset in left:
            left.remove(offset)

    # both outcomes across the window
    env.log.info("abort sweep: %s", [(o["offset"], o["rule"], o["exported"])
                                     for o in outcomes])
    env.check(not left, f"offsets {left} of the window not reached in {len(outcomes)} runs")
    seen = {o["exported"] for o in outcomes}
    env.check(seen == {True, False}, f"the target job was only ever "
              f"{'exported' if True in seen else 'left out'} over offsets "
              f"{sorted(o['offset'] for o in outcomes)}")

    # a run without an abort exports every job of every column
    first = len(env.columns)
    marks = await RunMarks().take(env, exp)
    await env.reenable()
    await env.run_columns(first + 3, 5 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for software in env.rings.values():
        await software.poll()
    rules = {(seq, ch): ("kept", "in a run without an abort")
             for seq in range(first, len(env.columns)) for ch in channels}
    await check_export_run(env, exp, marks, rules, "run after the sweep")
    late = [seq for seq in env.sb.expected if seq >= first]
    env.check(late and all(seq in env.sb.received for seq in late),
              f"columns {late} of the run after the sweep did not all land")
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    await env.finish_host()


# =============================================================================
# 11 Register requests driven cycle by cycle at the pins
# =============================================================================

SEED_IRQ_CLEAR = 221
SEED_BUSY_RING = 222
SEED_RESET_PIN = 223

IRQ_LATENCY    = 48               # write responses, so the W1C can be placed
IRQ_OFFSETS    = range(-4, 3)     # W1C cycles from the rise of o_irq
IRQ_RING_SIZE  = 16
BUSY_RING_SIZE = 6
RESET_HOLD     = 4                # reset cycles of a pin-level reset
QUIET_AFTER    = 16               # cycles checked after a reset

LITE_OUTPUTS    = ("arready", "awready", "wready", "rvalid", "bvalid", "rdata", "rresp",
                   "bresp")
MANAGER_OUTPUTS = ("awvalid", "wvalid", "arvalid", "bready", "rready")
RESET_LOW       = ("awready", "wready", "arready", "bvalid", "rvalid")


@dataclass
class PinRequest:
    """One AXI4-Lite request, offered from its cycle until taken."""
    kind:    str                    # "read" or "write"
    present: int
    address: int
    data:    int = 0
    strobe:  int = 0xF
    aw_done: bool = False
    w_done:  bool = False
    taken:   int = None
    rise:    int = None             # first cycle of its response valid
    answer:  object = None          # (cycle, data, resp), or "reset"

    @property
    def performed(self):
        """Cycle in which the slave performed it, two before its response (section 9.3)."""
        return None if self.rise is None else self.rise - 2


def pin_read(present, address):
    return PinRequest("read", present, address)


def pin_write(present, address, data, strobe=0xF):
    return PinRequest("write", present, address, data, strobe)


def _respond(requests, cycle, valid, ready, data, resp):
    waiting = next((r for r in requests if r.taken is not None and r.answer is None), None)
    if waiting is None or not valid:
        return
    if waiting.rise is None:
        waiting.rise = cycle
    if ready:
        waiting.answer = (cycle, data, resp)


async def drive_pins(env, requests, last, rready=None, bready=None, on_cycle=None):
    """Drive the AXI4-Lite inputs from the next cycle to cycle last; one row a cycle.

    Inputs are set at the falling edge and the outputs sampled just after it,
    so each row holds what the block shows in that cycle and a handshake is
    one with valid and ready in the same row. A request taken before a reset
    cycle and not yet answered is marked as abandoned by the reset.
    """
    dut = env.dut
    rready = rready or (lambda cycle: 1)
    bready = bready or (lambda cycle: 1)
    reads = [r for r in requests if r.kind == "read"]
    writes = [r for r in requests if r.kind == "write"]
    rows = []
    await FallingEdge(dut.clk)
    dut.drv_select.value = 1
    while True:
        cycle = env.now()
        if on_cycle is not None:
            on_cycle(cycle)
        read = next((r for r in reads if r.taken is None), None)
        write = next((r for r in writes if r.taken is None), None)
        read_on = read is not None and read.present <= cycle
        write_on = write is not None and write.present <= cycle
        dut.drv_arvalid.value = int(read_on)
        dut.drv_araddr.value = read.address if read_on else 0
        dut.drv_awvalid.value = int(write_on and not write.aw_done)
        dut.drv_wvalid.value = int(write_on and not write.w_done)
        dut.drv_awaddr.value = write.address if write_on else 0
        dut.drv_wdata.value = write.data if write_on else 0
        dut.drv_wstrb.value = write.strobe if write_on else 0
        dut.drv_rready.value = int(rready(cycle))
        dut.drv_bready.value = int(bready(cycle))
        await Timer(1, "ns")

        row = {"cycle": cycle, "rst_n": int(dut.rst_n.value), "irq": int(dut.irq.value),
               "arvalid": int(read_on), "araddr": read.address if read_on else 0,
               "awvalid": int(write_on and not write.aw_done),
               "awaddr": write.address if write_on else 0,
               "wvalid": int(write_on and not write.w_done),
               "wdata": write.data if write_on else 0,
               "wstrb": write.strobe if write_on else 0,
               "rready": int(rready(cycle)), "bready": int(bready(cycle))}
        for name in LITE_OUTPUTS:
            value = getattr(dut, "dut_" + name).value
            row["dut_" + name] = value.to_unsigned() if len(value) > 1 else int(value)
        for name in MANAGER_OUTPUTS:
            row["mst_" + name] = int(getattr(dut, "mst_" + name).value)
        row["rec_response"] = int(bool(dut.lat_bvalid.value) and bool(dut.mst_bready.value)
                                  and int(dut.lat_bid.value) == RING_REC)

        if not row["rst_n"]:
            for request in requests:
                if request.taken is not None and request.answer is None:
                    request.answer = "reset"
        if read_on and row["dut_arready"]:
            read.taken = cycle
        if write_on:
            write.aw_done = write.aw_done or bool(row["dut_awready"])
            write.w_done = write.w_done or bool(row["dut_wready"])
            if write.aw_done and write.w_done:
                write.taken = cycle
        _respond(reads, cycle, row["dut_rvalid"], row["rready"], row["dut_rdata"],
                 row["dut_rresp"])
        _respond(writes, cycle, row["dut_bvalid"], row["bready"], None, row["dut_bresp"])
        rows.append(row)
        if cycle >= last:
            break
        await FallingEdge(dut.clk)

    dut.drv_arvalid.value = 0
    dut.drv_awvalid.value = 0
    dut.drv_wvalid.value = 0
    dut.drv_rready.value = 1
    dut.drv_bready.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.drv_select.value = 0
    env.sample()
    return rows


async def program_ring(env, software, give, irq_enable):
    """Ring registers, DMA interrupt enables and RUN, without the polling task."""
    await software.program(give)
    await env.write(REG_DMA_IRQ_EN, irq_enable)
    env.dma_run = 1 << (CTRL_REC_RUN if software.ring == RING_REC else CTRL_EXP_RUN)
    await env.write(REG_DMA_CTRL, env.dma_run)


class StatusBeats:
    """Cycle of the last write beat of every record status write-back at the DUT.

    Write data follow the order in which the addresses are first presented,
    so the addresses are queued as presented and each last beat closes the
    oldest. The delay line answers a burst a fixed number of cycles after
    that beat.
    """

    def __init__(self, env):
        self.env = env
        self.cycles = []
        self.arrived = Event()
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        bursts = []
        presented = False
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value:
                bursts.clear()
                presented = False
                continue
            if not (dut.mst_awvalid.value or dut.mst_wvalid.value):
                presented = False
                await First(RisingEdge(dut.mst_awvalid), RisingEdge(dut.mst_wvalid))
                continue
            if dut.mst_awvalid.value:
                if not presented:
                    ring = int(dut.mst_awid.value)
                    address = dut.mst_awaddr.value.to_unsigned()
                    length = int(dut.mst_awlen.value)
                    bursts.append((ring, self.env.classify_write(ring, address, length)))
                presented = not dut.axi_awready.value
            else:
                presented = False
            if dut.mst_wvalid.value and dut.axi_wready.value and dut.mst_wlast.value:
                if not bursts:
                    self.env.sb.error(f"cycle {self.env.now()}: last write beat without "
                                      "a presented address")
                    continue
                ring, phase = bursts.pop(0)
                if ring == RING_REC and phase == ERR_WBACK:
                    self.cycles.append(self.env.now())
                    self.arrived.set()

    async def next(self, env, mark, limit_cycles):
        """Cycle of status beat number mark; None if it does not come in time."""
        while len(self.cycles) == mark:
            self.arrived.clear()
            fired = await First(self.arrived.wait(), Timer(limit_cycles * env.period_ps, "ps"))
            if isinstance(fired, Timer):
                return None
        return self.cycles[mark]


# -----------------------------------------------------------------------------
# REC_DONE cleared around its own event, and W1 and W1C bits under strobes
# -----------------------------------------------------------------------------

async def irq_trial(env, rec, beats, delay, offset=None, read_at=None):
    """One column: a W1C of REC_DONE performed offset cycles from the rise of o_irq.

    delay is the number of cycles from the status beat to the rise, taken
    from the first trial. read_at also reads DMA_IRQ_RAW in that cycle from
    the rise. Returns the cycles seen.
    """
    mark = len(beats.cycles)
    await env.write(REG_DMA_IRQ_RAW, 0x77)
    raw = await env.read(REG_DMA_IRQ_RAW)
    irq = int(env.dut.irq.value)
    env.check(raw == 0 and not irq, f"DMA_IRQ_RAW {raw:#x}, o_irq {irq} before the trial")
    if len(beats.cycles) > mark:
        raise AssertionError(f"record write-back in cycle {beats.cycles[mark]}, while "
                             "DMA_IRQ_RAW was cleared for the trial")
    beat = await beats.next(env, mark, 3 * CYCLES_COLUMN)
    if beat is None:
        raise AssertionError("no record write-back within three columns")
    requests = []
    if offset is not None:
        clear = pin_write(beat + delay + offset - 1, REG_DMA_IRQ_RAW, 1 << IRQ_REC_DONE, 0x1)
        requests.append(clear)
    if read_at is not None:
        sample = pin_read(beat + delay + read_at - 1, REG_DMA_IRQ_RAW)
        requests.append(sample)
    rows = await drive_pins(env, requests, beat + max(delay, IRQ_LATENCY + 32) + 12)
    rise = next((row["cycle"] for row in rows if row["irq"]), None)
    answered = next((row["cycle"] for row in rows if row["rec_response"]), None)
    result = {"beat": beat, "response": answered, "rise": rise}
    where = f"status beat in cycle {beat}, o_irq from cycle {rise}"
    if rise is None:
        env.sb.error(f"{where}: o_irq did not rise after the write-back")
        return result
    env.check(answered == beat + IRQ_LATENCY, f"{where}: write-back answered in cycle "
              f"{answered}, the delay line gives {beat + IRQ_LATENCY}")

    if offset is not None:
        performed = clear.performed
        result["performed"] = performed
        env.check(performed is not None and clear.taken is not None
                  and performed == clear.taken + 1,
                  f"{where}: W1C taken in cycle {clear.taken}, performed in {performed}")
        if performed is None:
            return result

        # the event wins in its own cycle, the cycle before o_irq rises
        kept = performed < rise
        result["kept"] = kept
        where += f", W1C performed in cycle {performed} ({performed - rise:+d})"
        for row in rows:
            if row["cycle"] < rise:
                continue
            want = int(kept or row["cycle"] <= performed)
            if row["irq"] != want:
                env.sb.error(f"{where}: o_irq {row['irq']} in cycle {row['cycle']}, "
                             f"expected {want}")
                break
        raw = await env.read(REG_DMA_IRQ_RAW)
        status = await env.read(REG_DMA_IRQ_STATUS)
        env.check(raw & 1 == int(kept), f"{where}: DMA_IRQ_RAW {raw:#x}, REC_DONE "
                  f"{'set' if kept else 'clear'} expected")
        env.check(status == raw & (1 << IRQ_REC_DONE),
                  f"{where}: DMA_IRQ_STATUS {status:#x} with DMA_IRQ_RAW {raw:#x}")
    if read_at is not None:
        value = sample.answer[1] if isinstance(sample.answer, tuple) else None
        when = sample.performed
        want = int(when is not None and when >= rise)
        env.check(value is not None and value & 1 == want,
                  f"{where}: DMA_IRQ_RAW read in cycle {when} returned {value}, REC_DONE "
                  f"{want} expected")
        result["read"] = (when, value)
    return result


async def hand_back(env, software):
    """Take the returned descriptors and give them to the DMA again."""
    landed = await software.poll()
    await software.give(len(landed))
    return landed


@cocotb.test(timeout_time=240, timeout_unit="ms")
async def test_irq_clear_event_cycle(dut):
    seed = SEED_IRQ_CLEAR
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0, limit_cycles=400000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    env.memory.latency(0, IRQ_LATENCY)
    rec = env.add_ring(RING_REC, REC_RING_BASE, IRQ_RING_SIZE, rec_buffers(IRQ_RING_SIZE),
                       handback=False)
    beats = StatusBeats(env)
    await program_ring(env, rec, IRQ_RING_SIZE - 1, 1 << IRQ_REC_DONE)
    await env.enable(mc_source(env, scene, seed))

    # the rise of o_irq against the status beat
    first = await irq_trial(env, rec, beats, 0)
    if first["rise"] is None:
        env.finish()
    delay = first["rise"] - first["beat"]
    env.log.info("REC_DONE: status beat in cycle %d, write-back answered in cycle %s, "
                 "o_irq from cycle %d", first["beat"], first["response"], first["rise"])
    await hand_back(env, rec)

    # one column per W1C cycle, from four before the rise to two after it
    reached = {}
    for offset in IRQ_OFFSETS:
        read_at = {IRQ_OFFSETS[0]: 0, IRQ_OFFSETS[-1]: -1}.get(offset)
        result = await irq_trial(env, rec, beats, delay, offset, read_at)
        if result.get("performed") is not None and result["rise"] is not None:
            reached[result["performed"] - result["rise"]] = result["kept"]
        await hand_back(env, rec)
    env.log.info("REC_DONE kept after a W1C at each cycle from the rise of o_irq: %s",
                 dict(sorted(reached.items())))
    env.check(set(reached) == set(IRQ_OFFSETS),
              f"W1C cycles reached {sorted(reached)}, {list(IRQ_OFFSETS)} wanted")

    # a halted ring, so several events are set and RESTART can act
    where = "record data error"
    injection = env.memory.inject(ERR_DATA, RING_REC, RESP_SLVERR)
    await wait_for(env, lambda: injection.hits, 4 * CYCLES_COLUMN, where)
    status = await wait_halted(env, 0, where)
    if status is None:
        env.finish()
    check_error_fields(env, status, 0, ERR_DATA, RESP_SLVERR, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    events = (1 << IRQ_REC_ERR) | (1 << IRQ_REC_DROP)
    env.check(raw & events == events, f"{where}: DMA_IRQ_RAW {raw:#x}")

    # W1C of DMA_IRQ_RAW, whose bits all sit in byte 0
    for strobe in (0x0, 0xE):
        await env.write(REG_DMA_IRQ_RAW, 0xFFFFFFFF, strobe=strobe)
        after = await env.read(REG_DMA_IRQ_RAW)
        env.check(after == raw, f"DMA_IRQ_RAW {raw:#x} written with ones under strobe "
                  f"{strobe:#x} reads {after:#x}, nothing cleared expected")
    await env.write(REG_DMA_IRQ_RAW, 1 << IRQ_REC_ERR, strobe=0x1)
    after = await env.read(REG_DMA_IRQ_RAW)
    env.check(after == raw & ~(1 << IRQ_REC_ERR), f"DMA_IRQ_RAW {raw:#x} after a W1C of "
              f"REC_ERR under strobe 0x1 reads {after:#x}")

    # REC_RESTART is bit 8, in byte 1
    await rec.poll()
    rec.arm(rec.head)
    await wait_dma_idle(env)
    await env.write(REG_DMA_CTRL, env.dma_run | 1 << CTRL_REC_RESTART, strobe=0x1)
    status = await env.read(REG_DMA_STATUS)
    ctrl = await env.read(REG_DMA_CTRL)
    env.check(status >> STATUS_HALTED & 1 and status >> STATUS_ERR_SRC & 7 == ERR_DATA,
              f"REC_RESTART under strobe 0x1: DMA_STATUS {status:#x}, still halted "
              f"expected")
    env.check(ctrl == env.dma_run, f"REC_RESTART under strobe 0x1: DMA_CTRL {ctrl:#x}")
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RESTART, strobe=0x2)
    status = await env.read(REG_DMA_STATUS)
    ctrl = await env.read(REG_DMA_CTRL)
    env.check(status & STATUS_ERR_BITS == 0, f"REC_RESTART under strobe 0x2: DMA_STATUS "
              f"{status:#x}, halt and error fields cleared expected")
    env.check(ctrl == env.dma_run, f"REC_RESTART under strobe 0x2: DMA_CTRL {ctrl:#x}, "
              f"REC_RUN kept expected")

    # the ring runs on from HEAD
    before = landed_count(rec)
    head = rec.head
    landed = []
    start_cycle = env.now()
    while not landed and env.now() - start_cycle < 4 * CYCLES_COLUMN:
        await env.clocks(256)
        landed = await hand_back(env, rec)
    env.check(landed and landed[0].index == head, f"after the restart: descriptors "
              f"{[d.index for d in landed]} returned, HEAD was {head}")
    env.check(landed_count(rec) > before, "no column landed after the restart")
    rec.handback = True
    env.polling = True
    cocotb.start_soon(env._poll_rings())
    await finish_race(env)


# -----------------------------------------------------------------------------
# BASE and SIZE written with RUN 0 while the ring is busy
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ring_geometry_busy(dut):
    seed = SEED_BUSY_RING
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0, limit_cycles=200000)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    old = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    await env.start_dma()
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: old.landed, 5 * CYCLES_COLUMN, "first column")

    # REC_RUN cleared with a column's data on the bus and its responses held
    env.polling_paused = True
    old.handback = False
    responses = env.memory.ram.write_if.b_channel
    responses.pause = True
    mark = len(env.memory.aw_log)
    await wait_for(env, lambda: any(entry[1] == RING_REC and entry[4] == ERR_DATA
                                    for entry in env.memory.aw_log[mark:]),
                   3 * CYCLES_COLUMN, "record data burst", step=1)
    burst = next(entry for entry in env.memory.aw_log[mark:]
                 if entry[1] == RING_REC and entry[4] == ERR_DATA)
    index = buffer_index(old, burst[2])
    await env.write(REG_DMA_CTRL, 0)
    await old.poll()
    regs = (REG_REC_BASE, REG_REC_SIZE, REG_REC_HEAD, REG_REC_TAIL)
    before = [await env.read(address) for address in regs]
    status = await env.read(REG_DMA_STATUS)
    where = f"column on descriptor {index} in progress, REC_RUN 0"
    env.check(status & 1, f"{where}: REC_BUSY clear (DMA_STATUS {status:#x}) with the "
              f"responses held")
    env.check(before[2] or before[3], f"{where}: HEAD and TAIL both 0 before the writes, "
              "so their reset to 0 would not show")

    # ignored, answered with OKAY
    resps = [await write_resp(env, REG_REC_BASE, NEW_RING_BASE),
             await write_resp(env, REG_REC_SIZE, BUSY_RING_SIZE)]
    after = [await env.read(address) for address in regs]
    status = await env.read(REG_DMA_STATUS)
    env.check(resps == [RESP_OKAY, RESP_OKAY], f"{where}: BASE and SIZE answered {resps}")
    env.check(after == before, f"{where}: REC BASE, SIZE, HEAD, TAIL "
              f"{[hex(v) for v in before]} before the writes, {[hex(v) for v in after]} "
              f"after, unchanged expected")
    env.check(status & 1, f"{where}: REC_BUSY cleared during the writes (DMA_STATUS "
              f"{status:#x})")

    # the column is finished and written back once the responses flow
    responses.pause = False
    if not await ring_idle(env, 0, HANG_CYCLES, where):
        env.finish()
    await old.poll()
    env.check(any(d.index == index for d in old.landed),
              f"{where}: descriptor {index} not returned after the responses flowed, "
              f"returned {[d.index for d in old.landed][-3:]}")
    head = await env.read(REG_REC_HEAD)
    env.check(head == (index + 1) % old.size, f"{where}: REC_HEAD {head} after the "
              f"write-back, {(index + 1) % old.size} expected")

    # with the ring idle the same writes are performed, HEAD and TAIL go to 0
    resps = [await write_resp(env, REG_REC_BASE, NEW_RING_BASE),
             await write_resp(env, REG_REC_SIZE, BUSY_RING_SIZE)]
    values = [await env.read(address) for address in regs]
    env.check(resps == [RESP_OKAY, RESP_OKAY] and
              values == [NEW_RING_BASE, BUSY_RING_SIZE, 0, 0],
              f"ring idle: BASE and SIZE answered {resps}, REC BASE, SIZE, HEAD, TAIL "
              f"{[hex(v) for v in values]}, {[hex(NEW_RING_BASE), BUSY_RING_SIZE, 0, 0]} "
              f"expected")

    # columns land in the moved ring only
    mark = len(env.memory.ar_log), len(env.memory.aw_log)
    new = env.add_ring(RING_REC, NEW_RING_BASE, BUSY_RING_SIZE,
                       new_rec_buffers(BUSY_RING_SIZE))
    await new.program(BUSY_RING_SIZE - 1)
    env.polling_paused = False
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RUN)
    await wait_for(env, lambda: len(new.landed) >= 2, 4 * CYCLES_COLUMN,
                   "two columns in the moved ring")
    stray = [(hex(a[2]), a[3]) for a in env.memory.ar_log[mark[0]:]
             if a[1] == RING_REC and a[2] < NEW_RING_BASE]
    stray += [(hex(a[2]), a[3]) for a in env.memory.aw_log[mark[1]:]
              if a[1] == RING_REC and a[2] < NEW_RING_BASE]
    env.check(not stray, f"transfers below the moved ring {stray[:6]}")
    env.check(new.landed[0].index == 0, f"first descriptor of the moved ring used is "
              f"{new.landed[0].index}, 0 expected")
    env.check(all(untouched(env, old, n) for n in range(old.size)),
              "an old descriptor or buffer was written after the move")
    await finish_race(env)


# -----------------------------------------------------------------------------
# Outputs in the first reset cycle with requests and responses pending
# -----------------------------------------------------------------------------

def reset_requests(kind, start, reset_at):
    """Requests that leave one response waiting and the channel's next two held.

    kind "read" keeps a read response waiting, a read held and a third read
    offered, and offers a write from the first reset cycle. kind "write"
    does the same the other way round. The request that outlives the reset
    reads EXP_MASK and writes it with 5.
    """
    if kind == "read":
        pending = [pin_read(start, REG_ID), pin_read(start, REG_DITHER),
                   pin_read(start, REG_EXP_MASK)]
        fresh = [pin_write(reset_at, REG_EXP_MASK, 0x5)]
    else:
        pending = [pin_write(start, REG_EXP_MASK, 0xA), pin_write(start, REG_EXP_MASK, 0x3),
                   pin_write(start, REG_EXP_MASK, 0x5)]
        fresh = [pin_read(reset_at, REG_EXP_MASK)]
    return pending, fresh


async def hold_manager(env, kind, limit_cycles):
    """Hold the record ring's write or read address at the pins; False if it never comes."""
    dut = env.dut
    ram = env.memory.ram
    if kind == "write":
        channels = (ram.write_if.aw_channel, ram.write_if.w_channel)
        held = (dut.mst_awvalid, dut.mst_wvalid)
    else:
        channels = (ram.read_if.ar_channel,)
        held = (dut.mst_arvalid,)
    for channel in channels:
        channel.pause = True
    start_cycle = env.now()
    while env.now() - start_cycle < limit_cycles:
        await env.clocks(4)
        if all(signal.value for signal in held):
            return True
    return False


def release_manager(env):
    ram = env.memory.ram
    for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.read_if.ar_channel):
        channel.pause = False


async def reset_episode(env, kind):
    """One pin-level reset with AXI4-Lite requests held and a response waiting."""
    dut = env.dut
    held = "write" if kind == "read" else "read"
    rec = env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8), handback=False)
    await program_ring(env, rec, 7, 0x77)
    await env.enable(mc_source(env, scenes.quiet_scene(env.num_ch), SEED_RESET_PIN))
    await env.write(REG_EXP_MASK, 0xC)
    where = f"reset with a {kind} response waiting and the manager's {held} held"
    if not await hold_manager(env, held, 6 * CYCLES_COLUMN):
        release_manager(env)
        raise AssertionError(f"{where}: the record ring never presented a {held}")

    start = env.now() + 2
    reset_at = start + 8
    pending, fresh = reset_requests(kind, start, reset_at)

    def on_cycle(cycle):
        # the request is deposited one cycle ahead, because rst_n is a flop
        if cycle == reset_at - 1:
            dut.reset_request.value = 1
        elif cycle == reset_at + RESET_HOLD - 1:
            dut.reset_request.value = 0

    last = reset_at + RESET_HOLD + QUIET_AFTER
    rows = await drive_pins(env, pending + fresh, last,
                            rready=lambda cycle: kind != "read" or cycle >= reset_at,
                            bready=lambda cycle: kind != "write" or cycle >= reset_at,
                            on_cycle=on_cycle)
    release_manager(env)
    by_cycle = {row["cycle"]: row for row in rows}
    low = [row["cycle"] for row in rows if not row["rst_n"]]
    env.check(low == list(range(reset_at, reset_at + RESET_HOLD)),
              f"{where}: rst_n low in cycles {low}, {reset_at} to "
              f"{reset_at + RESET_HOLD - 1} wanted")
    if not low:
        return

    # the cycle before the reset holds what the first reset cycle must drop
    before = by_cycle[reset_at - 1]
    wanted = {"dut_rvalid": 1, "dut_arready": 0, "dut_awready": 1, "dut_wready": 1,
              "mst_awvalid": 1, "mst_wvalid": 1} if kind == "read" else \
        {"dut_bvalid": 1, "dut_awready": 0, "dut_wready": 0, "dut_arready": 1,
         "mst_arvalid": 1}
    wanted.update(mst_bready=1, mst_rready=1)
    shown = {name: before[name] for name in wanted}
    env.check(shown == wanted, f"{where}: cycle {reset_at - 1} before the reset shows "
              f"{shown}, the case needs {wanted}")

    # every output of section 9.2 low in every reset cycle, the first included
    names = ["dut_" + name for name in RESET_LOW] + ["mst_" + name for name in MANAGER_OUTPUTS]
    env.log.info("%s: outputs high before the reset %s, in its first cycle %s", where,
                 [name for name in names if before[name]],
                 [name for name in names if by_cycle[reset_at][name]])
    for cycle in low:
        high = [name for name in names if by_cycle[cycle][name]]
        env.check(not high, f"{where}: {high} high in reset cycle {cycle - reset_at}")

    # after the reset: the slave from an empty state, the manager quiet
    first = reset_at + RESET_HOLD
    image = RegisterImage({REG_EXP_MASK: (1 << env.num_ch) - 1},
                          {REG_ID: ID_VALUE, REG_DITHER: 0x00010000, REG_EXP_MASK: 0})
    model = SlaveModel(image)
    for index, cycle in enumerate(range(first, last + 1)):
        row = by_cycle[cycle]
        want = model.outputs()
        differ = [name for name in want if row["dut_" + name] != want[name]]
        env.check(not differ, f"{where}: cycle {index} after the reset shows "
                  f"{ {name: row['dut_' + name] for name in differ} }, expected "
                  f"{ {name: want[name] for name in differ} }")
        inputs = {name: row[name] for name in ("arvalid", "araddr", "awvalid", "awaddr",
                                               "wvalid", "wdata", "wstrb", "rready",
                                               "bready")}
        inputs.update(arready=row["dut_arready"], awready=row["dut_awready"],
                      wready=row["dut_wready"])
        model.step(index, inputs)
        ready = int(index >= 1)
        env.check(row["mst_bready"] == ready and row["mst_rready"] == ready,
                  f"{where}: bready {row['mst_bready']} and rready {row['mst_rready']} in "
                  f"cycle {index} after the reset, {ready} expected")
        busy = [name for name in ("mst_awvalid", "mst_wvalid", "mst_arvalid") if row[name]]
        env.check(not busy, f"{where}: {busy} high in cycle {index} after the reset with "
                  f"both rings stopped")
    env.check([p for p in model.performed] == [(1, "read", REG_EXP_MASK),
                                               (2, "write", REG_EXP_MASK)],
              f"{where}: model performed {model.performed} after the reset")
    abandoned = [r for r in pending + fresh if r.answer == "reset"]
    env.check(len(abandoned) == 2, f"{where}: {len(abandoned)} requests abandoned by the "
              f"reset, 2 expected")
    survivors = [r for r in pending + fresh if isinstance(r.answer, tuple)]
    env.check(len(survivors) == 2, f"{where}: {len(survivors)} requests answered after "
              f"the reset, 2 expected")
    for request in survivors:
        env.check(request.rise >= first, f"{where}: a {request.kind} answered in cycle "
                  f"{request.rise}, before the reset ended")
    value = await env.read(REG_EXP_MASK)
    env.check(value == 0x5, f"{where}: EXP_MASK {value:#x} after the reset, 0x5 expected")
    for address in (REG_DMA_CTRL, REG_DMA_STATUS, REG_REC_HEAD, REG_REC_TAIL, REG_REC_BASE):
        value = await env.read(address)
        env.check(value == 0, f"{where}: {address:#05x} reads {value:#x} after the reset")


def fresh_scoreboard(env):
    """Scoreboard and logs started again, because sequence numbers restart at reset."""
    errors = env.sb.errors
    env.sb = Scoreboard(env)
    env.sb.errors = errors
    env.errors = errors
    env.frames = []
    env.sequence_seen = []
    env.exports = {}
    env.export_order = []
    env.rings = {}


@cocotb.test(timeout_time=240, timeout_unit="ms")
async def test_reset_first_cycle(dut):
    env = await start(dut, SEED_RESET_PIN, regs=race_regs(), backpressure=0.0,
                      limit_cycles=300000)
    await reset_episode(env, "read")
    fresh_scoreboard(env)
    await env.clocks(256 * env.num_ch + 16)
    env.sample()
    await env.wait_idle(4000)
    await env.configure(race_regs())
    await reset_episode(env, "write")
    fresh_scoreboard(env)
    await env.finish_host()


# =============================================================================
# 12 Resets of one cycle
# =============================================================================

SEED_RESET_SHORT  = 224
RESET_READ_DELAY  = 24           # read latency of the memory, so a descriptor read stays open
RESET_CASES       = (("trigger", 1), ("burst", 1), ("descriptor", 1), ("trigger", None),
                     ("burst", None), ("descriptor", None))     # None draws 1 to 3 cycles


async def short_reset_run(env, regs, scene, seed):
    """Rings programmed from descriptor 0, DMA started and the sequencer enabled."""
    env.add_ring(RING_REC, REC_RING_BASE, 8, rec_buffers(8))
    env.add_ring(RING_EXP, EXP_RING_BASE, 4, exp_buffers(4))
    await env.configure(regs)
    await env.write(REG_DITHER, (LFSR_SEED << 16) | 1)
    await env.start_dma(mask=(1 << env.num_ch) - 1)
    await env.enable(mc_source(env, scene, seed))


async def reset_in_case(env, rng, case, length, where):
    """One reset of length cycles at the moment the case names, the probe armed for the
    first cycle after it. Returns the first reset cycle."""
    from bk_top_tests import idle_counted, reset_after_trigger, reset_pulse
    dut = env.dut

    held = []

    def arm():
        held.append(int(dut.lat_pending.value))
        dut.probe_araddr.value = REG_ID
        dut.probe_awaddr.value = REG_EXP_MASK
        dut.probe_wdata.value = 0x5
        dut.probe_arm.value = 1

    if case == "trigger":
        return await reset_after_trigger(env, rng, length, where, before=arm)

    # The memory answers a descriptor read RESET_READ_DELAY cycles after its
    # address, so a reset two cycles after the address falls inside the read.
    await idle_counted(env, where)
    reads = len(env.memory.ar_log)
    if case == "burst":
        await wait_for(env, lambda: env.memory.w_in_burst >= 2, 3 * CYCLES_COLUMN,
                       f"{where}: write burst in flight", step=1)
    else:
        await wait_for(env, lambda: len(env.memory.ar_log) > reads and
                       env.memory.ar_log[-1][0] >= env.now() - 1,
                       3 * CYCLES_COLUMN, f"{where}: descriptor read in flight", step=1)
    beat = env.memory.w_in_burst
    first = await reset_pulse(env, length, before=arm)
    env.log.info("%s: reset of %d cycles from cycle %d, write beat %d of its burst, last read "
                 "address in cycle %s, %d beats or responses in the delay line before it", where,
                 length, first, beat, env.memory.ar_log[-1][0] if env.memory.ar_log else None,
                 held[0])
    if case == "descriptor":
        env.check(env.memory.ar_log[-1][0] >= first - RESET_READ_DELAY + 2,
                  f"{where}: the reset from cycle {first} is not inside the read whose address "
                  f"came in cycle {env.memory.ar_log[-1][0]}")
    return first


async def check_after_short_reset(env, where):
    """The probe's accesses of the first cycle after the reset, and the DMA registers."""
    dut = env.dut
    await env.clocks(8)
    env.check(int(dut.probe_ar_first_r.value) == 1 and int(dut.probe_aw_first_r.value) == 1
              and int(dut.probe_w_first_r.value) == 1,
              f"{where}: read or write not taken in the first cycle after reset")
    env.check(int(dut.probe_r_done_r.value) == 1 and
              int(dut.probe_rdata_r.value) == ID_VALUE and
              int(dut.probe_rresp_r.value) == RESP_OKAY,
              f"{where}: first-cycle read of ID returned {int(dut.probe_rdata_r.value):#x}")
    env.check(int(dut.probe_b_done_r.value) == 1 and int(dut.probe_bresp_r.value) == 0,
              f"{where}: first-cycle write not answered with OKAY")
    dut.probe_arm.value = 0
    await env.clocks(2)
    mask = await env.read(REG_EXP_MASK)
    env.check(mask == 0x5, f"{where}: EXP_MASK {mask:#x} after the first-cycle write")
    for address in (REG_DMA_CTRL, REG_DMA_STATUS, REG_DMA_IRQ_RAW, REG_REC_HEAD,
                    REG_REC_TAIL, REG_EXP_HEAD, REG_EXP_TAIL, REG_REC_DESCS, REG_EXP_DESCS):
        value = await env.read(address)
        env.check(value == 0, f"{where}: {address:#05x} reads {value:#x} after reset")


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_reset_short(dut):
    """Resets of one to three cycles between triggers, in DMA bursts and in descriptor reads."""
    shots = pass_min(int(os.environ.get("BK_NUM_CH", "8")))
    regs = base_regs(shots=shots, columns=3)
    env = await start(dut, SEED_RESET_SHORT, regs=regs, backpressure=0.5,
                      limit_cycles=600000)
    rng = np.random.default_rng(SEED_RESET_SHORT)
    scene = scenes.quiet_scene(env.num_ch)
    env.memory.latency(RESET_READ_DELAY, 0)
    resets = []
    await short_reset_run(env, regs, scene, SEED_RESET_SHORT)
    for episode, (case, length) in enumerate(RESET_CASES):
        length = length or int(rng.integers(1, 4))
        where = f"reset {episode} ({case})"
        first = await reset_in_case(env, rng, case, length, where)
        await check_after_short_reset(env, where)
        resets.append((case, length, first))

        # a fresh scoreboard, because sequence numbers restart at reset
        fresh_scoreboard(env)
        await short_reset_run(env, regs, scene, SEED_RESET_SHORT + 100 * (episode + 1))

    await env.run_columns(2, 12000 + 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100 + 2 * RESET_READ_DELAY)
    for software in env.rings.values():
        await software.poll()
    env.log.info("resets (case, cycles, first cycle): %s", resets)
    env.check(len(env.frames) >= 2, f"{len(env.frames)} columns landed after the last reset")
    env.check_exports()
    await env.finish_host()
