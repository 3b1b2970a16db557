# =============================================================================
# bk_idle_polls.py : STATUS polled back to back through a commit at idle
# =============================================================================

from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge

from bk_model.config import (CTRL_COMMIT, IRQ_COMMIT, IRQ_STOPPED, REG_COLUMNS,
                             REG_CTRL, REG_IRQ_EN, REG_IRQ_RAW)
from bk_top_env import SEQ_IDLE, STATUS_CURRENT, STATUS_IN_USE, STATUS_STATE

SEQ_STOPPING = 3
SEQ_ABORTING = 4
IRQ_ALL      = 0x1FF
SPAN         = 4            # cycles checked on each side of the first idle cycle
HALT_DELAY   = 1500         # from the strobe of the halted period
COMMIT_DELAY = 48           # from the last column-done strobe
POLL_LEAD    = 64           # from the last column-done strobe to the first read
POLL_LIMIT   = 20000        # cycles of reads before idle must show
DRAIN_CYCLES = 40000

# A stop in the second period of a run leaves two zoom-only periods, and an
# abort in the third drops a coarse and a zoom pass in flight. The value is
# the busy state, the method of the environment and the columns started.
HALTS = {
    "stop":  (SEQ_STOPPING, "stop",  2),
    "abort": (SEQ_ABORTING, "abort", 3),
}


@dataclass
class Poll:
    """STATUS reads of one pass at the cycles they sampled, and o_irq per cycle."""
    reads: list = field(default_factory=list)
    irq:   dict = field(default_factory=dict)


@dataclass
class Pass:
    halt:       str
    delay:      int
    anchor:     int                     # last column-done strobe of the run
    old:        int
    new:        int
    first_idle: int | None = None
    offsets:    set = field(default_factory=set)


class StatusPoller:
    """Back-to-back STATUS reads at the pins, step cycles apart."""

    step = 2

    def __init__(self, env):
        self.env = env

    def hold(self):
        """Keep other agents off the register bus from now on."""

    def release(self):
        """Let other agents back on the register bus."""

    async def poll(self, start, after, limit=POLL_LIMIT):
        """Reads from cycle start until `after` of them have shown idle."""
        raise NotImplementedError


async def wait_until(env, cycle):
    """Return at the falling edge of the cycle before the given one."""
    if env.now() < cycle - 8:
        await env.clocks(cycle - 8 - env.now())
    await FallingEdge(env.dut.clk)
    while env.now() < cycle - 1:
        await FallingEdge(env.dut.clk)
    if env.now() != cycle - 1:
        raise RuntimeError(f"cycle {cycle} already passed (now {env.now()})")


async def wait_for(env, condition, limit_cycles, text):
    start = env.now()
    while not condition():
        if env.now() - start > limit_cycles:
            raise AssertionError(f"{text} not seen within {limit_cycles} cycles")
        await env.clocks(16)


# =============================================================================
# Passes
# =============================================================================

def uncovered(passes):
    covered = set().union(*(result.offsets for result in passes))
    return [offset for offset in range(-SPAN, SPAN + 1) if offset not in covered]


def next_delay(passes, missing, step):
    """Delay that moves the reads onto a missing offset.

    It assumes that the first idle cycle keeps its distance from the last
    column-done strobe, as it does with the same settings and no events.
    """
    last = passes[-1]
    if not last.offsets:
        return (last.delay + 1) % step
    residue = next(iter(last.offsets)) % step
    return (last.delay + missing[0] - residue) % step


async def idle_commit_sweep(env, poller):
    """Passes of a stop and of an abort until reads cover every cycle near the first idle cycle.

    Each pass changes COLUMNS, so every commit moves the current slot.
    Returns the passes.
    """
    env.sb.missing_allowed = True
    await env.write(REG_IRQ_EN, 1 << IRQ_STOPPED)
    step = poller.step
    passes = []
    columns = 4
    for halt in HALTS:
        done = []
        for attempt in range(2 * step):
            missing = uncovered(done)
            if done and not missing:
                break
            delay = attempt if attempt < step else next_delay(done, missing, step)
            columns = 7 - columns
            done.append(await idle_pass(env, poller, halt, delay, columns))
        missing = uncovered(done)
        env.check(not missing, f"{halt}: no read sampled at {missing} cycles from the first "
                               f"idle cycle in {len(done)} passes")
        passes.extend(done)
    return passes


