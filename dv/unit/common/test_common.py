# =============================================================================
# test_common.py : pytest entry for the RAM wrapper and skid buffer tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import REPO, RTL, run  # noqa: E402

SOURCES = [
    RTL / "common" / "bk_ram_1p.sv",
    RTL / "common" / "bk_ram_2p.sv",
    RTL / "common" / "bk_skid.sv",
    REPO / "dv" / "unit" / "common" / "tb_common.sv",
]

TESTS = ["ram_1p_random", "ram_2p_random", "skid_random", "skid_reset"]


@pytest.mark.parametrize("testcase", TESTS)
def test_common(testcase):
    run(toplevel="tb_common", sources=SOURCES, test_module="common_tb",
        build_name="common", testcase=testcase)
