# =============================================================================
# bk_dma_error_tests.py : DMA bus errors with several jobs in flight
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bk_host_env import (CTRL_EXP_RUN, CTRL_REC_RUN, ERR_DATA, ERR_DESC, ERR_WBACK, EXP_BEATS,
                         FILL_BYTE, REG_DMA_CTRL, REG_DMA_IRQ_RAW, REG_DMA_STATUS,
                         REG_EXP_DROPS, REG_REC_DROPS, RESP_DECERR, RESP_OKAY, RESP_SLVERR,
                         RING_EXP, RING_REC, STATUS_ERR_BITS, STATUS_ERR_SRC, STATUS_HALTED,
                         export_beats)
from bk_host_tests import (CYCLES_COLUMN, DRAIN_CYCLES, REC_RING_BASE, RING_FIELDS, buffer_index,
                           check_error_fields, check_export_accounting, exp_buffers,
                           landed_count, mc_source, race_regs, rec_buffers, restart, start,
                           wait_dma_idle, wait_for, wait_halted)
from tests.cases import top_scenes as scenes

# =============================================================================
# Settings
# =============================================================================

SEED_INFLIGHT  = 301
SEED_BOTH      = 331
SEED_SENDING   = 341
SEED_RANDOM    = (351, 352, 353)

RESP_EXOKAY    = 1
QUEUE_JOBS     = 4                # jobs from descriptor check to write-back
READ_LATENCY   = 16
HOLD_LATENCY   = 60000            # write responses held while jobs pile up
RUN_LATENCY    = 8
SLOW_LATENCY   = 600              # leaves time to act between two errors
LATE_ADDRESS   = 4                # cycles from an error response to the last data address
RING_SIZE      = 8

# Every error test compares the landed columns and exports with the model, so
# the scoreboard must see the zoom pass of every column.
INFLIGHT_LIMIT = 400000


# =============================================================================
# Bus as the DMA sees it
# =============================================================================

class BusWatch:
    """Write addresses, write responses and read bursts at the ports of the DUT.

    The memory logs a write address only when it starts the burst, and the
    delay line holds responses after the memory has sent them, so job counts
    and response cycles are taken here, behind both.
    """

    def __init__(self, env):
        self.env = env
        self.writes = {RING_REC: [], RING_EXP: []}       # (cycle, address, len, phase)
        self.responses = {RING_REC: [], RING_EXP: []}    # (cycle, resp)
        self.read_errors = {RING_REC: [], RING_EXP: []}  # cycle of a beat not OKAY
        dut = env.dut
        cocotb.start_soon(self._watch(dut.mst_awvalid, dut.axi_awready, self._write))
        cocotb.start_soon(self._watch(dut.lat_bvalid, dut.mst_bready, self._response))
        cocotb.start_soon(self._watch(dut.lat_rvalid, dut.mst_rready, self._read))

    async def _watch(self, valid, ready, take):
        clk = self.env.dut.clk
        while True:
            await FallingEdge(clk)
            if not valid.value:
                await RisingEdge(valid)
                continue
            if ready.value:
                take()

    def _write(self):
        dut = self.env.dut
        ring = int(dut.mst_awid.value)
        address, length = dut.mst_awaddr.value.to_unsigned(), int(dut.mst_awlen.value)
        phase = self.env.classify_write(ring, address, length)
        self.writes[ring].append((self.env.now(), address, length, phase))

    def _response(self):
        dut = self.env.dut
        self.responses[int(dut.lat_bid.value)].append((self.env.now(),
                                                      int(dut.lat_bresp.value)))

    def _read(self):
        dut = self.env.dut
        if int(dut.lat_rresp.value) != RESP_OKAY:
            self.read_errors[int(dut.lat_rid.value)].append(self.env.now())

    def first_error(self, ring):
        """Cycle of the first write or read response of the ring that is not OKAY."""
        cycles = [cycle for cycle, resp in self.responses[ring] if resp != RESP_OKAY]
        cycles += self.read_errors[ring]
        return min(cycles) if cycles else None

    def jobs(self, software, mark=0):
        """Descriptors whose data are addressed and whose write-back has no response."""
        answered = len(self.responses[software.ring])
        open_jobs = []
        for number, (_, address, _, phase) in enumerate(self.writes[software.ring]):
            if number < mark:
                continue
            if phase == ERR_DATA:
                index = buffer_index(software, address)
                if index not in open_jobs:
                    open_jobs.append(index)
            elif number < answered:
                index = (address - 8 - software.base) // 16
                if index in open_jobs:
                    open_jobs.remove(index)
        return open_jobs

    def outstanding(self, ring):
        return len(self.writes[ring]) - len(self.responses[ring])

    def status_writes(self, software, index, mark=0):
        address = software.descriptor(index) + 8
        return [entry for entry in self.writes[software.ring][mark:]
                if entry[3] == ERR_WBACK and entry[1] == address]

    def data_after(self, ring, cycle, mark=0):
        return [entry for entry in self.writes[ring][mark:]
                if entry[3] == ERR_DATA and entry[0] > cycle]


