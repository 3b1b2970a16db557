# =============================================================================
# test_top_reset.py : pytest entry for the reset outputs of the sensor die
# =============================================================================

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for _path in (DV, DV / "common", DV / "top"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from bk_runner import read_filelist, run  # noqa: E402

NUM_CH = 8


# Runs on the 8-channel build of the top-level tests, so it adds no build.
def test_trigger_low_in_reset():
    run("tb_top", read_filelist("bk_dtof_sensor.f") + [DV / "tb" / "tb_top.sv"],
        "bk_top_reset_tests", f"top/ch{NUM_CH}", parameters={"NUM_CH": NUM_CH},
        testcase="test_trigger_low_in_reset")


def test_reset_one_cycle():
    run("tb_top", read_filelist("bk_dtof_sensor.f") + [DV / "tb" / "tb_top.sv"],
        "bk_top_reset_tests", f"top/ch{NUM_CH}", parameters={"NUM_CH": NUM_CH},
        testcase="test_reset_one_cycle")
