# =============================================================================
# bk_dma_error_tests.py : DMA bus errors with several jobs in flight
# =============================================================================

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bk_host_env import (CTRL_EXP_RUN, CTRL_REC_RUN, ERR_DATA, ERR_DESC, ERR_USED, ERR_WBACK,
                         EXP_BEATS, FILL_BYTE, IRQ_EXP_DONE, IRQ_REC_DONE, REG_DMA_CTRL,
                         REG_DMA_IRQ_RAW, REG_DMA_STATUS, REG_EXP_BASE, REG_EXP_DESCS,
                         REG_EXP_DROPS, REG_EXP_HEAD, REG_EXP_TAIL, REG_REC_BASE,
                         REG_REC_DESCS, REG_REC_DROPS, REG_REC_HEAD, RESP_DECERR, RESP_OKAY,
                         RESP_SLVERR, RING_EXP, RING_REC, STATUS_ERR_BITS, STATUS_ERR_SRC,
                         STATUS_HALTED, decode_status, export_beats)
from bk_host_tests import (CYCLES_COLUMN, DRAIN_CYCLES, ERR_TOP, EXP_RING_BASE, HANG_CYCLES,
                           LFSR_SEED, REC_BUF_BASE, REC_BUF_BYTES, REC_PAGE_OFFSETS,
                           REC_RING_BASE, RESET_VALUES, RING_FIELDS, TOP,
                           ExportTracker, buffer_index, check_error_fields, fresh_scoreboard,
                           check_export_accounting, exp_buffers, export_starts, guard_fill,
                           guard_intact, landed_count, mc_source, put_buffer, race_regs,
                           rec_buffers, restart, ring_idle, start, untouched, wait_dma_idle,
                           wait_for, wait_halted)
from bk_model.config import REG_COL_DONE, REG_DITHER
from tests.cases import top_scenes as scenes

# =============================================================================
# Settings
# =============================================================================

SEED_INFLIGHT     = 301
SEED_BOTH         = 331
SEED_SENDING      = 341
SEED_RANDOM       = (351, 352, 353)
SEED_RANDOM_BOTH  = (361, 362)
SEED_UNUSED       = 371
SEED_BESIDE       = 381

RESP_EXOKAY       = 1
QUEUE_JOBS        = 4             # jobs from descriptor check to write-back
RING_SIZE         = 8
LIMIT_CYCLES      = 400000

READ_LATENCY      = 16
HOLD_LATENCY      = 60000         # write responses held while jobs pile up
RUN_LATENCY       = 8
SLOW_LATENCY      = 600           # leaves time to act between two errors
WAIT_READ_LATENCY = 3000          # a descriptor read still on the bus after a halt
LATE_ADDRESS      = 4             # cycles from an error response to the last data address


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
        self.writes = {RING_REC: [], RING_EXP: []}       # (presented, address, len, phase)
        self.responses = {RING_REC: [], RING_EXP: []}    # (cycle, resp)
        self.read_errors = {RING_REC: [], RING_EXP: []}  # cycle of a beat not OKAY
        self.reads = {RING_REC: 0, RING_EXP: 0}           # read bursts delivered
        self.read_addresses = {RING_REC: [], RING_EXP: []}  # (presented, address)
        self.read_failed = False
        dut = env.dut
        cocotb.start_soon(self._watch_addresses())
        cocotb.start_soon(self._watch_read_addresses())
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

    async def _watch_addresses(self):
        """Write addresses with the cycle they were first presented.

        The memory can hold its ready low while it works through earlier
        bursts, so the address handshake can come long after the address.
        """
        dut = self.env.dut
        presented = None
        while True:
            await FallingEdge(dut.clk)
            if not dut.mst_awvalid.value:
                presented = None
                await RisingEdge(dut.mst_awvalid)
                continue
            if presented is None:
                presented = self.env.now()
            if dut.axi_awready.value:
                ring = int(dut.mst_awid.value)
                address = dut.mst_awaddr.value.to_unsigned()
                length = int(dut.mst_awlen.value)
                phase = self.env.classify_write(ring, address, length)
                self.writes[ring].append((presented, address, length, phase))
                presented = None

    async def _watch_read_addresses(self):
        """Descriptor read addresses with the cycle they were first presented."""
        dut = self.env.dut
        presented = None
        while True:
            await FallingEdge(dut.clk)
            if not dut.mst_arvalid.value:
                presented = None
                await RisingEdge(dut.mst_arvalid)
                continue
            if presented is None:
                presented = self.env.now()
            if dut.axi_arready.value:
                ring = int(dut.mst_arid.value)
                self.read_addresses[ring].append((presented, dut.mst_araddr.value.to_unsigned()))
                presented = None

    def _response(self):
        dut = self.env.dut
        self.responses[int(dut.lat_bid.value)].append((self.env.now(),
                                                      int(dut.lat_bresp.value)))

    def _read(self):
        dut = self.env.dut
        ring = int(dut.lat_rid.value)
        if int(dut.lat_rresp.value) != RESP_OKAY and not self.read_failed:
            self.read_errors[ring].append(self.env.now())
            self.read_failed = True
        if dut.lat_rlast.value:
            self.reads[ring] += 1
            self.read_failed = False

    def errors(self, ring):
        """Write responses and read bursts of the ring that were not OKAY."""
        failed = [cycle for cycle, resp in self.responses[ring] if resp != RESP_OKAY]
        return len(failed) + len(self.read_errors[ring])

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

    def dropped_jobs(self, software, mark=0):
        """Descriptors with data written since their last OKAY write-back.

        Each maps to the number of its first such write and the failed status
        writes that followed it.
        """
        ring = software.ring
        responses = self.responses[ring]
        jobs = {}
        for number in range(mark, len(self.writes[ring])):
            _, address, _, phase = self.writes[ring][number]
            if phase == ERR_DATA:
                jobs.setdefault(buffer_index(software, address), [number, 0])
                continue
            index = (address - 8 - software.base) // 16
            if number < len(responses) and responses[number][1] == RESP_OKAY:
                jobs.pop(index, None)
            elif index in jobs:
                jobs[index][1] += 1
        return jobs

    def outstanding(self, ring):
        return len(self.writes[ring]) - len(self.responses[ring])

    def status_writes(self, software, index, mark=0):
        address = software.descriptor(index) + 8
        return [entry for entry in self.writes[software.ring][mark:]
                if entry[3] == ERR_WBACK and entry[1] == address]

    def data_after(self, ring, cycle, mark=0):
        return [entry for entry in self.writes[ring][mark:]
                if entry[3] == ERR_DATA and entry[0] > cycle]

    def reads_after(self, ring, cycle, mark=0):
        return [entry for entry in self.read_addresses[ring][mark:] if entry[0] > cycle]

    def reads_behind(self, ring, address, mark=0):
        """Reads presented after the first read of address from read number mark on."""
        entries = self.read_addresses[ring]
        first = next((n for n in range(mark, len(entries)) if entries[n][1] == address), None)
        return [] if first is None else entries[first + 1:]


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

    # busy must stay clear, read back to back while later jobs are refused
    busy = []
    start_cycle = env.now()
    while len(env.columns) < columns + 2 or env.now() - start_cycle < 2 * CYCLES_COLUMN:
        state = await status_fields(env, fields["shift"])
        if state["busy"]:
            busy.append(env.now())
        if env.now() - start_cycle > 4 * CYCLES_COLUMN:
            env.sb.error(f"{where}: two more columns did not start")
            break
    env.check(not busy, f"{where}: busy set while halted and refusing jobs, first at cycle "
              f"{busy[0] if busy else None}, {len(busy)} reads")
    await wait_dma_idle(env)
    later = await env.read(fields["drops"])
    env.check(later > drops, f"{where}: nothing dropped while halted")
    env.check(len([a for a in env.memory.aw_log if a[1] == ring]) == writes and
              len([a for a in env.memory.ar_log if a[1] == ring]) == reads,
              f"{where}: the halted ring made transfers")
    state = await status_fields(env, fields["shift"])
    env.check(state["halted"], f"{where}: halt cleared without a restart")


DESCS_REGS = {RING_REC: REG_REC_DESCS, RING_EXP: REG_EXP_DESCS}


def check_no_late_read(env, watch, software, where, error_cycle, failed=None, mark=0):
    """No descriptor read after an error until the restart.

    After a write error no read may be presented later than LATE_ADDRESS
    cycles after the error response. After a failed descriptor read (failed
    names its descriptor) the ring reads nothing more.
    """
    ring = software.ring
    if failed is None:
        late = watch.reads_after(ring, error_cycle + LATE_ADDRESS, mark)
        text = f"after the error at cycle {error_cycle}"
    else:
        late = watch.reads_behind(ring, software.descriptor(failed), mark)
        text = f"after the failed read of descriptor {failed}"
    env.check(not late, f"{where}: descriptor reads presented {text}: "
              f"{[(c, hex(a)) for c, a in late[:4]]}")


async def finish_errors(env, mask=0, columns=2, quiet=()):
    """Run on after the last restart, then the accounting of both rings.

    The rings listed in quiet never had an error and must not have dropped
    anything.
    """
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

    # only write-backs answered OKAY are counted, and every offered column is
    # either counted there or dropped
    shorts = 0
    for software in env.rings.values():
        name = RING_FIELDS[software.ring]["name"]
        descs = await env.read(DESCS_REGS[software.ring])
        env.check(descs == len(software.landed), f"{name} DESCS {descs}, "
                  f"{len(software.landed)} descriptors passed by HEAD")
        if software.ring == RING_REC:
            shorts = len(software.landed) - landed_count(software)
    if RING_REC in env.rings:
        offered = await env.read(REG_COL_DONE)
        descs = await env.read(REG_REC_DESCS)
        env.check(offered == descs - shorts + drops, f"COL_DONE {offered}, REC_DESCS {descs} "
                  f"with {shorts} short and REC_DROPS {drops}")
    for ring in quiet:
        fields = RING_FIELDS[ring]
        state = await status_fields(env, fields["shift"])
        quiet_drops = await env.read(fields["drops"])
        env.check(not state["halted"] and not state["src"] and quiet_drops == 0,
                  f"{fields['name']} ring beside the errors: DMA_STATUS {state['raw']:#x}, "
                  f"DROPS {quiet_drops}")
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
                      limit_cycles=LIMIT_CYCLES)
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
        second_seen = watch.errors(RING_REC)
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
        errors = watch.errors(RING_REC)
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
    descs = await env.read(REG_REC_DESCS)
    env.check(descs == len(returned), f"{where}: REC_DESCS {descs} with descriptors "
              f"{returned} written back")
    env.check(bool(raw >> IRQ_REC_DONE & 1) == bool(returned),
              f"{where}: REC_DONE {raw >> IRQ_REC_DONE & 1} with descriptors {returned} "
              f"written back ({raw:#x})")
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
        env.check(env.memory.ram.read(rec.buffers[read_fault[0]][0] & ~7, 8)
                  == bytes([FILL_BYTE]) * 8, f"{where}: data written for the failed read")
    await check_halted_quiet(env, rec, where)
    check_no_late_read(env, watch, rec, where, error_cycle,
                       read_fault[0] if read_fault else None)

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



