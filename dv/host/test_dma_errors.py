# =============================================================================
# test_dma_errors.py : pytest entry for the DMA bus error tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]

# The runner hands this process's sys.path to the simulator as PYTHONPATH.
for _path in (DV, DV / "common", DV / "top", DV / "host", DV / "model"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from bk_runner import BUILD, read_filelist, run  # noqa: E402

NUM_CH = int(os.environ.get("BK_HOST_NUM_CH", "8"))
TB     = [DV / "host" / "bk_axi_delay.sv", DV / "host" / "tb_dtof_host.sv"]

# longest first, so parallel workers finish together
TESTS = [
    "test_dma_error_random_0",
    "test_dma_error_random_1",
    "test_dma_error_random_2",
    "test_dma_error_random_both_0",
    "test_dma_error_random_both_1",
    "test_dma_error_data_first",
    "test_dma_error_data_middle",
    "test_dma_error_data_last",
    "test_dma_error_status_middle",
    "test_dma_error_descriptor_in_flight",
    "test_dma_error_second_error",
    "test_dma_error_descriptor_then_status",
    "test_dma_error_descriptor_waiting",
    "test_dma_error_record_long",
    "test_dma_error_record_beside_export",
    "test_dma_error_unused_read_answered",
    "test_dma_error_unused_read_on_bus",
    "test_dma_error_export_sending",
    "test_dma_error_export_status_sending",
    "test_dma_error_descriptor_beats",
    "test_dma_error_both_rings",
]


def _environment(num_ch):
    paths = [DV, DV / "common", DV / "top", DV / "host", DV / "model"]
    existing = os.environ.get("PYTHONPATH", "")
    return {
        "PYTHONPATH": os.pathsep.join([str(p) for p in paths] + ([existing] if existing else [])),
        "BK_NUM_CH": str(num_ch),
    }


@pytest.mark.parametrize("testcase", TESTS)
def test_dma_errors(testcase):
    build_name = f"dtof_host/ch{NUM_CH}"
    test_dir = BUILD / build_name / "runs" / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    run("tb_dtof_host", read_filelist("bk_dtof_host.f") + TB, "bk_dma_error_tests", build_name,
        parameters={"NUM_CH": NUM_CH}, testcase=testcase,
        extra_env=_environment(NUM_CH), test_dir=test_dir)
