import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.utils import PcieId

from tb.controller import DEFAULT_CREDITS
from tb.memory import Answer
from tb.model import (
    CYCLES_PER_US, EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, EVENT_STALL, MEMORY_WRITES, REG_CONT_CAUSE,
    REG_CONT_DROPPED, REG_CONT_STATUS, REG_STALL_TIMEOUT, STATUS_CONTAINED,
)
from tb.msg_model import REG_SPAD
from test_cont import (
    BOUND, BUDGET, PAGE, after_rearm_traffic, answer_beats, answer_kind, bar0, clear_record, place_offset,
    program_segments, reenumerate, set_all_ones, start, wait_answers, with_context,
)
from test_cont_corners import bar0_read_tlp, outcome, tx_completions
from test_cont_races import at_cycle, header_cycle, when
from test_cont_timing_sweep import CODES, PLACE, RESET_CYCLES, beats_taken, cause_text, decode_cause, taken, wait_flushed

# ANSWERS TOWARD A SIDE THAT FAILS AS THEY LEAVE
# An offset is the edge that first samples the event input less the edge at which TX took the answer's first
# header in a calibration round without the event.
LEAVE_OFFSETS = tuple(range(-24, 4))  # from just after the last far completion on RX
LIVE_OFFSETS = tuple(range(-16, 4))  # from just after the event that owes the synthesized answer
TIMEOUT_OFFSETS = tuple(range(-36, -12, 3)) + tuple(range(-12, 4))  # from before the timeout
LATER_OFFSETS = (6, 11, 16)  # into the second, third and fourth completion of a 1 KB answer
LEAVE_BASE = 0x4_0000
FAR_SPLIT = 64  # the far host answers every piece in 64-byte completions
REARM_LIMIT = 3_000
IDLE_READS = 40  # small reads that use up the grants issued with ALL_ONES clear
GRANT_QUIET = 300


