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
    RTL / "peak" / "bk_peak_pkg.sv",
    RTL / "peak" / "bk_peak_mul.sv",
    RTL / "peak" / "bk_peak_nms.sv",
    RTL / "peak" / "bk_peak_keep.sv",
    RTL / "peak" / "bk_peak_echo.sv",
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
    "back_to_back_columns",
    "random_jobs",
    "random_dense",
    "reset_midstream",
    "other_job_kinds",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_peak(testcase):
    run(toplevel="bk_peak", sources=SOURCES, test_module="peak_tb",
        build_name="peak", testcase=testcase)
