import cocotb
from cocotbext.pcie.core.tlp import TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.model import (
    EVENT_FLR, EVENT_HOT_RESET, EVENT_INITIATE_FLR, EVENT_LINK_DOWN, EVENT_STALL, MEMORY_WRITES, Model, Outcome,
)
from tb.scoreboard import CONDITION_EVENTS, CONDITION_LATENCY, EVENT_LATENCY, PIECE_READS, Scoreboard
from tb.tlp_stream import TnbTlp, beats_to_tlp
from test_cont import (
    Traffic, answer_kind, check_dropped, check_record, clear_record, place_offset, reenumerate, segment_base, start,
    wait_answers, with_context,
)

EVENT_NAMES = {EVENT_LINK_DOWN: "a link down", EVENT_HOT_RESET: "a hot reset", EVENT_FLR: "an FLR"}
PLACE = (1, 1)
BASE_OFFSET = 0x8_0000  # above the pages that Traffic reads and writes
READ_BYTES = 64
EXTRA_READS = 3  # reads queued behind the chosen ones, which must never leave
FILL_CYCLES = 40  # from the last read taken on RX to the event, for the egress to fill the slice
HOLD_AFTER = 24  # cycles tready stays low after the boundary
SPEC_BEHIND = 2  # TLPs not yet begun that may start after the boundary behind the one on a TX held low
LONG_BYTES = 256  # header and four payload beats
LONG_TAKEN = (2, 3)  # beats of the long write taken before tready falls, so a payload beat waits on the port
LONG_PAGE = 16
SETTLE_CYCLES = 400