# =============================================================================
# Common checks
# =============================================================================

def fault_span(software, phase, index):
    """Start addresses of the transfer of a descriptor that an injection matches."""
    descriptor = software.descriptor(index)
    if phase == ERR_DESC:
        return (descriptor, descriptor + 1)
    if phase == ERR_WBACK:
        return (descriptor + 8, descriptor + 9)
    address, length = software.buffers[index]
    return (address & ~7, (address & ~7) + length)


async def status_fields(env, shift):
    status = await env.read(REG_DMA_STATUS)
    return {"busy": status >> shift & 1, "halted": status >> (shift + STATUS_HALTED) & 1,
            "src": status >> (shift + STATUS_ERR_SRC) & 7, "raw": status}


async def model_beats(env, sequence, where):
    """The model's records of a column, waiting for its zoom pass when needed."""
    want = env.sb.expected.get(sequence)
    if want is None:
        await env.clocks(4000)
        want = env.sb.expected.get(sequence)
    if want is None:
        env.sb.error(f"{where}: column {sequence} has no model records")
    return want


async def check_partial_record(env, watch, software, index, mark, where, whole=False):
    """A dropped column's buffer holds a prefix of its model records and nothing more.

    Returns the column's sequence number, or None when nothing was written.
    """
    address, _ = software.buffers[index]
    start = address & ~7
    bursts = [entry for entry in watch.writes[software.ring][mark:]
              if entry[3] == ERR_DATA and buffer_index(software, entry[1]) == index]
    written = sum(entry[2] + 1 for entry in bursts)
    expected_start = start
    for _, burst_address, length, _ in bursts:
        env.check(burst_address == expected_start,
                  f"{where}: descriptor {index} burst at {burst_address:#x}, expected "
                  f"{expected_start:#x}")
        expected_start = burst_address + 8 * (length + 1)
    after = env.memory.ram.read(start + 8 * written, 8)
    env.check(after == bytes([FILL_BYTE]) * 8,
              f"{where}: descriptor {index} buffer written past its {written} addressed beats")
    if not written:
        first = env.memory.ram.read(start, 8)
        env.check(first == bytes([FILL_BYTE]) * 8, f"{where}: descriptor {index} buffer "
                  f"written without a data burst")
        return None
    beats = [env.memory.read_word(start + 8 * n) for n in range(written)]
    sequence = beats[0] >> 32 & 0xFFFF
    want = await model_beats(env, sequence, where)
    if want is not None:
        env.check(beats == want[:written] and written <= len(want),
                  f"{where}: descriptor {index} holds {written} beats that are not a prefix "
                  f"of the {len(want)} model beats of column {sequence}")
        env.check(not whole or written == len(want),
                  f"{where}: descriptor {index} holds {written} of the {len(want)} beats "
                  f"of column {sequence}")
    return sequence


