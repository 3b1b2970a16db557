# =============================================================================
# conftest.py : order and time log of the whole suite
# =============================================================================

import os
import sys
import time
from pathlib import Path

import pytest
from xdist import is_xdist_controller

# The long top-level runs start first and the many short unit tests last,
# so the workers of a parallel run finish together. Within a group the
# order of collection is kept.
FIRST = (("test_top.py", "test_top_8ch"),
         ("test_top.py", "test_top"),
         ("test_host_variant.py", None))

# wall and CPU seconds of every test, simulator included, one line each
TIME_LOG = os.environ.get("BK_TIME_LOG")


def _rank(item):
    for rank, (file_name, function) in enumerate(FIRST):
        if item.path.name == file_name and function in (None, item.originalname):
            return rank
    return len(FIRST)


def pytest_collection_modifyitems(config, items):
    items.sort(key=_rank)


# The workers of a parallel run start only once the compiler cache holds the
# Verilator runtime, so that their first builds do not each compile it.
def pytest_sessionstart(session):
    if not is_xdist_controller(session):
        return
    sys.path.insert(0, str(Path(__file__).resolve().parent / "common"))
    import bk_runner

    bk_runner.warm_cache()


def _cpu_seconds():
    usage = os.times()
    return usage.user + usage.system + usage.children_user + usage.children_system


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    if not TIME_LOG:
        yield
        return
    wall, cpu = time.monotonic(), _cpu_seconds()
    yield
    line = f"{item.nodeid}\t{time.monotonic() - wall:.1f}\t{_cpu_seconds() - cpu:.1f}\n"
    with open(TIME_LOG, "a") as handle:
        handle.write(line)
