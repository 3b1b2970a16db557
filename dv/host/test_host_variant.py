# =============================================================================
# test_host_variant.py : pytest entry for the host-attached variant tests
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
    "test_error_data_write",
    "test_error_export_data",
    "test_error_export_descriptor",
    "test_error_export_writeback",
    "test_error_status_writeback",
    "test_error_descriptor_read",
    "test_error_used_descriptor",
    "test_export_abort_sweep",
    "test_error_export_used",
    "test_tail_past_head",
    "test_irq_clear_event_cycle",
    "test_ring_geometry_busy",
    "test_reset_first_cycle",
    "test_run_cleared_read_waiting",
    "test_ring_moved_during_drain",
    "test_tail_back_read_waiting",
    "test_tail_back_take_cycle",
    "test_export_run_cleared_waiting",
    "test_ring_stall_drops",
    "test_run_cleared",
    "test_reset_mid_burst",
    "test_reset_short",
    "test_export_drops",
    "test_export_mask_change",
    "test_export_histograms",
    "test_records_in_order",
    "test_top_of_space_record",
    "test_latency_full_mask",
    "test_top_of_space_export",
    "test_ring_wrap_record",
    "test_ring_wrap_export",
    "test_axil_register_map",
    "test_axil_register_fields",
    "test_axil_handshakes",
    "test_axil_read_in_flight",
    "test_axil_read_write_cycles",
]


def _environment(num_ch):
    paths = [DV, DV / "common", DV / "top", DV / "host", DV / "model"]
    existing = os.environ.get("PYTHONPATH", "")
    return {
        "PYTHONPATH": os.pathsep.join([str(p) for p in paths] + ([existing] if existing else [])),
        "BK_NUM_CH": str(num_ch),
    }


def run_host(module, testcase, num_ch=NUM_CH):
    """One cocotb test of a module on the host-attached top."""
    build_name = f"dtof_host/ch{num_ch}"
    test_dir = BUILD / build_name / "runs" / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    run("tb_dtof_host", read_filelist("bk_dtof_host.f") + TB, module, build_name,
        parameters={"NUM_CH": num_ch}, testcase=testcase,
        extra_env=_environment(num_ch), test_dir=test_dir)


@pytest.mark.parametrize("testcase", TESTS)
def test_host_variant(testcase):
    run_host("bk_host_tests", testcase)


# The full build of 32 channels: every channel exported beside the record
# ring, and the record ring wrapping on its own
TESTS_32CH = [
    "test_latency_full_mask",
    "test_records_in_order",
]


@pytest.mark.parametrize("testcase", TESTS_32CH)
def test_host_32ch(testcase):
    run_host("bk_host_tests", testcase, num_ch=32)


# AXI4-Lite timing at the pins, each cycle driven by the tests' own master
BUS_TESTS = [
    "test_axil_status_idle_commit",
    "test_axil_random_cycles",
    "test_axil_same_register",
    "test_axil_read_hold",
    "test_axil_page_switch",
    "test_axil_read_after_clear",
    "test_axil_clear_sweep",
]


@pytest.mark.parametrize("testcase", BUS_TESTS)
def test_host_bus(testcase):
    run_host("bk_host_bus_tests", testcase)
