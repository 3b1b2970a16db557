# =============================================================================
# test_dsp_sched.py : pytest entry for the DSP scheduler tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "dsp" / "bk_dsp_fifo.sv",
    RTL / "dsp" / "bk_dsp_ref.sv",
    RTL / "dsp" / "bk_dsp_reader.sv",
    RTL / "dsp" / "bk_dsp_sched.sv",
]

TESTS = ["order_and_contents", "backpressure", "release_wait",
         "abort_mid_column", "reset_mid_column", "reference_window"]


@pytest.mark.parametrize("num_ch", [8, 32])
def test_dsp_sched(num_ch):
    tests = TESTS if num_ch == 8 else ["order_and_contents"]
    run("bk_dsp_sched", SOURCES, "unit.dsp.dsp_sched_tb", f"seq/dsp_{num_ch}",
        parameters={"NUM_CH": num_ch}, testcase=tests)
