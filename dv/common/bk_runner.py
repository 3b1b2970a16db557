# =============================================================================
# bk_runner.py : builds a Verilator model and runs cocotb tests on it
# =============================================================================

import fcntl
import inspect
import os
import sys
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
        if line.startswith("-f "):
            files += read_filelist(line[3:].strip())
        elif line and not line.startswith("+") and not line.startswith("-"):
            files.append(RTL / line)
    return files


def run(toplevel, sources, test_module, build_name, parameters=None,
        defines=None, testcase=None, seed=12345, extra_env=None,
        extra_args=None, test_dir=None):
    """Build once per build_name and run test_module; fail on any failed test."""
    build_dir = BUILD / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")

    # parallel pytest workers share one model, so builds take turns
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        _build(runner, toplevel, sources, parameters, defines, extra_args,
               build_dir)

    # caller's paths first, then dv/ and dv/common
    extra_env = dict(extra_env or {})
    paths = [p for p in extra_env.pop("PYTHONPATH", "").split(os.pathsep) if p]
    paths.append(str(Path(inspect.stack()[1].filename).resolve().parent))
    paths += [str(REPO / "dv"), str(REPO / "dv" / "common"), str(REPO / "dv" / "model")]
    paths += [p for p in os.environ.get("PYTHONPATH", "").split(os.pathsep) if p]
    env = {"PYTHONPATH": os.pathsep.join(paths)}

    # the runner hands sys.path to the simulator as its PYTHONPATH
    for path in reversed(paths):
        if path not in sys.path:
            sys.path.insert(0, path)
    env.update(extra_env)

    # one run folder per test, so parallel runs keep their own results
    if test_dir is None:
        name = testcase if isinstance(testcase, str) else test_module
        test_dir = build_dir / f"run_{name}"
    Path(test_dir).mkdir(parents=True, exist_ok=True)

    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=test_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
    )
    _, failed = get_results(results)
    assert failed == 0, f"{failed} cocotb test(s) failed in {test_module}"


def _build(runner, toplevel, sources, parameters, defines, extra_args,
           build_dir):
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