def requester_of(number):
    """A Requester ID per round, so that the scoreboard, which keeps a dropped read by ID and tag until re-arm,
    never takes a later read for it."""
    return PcieId(1 + number // 32, number % 32, 0)


def round_errors(env, what):
    errors = [f"{what}: {error}" for error in env.scoreboard.errors]
    env.scoreboard.errors.clear()
    return errors


async def restart(env):
    """Global reset and enumeration, so that a sweep goes on after a round that left the bridge contained."""
    await env.reset()
    settings = env.settings
    await env.enumerate(mps=tuple(settings["mps"][name] for name in "AB"),
                        mrrs=tuple(settings["mrrs"][name] for name in "AB"),
                        ext_tag=tuple(settings["ext_tag"][name] for name in "AB"))
    for side in env.sides:
        await program_segments(env, side)
    await env.quiesce()


async def settle_and_rearm(env, want, what, problems):
    """Read the record from both hosts, wait for the flush and re-arm. A bridge that stays contained is reported
    and reset, so that the sweep goes on."""
    for side in env.sides:
        cause = (await bar0(side, REG_CONT_CAUSE))[0]
        if decode_cause(cause) != want:
            problems.append(f"{what}: CONT_CAUSE {cause:#x} read by host {side.name}, expected {cause_text(want)}")
    status = await wait_flushed(env, env.b, what, problems)
    if not status & STATUS_CONTAINED or status & 0x3C:
        problems.append(f"{what}: CONT_STATUS {status:#x} once the flush was awaited, expected contained, nothing "
                        f"armed and no side in reset")
    dropped = (await bar0(env.a, REG_CONT_DROPPED))[0]
    env.model.cont.settle_dropped(dropped)
    env.scoreboard.settle_dropped()
    await clear_record(env)
    problems += round_errors(env, what)
    try:
        await env.rearm(limit=REARM_LIMIT)
        problems += round_errors(env, what)
        return True
    except AssertionError:
        status = (await bar0(env.a, REG_CONT_STATUS))[0]
        problems.append(f"{what}: CONT_STATUS {status:#x} {REARM_LIMIT} cycles after both hosts wrote "
                        f"CONT_CTRL.ARM, expected re-armed (bit 0 clear)")
        env.scoreboard.errors.clear()
        await restart(env)
        return False


async def last_parts(env, far, mark, pieces, what):
    """Edge at which RX of far took the header of the last far completion of the pieces since mark."""
    await env.wait_for(lambda: len(far.mem.requests) - mark >= pieces, 4_000, f"{what}: {pieces} piece(s) served")
    lasts = [request.planned[-1] for request in far.mem.requests[mark:mark + pieces]]
    await env.wait_for(lambda: all(getattr(cpl, "rx_cycle", None) is not None for cpl in lasts), 4_000,
                       f"{what}: last far completion on RX {far.name}")
    return max(cpl.rx_cycle for cpl in lasts)


async def grants_at_rest(env, problems):
    """With ALL_ONES set on both sides and the grants of Completer Abort mode used up, the controller holds
    900 // 80 unused grants at rest at a Max_Payload_Size of 256 (Flow control and the non-posted grant). A read
    cost that an event left behind shows as fewer."""
    for side in env.sides:
        await set_all_ones(side, True)
    for side in env.sides:
        handles = [side.host.window_read(0, place_offset(PLACE, 0x7_0000 + 0x40 * n), 64) for n in range(IDLE_READS)]
        await wait_answers(env, handles, 20_000, f"{IDLE_READS} reads of host {side.name} in all-ones mode")
        kinds = {answer_kind(handle) for handle in handles}
        if kinds != {"data"}:
            problems.append(f"reads of host {side.name} in all-ones mode answered {kinds}")
    await env.quiesce()
    await env.cycles(GRANT_QUIET)
    for side in env.sides:
        want = BUDGET // answer_beats(PAGE, side.state.max_payload)
        if side.ctrl.grants != want:
            problems.append(f"side {side.name}: {side.ctrl.grants} unused grants at rest in all-ones mode after the "
                            f"sweep, expected {want}")
    for side in env.sides:
        await set_all_ones(side, False)


async def finish_sweep(env, problems, budget=True):
    if budget:
        await grants_at_rest(env, problems)
    await after_rearm_traffic(env, writes=10, reads=4)
    problems += round_errors(env, "end of the sweep")


# REAL ANSWER TOWARD A FAILING REQUESTER
class LeaveSweep:
    """Host X reads through window 0, the far host answers every piece in 64-byte completions, and side X fails at
    a set offset from the edge at which its answer would leave TX X."""

    def __init__(self, env, near, size, all_ones):
        self.env = env
        self.near = near
        self.far = near.peer
        self.size = size
        self.all_ones = all_ones
        self.pieces = -(-size // self.far.state.max_read_request)
        self.number = 0
        self.gap = None

    def start_read(self):
        self.number += 1
        self.mark = len(self.far.mem.requests)
        self.tx_mark = len(self.near.ctrl.tx_log)
        offset = place_offset(PLACE, LEAVE_BASE + 0x1000 * (self.number % 64))
        return self.near.host.window_read(0, offset, self.size, requester_id=requester_of(self.number))

    async def calibrate(self):
        """Edges from the RX take of the last far completion to the TX take of the answer's first header."""
        env = self.env
        what = f"calibration of a {self.size}-byte answer to host {self.near.name}"
        await set_all_ones(self.near, self.all_ones)
        await env.quiesce()
        handle = self.start_read()
        taken = await last_parts(env, self.far, self.mark, self.pieces, what)
        await wait_answers(env, [handle], 4_000, what)
        assert answer_kind(handle) == "data", f"{what}: answered {answer_kind(handle)}"
        self.gap = header_cycle(self.near, handle.completions[0]) - taken
        env.log.info("%s: first header taken %d edges after the last far completion", what, self.gap)
        await env.quiesce()

    async def round(self, code, offset):
        env = self.env
        planned = f"{CODES[code]} of {self.near.name} at {offset:+d} from the answer to a {self.size}-byte read"
        await set_all_ones(self.near, self.all_ones)
        await env.quiesce()
        handle = self.start_read()
        taken = await last_parts(env, self.far, self.mark, self.pieces, planned)
        return await requester_event(env, self.near, code, handle, taken + self.gap, offset, planned, self.tx_mark)


async def requester_event(env, near, code, handle, due, offset, planned, tx_mark, answer="data"):
    """Side near fails with its input first sampled at due + offset, recovers and is enumerated again. Its read
    gets the given kind of answer whole or nothing, and the bridge must re-arm."""
    problems = []
    if due + offset - 1 <= env.cycle:
        problems.append(f"testbench: {planned}: edge {due + offset} already passed, too late to place the event")
        await wait_answers(env, [handle], 4_000, planned)
        return None, problems
    await at_cycle(env, due + offset - 1)
    sampled = env.cycle + 1
    env.fail({near: code})
    what = f"{planned} (input sampled at edge {sampled})"
    await env.cycles(RESET_CYCLES)
    env.recover(near)
    await reenumerate(env, near)
    await env.quiesce()

    sent = tx_completions(near, handle.request, tx_mark)
    kind = answer_kind(handle) if handle.finished else "none"
    if kind not in (answer, "aborted", "none"):
        problems.append(f"{what}: the read of the failed side answered {kind}, expected {answer} or nothing")
    problems += round_errors(env, what)
    rearmed = await settle_and_rearm(env, (code, near.name), what, problems)
    env.log.info("%s: completions on TX %s at edges %s, answer %s, re-armed %s", what, near.name,
                 [cycle - sampled for cycle, _ in sent], kind, rearmed)
    return offset, problems


async def leave_sweep(dut, seed, all_ones, requester, plans):
    env = await start(dut, seed, watchdog=3_000_000, tx_pause=0, rx_gaps=0)
    for side in env.sides:
        side.mem.split = FAR_SPLIT
    near = env.side(requester)
    problems, placed, wanted = [], set(), set()
    for size, offsets in plans:
        sweep = LeaveSweep(env, near, size, all_ones)
        await sweep.calibrate()
        for code in (EVENT_HOT_RESET, EVENT_LINK_DOWN, EVENT_FLR):
            for offset in offsets:
                wanted.add((size, code, offset))
                actual, found = await sweep.round(code, offset)
                placed.add((size, code, actual))
                problems += found
    missing = sorted(wanted - placed)
    if missing:
        problems.append(f"testbench: rounds {missing} never placed")
    await finish_sweep(env, problems)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:12])


