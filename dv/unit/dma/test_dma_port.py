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

# Failing tests stay in the suite, each listed in the README's known issues.
KNOWN_FAILING = {
    "awready_after_wvalid": "the write data channel waits for the address handshake, so a "
                            "subordinate that waits for WVALID before AWREADY deadlocks",
    "restart_during_refused_drain": "the ring's stop flag clears only in an idle cycle, so the "
                                    "column that starts in the first idle cycle after a "
                                    "refused drain is dropped although the ring was restarted",
}

TESTS = ["awready_independent", "awready_after_wvalid", "restart_during_refused_drain",
         "restart_then_late_column"]


def _params():
    for name in TESTS:
        marks = []
        if name in KNOWN_FAILING:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILING[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(_params()))
def test_dma_port(testcase):
    run(toplevel="bk_dma", sources=SOURCES, test_module="dma_port_tb",
        build_name="dma_port", testcase=testcase, parameters={"NUM_CH": 8})
