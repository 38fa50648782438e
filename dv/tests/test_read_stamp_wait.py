from dataclasses import dataclass

import cocotb
from cocotbext.pcie.core.tlp import CplStatus, TlpType

from tb.controller import CREDIT_WIDTH
from tb.env import Env
from tb.memory import Answer
from tb.model import CYCLES_PER_US, SEG_SHIFTS

MAKE_TARGET = "make test MODULE=test_read_stamp_wait"
PERIOD_US = 1  # CPL_TIMEOUT, its minimum
PERIOD = PERIOD_US * CYCLES_PER_US
TAGS = 128
READ_SIZE = 32
READ_STRIDE = 0x40
LAST_READ_GAP = 48  # cycles between the other pieces on TX Y and the answered read
# A completion may wait behind the writes received before it and be delayed by later ones, but once every write
# of the run and every synthesized answer has started on TX X it has nothing left to wait for.
HOLD_BOUND = 2_000
QUIET_WAIT = 30_000  # cycles watched with nothing on either RX, in the variant that sends no more writes
EXTRA_WRITES = 64  # writes sent after a held completion, to see whether retirement lets it go
WATCHDOG = 80_000
NEAR_CPL_CREDITS = {"cplh": 8, "cpld": 128}  # finite completion credit on TX X in the variants that hold it
CREDIT_GAP = 32  # cycles from the last write started to the completion credit returned

# window 0 translates below 4 GB and window 1 above
SEGMENTS = {0: (5, 0x0000_0000_7100_0000), 1: (2, 0x0000_0070_0000_0000)}
READ_BASE = 0x2_0000
WRITE_BASE = 0x6_0000


# SETUP
@dataclass
class Case:
    near: str  # side X, whose host reads
    writes: int  # one-beat writes from host Y behind the answered completion
    release_after: int  # cycles from the first synthesized answer to the answered completion
    split: bool = False  # four reads of up to 4 KB at far MRRS 128 instead of 127 one-piece reads
    credit_held: bool = False  # completion credit on TX X withheld from before the timeouts until after the writes
    quiet: bool = False  # nothing at all is sent after the writes

    @property
    def label(self):
        reads = "split reads" if self.split else "one-piece reads"
        credit = ", completion credit held" if self.credit_held else ""
        return f"X = {self.near}, {reads}, {self.writes} writes {self.release_after} cycles into the timeouts{credit}"


async def start(dut, seed, case):
    env = Env(dut, seed=seed, watchdog=WATCHDOG)
    env.backpressure(tx_pause=0.0, rx_gaps=0.0)
    if case.credit_held:
        # finite limits only before the reset, because a limit may only grow afterwards
        env.side(case.near).ctrl.set_credits(infinite=[], **NEAR_CPL_CREDITS)
    await env.reset()
    far_mrrs = 128 if case.split else 512
    await env.enumerate(mps=(256, 256), mrrs=(far_mrrs, far_mrrs), ext_tag=(True, True))
    for side in env.sides:
        for window, (index, base) in SEGMENTS.items():
            await env.program_segment(side, window, index, base)
    await env.quiesce()
    return env


class CompletionCreditHold:
    """Keeps back the completion credit returns of one controller and lets its other classes return as usual."""

    KINDS = ("cplh", "cpld")

    def __init__(self, env, side):
        self.env = env
        self.ctrl = side.ctrl
        self.held = []
        self.active = True
        cocotb.start_soon(self.run())

    async def run(self):
        # Returns are taken out every cycle, and each is queued at least two cycles before it falls due.
        while self.active:
            kept = [item for item in self.ctrl.returns if item[1] not in self.KINDS]
            if len(kept) != len(self.ctrl.returns):
                self.held += [item for item in self.ctrl.returns if item[1] in self.KINDS]
                self.ctrl.returns.clear()
                self.ctrl.returns.extend(kept)
            await self.env.cycles(1)

    def release(self):
        self.active = False
        for _, kind, amount in self.held:
            self.ctrl.limit[kind] = (self.ctrl.limit[kind] + amount) % (1 << CREDIT_WIDTH[kind])
        self.held = []
        self.ctrl.drive_credits()
        return self.env.cycle


def place(window, offset):
    return (SEGMENTS[window][0] << SEG_SHIFTS[window]) + offset


def translated(env, side, window, offset):
    address, _ = env.model.translate(side.name, window, side.host.bars[2 + 2 * window] + place(window, offset))
    return address


def key_of(handle):
    return int(handle.request.requester_id), handle.request.tag


def write_starts(side, mark):
    return [cycle for cycle, tlp in side.ctrl.tx_log[mark:] if tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)]


def answer_start(handle):
    return handle.completions[0].offered if handle.completions else None


