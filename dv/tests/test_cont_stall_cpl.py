import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus

from tb.controller import DEFAULT_CREDITS
from tb.memory import Answer
from tb.model import (
    EVENT_LINK_DOWN, EVENT_STALL, REG_CNT_UNEXP_CPL, REG_CONT_CAUSE, REG_CONT_DROPPED, REG_CONT_STATUS, REG_ERR_CAUSE,
    REG_ID,
    REG_STALL_TIMEOUT, STATUS_CONTAINED, STATUS_FLUSHED, split_read,
)
from tb.msg_model import EVENT_VECTOR_RESET, REG_SPAD
from tb.scoreboard import CONDITION_LATENCY, EVENT_LATENCY, PIECE_READS
from test_cont import (
    PAGE, PLACES, after_rearm_traffic, answer_kind, bar0, check_dropped, check_record, clear_record, place_offset,
    reenumerate, segment_base, set_all_ones, start, with_context,
)
from test_msg import Vectors, msix_control, posted_write_tlp

CYCLES_PER_US = 575
FAR_MRRS = 512  # side A's Max_Read_Request_Size, which splits host B's reads into pieces
READ_BASE = 0x2_0000  # one page per read of host B, so a piece names its read by its page
PROBE_BASE = 0x6_0000  # host A's writes toward B while contained
PROBE_WRITES = 48
PROBE_LIMIT = 2_000  # host A's TLPs sent while contained, and the BAR0 read behind them
ORPHAN_LIMIT = 8_000  # the far completions for host B's orphaned pieces
FLUSH_LIMIT = 2_000
LATE_LIMIT = 10 * CYCLES_PER_US  # polls for a stall event that missed its window
POLL_GAP = 8  # cycles between a CONT_STATUS poll's answer and the next poll
POLL_SLACK = 40  # poll spacing and the RX and decode cycles of a BAR0 read
# The specification bounds no path from a far completion to the answer it completes, so this bound comes from the
# ports. test_answer_path_unstalled measured 20 to 26 cycles from RX A taking the last beat of the far completion
# that completes a read of host B to the first completion of the bridge's answer being presented on an idle TX B,
# and checks every sample against this value, which adds 6 cycles for loads it did not try. The answer can be
# chosen no later than it is presented, so a stall wait begun by it starts within this many cycles of that beat.
ANSWER_PATH = 32
RESUME_CYCLES = 300
TAG_PROBE_READS = 32
TAG_PROBE_BYTES = 2_048  # four pieces each, so the probe needs all 128 tags of direction BA
TAG_PROBE_LIMIT = 3_000
TAGS = 128

# Beat on TX B when the event comes, and the answer TLPs that must then finish there once the partner takes
# beats again after an egress stall: the TLP on the port, and behind a last beat the one chosen to follow it
HOLDS = {"middle": 1, "last": 2, "header": 1, "single": 2}
# Sizes of the reads answered in full before the event, and the far latency of every piece but the first read's.
# With late, the one answer behind the one on TX B reaches B's egress about 1.2 us after TX B took its header.
# With pages, the answers toward B are 16 completions of 256 bytes each.
FULL_SIZES = {
    "mixed": (4, 12, 64, 100, 128, 256, 320, 512, 640),
    "light": (4, 12, 64, 100, 128),
    "late": (64,),
    "pages": (PAGE,),
    "spaced": (64,),
}
FAR_LATENCY = {"mixed": (40, 200), "light": (20, 80), "late": (700, 700), "pages": (20, 60)}
# With spaced, the answers toward B reach B's egress one at a time, the first about 1,000 cycles after TX B took
# the last header and one more every 300 cycles
SPACED_FIRST = 1_000
SPACED_GAP = 300
ANSWER_BEATS = 5  # one 256-byte completion toward B, header and four payload beats


# RX WATCH
class RxWatch:
    """Edges at which RX of a side had a beat offered and not taken."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.run = 0
        self.run_from = None
        self.longest = 0
        self.longest_from = None
        self.last_taken = None
        self.taken_from = len(side.ctrl.rx_log)
        self.stopped = False
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        edge = RisingEdge(self.env.dut.i_clk)
        bus = self.side.ctrl.rx_bus
        while not self.stopped:
            await edge
            valid = bus.tvalid.value.binstr == "1"
            ready = bus.tready.value.binstr == "1"
            if valid and not ready:
                if not self.run:
                    self.run_from = self.env.cycle
                self.run += 1
                if self.run > self.longest:
                    self.longest, self.longest_from = self.run, self.run_from
                continue
            self.run = 0
            if valid:
                self.last_taken = self.env.cycle

    def stop(self):
        self.stopped = True

    def describe(self):
        name = self.side.name
        taken = len(self.side.ctrl.rx_log) - self.taken_from
        text = f"RX {name} took {taken} TLP(s) since TX B was held, its last beat in cycle {self.last_taken}"
        if self.run:
            text += f", and has offered a beat without ready since cycle {self.run_from} ({self.run} cycles)"
        return text + f"; longest wait {self.longest} cycles from cycle {self.longest_from}"


# ANSWERS HELD TOWARD B
class PlannedRead:
    """A read of host B through a window, answered by side A's far completer."""

    def __init__(self, env, number, place, start, size, group):
        self.number = number
        self.place = place
        self.offset = READ_BASE + PAGE * number + start
        self.size = size
        self.group = group  # first, full (answered before the event) or held (pieces held at the completer)
        self.low = segment_base(env.b, *place) + self.offset
        self.high = self.low + size
        self.handle = None

    def send(self, host):
        self.handle = host.window_read(self.place[0], place_offset(self.place, self.offset), self.size)

    @property
    def tag(self):
        return self.handle.request.tag

    @property
    def pieces(self):
        tlp = self.handle.request
        return len(split_read(tlp.address, tlp.length, tlp.first_be, tlp.last_be, FAR_MRRS))

    def completed_at(self, far, mark):
        """Cycle in which RX A took the last beat of the far completion that completed the read's last piece, or
        None while a piece has not completed. The bridge's answer can be chosen for TX B no earlier."""
        served = [request for request in far.requests[mark:] if self.low <= request.tlp.address < self.high]
        if len(served) < self.pieces or any(request.finished is None for request in served):
            return None
        ends = [getattr(request.sent[-1][1], "rx_end", None) for request in served]
        return None if None in ends else max(ends)


