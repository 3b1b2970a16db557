# =============================================================================
# test_range.py : pytest entry for the range estimator and divider tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "range" / "bk_range_pkg.sv",
    RTL / "common" / "bk_div.sv",
    RTL / "common" / "bk_ram_1p.sv",
    RTL / "range" / "bk_range_emit.sv",
    RTL / "range" / "bk_range.sv",
]

TESTS = [
    "interp_signs",
    "t0_cases",
    "sat19_ends",
    "walk_edges",
    "rank_by_f",
    "ordering_ties",
    "equal_intensity",
    "repeat_window",
    "more_than_four",
    "dropped_columns",
    "per_done_periods",
    "back_to_back",
    "random_periods",
    "throughput",
    "reset_midstream",
    "short_dropped",
]

NARROW_TESTS = ["dropped_columns", "back_to_back", "random_periods", "short_dropped"]

DIV_TESTS = ["div_edges", "div_random", "div_back_to_back", "div_reset"]


@pytest.mark.parametrize("testcase", TESTS)
def test_range(testcase):
    run(toplevel="bk_range", sources=SOURCES, test_module="range_tb",
        build_name="range", testcase=testcase)


@pytest.mark.parametrize("testcase", NARROW_TESTS)
def test_range_narrow(testcase):
    run(toplevel="bk_range", sources=SOURCES, test_module="range_tb",
        build_name="range_ch8", testcase=testcase, parameters={"NUM_CH": 8},
        extra_env={"BK_NUM_CH": "8"})


# the interpolation and the reference-time shapes of the range estimator
DIV_SHAPES = {"interp": (33, 27, 8), "t0": (30, 19, 10)}


@pytest.mark.parametrize("shape", sorted(DIV_SHAPES))
@pytest.mark.parametrize("testcase", DIV_TESTS)
def test_div(testcase, shape):
    num_w, den_w, quo_w = DIV_SHAPES[shape]
    run(toplevel="bk_div", sources=[RTL / "common" / "bk_div.sv"], test_module="div_tb",
        build_name=f"div_{shape}", testcase=testcase,
        parameters={"NUM_W": num_w, "DEN_W": den_w, "QUO_W": quo_w},
        extra_env={"BK_DIV_SHAPE": f"{num_w},{den_w},{quo_w}"})
