# =============================================================================
# cordic_tb.py : exhaustive sweep of the log lane
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parent))

import pileup_model as pm  # noqa: E402

LAMBDA_LIMIT = 0.70
PAIRS = 4095 * 4096 // 2
LANES = 8


@cocotb.test()
async def exhaustive_sweep(dut):
    """Every pair 1 <= M <= L <= 4095, bit-exact and against float64."""
    for lane in range(LANES):
        lives = np.arange(lane + 1, 4096, LANES, dtype=np.int64)
        live = np.repeat(lives, lives)
        rest = np.concatenate([np.arange(1, value + 1) for value in lives])
        words = np.stack([live, rest, pm.ln_fixed(live, rest)], axis=1)
        words.astype(">u2").tofile(f"cordic_expected_{lane}.bin")

    dut.i_start.value = 1
    await Timer(1, unit="ns")
    await with_timeout(RisingEdge(dut.o_done), 20, "ms")

    for lane in range(LANES):
        os.remove(f"cordic_expected_{lane}.bin")

    results = int(dut.results.value)
    mismatches = int(dut.mismatches.value)
    first = int(dut.first_mismatch.value)
    error = int(dut.max_error_ppm.value) / 1.0e6
    dut._log.info("%d pairs, %d mismatches, max |lambda - float64| = %.4f LSB at L %d M %d",
                  results, mismatches, error, int(dut.worst_live.value),
                  int(dut.worst_rest.value))
    assert results == PAIRS, f"{results} results for {PAIRS} pairs"
    assert int(dut.order_errors.value) == 0, "pairs out of order, repeated or lost"
    assert int(dut.bypass_errors.value) == 0, "zero bypass gave a value"
    assert mismatches == 0, (f"{mismatches} differ from the bit-exact model, "
                             f"first at L {first >> 12} M {first & 4095}")
    assert error <= LAMBDA_LIMIT
