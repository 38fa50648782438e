import cocotb
from cocotbext.pcie.core.tlp import CplStatus, TlpType

from tb.controller import MAX_UNUSED_GRANTS
from tb.env import INITIATED_RESET_CYCLES, LAYOUTS
from tb.host import RequestAborted
from tb.model import (
    CFG_BAR0, CFG_COMMAND, CFG_ID, COMMAND_MASTER, COMMAND_MEMORY, CONT_FAILED_B, CONT_HAS_HEADER, CONT_VALID,
    EVENT_LINK_DOWN, EVENT_STALL, MASK32, MEMORY_WRITES, REG_CONT_CAUSE, REG_CONT_DROPPED, REG_CONT_STATUS,
    REG_STALL_TIMEOUT, STATUS_CONTAINED, STATUS_FLUSHED, STATUS_IN_RESET,
)
from tb.memory import Answer
from tb.msg_model import EVENT_VECTOR_RESET, REG_DB_STATUS, REG_PEER_DB_SET, REG_PEER_SPAD, REG_SPAD, SPADS
from tb.scoreboard import PIECE_READS
from test_cont import (
    BOUND, after_rearm_traffic, answer_kind, bar0, check_dropped, check_record, clear_record, place_offset, reenumerate,
    register_read, segment_base, start, with_context,
)
from test_cont_events import poll_contained
from test_cont_flr_queue import GrantWatch
from test_msg import Vectors, msix_control, posted_write_tlp

CYCLES_PER_US = 575
STALL_US = 4
BEHIND = 6  # writes queued behind the stalled one
PLACE = (0, 2)
BASE_OFFSET = 0x8_0000  # above the 64 pages that Traffic writes, so these writes are told apart on TX
STALLED_BYTES = 256
STALLED_BEATS = 5  # header and four payload beats
MARKER = 0x5A17_0C3D
SHORT_TAGS = 32  # far side with Extended Tag Field Enable clear
TAG_SLACK = 64  # from a tag's release to the header of the piece that waits for it
INTERRUPT_LIMIT = 4_000
POLL_LIMIT = 2_000  # from the last CONT_STATUS read sent around the event to its answer
FLUSH_LIMIT = 2_000
OLD_GRANT_READS = 8


async def wait_flushed(env, live, what, limit=FLUSH_LIMIT):
    """Poll CONT_STATUS from the live side until the flush has finished; returns the cycles waited and
    CONT_DROPPED read right after."""
    start_cycle = env.cycle
    while env.cycle - start_cycle < limit:
        status = (await bar0(live, REG_CONT_STATUS))[0]
        if status & STATUS_FLUSHED:
            assert status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x}, re-armed before the arm writes"
            dropped = (await bar0(live, REG_CONT_DROPPED))[0]
            return env.cycle - start_cycle, dropped
        await env.cycles(20)
    raise AssertionError(f"{what}: flush not finished {limit} cycles later{env.first_errors()}")