# HELD TX ACROSS AN EVENT
class HeldRound:
    """Host X sends 64-byte reads toward side Y while Y's partner holds tready low, so the first piece sits on TX
    Y as a one-beat TLP with later pieces chosen behind it. With taken, host X first sends a 256-byte write and
    tready falls once that many of its beats are taken, so a payload beat of the write waits on the port with the
    pieces behind it. Side X then fails and TX Y is released after the boundary."""

    def __init__(self, env, held, code, reads, taken=None):
        self.env = env
        self.held = held
        self.failed = held.peer
        self.code = code
        self.reads = reads
        self.taken = taken
        self.long = taken is not None
        port = f"beat {taken} of a write" if self.long else "a one-beat piece"
        self.what = (f"TX {held.name} held with {port} on the port across {EVENT_NAMES[code]} of side "
                     f"{self.failed.name}, {reads} reads")
        self.handles = []
        self.addresses = []
        self.mark = 0
        self.boundary = None

    def address(self, number):
        return segment_base(self.held, *PLACE) + BASE_OFFSET + 0x1000 * number

    def number(self, tlp):
        """Read number of a piece on TX Y, "write" for the long write, or None for any other TLP."""
        kind = (tlp.fmt, tlp.type)
        if kind in MEMORY_WRITES and tlp.address == self.address(LONG_PAGE):
            return "write"
        if kind not in PIECE_READS:
            return None
        return self.addresses.index(tlp.address) if tlp.address in self.addresses else None

    async def hold(self):
        env = self.env
        ctrl = self.held.ctrl
        host = self.failed.host
        await env.quiesce()
        ctrl.tx_pause(0)
        self.mark = len(ctrl.tx_log)
        if self.long:
            stopper = cocotb.start_soon(self.held.ctrl.hold_tx_after(self.taken, f"{self.what}: the long write"))
            data = bytes(env.rng.getrandbits(8) for _ in range(LONG_BYTES))
            host.window_write(PLACE[0], place_offset(PLACE, BASE_OFFSET + 0x1000 * LONG_PAGE), data)
            await stopper
        else:
            ctrl.sink.pause = True
            await env.cycles(2)

        for number in range(self.reads):
            offset = place_offset(PLACE, BASE_OFFSET + 0x1000 * number)
            self.handles.append(host.window_read(PLACE[0], offset, READ_BYTES))
            self.addresses.append(self.address(number))
        await env.wait_for(lambda: all(getattr(h.request, "rx_end", None) is not None for h in self.handles), 2_000,
                           f"{self.what}: reads taken on RX {self.failed.name}")
        await env.cycles(FILL_CYCLES)

    def port_piece(self):
        """Read number of the one-beat piece waiting on TX Y, or "write" for the long write's middle beat."""
        beat, _ = self.env.held_port(self.held)
        if self.long:
            taken = len(self.held.ctrl.tx_beats)
            assert beat == "middle" and taken == self.taken, \
                f"{self.what}: TX {self.held.name} holds a {beat} beat after {taken} taken, expected the long write's"
            return "write"
        assert beat == "single", f"{self.what}: TX {self.held.name} holds a {beat} beat, expected a one-beat piece"
        bus = self.held.ctrl.tx_bus
        tlp, _, _ = beats_to_tlp([(bus.tdata.value.integer, bus.tkeep.value.integer)])
        number = None if tlp is None else self.number(tlp)
        assert number == 0, f"{self.what}: the port holds {tlp and tlp.summary()}, expected the first read's piece"
        return number

    async def fail_and_release(self):
        env = self.env
        self.port_piece()
        event = env.cycle + 1
        self.boundary = event + EVENT_LATENCY
        env.fail({self.failed: self.code})
        await env.cycles(EVENT_LATENCY + HOLD_AFTER)
        self.port_piece()
        self.held.ctrl.tx_pause(0.3)
        await env.cycles(SETTLE_CYCLES)

    def followers(self):
        """Problems with the TLPs on TX Y, and the numbers of ours that finished after the boundary, the TLP on
        the port first."""
        name = self.held.name
        log = [(cycle, tlp) for cycle, tlp in self.held.ctrl.tx_log[self.mark:] if tlp is not None]
        numbers = [self.number(tlp) for _, tlp in log]
        port = "write" if self.long else 0
        problems = []
        if not numbers or numbers[0] != port:
            problems.append(f"{self.what}: the TLP on the port did not finish first on TX {name} (seen {numbers})")

        # the long write's header was taken before tready fell, and nothing else may start while it is low
        early = [tlp.summary() for cycle, tlp in log if cycle <= self.boundary and self.number(tlp) != "write"]
        if early:
            problems.append(f"{self.what}: {early[0]} started on TX {name} while tready was held low")

        behind = [number for number in numbers[1:] if number is not None]
        first = 0 if self.long else 1
        if behind != list(range(first, first + len(behind))):
            problems.append(f"{self.what}: pieces of reads {behind} left behind the TLP on the port, out of order")
        if len(behind) > SPEC_BEHIND:
            problems.append(f"{self.what}: {len(behind)} pieces from before the event left behind the TLP on the "
                            f"port (reads {behind}), the specification allows {SPEC_BEHIND}")
        return problems, [number for number in numbers if number is not None]

    async def recover(self):
        env = self.env
        answered = [handle for handle in self.handles if handle.finished and not handle.aborted]
        assert not answered, f"{self.what}: {len(answered)} read(s) of the failed side answered"
        await check_record(self.held, self.code, self.failed.name, self.what)
        env.recover(self.failed)
        await reenumerate(env, self.failed)
        await check_dropped(env, self.held, self.what)
        await clear_record(env)
        await env.rearm()

    def late(self, since):
        """Pieces of this round's reads on TX Y after the TX log position since."""
        log = self.held.ctrl.tx_log[since:]
        return [tlp.summary() for _, tlp in log if tlp is not None and self.number(tlp) is not None]


async def rearm_traffic(env, writes=12, reads=4):
    """Traffic both ways after re-arm. The scoreboard is checked once at the end of the test, so that a
    round that breaks the rule does not hide the next one."""
    flows = [Traffic(env, side, writes, reads) for side in env.sides]
    for flow in flows:
        await flow.task
    handles = [handle for flow in flows for _, handle in flow.handles]
    await wait_answers(env, handles, 40_000, "reads after re-arm")
    kinds = {answer_kind(handle) for handle in handles}
    assert kinds <= {"data"}, f"reads after re-arm answered {kinds}"
    await env.quiesce(40_000)


