import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Edge, FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.pcie.core.tlp import CplStatus, TlpType

from tb.env import CLOCK_PS, Env
from tb.memory import Answer
from tb.model import (
    CAUSE_UNEXPECTED_CPL, CFG_DEVICE_CONTROL, CYCLES_PER_US, DEVSTS_COR, ERR_VALID, REG_CNT_MALFORMED,
    REG_CNT_SEG_DROP, REG_ERR_CAUSE, REG_ERR_HDR0, SEG_SHIFTS,
)
from tb.tlp_stream import TnbTlp, header_dwords, tlp_diff

MAKE_TARGET = "make test MODULE=test_read_timeout"
FREE_CLOCK_TARGET = "make test MODULE=test_read_timeout FREE_CLOCK=1"
PERIODS = (1, 7, 10)  # CPL_TIMEOUT values in microseconds run per cycle
LONG_PERIOD = 50_000
MIDDLE_PERIOD = 5_000
SHORT_PERIOD = 10
JUST_UNDER = 48  # the far completer queues the completion this many cycles before T
ANSWER_DELAY = 32  # cycles from a lone timeout to its answer offered on TX X
SHORT_TAGS = 32

# window 0 translates below 4 GB and window 1 above, so pieces leave with both header forms
SEGMENTS = {0: (5, 0x0000_0000_7100_0000), 1: (2, 0x0000_0070_0000_0000)}


# SETUP
async def start(dut, seed, watchdog, mps=(256, 256), mrrs=(512, 512), ext_tag=(True, True), credits=None,
                tx_pause=0.0, rx_gaps=0.2):
    if free_clock(dut):
        await align_clock(dut)
    env = Env(dut, seed=seed, watchdog=watchdog)
    env.backpressure(tx_pause=tx_pause, rx_gaps=rx_gaps)
    # limits set before the reset, because a limit may only grow afterwards
    for name, limits in (credits or {}).items():
        getattr(env, name.lower()).ctrl.set_credits(**limits)
    await env.reset()
    await env.enumerate(mps=mps, mrrs=mrrs, ext_tag=ext_tag)
    for side in env.sides:
        for window, (index, base) in SEGMENTS.items():
            await env.program_segment(side, window, index, base)
    await env.quiesce()
    return env


def report(env, text):
    env.log.info("RESULT %s (%s)", text, FREE_CLOCK_TARGET if free_clock(env.dut) else MAKE_TARGET)


def period_cycles(microseconds):
    return microseconds * CYCLES_PER_US


def inside_window(elapsed, microseconds):
    """An answer to a lone timeout: more than T, and at most T + T/8 plus the answer delay, compared in
    whole cycles without rounding T/8."""
    period = period_cycles(microseconds)
    return period < elapsed and 8 * (elapsed - ANSWER_DELAY) <= 9 * period


def window_text(microseconds):
    period = period_cycles(microseconds)
    return f"({period}, {period * 9 / 8:.1f} + {ANSWER_DELAY}]"


def place(window, offset):
    return (SEGMENTS[window][0] << SEG_SHIFTS[window]) + offset


def parts(address, size, boundary):
    """Number of parts of size bytes at address when cut at multiples of boundary."""
    return (address + size - 1) // boundary - address // boundary + 1


