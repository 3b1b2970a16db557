# =============================================================================
# test_peak.py : pytest entry for the peak detector unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "common" / "bk_div.sv",
    RTL / "peak" / "bk_peak_pkg.sv",
    RTL / "peak" / "bk_peak_mul.sv",
    RTL / "peak" / "bk_peak_nms.sv",
    RTL / "peak" / "bk_peak_keep.sv",
    RTL / "peak" / "bk_peak_plan.sv",
    RTL / "peak" / "bk_peak_echo.sv",
    RTL / "peak" / "bk_peak_intake.sv",
    RTL / "peak" / "bk_peak.sv",
]

TESTS = [
    "worked_example",
    "threshold_boundary",
    "echoes_one_bin_apart",
    "ties_and_plateaus",
    "wide_values",
    "double_talk_flag",
    "dropped_column",
    "disabled_channel",
    "back_to_back_jobs",
    "random_jobs",
    "random_dense",
    "reset_midstream",
    "ref_jobs_ignored",
    "plan_single_echo",
    "plan_shared_window",
    "plan_split_midpoint",
    "plan_four_echoes",
    "plan_crosstalk_region",
    "plan_near_ends",
    "plan_offsets",
    "plan_random",
    "zoom_two_peaks",
    "zoom_window_edges",
    "zoom_invalid_windows",
    "zoom_radius",
    "zoom_saturated_flag",
    "zoom_random",
    "zoom_throughput",
]


PLAN_SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "peak" / "bk_peak_pkg.sv",
    RTL / "peak" / "bk_peak_plan.sv",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_peak(testcase):
    run(toplevel="bk_peak", sources=SOURCES, test_module="peak_tb",
        build_name="peak", testcase=testcase)


@pytest.mark.parametrize("testcase", ["plan_sets", "plan_limits"])
def test_plan(testcase):
    run(toplevel="bk_peak_plan", sources=PLAN_SOURCES, test_module="plan_tb",
        build_name="peak_plan", parameters={"NUM_CH": 4}, testcase=testcase)
