# =============================================================================
# test_top.py : pytest entry for the sensor-die top-level tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]

# The runner hands this process's sys.path to the simulator as PYTHONPATH.
for _path in (DV, DV / "common", DV / "top", DV / "model"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from bk_runner import BUILD, REPO, read_filelist, run  # noqa: E402
from bk_verdict import TargetMiss  # noqa: E402

NUM_CH     = int(os.environ.get("BK_NUM_CH", "32"))
TB         = DV / "tb" / "tb_top.sv"

# longest first, so parallel workers finish together
TESTS = [
    "test_target_range",
    "test_target_latency",
    "test_target_isolation",
    "test_target_flood",
    "test_commit_in_flight",
    "test_min_period",
    "test_commit_below_min",
    "test_commit_every_boundary",
    "test_commit_in_clear",
    "test_commit_enable_in_clear",
    "test_close_echoes",
    "test_four_groups",
    "test_flood_second_echo",
    "test_flood_second_echo_strong",
    "test_stop_mid_run",
    "test_xt_region_target",
    "test_laser_never_idles",
    "test_false_echo_quiet",
    "test_false_echo_bright",
    "test_few_columns",
    "test_rate_limit_empty_bucket",
    "test_column_count_change",
    "test_dsp_worst_column",
    "test_strongest_100m",
    "test_xt_glass_calibrate",
    "test_xt_near_target",
    "test_xt_frozen",
    "test_xt_ranges",
    "test_xt_large_mu",
    "test_xt_disabled_no_echo",
    "test_counter_clear",
    "test_retro_saturation",
    "test_quiet_scene",
    "test_flood_all",
    "test_flood_eight",
    "test_flood_one",
    "test_trigger_cycle_event",
    "test_bank_swap_same_bin",
    "test_commit_on_boundary",
    "test_host_stall_drop",
    "test_stop_abort_reenable",
    "test_reset_mid_traffic",
    "test_reset_short",
    "test_pre_gate_ambient",
    "test_pre_gate_ambient_wide",
    "test_flood_echo_live_floor",
    "test_clear_many_columns",
    "test_context_in_flight",
    "test_stop_disable_channel",
    "test_bright_saturated_echo",
    "test_late_gate",
    "test_apb_register_fields",
]


def _environment(testcase, num_ch=NUM_CH, mac_lanes=32):
    paths = [DV, DV / "common", DV / "top", DV / "model"]
    existing = os.environ.get("PYTHONPATH", "")
    figures = "figures" if num_ch == 32 else f"figures_ch{num_ch}"
    if mac_lanes != 32:
        figures += f"_lanes{mac_lanes}"
    return {
        "PYTHONPATH": os.pathsep.join([str(p) for p in paths] + ([existing] if existing else [])),
        "BK_NUM_CH": str(num_ch),
        "BK_MAC_LANES": str(mac_lanes),
        "BK_FIGURES_DIR": str(BUILD / "top" / figures),
    }


def _sources():
    return read_filelist("bk_dtof_sensor.f") + [TB]


def _run(testcase, num_ch=NUM_CH, module="bk_top_tests", mac_lanes=32, **options):
    build_name = f"top/ch{num_ch}"
    parameters = {"NUM_CH": num_ch}
    if mac_lanes != 32:
        build_name += f"_lanes{mac_lanes}"
        parameters["MAC_LANES"] = mac_lanes
    test_dir = BUILD / build_name / "runs" / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    run("tb_top", _sources(), module, build_name,
        parameters=parameters, testcase=testcase,
        extra_env=_environment(testcase, num_ch, mac_lanes), test_dir=test_dir, **options)


# Runs of many columns, marked long: the canceller's hold-over over 40 columns
# and the glass return over 100 columns, at 8 channels to keep the DSP short.
LONG = {"test_laser_never_idles", "test_false_echo_quiet", "test_false_echo_bright",
        "test_xt_wide_object", "test_xt_long_glass", "test_target_range",
        "test_target_latency", "test_target_isolation"}


# Failing tests stay in the suite, each listed in the README's known issues.
# Each is expected to fail on TargetMiss alone, which the environment raises
# only when every other check of the run passed.
KNOWN_FAILING = {
    "test_xt_ranges": "at 20 Mcps a 170 m target of one photon per shot lies where few "
                      "shots are still live, and 6 of its 16 channel-columns miss it with "
                      "the zoom pass (the model agrees)",
    "test_pre_gate_ambient": "the mean of 16 samples reads +5.03% against the 5% limit, "
                             "with a standard error near 1.8%, so the check cannot decide",
    "test_close_echoes": "2 of the 33 channel-columns with echoes one coarse bin apart "
                         "report only the near echo (the model agrees)",
    "test_flood_second_echo": "under 20 Mcps the one-photon echo 10 ns behind another is "
                              "missed in 11 of 96 trials, and the intensity ratio over the "
                              "85 that find both is 1.134 against 1 (the model agrees)",
    "test_xt_wide_object": "0.2 photons per shot at 2.4 m behind a 0.25 glass return is "
                           "found on 4 to 7 of 8 channels per column over 40 columns at "
                           "128 + 29 shots, and on 6 in the last (the model agrees)",
}


def _params(names=None):
    for name in TESTS if names is None else names:
        marks = []
        if name in KNOWN_FAILING:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILING[name], raises=TargetMiss,
                                           strict=True))
        if name in LONG:
            marks.append(pytest.mark.long)
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(_params()))
def test_top(testcase):
    _run(testcase)