@cocotb.test()
@with_context
async def test_requester_event_as_answer_leaves(dut):
    """Host A reads 256 bytes (one piece) or 1 KB (two pieces) through window 0, side B answers each piece in
    64-byte completions, and side A gets a hot reset, link down or FLR with its input first sampled at every edge
    from 24 before to three after the edge at which TX A takes the answer's first header (every second edge for
    1 KB), and inside the second to fourth completion of the 1 KB answer. Nothing but what had started may leave toward A, the read is answered whole or not at all, the flush
    finishes, the bridge re-arms once both hosts arm, the grants at rest in all-ones mode show no cost left
    behind, and traffic crosses both ways afterwards."""
    await leave_sweep(dut, "answer_leaves_requester_event_lapis", False, "A",
                      ((256, LEAVE_OFFSETS), (1024, LEAVE_OFFSETS[::2] + LATER_OFFSETS)))


@cocotb.test()
@with_context
async def test_requester_event_as_answer_leaves_all_ones(dut):
    """The same sweep with the roles swapped, host B reading through side A, and CONT_CTRL.ALL_ONES set on side B
    before each read, so the read counts against the answer budget until its answer starts or the event drops it.
    Every second edge is taken for both sizes."""
    await leave_sweep(dut, "answer_leaves_all_ones_jasper", True, "B",
                      ((256, LEAVE_OFFSETS[::2]), (1024, LEAVE_OFFSETS[::2] + LATER_OFFSETS)))