async def poll_status(env, until, seen):
    """CONT_STATUS reads from host A until cycle until, each kept as (issued, answered, contained)."""
    while env.cycle < until:
        issued = env.cycle
        status = (await bar0(env.a, REG_CONT_STATUS))[0]
        seen.append((issued, env.cycle, bool(status & STATUS_CONTAINED)))
        await env.cycles(POLL_GAP)


class AnswerStall:
    """Host B has up to 32 reads outstanding toward A, one for each grant it holds, and side A's far completer
    answers them so that the bridge's answers to B queue at B's egress while B's partner holds tready low with the
    given beat on TX B.
    The first read is answered at once, a group behind it in full before the event, and the last group only in
    part, its other completions held until after the event. Side B then fails by an egress stall or a link down,
    and host A keeps sending: the held far completions, window writes toward B, BAR0 accesses and a window read
    toward B."""

    def __init__(self, env, hold, code, microseconds=2, full=19, held=12, all_ones=False, load="mixed"):
        self.env = env
        self.hold = hold
        self.code = code
        self.microseconds = microseconds
        self.all_ones = all_ones
        self.load = load
        self.counts = (full, held)
        self.problems = []
        self.reads = []
        self.after_event = False
        self.header_cycle = None
        self.offered = None
        self.boundary = None
        self.mark_b = None
        self.mark_a = None
        self.far_mark = None
        self.sent_cycle = None
        self.events_view = None
        self.events_mark = None
        self.watch = None
        self.what = f"{'egress stall' if code == EVENT_STALL else 'link down'} of B, {hold} beat of an answer on TX B"

    # SETUP
    def plan(self):
        env = self.env
        rng = env.rng
        full, held = self.counts
        sizes = FULL_SIZES[self.load]
        self.reads.append(PlannedRead(env, 0, (0, 2), 0, 256, "first"))
        for number in range(1, 1 + full + held):
            group = "full" if number <= full else "held"
            size = rng.choice(sizes) if group == "full" else rng.choice((512, 1024, 2048, PAGE))
            start = 0 if size == PAGE else rng.randrange((PAGE - size) // 4 + 1) * 4
            self.reads.append(PlannedRead(env, number, rng.choice(PLACES), start, size, group))

    def read_of(self, tlp):
        for read in self.reads:
            if read.low <= tlp.address < read.high:
                return read
        return None

    def policy(self, tlp):
        """Far completer of side A: how it answers each piece of host B's reads until the event."""
        read = self.read_of(tlp)
        if read is None or self.after_event:
            return None
        rng = self.env.rng
        far = self.env.a.mem
        if read.group == "first":
            if self.hold == "single":
                return Answer(latency=(4, 6), status=CplStatus.UR)
            return Answer(latency=(4, 6), split=0)
        if self.load == "spaced":
            latency = SPACED_FIRST + SPACED_GAP * (read.number - 1)
        else:
            latency = FAR_LATENCY[self.load]
        if read.group == "full":
            return Answer(latency=latency, split=0 if self.load == "pages" else rng.choice((64, 128, 0)))
        parts = len(far.completion_for(tlp, Answer(split=64)))
        return Answer(latency=latency, split=64, hold_after=rng.randrange(parts))

    async def prepare(self):
        env = self.env
        self.events_view = Vectors(env.a)
        await self.events_view.program(EVENT_VECTOR_RESET)
        await msix_control(env.a)
        await set_all_ones(env.a, self.all_ones)
        if self.code == EVENT_STALL:
            await env.b.host.bar0_write(REG_STALL_TIMEOUT, [self.microseconds])
        env.b.ctrl.tx_pause(0)
        env.a.mem.policy = self.policy
        await env.quiesce()
        errors = (await bar0(env.a, REG_ERR_CAUSE))[0], (await bar0(env.a, REG_CNT_UNEXP_CPL))[0]
        assert errors == (0, 0), f"{self.what}: ERR_CAUSE and CNT_UNEXP_CPL of side A {errors} before the test"
        self.events_mark = self.events_view.mark()
        self.plan()

    # HOLD
    async def hold_tx(self):
        """B's partner stops taking beats with the planned beat of the first answer on TX B, or before that
        answer is presented at all, and host B's reads are sent."""
        env = self.env
        ctrl = env.b.ctrl
        host = env.b.host
        if self.hold in ("middle", "last"):
            taken = 2 if self.hold == "middle" else ANSWER_BEATS - 1
            stopper = cocotb.start_soon(ctrl.hold_tx_after(taken, "the first answer toward B"))
        else:
            await bar0(env.b, REG_ID)
            ctrl.sink.pause = True
            ctrl.tx_bus.tready.value = 0
            self.header_cycle = ctrl.tx_start
        self.mark_b = len(ctrl.tx_log)
        self.mark_a = len(env.a.ctrl.tx_log)
        self.far_mark = len(env.a.mem.requests)
        self.watch = RxWatch(env, env.a)
        if self.hold not in ("middle", "last"):
            await env.cycles(2)
            assert ctrl.tx_bus.tvalid.value.binstr != "1", f"{self.what}: TX B presents a TLP before host B's reads"
        self.sent_cycle = env.cycle
        for read in self.reads:
            read.send(host)
        if self.hold in ("middle", "last"):
            await stopper
            await env.cycles(1)
            self.header_cycle = ctrl.tx_start
            header = ctrl.tx_beats[0][0]
        else:
            bus = ctrl.tx_bus
            await env.wait_for(lambda: bus.tvalid.value.binstr == "1" and env.cycle > self.sent_cycle + 2, 2_000,
                               f"{self.what}: first answer on TX B")
            await env.cycles(1)
            self.offered = ctrl.tx_offered
            header = bus.tdata.value.integer
        if self.code == EVENT_STALL:
            env.model.cont.pending = True
        tag = header >> 72 & 0xFF
        assert tag == self.reads[0].tag, \
            f"{self.what}: TX B holds an answer with tag {tag}, expected the first read's tag {self.reads[0].tag}"

    async def answers_queued(self):
        """Before the event, RX A takes every far completion that the completer sends while TX B is held, and host
        B's reads are all taken on RX B."""
        env = self.env
        far = env.a.mem
        answered = [read for read in self.reads if read.group != "held"]

        def settled():
            if not all(getattr(read.handle.request, "rx_end", None) is not None for read in self.reads):
                return False
            for read in answered:
                served = [request for request in far.requests[self.far_mark:]
                          if read.low <= request.tlp.address < read.high]
                if len(served) < read.pieces or any(request.finished is None for request in served):
                    return False
            return all(job.held for job in far.jobs) and env.a.ctrl.rx_idle()

        begin = env.cycle
        while not settled():
            if env.cycle >= self.settle_by(begin):
                raise AssertionError(f"{self.what}: far completions before the event not seen within "
                                     f"{env.cycle - begin} cycles{env.first_errors()}; {self.watch.describe()}")
            await env.cycles(1)
        if self.code == EVENT_STALL:
            far.pause()
            await env.wait_for(env.a.ctrl.rx_idle, 200, f"{self.what}: RX A idle before the event window")
        held = sum(1 for job in far.jobs if job.held)
        sent = sum(len(request.sent) for request in far.requests)
        env.log.info("%s: %d far completions taken on RX A while TX B was held, %d pieces held at the completer, "
                     "longest RX A wait %d cycles", self.what, sent, held, self.watch.longest)

    def settle_by(self, begin):
        """Last cycle for the far completions before the event, 150 cycles ahead of the earliest stall event."""
        if self.code != EVENT_STALL:
            return begin + 4_000
        bounds = self.wait_bounds()
        start = bounds[0] if bounds is not None else max(self.header_cycle, self.env.cycle)
        return start + self.microseconds * CYCLES_PER_US - 150

    def wait_bounds(self):
        """(low, high) cycles between which the stall wait of B began, or None while nothing waits at B's egress.
        The wait begins at the later of the last header TX B took and the first answer that can be chosen behind
        it: the first answer itself while its header waits on the port, and otherwise an answer to another read.
        Such an answer can be chosen no earlier than RX A took the far completion that completed its read, and no
        later than ANSWER_PATH cycles after that or, for the first answer, than the cycle it was presented."""
        waiting = self.hold in ("header", "single")
        reads = self.reads if waiting else self.reads[1:]
        done = [cycle for cycle in (read.completed_at(self.env.a.mem, self.far_mark) for read in reads)
                if cycle is not None]
        if not done:
            return None
        low = min(done)
        high = low + ANSWER_PATH
        if waiting:
            high = min(high, self.offered)
        return max(self.header_cycle, low), max(self.header_cycle, high)

    # EVENT
    async def event(self):
        if self.code == EVENT_STALL:
            await self.stall_event()
        else:
            self.env.fail({self.env.b: EVENT_LINK_DOWN})
            self.boundary = self.env.cycle + 1 + EVENT_LATENCY
        await check_record(self.env.a, self.code, "B", self.what)
        await self.env.wait_for(self.interrupts, 4_000, f"{self.what}: MSI-X on TX A")
        self.check_interrupts()

    async def stall_event(self):
        """The stall event comes more than STALL_TIMEOUT after the wait of B began and at most 1 us more, where the
        wait begins at the later of the last header on TX B and the first answer waiting at B's egress. The model
        takes it at the earliest cycle, and nothing moves on RX A or RX B while it may come."""
        env = self.env
        period = self.microseconds * CYCLES_PER_US
        bounds = self.wait_bounds()
        assert bounds is not None, f"{self.what}: no answer can wait at B's egress before the event window"
        start_low, start_high = bounds
        earliest = start_low + period
        latest = start_high + period + CYCLES_PER_US
        assert env.cycle < earliest - 100, f"{self.what}: ready for the event in cycle {env.cycle}, earliest {earliest}"
        if self.load == "spaced":
            self.check_spacing()
        seen = []
        poller = cocotb.start_soon(poll_status(env, latest + 400, seen))
        await env.cycles(earliest - env.cycle)
        beat, follow = env.held_port(env.b)
        assert beat == self.hold, f"{self.what}: TX B holds a {beat} beat at cycle {earliest}"
        env.stall_event(env.b, latest, follow=follow)
        env.model.cont.pending = True
        await env.cycles(latest - env.cycle + 1)
        beat, _ = env.held_port(env.b)
        assert beat == self.hold, \
            f"{self.what}: TX B held a {self.hold} beat at cycle {earliest} and a {beat} beat at {env.cycle}"
        env.model.now = env.cycle
        env.model.cont.pending = False
        env.model.cont.unannounced_reset()
        await poller
        self.boundary = latest + CONDITION_LATENCY
        first = next(((issued, answered) for issued, answered, contained in seen if contained), None)
        while first is None and env.cycle < latest + LATE_LIMIT:
            issued = env.cycle
            status = (await bar0(env.a, REG_CONT_STATUS))[0]
            seen.append((issued, env.cycle, bool(status & STATUS_CONTAINED)))
            if status & STATUS_CONTAINED:
                first = issued, env.cycle
            await env.cycles(40)
        arrivals = [cycle for cycle, tlp in env.a.ctrl.rx_log if tlp is not None and tlp.is_completion()]
        arrived = max(arrivals, default=None)
        env.log.info("%s: last header on TX B in cycle %d, wait begun in cycles %d to %d, last far completion "
                     "taken on RX A in cycle %s, event window %d to %d, first poll showing it sent in cycle %s",
                     self.what, self.header_cycle, start_low, start_high, arrived, earliest, latest, first)
        assert first is not None, f"{self.what}: no containment by cycle {env.cycle} while TX B was held"
        # A stall event out of its window is reported at the end, so that the rest of the round still runs. The
        # model has taken it in the window, so the polls that disagree are scoreboard errors too.
        early = [answered for _, answered, contained in seen if contained and answered < earliest]
        missed = [issued for issued, _, contained in seen if not contained and issued > latest]
        if early:
            self.problems.append(
                f"stall event seen by cycle {early[0]}, before cycle {earliest}, where the wait of B began in cycle "
                f"{start_low} at the earliest (last header on TX B in cycle {self.header_cycle})")
        if missed or first[0] > latest + POLL_SLACK:
            self.problems.append(
                f"stall event after its window: a poll sent in cycle {max(missed + [latest])} found the bridge "
                f"not contained and the first that found it contained was sent in cycle {first[0]}, where the last "
                f"header on TX B was taken in cycle {self.header_cycle}, the wait of B began by cycle {start_high} "
                f"and STALL_TIMEOUT is {self.microseconds} us, so the window ends in cycle {latest}. The last far "
                f"completion was taken on RX A in cycle {arrived}")

    def check_spacing(self):
        """The spaced answers must complete one at a time after the last header on TX B, the last so late that a
        wait counted from it would end after the window of the first."""
        far = self.env.a.mem
        done = sorted(read.completed_at(far, self.far_mark) for read in self.reads[1:])
        gaps = [later - earlier for earlier, later in zip(done, done[1:])]
        assert done[0] > self.header_cycle and min(gaps) >= SPACED_GAP // 2, \
            f"{self.what}: answers toward B completed on RX A in cycles {done} after the last header on TX B in " \
            f"cycle {self.header_cycle}, expected one every {SPACED_GAP} cycles after it"
        assert done[-1] - done[0] > ANSWER_PATH + CYCLES_PER_US, \
            f"{self.what}: the last spaced answer completed {done[-1] - done[0]} cycles after the first, too soon " \
            f"to tell a wait counted from the last"

    def interrupts(self):
        return self.events_view.seen(self.events_mark)

    def check_interrupts(self):
        seen = self.interrupts()
        assert seen == [EVENT_VECTOR_RESET], \
            f"{self.what}: MSI-X writes {seen} on TX A, expected one on vector {EVENT_VECTOR_RESET}"

    # LIVE HOST WHILE TX B IS HELD
    async def live_host(self):
        """With TX B still held, side A's completer sends the completions it held, and host A sends window writes
        toward B, a scratchpad write and read and a window read toward B. RX A must take all of it, the BAR0 read
        and the window read must be answered, and the orphaned completions must be dropped without a log."""
        env = self.env
        far = env.a.mem
        host = env.a.host
        rng = env.rng
        self.after_event = True
        far.resume()
        for request in far.requests:
            far.release(request)

        marker = rng.getrandbits(32) | 1
        writes = []

        def write(number):
            size = 4 * rng.randint(1, 64)
            writes.append(host.window_write(0, place_offset((0, 2), PROBE_BASE + 0x100 * number),
                                            bytes(rng.getrandbits(8) for _ in range(size))))

        sent = env.cycle
        for number in range(PROBE_WRITES // 2):
            write(number)
        spad = posted_write_tlp(env.a, REG_SPAD, [marker])
        host.send(spad)
        window_read = host.window_read(1, place_offset((1, 1), 0x7_0000), 512)
        for number in range(PROBE_WRITES // 2, PROBE_WRITES):
            write(number)
        spad_read = cocotb.start_soon(bar0(env.a, REG_SPAD))
        tlps = writes + [spad, window_read.request]

        def done():
            return spad_read.done() and window_read.finished and all(
                getattr(tlp, "rx_end", None) is not None for tlp in tlps)

        for _ in range(PROBE_LIMIT):
            if done():
                break
            await env.cycles(1)
        taken = sum(1 for tlp in tlps if getattr(tlp, "rx_end", None) is not None)
        assert done(), \
            f"{self.what}: host A held, RX A took {taken} of the {len(tlps)} TLPs sent in cycle {sent} and the " \
            f"BAR0 read {'was' if spad_read.done() else 'was not'} answered within {PROBE_LIMIT} cycles; " \
            f"{self.watch.describe()}"
        answered = env.cycle - sent
        value = spad_read.result()[0]
        assert value == marker, f"{self.what}: SPAD0 of side A reads {value:#x} after a write of {marker:#x}"
        kind = answer_kind(window_read)
        want = "ones" if self.all_ones else "CA"
        assert kind == want, f"{self.what}: window read of host A while contained answered {kind}, expected {want}"

        try:
            await env.wait_for(lambda: not far.jobs and env.a.ctrl.rx_idle(), ORPHAN_LIMIT,
                               f"{self.what}: the held far completions taken on RX A")
        except AssertionError as error:
            left = sum(len(job.pending) for job in far.jobs)
            raise AssertionError(f"{error}; {left} far completion(s) not yet sent; {self.watch.describe()}") from error
        env.log.info("%s: host A's %d TLPs taken and answered %d cycles after they were queued, the far completions "
                     "%d cycles after, longest RX A wait %d cycles", self.what, len(tlps), answered,
                     env.cycle - sent, self.watch.longest)

        cause = (await bar0(env.a, REG_ERR_CAUSE))[0]
        unexpected = (await bar0(env.a, REG_CNT_UNEXP_CPL))[0]
        assert (cause, unexpected) == (0, 0), \
            f"{self.what}: ERR_CAUSE {cause:#x} and CNT_UNEXP_CPL {unexpected} on side A after the orphaned completions"
        late = [(cycle, tlp) for cycle, tlp in env.a.ctrl.tx_log[self.mark_a:]
                if cycle > self.boundary and (tlp.fmt, tlp.type) in PIECE_READS and self.read_of(tlp) is not None]
        assert len(late) <= 2, \
            f"{self.what}: {len(late)} piece(s) of host B's reads left TX A after the event, the first in cycle " \
            f"{late[0][0]}: {late[0][1].summary()}"

        status = (await bar0(env.a, REG_CONT_STATUS))[0]
        assert status & STATUS_CONTAINED, f"{self.what}: CONT_STATUS {status:#x}, not contained"
        if self.code == EVENT_STALL:
            assert not status & STATUS_FLUSHED, \
                f"{self.what}: CONT_STATUS {status:#x}, flush finished while an answer waits on TX B"
        done_b = env.b.ctrl.tx_log[self.mark_b:]
        assert not done_b, f"{self.what}: {len(done_b)} TLP(s) completed on TX B while its partner took nothing"

    # PARTNER RESUMES
    async def resume(self):
        """After a stall the TLP on the port, and behind a last beat the one chosen to follow it, finish on TX B.
        After a link down nothing from before the event is sent there."""
        env = self.env
        ctrl = env.b.ctrl
        if self.code == EVENT_LINK_DOWN:
            await self.wait_flushed()
            env.recover(env.b)
        ctrl.sink.pause = False
        await env.cycles(RESUME_CYCLES)
        sent = [tlp for _, tlp in ctrl.tx_log[self.mark_b:]]
        tags = {read.tag for read in self.reads}
        summary = [tlp.summary() for tlp in sent]
        if self.code == EVENT_LINK_DOWN:
            assert not sent, f"{self.what}: TLPs {summary} on TX B after the link came back"
        else:
            want = HOLDS[self.hold]
            assert len(sent) == want, f"{self.what}: {len(sent)} TLP(s) {summary} on TX B after the partner resumed, " \
                                      f"expected {want}"
            assert sent[0].tag == self.reads[0].tag, f"{self.what}: TX B sent {summary}, the first read's answer first"
            stray = [tlp.summary() for tlp in sent if not tlp.is_completion() or tlp.tag not in tags]
            assert not stray, f"{self.what}: TLPs {stray} on TX B that answer none of host B's reads"
            await self.wait_flushed()
        self.watch.stop()

    async def wait_flushed(self):
        env = self.env
        begin = env.cycle
        while env.cycle - begin < FLUSH_LIMIT:
            status = (await bar0(env.a, REG_CONT_STATUS))[0]
            if status & STATUS_FLUSHED:
                assert status & STATUS_CONTAINED, \
                    f"{self.what}: CONT_STATUS {status:#x}, re-armed before the arm writes"
                dropped = (await bar0(env.a, REG_CONT_DROPPED))[0]
                assert dropped == PROBE_WRITES, \
                    f"{self.what}: CONT_DROPPED {dropped} once the flush finished, expected the {PROBE_WRITES} " \
                    f"writes host A sent while contained"
                return
            await env.cycles(20)
        raise AssertionError(f"{self.what}: flush not finished {FLUSH_LIMIT} cycles later{env.first_errors()}")

    # RE-ARM
    async def rearm(self):
        env = self.env
        await reenumerate(env, env.b)
        await check_record(env.a, self.code, "B", self.what)
        self.check_interrupts()
        value = await check_dropped(env, env.a, self.what)
        assert value == PROBE_WRITES, f"{self.what}: CONT_DROPPED {value}, expected {PROBE_WRITES}"
        env.a.mem.policy = None
        await clear_record(env)
        await env.rearm()
        await self.tag_probe()
        await after_rearm_traffic(env, writes=20, reads=6)

    async def tag_probe(self):
        """Every tag of direction BA came back, those of the orphaned pieces by their far completions: 32 reads of
        2 KB from host B, held at side A's completer, must put 128 pieces with distinct tags on TX A."""
        env = self.env
        far = env.a.mem
        far.answer = Answer(hold_after=0)
        first = len(far.requests)
        handles = [env.b.host.window_read(0, place_offset((0, 2), 0x4_0000 + TAG_PROBE_BYTES * number),
                                          TAG_PROBE_BYTES) for number in range(TAG_PROBE_READS)]
        try:
            await env.wait_for(lambda: len(far.requests) - first >= TAGS, TAG_PROBE_LIMIT,
                               f"{self.what}: {TAGS} probe pieces on TX A")
        except AssertionError as error:
            raise AssertionError(f"{error}; {len(far.requests) - first} left TX A") from error
        tags = {request.tag for request in far.requests[first:]}
        assert len(tags) == TAGS, f"{self.what}: probe pieces used {len(tags)} distinct tags, expected {TAGS}"
        far.answer = Answer()
        for request in far.requests[first:]:
            far.release(request)
        await env.wait_for(lambda: all(handle.finished for handle in handles), 6_000, f"{self.what}: probe answers")
        kinds = {answer_kind(handle) for handle in handles}
        assert kinds == {"data"}, f"{self.what}: probe reads answered {kinds}"

    async def run(self):
        await self.prepare()
        await self.hold_tx()
        await self.answers_queued()
        await self.event()
        await self.live_host()
        await self.resume()
        try:
            await self.rearm()
        except AssertionError as error:
            if not self.problems:
                raise
            self.problems.append(str(error))
        assert not self.problems, f"{self.what}: " + "; ".join(self.problems)


# ANSWER PATH WITH TX B FREE
class PathProbe:
    """Host B's reads answered by side A's far completer while TX B takes every beat. For each read whose first
    answer completion found TX B idle, a sample is the cycles from RX A taking the last beat of the far completion
    that completed the read to that completion being presented on TX B."""

    def __init__(self, env):
        self.env = env
        self.samples = []  # (cycles, load, size, status)

    async def round(self, load, count, errors=False, serial=False):
        env = self.env
        far = env.a.mem
        rng = env.rng
        far_mark = len(far.requests)
        tx_mark = len(env.b.ctrl.tx_log)
        reads = []
        for number in range(count):
            size = rng.choice(FULL_SIZES[load])
            start = 0 if size == PAGE else rng.randrange((PAGE - size) // 4 + 1) * 4
            reads.append(PlannedRead(env, number, rng.choice(PLACES), start, size, "full"))
        # a UR answer only for reads of one piece, so the far completion that ends the read is known
        failing = {read.number for read in reads
                   if errors and read.low // FAR_MRRS == (read.high - 1) // FAR_MRRS and rng.random() < 0.4}

        def policy(tlp):
            read = next((read for read in reads if read.low <= tlp.address < read.high), None)
            if read is None:
                return None
            if read.number in failing:
                return Answer(latency=FAR_LATENCY[load], status=CplStatus.UR)
            return Answer(latency=FAR_LATENCY[load], split=0 if load == "pages" else rng.choice((64, 128, 0)))

        far.policy = policy
        for read in reads:
            read.send(env.b.host)
            if serial:
                await env.wait_for(lambda: read.handle.finished, 4_000, f"path probe: {load} read {read.number}")
        await env.wait_for(lambda: all(read.handle.finished for read in reads), 20_000, f"path probe: {load} reads")
        far.policy = None
        await env.quiesce()

        spans = []
        for cycle, tlp in env.b.ctrl.tx_log[tx_mark:]:
            beats = 1 + ((tlp.length + 15) // 16 if tlp.has_data() else 0)
            spans.append((tlp.offered, cycle + beats - 1, tlp))
        for read in reads:
            done = read.completed_at(far, far_mark)
            assert done is not None, f"path probe: {load} read {read.number} answered without its far completions"
            first = next(span for span in spans if span[2] is read.handle.completions[0])
            offered = first[0]
            busy = any(span is not first and span[0] <= offered - 1 and span[1] >= done - 2 for span in spans)
            if not busy:
                status = "UR" if read.handle.status == CplStatus.UR else answer_kind(read.handle)
                self.samples.append((offered - done, load, read.size, status))


# IDLE LINK, ONE WRITE WAITING FOR CREDIT
class IdleCreditWait:
    """TX B has taken no header for longer than STALL_TIMEOUT plus 1 us when one window write from host A toward
    B arrives while B's partner advertises no posted header credit. The credit comes back hold cycles after it
    was withdrawn, fewer than STALL_TIMEOUT, so the write waits at B's egress for less than the timeout."""

    def __init__(self, env, microseconds, hold):
        self.env = env
        self.microseconds = microseconds
        self.hold = hold
        self.seen = []
        self.watch_until = None
        self.what = f"idle TX B then one write waiting {hold} cycles for posted credit"

    async def run(self):
        env = self.env
        ctrl = env.b.ctrl
        period = self.microseconds * CYCLES_PER_US
        vectors = Vectors(env.a)
        await vectors.program(EVENT_VECTOR_RESET)
        await msix_control(env.a)
        await env.b.host.bar0_write(REG_STALL_TIMEOUT, [self.microseconds])
        ctrl.tx_pause(0)
        await env.quiesce()
        events_mark = vectors.mark()

        # idle link
        idle_from = max(cycle for cycle, _ in ctrl.tx_log)
        await env.wait_for(lambda: env.cycle > idle_from + period + CYCLES_PER_US + 100 and not ctrl.returns,
                           2 * period + 2 * CYCLES_PER_US, f"{self.what}: TX B idle")
        tx_mark = len(ctrl.tx_log)
        assert max(cycle for cycle, _ in ctrl.tx_log) == idle_from, f"{self.what}: TX B took a header while idle"

        # credit withheld
        self.watch_until = env.cycle + 4 * period
        poller = cocotb.start_soon(self.poll_while())
        ctrl.set_credits(ph=0)
        withheld = env.cycle
        data = bytes(env.rng.getrandbits(8) for _ in range(64))
        write = env.a.host.window_write(0, place_offset((0, 2), PROBE_BASE), data)
        await env.wait_for(lambda: getattr(write, "rx_end", None) is not None, 400, f"{self.what}: write on RX A")
        taken = write.rx_end
        await env.cycles(withheld + self.hold - env.cycle)
        assert len(ctrl.tx_log) == tx_mark and not ctrl.tx_beats, \
            f"{self.what}: TX B took a TLP without posted header credit"
        ctrl.set_credits(ph=DEFAULT_CREDITS["ph"])
        await env.wait_for(lambda: len(ctrl.tx_log) > tx_mark, 200, f"{self.what}: the write on TX B")
        header = ctrl.tx_log[tx_mark][0]
        assert header - taken < period, \
            f"{self.what}: RX A took the write in cycle {taken} and TX B its header in cycle {header}, a wait of " \
            f"STALL_TIMEOUT or more"

        # no event
        self.watch_until = header + period + CYCLES_PER_US + 200
        await poller
        contained = [issued for issued, _, status in self.seen if status]
        env.log.info("%s: TX B idle from cycle %d, write taken on RX A in cycle %d and on TX B in cycle %d, %d polls "
                     "to cycle %d", self.what, idle_from, taken, header, len(self.seen), env.cycle)
        assert not contained, \
            f"{self.what}: CONT_STATUS contained in the poll sent in cycle {contained[0]}, with TX B idle from cycle " \
            f"{idle_from}, the write taken on RX A in cycle {taken} and on TX B in cycle {header}"
        cause = (await bar0(env.a, REG_CONT_CAUSE))[0]
        assert cause == 0, f"{self.what}: CONT_CAUSE {cause:#x}, expected no event"
        seen = vectors.seen(events_mark)
        assert not seen, f"{self.what}: MSI-X writes {seen} on TX A, expected none"
        await env.quiesce()
        env.check()

    async def poll_while(self):
        env = self.env
        while env.cycle < self.watch_until:
            issued = env.cycle
            status = (await bar0(env.a, REG_CONT_STATUS))[0]
            self.seen.append((issued, env.cycle, bool(status & STATUS_CONTAINED)))
            await env.cycles(POLL_GAP)


async def answer_round(env, hold, code, **options):
    await AnswerStall(env, hold, code, **options).run()


@cocotb.test()
@with_context
async def test_stall_in_middle_of_answer_toward_b(dut):
    """TX B stops with the second payload beat of host B's first answer on its port and the answers to nineteen
    more reads queued behind it, and B stalls after 2 us. Host A is never held: RX A takes the held far
    completions, which are dropped without a log, host A's writes toward B, which are counted, its scratchpad
    write and read, and a window read toward B, which gets a CA. Once the partner resumes only the answer on the
    port finishes."""
    env = await start(dut, "answer_stall_middle_cobalt", watchdog=300_000)
    await answer_round(env, "middle", EVENT_STALL)


@cocotb.test()
@with_context
async def test_stall_on_last_beat_of_answer_with_next_chosen(dut):
    """TX B stops with the last beat of host B's first answer on its port, so the next answer is chosen behind it,
    and B stalls after 2 us, with side A in all-ones mode. Host A is never held, and once the partner resumes the
    answer on the port and the one chosen behind it finish, and nothing else."""
    env = await start(dut, "answer_stall_last_amber", watchdog=300_000)
    await answer_round(env, "last", EVENT_STALL, all_ones=True)


@cocotb.test()
@with_context
async def test_stall_with_answer_header_not_taken(dut):
    """TX B stops before host B's first answer is presented, so its header waits on the port untaken with the other
    answers queued behind it, and B stalls after 2 us. Host A is never held, and once the partner resumes only
    the answer on the port finishes."""
    env = await start(dut, "answer_stall_header_slate", watchdog=300_000)
    await answer_round(env, "header", EVENT_STALL)


@cocotb.test()
@with_context
async def test_stall_with_one_beat_answer_not_taken(dut):
    """Side A's completer answers host B's first read with UR, so the bridge's answer is one Cpl of one beat, which
    waits on TX B untaken with other answers queued behind it, and B stalls after 1 us. Host A is never held, and
    once the partner resumes that Cpl and the answer chosen to follow it finish, and nothing else."""
    env = await start(dut, "answer_stall_single_jade", watchdog=300_000)
    await answer_round(env, "single", EVENT_STALL, microseconds=1, full=10, held=8, load="light")


@cocotb.test()
@with_context
async def test_stall_with_page_answers_queued_toward_b(dut):
    """As the middle-beat stall, with eight 4 KB reads of host B answered in full before the event, so that 128
    completions of 256 bytes wait toward B behind the one on the port, and four more 4 KB reads held in part at
    the completer. RX A must take every far completion before and after the event."""
    env = await start(dut, "answer_stall_pages_basalt", watchdog=300_000, rx_gaps=0)
    await answer_round(env, "middle", EVENT_STALL, full=8, held=4, load="pages")


@cocotb.test()
@with_context
async def test_stall_timer_with_one_answer_reaching_egress_late(dut):
    """TX B stops with the middle beat of host B's first answer on its port, and host B's only other read is
    answered by side A's completer 700 cycles after its piece, so that answer reaches B's egress about 1.2 us after
    TX B took its last header. Nothing waits at B's egress before it, so the stall event must come more than
    STALL_TIMEOUT of 2 us and at most 3 us and ANSWER_PATH after RX A took that far completion, and the round then
    goes on as the other stalls."""
    env = await start(dut, "answer_stall_late_flint", watchdog=300_000)
    await answer_round(env, "middle", EVENT_STALL, full=1, held=0, load="late")


@cocotb.test()
@with_context
async def test_link_down_with_answers_held_toward_b(dut):
    """The same held answers toward B with the middle beat, the last beat and the untaken header of the first
    answer on TX B, each ended by a link down of B instead of a stall. Host A is never held, the flush finishes
    while the link is down, and nothing from before the event leaves TX B after the link returns."""
    env = await start(dut, "answer_link_down_quartz", watchdog=400_000)
    for hold in ("middle", "last", "header"):
        await answer_round(env, hold, EVENT_LINK_DOWN)


@cocotb.test()
@with_context
async def test_stall_timer_counts_from_first_of_spaced_answers(dut):
    """TX B stops with the middle beat of host B's first answer on its port and nothing waiting behind it. The
    answers to five more reads then reach B's egress one at a time, the first about 1,000 cycles after TX B took
    its last header and one more every 300 cycles. With STALL_TIMEOUT of 3 us the stall event must come within
    3 us plus 1 us and ANSWER_PATH of the first of them, so the later answers do not postpone it, and not before
    3 us after the first, and the round then goes on as the other stalls."""
    env = await start(dut, "answer_stall_spaced_onyx", watchdog=300_000)
    await answer_round(env, "middle", EVENT_STALL, microseconds=3, full=5, held=0, load="spaced")


@cocotb.test()
@with_context
async def test_idle_link_then_write_waiting_for_credit_raises_no_event(dut):
    """TX B takes no header for STALL_TIMEOUT of 2 us plus 1 us and more, then host A sends one 64-byte window write
    toward B while B's partner advertises no posted header credit, and gives it back 900 cycles later. The write
    waits at B's egress for less than STALL_TIMEOUT, so CONT_STATUS polled from A every few cycles until 2 us plus
    1 us after TX B took it never reads contained, CONT_CAUSE stays clear and no MSI-X write comes."""
    env = await start(dut, "idle_credit_wait_opal", watchdog=100_000)
    await IdleCreditWait(env, microseconds=2, hold=900).run()


@cocotb.test()
@with_context
async def test_answer_path_unstalled(dut):
    """Host B's reads are answered by side A's far completer with the loads of the stall tests while TX B takes
    every beat: in bursts of 24 mixed, 8 page, 24 light and 4 late reads, one read at a time, and with a UR answer
    for some light reads of one piece. Every answer whose first completion found TX B idle must be presented within ANSWER_PATH cycles of
    RX A taking the far completion that completed its read, and at least 40 such answers must be seen."""
    env = await start(dut, "answer_path_pyrite", watchdog=400_000)
    env.b.ctrl.tx_pause(0)
    probe = PathProbe(env)
    await probe.round("mixed", 24)
    await probe.round("pages", 8)
    await probe.round("light", 24, errors=True)
    await probe.round("mixed", 24, serial=True)
    await probe.round("pages", 4, serial=True)
    await probe.round("light", 16, errors=True, serial=True)
    await probe.round("late", 4)
    samples = probe.samples
    assert len(samples) >= 40, f"answer path: {len(samples)} answers found TX B idle, expected at least 40"
    worst = max(samples)
    statuses = sorted({status for *_, status in samples})
    env.log.info("answer path: %d samples, %d to %d cycles, answers %s; worst %s", len(samples),
                 min(samples)[0], worst[0], statuses, worst)
    over = [sample for sample in samples if sample[0] > ANSWER_PATH]
    assert not over, f"answer path: {len(over)} answers presented more than ANSWER_PATH ({ANSWER_PATH}) cycles " \
                     f"after their read completed on RX A, the worst {worst}"
    env.check()