@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_descriptor_then_status(dut):
    await record_in_flight(dut, SEED_INFLIGHT + 8, [(ERR_DESC, 3, RESP_SLVERR, False),
                                                    (ERR_WBACK, 1, RESP_DECERR, True)],
                           (ERR_DESC, RESP_SLVERR), second_apart=True)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_descriptor_waiting(dut):
    """Data error of one column while the next waits for its descriptor read."""
    seed = SEED_INFLIGHT + 6
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(WAIT_READ_LATENCY, HOLD_LATENCY)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    fields = RING_FIELDS[RING_REC]
    shift = fields["shift"]
    where = "data error on column 0 while column 1 waits for descriptor 1"
    injection = env.memory.inject(ERR_DATA, RING_REC, RESP_SLVERR,
                                  span=fault_span(rec, ERR_DATA, 0))
    await env.start_dma()
    await env.enable(mc_source(env, scene, seed))

    # column 1 started, its descriptor read on the bus
    def read_waiting():
        issued = [entry for entry in env.memory.ar_log if entry[1] == RING_REC]
        return (injection.hits and issued and issued[-1][2] == rec.descriptor(1)
                and watch.reads[RING_REC] < len(issued))
    await wait_for(env, read_waiting, 6 * CYCLES_COLUMN, f"{where}: read on the bus")
    read_cycle = [e for e in env.memory.ar_log if e[2] == rec.descriptor(1)][0][0]
    env.check(watch.jobs(rec) == [0], f"{where}: in flight {watch.jobs(rec)}")
    env.memory.latency(WAIT_READ_LATENCY, RUN_LATENCY)
    await wait_for(env, lambda: watch.first_error(RING_REC) is not None, CYCLES_COLUMN,
                   f"{where}: error response", step=4)

    # halted, still busy with the read on the bus, RESTART ignored
    await env.clocks(8)
    state = await status_fields(env, shift)
    in_bus = env.now() < read_cycle + WAIT_READ_LATENCY
    env.check(in_bus, f"{where}: the read was answered before the check, raise "
              f"WAIT_READ_LATENCY")
    env.check(state["halted"] and state["busy"] and state["src"] == ERR_DATA,
              f"{where}: DMA_STATUS {state['raw']:#x} with the read on the bus, expected "
              f"halted, busy and ERR_SRC 2")
    await env.write(REG_DMA_CTRL, env.dma_run | (1 << fields["restart"]))
    await env.clocks(4)
    state = await status_fields(env, shift)
    env.check(state["halted"], f"{where}: RESTART while busy was performed")

    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    env.check(env.now() >= read_cycle + WAIT_READ_LATENCY,
              f"{where}: busy cleared with the descriptor read on the bus")
    check_error_fields(env, status, shift, ERR_DATA, RESP_SLVERR, where)
    head = await rec.head_register()
    env.check(head == 0, f"{where}: REC_HEAD {head}, expected 0")
    for index in (0, 1):
        count = len(watch.status_writes(rec, index))
        env.check(count == 0, f"{where}: descriptor {index}: {count} status writes")
    env.check(env.memory.ram.read(rec.buffers[1][0] & ~7, 8) == bytes([FILL_BYTE]) * 8,
              f"{where}: descriptor 1 buffer written")
    await check_partial_record(env, watch, rec, 0, 0, where)
    drops = await env.read(REG_REC_DROPS)
    env.check(drops >= 2, f"{where}: REC_DROPS {drops}, expected both columns")
    await check_halted_quiet(env, rec, where)

    rec.arm(0)
    await rec.poll()
    before = len(rec.landed)
    await restart(env, rec, where)
    env.memory.latency(READ_LATENCY, RUN_LATENCY)
    await wait_for(env, lambda: len(rec.landed) > before, 4 * CYCLES_COLUMN,
                   f"{where}: landing after the restart")
    env.check(rec.landed[before].index == 0, f"{where}: first landing after the restart "
              f"in descriptor {rec.landed[before].index}")
    await finish_errors(env)



@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_record_long(dut):
    """Data error on the first burst of a long column while exports share the bus."""
    seed = SEED_INFLIGHT + 7
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(READ_LATENCY, 2)
    watch = BusWatch(env)
    scene = scenes.four_echo_scene(env.num_ch)
    env.sb.missing_allowed = True
    buffers = [(REC_BUF_BASE + 0x2000 * n, REC_BUF_BYTES) for n in range(RING_SIZE)]
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, buffers)
    env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    mask = (1 << env.num_ch) - 1
    fields = RING_FIELDS[RING_REC]
    shift = fields["shift"]
    failing = 1
    where = f"data error on the first burst of column {failing}"
    injection = env.memory.inject(ERR_DATA, RING_REC, RESP_SLVERR,
                                  span=fault_span(rec, ERR_DATA, failing))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))

    await wait_for(env, lambda: injection.hits, 6 * CYCLES_COLUMN, where)
    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    error_cycle = watch.first_error(RING_REC)
    check_error_fields(env, status, shift, ERR_DATA, RESP_SLVERR, where)
    head = await rec.head_register()
    env.check(head == failing, f"{where}: REC_HEAD {head}, expected {failing}")
    await rec.poll()
    env.check([d.index for d in rec.landed] == list(range(failing)),
              f"{where}: descriptors returned {[d.index for d in rec.landed]}")
    late = watch.data_after(RING_REC, error_cycle + LATE_ADDRESS)
    env.check(not late, f"{where}: data bursts addressed after the error at cycle "
              f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
    check_no_late_read(env, watch, rec, where, error_cycle)
    exp_state = await status_fields(env, RING_FIELDS[RING_EXP]["shift"])
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(not exp_state["halted"] and not exp_state["src"]
              and not raw >> RING_FIELDS[RING_EXP]["err"] & 1
              and not raw >> RING_FIELDS[RING_EXP]["drop"] & 1,
              f"{where}: export ring DMA_STATUS {exp_state['raw']:#x}, DMA_IRQ_RAW {raw:#x}")
    sequence = await check_partial_record(env, watch, rec, failing, 0, where)
    bursts = [e for e in watch.writes[RING_REC]
              if e[3] == ERR_DATA and buffer_index(rec, e[1]) == failing]
    written = sum(e[2] + 1 for e in bursts)
    want = env.sb.expected.get(sequence, [])
    env.log.info("%s: %d of the %d beats of column %s addressed", where, written, len(want),
                 sequence)
    env.check(written > 0, f"{where}: no beat of column {sequence} addressed")
    env.check(not watch.status_writes(rec, failing), f"{where}: descriptor written back")
    await check_halted_quiet(env, rec, where)

    rec.arm(failing)
    before = len(rec.landed)
    await restart(env, rec, where)
    await wait_for(env, lambda: len(rec.landed) > before, 4 * CYCLES_COLUMN,
                   f"{where}: landing after the restart")
    env.check(rec.landed[before].index == failing, f"{where}: first landing after the "
              f"restart in descriptor {rec.landed[before].index}")
    await finish_errors(env, mask, quiet=(RING_EXP,))


# =============================================================================
# 2 Export ring
# =============================================================================

async def check_partial_export(env, watch, software, index, mark, key, where):
    """A dropped export's buffer holds a prefix of the model's beats and nothing more.

    key is the (sequence, channel) the export must belong to. Returns the
    beats written.
    """
    address, _ = software.buffers[index]
    start = address & ~7
    bursts = [entry for entry in watch.writes[software.ring][mark:]
              if entry[3] == ERR_DATA and buffer_index(software, entry[1]) == index]
    written = sum(entry[2] + 1 for entry in bursts)
    after = env.memory.ram.read(start + 8 * written, 8)
    env.check(after == bytes([FILL_BYTE]) * 8,
              f"{where}: export descriptor {index} buffer written past its {written} "
              f"addressed beats")
    if not written:
        return 0
    beats = [env.memory.read_word(start + 8 * n) for n in range(written)]
    sequence, channel = key
    result = env.sb.results.get(sequence)
    if result is None:
        await env.clocks(4000)
        result = env.sb.results.get(sequence)
    if result is None:
        env.sb.error(f"{where}: column {sequence} was not checked")
        return written
    want = export_beats(channel, result.model.hist)
    env.check(written <= EXP_BEATS and beats == want[:written],
              f"{where}: export descriptor {index} holds {written} beats that are not a "
              f"prefix of the model's export of column {sequence} channel {channel}")
    return written


def next_export(mask, key):
    """The export taken after key when no channel is refused in between."""
    sequence, channel = key
    for later in range(channel + 1, 32):
        if mask >> later & 1:
            return sequence, later
    return sequence + 1, (mask & -mask).bit_length() - 1


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_export_sending(dut):
    """Data error in the middle of an export while the next one waits."""
    seed = SEED_SENDING
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(READ_LATENCY, 64)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x0F & ((1 << env.num_ch) - 1)
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    fields = RING_FIELDS[RING_EXP]
    shift = fields["shift"]
    failing = 1
    where = f"export data error on burst 6 of export descriptor {failing}"
    injection = env.memory.inject(ERR_DATA, RING_EXP, RESP_SLVERR, skip=5,
                                  span=fault_span(exp, ERR_DATA, failing))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))

    await wait_for(env, lambda: injection.hits, 4 * CYCLES_COLUMN, where)
    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    error_cycle = watch.first_error(RING_EXP)
    check_error_fields(env, status, shift, ERR_DATA, RESP_SLVERR, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> fields["err"] & 1, f"{where}: EXP_ERR not raised ({raw:#x})")
    env.check(raw >> fields["drop"] & 1, f"{where}: EXP_DROP not raised ({raw:#x})")
    head = await exp.head_register()
    env.check(head == failing, f"{where}: EXP_HEAD {head}, expected {failing}")
    await exp.poll()
    returned = [landed.index for landed in exp.landed]
    env.check(returned == list(range(failing)), f"{where}: exports returned {returned}")
    rec_state = await status_fields(env, 0)
    env.check(not rec_state["halted"] and not rec_state["src"],
              f"{where}: the record ring stopped too (DMA_STATUS {rec_state['raw']:#x})")
    env.check(not raw >> RING_FIELDS[RING_REC]["err"] & 1
              and not raw >> RING_FIELDS[RING_REC]["drop"] & 1,
              f"{where}: REC_ERR or REC_DROP raised ({raw:#x})")

    # the failing export stops mid-way, the one behind it is not written
    late = watch.data_after(RING_EXP, error_cycle + LATE_ADDRESS)
    env.check(not late, f"{where}: export bursts addressed after the error at cycle "
              f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
    check_no_late_read(env, watch, exp, where, error_cycle)
    key = next_export(mask, (exp.landed[0].status.sequence, exp.landed[0].status.channel)) \
        if exp.landed else (0, 1)
    written = await check_partial_export(env, watch, exp, failing, 0, key, where)
    env.log.info("%s: %d of %d beats addressed before the error took effect", where,
                 written, EXP_BEATS)
    env.check(written < EXP_BEATS, f"{where}: the whole export was addressed, so the "
              f"test did not reach the drain of its rest")
    for index in range(failing, RING_SIZE):
        count = len(watch.status_writes(exp, index))
        env.check(count == 0, f"{where}: export descriptor {index}: {count} status writes")
        address, length = exp.buffers[index]
        word = env.memory.read_word(exp.descriptor(index) + 8)
        env.check(word == length, f"{where}: export descriptor {index} word 1 is {word:#x}")
        if index > failing:
            env.check(env.memory.ram.read(address & ~7, 8) == bytes([FILL_BYTE]) * 8,
                      f"{where}: export descriptor {index} buffer written")

    # the record ring runs on while the export ring is halted
    records = landed_count(rec)
    await check_halted_quiet(env, exp, where)
    env.check(landed_count(rec) > records or rec.landed, f"{where}: no column landed "
              f"while the export ring was halted")
    rec_drops = await env.read(REG_REC_DROPS)
    env.check(rec_drops == 0, f"{where}: REC_DROPS {rec_drops} with the record ring running")

    exp.arm(failing)
    before = landed_count(exp)
    await restart(env, exp, where)
    await wait_for(env, lambda: landed_count(exp) > before, 4 * CYCLES_COLUMN,
                   f"{where}: export after the restart")
    first_landed = [d for d in exp.landed if not d.status.short][before]
    env.check(first_landed.index == failing, f"{where}: first export after the restart "
              f"in descriptor {first_landed.index}")
    await finish_errors(env, mask, quiet=(RING_REC,))



@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_export_status_sending(dut):
    """Write-back error of one export while the next one sends its data."""
    seed = SEED_SENDING + 1
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(READ_LATENCY, 64)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x0F & ((1 << env.num_ch) - 1)
    env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    fields = RING_FIELDS[RING_EXP]
    shift = fields["shift"]
    where = "export write-back error on descriptor 0 while descriptor 1 is sent"
    injection = env.memory.inject(ERR_WBACK, RING_EXP, RESP_DECERR, land=True,
                                  span=fault_span(exp, ERR_WBACK, 0))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))

    await wait_for(env, lambda: injection.hits, 4 * CYCLES_COLUMN, where)
    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    error_cycle = watch.first_error(RING_EXP)
    check_error_fields(env, status, shift, ERR_WBACK, RESP_DECERR, where)
    head = await exp.head_register()
    env.check(head == 0, f"{where}: EXP_HEAD {head}, expected 0")
    descs = await env.read(REG_EXP_DESCS)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(descs == 0 and not raw >> IRQ_EXP_DONE & 1, f"{where}: EXP_DESCS {descs}, "
              f"EXP_DONE {raw >> IRQ_EXP_DONE & 1} after a failed write-back whose status "
              f"word landed")
    await exp.poll()
    env.check(not exp.landed, f"{where}: exports returned {[d.index for d in exp.landed]}")
    late = watch.data_after(RING_EXP, error_cycle + LATE_ADDRESS)
    env.check(not late, f"{where}: export bursts addressed after the error at cycle "
              f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
    check_no_late_read(env, watch, exp, where, error_cycle)

    # the failing export whole in its buffer, the next one cut short
    first_beat = env.memory.read_word(exp.buffers[0][0] & ~7)
    key = (0, first_beat >> 59 & 0x1F)
    written = await check_partial_export(env, watch, exp, 0, 0, key, where)
    env.check(written == EXP_BEATS, f"{where}: descriptor 0 holds {written} beats")
    written = await check_partial_export(env, watch, exp, 1, 0, next_export(mask, key), where)
    env.log.info("%s: %d of %d beats of descriptor 1 addressed before the error took "
                 "effect", where, written, EXP_BEATS)
    env.check(0 < written < EXP_BEATS, f"{where}: descriptor 1 has {written} beats "
              f"addressed, so the test did not reach the drain of a job being sent")
    env.check(len(watch.status_writes(exp, 0)) == 1 and not watch.status_writes(exp, 1),
              f"{where}: status writes {len(watch.status_writes(exp, 0))} and "
              f"{len(watch.status_writes(exp, 1))} on descriptors 0 and 1")
    drops = await env.read(REG_EXP_DROPS)
    env.check(drops >= 2, f"{where}: EXP_DROPS {drops}")

    # word 1 at HEAD written again before the restart
    exp.arm(0)
    exp.arm(1)
    before = landed_count(exp)
    await restart(env, exp, where)
    await wait_for(env, lambda: landed_count(exp) > before, 4 * CYCLES_COLUMN,
                   f"{where}: export after the restart")
    env.check(exp.landed[before].index == 0, f"{where}: first export after the restart in "
              f"descriptor {exp.landed[before].index}")
    await finish_errors(env, mask)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_descriptor_beats(dut):
    """ERR_RESP keeps the first beat of a descriptor read that is not OKAY."""
    seed = SEED_SENDING + 2
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(READ_LATENCY, RUN_LATENCY)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    shift = RING_FIELDS[RING_REC]["shift"]
    await env.start_dma()
    await env.enable(mc_source(env, scene, seed))
    cases = (((RESP_OKAY, RESP_DECERR), RESP_DECERR),
             ((RESP_SLVERR, RESP_DECERR), RESP_SLVERR),
             ((RESP_EXOKAY, RESP_OKAY), RESP_EXOKAY))
    for beats, resp in cases:
        head = await rec.head_register()
        failing = (head + 1) % rec.size
        where = f"descriptor {failing} read with beat responses {beats}"
        mark = len(watch.writes[RING_REC])

        # the column before it held in flight
        env.memory.latency(READ_LATENCY, HOLD_LATENCY)
        injection = env.memory.inject(ERR_DESC, RING_REC, resp, beats=beats,
                                      span=fault_span(rec, ERR_DESC, failing))
        await wait_for(env, lambda: injection.hits, 4 * CYCLES_COLUMN, where)
        env.check(len(watch.jobs(rec, mark)) >= 1, f"{where}: no column in flight")
        env.memory.latency(READ_LATENCY, RUN_LATENCY)
        status = await wait_halted(env, shift, where)
        if status is None:
            env.finish()
        check_error_fields(env, status, shift, ERR_DESC, resp, where)
        dma_head = await rec.head_register()
        env.check(dma_head == failing, f"{where}: REC_HEAD {dma_head}, expected {failing}")
        env.check(env.memory.ram.read(rec.buffers[failing][0] & ~7, 8)
                  == bytes([FILL_BYTE]) * 8, f"{where}: buffer written")
        await rec.poll()
        before = len(rec.landed)
        await restart(env, rec, where)
        await wait_for(env, lambda: len(rec.landed) > before, 4 * CYCLES_COLUMN,
                       f"{where}: landing after the restart")
        env.check(rec.landed[before].index == failing, f"{where}: first landing after the "
                  f"restart in descriptor {rec.landed[before].index}")
        for key in (RING_REC, RING_EXP):
            watch.read_errors[key] = []
    await finish_errors(env)


# -----------------------------------------------------------------------------
# A failed read ahead that no export uses
# -----------------------------------------------------------------------------

UNUSED_READ_LATENCY = 300         # a read ahead answers while the export before it is sent
UNUSED_DESCRIPTOR   = 7           # last export of the first column, read furthest ahead


async def check_waiting_drained(env, watch, exp, injection, shift, fields, drops_before,
                                sending, waiting, where):
    """The export being sent lands and the waiting one is drained and counted,
    with no halt and no error. The drain does not set the busy bit, and its
    drop is counted at its end."""
    if not await ring_idle(env, shift, HANG_CYCLES, where):
        env.finish()
    drops = drops_before
    start_cycle = env.now()
    while drops == drops_before and env.now() - start_cycle < 2 * EXP_BEATS:
        await env.clocks(32)
        drops = await env.read(REG_EXP_DROPS)
    env.check(drops > drops_before, f"{where}: EXP_DROPS {drops_before} to {drops}")
    env.check(bool(injection.hits) and bool(watch.read_errors[RING_EXP]),
              f"{where}: the error response did not reach the ring")
    status = await env.read(REG_DMA_STATUS)
    env.check(status >> shift & STATUS_ERR_BITS == 0, f"{where}: DMA_STATUS {status:#x}, "
              f"expected the export ring running with no error")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(not raw >> fields["err"] & 1, f"{where}: EXP_ERR raised ({raw:#x})")
    env.check(raw >> fields["drop"] & 1, f"{where}: EXP_DROP not raised ({raw:#x})")
    await exp.poll()
    head = await exp.head_register()
    env.check(head == waiting, f"{where}: EXP_HEAD {head}, expected {waiting}")
    env.check(exp.landed and exp.landed[-1].index == sending,
              f"{where}: last export returned in descriptor "
              f"{exp.landed[-1].index if exp.landed else None}")


async def unused_read_run(dut, seed, on_bus):
    """EXP_RUN cleared while the failed read ahead of a waiting export is held or on the bus.

    The export that would have used the descriptor is drained, so the error
    belongs to no export and must not halt the ring.
    """
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(UNUSED_READ_LATENCY, 2)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = (1 << env.num_ch) - 1
    env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    fields = RING_FIELDS[RING_EXP]
    shift = fields["shift"]
    waiting = UNUSED_DESCRIPTOR
    sending = waiting - 1
    descriptor = exp.descriptor(waiting)
    where = (f"EXP_RUN cleared with the failed read ahead of descriptor {waiting} "
             f"{'on the bus' if on_bus else 'answered'} while descriptor {sending} is sent")
    injection = env.memory.inject(ERR_DESC, RING_EXP, RESP_SLVERR,
                                  span=fault_span(exp, ERR_DESC, waiting))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: exp.landed, 4 * CYCLES_COLUMN, "first export")
    await env.write(REG_DMA_IRQ_RAW, 0x77)

    # the read ahead answered, or still on the bus, with the export before it
    # still sending
    tracker = ExportTracker(env, exp)
    start_cycle = env.now()
    while True:
        await FallingEdge(dut.clk)
        tracker.update()
        issued = any(address == descriptor for _, address in watch.read_addresses[RING_EXP])
        answered = issued and watch.reads[RING_EXP] >= len(watch.read_addresses[RING_EXP])
        ready = issued and not answered if on_bus else answered
        if ready and tracker.sending == sending and tracker.addressed < EXP_BEATS - 16:
            break
        if tracker.sending == waiting or env.now() - start_cycle > 4 * CYCLES_COLUMN:
            env.sb.error(f"{where}: not reached (export on descriptor {tracker.sending}, "
                         f"read issued {issued}, answered {answered})")
            env.finish()
    drops_before = await env.read(REG_EXP_DROPS)
    await env.write(REG_DMA_CTRL, 1 << CTRL_REC_RUN)
    cleared = env.now()
    tracker.update()
    env.log.info("%s, %d beats of it addressed", where, tracker.addressed)
    env.check(tracker.sending == sending, f"{where}: the waiting export started before the "
              f"write")

    await check_waiting_drained(env, watch, exp, injection, shift, fields, drops_before,
                                sending, waiting, where)
    env.check(untouched(env, exp, waiting), f"{where}: descriptor {waiting} or its buffer "
              f"written")

    # EXP_RUN again: the descriptor is read once more and used
    before = landed_count(exp)
    await env.write(REG_DMA_CTRL, (1 << CTRL_REC_RUN) | (1 << CTRL_EXP_RUN))
    await wait_for(env, lambda: landed_count(exp) > before, 4 * CYCLES_COLUMN,
                   f"{where}: export after EXP_RUN was set again")
    first_landed = [d for d in exp.landed if not d.status.short][before]
    env.check(first_landed.index == waiting, f"{where}: first export after EXP_RUN in "
              f"descriptor {first_landed.index}")
    again = [cycle for cycle, address in watch.read_addresses[RING_EXP]
             if address == descriptor and cycle > cleared]
    env.check(len(again) == 1, f"{where}: descriptor {waiting} read {len(again)} times after "
              f"EXP_RUN was cleared, expected once")
    await finish_errors(env, mask)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_unused_read_answered(dut):
    await unused_read_run(dut, SEED_UNUSED, on_bus=False)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_unused_read_on_bus(dut):
    await unused_read_run(dut, SEED_UNUSED + 1, on_bus=True)