# STALL IN THE MIDDLE OF A WRITE
class MidWriteStall:
    """The near host sends a 256-byte write toward the stalled side and 64-byte writes behind it, and the stalled
    side's partner stops taking TX beats once a given number of the first write's beats are taken, so that write
    sits on the port with the rest queued behind it. With mixed traffic, reads of both hosts, the stalled host's
    BAR0 read and far completions toward the stalled side wait there too. With read_first, a read of the near
    host follows the first write directly, and with peers, that many PEER_SPAD writes toward the stalled side
    follow it."""

    def __init__(self, env, stalled, beats_taken, behind=BEHIND, mixed=True, read_first=False, peers=0,
                 microseconds=STALL_US):
        self.env = env
        self.far = stalled
        self.near = stalled.peer
        self.beats_taken = beats_taken
        self.count = behind
        self.mixed = mixed
        self.read_first = read_first
        self.peer_count = peers
        self.peers = {}  # PEER_SPAD number to value
        self.microseconds = microseconds
        self.header_cycle = None
        self.earliest = self.latest = None
        self.first = None
        self.behind = []
        self.live_reads = []
        self.failed_reads = []
        self.register_reads = []
        self.beat = None
        self.follow = None
        self.events_view = None
        self.events_mark = None

    @property
    def expected_beat(self):
        return "last" if self.beats_taken == STALLED_BEATS - 1 else "middle"

    @property
    def sent(self):
        """Numbers of this stall's writes that must complete on the stalled TX: the stalled one, and behind its
        last beat the write chosen to follow it."""
        chosen = self.follow and self.count and not self.read_first
        return [0, 1] if chosen else [0]

    @property
    def dropped(self):
        return self.count + 1 - len(self.sent)

    def offset(self, number):
        return place_offset(PLACE, BASE_OFFSET + 0x1000 * number)

    def translated(self, number):
        """Far address of write number (0 is the stalled one) on the stalled TX."""
        return segment_base(self.near, *PLACE) + BASE_OFFSET + 0x1000 * number

    async def arm_event_vector(self):
        """MSI-X on the live side with EVENT_VECTOR at its reset value, to count its interrupts."""
        self.events_view = Vectors(self.near)
        await self.events_view.program(EVENT_VECTOR_RESET)
        await msix_control(self.near)

    async def arm_stall(self):
        """Sets the far side's stall timeout, lets its TX take beats and marks the event vectors."""
        await self.far.host.bar0_write(REG_STALL_TIMEOUT, [self.microseconds])
        self.far.ctrl.tx_pause(0)
        await self.env.quiesce()
        self.events_mark = self.events_view.mark()

    async def begin(self):
        env = self.env
        far = self.far
        await self.arm_stall()
        stopper = cocotb.start_soon(self.far.ctrl.hold_tx_after(self.beats_taken, "the first write"))
        rng = env.rng
        host = self.near.host
        self.first = host.window_write(0, self.offset(0), bytes(rng.getrandbits(8) for _ in range(STALLED_BYTES)))
        if self.read_first:
            self.live_reads.append(host.window_read(1, place_offset((1, 1), 0x6_0000), 512))
        peer_tlps = []
        for number in rng.sample(range(SPADS), self.peer_count):
            self.peers[number] = rng.getrandbits(32) | 1
            peer_tlps.append(posted_write_tlp(self.near, REG_PEER_SPAD + 4 * number, [self.peers[number]]))
            host.send(peer_tlps[-1])
        for number in range(1, self.count + 1):
            self.behind.append(host.window_write(0, self.offset(number), bytes(rng.getrandbits(8) for _ in range(64))))
        await stopper
        env.model.cont.pending = True
        if self.mixed:
            self.queue_behind()
        await env.cycles(1)
        assert far.ctrl.tx_beats, f"TX {far.name} shows no TLP in flight after it stopped"
        self.header_cycle = far.ctrl.tx_start
        await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in self.behind + peer_tlps),
                           2_000, f"the writes behind taken on RX {self.near.name}")

    def queue_behind(self):
        """Reads of the near host, reads of the stalled host with Relaxed Ordering (so their completions do not
        wait behind the writes) and a BAR0 read of the stalled host, all waiting for the stalled TX."""
        for number in range(2):
            self.live_reads.append(self.near.host.window_read(1, place_offset((1, 1), 0x4_0000 + 0x1000 * number), 512))
            self.failed_reads.append(self.far.host.window_read(0, place_offset((0, 3), 0x4_0000 + 0x1000 * number),
                                                               256, ro=True))
        self.register_reads.append(cocotb.start_soon(register_read(self.far.host)))

    async def check_answers(self, latest, what):
        """The near host's reads get one Completer Abort each within the bound, and the stalled host's reads and
        its BAR0 read get nothing."""
        env = self.env
        await env.wait_for(lambda: all(handle.finished for handle in self.live_reads), 2 * BOUND,
                           f"{what}: answers to the live side's reads")
        kinds = [answer_kind(handle) for handle in self.live_reads]
        assert kinds == ["CA"] * len(kinds), f"{what}: the live side's reads answered {kinds}, expected one CA each"
        slow = [max(c.offered for c in handle.completions) for handle in self.live_reads
                if max(c.offered for c in handle.completions) > latest + BOUND]
        assert not slow, f"{what}: the live side's read answered in cycle {slow[0]}, after {latest} + {BOUND}"
        answered = [handle for handle in self.failed_reads if handle.completions]
        assert not answered, f"{what}: {len(answered)} read(s) of the stalled side answered"
        outcomes = [await task for task in self.register_reads]
        assert outcomes == ["aborted"] * len(outcomes), f"{what}: BAR0 read of the stalled side {outcomes}"

    async def wait_event(self):
        """The stall event comes more than STALL_TIMEOUT and at most 1 us more after the header on the stalled TX.

        The event cycle is not visible at the ports, so the model takes it at the earliest cycle and the polls
        of the live side show where it fell."""
        env = self.env
        name = self.far.name
        earliest = self.header_cycle + self.microseconds * CYCLES_PER_US
        latest = earliest + CYCLES_PER_US
        self.earliest, self.latest = earliest, latest
        env.log.info("TX %s took its last header in cycle %d, so the stall event falls in cycles %d to %d", name,
                     self.header_cycle, earliest, latest)
        assert env.cycle < earliest - 200, f"TX {name} stopped in cycle {self.header_cycle}, too late to place the event"
        seen = []
        poller = cocotb.start_soon(poll_contained(env, self.near, latest + 400, seen))
        await env.cycles(earliest - env.cycle)
        self.beat, self.follow = env.held_port(self.far)
        assert self.beat == self.expected_beat, \
            f"TX {name} holds a {self.beat} beat at the event window, expected the {self.expected_beat} beat of the write"
        env.stall_event(self.far, latest, follow=self.follow)
        env.model.cont.pending = True
        await env.cycles(latest - env.cycle + 1)
        beat, _ = env.held_port(self.far)
        assert beat == self.beat, f"TX {name} held a {self.beat} beat at cycle {earliest} and a {beat} beat at {env.cycle}"
        env.model.now = env.cycle
        env.model.cont.pending = False
        env.model.cont.unannounced_reset()
        await env.wait_for(poller.done, latest + 400 + POLL_LIMIT - env.cycle,
                           f"answers to host {self.near.name}'s CONT_STATUS reads around the event{self.progress()}")
        early = [answered for _, answered, contained in seen if contained and answered < earliest]
        missed = [issued for issued, _, contained in seen if not contained and issued > latest]
        assert any(contained for _, _, contained in seen), f"no containment while TX {name} was stalled"
        assert not early, f"stall event seen by cycle {early[0]}, before STALL_TIMEOUT ran from cycle {self.header_cycle}"
        assert not missed, f"no stall event yet for a read sent in cycle {missed[0]}, latest {latest}"
        return latest

    def progress(self):
        """What RX of the live side has taken of this stall's writes, for a failure message."""
        taken = sum(1 for tlp in self.behind if getattr(tlp, "rx_end", None) is not None)
        return f" (RX {self.near.name} took {taken} of the {len(self.behind)} writes behind the stalled one)"

    async def status(self):
        return (await bar0(self.near, REG_CONT_STATUS))[0]

    async def flush_held(self, what, reads=4, spacing=300):
        """CONT_STATUS from the live side, contained with the flush not finished, several times."""
        for _ in range(reads):
            status = await self.status()
            assert status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x}, not contained"
            assert not status & STATUS_FLUSHED, \
                f"{what}: CONT_STATUS {status:#x}, flush finished while the stalled write sits on TX {self.far.name}"
            await self.env.cycles(spacing)

    async def wait_flushed(self, what, limit=FLUSH_LIMIT):
        return await wait_flushed(self.env, self.near, what, limit)

    def resume(self):
        self.far.ctrl.sink.pause = False

    def event_interrupts(self):
        return self.events_view.seen(self.events_mark)

    async def expect_one_interrupt(self, what):
        await self.env.wait_for(self.event_interrupts, INTERRUPT_LIMIT, f"{what}: MSI-X on the live side's EVENT_VECTOR")
        self.check_interrupts(what)

    def check_interrupts(self, what):
        seen = self.event_interrupts()
        assert seen == [EVENT_VECTOR_RESET], \
            f"{what}: MSI-X writes {seen} on TX {self.near.name}, expected one on vector {EVENT_VECTOR_RESET}"

    def delivered(self, since):
        """Numbers of this stall's writes seen on the stalled TX since the TX log position since."""
        numbers = []
        for _, tlp in self.far.ctrl.tx_log[since:]:
            if tlp is None or (tlp.fmt, tlp.type) not in MEMORY_WRITES:
                continue
            for number in range(self.count + 1):
                if tlp.address == self.translated(number):
                    numbers.append(number)
        return numbers

    async def stalled(self, what):
        """The stall event and what must hold while the stalled TX stays stopped; returns the latest event cycle."""
        env = self.env
        mark = len(self.far.ctrl.tx_log)
        latest = await self.wait_event()
        await check_record(self.near, EVENT_STALL, self.far.name, what)
        await self.expect_one_interrupt(what)
        await self.check_answers(latest, what)
        await self.flush_held(what)
        done = self.far.ctrl.tx_log[mark:]
        assert not done, f"{what}: {len(done)} TLP(s) completed on TX {self.far.name} while its partner took nothing"
        return latest

    async def resume_and_rearm(self, what, mark, traffic=True):
        env = self.env
        name = self.far.name
        self.resume()
        await env.wait_for(lambda: 0 in self.delivered(mark), 2_000, f"{what}: the stalled write completed on TX {name}")
        waited, dropped = await self.wait_flushed(what)
        env.log.info("%s: flush finished %d cycles after the partner resumed, %s beat held", what, waited, self.beat)
        assert dropped == self.dropped, \
            f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {self.dropped}"
        delivered = self.delivered(mark)
        assert delivered == self.sent, \
            f"{what}: write(s) {delivered} of the stall completed on TX {name}, expected {self.sent}"
        await reenumerate(env, self.far)
        self.check_interrupts(what)
        await check_record(self.near, EVENT_STALL, name, what)
        await self.finish(what, traffic)

    async def finish(self, what, traffic=True):
        """CONT_DROPPED against the model and the count of writes behind the stalled one, then re-arm and traffic."""
        env = self.env
        value = await check_dropped(env, self.near, what)
        assert value == self.dropped, \
            f"{what}: CONT_DROPPED {value}, expected {self.dropped} writes dropped behind the stalled one"
        self.far.ctrl.tx_pause(0.3)
        await clear_record(env)
        mark = len(self.far.ctrl.tx_log)
        await env.rearm()
        if traffic:
            await after_rearm_traffic(env, writes=20, reads=6)
        late = self.delivered(mark)
        assert not late, f"{what}: write(s) {late} from before the event delivered after re-arm"