async def held_round(env, held, code, reads, taken=None):
    """One round with the given number of reads; returns its problems."""
    round_ = HeldRound(env, held, code, reads, taken)
    await round_.hold()
    await round_.fail_and_release()
    problems, ours = round_.followers()
    env.log.info("%s: %s left after the boundary in cycle %d", round_.what, ours, round_.boundary)
    await round_.recover()
    mark = len(held.ctrl.tx_log)
    await rearm_traffic(env)
    late = round_.late(mark)
    if late:
        problems.append(f"{round_.what}: {late[0]} left after re-arm")
    return problems


async def held_rounds(dut, seed, code, reads):
    """Hold TX B across an event of side A, then TX A across one of side B."""
    env = await start(dut, seed, watchdog=400_000)
    problems = []
    for held in (env.b, env.a):
        problems += await held_round(env, held, code, reads)
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


@cocotb.test()
@with_context
async def test_held_tx_link_down_two_chosen_behind_one_beat(dut):
    """A one-beat piece on the held TX, two chosen behind it and three more queued when the other side's link
    drops: the piece on the port leaves first and at most two pieces from before the event leave behind it."""
    await held_rounds(dut, "held_link_down_tourmaline", EVENT_LINK_DOWN, 3 + EXTRA_READS)


@cocotb.test()
@with_context
async def test_held_tx_hot_reset_two_chosen_behind_one_beat(dut):
    """The same across a hot reset of the other side."""
    await held_rounds(dut, "held_hot_reset_chalcedony", EVENT_HOT_RESET, 3 + EXTRA_READS)


@cocotb.test()
@with_context
async def test_held_tx_flr_two_chosen_behind_one_beat(dut):
    """The same across an FLR of the other side, whose orphaned pieces are answered and dropped."""
    await held_rounds(dut, "held_flr_malachite", EVENT_FLR, 3 + EXTRA_READS)


@cocotb.test()
@with_context
async def test_held_tx_middle_beat_each_event(dut):
    """A 256-byte write with its second or its third payload beat on the held TX and six one-beat pieces queued
    behind it: the write finishes first and at most two pieces leave behind it, for a link down, a hot reset and
    an FLR of the other side, in both directions."""
    env = await start(dut, "held_middle_beat_obsidian", watchdog=1_600_000)
    problems = []
    for code in (EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR):
        for taken in LONG_TAKEN:
            for held in (env.b, env.a):
                problems += await held_round(env, held, code, 3 + EXTRA_READS, taken)
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


@cocotb.test()
@with_context
async def test_held_tx_one_chosen_behind_one_beat_each_event(dut):
    """Two reads only, so one piece waits on the port and one is chosen behind it: both leave after the boundary
    for a link down, a hot reset and an FLR of the other side, in both directions."""
    env = await start(dut, "held_one_chosen_jasper", watchdog=900_000)
    problems = []
    for code in (EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR):
        for held in (env.b, env.a):
            problems += await held_round(env, held, code, 2)
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


# SCOREBOARD RULE ON A SYNTHETIC SEQUENCE
class PlainMemory:
    def __init__(self):
        self.data = {}

    def write(self, tlp):
        pass


def synthetic_write(number):
    tlp = TnbTlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64
    tlp.requester_id = PcieId(0x2B, 0x11, 0)
    tlp.tag = 0
    tlp.set_addr_be_data(0x30_0000_0000 + 0x1000 * number, bytes([number + 1]) * 4)
    return tlp


