# =============================================================================
# bk_runner.py : builds a Verilator model and runs cocotb tests on it
# =============================================================================

import os
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]

# A mutant run points BK_RTL_ROOT at a patched copy of rtl/
RTL = Path(os.environ.get("BK_RTL_ROOT", REPO / "rtl"))
BUILD = Path(os.environ.get("BK_BUILD_ROOT", REPO / "build"))

# Verilator options shared by every testbench
BUILD_ARGS = [
    "--assert",
    "--timing",
    "-Wno-fatal",
    "-Wno-WIDTHEXPAND",
    "-Wno-WIDTHTRUNC",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-j", "4",
]


def read_filelist(name):
    """Source list of an .f file under rtl/, paths relative to rtl/."""
    files = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            files.append(RTL / line)
    return files


def run(toplevel, sources, test_module, build_name, parameters=None,
        defines=None, testcase=None, seed=12345, extra_env=None,
        extra_args=None, test_dir=None):
    """Build once per build_name and run test_module; fail on any failed test."""
    build_dir = BUILD / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=BUILD_ARGS + list(extra_args or []),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=False,
    )
    env = {"PYTHONPATH": os.pathsep.join(
        [str(REPO / "dv"), str(REPO / "dv" / "common")]
        + os.environ.get("PYTHONPATH", "").split(os.pathsep))}
    env.update(extra_env or {})
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=test_dir or build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
    )
    _, failed = get_results(results)
    assert failed == 0, f"{failed} cocotb test(s) failed in {test_module}"