async def stall_round(env, stalled, beats_taken, what):
    """One stall of the given side, ended by its partner taking beats again, then re-arm and traffic."""
    stall = MidWriteStall(env, stalled, beats_taken)
    await stall.arm_event_vector()
    mark = len(stalled.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)
    await stall.resume_and_rearm(what, mark)


@cocotb.test()
@with_context
async def test_stall_mid_write_then_partner_resumes(dut):
    """TX B stops after the header of a 256-byte write from A, and TX A after two beats of a write from B, each
    with six writes, reads of both hosts, a BAR0 read of the stalled host and far completions behind it: one
    stall event in its window, the live side's reads answered with CA, the flush held by the write on the port
    until the partner takes beats again, then the write completes, the flush finishes with the six writes
    counted, and both hosts re-arm."""
    env = await start(dut, "stall_resume_obsidian", watchdog=600_000)
    for stalled, beats in ((env.b, 1), (env.a, 2)):
        await stall_round(env, stalled, beats, f"TX {stalled.name} stopped after {beats} beat(s), partner resumes")


@cocotb.test()
@with_context
async def test_stall_on_last_and_middle_beat_after_next_tlp_chosen(dut):
    """Each TX stops once with the last beat of the write on its port and once with the second-to-last, with the
    first write behind it waiting at the egress. Behind the last beat that write is sent when the partner
    resumes and the other five are counted. Behind the middle beat it is dropped with the rest, so all six are
    counted."""
    env = await start(dut, "stall_chosen_onyx", watchdog=600_000)
    rounds = ((env.b, STALLED_BEATS - 1), (env.a, STALLED_BEATS - 2), (env.b, STALLED_BEATS - 2),
              (env.a, STALLED_BEATS - 1))
    for stalled, beats in rounds:
        await stall_round(env, stalled, beats, f"TX {stalled.name} stopped after {beats} beats, partner resumes")


@cocotb.test()
@with_context
async def test_stall_with_peer_writes_behind_started_write(dut):
    """TX B stops after the header of a 256-byte write from A, and host A then sends PEER_SPAD writes toward B. They
    reach the head of their queue at once, because the write ahead has started, so the stall of B counts none of
    them. The write completes only when the partner resumes, after B's function reset has ended, and the peer
    writes must not reach B's scratchpads then: B reads them as its reset left them."""
    env = await start(dut, "stall_peer_jasper", watchdog=600_000)
    what = "TX B stopped after the header of a write with peer writes behind it"
    stall = MidWriteStall(env, env.b, 1, behind=0)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    numbers = env.rng.sample(range(SPADS), 3)
    peers = [posted_write_tlp(env.a, REG_PEER_SPAD + 4 * number, [env.rng.getrandbits(32) | 1]) for number in numbers]
    for tlp in peers:
        env.a.host.send(tlp)
    await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in peers), 1_000,
                       f"{what}: peer writes taken on RX A")
    await stall.stalled(what)
    await stall.resume_and_rearm(what, mark)
    spads = {number: (await bar0(env.b, REG_SPAD + 4 * number))[0] for number in numbers}
    assert not any(spads.values()), f"{what}: scratchpads {spads} of side B written after its function reset"
    env.check()


# PEER WRITES BETWEEN THE HELD WRITE AND THE WRITES BEHIND IT
PEER_STALL_US = 2
PROBE_WRITES = 300
PROBE_OFFSET = 0xC_0000  # one-DW writes sent while contained, apart from the stall's own writes
PROBE_LIMIT = 4_000
FILL_WRITES = 40  # 256-byte writes, more than the P queue toward B holds
FILL_CYCLES = 500  # for RX A to take what the queue holds
PEER_STREAM = 48  # peer writes alone behind the held write, fewer than the writes ord keeps unretired


class PeerBetweenStall(MidWriteStall):
    """TX B takes the header of a write from A and then nothing more. Host A then sends peer writes toward B and
    window writes of the given sizes behind them, so every TLP that waits at B's egress sits behind a peer write
    that the held write keeps from being applied. With beats_taken, TX B stops after that many beats instead."""

    def __init__(self, env, peers, sizes, held_bytes=STALLED_BYTES, beats_taken=1):
        super().__init__(env, env.b, beats_taken, behind=len(sizes), mixed=False, microseconds=PEER_STALL_US)
        self.peer_writes = peers  # (BAR0 offset, DWs) of each peer write
        self.sizes = sizes
        self.held_bytes = held_bytes
        self.probe_writes = 0

    @property
    def dropped(self):
        return super().dropped + self.probe_writes

    async def begin(self):
        env = self.env
        far = self.far
        host = self.near.host
        rng = env.rng
        await self.arm_stall()

        stopper = cocotb.start_soon(far.ctrl.hold_tx_after(self.beats_taken, "the first write"))
        self.first = host.window_write(0, self.offset(0), bytes(rng.getrandbits(8) for _ in range(self.held_bytes)))
        await stopper
        env.model.cont.pending = True
        await env.cycles(1)
        assert far.ctrl.tx_beats, f"TX {far.name} shows no TLP in flight after it stopped"
        self.header_cycle = far.ctrl.tx_start

        peers = [posted_write_tlp(self.near, offset, values) for offset, values in self.peer_writes]
        for tlp in peers:
            host.send(tlp)
        await self.send_behind(1)
        await self.behind_taken(peers)

    async def send_behind(self, first):
        """The window writes behind, from number first on."""
        rng = self.env.rng
        for number, size in enumerate(self.sizes[first - 1:], start=first):
            self.behind.append(self.near.host.window_write(0, self.offset(number),
                                                           bytes(rng.getrandbits(8) for _ in range(size))))

    async def behind_taken(self, peers):
        await self.env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in peers + self.behind),
                                1_000, f"the peer writes and the writes behind taken on RX {self.near.name}")

    async def live_host_not_held(self, what):
        """While TX B stays stopped, host A sends one-DW window writes toward B and a BAR0 read behind them. They
        are dropped at ingress, so RX A takes them all and the read completes."""
        env = self.env
        host = self.near.host
        rng = env.rng
        self.probe_writes = PROBE_WRITES
        writes = [host.window_write(0, place_offset(PLACE, PROBE_OFFSET + 4 * number),
                                    rng.getrandbits(32).to_bytes(4, "little")) for number in range(PROBE_WRITES)]
        read = cocotb.start_soon(bar0(self.near, REG_CONT_STATUS))
        sent = env.cycle
        for _ in range(PROBE_LIMIT):
            if read.done():
                break
            await env.cycles(1)
        taken = sum(1 for tlp in writes if getattr(tlp, "rx_end", None) is not None)
        assert read.done(), \
            f"{what}: host A held, RX A took {taken} of {PROBE_WRITES} one-DW writes toward B and not the BAR0 read " \
            f"behind them within {PROBE_LIMIT} cycles"
        assert taken == PROBE_WRITES, f"{what}: RX A took {taken} of {PROBE_WRITES} writes ahead of the BAR0 read"
        status = read.result()[0]
        assert status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x} behind the writes, not contained"
        env.log.info("%s: BAR0 read behind %d one-DW writes answered %d cycles after they were queued", what,
                     PROBE_WRITES, env.cycle - sent)


