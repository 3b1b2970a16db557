# =============================================================================
# test_host.py : pytest entry for the host unit testbench
# =============================================================================

import sys
from pathlib import Path

import pytest

# The cocotb runner hands the simulator this process's sys.path, so the
# shared model package goes on it here.
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bk_runner import REPO, RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "common" / "bk_ram_2p.sv",
    RTL / "host" / "bk_host_regs.sv",
    RTL / "host" / "bk_rec_buf.sv",
    RTL / "host" / "bk_host.sv",
    RTL / "host" / "bk_apb_slave.sv",
    REPO / "dv" / "unit" / "host" / "tb_host.sv",
]

TESTS = [
    "reset_values",
    "register_strobes",
    "unmapped_addresses",
    "counters_and_commands",
    "commit_at_boundary",
    "commit_waits_for_slot",
    "commit_refused",
    "commit_at_minimum",
    "low_clamps",
    "irq_w1c",
    "column_full",
    "back_to_back",
    "drop_when_full",
    "start_on_release",
    "end_drop",
    "lost_columns",
    "stall_then_backpressure",
    "random_columns",
    "protocol_fault",
    "random_faults",
    "kept_column_faults",
    "dropped_column_faults",
    "stray_records",
    "xt_context",
    "zoom_fields",
    "cal_handshake",
    "weight_readback",
    "reset_midstream",
    "first_cycle_write",
    "first_cycle_read",
    "first_cycle_unmapped",
    "read_after_write",
    "unmapped_read_error",
    "counter_clear_timing",
]


# register and counter tests repeated at the layout channel count
TESTS_8CH = [
    "reset_values",
    "register_strobes",
    "unmapped_addresses",
    "counters_and_commands",
    "commit_at_boundary",
    "commit_refused",
    "commit_at_minimum",
    "low_clamps",
    "irq_w1c",
    "column_full",
    "lost_columns",
    "protocol_fault",
    "xt_context",
    "zoom_fields",
    "cal_handshake",
    "weight_readback",
    "read_after_write",
    "unmapped_read_error",
    "counter_clear_timing",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_host(testcase):
    run(toplevel="tb_host", sources=SOURCES, test_module="host_tb",
        build_name="host", testcase=testcase)


@pytest.mark.parametrize("testcase", TESTS_8CH)
def test_host_8ch(testcase):
    run(toplevel="tb_host", sources=SOURCES, test_module="host_tb",
        build_name="host/ch8", parameters={"NUM_CH": 8}, testcase=testcase,
        extra_env={"BK_NUM_CH": "8"})
