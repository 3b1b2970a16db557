# =============================================================================
# test_hist.py : pytest entry for the histogram unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

# The cocotb runner hands the simulator this process's sys.path, so the
# testbench folder goes on it here.
HERE = Path(__file__).resolve().parent
for _path in (HERE, HERE.parents[1] / "common"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from bk_runner import REPO, RTL, run  # noqa: E402

PKG = RTL / "pkg" / "bk_pkg.sv"
RAM = RTL / "common" / "bk_ram_2p.sv"
RMW = RTL / "hist" / "bk_hist_rmw.sv"


@pytest.mark.parametrize("eng_ch", [16, 4])
def test_hist(eng_ch):
    run("bk_hist", [PKG, RAM, RMW, RTL / "hist" / "bk_hist.sv"], "hist_tb",
        f"hist/eng{eng_ch}", parameters={"ENG_CH": eng_ch},
        extra_env={"HIST_ENG_CH": str(eng_ch)})


def test_ref_hist():
    run("bk_ref_hist", [PKG, RTL / "hist" / "bk_ref_hist.sv"], "ref_hist_tb",
        "hist/ref")


def test_hist_fv_sim():
    run("bk_hist_fv", [PKG, RAM, RMW, REPO / "formal" / "hist" / "bk_hist_fv.sv"],
        "fv_tb", "hist/fv", parameters={"DEPTH": 4, "BIN_W": 2})