# SYNTHESIZED ANSWER OF THE LIVE SIDE MEETING ITS OWN EVENT
class LiveAnswerSweep:
    """Host A is owed the synthesized response to a read when side B fails: a read whose piece waits at side B's
    completer, or with ingress a read still in RX A's receive pipeline, which is answered at ingress. Side A then
    fails with its input first sampled at a set offset from the edge at which TX A takes the first header of that
    response in a calibration round without A's event."""

    def __init__(self, env, size, all_ones, ingress=False):
        self.env = env
        self.near = env.a
        self.far = env.b
        self.size = size
        self.all_ones = all_ones
        self.ingress = ingress
        self.pieces = -(-size // self.far.state.max_read_request)
        self.mode = "ones" if all_ones else "CA"
        self.kind = f"{self.mode} answer at ingress" if ingress else f"{self.mode} answer"
        self.number = 0
        self.lead = 1  # with ingress, edges from the RX take of the read to the edge that samples B's input
        self.gaps = {}

    async def contain(self, far_code, what):
        """Host A's read and side B's event; returns the read and the edge that first samples B's input."""
        env, near, far = self.env, self.near, self.far
        await set_all_ones(near, self.all_ones)
        await env.quiesce()
        self.number += 1
        self.requests = len(far.mem.requests)
        self.tx_mark = len(near.ctrl.tx_log)
        if not self.ingress:
            far.mem.plan(Answer(hold_after=0), self.pieces)
        handle = near.host.window_read(0, place_offset(PLACE, LEAVE_BASE + 0x1000 * (self.number % 64)), self.size,
                                       requester_id=requester_of(self.number))
        if self.ingress:
            # A read without payload leaves the receive pipeline 5 cycles after RX takes it, and B's event is
            # acted on 2 cycles after its input is sampled, so with a lead of 3 or less the read is answered at
            # ingress.
            taken = await when(env, lambda: getattr(handle.request, "rx_cycle", None) is not None, 400,
                               f"{what}: read on RX A")
            self.taken = taken
            await at_cycle(env, taken + self.lead - 1)
        else:
            await env.wait_for(lambda: len(far.mem.requests) - self.requests >= self.pieces, 4_000,
                               f"{what}: pieces held at the far completer")
            await at_cycle(env, env.cycle + 20)
        sampled = env.cycle + 1
        env.fail({far: far_code})
        return handle, sampled

    def release_far(self):
        for request in self.far.mem.requests[self.requests:]:
            self.far.mem.release(request)

    async def calibrate(self, far_code):
        env = self.env
        what = f"calibration of the {self.kind} at a {CODES[far_code]} of B"
        handle, sampled = await self.contain(far_code, what)
        await wait_answers(env, [handle], BOUND, what)
        assert answer_kind(handle) == self.mode, f"{what}: answered {answer_kind(handle)}, expected {self.mode}"
        if self.ingress:
            assert len(self.far.mem.requests) == self.requests, f"testbench: {what}: the read was forwarded"
        self.gaps[far_code, self.lead] = header_cycle(self.near, handle.completions[0]) - sampled
        env.log.info("%s: first header taken %d edges after B's input was sampled", what,
                     self.gaps[far_code, self.lead])
        await env.cycles(RESET_CYCLES)
        env.recover(self.far)
        self.release_far()
        await reenumerate(env, self.far)
        await env.quiesce()
        problems = round_errors(env, what)
        await settle_and_rearm(env, (far_code, "B"), what, problems)
        assert not problems, "; ".join(problems)

    async def round(self, far_code, near_code, offset):
        env, near, far = self.env, self.near, self.far
        lead = f"B sampled {self.lead} after the read, " if self.ingress else ""
        planned = (f"{lead}{CODES[far_code]} of B, then {CODES[near_code]} of A at {offset:+d} from the {self.kind} "
                   f"to a {self.size}-byte read")
        handle, far_sampled = await self.contain(far_code, planned)
        due = far_sampled + self.gaps[far_code, self.lead]
        await at_cycle(env, due + offset - 1)
        sampled = env.cycle + 1
        env.fail({near: near_code})
        what = f"{planned} (inputs sampled at edges {far_sampled} and {sampled})"
        await env.cycles(RESET_CYCLES)
        env.recover(near, far)
        self.release_far()
        for side in env.sides:
            await reenumerate(env, side)
        await env.quiesce()

        problems = []
        sent = tx_completions(near, handle.request, self.tx_mark)
        kind = answer_kind(handle) if handle.finished else "none"
        if kind not in (self.mode, "aborted", "none"):
            problems.append(f"{what}: the read answered {kind}, expected {self.mode} or nothing")
        if self.ingress and len(far.mem.requests) != self.requests:
            problems.append(f"{what}: a read in RX A's receive pipeline at B's event was forwarded to B")
        problems += round_errors(env, what)
        rearmed = await settle_and_rearm(env, (far_code, "B"), what, problems)
        env.log.info("%s: completions on TX A at edges %s, answer %s, re-armed %s", what,
                     [cycle - sampled for cycle, _ in sent], kind, rearmed)
        return offset, problems


async def live_answer_sweep(dut, seed, size, all_ones, offsets, ingress=False, leads=()):
    """With leads, rounds follow for each further lead with an FLR of B and a hot reset of A, the input of A first
    sampled at the given edges after the RX take of the read."""
    env = await start(dut, seed, watchdog=3_000_000, tx_pause=0, rx_gaps=0)
    sweep = LiveAnswerSweep(env, size, all_ones, ingress)
    pairs = ((EVENT_FLR, EVENT_HOT_RESET), (EVENT_LINK_DOWN, EVENT_FLR), (EVENT_FLR, EVENT_LINK_DOWN))
    for far_code in (EVENT_FLR, EVENT_LINK_DOWN):
        await sweep.calibrate(far_code)
    problems, placed, wanted = [], set(), set()
    for far_code, near_code in pairs:
        # A's event always comes after B's, so the record keeps B's
        gap = sweep.gaps[far_code, sweep.lead]
        usable = [offset for offset in offsets if offset > -gap]
        for offset in usable:
            wanted.add((far_code, near_code, sweep.lead, offset))
            actual, found = await sweep.round(far_code, near_code, offset)
            placed.add((far_code, near_code, sweep.lead, actual))
            problems += found
        if len(usable) < len(offsets) - 4:
            problems.append(f"testbench: {CODES[far_code]} of B gives its answer {gap} edges after the input, "
                            f"leaving offsets {usable} only")
    for lead, edges in leads:
        sweep.lead = lead
        await sweep.calibrate(EVENT_FLR)
        gap = sweep.gaps[EVENT_FLR, lead]
        for edge in [edge for edge in edges if edge > lead]:
            offset = edge - lead - gap
            wanted.add((EVENT_FLR, EVENT_HOT_RESET, lead, offset))
            actual, found = await sweep.round(EVENT_FLR, EVENT_HOT_RESET, offset)
            placed.add((EVENT_FLR, EVENT_HOT_RESET, lead, actual))
            problems += found
    missing = sorted(wanted - placed)
    if missing:
        problems.append(f"testbench: rounds {missing} never placed")
    await finish_sweep(env, problems)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:12])


