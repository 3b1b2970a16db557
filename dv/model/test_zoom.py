# =============================================================================
# test_zoom.py : self-tests of the zoom pass and ranging model
# =============================================================================

import sys
from fractions import Fraction
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import bk_model as bk
from bk_model import config, zoom
from bk_model.cordic import cordic_ln
from bk_model.ingress import REGION_ZOOM0, ZOOM_BINS, Entry


def echo(r, mf=100, u=0):
    """Coarse candidate as the planner sees it."""
    return SimpleNamespace(bin=r, mf=mf, u=u)


def plan(bins, strengths=None, first_range=32, offsets=None):
    strengths = strengths or [100] * len(bins)
    offsets = offsets or [0] * len(bins)
    echoes = [echo(r, f, u) for r, f, u in zip(bins, strengths, offsets)]
    windows = zoom.plan_windows(zoom.plan_channel(echoes, first_range))
    zoomed = [zoom.is_zoomed(r, windows, first_range) for r in bins]
    return windows, zoomed


# =============================================================================
# Context
# =============================================================================

def test_reset_zoom_fields():
    ctx = bk.Context.reset()
    assert ctx.zradius == 4 and ctx.walk == (0,) * 16
    assert all(cfg.offset == 0 for cfg in ctx.chan)
    assert ctx.tmpl_zoom == (0,) * 5 + (0x2000, 0x4000, 0x4000, 0x4000, 0x2000) + (0,) * 6


def test_zoom_registers():
    regs = {config.REG_PEAK: (9 << 12) | (3 << 8) | 0x40,
            config.reg_walk(0): (0xFFFF << 16) | 0x0005,
            config.reg_walk(7): 0x8000 << 16,
            config.reg_skew(4): (0xF000 << 16) | 0x123}
    ctx = bk.Context.from_registers(regs)
    assert (ctx.zradius, ctx.radius, ctx.k) == (9, 3, 0x40)
    assert ctx.walk[:2] == (5, -1) and ctx.walk[15] == -32768 and ctx.walk[14] == 0
    assert (ctx.chan[4].offset, ctx.chan[4].skew, ctx.chan[3].offset) == (-4096, 0x123, 0)
    assert bk.Context.from_registers({config.REG_PEAK: 0}).zradius == 1


# =============================================================================
# Planner
# =============================================================================

def test_plan_one_echo():
    assert plan([100]) == ([(True, 788), (False, 0), (False, 0)], [True])


@pytest.mark.parametrize("gap, start", [(1, 792), (2, 796)])
def test_plan_close_echoes_share_a_window(gap, start):
    windows, zoomed = plan([100, 100 + gap])
    assert windows == [(True, start), (False, 0), (False, 0)] and zoomed == [True, True]


def test_plan_three_bins_apart_split_at_midpoint():
    # wanted 788 and 812 overlap, the midpoint of the centres is 816
    windows, zoomed = plan([100, 103])
    assert windows == [(True, 784), (True, 816), (False, 0)] and zoomed == [True, True]


def test_plan_second_split_held_by_the_first_window():
    # the third group's split cannot move window 1 below window 0's end
    windows, zoomed = plan([100, 103, 106])
    assert windows == [(True, 784), (True, 816), (True, 848)]
    assert zoomed == [True, True, False]


def test_plan_four_echoes_three_windows():
    windows, zoomed = plan([100, 200, 300, 400], [50, 40, 30, 60])
    assert windows == [(True, 788), (True, 1588), (True, 3188)]
    assert zoomed == [True, True, False, True]

    # equal strengths go to the lower range
    windows, zoomed = plan([100, 200, 300, 400], [50, 50, 50, 50])
    assert [start for _, start in windows] == [788, 1588, 2388]
    assert zoomed == [True, True, True, False]


def test_plan_crosstalk_region():
    assert plan([10]) == ([(False, 0)] * 3, [False])
    # a window never starts inside the region, so an echo at R is only 4 zoom bins in
    assert plan([32]) == ([(True, 256), (False, 0), (False, 0)], [False])
    assert plan([33]) == ([(True, 256), (False, 0), (False, 0)], [True])
    windows, zoomed = plan([10, 100])
    assert windows == [(True, 788), (False, 0), (False, 0)] and zoomed == [False, True]
    assert plan([40], first_range=0)[0][0] == (True, 308)


def test_plan_near_the_last_bin():
    assert plan([703]) == ([(True, 5600), (False, 0), (False, 0)], [False])
    assert plan([701]) == ([(True, 5596), (False, 0), (False, 0)], [True])
    windows, zoomed = plan([695, 699, 703])
    assert windows == [(True, 5548), (True, 5580), (False, 0)]
    assert zoomed == [True, True, False]


