from bisect import bisect_right

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus

from tb.controller import DEFAULT_CREDITS
from tb.env import INITIATED_RESET_CYCLES
from tb.host import RequestAborted
from tb.memory import Answer
from tb.model import (
    BAR0_ID_VALUE, CFG_DEVICE_CONTROL, CONT_HAS_HEADER, DEVCTL_INITIATE_FLR, EVENT_FLR, EVENT_HOT_RESET,
    EVENT_INITIATE_FLR, EVENT_LINK_DOWN, EVENT_STALL, MASK32, MEMORY_WRITES, REG_CNT_UNEXP_CPL, REG_CONT_CAUSE,
    REG_CONT_HDR0, REG_CONT_STATUS, REG_ID, REG_STALL_TIMEOUT, STATUS_ARMED, STATUS_CONTAINED, STATUS_FLUSHED,
)
from tb.msg_model import (
    EVENT_VECTOR_RESET, REG_DB_MASK, REG_DB_STATUS, REG_PEER_DB_SET, REG_PEER_SPAD, REG_SPAD, SPADS,
)
from tb.tlp_stream import header_dwords
from test_cont import (
    BOUND, PAGE, PLACES, after_rearm_traffic, answer_kind, bar0, check_dropped, check_record, clear_record,
    place_offset, program_segments, reenumerate, segment_base, start, with_context,
)
from test_cont_events import poll_contained
from test_cont_stall import wait_flushed
from test_msg import Vectors, msix_control, posted_write_tlp
from test_reads import random_bytes

CYCLES_PER_US = 575
STALL_US = 2
HELD_PLACE = (0, 2)
HELD_OFFSET = 0x9_0000  # above the pages that Traffic writes, so these writes are told apart on TX
HELD_BYTES = 256  # header and four payload beats, or two parts of three beats at Max_Payload_Size 128
READ_PLACE = (1, 1)
READ_OFFSET = 0xA_0000
LIVE_READS = 3
LIVE_READ_BYTES = 64  # one far completion, shorter than the reset Max_Payload_Size of the stalled side
PROBE_PLACE = (0, 3)
PROBE_OFFSET = 0xB_0000
PROBE_WRITES = 64
PROBE_SPACING = 0x400
PROBE_LIMIT = 3_000
INTERRUPT_LIMIT = 4_000
ANSWER_BYTES = 256  # one completion of five beats at Max_Payload_Size 256


def write_parts(tlp, max_payload):
    """Payloads of the TX parts of a forwarded write: the whole write, or its two parts at Max_Payload_Size 128."""
    data = bytes(tlp.data)
    if max_payload == 128 and len(data) > 128:
        return [data[:128], data[128:]]
    return [data]


class OldWrites:
    """Window writes from before an event, told apart on TX by their payloads, which are random."""

    def __init__(self):
        self.parts = set()

    def add(self, tlp, max_payload):
        self.parts.update(part for part in write_parts(tlp, max_payload) if len(part) >= 4)

    def late(self, side, since):
        """(cycle, TLP) of the writes from before the event seen on TX of side from log position since."""
        return [(cycle, tlp) for cycle, tlp in side.ctrl.tx_log[since:]
                if tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES and bytes(tlp.data) in self.parts]


async def request_outcome(task):
    """The completion a request task returned, or None when the scoreboard told it that none will come."""
    try:
        return await task
    except RequestAborted:
        return None


def completions_for(side, tlp, since=0):
    key = (int(tlp.requester_id), tlp.tag)
    return [(cycle, seen) for cycle, seen in side.ctrl.tx_log[since:]
            if seen is not None and seen.is_completion() and (int(seen.requester_id), seen.tag) == key]


async def watch_valid(env, side, stop, seen):
    """Edges at which TX of side presents a beat, until stop() holds."""
    edge = RisingEdge(env.dut.i_clk)
    bus = side.ctrl.tx_bus
    while not stop():
        await edge
        if bus.tvalid.value.binstr == "1":
            seen.append(env.cycle)