# =============================================================================
# 3 Both rings
# =============================================================================

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_both_rings(dut):
    """Data errors on both rings while each has writes held."""
    seed = SEED_BOTH
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(READ_LATENCY, HOLD_LATENCY)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x03
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    rec_job, exp_burst = 1, 2
    where = (f"record data error on job {rec_job} and export data error on burst "
             f"{exp_burst + 1} of export 0")
    rec_injection = env.memory.inject(ERR_DATA, RING_REC, RESP_DECERR,
                                      span=fault_span(rec, ERR_DATA, rec_job))
    exp_injection = env.memory.inject(ERR_DATA, RING_EXP, RESP_SLVERR, skip=exp_burst,
                                      span=fault_span(exp, ERR_DATA, 0))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))

    await wait_for(env, lambda: len(watch.jobs(rec)) >= QUEUE_JOBS, 8 * CYCLES_COLUMN,
                   f"{where}: four columns in flight")
    env.check(rec_injection.hits and exp_injection.hits,
              f"{where}: failing bursts not addressed while responses were held")
    env.log.info("%s: columns in flight on %s, export jobs %s, %d record and %d export "
                 "writes without a response", where, watch.jobs(rec), watch.jobs(exp),
                 watch.outstanding(RING_REC), watch.outstanding(RING_EXP))
    env.check(watch.outstanding(RING_EXP) > 0, f"{where}: no export write held")
    env.memory.latency(READ_LATENCY, RUN_LATENCY)

    for software, job, resp in ((rec, rec_job, RESP_DECERR), (exp, 0, RESP_SLVERR)):
        ring = software.ring
        fields = RING_FIELDS[ring]
        name = f"{where}, {fields['name']} ring"
        status = await wait_halted(env, fields["shift"], name)
        if status is None:
            env.finish()
        check_error_fields(env, status, fields["shift"], ERR_DATA, resp, name)
        head = await software.head_register()
        env.check(head == job, f"{name}: HEAD {head}, expected {job}")
        late = watch.data_after(ring, watch.first_error(ring) + LATE_ADDRESS)
        env.check(not late, f"{name}: data addressed after the error: "
                  f"{[(c, hex(a)) for c, a, _, _ in late[:4]]}")
        check_no_late_read(env, watch, software, name, watch.first_error(ring))
    raw = await env.read(REG_DMA_IRQ_RAW)
    for ring in (RING_REC, RING_EXP):
        fields = RING_FIELDS[ring]
        env.check(raw >> fields["err"] & 1 and raw >> fields["drop"] & 1,
                  f"{where}: {fields['name']} ERR or DROP not raised ({raw:#x})")
    for software in (rec, exp):
        await software.poll()
    env.check([d.index for d in rec.landed] == list(range(rec_job)),
              f"{where}: record descriptors returned {[d.index for d in rec.landed]}")
    env.check(not exp.landed, f"{where}: export descriptors returned "
              f"{[d.index for d in exp.landed]}")
    for job in range(rec_job, QUEUE_JOBS):
        await check_partial_record(env, watch, rec, job, 0, where)
        env.check(not watch.status_writes(rec, job), f"{where}: record descriptor {job} "
                  f"written back")
    env.check(not watch.status_writes(exp, 0), f"{where}: export descriptor 0 written back")

    # restart both, records and exports land again
    touched = {buffer_index(rec, a) for _, a, _, p in watch.writes[RING_REC] if p == ERR_DATA}
    for job in touched - {d.index for d in rec.landed}:
        rec.arm(job)
    touched = {buffer_index(exp, a) for _, a, _, p in watch.writes[RING_EXP] if p == ERR_DATA}
    for job in touched:
        exp.arm(job)
    records, exports = landed_count(rec), landed_count(exp)
    await restart(env, rec, where)
    await restart(env, exp, where)
    await wait_for(env, lambda: landed_count(rec) > records and landed_count(exp) > exports,
                   4 * CYCLES_COLUMN, f"{where}: landing on both rings after the restart")
    await finish_errors(env, mask)