def synthetic_run(code, failed, tx, held_until, begun=0, latest=None, follow=None, writes=4):
    """Writes toward TX tx from before an event of side failed, all taken after the boundary one per cycle, the
    first begun of them presented on the port by the boundary. tready is low up to edge held_until. Returns the
    scoreboard's error count after each write, and any error other than a late start."""
    board = Scoreboard(Model(), {"A": PlainMemory(), "B": PlainMemory()})
    source = Model.peer(tx)
    for number in range(writes):
        board.expect(source, Outcome(forwarded=[synthetic_write(number)]))
    event = 100
    for edge in range(90, event):
        board.note_port(tx, edge, edge <= held_until)
    board.contain({failed: code}, event, latest, None if follow is None else {tx: follow})
    latency = CONDITION_LATENCY if code in CONDITION_EVENTS else EVENT_LATENCY
    boundary = (event if latest is None else latest) + latency
    for edge in range(event, boundary + 1):
        board.note_port(tx, edge, edge <= held_until)

    counts = []
    for number in range(writes):
        edge = boundary + 1 + number
        board.note_port(tx, edge, False)
        tlp = synthetic_write(number)
        tlp.offered = boundary if number < begun else edge
        board.observe(tx, tlp, edge)
        counts.append(len(board.errors))
    unrelated = [error for error in board.errors if "not as a TLP that may follow" not in error]
    return counts, unrelated


@cocotb.test()
async def test_scoreboard_rejects_follower_beyond_allowance(dut):
    """Synthetic writes fed to the scoreboard: after its boundary the TLP presented on the port by then is
    finished, behind it a TX with tready held low may start two TLPs from before the event and one that takes
    every beat one, a failed side's TX cut by its link none and a stalled TX the number given, and every TLP
    beyond that is reported."""
    held = 10_000
    cases = [
        # what, code, failed side, TX, tready low until, begun, latest, stall allowance, errors after each
        ("live TX held, link down", EVENT_LINK_DOWN, "A", "B", held, 0, None, None, [0, 0, 1, 2]),
        ("live TX held with a TLP on the port, link down", EVENT_LINK_DOWN, "A", "B", held, 1, None, None,
         [0, 0, 0, 1]),
        ("live TX held one edge before the boundary with a TLP on the port, hot reset", EVENT_HOT_RESET, "A", "B",
         101, 1, None, None, [0, 0, 0, 1]),
        ("live TX held until two edges before the boundary with a TLP on the port", EVENT_LINK_DOWN, "A", "B",
         100, 1, None, None, [0, 0, 1, 2]),
        ("live TX taking every beat", EVENT_LINK_DOWN, "A", "B", 0, 0, None, None, [0, 1, 2, 3]),
        ("every write claiming the port at the boundary", EVENT_FLR, "A", "B", held, 4, None, None, [0, 0, 0, 1]),
        ("failed TX held with a TLP on the port, FLR", EVENT_FLR, "B", "B", held, 1, None, None, [0, 0, 0, 1]),
        ("failed TX cut by its link", EVENT_LINK_DOWN, "B", "B", held, 1, None, None, [1, 2, 3, 4]),
        ("failed TX cut by hot reset", EVENT_HOT_RESET, "A", "A", held, 1, None, None, [1, 2, 3, 4]),
        ("failed TX held with a TLP on the port, Initiate FLR one cycle after its completion", EVENT_INITIATE_FLR,
         "A", "A", held, 1, 104, None, [0, 0, 0, 1]),
        ("failed TX idle, Initiate FLR", EVENT_INITIATE_FLR, "A", "A", 0, 0, 104, None, [0, 1, 2, 3]),
        ("stalled TX with a one-beat TLP on the port", EVENT_STALL, "B", "B", held, 1, 104, 2, [0, 0, 1, 2]),
        ("stalled TX with a header beat on the port", EVENT_STALL, "B", "B", held, 1, 104, 1, [0, 1, 2, 3]),
        ("stalled TX with a last beat on the port", EVENT_STALL, "B", "B", held, 0, 104, 1, [0, 1, 2, 3]),
        ("stalled TX with a middle beat on the port", EVENT_STALL, "B", "B", held, 0, 104, 0, [1, 2, 3, 4]),
    ]
    problems = []
    for what, code, failed, tx, held_until, begun, latest, follow, want in cases:
        counts, unrelated = synthetic_run(code, failed, tx, held_until, begun, latest, follow)
        if counts != want:
            problems.append(f"{what}: errors after each write {counts}, expected {want}")
        if unrelated:
            problems.append(f"{what}: {unrelated[0]}")
    assert not problems, "; ".join(problems)