def small_sizes(env):
    return [4 * env.rng.randint(1, 16) for _ in range(4)]


class QueueFilled:
    """For a stall of PeerBetweenStall's kind whose writes behind are more than the P queue toward B holds: RX A
    must still hold some of them fill_cycles after they were sent."""

    fill_cycles = FILL_CYCLES

    async def behind_taken(self, peers):
        env = self.env
        await env.cycles(self.fill_cycles)
        taken = sum(1 for tlp in self.behind if getattr(tlp, "rx_end", None) is not None)
        env.log.info("RX A took %d of %d writes toward B before the stall event", taken, len(self.behind))
        assert taken < len(self.behind), f"RX A took all {taken} writes toward B, so the P queue never filled"


class FullQueueStall(QueueFilled, PeerBetweenStall):
    """TX B takes the header of a 256-byte write from A and then nothing more, and host A sends more 256-byte writes
    toward B than the P queue holds, so the queue's headers and payload beats are all taken when the stall event
    comes and RX A holds the rest."""

    def __init__(self, env):
        super().__init__(env, [], [STALLED_BYTES] * FILL_WRITES)


async def peer_between_round(env, what, peers, sizes, held_bytes=STALLED_BYTES, beats_taken=1):
    """The stall with peer writes between the held write and the writes behind it, up to re-arm."""
    await stall_probe_round(env, what, PeerBetweenStall(env, peers, sizes, held_bytes, beats_taken))


async def stall_probe_round(env, what, stall):
    """A stall of B with host A's writes and BAR0 read sent while contained, up to re-arm."""
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)
    await stall.live_host_not_held(what)
    await stall.resume_and_rearm(what, mark, traffic=False)


async def check_peer_registers(env, what, offsets):
    """The peer writes were committed before the event of B, which leaves B's registers as its reset made them."""
    values = {offset: (await bar0(env.b, offset))[0] for offset in offsets}
    written = {f"{offset:#x}": f"{value:#x}" for offset, value in values.items() if value}
    assert not written, f"{what}: side B registers {written} after its function reset"
    await env.quiesce()
    env.check()


def spad_writes(env, numbers):
    return [(REG_PEER_SPAD + 4 * number, [env.rng.getrandbits(32) | 1]) for number in numbers]


@cocotb.test()
@with_context
async def test_stall_with_small_writes_behind_held_write(dut):
    """Control for the tests below, with no peer write: TX B stops after the header of a 256-byte write from A and
    four writes of 1 to 16 DW wait behind it. The stall event comes within STALL_TIMEOUT of 2 us plus 1 us of
    that header, the held write completes once the partner resumes, the four writes and the 300 sent while
    contained are counted, and host A's BAR0 read behind those 300 completes."""
    env = await start(dut, "stall_small_behind_coral", watchdog=200_000)
    await peer_between_round(env, "TX B stopped with small writes behind", [], small_sizes(env))
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_stall_with_full_posted_queue_toward_stalled_side(dut):
    """TX B stops after the header of a 256-byte write from A, and host A sends 40 more 256-byte writes toward B, so
    the P queue toward B is full, headers and payload beats, and RX A holds the rest when the stall event comes.
    The event drops the queued writes without waiting for the held write, so RX A takes the rest of them, the 300
    one-DW writes sent while contained and the BAR0 read behind them while TX B stays stopped. The held write
    completes once the partner resumes and every other write is counted."""
    env = await start(dut, "stall_full_queue_jade", watchdog=200_000)
    await stall_probe_round(env, "TX B stopped with the P queue toward B full", FullQueueStall(env))
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_stall_with_write_chosen_behind_last_beat(dut):
    """TX B stops with the last beat of a 256-byte write from A on its port, and the first of four writes behind it
    is chosen, its header waiting in the TX register slice, so it is sent when the partner resumes and has not
    started before. Host A's 300 one-DW writes sent while contained and its BAR0 read behind them complete while
    TX B stays stopped, the chosen write completes after the held one, and the other three are counted."""
    env = await start(dut, "stall_chosen_behind_beryl", watchdog=200_000)
    what = "TX B stopped on the last beat with a write chosen behind"
    await peer_between_round(env, what, [], small_sizes(env), beats_taken=STALLED_BEATS - 1)
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_stall_with_peer_spad_between_held_write_and_writes_behind(dut):
    """As the control, with a PEER_SPADn write from A between the held write and the four writes behind it."""
    what = "TX B stopped with a PEER_SPADn write between"
    env = await start(dut, "stall_spad_between_ruby", watchdog=200_000)
    number = env.rng.randrange(SPADS)
    await peer_between_round(env, what, spad_writes(env, [number]), small_sizes(env))
    await check_peer_registers(env, what, [REG_SPAD + 4 * number])


@cocotb.test()
@with_context
async def test_stall_with_peer_doorbell_between_held_write_and_writes_behind(dut):
    """As the control, with a PEER_DB_SET write from A between the held write and the four writes behind it."""
    what = "TX B stopped with a PEER_DB_SET write between"
    env = await start(dut, "stall_doorbell_between_amber", watchdog=200_000)
    bits = env.rng.getrandbits(32) | 1
    await peer_between_round(env, what, [(REG_PEER_DB_SET, [bits])], small_sizes(env))
    await check_peer_registers(env, what, [REG_DB_STATUS])


