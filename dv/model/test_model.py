# =============================================================================
# test_model.py : self-tests of the reference model
# =============================================================================

import math
import random
import sys
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import bk_model as bk
from bk_model import config, cordic, float_model, peak, pileup
from bk_model.ingress import REGION_GATE, REGION_SPAN, Entry


def lane(ctx, times, ch=0, prev=None):
    """Lane result for timestamps arriving eight cycles apart."""
    return bk.ingress_shot(ctx, ch, [(8 * n, ts) for n, ts in enumerate(times)], prev)


def flat_pileup(lambdas, live=100, nodata=()):
    """PileupOut with given range-bin lambdas starting at range bin 0."""
    values = np.zeros(config.COARSE_BINS, dtype=np.int64)
    values[64:64 + len(lambdas)] = lambdas
    missing = np.zeros(config.COARSE_BINS, dtype=bool)
    for r in nodata:
        missing[64 + r] = True
    lives = np.full(config.COARSE_BINS, live, dtype=np.int64)
    return pileup.PileupOut(values, lives, missing, np.zeros(config.COARSE_BINS, bool), lives)


# =============================================================================
# Context
# =============================================================================

def test_reset_context():
    ctx = bk.Context.reset()
    assert (ctx.shots_coarse, ctx.g, ctx.quantum, ctx.hist_start, ctx.dead_time) == (128, 4, 1, 512, 512)

    # hist_start never below the dead time
    low = bk.Context.from_registers({bk.config.REG_TIMING: (512 << 16) | 100})
    assert low.hist_start == 512
    short = bk.Context.from_registers({bk.config.REG_TIMING: (64 << 16) | 100})
    assert short.hist_start == 100
    assert (ctx.ref_start, ctx.ref_min, ctx.ref_enable) == (768, 4, True)
    assert (ctx.pre_len_log2, ctx.guard, ctx.live_floor, ctx.k, ctx.radius) == (6, 0, 8, 0x50, 2)
    assert ctx.pool == 48
    assert bk.Context.reset(num_ch=8).pool == 96
    assert ctx.chan[31].gate_end == 703 and ctx.chan[31].enable


def test_canceller_and_template_registers():
    ctx = bk.Context.reset()
    assert ctx.tmpl_coarse == config.TMPL_COARSE_RESET and ctx.tmpl_zoom == config.TMPL_ZOOM_RESET
    assert (ctx.xt_range, ctx.xt_adapt, ctx.xt_hold, ctx.xt_dt_gain) == (32, True, 4, 0x08)
    assert (ctx.xt_mu, ctx.xt_eps, ctx.xt_align) == (0x2000, 0x0100, 32)
    taps = [(-1) ** n * (1000 * n) for n in range(16)]
    regs = {config.REG_XT_CTRL: (0xFF << 24) | (0xF << 16) | 63, config.REG_XT_STEP: 0,
            config.REG_XT_ALIGN: 0xFF}
    regs.update({config.reg_tmpl(config.REG_TMPL_COARSE, n): word
                 for n, word in enumerate(config.tmpl_words(taps))})
    ctx = bk.Context.from_registers(regs)
    assert list(ctx.tmpl_coarse) == taps
    assert (ctx.xt_range, ctx.xt_adapt, ctx.xt_hold, ctx.xt_dt_gain) == (32, False, 15, 0xFF)
    assert (ctx.xt_mu, ctx.xt_eps, ctx.xt_align, ctx.xt_bins) == (1, 1, 63, 32)
    assert bk.Context.from_registers({config.REG_XT_CTRL: 5}).xt_bins == 5

    # step clamped to 1..0xFFF0
    for written, used in ((0, 1), (1, 1), (0xFFEF, 0xFFEF), (0xFFF0, 0xFFF0), (0xFFF1, 0xFFF0),
                          (0xFFFF, 0xFFF0)):
        assert bk.Context.from_registers({config.REG_XT_STEP: written}).xt_mu == used


def test_register_clamps():
    regs = {config.REG_SHOTS: 0, config.REG_COLUMNS: 0x7F, config.REG_ADMIT: 0x007,
            config.REG_TIMING: (1023 << 16) | 1023, config.REG_AMBIENT: (63 << 8) | 7,
            config.REG_PEAK: 0, bk.reg_gate(3): (1000 << 16) | 900, bk.reg_skew(3): 0x7FF,
            config.REG_CHAN_EN: 0xFFFFFFF7}
    ctx = bk.Context.from_registers(regs)
    assert (ctx.shots_coarse, ctx.shots_zoom, ctx.columns) == (1, 1, 64)
    assert (ctx.g, ctx.quantum, ctx.hist_start, ctx.dead_time) == (4, 1, 1023, 512)
    assert (ctx.pre_len_log2, ctx.guard, ctx.radius) == (6, 0, 1)
    assert (ctx.chan[3].gate_start, ctx.chan[3].gate_end, ctx.chan[3].skew) == (703, 703, 0x3FF)
    assert not ctx.chan[3].enable and ctx.chan[2].enable
    ctx = bk.Context.from_registers({config.REG_AMBIENT: (60 << 8) | 4, config.REG_COLUMNS: 0})
    assert (ctx.pre_len, ctx.guard, ctx.columns) == (16, 48, 1)


@pytest.mark.parametrize("num_ch, work, least", [(32, 18773, 84), (8, 6293, 29)])
def test_pass_min(num_ch, work, least):
    assert config.dsp_work(num_ch) == work and config.pass_min(num_ch) == least
    assert 224 * least >= work > 224 * (least - 1)
    assert bk.Context.reset(num_ch=num_ch).legal

    def shots(coarse, zoom):
        return {config.REG_SHOTS: (zoom << 16) | coarse}

    # each pass on its own, after the clamp of 0 to 1
    assert config.commit_accepted(shots(least, least), num_ch)
    assert config.commit_accepted(shots(4095, least), num_ch)
    assert not config.commit_accepted(shots(least - 1, least), num_ch)
    assert not config.commit_accepted(shots(least, least - 1), num_ch)
    assert not config.commit_accepted(shots(0, 4095), num_ch)
    assert not config.commit_accepted(shots(4095, 0), num_ch)

    # a legal set at 8 channels can be refused at 32
    assert config.commit_accepted(shots(29, 29), 8) and not config.commit_accepted(shots(29, 29), 32)


def test_column_addresses():
    """0 after an enable, then up by one below the bound context's column count."""
    assert bk.next_address(None, 5) == 0
    assert [bk.next_address(previous, 3) for previous in range(3)] == [1, 2, 0]
    assert bk.next_address(0, 1) == 0

    # a commit that shrinks the count below the next address wraps at once
    assert bk.next_address(4, 3) == 0 and bk.next_address(1, 3) == 2
    assert bk.next_address(63, 64) == 0 and bk.next_address(62, 64) == 63


@pytest.mark.parametrize("num_ch", [32, 8])
def test_boundary_may_hold(num_ch):
    """No held boundary with 32 lanes and every pass at PASS_MIN or above."""
    least = config.pass_min(num_ch)
    assert not bk.boundary_may_hold([], num_ch)
    assert not bk.boundary_may_hold([least], num_ch)
    assert not bk.boundary_may_hold([least, 4095], num_ch)
    assert bk.boundary_may_hold([least - 1, 4095], num_ch)
    assert bk.boundary_may_hold([least, least], num_ch, mac_lanes=16)


# =============================================================================
# Ingress
# =============================================================================

def test_bin_formula():
    ctx = bk.Context.reset().copy(hist_start=256)
    assert [bk.coarse_bin(ctx, 0, ts) for ts in (255, 256, 271, 272, 12543, 12544)] == \
        [None, 0, 0, 1, 767, None]
    ctx.chan[1].skew = 10
    assert bk.coarse_bin(ctx, 1, 266) == 0 and bk.coarse_bin(ctx, 1, 265) is None
    assert lane(ctx, [266, 300, 12553, 12554], ch=1).offered == [0, 2, 767]


def test_gate():
    ctx = bk.Context.reset().copy(hist_start=256)
    ctx.chan[0].gate_start, ctx.chan[0].gate_end = 10, 20
    times = [256 + 16 * b for b in (63, 64, 73, 74, 84, 85, 700)]
    assert lane(ctx, times).offered == [63, 74, 84]
    ctx.chan[0].gate_start, ctx.chan[0].gate_end = 20, 10
    assert lane(ctx, times).offered == [63]
    assert ctx.gate_region(0) is None


@pytest.mark.parametrize("t_last, slot", [
    (256 - 512, None), (256 - 511, 0), (256 - 496, 0), (256 - 495, 1),
    (0, 15), (255, 31)])
def test_span_entry_boundaries(t_last, slot):
    ctx = bk.Context.reset().copy(hist_start=256)
    ctx.chan[0].skew = 600
    result = lane(ctx, [t_last + 600, 400 + 600])
    expect = [] if slot is None else [Entry(REGION_SPAN, 0, slot)]
    assert result.entries == expect
    assert result.offered == [(400 - 256) >> 4]


