# =============================================================================
# test_shot_seq.py : pytest entry for the shot sequencer tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from bk_runner import RTL, run  # noqa: E402

SOURCES = [
    RTL / "pkg" / "bk_pkg.sv",
    RTL / "seq" / "bk_seq_lfsr.sv",
    RTL / "seq" / "bk_seq_rate.sv",
    RTL / "seq" / "bk_shot_seq.sv",
    Path(__file__).resolve().parent / "tb_shot_seq.sv",
]

# The free build sets the rate limit out of the way, so the shot timer and
# the dither are seen alone. The long 128-shot runs have builds of their own
# with the default limit, so that they run in parallel.
BUILDS = {
    "free": (dict(MIN_INTERVAL=8, BUCKET_DEPTH=64, REFILL_CYC=2),
             ["spacing_no_dither", "spacing_dither", "boundary_hold",
              "ctx_binding", "ctx_held_to_close", "column_commit", "stop_mid_run",
              "stop_first_period", "stop_in_strobe", "stop_before_strobe",
              "abort_mid_column", "abort_in_zoom", "abort_in_trigger",
              "abort_in_strobe", "abort_in_drain", "idle_cut_short", "enable_in_init",
              "stop_before_first", "reset_mid_run"]),
    "default": ({}, ["rate_one_column", "abort_in_rate_hold", "rate_columns",
                     "rate_empty_boundary", "unequal_counts", "random_run",
                     "reset_one_cycle"]),
    "sweep": ({}, ["no_idle_sweeps"]),
    "settings": ({}, ["idle_settings"]),
    "bucket": (dict(MIN_INTERVAL=224, BUCKET_DEPTH=3, REFILL_CYC=1000),
               ["rate_bucket"]),
}
DEFAULT_RATE = dict(MIN_INTERVAL=224, BUCKET_DEPTH=64, REFILL_CYC=256)

# The long runs use a wrapper that clears the banks and raises the commands
# itself, so Python wakes only in cycles with an event.
LONG_SOURCES = SOURCES[:-1] + [Path(__file__).resolve().parent / "tb_shot_seq_long.sv"]
LONG_TESTS = ["seq_wrap"]


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_shot_seq(build):
    parameters, tests = BUILDS[build]
    rate = {**DEFAULT_RATE, **parameters}
    env = {"BK_SEQ_RATE": ",".join(str(rate[k]) for k in DEFAULT_RATE)}
    run("tb_shot_seq", SOURCES, "unit.seq.shot_seq_tb", f"seq/seq_{build}",
        parameters=parameters, testcase=tests, extra_env=env)


def test_shot_seq_long():
    env = {"BK_SEQ_RATE": ",".join(str(DEFAULT_RATE[k]) for k in DEFAULT_RATE)}
    run("tb_shot_seq_long", LONG_SOURCES, "unit.seq.shot_seq_tb", "seq/seq_long",
        testcase=LONG_TESTS, extra_env=env)