@cocotb.test()
@with_context
async def test_requester_event_as_live_answer_leaves(dut):
    """Host A's 256-byte read waits at side B's completer when side B gets an FLR or a link down, so host A is owed
    one Completer Abort. Side A then gets a hot reset, FLR or link down with its input first sampled from eight
    edges before to three after the edge at which that Completer Abort leaves TX A without the second event. The
    Completer Abort leaves whole or not at all, the record keeps B's event, the flush finishes, the bridge
    re-arms once both hosts arm, and traffic crosses both ways afterwards."""
    await live_answer_sweep(dut, "live_answer_second_event_azurite", 256, False, LIVE_OFFSETS)


@cocotb.test()
@with_context
async def test_requester_event_as_live_answer_leaves_all_ones(dut):
    """The same with ALL_ONES set on side A and a 1 KB read in two pieces, so the synthesized response is four
    completions of all-ones data (twenty beats), and side A's input also sampled inside its second to fourth
    completion."""
    await live_answer_sweep(dut, "live_answer_all_ones_malachite", 1024, True, LIVE_OFFSETS[::2] + LATER_OFFSETS)


# LOCAL COMPLETION TOWARD A FAILING SIDE
LOCAL_OFFSETS = tuple(range(-5, 3))


async def local_round(env, code, offset, gap, contained):
    """Host A reads SPAD3 through BAR0, and side A fails with its input first sampled offset edges from the edge
    at which TX A takes the completion in a calibration round. With contained, side B has had an FLR first."""
    near, far = env.a, env.b
    planned = f"{CODES[code]} of A at {offset:+d} from a BAR0 read completion{', contained' if contained else ''}"
    if contained:
        env.fail({far: EVENT_FLR})
        await env.cycles(RESET_CYCLES)
        env.recover(far)
        await reenumerate(env, far)
        await env.quiesce()
    mark = len(near.ctrl.tx_log)
    tlp = bar0_read_tlp(near, REG_SPAD + 12)
    task = cocotb.start_soon(outcome(near.host.request(tlp)))
    received = await when(env, lambda: getattr(tlp, "rx_cycle", None) is not None, 400, f"{planned}: read on RX A")
    await at_cycle(env, received + gap + offset - 1)
    sampled = env.cycle + 1
    env.fail({near: code})
    what = f"{planned} (input sampled at edge {sampled})"
    await env.cycles(RESET_CYCLES)
    await task
    env.recover(near)
    await reenumerate(env, near)
    await env.quiesce()
    problems = round_errors(env, what)
    sent = tx_completions(near, tlp, mark)
    if len(sent) > 1:
        problems.append(f"{what}: {len(sent)} completions for one BAR0 read")
    want = (EVENT_FLR, "B") if contained else (code, "A")
    rearmed = await settle_and_rearm(env, want, what, problems)
    env.log.info("%s: completion on TX A at edges %s, re-armed %s", what, [cycle - sampled for cycle, _ in sent],
                 rearmed)
    return problems


@cocotb.test()
@with_context
async def test_own_event_as_bar0_completion_leaves(dut):
    """Host A reads a scratchpad through BAR0 and side A gets a hot reset or link down with its input first
    sampled from five edges before to two after the edge at which TX A takes the completion, with the bridge
    armed and with it contained by an earlier FLR of side B. At most one completion leaves, the flush finishes
    and the bridge re-arms once both hosts arm."""
    env = await start(dut, "bar0_completion_own_event_cerulean", watchdog=2_000_000, tx_pause=0, rx_gaps=0)
    near = env.a
    tlp = bar0_read_tlp(near, REG_SPAD + 12)
    result = await near.host.request(tlp)
    gap = header_cycle(near, result) - tlp.rx_cycle
    env.log.info("BAR0 read answered %d edges after its header on RX A", gap)
    await env.quiesce()
    problems = []
    for contained in (False, True):
        for code in (EVENT_HOT_RESET, EVENT_LINK_DOWN):
            for offset in LOCAL_OFFSETS:
                problems += await local_round(env, code, offset, gap, contained)
    await finish_sweep(env, problems, budget=False)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:12])


# TIMEOUT ANSWER TOWARD A FAILING REQUESTER
TIMEOUT_US = 1