@pytest.mark.parametrize("u, start", [(128, 792), (-128, 784), (127, 791), (-127, 784),
                                      (32, 789), (-32, 787), (31, 788), (-31, 787),
                                      (-1, 787), (0, 788)])
def test_plan_one_echo_offset(u, start):
    # a lone echo is both ends of its group, so the sum is 2 u
    windows, zoomed = plan([100], offsets=[u])
    assert windows == [(True, start), (False, 0), (False, 0)] and zoomed == [True]


@pytest.mark.parametrize("offsets, start", [
    ((-1, 0), 795), ((-63, 0), 795), ((-64, 0), 795), ((-65, 0), 794),
    ((-127, 0), 794), ((-128, -1), 793), ((-129 + 1, -128), 792),
    ((63, 0), 796), ((64, 0), 797), ((65, 0), 797), ((127, -128), 795),
    ((128, 127), 799), ((100, -100), 796)])
def test_plan_group_offset_floors(offsets, start):
    # >>> 6 floors the signed sum, so odd and small negative sums step down
    windows, zoomed = plan([100, 102], offsets=list(offsets))
    assert windows == [(True, start), (False, 0), (False, 0)]

    # bin 102 is more than 1 ns inside only from start 793
    assert zoomed == [True, start > 792]


def test_plan_middle_echo_offset_ignored():
    windows, _ = plan([100, 101, 102], offsets=[0, 128, 0])
    assert windows[0] == (True, 796)
    windows, _ = plan([100, 101, 102], offsets=[0, 128, 64])
    assert windows[0] == (True, 797)


def test_plan_offset_clamped_at_8r():
    # R = 32 puts the lowest start at 256
    assert plan([33], offsets=[128])[0][0] == (True, 256)
    assert plan([33], offsets=[127])[0][0] == (True, 256)
    assert plan([33], offsets=[-128])[0][0] == (True, 256)
    assert plan([34], offsets=[-128])[0][0] == (True, 256)
    assert plan([34], offsets=[-97])[0][0] == (True, 256)
    assert plan([34], offsets=[-96])[0][0] == (True, 257)
    assert plan([6], offsets=[-128], first_range=5)[0][0] == (True, 40)
    assert plan([7], offsets=[-97], first_range=5)[0][0] == (True, 40)
    assert plan([7], offsets=[-96], first_range=5)[0][0] == (True, 41)
    assert plan([40], offsets=[-128], first_range=0)[0][0] == (True, 304)
    assert plan([1], offsets=[-128], first_range=0)[0][0] == (True, 0)


def test_plan_offset_clamped_at_5600():
    assert plan([701], offsets=[128]) == ([(True, 5600), (False, 0), (False, 0)], [True])
    assert plan([701], offsets=[127])[0][0] == (True, 5599)
    assert plan([701], offsets=[-128])[0][0] == (True, 5592)
    assert plan([702], offsets=[-128])[0][0] == (True, 5600)
    assert plan([702], offsets=[128])[0][0] == (True, 5600)
    assert plan([703], offsets=[-128]) == ([(True, 5600), (False, 0), (False, 0)], [False])


def test_plan_offsets_before_the_split():
    # wanted 792 and 808 overlap and split at the midpoint 816 of the centres
    windows, zoomed = plan([100, 103], offsets=[128, -128])
    assert windows == [(True, 784), (True, 816), (False, 0)] and zoomed == [True, True]
    # wanted 784 and 816 no longer overlap
    windows, zoomed = plan([100, 103], offsets=[-128, 128])
    assert windows == [(True, 784), (True, 816), (False, 0)]
    # wanted 790 and 814 split at 818
    windows, zoomed = plan([100, 103], offsets=[64, 64])
    assert windows == [(True, 786), (True, 818), (False, 0)] and zoomed == [True, True]


def test_reference_window():
    counts = np.zeros(64, dtype=np.int64)
    assert zoom.reference_window(counts) == 0
    counts[1] = 3
    assert zoom.reference_window(counts) == 0
    counts[2], counts[5] = 9, 9
    assert zoom.reference_window(counts) == 8
    counts[63] = 10
    assert zoom.reference_window(counts) == 960


# =============================================================================
# Zoom ingress
# =============================================================================

def zoom_lane(ctx, windows, times, ch=0):
    return bk.zoom_shot(ctx, ch, windows, [(8 * n, ts) for n, ts in enumerate(times)])


