# =============================================================================
# bk_runner.py : builds a Verilator model and runs cocotb tests on it
# =============================================================================

import concurrent.futures
import fcntl
import hashlib
import inspect
import os
import re
import shutil
import sys
import uuid
from pathlib import Path
from xml.etree import ElementTree

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

from bk_verdict import TargetMiss

REPO = Path(__file__).resolve().parents[2]

# A mutant run points BK_RTL_ROOT at a patched copy of rtl/
RTL = Path(os.environ.get("BK_RTL_ROOT", REPO / "rtl"))
BUILD = Path(os.environ.get("BK_BUILD_ROOT", REPO / "build"))

# Coverage builds live in their own folders and write one data file per run
COVERAGE_DIR = os.environ.get("BK_COVERAGE_DIR")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVER = REPO / "dv" / "cover"

# Assertion binds go into every build that holds their target modules
CHECK = REPO / "dv" / "check"

# Compiler cache for the C++ of every model. Every model shares the objects
# of the Verilator runtime, and a model built again in another folder takes
# its own from the cache. A mutant copy gains only the runtime, because the
# generated C++ holds the absolute paths of its sources.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))

# The hot model files are compiled at -O1 in place of Verilator's -Os. The
# top-level tests run as fast on it, and the large models compile in 51% to
# 62% of the CPU time. The setting is appended to MAKEFLAGS, where make takes
# it as a command-line variable that overrides the one in verilated.mk.
OPT_FAST = "-O1"
os.environ["MAKEFLAGS"] = " ".join(
    part for part in (os.environ.get("MAKEFLAGS", ""), f"OPT_FAST={OPT_FAST}") if part)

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
    "--no-public-flat-rw",
]


# Empty models, with and without timing, on which the compiler cache warms
WARM_MODELS = {
    "plain":  "module bk_warm;\nendmodule\n",
    "timing": "module bk_warm;\n  initial #1;\nendmodule\n",
}


def warm_cache():
    """Compile the Verilator runtime into the compiler cache, once for each
    kind of model.

    Builds that start together on an empty cache each compile the runtime,
    about 40 CPU-seconds a time, so a parallel run calls this first.
    """
    if "OBJCACHE" not in os.environ:
        return
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(WARM_MODELS)) as pool:
        for future in [pool.submit(_warm_build, kind) for kind in WARM_MODELS]:
            future.result()


def _warm_build(kind):
    extra_args = COVERAGE_ARGS if COVERAGE_DIR else []
    build_dir = BUILD / "warm" / (f"{kind}_cov" if COVERAGE_DIR else kind)
    build_dir.mkdir(parents=True, exist_ok=True)
    source = build_dir / "bk_warm.sv"
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not source.exists() or source.read_text() != WARM_MODELS[kind]:
            source.write_text(WARM_MODELS[kind])
        get_runner("verilator").build(
            sources=[str(source)],
            hdl_toplevel="bk_warm",
            build_args=BUILD_ARGS + extra_args,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=False,
        )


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
    testcase = _chosen(testcase)
    build_dir = BUILD / build_name
    binds = _check_binds(sources)
    if COVERAGE_DIR:
        build_dir = BUILD / f"{build_name}_cov"
        binds += _binds(COVER, sources)
        extra_args = list(extra_args or []) + COVERAGE_ARGS
    sources = list(sources) + binds
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")

    # Parallel pytest workers share one model, so builds take turns. The lock
    # is named by what is built, so that builds of the same model in other
    # folders also take turns and the later ones find the C++ in the cache.
    with open(_build_lock(toplevel, sources, parameters, defines, extra_args), "w") as lock:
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

    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE_DIR:
        Path(COVERAGE_DIR).mkdir(parents=True, exist_ok=True)
        label = build_name.replace("/", "_") + "_" + _run_name(testcase, test_module)
        data = Path(COVERAGE_DIR) / f"{label}_{uuid.uuid4().hex[:12]}.dat"
        plusargs.append(f"+verilator+coverage+file+{data}")

    # Under pytest the runner exits on a failed test, so a run whose only
    # failures are statistical misses is turned into TargetMiss here.
    results = Path(test_dir).resolve() / "results.xml"
    try:
        runner.test(
            hdl_toplevel=toplevel,
            test_module=test_module,
            testcase=testcase,
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            plusargs=plusargs,
            extra_env=env,
            results_xml=str(results),
        )
    except SystemExit as failure:
        misses = _target_misses(results) if failure.code == 1 else []
        if misses:
            raise TargetMiss("\n".join(misses)) from None
        raise
    _, failed = get_results(results)
    assert failed == 0, f"{failed} cocotb test(s) failed in {test_module}"


