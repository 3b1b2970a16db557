# =============================================================================
# fv_tb.py : random run of the lost-update harness
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

DEPTH = 4
BIN_MAX = 3


@cocotb.test()
async def test_no_lost_update(dut):
    """Random updates and reads on a 4-word, 2-bit-bin memory.

    The harness assertion checks the watched word, and a full count array
    here checks every word read.
    """
    rng = random.Random(21)
    Clock(dut.i_clk, 16, unit="ns").start()
    reads = {}
    checks = 0
    words = 0
    for episode in range(40):
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_upd_valid.value = 0
        dut.i_rd_valid.value = 0
        watch_bank = rng.randrange(2)
        hot = rng.randrange(DEPTH)
        dut.i_watch_bank.value = watch_bank
        dut.i_watch_addr.value = hot
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        counts = [[[0, 0] for _ in range(DEPTH)] for _ in range(2)]
        reads = {}
        cycle = 0
        for _ in range(400):
            await FallingEdge(dut.i_clk)
            busy = int(dut.o_busy.value)
            ready = int(dut.o_init_done.value)
            upd = rd = None
            if ready and rng.random() < 0.85:
                addr = hot if rng.random() < 0.6 else rng.randrange(DEPTH)
                upd = (rng.randrange(2), addr, rng.randrange(2))
            if ready and rng.random() < 0.3:
                bank = watch_bank if rng.random() < 0.5 else rng.randrange(2)
                if not (busy >> bank) & 1 and not (upd and upd[0] == bank):
                    rd = (bank, hot if rng.random() < 0.5 else rng.randrange(DEPTH))
            dut.i_upd_valid.value = int(upd is not None)
            if upd:
                dut.i_upd_bank.value, dut.i_upd_addr.value, dut.i_upd_odd.value = upd
            dut.i_rd_valid.value = int(rd is not None)
            if rd:
                dut.i_rd_bank.value, dut.i_rd_addr.value = rd
            await ReadOnly()
            exp = reads.pop(cycle, None)
            if exp is not None:
                value = int(dut.o_rd_data.value)
                got = [value & BIN_MAX, (value >> 2) & BIN_MAX]
                assert got == exp, f"episode {episode} cycle {cycle}: read {got}, expected {exp}"
                words += 1
            if int(dut.o_check.value):
                checks += 1
            if upd:
                word = counts[upd[0]][upd[1]]
                word[upd[2]] = min(BIN_MAX, word[upd[2]] + 1)
            if rd:
                reads[cycle + 2] = list(counts[rd[0]][rd[1]])
                counts[rd[0]][rd[1]] = [0, 0]
            cycle += 1
    dut._log.info("%d words compared, %d harness checks", words, checks)
    assert checks > 100