def test_zoom_mapping():
    ctx = bk.Context.reset()
    windows = [(True, 788), (True, 1588), (False, 0)]
    assert bk.window_time(ctx, 788) == 3112 and bk.window_time(ctx, 1588) == 4712
    result = zoom_lane(ctx, windows, [3111, 3112, 3175, 3176, 4712, 4775, 4776])
    assert result.offered == [768, 799, 800, 831]

    # skew is removed first, and a disabled channel offers nothing
    ctx.chan[1].skew = 100
    assert zoom_lane(ctx, windows, [3212], ch=1).offered == [768]
    ctx.chan[1].enable = False
    assert zoom_lane(ctx, windows, [3212], ch=1).offered == []


@pytest.mark.parametrize("t_last, slot", [
    (3112 - 512, None), (3112 - 511, 0), (3112 - 510, 0), (3112 - 509, 1),
    (3112 - 512 + 61, 30), (3112 - 512 + 62, 30), (3112 - 512 + 63, 31), (3000, 31)])
def test_zoom_entry_offsets(t_last, slot):
    ctx = bk.Context.reset()
    windows = [(True, 788), (False, 0), (False, 0)]
    result = zoom_lane(ctx, windows, [t_last, 3120])
    expect = [] if slot is None else [Entry(REGION_ZOOM0, 768, slot)]
    assert result.entries == expect and result.offered == [772]
    # a record is also due at the end of the shot
    assert zoom_lane(ctx, windows, [t_last]).entries == expect


def test_zoom_entry_after_offered_event():
    ctx = bk.Context.reset()
    windows = [(True, 788), (True, 820), (False, 0)]
    result = zoom_lane(ctx, windows, [3170, 3200])
    assert result.offered == [768 + 29, 800 + 12]
    assert result.entries == [Entry(REGION_ZOOM0 + 1, 800, 31)]

    # one event passes both windows
    result = zoom_lane(ctx, windows, [3000, 3300])
    assert [entry.region for entry in result.entries] == [REGION_ZOOM0, REGION_ZOOM0 + 1]
    assert bk.entries_due(result.entries, 790) == result.entries[:1]


def test_reference_zoom_lane():
    ctx = bk.Context.reset()
    shot = bk.ref_zoom_shot(ctx, 488, [(0, 1255), (4, 1256), (8, 1319), (12, 1320)])
    assert shot.offered == [0, 31]
    assert bk.ref_zoom_shot(ctx.copy(ref_enable=False), 488, [(0, 1256)]).offered == []


# =============================================================================
# Zoom pile-up
# =============================================================================

def test_zoom_live_terms():
    ctx = bk.Context.reset().copy(shots_zoom=10, dead_time=8, live_floor=0)
    h = np.zeros(96, dtype=np.int64)
    t = np.zeros(96, dtype=np.int64)
    entries = np.zeros(96, dtype=np.int64)
    h[5], t[3], entries[32 + 1], t[40] = 2, 1, 2, 1
    out = bk.zoom_corrected(ctx, h, t, entries)
    assert list(out.live_raw[:10]) == [10, 10, 10, 10, 9, 9, 7, 7, 7, 9]
    assert list(out.live_raw[32:35]) == [7, 7, 9]
    assert out.live_raw[41] == 8 and out.live_raw[64] == 8
    assert out.lambda_q[5] == cordic_ln(9, 7) and out.lambda_q[3] == cordic_ln(10, 9)
    assert out.lambda_q[40] == cordic_ln(9, 8)


def test_zoom_saturation_and_floor():
    ctx = bk.Context.reset().copy(shots_zoom=16)
    h = np.zeros(96, dtype=np.int64)
    h[14] = 16
    out = bk.zoom_corrected(ctx, h, np.zeros(96), np.zeros(96))
    assert out.sat[14] and out.lambda_q[14] == cordic_ln(16, 1)
    assert out.nodata[15] and out.live[15] == 0 and not out.nodata[32]


# =============================================================================
# Interpolation
# =============================================================================

@pytest.mark.parametrize("f0, fl, fr, gain, expect", [
    (10, 5, 5, 16, (0, 10, 0)),
    (10, 4, 6, 16, (2, 10, 3)),
    (10, 6, 4, 16, (-2, 10, -3)),
    (33, 0, 2, 16, (2, 64, 1)),
    (33, 2, 0, 16, (-2, 64, -1)),
    (10, 0, 10, 16, (10, 10, 16)),
    (10, 10, 0, 128, (-10, 10, -128)),
    (10, None, 4, 16, (0, 1, 0)),
    (10, 4, None, 128, (0, 1, 0)),
])
def test_interpolation_cases(f0, fl, fr, gain, expect):
    assert bk.interpolate(f0, fl, fr, gain) == expect