async def idle_pass(env, poller, halt, delay, columns):
    """One run, halted, then a commit written once no strobe can follow it."""
    busy, method, started = HALTS[halt]
    period_limit = env.drain_floor()
    await env.write(REG_IRQ_RAW, IRQ_ALL)
    first = len(env.columns)
    if env.runs:
        await env.reenable()
    else:
        await env.enable(None)

    # halt at a fixed distance from the strobe
    await env.wait_columns_started(first + started, started * period_limit)
    strobe = env.strobes[-1][0]
    await env.clocks(strobe + HALT_DELAY - env.now())
    await getattr(env, method)()
    halted = env.halt_cycle
    poller.hold()

    # the last column-done strobe of the run
    if halt == "stop":
        await wait_for(env, lambda: all(zoom_done(env, column)
                                        for column in env.columns[first:]),
                       3 * period_limit, "zoom pass of every column after the stop")
    else:
        await wait_for(env, lambda: any(period.done_cycle is not None
                                        and period.done_cycle > halted
                                        for period in env.periods),
                       period_limit, "column-done strobe after the abort")
    anchor = max(period.done_cycle for period in env.periods if period.done_cycle is not None)

    # commit pending until idle, then reads from before idle to after it
    await env.write(REG_COLUMNS, columns)
    await env.clocks(anchor + COMMIT_DELAY - env.now())
    await env.write(REG_CTRL, 1 << CTRL_COMMIT)
    old = env.slot_current
    poll = await poller.poll(anchor + POLL_LEAD + delay, SPAN // poller.step + 2)
    poller.release()
    for sampled, status in poll.reads:
        env.status_read(sampled, status)
    result = check_pass(env, Pass(halt, delay, anchor, old, env.slot_current), busy, poll)

    raw = await env.read(REG_IRQ_RAW)
    env.check(raw >> IRQ_COMMIT & 1 and raw >> IRQ_STOPPED & 1,
              f"{halt}, delay {delay}: IRQ_RAW {raw:#x} after idle, COMMIT and STOPPED "
              "expected")
    if halt == "stop":
        env.check(await env.wait_delivered(DRAIN_CYCLES),
                  f"stop, delay {delay}: columns not delivered")
    else:
        await env.clocks(2000)
    env.log.info("%s, delay %d: first idle cycle %s, %s cycles after the last column-done "
                 "strobe, slot %d to %d, offsets %s", halt, delay, result.first_idle,
                 None if result.first_idle is None else result.first_idle - anchor,
                 result.old, result.new, sorted(result.offsets))
    return result


def zoom_done(env, column):
    """The zoom pass of a column has ended with its period."""
    return any(period.info is not None and period.info["zoom"]["valid"]
               and period.info["zoom"]["seq"] == column.serial for period in env.periods)


def check_pass(env, result, busy, poll):
    """Every read against the first idle cycle that STOPPED marks on o_irq.

    IRQ_RAW takes STOPPED in the first idle cycle, so o_irq rises in the
    cycle after it. A read sampled up to that cycle shows the slot from
    before the commit, and a later one the new slot.
    """
    where = f"{result.halt}, delay {result.delay}"
    cycles = sorted(poll.irq)
    high = [cycle for cycle in cycles if poll.irq[cycle]]
    if not high or high[0] == cycles[0]:
        env.sb.error(f"{where}: o_irq {'never rose' if not high else 'high from the start'} "
                     f"in cycles {cycles[0]} to {cycles[-1]} with STOPPED enabled")
        return result
    rise = high[0]
    low = [cycle for cycle in cycles if cycle > rise and not poll.irq[cycle]]
    env.check(not low, f"{where}: o_irq low again in cycles {low[:4]}")
    env.check(result.old != result.new, f"{where}: the commit at idle left slot {result.old}")
    first_idle = rise - 1
    result.first_idle = first_idle

    for sampled, status in poll.reads:
        offset = sampled - first_idle
        state = status & STATUS_STATE
        shown = status >> STATUS_CURRENT & 3
        want_state = SEQ_IDLE if offset >= 0 else busy
        want_slot = result.old if offset <= 0 else result.new
        env.check(state == want_state and shown == want_slot
                  and status >> (STATUS_IN_USE + want_slot) & 1,
                  f"{where}: STATUS {status:#010x} sampled {offset:+d} cycles from the first "
                  f"idle cycle {first_idle} shows state {state} and slot {shown}, state "
                  f"{want_state} and slot {want_slot} in use expected")
        if abs(offset) <= SPAN:
            result.offsets.add(offset)
    return result