class TimeoutSweep:
    """Host A reads through window 0 with CPL_TIMEOUT at 1 us, and the far host never answers, so the read ends
    with a synthesized answer at its timeout. Reads are sent at one phase of the microsecond, so every round times
    out alike, and side A fails at a set offset from the edge at which TX A takes the answer's first header in a
    calibration round."""

    def __init__(self, env, size, all_ones):
        self.env = env
        self.near = env.a
        self.far = env.b
        self.size = size
        self.all_ones = all_ones
        self.pieces = -(-size // self.far.state.max_read_request)
        self.mode = "ones" if all_ones else "CA"
        self.number = 0
        self.gap = None

    async def send(self, what):
        env, near = self.env, self.near
        await env.set_read_timeout(near, microseconds=TIMEOUT_US, all_ones=self.all_ones)
        await env.quiesce()
        self.number += 1
        self.tx_mark = len(near.ctrl.tx_log)
        self.far.mem.plan(Answer(drop=True), self.pieces)
        target = env.cycle + 20
        target += -target % CYCLES_PER_US
        await at_cycle(env, target)
        handle = near.host.window_read(0, place_offset(PLACE, LEAVE_BASE + 0x1000 * (self.number % 64)), self.size,
                                       requester_id=requester_of(self.number))
        return handle, target

    async def calibrate(self):
        env = self.env
        what = f"calibration of the {self.mode} answer at the timeout of a {self.size}-byte read"
        gaps = []
        for _ in range(2):
            handle, sent = await self.send(what)
            await wait_answers(env, [handle], 4 * CYCLES_PER_US, what)
            assert answer_kind(handle) == self.mode, f"{what}: answered {answer_kind(handle)}, expected {self.mode}"
            gaps.append(header_cycle(self.near, handle.completions[0]) - sent)
        env.log.info("%s: first header taken %s edges after the read was queued", what, gaps)
        assert gaps[0] == gaps[1], f"testbench: {what}: answers {gaps} edges after reads queued at one phase"
        self.gap = gaps[0]
        await env.quiesce()

    async def round(self, code, offset):
        planned = f"{CODES[code]} of A at {offset:+d} from the {self.mode} timeout answer to a {self.size}-byte read"
        handle, sent = await self.send(planned)
        return await requester_event(self.env, self.near, code, handle, sent + self.gap, offset, planned,
                                     self.tx_mark, answer=self.mode)


async def timeout_sweep(dut, seed, size, all_ones, offsets):
    env = await start(dut, seed, watchdog=3_000_000, tx_pause=0, rx_gaps=0)
    sweep = TimeoutSweep(env, size, all_ones)
    await sweep.calibrate()
    problems, placed, wanted = [], set(), set()
    for code in (EVENT_HOT_RESET, EVENT_LINK_DOWN, EVENT_FLR):
        for offset in offsets:
            wanted.add((code, offset))
            actual, found = await sweep.round(code, offset)
            placed.add((code, actual))
            problems += found
    missing = sorted(wanted - placed)
    if missing:
        problems.append(f"testbench: rounds {missing} never placed")
    await finish_sweep(env, problems)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:12])


@cocotb.test()
@with_context
async def test_requester_event_as_timeout_answer_leaves(dut):
    """Host A's 256-byte read is never answered by side B and times out after 1 us, which owes host A one Completer
    Abort. Side A gets a hot reset, link down or FLR with its input first sampled from eight edges before to three
    after the edge at which that Completer Abort leaves TX A without the event. It leaves whole or not at all,
    the flush finishes, the bridge re-arms once both hosts arm, and traffic crosses both ways afterwards."""
    await timeout_sweep(dut, "timeout_answer_requester_event_beryl", 256, False, TIMEOUT_OFFSETS)


@cocotb.test()
@with_context
async def test_requester_event_as_timeout_answer_leaves_all_ones(dut):
    """The same with ALL_ONES set on side A and a 1 KB read in two pieces, so the timeout answer is four completions
    of all-ones data, and side A's input also sampled inside its second to fourth completion."""
    await timeout_sweep(dut, "timeout_answer_all_ones_spinel", 1024, True, TIMEOUT_OFFSETS[::2] + LATER_OFFSETS)


# EGRESS STALL AS A COMPLETION TOWARD THE STALLED SIDE IS STAGED
STALL_OFFSETS = tuple(range(-10, 5))  # edge at which an idle TX A would take the answer, less the stall's edge
STALL_BYTES = 256  # the write held on the port, a header and four payload beats
WAITING_BYTES = 64  # the write queued behind it, which starts the stall timer
STALL_LIMIT = 3 * CYCLES_PER_US
RELEASE_AFTER = 40  # cycles from the stall to the partner taking beats again
MID_INTERVAL = CYCLES_PER_US // 2