@cocotb.test()
@with_context
async def test_stall_with_several_peer_writes_between_held_write_and_writes_behind(dut):
    """As the control, with four peer writes from A between the held write and the four writes behind it: a
    PEER_SPADn write, a PEER_DB_SET write, a two-DW write of two PEER_SPADn and another PEER_SPADn write."""
    what = "TX B stopped with four peer writes between"
    env = await start(dut, "stall_peers_between_topaz", watchdog=200_000)
    numbers = env.rng.sample(range(SPADS - 1), 3)
    single = spad_writes(env, [numbers[0]])
    pair = [(REG_PEER_SPAD + 4 * numbers[1], [env.rng.getrandbits(32) | 1, env.rng.getrandbits(32) | 1])]
    peers = single + [(REG_PEER_DB_SET, [env.rng.getrandbits(32) | 1])] + pair + spad_writes(env, [numbers[2]])
    await peer_between_round(env, what, peers, small_sizes(env))
    offsets = [REG_SPAD + 4 * number for number in numbers] + [REG_SPAD + 4 * numbers[1] + 4, REG_DB_STATUS]
    await check_peer_registers(env, what, offsets)


@cocotb.test()
@with_context
async def test_stall_with_peer_write_between_and_split_writes_behind(dut):
    """Side B's Max_Payload_Size is 128 bytes. TX B stops after the header of a 128-byte write from A, which
    leaves whole, and a PEER_SPADn write sits between it and four writes of 33 to 64 DW, each split in two
    toward B. All four are dropped at the event and counted once each."""
    what = "TX B stopped with a PEER_SPADn write between and split writes behind"
    env = await start(dut, "stall_split_between_opal", watchdog=200_000, mps=(256, 128))
    number = env.rng.randrange(SPADS)
    sizes = [4 * env.rng.randint(33, 64) for _ in range(4)]
    await peer_between_round(env, what, spad_writes(env, [number]), sizes, held_bytes=128)
    await check_peer_registers(env, what, [REG_SPAD + 4 * number])


@cocotb.test()
@with_context
async def test_stall_with_only_peer_writes_behind_held_write(dut):
    """TX B stops after the header of a 256-byte write from A, and host A then sends only peer writes toward B, 48
    PEER_SPADn and PEER_DB_SET writes. Each is committed because the write ahead has started, and waits at B's
    egress for that write's last beat, so the stall event must come in its window with nothing else queued. Host
    A's 300 one-DW writes sent while contained and its BAR0 read behind them complete, none of the peer writes is
    counted, and B's scratchpads and doorbells read as its function reset left them."""
    what = "TX B stopped with only peer writes behind"
    env = await start(dut, "stall_only_peers_agate", watchdog=200_000)
    numbers = [env.rng.randrange(SPADS) for _ in range(PEER_STREAM)]
    peers = [(REG_PEER_DB_SET, [env.rng.getrandbits(32) | 1]) if index % 8 == 7 else
             (REG_PEER_SPAD + 4 * number, [env.rng.getrandbits(32) | 1]) for index, number in enumerate(numbers)]
    await peer_between_round(env, what, peers, [])
    await check_peer_registers(env, what, [REG_SPAD + 4 * number for number in sorted(set(numbers))] + [REG_DB_STATUS])


@cocotb.test()
@with_context
async def test_stall_with_writes_behind_a_peer_write(dut):
    """TX B stops after the header of a 256-byte write from A, with a PEER_SPAD write and four writes from A queued
    behind it and nothing else. The peer write is applied once the write ahead has started, and the writes behind
    it wait for that write's last beat without being offered. They must raise the stall event in its window as
    they do without the peer write. When the partner resumes, the stalled write completes, the four writes are
    counted, and the scratchpad of B reads as its function reset left it."""
    env = await start(dut, "stall_peer_garnet", watchdog=600_000)
    what = "TX B stopped after the header of a write with a peer write and writes behind it"
    stall = MidWriteStall(env, env.b, 1, behind=4, mixed=False, peers=1)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)
    await stall.resume_and_rearm(what, mark)
    spads = {number: (await bar0(env.b, REG_SPAD + 4 * number))[0] for number in stall.peers}
    assert not any(spads.values()), f"{what}: scratchpads {spads} of side B written after its function reset"
    env.check()


@cocotb.test()
@with_context
async def test_stall_mid_write_then_link_down(dut):
    """The same stall of TX B, ended by B's link going down instead: the write on the port is cut, the flush
    finishes with the six writes counted, the record keeps the stall, and nothing from before the event reaches
    B after re-arm."""
    what = "TX B stopped after the header, link down"
    env = await start(dut, "stall_link_down_basalt", watchdog=600_000)
    stall = MidWriteStall(env, env.b, 1)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)

    env.fail({env.b: EVENT_LINK_DOWN})
    await env.cycles(50)
    waited, dropped = await stall.wait_flushed(what)
    env.log.info("%s: flush finished %d cycles after the link went down", what, waited)
    assert dropped == BEHIND, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {BEHIND}"
    stall.resume()
    env.recover(env.b)
    await reenumerate(env, env.b)
    await check_record(env.a, EVENT_STALL, "B", what)
    delivered = stall.delivered(mark)
    assert not delivered, f"{what}: write(s) {delivered} of the stall completed on TX B"
    await stall.finish(what)
    delivered = stall.delivered(mark)
    assert not delivered, f"{what}: write(s) {delivered} of the stall delivered to B"


async def completion_or_abort(request):
    """The completion of a request, or None if an event dropped it."""
    try:
        return await request
    except RequestAborted:
        return None


async def reprogram_while_stalled(env, side):
    """The stalled host enables BAR0 again and writes STALL_TIMEOUT and a scratchpad while its TX takes nothing,
    so the configuration completions wait at its egress."""
    host = side.host
    base = LAYOUTS[side.name].bar0
    requests = []
    for register, value in ((CFG_BAR0, base & MASK32), (CFG_BAR0 + 4, base >> 32),
                            (CFG_COMMAND, COMMAND_MEMORY | COMMAND_MASTER)):
        requests.append(cocotb.start_soon(completion_or_abort(host.cfg_write(register, value))))
        await env.cycles(2)
    await env.wait_for(side.ctrl.rx_idle, 2_000, f"configuration writes taken on RX {side.name}")
    await host.bar0_write(REG_STALL_TIMEOUT, [STALL_US])
    await host.bar0_write(REG_SPAD, [MARKER])
    return requests