async def latency_in_flight(env, read, write, where):
    """Change the memory latency while a write response is open at the delay line.

    A change from zero comes in the cycle after a last write beat, before its
    response. Any other change comes while responses wait in the line.
    """
    dut = env.dut
    from_zero = int(dut.write_latency.value) == 0
    start_cycle = env.now()
    while env.now() - start_cycle < 2 * CYCLES_COLUMN:
        await FallingEdge(dut.clk)
        if from_zero and dut.mst_wvalid.value and dut.mst_wlast.value and \
                dut.axi_wready.value:
            await RisingEdge(dut.clk)
            env.memory.latency(read, write)
            return
        if not from_zero and int(dut.lat_pending.value):
            env.memory.latency(read, write)
            return
    env.sb.error(f"{where}: no write response open to change the latency under")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_record_beside_export(dut):
    """A record data error leaves the export ring running, its exports and counters whole.

    The delay line is switched on and off while write responses are open.
    """
    seed = SEED_BESIDE
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x0F & ((1 << env.num_ch) - 1)
    rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    failing = 2
    where = f"record data error on column {failing} with exports running"
    injection = env.memory.inject(ERR_DATA, RING_REC, RESP_SLVERR,
                                  span=fault_span(rec, ERR_DATA, failing))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))

    await wait_for(env, lambda: exp.landed, 4 * CYCLES_COLUMN, f"{where}: first export")
    await latency_in_flight(env, READ_LATENCY, 64, where)
    await wait_for(env, lambda: injection.hits, 6 * CYCLES_COLUMN, where)
    status = await wait_halted(env, 0, where)
    if status is None:
        env.finish()
    error_cycle = watch.first_error(RING_REC)
    check_error_fields(env, status, 0, ERR_DATA, RESP_SLVERR, where)
    head = await rec.head_register()
    env.check(head == failing, f"{where}: REC_HEAD {head}, expected {failing}")
    check_no_late_read(env, watch, rec, where, error_cycle)

    # the export ring sees nothing of it
    fields = RING_FIELDS[RING_EXP]
    exp_state = await status_fields(env, fields["shift"])
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(not exp_state["halted"] and not exp_state["src"],
              f"{where}: export ring DMA_STATUS {exp_state['raw']:#x}")
    env.check(not raw >> fields["err"] & 1 and not raw >> fields["drop"] & 1,
              f"{where}: EXP_ERR or EXP_DROP raised ({raw:#x})")
    exports = landed_count(exp)
    await wait_for(env, lambda: landed_count(exp) > exports, 2 * CYCLES_COLUMN,
                   f"{where}: an export landing while the record ring is halted")
    await latency_in_flight(env, 0, 0, where)
    await check_halted_quiet(env, rec, where)
    exp_drops = await env.read(REG_EXP_DROPS)
    env.check(exp_drops == 0, f"{where}: EXP_DROPS {exp_drops}")

    touched = {buffer_index(rec, a) for _, a, _, p in watch.writes[RING_REC] if p == ERR_DATA}
    for job in touched - {d.index for d in rec.landed}:
        rec.arm(job)
    before = landed_count(rec)
    await restart(env, rec, where)
    await wait_for(env, lambda: landed_count(rec) > before, 4 * CYCLES_COLUMN,
                   f"{where}: landing after the restart")
    env.check(rec.landed[before].index == failing, f"{where}: first landing after the "
              f"restart in descriptor {rec.landed[before].index}")
    await finish_errors(env, mask, quiet=(RING_EXP,))


# =============================================================================
# 4 Random errors
# =============================================================================

EPISODES       = 5
RANDOM_READ    = (4, 16, 200)
RANDOM_WRITE   = (8, 64, 300)


@dataclass
class RandomFault:
    """One drawn error and what the ring must show for it."""
    ring:      int
    phase:     int
    resp:      int
    offset:    int
    failing:   int
    where:     str
    mark:      int
    read_mark: int
    landed:    int
    injection: object


async def draw_fault(env, watch, rng, ring, number):
    """Draw and arm an error on the descriptor 0 to 3 past HEAD (0 or 1 for exports)."""
    software = env.rings[ring]
    phase = rng.choice((ERR_DATA, ERR_WBACK, ERR_DESC))
    responses = (RESP_SLVERR, RESP_DECERR) + ((RESP_EXOKAY,) if phase == ERR_DATA else ())
    resp = rng.choice(responses)
    land = phase == ERR_WBACK and rng.random() < 0.5
    offset = rng.randrange(QUEUE_JOBS if ring == RING_REC else 2)
    head = await software.head_register()
    failing = (head + offset) % software.size
    names = {ERR_DESC: "descriptor read", ERR_DATA: "data write", ERR_WBACK: "write-back"}
    where = (f"episode {number}: {RING_FIELDS[ring]['name']} ring {names[phase]} error "
             f"{resp} on descriptor {failing} (HEAD {head})")
    injection = env.memory.inject(phase, ring, resp, land=land,
                                  span=fault_span(software, phase, failing))
    return RandomFault(ring=ring, phase=phase, resp=resp, offset=offset, failing=failing,
                       where=where, mark=len(watch.writes[ring]),
                       read_mark=len(watch.read_addresses[ring]),
                       landed=len(software.landed), injection=injection)


async def hold_until_queued(env, watch, fault, read_latency, write_latency):
    """Responses held until the record columns ahead of the failing one are in flight."""
    software = env.rings[fault.ring]
    need = fault.offset + (0 if fault.phase == ERR_DESC else 1)
    most = 0
    start_cycle = env.now()
    while env.now() - start_cycle < 6 * CYCLES_COLUMN:
        most = max(most, len(watch.jobs(software, fault.mark)))
        if most >= need:
            break
        await env.clocks(64)
    env.log.info("%s: %d columns in flight at most", fault.where, most)
    env.check(most >= need, f"{fault.where}: only {most} columns in flight, {need} wanted")
    env.memory.latency(read_latency, write_latency)


async def check_fault(env, watch, fault, late_check):
    """The halt, the registers and the memory after one drawn error."""
    software = env.rings[fault.ring]
    fields = RING_FIELDS[fault.ring]
    shift = fields["shift"]
    where = fault.where
    await wait_for(env, lambda: fault.injection.hits, 8 * CYCLES_COLUMN, f"{where}: injection")
    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    check_error_fields(env, status, shift, fault.phase, fault.resp, where)
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> fields["err"] & 1 and raw >> fields["drop"] & 1,
              f"{where}: ERR or DROP not raised ({raw:#x})")
    dma_head = await software.head_register()
    env.check(dma_head == fault.failing, f"{where}: HEAD {dma_head}, expected {fault.failing}")
    await software.poll()

    # nothing written back from the failing descriptor on, no data after the error
    error_cycle = watch.first_error(fault.ring)
    if late_check:
        late = watch.data_after(fault.ring, error_cycle + LATE_ADDRESS, fault.mark)

        # A failed read ahead halts the ring only when its job starts, so the
        # jobs before it still send their data.
        if fault.phase == ERR_DESC:
            returned = {landed.index for landed in software.landed[fault.landed:]}
            late = [entry for entry in late
                    if buffer_index(software, entry[1]) not in returned]
        env.check(not late, f"{where}: data addressed after the error at cycle "
                  f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
        check_no_late_read(env, watch, software, where, error_cycle,
                           fault.failing if fault.phase == ERR_DESC else None,
                           fault.read_mark)
    dropped = watch.dropped_jobs(software, fault.mark)
    env.log.info("%s: dropped jobs with data on descriptors %s", where, sorted(dropped))
    for index, (first, failed) in dropped.items():
        whole = index == fault.failing and fault.phase == ERR_WBACK
        env.check(failed == int(whole), f"{where}: descriptor {index}: {failed} failed "
                  f"status writes, expected {int(whole)}")
        if fault.ring == RING_REC:
            await check_partial_record(env, watch, software, index, first, where, whole=whole)
    if fault.phase == ERR_DESC:
        env.check(fault.failing not in dropped, f"{where}: data written after a failed read")
    return list(dropped)


async def restart_fault(env, watch, fault, touched, quiet):
    """Descriptors written again, the restart, the next landing at HEAD."""
    software = env.rings[fault.ring]
    if quiet:
        await check_halted_quiet(env, software, fault.where)
    for index in set(touched) | {fault.failing}:
        software.arm(index)
    before = landed_count(software)
    await restart(env, software, fault.where)
    await wait_for(env, lambda: landed_count(software) > before, 6 * CYCLES_COLUMN,
                   f"{fault.where}: landing after the restart")
    first_landed = [d for d in software.landed if not d.status.short][before]
    env.check(first_landed.index == fault.failing, f"{fault.where}: first landing after "
              f"the restart in descriptor {first_landed.index}")


def forget_errors(watch):
    """Clear the error records, so the next episode finds its own first error."""
    for key in (RING_REC, RING_EXP):
        watch.responses[key] = [(cycle, RESP_OKAY) for cycle, _ in watch.responses[key]]
        watch.read_errors[key] = []


async def random_episode(env, watch, rng, number, late_check):
    ring = rng.choice((RING_REC, RING_REC, RING_EXP))
    read_latency, write_latency = rng.choice(RANDOM_READ), rng.choice(RANDOM_WRITE)
    fault = await draw_fault(env, watch, rng, ring, number)
    hold = ring == RING_REC and fault.offset > 0
    fault.where += f", latencies {read_latency} and {write_latency}"
    env.log.info("%s%s", fault.where, ", held first" if hold else "")
    env.memory.latency(read_latency, HOLD_LATENCY if hold else write_latency)
    if hold:
        await hold_until_queued(env, watch, fault, read_latency, write_latency)
    touched = await check_fault(env, watch, fault, late_check)
    other = RING_FIELDS[RING_EXP if ring == RING_REC else RING_REC]
    state = await status_fields(env, other["shift"])
    env.check(not state["halted"] and not state["src"], f"{fault.where}: the {other['name']} "
              f"ring stopped too (DMA_STATUS {state['raw']:#x})")
    forget_errors(watch)
    await restart_fault(env, watch, fault, touched, quiet=rng.random() < 0.5)


async def both_episode(env, watch, rng, number, late_check):
    """One drawn error on each ring in the same stretch of traffic."""
    read_latency, write_latency = rng.choice(RANDOM_READ), rng.choice(RANDOM_WRITE)
    faults = [await draw_fault(env, watch, rng, ring, number) for ring in (RING_REC, RING_EXP)]
    hold = faults[0].offset > 0
    env.log.info("%s and %s, latencies %d and %d%s", faults[0].where, faults[1].where,
                 read_latency, write_latency, ", held first" if hold else "")
    env.memory.latency(read_latency, HOLD_LATENCY if hold else write_latency)
    if hold:
        await hold_until_queued(env, watch, faults[0], read_latency, write_latency)
    touched = [await check_fault(env, watch, fault, late_check) for fault in faults]
    forget_errors(watch)
    for fault, dropped in zip(faults, touched):
        await restart_fault(env, watch, fault, dropped, quiet=False)


async def random_run(dut, seed, backpressure, episode=random_episode):
    env = await start(dut, seed, regs=race_regs(), backpressure=backpressure,
                      limit_cycles=2 * LIMIT_CYCLES)
    rng = random.Random(seed)

    env.memory.latency(READ_LATENCY, RUN_LATENCY)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = 0x05
    env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: env.rings[RING_REC].landed, 5 * CYCLES_COLUMN,
                   "first landing")
    for number in range(EPISODES):
        await episode(env, watch, rng, number, late_check=backpressure == 0)
        env.memory.latency(READ_LATENCY, RUN_LATENCY)
    await finish_errors(env, mask)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_dma_error_random_0(dut):
    await random_run(dut, SEED_RANDOM[0], 0.0)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_dma_error_random_1(dut):
    await random_run(dut, SEED_RANDOM[1], 0.0)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_dma_error_random_2(dut):
    await random_run(dut, SEED_RANDOM[2], 0.3)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_dma_error_random_both_0(dut):
    await random_run(dut, SEED_RANDOM_BOTH[0], 0.0, episode=both_episode)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_dma_error_random_both_1(dut):
    await random_run(dut, SEED_RANDOM_BOTH[1], 0.3, episode=both_episode)