# ANSWER CHECKS
def abort_problems(handle):
    answers = handle.completions
    if [(tlp.fmt_type, tlp.status) for tlp in answers] != [(TlpType.CPL, CplStatus.CA)]:
        return [f"answered {[tlp.summary() for tlp in answers]}, expected one Cpl with CA"]
    cpl = answers[0]
    if cpl.byte_count & 0xFFF != handle.byte_count & 0xFFF or cpl.lower_address != handle.first_byte & 0x7F or cpl.length:
        return [f"Cpl CA {cpl.summary()}, expected Byte Count {handle.byte_count}, Lower Address "
                f"{handle.first_byte & 0x7F:#x} and Length 0"]
    return []


def data_problems(handle, far, far_address):
    if handle.status != CplStatus.SC or any(tlp.fmt_type != TlpType.CPL_DATA for tlp in handle.completions):
        return [f"answered {[tlp.summary() for tlp in handle.completions]}, expected the far data"]
    if bytes(handle.data) != far.mem.read(far_address, handle.byte_count):
        return [f"data of {len(handle.data)} bytes differs from the far memory"]
    return []


def count_problems(near, handles, mark):
    """Exactly one answer per read on TX X, counted on the port and not through the scoreboard."""
    seen = {}
    for _, tlp in near.ctrl.tx_log[mark:]:
        if tlp.is_completion():
            key = (int(tlp.requester_id), tlp.tag)
            seen[key] = seen.get(key, 0) + 1
    problems = []
    for handle in handles:
        count = seen.get(key_of(handle), 0)
        if count != 1 or len(handle.completions) != 1:
            problems.append(f"read tag {handle.request.tag}: {count} completions on TX {near.name}, expected one")
    return problems


# STIMULUS
def read_plan(split):
    """(offset, size) of the dropped reads and of the answered read. Split reads are 4 KB at a far MRRS of 128,
    so 127 pieces take four reads, and otherwise every read is one piece."""
    if split:
        dropped = [(READ_BASE + 0x1000 * number, 0x1000) for number in range(3)] + [(READ_BASE + 0x3000, 0xF80)]
        return dropped, (READ_BASE + 0x4000, READ_SIZE)
    dropped = [(READ_BASE + READ_STRIDE * number, READ_SIZE) for number in range(TAGS - 1)]
    return dropped, (READ_BASE + READ_STRIDE * (TAGS - 1), READ_SIZE)


def slot_counts(cycles, first):
    counts = {}
    for cycle in cycles:
        slot = (cycle - first) * 8 // PERIOD
        counts[slot] = counts.get(slot, 0) + 1
    return [counts.get(slot, 0) for slot in range(max(counts) + 1)]


async def issue_reads(env, near, far, split):
    """Reads from host X whose pieces the far completer drops, then one whose completion is held until released."""
    dropped, (answered_offset, answered_size) = read_plan(split)
    answered_address = translated(env, near, 0, answered_offset)

    def policy(tlp):
        return Answer(latency=1, hold_after=0) if tlp.address == answered_address else Answer(drop=True)

    far.mem.policy = policy
    first_request = len(far.mem.requests)
    handles = [near.host.window_read(0, place(0, offset), size) for offset, size in dropped]
    await env.wait_for(lambda: len(far.mem.requests) - first_request >= TAGS - 1, 4_000,
                       f"{TAGS - 1} pieces on TX {far.name}")
    await env.cycles(LAST_READ_GAP)
    answered = near.host.window_read(0, place(0, answered_offset), answered_size)
    await env.wait_for(lambda: len(far.mem.requests) - first_request >= TAGS, 2_000, "the answered piece")
    requests = far.mem.requests[first_request:]
    request = next(item for item in requests if item.tlp.address == answered_address)
    return handles, answered, request, requests, answered_address


def send_writes(env, far, count, offset):
    """One-beat posted writes from host Y toward side X, queued back to back on RX Y."""
    for _ in range(count):
        size = 4 * env.rng.randint(1, 16)
        far.host.window_write(0, place(0, WRITE_BASE + offset), bytes(env.rng.getrandbits(8) for _ in range(size)))
        offset += 0x40
    return offset


# CASE
async def trace(env, near, handles, answered, write_mark, stop):
    """Progress on TX X, logged as it happens, because a failing assertion ends the simulation without a result."""
    writes = answers = 0
    while not stop():
        started = len(write_starts(near, write_mark))
        finished = sum(handle.finished for handle in handles)
        if started // 8 != writes // 8 or finished // 16 != answers // 16:
            env.log.info("cycle %d: %d later writes and %d synthesized answers started on TX %s, answered read %s",
                         env.cycle, started, finished, near.name,
                         f"offered in cycle {answer_start(answered)}" if answered.finished else "waiting")
        writes, answers = started, finished
        await env.cycles(1)


