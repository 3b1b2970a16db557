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
    RTL.parent / "dv" / "unit" / "seq" / "tb_shot_seq.sv",
]

# The free build sets the rate limit out of the way, so the shot timer and
# the dither are seen alone.
BUILDS = {
    "free": (dict(MIN_INTERVAL=8, BUCKET_DEPTH=64, REFILL_CYC=2),
             ["spacing_no_dither", "spacing_dither", "boundary_hold",
              "ctx_binding", "column_wrap", "stop_mid_column",
              "stop_in_strobe", "stop_before_strobe", "abort_mid_column",
              "abort_in_trigger", "abort_in_strobe", "enable_in_init",
              "stop_before_first", "reset_mid_run"]),
    "default": ({}, ["rate_one_column", "rate_two_columns", "random_run"]),
    "bucket": (dict(MIN_INTERVAL=224, BUCKET_DEPTH=3, REFILL_CYC=1000),
               ["rate_bucket"]),
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_shot_seq(build):
    parameters, tests = BUILDS[build]
    run("tb_shot_seq", SOURCES, "unit.seq.shot_seq_tb", f"seq/seq_{build}",
        parameters=parameters, testcase=tests)
