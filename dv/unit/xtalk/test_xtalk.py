# =============================================================================
# test_xtalk.py : pytest entry for the crosstalk canceller unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[2]
for _path in (DV, DV / "common", DV / "model"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from bk_runner import RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "common" / "bk_ram_1p.sv",
    RTL / "common" / "bk_ram_2p.sv",
    RTL / "common" / "bk_skid.sv",
    RTL / "mac" / "bk_mac_pkg.sv",
    RTL / "xtalk" / "bk_xtalk_pkg.sv",
    RTL / "mac" / "bk_mac_array.sv",
    RTL / "mac" / "bk_mac_arb.sv",
    RTL / "xtalk" / "bk_xtalk_wstore.sv",
    RTL / "xtalk" / "bk_xtalk_norm.sv",
    RTL / "xtalk" / "bk_xtalk_batch.sv",
    RTL / "xtalk" / "bk_xtalk_issue.sv",
    RTL / "xtalk" / "bk_xtalk_stream.sv",
    RTL / "xtalk" / "bk_xtalk_control.sv",
    RTL / "xtalk" / "bk_xtalk.sv",
    HERE / "bk_xtalk_tb.sv",
]

BUILDS = {
    "xtalk32": {"NUM_CH": 32, "LANES": 32},
    "xtalk8w": {"NUM_CH": 8, "LANES": 32},
    "xtalk8": {"NUM_CH": 8, "LANES": 8},
}

CASES = [
    ("xtalk32", "random_columns"),
    ("xtalk32", "large_step"),
    ("xtalk32", "backpressure"),
    ("xtalk8w", "random_columns"),
    ("xtalk8w", "glass_scene"),
    ("xtalk8w", "freezes"),
    ("xtalk8w", "reset_midcolumn"),
    ("xtalk8", "random_columns"),
    ("xtalk8", "glass_scene"),
    ("xtalk8", "backpressure"),
    ("xtalk32", "zoom_passthrough"),
    ("xtalk8", "zoom_passthrough"),
    ("xtalk32", "one_channel"),
    ("xtalk8w", "one_channel"),
    ("xtalk8", "one_channel"),
    ("xtalk32", "reset_batch"),
    ("xtalk8w", "reset_batch"),
    ("xtalk8", "reset_batch"),
    ("xtalk32", "disabled_channel"),
    ("xtalk8w", "disabled_channel"),
    ("xtalk8", "disabled_channel"),
]


@pytest.mark.parametrize("build, testcase", CASES)
def test_xtalk(build, testcase):
    parameters = BUILDS[build]
    run(toplevel="bk_xtalk_tb", sources=SOURCES, test_module="xtalk_tb", build_name=build,
        parameters=parameters, testcase=testcase,
        extra_env={"BK_NUM_CH": str(parameters["NUM_CH"])})