# FAR COMPLETER PLANS
class FarPlan:
    """Answers of the far completer chosen by the translated address of each piece."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.far = side.peer
        self.answers = {}
        self.far.mem.policy = self.answer

    def answer(self, tlp):
        return self.answers.pop(tlp.address, None)

    def translate(self, window, offset):
        host_address = self.side.host.bars[2 + 2 * window] + place(window, offset)
        address, _ = self.env.model.translate(self.side.name, window, host_address)
        return address

    def pieces(self, window, offset, size):
        """Translated start of each piece, cut at multiples of side Y's Max_Read_Request_Size."""
        start = self.translate(window, offset) & ~0x3
        end = (self.translate(window, offset) + size + 3) & ~0x3
        size_limit = self.far.state.max_read_request
        cuts = [start]
        while (cuts[-1] // size_limit + 1) * size_limit < end:
            cuts.append((cuts[-1] // size_limit + 1) * size_limit)
        return cuts

    def read(self, window, offset, size, answers=(), **fields):
        """Start a read; answers gives an Answer per piece in address order, missing ones answer normally."""
        pieces = self.pieces(window, offset, size)
        for address, answer in zip(pieces, answers):
            if answer is not None:
                self.answers[address] = answer
        handle = self.side.host.window_read(window, place(window, offset), size, **fields)
        handle.pieces = pieces
        handle.first_far_byte = self.translate(window, offset)
        return handle

    def requests(self, handle):
        """The far completer's record of each piece of a read that has left TX Y, in address order."""
        found = {request.tlp.address: request for request in self.far.mem.requests if request.tlp.address in handle.pieces}
        return [found[address] for address in handle.pieces if address in found]

    def sole_request(self, handle, label):
        """The record of a one-piece read, which must have left TX Y."""
        requests = self.requests(handle)
        assert len(requests) == 1, (f"{label}: {len(requests)} pieces on TX {self.far.name} for a one-piece read, "
                                    f"answered {[tlp.summary() for tlp in handle.completions]}")
        return requests[0]


async def wait_reads(env, handles, limit, what="reads"):
    try:
        await env.wait_for(lambda: all(handle.finished for handle in handles), limit, f"answers to {what}")
    except AssertionError as error:
        waiting = sum(not handle.finished for handle in handles)
        raise AssertionError(f"{error} ({waiting} of {len(handles)} reads unanswered)") from None
    for handle in handles:
        await handle.wait()


def key_of(handle):
    return int(handle.request.requester_id), handle.request.tag


def completions_for(side, handle, mark=0):
    key = key_of(handle)
    return [tlp for _, tlp in side.ctrl.tx_log[mark:]
            if tlp.is_completion() and (int(tlp.requester_id), tlp.tag) == key]


def rx_cycle(side, tlp):
    """Cycle in which a TLP queued on side's RX had its header taken."""
    return next((cycle for cycle, taken in side.ctrl.rx_log if taken is tlp), None)


# ANSWER CHECKS
def synthesized_problems(handle, all_ones, near_mps):
    """The synthesized answer to a read, against the specification's two forms."""
    problems = []
    answers = handle.completions
    if not all_ones:
        kinds = [(tlp.fmt_type, tlp.status) for tlp in answers]
        if kinds != [(TlpType.CPL, CplStatus.CA)]:
            return [f"answer {[tlp.summary() for tlp in answers]}, expected one Cpl with CA"]
        cpl = answers[0]
        if cpl.byte_count != handle.byte_count & 0xFFF or cpl.lower_address != handle.first_byte & 0x7F or cpl.length:
            problems.append(f"Cpl CA {cpl.summary()}, expected Byte Count {handle.byte_count} and Lower Address "
                            f"{handle.first_byte & 0x7F:#x}")
        return problems
    if any(tlp.fmt_type != TlpType.CPL_DATA or tlp.status != CplStatus.SC or tlp.ep for tlp in answers):
        problems.append(f"all-ones answer {[tlp.summary() for tlp in answers]}, expected CplD SC without EP")
    if bytes(handle.data) != b"\xff" * handle.byte_count:
        problems.append(f"all-ones answer carries {len(handle.data)} bytes, not {handle.byte_count} bytes of 0xFF")
    expected = parts(handle.first_byte, handle.byte_count, near_mps)
    if len(answers) != expected:
        problems.append(f"all-ones answer in {len(answers)} completions, a real answer at MPS {near_mps} takes {expected}")
    return problems


def delivered_problems(handle, far):
    """A read that must be answered with the far memory's data."""
    if handle.status != CplStatus.SC or any(tlp.fmt_type != TlpType.CPL_DATA for tlp in handle.completions):
        return [f"answered {[tlp.summary() for tlp in handle.completions]}, expected the far data"]
    if bytes(handle.data) != far.mem.read(handle.first_far_byte, handle.byte_count):
        return [f"data of {len(handle.data)} bytes differs from the far memory"]
    return []


# ERROR STATE
async def clear_error_state(side):
    await side.host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
    await side.host.bar0_write(REG_CNT_MALFORMED, [0, 0])
    await side.host.bar0_write(REG_CNT_SEG_DROP, [0, 0])
    await side.host.cfg_write(CFG_DEVICE_CONTROL, 0xF << 16, be=0x4)


async def read_error_log(side):
    cause, header0 = await side.host.bar0_read(REG_ERR_CAUSE, 2)
    header = [header0] + await side.host.bar0_read(REG_ERR_HDR0 + 4, 2) + await side.host.bar0_read(REG_ERR_HDR0 + 12)
    malformed, refused = await side.host.bar0_read(REG_CNT_MALFORMED, 2)
    seg_drop, unexpected = await side.host.bar0_read(REG_CNT_SEG_DROP, 2)
    counters = {"malformed": malformed, "refused": refused, "seg_drop": seg_drop, "unexpected": unexpected}
    return cause, header, counters


# FAST FORWARD
WAKE_PORTS = ("tx_tvalid", "np_grant")
PER_CYCLE_TASKS = ["Env.run", "TxSink._run", "TxSink._run"]
IDLE_MINIMUM = 1_000  # shorter idle stretches run cycle by cycle
IDLE_MARGIN = 200  # cycles run cycle by cycle ahead of a far completion or the end of the window


def idle(env):
    """Nothing on either stream and no credit return due."""
    return all(side.ctrl.rx_idle() and not side.ctrl.tx_beats and not side.ctrl.returns for side in env.sides)


def free_clock(dut):
    """The build of tnb_top_free_clock_tb, which can clock the bridge by itself."""
    return hasattr(dut, "i_free_clock")


async def align_clock(dut):
    """Start the environment on a multiple of the clock period, where the wrapper's clock has its edges."""
    dut.i_free_clock.setimmediatevalue(0)
    phase = int(get_sim_time("ps")) % CLOCK_PS
    if phase:
        await Timer(CLOCK_PS - phase, "ps")


def clock_tasks(dut):
    """The tasks waiting for an edge of i_clk, and the task of the clock itself."""
    waiting = cocotb.scheduler._trigger2coros
    edges = [task for trigger in (RisingEdge(dut.i_clk), FallingEdge(dut.i_clk), Edge(dut.i_clk))
             for task in waiting.get(trigger, [])]
    clocks = [task for tasks in waiting.values() for task in tasks
              if getattr(task._coro, "__qualname__", "") == "Clock.start"]
    return edges, clocks


async def fast_forward(env, until):
    """Let the wrapper clock the bridge alone until cycle until, or until a TX valid or an NP grant rises.

    The per-cycle coroutines and the cocotb clock are stopped for the wait. The wrapper takes the clock in
    the high phase of a cycle and gives it back in the low phase, when both sources agree, and the loops and
    the clock restart before the next edge. The cycle count is advanced by the periods that passed, and the
    wrapper's own count of bridge edges must agree. The cycle loop samples the ports before the design takes
    an edge, so a valid that rose at the last edge is first seen at the next one, where the restarted loop
    takes it. Nothing happens unless the streams are idle, no credit return is due and no TX valid or NP
    grant is high after the first edge, and random backpressure must be off, because the controller models
    sample nothing while the wrapper has the clock."""
    dut = env.dut
    for side in env.sides:
        assert side.ctrl.sink._pause_generator is None and side.ctrl.source._pause_generator is None, \
            "fast forward with random backpressure"
    wake = [getattr(dut, f"o_{side.name.lower()}_{port}") for side in env.sides for port in WAKE_PORTS]
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    if env.cycle >= until or not idle(env) or any(signal.value.binstr != "0" for signal in wake):
        return 0
    for side in env.sides:
        due = [job.due for job in side.mem.jobs]
        assert not due or min(due) > until, f"fast forward past a far completion due in cycle {min(due)}"
    start_cycle = env.cycle
    start_time = int(get_sim_time("ps"))
    start_count = dut.o_cycles.value.integer
    assert start_time % CLOCK_PS == 0, f"edge at {start_time} ps, off the period of the wrapper's clock"

    # stop the loops and the clock
    edges, clocks = clock_tasks(dut)
    names = sorted(task._coro.__qualname__ for task in edges)
    assert names == PER_CYCLE_TASKS, f"coroutines waiting for the clock: {names}"
    assert len(clocks) == 1, f"{len(clocks)} clock coroutines"
    for task in edges + clocks:
        task.kill()

    # both clocks are high a quarter period after the edge
    await Timer(CLOCK_PS // 4, "ps")
    dut.i_free_clock.value = 1
    await First(Timer((until - start_cycle) * CLOCK_PS, "ps"), *(RisingEdge(signal) for signal in wake))
    await ReadOnly()
    elapsed = int(get_sim_time("ps")) - start_time
    passed = elapsed // CLOCK_PS
    env.cycle = start_cycle + passed
    env.model.now = env.cycle

    # both are low three quarters of a period after the edge
    await Timer(CLOCK_PS * 3 // 4 - elapsed % CLOCK_PS, "ps")
    dut.i_clk.value = 0
    dut.i_free_clock.value = 0
    cocotb.start_soon(env.run())
    for side in env.sides:
        sink = side.ctrl.sink
        sink._run_cr = cocotb.start_soon(sink._run())
    await Timer(CLOCK_PS // 4, "ps")
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, units="ps").start())
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    counted = (dut.o_cycles.value.integer - start_count) % (1 << 64)
    assert counted == env.cycle - start_cycle, (f"fast forward from cycle {start_cycle}: the bridge took {counted} "
                                                f"edges, the testbench counted {env.cycle - start_cycle}")
    return passed


# TIMEOUT WINDOW
def check_answers(env, microseconds, case, failures):
    """The dropped piece answered inside the window, and the completion just under T delivered."""
    side, plan, dropped, early, all_ones = case
    far = side.peer
    label = f"T = {microseconds} us, {'all-ones' if all_ones else 'Completer Abort'}, read from {side.name}"
    request = plan.sole_request(dropped, label)
    elapsed = dropped.completions[0].offered - request.cycle
    report(env, f"synthesized answer {label}: {elapsed} cycles after the piece left TX {far.name}, "
                f"window {window_text(microseconds)}")
    if not inside_window(elapsed, microseconds):
        failures.append(f"{label}: answer {elapsed} cycles after the piece, outside {window_text(microseconds)}")
    failures += [f"{label}: {text}" for text in synthesized_problems(dropped, all_ones, side.state.max_payload)]

    request = plan.sole_request(early, label)
    taken = rx_cycle(far, request.sent[0][1])
    env.log.info("%s: piece in cycle %d, answer offered in cycle %d, completion just under T taken on RX %s in "
                 "cycle %s", label, request.cycle, dropped.completions[0].offered, far.name, taken)
    if taken is None or taken - request.cycle > period_cycles(microseconds) - JUST_UNDER // 2:
        failures.append(f"{label}: stimulus: completion header taken on RX {far.name} in cycle {taken}, "
                        f"not under T after the piece in cycle {request.cycle}")
    failures += [f"{label}, completion just under T: {text}" for text in delivered_problems(early, far)]


async def window_round(env, microseconds, all_ones, failures):
    """One dropped read and one read answered just under T from each host at once."""
    period = period_cycles(microseconds)
    for side in env.sides:
        await env.set_read_timeout(side, microseconds, all_ones)
    await env.quiesce()
    cases = []
    for number, side in enumerate(env.sides):
        plan = FarPlan(env, side)
        window = (number + microseconds + int(all_ones)) % 2
        base = 0x1_0000 + 0x2000 * (microseconds % 8) + 0x1000 * int(all_ones)
        # one-piece reads, the dropped one across a 256-byte boundary so that an all-ones answer splits
        dropped = plan.read(window, base + 0x54, 400, [Answer(drop=True)], tc=number + 1)
        early = plan.read(window, base + 0x800 + 0x21, 300, [Answer(latency=period - JUST_UNDER)])
        cases.append((side, plan, dropped, early, all_ones))
    await wait_reads(env, [handle for case in cases for handle in case[2:4]], period * 9 // 8 + 4_000,
                     f"reads at T = {microseconds} us")
    for case in cases:
        check_answers(env, microseconds, case, failures)


async def window_both_modes_at_once(dut, microseconds, seed):
    """Side A in Completer Abort mode and side B in all-ones mode each wait for a dropped piece and a completion
    just under T. On the wrapper build the bridge runs alone through every idle stretch, and on the normal
    build the same run goes cycle by cycle."""
    period = period_cycles(microseconds)
    fast = free_clock(dut)
    env = await start(dut, seed, watchdog=period * 9 // 8 + 400_000, rx_gaps=0.0)
    failures = []
    cases = []
    for side in env.sides:
        await env.set_read_timeout(side, microseconds, side is env.b)
    await env.quiesce()
    for number, side in enumerate(env.sides):
        plan = FarPlan(env, side)
        dropped = plan.read(number, 0x3_0000 + 0x54, 400, [Answer(drop=True)])
        early = plan.read(number, 0x3_0800 + 0x21, 300, [Answer(latency=period - JUST_UNDER)])
        cases.append((side, plan, dropped, early, side is env.b))
    handles = [handle for case in cases for handle in case[2:4]]
    await env.wait_for(lambda: all(len(case[1].requests(handle)) == 1 for case in cases for handle in case[2:4]),
                       2_000, "pieces on TX")
    await env.cycles(100)

    # cycle by cycle around the far completions and the answers
    first_cycle = env.cycle
    limit = env.cycle + period * 9 // 8 + 4_000
    alone = 0
    alone_seconds = 0.0
    wall = time.monotonic()
    while not all(handle.finished for handle in handles) and env.cycle < limit:
        due = [job.due for side in env.sides for job in side.mem.jobs]
        target = min(due + [limit]) - IDLE_MARGIN
        if fast and idle(env) and target > env.cycle + IDLE_MINIMUM:
            started = time.monotonic()
            alone += await fast_forward(env, target)
            alone_seconds += time.monotonic() - started
        else:
            await env.cycles(64)
    wall = time.monotonic() - wall
    env.log.info("wait from cycle %d to %d: %d cycles in %.0f s wall clock, %d of them with the bridge clocked alone "
                 "in %.0f s", first_cycle, env.cycle, env.cycle - first_cycle, wall, alone, alone_seconds)
    await wait_reads(env, handles, 4_000, f"reads at T = {microseconds} us")

    for case in cases:
        check_answers(env, microseconds, case, failures)
    env.check()
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)


@cocotb.test()
async def test_timeout_window_1_7_and_10_us_both_modes(dut):
    """A dropped piece is answered after T and by T + T/8 plus the answer delay, and a completion just under
    T is delivered, in both modes.

    TX ready stays high so the answer time is the bridge's own, and RX gaps stay on."""
    env = await start(dut, "window_saltmarsh", watchdog=200_000)
    failures = []
    for microseconds in PERIODS:
        for all_ones in (False, True):
            await window_round(env, microseconds, all_ones, failures)
    env.check()
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)


@cocotb.test(skip=True)
async def test_timeout_window_50000_us_both_modes(dut):
    """T = 50,000 us, both modes at once, with the bridge clocked alone through every idle stretch.

    Skipped unless named with TESTCASE, and run on the FREE_CLOCK=1 build only, because the 32 million cycles
    of the window take hours when Python runs every cycle."""
    assert free_clock(dut), f"T = {LONG_PERIOD} us runs only on the wrapper build ({FREE_CLOCK_TARGET})"
    await window_both_modes_at_once(dut, LONG_PERIOD, "window_driftwood")


@cocotb.test(skip=True)
async def test_timeout_window_5000_us_both_modes(dut):
    """The 50,000 us sequence at T = 5,000 us, on the FREE_CLOCK=1 build and only when named with TESTCASE."""
    assert free_clock(dut), f"T = {MIDDLE_PERIOD} us runs only on the wrapper build ({FREE_CLOCK_TARGET})"
    await window_both_modes_at_once(dut, MIDDLE_PERIOD, "window_driftwood")


@cocotb.test(skip=True)
async def test_timeout_window_10_us_both_modes_at_once(dut):
    """The 50,000 us sequence at T = 10 us, skipped unless named with TESTCASE.

    Run on both builds, it must give the same cycles, so the fast forward of the wrapper build is checked
    against the normal build going cycle by cycle."""
    await window_both_modes_at_once(dut, SHORT_PERIOD, "window_driftwood")


# THIRD VALUE
def window_bound(microseconds):
    """Last cycle after the piece in which its timeout answer may be offered: 9/8 of 575 T rounded up, plus the
    answer delay."""
    return -(-9 * period_cycles(microseconds) // 8) + ANSWER_DELAY


@cocotb.test()
async def test_third_value_after_both_quarantined(dut):
    """A read timed out with T = 2 us and then one with T = 1 us, which the far side never answers, leave only
    their two tags in quarantine. A read sent after T = 3 us is written is timed with 3 us, because no piece
    timed with 1 or 2 us is outstanding."""
    env = await start(dut, "third_value_basalt", watchdog=200_000)
    failures = []
    for number, side in enumerate(env.sides):
        plan = FarPlan(env, side)
        requests = []
        for step, microseconds in enumerate((2, 1, 3)):
            label = f"read from {side.name} at T = {microseconds} us, step {step + 1}"
            await env.set_read_timeout(side, microseconds)
            await env.quiesce()
            handle = plan.read(number, 0x6_0000 + 0x1000 * step + 0x20, 8, [Answer(drop=True)])
            await wait_reads(env, [handle], window_bound(microseconds) + 2_000, label)
            request = plan.sole_request(handle, label)
            requests.append(request)
            elapsed = handle.completions[0].offered - request.cycle
            after = period_cycles(microseconds)
            report(env, f"synthesized answer {label}: {elapsed} cycles after the piece left TX {side.peer.name}, "
                        f"window ({after}, {window_bound(microseconds)}]")
            if not after < elapsed <= window_bound(microseconds):
                failures.append(f"{label}: answer {elapsed} cycles after the piece, expected more than {after} "
                                f"and at most {window_bound(microseconds)}")
            failures += [f"{label}: {text}" for text in synthesized_problems(handle, False, side.state.max_payload)]

        # the first tag's quarantine lasts more than 2 T after its piece, so both tags were still held
        first, _, third = requests
        if third.cycle >= first.cycle + 2 * period_cycles(2):
            failures.append(f"read from {side.name}: stimulus: the T = 3 us piece left in cycle {third.cycle}, after "
                            f"the first tag's quarantine could end in cycle {first.cycle + 2 * period_cycles(2)}")
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
    env.check()


# QUARANTINE
@cocotb.test()
async def test_completion_in_quarantine_dropped_and_logged(dut):
    """A completion for a timed-out piece, sent half a period after the answer, is dropped and logged on side Y."""
    env = await start(dut, "quarantine_mangrove", watchdog=200_000)
    failures = []
    for microseconds in (1, 7):
        period = period_cycles(microseconds)
        for number, side in enumerate(env.sides):
            far = side.peer
            all_ones = bool((number + microseconds) % 2)
            label = f"T = {microseconds} us, read from {side.name}"
            await env.set_read_timeout(side, microseconds, all_ones)
            for each in env.sides:
                await clear_error_state(each)
            await env.quiesce()
            plan = FarPlan(env, side)
            mark = len(side.ctrl.tx_log)
            handle = plan.read(number, 0x4_0000 + 0x400 * microseconds + 0x10, 200, [Answer(drop=True)])
            await wait_reads(env, [handle], period * 9 // 8 + 2_000, label)
            request = plan.sole_request(handle, label)
            late = TnbTlp(request.dropped[0])

            # half a period after the answer is still before the quarantine can end
            send_at = handle.completions[-1].offered + period // 2
            await env.wait_for(lambda: env.cycle >= send_at, period, f"{label}: cycle {send_at}")
            if env.cycle >= request.cycle + 2 * period:
                failures.append(f"{label}: stimulus: late completion in cycle {env.cycle}, past the earliest end of "
                                f"quarantine {request.cycle + 2 * period}")
            far.mem.inject(late)
            await env.quiesce()

            cause, header, counters = await read_error_log(far)
            want_header = (header_dwords(late) + [0])[:4]
            if cause != ERR_VALID | CAUSE_UNEXPECTED_CPL or header != want_header:
                failures.append(f"{label}: ERR_CAUSE {cause:#x} ERR_HDR {[hex(word) for word in header]} on "
                                f"{far.name}, expected cause 9 with {[hex(word) for word in want_header]}")
            if counters != {"malformed": 0, "refused": 0, "seg_drop": 0, "unexpected": 1}:
                failures.append(f"{label}: counters on {far.name} {counters}, expected one unexpected completion")
            status = await far.host.cfg_read(CFG_DEVICE_CONTROL)
            if status >> 16 & 0xF != DEVSTS_COR:
                failures.append(f"{label}: Device Status {status >> 16 & 0xF:#x} on {far.name}")
            _, _, near_counters = await read_error_log(side)
            if near_counters["unexpected"]:
                failures.append(f"{label}: CNT_UNEXP_CPL {near_counters['unexpected']} on {side.name}, the side that "
                                f"did not receive the completion")
            answers = completions_for(side, handle, mark)
            if len(answers) != len(handle.completions):
                failures.append(f"{label}: {len(answers)} completions for the read on TX {side.name}, "
                                f"{len(handle.completions)} in its answer")
    env.check()
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)


# MULTI-PIECE READS
@cocotb.test()
async def test_multi_piece_timeout_one_answer_late_data_dropped(dut):
    """A 1 KB read in four pieces with the second dropped: one answer, and the late data of pieces 3 and 4 is
    dropped without a log.

    Pieces 3 and 4 are held back by far NP credit until T/8 plus 150 cycles after piece 2, so the first
    timeout of the read is always piece 2's, and their completions arrive after it but before their own T."""
    env = await start(dut, "late_pieces_estuary", watchdog=300_000, mrrs=(256, 256),
                      credits={"A": {"nph": 2}, "B": {"nph": 2}})
    failures = []
    for side in env.sides:
        side.ctrl.hold_credits()
    for microseconds in (1, 10):
        period = period_cycles(microseconds)
        for number, side in enumerate(env.sides):
            far = side.peer
            for all_ones in (False, True):
                label = f"T = {microseconds} us, {'all-ones' if all_ones else 'Completer Abort'}, read from {side.name}"
                await env.set_read_timeout(side, microseconds, all_ones)
                await clear_error_state(far)
                await env.quiesce()
                plan = FarPlan(env, side)
                mark = len(side.ctrl.tx_log)
                far.ctrl.set_credits(nph=2)
                offset = 0x5_0000 + 0x1000 * (2 * microseconds + int(all_ones))
                handle = plan.read(number, offset, 1024, [Answer(latency=30), Answer(drop=True),
                                                         Answer(hold_after=0), Answer(hold_after=0)])
                await env.wait_for(lambda: len(plan.requests(handle)) == 2, 2_000, f"{label}: pieces 1 and 2")
                second = plan.requests(handle)[1]
                release_at = second.cycle + period // 8 + 150
                await env.wait_for(lambda: env.cycle >= release_at, period, f"{label}: cycle {release_at}")
                far.ctrl.set_credits(nph=2)
                await env.wait_for(lambda: len(plan.requests(handle)) == 4, 2_000, f"{label}: pieces 3 and 4")

                await wait_reads(env, [handle], period * 9 // 8 + 2_000, label)
                elapsed = handle.completions[0].offered - second.cycle
                if not inside_window(elapsed, microseconds):
                    failures.append(f"{label}: answer {elapsed} cycles after piece 2, outside {window_text(microseconds)}")
                failures += [f"{label}: {text}" for text in synthesized_problems(handle, all_ones, side.state.max_payload)]

                held = plan.requests(handle)[2:]
                if env.cycle >= min(request.cycle for request in held) + period - 32:
                    failures.append(f"{label}: stimulus: late data released in cycle {env.cycle}, too close to the "
                                    f"timeout of pieces 3 and 4")
                for request in held:
                    far.mem.release(request)
                await env.quiesce()

                cause, _, counters = await read_error_log(far)
                if cause & ERR_VALID or counters["unexpected"]:
                    failures.append(f"{label}: late data logged on {far.name}: ERR_CAUSE {cause:#x}, counters {counters}")
                answers = completions_for(side, handle, mark)
                if len(answers) != len(handle.completions):
                    failures.append(f"{label}: {len(answers)} completions for the read on TX {side.name}, "
                                    f"{len(handle.completions)} in its answer")
    env.check()
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)


# TAG REUSE AFTER AN EXPIRY (FINDING 3)
class RaceRecord:
    def __init__(self, handle, completion):
        self.handle = handle
        self.completion = completion
        self.outcome = None  # data or timeout
        self.answers = []


class RaceJudge:
    """Answers on TX X to reads whose last far completion meets their own timeout.

    The specification lets either one win, and the model decides when the completion is queued, so it
    predicts data. An answer with data goes to the scoreboard as predicted. A synthesized answer is
    checked against the model's synthesized answer, and the model is then moved to what the timeout
    leaves: the read ended, its tag in quarantine and the completion logged as unexpected on side Y."""

    def __init__(self, env, side):
        self.env = env
        self.name = side.name
        self.far = side.peer
        self.races = {}
        self.observe = env.scoreboard.observe
        env.scoreboard.observe = self.intercept

    def watch(self, handle, completion):
        record = RaceRecord(handle, completion)
        self.races[key_of(handle)] = record
        return record

    def intercept(self, name, tlp, cycle):
        key = (int(tlp.requester_id), tlp.tag)
        record = self.races.get(key) if name == self.name and tlp.is_completion() else None
        if record is None or record.outcome == "data" or (record.outcome is None and tlp.status == CplStatus.SC):
            if record is not None:
                record.outcome = "data"
                record.answers.append(tlp)
            self.observe(name, tlp, cycle)
        else:
            record.outcome = "timeout"
            record.answers.append(tlp)
            self.synthesized(record, tlp, cycle)
        # the host reuses its tags, so a raced read is forgotten once answered
        if record is not None and record.handle.finished:
            del self.races[key]

    def synthesized(self, record, tlp, cycle):
        scoreboard = self.env.scoreboard
        model = self.env.model
        key = key_of(record.handle)
        entry = scoreboard.reads[self.name].get(key)
        if entry is None or len(record.answers) > 1:
            scoreboard.error(f"TX {self.name} cycle {cycle}: second answer to a raced read: {tlp.summary()}")
            waiter = scoreboard.waiters[self.name].pop(key, None)
            if waiter is not None:
                waiter(tlp)
            return
        read = entry.read
        # the model has taken the completion already only if it was queued before this answer
        accepted = any(piece.state == "complete" for piece in read.pieces)
        for piece in read.pieces:
            piece.abandoned = True
        expected = model.timeout_answer(read)
        if len(expected) != 1 or expected[0] != tlp:
            scoreboard.error(f"TX {self.name} cycle {cycle}: synthesized answer differs: {tlp_diff(expected[0], tlp)}")

        scoreboard.completions[self.name].pop(key, None)
        entry.closed = True
        scoreboard.open_reads.discard(entry)
        if accepted:
            read.ended = "timeout"
            for piece in read.pieces:
                piece.state = "quarantine"
            dwords = (header_dwords(record.completion) + [0])[:4]
            for code in model.sides[self.far.name].log(CAUSE_UNEXPECTED_CPL, dwords, False):
                scoreboard.messages_expected[self.far.name][code] += 1
        waiter = scoreboard.waiters[self.name].pop(key, None)
        if waiter is not None:
            waiter(tlp)


def bursts(cycles, gap=2):
    """Runs of answer cycles no more than gap apart, as (first, last)."""
    runs = []
    for cycle in sorted(cycles):
        if runs and cycle - runs[-1][1] <= gap:
            runs[-1][1] = cycle
        else:
            runs.append([cycle, cycle])
    return runs


@cocotb.test()
async def test_timeout_not_early_on_reused_tag(dut):
    """T = 1 us with 32 tags: 25 filler pieces and six more around the raced read V are dropped, V's only
    completion is swept across the cycle of the wheel step that marks V, and four new reads wait for a tag.

    When V's completion wins, V's tag is the only free one, so the first new read takes it at once and must
    get its own data. No read may get a synthesized answer sooner than T after its piece left. There is no
    random backpressure, so every round starts in the same prescaler phase (a multiple of 575 cycles apart)
    and V's completion moves by exactly one cycle per step of its far latency."""
    microseconds = 1
    period = period_cycles(microseconds)
    env = await start(dut, "reuse_tidepool", watchdog=600_000, ext_tag=(False, False), rx_gaps=0.0)
    side, far = env.a, env.b
    await env.set_read_timeout(side, microseconds, False)
    judge = RaceJudge(env, side)
    plan = FarPlan(env, side)
    far.mem.latency = 16
    fillers_count, around, fresh_count = SHORT_TAGS - 7, 3, 4
    anchor = None
    results = {}  # by V's far latency: outcome, V's completion against its step, tag reuse
    early = []

    async def round_with(latency, number):
        nonlocal anchor
        await env.quiesce()
        if anchor is None:
            anchor = env.cycle + 1
        start_at = env.cycle + (anchor - env.cycle) % CYCLES_PER_US + CYCLES_PER_US
        await env.wait_for(lambda: env.cycle >= start_at, 2 * CYCLES_PER_US, "round start")
        base = 0x10_0000 * (number + 1)
        reads = {"filler": [], "group": [], "fresh": []}
        for index in range(fillers_count):
            reads["filler"].append(plan.read(1, base + 0x100 * index, 64, [Answer(drop=True)]))
        for index in range(around):
            reads["group"].append(plan.read(1, base + 0x4000 + 0x100 * index, 64, [Answer(drop=True)]))
        raced = plan.read(1, base + 0x5000, 64, [Answer(latency=latency)])
        for index in range(around):
            reads["group"].append(plan.read(1, base + 0x6000 + 0x100 * index, 64, [Answer(drop=True)]))
        for index in range(fresh_count):
            reads["fresh"].append(plan.read(1, base + 0x8000 + 0x100 * index, 64))
        mark = len(far.ctrl.tx_log)

        await env.wait_for(lambda: len(plan.requests(raced)) == 1, 2_000, "piece of V")
        request = plan.sole_request(raced, f"round {number}")
        record = judge.watch(raced, request.planned[0])
        everything = [raced] + [handle for group in reads.values() for handle in group]
        await wait_reads(env, everything, 4 * period + 4_000, f"round {number}")

        # the step that marks V is the one that ends the group issued around it
        group_answers = [handle.completions[0].offered for handle in reads["group"]]
        runs = bursts(group_answers, gap=SHORT_TAGS)
        taken = rx_cycle(far, request.sent[0][1]) if request.sent else None
        delta = None if taken is None or len(runs) != 1 else taken - runs[0][0]

        pieces = [tlp for _, tlp in far.ctrl.tx_log[mark:] if tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64)]
        fresh_pieces = [tlp for tlp in pieces if tlp.address in {handle.pieces[0] for handle in reads["fresh"]}]
        reused = bool(fresh_pieces) and fresh_pieces[0].tag == request.tlp.tag
        results[latency] = (record.outcome, delta, reused)
        env.log.info("round %d: V far latency %d, outcome %s, V completion %s cycles from the first answer of its "
                     "step, first new read on V's tag %s", number, latency, record.outcome, delta, reused)

        # no synthesized answer sooner than T after the piece left
        for handle in everything:
            requests = plan.requests(handle)
            first = handle.completions[0]
            if first.status == CplStatus.CA and first.offered - requests[0].cycle <= period:
                early.append(f"round {number}: Completer Abort {first.offered - requests[0].cycle} cycles after the "
                             f"piece at {requests[0].tlp.address:#x}")
        for handle in reads["fresh"]:
            early.extend(f"round {number}, new read: {text}" for text in delivered_problems(handle, far))

        # every tag out of quarantine before the next round
        await env.cycles(2 * period + period // 4 + 200)
        return record.outcome

    # the six dropped pieces around V must end in one step, or the start is moved
    low, high = period - 40, period + period // 8 + 60
    number = 0
    for attempt in range(4):
        await round_with(low, number)
        number += 1
        if results[low][1] is not None:
            break
        anchor += 24
        del results[low]
    if results[low][0] != "data" or results[low][1] is None:
        raise AssertionError(f"stimulus: round at far latency {low} gave {results.get(low)}, expected data with "
                             f"the group around V answered in one step")
    await round_with(high, number)
    number += 1
    if results[high][0] != "timeout":
        raise AssertionError(f"stimulus: V's completion {high} cycles after its piece was not beaten by its timeout")

    # bisect V's far latency, then sweep below the boundary where V's expiry may still be waiting
    while high - low > 1:
        middle = (low + high) // 2
        outcome = await round_with(middle, number)
        number += 1
        if outcome == "data":
            low = middle
        else:
            high = middle
    for latency in range(low - 10, high + 3):
        if latency not in results:
            await round_with(latency, number)
            number += 1

    # V's completion is unexpected exactly in the rounds its timeout won
    _, _, counters = await read_error_log(far)
    timeouts = sum(outcome == "timeout" for outcome, _, _ in results.values())
    if counters["unexpected"] != timeouts:
        early.append(f"CNT_UNEXP_CPL {counters['unexpected']} on {far.name}, {timeouts} rounds answered by the timeout")
    env.check()
    table = ", ".join(f"{latency}: {outcome} {delta} {'reused' if reused else '-'}"
                      for latency, (outcome, delta, reused) in sorted(results.items()))
    env.log.info("V far latency: outcome, completion minus first answer of the step, tag reuse: %s", table)
    assert not early, f"{len(early)} failure(s):\n  " + "\n  ".join(early)

    # cover: V's completion one cycle apart, measured from its step, with different outcomes
    data = {delta for outcome, delta, _ in results.values() if outcome == "data" and delta is not None}
    timed_out = {delta for outcome, delta, _ in results.values() if outcome == "timeout" and delta is not None}
    if data and timed_out and max(data) > min(timed_out):
        env.log.info("outcomes not ordered by V's completion time: data up to %d, timeout from %d",
                     max(data), min(timed_out))
    assert any(delta + 1 in timed_out for delta in data), \
        f"cover: no two rounds with V's completion one cycle apart and different outcomes: {table}"
    reuse_missed = [latency for latency, (outcome, _, reused) in results.items() if outcome == "data" and not reused]
    assert not reuse_missed, f"stimulus: the first new read did not take V's tag at latencies {reuse_missed}: {table}"


# FAR ERRORS AGAINST ISSUE AND CREDIT (FINDINGS 4 AND 2)
@cocotb.test()
async def test_far_ur_while_next_piece_issues(dut):
    """A 1 KB read in two pieces, piece 1 answered UR from 6 cycles before the issue of piece 2 until the UR
    keeps piece 2 from leaving.

    The far NP credit for piece 2 is released on a chosen cycle relative to the UR. The host gets one UR,
    piece 2 (when it leaves) is answered and its completion dropped without a log, and afterwards 128 reads
    are outstanding at once. No random backpressure, so the offsets repeat."""
    env = await start(dut, "ur_crossing_breakwater", watchdog=400_000, rx_gaps=0.0,
                      credits={"A": {"nph": 1}, "B": {"nph": 1}})
    failures = []
    side, far = env.a, env.b
    await clear_error_state(far)
    far.ctrl.hold_credits()
    plan = FarPlan(env, side)
    far.mem.latency = 24
    offsets = {}

    async def crossing(credit_after, number):
        """Release the UR, then the credit for piece 2 credit_after cycles later (negative: before)."""
        await env.quiesce()
        far.ctrl.set_credits(nph=1)
        mark = len(side.ctrl.tx_log)
        handle = plan.read(number % 2, 0x7_0000 + 0x800 * number, 1024,
                           [Answer(status=CplStatus.UR, hold_after=0), Answer()])
        await env.wait_for(lambda: len(plan.requests(handle)) == 1, 2_000, f"crossing {number}: piece 1")
        first, = plan.requests(handle)
        await env.cycles(40)
        if credit_after < 0:
            far.ctrl.set_credits(nph=1)
            await env.cycles(-credit_after)
            far.mem.release(first)
        else:
            far.mem.release(first)
            await env.cycles(credit_after)
            far.ctrl.set_credits(nph=1)
        await wait_reads(env, [handle], 4_000, f"crossing {number}")
        await env.quiesce()

        ur_taken = rx_cycle(far, first.sent[0][1])
        issued = plan.requests(handle)[1:]
        offset = issued[0].cycle - ur_taken if issued else None
        kinds = [(tlp.fmt_type, tlp.status) for tlp in handle.completions]
        if kinds != [(TlpType.CPL, CplStatus.UR)] or handle.completions[0].byte_count != 1024 & 0xFFF:
            failures.append(f"crossing {number}: answer {[tlp.summary() for tlp in handle.completions]}")
        if len(completions_for(side, handle, mark)) != 1:
            failures.append(f"crossing {number}: {len(completions_for(side, handle, mark))} completions for the read")
        return offset

    # the issue delay after the credit, and the RX delay of the UR, from two rounds far apart
    number = 0
    calibration = await crossing(-200, number)
    number += 1
    assert calibration is not None, "piece 2 did not leave with its credit 200 cycles ahead of the UR"
    shift = calibration + 200  # offset = credit_after + shift

    # from 6 cycles before the UR's arrival on RX Y until piece 2 stays unsent, which is where the
    # check of the UR and the issue of piece 2 meet inside the bridge
    for wanted in range(-6, 31):
        offsets[wanted] = await crossing(wanted - shift, number)
        number += 1
        if wanted >= 6 and all(offsets[wanted - back] is None for back in range(3)):
            break
    env.log.info("piece 2 issue minus UR header on RX %s, by planned offset: %s", far.name, offsets)
    for wanted, seen in offsets.items():
        if seen is not None and seen != wanted:
            failures.append(f"stimulus: planned offset {wanted}, piece 2 left {seen} cycles from the UR")
    if all(offsets[wanted] is None for wanted in range(-4, 1)):
        failures.append("cover: piece 2 never left at or before the UR's arrival")
    last_sent = max((wanted for wanted, seen in offsets.items() if seen is not None), default=None)
    if last_sent is None or last_sent + 1 not in offsets:
        failures.append(f"cover: piece 2 still left {max(offsets)} cycles after the UR arrived, so the cycle where "
                        f"the UR stops it was not reached")
    else:
        env.log.info("piece 2 last left %d cycles after the UR header on RX %s", last_sent, far.name)

    cause, _, counters = await read_error_log(far)
    if cause & ERR_VALID or counters["unexpected"]:
        failures.append(f"completion of an orphaned piece 2 logged on {far.name}: ERR_CAUSE {cause:#x}, {counters}")

    # every tag usable afterwards
    far.ctrl.release_credits()
    far.ctrl.set_credits(nph=32)
    far.mem.latency = 2_000
    far.mem.peak = 0
    handles = [plan.read(number % 2, 0x8_0000 + 0x200 * number, 512) for number in range(160)]
    await wait_reads(env, handles, 30_000, "160 reads after the crossings")
    if far.mem.peak != 128:
        failures.append(f"RX {far.name}: peak {far.mem.peak} requests outstanding after the crossings, expected 128")
    failures += [text for handle in handles for text in delivered_problems(handle, far)][:4]
    env.check()
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)


@cocotb.test()
async def test_far_ur_with_completions_blocked(dut):
    """Every piece answered UR while side X has no completion credit, 140 one-piece reads: 128 pieces out,
    RX Y ready never low, and one UR per read once credit returns."""
    env = await start(dut, "ur_backlog_shoal", watchdog=300_000,
                      credits={"A": {"infinite": False, "cplh": 4}, "B": {"infinite": False, "cplh": 4}})
    failures = []
    for number, side in enumerate(env.sides):
        far = side.peer
        label = f"reads from {side.name}"
        await env.quiesce()

        # take the last four completion header credits of side X with register reads
        side.ctrl.hold_credits()
        for _ in range(4):
            await side.host.bar0_read(0)
        await env.quiesce()
        available = (side.ctrl.limit["cplh"] - side.ctrl.consumed["cplh"]) % 4096
        assert available == 0, f"{label}: {available} completion header credits left, expected none"

        far.mem.answer = Answer(status=CplStatus.UR)
        mark = len(far.ctrl.tx_log)
        stalls = {"low": 0, "stalled": 0, "watching": True}
        ready = far.ctrl.rx_bus.tready
        valid = far.ctrl.rx_bus.tvalid

        async def watch_ready():
            edge = RisingEdge(dut.i_clk)
            while stalls["watching"]:
                await edge
                if ready.value.binstr != "1":
                    stalls["low"] += 1
                    if valid.value.binstr == "1":
                        stalls["stalled"] += 1

        watcher = cocotb.start_soon(watch_ready())
        plan = FarPlan(env, side)
        handles = [plan.read(number, 0x9_0000 + 0x100 * index, 64) for index in range(140)]

        def pieces():
            return [tlp for _, tlp in far.ctrl.tx_log[mark:] if tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64)]

        await env.wait_for(lambda: len(pieces()) >= 128 and far.mem.idle() and far.ctrl.rx_idle(), 20_000,
                           f"{label}: 128 pieces answered UR")
        await env.cycles(2_000)
        if len(pieces()) != 128:
            failures.append(f"{label}: {len(pieces())} pieces on TX {far.name} with every answer blocked, expected 128")
        if any(handle.finished for handle in handles):
            failures.append(f"{label}: a read was answered with no completion credit")

        side.ctrl.release_credits()
        side.ctrl.set_credits(cplh=64)
        await wait_reads(env, handles, 20_000, label)
        stalls["watching"] = False
        await watcher
        if stalls["low"]:
            failures.append(f"{label}: RX {far.name} ready low in {stalls['low']} cycles, {stalls['stalled']} of "
                            f"them with a beat waiting")
        for handle in handles:
            kinds = [(tlp.fmt_type, tlp.status) for tlp in handle.completions]
            if kinds != [(TlpType.CPL, CplStatus.UR)]:
                failures.append(f"{label}: read at {handle.request.address:#x} answered {kinds}")
                break
        far.mem.answer = Answer()
    env.check()
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
