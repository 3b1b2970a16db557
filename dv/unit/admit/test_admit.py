# =============================================================================
# test_admit.py : pytest entry for the admission unit testbench
# =============================================================================

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(DV / "common"))
sys.path.insert(0, str(DV))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "admit" / "bk_admit_pkg.sv",
    RTL / "admit" / "bk_admit_pick.sv",
    RTL / "admit" / "bk_admit_fifo.sv",
    RTL / "admit" / "bk_admit_lane.sv",
    RTL / "admit" / "bk_admit.sv",
]


@pytest.mark.parametrize("eng_ch,ch_base", [(16, 16), (4, 4)])
def test_admit(eng_ch, ch_base):
    run(
        toplevel="bk_admit",
        sources=SOURCES,
        test_module="unit.admit.admit_tb",
        build_name=f"admit/e{eng_ch}",
        parameters={"ENG_CH": eng_ch, "CH_BASE": ch_base},
        extra_env={"ADMIT_ENG_CH": str(eng_ch), "ADMIT_CH_BASE": str(ch_base)},
    )
