from itertools import cycle
from math import ceil

import cocotb
from cocotbext.pcie.core.utils import PcieId

from tb.memory import Answer
from tb.model import EVENT_FLR, EVENT_LINK_DOWN, REG_CONT_STATUS, STATUS_CONTAINED, STATUS_FLUSHED
from tb.tlp_stream import BEAT_BYTES
from test_cont import (
    BOUND, answer_beats, answer_kind, bar0, check_dropped, check_record, clear_record, place_offset, reenumerate,
    start, wait_answers, with_context,
)
from test_cont_corners import tx_completions
from test_cont_races import when

SIZES = (4096, 2048)
POINTS = (("first completion", 0.0), ("a quarter", 0.25), ("half", 0.5), ("three quarters", 0.75))
THROTTLE = (True, True, True, False)  # TX X takes a beat in one cycle of four
TX_PAUSE = 0.3
FAR_LATENCY = (4, 12)
RESET_CYCLES = 80
FLUSH_LIMIT = BOUND  # cycles from the event to a CONT_STATUS read that shows the flush finished
ANSWER_LIMIT = 6_000
STRAND_PLACE = (0, 2)
TAG_PLACE = (0, 3)
TAGS = 128
TAG_READS = 64
TAG_READ_BYTES = 512
TAG_LIMIT = 20_000
EVENT_NAMES = {EVENT_FLR: "FLR", EVENT_LINK_DOWN: "link down"}