@cocotb.test()
@with_context
async def test_persistent_stall_raises_one_event(dut):
    """TX B stays stopped inside a write for eight STALL_TIMEOUT periods after the event, and host B writes
    STALL_TIMEOUT again once the function reset has ended, with its configuration completions waiting at the
    egress: one event, one function reset and one MSI-X on side A, and B's registers keep the values written
    after the reset."""
    what = "persistent stall of TX B"
    env = await start(dut, "stall_persistent_jet", watchdog=600_000)
    stall = MidWriteStall(env, env.b, 1)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    latest = await stall.stalled(what)
    await env.a.host.bar0_write(REG_CONT_CAUSE, [CONT_VALID])

    requests = await reprogram_while_stalled(env, env.b)
    written = env.cycle
    periods = 8
    until = written + periods * STALL_US * CYCLES_PER_US
    polls = 0
    while env.cycle < until:
        status = await stall.status()
        cause = (await bar0(env.a, REG_CONT_CAUSE))[0]
        polls += 1
        assert not status & STATUS_IN_RESET["B"], f"{what}: CONT_STATUS {status:#x} in cycle {env.cycle}, side B in reset again"
        assert status & STATUS_CONTAINED and not status & STATUS_FLUSHED, \
            f"{what}: CONT_STATUS {status:#x} in cycle {env.cycle} while TX B is stopped"
        assert cause == 0, f"{what}: CONT_CAUSE {cause:#x} in cycle {env.cycle}, a second event was recorded"
        await env.cycles(100)
    stall.check_interrupts(f"{what}, {periods} periods later")
    assert not any(task.done() for task in requests), f"{what}: a configuration completion left the stopped TX B"
    env.log.info("%s: %d polls over %d cycles after STALL_TIMEOUT was written again, event by cycle %d",
                 what, polls, env.cycle - written, latest)

    stall.resume()
    await env.wait_for(lambda: all(task.done() for task in requests), 4_000, f"{what}: configuration completions")
    _, dropped = await stall.wait_flushed(what)
    assert dropped == BEHIND, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {BEHIND}"
    timeout = (await bar0(env.b, REG_STALL_TIMEOUT))[0]
    marker = (await bar0(env.b, REG_SPAD))[0]
    assert (timeout, marker) == (STALL_US, MARKER), \
        f"{what}: STALL_TIMEOUT {timeout}, SPAD0 {marker:#x} after the stall: side B was reset again"
    late = [number for number in stall.delivered(mark) if number]
    assert not late, f"{what}: write(s) {late} behind the stalled one sent after the event"
    stall.check_interrupts(f"{what}, after the partner resumed")
    cause = (await bar0(env.a, REG_CONT_CAUSE))[0]
    assert cause == 0, f"{what}: CONT_CAUSE {cause:#x} after the partner resumed"
    await reenumerate(env, env.b)
    await stall.finish(what)


async def poll_cause(env, side, until, seen):
    """BAR0 reads of CONT_CAUSE until cycle until, each kept as (issued, answered, value)."""
    while env.cycle < until:
        issued = env.cycle
        cause = (await bar0(side, REG_CONT_CAUSE))[0]
        seen.append((issued, env.cycle, cause))
        await env.cycles(40)


@cocotb.test()
@with_context
async def test_stall_condition_rearmed_by_link_down(dut):
    """TX B stops inside a write and its partner keeps tready low through a link down and up of side B. Once host
    B has enabled BAR0 and written STALL_TIMEOUT again, with its configuration completions waiting at the egress,
    a second stall event is recorded within STALL_TIMEOUT plus 1 us, because the link down re-armed the stall
    condition. The first completion is then on the port as a single beat, so after the partner resumes exactly
    it and the one chosen to follow it leave TX B, and the bridge re-arms with the six writes counted."""
    what = "TX B stopped through a link down"
    env = await start(dut, "stall_rearm_link_agate", watchdog=600_000)
    stall = MidWriteStall(env, env.b, 1)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)
    env.fail({env.b: EVENT_LINK_DOWN})
    await env.cycles(100)
    await env.a.host.bar0_write(REG_CONT_CAUSE, [CONT_VALID])
    env.recover(env.b)
    await env.cycles(100)

    env.model.cont.pending = True
    received = len(env.b.ctrl.rx_log)
    requests = await reprogram_while_stalled(env, env.b)
    tags = [tlp.tag for _, tlp in env.b.ctrl.rx_log[received:] if tlp is not None and tlp.fmt_type == TlpType.CFG_WRITE_0]
    assert len(tags) == len(requests), f"{what}: configuration write tags {tags} taken on RX B"
    # STALL_TIMEOUT is 0 until its write, and the completions may have waited since before it, so the event
    # may come at once
    earliest = env.cycle
    latest = earliest + (STALL_US + 1) * CYCLES_PER_US + 64
    seen = []
    poller = cocotb.start_soon(poll_cause(env, env.a, latest + 400, seen))
    beat, follow = env.held_port(env.b)
    assert beat == "single", f"{what}: TX B holds a {beat} beat after the writes, expected the first completion"
    env.stall_event(env.b, latest, follow=follow)
    resumed = len(env.b.ctrl.tx_log)
    env.model.cont.pending = True
    await env.cycles(latest - env.cycle + 1)
    env.model.now = env.cycle
    env.model.cont.pending = False
    env.model.cont.unannounced_reset()
    await poller
    want = CONT_VALID | EVENT_STALL | CONT_FAILED_B
    recorded = [(issued, answered) for issued, answered, cause in seen if cause & ~CONT_HAS_HEADER == want]
    other = [cause for _, _, cause in seen if cause and cause & ~CONT_HAS_HEADER != want]
    missed = [issued for issued, _, cause in seen if not cause and issued > latest]
    assert recorded, f"{what}: no second stall event recorded by cycle {latest + 400}"
    assert not other, f"{what}: CONT_CAUSE {other[0]:#x} after the link came back"
    assert not missed, f"{what}: no second stall event yet for a read sent in cycle {missed[0]}, latest {latest}"
    await env.wait_for(lambda: len(stall.event_interrupts()) >= 3, INTERRUPT_LIMIT, f"{what}: third MSI-X on TX A")
    seen = stall.event_interrupts()
    assert seen == [EVENT_VECTOR_RESET] * 3, f"{what}: MSI-X writes {seen} on TX A for the stall, the link down and the second stall"

    stall.resume()
    await env.wait_for(lambda: all(task.done() for task in requests), 4_000, f"{what}: configuration requests settled")
    _, dropped = await stall.wait_flushed(what)
    assert dropped == BEHIND, f"{what}: CONT_DROPPED {dropped} once the flush finished, expected {BEHIND}"
    delivered = stall.delivered(mark)
    assert not delivered, f"{what}: write(s) {delivered} of the stall completed on TX B"
    # the completion on the port is a single beat, so the one chosen to follow it is sent too
    sent = [tlp.tag for _, tlp in env.b.ctrl.tx_log[resumed:] if tlp is not None and tlp.is_completion() and tlp.tag in tags]
    assert sent == tags[:2], f"{what}: completions with tags {sent} on TX B after the second event, expected {tags[:2]}"
    await reenumerate(env, env.b)
    await check_record(env.a, EVENT_STALL, "B", what)
    await stall.finish(what)