class StallSweep:
    """Side A has STALL_TIMEOUT at 1 us. Host A's 256-byte read waits at side B's completer. Host B's 256-byte write
    toward A holds the port of TX A, whose partner stops taking beats on its last or a middle beat, and a 64-byte
    write of host B waits behind it, with or without posted credit. The stall event is not seen at the ports, but
    the function reset it starts holds RX A's ready low from the cycle it is acted on, and it falls on a
    microsecond tick, so the test places it from a first round. The far completion is released so that the answer
    would be taken by an idle TX A at a set offset from that cycle."""

    def __init__(self, env):
        self.env = env
        self.near = env.a
        self.far = env.b
        self.number = 0
        self.gap = None  # edges from the release of the far completion to the answer's header on an idle TX A
        self.phase = None  # cycle of a microsecond tick, modulo one microsecond
        self.mispredicted = []

    def start_read(self):
        self.number += 1
        self.requests = len(self.far.mem.requests)
        self.tx_mark = len(self.near.ctrl.tx_log)
        self.far.mem.plan(Answer(hold_after=0))
        return self.near.host.window_read(0, place_offset(PLACE, LEAVE_BASE + 0x1000 * (self.number % 64)), 256,
                                          requester_id=requester_of(self.number))

    async def calibrate(self):
        env = self.env
        what = "calibration of the answer to host A after a far release"
        await env.quiesce()
        handle = self.start_read()
        await env.wait_for(lambda: len(self.far.mem.requests) > self.requests, 2_000, f"{what}: piece held")
        await at_cycle(env, env.cycle + 20)
        released = env.cycle
        self.far.mem.release(self.far.mem.requests[self.requests])
        await wait_answers(env, [handle], 2_000, what)
        self.gap = header_cycle(self.near, handle.completions[0]) - released
        env.log.info("%s: first header taken %d edges after the release", what, self.gap)
        await env.quiesce()

    async def watch_ready(self, until):
        """Edge at which RX A's ready is first seen low, or None."""
        env = self.env
        ready = self.near.ctrl.rx_bus.tready
        edge = RisingEdge(env.dut.i_clk)
        while env.cycle < until:
            await edge
            await ReadOnly()
            if ready.value.binstr != "1":
                await Timer(1, "ps")
                return env.cycle
        await Timer(1, "ps")
        return None

    async def round(self, beats_taken, offset, blocked):
        env, near, far = self.env, self.near, self.far
        beat = "last" if beats_taken == STALL_BYTES // 64 else "middle"
        behind = "without posted credit" if blocked else "with credit"
        planned = f"egress stall of A, {beat} beat on the port, a write {behind} behind it, answer at {offset:+d}"
        await near.host.bar0_write(REG_STALL_TIMEOUT, [1])
        await env.quiesce()
        handle = self.start_read()
        await env.wait_for(lambda: len(far.mem.requests) > self.requests, 2_000, f"{planned}: piece held")
        request = far.mem.requests[self.requests]
        stopper = cocotb.start_soon(near.ctrl.hold_tx_after(beats_taken, f"{planned}: the held write"))
        base = 0x9_0000 + 0x2000 * (self.number % 32)
        far.host.window_write(0, place_offset(PLACE, base), bytes(env.rng.getrandbits(8) for _ in range(STALL_BYTES)))
        await stopper
        env.model.cont.pending = True
        if blocked:
            near.ctrl.set_credits(ph=0)

        # The waiting write is queued half a microsecond from a tick, so that the stall falls on the second tick
        # after it.
        send = env.cycle + 20
        if self.phase is not None:
            send += (self.phase + MID_INTERVAL - send) % CYCLES_PER_US
        await at_cycle(env, send)
        far.host.window_write(0, place_offset(PLACE, base + 0x1000), bytes(range(WAITING_BYTES)))
        if self.phase is None:
            predicted, release = None, send + 100
        else:
            predicted = send + (CYCLES_PER_US - MID_INTERVAL) + CYCLES_PER_US
            release = predicted + offset - self.gap
        await at_cycle(env, release)
        far.mem.release(request)
        stalled = await self.watch_ready(send + STALL_LIMIT)
        if stalled is None:
            env.model.cont.pending = False
            near.ctrl.sink.pause = False
            raise AssertionError(f"{planned}: RX A ready never fell within {STALL_LIMIT} cycles of the waiting write, "
                                 f"no stall event{env.first_errors()}")
        seen_beat, follow = env.held_port(near)
        env.stall_event(near, stalled, follow=follow)
        env.model.cont.pending = False
        env.model.cont.unannounced_reset()
        actual = release + self.gap - stalled
        what = f"egress stall of A, {seen_beat} beat on the port, a write {behind} behind it, answer at {actual:+d}"
        problems = []
        if seen_beat != beat:
            problems.append(f"testbench: {what}: a {beat} beat was planned")
        if self.phase is None:
            self.phase = stalled % CYCLES_PER_US
        elif stalled != predicted:
            self.mispredicted.append((stalled, predicted))

        await env.cycles(RELEASE_AFTER)
        if blocked:
            near.ctrl.set_credits(ph=DEFAULT_CREDITS["ph"])
        mark = len(near.ctrl.tx_log)
        near.ctrl.sink.pause = False
        await env.cycles(200)
        writes = [tlp.length * 4 for _, tlp in near.ctrl.tx_log[mark:]
                  if tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES]
        answers = tx_completions(near, handle.request, self.tx_mark)
        await reenumerate(env, near)
        await env.quiesce()
        # The held write finishes, and a TLP chosen behind a last beat follows it, which the waiting write is
        # unless it has no credit (Containment, Events). The scoreboard judges the answer against the same rule.
        want = [STALL_BYTES, WAITING_BYTES] if seen_beat == "last" and not blocked else [STALL_BYTES]
        if writes != want:
            problems.append(f"{what}: writes of {writes} bytes on TX A after the partner resumed, expected {want}")
        if answers and (seen_beat != "last" or not blocked):
            problems.append(f"{what}: the answer to host A left TX A although the waiting write or nothing may "
                            f"follow the held one")
        dropped = (await bar0(far, REG_CONT_DROPPED))[0]
        if dropped != 2 - len(want):
            problems.append(f"{what}: CONT_DROPPED {dropped}, expected {2 - len(want)} for the waiting write")
        env.model.cont.settle_dropped(dropped)
        env.scoreboard.settle_dropped()
        problems += round_errors(env, what)
        rearmed = await settle_and_rearm(env, (EVENT_STALL, "A"), what, problems)
        env.log.info("%s: RX A ready low at edge %d, answer completions on TX A at edges %s, CONT_DROPPED %d, "
                     "re-armed %s", what, stalled, [cycle - stalled for cycle, _ in answers], dropped, rearmed)
        return actual, bool(answers), problems


