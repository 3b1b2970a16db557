# =============================================================================
# test_ingress.py : pytest entry for the ingress unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "ingress" / "bk_ingress_lane.sv",
    RTL / "ingress" / "bk_ingress_ref.sv",
    RTL / "ingress" / "bk_ingress.sv",
]

TESTS = [
    "entry_records_directed",
    "trigger_cycle_attribution",
    "error_counters",
    "zoom_and_disabled",
    "reset_midstream",
    "random_shots",
    "zoom_window_edges",
    "zoom_entry_records",
    "zoom_invalid_and_disabled",
    "zoom_reference_window",
    "zoom_queue_depth",
    "random_zoom_shots",
    "counter_clear_sweep",
    "counter_clear_read",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ingress(testcase):
    run(toplevel="bk_ingress", sources=SOURCES, test_module="ingress_tb",
        build_name="ingress", parameters={"NUM_CH": 32}, testcase=testcase)


# The layout configuration: the lanes that exist at 8 channels
TESTS_8 = [
    "error_counters",
    "trigger_cycle_attribution",
    "random_shots",
    "zoom_window_edges",
    "zoom_entry_records",
    "zoom_invalid_and_disabled",
    "zoom_reference_window",
    "zoom_queue_depth",
    "random_zoom_shots",
    "counter_clear_sweep",
    "counter_clear_read",
]


@pytest.mark.parametrize("testcase", TESTS_8)
def test_ingress_8(testcase):
    run(toplevel="bk_ingress", sources=SOURCES, test_module="ingress_tb",
        build_name="ingress/n8", parameters={"NUM_CH": 8}, testcase=testcase,
        extra_env={"BK_NUM_CH": "8"})
