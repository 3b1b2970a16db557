# =============================================================================
# test_export.py : pytest entry for the export path testbench
# =============================================================================

import json
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import BUILD, REPO, read_filelist, run  # noqa: E402

SOURCES = read_filelist("bk_dtof_host.f") + [
    REPO / "dv" / "host" / "bk_axi_delay.sv",
    REPO / "dv" / "unit" / "export" / "tb_export.sv",
]

# latencies of the sweep, cycles on both the read data and the write responses
SWEEP = (16, 32, 64, 96, 128, 192, 224, 256)

# Read and response latencies each side of the full-mask rate limits, and
# whether the export ring must keep up there. The memory model answers no
# sooner than 4 cycles, which stands in for the shortest latency.
SHORTEST = 4
LIMITS = (
    (SHORTEST, 208, True),
    (400, 64, True),
    (SHORTEST, 240, False),
    (420, 64, False),
)

NUM_CH = 32
COLUMNS = 2


def _run(testcase, latency, test_dir=None, extra_env=None):
    run(toplevel="tb_export", sources=SOURCES, test_module="export_tb",
        build_name="export", testcase=testcase, test_dir=test_dir,
        extra_env={"BK_LATENCY": str(latency), "BK_NUM_CH": str(NUM_CH),
                   **(extra_env or {})})


@pytest.mark.parametrize("latency", (64, SHORTEST))
def test_export_no_drop(latency):
    _run("export_no_drop", latency, test_dir=BUILD / "export" / f"no_drop_{latency}")


def test_export_with_records():
    _run("export_with_records", 64, test_dir=BUILD / "export" / "with_records")


# one column per point, logged to build/export/limit_<read>_<response>
@pytest.mark.parametrize("read_latency, resp_latency, keeps_up", LIMITS)
def test_export_latency_limit(read_latency, resp_latency, keeps_up):
    _run("export_latency_limit", read_latency,
         test_dir=BUILD / "export" / f"limit_{read_latency}_{resp_latency}",
         extra_env={"BK_READ_LATENCY": str(read_latency),
                    "BK_RESP_LATENCY": str(resp_latency),
                    "BK_KEEPS_UP": "1" if keeps_up else "0",
                    "BK_COLUMNS": "1"})


# A measurement: each point checks what landed and counts the drops, and the
# table goes to build/export/sweep.txt (about 25 CPU-seconds in all).
def test_export_latency_sweep():
    results = []
    for latency in SWEEP:
        test_dir = BUILD / "export" / f"sweep_{latency}"
        _run("export_latency_point", latency, test_dir=test_dir)
        results.append(json.loads((test_dir / "sweep_point.json").read_text()))
    lines = [f"{'latency':>8} {'landed':>7} {'dropped':>8}"]
    for point in results:
        lines.append(f"{point['latency']:>8} {point['landed']:>7} {point['dropped']:>8}")
    clean = [point["latency"] for point in results if point["dropped"] == 0]
    lines.append(f"largest latency with no drop: "
                 f"{f'{max(clean)} cycles' if clean else 'none of the latencies'} "
                 f"({', '.join(str(latency) for latency in SWEEP)}), "
                 f"{COLUMNS * NUM_CH} channel jobs each")
    text = "\n".join(lines)
    (BUILD / "export" / "sweep.txt").write_text(text + "\n")
    print("\n" + text)
