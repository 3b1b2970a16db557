# =============================================================================
# bk_gls_tests.py : top-level tests run on the gate-level netlist
# =============================================================================

import cocotb

import bk_top_tests

# The environment of a test is taken from its call to conclude, so the count
# of compared columns and beats can be recorded once the test has passed.
_environments = []
_conclude = bk_top_tests.conclude


async def _conclude_kept(env, *args, **kwargs):
    _environments.append(env)
    await _conclude(env, *args, **kwargs)


bk_top_tests.conclude = _conclude_kept


async def _run_counted(dut, test, name):
    _environments.clear()
    await test.func(dut)
    compared = sorted(seq for env in _environments for seq in env.sb.compared)
    beats = [len(env.sb.received[seq]) for env in _environments for seq in env.sb.compared]
    bk_top_tests.record_figures(f"gls_{name}", {
        "columns_compared": len(compared),
        "beats_compared": sum(beats),
        "echo_records_compared": sum(beats) - len(beats),
    })
    dut._log.info("gate level: %d columns, %d beats equal to the model", len(compared), sum(beats))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_quiet_scene(dut):
    await _run_counted(dut, bk_top_tests.test_quiet_scene, "quiet_scene")
