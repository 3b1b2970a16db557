# =============================================================================
# hist_tb.py : bk_hist unit tests
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from hist_model import COUNT_MAX, EV_BINS, EV_PAIRS, TR_BINS, TR_PAIRS
from hist_model import BankState, EngineModel

ENG_CH = int(os.environ.get("HIST_ENG_CH", "16"))
TR_DEPTH = ENG_CH * TR_PAIRS
RD_LAT = 2
# cycles an update stays in the engine after its presentation cycle
UPD_PIPE = 3


def pack_upd(bank, ch, hbin):
    return (bank << 14) | (ch << 10) | hbin


def split_pair(value):
    return value & 0xFFF, (value >> 12) & 0xFFF


class EngineEnv:
    """Drives bk_hist one cycle at a time and checks every output."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = EngineModel(ENG_CH)
        self.bank = BankState(UPD_PIPE)
        self.acq = 0
        self.pending = [0, 0]
        self.cycle = 0
        self.since_reset = 0
        self.reads = {}
        self.stats = {"upd": 0, "tr": 0, "rd": 0, "sat": 0}

    @property
    def ready(self):
        return self.since_reset >= TR_DEPTH

    def idle_inputs(self):
        d = self.dut
        d.i_upd_valid.value = 0
        d.i_upd.value = 0
        d.i_tr_valid.value = 0
        d.i_tr.value = 0
        d.i_rd_valid.value = 0
        d.i_rd_bank.value = 0
        d.i_rd_ch.value = 0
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
        # the cycle in which reset was released counts as the first one
        self.since_reset = 1

    def expected_released(self, upd_banks):
        return self.bank.released(self.cycle, self.ready, self.acq, self.pending, upd_banks)

    async def step(self, upd=None, tr=None, rd=None, done=(0, 0)):
        """One cycle. upd/tr are (bank, ch, bin), rd is (bank, ch, pair)."""
        d = self.dut
        await FallingEdge(d.i_clk)
        d.i_acq_bank.value = self.acq
        d.i_pending.value = self.pending[0] | (self.pending[1] << 1)
        d.i_upd_valid.value = int(upd is not None)
        d.i_upd.value = pack_upd(*upd) if upd else 0
        d.i_tr_valid.value = int(tr is not None)
        d.i_tr.value = pack_upd(*tr) if tr else 0
        d.i_rd_valid.value = int(rd is not None)
        if rd:
            d.i_rd_bank.value, d.i_rd_ch.value, d.i_rd_pair.value = rd
        d.i_bank_done.value = done[0] | (done[1] << 1)
        await ReadOnly()

        upd_banks = {x[0] for x in (upd, tr) if x is not None}
        rel = self.expected_released(upd_banks)
        if rd:
            assert rel[rd[0]], f"testbench read unreleased bank {rd[0]} at {self.cycle}"

        # outputs of this cycle
        n = self.cycle
        assert int(d.o_init_done.value) == int(self.ready), \
            f"o_init_done {int(d.o_init_done.value)} at {self.since_reset} cycles after reset"
        got_rel = int(d.o_released.value)
        assert got_rel == rel[0] | (rel[1] << 1), \
            f"o_released {got_rel:02b}, expected {rel[1]}{rel[0]} at cycle {n}"
        exp_cleared = self.bank.cleared if self.ready else [0, 0]
        got_cleared = int(d.o_cleared.value)
        assert got_cleared == exp_cleared[0] | (exp_cleared[1] << 1), \
            f"o_cleared {got_cleared:02b}, expected {exp_cleared[1]}{exp_cleared[0]} at cycle {n}"
        exp_rd = self.reads.pop(n, None)
        assert int(d.o_rd_valid.value) == int(exp_rd is not None), f"o_rd_valid at cycle {n}"
        if exp_rd is not None:
            got = split_pair(int(d.o_rd_hist.value)) + split_pair(int(d.o_rd_trunc.value))
            assert got == exp_rd[1], \
                f"read {exp_rd[0]} returned {got}, expected {exp_rd[1]} at cycle {n}"

        # apply the inputs to the model
        if upd:
            self.model.add_event(*upd)
            self.stats["upd"] += 1
        if tr:
            self.model.add_trunc(*tr)
            self.stats["tr"] += 1
        if rd:
            vals = self.model.read_clear(*rd)
            self.stats["sat"] += sum(v == COUNT_MAX for v in vals)
            self.reads[n + RD_LAT] = (rd, vals)
            self.stats["rd"] += 1
        if self.ready:
            self.bank.advance(n, self.acq, upd_banks, rd[0] if rd else None, done)
        else:
            self.bank.acq_prev = self.acq
        self.cycle += 1
        self.since_reset += 1

    async def wait_init(self):
        while not self.ready:
            await self.step()

    async def drain(self, cycles=RD_LAT + 2):
        for _ in range(cycles):
            await self.step()

    # stimulus helpers ------------------------------------------------------

    def pick_bin(self, hot, nbins):
        """A bin from the hot set most of the time, otherwise uniform."""
        if hot and self.rng.random() < 0.6:
            ch, word = self.rng.choice(hot)
            return ch, 2 * word + self.rng.randrange(2)
        return self.rng.randrange(ENG_CH), self.rng.randrange(nbins)

    def traffic(self, banks, hot_ev, hot_tr, p_ev=0.8, p_tr=0.4):
        """Generator of (upd, tr) per cycle with same-bin runs."""
        run_ev, run_tr = None, None
        while True:
            upd = tr = None
            if self.rng.random() < p_ev:
                if run_ev and run_ev[1] > 0 and self.rng.random() < 0.8:
                    upd = run_ev[0]
                    run_ev = (upd, run_ev[1] - 1)
                else:
                    ch, b = self.pick_bin(hot_ev, EV_BINS)
                    upd = (self.rng.choice(banks), ch, b)
                    run_ev = (upd, self.rng.randrange(6))
            if self.rng.random() < p_tr:
                if run_tr and run_tr[1] > 0 and self.rng.random() < 0.8:
                    tr = run_tr[0]
                    run_tr = (tr, run_tr[1] - 1)
                else:
                    ch, b = self.pick_bin(hot_tr, TR_BINS)
                    tr = (self.rng.choice(banks), ch, b)
                    run_tr = (tr, self.rng.randrange(6))
            yield upd, tr

    async def read_bank(self, bank, source=None, done_delay=0):
        """Reads every pair of the bank and signals bank done."""
        pairs = [(ch, p) for ch in range(ENG_CH) for p in range(TR_PAIRS)]
        for i, (ch, p) in enumerate(pairs):
            upd, tr = next(source) if source else (None, None)
            last = i == len(pairs) - 1
            done = (int(last and done_delay == 0 and bank == 0),
                    int(last and done_delay == 0 and bank == 1))
            await self.step(upd=upd, tr=tr, rd=(bank, ch, p), done=done)
        for i in range(done_delay):
            upd, tr = next(source) if source else (None, None)
            last = i == done_delay - 1
            done = (int(last and bank == 0), int(last and bank == 1))
            await self.step(upd=upd, tr=tr, done=done)


async def start(dut, seed):
    Clock(dut.i_clk, 16, unit="ns").start()
    env = EngineEnv(dut, seed)
    env.idle_inputs()
    await env.reset()
    return env


@cocotb.test()
async def test_init_sweep(dut):
    """Init sweep timing, cleared flags and all-zero banks after reset."""
    env = await start(dut, 1)
    await env.wait_init()
    assert env.bank.cleared == [1, 1]
    await env.read_bank(1)
    await env.drain()
    env.acq = 1
    await env.step()
    await env.read_bank(0)
    await env.drain()
    dut._log.info("init sweep and zero read of %d pairs checked", env.stats["rd"])


@cocotb.test()
async def test_random_swaps(dut):
    """Hot bins, same-word runs, both banks around swaps, release and clear."""
    env = await start(dut, 2)
    await env.wait_init()
    rng = env.rng
    hot_ev = [(rng.randrange(ENG_CH), rng.randrange(EV_PAIRS)) for _ in range(5)]
    hot_tr = [(rng.randrange(ENG_CH), rng.randrange(TR_PAIRS)) for _ in range(5)]

    for rnd in range(4):
        acq = env.acq
        old = 1 - acq
        src_new = env.traffic([acq], hot_ev, hot_tr)
        if rnd > 0:
            # the previous bank is read and cleared under new-bank traffic
            await env.read_bank(old, src_new, done_delay=rnd % 3)
        for _ in range(300):
            await env.step(*next(src_new))
        while not env.bank.cleared[old]:
            await env.step(*next(src_new))

        # swap, late events of the ending period on the same hot words
        env.acq = old
        env.pending[acq] = 1
        src_both = env.traffic([acq, old], hot_ev, hot_tr, p_ev=0.95, p_tr=0.7)
        for _ in range(250):
            await env.step(*next(src_both))
        upd, tr = next(src_both)
        env.pending[acq] = 0
        await env.step(upd=(acq,) + upd[1:] if upd else None, tr=tr)
        src_only = env.traffic([old], hot_ev, hot_tr)
        for _ in range(8):
            await env.step(*next(src_only))
        assert env.expected_released(set())[acq] == 1

    await env.read_bank(1 - env.acq)
    await env.drain()
    dut._log.info("stats %s", env.stats)


@cocotb.test()
async def test_saturation(dut):
    """Back-to-back hits past 4095 on both halves of one word."""
    env = await start(dut, 3)
    await env.wait_init()
    ch = ENG_CH - 1
    for i in range(6300):
        upd = (0, ch, EV_BINS - 1) if i % 3 else (0, ch, EV_BINS - 2)
        tr = (0, 0, TR_BINS - 1) if i % 5 else None
        await env.step(upd=upd, tr=tr)
    env.acq = 1
    for _ in range(UPD_PIPE + 1):
        await env.step()
    assert env.model.event[0][ch][EV_BINS - 1] == COUNT_MAX
    await env.step(rd=(0, ch, EV_PAIRS - 1))
    await env.step(rd=(0, 0, TR_PAIRS - 1))
    await env.drain()
    assert env.stats["sat"] >= 2


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with updates in flight, then an access in the first ready cycle."""
    env = await start(dut, 4)
    await env.wait_init()
    src = env.traffic([0], [(0, 3)], [(1, 7)], p_ev=1.0, p_tr=1.0)
    for _ in range(500):
        await env.step(*next(src))
    await env.reset(cycles=3)
    await env.wait_init()
    # first cycle after the sweep: an update and a read together
    await env.step(upd=(0, 0, 6), tr=(0, 1, 14), rd=(1, 0, 3))
    for _ in range(20):
        await env.step(*next(src))
    await env.read_bank(1)
    await env.drain()
    env.acq = 1
    await env.step()
    await env.drain(UPD_PIPE + 1)
    await env.read_bank(0)
    await env.drain()