async def piece_stall(env, beats_taken, what, microseconds):
    """A 512-byte read of host A directly behind the stalled write on TX B, with nothing else queued; returns the
    stall and the pieces on TX B up to re-arm."""
    await env.set_read_timeout(env.a, microseconds)
    stall = MidWriteStall(env, env.b, beats_taken, behind=0, mixed=False, read_first=True)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)
    await stall.resume_and_rearm(what, mark, traffic=False)
    pieces = [(cycle, tlp) for cycle, tlp in env.b.ctrl.tx_log[mark:]
              if tlp is not None and (tlp.fmt, tlp.type) in PIECE_READS]
    return stall, pieces


async def probe_tags(env, what, probe, until):
    """From cycle probe, 32 reads of host A of 64 bytes whose pieces the far completer holds; returns the held
    requests once all 32 pieces have left TX B or cycle until has passed."""
    await env.cycles(probe - env.cycle)
    far = env.b.mem
    far.answer = Answer(hold_after=0)
    first = len(far.requests)
    handles = [env.a.host.window_read(1, place_offset((1, 1), 0x1_0000 + 0x1000 * number), 64)
               for number in range(SHORT_TAGS)]
    await env.wait_for(lambda: len(far.requests) - first >= SHORT_TAGS - 1, 2_000, f"{what}: 31 probe pieces")
    await env.wait_for(lambda: len(far.requests) - first >= SHORT_TAGS, until - env.cycle,
                       f"{what}: the 32nd probe piece")
    return far.requests[first:], handles


async def release_probe(env, what, held, handles):
    far = env.b.mem
    far.answer = Answer()
    for request in held:
        far.release(request)
    await env.wait_for(lambda: all(handle.finished for handle in handles), 4_000, f"{what}: probe answers")
    kinds = {answer_kind(handle) for handle in handles}
    assert kinds == {"data"}, f"{what}: probe reads answered {kinds}"
    await after_rearm_traffic(env, writes=20, reads=6)


@cocotb.test()
@with_context
async def test_stall_drops_chosen_piece_and_holds_its_tag(dut):
    """A's 512-byte read follows the stalled write directly, and TX B stops on the write's second-to-last beat,
    so its piece is dropped whether or not the egress had chosen it. The piece never leaves, the read gets one
    CA, and its tag stays held for its timeout counted from the event and its quarantine: with side B's
    Extended Tag Field Enable clear, 32 held reads after re-arm get 31 tags until then, and the 32nd piece
    leaves with the missing tag after more than 2T and by 2(T + T/8) from the event."""
    what = "piece behind the middle beat of the stalled write"
    microseconds = 20
    period = microseconds * CYCLES_PER_US
    env = await start(dut, "stall_chosen_piece_zircon", watchdog=400_000, ext_tag=(True, False))
    stall, pieces = await piece_stall(env, STALLED_BEATS - 2, what, microseconds)
    assert not pieces, f"{what}: {len(pieces)} read piece(s) on TX B before the probe, the first {pieces[0][1].summary()}"

    # The probe pieces are held at the far completer until the latest cycle the tag may return, and are
    # released before their own timeout
    free_low = stall.earliest + 2 * period
    free_high = stall.latest + 2 * (period * 9 // 8) + TAG_SLACK
    probe = free_high - period + 500
    assert env.cycle < probe and probe < free_low, f"{what}: re-armed in cycle {env.cycle}, too late for the probe"
    held, handles = await probe_tags(env, what, probe, free_high + 200)
    last = held[-1]
    tags = [request.tag for request in held[:-1]]
    assert len(set(tags)) == SHORT_TAGS - 1 and last.tag not in tags, \
        f"{what}: probe tags {tags} and then {last.tag}"
    assert free_low < last.cycle <= free_high, \
        f"{what}: tag {last.tag} taken again in cycle {last.cycle}, the event from {stall.earliest} to " \
        f"{stall.latest} gives {free_low + 1} to {free_high}"
    env.log.info("%s: tag %d taken again %d cycles after the latest event cycle", what, last.tag,
                 last.cycle - stall.latest)
    await release_probe(env, what, held, handles)


@cocotb.test()
@with_context
async def test_stall_sends_chosen_piece_behind_last_beat(dut):
    """The same read, with TX B stopped on the write's last beat: the piece chosen to follow the write leaves
    when the partner resumes, with side B's Requester ID from before the event, and the read still gets one
    CA. The far completer answers the piece, the bridge drops that completion and frees the tag, so 32 held
    reads after re-arm get all 32 tags within 2,000 cycles, long before the piece's timeout."""
    what = "piece behind the last beat of the stalled write"
    microseconds = 20
    period = microseconds * CYCLES_PER_US
    env = await start(dut, "stall_sent_piece_garnet", watchdog=400_000, ext_tag=(True, False))
    stall, pieces = await piece_stall(env, STALLED_BEATS - 1, what, microseconds)
    address = segment_base(env.a, 1, 1) + 0x6_0000
    assert len(pieces) == 1 and pieces[0][1].address == address, \
        f"{what}: read pieces {[tlp.summary() for _, tlp in pieces]} on TX B, expected one at {address:#x}"
    issued, piece = pieces[0]
    served = [request for request in env.b.mem.requests if request.tlp.tag == piece.tag and request.cycle >= issued]
    assert served, f"{what}: the far completer was not asked for {piece.summary()}"
    await env.wait_for(lambda: served and served[0].finished is not None and env.b.ctrl.rx_idle(), 2_000,
                       f"{what}: the far answer to the piece taken on RX B")

    held, handles = await probe_tags(env, what, env.cycle, env.cycle + 2_000)
    tags = [request.tag for request in held]
    assert sorted(tags) == list(range(SHORT_TAGS)), f"{what}: probe tags {tags}"
    assert held[-1].cycle < issued + period, \
        f"{what}: the 32nd probe piece left in cycle {held[-1].cycle}, the piece was sent in cycle {issued}"
    env.log.info("%s: piece sent in cycle %d with tag %d, which left again in cycle %d", what, issued, piece.tag,
                 next(request.cycle for request in held if request.tag == piece.tag))
    await release_probe(env, what, held, handles)


# GRANTS ACROSS THE STALL RESET
class HeldRequests:
    """Configuration reads that the stalled host queues on grants from before the event while its RX stream is
    paused. RX takes them only after the function reset has ended, so the model decides them then."""

    def __init__(self, env, side, count):
        self.env = env
        self.side = side
        self.tlps = [side.host.config_tlp(TlpType.CFG_READ_0, CFG_ID) for _ in range(count)]
        self.items = []
        self.answers = {}
        self.dispatch = env.dispatch
        env.dispatch = self.hook

    def hook(self, ctrl, frame, item):
        if any(item.tlp is tlp for tlp in self.tlps):
            self.items.append(item)
            ctrl.queue_rx(frame, item.tlp)
            return None
        return self.dispatch(ctrl, frame, item)

    def send(self):
        ctrl = self.side.ctrl
        ctrl.rx_gaps(0)
        ctrl.source.pause = True
        for tlp in self.tlps:
            self.side.host.send(tlp)

    def release(self):
        """The model decides the reads in RX order, each gets its waiter, and RX B runs again."""
        env = self.env
        del env.dispatch
        name = self.side.name
        for item in self.items:
            tlp = item.tlp
            key = (int(tlp.requester_id), tlp.tag)
            env.scoreboard.wait_completion(name, tlp.requester_id, tlp.tag,
                                           lambda completion, key=key: self.answers.__setitem__(key, completion))
            outcome = env.model.receive(name, item)
            outcome.rx_tlp = tlp
            outcome.source = name
            env.scoreboard.expect(name, outcome)
        self.side.ctrl.source.pause = False


@cocotb.test()
@with_context
async def test_stall_requests_on_old_grants_after_reset(dut):
    """TX B stops after the header of a write from A. Host B queues eight configuration reads on grants it
    received before the stall, and its controller holds them until the stall's function reset has ended. The
    controller never sees that reset, so it keeps its unused grants, and the bridge keeps counting them: the
    reads are taken after the reset and answered once the partner resumes, and no controller ever holds more
    than 32 unused grants."""
    what = "requests on old grants across a stall of TX B"
    env = await start(dut, "stall_old_grants_lapis", watchdog=600_000)
    watch = GrantWatch(env)
    stall = MidWriteStall(env, env.b, 1, mixed=False)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()

    ctrl = env.b.ctrl
    before = ctrl.grants
    assert before >= OLD_GRANT_READS, f"{what}: controller B holds {before} unused grants before the stall"
    requests = HeldRequests(env, env.b, OLD_GRANT_READS)
    requests.send()
    await env.cycles(1)
    assert ctrl.grants == before - OLD_GRANT_READS and not ctrl.pending_np, \
        f"{what}: controller B holds {ctrl.grants} unused grants after queueing {OLD_GRANT_READS} reads on {before}"
    latest = await stall.stalled(what)
    assert env.cycle > latest + INITIATED_RESET_CYCLES + 40, f"{what}: released in cycle {env.cycle}, too early"
    queued = [tlp for tlp in requests.tlps if getattr(tlp, "rx_cycle", None) is not None]
    assert not queued, f"{what}: {len(queued)} read(s) taken on RX B while the controller held them"

    requests.release()
    await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in requests.tlps), 1_000,
                       f"{what}: reads taken on RX B after the reset")
    await stall.resume_and_rearm(what, mark)
    await env.wait_for(lambda: len(requests.answers) == OLD_GRANT_READS, 2_000, f"{what}: answers to the reads")
    statuses = [None if completion is None else completion.status for completion in requests.answers.values()]
    assert statuses == [CplStatus.SC] * OLD_GRANT_READS, f"{what}: reads answered with {statuses}"
    watch.stop()
    assert max(watch.most.values()) <= MAX_UNUSED_GRANTS, f"{what}: unused grants {watch.most}, more than {MAX_UNUSED_GRANTS}"
    env.check()