# HELPERS
def beats_taken(handle, ctrl):
    """Beats of the answer that TX X has taken, while nothing else leaves TX X."""
    done = sum(1 + -(-len(completion.data) // BEAT_BYTES) for completion in handle.completions)
    return done + len(ctrl.tx_beats)


async def recover_later(env, side):
    await env.cycles(RESET_CYCLES)
    env.recover(side)


async def wait_flushed(env, side, event, what):
    """Poll CONT_STATUS from the live host until the flush has finished; returns the cycles from the event."""
    while env.cycle - event < FLUSH_LIMIT:
        status = (await bar0(side, REG_CONT_STATUS))[0]
        if status & STATUS_FLUSHED:
            assert status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x}, not contained after the event"
            return env.cycle - event
        await env.cycles(10)
    raise AssertionError(f"{what}: flush not finished {FLUSH_LIMIT} cycles after the event{env.first_errors()}")


async def every_tag(env, host_side, what):
    """Host X sends reads whose pieces need all 128 tags of its direction, and the far side holds every piece
    until they are all out. A tag still held by the dropped answer keeps the last piece from leaving."""
    far = host_side.peer
    far.mem.answer = Answer(hold_after=0)
    mark = len(far.mem.requests)
    handles = [host_side.host.window_read(TAG_PLACE[0], place_offset(TAG_PLACE, 0x2_0000 + TAG_READ_BYTES * n),
                                          TAG_READ_BYTES) for n in range(TAG_READS)]
    try:
        await env.wait_for(lambda: len(far.mem.requests) - mark >= TAGS, TAG_LIMIT, "")
    except AssertionError:
        seen = len(far.mem.requests) - mark
        raise AssertionError(f"{what}: {seen} pieces on TX {far.name} with every piece held, {TAGS} tags expected "
                             f"free{env.first_errors()}") from None
    await env.cycles(100)
    held = far.mem.requests[mark:]
    tags = {request.tag for request in held}
    assert len(held) == TAGS and len(tags) == TAGS, \
        f"{what}: {len(held)} pieces held on {len(tags)} tags, expected {TAGS} on {TAGS}"
    far.mem.answer = Answer()
    for request in held:
        far.mem.release(request)
    await wait_answers(env, handles, TAG_LIMIT, f"{what}: reads on every tag")
    kinds = [answer_kind(handle) for handle in handles]
    wrong = [kind for kind in kinds if kind != "data"]
    assert not wrong, f"{what}: {len(wrong)} of {TAG_READS} reads on every tag answered {set(wrong)}"
    await env.quiesce()


# ROUND
async def strand_round(env, host_side, code, size, point, number):
    """Host X reads size bytes through window 0. Side Y's Max_Read_Request_Size splits it into many pieces,
    which the far host answers promptly, and the answer leaves TX X one beat in four. The event of side X comes
    once the first completion's header has been taken, or once a quarter, half or three quarters of the
    answer's beats have been taken. Returns the problems found, which do not stop the sweep."""
    far = host_side.peer
    ctrl = host_side.ctrl
    label, fraction = point
    what = f"round {number}, {EVENT_NAMES[code]} of {host_side.name} at {label} of a {size}-byte answer"
    total = answer_beats(size, host_side.state.max_payload)
    target = max(1, ceil(fraction * total))
    completions = size // host_side.state.max_payload
    pieces = size // far.state.max_read_request

    await env.quiesce()
    ctrl.sink.set_pause_generator(cycle(THROTTLE))
    mark = len(far.mem.requests)
    log_mark = len(ctrl.tx_log)
    # Each round reads with its own Requester ID, so the completions of the dropped answer, which the scoreboard
    # keeps by ID and tag until re-arm, are never taken for a later read.
    requester = PcieId(1 + number // 32, number % 32, 0)
    handle = host_side.host.window_read(STRAND_PLACE[0], place_offset(STRAND_PLACE, 0x1_0000 + 0x1000 * number),
                                        size, requester_id=requester)
    await when(env, lambda: beats_taken(handle, ctrl) >= target, ANSWER_LIMIT, f"{what}: {target} beats on TX X")
    event = env.cycle + 1
    sent = len(far.mem.requests) - mark
    begun = len(handle.completions) + (1 if ctrl.tx_beats else 0)
    env.fail({host_side: code})
    recovery = cocotb.start_soon(recover_later(env, host_side))

    flushed = await wait_flushed(env, far, event, what)
    await recovery
    ctrl.tx_pause(TX_PAUSE)
    await env.cycles(50)
    problems = []
    if sent != pieces:
        problems.append(f"{what}: {sent} pieces on TX {far.name}, expected {pieces}")
    if not handle.aborted:
        problems.append(f"{what}: the read of the failed side was answered in full")
    answered = len(tx_completions(host_side, handle.request, log_mark))
    if answered >= completions:
        problems.append(f"{what}: all {completions} completions of the answer left TX {host_side.name}")
    if code == EVENT_FLR and answered < begun:
        problems.append(f"{what}: {answered} completions on TX {host_side.name}, {begun} had begun by the event")
    env.log.info("%s: event at beat %d of %d, %d completions begun, %d of %d on TX %s, flush seen %d cycles after "
                 "the event", what, target, total, begun, answered, completions, host_side.name, flushed)

    await reenumerate(env, host_side)
    await check_record(far, code, host_side.name, what)
    await check_dropped(env, far, what)
    await clear_record(env)
    await env.rearm()
    await every_tag(env, host_side, what)
    errors = env.scoreboard.errors
    if errors:
        problems += [f"{what}: {error}" for error in errors]
        errors.clear()
    return problems


async def sweep(dut, seed, code):
    env = await start(dut, seed, watchdog=500_000, mrrs=(128, 256), tx_pause=TX_PAUSE)
    for side in env.sides:
        side.mem.latency = FAR_LATENCY
    problems = []
    number = 0
    for host_side in (env.a, env.b):
        for size in SIZES:
            for point in POINTS:
                problems += await strand_round(env, host_side, code, size, point, number)
                number += 1
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:8])


@cocotb.test()
@with_context
async def test_requester_flr_mid_answer(dut):
    """Host X reads 4 KB and 2 KB in 16 or 32 pieces, and i_x_flr rises while the answer leaves TX X one beat in
    four: at its first completion, and after a quarter, half and three quarters of its beats. The rest of the
    answer must be dropped, the flush must finish, the bridge must re-arm, and 64 reads of 512 bytes must then
    hold all 128 tags of the direction at once and get their data."""
    await sweep(dut, "strand_flr_saffron", EVENT_FLR)


@cocotb.test()
@with_context
async def test_requester_link_down_mid_answer(dut):
    """The same rounds with the link of side X going down."""
    await sweep(dut, "strand_link_down_umber", EVENT_LINK_DOWN)
