# =============================================================================
# test_model.py : self-tests of the reference model
# =============================================================================

import math
import random

import numpy as np
import pytest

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
# Peak detection
# =============================================================================

def test_threshold_boundary():
    ctx = bk.Context.reset().copy(pre_len_log2=0, k=0x10)
    assert not peak.passes_threshold(ctx, 4096 - 2048, 1, 2048)
    assert peak.passes_threshold(ctx, 4096 - 2048, 2, 2048)
    assert not peak.passes_threshold(ctx, 0, 100, 0)
    assert peak.passes_threshold(ctx, 1, 1, 0)


def test_threshold_against_float():
    rng = random.Random(5)
    for _ in range(3000):
        ctx = bk.Context.reset().copy(pre_len_log2=rng.randrange(7), k=rng.randrange(256))
        length = ctx.pre_len
        amb_sum = rng.randrange(1, 1200 * length)
        lambda_q = rng.randrange(0, 2000)
        live = rng.randrange(1, 4096)
        v = length * lambda_q - amb_sum
        rate, ambient = lambda_q / 2048, amb_sum / (length * 2048)
        margin = (rate - ambient) - ctx.k / 16 * math.sqrt(ambient / live)
        if abs(margin) > 1e-9:
            assert peak.passes_threshold(ctx, v, live, amb_sum) == (margin > 0)


def test_nms_ties():
    ctx = bk.Context.reset().copy(radius=2, k=0)

    # plateau keeps its lowest bin
    out = flat_pileup([0, 5, 9, 9, 3, 0])
    assert [echo.bin for echo in bk.detect(ctx, 0, out, 0)] == [2]

    # a larger value just outside the radius does not suppress
    out = flat_pileup([9, 0, 0, 7, 0, 0, 9])
    assert [echo.bin for echo in bk.detect(ctx, 0, out, 0)] == [0, 3, 6]

    # no-data neighbours take no part
    out = flat_pileup([0, 20, 8, 0], nodata=[1])
    assert [echo.bin for echo in bk.detect(ctx, 0, out, 0)] == [2]

    # four strongest, ties to the lower bin, reported by bin
    out = flat_pileup([5, 0, 0, 8, 0, 0, 5, 0, 0, 9, 0, 0, 5, 0, 0, 5])
    assert [echo.bin for echo in bk.detect(ctx, 0, out, 0)] == [0, 3, 6, 9]

    # last range bin and radius 1
    out = flat_pileup([0] * 702 + [3, 3])
    assert [echo.bin for echo in bk.detect(ctx.copy(radius=1), 0, out, 0)] == [702]


def test_echo_values():
    ctx = bk.Context.reset().copy(pre_len_log2=0, k=0, shots_coarse=128)
    out = flat_pileup([0, 0, 4096], live=50)
    out.sat[66] = True
    echo = bk.detect(ctx, 0, out, 2048)[0]
    v = 4096 - 2048
    assert (echo.bin, echo.v, echo.range, echo.saturated) == (2, v, 2 * 256 + 128, True)
    assert echo.intensity == (128 * v) >> 11 == 128
    assert echo.confidence == math.isqrt(50 * v * v // (2048 * 2048)) == 7
    assert peak.intensity(ctx.copy(shots_coarse=4095), 65535 * 64) == 65535
    assert peak.confidence(ctx, 5, 1, 0) == 255


def test_confidence_against_float():
    rng = random.Random(11)
    for _ in range(3000):
        ctx = bk.Context.reset().copy(pre_len_log2=rng.randrange(7))
        amb_sum = rng.randrange(1, 1 << 16)
        v = rng.randrange(1, 1 << 20)
        live = rng.randrange(1, 4096)
        figure = v * math.sqrt(live) / math.sqrt(amb_sum * ctx.pre_len * 2048)
        result = peak.confidence(ctx, v, live, amb_sum)
        if figure >= 255:
            assert result == 255
        elif abs(figure - round(figure)) > 1e-9:
            assert result == math.floor(figure)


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
    echoes = {5: [peak.PeakEcho(10, 1, 1, 2688, 7, 9, False)],
              2: [peak.PeakEcho(1, 1, 1, 384, 1, 2, True), peak.PeakEcho(4, 1, 1, 1152, 3, 4, False)]}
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
    beats = model.beats()
    header = bk.decode_header(beats[0])
    assert (header.column, header.sequence, header.count) == (3, 1, 4)
    assert [bk.decode_echo(b).range for b in beats[1:]] == [(100 + ch) * 256 + 128 for ch in range(4)]
    assert model.counters[0].offered == 32 and model.counters[bk.REF_LANE].accepted == 16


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
        model.beats()
    beats = model.known_echo_beats()
    assert [bk.decode_echo(b).channel for b in beats] == [1]

    stream = bk.lam_beats(ctx, 1, model.hist)
    assert len(stream) == 384 and stream[-1]["last"] and stream[31]["amb_sum"] == 0
    assert stream[(64 + 136) // 2]["lambda"][0] == bk.cordic_ln(4, 1)
    assert stream[(64 + 136) // 2]["sat"] == [True, False]
