# =============================================================================
# ref_hist_tb.py : bk_ref_hist unit tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from hist_model import COUNT_MAX, REF_BINS, REF_PAIRS
from hist_model import BankState, RefModel

RD_LAT = 2
# cycles an update stays in the unit after its presentation cycle
UPD_PIPE = 1


class RefEnv:
    """Drives bk_ref_hist one cycle at a time and checks every output."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RefModel()
        self.bank = BankState(UPD_PIPE)
        self.acq = 0
        self.pending = [0, 0]
        self.cycle = 0
        self.reads = {}
        self.stats = {"upd": 0, "rd": 0, "sat": 0}

    def idle_inputs(self):
        d = self.dut
        d.i_upd_valid.value = 0
        d.i_upd.value = 0
        d.i_rd_valid.value = 0
        d.i_rd_bank.value = 0
        d.i_rd_pair.value = 0
        d.i_bank_done.value = 0
        d.i_pending.value = 0
        d.i_acq_bank.value = self.acq

    async def reset(self, cycles=4):
        d = self.dut
        await FallingEdge(d.i_clk)
        d.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(d.i_clk)
        d.i_rst_n.value = 1
        self.model.clear_all()
        self.bank.reset()
        self.bank.acq_prev = self.acq
        self.pending = [0, 0]
        self.reads = {}

    def expected_released(self, upd_banks):
        return self.bank.released(self.cycle, True, self.acq, self.pending, upd_banks)

    async def step(self, upd=None, rd=None, done=(0, 0)):
        """One cycle. upd is (bank, bin), rd is (bank, pair)."""
        d = self.dut
        await FallingEdge(d.i_clk)
        d.i_acq_bank.value = self.acq
        d.i_pending.value = self.pending[0] | (self.pending[1] << 1)
        d.i_upd_valid.value = int(upd is not None)
        d.i_upd.value = (upd[0] << 7) | upd[1] if upd else 0
        d.i_rd_valid.value = int(rd is not None)
        if rd:
            d.i_rd_bank.value, d.i_rd_pair.value = rd
        d.i_bank_done.value = done[0] | (done[1] << 1)
        await ReadOnly()

        upd_banks = {upd[0]} if upd else set()
        rel = self.expected_released(upd_banks)
        if rd:
            assert rel[rd[0]], f"testbench read unreleased bank {rd[0]} at {self.cycle}"

        n = self.cycle
        got_rel = int(d.o_released.value)
        assert got_rel == rel[0] | (rel[1] << 1), \
            f"o_released {got_rel:02b}, expected {rel[1]}{rel[0]} at cycle {n}"
        got_cleared = int(d.o_cleared.value)
        exp_cleared = self.bank.cleared
        assert got_cleared == exp_cleared[0] | (exp_cleared[1] << 1), \
            f"o_cleared {got_cleared:02b}, expected {exp_cleared[1]}{exp_cleared[0]} at cycle {n}"
        exp_rd = self.reads.pop(n, None)
        assert int(d.o_rd_valid.value) == int(exp_rd is not None), f"o_rd_valid at cycle {n}"
        if exp_rd is not None:
            value = int(d.o_rd_hist.value)
            got = (value & 0xFFF, value >> 12)
            assert got == exp_rd[1], \
                f"read {exp_rd[0]} returned {got}, expected {exp_rd[1]} at cycle {n}"

        if upd:
            self.model.add(*upd)
            self.stats["upd"] += 1
        if rd:
            vals = self.model.read_clear(*rd)
            self.stats["sat"] += sum(v == COUNT_MAX for v in vals)
            self.reads[n + RD_LAT] = (rd, vals)
            self.stats["rd"] += 1
        self.bank.advance(n, self.acq, upd_banks, rd[0] if rd else None, done)
        self.cycle += 1

    async def drain(self, cycles=RD_LAT + 2):
        for _ in range(cycles):
            await self.step()

    def traffic(self, banks, hot, p_upd=0.8):
        run = None
        while True:
            upd = None
            if self.rng.random() < p_upd:
                if run and run[1] > 0 and self.rng.random() < 0.8:
                    upd = run[0]
                    run = (upd, run[1] - 1)
                else:
                    rbin = self.rng.choice(hot) if self.rng.random() < 0.6 \
                        else self.rng.randrange(REF_BINS)
                    upd = (self.rng.choice(banks), rbin)
                    run = (upd, self.rng.randrange(6))
            yield upd

    async def read_bank(self, bank, source=None, done_delay=0):
        for p in range(REF_PAIRS):
            upd = next(source) if source else None
            last = p == REF_PAIRS - 1 and done_delay == 0
            await self.step(upd=upd, rd=(bank, p),
                            done=(int(last and bank == 0), int(last and bank == 1)))
        for i in range(done_delay):
            upd = next(source) if source else None
            last = i == done_delay - 1
            await self.step(upd=upd, done=(int(last and bank == 0), int(last and bank == 1)))


async def start(dut, seed):
    Clock(dut.i_clk, 16, unit="ns").start()
    env = RefEnv(dut, seed)
    env.idle_inputs()
    await env.reset()
    return env


@cocotb.test()
async def test_random_swaps(dut):
    """Hot bins, same-bin runs, both banks around swaps, release and clear."""
    env = await start(dut, 11)
    await env.read_bank(1)
    hot = [env.rng.randrange(REF_BINS) for _ in range(4)]
    for rnd in range(8):
        acq = env.acq
        old = 1 - acq
        src_new = env.traffic([acq], hot)
        if rnd > 0:
            await env.read_bank(old, src_new, done_delay=rnd % 3)
        for _ in range(200):
            await env.step(upd=next(src_new))
        while not env.bank.cleared[old]:
            await env.step(upd=next(src_new))
        env.acq = old
        env.pending[acq] = 1
        src_both = env.traffic([acq, old], hot, p_upd=0.95)
        for _ in range(100):
            await env.step(upd=next(src_both))
        env.pending[acq] = 0
        await env.step(upd=(acq, hot[0]))
        for _ in range(4):
            await env.step(upd=next(env.traffic([old], hot)))
        assert env.expected_released(set())[acq] == 1
    await env.read_bank(1 - env.acq)
    await env.drain()
    dut._log.info("stats %s", env.stats)


@cocotb.test()
async def test_saturation(dut):
    """Back-to-back hits past 4095 on one bin, the pair neighbour below it."""
    env = await start(dut, 12)
    for i in range(6300):
        await env.step(upd=(0, REF_BINS - 1) if i % 3 else (0, REF_BINS - 2))
    env.acq = 1
    await env.drain(UPD_PIPE + 2)
    await env.step(rd=(0, REF_PAIRS - 1))
    await env.drain()
    assert env.stats["sat"] == 1


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset clears the counts, and an access in the first cycle after it."""
    env = await start(dut, 13)
    env.pending[1] = 1
    src = env.traffic([0, 1], [5, 6], p_upd=1.0)
    for _ in range(300):
        await env.step(upd=next(src))
    await env.reset(cycles=2)
    await env.step(upd=(0, 9), rd=(1, 4))
    await env.read_bank(1)
    env.acq = 1
    await env.drain(UPD_PIPE + 2)
    await env.read_bank(0)
    await env.drain()