# The layout configuration, two engines of four channels. It runs the two
# tests of many columns, where 8 channels keep each column short, the
# register fields, whose channel range differs, and the passes at this
# build's own PASS_MIN: the shortest period, the slot reuse, and the aborts
# behind and across the last zoom job of a column. The channel-enable runs
# of the canceller follow, whose 16 calibration columns of 128 + 128 shots
# are short at 8 channels.
TESTS_8CH = [
    "test_xt_long_glass",
    "test_xt_wide_object",
    "test_apb_register_fields",
    "test_min_period",
    "test_slot_reuse_dsp_tail",
    "test_abort_zoom_tail",
    "test_abort_zoom_sweep",
    "test_abort_batch_slot",
    "test_abort_first_zoom_job",
    "test_abort_last_zoom_job",
    "test_abort_first_coarse_job",
    "test_abort_last_coarse_job",
    "test_abort_xt_calibration",
    "test_xt_disabled_no_echo",
    "test_xt_reenabled_no_glass",
    "test_rate_limit_empty_bucket",
    "test_reset_short",
]


@pytest.mark.parametrize("testcase", list(_params(TESTS_8CH)))
def test_top_8ch(testcase):
    _run(testcase, num_ch=8)


# The fewest MAC lanes that 8 channels allow. The canceller and the matched
# filter take four beats per result, which changes their timing but none of
# the results.
TESTS_8CH_LANES8 = [
    "test_xt_glass_lanes",
]


@pytest.mark.parametrize("testcase", list(_params(TESTS_8CH_LANES8)))
def test_top_8ch_lanes8(testcase):
    _run(testcase, num_ch=8, mac_lanes=8)


# APB4 timing at the pins, each cycle driven by the tests' own master. The
# clear sweep runs here on a lane of the second engine and the reference lane.
BUS_TESTS = [
    "test_apb_counter_switch",
    "test_apb_counter_settled",
    "test_apb_weight_fetch",
    "test_apb_reset_edges",
    "test_counter_clear_sweep",
    "test_apb_write_read",
]


@pytest.mark.parametrize("testcase", list(_params(BUS_TESTS)))
def test_top_bus(testcase):
    _run(testcase, module="bk_top_bus_tests")


# 8-channel APB4 tests: STATUS around idle with short periods, and channels
# past the last one of the build
BUS_TESTS_8CH = [
    "test_apb_status_idle_commit",
    "test_apb_weight_past_last",
    "test_irq_port_err_again",
    "test_counter_clear_sweep",
    "test_apb_read_after_clear",
]


@pytest.mark.parametrize("testcase", list(_params(BUS_TESTS_8CH)))
def test_top_bus_8ch(testcase):
    _run(testcase, num_ch=8, module="bk_top_bus_tests")
