# =============================================================================
# mac_tb.py : tests of the folded MAC array and its arbiter
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from mac_model import (HALVES, ACC_W, SUM_W, Beat, MacModel, beats_per_output,
                       block_fir_reference, fir_beats, matched_filter_reference,
                       pack_ctl, pack_lanes, unpack_lanes)

LANES   = int(os.environ.get("BK_MAC_LANES", "32"))
MAC_LAT = int(os.environ.get("BK_MAC_LAT", "5"))
S16_MIN = -32768
S16_MAX = 32767


# =============================================================================
# Harness
# =============================================================================

class Harness:
    """Drives one client port per cycle and checks every result against the model.

    A cycle is counted at each falling edge. Inputs are driven there and
    sampled at the next rising edge. A result is due MAC_LAT cycles after the
    cycle of the beat that closes its half.
    """

    def __init__(self, dut, clients=1, seed=1):
        self.dut = dut
        self.clients = clients
        self.rng = random.Random(seed)
        self.model = MacModel(LANES)
        self.cycle = 0
        self.due = []          # (cycle, client, Result)
        self.faults = []
        self.results = 0
        self.owner = None      # client holding the array, arbiter only
        self.open = 0          # halves opened by the owner and not closed
        self.taken = []        # (cycle, client, beat), arbiter only
        self.hooks = []        # called after every output check
        self.driven = {}       # packed input vectors of the arbiter, by port

    def fault(self, text):
        if len(self.faults) < 30:
            self.faults.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        self.drive_idle()
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    # -------------------------------------------------------------------------
    def junk_lanes(self):
        return pack_lanes([self.rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(LANES)], 16)

    def drive_idle(self, client=None):
        """Valid low with random payload, which must change nothing."""
        dut = self.dut
        clients = range(self.clients) if client is None else [client]
        for index in clients:
            ctl = pack_ctl(self.rng.randrange(4), self.rng.randrange(4),
                           self.rng.randrange(1 << 16))
            self._set(index, "i_valid", 0)
            self._set(index, "i_ctl", ctl)
            self._set(index, "i_a", self.junk_lanes())
            self._set(index, "i_b", self.junk_lanes())

    def drive_beat(self, client, beat):
        self._set(client, "i_valid", 1)
        self._set(client, "i_ctl", pack_ctl(beat.first, beat.last, beat.tag))
        self._set(client, "i_a", pack_lanes(beat.a, 16))
        self._set(client, "i_b", pack_lanes(beat.b, 16))

    def _set(self, client, name, value):
        if self.clients == 1:
            getattr(self.dut, name).value = value
        else:
            # a write is seen only at the end of the time step, so both
            # clients' fields are merged here rather than read back
            width = {"i_valid": 1, "i_ctl": 20, "i_a": 16 * LANES, "i_b": 16 * LANES}[name]
            mask = ((1 << width) - 1) << (width * client)
            current = self.driven.get(name, 0)
            self.driven[name] = (current & ~mask) | (value << (width * client))
            getattr(self.dut, name).value = self.driven[name]

    # -------------------------------------------------------------------------
    def accept(self, client, beat):
        """A beat taken at the end of this cycle: model step and results due."""
        for result in self.model.step(beat):
            self.due.append((self.cycle + MAC_LAT, client, result))
        self.taken.append((self.cycle, client, beat))

    def check_outputs(self):
        """Compare the registered outputs of this cycle with the results due."""
        dut = self.dut
        due_now = [(client, result) for cycle, client, result in self.due if cycle == self.cycle]
        late = [item for item in self.due if item[0] < self.cycle]
        for cycle, client, result in late:
            self.fault(f"client {client} half {result.half} tag {result.tag:#x} due at "
                       f"cycle {cycle} never came")
        self.due = [item for item in self.due if item[0] > self.cycle]
        valid = self.valid_bits()
        want = {(client, result.half): result for client, result in due_now}
        for client in range(self.clients):
            for half in range(HALVES):
                seen = valid[client] >> half & 1
                if seen and (client, half) not in want:
                    self.fault(f"client {client} half {half}: o_valid with no result due")
                elif not seen and (client, half) in want:
                    self.fault(f"client {client} half {half}: result tag "
                               f"{want[(client, half)].tag:#x} missing")
        for hook in self.hooks:
            hook()
        if not want:
            return
        tag = _int(dut.o_tag)
        lanes = unpack_lanes(_int(dut.o_lane), ACC_W, LANES)
        sums = unpack_lanes(_int(dut.o_sum), SUM_W, HALVES)
        half_lanes = LANES // 2
        for (client, half), result in want.items():
            self.results += 1
            if tag != result.tag:
                self.fault(f"client {client} half {half}: tag {tag:#x}, expected {result.tag:#x}")
            seen = lanes[half * half_lanes:(half + 1) * half_lanes]
            if seen != result.lanes:
                lane = next(i for i, (a, b) in enumerate(zip(seen, result.lanes)) if a != b)
                self.fault(f"client {client} half {half} tag {result.tag:#x}: lane "
                           f"{half * half_lanes + lane} {seen[lane]}, expected "
                           f"{result.lanes[lane]}")
            if sums[half] != result.total:
                self.fault(f"client {client} half {half} tag {result.tag:#x}: sum "
                           f"{sums[half]}, expected {result.total}")

    def valid_bits(self):
        """o_valid per client, two bits each."""
        value = _int(self.dut.o_valid)
        return [(value >> (2 * client)) & 3 for client in range(self.clients)]

    # -------------------------------------------------------------------------
    async def run(self, schedule):
        """Single client: one item per cycle, a Beat or None for an idle cycle."""
        for item in schedule:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.check_outputs()
            if item is None:
                self.drive_idle()
            else:
                self.drive_beat(0, item)
                self.accept(0, item)
        await self.drain()

    async def drain(self, cycles=None):
        for _ in range(cycles if cycles is not None else MAC_LAT + 4):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.check_outputs()
            self.drive_idle()
        for cycle, client, result in self.due:
            self.fault(f"client {client} half {result.half} tag {result.tag:#x} due at "
                       f"cycle {cycle} never came")
        self.due = []