async def stamp_case(env, case):
    """Host X has 128 pieces out toward side Y. All but the last time out, the last is answered some cycles after
    the first synthesized answer starts on TX X, and host Y then sends writes back to back on the RX stream of
    that completion. Returns the failures found."""
    near = env.side(case.near)
    far = near.peer
    label = case.label
    failures = []
    await env.set_read_timeout(near, PERIOD_US, all_ones=False)
    await env.quiesce()
    mark = len(near.ctrl.tx_log)

    # reads and timeouts
    handles, answered, request, requests, answered_address = await issue_reads(env, near, far, case.split)
    hold = CompletionCreditHold(env, near) if case.credit_held else None
    credit_back = None
    tags = sorted(item.tlp.tag for item in requests)
    env.log.info("%s: pieces on TX %s in cycles %d to %d, per eighth of T %s, answered piece tag %d in cycle %d, "
                 "highest tag %d", label, far.name, requests[0].cycle, requests[-1].cycle,
                 slot_counts([item.cycle for item in requests], requests[0].cycle), request.tlp.tag, request.cycle,
                 tags[-1])
    await env.wait_for(lambda: any(handle.completions for handle in handles), 2 * PERIOD,
                       "the first synthesized answer")
    burst_start = min(answer_start(handle) for handle in handles if handle.completions)
    await env.cycles(case.release_after)
    env.log.info("cycle %d: first synthesized answer offered in cycle %d, completion released", env.cycle, burst_start)

    # completion, then the run of writes behind it
    far.mem.release(request)
    await env.wait_for(lambda: request.sent, 200, "the held completion on RX")
    completion = request.sent[0][1]
    write_mark = len(near.ctrl.tx_log)
    offset = send_writes(env, far, case.writes, 0)
    done = []
    cocotb.start_soon(trace(env, near, handles, answered, write_mark, lambda: done))
    await env.wait_for(lambda: getattr(completion, "rx_cycle", None) is not None, 2_000, "the completion taken on RX")
    taken = completion.rx_cycle
    if taken - request.cycle >= PERIOD:
        failures.append(f"{label}: stimulus: completion taken on RX {far.name} in cycle {taken}, not under T after "
                        f"its piece in cycle {request.cycle}")

    # wait for the answer, bounded from the last write, the credit return and the last synthesized answer
    settled = None
    deadline = None
    while not answered.finished or settled is None:
        starts = write_starts(near, write_mark)
        if hold is not None and credit_back is None and len(starts) >= case.writes:
            await env.cycles(CREDIT_GAP)
            credit_back = hold.release()
            continue
        if settled is None and len(starts) >= case.writes and all(handle.finished for handle in handles):
            settled = max([taken, credit_back or 0] + starts[:case.writes] + [answer_start(handle) for handle in handles])
            deadline = settled + HOLD_BOUND
        if deadline is not None and env.cycle > deadline:
            break
        if env.cycle > taken + 20_000:
            failures.append(f"{label}: writes or synthesized answers not all started by cycle {env.cycle}")
            break
        await env.cycles(1)

    done.append(True)
    starts = write_starts(near, write_mark)[:case.writes]
    last_timeout = max((answer_start(handle) for handle in handles if handle.completions), default=None)
    stimulus = (f"stimulus: {len(handles) + 1} reads from host {near.name} in {len(requests)} pieces on TX {far.name} "
                f"in cycles {requests[0].cycle} to {requests[-1].cycle}, all dropped but tag {request.tlp.tag} (piece "
                f"in cycle {request.cycle}), synthesized CA answers on TX {near.name} from cycle {burst_start} to "
                f"{last_timeout}, the completion taken on RX {far.name} in cycle {taken}, then {case.writes} one-beat "
                f"writes back to back on RX {far.name}, started on TX {near.name} from cycle "
                f"{starts[0] if starts else None} to {starts[-1] if starts else None}"
                + (f", completion credit returned in cycle {credit_back}" if credit_back else ""))
    if answered.finished:
        offered = answer_start(answered)
        passed = sum(cycle < offered for cycle in starts)
        env.log.info("RESULT %s: %s; answer offered on TX %s in cycle %d, %d cycles after the completion, after %d of "
                     "the %d later writes had started, bound in cycle %d (%s)", label, stimulus, near.name, offered,
                     offered - taken, passed, case.writes, deadline, MAKE_TARGET)
        if deadline is None or offered > deadline:
            failures.append(f"{label}: {stimulus}; expected: the answer offered by cycle {deadline}; seen: offered in "
                            f"cycle {offered}")
    else:
        seen = f"{stimulus}; expected: the answer offered by cycle {deadline}; seen: no answer by cycle {env.cycle}"
        if case.quiet:
            # nothing else arrives on either RX
            quiet_from = env.cycle
            while not answered.finished and env.cycle < quiet_from + QUIET_WAIT:
                await env.cycles(16)
            seen += (f", and none in {env.cycle - quiet_from} more quiet cycles" if not answered.finished else
                     f", offered in cycle {answer_start(answered)} with nothing more sent")
        else:
            # more writes, to see whether retirement lets the completion go
            send_writes(env, far, EXTRA_WRITES, offset)
            try:
                await env.wait_for(lambda: answered.finished, 4_000 + 4 * EXTRA_WRITES, "the answer")
            except AssertionError:
                seen += f", and none {4_000 + 4 * EXTRA_WRITES} cycles after {EXTRA_WRITES} more writes were sent"
            else:
                more = write_starts(near, write_mark)[case.writes:]
                before = sum(cycle < answer_start(answered) for cycle in more)
                seen += (f", offered in cycle {answer_start(answered)} once {before} of {EXTRA_WRITES} more writes "
                         f"had started")
        failures.append(f"{label}: {seen}")
        env.log.info("RESULT %s (%s)", failures[-1], MAKE_TARGET)

    # one answer per read, from the specification and the far memory
    if answered.finished:
        await env.quiesce()
        for handle in handles:
            failures += [f"{label}: read tag {handle.request.tag}: {text}" for text in abort_problems(handle)]
        failures += [f"{label}: answered read: {text}" for text in data_problems(answered, far, answered_address)]
        failures += [f"{label}: {text}" for text in count_problems(near, handles + [answered], mark)]
    return failures