# -----------------------------------------------------------------------------
# A failed read ahead taken back by TAIL
# -----------------------------------------------------------------------------

PAUSE_SETTLE = 64                 # a poll that had started has written TAIL by then


async def wait_read_ahead(env, watch, exp, waiting, on_bus, where):
    """Wait until the read ahead of descriptor waiting is answered, or on the bus,
    while the export before it is sent, and return the export tracker.

    Software stops handing export descriptors back once the read is issued,
    so its own TAIL writes cannot follow the test's own register accesses.
    """
    dut = env.dut
    sending = (waiting - 1) % exp.size
    descriptor = exp.descriptor(waiting)
    tracker = ExportTracker(env, exp)
    paused_at = None
    start_cycle = env.now()
    while True:
        await FallingEdge(dut.clk)
        tracker.update()
        issued = any(address == descriptor for _, address in watch.read_addresses[RING_EXP])
        if issued and paused_at is None:
            env.polling_paused = True
            exp.handback = False
            paused_at = env.now()
        answered = issued and watch.reads[RING_EXP] >= len(watch.read_addresses[RING_EXP])
        ready = issued and not answered if on_bus else answered
        settled = paused_at is not None and env.now() - paused_at >= PAUSE_SETTLE
        if ready and settled and tracker.sending == sending and \
                tracker.addressed < EXP_BEATS - 16:
            return tracker
        if tracker.sending == waiting or env.now() - start_cycle > 4 * CYCLES_COLUMN:
            env.sb.error(f"{where}: not reached (export on descriptor {tracker.sending}, "
                         f"read issued {issued}, answered {answered})")
            env.finish()