def _target_misses(results):
    """Messages of the failed cocotb tests when every one failed on TargetMiss.

    cocotb writes the type of the exception that ended a test into the
    failure element of the results file. A test that failed in any other
    way, or a missing file, gives an empty list.
    """
    if not results.is_file():
        return []
    misses, others = [], 0
    for testcase in ElementTree.parse(results).getroot().iter("testcase"):
        for element in testcase.findall("failure") + testcase.findall("error"):
            if element.get("type") == TargetMiss.__name__:
                misses.append(f"{testcase.get('name')}: {element.get('message')}")
            else:
                others += 1
    return [] if others else misses


def _build_lock(toplevel, sources, parameters, defines, extra_args):
    """Lock file of one model, the same for every folder that builds it."""
    text = repr((toplevel, [str(s) for s in sources], sorted((parameters or {}).items()),
                 sorted((defines or {}).items()), list(extra_args or [])))
    locks = BUILD / "locks"
    locks.mkdir(parents=True, exist_ok=True)
    return locks / f"{hashlib.sha1(text.encode()).hexdigest()[:16]}.lock"


def _chosen(testcase):
    """The cocotb tests of a run that BK_TESTCASES keeps, all when it is unset.

    A mutant row can name single cocotb tests of a pytest test this way. A
    run that keeps none of its tests is skipped, never passed.
    """
    names = [name for name in os.environ.get("BK_TESTCASES", "").split(",") if name]
    if not names:
        return testcase
    if testcase is None:
        return names
    requested = [testcase] if isinstance(testcase, str) else list(testcase)
    kept = [name for name in requested if name in names]
    if not kept:
        pytest.skip("none of the tests named in BK_TESTCASES")
    return kept[0] if isinstance(testcase, str) else kept


def _run_name(testcase, test_module):
    """Name of one run for its coverage data file."""
    if isinstance(testcase, str):
        return testcase
    if testcase:
        return "_".join(testcase)[:80]
    return test_module.replace(".", "_")


def _bind_targets(path):
    return set(re.findall(r"^\s*bind\s+(\w+)", path.read_text(), re.MULTILINE))


def _binds(folder, sources):
    """Bind files of a folder whose target modules are all among the sources."""
    names = {Path(s).stem for s in sources}
    binds = []
    for path in sorted(folder.glob("*.sv")):
        targets = _bind_targets(path)

        # a bind is matched by file name, so a renamed RTL file must not
        # leave its checker out without a word
        missing = {t for t in targets if not any(RTL.rglob(f"{t}.sv"))}
        if missing:
            raise RuntimeError(f"{path.name} binds {', '.join(sorted(missing))}, "
                               f"which no file under {RTL} holds")
        if targets and targets <= names:
            binds.append(path)
    return binds


def _check_binds(sources):
    """Assertion bind files for the sources, after the checkers they instantiate."""
    binds = _binds(CHECK, sources)
    if not binds:
        return []
    shared = [path for path in sorted(CHECK.glob("*.sv")) if not _bind_targets(path)]
    return shared + binds


def _build(runner, toplevel, sources, parameters, defines, extra_args,
           build_dir):
    # A mutant run skips a build without the patched file, whose result is
    # that of the unpatched design.
    patched = os.environ.get("BK_MUTANT_FILE")
    if patched and Path(patched).resolve() not in {Path(s).resolve() for s in sources}:
        pytest.skip(f"{Path(patched).name} is not part of this build")

    # cocotb makes every signal public, which stops most of Verilator's
    # optimisation, so only the top level's own signals are made public
    public = build_dir / "public.vlt"
    text = f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n'
    if not public.exists() or public.read_text() != text:
        public.write_text(text)

    try:
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=BUILD_ARGS + [str(public)] + list(extra_args or []),
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=False,
        )
    except RuntimeError:
        # the mutant runner tells a build error from a failed test by this file
        (build_dir / ".build_failed").write_text("build failed\n")
        raise