def _int(handle):
    return handle.value.to_unsigned()


def _bits(handle):
    """Value with unknown bits counted as set, for checks that must see zero."""
    value = handle.value
    if value.is_resolvable:
        return value.to_unsigned()
    return -1


def report(harness, minimum_results=1):
    dut = harness.dut
    dut._log.info("%d results compared at LANES %d, MAC_LAT %d", harness.results, LANES, MAC_LAT)
    if harness.results < minimum_results:
        harness.faults.append(f"only {harness.results} results compared, "
                              f"{minimum_results} expected")
    assert not harness.faults, "\n".join(harness.faults)


# =============================================================================
# Sequences
# =============================================================================

def random_operands(rng, extreme=0.1):
    values = []
    for _ in range(LANES):
        draw = rng.random()
        if draw < extreme:
            values.append(rng.choice([S16_MIN, S16_MAX, -1, 0, 1]))
        else:
            values.append(rng.randrange(S16_MIN, S16_MAX + 1))
    return values


def random_sequences(rng, count, max_length=16, gap=0.2):
    """Per-half sequences of random length, interleaved freely, with idle cycles.

    A half accumulates at most 16 beats from its first, so a half outside a
    sequence loads a fresh product on every beat (first without last).
    """
    schedule = []
    remaining = [0, 0]
    started = 0
    tag = rng.randrange(1 << 16)
    while started < count or any(remaining):
        if rng.random() < gap:
            schedule.append(None)
            continue
        first = last = 0
        for half in range(HALVES):
            if remaining[half] == 0 and started < count and rng.random() < 0.8:
                remaining[half] = rng.randrange(1, max_length + 1)
                started += 1
                first |= 1 << half
            if remaining[half]:
                remaining[half] -= 1
                if remaining[half] == 0:
                    last |= 1 << half
            else:
                first |= 1 << half
        tag = (tag + 1) & 0xFFFF
        schedule.append(Beat(first=first, last=last, tag=tag, a=random_operands(rng),
                             b=random_operands(rng)))
    return schedule


# =============================================================================
# Array tests
# =============================================================================