@cocotb.test()
@with_context
async def test_stall_as_answer_to_stalled_side_is_staged(dut):
    """Side A has STALL_TIMEOUT at 1 us and TX A holds the last or a middle beat of a 256-byte write from host B,
    with a 64-byte write waiting behind it, with or without posted credit. The answer to host A's read, released
    at the far completer, would be taken by an idle TX A from ten edges before to four after the edge at which the
    stall is acted on. The held write finishes. Behind a last beat the one TLP chosen may follow, the waiting write
    when it has credit and otherwise possibly the answer, with one threshold over the offsets. Every other TLP is
    dropped and the waiting write counted, the flush finishes, the bridge re-arms once both hosts arm, and traffic
    crosses both ways afterwards."""
    env = await start(dut, "stall_staged_answer_chalcedony", watchdog=3_000_000, tx_pause=0, rx_gaps=0)
    sweep = StallSweep(env)
    await sweep.calibrate()
    problems, placed, wanted = [], set(), set()
    _, _, found = await sweep.round(STALL_BYTES // 64, 0, True)
    problems += found
    for beats_taken, blocked, offsets in ((STALL_BYTES // 64, True, STALL_OFFSETS), (2, True, STALL_OFFSETS),
                                          (STALL_BYTES // 64, False, STALL_OFFSETS[::3])):
        sent = []
        for offset in offsets:
            wanted.add((beats_taken, blocked, offset))
            actual, answered, found = await sweep.round(beats_taken, offset, blocked)
            placed.add((beats_taken, blocked, actual))
            sent.append((actual, answered))
            problems += found
        kept = [offset for offset, answered in sent if answered]
        lost = [offset for offset, answered in sent if not answered]
        if kept and lost and max(kept) > min(lost):
            problems.append(f"answer behind a {beats_taken}-beat hold sent at offsets {kept} and dropped at {lost}, "
                            f"not one threshold")
        env.log.info("%d beats taken, waiting write %s credit: (offset, answer sent) %s", beats_taken,
                     "without" if blocked else "with", sent)
    if sweep.mispredicted:
        env.log.info("stall edges (seen, predicted) off the prediction: %s", sweep.mispredicted)
    missing = sorted(wanted - placed)
    if missing:
        problems.append(f"testbench: rounds {missing} never placed")
    await finish_sweep(env, problems, budget=False)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:12])


# SYNTHESIZED ANSWER AT INGRESS MEETING ITS OWN EVENT
INGRESS_OFFSETS = tuple(range(-18, 4))
INGRESS_EDGES = tuple(range(3, 9))  # A's input first sampled this many edges after the RX take of the read


@cocotb.test()
@with_context
async def test_requester_event_as_ingress_answer_leaves(dut):
    """Side B gets an FLR or a link down with its input first sampled at the edge after RX A takes a 256-byte read
    of host A, so the read is still in the receive pipeline and gets a Completer Abort at ingress. Side A then gets
    a hot reset, FLR or link down with its input first sampled at every edge from the one after B's to three after
    the edge at which that Completer Abort leaves TX A without the second event. With B's FLR sampled two and three
    edges after the read, A's hot reset follows at 3 to 8 edges after the read. The read is never forwarded, the
    Completer Abort leaves whole or not at all, the record keeps B's event, the flush finishes, the bridge re-arms
    once both hosts arm, and traffic crosses both ways afterwards."""
    await live_answer_sweep(dut, "ingress_answer_second_event_sodalite", 256, False, INGRESS_OFFSETS, ingress=True,
                            leads=[(lead, INGRESS_EDGES) for lead in (2, 3)])