def late_answer_errors(env):
    """The scoreboard times every synthesized answer against its timeout window without regard to credit. The
    specification bounds the answer only while TX X has completion credit, so with the credit held these errors
    are taken out and counted."""
    errors = env.scoreboard.errors
    late = [text for text in errors if "synthesized answer to" in text and "offered in cycle" in text]
    env.scoreboard.errors = [text for text in errors if text not in late]
    return late


async def run_case(dut, seed, case):
    env = await start(dut, seed, case)
    failures = await stamp_case(env, case)
    if case.credit_held:
        env.log.info("%s: %d synthesized answers later than their window while completion credit was held",
                     case.label, len(late_answer_errors(env)))
    try:
        env.check()
    except AssertionError as error:
        failures.append(str(error))
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)


# TESTS
@cocotb.test()
async def test_stamp_wait_40_writes(dut):
    await run_case(dut, "stamp_heron", Case("A", 40, 0))


@cocotb.test()
async def test_stamp_wait_70_writes(dut):
    await run_case(dut, "stamp_avocet", Case("A", 70, 0))


@cocotb.test()
async def test_stamp_wait_100_writes(dut):
    await run_case(dut, "stamp_curlew", Case("A", 100, 0))


@cocotb.test()
async def test_stamp_wait_100_writes_late_in_timeouts(dut):
    await run_case(dut, "stamp_godwit", Case("A", 100, 400))


@cocotb.test()
async def test_stamp_wait_100_writes_side_b(dut):
    await run_case(dut, "stamp_dunlin", Case("B", 100, 40))


@cocotb.test()
async def test_stamp_wait_split_100_writes(dut):
    await run_case(dut, "stamp_stint", Case("A", 100, 0, split=True))


@cocotb.test()
async def test_stamp_wait_split_70_writes_between_steps(dut):
    await run_case(dut, "stamp_knot", Case("A", 70, 60, split=True))


@cocotb.test()
async def test_stamp_wait_credit_held_70_writes_side_b(dut):
    await run_case(dut, "stamp_turnstone", Case("B", 70, 100, credit_held=True))


@cocotb.test()
async def test_stamp_wait_credit_held_100_writes(dut):
    await run_case(dut, "stamp_redshank", Case("A", 100, 100, credit_held=True))


@cocotb.test()
async def test_stamp_wait_writes_stop_nothing_after(dut):
    """The writes stop and nothing else arrives on either RX while the answer is awaited."""
    await run_case(dut, "stamp_sanderling", Case("A", 100, 100, credit_held=True, quiet=True))


@cocotb.test()
async def test_stamp_wait_64_writes(dut):
    await run_case(dut, "stamp_plover", Case("A", 64, 0))


@cocotb.test()
async def test_stamp_wait_credit_held_64_writes(dut):
    await run_case(dut, "stamp_ruff", Case("A", 64, 100, credit_held=True))


@cocotb.test()
async def test_stamp_wait_70_writes_mid_timeouts(dut):
    await run_case(dut, "stamp_whimbrel", Case("A", 70, 200))
