import functools

import cocotb

from tb.env import Env
from tb.memory import Answer
from tb.model import CONT_ALL_ONES, REG_CONT_CTRL, SEG_SHIFTS

COST_LIMIT = 900  # TX beats, the interface specification, Containment
MAX_GRANTS = 32
PAGE = 4096
SMALL = 64
MPS = (256, 128)  # side A and side B, so each side shows one of the two worst cases

# One valid segment of window 0 per side. Side B's base is above 4 GB, so its pieces carry 4 DW headers.
SEGMENT = 5
SEGMENT_BASE = {"A": 0x0000_0000_7700_0000, "B": 0x0000_0051_0020_0000}
BIG_PAGES = range(0, 160)
SMALL_PAGES = range(160, 200)
WRITE_PAGES = range(200, 256)

QUIET = 300  # cycles without a grant, a dispatch or an answer before a count is read
SETTLE_LIMIT = 40_000


def read_cost(size, mps):
    """Beats that answering an aligned read of size bytes takes on TX X: a header per MPS and a beat per 64 bytes."""
    return -(-size // mps) + -(-size // 64)


def admitted(costs, worst, held, answered=()):
    """Reads the budget lets in, in order, with held grants issued before the first and the answered ones gone."""
    total = 0
    for index, cost in enumerate(costs):
        if index >= held and total + worst > COST_LIMIT:
            return index
        if index not in answered:
            total += cost
    return len(costs)


# BUDGET MONITOR
class Read:
    def __init__(self, tlp, translated, size, cost):
        self.tlp = tlp
        self.translated = translated
        self.size = size
        self.cost = cost
        self.handle = None
        self.dispatched = None  # cycle the controller put it on RX
        self.answered = None  # cycle its first answer completion was first offered on TX X
        self.released = False

    def covers(self, address):
        return self.translated <= address < self.translated + self.size


class BudgetMonitor:
    """Grant pulses of side X against the cost of the window reads it has accepted and not yet answered.

    The cost kept here never exceeds the bridge's own. A read counts at its real cost from the cycle it is
    put on RX until the header of its answer is first offered on TX X, and other requests count nothing,
    so a grant that takes this cost past the limit breaks the budget whatever the bridge's timing."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.far = side.peer
        self.ctrl = side.ctrl
        self.worst = read_cost(PAGE, side.state.max_payload)
        assert self.worst == {256: 80, 128: 96}[side.state.max_payload], "4 KB cost differs from the specification"
        self.idle_grants = COST_LIMIT // self.worst
        self.reads = []
        self.mark = 0  # first read of the batch being counted
        self.by_request = {}
        self.by_key = {}
        self.outstanding = 0  # beats of reads put on RX and not yet answered
        self.checking = False
        self.pulses = []
        self.violations = []
        self.last_activity = 0
        self.holding = False
        self.next_big = iter(BIG_PAGES)
        self.next_small = (page * PAGE + SMALL * slot for page in SMALL_PAGES for slot in range(PAGE // SMALL))
        self.next_write = 0

        step = self.ctrl.step
        dispatch = env.dispatch

        def watched_step(cycle):
            before = self.ctrl.grants
            level = self.outstanding + self.worst * before
            at_header = not self.ctrl.tx_beats
            pulse = self.ctrl.np_grant.value.binstr == "1"
            step(cycle)
            if pulse:
                self.pulses.append((cycle, self.checking))
                self.last_activity = cycle
                if self.checking and level + self.worst > COST_LIMIT:
                    self.violations.append(
                        f"cycle {cycle}: grant while {self.outstanding} beats of accepted reads and {before} unused "
                        f"grants of {self.worst} beats were committed, {level + self.worst} with the new one")
            self.watch_tx(cycle, at_header)

        def watched_dispatch(ctrl, frame, item):
            outcome = dispatch(ctrl, frame, item)
            read = self.by_request.pop(id(item.tlp), None)
            if read is not None:
                read.dispatched = self.env.cycle
                self.outstanding += read.cost
                self.last_activity = self.env.cycle
            return outcome

        self.ctrl.step = watched_step
        env.dispatch = watched_dispatch
        self.far.mem.policy = self.far_policy

    # TX X
    def watch_tx(self, cycle, at_header):
        bus = self.ctrl.tx_bus
        if bus.tvalid.value.binstr != "1":
            return
        self.last_activity = cycle
        if not at_header or not bus.tdata.value.is_resolvable:
            return
        data = bus.tdata.value.integer
        dword0 = data & 0xFFFF_FFFF
        if dword0 >> 24 & 0x1F != 0b01010:
            return
        dword2 = data >> 64 & 0xFFFF_FFFF
        tag = (dword2 >> 8 & 0xFF) | (dword0 >> 19 & 1) << 8 | (dword0 >> 23 & 1) << 9
        read = self.by_key.pop((dword2 >> 16, tag), None)
        if read is not None and read.answered is None:
            read.answered = cycle
            self.outstanding -= read.cost

    # READS FROM HOST X
    def read(self, size):
        offset = next(self.next_big) * PAGE if size == PAGE else next(self.next_small)
        host = self.side.host
        address = host.bars[2] + (SEGMENT << SEG_SHIFTS[0]) + offset
        tlp = host.read_tlp(address, size)
        read = Read(tlp, SEGMENT_BASE[self.side.name] + offset, size, read_cost(size, self.side.state.max_payload))
        self.by_request[id(tlp)] = read
        self.by_key[(int(tlp.requester_id), tlp.tag)] = read
        self.reads.append(read)
        read.handle = host.start_read(tlp)
        return read

    def waiting(self):
        return [read for read in self.reads if read.dispatched is None]

    def unanswered(self):
        return [read for read in self.reads if read.answered is None]

    # FAR COMPLETER
    def far_policy(self, tlp):
        if not self.holding:
            return None
        read = next((read for read in reversed(self.reads) if read.covers(tlp.address)), None)
        if read is not None and read.released:
            return None
        return Answer(hold_after=0)

    def release(self, read):
        read.released = True
        for job in self.far.mem.jobs:
            if job.held and read.covers(job.tlp.address):
                self.far.mem.release(job)

    def release_all(self):
        self.holding = False
        for read in self.reads:
            read.released = True
        for job in self.far.mem.jobs:
            self.far.mem.release(job)

    # POSTED WRITES
    def writes(self, count):
        """Window writes from both hosts, which pass every read held at the far completer or the controller."""
        rng = self.env.rng
        for side in (self.side, self.far):
            limit = min(side.state.max_payload, side.peer.state.max_payload)
            for _ in range(count):
                page = WRITE_PAGES[self.next_write % len(WRITE_PAGES)]
                self.next_write += 1
                size = rng.choice((4, 32, 64, limit))
                offset = (SEGMENT << SEG_SHIFTS[0]) + page * PAGE + rng.randrange(0, PAGE - limit, 4)
                side.host.window_write(0, offset, bytes(rng.getrandbits(8) for _ in range(size)))


ENVS = []


def with_context(test):
    """Add the first scoreboard errors to an assertion failure, which they often explain."""
    @functools.wraps(test)
    async def run(dut):
        try:
            await test(dut)
        except AssertionError as error:
            env = ENVS[-1] if ENVS else None
            if env is not None and env.scoreboard.errors and "scoreboard:" not in str(error):
                raise AssertionError(f"{error}{env.first_errors()}") from error
            raise
    return run


async def start(dut, seed, watchdog):
    env = Env(dut, seed=seed, watchdog=watchdog)
    ENVS.append(env)
    env.backpressure(tx_pause=0.3, rx_gaps=0.2)
    await env.reset()
    await env.enumerate(mps=MPS, ext_tag=(True, True))
    for side in env.sides:
        await env.program_segment(side, 0, SEGMENT, SEGMENT_BASE[side.name])
    await env.quiesce()
    monitors = {side.name: BudgetMonitor(env, side) for side in env.sides}
    return env, monitors


# STEPS
async def set_mode(env, monitor, all_ones):
    """Write CONT_CTRL.ALL_ONES of side X and check grants against the budget once a read shows the new value."""
    side = monitor.side
    monitor.checking = False
    await env.set_read_timeout(side, all_ones=all_ones)
    value, = await side.host.bar0_read(REG_CONT_CTRL)
    want = CONT_ALL_ONES if all_ones else 0
    assert value == want, f"side {side.name}: CONT_CTRL reads {value:#x} after writing {want:#x}"
    monitor.checking = all_ones


async def settle(env, monitor, what):
    """Wait until grants, dispatches and answers of side X have stopped for QUIET cycles."""
    ctrl = monitor.ctrl
    far = monitor.far.mem

    def quiet():
        return (env.cycle - monitor.last_activity >= QUIET and not ctrl.tx_beats and not ctrl.source.active
                and all(job.held for job in far.jobs))

    await env.wait_for(quiet, SETTLE_LIMIT, f"side {monitor.side.name}: {what} settled")


async def writes_flow(env, monitor, count=16):
    """Posted writes in both directions arrive while reads are held."""
    monitor.writes(count)
    names = (monitor.side.name, monitor.far.name)
    await env.wait_for(lambda: not any(env.scoreboard.posted[name] for name in names), 20_000,
                       f"side {monitor.side.name}: {count} writes each way delivered while reads are held")


def owed_grant(monitor):
    """Text when reads wait in the controller with no unused grant although the budget has room, else None."""
    waiting = monitor.waiting()
    if waiting and monitor.ctrl.grants == 0 and monitor.outstanding + monitor.worst <= COST_LIMIT:
        return (f"{len(waiting)} read(s) wait for a grant with {monitor.outstanding} beats of reads outstanding, "
                f"so a read of {monitor.worst} beats fits under {COST_LIMIT}")
    return None


def check_count(monitor, failures, what, held, answered=()):
    costs = [read.cost for read in monitor.reads[monitor.mark:]]
    want = admitted(costs, monitor.worst, held, answered)
    seen = sum(read.dispatched is not None for read in monitor.reads[monitor.mark:])
    if seen != want:
        failures.append(f"side {monitor.side.name}, {what}: {seen} of {len(costs)} reads accepted, the budget "
                        f"admits {want}")
    text = owed_grant(monitor)
    if text:
        failures.append(f"side {monitor.side.name}, {what}: {text}")


async def answer_all(env, monitor, what):
    monitor.release_all()
    handles = [read.handle for read in monitor.reads]
    await env.wait_for(lambda: all(handle.finished for handle in handles), 60_000,
                       f"side {monitor.side.name}: answers to {what}")
    await env.quiesce()


async def enter_all_ones(env, monitor, failures):
    """From rest in Completer Abort mode to rest in all-ones mode, checking the grants held in each."""
    side = monitor.side
    await env.quiesce()
    if monitor.ctrl.grants != MAX_GRANTS:
        failures.append(f"side {side.name}: {monitor.ctrl.grants} unused grants at rest with ALL_ONES clear, "
                        f"expected {MAX_GRANTS}")
    await set_mode(env, monitor, True)

    # Grants issued in Completer Abort mode stay with the controller, so it uses them up first
    mark = len(monitor.pulses)
    for _ in range(MAX_GRANTS + 8):
        monitor.read(SMALL)
    await answer_all(env, monitor, "the reads that use up the grants of Completer Abort mode")
    if monitor.ctrl.grants != monitor.idle_grants:
        failures.append(f"side {side.name}: {monitor.ctrl.grants} unused grants at rest with ALL_ONES set at MPS "
                        f"{side.state.max_payload}, expected {monitor.idle_grants}")
    if len(monitor.pulses) == mark:
        failures.append(f"side {side.name}: no grant in all-ones mode while 40 reads were answered")


def report(env, monitor):
    checked = sum(checking for _, checking in monitor.pulses)
    env.log.info("RESULT side %s (MPS %d): %d grant pulses in all-ones mode checked against the budget, %d over it",
                 monitor.side.name, monitor.side.state.max_payload, checked, len(monitor.violations))


def finish(env, monitors, failures):
    for monitor in monitors.values():
        report(env, monitor)
        failures += [f"side {monitor.side.name}: {text}" for text in monitor.violations[:10]]
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
    env.check()


# TESTS
@cocotb.test()
@with_context
async def test_grants_at_rest_in_both_modes(dut):
    env, monitors = await start(dut, "budget_rest_tamarind", watchdog=400_000)
    failures = []
    for monitor in monitors.values():
        side = monitor.side
        await enter_all_ones(env, monitor, failures)

        # no further grant while idle
        mark = len(monitor.pulses)
        await env.cycles(2_000)
        if len(monitor.pulses) != mark or monitor.ctrl.grants != monitor.idle_grants:
            failures.append(f"side {side.name}: {len(monitor.pulses) - mark} grants while idle in all-ones mode, "
                            f"{monitor.ctrl.grants} held")

        await set_mode(env, monitor, False)
        await env.quiesce()
        if monitor.ctrl.grants != MAX_GRANTS:
            failures.append(f"side {side.name}: {monitor.ctrl.grants} unused grants at rest after clearing ALL_ONES, "
                            f"expected {MAX_GRANTS}")
    finish(env, monitors, failures)


@cocotb.test()
@with_context
async def test_held_large_reads_stay_within_budget(dut):
    env, monitors = await start(dut, "budget_large_quince", watchdog=1_200_000)
    failures = []
    for monitor in monitors.values():
        side = monitor.side
        await enter_all_ones(env, monitor, failures)

        # 4 KB reads with the far completer holding every piece
        monitor.holding = True
        monitor.mark = len(monitor.reads)
        count = monitor.idle_grants + 5
        for _ in range(count):
            monitor.read(PAGE)
        await writes_flow(env, monitor)
        await settle(env, monitor, "4 KB reads held")
        check_count(monitor, failures, "4 KB reads held", monitor.idle_grants)

        # each answered read makes room for one more
        answered = set()
        for index in range(3):
            read = monitor.reads[monitor.mark + index]
            monitor.release(read)
            await env.wait_for(lambda: read.answered is not None, 20_000,
                               f"side {side.name}: answer to 4 KB read {index}")
            answered.add(index)
            await writes_flow(env, monitor, 4)
            await settle(env, monitor, f"4 KB read {index} answered")
            check_count(monitor, failures, f"{len(answered)} of the 4 KB reads answered", monitor.idle_grants, answered)

        await answer_all(env, monitor, f"{count} 4 KB reads")
        if monitor.ctrl.grants != monitor.idle_grants:
            failures.append(f"side {side.name}: {monitor.ctrl.grants} unused grants at rest after the 4 KB reads, "
                            f"expected {monitor.idle_grants}")
        await set_mode(env, monitor, False)
        await env.quiesce()
    finish(env, monitors, failures)


@cocotb.test()
@with_context
async def test_small_reads_allow_more_outstanding(dut):
    env, monitors = await start(dut, "budget_small_medlar", watchdog=1_200_000)
    failures = []
    for monitor in monitors.values():
        side = monitor.side
        await enter_all_ones(env, monitor, failures)

        # 64-byte reads cost two beats each, so far more than the idle grants fit
        monitor.holding = True
        monitor.mark = len(monitor.reads)
        for _ in range(60):
            monitor.read(SMALL)
        await writes_flow(env, monitor)
        await settle(env, monitor, "64-byte reads held")
        check_count(monitor, failures, "60 64-byte reads held", monitor.idle_grants)
        await answer_all(env, monitor, "60 64-byte reads")

        # large reads up to one below the idle grants, then small reads fill what is left
        monitor.holding = True
        monitor.mark = len(monitor.reads)
        for _ in range(monitor.idle_grants - 1):
            monitor.read(PAGE)
        for _ in range(30):
            monitor.read(SMALL)
        await writes_flow(env, monitor)
        await settle(env, monitor, "mixed reads held")
        check_count(monitor, failures, "4 KB and 64-byte reads held", monitor.idle_grants)
        await answer_all(env, monitor, "mixed reads")
        if monitor.ctrl.grants != monitor.idle_grants:
            failures.append(f"side {side.name}: {monitor.ctrl.grants} unused grants at rest after the small reads, "
                            f"expected {monitor.idle_grants}")
        await set_mode(env, monitor, False)
        await env.quiesce()
    finish(env, monitors, failures)


@cocotb.test()
@with_context
async def test_switch_to_all_ones_above_budget_stops_grants(dut):
    env, monitors = await start(dut, "budget_switch_loquat", watchdog=1_500_000)
    failures = []
    for monitor in monitors.values():
        side = monitor.side
        ctrl = monitor.ctrl
        await env.quiesce()
        if ctrl.grants != MAX_GRANTS:
            failures.append(f"side {side.name}: {ctrl.grants} unused grants at rest with ALL_ONES clear, "
                            f"expected {MAX_GRANTS}")

        # more than the cap outstanding in Completer Abort mode, where the cost is not capped
        monitor.holding = True
        monitor.mark = len(monitor.reads)
        large = 14
        for _ in range(large):
            monitor.read(PAGE)
        await settle(env, monitor, "4 KB reads held in Completer Abort mode")
        accepted = sum(read.dispatched is not None for read in monitor.reads[monitor.mark:])
        if accepted != large:
            failures.append(f"side {side.name}: {accepted} of {large} 4 KB reads accepted with ALL_ONES clear")

        await set_mode(env, monitor, True)
        env.log.info("side %s: all-ones mode with %d beats of reads outstanding and %d unused grants",
                     side.name, monitor.outstanding, ctrl.grants)

        # the grants issued before the switch are used up, and four more reads must wait
        mark = len(monitor.pulses)
        extra = ctrl.grants + 4
        for _ in range(extra):
            monitor.read(SMALL)
        await writes_flow(env, monitor)
        await settle(env, monitor, "reads after the switch")
        await env.cycles(1_000)
        if len(monitor.pulses) != mark:
            failures.append(f"side {side.name}: {len(monitor.pulses) - mark} grant(s) after switching to all-ones "
                            f"mode with {monitor.outstanding} beats outstanding")
        if len(monitor.waiting()) != 4:
            failures.append(f"side {side.name}: {len(monitor.waiting())} reads wait for a grant above the budget, "
                            f"expected 4")

        # answers drain the cost one 4 KB read at a time, and grants come back only under the cap
        for read in monitor.reads[monitor.mark:monitor.mark + large]:
            monitor.release(read)
            await env.wait_for(lambda: read.answered is not None, 20_000, f"side {side.name}: answer to a 4 KB read")
            await settle(env, monitor, "a 4 KB read answered")
            text = owed_grant(monitor)
            if text:
                failures.append(f"side {side.name}, {len(monitor.unanswered())} reads unanswered: {text}")
        if len(monitor.pulses) == mark:
            failures.append(f"side {side.name}: no grant came back after the cost drained")

        await answer_all(env, monitor, "the reads across the switch")
        if ctrl.grants != monitor.idle_grants:
            failures.append(f"side {side.name}: {ctrl.grants} unused grants at rest after the switch, "
                            f"expected {monitor.idle_grants}")
        await set_mode(env, monitor, False)
        await env.quiesce()
    finish(env, monitors, failures)