async def tail_back_read_run(dut, seed, on_bus):
    """EXP_TAIL moved back over the failed read ahead of a waiting export.

    The descriptor is no longer owned, so the copy and its error are dropped,
    the waiting export is drained at its start, and the descriptor is read
    again once it is handed over again.
    """
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(UNUSED_READ_LATENCY, 2)
    watch = BusWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    mask = (1 << env.num_ch) - 1
    env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    fields = RING_FIELDS[RING_EXP]
    shift = fields["shift"]
    waiting = UNUSED_DESCRIPTOR
    sending = waiting - 1
    descriptor = exp.descriptor(waiting)
    where = (f"EXP_TAIL moved back onto descriptor {waiting} with its failed read ahead "
             f"{'on the bus' if on_bus else 'answered'} while descriptor {sending} is sent")
    injection = env.memory.inject(ERR_DESC, RING_EXP, RESP_SLVERR,
                                  span=fault_span(exp, ERR_DESC, waiting))
    starts = export_starts(env)
    await env.start_dma(mask=mask)
    await env.enable(mc_source(env, scene, seed))
    await wait_for(env, lambda: exp.landed, 4 * CYCLES_COLUMN, "first export")
    await env.write(REG_DMA_IRQ_RAW, 0x77)

    tracker = await wait_read_ahead(env, watch, exp, waiting, on_bus, where)
    drops_before = await env.read(REG_EXP_DROPS)
    tail_before = await env.read(REG_EXP_TAIL)
    head = await exp.head_register()
    env.check((waiting - head) % exp.size < (tail_before - head) % exp.size,
              f"{where}: EXP_HEAD {head} and EXP_TAIL {tail_before} do not hand over "
              f"descriptor {waiting}")
    await env.write(REG_EXP_TAIL, waiting)
    written = env.now()
    exp.tail = waiting
    tracker.update()
    env.log.info("%s, %d beats of it addressed", where, tracker.addressed)
    env.check(tracker.sending == sending, f"{where}: the waiting export started before the "
              f"write")
    tail = await env.read(REG_EXP_TAIL)
    env.check(tail == waiting, f"{where}: EXP_TAIL {tail}, expected the write performed "
              f"({waiting})")

    await check_waiting_drained(env, watch, exp, injection, shift, fields, drops_before,
                                sending, waiting, where)

    # Later channels are refused while the ring owns nothing. One or two
    # exports can have been taken before the write, and both are drained.
    await env.clocks(CYCLES_COLUMN // 2)
    later = [(sequence, ch) for cycle, sequence, ch in starts if cycle > written]
    later_drops = await env.read(REG_EXP_DROPS)
    env.check(1 + len(later) <= later_drops - drops_before <= 2 + len(later),
              f"{where}: EXP_DROPS {drops_before} to {later_drops}, expected the waiting "
              f"export and the {len(later)} channels started since the write")
    env.check(not any(key in env.exports for key in later),
              f"{where}: a channel started since the write was exported")
    reads = [(cycle, hex(address)) for cycle, address in watch.read_addresses[RING_EXP]
             if cycle > written]
    env.check(not reads, f"{where}: export descriptor reads while the ring owned no "
              f"descriptor {reads[:4]}")
    env.check(untouched(env, exp, waiting), f"{where}: descriptor {waiting} or its buffer "
              f"written")
    status = await env.read(REG_DMA_STATUS)
    env.check(status >> shift & (STATUS_ERR_BITS | 1) == 0, f"{where}: DMA_STATUS "
              f"{status:#x} with the ring owning no descriptor, expected idle with no error")

    # handed over again: read once more and used
    before = landed_count(exp)
    exp.handback = True
    env.polling_paused = False
    await exp.give(exp.size)
    await wait_for(env, lambda: landed_count(exp) > before, 4 * CYCLES_COLUMN,
                   f"{where}: export after the descriptors were handed over again")
    first_landed = [d for d in exp.landed if not d.status.short][before]
    env.check(first_landed.index == waiting, f"{where}: first export after the hand-over "
              f"in descriptor {first_landed.index}")
    again = [cycle for cycle, address in watch.read_addresses[RING_EXP]
             if address == descriptor and cycle > written]
    env.check(len(again) == 1, f"{where}: descriptor {waiting} read {len(again)} times after "
              f"EXP_TAIL was moved back, expected once")
    status = await env.read(REG_DMA_STATUS)
    env.check(status >> shift & STATUS_ERR_BITS == 0, f"{where}: DMA_STATUS {status:#x} "
              f"after the hand-over")
    await finish_errors(env, mask)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_tail_back_answered(dut):
    await tail_back_read_run(dut, SEED_UNUSED + 2, on_bus=False)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_tail_back_on_bus(dut):
    await tail_back_read_run(dut, SEED_UNUSED + 3, on_bus=True)


# =============================================================================
# 5 Reset with an error and jobs in flight
# =============================================================================

SEED_RESET       = 391
RESET_LENGTH     = 6
RESET_RING_BASE  = 0x0004_0000    # the moved ring, above every old descriptor and buffer
RESET_BUF_BASE   = 0x0005_0000
QUIET_CYCLES     = 200
EXPORT_LATENCY   = 64             # an export still sending when its error returns

# outputs that interface section 9.2 and section 1.2 hold low during reset
RESET_LOW = ("dut_awready", "dut_wready", "dut_arready", "dut_bvalid", "dut_rvalid",
             "mst_awvalid", "mst_wvalid", "mst_arvalid", "mst_bready", "mst_rready",
             "laser_trig")


class BurstWatch:
    """Write beats taken at the DUT port within the open burst."""

    def __init__(self, env):
        self.env = env
        self.in_burst = 0
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value:
                self.in_burst = 0
            elif dut.mst_wvalid.value and dut.axi_wready.value:
                self.in_burst = 0 if dut.mst_wlast.value else self.in_burst + 1

    def mid_burst(self):
        dut = self.env.dut
        return self.in_burst >= 2 and bool(dut.mst_wvalid.value) and not dut.mst_wlast.value


async def watch_reset(env, seen):
    """Outputs in every reset cycle and in the two cycles after it."""
    dut = env.dut
    await FallingEdge(dut.clk)
    while dut.rst_n.value:
        await FallingEdge(dut.clk)
    seen["start"] = env.now()
    while not dut.rst_n.value:
        high = [name for name in RESET_LOW if getattr(dut, name).value]
        if high:
            seen["high"].append((env.now(), high))
        await FallingEdge(dut.clk)
    seen["end"] = env.now()
    for key in ("first", "second"):
        seen[key] = {name: int(getattr(dut, name).value)
                     for name in ("dut_awready", "dut_wready", "dut_arready",
                                  "mst_bready", "mst_rready")}
        await FallingEdge(dut.clk)


async def reset_with_probe(env, read_address, write_address, write_data, where):
    """Reset from the next cycle, with a read and a write presented in the first
    cycle after it; returns the read data."""
    dut = env.dut
    seen = {"high": []}
    watcher = cocotb.start_soon(watch_reset(env, seen))
    dut.probe_araddr.value = read_address
    dut.probe_awaddr.value = write_address
    dut.probe_wdata.value = write_data
    dut.probe_arm.value = 1
    dut.reset_request.value = 1
    await env.clocks(RESET_LENGTH)
    dut.reset_request.value = 0
    await watcher
    await env.clocks(8)
    env.log.info("%s: reset in cycles %d to %d", where, seen["start"], seen["end"] - 1)

    # nothing is taken or offered while in reset
    env.check(not seen["high"], f"{where}: outputs high in reset {seen['high'][:4]}")
    first, second = seen["first"], seen["second"]
    env.check(first["dut_awready"] and first["dut_wready"] and first["dut_arready"],
              f"{where}: AXI4-Lite ready outputs in the first cycle after reset {first}")
    env.check(not first["mst_bready"] and not first["mst_rready"] and second["mst_bready"]
              and second["mst_rready"], f"{where}: bready and rready {first} in the first "
              f"cycle after reset and {second} in the second")

    # the probe's read and write taken in the first cycle and answered
    env.check(int(dut.probe_ar_first_r.value) == 1, f"{where}: read not taken in the first "
              f"cycle after reset")
    env.check(int(dut.probe_aw_first_r.value) == 1 and int(dut.probe_w_first_r.value) == 1,
              f"{where}: write not taken in the first cycle after reset")
    env.check(int(dut.probe_r_done_r.value) == 1 and
              int(dut.probe_rresp_r.value) == RESP_OKAY,
              f"{where}: first-cycle read of {read_address:#05x} not answered OKAY")
    env.check(int(dut.probe_b_done_r.value) == 1 and int(dut.probe_bresp_r.value) == RESP_OKAY,
              f"{where}: first-cycle write of {write_address:#05x} not answered OKAY")
    rdata = int(dut.probe_rdata_r.value)
    dut.probe_arm.value = 0
    await env.clocks(2)
    return rdata


async def check_reset_values(env, watch, marks, written, where):
    """Every register at its reset value, apart from the first-cycle write, and
    the manager silent with both rings stopped."""
    env.check(int(env.dut.irq.value) == 0, f"{where}: o_irq high after reset")
    for address, want in sorted(RESET_VALUES.items()):
        want = written.get(address, want)
        value = await env.read(address)
        env.check(value == want, f"{where}: {address:#05x} reads {value:#x} after reset, "
                  f"expected {want:#x}")
    await env.clocks(QUIET_CYCLES)
    now = [len(watch.writes[RING_REC]) + len(watch.writes[RING_EXP]),
           len(watch.read_addresses[RING_REC]) + len(watch.read_addresses[RING_EXP])]
    env.check(now == marks, f"{where}: write and read addresses after reset with both rings "
              f"stopped ({marks} before, {now} after)")


@dataclass
class ResetBench:
    """Both rings on the race settings, the bus watched, ready for an error and a reset."""
    env:    object
    watch:  BusWatch
    bursts: BurstWatch
    scene:  object
    seed:   int
    mask:   int

    def inject(self, phase, ring, resp, index, **options):
        """An error response on the transfer of descriptor index that phase names."""
        software = self.env.rings[ring]
        return self.env.memory.inject(phase, ring, resp,
                                      span=fault_span(software, phase, index), **options)

    async def run_dma(self):
        await self.env.start_dma(mask=self.mask)

    async def enable(self):
        await self.env.enable(mc_source(self.env, self.scene, self.seed))

    async def start(self):
        await self.run_dma()
        await self.enable()

    async def pause_polling(self):
        """The agent leaves the register bus to the probe from here on."""
        self.env.polling_paused = True
        await self.env.clocks(PAUSE_SETTLE)

    async def wait_error(self, ring, where):
        """Cycle of the first error response on the ring."""
        await wait_for(self.env, lambda: self.watch.first_error(ring) is not None,
                       4 * CYCLES_COLUMN, f"{where}: error response", step=1)
        return self.watch.first_error(ring)

    async def hold_columns(self, software, queued, where, ready=lambda: True):
        """Columns pile up behind the held responses on descriptors 0 to queued - 1."""
        env, watch = self.env, self.watch
        await wait_for(env, lambda: len(watch.jobs(software)) >= queued and ready(),
                       8 * CYCLES_COLUMN, f"{where}: {queued} columns in flight")
        in_flight = watch.jobs(software)
        env.log.info("%s: columns in flight on descriptors %s, %d record and %d export writes "
                     "without a response", where, in_flight, watch.outstanding(RING_REC),
                     watch.outstanding(RING_EXP))
        env.check(in_flight == list(range(queued)), f"{where}: in flight on descriptors "
                  f"{in_flight}")

    async def wait_mid_burst(self, columns, where):
        await wait_for(self.env, self.bursts.mid_burst, columns * CYCLES_COLUMN,
                       f"{where}: a burst in mid-flight", step=1)

    def check_open(self, rings, where):
        """Some write of the given rings still without a response at the reset."""
        env, watch = self.env, self.watch
        env.log.info("%s: reset with %d record and %d export writes without a response, beat "
                     "%d of a burst", where, watch.outstanding(RING_REC),
                     watch.outstanding(RING_EXP), self.bursts.in_burst)
        names = " or ".join(RING_FIELDS[ring]["name"] for ring in rings)
        env.check(sum(watch.outstanding(ring) for ring in rings) > 0,
                  f"{where}: no {names} write open at the reset")

    async def reset_and_restart(self, read_address, write_address, where):
        """Reset with a first-cycle access, the reset values, then both rings
        programmed again, the written one at a new base, and run with no drop."""
        env, watch = self.env, self.watch
        bases = {REG_REC_BASE: RESET_RING_BASE, REG_EXP_BASE: RESET_RING_BASE}
        value = await reset_with_probe(env, read_address, write_address,
                                       bases[write_address], where)
        env.check(value == RESET_VALUES[read_address], f"{where}: {read_address:#05x} read "
                  f"{value:#x} in the first cycle after reset")
        marks = [len(watch.writes[RING_REC]) + len(watch.writes[RING_EXP]),
                 len(watch.read_addresses[RING_REC]) + len(watch.read_addresses[RING_EXP])]
        await check_reset_values(env, watch, marks, {write_address: bases[write_address]},
                                 where)

        # a fresh program, the written ring at its new base
        fresh_scoreboard(env)
        env.memory.latency(READ_LATENCY, RUN_LATENCY)
        if write_address == REG_REC_BASE:
            buffers = [(RESET_BUF_BASE + 0x2000 * n + REC_PAGE_OFFSETS[n], REC_BUF_BYTES)
                       for n in range(RING_SIZE)]
            rec = env.add_ring(RING_REC, RESET_RING_BASE, RING_SIZE, buffers)
            exp = env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
        else:
            buffers = [(RESET_BUF_BASE + 0x2000 * n + 0x400 + 0x48 * n, EXP_BEATS * 8)
                       for n in range(RING_SIZE)]
            rec = env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
            exp = env.add_ring(RING_EXP, RESET_RING_BASE, RING_SIZE, buffers)
        await env.configure(race_regs())
        await env.write(REG_DITHER, (LFSR_SEED << 16) | 1)
        env.polling_paused = False
        await env.start_dma(mask=self.mask)
        await env.enable(mc_source(env, self.scene, self.seed + 1000))

        # both rings from descriptor 0 and sequence 0
        await wait_for(env, lambda: rec.landed and exp.landed, 4 * CYCLES_COLUMN,
                       f"{where}: landing on both rings after the reset")
        first_record, first_export = rec.landed[0], exp.landed[0]
        env.check(first_record.index == 0 and first_record.status.sequence == 0,
                  f"{where}: first column after the reset in descriptor "
                  f"{first_record.index} with sequence {first_record.status.sequence}")
        env.check(first_export.index == 0 and first_export.status.sequence == 0,
                  f"{where}: first export after the reset in descriptor "
                  f"{first_export.index} of column {first_export.status.sequence}")
        await finish_errors(env, self.mask, quiet=(RING_REC, RING_EXP))


async def reset_bench(dut, seed, read_latency, write_latency, mask=0x0F, guard=False):
    """Both rings programmed with nothing started, mask cut to the channels built."""
    env = await start(dut, seed, regs=race_regs(), backpressure=0.0,
                      limit_cycles=LIMIT_CYCLES)
    env.memory.latency(read_latency, write_latency)
    watch = BusWatch(env)
    bursts = BurstWatch(env)
    scene = scenes.quiet_scene(env.num_ch)
    env.sb.missing_allowed = True
    if guard:
        guard_fill(env)
    env.add_ring(RING_REC, REC_RING_BASE, RING_SIZE, rec_buffers(RING_SIZE))
    env.add_ring(RING_EXP, EXP_RING_BASE, RING_SIZE, exp_buffers(RING_SIZE))
    return ResetBench(env, watch, bursts, scene, seed, mask & ((1 << env.num_ch) - 1))


# registers of the halted ring

HEAD_REGS = {RING_REC: REG_REC_HEAD, RING_EXP: REG_EXP_HEAD}


@dataclass
class RingCounters:
    head:      int
    descs:     int
    drops:     int
    raw:       int
    rec_drops: int = None


async def halted_idle(env, shift, cause, resp, where):
    """Wait for the ring halted and idle, then check its error fields."""
    status = await wait_halted(env, shift, where)
    if status is None:
        env.finish()
    check_error_fields(env, status, shift, cause, resp, where)


async def ring_counters(env, software, where, head_register=False, rec_drops=False):
    """HEAD, DESCS, DROPS, REC_DROPS when asked, and DMA_IRQ_RAW, read in that order.

    With head_register HEAD is read the way the agent polls it, so a read
    flushed by a reset gives the last HEAD seen.
    """
    fields = RING_FIELDS[software.ring]
    if head_register:
        head = await software.head_register()
    else:
        head = await env.read(HEAD_REGS[software.ring])
    descs = await env.read(DESCS_REGS[software.ring])
    drops = await env.read(fields["drops"])
    record_drops = await env.read(REG_REC_DROPS) if rec_drops else None
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.log.info("%s: %s HEAD %d, DESCS %d, DROPS %d, DMA_IRQ_RAW %#x", where, fields["name"],
                 head, descs, drops, raw)
    return RingCounters(head, descs, drops, raw, record_drops)


async def check_running(env, ring, where, raw=None):
    """The ring beside the error neither halted nor with an error source, and
    with ERR clear in DMA_IRQ_RAW when raw is given."""
    fields = RING_FIELDS[ring]
    state = await status_fields(env, fields["shift"])
    irq_text = "" if raw is None else f", DMA_IRQ_RAW {raw:#x}"
    env.check(not state["halted"] and not state["src"]
              and (raw is None or not raw >> fields["err"] & 1),
              f"{where}: {fields['name']} ring beside the error with DMA_STATUS "
              f"{state['raw']:#x}{irq_text}")


# exports before and after an export error

def written_back(watch, software):
    """Descriptors whose status write was answered OKAY, in answer order."""
    responses = watch.responses[software.ring]
    return [(address - 8 - software.base) // 16
            for number, (_, address, _, phase) in enumerate(watch.writes[software.ring])
            if phase == ERR_WBACK and number < len(responses)
            and responses[number][1] == RESP_OKAY]


async def compare_exports(env, where):
    """Landed exports against the model, once the coarse pass of each column is checked."""
    await wait_for(env, lambda: all(key[0] in env.sb.results for key in env.exports),
                   2 * CYCLES_COLUMN, f"{where}: model results of the exported columns")
    return env.check_exports()


async def check_compared(env, count, where):
    compared = await compare_exports(env, where)
    env.check(compared == count, f"{where}: {compared} exports compared with the model "
              f"before the reset")


def check_unsent_exports(env, watch, exp, first, where):
    """From export descriptor first on, no status write and word 1 as armed,
    and past first the buffer unwritten too."""
    for index in range(first, RING_SIZE):
        count = len(watch.status_writes(exp, index))
        word = env.memory.read_word(exp.descriptor(index) + 8)
        env.check(count == 0 and word == exp.buffers[index][1],
                  f"{where}: export descriptor {index}: {count} status writes, word 1 "
                  f"{word:#x}")
        if index > first:
            env.check(untouched(env, exp, index),
                      f"{where}: export descriptor {index} or its buffer written")


async def hold_export_error(bench, injection, failing, phase, resp, what, where):
    """The first export error response, then every response held.

    The halted export ring keeps its writes open, so the registers read here
    describe one state. They must show the error fields, HEAD and DESCS at
    failing, EXP_ERR and EXP_DONE, and the record ring running with nothing
    dropped. No export transfer may follow the error, and the exports before
    failing are returned. Returns the counters of the export ring.
    """
    env, watch = bench.env, bench.watch
    exp = env.rings[RING_EXP]
    fields = RING_FIELDS[RING_EXP]
    rec_fields = RING_FIELDS[RING_REC]
    shift = fields["shift"]
    error_cycle = await bench.wait_error(RING_EXP, where)
    env.memory.latency(READ_LATENCY, HOLD_LATENCY)
    await bench.pause_polling()
    env.check(bool(injection.hits), f"{where}: failing {what} not presented")
    returned = written_back(watch, exp)
    env.log.info("%s: error response at cycle %d, export descriptors %s written back, "
                 "%d export and %d record writes without a response", where, error_cycle,
                 returned, watch.outstanding(RING_EXP), watch.outstanding(RING_REC))
    env.check(returned == list(range(failing)), f"{where}: export descriptors {returned} "
              f"written back by the error, expected {list(range(failing))}")

    # registers of the halted ring
    state = await status_fields(env, shift)
    check_error_fields(env, state["raw"], shift, phase, resp, where)
    env.check(state["halted"] and state["busy"],
              f"{where}: DMA_STATUS {state['raw']:#x} with export writes open, expected "
              f"halted and busy")
    await check_running(env, RING_REC, where)
    counters = await ring_counters(env, exp, where, rec_drops=True)
    raw = counters.raw
    env.check(counters.head == failing and counters.descs == failing,
              f"{where}: EXP_HEAD {counters.head} and EXP_DESCS {counters.descs}, expected "
              f"{failing}")
    env.check(raw >> fields["err"] & 1 and raw >> IRQ_EXP_DONE & 1,
              f"{where}: DMA_IRQ_RAW {raw:#x}, expected EXP_ERR and EXP_DONE")
    env.check(not raw >> rec_fields["err"] & 1 and not raw >> rec_fields["drop"] & 1
              and counters.rec_drops == 0, f"{where}: REC_ERR or REC_DROP raised "
              f"({raw:#x}), REC_DROPS {counters.rec_drops}")
    env.check(int(env.dut.irq.value) == 1, f"{where}: o_irq low")

    # memory and bus of the halted ring
    late = watch.data_after(RING_EXP, error_cycle + LATE_ADDRESS)
    env.check(not late, f"{where}: export bursts addressed after the error at cycle "
              f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
    check_no_late_read(env, watch, exp, where, error_cycle)
    await exp.poll()
    env.check([d.index for d in exp.landed] == list(range(failing)),
              f"{where}: exports returned {[d.index for d in exp.landed]}")
    return counters


async def reset_export_open(bench, read_address, where):
    """Reset in mid-burst of a record column, the export ring halted with writes
    open, and EXP_BASE written in the first cycle after it."""
    env = bench.env
    await bench.wait_mid_burst(3, where)
    state = await status_fields(env, RING_FIELDS[RING_EXP]["shift"])
    env.check(state["halted"] and state["busy"], f"{where}: DMA_STATUS {state['raw']:#x} "
              f"at the reset, expected halted and busy")
    bench.check_open((RING_EXP,), where)
    await bench.reset_and_restart(read_address, REG_EXP_BASE, where)


# the tests

async def reset_in_flight(dut, seed, phase):
    """A record ring error with columns in flight, then a reset in mid-burst.

    The ring is seen halted with its error fields before the reset. After it
    every register reads its reset value, the rings restart from a fresh
    program and both run with no drop, their landings equal to the model.
    """
    bench = await reset_bench(dut, seed, READ_LATENCY, HOLD_LATENCY)
    env = bench.env
    rec = env.rings[RING_REC]
    fields = RING_FIELDS[RING_REC]
    shift = fields["shift"]
    if phase == ERR_DATA:
        job, resp, queued = 1, RESP_SLVERR, QUEUE_JOBS
        where = f"reset after a data error on column {job} with four columns in flight"
    else:
        job, resp, queued = 3, RESP_DECERR, 3
        where = f"reset after a failed read of descriptor {job} with three columns in flight"
    injection = bench.inject(phase, RING_REC, resp, job)
    await bench.start()

    # columns pile up behind the held responses
    await bench.hold_columns(rec, queued, where,
                             ready=lambda: phase == ERR_DATA or injection.hits)
    env.check(bool(injection.hits), f"{where}: failing transfer not presented in flight")

    # Responses come slowly from here on, so the halted ring still has writes
    # open at the reset.
    await bench.pause_polling()
    if phase == ERR_DATA:
        env.memory.latency(READ_LATENCY, SLOW_LATENCY)
        await bench.wait_error(RING_REC, where)
    state = await status_fields(env, shift)
    env.check(state["halted"] and state["busy"] and state["src"] == phase,
              f"{where}: DMA_STATUS {state['raw']:#x} before the reset, expected halted and "
              f"busy with ERR_SRC {phase}")
    raw = await env.read(REG_DMA_IRQ_RAW)
    env.check(raw >> fields["err"] & 1, f"{where}: REC_ERR not raised before the reset "
              f"({raw:#x})")
    if phase == ERR_DESC:
        env.memory.latency(READ_LATENCY, SLOW_LATENCY)
    await bench.wait_mid_burst(2, where)
    bench.check_open((RING_REC,), where)

    # reset, with DMA_STATUS read and REC_BASE written in its first cycle
    await bench.reset_and_restart(REG_DMA_STATUS, REG_REC_BASE, where)


async def reset_read_ahead_run(dut, seed):
    """A failed export read ahead held, not yet taken by an export, then a reset
    in mid-burst of the export before it.

    The copy must not outlive the reset: the export ring, moved to a new base
    in the first cycle after the reset, starts at descriptor 0 with no halt.
    """
    bench = await reset_bench(dut, seed, UNUSED_READ_LATENCY, 2, mask=~0)
    env, watch = bench.env, bench.watch
    exp = env.rings[RING_EXP]
    shift = RING_FIELDS[RING_EXP]["shift"]
    waiting = UNUSED_DESCRIPTOR
    where = (f"reset with the failed read ahead of export descriptor {waiting} held "
             f"while descriptor {waiting - 1} is sent")
    injection = bench.inject(ERR_DESC, RING_EXP, RESP_SLVERR, waiting)
    await bench.start()
    await wait_for(env, lambda: exp.landed, 4 * CYCLES_COLUMN, "first export")

    tracker = await wait_read_ahead(env, watch, exp, waiting, False, where)
    env.check(bool(injection.hits) and bool(watch.read_errors[RING_EXP]),
              f"{where}: the error response did not reach the ring")
    state = await status_fields(env, shift)
    env.check(state["busy"] and not state["halted"] and not state["src"],
              f"{where}: DMA_STATUS {state['raw']:#x} before the reset, expected busy "
              f"with no halt")
    await bench.wait_mid_burst(1, where)
    tracker.update()
    env.log.info("%s: reset in beat %d of a burst, %d beats of descriptor %s addressed",
                 where, bench.bursts.in_burst, tracker.addressed, tracker.sending)
    env.check(tracker.sending == waiting - 1, f"{where}: export on descriptor "
              f"{tracker.sending} at the reset")

    # reset, with DMA_IRQ_RAW read and EXP_BASE written in its first cycle
    await bench.reset_and_restart(REG_DMA_IRQ_RAW, REG_EXP_BASE, where)


async def reset_export_data_run(dut, seed):
    """An export data error, every response then held so that the halted ring
    keeps writes open, and a reset in mid-burst of a record column.

    The export ring is seen halted and busy with its error fields, HEAD and
    counters before the reset. EXP_BASE is moved in the first cycle after it.
    """
    bench = await reset_bench(dut, seed, READ_LATENCY, EXPORT_LATENCY)
    env, watch, mask = bench.env, bench.watch, bench.mask
    exp = env.rings[RING_EXP]
    failing = 1
    where = f"reset after an export data error on burst 10 of export descriptor {failing}"
    injection = bench.inject(ERR_DATA, RING_EXP, RESP_SLVERR, failing, skip=9)
    await bench.start()

    # Burst 10 is addressed after the status write of export 0, so that write
    # is answered before the error.
    counters = await hold_export_error(bench, injection, failing, ERR_DATA, RESP_SLVERR,
                                       "burst", where)
    env.check(not counters.drops or counters.raw >> RING_FIELDS[RING_EXP]["drop"] & 1,
              f"{where}: EXP_DROPS {counters.drops} without EXP_DROP ({counters.raw:#x})")

    # the failed export cut short, the rest untouched
    if exp.landed:
        key = next_export(mask, (exp.landed[0].status.sequence, exp.landed[0].status.channel))
    else:
        key = next_export(mask, (0, (mask & -mask).bit_length() - 1))
    written = await check_partial_export(env, watch, exp, failing, 0, key, where)
    env.log.info("%s: %d of %d beats of export descriptor %d addressed", where, written,
                 EXP_BEATS, failing)
    env.check(0 < written < EXP_BEATS, f"{where}: export descriptor {failing} has "
              f"{written} beats addressed, so the export was not cut short")
    check_unsent_exports(env, watch, exp, failing, where)
    env.check(env.check_exports() == failing, f"{where}: {len(env.exports)} exports "
              f"compared with the model before the reset")

    # reset, with DMA_STATUS read and EXP_BASE written in its first cycle
    await reset_export_open(bench, REG_DMA_STATUS, where)


async def reset_writeback_run(dut, seed):
    """A failed record write-back with four columns in flight, the ring seen
    halted with HEAD past the older column, then a reset in mid-burst of an
    export.

    REC_HEAD, which stood at the failed descriptor, is read and REC_BASE moved
    in the first cycle after the reset.
    """
    bench = await reset_bench(dut, seed, READ_LATENCY, HOLD_LATENCY)
    env, watch = bench.env, bench.watch
    rec = env.rings[RING_REC]
    fields = RING_FIELDS[RING_REC]
    shift = fields["shift"]
    failing = 1
    where = (f"reset after a failed write-back of column {failing}, whose status word "
             f"lands, with four columns in flight")
    injection = bench.inject(ERR_WBACK, RING_REC, RESP_DECERR, failing, land=True)
    await bench.start()

    # columns pile up behind the held responses
    await bench.hold_columns(rec, QUEUE_JOBS, where)

    # responses released slowly, the status write of the column fails
    env.memory.latency(READ_LATENCY, SLOW_LATENCY)
    error_cycle = await bench.wait_error(RING_REC, where)
    env.check(bool(injection.hits), f"{where}: failing status write not presented")
    await halted_idle(env, shift, ERR_WBACK, RESP_DECERR, where)
    env.log.info("%s: error response at cycle %d, ring halted and idle", where, error_cycle)

    # registers of the halted ring
    counters = await ring_counters(env, rec, where)
    raw = counters.raw
    env.check(counters.head == failing, f"{where}: REC_HEAD {counters.head}, expected "
              f"{failing}")
    env.check(counters.descs == failing, f"{where}: REC_DESCS {counters.descs}, expected "
              f"{failing}, because the failed write-back is not counted")
    env.check(counters.drops >= QUEUE_JOBS - failing, f"{where}: REC_DROPS "
              f"{counters.drops} with columns {failing} to {QUEUE_JOBS - 1} dropped")
    env.check(raw >> fields["err"] & 1 and raw >> fields["drop"] & 1
              and raw >> IRQ_REC_DONE & 1,
              f"{where}: DMA_IRQ_RAW {raw:#x}, expected REC_ERR, REC_DROP and REC_DONE")
    await check_running(env, RING_EXP, where, raw)
    env.check(int(env.dut.irq.value) == 1, f"{where}: o_irq low")

    # memory and bus of the halted ring
    await rec.poll()
    returned = [d.index for d in rec.landed]
    env.check(returned == list(range(failing)), f"{where}: descriptors returned {returned}")
    late = watch.data_after(RING_REC, error_cycle + LATE_ADDRESS)
    env.check(not late, f"{where}: data bursts addressed after the error at cycle "
              f"{error_cycle}: {[(c, hex(a)) for c, a, _, _ in late[:4]]}")
    check_no_late_read(env, watch, rec, where, error_cycle)
    for job in range(QUEUE_JOBS):
        count = len(watch.status_writes(rec, job))
        want = 1 if job <= failing else 0
        env.check(count == want, f"{where}: descriptor {job}: {count} status writes, "
                  f"expected {want}")
    for job in range(failing, QUEUE_JOBS):
        sequence = await check_partial_record(env, watch, rec, job, 0, where,
                                              whole=job == failing)
        word = env.memory.read_word(rec.descriptor(job) + 8)
        if job > failing:
            env.check(word == rec.buffers[job][1], f"{where}: descriptor {job} word 1 is "
                      f"{word:#x}")
            continue

        # the status word that landed with the error response
        want = env.sb.expected.get(sequence, []) if sequence is not None else []
        landed = decode_status(word)
        env.check(landed.done and not landed.short and landed.kind == RING_REC
                  and landed.sequence == sequence and landed.beats == len(want),
                  f"{where}: descriptor {job} word 1 {word:#x}, expected the status of "
                  f"column {sequence} with {len(want)} beats")
    await check_halted_quiet(env, rec, where)

    # reset in mid-burst of an export, with REC_HEAD read and REC_BASE written
    # in its first cycle
    await bench.pause_polling()
    await bench.wait_mid_burst(3, where)
    bench.check_open((RING_REC, RING_EXP), where)
    await bench.reset_and_restart(REG_REC_HEAD, REG_REC_BASE, where)


async def reset_export_writeback_run(dut, seed):
    """A failed export write-back whose status word lands while the next export
    is sent, every response then held so that the halted ring keeps writes
    open, and a reset in mid-burst of a record column.

    EXP_DESCS, which stood at 1, is read and EXP_BASE moved in the first cycle
    after the reset.
    """
    bench = await reset_bench(dut, seed, READ_LATENCY, EXPORT_LATENCY)
    env, watch, mask = bench.env, bench.watch, bench.mask
    exp = env.rings[RING_EXP]
    failing = 1
    where = (f"reset after a failed write-back of export descriptor {failing}, whose "
             f"status word lands, while descriptor {failing + 1} is sent")
    injection = bench.inject(ERR_WBACK, RING_EXP, RESP_DECERR, failing, land=True)
    await bench.start()

    # Responses come in order, so export 0 is written back before the error.
    # The failed write-back is not counted in EXP_DESCS but drops the export.
    counters = await hold_export_error(bench, injection, failing, ERR_WBACK, RESP_DECERR,
                                       "status write", where)
    env.check(counters.drops >= 1 and counters.raw >> RING_FIELDS[RING_EXP]["drop"] & 1,
              f"{where}: EXP_DROPS {counters.drops}, DMA_IRQ_RAW {counters.raw:#x}, "
              f"expected the failed export dropped and EXP_DROP raised")
    await check_compared(env, failing, where)

    # the failed export whole in its buffer, its status word landed
    word = env.memory.read_word(exp.descriptor(failing) + 8)
    landed = decode_status(word)
    key = (landed.sequence, landed.channel)
    env.check(landed.done and not landed.short and landed.kind == RING_EXP
              and landed.beats == EXP_BEATS and len(watch.status_writes(exp, failing)) == 1,
              f"{where}: descriptor {failing} word 1 {word:#x} after "
              f"{len(watch.status_writes(exp, failing))} status writes, expected the status "
              f"of a whole export")
    written = await check_partial_export(env, watch, exp, failing, 0, key, where)
    env.check(written == EXP_BEATS, f"{where}: export descriptor {failing} holds {written} "
              f"beats")

    # the next export cut short, the rest untouched
    written = await check_partial_export(env, watch, exp, failing + 1, 0,
                                         next_export(mask, key), where)
    env.log.info("%s: %d of %d beats of export descriptor %d addressed", where, written,
                 EXP_BEATS, failing + 1)
    env.check(0 < written < EXP_BEATS, f"{where}: export descriptor {failing + 1} has "
              f"{written} beats addressed, so the test did not reach the drain of an "
              f"export being sent")
    check_unsent_exports(env, watch, exp, failing + 1, where)

    # reset, with EXP_DESCS read and EXP_BASE written in its first cycle
    await reset_export_open(bench, REG_EXP_DESCS, where)


CHECK_NAMES = {ERR_DESC: "its read answered SLVERR", ERR_USED: "word 1 still done",
               ERR_TOP: "its buffer one beat past 2^32"}


async def account_halted(bench, software, failing, cause, where):
    """Stop and drain with the ring halted, check the counts, then run again.

    With the sequencer idle, the job on the failing descriptor and every later
    one of the ring are counted once in DROPS, the jobs before it are counted
    in DESCS, and the other ring has lost nothing to the error. HEAD and TAIL
    stay where the halt left them. A new run then gives the traffic in which
    the block is reset.
    """
    env = bench.env
    ring = software.ring
    fields = RING_FIELDS[ring]
    other = RING_EXP if ring == RING_REC else RING_REC
    rec = env.rings[RING_REC]
    await env.run_columns(len(env.columns) + 1, 3 * CYCLES_COLUMN, DRAIN_CYCLES)
    await wait_dma_idle(env)
    await env.clocks(100)
    for each in env.rings.values():
        await each.poll()

    # the halted ring as the error left it
    state = await status_fields(env, fields["shift"])
    check_error_fields(env, state["raw"], fields["shift"], cause, 0, where)
    env.check(state["halted"] and not state["busy"], f"{where}: DMA_STATUS "
              f"{state['raw']:#x} after the stop, expected halted and idle")
    head = await env.read(HEAD_REGS[ring])
    tail = await env.read(software.regs[3])
    descs = await env.read(DESCS_REGS[ring])
    env.check(head == failing and descs == failing and tail == software.tail,
              f"{where}: HEAD {head}, TAIL {tail}, DESCS {descs} after the stop, expected "
              f"{failing}, {software.tail} and {failing}")
    raw = await env.read(REG_DMA_IRQ_RAW)
    await check_running(env, other, where, raw)

    # every column either landed or counted once in REC_DROPS
    rec_drops = await env.read(REG_REC_DROPS)
    missing = env.sb.missing_columns()
    landed = [d.status.sequence for d in rec.landed if not d.status.short]
    env.log.info("%s: after the stop columns %s landed, %s not landed, REC_DROPS %d",
                 where, landed, missing, rec_drops)
    env.check(rec_drops == len(missing), f"{where}: REC_DROPS {rec_drops} after the stop, "
              f"columns not landed {missing}")
    offered = await env.read(REG_COL_DONE)
    rec_descs = await env.read(REG_REC_DESCS)
    shorts = len(rec.landed) - len(landed)
    env.check(offered == rec_descs - shorts + rec_drops, f"{where}: COL_DONE {offered}, "
              f"REC_DESCS {rec_descs} with {shorts} short and REC_DROPS {rec_drops}")
    if ring == RING_REC:
        env.check(len(landed) == failing and missing
                  and all(sequence < min(missing) for sequence in landed),
                  f"{where}: columns {landed} landed and {missing} dropped, expected the "
                  f"first {failing} landed and every later one dropped")
    else:
        env.check(not missing, f"{where}: columns {missing} lost beside the export error")

    # every selected channel job either exported or counted once in EXP_DROPS
    compared, exp_drops = await check_export_accounting(env, bench.mask)
    if ring == RING_EXP:
        env.check(compared == failing and exp_drops > 0,
                  f"{where}: {compared} exports landed and EXP_DROPS {exp_drops} after the "
                  f"stop, expected {failing} landed and the rest dropped")

    await env.reenable()


async def reset_check_run(dut, seed, ring, cause, failing, read_address, write_address,
                          account=False):
    """A descriptor that fails when its job takes it into use, with the jobs
    before it held in flight, then a reset in mid-burst of the other ring.

    cause is ERR_DESC (a failed read ahead), ERR_USED or ERR_TOP. The ring
    halts while busy, the older jobs are written back once the responses are
    released, and nothing is written for the failing descriptor. With account
    the run is stopped before the reset to check the drop counts, and started
    again.
    """
    bench = await reset_bench(dut, seed, READ_LATENCY,
                              HOLD_LATENCY if ring == RING_REC else EXPORT_LATENCY,
                              guard=True)
    env, watch = bench.env, bench.watch
    software = env.rings[ring]
    other = RING_EXP if ring == RING_REC else RING_REC
    fields = RING_FIELDS[ring]
    other_fields = RING_FIELDS[other]
    shift = fields["shift"]
    name = fields["name"]
    done_event = IRQ_REC_DONE if ring == RING_REC else IRQ_EXP_DONE
    resp = RESP_SLVERR if cause == ERR_DESC else 0
    descriptor = software.descriptor(failing)
    where = (f"reset after {name} descriptor {failing} failed with {CHECK_NAMES[cause]} "
             f"with the jobs before it in flight")
    if cause == ERR_DESC:
        injection = bench.inject(ERR_DESC, ring, RESP_SLVERR, failing)
    await bench.run_dma()

    # The program has armed every descriptor and RUN is set, but no job has
    # started yet, so the failing descriptor is changed before its read.
    if cause == ERR_USED:
        put_buffer(software, failing, *software.buffers[failing], done=True)
    elif cause == ERR_TOP:
        size = software.buffers[failing][1]
        put_buffer(software, failing, TOP - size + 8, size)
    word1 = env.memory.read_word(descriptor + 8)
    address = software.buffers[failing][0]
    await bench.enable()

    # The ring can hold only a few bursts without a response, fewer than an
    # export has, so the export before the failing one is held only once its
    # last burst is addressed.
    if ring == RING_EXP:
        older, length = software.buffers[failing - 1]
        end = (older & ~7) + (length & ~7)

        def last_addressed():
            return any(phase == ERR_DATA and burst + 8 * (beats + 1) == end
                       for _, burst, beats, phase in watch.writes[ring])
        await wait_for(env, last_addressed, 4 * CYCLES_COLUMN,
                       f"{where}: last burst of descriptor {failing - 1}", step=1)
        env.memory.latency(READ_LATENCY, HOLD_LATENCY)

    # the ring halts at the check, still busy with the jobs before it
    start_cycle = env.now()
    while True:
        state = await status_fields(env, shift)
        if state["halted"] or env.now() - start_cycle > 5 * CYCLES_COLUMN:
            break
        await env.clocks(32)
    halt_cycle = env.now()
    in_flight = watch.jobs(software)
    raw = await env.read(REG_DMA_IRQ_RAW)
    head = await software.head_register()
    env.log.info("%s: halted by cycle %d with jobs in flight on descriptors %s, "
                 "DMA_STATUS %#x, DMA_IRQ_RAW %#x", where, halt_cycle, in_flight,
                 state["raw"], raw)
    env.check(state["halted"] and state["busy"],
              f"{where}: DMA_STATUS {state['raw']:#x} with older jobs held, expected "
              f"halted and busy")
    if not state["halted"]:
        env.finish()
    check_error_fields(env, state["raw"], shift, cause, resp, where)
    env.check(in_flight == list(range(failing)), f"{where}: in flight on descriptors "
              f"{in_flight}, expected {list(range(failing))}")
    env.check(raw >> fields["err"] & 1 and not raw >> done_event & 1,
              f"{where}: DMA_IRQ_RAW {raw:#x} with no write-back answered, expected ERR "
              f"and no DONE")
    env.check(head == 0, f"{where}: HEAD {head} with every write-back held")
    if cause == ERR_DESC:
        env.check(bool(injection.hits), f"{where}: failing read not presented")
    await env.write(REG_DMA_CTRL, env.dma_run | (1 << fields["restart"]))
    await env.clocks(4)
    state = await status_fields(env, shift)
    env.check(state["halted"] and state["src"] == cause,
              f"{where}: RESTART while busy was performed (DMA_STATUS {state['raw']:#x})")

    # responses released, the older jobs written back
    env.memory.latency(READ_LATENCY, RUN_LATENCY)
    await halted_idle(env, shift, cause, resp, where)
    await software.poll()
    counters = await ring_counters(env, software, where, head_register=True)
    raw = counters.raw
    returned = [d.index for d in software.landed]
    env.check(counters.head == failing and counters.descs == failing
              and returned == list(range(failing)),
              f"{where}: HEAD {counters.head}, DESCS {counters.descs}, descriptors returned "
              f"{returned}, expected {failing} and {list(range(failing))}")
    env.check(counters.drops >= 1, f"{where}: DROPS {counters.drops} with descriptor "
              f"{failing} failed")
    env.check(raw >> fields["err"] & 1 and raw >> fields["drop"] & 1 and raw >> done_event & 1,
              f"{where}: DMA_IRQ_RAW {raw:#x}, expected ERR, DROP and DONE")
    await check_running(env, other, where, raw)
    if ring == RING_EXP:
        rec_drops = await env.read(REG_REC_DROPS)
        env.check(rec_drops == 0 and not raw >> other_fields["drop"] & 1,
                  f"{where}: REC_DROPS {rec_drops}, DMA_IRQ_RAW {raw:#x} beside the export "
                  f"error")
        await check_compared(env, failing, where)
    else:
        for landed in software.landed:
            want = await model_beats(env, landed.status.sequence, where)
            env.check(landed.beats == want, f"{where}: descriptor {landed.index} holds "
                      f"column {landed.status.sequence} unlike the model")
    env.check(int(env.dut.irq.value) == 1, f"{where}: o_irq low")

    # nothing written for the failing descriptor or after it, and no read after the halt
    def from_failing(write_address):
        index = buffer_index(software, write_address)
        return index is None or index >= failing

    bursts_after = [(hex(a), n) for _, a, n, phase in watch.writes[ring]
                    if phase == ERR_DATA and from_failing(a)]
    env.check(not bursts_after, f"{where}: data bursts into descriptors {failing} on "
              f"{bursts_after[:4]}")
    status_after = [index for index in range(failing, RING_SIZE)
                    if watch.status_writes(software, index)]
    env.check(not status_after, f"{where}: status writes to descriptors {status_after}")
    word = env.memory.read_word(descriptor + 8)
    env.check(word == word1 and env.memory.ram.read(address & ~7, 8)
              == bytes([FILL_BYTE]) * 8, f"{where}: descriptor {failing} word 1 {word:#x}, "
              f"armed {word1:#x}, or its buffer written")
    for index in range(failing + 1, RING_SIZE):
        env.check(untouched(env, software, index),
                  f"{where}: descriptor {index} or its buffer written")
    env.check(guard_intact(env), f"{where}: low memory written")
    reads = [cycle for cycle, read in watch.read_addresses[ring] if read == descriptor]
    env.check(len(reads) == 1, f"{where}: descriptor {failing} read {len(reads)} times")
    if cause == ERR_DESC:
        check_no_late_read(env, watch, software, where, None, failed=failing)

    if account:
        await account_halted(bench, software, failing, cause, where)

    # reset in mid-burst of the other ring, the register bus left to the probe
    await bench.pause_polling()
    await bench.wait_mid_burst(6 if account else 3, where)
    late = watch.reads_after(ring, halt_cycle)
    env.check(not late, f"{where}: descriptor reads presented after the halt was seen at "
              f"cycle {halt_cycle}: {[(c, hex(a)) for c, a in late[:4]]}")
    bench.check_open((other,), where)

    # reset, with one register read and one BASE written in its first cycle
    await bench.reset_and_restart(read_address, write_address, where)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_data(dut):
    await reset_in_flight(dut, SEED_RESET, ERR_DATA)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_descriptor(dut):
    await reset_in_flight(dut, SEED_RESET + 1, ERR_DESC)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_read_ahead(dut):
    await reset_read_ahead_run(dut, SEED_RESET + 2)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_export_data(dut):
    await reset_export_data_run(dut, SEED_RESET + 3)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_writeback(dut):
    await reset_writeback_run(dut, SEED_RESET + 4)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_export_writeback(dut):
    await reset_export_writeback_run(dut, SEED_RESET + 5)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_export_descriptor(dut):
    await reset_check_run(dut, SEED_RESET + 6, RING_EXP, ERR_DESC, 1, REG_EXP_HEAD,
                          REG_EXP_BASE)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_record_used(dut):
    await reset_check_run(dut, SEED_RESET + 7, RING_REC, ERR_USED, 2, REG_REC_DESCS,
                          REG_REC_BASE)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_export_top(dut):
    await reset_check_run(dut, SEED_RESET + 8, RING_EXP, ERR_TOP, 1, REG_DMA_STATUS,
                          REG_EXP_BASE)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_record_top(dut):
    await reset_check_run(dut, SEED_RESET + 9, RING_REC, ERR_TOP, 2, REG_REC_DROPS,
                          REG_REC_BASE, account=True)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_dma_error_reset_export_used(dut):
    await reset_check_run(dut, SEED_RESET + 10, RING_EXP, ERR_USED, 1, REG_EXP_TAIL,
                          REG_EXP_BASE, account=True)
