# =============================================================================
# test_pileup.py : pytest entry for the pile-up unit testbench
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "pileup" / "bk_pileup_pkg.sv",
    RTL / "common" / "bk_skid.sv",
    RTL / "pileup" / "bk_cordic_ln.sv",
    RTL / "pileup" / "bk_pileup_live.sv",
    RTL / "pileup" / "bk_pileup_ambient.sv",
    RTL / "pileup" / "bk_pileup.sv",
]

TESTS = [
    "log_grid",
    "log_random",
    "photon_histograms",
    "arithmetic_limits",
    "full_throughput",
    "reset_midstream",
    "ambient_bias",
    "reference_jobs",
    "zoom_photon",
    "zoom_limits",
    "zoom_throughput",
]


LANE_SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "pileup" / "bk_pileup_pkg.sv",
    RTL / "pileup" / "bk_cordic_ln.sv",
    Path(__file__).resolve().parent / "tb_cordic_ln.sv",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pileup(testcase):
    run(toplevel="bk_pileup", sources=SOURCES, test_module="pileup_tb",
        build_name="pileup", testcase=testcase, parameters={"NUM_CH": 32})


@pytest.mark.parametrize("testcase", ["reference_jobs", "zoom_limits"])
def test_pileup_8ch(testcase):
    run(toplevel="bk_pileup", sources=SOURCES, test_module="pileup_tb",
        build_name="pileup_8", testcase=testcase, parameters={"NUM_CH": 8})


def test_cordic_sweep():
    run(toplevel="tb_cordic_ln", sources=LANE_SOURCES, test_module="cordic_tb",
        build_name="pileup/lane")