async def check_halted_quiet(env, software, where):
    """While halted, later jobs are dropped whole without a transfer or busy."""
    fields = RING_FIELDS[software.ring]
    ring = software.ring
    writes = len([a for a in env.memory.aw_log if a[1] == ring])
    reads = len([a for a in env.memory.ar_log if a[1] == ring])
    drops = await env.read(fields["drops"])
    columns = len(env.columns)
    await env.wait_columns_started(columns + 2, 3 * CYCLES_COLUMN)
    await env.clocks(CYCLES_COLUMN // 2)
    await wait_dma_idle(env)
    later = await env.read(fields["drops"])
    env.check(later > drops, f"{where}: nothing dropped while halted")
    env.check(len([a for a in env.memory.aw_log if a[1] == ring]) == writes and
              len([a for a in env.memory.ar_log if a[1] == ring]) == reads,
              f"{where}: the halted ring made transfers")
    state = await status_fields(env, fields["shift"])
    env.check(state["halted"], f"{where}: halt cleared without a restart")


async def finish_errors(env, mask=0, columns=2):
    """Run on after the last restart, then the accounting of both rings."""
    await env.run_columns(len(env.columns) + columns, (columns + 3) * CYCLES_COLUMN,
                          DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for software in env.rings.values():
        await software.poll()
    drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    env.check(drops == len(missing), f"REC_DROPS {drops}, columns not landed {missing}")
    if mask:
        await check_export_accounting(env, mask)
    await env.finish_host()


# =============================================================================
# 1 Record ring, four columns in flight
# =============================================================================

async def record_in_flight(dut, seed, faults, first, second_apart=False):
    """Errors on the first four columns of the record ring with all four in flight.

    faults lists (phase, job, resp, land) with job 0 to 3 on descriptors 0 to
    3. first is the (phase, resp) that ERR_SRC and ERR_RESP must keep. With
    second_apart the responses come slowly, ERR is cleared after the first
    error and must not be raised again by the second.
    """
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=INFLIGHT_LIMIT)
    env.memory.latency(READ_LATENCY, HOLD_LATENCY)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    fields = RING_FIELDS[RING_REC]
    shift = fields["shift"]
    names = {ERR_DESC: "descriptor read", ERR_DATA: "data write", ERR_WBACK: "write-back"}
    where = ", ".join(f"{names[phase]} error {resp} on job {job}"
                      for phase, job, resp, _ in faults)
    injections = [env.memory.inject(phase, RING_REC, resp, land=land,
                                    span=fault_span(rec, phase, job))
                  for phase, job, resp, land in faults]
    failing = min(job for _, job, _, _ in faults)
    read_fault = [job for phase, job, _, _ in faults if phase == ERR_DESC]
    status_jobs = {job for phase, job, _, _ in faults if phase == ERR_WBACK}
    queued = read_fault[0] if read_fault else QUEUE_JOBS

    await env.start_dma()
    await env.enable(mc_source(env, scene, seed))

    # jobs pile up behind the held responses
    await wait_for(env, lambda: len(watch.jobs(rec)) >= queued, 8 * CYCLES_COLUMN,
                   f"{where}: {queued} columns in flight")
    in_flight = watch.jobs(rec)
    state = await status_fields(env, shift)
    env.log.info("%s: columns in flight on descriptors %s, %d writes without a response",
                 where, in_flight, watch.outstanding(RING_REC))
    env.check(in_flight == list(range(queued)),
              f"{where}: in flight on descriptors {in_flight}")
    env.check(state["busy"], f"{where}: REC_BUSY clear with {queued} columns in flight")
    env.check(not landed_count(rec), f"{where}: a column landed while responses were held")

    if read_fault:
        # the failed read halts the ring at once, with the older columns held
        await wait_for(env, lambda: injections[0].hits, 3 * CYCLES_COLUMN,
                       f"{where}: descriptor read of job {read_fault[0]}")
        start_cycle = env.now()
        while True:
            state = await status_fields(env, shift)
            if state["halted"] or env.now() - start_cycle > 3 * CYCLES_COLUMN:
                break
            await env.clocks(32)
        env.check(state["halted"] and state["busy"] and state["src"] == ERR_DESC,
                  f"{where}: DMA_STATUS {state['raw']:#x} with older columns held, "
                  f"expected halted, busy and ERR_SRC 1")
        await env.write(REG_DMA_CTRL, env.dma_run | (1 << fields["restart"]))
        await env.clocks(4)
        state = await status_fields(env, shift)
        env.check(state["halted"] and state["src"] == ERR_DESC,
                  f"{where}: RESTART while busy was performed (DMA_STATUS "
                  f"{state['raw']:#x})")
    else:
        data_hits = [injection for injection in injections if injection.phase == ERR_DATA]
        env.check(all(injection.hits for injection in data_hits),
                  f"{where}: data burst of the failing column not addressed in flight")

    # responses released
    if second_apart:
        env.memory.latency(READ_LATENCY, SLOW_LATENCY)
        await wait_for(env, lambda: watch.first_error(RING_REC) is not None,
                       4 * CYCLES_COLUMN, f"{where}: first error response", step=8)
        await env.clocks(8)
        state = await status_fields(env, shift)
        env.check(state["halted"] and state["busy"],
                  f"{where}: DMA_STATUS {state['raw']:#x} after the first error, expected "
                  f"halted and busy")
        await env.write(REG_DMA_IRQ_RAW, 1 << fields["err"])
        raw = await env.read(REG_DMA_IRQ_RAW)
        env.check(not raw >> fields["err"] & 1, f"{where}: ERR not cleared ({raw:#x})")
        second_seen = len([r for _, r in watch.responses[RING_REC] if r != RESP_OKAY])
        env.check(second_seen == 1, f"{where}: {second_seen} error responses before ERR was "
                  f"cleared, the test needs one")
    else:
        env.memory.latency(READ_LATENCY, RUN_LATENCY)
    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    error_cycle = watch.first_error(RING_REC)
    env.log.info("%s: first error response at cycle %s", where, error_cycle)

    # registers
    check_error_fields(env, status, shift, *first, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    if second_apart:
        errors = len([r for _, r in watch.responses[RING_REC] if r != RESP_OKAY])
        env.check(errors == 2, f"{where}: {errors} error responses, expected 2")
        env.check(not raw >> fields["err"] & 1,
                  f"{where}: ERR raised again by the second error ({raw:#x})")
    else:
        env.check(raw >> fields["err"] & 1, f"{where}: ERR not raised ({raw:#x})")
    env.check(raw >> fields["drop"] & 1, f"{where}: DROP not raised ({raw:#x})")
    env.check(int(env.dut.irq.value) == 1, f"{where}: o_irq low")
    head = await rec.head_register()
    env.check(head == failing, f"{where}: REC_HEAD {head}, expected {failing}")
    await rec.poll()
    returned = [landed.index for landed in rec.landed]
    env.check(returned == list(range(failing)),
              f"{where}: descriptors returned {returned}, expected {list(range(failing))}")
    drops = await env.read(REG_REC_DROPS)
    env.check(drops >= queued - failing + (1 if read_fault else 0),
              f"{where}: REC_DROPS {drops} with columns {failing} to {queued} failed")

    # nothing written back after the failing column, no data after the error
    touched = []
    for _, address, _, phase in watch.writes[RING_REC]:
        index = buffer_index(rec, address)
        if phase == ERR_DATA and index not in touched:
            touched.append(index)
    if read_fault and read_fault[0] not in touched:
        touched.append(read_fault[0])
    env.log.info("%s: descriptors used %s, returned %s", where, touched, returned)
    late = watch.data_after(RING_REC, error_cycle + LATE_ADDRESS)
    env.check(not late, f"{where}: data bursts addressed after the error at cycle "
              f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
    failed_sequences = []
    for job in touched:
        count = len(watch.status_writes(rec, job))
        want = 1 if job < failing or job in status_jobs else 0
        env.check(count == want, f"{where}: descriptor {job}: {count} status writes, "
                  f"expected {want}")
        if job < failing:
            continue
        address, length = rec.buffers[job]
        word = env.memory.read_word(rec.descriptor(job) + 8)
        landed_ok = any(land for phase, j, _, land in faults if j == job and phase == ERR_WBACK)
        env.check(word == length or (landed_ok and word >> 63),
                  f"{where}: descriptor {job} word 1 is {word:#x}")
        sequence = await check_partial_record(env, watch, rec, job, 0, where,
                                              whole=job in status_jobs)
        if sequence is not None:
            failed_sequences.append(sequence)
        if job in status_jobs:
            env.check(sequence is not None, f"{where}: descriptor {job} failed its "
                      f"write-back without its data")
    if read_fault:
        env.check(read_fault[0] not in failed_sequences and
                  env.memory.ram.read(rec.buffers[read_fault[0]][0] & ~7, 8)
                  == bytes([FILL_BYTE]) * 8, f"{where}: data written for the failed read")
    await check_halted_quiet(env, rec, where)

    # restart as the interface specification lists it
    for job in touched:
        if job >= failing:
            rec.arm(job)
    before = landed_count(rec)
    await restart(env, rec, where)
    await wait_for(env, lambda: landed_count(rec) > before, 4 * CYCLES_COLUMN,
                   f"{where}: landing after the restart")
    first_landed = [d for d in rec.landed if not d.status.short][before]
    env.check(first_landed.index == failing, f"{where}: first landing after the restart "
              f"in descriptor {first_landed.index}, HEAD was {failing}")
    env.check(all(first_landed.status.sequence > s for s in failed_sequences),
              f"{where}: column {first_landed.status.sequence} landed after the restart, "
              f"failed columns {failed_sequences}")
    await finish_errors(env)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_data_first(dut):
    await record_in_flight(dut, SEED_INFLIGHT, [(ERR_DATA, 0, RESP_SLVERR, False)],
                           (ERR_DATA, RESP_SLVERR))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_data_middle(dut):
    await record_in_flight(dut, SEED_INFLIGHT + 1, [(ERR_DATA, 2, RESP_DECERR, False)],
                           (ERR_DATA, RESP_DECERR))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_data_last(dut):
    await record_in_flight(dut, SEED_INFLIGHT + 2, [(ERR_DATA, 3, RESP_EXOKAY, False)],
                           (ERR_DATA, RESP_EXOKAY))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_status_middle(dut):
    await record_in_flight(dut, SEED_INFLIGHT + 3, [(ERR_WBACK, 1, RESP_SLVERR, True)],
                           (ERR_WBACK, RESP_SLVERR))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_descriptor_in_flight(dut):
    await record_in_flight(dut, SEED_INFLIGHT + 4, [(ERR_DESC, 3, RESP_DECERR, False)],
                           (ERR_DESC, RESP_DECERR))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_second_error(dut):
    await record_in_flight(dut, SEED_INFLIGHT + 5, [(ERR_DATA, 2, RESP_SLVERR, False),
                                                    (ERR_WBACK, 1, RESP_DECERR, False)],
                           (ERR_DATA, RESP_SLVERR), second_apart=True)
