# =============================================================================
# conftest.py : order and time log of the whole suite
# =============================================================================

import os
import sys
import time
from pathlib import Path

import pytest
from xdist import is_xdist_controller

# The long runs start first and the many short unit tests last, so the
# workers of a parallel run finish together. Each entry is the start of a
# node id, and a test takes the rank of the first entry that it matches.
# Within a rank the order of collection is kept.
FIRST = (
    "top/test_top.py::test_top_8ch[",
    "top/test_top.py::test_top_8ch_lanes8[",
    "top/test_top.py::test_top[",

    # The first host test comes ahead of the long unit runs, so that the
    # model it builds is ready when the other host tests reach it. The
    # 32-channel host tests build a model of their own.
    "host/test_host_variant.py::test_host_variant[test_error_data_write]",
    "host/test_host_variant.py::test_host_32ch[",

    # unit runs of a minute or more, longest first
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk32-random_columns]",
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk32-reset_batch]",
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk8w-glass_scene]",
    "unit/seq/test_shot_seq.py::test_shot_seq_long",
    "unit/seq/test_shot_seq.py::test_shot_seq[sweep]",
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk8-glass_scene]",
    "unit/pileup/test_pileup.py::test_cordic_sweep",
    "unit/seq/test_shot_seq.py::test_shot_seq[settings]",
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk8-random_columns]",
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk8w-random_columns]",
    "unit/seq/test_shot_seq.py::test_shot_seq[default]",
    "unit/xtalk/test_xtalk.py::test_xtalk[xtalk32-large_step]",

    "host/test_host_variant.py::",
    "host/test_dma_errors.py::",
)

# wall and CPU seconds of every test, simulator included, one line each
TIME_LOG = os.environ.get("BK_TIME_LOG")


def _rank(item):
    for rank, start in enumerate(FIRST):
        if item.nodeid.startswith(start):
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
