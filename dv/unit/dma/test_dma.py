# =============================================================================
# test_dma.py : pytest entry for the DMA ring testbench
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import REPO, RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "host" / "bk_dma_pkg.sv",
    RTL / "common" / "bk_ram_2p.sv",
    RTL / "host" / "bk_dma_regs.sv",
    RTL / "host" / "bk_dma_ring.sv",
    RTL / "host" / "bk_dma_axi.sv",
    RTL / "host" / "bk_export.sv",
    REPO / "dv" / "unit" / "dma" / "tb_dma.sv",
]

TESTS = [
    "full_mask_latency_64",
    "full_mask_latency_2",
    "buffer_past_top",
    "latency_limits",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_dma(testcase):
    run(toplevel="tb_dma", sources=SOURCES, test_module="dma_tb", build_name="dma",
        testcase=testcase)
