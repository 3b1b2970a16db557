# =============================================================================
# test_dma_errors.py : pytest entry for the DMA bus error tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_host_variant import run_host  # noqa: E402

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
    "test_dma_error_reset_data",
    "test_dma_error_reset_descriptor",
    "test_dma_error_reset_read_ahead",
    "test_dma_error_reset_export_data",
    "test_dma_error_reset_writeback",
    "test_dma_error_reset_export_writeback",
    "test_dma_error_reset_export_descriptor",
    "test_dma_error_reset_record_used",
    "test_dma_error_reset_export_top",
    "test_dma_error_reset_record_top",
    "test_dma_error_reset_export_used",
    "test_dma_error_tail_back_answered",
    "test_dma_error_tail_back_on_bus",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_dma_errors(testcase):
    run_host("bk_dma_error_tests", testcase)
