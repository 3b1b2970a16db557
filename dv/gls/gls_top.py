# =============================================================================
# gls_top.py : top-level test on the 8-channel gate-level netlist
# =============================================================================

import os
import re
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]

for _path in (DV, DV / "common", DV / "top", DV / "model"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

import cocotb_tools.runner  # noqa: E402
from bk_runner import BUILD, RTL, run  # noqa: E402

NUM_CH = 8
NETLIST = BUILD / "gls" / "netlist_cells.v"
SRAM_LIST = BUILD / "gls" / "sram_models.txt"
TESTS = ["test_quiet_scene"]

# The netlist names the instances of a generate block with escaped
# identifiers, so the testbench's monitor paths into them are rewritten.
GENERATE_PATH = re.compile(r"\.(g_\w+\[\d+\]\.u_\w+)\.")

# The netlist holds about 570,000 cells. Verilation runs on one thread and
# the C++ compile on two jobs at -O1, so that the build stays near 6 GB
# beside other jobs on a shared machine. cocotb starts make with its own job
# count and passes no make variables, hence the module setting and MAKEFLAGS.
BUILD_JOBS = int(os.environ.get("GLS_BUILD_JOBS", "2"))
GLS_ARGS = [
    "+define+FUNCTIONAL",
    "-Wno-PINNOTFOUND",
    "-Wno-lint",
    "-Wno-style",
    "--verilate-jobs", "1",
    "--output-split", "5000",
    "--output-split-cfuncs", "500",
]


def _testbench():
    text = (DV / "tb" / "tb_top.sv").read_text()
    path = BUILD / "gls" / "tb_top_gls.sv"
    text = GENERATE_PATH.sub(lambda m: f".\\{m.group(1)} .", text)

    # an unchanged file keeps its date, so Verilator can skip the build
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)
    return path


@pytest.mark.parametrize("testcase", TESTS)
def test_gls(testcase):
    if not NETLIST.is_file():
        pytest.fail(f"{NETLIST} is missing, run make gls")
    if not SRAM_LIST.is_file():
        pytest.fail(f"{SRAM_LIST} is missing, run make gls")
    srams = [Path(line) for line in SRAM_LIST.read_text().split()]
    sources = [RTL / "pkg" / "bk_pkg.sv", NETLIST, *srams, _testbench()]
    test_dir = BUILD / "gls" / "runs" / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    paths = [DV, DV / "common", DV / "top", DV / "model"]
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
    run("tb_top", sources, "bk_gls_tests", "gls/top", parameters={"NUM_CH": NUM_CH},
        testcase=testcase, test_dir=test_dir,
        extra_args=GLS_ARGS,
        extra_env={"PYTHONPATH": os.pathsep.join(str(p) for p in paths),
                   "BK_NUM_CH": str(NUM_CH),
                   "BK_FIGURES_DIR": str(BUILD / "gls" / "figures")})