# A WRITE CHOSEN BEHIND THE HELD LAST BEAT, WITH THE POSTED QUEUE FULL
CHOSEN_FILL_WRITES = 40
ONE_BEAT_BYTES = 64
CHOSEN_FILL_CYCLES = 150  # for RX A to take what the P queue holds, well before a STALL_TIMEOUT of 1 us
LEAD_CYCLES = 40  # from the RX take of the first write behind to the others, time for it to be chosen
BEHIND_LIMIT = 4_000  # from the event to RX A taking the rest of the writes behind


class FullQueueBehind(QueueFilled):
    """As QueueFilled, and RX A must take the rest of the writes behind once the stall event has come."""

    fill_cycles = CHOSEN_FILL_CYCLES

    def behind_all_taken(self):
        return all(getattr(tlp, "rx_end", None) is not None for tlp in self.behind)

    async def live_host_not_held(self, what):
        await self.env.wait_for(self.behind_all_taken, BEHIND_LIMIT,
                                f"{what}: the writes behind taken on RX A{self.progress()}")
        await super().live_host_not_held(what)


class ChosenFullQueueStall(FullQueueBehind, PeerBetweenStall):
    """TX B takes every beat of a 256-byte write from A but the last, and host A sends more writes toward B than
    the P queue holds, so the first of them is chosen to follow the held beat and RX A holds the rest when the
    stall event comes. With lead, host A first sends a write of that many bytes alone, and the others once it has
    been chosen."""

    def __init__(self, env, microseconds, sizes, lead=None):
        super().__init__(env, [], ([lead] if lead else []) + sizes, beats_taken=STALLED_BEATS - 1)
        self.microseconds = microseconds
        self.lead = lead

    async def send_behind(self, first):
        env = self.env
        if self.lead:
            lead = self.near.host.window_write(0, self.offset(first),
                                               bytes(env.rng.getrandbits(8) for _ in range(self.lead)))
            self.behind.append(lead)
            await env.wait_for(lambda: getattr(lead, "rx_end", None) is not None, 1_000,
                               f"the first write behind taken on RX {self.near.name}")
            await env.cycles(LEAD_CYCLES)
            first += 1
        await super().send_behind(first)


@cocotb.test()
@with_context
async def test_stall_with_write_chosen_behind_last_beat_and_full_queue(dut):
    """STALL_TIMEOUT is 1 us. TX B takes every beat of a 256-byte write from A but the last, and host A sends 40
    writes of 1 to 16 DW toward B, the first of them chosen to follow the held beat and more than the P queue
    holds. From the stall event on RX A takes the rest of them, and host A's 300 one-DW writes sent while
    contained and its BAR0 read behind them complete while TX B stays stopped. Once the partner resumes, the held
    write and the chosen one complete and every other write is counted."""
    what = "TX B stopped on the last beat with a write chosen behind and the P queue full"
    env = await start(dut, "stall_chosen_full_queue_spinel", watchdog=200_000)
    sizes = [4 * env.rng.randint(1, 16) for _ in range(CHOSEN_FILL_WRITES)]
    await stall_probe_round(env, what, ChosenFullQueueStall(env, 1, sizes))
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_stall_with_write_waiting_behind_last_beat_then_full_queue(dut):
    """STALL_TIMEOUT is 2 us. TX B holds the last beat of a 256-byte write from A with the 64-byte write behind it
    chosen, and host A then sends 40 one-beat writes toward B, more than the P queue holds, before the stall event
    comes. The outcome is that of the test above."""
    what = "TX B stopped on the last beat with a 64-byte write chosen, then the P queue filled"
    env = await start(dut, "stall_chosen_then_full_moonstone", watchdog=200_000)
    sizes = [4 * env.rng.randint(1, 16) for _ in range(CHOSEN_FILL_WRITES)]
    await stall_probe_round(env, what, ChosenFullQueueStall(env, 2, sizes, lead=ONE_BEAT_BYTES))
    await env.quiesce()
    env.check()