@cocotb.test()
async def matched_filter_shape(dut):
    """Pairs of matched-filter outputs on random residuals against section 6.5."""
    h = Harness(dut, seed=11)
    await h.start()
    rng = h.rng
    taps = [rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(16)]
    resid = [rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(80)]
    schedule, reference = [], {}
    for pair in range(len(resid) // 2):
        samples = [lambda k, p=pair, s=half: _at(resid, 2 * p + s + k - 7) for half in range(2)]
        beats = fir_beats(taps, samples, 7, LANES, tag=pair)
        schedule += beats
        reference[pair] = matched_filter_reference(taps, resid, pair)
    seen = _collect_sums(h)
    await h.run(schedule)
    for pair, sums in reference.items():
        if seen.get(pair) != sums:
            h.fault(f"pair {pair}: sums {seen.get(pair)}, section 6.5 gives {sums}")
    report(h, minimum_results=len(reference) * 2)


@cocotb.test()
async def block_fir_shape(dut):
    """Canceller prediction y and energy p as block FIRs over a regressor from -15."""
    h = Harness(dut, seed=12)
    await h.start()
    rng = h.rng
    weights = [rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(16)]
    x_values = {m: rng.randrange(-4000, 30000) for m in range(-15, 32)}

    def x(m):
        return x_values.get(m, 0)

    schedule, reference = [], {}
    for pair in range(16):
        samples = [lambda k, p=pair, s=half: x(2 * p + s - k) for half in range(2)]
        schedule += fir_beats(weights, samples, 0, LANES, tag=0x100 + pair)
        reference[0x100 + pair] = [block_fir_reference(weights, x, 2 * pair + s)
                                   for s in range(2)]
        # energy: a = b = x
        beats = []
        for index in range(beats_per_output(LANES)):
            a = []
            for half in range(HALVES):
                for lane in range(LANES // 2):
                    k = index * LANES // 2 + lane
                    a.append(x(2 * pair + half - k))
            beats.append(Beat(first=3 if index == 0 else 0,
                              last=3 if index == beats_per_output(LANES) - 1 else 0,
                              tag=0x200 + pair, a=a, b=list(a)))
        schedule += beats
        reference[0x200 + pair] = [sum(x(2 * pair + s - k) ** 2 for k in range(16))
                                   for s in range(2)]
    seen = _collect_sums(h)
    await h.run(schedule)
    for tag, sums in reference.items():
        if seen.get(tag) != sums:
            h.fault(f"tag {tag:#x}: sums {seen.get(tag)}, direct sum gives {sums}")
    report(h, minimum_results=len(reference) * 2)


@cocotb.test()
async def adaptation_shape(dut):
    """Half 0 filters one pair while half 1 forms 16 separate products every beat."""
    h = Harness(dut, seed=13)
    await h.start()
    rng = h.rng
    half_lanes = LANES // 2
    per_output = beats_per_output(LANES)
    schedule = []
    for pair in range(24):
        weights = [rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(16)]
        x = [rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(16)]
        g = rng.randrange(S16_MIN, S16_MAX + 1)
        update_x = [rng.randrange(S16_MIN, S16_MAX + 1) for _ in range(16)]
        for index in range(per_output):
            taps = range(index * half_lanes, (index + 1) * half_lanes)
            a = [weights[k] for k in taps] + [g] * half_lanes
            b = [x[k] for k in taps] + [update_x[k] for k in taps]
            schedule.append(Beat(first=(1 if index == 0 else 0) | 2,
                                 last=(1 if index == per_output - 1 else 0) | 2,
                                 tag=(pair << 4) | index, a=a, b=b))
        if rng.random() < 0.3:
            schedule.append(None)
    products = {}

    def hook():
        valid = h.valid_bits()[0]
        if valid & 2:
            lanes = unpack_lanes(_int(dut.o_lane), ACC_W, LANES)[half_lanes:]
            products[_int(dut.o_tag)] = lanes
    h.hooks.append(hook)
    await h.run(schedule)
    for beat in schedule:
        if beat is None:
            continue
        want = [beat.a[half_lanes + lane] * beat.b[half_lanes + lane]
                for lane in range(half_lanes)]
        if products.get(beat.tag) != want:
            h.fault(f"tag {beat.tag:#x}: half 1 lanes {products.get(beat.tag)}, products {want}")
    report(h, minimum_results=24 * (per_output + 1))


@cocotb.test()
async def extreme_operands(dut):
    """-32768 * -32768 summed 16 times in every lane, and the negative extremes."""
    h = Harness(dut, seed=14)
    await h.start()
    cases = [(S16_MIN, S16_MIN), (S16_MIN, S16_MAX), (S16_MAX, S16_MAX), (S16_MAX, S16_MIN)]
    schedule = []
    for index, (a, b) in enumerate(cases):
        for beat in range(16):
            schedule.append(Beat(first=3 if beat == 0 else 0, last=3 if beat == 15 else 0,
                                 tag=index, a=[a] * LANES, b=[b] * LANES))
        schedule.append(None)
    # the mode shape at full scale: 16 products per output
    for beat in range(beats_per_output(LANES)):
        schedule.append(Beat(first=3 if beat == 0 else 0,
                             last=3 if beat == beats_per_output(LANES) - 1 else 0,
                             tag=0x77, a=[S16_MIN] * LANES, b=[S16_MIN] * LANES))
    seen = _collect_sums(h)
    await h.run(schedule)
    top = 16 * (1 << 30)
    if seen.get(0) != [top * LANES // 2] * 2:
        h.fault(f"16 x -32768 * -32768 per lane: sums {seen.get(0)}, "
                f"expected {top * LANES // 2} per half")
    if seen.get(0x77) != [16 * (1 << 30)] * 2:
        h.fault(f"one full-scale output: sums {seen.get(0x77)}, expected {16 << 30}")
    report(h, minimum_results=10)


@cocotb.test()
async def guard_bits(dut):
    """Accumulators swing from the largest positive to the largest negative sum."""
    h = Harness(dut, seed=15)
    await h.start()
    schedule = []
    for tag, (a, b) in enumerate([(S16_MIN, S16_MIN), (S16_MIN, S16_MAX)]):
        for beat in range(16):
            schedule.append(Beat(first=3 if beat == 0 else 0, last=1 << (beat % 2) if beat < 15
                                 else 3, tag=tag * 16 + beat, a=[a] * LANES, b=[b] * LANES))
    # alternate signs lane by lane, so a half sum cancels while the lanes are large
    a = [S16_MIN if lane % 2 else S16_MAX for lane in range(LANES)]
    for beat in range(16):
        schedule.append(Beat(first=3 if beat == 0 else 0, last=3 if beat == 15 else 0,
                             tag=0x40 + beat, a=a, b=[S16_MIN] * LANES))
    await h.run(schedule)
    report(h, minimum_results=36)


@cocotb.test()
async def random_traffic(dut):
    """Random per-half sequences, random tags and idle cycles between and inside."""
    h = Harness(dut, seed=16)
    await h.start()
    schedule = random_sequences(h.rng, count=400, gap=0.25)
    await h.run(schedule)
    report(h, minimum_results=400)


@cocotb.test()
async def back_to_back(dut):
    """Sequences of one beat on both halves in every cycle, no idle cycle."""
    h = Harness(dut, seed=17)
    await h.start()
    schedule = []
    for tag in range(200):
        schedule.append(Beat(first=3, last=3, tag=tag, a=random_operands(h.rng),
                             b=random_operands(h.rng)))
    await h.run(schedule)
    report(h, minimum_results=400)


@cocotb.test()
async def array_reset(dut):
    """Reset with sequences open and results in flight, then a beat in the first cycle after."""
    h = Harness(dut, seed=18)
    await h.start()
    schedule = random_sequences(h.rng, count=30, gap=0.1)
    cut = len(schedule) // 2
    for item in schedule[:cut]:
        await FallingEdge(dut.i_clk)
        h.cycle += 1
        h.check_outputs()
        if item is None:
            h.drive_idle()
        else:
            h.drive_beat(0, item)
            h.accept(0, item)

    # a beat offered in reset is not taken, and nothing taken before it returns
    await FallingEdge(dut.i_clk)
    h.cycle += 1
    h.check_outputs()
    dut.i_rst_n.value = 0
    h.drive_beat(0, Beat(first=3, last=3, tag=0xDEAD, a=[7] * LANES, b=[7] * LANES))
    for _ in range(MAC_LAT + 3):
        await FallingEdge(dut.i_clk)
        h.cycle += 1
        if _bits(dut.o_valid):
            h.fault("o_valid high in reset")
    h.due = []
    h.model.reset()

    # the first beat is taken in the first cycle after the reset
    after = random_sequences(h.rng, count=40, gap=0.1)
    while after[0] is None:
        after.pop(0)
    dut.i_rst_n.value = 1
    h.drive_beat(0, after[0])
    h.accept(0, after[0])
    for _ in range(MAC_LAT + 8):
        await FallingEdge(dut.i_clk)
        h.cycle += 1
        h.check_outputs()
        h.drive_idle()
    await h.run(after[1:])
    report(h, minimum_results=30)


# =============================================================================
# Arbiter tests
# =============================================================================

class Client:
    """Sequences of one arbiter client, each a list of Beat or None (idle beat)."""

    def __init__(self, index, sequences):
        self.index = index
        self.sequences = list(sequences)
        self.current = None
        self.position = 0
        self.wait = 0

    def head(self):
        """The item presented this cycle: a Beat, None for idle, or False when done."""
        if self.current is None:
            if not self.sequences:
                return False
            self.current = self.sequences.pop(0)
            self.position = 0
        return self.current[self.position]

    def advance(self):
        self.position += 1
        if self.position == len(self.current):
            self.current = None


def client_sequences(rng, client, count, idle_inside=0.15):
    """Sequences that open halves with first and close every opened half with last."""
    sequences = []
    for number in range(count):
        mode = rng.choice(["both", "adapt", "adapt_swapped"])
        length = rng.randrange(1, 17)
        beats = []
        for index in range(length):
            opening = 1 if index == 0 else 0
            closing = 1 if index == length - 1 else 0
            if mode == "adapt":
                first, last = opening | 2, closing | 2
            elif mode == "adapt_swapped":
                first, last = (opening << 1) | 1, (closing << 1) | 1
            else:
                first, last = 3 * opening, 3 * closing
            tag = ((client << 15) | (number << 4) | index) & 0xFFFF
            beats.append(Beat(first=first, last=last, tag=tag, a=random_operands(rng),
                              b=random_operands(rng)))
            if index < length - 1 and rng.random() < idle_inside:
                beats.append(None)
        sequences.append(beats)
    return sequences


async def run_clients(h, clients, gap=0.2, limit=20000):
    """Present each client's beats, take those with ready high, check the grant rules."""
    dut = h.dut
    starved = 0
    while any(client.current is not None or client.sequences for client in clients):
        await FallingEdge(dut.i_clk)
        h.cycle += 1
        if h.cycle > limit:
            h.fault("clients did not finish")
            return
        h.check_outputs()

        # present
        presented = {}
        for client in clients:
            if client.current is None and client.wait > 0:
                client.wait -= 1
                h.drive_idle(client.index)
                continue
            item = client.head()
            if item is False or item is None:
                h.drive_idle(client.index)
                if item is None:
                    client.advance()
                continue
            h.drive_beat(client.index, item)
            presented[client.index] = item
        await Timer(1, unit="ns")
        ready = _int(dut.o_ready)

        # ready follows the grant: the owner alone, or client 1 first between
        # sequences; client 1's ready without its valid is not checked
        if h.owner is None:
            want = 0b10 if 1 in presented else 0b01
            seen = ready if 1 in presented else ready & 0b01
        else:
            want = seen = 1 << h.owner
            seen = ready
        if seen != want:
            h.fault(f"o_ready {ready:02b}, expected {want:02b} (owner {h.owner}, client 1 "
                    f"valid {int(1 in presented)})")

        # take and check
        taken = [index for index in presented if ready >> index & 1]
        if len(taken) > 1:
            h.fault("beats of both clients taken in one cycle")
        for index in taken:
            beat = presented[index]
            if h.owner is not None and h.owner != index:
                h.fault(f"client {index} beat tag {beat.tag:#x} taken inside client "
                        f"{h.owner}'s sequence")
            if h.owner is None and 1 in presented and index == 0 and presented[1].first:
                h.fault("client 0 granted while client 1 asked at a sequence boundary")
            h.accept(index, beat)
            h.open |= beat.first
            h.open &= ~beat.last
            h.owner = index if h.open else None
            client = clients[index]
            client.advance()
            if client.current is None:
                client.wait = h.rng.randrange(0, 4) if h.rng.random() < gap else 0
        if h.owner is not None and h.owner in presented and h.owner not in taken:
            starved += 1
            h.fault(f"client {h.owner} holds the array but its beat was not taken")
    await h.drain()


def _arb_harness(dut, seed):
    return Harness(dut, clients=2, seed=seed)


@cocotb.test()
async def arb_random(dut):
    """Two clients with random sequences: no interleaving, results back to their issuer."""
    h = _arb_harness(dut, 21)
    await h.start()
    clients = [Client(c, client_sequences(h.rng, c, 120)) for c in range(2)]
    await run_clients(h, clients)
    report(h, minimum_results=200)


@cocotb.test()
async def arb_priority(dut):
    """Client 1 asking without pause keeps client 0 waiting until it stops."""
    h = _arb_harness(dut, 22)
    await h.start()
    clients = [Client(0, client_sequences(h.rng, 0, 5, idle_inside=0)),
               Client(1, client_sequences(h.rng, 1, 40, idle_inside=0))]
    await run_clients(h, clients, gap=0)
    first_zero = next((cycle for cycle, client, _ in h.taken if client == 0), None)
    last_one = max(cycle for cycle, client, _ in h.taken if client == 1)
    if first_zero is None or first_zero < last_one:
        h.fault(f"client 0 first served at cycle {first_zero}, client 1 last at {last_one}")
    report(h, minimum_results=40)


@cocotb.test()
async def arb_idle_inside_sequence(dut):
    """A client that pauses inside its sequence keeps the array."""
    h = _arb_harness(dut, 23)
    await h.start()
    clients = [Client(c, client_sequences(h.rng, c, 60, idle_inside=0.5)) for c in range(2)]
    await run_clients(h, clients, gap=0.1)
    report(h, minimum_results=100)


@cocotb.test()
async def arb_reset_while_held(dut):
    """Reset while client 0 holds the array, then client 1 in the first cycle after."""
    h = _arb_harness(dut, 24)
    await h.start()
    clients = [Client(0, client_sequences(h.rng, 0, 3, idle_inside=0)), Client(1, [])]
    # let client 0 open a long sequence, then reset in its middle
    long_sequence = [Beat(first=3 if i == 0 else 0, last=3 if i == 15 else 0, tag=i,
                          a=random_operands(h.rng), b=random_operands(h.rng)) for i in range(16)]
    clients[0].sequences.insert(0, long_sequence)
    for _ in range(6):
        await FallingEdge(dut.i_clk)
        h.cycle += 1
        h.check_outputs()
        item = clients[0].head()
        h.drive_beat(0, item)
        await Timer(1, unit="ns")
        if _int(dut.o_ready) & 1:
            h.accept(0, item)
            clients[0].advance()
    dut.i_rst_n.value = 0
    for _ in range(MAC_LAT + 3):
        await FallingEdge(dut.i_clk)
        h.cycle += 1
        await Timer(1, unit="ns")
        if _bits(dut.o_valid):
            h.fault("o_valid high in reset")
        if _bits(dut.o_ready):
            h.fault(f"o_ready {dut.o_ready.value} in reset, so a beat is accepted in reset")
    h.due = []
    h.model.reset()
    h.owner, h.open = None, 0

    # client 1 offers a beat in the first cycle after the reset
    h.drive_idle()
    dut.i_rst_n.value = 1
    beat = Beat(first=3, last=3, tag=0x8ABC, a=random_operands(h.rng), b=random_operands(h.rng))
    h.drive_beat(1, beat)
    await Timer(1, unit="ns")
    if _bits(dut.o_ready) == 0b10:
        h.accept(1, beat)
    else:
        h.fault(f"o_ready {dut.o_ready.value} for client 1 in the first cycle after reset")
    clients = [Client(0, client_sequences(h.rng, 0, 10)),
               Client(1, client_sequences(h.rng, 1, 10))]
    await run_clients(h, clients)
    report(h, minimum_results=20)


# =============================================================================
# Helpers
# =============================================================================

def _at(values, index):
    return values[index] if 0 <= index < len(values) else 0


def _collect_sums(h):
    """Half sums by tag as they leave, [half 0, half 1]."""
    seen = {}

    def hook():
        valid = h.valid_bits()[0]
        if valid:
            tag = _int(h.dut.o_tag)
            sums = unpack_lanes(_int(h.dut.o_sum), SUM_W, HALVES)
            entry = seen.setdefault(tag, [None, None])
            for half in range(HALVES):
                if valid >> half & 1:
                    entry[half] = sums[half]
    h.hooks.append(hook)
    return seen