def test_entry_at_shot_end_and_dead_time_zero():
    ctx = bk.Context.reset().copy(hist_start=256)
    assert lane(ctx, [100]).entries == [Entry(REGION_SPAN, 0, (100 + 512 - 256 + 15) // 16 - 1)]
    assert lane(ctx.copy(dead_time=0), [255]).entries == []
    assert lane(ctx, []).entries == []


def test_gate_entry():
    ctx = bk.Context.reset().copy(hist_start=256)
    ctx.chan[0].gate_start = 5
    region = 256 + 16 * 69
    result = lane(ctx, [256 + 16 * 66, 256 + 16 * 100])
    assert result.entries == [Entry(REGION_GATE, 69, (1312 + 512 - region + 15) // 16 - 1)]
    assert result.entries[0].slot == 28
    assert result.offered == [100]

    # offered pre-pulse event last before the gate needs no record
    assert lane(ctx, [256 + 16 * 63, 256 + 16 * 100]).entries == []

    # both regions passed by one event
    result = lane(ctx, [200, 256 + 16 * 100])
    assert result.entries == [Entry(REGION_SPAN, 0, 28)]


def test_order_errors():
    ctx = bk.Context.reset().copy(hist_start=256)
    result = lane(ctx, [300, 300, 290, 310])
    assert result.order_errors == 2 and result.offered == [2, 3]

    # a dropped stamp does not move the dead-time tracking
    result = lane(ctx, [100, 50, 400])
    assert result.order_errors == 1
    assert result.entries == [Entry(REGION_SPAN, 0, (100 + 512 - 256 + 15) // 16 - 1)]


def test_port_errors():
    ctx = bk.Context.reset().copy(hist_start=256)
    result = bk.ingress_shot(ctx, 0, [(0, 300), (3, 400), (7, 500), (10, 450)], None)
    assert (result.port_errors, result.order_errors, result.last_arrival) == (1, 1, 7)
    result = bk.ingress_shot(ctx, 0, [(12, 300)], 10)
    assert result.port_errors == 1
    result = bk.ingress_shot(ctx, 0, [], 10)
    assert result.last_arrival == 10


def test_disabled_lane_and_reference():
    ctx = bk.Context.reset().copy(hist_start=256)
    ctx.chan[2].enable = False
    result = bk.ingress_shot(ctx, 2, [(0, 300), (1, 200)], None)
    assert (result.offered, result.order_errors, result.port_errors) == ([], 0, 0)

    result = bk.ref_shot(ctx, [(0, 767), (4, 768), (8, 768), (7, 1791), (20, 1792)])
    assert (result.offered, result.order_errors, result.port_errors) == ([0, 63], 1, 1)
    assert bk.ref_shot(ctx.copy(ref_enable=False), [(0, 800)]).offered == []


# =============================================================================
# Admission
# =============================================================================

def test_predict_all_kept():
    ctx = bk.Context.reset().copy(hist_start=256)
    light = {0: lane(ctx, [300, 400, 500, 600]), 1: lane(ctx, [])}
    outcome = bk.predict_all_kept(ctx, light)
    assert outcome[0].kept == [2, 9, 15, 21] and outcome[0].trunc_bin is None
    heavy = {0: lane(ctx, [300, 400, 500, 600, 700])}
    assert bk.predict_all_kept(ctx, heavy) is None


def test_check_shot_rules():
    ctx = bk.Context.reset().copy(hist_start=256)
    ctx.chan[0].gate_start = 5
    result = lane(ctx, [1000, 1100, 1200, 256 + 16 * 66, 256 + 16 * 80, 256 + 16 * 90])
    assert [e.region for e in result.entries] == [REGION_GATE]
    offered = result.offered
    assert len(offered) == 5

    # truncation after the gate start keeps the gate record
    assert bk.check_shot(result, offered[:4], 4, offered[4], result.entries) == []

    # truncation before the gate start drops it
    assert offered == [46, 52, 59, 80, 90]
    assert bk.check_shot(result, offered[:2], 2, offered[2], []) == []
    assert bk.check_shot(result, offered[:2], 2, offered[2], result.entries) != []

    # guarantee, prefix and truncation bin
    assert bk.check_shot(result, offered[:1], 2, offered[1], result.entries) != []
    assert bk.check_shot(result, offered[1:3], 0, offered[0], []) != []
    assert bk.check_shot(result, offered[:3], 2, offered[4], []) != []
    assert bk.check_shot(result, offered, 2, None, result.entries) == []
    assert bk.check_shot(result, offered, 2, offered[0], result.entries) != []


def test_check_cap_and_pool():
    bins = list(range(20))
    assert bk.check_shot(bins, bins[:16], 4, 16, []) == []
    assert bk.check_shot(bins, bins[:17], 4, 17, []) != []
    assert bk.check_pool([48, 47], 4, 16) == []
    assert bk.check_pool({(0, 5): 49}, 4, 16) != []
    assert bk.check_pool([96], 4, 4) == []


# =============================================================================
# Histograms
# =============================================================================

def test_saturation_and_packing():
    hist = bk.ColumnHist()
    for _ in range(4100):
        hist.add_shot(3, [10, 11], 12, [Entry(REGION_SPAN, 0, 5)])
    assert (hist.events[3, 10], hist.events[3, 11], hist.trunc[3, 12], hist.span[3, 5]) == \
        (4095, 4095, 4095, 4095)
    words = bk.pack_words(hist.event_image(3))
    assert words[5] == 4095 | (4095 << 12) and len(words) == 432
    assert list(bk.unpack_words(words)) == list(hist.event_image(3))
    assert hist.trunc_image(3)[864 + 5] == 4095


# =============================================================================
# Pile-up
# =============================================================================

def test_live_terms():
    ctx = bk.Context.reset().copy(shots_coarse=10, dead_time=48, live_floor=0)
    ctx.chan[0].gate_start = 10
    h = np.zeros(768, dtype=np.int64)
    t = np.zeros(768, dtype=np.int64)
    span = np.zeros(32, dtype=np.int64)
    gate = np.zeros(32, dtype=np.int64)
    h[5], t[3], span[1], gate[4] = 2, 1, 2, 3
    out = pileup.corrected_from_counts(ctx, 0, h, t, span, gate)
    assert list(out.live_raw[:10]) == [8, 8, 10, 10, 9, 9, 7, 7, 9, 9]
    assert list(out.live_raw[73:80]) == [9, 6, 6, 6, 6, 6, 9]
    assert out.nodata[64] and not out.nodata[74]
    assert out.lambda_q[5] == cordic.cordic_ln(9, 7) and out.lambda_q[3] == cordic.cordic_ln(10, 9)
    assert out.lambda_q[4] == 0


def test_suffix_sums_at_slot_31():
    ctx = bk.Context.reset().copy(live_floor=0)
    span = np.zeros(32, dtype=np.int64)
    span[31] = 5
    out = pileup.corrected_from_counts(ctx, 0, np.zeros(768), np.zeros(768), span, np.zeros(32))
    assert list(out.live_raw[30:34]) == [123, 123, 128, 128]


def test_saturated_bins():
    ctx = bk.Context.reset().copy(shots_coarse=3, live_floor=1, dead_time=0)
    h = np.zeros(768, dtype=np.int64)
    t = np.zeros(768, dtype=np.int64)
    h[70], h[71], t[200] = 3, 2, 3
    out = pileup.corrected_from_counts(ctx, 0, h, t, np.zeros(32), np.zeros(32))
    assert out.sat[70] and out.lambda_q[70] == cordic.cordic_ln(3, 1)
    assert not out.sat[71] and out.lambda_q[71] == cordic.cordic_ln(3, 1)
    assert out.sat[200] and not out.sat[201] and out.nodata[201]

    ctx = bk.Context.reset().copy(shots_coarse=4095, dead_time=0)
    h = np.zeros(768, dtype=np.int64)
    h[100] = 4095
    out = pileup.corrected_from_counts(ctx, 0, h, np.zeros(768), np.zeros(32), np.zeros(32))
    assert out.sat[100] and out.lambda_q[100] == cordic.cordic_ln(4095, 1) == 17034


def test_no_data_rules():
    ctx = bk.Context.reset().copy(shots_coarse=10, dead_time=0, live_floor=8)
    ctx.chan[0].gate_start, ctx.chan[0].gate_end = 0, 100
    t = np.zeros(768, dtype=np.int64)
    t[20] = 2
    t[30] = 9
    out = pileup.corrected_from_counts(ctx, 0, np.zeros(768), t, np.zeros(32), np.zeros(32))
    assert not out.nodata[21] and out.nodata[31]
    assert out.nodata[64 + 101] and out.live[64 + 101] == 0
    ctx.live_floor = 0
    out = pileup.corrected_from_counts(ctx, 0, np.zeros(768), t, np.zeros(32), np.zeros(32))
    assert not out.nodata[21] and out.nodata[31] and out.live_raw[31] == -1


def test_ambient_gate():
    assert pileup.ambient_gate(bk.Context.reset()) == (0, 63)
    ctx = bk.Context.reset().copy(pre_len_log2=4, guard=5)
    assert pileup.ambient_gate(ctx) == (43, 58)
    assert pileup.ambient_gate(ctx.copy(guard=60)) == (0, 15)
    out = flat_pileup([])
    out.lambda_q[40:60] = 7
    out.nodata[50] = True
    assert bk.ambient_sum(ctx, out) == 7 * 15


# =============================================================================
# Logarithm
# =============================================================================

def test_cordic_hand_values():
    assert cordic.ATANH[1] == 143997 and cordic.ATANH[4] == 16405 and cordic.ATANH[15] == 8
    for live, remain in ((2, 1), (4095, 1), (4, 1), (3, 2), (1, 1)):
        assert abs(bk.cordic_ln(live, remain) - 2048 * math.log(live / remain)) <= 0.667
    assert bk.cordic_ln(4095, 1) == 17034
    with pytest.raises(ValueError):
        bk.cordic_ln(5, 6)


def test_cordic_bound_and_widths():
    rng = np.random.default_rng(7)
    live = rng.integers(1, 4096, 200000)
    remain = 1 + (rng.random(200000) * live).astype(np.int64)
    edges = np.arange(1, 4096)
    live = np.concatenate((live, edges, edges, [3692]))
    remain = np.concatenate((remain, np.ones_like(edges), np.maximum(1, edges - 1), [2327]))
    value = cordic.cordic_ln_array(live, remain)
    error = float_model.lambda_error_lsb(value, live, live - remain)
    assert error.max() <= float_model.LAMBDA_BOUND_LSB
    assert error.max() > 0.66
    for n in rng.integers(0, len(live), 300):
        trace = []
        assert bk.cordic_ln(int(live[n]), int(remain[n]), trace) == value[n]
        for x, y, z in trace:
            assert 0 <= x < 1 << cordic.X_WIDTH
            assert -(1 << cordic.Y_WIDTH - 1) <= y < 1 << cordic.Y_WIDTH - 1
            assert -(1 << cordic.Z_WIDTH - 1) <= z < 1 << cordic.Z_WIDTH - 1


def test_corrected_against_float():
    ctx = bk.Context.reset().copy(hist_start=256)
    rng = np.random.default_rng(3)
    hist = bk.ColumnHist()
    hist.events[0] = rng.integers(0, 4, 768)
    hist.trunc[0] = rng.integers(0, 2, 768) * (rng.random(768) < 0.05)
    hist.span[0] = rng.integers(0, 3, 32)
    exact = bk.corrected(ctx, 0, hist)
    rate = bk.corrected_float(ctx, 0, hist)
    data = ~exact.nodata
    assert np.array_equal(np.isnan(rate), exact.nodata)
    assert np.abs(exact.lambda_q[data] - rate[data] * 2048).max() <= float_model.LAMBDA_BOUND_LSB
    assert float_model.corrected_error_lsb(ctx, 0, hist, exact.lambda_q) <= float_model.LAMBDA_BOUND_LSB
    amb = bk.ambient_sum(ctx, exact)
    amb_float = np.nansum(rate[0:64]) * 2048
    assert abs(amb - amb_float) <= float_model.ambient_bound_lsb(ctx)


# =============================================================================
# Residual stream
# =============================================================================

SINGLE_TAP = (0,) * 7 + (0x4000,) + (0,) * 8


def filtered(mf, live=100, base=0, nodata=(), sat=(), taps=SINGLE_TAP, double_talk=False):
    """Filtered stream with given F values from range bin 0 on."""
    values = np.zeros(config.RANGE_BINS, dtype=np.int64)
    values[:len(mf)] = mf
    missing = np.zeros(config.RANGE_BINS, dtype=bool)
    missing[list(nodata)] = True
    flags = np.zeros(config.RANGE_BINS, dtype=bool)
    flags[list(sat)] = True
    return peak.Filtered(values, np.full(config.RANGE_BINS, base, np.int64),
                         np.full(config.RANGE_BINS, live, np.int64), missing, flags,
                         peak.template_energy(taps), peak.tap_max(taps), double_talk)


def test_ambient_rounding():
    ctx = bk.Context.reset()
    assert bk.ambient(ctx, 64 * 100 + 31) == 100
    assert bk.ambient(ctx, 64 * 100 + 32) == 101
    assert bk.ambient(ctx.copy(pre_len_log2=0), 77) == 77
    assert bk.ambient(ctx.copy(pre_len_log2=1), 5) == 3


def test_residual_stream():
    ctx = bk.Context.reset().copy(pre_len_log2=0)
    out = flat_pileup([100, 40000 % 32768, 5, 7, 9], nodata=[3])
    out.lambda_q[65] = 32767
    stream = bk.residual(ctx, out, 10, prediction=[20, -40000, -3, 50])
    assert list(stream.resid[:6]) == [70, 32767, -2, 0, -1, -10]
    assert list(stream.base[:6]) == [30, 10, 10, 60, 10, 10]
    assert stream.nodata[3] and not stream.nodata[2]
    assert bk.residual(ctx, out, 70000).base[0] == 65535
    assert bk.sat16(-40000) == -32768 and bk.sat16(np.array([40000]))[0] == 32767
    beat = stream.pair(0)
    assert beat["resid"] == [70, 32767] and not beat["last"] and stream.pair(351)["last"]


# =============================================================================
# Matched filter
# =============================================================================

def test_template_energy_and_tap_max():
    default = bk.Context.reset().tmpl_coarse
    assert peak.template_energy(default) == 24576 and peak.tap_max(default) == 16384
    assert peak.template_energy(SINGLE_TAP) == 16384
    assert peak.tap_max([-32768] + [0] * 15) == 32767
    assert peak.template_energy([-32768] * 16) == 1 << 20
    assert peak.template_energy([1] * 16) == 0 and peak.template_energy([64] * 16) == 4


def test_correlate_against_direct_sum():
    rng = np.random.default_rng(3)
    for trial in range(20):
        e = rng.integers(-32768, 32768, config.RANGE_BINS)
        taps = rng.integers(-32768, 32768, 16)
        result = peak.correlate(e, taps)
        for r in list(range(10)) + list(range(694, 704)) + list(rng.integers(0, 704, 20)):
            total = sum(int(taps[k]) * int(e[r + k - 7]) for k in range(16) if 0 <= r + k - 7 < 704)
            assert result[r] == (total + 8192) >> 14

    # the extreme inputs stay inside 24 bits
    worst = peak.correlate(np.full(704, -32768), [-32768] * 16)
    assert worst.max() == 1 << 20 and worst.max() < 1 << 23
    assert peak.correlate(np.full(704, 32767), [-32768] * 16).min() >= -(1 << 23)


def test_matched_filter_passes_fields():
    ctx = bk.Context.reset().copy(pre_len_log2=0)
    out = flat_pileup([0, 0, 0, 2048, 0], nodata=[1])
    out.sat[64 + 3] = True
    result = bk.matched_filter(ctx, bk.residual(ctx, out, 0, double_talk=True))
    assert list(result.mf[:6]) == [0, 0, 1024, 2048, 1024, 0]
    assert result.energy == 24576 and result.tap_max == 16384 and result.double_talk
    assert result.sat[3] and result.nodata[1] and result.pair(1)["mf"] == [1024, 2048]


# =============================================================================
# Detection
# =============================================================================

def test_threshold_single_tap_against_poisson_form():
    energy, tap = peak.template_energy(SINGLE_TAP), peak.tap_max(SINGLE_TAP)
    rng = random.Random(5)
    checked = 0
    for _ in range(4000):
        k = rng.randrange(256)
        live = rng.randrange(1, 4096)
        base = rng.randrange(0, 4000)
        mf = rng.randrange(-200, 3000)
        excess = mf * live / 2048
        mu = live * base / 2048
        kf = k / 16
        margin = excess - kf * kf / 4
        float_pass = margin > 0 and margin * margin > kf * kf * mu
        distance = abs(margin * margin - kf * kf * mu) if margin > 0 else abs(margin)
        if distance > 1e-6:
            assert peak.passes_threshold(k, mf, base, live, energy, tap) == float_pass
            checked += 1
    assert checked > 3500


def test_threshold_boundary_exact():
    energy, tap = peak.template_energy(SINGLE_TAP), peak.tap_max(SINGLE_TAP)

    # k = 1.0: M = F * L - 512 (2 * 16^2), so b = 0 needs F * L > 512
    assert not peak.passes_threshold(16, 512, 0, 1, energy, tap)
    assert peak.passes_threshold(16, 513, 0, 1, energy, tap)
    assert not peak.passes_threshold(16, 128, 0, 4, energy, tap)
    assert peak.passes_threshold(16, 129, 0, 4, energy, tap)
    # k = 0: any positive F passes, zero does not
    assert peak.passes_threshold(0, 1, 65535, 4095, energy, tap)
    assert not peak.passes_threshold(0, 0, 0, 4095, energy, tap)
    # M^2 = 8 kq^2 b L exactly fails, one more count passes: kq = 16, L = 1,
    # b = 2048: 8 * 256 * 2048 = 2048^2, so M = 2048 fails and 2049 passes
    assert not peak.passes_threshold(16, 2048 + 512, 2048, 1, energy, tap)
    assert peak.passes_threshold(16, 2049 + 512, 2048, 1, energy, tap)


def test_threshold_bypass_above_two_to_31():
    # the largest right side is below 2^73, so the bypass never changes a result
    taps = [-32768] * 16
    energy, tap = peak.template_energy(taps), peak.tap_max(taps)
    assert 255 * 255 * energy * 65535 * 4095 < 1 << 73
    mg = peak.margin(255, tap)
    mf = -(-((1 << 31) + mg) // 4095)
    assert peak.excess(255, mf, 4095, tap) >= 1 << 31
    assert peak.excess(255, mf - 1, 4095, tap) < 1 << 31
    for value in (mf - 1, mf, 1 << 20):
        assert peak.passes_threshold(255, value, 65535, 4095, energy, tap)


def test_passes_array_matches_scalar():
    rng = np.random.default_rng(8)
    for taps in (SINGLE_TAP, bk.Context.reset().tmpl_coarse, [-32768] * 16):
        energy, tap = peak.template_energy(taps), peak.tap_max(taps)
        for k in (0, 16, 0x50, 255):
            mf = rng.integers(-1000, 1 << 20, 3000)
            base = rng.integers(0, 65536, 3000)
            live = rng.integers(0, 4096, 3000)
            # sides equal in integers, so the float path must defer to them
            mf[:2] = [2048 + 512, 2049 + 512]
            base[:2], live[:2] = 2048, 1
            if k == 16 and taps is SINGLE_TAP:
                assert list(peak.passes_array(k, mf[:2], base[:2], live[:2], energy, tap)) == [False, True]
            vector = peak.passes_array(k, mf, base, live, energy, tap)
            scalar = [peak.passes_threshold(k, int(f), int(b), int(l), energy, tap)
                      for f, b, l in zip(mf, base, live)]
            assert list(vector) == scalar


def test_confidence_against_float():
    energy, tap = peak.template_energy(SINGLE_TAP), peak.tap_max(SINGLE_TAP)
    rng = random.Random(11)
    for _ in range(3000):
        k = rng.randrange(256)
        base = rng.randrange(1, 1 << 16)
        live = rng.randrange(1, 4096)
        mf = rng.randrange(1, 1 << 16)
        m = peak.excess(k, mf, live, tap)
        if m <= 0:
            continue
        figure = m * math.sqrt(2048 / (energy * base * live))
        result = peak.confidence(k, mf, base, live, energy, tap)
        if figure >= 255:
            assert result == 255
        elif abs(figure - round(figure)) > 1e-9:
            assert result == math.floor(figure)
    assert peak.confidence(0x50, 1000, 0, 100, energy, tap) == 255


def test_confidence_near_k_at_threshold():
    energy, tap = peak.template_energy(SINGLE_TAP), peak.tap_max(SINGLE_TAP)
    for k in (0x30, 0x50, 0x80):
        for live, base in ((128, 600), (1000, 4000), (4000, 50)):
            mf = 0
            while not peak.passes_threshold(k, mf, base, live, energy, tap):
                mf += 1
            assert peak.confidence(k, mf, base, live, energy, tap) >= k
            if peak.excess(k, mf - 1, live, tap) > 0:
                assert peak.confidence(k, mf - 1, base, live, energy, tap) <= k


def test_nms_ties():
    ctx = bk.Context.reset().copy(radius=2, k=0)

    def bins(values, **kwargs):
        return [echo.bin for echo in bk.detect_filtered(ctx, filtered(values, **kwargs))]

    # plateau keeps its lowest bin
    assert bins([0, 5, 9, 9, 3, 0]) == [2]
    # a larger value just outside the radius does not suppress
    assert bins([9, 0, 0, 7, 0, 0, 9]) == [0, 3, 6]
    # no-data neighbours take no part
    assert bins([0, 20, 8, 0], nodata=[1]) == [2]
    # a no-data bin is never a peak however large
    assert bins([0, 20, 0, 0], nodata=[1]) == []
    # four strongest, ties to the lower bin, reported by bin
    assert bins([5, 0, 0, 8, 0, 0, 5, 0, 0, 9, 0, 0, 5, 0, 0, 5]) == [0, 3, 6, 9]
    # last range bin and radius 1
    ctx = ctx.copy(radius=1)
    assert bins([0] * 702 + [3, 3]) == [702]
    # negative F never passes
    assert bins([-5, -9, -5]) == []


def test_echo_values():
    ctx = bk.Context.reset().copy(k=0x20, shots_coarse=128)
    stream = filtered([0, 0, 3000], live=50, base=300, sat=[2], double_talk=True)
    echo = bk.detect_filtered(ctx, stream)[0]
    m = 3000 * 50 - 2 * 0x20 * 0x20
    assert (echo.bin, echo.mf, echo.range, echo.saturated, echo.double_talk) == \
        (2, 3000, 2 * 256 + 128, True, True)
    assert echo.intensity == (128 * 3000) >> 11 == 187
    assert math.isqrt(m * m * 2048 // (16384 * 300 * 50)) > 255 and echo.confidence == 255
    assert peak.intensity(4095, 1 << 20) == 65535
    stream = filtered([0, 0, 600], live=50, base=300)
    m = 600 * 50 - 2048
    assert bk.detect_filtered(ctx, stream)[0].confidence == math.isqrt(m * m * 2048 // (16384 * 300 * 50))


def test_detection_from_pileup():
    ctx = bk.Context.reset().copy(shots_coarse=128)
    lambdas = np.full(704, 100)
    lambdas[300:303] = [600, 2400, 700]
    out = flat_pileup(lambdas, live=120)
    out.lambda_q[:64] = 100
    amb_sum = bk.ambient_sum(ctx, out)
    stream = bk.residual(ctx, out, amb_sum)
    assert stream.base[0] == 100 and stream.resid[301] == 2300
    echoes = bk.detect(ctx, stream)
    assert [echo.bin for echo in echoes] == [301]
    f = (2300 * 16384 + 500 * 8192 + 600 * 8192 + 8192) >> 14
    assert echoes[0].mf == f and echoes[0].intensity == (128 * f) >> 11


# =============================================================================
# Crosstalk canceller
# =============================================================================

from bk_model import xtalk
from bk_model.glass import GlassScene


def ref_pulse(values, align=32, nodata=()):
    """Reference lambdas with values from bin align on, and no-data flags."""
    lam = np.zeros(64, dtype=np.int64)
    lam[align:align + len(values)] = values
    missing = np.zeros(64, dtype=bool)
    missing[list(nodata)] = True
    return lam, missing


def channel_out(range_values, amb=0, live=128, nodata=()):
    """PileupOut with pre-pulse lambda amb and the given range lambdas, A_sum to go with it."""
    out = flat_pileup(range_values, live=live, nodata=nodata)
    out.lambda_q[:64] = amb
    return out, 64 * amb


def test_regressor_alignment_and_x_max():
    ctx = bk.Context.reset().copy(xt_align=3, xt_range=4)
    lam = np.arange(64) * 10 + 1
    missing = np.zeros(64, dtype=bool)
    missing[5] = True
    regressor = bk.reference_job(ctx, lam, missing)
    assert regressor.at(-15) == 0 and regressor.at(-3) == 1 and regressor.at(-1) == 21
    assert regressor.at(2) == 0 and regressor.at(31) == lam[34] and regressor.at(32) == 0
    assert regressor.x_max == lam[3 + 3]
    assert len(regressor.q) == 4
    near_end = bk.reference_job(ctx.copy(xt_align=60, xt_range=32), lam, missing)
    assert near_end.at(3) == lam[63] and near_end.at(4) == 0 and near_end.x_max == lam[63]
    # R = 0 still looks at x[-15..-1] for x_max
    assert bk.reference_job(ctx.copy(xt_range=0), lam, missing).x_max == lam[2]


def test_step_terms():
    rng = np.random.default_rng(12)
    for trial in range(300):
        ctx = bk.Context.reset().copy(xt_mu=int(rng.integers(1, 65536)),
                                      xt_eps=int(rng.integers(1, 65536)))
        scale = int(rng.choice([0, 1, 40, 2048, 32767]))
        lam = rng.integers(0, scale + 1, 64)
        regressor = bk.reference_job(ctx, lam, np.zeros(64, bool))
        for i in range(32):
            window = regressor.window(i)
            assert regressor.p[i] == sum(x * x for x in window)
            assert regressor.den[i] >= 256 and 0 <= regressor.z[i] <= 37
            assert (regressor.den[i] << regressor.z[i]).bit_length() == 38
            assert 1 << 15 <= regressor.dn[i] < 1 << 16
            assert 0 <= regressor.q[i] < 1 << 17
            nu = (ctx.xt_mu / 2 ** 15) / (ctx.xt_eps / 2 ** 14 + regressor.p[i] / 2 ** 22)
            nu_fixed = regressor.q[i] * 2.0 ** (regressor.z[i] - 31)
            assert abs(nu_fixed - nu) <= nu * 2.0 ** -13 + 2.0 ** (regressor.z[i] - 31)


def test_step_gain_rounding():
    assert xtalk.round_shift(5, 2) == 20
    assert xtalk.round_shift(5, -1) == 3 and xtalk.round_shift(-5, -1) == -2
    assert xtalk.round_shift(-6, -2) == -1 and xtalk.round_shift(6, -2) == 2
    assert xtalk.step_gain(1 << 16, 24, 1) == 32767
    assert xtalk.step_gain(1 << 16, 24, -1) == -32768
    assert xtalk.step_gain(3, 25, 4000) == 24000
    assert xtalk.update([32767, -32768, 0], 32767, [32767, 32767, -1]) == [32767, -2, -1]


def test_single_update_by_hand():
    # x[0] = 1.0, eps = 1, mu = 0.5, d = 0.125: den = 2^22 + 256, z = 15,
    # dn = 32770, q = 32766, g = 16383 and w[0] = 1024 (0.0625 = 0.5 * 0.125)
    ctx = bk.Context.reset().copy(xt_range=1, xt_eps=1, xt_mu=0x4000, xt_dt_gain=0, k=0)
    canceller = bk.Canceller(2)
    canceller.calibrate(1)
    lam, missing = ref_pulse([2048])
    result = canceller.column(ctx, lam, missing, {0: channel_out([256]), 1: channel_out([0])})
    assert (result.regressor.z[0], result.regressor.dn[0], result.regressor.q[0]) == (15, 32770, 32766)
    assert list(canceller.weights[0]) == [1024] + [0] * 15
    assert not canceller.weights[1].any()
    assert result.cal_start and result.cal_done and canceller.calibrated


def test_prediction_and_residual_stream():
    ctx = bk.Context.reset().copy(xt_range=3, xt_dt_gain=0, k=0x50, pre_len_log2=6)
    canceller = bk.Canceller(1)
    canceller.weights[0, :2] = [8192, -16384]
    lam, missing = ref_pulse([2048, 1000, -3, 32767])
    canceller.reference(ctx, lam, missing)
    out, amb_sum = channel_out([1500, 900, 50, 400], amb=10, nodata=[2])
    stream = canceller.coarse(0, out, amb_sum)
    y = [(8192 * 2048 + 8192) >> 14,
         (8192 * 1000 - 16384 * 2048 + 8192) >> 14,
         (8192 * -3 - 16384 * 1000 + 8192) >> 14]
    assert y == [1024, -1548, -1001]
    assert list(stream.resid[:4]) == [1500 - 10 - 1024, 900 - 10 + 1548, 0, 400 - 10]
    assert list(stream.base[:4]) == [10 + 1024, 10, 10, 10]
    assert canceller.batch().adapting == []


def test_prediction_saturates():
    ctx = bk.Context.reset().copy(xt_range=2, xt_dt_gain=0)
    canceller = bk.Canceller(1)
    canceller.weights[0, :] = 32767
    lam, missing = ref_pulse([32767] * 4, align=16)
    canceller.reference(ctx.copy(xt_align=16), lam, missing)
    stream = canceller.coarse(0, *channel_out([0, 0]))
    assert list(stream.resid[:3]) == [-32767, -32767, 0] and stream.base[0] == 32767


def adapt_ctx(**changes):
    values = dict(xt_range=4, xt_dt_gain=0x10, xt_hold=2, k=0x50, xt_mu=0x4000)
    values.update(changes)
    return bk.Context.reset().copy(**values)


def calibrated(ctx, num_ch=2):
    canceller = bk.Canceller(num_ch)
    canceller.calibrate(1)
    lam, missing = ref_pulse([2048, 1024])
    canceller.column(ctx, lam, missing, {ch: channel_out([0] * 4) for ch in range(num_ch)})
    assert canceller.calibrated and not canceller.weights.any()
    return canceller


def test_calibration_command():
    ctx = adapt_ctx()
    lam, missing = ref_pulse([2048, 1024])
    glass = {0: channel_out([600, 300]), 1: channel_out([200, 100])}
    canceller = bk.Canceller(2)

    # uncalibrated: no adaptation, zero prediction
    result = canceller.column(ctx, lam, missing, glass)
    assert result.adapting == [] and not canceller.weights.any()

    # XT_CAL resets to 16
    canceller.calibrate()
    assert canceller.cal_pending == 16

    # latched, skipped by a dropped column, taken by the next one
    canceller.calibrate(0)
    assert canceller.cal_pending == 1
    result = canceller.column(ctx, lam, missing, glass, drop=True)
    assert canceller.cal_pending == 1 and not result.calibrating
    canceller.calibrate(3)
    results = [canceller.column(ctx, lam, missing, glass) for n in range(4)]
    assert [r.calibrating for r in results] == [True, True, True, False]
    assert [r.cal_done for r in results] == [False, False, True, False]
    assert canceller.calibrated and canceller.cal_done_count == 1

    # a new command zeroes the weights at its reference job
    assert canceller.weights.any()
    canceller.calibrate(1)
    result = canceller.reference(ctx, lam, missing)
    assert result.cal_start and not canceller.weights.any()


def test_calibration_skips_no_reference_columns():
    ctx = adapt_ctx()
    lam, missing = ref_pulse([2048, 1024])
    glass = {0: channel_out([600, 300]), 1: channel_out([200, 100])}
    canceller = bk.Canceller(2)
    canceller.calibrate(3)

    # the command is taken by a no-reference column: weights cleared, no count
    canceller.weights[:] = 5
    plan = [True, False, True, True, False, False, False]
    results, weights, busy = [], [], []
    for no_ref in plan:
        results.append(canceller.column(ctx, lam, missing, glass, no_ref=no_ref))
        weights.append(canceller.weights.copy())
        busy.append(canceller.calibrating)
    assert results[0].cal_start and not weights[0].any()
    assert [r.calibrating for r in results] == [False, True, False, False, True, True, False]
    assert [r.cal_done for r in results] == [False] * 5 + [True, False]
    assert busy == [True] * 5 + [False, False]
    assert [r.adapting for r in results] == [[], [0, 1], [], [], [0, 1], [0, 1], [0, 1]]
    assert (weights[2] == weights[1]).all() and (weights[3] == weights[1]).all()
    assert canceller.calibrated and canceller.cal_done_count == 1

    # a no-reference column in calibration is not a calibration column, so
    # its detectors set the hold-over, which the next calibration column clears
    canceller = bk.Canceller(2)
    canceller.calibrate(2)
    canceller.column(ctx, lam, missing, glass)
    target = {0: channel_out([0, 0, 5000, 0]), 1: glass[1]}
    result = canceller.column(ctx, lam, missing, target, no_ref=True)
    assert result.fired[0] == (True, True) and result.adapting == []
    assert canceller.hold == [ctx.xt_hold, 0] and canceller.calibrating
    result = canceller.column(ctx, lam, missing, glass)
    assert result.cal_done and result.adapting == [0, 1] and canceller.hold == [0, 0]


def test_disabled_channel_keeps_weights():
    ctx = adapt_ctx(xt_dt_gain=0)
    off = ctx.copy()
    off.chan[1].enable = False
    lam, missing = ref_pulse([2048, 1024])
    glass = {0: channel_out([600, 300]), 1: channel_out([600, 300])}
    dark = {0: glass[0], 1: channel_out([0, 0])}

    # in calibration a disabled channel adapts like any other
    canceller = bk.Canceller(2)
    canceller.calibrate(2)
    result = canceller.column(off, lam, missing, glass)
    assert result.calibrating and result.adapting == [0, 1]
    canceller.column(ctx, lam, missing, glass)
    assert canceller.calibrated
    learned = canceller.weights.copy()
    assert learned[1].any()

    # Outside calibration its empty histogram leaves the weights alone. The
    # detectors still run on the negative residual, so its hold-over follows
    # them as for any channel.
    for column in range(3):
        result = canceller.column(off, lam, missing, dark)
        assert 1 not in result.adapting and 0 in result.adapting
        assert (canceller.weights[1] == learned[1]).all()
        assert result.residuals[1].resid[0] < 0
    target = {0: glass[0], 1: channel_out([600, 300, 5000, 0])}
    result = canceller.column(off, lam, missing, target)
    assert result.fired[1] == (False, True) and result.adapting == [0]
    assert canceller.hold[1] == off.xt_hold and (canceller.weights[1] == learned[1]).all()
    for column in range(off.xt_hold):
        canceller.column(off, lam, missing, dark)
    assert canceller.hold[1] == 0

    # enabled again it predicts the glass as before and adapts
    result = canceller.column(ctx, lam, missing, glass)
    assert result.adapting == [0, 1] and result.fired[1] == (False, False)

    # adaptation off, the enable alone makes no difference
    canceller.column(ctx.copy(xt_adapt=False), lam, missing, glass)
    assert canceller.weights.any()


def test_float_nlms_follows_calibration():
    # the float64 model takes the same decisions: no update in a no-reference
    # calibration column, and the step as clamped at the commit
    regs = {config.REG_XT_STEP: (0x0100 << 16) | 0xFFFF}
    assert bk.Context.from_registers(regs).xt_mu == config.XT_MU_MAX
    regs[config.REG_XT_STEP] = (0x0100 << 16) | 0x6000
    regs[config.REG_XT_CTRL] = (0x08 << 24) | (4 << 16) | (1 << 8) | 32
    ctx = bk.Context.from_registers(regs)
    rng = np.random.default_rng(24)
    taps = np.array([0.3, 0.1, -0.05])
    canceller, reference = bk.Canceller(1), bk.FloatNLMS(1)
    canceller.calibrate(4)
    calibrating = []
    for column in range(8):
        lam = np.zeros(64, dtype=np.int64)
        lam[24:50] = rng.integers(0, 4000, 26)
        d = [round(2048 * sum(taps[k] * lam[32 + r - k] / 2048 for k in range(3))) for r in range(32)]
        before = reference.weights.copy()
        result = canceller.column(ctx, lam, np.zeros(64, bool), {0: channel_out(d)},
                                  no_ref=column in (1, 2))
        reference.follow(ctx, result)
        calibrating.append(result.calibrating)
        assert (result.adapting == []) == (column in (1, 2)) or column > 5
        assert (reference.weights == before).all() == (result.adapting == [])
        assert np.abs(reference.weights[0] - canceller.weights[0] / 16384).max() < 2e-3
    assert calibrating == [True, False, False, True, True, True, False, False]


def test_step_clamp_keeps_nlms_bound():
    # the effective step mu_eff = q 2^(z - 31) (eps + p) stays below 2 at
    # mu = 0xFFF0 for every denominator, and can pass 2 at 0xFFFF
    worst = {config.XT_MU_MAX: 0.0, 0xFFFF: 0.0}
    rng = np.random.default_rng(25)
    dens = [(1 << 15) << 22 | low for low in (0, 1, (1 << 22) - 1)]
    dens += [int(v) for v in rng.integers(256, 1 << 33, 2000)]
    for den in dens:
        z, dn = xtalk.normalize(den)
        for mu in worst:
            q = (mu << 16) // dn
            worst[mu] = max(worst[mu], q * den * 2.0 ** (z - 53))
    assert worst[config.XT_MU_MAX] < 2.0 < worst[0xFFFF]


def test_freeze_and_hold_over():
    ctx = adapt_ctx()
    canceller = calibrated(ctx)
    lam, missing = ref_pulse([2048, 1024])
    quiet = channel_out([0] * 4)

    # a target above x_max (dt_gain 1.0) fires both detectors
    target = channel_out([0, 0, 2100, 0])
    result = canceller.column(ctx, lam, missing, {0: target, 1: quiet})
    assert result.fired[0] == (True, True) and result.adapting == [1]
    assert result.residuals[0].double_talk and not result.residuals[1].double_talk
    assert canceller.hold == [2, 0]
    frozen = canceller.weights[0].copy()

    # hold-over for two columns, then adapting again
    for hold in (1, 0):
        result = canceller.column(ctx, lam, missing, {0: quiet, 1: quiet})
        assert 0 not in result.adapting and canceller.hold[0] == hold
        assert (canceller.weights[0] == frozen).all()
    assert 0 in canceller.column(ctx, lam, missing, {0: quiet, 1: quiet}).adapting

    # the Geigel detector alone, then off with dt_gain = 0
    weak = channel_out([0, 2100, 0, 0], live=4)
    assert canceller.column(ctx, lam, missing, {0: weak, 1: quiet}).fired[0] == (True, False)
    assert canceller.column(ctx.copy(xt_dt_gain=0), lam, missing,
                            {0: weak, 1: quiet}).fired[0] == (False, False)

    # off without reference light, whatever the residual
    dark, _ = ref_pulse([])
    negative, _ = ref_pulse([-40, -3])
    for ref in (dark, negative):
        result = canceller.column(ctx, ref, missing, {0: weak, 1: quiet})
        assert result.regressor.x_max <= 0 and result.fired[0] == (False, False)

    # the residual detector alone
    canceller.hold = [0, 0]
    excess = channel_out([0, 0, 0, 900], live=4000)
    result = canceller.column(ctx.copy(xt_dt_gain=0), lam, missing, {0: excess, 1: quiet})
    assert result.fired[0] == (False, True) and 0 not in result.adapting

    # a target past R fires neither
    late = channel_out([0] * 4 + [5000])
    assert canceller.column(ctx, lam, missing, {0: late, 1: quiet}).fired[0] == (False, False)


def test_geigel_on_residual():
    # a glass return above x_max that the weights predict does not fire, the
    # same return unpredicted does (lambda - A alone would fire on both)
    ctx = adapt_ctx()
    lam, missing = ref_pulse([2048, 1024])
    glass = channel_out([3000, 1500, 0, 0], amb=5)
    for weight, want in ((24576, (False, False)), (0, (True, True))):
        canceller = calibrated(ctx, num_ch=1)
        canceller.weights[0, 0] = weight
        result = canceller.column(ctx, lam, missing, {0: glass})
        assert result.regressor.x_max == 2048 and result.fired[0] == want
        assert (0 in result.adapting) == (want == (False, False))

    # the comparison is on e_r as forwarded, strict, scaled by dt_gain / 16
    canceller = calibrated(ctx.copy(xt_dt_gain=0x08), num_ch=1)
    canceller.weights[0, 0] = 8192
    for value, want in ((1024 + 1024 + 5, False), (1024 + 1024 + 6, True)):
        result = canceller.column(ctx.copy(xt_dt_gain=0x08, k=0), lam, missing,
                                  {0: channel_out([value, 512, 0, 0], amb=5)})
        assert result.residuals[0].resid[0] == value - 5 - 1024
        assert result.fired[0][0] == want


def test_adaptation_gates():
    ctx = adapt_ctx()
    lam, missing = ref_pulse([2048, 1024])
    quiet = {0: channel_out([0] * 4), 1: channel_out([0] * 4)}
    assert calibrated(ctx).column(ctx, lam, missing, quiet, no_ref=True).adapting == []
    assert calibrated(ctx).column(ctx.copy(xt_adapt=False), lam, missing, quiet).adapting == []
    assert calibrated(ctx).column(ctx, lam, missing, quiet, drop=True).adapting == []

    # a dropped column predicts zero, sets no detector and keeps every state
    canceller = calibrated(ctx)
    canceller.weights[0, 0] = 8192
    canceller.hold = [1, 0]
    result = canceller.column(ctx, lam, missing, {0: channel_out([5000, 0, 0, 0]), 1: quiet[1]},
                              drop=True)
    assert result.residuals[0].resid[0] == 5000 and not result.residuals[0].double_talk
    assert result.fired == {} and canceller.hold == [1, 0] and canceller.weights[0, 0] == 8192
    assert calibrated(ctx).column(ctx, lam, missing, quiet).adapting == [0, 1]

    # calibration columns adapt through the detectors and clear the hold-over
    canceller = calibrated(ctx)
    canceller.hold = [3, 1]
    canceller.calibrate(1)
    result = canceller.column(ctx, lam, missing, {0: channel_out([0, 0, 5000, 0]), 1: quiet[1]})
    assert result.fired[0] == (True, True) and result.adapting == [0, 1]
    assert canceller.hold == [0, 0]


def test_abort_during_coarse_jobs():
    # An abort after the reference job marks the later beats: the command the
    # reference job took stays taken, and the column changes nothing else.
    ctx = adapt_ctx()
    lam, missing = ref_pulse([2048, 1024])
    glass = {0: channel_out([600, 300]), 1: channel_out([200, 100])}
    late = bk.DropMarks(channels=frozenset({1}), end=True)

    canceller = bk.Canceller(2)
    canceller.calibrate(2)
    canceller.column(ctx, lam, missing, glass)
    canceller.column(ctx, lam, missing, glass)
    assert canceller.calibrated and canceller.weights.any()
    learned, hold = canceller.weights.copy(), list(canceller.hold)

    # calibrated: no batch and no hold-over update
    result = canceller.column(ctx, lam, missing, glass, marks=late)
    assert result.dropped and result.adapting == [] and not result.calibrating
    assert (canceller.weights == learned).all() and canceller.hold == hold

    # command pending: weights cleared, calibration running, column not counted
    canceller.calibrate(2)
    result = canceller.column(ctx, lam, missing, glass, marks=late)
    assert result.cal_start and result.dropped and not result.cal_done
    assert canceller.cal_pending is None and canceller.calibrating
    assert canceller.cal_left == 2 and not canceller.weights.any()
    assert canceller.calibrated and canceller.cal_done_count == 1

    # the next two clean columns finish it
    results = [canceller.column(ctx, lam, missing, glass) for _ in range(2)]
    assert [r.calibrating for r in results] == [True, True]
    assert results[1].cal_done and canceller.cal_done_count == 2

    # a marked reference job takes no command, and marks end at the column end
    canceller.calibrate(1)
    whole = bk.DropMarks.whole(True, 2)
    canceller.column(ctx, lam, missing, glass, marks=whole)
    assert canceller.cal_pending == 1
    for marks in (bk.DropMarks(channels=frozenset({0})), bk.DropMarks(reference=True, end=True),
                  bk.DropMarks(channels=frozenset({0}), end=True)):
        with pytest.raises(ValueError):
            canceller.column(ctx, lam, missing, glass, marks=marks)


def test_batch_order_and_weights_persist():
    # two channels adapting in one batch give the same weights as each alone
    ctx = adapt_ctx(xt_range=8, xt_dt_gain=0, k=0)
    lam, missing = ref_pulse([1500, 2500, 700, 100])
    first = channel_out([400, 700, 300, 80, 10, 0, 0, 0])
    second = channel_out([100, 90, 60, 20, 0, 0, 0, 0])
    both = bk.Canceller(2)
    both.calibrate(2)
    for _ in range(2):
        both.column(ctx, lam, missing, {0: first, 1: second})
    for ch, out in ((0, first), (1, second)):
        alone = bk.Canceller(1)
        alone.calibrate(2)
        for _ in range(2):
            alone.column(ctx, lam, missing, {0: out})
        assert (alone.weights[0] == both.weights[ch]).all()
    assert both.weight(1, 0) == int(both.weights[1, 0]) & 0xFFFF
    assert both.weight(2, 0) == 0 and both.weight(31, 15) == 0


def test_weights_bounded_at_large_step():
    ctx = adapt_ctx(xt_range=32, xt_dt_gain=0, k=0, xt_mu=0xFFFF, xt_eps=1)
    rng = np.random.default_rng(21)
    canceller = bk.Canceller(2)
    canceller.calibrate(60)
    for column in range(60):
        lam = rng.integers(0, 32768, 64)
        channels = {ch: channel_out(list(rng.integers(-32768, 32768, 32)))
                    for ch in range(2)}
        canceller.column(ctx, lam, np.zeros(64, bool), channels)
        assert canceller.weights.min() >= -32768 and canceller.weights.max() <= 32767


def test_large_step_converges():
    # mu near 2 still converges on a consistent scene, with g saturation
    ctx = adapt_ctx(xt_range=32, xt_dt_gain=0, k=0, xt_mu=0xF000, xt_eps=1)
    rng = np.random.default_rng(22)
    taps = np.array([0.3, -0.2, 0.1])
    canceller = bk.Canceller(1)
    canceller.calibrate(40)
    errors = []
    for column in range(40):
        lam = np.zeros(64, dtype=np.int64)
        lam[28:44] = rng.integers(0, 16000, 16)
        x = lam / 2048.0
        d = [sum(taps[k] * x[32 + r - k] for k in range(3)) for r in range(32)]
        result = canceller.column(ctx, lam, np.zeros(64, bool),
                                  {0: channel_out([round(v * 2048) for v in d])})
        errors.append(np.abs(result.residuals[0].resid[:32]).max())
    assert errors[0] > 2000 and max(errors[-5:]) < errors[0] / 50
    assert np.abs(canceller.weights[0, :3] / 16384 - taps).max() < 5e-3


def test_float_nlms_converges_to_taps():
    ctx = adapt_ctx(xt_range=32, xt_dt_gain=0, k=0, xt_mu=0x6000)
    rng = np.random.default_rng(23)
    taps = np.array([0.3, 0.1, -0.05])
    canceller, reference = bk.Canceller(1), bk.FloatNLMS(1)
    canceller.calibrate(30)
    for column in range(30):
        lam = np.zeros(64, dtype=np.int64)
        lam[24:50] = rng.integers(0, 4000, 26)
        d = [round(2048 * sum(taps[k] * lam[32 + r - k] / 2048 for k in range(3))) for r in range(32)]
        reference.follow(ctx, canceller.column(ctx, lam, np.zeros(64, bool), {0: channel_out(d)}))
    assert np.abs(reference.weights[0, :3] - taps).max() < 1e-3
    assert np.abs(reference.weights[0] - canceller.weights[0] / 16384).max() < 2e-3


def glass_run(columns, calibration, seed=7, num_ch=8):
    ctx = bk.Context.reset().copy(dead_time=0, xt_dt_gain=0x10)
    rng = np.random.default_rng(seed)
    taps = {ch: [0.25 + 0.1 * rng.random(), 0.12 * rng.random(), 0.05 * rng.random()]
            for ch in range(num_ch)}
    scene = GlassScene(ctx, taps, seed=seed)
    canceller, reference = bk.Canceller(num_ch), bk.FloatNLMS(num_ch)
    canceller.calibrate(calibration)
    exact, floating, adapting = [], [], []
    for column in range(columns):
        drawn = scene.column(num_ch)
        result = canceller.column(ctx, drawn.ref_out.lambda_q, drawn.ref_out.nodata, drawn.channels)
        residuals = reference.follow(ctx, result)
        exact.append([result.residuals[ch].resid[:ctx.xt_bins] for ch in range(num_ch)])
        floating.append([residuals[ch] * 2048 for ch in range(num_ch)])
        adapting.append(len(result.adapting))
    floor = np.mean([scene.noise_floor(ch, 6) for ch in range(num_ch)])
    return np.array(exact, float), np.array(floating), adapting, np.sqrt(floor) * 2048


def test_glass_scene_against_float():
    exact, floating, adapting, floor = glass_run(columns=100, calibration=20)
    steady = slice(40, None)
    glass = slice(0, 6)
    assert float_model.nlms_within_bounds(exact[steady, :, glass], floating[steady, :, glass],
                                          floor) == []
    # the glass return before calibration is far above the floor
    assert np.sqrt(np.mean(exact[0, :, glass] ** 2)) > 3 * floor
    assert min(adapting[steady]) >= 6


# =============================================================================
# Records
# =============================================================================

def test_record_round_trip():
    header = bk.Header(column=63, count=128, sequence=0xBEEF, overrun=True, no_ref=False)
    assert bk.decode_header(bk.encode_header(header)) == header
    assert bk.encode_header(bk.Header(1, 2, 3, False, True)) == (2 << 62) | (1 << 56) | (2 << 48) | (3 << 32) | 1
    echo = bk.Echo(channel=31, index=3, range=-5, intensity=65535, confidence=200,
                   saturated=True, coarse_only=True, no_ref=True, double_talk=False)
    beat = bk.encode_echo(echo)
    assert bk.decode_echo(beat) == echo
    assert (beat >> 32) & 0x7FFFF == (1 << 19) - 5
    with pytest.raises(ValueError):
        bk.decode_header(beat)


def test_column_beats_and_split():
    echoes = {5: [peak.PeakEcho(10, 1, 1, 0, 2688, 7, 9, False)],
              2: [peak.PeakEcho(1, 1, 1, 0, 384, 1, 2, True), peak.PeakEcho(4, 1, 1, 0, 1152, 3, 4, False)]}
    beats = bk.column_beats(bk.ColumnInfo(addr=4, seq=9), True, echoes)
    assert len(beats) == 4 and bk.decode_header(beats[0]).count == 3
    assert [bk.decode_echo(b).channel for b in beats[1:]] == [2, 2, 5]
    assert [bk.decode_echo(b).index for b in beats[1:]] == [0, 1, 0]
    stream = [(b, n == 3) for n, b in enumerate(beats)] + [(bk.column_beats(bk.ColumnInfo(), False, {})[0], True)]
    columns, errors = bk.split_columns(stream)
    assert errors == [] and len(columns) == 2 and len(columns[1]) == 1
    _, errors = bk.split_columns([(b, False) for b in beats])
    assert errors
    swapped = [beats[0], beats[2], beats[1], beats[3]]
    assert bk.check_column(swapped)
    assert bk.check_column([beats[0] ^ 4] + beats[1:])


# =============================================================================
# Column
# =============================================================================

def test_column_model_end_to_end():
    ctx = bk.Context.reset().copy(hist_start=256, shots_coarse=16, k=0x20)
    model = bk.ColumnModel(ctx, bk.ColumnInfo(addr=3, seq=1))
    target = 256 + 16 * (64 + 100) + 5
    for shot in range(16):
        base = 200 * shot
        events = {ch: [(base + 10, 300 + 16 * shot), (base + 40, target + 16 * ch)] for ch in range(4)}
        model.add_shot(events, [(base + 5, 768 + 40)])
    assert model.errors == [] and not model.no_ref()
    assert model.hist.events[2, 164 + 2] == 16
    beats = model.coarse_beats()
    header = bk.decode_header(beats[0])
    assert (header.column, header.sequence, header.count) == (3, 1, 4)
    assert [bk.decode_echo(b).range for b in beats[1:]] == [(100 + ch) * 256 + 128 for ch in range(4)]
    assert model.counters[0].offered == 32 and model.hist.ref.sum() == 16
    assert model.counters[bk.REF_LANE].offered == 0 and model.counters[bk.REF_LANE].accepted == 0


def test_attribution():
    shots = bk.attribute_shots([(5, 1), (10, 2), (11, 3), (130, 4), (131, 5), (400, 6)], [10, 130, 250])
    assert shots == [[(11, 3), (130, 4)], [(131, 5)], [(400, 6)]]


def test_column_sums_match_accepted():
    ctx = bk.Context.reset().copy(hist_start=256, shots_coarse=32)
    model = bk.ColumnModel(ctx)
    rng = random.Random(2)
    for shot in range(32):
        events = {}
        for ch in range(32):
            stamps = sorted(rng.sample(range(0, 13000), rng.randrange(0, 5)))
            events[ch] = [(1000 * shot + 8 * n, ts) for n, ts in enumerate(stamps)]
        model.add_shot(events)
    for ch in range(32):
        assert model.hist.events[ch].sum() == model.counters[ch].accepted
        assert model.hist.trunc[ch].sum() == model.counters[ch].trunc == 0


def test_column_model_observed_outcome():
    ctx = bk.Context.reset().copy(hist_start=256, g=1)
    model = bk.ColumnModel(ctx)
    events = {0: [(0, 300), (4, 400), (8, 500)]}
    with pytest.raises(ValueError):
        model.add_shot(events)
    result = model.add_shot(events, observed={0: 2})
    assert result.errors == [] and result.outcomes[0].trunc_bin == (500 - 256) >> 4
    result = model.add_shot({0: [(200, 300), (204, 400)]},
                            observed={0: bk.Outcome([], 2, [])})
    assert result.errors
    assert model.counters[0].trunc == 2 and model.counters[0].notkept == 3
    assert model.counters[0].port == 0


def test_unknown_channel_and_lam_beats():
    ctx = bk.Context.reset().copy(hist_start=256, shots_coarse=4, k=0x10, live_floor=1)
    model = bk.ColumnModel(ctx)
    for shot in range(4):
        events = {0: [(100 * shot + 4 * n, 1400 + 300 * n) for n in range(8)],
                  1: [(100 * shot, 256 + 16 * 200)]}
        model.add_shot(events, observed={0: None})
    assert model.unknown == {0} and model.counters[0].offered == 32
    with pytest.raises(ValueError):
        model.coarse_beats()
    beats = model.known_echo_beats()
    assert [bk.decode_echo(b).channel for b in beats] == [1]

    stream = bk.lam_beats(ctx, 1, model.hist)
    assert len(stream) == 384 and stream[-1]["last"] and stream[31]["amb_sum"] == 0
    assert stream[(64 + 136) // 2]["lambda"][0] == bk.cordic_ln(4, 1)
    assert stream[(64 + 136) // 2]["sat"] == [True, False]


def test_column_model_with_canceller():
    ctx = bk.Context.reset().copy(hist_start=256, shots_coarse=16, k=0x20, xt_dt_gain=0)
    canceller = bk.Canceller(4)
    canceller.calibrate(30)
    for column in range(32):
        model = bk.ColumnModel(ctx.copy(num_ch=4))
        for shot in range(16):
            base = 200 * shot
            events = {ch: [(base + 40, 256 + 16 * (64 + 1) + 3)] for ch in range(4)}
            model.add_shot(events, [(base + 5, 768 + 16 * 32 + 3)])
        result = model.cancel(canceller)
        echoes = model.coarse_echoes()
        if column == 0:
            # first calibration column: the glass at range bin 1 is still reported
            assert result.cal_start and sorted(echoes) == [0, 1, 2, 3]
            assert [e.range for e in echoes[2]] == [1 * 256 + 128]
        elif column >= 30:
            assert result.adapting == [0, 1, 2, 3] and echoes == {}
    assert canceller.weights[:, 1].min() > 0


def test_column_model_disabled_channel():
    # After calibration on a glass return channel 2 is disabled for three
    # columns and then enabled again. Its empty histogram gives a residual of
    # minus the prediction, on which it must not adapt.
    base = bk.Context.reset().copy(hist_start=256, shots_coarse=16, k=0x20, xt_dt_gain=0,
                                   xt_hold=0, num_ch=4)
    off = base.copy()
    off.chan[2].enable = False
    canceller = bk.Canceller(4)
    canceller.calibrate(30)

    def column(ctx):
        model = bk.ColumnModel(ctx)
        for shot in range(16):
            cycle = 200 * shot
            events = {ch: [(cycle + 40, 256 + 16 * (64 + 1) + 3)] for ch in range(4)}
            model.add_shot(events, [(cycle + 5, 768 + 16 * 32 + 3)])
        return model, model.cancel(canceller)

    for _ in range(30):
        column(base)
    learned = canceller.weights.copy()
    assert learned[2, 1] > 0
    for _ in range(3):
        model, result = column(off)
        assert model.counters[2].offered == 0 and not model.hist.events[2].any()
        assert 2 not in result.adapting and 0 in result.adapting
        assert (canceller.weights[2] == learned[2]).all()
        assert model.zoom_plan().windows[2] == [(False, 0)] * 3 and model.echo_list(2) == []
    model, result = column(base)
    assert 2 in result.adapting and model.coarse_echoes() == {}


def test_disabled_channel_reports_nothing():
    # Calibrated on pre-pulse light alone, the weights predict a negative
    # rate, so a disabled channel's empty histogram has a positive residual
    # that the peak search finds. Its plan and echo list stay empty.
    base = bk.Context.reset().copy(hist_start=256, shots_coarse=40, k=0x08, radius=1,
                                   xt_dt_gain=0, xt_hold=0, num_ch=4)
    off = base.copy()
    off.chan[1].enable = off.chan[3].enable = False
    rng = random.Random(40)
    canceller = bk.Canceller(4)
    canceller.calibrate(3)

    def column(ctx):
        model = bk.ColumnModel(ctx)
        for shot in range(40):
            cycle = 200 * shot
            events = {ch: [(cycle + 40, 256 + 16 * rng.randrange(40, 64) + rng.randrange(16))]
                      for ch in range(4)}
            model.add_shot(events, [(cycle + 5, 768 + 16 * 32 + 3)])
        return model, model.cancel(canceller)

    for _ in range(3):
        column(base)
    assert (canceller.weights < 0).any() and not (canceller.weights > 0).any()
    model, result = column(off)
    assert [bool(model.channel_dsp(ch)[2]) for ch in range(4)] == [False, True, False, True]
    assert result.adapting == [0, 2]
    for ch in (1, 3):
        assert model.zoom_plan().windows[ch] == [(False, 0)] * 3 and model.echo_list(ch) == []
    assert model.coarse_echoes() == {} and model.echoes() == {}
    assert bk.decode_header(model.beats()[0]).count == 0


# =============================================================================
# False-echo counting path
# =============================================================================

from bk_model import false_echo


def photon_stamps(mcps, shots, seed):
    """Stamps of one channel from the photon Monte Carlo, shots x 64, -1 padded."""
    from stim import photon_mc
    scene = photon_mc.Scene(channels={0: photon_mc.Channel(ambient_mcps=mcps)})
    source = photon_mc.PhotonMC(scene, seed)
    stamps = np.full((shots, 64), -1, dtype=np.int64)
    for shot in range(shots):
        found = source.detect(source.photon_times(0, scene.channels[0]))
        stamps[shot, :len(found)] = found
    return stamps


@pytest.mark.parametrize("mcps, kept_max", [(2.0, 16), (20.0, 7)])
def test_counting_path_matches_model(mcps, kept_max):
    ctx = bk.Context.reset().copy(k=0x30)
    shots = ctx.shots_coarse
    stamps = photon_stamps(mcps, shots, seed=40 + int(mcps))
    counts = false_echo.histograms(ctx, stamps, 1, kept_max)

    # the model's own ingress, kept prefix and histograms
    model = bk.ColumnModel(ctx)
    for shot in range(shots):
        row = [int(v) for v in stamps[shot] if v >= 0]
        events = [(200 * shot + 4 + ts // 125, ts) for ts in row]
        model.add_shot({0: events}, observed={0: kept_max})
    assert model.errors == []
    assert (model.hist.events[0] == counts.events[0]).all()
    assert (model.hist.trunc[0] == counts.trunc[0]).all()
    assert (model.hist.span[0] == counts.span[0]).all()
    assert counts.trunc.sum() > 0 or mcps < 10

    rate, live, nodata = false_echo.corrected_batch(ctx, counts)
    out = bk.corrected(ctx, 0, model.hist)
    assert (rate[0] == out.lambda_q).all() and (live[0] == out.live).all()
    assert (nodata[0] == out.nodata).all()

    passing, echoes, data = false_echo.detect_batch(ctx, counts)
    _, _, stream = model.channel_stream(0)
    filtered = bk.matched_filter(ctx, stream)
    expected = bk.passes_array(ctx.k, filtered.mf, filtered.base, filtered.live,
                               filtered.energy, filtered.tap_max) & ~filtered.nodata
    assert (passing[0] == expected).all()
    assert echoes[0] == len(bk.detect(ctx, stream)) and data[0] == (~filtered.nodata).sum()


def test_detection_generator_matches_photon_mc():
    rng = np.random.default_rng(9)
    for mcps in (2.0, 20.0):
        fast = false_echo.detections(rng, 4000, mcps, (112 - 4) * 125, 512)
        slow = photon_stamps(mcps, 4000, seed=77)
        fast_count, slow_count = (fast >= 0).sum(axis=1), (slow >= 0).sum(axis=1)
        spread = np.sqrt(fast_count.var() / 4000 + slow_count.var() / 4000)
        assert abs(fast_count.mean() - slow_count.mean()) < 4 * spread
        fast_first = np.where(fast[:, 0] >= 0, fast[:, 0], 0).mean()
        slow_first = np.where(slow[:, 0] >= 0, slow[:, 0], 0).mean()
        assert abs(fast_first - slow_first) < 0.1 * slow_first


def test_false_echo_rates_short():
    ctx = bk.Context.reset()
    rates = false_echo.false_echo_rates(ctx, 20.0, (0x30, 0x50), columns=200, seed=5)
    assert rates[0x30].data_bins > 50000
    assert rates[0x30].crossing_rate <= 1.35e-3
    assert rates[0x50].crossing_rate <= rates[0x30].crossing_rate
