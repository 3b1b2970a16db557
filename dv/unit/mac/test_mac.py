# =============================================================================
# test_mac.py : pytest entry for the MAC array and arbiter tests
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from bk_runner import RTL, run  # noqa: E402

# cycles from a beat being taken to its result (MAC_LAT of the unit document)
MAC_LAT = 5

ARRAY_SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "mac" / "bk_mac_pkg.sv",
    RTL / "mac" / "bk_mac_array.sv",
]
ARB_SOURCES = ARRAY_SOURCES + [RTL / "mac" / "bk_mac_arb.sv"]
MFILT_SOURCES = ARB_SOURCES + [RTL / "mac" / "bk_mfilt.sv", HERE / "tb_mfilt.sv"]

ARRAY_TESTS = [
    "matched_filter_shape",
    "block_fir_shape",
    "adaptation_shape",
    "extreme_operands",
    "guard_bits",
    "random_traffic",
    "back_to_back",
    "array_reset",
]

MFILT_TESTS = [
    "mfilt_jobs",
    "mfilt_back_to_back",
    "mfilt_shared_array",
    "mfilt_dense_sharing",
    "mfilt_reset_mid_job",
    "mfilt_zoom_windows",
    "mfilt_zoom_rate",
]

ARB_TESTS = [
    "arb_random",
    "arb_priority",
    "arb_idle_inside_sequence",
    "arb_reset_while_held",
]


# Failing tests stay in the suite, each with its reason.
KNOWN_FAILING = {}


def _marks(names):
    for name in names:
        marks = []
        if name in KNOWN_FAILING:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILING[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


def _env(lanes):
    return {"BK_MAC_LANES": str(lanes), "BK_MAC_LAT": str(MAC_LAT),
            "PYTHONPATH": str(HERE)}


@pytest.mark.parametrize("lanes", [32, 8, 2])
@pytest.mark.parametrize("testcase", ARRAY_TESTS)
def test_mac_array(testcase, lanes):
    run(toplevel="bk_mac_array", sources=ARRAY_SOURCES, test_module="mac_tb",
        build_name=f"mac/array_{lanes}", parameters={"LANES": lanes},
        testcase=testcase, extra_env=_env(lanes))


@pytest.mark.parametrize("lanes", [32, 8])
@pytest.mark.parametrize("testcase", list(_marks(ARB_TESTS)))
def test_mac_arb(testcase, lanes):
    run(toplevel="bk_mac_arb", sources=ARB_SOURCES, test_module="mac_tb",
        build_name=f"mac/arb_{lanes}", parameters={"LANES": lanes},
        testcase=testcase, extra_env=_env(lanes))


@pytest.mark.parametrize("lanes", [32, 8])
@pytest.mark.parametrize("testcase", list(_marks(MFILT_TESTS)))
def test_mfilt(testcase, lanes):
    run(toplevel="tb_mfilt", sources=MFILT_SOURCES, test_module="mfilt_tb",
        build_name=f"mac/mfilt_{lanes}", parameters={"LANES": lanes},
        testcase=testcase, extra_env=_env(lanes))