# DIRECTED EGRESS STALLS
class StallCase:
    """An egress stall of one side that a test builds by hand. The live host has reads whose pieces wait at the
    stalled side's far completer, so each is owed one synthesized answer while the stalled side's egress holds
    only what the test queues there."""

    def __init__(self, env, stalled, what):
        self.env = env
        self.stalled = stalled
        self.live = stalled.peer
        self.what = what
        self.view = None
        self.vector_mark = 0
        self.live_reads = []
        self.held_far = []
        self.mark = 0
        self.header_cycle = None
        self.earliest = self.latest = None
        self.beat = None
        self.follow = None
        self.probes = 0
        self.old = OldWrites()

    def offset(self, number):
        return place_offset(HELD_PLACE, HELD_OFFSET + 0x1000 * number)

    def translated(self, number):
        """Far address of held write number on the stalled TX."""
        return segment_base(self.live, *HELD_PLACE) + HELD_OFFSET + 0x1000 * number

    def live_write(self, number, data):
        tlp = self.live.host.window_write(HELD_PLACE[0], self.offset(number), data)
        self.old.add(tlp, self.stalled.state.max_payload)
        return tlp

    async def prepare(self):
        env = self.env
        await env.quiesce()
        self.view = Vectors(self.live)
        await self.view.program(EVENT_VECTOR_RESET)
        await msix_control(self.live)
        await self.stalled.host.bar0_write(REG_STALL_TIMEOUT, [STALL_US])
        self.stalled.ctrl.tx_pause(0)
        await env.quiesce()

        far = self.stalled.mem
        first = len(far.requests)
        far.answer = Answer(hold_after=0)
        for number in range(LIVE_READS):
            offset = place_offset(READ_PLACE, READ_OFFSET + 0x1000 * number)
            self.live_reads.append(self.live.host.window_read(READ_PLACE[0], offset, LIVE_READ_BYTES))
        await env.wait_for(lambda: len(far.requests) - first >= LIVE_READS, 2_000,
                           f"{self.what}: pieces of the live host's reads at the far completer")
        far.answer = Answer()
        self.held_far = far.requests[first:]
        await env.wait_for(lambda: self.live.ctrl.rx_idle() and self.stalled.ctrl.rx_idle(), 2_000,
                           f"{self.what}: both RX streams idle")
        await env.cycles(20)
        self.vector_mark = self.view.mark()
        self.mark = len(self.stalled.ctrl.tx_log)

    def hold(self, beats_taken, what):
        """Hold the stalled TX once beats_taken beats of the next TLP on it are taken; returns the stopper."""
        return cocotb.start_soon(self.stalled.ctrl.hold_tx_after(beats_taken, what))

    async def event_window(self, header_cycle, expected_beat=None, follow=None):
        """The stall event comes more than STALL_TIMEOUT and at most 1 us more after the last header taken by the
        stalled TX. The model takes it at the start of that window, and the live host's polls of CONT_STATUS show
        where it fell."""
        env = self.env
        name = self.stalled.name
        self.header_cycle = header_cycle
        self.earliest = header_cycle + STALL_US * CYCLES_PER_US
        self.latest = self.earliest + CYCLES_PER_US
        assert env.cycle < self.earliest - 100, \
            f"{self.what}: last header on TX {name} in cycle {header_cycle}, too late to place the event"
        seen = []
        poller = cocotb.start_soon(poll_contained(env, self.live, self.latest + 400, seen))
        await env.cycles(self.earliest - env.cycle)
        if follow is None:
            self.beat, follow = env.held_port(self.stalled)
            assert expected_beat in ("any", self.beat), \
                f"{self.what}: TX {name} holds a {self.beat} beat at the event window, expected a {expected_beat} beat"
        self.follow = follow
        env.stall_event(self.stalled, self.latest, follow=follow)
        env.model.cont.pending = True
        await env.cycles(self.latest - env.cycle + 1)
        if expected_beat is not None:
            beat, _ = env.held_port(self.stalled)
            assert beat == self.beat, \
                f"{self.what}: TX {name} held a {self.beat} beat at cycle {self.earliest} and a {beat} beat at {env.cycle}"
        env.model.now = env.cycle
        env.model.cont.pending = False
        env.model.cont.unannounced_reset()
        await poller
        early = [answered for _, answered, contained in seen if contained and answered < self.earliest]
        missed = [issued for issued, _, contained in seen if not contained and issued > self.latest]
        assert any(contained for _, _, contained in seen), f"{self.what}: no containment while TX {name} was stalled"
        assert not early, \
            f"{self.what}: stall event seen by cycle {early[0]}, before STALL_TIMEOUT ran from cycle {header_cycle}"
        assert not missed, f"{self.what}: no stall event yet for a read sent in cycle {missed[0]}, latest {self.latest}"

    async def check_event(self, flush_held):
        """Record, status, interrupt and answers once the event has come, with nothing handled at ingress yet."""
        env = self.env
        what = self.what
        cause = await check_record(self.live, EVENT_STALL, self.stalled.name, what)
        assert not cause & CONT_HAS_HEADER, f"{what}: CONT_CAUSE {cause:#x} holds a header, nothing was handled at ingress"
        header = await bar0(self.live, REG_CONT_HDR0, 2) + await bar0(self.live, REG_CONT_HDR0 + 8, 2)
        assert not any(header), f"{what}: CONT_HDR {[f'{value:#x}' for value in header]} with no header recorded"
        status = (await bar0(self.live, REG_CONT_STATUS))[0]
        assert status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x}, not contained"
        assert not status & (STATUS_ARMED["A"] | STATUS_ARMED["B"]), f"{what}: CONT_STATUS {status:#x}, a side armed"
        if flush_held:
            assert not status & STATUS_FLUSHED, \
                f"{what}: CONT_STATUS {status:#x}, flush finished with a TLP held on TX {self.stalled.name}"

        await env.wait_for(lambda: self.view.seen(self.vector_mark), INTERRUPT_LIMIT,
                           f"{what}: MSI-X of EVENT_VECTOR on TX {self.live.name}")
        await env.wait_for(lambda: all(handle.finished for handle in self.live_reads), 2 * BOUND,
                           f"{what}: answers to the live host's reads")
        kinds = [answer_kind(handle) for handle in self.live_reads]
        assert kinds == ["CA"] * len(kinds), f"{what}: live host's reads answered {kinds}, expected one CA each"
        late = [max(c.offered for c in handle.completions) for handle in self.live_reads]
        assert max(late) <= self.latest + BOUND, \
            f"{what}: live host's read answered in cycle {max(late)}, after {self.latest} + {BOUND}"

    async def live_host_not_held(self):
        """While the stalled TX stays stopped, the live host sends window writes toward the stalled side and a BAR0
        read behind them. They are dropped at ingress, so RX takes them all, the read is answered, and the first
        write is recorded in CONT_HDR."""
        env = self.env
        what = self.what
        host = self.live.host
        writes = []
        for number in range(PROBE_WRITES):
            size = 4 * env.rng.randint(1, self.live.state.max_payload // 4)
            tlp = host.window_write(PROBE_PLACE[0], place_offset(PROBE_PLACE, PROBE_OFFSET + PROBE_SPACING * number),
                                    random_bytes(env.rng, size))
            self.old.add(tlp, self.stalled.state.max_payload)
            writes.append(tlp)
        self.probes = PROBE_WRITES
        read = cocotb.start_soon(bar0(self.live, REG_ID))
        for _ in range(PROBE_LIMIT):
            if read.done():
                break
            await env.cycles(1)
        taken = sum(1 for tlp in writes if getattr(tlp, "rx_end", None) is not None)
        assert read.done(), \
            f"{what}: live host held, RX {self.live.name} took {taken} of {PROBE_WRITES} writes and not the BAR0 " \
            f"read behind them within {PROBE_LIMIT} cycles"
        assert read.result()[0] == BAR0_ID_VALUE, f"{what}: BAR0 ID read {read.result()[0]:#x} by the live host"

        cause = (await bar0(self.live, REG_CONT_CAUSE))[0]
        assert cause & CONT_HAS_HEADER, f"{what}: CONT_CAUSE {cause:#x} after writes dropped at ingress, no header"
        header = await bar0(self.live, REG_CONT_HDR0, 2) + await bar0(self.live, REG_CONT_HDR0 + 8, 2)
        want = (header_dwords(writes[0]) + [0])[:4]
        assert header == want, \
            f"{what}: CONT_HDR {[f'{value:#x}' for value in header]}, expected the first write dropped at ingress " \
            f"{[f'{value:#x}' for value in want]}"

    def resume(self):
        self.stalled.ctrl.sink.pause = False

    async def wait_flushed(self):
        """CONT_DROPPED read right after the flush has finished."""
        _, dropped = await wait_flushed(self.env, self.live, self.what)
        return dropped

    def writes_on_stalled_tx(self, count):
        """(number, part) of the held writes seen on the stalled TX since the mark, the second part of a split
        write as part 1."""
        found = []
        for _, tlp in self.stalled.ctrl.tx_log[self.mark:]:
            if tlp is None or (tlp.fmt, tlp.type) not in MEMORY_WRITES:
                continue
            for number in range(count):
                if tlp.address == self.translated(number):
                    found.append((number, 0))
                elif tlp.address == self.translated(number) + 128:
                    found.append((number, 1))
        return found

    async def recover(self, dropped):
        """The stalled side is enumerated again, CONT_DROPPED matches the count and the scoreboard, the held far
        completions are released and dropped without a count, and the bridge re-arms."""
        env = self.env
        what = self.what
        await reenumerate(env, self.stalled)
        await check_record(self.live, EVENT_STALL, self.stalled.name, f"{what}, after re-enumeration")
        seen = self.view.seen(self.vector_mark)
        assert seen == [EVENT_VECTOR_RESET], \
            f"{what}: MSI-X writes {seen} on TX {self.live.name}, expected one on vector {EVENT_VECTOR_RESET}"

        for request in self.held_far:
            self.stalled.mem.release(request)
        await env.wait_for(lambda: self.stalled.mem.idle() and self.stalled.ctrl.rx_idle(), 2_000,
                           f"{what}: held far completions taken on RX {self.stalled.name}")
        value = await check_dropped(env, self.live, what)
        assert value == dropped, f"{what}: CONT_DROPPED {value}, expected {dropped}"
        unexpected = (await bar0(self.stalled, REG_CNT_UNEXP_CPL))[0]
        assert unexpected == 0, \
            f"{what}: CNT_UNEXP_CPL {unexpected} on side {self.stalled.name} for completions of ended reads"
        self.stalled.ctrl.tx_pause(0.3)
        await clear_record(env)
        rearm_mark = {side.name: len(side.ctrl.tx_log) for side in env.sides}
        await env.rearm()
        return rearm_mark

    async def own_data_after_rearm(self, numbers, rearm_mark):
        """Writes after re-arm to the addresses of writes the event dropped carry their own data, and no write from
        before the event reaches either TX after re-arm."""
        env = self.env
        fresh = {}
        for number in numbers:
            data = random_bytes(env.rng, HELD_BYTES)
            self.live.host.window_write(HELD_PLACE[0], self.offset(number), data)
            fresh[number] = data
        await env.quiesce()
        memory = self.stalled.mem
        for number, data in fresh.items():
            seen = memory.read(self.translated(number), len(data))
            assert seen == data, f"{self.what}: far memory at write {number} after re-arm does not hold the new data"
        for side in env.sides:
            late = self.old.late(side, rearm_mark[side.name])
            assert not late, \
                f"{self.what}: write from before the event on TX {side.name} after re-arm: {late[0][1].summary()}"
        await after_rearm_traffic(env, writes=12, reads=4)


# (A) SECOND PART OF A SPLIT WRITE
async def set_max_payload(env, sizes):
    """Max_Payload_Size of each side, kept for the enumeration after a function reset too."""
    for side in env.sides:
        await env.device_control(side, mps=sizes[side.name])
        env.settings["mps"][side.name] = sizes[side.name]
    await env.quiesce()


async def split_round(env, stalled, beats_taken, behind, what):
    """The live host writes 256 bytes toward a side with Max_Payload_Size 128, and that side's TX is held once
    beats_taken beats of the first part are taken, with behind more 256-byte writes queued. Behind a middle beat
    the second part and the writes behind are dropped and counted, behind the last beat the second part has been
    chosen and is sent."""
    case = StallCase(env, stalled, what)
    await case.prepare()
    stopper = case.hold(beats_taken, "the first part of the split write")
    case.live_write(0, random_bytes(env.rng, HELD_BYTES))
    for number in range(1, behind + 1):
        case.live_write(number, random_bytes(env.rng, HELD_BYTES))
    await stopper
    await env.cycles(1)
    header = stalled.ctrl.tx_start
    await env.wait_for(lambda: case.live.ctrl.rx_idle(), 1_000, f"{what}: writes taken on RX {case.live.name}")
    last = beats_taken == 2
    await case.event_window(header, expected_beat="last" if last else "middle")
    await case.check_event(flush_held=True)
    await case.live_host_not_held()
    assert not case.writes_on_stalled_tx(behind + 1), f"{what}: a write completed on TX {stalled.name} while held"

    case.resume()
    sent = [(0, 0), (0, 1)] if last else [(0, 0)]
    await env.wait_for(lambda: len(case.writes_on_stalled_tx(behind + 1)) >= len(sent), 2_000,
                       f"{what}: the held part completed on TX {stalled.name}")
    dropped = await case.wait_flushed()
    seen = case.writes_on_stalled_tx(behind + 1)
    assert seen == sent, f"{what}: parts {seen} completed on TX {stalled.name}, expected {sent}"
    expected = (0 if last else 1) + behind + case.probes
    assert dropped == expected, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {expected}"
    rearm_mark = await case.recover(expected)
    await case.own_data_after_rearm(range(behind + 1), rearm_mark)


@cocotb.test()
@with_context
async def test_stall_split_second_part_waits(dut):
    """The stalled side has Max_Payload_Size 128 and the writing side 256. The only TLP that waits at the stalled
    egress is the second part of a write whose first part is held on the port: behind its middle beat the event
    comes in its window and the second part is dropped and counted once, behind its last beat the second part is
    sent. A third round adds a split write behind the last beat, dropped whole, and a fourth swaps the sizes and
    holds TX A on a middle beat with a split write behind."""
    env = await start(dut, "hunt_split_part_wren", watchdog=300_000, mps=(256, 128))
    await split_round(env, env.b, 1, 0, "TX B held on the middle beat of a split write's first part")
    await split_round(env, env.b, 2, 0, "TX B held on the last beat of a split write's first part")
    await split_round(env, env.b, 2, 1, "TX B held on the last beat of a split write's first part, one behind")
    await set_max_payload(env, {"A": 128, "B": 256})
    await split_round(env, env.a, 1, 1, "TX A held on the middle beat of a split write's first part, one behind")
    env.check()


# (B) FORWARDED COMPLETION BEHIND A HELD TLP
async def forwarded_round(env, stalled, beats_taken, what):
    """The stalled host reads 256 bytes through a window, and its far completer holds the piece until TX of the
    stalled side is held inside a 256-byte write of the live host. The answer then waits at the stalled egress
    as its only TLP. Behind a middle beat it is dropped with the read, behind the last beat it has been chosen and
    is sent whole."""
    case = StallCase(env, stalled, what)
    await case.prepare()
    completer = case.live.mem
    first = len(completer.requests)
    completer.answer = Answer(hold_after=0)
    read = stalled.host.window_read(0, place_offset((0, 2), 0xC_0000), ANSWER_BYTES)
    await env.wait_for(lambda: len(completer.requests) > first, 2_000, f"{what}: the stalled host's piece")
    completer.answer = Answer()
    request = completer.requests[first]
    await env.cycles(20)

    stopper = case.hold(beats_taken, "the held write")
    case.live_write(0, random_bytes(env.rng, HELD_BYTES))
    await stopper
    await env.cycles(1)
    header = stalled.ctrl.tx_start
    completer.release(request)
    await env.wait_for(lambda: request.finished is not None and case.live.ctrl.rx_idle(), 1_000,
                       f"{what}: the far completion taken on RX {case.live.name}")
    await env.cycles(40)
    last = beats_taken == 4
    await case.event_window(header, expected_beat="last" if last else "middle")
    await case.check_event(flush_held=True)
    await case.live_host_not_held()
    assert not completions_for(stalled, read.request, case.mark), f"{what}: answer on TX {stalled.name} while held"

    case.resume()
    await env.wait_for(lambda: case.writes_on_stalled_tx(1), 2_000, f"{what}: the held write completed")
    dropped = await case.wait_flushed()
    answers = completions_for(stalled, read.request, case.mark)
    if last:
        assert len(answers) == 1 and answers[0][1].status == CplStatus.SC and len(answers[0][1].data) == ANSWER_BYTES, \
            f"{what}: {[tlp.summary() for _, tlp in answers]} on TX {stalled.name}, expected the chosen answer whole"
    else:
        assert not answers, f"{what}: {answers[0][1].summary()} on TX {stalled.name} after the event"
    assert dropped == case.probes, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {case.probes}"
    rearm_mark = await case.recover(case.probes)
    await case.own_data_after_rearm([0], rearm_mark)


@cocotb.test()
@with_context
async def test_stall_forwarded_completion_waits(dut):
    """The only TLP waiting at the stalled egress is the answer to the stalled host's own read, built from its far
    completion behind a write held on the port: TX B held on a middle beat and on the last beat, then TX A on a
    middle beat."""
    env = await start(dut, "hunt_forwarded_heron", watchdog=300_000)
    await forwarded_round(env, env.b, 2, "TX B held on a middle beat with a forwarded completion behind")
    await forwarded_round(env, env.b, 4, "TX B held on the last beat with a forwarded completion behind")
    await forwarded_round(env, env.a, 1, "TX A held after the header with a forwarded completion behind")
    env.check()


# (C) COMPLETION WITHOUT COMPLETION CREDIT
async def credit_round(env, stalled, kind, what):
    """Completion credit of the stalled TX is zero and does not return. A completion toward the stalled host waits
    for it, a BAR0 read's or the answer to a window read, and then a write of the live host is taken by the
    stalled TX, the last header before the event. The port stays empty, so nothing is chosen, and the waiting
    completion never leaves, even once credit is given back after the event."""
    case = StallCase(env, stalled, what)
    await case.prepare()
    ctrl = stalled.ctrl
    ctrl.set_credits(infinite=False, cplh=0, cpld=0)
    await env.cycles(4)
    if kind == "local":
        tlp = stalled.host.memory_tlp(False, stalled.host.bars[0] + REG_SPAD)
        tlp.tag = stalled.host.allocate_tag()
        tlp.address = stalled.host.bars[0] + REG_SPAD
        tlp.length = 1
        tlp.first_be, tlp.last_be = 0xF, 0
        request = cocotb.start_soon(request_outcome(stalled.host.request(tlp)))
        await env.wait_for(lambda: getattr(tlp, "rx_end", None) is not None, 1_000, f"{what}: BAR0 read taken")
    else:
        read = stalled.host.window_read(0, place_offset((0, 2), 0xC_0000), ANSWER_BYTES)
        tlp = read.request
        completer = case.live.mem
        await env.wait_for(lambda: completer.requests and completer.requests[-1].tlp.address
                           == segment_base(stalled, 0, 2) + 0xC_0000 and completer.idle()
                           and case.live.ctrl.rx_idle(), 2_000, f"{what}: far completion taken")
    await env.cycles(40)

    count = len(ctrl.tx_log)
    case.live_write(0, random_bytes(env.rng, 64))
    await env.wait_for(lambda: len(ctrl.tx_log) > count, 1_000, f"{what}: the live host's write on TX {stalled.name}")
    header = ctrl.tx_log[-1][0]
    valid = []
    restored = []
    watcher = cocotb.start_soon(watch_valid(env, stalled, lambda: bool(restored), valid))
    await env.cycles(4)
    await case.event_window(header, follow=0)
    assert not valid, f"{what}: TX {stalled.name} presented a beat in cycle {valid[0]} with no completion credit"
    await case.check_event(flush_held=False)
    await case.live_host_not_held()

    ctrl.set_credits(infinite=["cplh", "cpld"], cplh=DEFAULT_CREDITS["cplh"], cpld=DEFAULT_CREDITS["cpld"])
    restored.append(env.cycle)
    await watcher
    await env.cycles(300)
    answers = completions_for(stalled, tlp, case.mark)
    assert not answers, f"{what}: {answers[0][1].summary()} left TX {stalled.name} once credit returned"
    if kind == "local":
        assert request.done() and request.result() is None, f"{what}: the stalled host's BAR0 read answered"
    dropped = await case.wait_flushed()
    assert dropped == case.probes, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {case.probes}"
    rearm_mark = await case.recover(case.probes)
    await case.own_data_after_rearm([0], rearm_mark)


@cocotb.test()
@with_context
async def test_stall_completion_without_credit(dut):
    """A completion toward the stalled host waits for completion credit that the partner never returns: a BAR0
    read's completion on TX B, then a window read's answer on TX B, then a BAR0 read's completion on TX A."""
    env = await start(dut, "hunt_credit_plover", watchdog=300_000)
    await credit_round(env, env.b, "local", "BAR0 completion on TX B without completion credit")
    await credit_round(env, env.b, "forwarded", "forwarded answer on TX B without completion credit")
    await credit_round(env, env.a, "local", "BAR0 completion on TX A without completion credit")
    env.check()


# (D) PEER WRITE BEHIND A HELD WINDOW WRITE
async def peer_round(env, stalled, kind, beats_taken, what):
    """A 256-byte window write of the live host is held on the stalled TX, with a PEER_SPADn or PEER_DB_SET write
    and three window writes behind it. The peer write waits for the held write's last beat, and the event drops
    the window writes behind it. Behind the last beat the first of them may have been chosen and is then sent.
    The peer write is not counted, and it leaves the stalled side's registers as its function reset left them."""
    case = StallCase(env, stalled, what)
    await case.prepare()
    stopper = case.hold(beats_taken, "the held write")
    case.live_write(0, random_bytes(env.rng, HELD_BYTES))
    await stopper
    await env.cycles(1)
    header = stalled.ctrl.tx_start
    if kind == "spad":
        number = env.rng.randrange(SPADS)
        register = REG_SPAD + 4 * number
        peer = posted_write_tlp(case.live, REG_PEER_SPAD + 4 * number, [env.rng.getrandbits(32) | 1])
    else:
        register = REG_DB_STATUS
        peer = posted_write_tlp(case.live, REG_PEER_DB_SET, [env.rng.getrandbits(32) | 1])
    case.live.host.send(peer)
    behind = 3
    for number in range(1, behind + 1):
        case.live_write(number, random_bytes(env.rng, 4 * env.rng.randint(1, 64)))
    await env.wait_for(lambda: case.live.ctrl.rx_idle(), 1_000, f"{what}: writes taken on RX {case.live.name}")
    last = beats_taken == 4
    await case.event_window(header, expected_beat="last" if last else "middle")
    await case.check_event(flush_held=True)
    await case.live_host_not_held()

    case.resume()
    await env.wait_for(lambda: case.writes_on_stalled_tx(behind + 1), 2_000, f"{what}: the held write completed")
    dropped = await case.wait_flushed()
    seen = [number for number, _ in case.writes_on_stalled_tx(behind + 1)]
    allowed = ([0], [0, 1]) if last else ([0],)
    assert seen in allowed, f"{what}: writes {seen} completed on TX {stalled.name}, expected one of {allowed}"
    expected = behind + 1 - len(seen) + case.probes
    assert dropped == expected, \
        f"{what}: CONT_DROPPED {dropped} once the flush finished with writes {seen} sent, expected {expected}"
    rearm_mark = await case.recover(expected)
    value = (await bar0(stalled, register))[0]
    assert value == 0, f"{what}: side {stalled.name} register {register:#x} reads {value:#x} after its function reset"
    env.log.info("%s: writes %s of the stall sent", what, seen)
    await case.own_data_after_rearm(range(behind + 1), rearm_mark)


@cocotb.test()
@with_context
async def test_stall_peer_write_behind_held_write(dut):
    """A peer write behind a held window write, with window writes behind it: PEER_SPADn behind a middle beat on
    TX B, PEER_DB_SET behind the last beat on TX B, and PEER_DB_SET behind the header on TX A."""
    env = await start(dut, "hunt_peer_stint", watchdog=300_000)
    await peer_round(env, env.b, "spad", 2, "PEER_SPADn behind a middle beat on TX B")
    await peer_round(env, env.b, "doorbell", 4, "PEER_DB_SET behind the last beat on TX B")
    await peer_round(env, env.a, "doorbell", 1, "PEER_DB_SET behind the header on TX A")
    env.check()


# (E) WRITE PRESENTED ON THE PORT AND NOT TAKEN
async def presented_round(env, stalled, size, behind, what):
    """The stalled TX holds tready low with nothing on its port, and the live host then sends a write toward the
    stalled side, whose header is presented and not taken, with more writes behind it. The presented write has
    begun and is sent when the partner resumes, and the writes behind it are dropped and counted."""
    case = StallCase(env, stalled, what)
    await case.prepare()
    header = stalled.ctrl.tx_start
    stalled.ctrl.sink.pause = True
    await env.cycles(2)
    case.live_write(0, random_bytes(env.rng, size))
    for number in range(1, behind + 1):
        case.live_write(number, random_bytes(env.rng, 4 * env.rng.randint(1, 64)))
    await env.wait_for(lambda: case.live.ctrl.rx_idle(), 1_000, f"{what}: writes taken on RX {case.live.name}")
    await case.event_window(header, expected_beat="header")
    await case.check_event(flush_held=True)
    await case.live_host_not_held()

    case.resume()
    await env.wait_for(lambda: case.writes_on_stalled_tx(behind + 1), 2_000, f"{what}: the presented write completed")
    dropped = await case.wait_flushed()
    seen = [number for number, _ in case.writes_on_stalled_tx(behind + 1)]
    assert seen == [0], f"{what}: writes {seen} completed on TX {stalled.name}, expected only the presented one"
    expected = behind + 1 - len(seen) + case.probes
    assert dropped == expected, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {expected}"
    rearm_mark = await case.recover(expected)
    await case.own_data_after_rearm(range(behind + 1), rearm_mark)


@cocotb.test()
@with_context
async def test_stall_write_presented_on_port(dut):
    """The TLP on the stalled port is a 64-DW write whose header is presented and not taken, on TX A and then on TX
    B, each with four writes of 1 to 64 DW behind it."""
    env = await start(dut, "hunt_presented_shrike", watchdog=300_000)
    await presented_round(env, env.a, HELD_BYTES, 4, "64-DW write presented on TX A")
    await presented_round(env, env.b, HELD_BYTES, 4, "64-DW write presented on TX B")
    env.check()


# RANDOM CONTAINMENT HUNT
HUNT_KINDS = ("link down", "hot reset", "FLR", "Initiate FLR", "egress stall")
HUNT_CODES = {"link down": EVENT_LINK_DOWN, "hot reset": EVENT_HOT_RESET, "FLR": EVENT_FLR,
              "Initiate FLR": EVENT_INITIATE_FLR, "egress stall": EVENT_STALL}
HUNT_EVENTS = 3  # events per seed
GUARD_US = 4  # STALL_TIMEOUT of both sides outside a planned stall, longer than any hold of the hunt
HUNT_TIMEOUT_US = 20  # CPL_TIMEOUT of both sides, so tags held by an event come back within the run
LONGEST_HOLD = 500  # cycles of a credit or tready hold, below GUARD_US
DOORBELLS = 4  # doorbells 0 to 3 unmasked, with their vectors programmed
OPEN_READS = 6  # reads of one host outstanding at once
READ_SIZES = (4, 60, 64, 256, 512, 1024, 4096)
HUNT_PAGES = 64
DRAIN_MARGIN = 64  # cycles between the drained RX streams and the start of a stall window
PEER_HEAD_MARGIN = 2  # writes still to start before a queued peer write reaches the head
PEER_HEAD_LIMIT = 200
BLOCKED_CYCLES = 32  # cycles of the live RX held inside a TLP that show a full P queue toward the held TX
HUNT_ANSWER_LIMIT = 6_000
HUNT_FLUSH_LIMIT = 3_000


class HuntFlow:
    """Paced random traffic from one host: window writes of 1 to 64 DW within its own Max_Payload_Size, reads,
    peer scratchpad and doorbell writes and BAR0 reads. It stops when told or when its side fails.

    Doorbells are cleared only between rounds. The reference model applies a local DB_STATUS clear when the write
    takes its place on RX and a peer doorbell when the writes ahead of it start on TX, so when the two meet within
    a few cycles it fixes one order where the specification leaves the order free."""

    def __init__(self, hunt, side):
        self.hunt = hunt
        self.env = hunt.env
        self.side = side
        self.reads = []
        self.registers = []
        self.stop = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        rng = env.rng
        while not self.stop and not env.failed[self.side.name]:
            kind = rng.choices(("write", "read", "peer", "register"), weights=(55, 25, 12, 8))[0]
            open_reads = sum(1 for _, handle in self.reads if not handle.finished)
            if kind == "read" and open_reads >= OPEN_READS:
                kind = "write"
            getattr(self, kind)()
            await env.cycles(rng.randint(2, 18))

    async def done(self):
        self.stop = True
        await self.task

    def place(self, size):
        rng = self.env.rng
        place = rng.choice(PLACES)
        offset = rng.randrange(HUNT_PAGES) * PAGE + rng.randrange(PAGE - size + 1)
        return place, offset

    def write(self):
        rng = self.env.rng
        largest = self.side.state.max_payload
        size = rng.randint(1, largest)
        place, offset = self.place(size)
        if (offset % 4 + size + 3) // 4 * 4 > largest:
            offset -= offset % 4
        tlp = self.side.host.window_write(place[0], place_offset(place, offset),
                                          random_bytes(rng, size), ro=rng.random() < 0.2)
        self.hunt.sent_write(tlp, self.side.peer.state.max_payload)

    def read(self):
        rng = self.env.rng
        size = rng.choice(READ_SIZES)
        place, offset = self.place(size)
        offset -= offset % 4
        handle = self.side.host.window_read(place[0], place_offset(place, offset), size, ro=rng.random() < 0.3)
        self.reads.append((self.env.cycle, handle))

    def peer(self):
        rng = self.env.rng
        if rng.random() < 0.3:
            bits = rng.getrandbits(DOORBELLS) or 1
            tlp = posted_write_tlp(self.side, REG_PEER_DB_SET, [bits])
        else:
            number = rng.randrange(SPADS - 1)
            values = [rng.getrandbits(32) for _ in range(rng.randint(1, 2))]
            tlp = posted_write_tlp(self.side, REG_PEER_SPAD + 4 * number, values)
        self.side.host.send(tlp)

    def register(self):
        """A BAR0 read of a register that no event of the other side changes. The model decides a read when it
        takes its place on RX, and one that waits there behind a full P queue is served after the event."""
        rng = self.env.rng
        offset = rng.choice((REG_SPAD + 4 * rng.randrange(SPADS), REG_DB_STATUS, REG_ID))
        self.registers.append(cocotb.start_soon(request_outcome(self.side.host.bar0_read(offset))))


class Hunt:
    """Rounds of random traffic both ways under random backpressure, credit holds and tready held inside a TLP,
    each ended by one containment event at a random cycle, then recovery, the arm handshake and traffic again.
    The scoreboard checks every TLP against the reference model, and the hunt adds the containment bound, the
    drop count, the flush and re-arm, and that no write from before an event reaches a TX after re-arm."""

    def __init__(self, env, first_kind):
        self.env = env
        self.rng = env.rng
        self.first_kind = first_kind
        self.tx_pause = env.rng.choice((0.1, 0.2, 0.3, 0.4))
        self.rx_gaps = env.rng.choice((0.0, 0.1, 0.2, 0.3))
        self.all_ones = {name: env.rng.random() < 0.4 for name in "AB"}
        self.flows = {}
        self.parts = {}  # payload of a TX part of a write -> cycle its write was sent
        self.rearms = []  # (cycle, {side: TX log position}) of every re-arm
        self.holding = set()  # sides whose credits or tready a perturbation holds now
        self.calm = False
        self.released = 0  # cycle the last perturbation ended
        self.round_flows = {"A": [], "B": []}
        self.ready = ReadyCycles(env)
        self.summary = []

    def sent_write(self, tlp, max_payload):
        for part in write_parts(tlp, max_payload):
            self.parts.setdefault(part, self.env.cycle)

    # SETUP OF A SIDE
    async def program_side(self, side):
        """MSI-X with EVENT_VECTOR and the doorbell vectors, the guard STALL_TIMEOUT, CPL_TIMEOUT and ALL_ONES."""
        view = Vectors(side)
        await view.program(EVENT_VECTOR_RESET)
        for vector in range(DOORBELLS):
            await view.program(vector)
        await side.host.bar0_write(REG_DB_MASK, [MASK32 & ~((1 << DOORBELLS) - 1)])
        await msix_control(side)
        await side.host.bar0_write(REG_STALL_TIMEOUT, [GUARD_US])
        await self.env.set_read_timeout(side, HUNT_TIMEOUT_US, all_ones=self.all_ones[side.name])

    async def setup(self):
        env = self.env
        env.backpressure(tx_pause=self.tx_pause, rx_gaps=self.rx_gaps)
        for side in env.sides:
            await self.program_side(side)
        await env.quiesce()
        env.log.info("hunt: TX backpressure %.1f, RX gaps %.1f, ALL_ONES %s, Max_Payload_Size %s", self.tx_pause,
                     self.rx_gaps, self.all_ones, env.settings["mps"])

    # PERTURBATIONS
    async def perturb(self):
        """Credit holds and tready held inside a TLP on a random side, each up to LONGEST_HOLD cycles, until calm."""
        env = self.env
        rng = self.rng
        while not self.calm:
            await env.cycles(rng.randint(60, 400))
            if self.calm:
                break
            side = rng.choice(env.sides)
            if env.failed[side.name]:
                continue
            until = env.cycle + rng.randint(40, LONGEST_HOLD)
            self.holding.add(side.name)
            if rng.random() < 0.5:
                side.ctrl.hold_credits()
                while env.cycle < until and not self.calm:
                    await env.cycles(1)
                side.ctrl.release_credits()
            else:
                for _ in range(200):
                    if side.ctrl.tx_beats or self.calm:
                        break
                    await env.cycles(1)
                side.ctrl.tx_pause(0)
                side.ctrl.sink.pause = True
                while env.cycle < until and not self.calm:
                    await env.cycles(1)
                side.ctrl.tx_pause(self.tx_pause)
            self.holding.discard(side.name)
            self.released = env.cycle

    async def hold_stalled(self, side):
        """Hold tready of side once a random number of beats of the next TLP are taken, the whole TLP at most;
        returns the beats taken."""
        env = self.env
        bus = side.ctrl.tx_bus
        edge = RisingEdge(env.dut.i_clk)
        synced = False
        target = None
        taken = 0
        for _ in range(8_000):
            await edge
            if bus.tvalid.value.binstr != "1" or bus.tready.value.binstr != "1":
                if not synced and bus.tvalid.value.binstr != "1" and not side.ctrl.tx_beats:
                    synced = True
                continue
            last = bus.tlast.value.binstr == "1"
            if not synced:
                synced = last
                continue
            if target is None:
                dword = bus.tdata.value.integer & MASK32
                length = dword & 0x3FF or 1024
                beats = 1 + (length + 15) // 16 if dword >> 30 & 1 else 1
                target = self.rng.randint(1, beats)
            taken += 1
            if taken == target:
                side.ctrl.tx_pause(0)
                side.ctrl.sink.pause = True
                bus.tready.value = 0
                return taken
            if last:
                target, taken = None, 0
        raise AssertionError(f"hunt: TX {side.name} took no TLP to hold in 8,000 cycles")

    # ROUNDS
    def start_flows(self, sides):
        for side in sides:
            flow = HuntFlow(self, side)
            self.flows[side.name] = flow
            self.round_flows[side.name].append(flow)

    async def stop_flows(self, names="AB"):
        for name in names:
            flow = self.flows.get(name)
            if flow is not None:
                await flow.done()

    def reads(self, name):
        return [handle for flow in self.round_flows[name] for _, handle in flow.reads]

    async def run(self, rounds=HUNT_EVENTS):
        env = self.env
        await self.setup()
        for number in range(rounds):
            kind = HUNT_KINDS[(self.first_kind + number) % len(HUNT_KINDS)]
            failed = self.rng.choice(env.sides)
            what = f"hunt round {number + 1}, {kind} of side {failed.name}"
            await self.round(kind, failed, what)
            self.summary.append(what)
        await self.final_traffic()

    async def round(self, kind, failed, what):
        env = self.env
        rng = self.rng
        live = failed.peer
        if kind == "egress stall":
            await failed.host.bar0_write(REG_STALL_TIMEOUT, [STALL_US])
        self.calm = False
        self.round_flows = {"A": [], "B": []}
        perturber = cocotb.start_soon(self.perturb())
        self.start_flows(env.sides)
        await env.cycles(rng.randint(300, 2_500))

        if kind == "egress stall":
            event, bound_start = await self.stall(failed, perturber, what)
        else:
            event, bound_start = await self.input_event(kind, failed, perturber, what)

        # traffic of the live host while contained, handled at ingress
        await self.stop_flows()
        self.start_flows([live])
        await env.cycles(rng.randint(200, 1_200))
        await self.stop_flows(live.name)
        await self.check_answers(live, failed, event, bound_start, what)
        await self.recover(kind, failed, what)

    async def input_event(self, kind, failed, perturber, what):
        """A link down, hot reset or FLR driven at this cycle, or an Initiate FLR written now by the failed host;
        returns the event cycle and the cycle from which the bound runs."""
        env = self.env
        rng = self.rng
        code = HUNT_CODES[kind]
        if code in (EVENT_FLR, EVENT_INITIATE_FLR):
            # far completions are held around a function reset that keeps the link, whose receive pipeline
            # discards what the model cannot place (see Known issues of the README)
            failed.mem.pause()
            await env.cycles(60)
        if code == EVENT_INITIATE_FLR:
            # in some rounds the failed host keeps sending, so requests queue behind the write
            if rng.random() < 0.5:
                await self.stop_flows(failed.name)
            control = failed.state.device_control | DEVCTL_INITIATE_FLR
            count = len(env.scoreboard.events)
            completion = await failed.host.cfg_write(CFG_DEVICE_CONTROL, control)
            assert completion.status == CplStatus.SC, f"{what}: Initiate FLR write completed with {completion.status}"
            await env.wait_for(lambda: len(env.scoreboard.events) > count, 10, f"{what}: the event of the write")
            event = env.scoreboard.events[-1][0]
        else:
            await self.avoid_peer_write_at_head(what)
            event = env.cycle + 1
            env.fail({failed: code})
        active = failed.peer.name in self.holding
        self.calm = True
        await perturber
        bound_start = max(event, self.released) if active else event
        if code == EVENT_INITIATE_FLR:
            await env.cycles(INITIATED_RESET_CYCLES + 8)
        else:
            await env.cycles(rng.randint(40, 300))
        return event, bound_start

    async def avoid_peer_write_at_head(self, what):
        """Hold the event back while a peer write may reach the head of its queue in the two cycles before the
        bridge acts on it. The model takes the event in the cycle its input changes, so it would drop such a peer
        write where the bridge keeps it (see Known issues of the README)."""
        env = self.env

        def near():
            return any(op.after_writes - env.scoreboard.started(name) <= PEER_HEAD_MARGIN
                       for name in "AB" for op in env.model.msg.queued[name])

        for _ in range(PEER_HEAD_LIMIT):
            if not near():
                return
            await env.cycles(1)
        env.log.info("%s: a peer write stays near the head of its queue, event placed anyway", what)

    async def stall(self, failed, perturber, what):
        """Hold TX of the failed side at a random beat, queue writes of the live host behind it, and keep both hosts
        quiet over the stall window; returns the latest event cycle, from which the bound runs."""
        env = self.env
        rng = self.rng
        live = failed.peer
        self.calm = True
        await perturber
        taken = await self.hold_stalled(failed)
        # a read of the containment block that waits on a blocked RX may be served after the event
        env.model.cont.pending = True
        await env.cycles(1)
        header = failed.ctrl.tx_start
        for _ in range(rng.randint(2, 5)):
            size = rng.randint(4, live.state.max_payload) // 4 * 4
            place = rng.choice(PLACES)
            offset = rng.randrange(HUNT_PAGES) * PAGE + rng.randrange(PAGE - size + 1) // 4 * 4
            tlp = live.host.window_write(place[0], place_offset(place, offset), random_bytes(env.rng, size))
            self.sent_write(tlp, failed.state.max_payload)
        await self.stop_flows()
        earliest = header + STALL_US * CYCLES_PER_US

        # The live host's RX may be blocked by a full P queue toward the held TX, and then takes nothing until the
        # event drops that queue, so the model's decisions stay in step with the bridge's.
        rx = live.ctrl
        blocked = 0

        def busy():
            found = []
            if not failed.ctrl.rx_idle():
                found.append(f"RX {failed.name} with {len(failed.ctrl.rx_waiting)} TLPs queued and "
                             f"{len(failed.ctrl.pending_np)} waiting for a grant")
            if not failed.mem.idle():
                found.append(f"far completer {failed.name} with {failed.mem.outstanding} requests")
            if env.model.msg.queued[live.name]:
                found.append(f"{len(env.model.msg.queued[live.name])} peer writes toward {live.name} queued")
            if blocked < BLOCKED_CYCLES:
                if rx.rx_waiting or not rx.source.empty() or rx.source.active:
                    found.append(f"RX {live.name} with {len(rx.rx_waiting)} TLPs queued")
                if not live.mem.idle():
                    found.append(f"far completer {live.name} with {live.mem.outstanding} requests")
            return found

        limit = max(1, earliest - DRAIN_MARGIN - env.cycle)
        for _ in range(limit):
            if not busy():
                break
            await env.cycles(1)
            stopped = rx.rx_bus.tready.value.binstr != "1" and (rx.source.active or rx.rx_waiting)
            blocked = blocked + 1 if stopped else 0
        pending = len(env.scoreboard.posted[failed.name])
        assert not busy(), f"{what}: not drained {limit} cycles after TX {failed.name} was held, before the stall " \
                           f"window: {', '.join(busy())}, {pending} writes toward {failed.name} pending"
        if blocked >= BLOCKED_CYCLES:
            env.log.info("%s: RX %s blocked with %d writes toward %s pending", what, live.name, pending, failed.name)
        case = StallCase(env, failed, what)
        await case.event_window(header, expected_beat="any")
        env.log.info("%s: TX %s held after %d beat(s) with a %s beat on its port", what, failed.name, taken,
                     case.beat)

        read = cocotb.start_soon(bar0(live, REG_ID))
        for _ in range(PROBE_LIMIT):
            if read.done():
                break
            await env.cycles(1)
        assert read.done(), f"{what}: live host's BAR0 read not answered {PROBE_LIMIT} cycles after the stall event"
        return case.latest, case.latest

    async def check_answers(self, live, failed, event, bound_start, what):
        """Every read of the live host outstanding at the event is answered once within the bound, counted in
        cycles in which its TX is ready, with data if its answer had started and otherwise as ALL_ONES selects.
        Every read of the failed host ends, and so does every register read."""
        env = self.env
        mode = "ones" if self.all_ones[live.name] else "CA"
        handles = self.reads(live.name)
        await self.wait_answers(handles, f"{what}: answers to the live host's reads")
        kinds = {answer_kind(handle) for handle in handles}
        assert kinds <= {"data", mode}, f"{what}: live host's reads answered {kinds}, expected data or {mode}"
        outstanding = [handle for handle in handles if getattr(handle.request, "rx_cycle", event) < event]
        for handle in outstanding:
            last = max(completion.offered for completion in handle.completions)
            ready = self.ready.between(live.name, bound_start, last)
            assert ready <= BOUND, \
                f"{what}: {handle.request.summary()} of the live host answered in cycle {last}, {ready} ready " \
                f"cycles of TX {live.name} after cycle {bound_start}"
        await self.wait_answers(self.reads(failed.name), f"{what}: the failed host's reads ended")
        tasks = [task for flows in self.round_flows.values() for flow in flows for task in flow.registers]
        await env.wait_for(lambda: all(task.done() for task in tasks), HUNT_ANSWER_LIMIT, f"{what}: BAR0 reads ended")
        env.log.info("%s: %d reads of the live host received before the event, answers %s", what, len(outstanding),
                     sorted(kinds))

    async def wait_answers(self, handles, what):
        env = self.env
        for _ in range(HUNT_ANSWER_LIMIT):
            if all(handle.finished for handle in handles):
                return
            await env.cycles(1)
        waiting = [handle for handle in handles if not handle.finished]
        shown = "; ".join(f"{handle.request.summary()} taken on RX in cycle {getattr(handle.request, 'rx_cycle', None)}, "
                          f"{len(handle.completions)} completion(s)" for handle in waiting[:3])
        controllers = "; ".join(f"controller {side.name}: {side.ctrl.grants} unused grants, "
                                f"{len(side.ctrl.pending_np)} waiting for one, {len(side.ctrl.rx_waiting)} queued, "
                                f"RX ready {side.ctrl.rx_bus.tready.value.binstr}" for side in env.sides)
        raise AssertionError(f"{what}: {len(waiting)} read(s) unanswered {HUNT_ANSWER_LIMIT} cycles later, {shown}; "
                             f"{controllers}{env.first_errors()}")

    async def wait_flushed(self, live, what):
        env = self.env
        begin = env.cycle
        while env.cycle - begin < HUNT_FLUSH_LIMIT:
            status = (await bar0(live, REG_CONT_STATUS))[0]
            if status & STATUS_FLUSHED:
                want = STATUS_CONTAINED | STATUS_FLUSHED
                assert status == want, f"{what}: CONT_STATUS {status:#x} once the flush finished, expected {want:#x}"
                return
            await env.cycles(20)
        raise AssertionError(f"{what}: flush not finished {HUNT_FLUSH_LIMIT} cycles after recovery{env.first_errors()}")

    async def recover(self, kind, failed, what):
        """The failed side comes back and is enumerated and programmed again, the record, the flush and the drop
        count are checked from the live side, and both hosts arm in a random order."""
        env = self.env
        live = failed.peer
        code = HUNT_CODES[kind]
        if code in (EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR):
            env.recover(failed)
        if code == EVENT_STALL:
            failed.ctrl.tx_pause(self.tx_pause)
        await reenumerate(env, failed)
        if code in (EVENT_FLR, EVENT_INITIATE_FLR):
            failed.mem.resume()
        await self.program_side(failed)
        await check_record(live, code, failed.name, what)
        await env.quiesce()
        await self.wait_flushed(live, what)
        value = await check_dropped(env, live, what)
        env.log.info("%s: CONT_DROPPED %d", what, value)
        for side in env.sides:
            await side.host.bar0_write(REG_DB_STATUS, [(1 << DOORBELLS) - 1])
        await clear_record(env)
        mark = {side.name: len(side.ctrl.tx_log) for side in env.sides}
        waited = await env.rearm(order=tuple(self.rng.sample("AB", 2)))
        self.rearms.append((env.cycle - waited, mark))

    async def final_traffic(self):
        """Traffic both ways once more with the bridge armed, then the scoreboard and the writes after re-arm."""
        env = self.env
        self.calm = False
        self.round_flows = {"A": [], "B": []}
        perturber = cocotb.start_soon(self.perturb())
        self.start_flows(env.sides)
        await env.cycles(self.rng.randint(1_500, 2_500))
        await self.stop_flows()
        self.calm = True
        await perturber
        handles = [handle for flow in self.flows.values() for _, handle in flow.reads]
        await env.wait_for(lambda: all(handle.finished for handle in handles), HUNT_ANSWER_LIMIT,
                           "hunt: answers to the reads after the last re-arm")
        kinds = {answer_kind(handle) for handle in handles}
        assert kinds <= {"data"}, f"hunt: reads after the last re-arm answered {kinds}"
        await env.quiesce()
        env.check()
        late = self.late_writes()
        assert not late, f"hunt: {len(late)} write(s) from before an event after re-arm, the first {late[0]}"
        matched = env.scoreboard.matched
        env.log.info("hunt: %s; matched %d writes, %d pieces, %d completions, %d MSI-X writes", "; ".join(self.summary),
                     matched["write"], matched["piece"], matched["completion"], matched["msix"])

    def late_writes(self):
        found = []
        for rearmed, marks in self.rearms:
            for side in self.env.sides:
                for cycle, tlp in side.ctrl.tx_log[marks[side.name]:]:
                    if tlp is None or (tlp.fmt, tlp.type) not in MEMORY_WRITES:
                        continue
                    sent = self.parts.get(bytes(tlp.data))
                    if sent is not None and sent < rearmed:
                        found.append(f"TX {side.name} cycle {cycle}: {tlp.summary()}, sent in cycle {sent}, "
                                     f"re-armed by cycle {rearmed}")
        return found


class ReadyCycles:
    """Edges at which each TX holds tready low, to count the cycles in which a TX was ready."""

    def __init__(self, env):
        self.env = env
        self.held = {"A": [], "B": []}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        edge = RisingEdge(env.dut.i_clk)
        while True:
            await edge
            for side in env.sides:
                if side.ctrl.tx_bus.tready.value.binstr != "1":
                    self.held[side.name].append(env.cycle)

    def between(self, name, start, end):
        held = self.held[name]
        return (end - start) - (bisect_right(held, end) - bisect_right(held, start))


async def hunt(dut, seed, first_kind, mps=(256, 256), credits=None, ext_tag=(True, True)):
    env = await start(dut, seed, watchdog=400_000, mps=mps, credits=credits, ext_tag=ext_tag)
    await Hunt(env, first_kind).run()


@cocotb.test()
@with_context
async def test_hunt_lapwing(dut):
    """Random containment hunt: side B at Max_Payload_Size 128, events from a link down on."""
    await hunt(dut, "hunt_lapwing", 0, mps=(256, 128))


@cocotb.test()
@with_context
async def test_hunt_kestrel(dut):
    """Random containment hunt: side A at Max_Payload_Size 128 with finite completion credit on TX B, events from
    a hot reset on."""
    await hunt(dut, "hunt_kestrel", 1, mps=(128, 256), credits={"B": {"infinite": False, "cplh": 24, "cpld": 192}})


@cocotb.test()
@with_context
async def test_hunt_avocet(dut):
    """Random containment hunt: side B at Max_Payload_Size 128 with Extended Tag Field Enable clear on side A,
    events from an FLR on."""
    await hunt(dut, "hunt_avocet", 2, mps=(256, 128), ext_tag=(False, True))


@cocotb.test()
@with_context
async def test_hunt_dunlin(dut):
    """Random containment hunt: side A at Max_Payload_Size 128 with finite completion credit on TX A, events from
    an Initiate FLR on."""
    await hunt(dut, "hunt_dunlin", 3, mps=(128, 256), credits={"A": {"infinite": False, "cplh": 24, "cpld": 192}})


@cocotb.test()
@with_context
async def test_hunt_curlew(dut):
    """Random containment hunt: side B at Max_Payload_Size 128, events from an egress stall on."""
    await hunt(dut, "hunt_curlew", 4, mps=(256, 128))


@cocotb.test()
@with_context
async def test_hunt_sanderling(dut):
    """Random containment hunt: side A at Max_Payload_Size 128, events from an egress stall on."""
    await hunt(dut, "hunt_sanderling", 4, mps=(128, 256))


@cocotb.test()
@with_context
async def test_hunt_godwit(dut):
    """Random containment hunt: side B at Max_Payload_Size 128 with finite completion credit on both TX, events from
    an Initiate FLR on."""
    finite = {"infinite": False, "cplh": 24, "cpld": 192}
    await hunt(dut, "hunt_godwit", 3, mps=(256, 128), credits={"A": finite, "B": dict(finite)})


@cocotb.test()
@with_context
async def test_hunt_whimbrel(dut):
    """Random containment hunt: side A at Max_Payload_Size 128 with Extended Tag Field Enable clear on side B,
    events from an FLR on."""
    await hunt(dut, "hunt_whimbrel", 2, mps=(128, 256), ext_tag=(True, False))


# SPLIT WRITE AT AN EVENT OF ITS SOURCE
async def split_at_source_round(env, code, what):
    """Side B has Max_Payload_Size 128 and its partner holds posted credit returns, so TX B can send one more
    header. Host A sends two writes of 64 DW toward B, each split in two. The first part of the first write leaves
    and its second part waits for credit when side A fails. Credit then returns: the second part is sent, because
    its destination is live, and the second write is dropped and counted. After re-arm a write of host A to the
    second write's address must carry its own data. Returns the problems found."""
    a, b = env.a, env.b
    problems = []
    await env.quiesce()
    b.ctrl.hold_credits()
    fill = DEFAULT_CREDITS["ph"] - 1
    for number in range(fill):
        a.host.window_write(0, place_offset(HELD_PLACE, HELD_OFFSET + 0x4000 + 4 * number), random_bytes(env.rng, 4))
    writes = [random_bytes(env.rng, HELD_BYTES) for _ in range(2)]
    for number, data in enumerate(writes):
        a.host.window_write(0, place_offset(HELD_PLACE, HELD_OFFSET + 0x1000 * number), data)
    count = len(b.ctrl.tx_log)
    await env.wait_for(lambda: len(b.ctrl.tx_log) - count > fill, 2_000, f"{what}: first part on TX B")
    await env.cycles(20)
    assert len(b.ctrl.tx_log) - count == fill + 1, f"{what}: TX B sent past its posted header credit"
    env.fail({a: code})
    await env.cycles(100)
    b.ctrl.release_credits()
    await env.cycles(200)
    env.recover(a)
    await reenumerate(env, a)

    dropped = await check_dropped(env, b, what)
    if dropped != 1:
        problems.append(f"{what}: CONT_DROPPED {dropped}, expected 1 for the second write")
    far = segment_base(a, *HELD_PLACE) + HELD_OFFSET
    if b.mem.read(far, HELD_BYTES) != writes[0]:
        problems.append(f"{what}: the first write did not reach B whole")
    await clear_record(env)
    await env.rearm()
    data = random_bytes(env.rng, HELD_BYTES)
    a.host.window_write(0, place_offset(HELD_PLACE, HELD_OFFSET + 0x1000), data)
    await env.quiesce()
    seen = b.mem.read(far + 0x1000, HELD_BYTES)
    if seen != data:
        found = [f"byte {start} of the dropped write" for start in range(0, HELD_BYTES, 4)
                 if seen[:16] == writes[1][start:start + 16]]
        problems.append(f"{what}: the write after re-arm reached B with other data, its first bytes are "
                        f"{found[0] if found else seen[:8].hex()}")
    return problems


async def global_restart(env):
    """A global reset and enumeration, so that one round cannot leave its fault to the next."""
    await env.reset()
    await env.enumerate(mps=tuple(env.settings["mps"][name] for name in "AB"))
    for side in env.sides:
        await program_segments(env, side)
    await env.quiesce()


@cocotb.test()
@with_context
async def test_split_write_second_part_waiting_at_source_event(dut):
    """A link down, hot reset and FLR of side A while the second part of a split write from A waits for posted
    credit on TX B, with a second split write behind it, each round from a global reset. The second part must be
    sent, the write behind it dropped and counted, and a write after re-arm must carry its own data."""
    env = await start(dut, "split_source_event_tern", watchdog=200_000, mps=(256, 128), tx_pause=0, rx_gaps=0)
    problems = []
    for code, name in ((EVENT_LINK_DOWN, "link down"), (EVENT_HOT_RESET, "hot reset"), (EVENT_FLR, "FLR")):
        what = f"{name} of side A with a second part waiting for credit"
        problems += await split_at_source_round(env, code, what)
        errors = env.scoreboard.errors
        if errors:
            problems.append(f"{what}: {len(errors)} scoreboard errors, the first: {errors[0]}")
        env.scoreboard.errors = []
        await global_restart(env)
    assert not problems, "\n  ".join([f"{len(problems)} problem(s):"] + problems)