def test_interpolation_rounds_half_away_from_zero():
    rng = np.random.default_rng(3)
    for _ in range(3000):
        q = int(rng.integers(1, 1 << 20))
        p = int(rng.integers(-q, q + 1))
        gain = 16 if rng.random() < 0.5 else 128
        value = Fraction(gain * abs(p), q)
        magnitude = int(value + Fraction(1, 2))
        # samples 0, (q + p) / 2 and p give exactly this p and q
        if (q + p) % 2:
            continue
        got = zoom.interpolate((q + p) // 2, 0, p, gain)
        assert got[:2] == (p, q)
        assert got[2] == (magnitude if p >= 0 else -magnitude)
    with pytest.raises(ValueError):
        zoom.interpolate(5, 5, 5, 16)


@pytest.mark.parametrize("sigma", [1.0, 1.5, 2.0, 3.0])
def test_interpolation_recovers_gaussian_centre(sigma):
    # float64 samples of a Gaussian around bin 0, F rounded to integers
    for centre in np.linspace(-0.5, 0.5, 41):
        exact = [1e5 * np.exp(-(k - centre) ** 2 / (2 * sigma * sigma)) for k in (-1, 0, 1)]
        samples = [int(round(value)) for value in exact]
        _, _, u = zoom.interpolate(samples[1], samples[0], samples[2], zoom.GAIN_ZOOM)
        vertex = (exact[2] - exact[0]) / (2 * (2 * exact[1] - exact[0] - exact[2]))
        assert abs(u - 2 * zoom.GAIN_ZOOM * vertex) <= 0.51
        assert abs(u / (2 * zoom.GAIN_ZOOM) - centre) <= 0.05 + 1 / 64


# =============================================================================
# Zoom peak flags
# =============================================================================

def zoom_filtered(peaks, sat=()):
    """Zoom filter output with given (window, bin, F) peaks and saturated (window, bin)."""
    mf = np.zeros(zoom.ZOOM_LAYOUT, dtype=np.int64)
    for w, d, value in peaks:
        mf[ZOOM_BINS * w + d] = value
    flags = np.zeros(zoom.ZOOM_LAYOUT, dtype=bool)
    for w, d in sat:
        flags[ZOOM_BINS * w + d] = True
    taps = bk.Context.reset().tmpl_zoom
    return bk.Filtered(mf, np.zeros(zoom.ZOOM_LAYOUT, np.int64),
                       np.full(zoom.ZOOM_LAYOUT, 16, np.int64),
                       np.zeros(zoom.ZOOM_LAYOUT, bool), flags,
                       bk.template_energy(taps), bk.tap_max(taps))


TWO_WINDOWS = [(True, 788), (True, 820), (False, 0)]


@pytest.mark.parametrize("sat, flagged", [
    ((), False),
    (((0, 9),), True),
    (((0, 10),), True),
    (((0, 11),), True),
    (((0, 12),), False),
    (((0, 8),), False),
    (((1, 10),), False),
    (((1, 9), (1, 11)), False),
])
def test_zoom_peak_saturated_neighbours(sat, flagged):
    ctx = bk.Context.reset().copy(k=0x20)
    filtered = zoom_filtered([(0, 10, 4000), (1, 20, 3000)], sat)
    peaks = zoom.zoom_candidates(ctx, filtered, TWO_WINDOWS)
    assert [(c.window, c.bin) for c in peaks] == [(0, 10), (1, 20)]
    assert peaks[0].saturated == flagged
    assert not peaks[1].saturated


@pytest.mark.parametrize("d, sat, flagged", [
    (1, 0, True), (1, 2, True), (30, 31, True), (30, 29, True), (1, 3, False), (30, 28, False)])
def test_zoom_peak_saturated_at_window_edges(d, sat, flagged):
    # bins 0 and 31 of a window belong to it, bin 32 is the next window's first
    ctx = bk.Context.reset().copy(k=0x20)
    filtered = zoom_filtered([(0, d, 4000)], [(0, sat), (1, 0)])
    peaks = zoom.zoom_candidates(ctx, filtered, TWO_WINDOWS)
    assert [(c.window, c.bin, c.saturated) for c in peaks] == [(0, d, flagged)]


def test_coarse_peak_keeps_own_flag():
    ctx = bk.Context.reset().copy(k=0x20)
    values = np.zeros(config.RANGE_BINS, dtype=np.int64)
    values[[100, 200]] = 4000
    flags = np.zeros(config.RANGE_BINS, dtype=bool)
    flags[[99, 101, 200]] = True
    taps = ctx.tmpl_coarse
    filtered = bk.Filtered(values, np.zeros(config.RANGE_BINS, np.int64),
                           np.full(config.RANGE_BINS, 16, np.int64),
                           np.zeros(config.RANGE_BINS, bool), flags,
                           bk.template_energy(taps), bk.tap_max(taps))
    echoes = bk.detect_filtered(ctx, filtered)
    assert [(e.bin, e.saturated) for e in echoes] == [(100, False), (200, True)]


# =============================================================================
# Reference time, walk and range
# =============================================================================

def test_t0_cases():
    ctx = bk.Context.reset()
    counts = np.zeros(32, dtype=np.int64)
    counts[10], counts[11] = 5, 5
    stats = zoom.ref_stats(ctx, counts, 488)
    assert (stats.sum, stats.moment, stats.no_ref) == (10, 220, False)
    assert bk.reference_time(ctx, stats) == 16 * (768 + 488) + 352

    counts[:] = 0
    counts[0], counts[1], counts[2] = 8, 8, 4
    stats = zoom.ref_stats(ctx, counts, 0)
    # S0 = 20, S1 = 8 + 24 + 20 = 52, 16 * 52 / 20 = 41.6
    assert bk.reference_time(ctx, stats) == 16 * 768 + 42

    counts[:] = 0
    counts[0], counts[1] = 4, 2
    # 16 * 10 / 6 = 26.67, rounds to 27
    assert bk.reference_time(ctx, zoom.ref_stats(ctx, counts, 0)) == 16 * 768 + 27

    counts[:] = 0
    counts[4] = 3
    assert zoom.ref_stats(ctx, counts, 0).no_ref
    assert bk.reference_time(ctx, zoom.ref_stats(ctx, counts, 0)) == 0
    counts[4] = 4
    assert bk.reference_time(ctx.copy(ref_enable=False), zoom.ref_stats(ctx.copy(ref_enable=False),
                                                                       counts, 0)) == 0

    # empty window with ref_min 0: the S0 = 0 term sets the flag
    loose = ctx.copy(ref_min=0)
    empty = zoom.ref_stats(loose, np.zeros(32), 488)
    assert (empty.sum, empty.moment, empty.start, empty.no_ref) == (0, 0, 488, True)
    assert bk.reference_time(loose, empty) == 0
    counts[:] = 0
    counts[31] = 1
    single = zoom.ref_stats(loose, counts, 0)
    assert not single.no_ref and bk.reference_time(loose, single) == 16 * 768 + 16 * 63
    with pytest.raises(ValueError):
        bk.reference_time(loose, zoom.RefStats(0, 0, 0, False))


@pytest.mark.parametrize("value, index", [
    (0, 0), (1, 0), (2, 1), (3, 1), (4, 2), (255, 7), (256, 8), (32767, 14), (32768, 15),
    (65535, 15), (65536, 15), ((1 << 22) - 1, 15)])
def test_walk_index_edges(value, index):
    assert bk.walk_index(value) == index


def candidate(zoom_peak, pos, f, u=0, intensity=None):
    intensity = f if intensity is None else intensity
    return bk.Candidate(zoom=zoom_peak, pos=pos, p=0, q=1, u=u, f=f, intensity=intensity,
                        confidence=1, saturated=False)


@pytest.mark.parametrize("f, intensity, index", [
    (1, 65535, 0), (2, 0, 1), (255, 1, 7), (256, 1, 8), (32767, 65535, 14), (32768, 1, 15),
    ((1 << 22) - 1, 16, 15)])
def test_walk_index_follows_f(f, intensity, index):
    ctx = bk.Context.reset()
    ctx.walk = tuple(1000 * n + 1 for n in range(16))
    cand = candidate(True, 802, f, intensity=intensity)
    assert zoom.echo_range(ctx, 0, cand, 0) == cand.time(512) - 1000 * index - 1


def test_range_walk_offset_and_sat19():
    ctx = bk.Context.reset()
    ctx.walk = tuple(100 * (n + 1) for n in range(16))
    ctx.chan[2].offset = -7
    cand = candidate(True, 802, 300, u=5)
    te = 16 * 512 + 16384 + 32 * 802 + 16 + 5
    assert cand.time(512) == te
    assert zoom.echo_range(ctx, 2, cand, 1000) == te - 1000 + 7 - 900
    coarse = candidate(False, 5, 1, u=-3)
    assert zoom.echo_range(ctx, 0, coarse, 0) == 16 * 512 + 16384 + 256 * 5 + 128 - 3 - 100

    assert [bk.sat19(v) for v in (262143, 262144, -262144, -262145)] == \
        [262143, 262143, -262144, -262144]
    ctx.chan[0].offset = -32768
    ctx.walk = (-32768,) * 16
    far = candidate(False, 703, 1)
    assert zoom.echo_range(ctx, 0, far, 0) == 262143
    ctx.chan[0].offset = 32767
    ctx.walk = (32767,) * 16
    assert zoom.echo_range(ctx, 0, candidate(False, 0, 1), 300000) == -262144


def test_selection_order():
    # zoom peak 100 (centre 3216) is 13 zoom bins before coarse-only 14 (centre 3712)
    items = [candidate(False, 14, 9), candidate(True, 900, 9), candidate(True, 300, 4),
             candidate(False, 20, 12), candidate(True, 100, 9), candidate(False, 2, 3)]
    chosen = bk.select(items, 512)
    assert [(c.zoom, c.pos, c.f) for c in chosen] == \
        [(False, 20, 12), (True, 100, 9), (False, 14, 9), (True, 900, 9)]


def test_selection_ranks_on_f_not_intensity():
    # 128 coarse and 16 zoom shots: the zoom intensities are an eighth of the coarse ones
    items = [candidate(False, 40, 3000, intensity=(128 * 3000) >> 11),
             candidate(True, 1200, 4000, intensity=(16 * 4000) >> 11),
             candidate(False, 90, 1000, intensity=(128 * 1000) >> 11),
             candidate(True, 2000, 2000, intensity=(16 * 2000) >> 11),
             candidate(True, 2400, 500, intensity=(16 * 500) >> 11)]
    by_intensity = sorted(items, key=lambda c: -c.intensity)
    assert [c.pos for c in by_intensity[:4]] == [40, 90, 1200, 2000]
    assert [c.pos for c in bk.select(items, 512)] == [1200, 40, 2000, 90]


def test_selection_equal_f_to_the_earlier_centre():
    items = [candidate(True, 2000, 7), candidate(False, 200, 7), candidate(True, 1000, 7)]
    assert [(c.zoom, c.pos) for c in bk.select(items, 0)] == \
        [(True, 1000), (False, 200), (True, 2000)]


def test_duplicate_gap():
    coarse = 16 * 512 + 16384 + 256 * 100 + 128
    assert zoom.repeats(coarse + 256, coarse) and zoom.repeats(coarse - 256, coarse)
    assert not zoom.repeats(coarse + 257, coarse) and not zoom.repeats(coarse - 257, coarse)
    assert zoom.repeats(coarse, coarse)


@pytest.mark.parametrize("pos, gap, dropped", [
    (795, -272, False), (796, -240, True), (803, -16, True), (804, 16, True), (811, 240, True),
    (812, 272, False)])
def test_duplicate_zoom_peak(pos, gap, dropped):
    # the gap between a zoom and a coarse bin centre is an odd multiple of 16,
    # so 240 and 272 are the reachable edges of the 256 rule
    coarse, peak = candidate(False, 100, 5), candidate(True, pos, 50)
    assert peak.centre(512) - coarse.centre(512) == gap
    chosen = bk.select([coarse, peak, candidate(True, 2000, 40)], 512)
    expect = [(True, 2000), (False, 100)] if dropped else [(True, pos), (True, 2000), (False, 100)]
    assert [(c.zoom, c.pos) for c in chosen] == expect


def test_duplicate_needs_a_coarse_only_echo():
    peaks = [candidate(True, 800, 50), candidate(True, 801, 40)]
    assert [c.pos for c in bk.select(peaks, 512)] == [800, 801]


# =============================================================================
# Column through both passes
# =============================================================================

TARGET = 512 + 1024 + 16 * 100 + 5      # range bin 100, zoom bin 14 of window 788
NEAR   = 512 + 1024 + 16 * 5 + 3        # range bin 5, inside the crosstalk region
REF    = 768 + 512 + 3                  # reference coarse bin 32


def two_pass_column(zoom_shots=16, ctx=None, drop=False):
    ctx = ctx or bk.Context.reset().copy(shots_coarse=16, shots_zoom=16, k=0x20)
    model = bk.ColumnModel(ctx, bk.ColumnInfo(addr=5, seq=7))
    cycle = 0
    for _ in range(ctx.shots_coarse):
        model.add_shot({0: [(cycle + 20, TARGET)], 1: [(cycle + 10, NEAR)],
                        2: [(cycle + 10, NEAR), (cycle + 30, TARGET + 1600)]},
                       [(cycle + 12, REF)])
        cycle += 112
    model.cancel(bk.Canceller(ctx.num_ch), drop=drop)
    for _ in range(zoom_shots):
        model.add_zoom_shot({0: [(cycle + 20, TARGET)], 2: [(cycle + 30, TARGET + 1600)]},
                            [(cycle + 12, REF)])
        cycle += 112
    return model


def test_column_plan_and_zoom_histograms():
    model = two_pass_column()
    plan = model.zoom_plan()
    assert plan.ref_start == 16 * 32 - 24
    assert plan.windows[0] == [(True, 788), (False, 0), (False, 0)]
    assert plan.windows[1] == [(False, 0)] * 3
    assert plan.windows[2] == [(True, 1588), (False, 0), (False, 0)]
    assert plan.windows[3] == [(False, 0)] * 3
    assert [c.pos for c in model.echo_list(1)] == [5] and model.echo_list(0) == []
    assert [c.pos for c in model.echo_list(2)] == [5]
    assert model.hist.zoom_events[0, 14] == 16 and model.hist.zoom_events[0].sum() == 16
    assert model.hist.zoom_events[2, 14] == 16
    assert model.hist.ref_zoom[13] == 16 and model.hist.ref_zoom.sum() == 16
    assert model.hist.event_image(0)[768 + 14] == 16
    assert model.counters[0].offered == 32 and model.counters[bk.REF_LANE].offered == 0
    assert model.errors == []
    assert len(model.zoom_lam_beats(0)) == 48 and model.zoom_lam_beats(0)[0]["amb_sum"] == 0


def test_column_records():
    model = two_pass_column()
    t0 = 16 * REF
    assert model.t0() == t0 and not model.zoom_no_ref()

    # single-bin target: F is flat over three bins, the first one is the peak
    e = cordic_ln(16, 1)
    peak = model.zoom_candidates(0)
    assert [(c.window, c.bin) for c in peak] == [(0, 13)]
    f12 = (0x2000 * e + (1 << 13)) >> 14
    p, q = e - f12, 2 * e - f12 - e
    assert (peak[0].p, peak[0].q, peak[0].mf) == (p, q, e)
    assert peak[0].u == (32 * p + q) // (2 * q)
    # every shot hits bin 14, so it is full and flags the peak on bin 13
    assert peak[0].intensity == (16 * e) >> 11 and peak[0].saturated

    echoes = model.echoes()
    assert sorted(echoes) == [0, 1, 2]
    zoom_time = 16 * 512 + 16384 + 32 * (788 + 13) + 16 + peak[0].u
    assert echoes[0][0].range == zoom_time - t0 and not echoes[0][0].coarse_only
    assert echoes[0][0].saturated
    near = echoes[1][0]
    assert near.coarse_only and near.range == 16 * 512 + 16384 + 256 * 5 + 128 - t0
    # both echoes of channel 2 have the same F, the nearer one comes first
    assert [(r.index, r.coarse_only) for r in echoes[2]] == [(0, True), (1, False)]

    beats = model.beats()
    header = bk.decode_header(beats[0])
    assert (header.column, header.sequence, header.count, header.no_ref) == (5, 7, 4, False)
    assert [(bk.decode_echo(b).channel, bk.decode_echo(b).index) for b in beats[1:]] == \
        [(0, 0), (1, 0), (2, 0), (2, 1)]
    assert bk.check_column(beats) == []


def test_column_offset_and_walk():
    ctx = bk.Context.reset().copy(shots_coarse=16, shots_zoom=16, k=0x20)
    ctx.chan[0].offset = 4096
    ctx.walk = tuple(range(16))
    plain = two_pass_column().echoes()[0][0]
    moved = two_pass_column(ctx=ctx).echoes()[0][0]
    f = two_pass_column().selected(0)[0].f
    assert moved.range == plain.range - 4096 - bk.walk_index(f)


def test_column_without_zoom_shots():
    model = two_pass_column(zoom_shots=0)
    assert model.t0() == 0 and model.zoom_no_ref()
    echoes = model.echoes()
    assert sorted(echoes) == [1, 2]
    assert all(r.coarse_only and r.no_ref for ch in echoes for r in echoes[ch])
    assert echoes[1][0].range == 16 * 512 + 16384 + 256 * 5 + 128
    assert bk.decode_header(model.beats()[0]).count == 2


def test_dropped_and_disabled():
    model = two_pass_column(drop=True)
    assert model.beats() == [] and model.zoom_plan().windows[0] == [(False, 0)] * 3
    assert model.hist.zoom_events.sum() == 0

    ctx = bk.Context.reset().copy(shots_coarse=16, shots_zoom=16, k=0x20)
    ctx.chan[0].enable = False
    model = two_pass_column(ctx=ctx)
    assert model.zoom_plan().windows[0] == [(False, 0)] * 3 and 0 not in model.echoes()


def test_zoom_admission_observed():
    ctx = bk.Context.reset().copy(shots_coarse=16, shots_zoom=16, k=0x20, g=1)
    model = bk.ColumnModel(ctx)
    for shot in range(16):
        model.add_shot({0: [(112 * shot, TARGET)]}, [(112 * shot + 12, REF)])
    base = 112 * 16
    events = {0: [(base + 20, TARGET - 10), (base + 24, TARGET + 20)]}
    with pytest.raises(ValueError):
        model.add_zoom_shot(events)
    result = model.add_zoom_shot(events, observed={0: 1})
    assert result.errors == [] and result.outcomes[0].trunc_bin == 768 + 24
    assert model.hist.zoom_trunc[0, 24] == 1 and model.hist.zoom_events[0, 9] == 1
    with pytest.raises(ValueError):
        model.add_shot({})


def test_unknown_channel_in_zoom():
    model = two_pass_column(zoom_shots=0)
    model.add_zoom_shot({0: [(10_000, TARGET)]}, observed={0: None})
    with pytest.raises(ValueError):
        model.beats()
    assert [bk.decode_echo(b).channel for b in model.known_beats()] == [1, 2]


# =============================================================================
# Target study
# =============================================================================

def test_max_min_share():
    from bk_model.targets import max_min_kept
    assert max_min_kept({0: 20, 1: 20, 2: 2}, 4, 10) == {0: 9, 1: 9, 2: 2}
    assert max_min_kept({0: 30, 1: 5}, 4, 48) == {0: 16, 1: 5}
    assert max_min_kept({0: 9, 1: 9, 2: 9}, 4, 4) == {0: 6, 1: 5, 2: 5}


def test_target_study_runs():
    # one column of 32 trials at 100 m, a run of the study's path and not its figures
    from bk_model import targets
    result = targets.run_column(targets.study_context(), 100.0, 2.0, targets.SEED_BASE)
    ranges = np.array(result.ranges)
    assert not np.isnan(ranges).any() and not any(result.coarse_only)
    assert np.abs(ranges - 100.0).max() < 0.10


def test_column_duplicate_at_window_edge():
    # echoes at range bins 100, 103 and 106 get windows 784, 816 and 848, and
    # bin 106 (centre 852) is not more than 1 ns inside its window
    ctx = bk.Context.reset().copy(shots_coarse=16, shots_zoom=16, k=0x20, dead_time=0)
    model = bk.ColumnModel(ctx)
    cycle = 0

    def events(shot):
        stamps = [1536 + 2 * pos for pos in (804, 828, 852, 876)]
        stamps = stamps if shot % 2 == 0 else stamps[:3]
        return {0: [(cycle + 10 + 4 * n, stamp) for n, stamp in enumerate(stamps)]}

    for shot in range(16):
        model.add_shot(events(shot), [(cycle + 5, REF)])
        cycle += 112
    model.cancel(bk.Canceller(ctx.num_ch))
    assert model.zoom_plan().windows[0] == [(True, 784), (True, 816), (True, 848)]
    assert [c.pos for c in model.echo_list(0)] == [106]
    for shot in range(16):
        model.add_zoom_shot(events(shot), [(cycle + 5, REF)])
        cycle += 112

    peaks = model.zoom_candidates(0)
    coarse = model.echo_list(0)[0]
    assert [c.pos for c in peaks] == [803, 827, 851, 875]
    assert peaks[2].centre(512) - coarse.centre(512) == -16
    chosen = model.selected(0)
    assert [(c.zoom, c.pos) for c in chosen] == [(True, 803), (True, 827), (False, 106),
                                                 (True, 875)]
    records = model.echoes()[0]
    assert [r.coarse_only for r in records] == [False, False, True, False]


def test_column_plan_follows_coarse_offset():
    # equal counts in range bins 100 and 101 leave a flat filter top, and
    # suppression keeps bin 100 alone with u = +128
    ctx = bk.Context.reset().copy(shots_coarse=16, shots_zoom=16, k=0x20, dead_time=0)
    model = bk.ColumnModel(ctx)
    cycle = 0
    for _ in range(16):
        model.add_shot({0: [(cycle + 10, 1536 + 16 * 100 + 5), (cycle + 14, 1536 + 16 * 101 + 5)]},
                       [(cycle + 5, REF)])
        cycle += 112
    model.cancel(bk.Canceller(ctx.num_ch))

    mf = model.coarse_filtered(0).mf
    assert mf[100] == mf[101] > mf[99] == mf[102]
    _, _, u = zoom.interpolate(mf[100], mf[99], mf[101], 128)
    assert u == 128
    assert model.zoom_plan().windows[0] == [(True, 788 + 4), (False, 0), (False, 0)]
    assert model.echo_list(0) == []
