# =============================================================================
# test_dma_port.py : pytest entry for the DMA port and restart cases
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [RTL / name for name in (
    "pkg/bk_pkg.sv", "host/bk_dma_pkg.sv", "common/bk_ram_2p.sv",
    "host/bk_dma_regs.sv", "host/bk_dma_ring.sv", "host/bk_dma_axi.sv",
    "host/bk_export.sv", "host/bk_dma.sv")]

TESTS = ["awready_independent", "awready_after_wvalid", "restart_during_refused_drain",
         "restart_then_late_column"]


@pytest.mark.parametrize("testcase", TESTS)
def test_dma_port(testcase):
    run(toplevel="bk_dma", sources=SOURCES, test_module="dma_port_tb",
        build_name="dma_port", testcase=testcase, parameters={"NUM_CH": 8})
