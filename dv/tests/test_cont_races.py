import cocotb
from cocotbext.pcie.core.tlp import TlpType
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from tb.host import RequestAborted
from tb.memory import Answer
from tb.model import (
    CFG_DEVICE_CONTROL, CONT_ARM, CONT_FAILED_B, CONT_HAS_HEADER, CONT_VALID, CYCLES_PER_US, DEVCTL_INITIATE_FLR, ERR_VALID,
    EVENT_FLR, EVENT_LINK_DOWN, REG_CNT_REFUSED, REG_CNT_UNEXP_CPL, REG_CONT_CAUSE, REG_CONT_CTRL, REG_CONT_DROPPED,
    REG_CONT_STATUS, REG_ERR_CAUSE, STATUS_ARMED, STATUS_CONTAINED, STATUS_FLUSHED, STATUS_IN_RESET,
)
from tb.msg_model import ENTRY_CONTROL, REG_DB_STATUS, REG_MSIX_PBA, REG_PEER_DB_SET, VECTOR_MASKED, entry_offset
from tb.scoreboard import EVENT_LATENCY
from test_cont import (
    BOUND, Traffic, after_rearm_traffic, answer_kind, bar0, check_dropped, check_record, clear_errors, clear_record,
    expected_cause, first_cycle_access, place_offset, reenumerate, set_all_ones, start, wait_answers, with_context,
)
from test_msg import Vectors, enable_doorbells, posted_write_tlp, read, settle
from test_msg import start as msg_start

SYNTHESIZED = {False: "CA", True: "ones"}


# CYCLE PLACEMENT
async def at_cycle(env, cycle):
    """Return in the given cycle once the environment has sampled its edge, so a port driven now is sampled at the next."""
    edge = RisingEdge(env.dut.i_clk)
    while env.cycle < cycle:
        await edge
    assert env.cycle == cycle, f"testbench: cycle {cycle} already passed (now {env.cycle})"
    await ReadOnly()
    await Timer(1, "ps")


async def when(env, condition, limit, what):
    """The cycle in which condition() first holds, checked after the environment has sampled each edge."""
    edge = RisingEdge(env.dut.i_clk)
    for _ in range(limit):
        await edge
        await ReadOnly()
        if condition():
            await Timer(1, "ps")
            return env.cycle
    raise AssertionError(f"{what} not seen within {limit} cycles{env.first_errors()}")


def header_cycle(side, tlp):
    for cycle, seen in reversed(side.ctrl.tx_log):
        if seen is tlp:
            return cycle
    raise AssertionError(f"TX {side.name}: {tlp.summary()} not in the TX log")


async def rearm_after(env, failed, what, held=False):
    """Recover, re-enumerate and re-arm. With far completions held the streams never go quiet, and the test sent
    no write, so CONT_DROPPED must read 0."""
    env.recover(failed)
    await reenumerate(env, failed)
    if held:
        dropped = (await bar0(failed.peer, REG_CONT_DROPPED))[0]
        assert dropped == 0, f"{what}: CONT_DROPPED {dropped} with no write sent"
    else:
        await check_dropped(env, failed.peer, what)
    await clear_record(env)
    await env.rearm()


def check_one_answer(env, side, handle, event, what):
    """One answer, real or synthesized, placed as Containment allows: a synthesized one only after the event,
    real data only if its first completion started by the boundary or was the one TLP that may follow it."""
    kind = answer_kind(handle)
    mode = SYNTHESIZED[side.state.all_ones]
    assert kind in ("data", mode), f"{what}: answered {kind}, expected real data or {mode}"
    first = header_cycle(side, handle.completions[0])
    boundary = event + EVENT_LATENCY
    if kind == mode:
        assert first > event, f"{what}: synthesized answer started in cycle {first}, before the event in cycle {event}"
    else:
        between = [cycle for cycle, _ in side.ctrl.tx_log if boundary < cycle < first]
        assert first <= boundary or not between, \
            f"{what}: real data started in cycle {first}, after the boundary {boundary} and behind other TLPs"
    return kind, first


# COMPLETION ON RX AT LINK DOWN
@cocotb.test()
@with_context
async def test_completion_in_rx_at_link_down(dut):
    """B reads 512 bytes of A's memory and link A drops 1 to 6 cycles after the header of the far completion that
    ends the read is taken on RX A: one all-ones answer, and no unexpected completion counted on either side."""
    env = await start(dut, "rx_completion_cinder", watchdog=300_000)
    await set_all_ones(env.b, True)
    for delay in range(1, 7):
        what = f"link A down {delay} cycle(s) after the last far completion"
        for side in env.sides:
            await clear_errors(side)
        mark = len(env.a.mem.requests)
        handle = env.b.host.window_read(0, place_offset((0, 2), 0x7_0000 + 0x400 * delay), 512)
        await env.wait_for(lambda: len(env.a.mem.requests) > mark, 4_000, f"{what}: piece on TX A")
        last = env.a.mem.requests[mark].planned[-1]
        taken = await when(env, lambda: getattr(last, "rx_cycle", None) is not None, 4_000, f"{what}: completion on RX A")
        await at_cycle(env, taken + delay - 1)
        event = env.cycle + 1
        env.fail({env.a: 1})
        await wait_answers(env, [handle], BOUND + 200, what)
        kind, first = check_one_answer(env, env.b, handle, event, what)
        env.log.info("%s: answered %s from cycle %d, event %d", what, kind, first, event)
        assert first <= event + BOUND
        await env.cycles(200)
        await rearm_after(env, env.a, what)
        for side in env.sides:
            unexpected = (await bar0(side, REG_CNT_UNEXP_CPL))[0]
            assert unexpected == 0, f"{what}: {unexpected} unexpected completion(s) counted on side {side.name}"
    await after_rearm_traffic(env, writes=10, reads=6)


# LATE COMPLETION AFTER A FAR FLR
@cocotb.test()
@with_context
async def test_flr_late_completion_dropped(dut):
    """Three reads from A outstanding at B's completer when B goes through FLR, two held and one never answered:
    one CA each. Their tags stay held until the late completions arrive (dropped without a log or count) or the
    timeout and quarantine end, and reads after re-arm get their own data on every tag."""
    env = await start(dut, "flr_late_tag_umber", watchdog=400_000, ext_tag=(True, False))
    timeout = 4
    await env.set_read_timeout(env.a, microseconds=timeout)
    far = env.b
    mark = len(far.mem.requests)
    far.mem.plan(Answer(hold_after=0), 2)
    far.mem.plan(Answer(drop=True))
    handles = [env.a.host.window_read(0, place_offset((0, 2), 0xA_0000 + 0x400 * n), 256) for n in range(3)]
    await env.wait_for(lambda: len(far.mem.requests) - mark >= 3, 4_000, "three pieces at the far completer")
    held = far.mem.requests[mark:mark + 2]
    silent = far.mem.requests[mark + 2]
    event = env.cycle + 1
    env.fail({far: 3})
    await wait_answers(env, handles, BOUND + 200, "reads outstanding at the FLR")
    for handle in handles:
        assert answer_kind(handle) == "CA" and len(handle.completions) == 1, \
            f"read outstanding at the FLR answered {answer_kind(handle)} in {len(handle.completions)} completion(s)"
        assert header_cycle(env.a, handle.completions[0]) <= event + BOUND
    await env.cycles(100)
    await rearm_after(env, far, "FLR with held tags", held=True)
    await clear_errors(far)

    # held tags stay out of use while their completions are still to come
    held_tags = {request.tag for request in held}
    mark_tx = len(far.ctrl.tx_log)
    before = [env.a.host.window_read(0, place_offset((0, 3), 0x1000 + 64 * n), 64) for n in range(40)]
    await wait_answers(env, before, 20_000, "reads while two tags are held")
    assert {answer_kind(handle) for handle in before} == {"data"}
    reused = [(cycle, tlp.tag) for cycle, tlp in far.ctrl.tx_log[mark_tx:] if tlp is not None and tlp.tag in held_tags
              and not tlp.is_completion()]
    assert not reused, f"tag held after the FLR given to a new piece before its completion arrived: {reused[:3]}"
    quarantine = silent.cycle + 2 * timeout * CYCLES_PER_US
    early = [cycle for cycle, tlp in far.ctrl.tx_log[mark_tx:] if tlp is not None and not tlp.is_completion()
             and tlp.tag == silent.tag and cycle <= quarantine]
    assert not early, f"tag {silent.tag} of the unanswered piece reused in cycle {early[0]}, before 2T from {silent.cycle}"

    for request in held:
        far.mem.release(request)
    await env.cycles(400)
    cause = (await bar0(far, REG_ERR_CAUSE))[0]
    unexpected = (await bar0(far, REG_CNT_UNEXP_CPL))[0]
    assert cause == 0 and unexpected == 0, f"late completions logged: ERR_CAUSE {cause:#x}, CNT_UNEXP_CPL {unexpected}"

    # every tag in use at once, so the freed ones come back with fresh data
    await env.wait_for(lambda: env.cycle > quarantine + CYCLES_PER_US * timeout // 4, 20_000, "quarantine over")
    far.mem.answer = Answer(hold_after=0)
    mark = len(far.mem.requests)
    after = [env.a.host.window_read(0, place_offset((0, 3), 0x4000 + 64 * n), 64) for n in range(32)]
    await env.wait_for(lambda: len(far.mem.requests) - mark >= 32, 8_000, "32 pieces on TX B")
    tags = {request.tag for request in far.mem.requests[mark:]}
    assert len(tags) == 32 and held_tags | {silent.tag} <= tags, f"32 pieces outstanding used tags {sorted(tags)}"
    far.mem.answer = Answer()
    for request in far.mem.requests[mark:]:
        far.mem.release(request)
    await wait_answers(env, after, 8_000, "reads on every tag")
    assert {answer_kind(handle) for handle in after} == {"data"}
    await env.quiesce()
    env.check()


# LINK DOWN AROUND THE ANSWER
class PortWatch:
    """Whether a TLP is on the TX port of one side in each cycle, as the controller samples it."""

    def __init__(self, side):
        self.ctrl = side.ctrl
        self.busy = {}
        self.sample = side.ctrl.sample_tx
        side.ctrl.sample_tx = self.hook

    def hook(self, cycle):
        valid = self.ctrl.tx_bus.tvalid.value
        self.busy[cycle] = bool(self.ctrl.tx_beats) or (valid.is_resolvable and bool(int(valid)))
        self.sample(cycle)

    def close(self):
        del self.ctrl.sample_tx


def built_after_event(port, kind, first, event):
    """Real data whose first completion starts after the boundary can only be a TLP that the egress had chosen
    before it. With the port empty at the boundary, such a TLP is presented two cycles after its choice
    (Containment, Events), so it starts at the latest in the cycle after the boundary, and real data starting
    later was built after the event."""
    boundary = event + EVENT_LATENCY
    if kind != "data" or first <= boundary + 1 or port.busy.get(boundary, False):
        return None
    return f"real data started in cycle {first}, {first - boundary} after the boundary {boundary} of the event in " \
           f"cycle {event}, with TX empty at the boundary"


async def race_round(env, host_side, offset, size, anchor, what, port=None):
    """One read of the far memory with the far link dropped offset cycles from the anchor cycle the callable gives.
    With port, real data built after the event is returned as a problem."""
    far = host_side.peer
    mark = len(far.mem.requests)
    handle = host_side.host.window_read(0, place_offset((0, 2), 0xC_0000 + 0x1000 * (env.rng.randrange(32))), size)
    await env.wait_for(lambda: len(far.mem.requests) > mark, 4_000, f"{what}: piece on TX {far.name}")
    cycle = await anchor(far, mark, handle)
    await at_cycle(env, cycle + offset - 1)
    event = env.cycle + 1
    env.fail({far: 1})
    await wait_answers(env, [handle], BOUND + 200, what)
    kind, first = check_one_answer(env, host_side, handle, event, what)
    assert first <= event + BOUND, f"{what}: answered in cycle {first}, more than {BOUND} cycles after the event"
    problem = None if port is None else built_after_event(port, kind, first, event)
    await env.cycles(100)
    await rearm_after(env, far, what)
    if port is not None:
        return kind, first - event, problem
    return kind, first - event


async def last_part_taken(env, far, mark, pieces, what):
    """Cycle in which the header of the last far completion of the read's pieces is taken on RX of far."""
    await env.wait_for(lambda: len(far.mem.requests) - mark >= pieces, 8_000, f"{what}: {pieces} piece(s) served")
    lasts = [request.planned[-1] for request in far.mem.requests[mark:mark + pieces]]
    return await when(env, lambda: all(getattr(cpl, "rx_cycle", None) is not None for cpl in lasts), 4_000,
                      f"{what}: last far completion on RX {far.name}")


@cocotb.test()
@with_context
async def test_link_down_at_completion_grant(dut):
    """The far link drops at each cycle from twelve before to five after the cycle in which the answer's first
    completion is taken by TX A (from a round without an event): one answer each, real or CA as the rules allow,
    both reached, and no real data from an answer built after the event while TX A was empty."""
    env = await start(dut, "grant_sweep_slate", watchdog=500_000, tx_pause=0, rx_gaps=0)
    host_side, far = env.a, env.b
    far.mem.latency = 16

    async def last_part(far_side, mark, handle):
        return await last_part_taken(env, far_side, mark, 1, "grant sweep")

    # calibration: the gap from the last far completion to the answer on an idle bridge
    mark = len(far.mem.requests)
    handle = host_side.host.window_read(0, place_offset((0, 2), 0xB_0000), 512)
    await env.wait_for(lambda: len(far.mem.requests) > mark, 4_000, "calibration piece")
    taken = await last_part(far, mark, handle)
    await wait_answers(env, [handle], 2_000, "calibration read")
    gap = header_cycle(host_side, handle.completions[0]) - taken
    env.log.info("answer taken by TX A %d cycles after the last far completion header", gap)
    await env.quiesce()

    outcomes, problems = [], []
    port = PortWatch(host_side)
    for offset in range(max(1, gap - 12), gap + 6):
        what = f"link B down {offset - gap:+d} cycles from the answer grant"
        kind, after, problem = await race_round(env, host_side, offset, 512, last_part, what, port)
        outcomes.append((offset - gap, kind, after))
        if problem:
            problems.append(f"{what}: {problem}")
    port.close()
    env.log.info("grant sweep (offset, answer, start after event): %s", outcomes)
    assert len(outcomes) >= 14, f"only {len(outcomes)} offsets fit before the grant"
    kinds = {kind for _, kind, _ in outcomes}
    assert kinds == {"CA", "data"}, f"the sweep reached only {kinds}: {outcomes}"
    await after_rearm_traffic(env, writes=10, reads=6)
    assert not problems, "; ".join(problems)


@cocotb.test()
@with_context
async def test_link_down_at_last_part(dut):
    """A 1 KB read in four pieces of sixteen 64-byte far completions, with the far link dropped 1 to 9 cycles after
    the header of its last part is taken on RX B: one answer each, real or all-ones as the rules allow."""
    env = await start(dut, "last_part_sweep_basalt", watchdog=500_000, mrrs=(512, 256), tx_pause=0, rx_gaps=0)
    host_side, far = env.a, env.b
    await set_all_ones(host_side, True)
    far.mem.latency = 16
    far.mem.split = 64

    async def last_part(far_side, mark, handle):
        return await last_part_taken(env, far_side, mark, 4, "last part sweep")

    outcomes = []
    for offset in range(1, 10):
        what = f"link B down {offset} cycle(s) after the last part"
        outcomes.append((offset, *await race_round(env, host_side, offset, 1024, last_part, what)))
        await set_all_ones(host_side, True)
    env.log.info("last part sweep (offset, answer, start after event): %s", outcomes)
    await after_rearm_traffic(env, writes=10, reads=6)


# FLR BETWEEN THE PARTS OF A PIECE
@cocotb.test()
@with_context
async def test_flr_between_split_completions(dut):
    """Far FLR after the first of four 64-byte completions of a 256-byte piece: one CA, and the three later parts
    dropped without a log. The tag stays held until the last part, and reads on every tag then get their data."""
    env = await start(dut, "flr_split_sienna", watchdog=300_000, ext_tag=(True, False))
    far = env.b
    mark = len(far.mem.requests)
    far.mem.plan(Answer(split=64, hold_after=1))
    handle = env.a.host.window_read(0, place_offset((0, 2), 0xD_0000), 256)
    await env.wait_for(lambda: len(far.mem.requests) > mark and far.mem.requests[mark].sent, 4_000, "first part sent")
    request = far.mem.requests[mark]
    first = request.sent[0][1]
    await env.wait_for(lambda: getattr(first, "rx_end", None) is not None, 2_000, "first part taken on RX B")
    await env.cycles(4)
    event = env.cycle + 1
    env.fail({far: 3})
    await wait_answers(env, [handle], BOUND + 200, "read split at the far side")
    assert answer_kind(handle) == "CA" and len(handle.completions) == 1, \
        f"read answered {answer_kind(handle)} in {len(handle.completions)} completion(s), expected one CA"
    assert header_cycle(env.a, handle.completions[0]) <= event + BOUND
    await env.cycles(100)
    await rearm_after(env, far, "FLR between split completions", held=True)
    await clear_errors(far)

    # the second part arrives, and the tag is still held for the last two
    request.answer.hold_after = 2
    far.mem.release(request)
    await env.wait_for(lambda: len(request.sent) == 2, 2_000, "second part sent")
    mark_tx = len(far.ctrl.tx_log)
    handles = [env.a.host.window_read(0, place_offset((0, 3), 0x2000 + 64 * n), 64) for n in range(40)]
    await wait_answers(env, handles, 20_000, "reads while the tag waits for its last parts")
    reused = [cycle for cycle, tlp in far.ctrl.tx_log[mark_tx:] if tlp is not None and not tlp.is_completion()
              and tlp.tag == request.tag]
    assert not reused, f"tag {request.tag} given to a new piece in cycle {reused[0]} before its last part arrived"
    request.answer.hold_after = None
    far.mem.release(request)
    await env.wait_for(lambda: not request.pending, 2_000, "last parts sent")
    await env.cycles(300)
    cause = (await bar0(far, REG_ERR_CAUSE))[0]
    unexpected = (await bar0(far, REG_CNT_UNEXP_CPL))[0]
    assert cause == 0 and unexpected == 0, f"late parts logged: ERR_CAUSE {cause:#x}, CNT_UNEXP_CPL {unexpected}"
    assert {answer_kind(handle) for handle in handles} == {"data"}

    far.mem.answer = Answer(hold_after=0)
    mark = len(far.mem.requests)
    handles = [env.a.host.window_read(0, place_offset((0, 3), 0x6000 + 64 * n), 64) for n in range(32)]
    await env.wait_for(lambda: len(far.mem.requests) - mark >= 32, 6_000, "32 pieces on TX B")
    tags = {r.tag for r in far.mem.requests[mark:]}
    assert request.tag in tags, f"tag {request.tag} not used again once its last part arrived: {sorted(tags)}"
    far.mem.answer = Answer()
    for held in far.mem.requests[mark:]:
        far.mem.release(held)
    await wait_answers(env, handles, 8_000, "reads on every tag")
    assert {answer_kind(handle) for handle in handles} == {"data"}
    await env.quiesce()
    env.check()


# ANSWERS QUEUED BEHIND A HELD TX
@cocotb.test()
@with_context
async def test_answer_kind_for_queued_not_started(dut):
    """With TX X held until the far link drops, 24 reads whose data has all arrived wait for their answers:
    each gets the synthesized response, apart from at most the one TLP already offered on the port. CA mode
    with A as requester, then all-ones mode with B."""
    env = await start(dut, "queued_kind_ochre", watchdog=400_000, rx_gaps=0)
    problems = []
    for host_side, all_ones in ((env.a, False), (env.b, True)):
        far = host_side.peer
        what = f"side {host_side.name}, {SYNTHESIZED[all_ones]} mode"
        await set_all_ones(host_side, all_ones)
        await env.quiesce()
        host_side.ctrl.tx_pause(1.0)
        mark = len(far.mem.requests)
        handles = [host_side.host.window_read(0, place_offset((0, 2), 0xE_0000 + 512 * n), 512) for n in range(24)]
        await env.wait_for(lambda: len(far.mem.requests) - mark >= 24 and not far.mem.jobs and all(
            getattr(r.planned[-1], "rx_end", None) is not None for r in far.mem.requests[mark:]), 8_000,
            f"{what}: all far data arrived")
        await env.cycles(200)
        assert not any(handle.completions for handle in handles), f"{what}: an answer left while TX was held"
        event = env.cycle + 1
        env.fail({far: 1})
        await env.cycles(EVENT_LATENCY + 2)
        host_side.ctrl.tx_pause(0.3)
        await wait_answers(env, handles, BOUND + 400, what)
        kinds = [answer_kind(handle) for handle in handles]
        real = [handle for handle, kind in zip(handles, kinds) if kind == "data"]
        other = set(kinds) - {"data", SYNTHESIZED[all_ones]}
        assert not other, f"{what}: answers {other}"
        firsts = sorted(header_cycle(host_side, handle.completions[0]) for handle in handles)
        if len(real) > 1 or (real and header_cycle(host_side, real[0].completions[0]) != firsts[0]):
            problems.append(f"{what}: {len(real)} of 24 reads answered with real data after the event, where only "
                            f"the one answer already offered on the held port may be")
        env.log.info("%s: %d real, %d synthesized", what, len(real), len(kinds) - len(real))
        await env.cycles(100)
        await rearm_after(env, far, what)
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


# MSI-X RAISE AND MASK AGAINST THE EGRESS
VECTOR = 4
MASK_OFFSETS = tuple(range(-30, -10, 4)) + tuple(range(-10, 20)) + tuple(range(20, 61, 5))
MASK_MARGIN = 20  # a Mask write taken this many cycles before the doorbell is applied before the raise


class DeferredDecode:
    """Keeps the model from decoding one RX TLP until decode(), so that it sees the Mask write after the doorbell
    and leaves both outcomes open; the test then places the outcome itself."""

    def __init__(self, env, tlp):
        self.env = env
        self.tlp = tlp
        self.items = []
        self.dispatch = env.dispatch
        env.dispatch = self.hook

    def hook(self, ctrl, frame, item):
        if item.tlp is self.tlp:
            self.items.append((ctrl.name, item))
            ctrl.queue_rx(frame, item.tlp)
            return None
        return self.dispatch(ctrl, frame, item)

    def decode(self):
        del self.env.dispatch
        for name, item in self.items:
            outcome = self.env.model.receive(name, item)
            outcome.rx_tlp = item.tlp
            outcome.source = name
            self.env.scoreboard.expect(name, outcome)


def consistent_threshold(samples, low_outcome):
    """True when one threshold splits the deltas: every low_outcome sample has a smaller delta than every other."""
    low = [delta for delta, outcome in samples if outcome == low_outcome]
    high = [delta for delta, outcome in samples if outcome != low_outcome]
    return not low or not high or max(low) < min(high)


@cocotb.test()
async def test_msix_raise_and_mask_timing(dut):
    """The last two rules of MSI-X. A vector raised again around the cycle its write starts on a held TX B is sent
    once if raised before that cycle and twice from it on. A Mask bit set around the cycle the egress takes the
    vector, with the Mask write moved from thirty cycles before to sixty after the doorbell that raises it, leaves
    it sent at once or held in the PBA and sent once unmasked, and the sweep reaches both."""
    env = await msg_start(dut, "msix_race_lichen", rx_gaps=0)
    near, far = env.a, env.b
    bit = 1 << VECTOR
    view = Vectors(far)
    await enable_doorbells(far, view, [VECTOR])
    await settle(env)

    # raised again around the start of its write
    raised = []
    for offset in range(0, 64, 3):
        await far.host.bar0_write(REG_DB_STATUS, [bit])
        await env.cycles(40)
        far.ctrl.tx_pause(1.0)
        await env.cycles(4)
        mark = view.mark()
        near.host.send(posted_write_tlp(near, REG_PEER_DB_SET, [bit]))
        await env.cycles(200)
        await far.host.bar0_write(REG_DB_STATUS, [bit])
        await env.cycles(40)
        again = posted_write_tlp(near, REG_PEER_DB_SET, [bit])
        near.host.send(again)
        await at_cycle(env, env.cycle + offset)
        far.ctrl.tx_pause(0.3)
        await env.wait_for(lambda: view.seen(mark), 2_000, f"offset {offset}: MSI-X write")
        await env.cycles(400)
        starts = [cycle for cycle, tlp in far.ctrl.tx_log[mark:] if tlp is not None and view.vector_of(tlp) == VECTOR]
        count = len(starts)
        delta = starts[0] - again.rx_cycle
        raised.append((delta, count))
        assert count in (1, 2), f"raise offset {offset}: vector sent {count} times, the rules give once or twice"
    env.log.info("raise sweep (first start minus RX of the second raise, writes): %s", raised)
    assert consistent_threshold(raised, 2), \
        f"vector sent twice with its write starting later than a round where it was sent once: {raised}"
    assert {count for _, count in raised} == {1, 2}, f"the sweep did not cross the start of the write: {raised}"
    await settle(env)

    # Mask bit set around the raise and the take. Zero posted credit on TX B does not keep the egress from
    # taking a vector, so the Mask write is moved across the doorbell that raises it instead.
    far.ctrl.tx_pause(0)
    masked = []
    for offset in MASK_OFFSETS:
        await far.host.bar0_write(REG_DB_STATUS, [bit])
        await settle(env)
        mark = view.mark()
        doorbell = posted_write_tlp(near, REG_PEER_DB_SET, [bit])
        mask = posted_write_tlp(far, entry_offset(VECTOR, ENTRY_CONTROL), [VECTOR_MASKED])
        held = DeferredDecode(env, mask)
        base = env.cycle + 40
        for cycle, action in sorted([(base, "doorbell"), (base + offset, "mask")], key=lambda pair: pair[0]):
            await at_cycle(env, cycle)
            if action == "doorbell":
                near.host.send(doorbell)
            else:
                far.host.send(mask)
        held.decode()
        await env.cycles(300)
        sent = view.seen(mark).count(VECTOR)
        pending = (await read(far, REG_MSIX_PBA)) >> VECTOR & 1
        assert sent + pending == 1, \
            f"mask offset {offset}: {sent} write(s) sent and PBA bit {pending} before unmask, expected exactly one of them"
        await view.mask(VECTOR, False)
        await env.cycles(300)
        total = view.seen(mark).count(VECTOR)
        assert total == 1, f"mask offset {offset}: vector sent {total} times in all, expected once"
        assert not (await read(far, REG_MSIX_PBA)) >> VECTOR & 1, f"mask offset {offset}: PBA bit left set after unmask"
        delta = mask.rx_cycle - doorbell.rx_cycle
        masked.append((delta, "sent" if sent else "held"))
        if delta <= -MASK_MARGIN:
            assert not sent, f"mask offset {offset}: Mask write taken {-delta} cycles before the doorbell, vector sent"
    env.log.info("mask sweep (RX of the mask write minus RX of the doorbell, outcome): %s", masked)
    assert consistent_threshold(masked, "held"), \
        f"vector held by its mask in a round whose Mask write came later than a round where it was sent: {masked}"
    reached = {outcome for _, outcome in masked}
    assert reached == {"sent", "held"}, f"the mask sweep reached only {reached}: {masked}"
    await settle(env)
    env.check()


# SECOND INITIATE FLR
@cocotb.test()
@with_context
async def test_second_initiate_flr_while_first_waits(dut):
    """Host B writes Initiate FLR twice while TX B holds the first completion: both writes are completed, side B
    goes through one function reset, and the Containment rules then hold for traffic from A."""
    env = await start(dut, "double_flr_marble", watchdog=300_000)
    flow = Traffic(env, env.a, 30, 8)
    await env.wait_for(lambda: flow.sent >= 6, 10_000, "traffic from A")
    host = env.b.host
    env.b.ctrl.tx_pause(1.0)
    control = env.b.state.device_control | DEVCTL_INITIATE_FLR
    tasks, writes = [], []
    for number in range(2):
        tlp = host.config_tlp(TlpType.CFG_WRITE_0, CFG_DEVICE_CONTROL)
        tlp.data = bytearray(control.to_bytes(4, "little"))
        writes.append(tlp)
        tasks.append(cocotb.start_soon(host.request(tlp)))
        await env.wait_for(lambda: getattr(tlp, "rx_end", None) is not None, 2_000, f"Initiate FLR write {number + 1} on RX B")
        await env.cycles(40)

    lows = []
    ready = env.b.ctrl.rx_bus.tready

    async def watch(cycles):
        edge = RisingEdge(env.dut.i_clk)
        for _ in range(cycles):
            await edge
            lows.append(ready.value.binstr != "1")

    watcher = cocotb.start_soon(watch(600))
    env.b.ctrl.tx_pause(0.3)
    await env.cycles(600)
    problems = []
    completions = []
    for tlp, task in zip(writes, tasks):
        if not task.done():
            # reported, then taken off the scoreboard so that the rest of the test can run
            key = (int(tlp.requester_id), tlp.tag)
            env.scoreboard.completions["B"].pop(key, None)
            env.scoreboard.waiters["B"].pop(key, None)
            task.kill()
            completions.append(None)
            continue
        try:
            completions.append(await task)
        except RequestAborted:
            completions.append(None)
    results = [None if completion is None else completion.status for completion in completions]
    if results != [0, 0]:
        problems.append(f"Initiate FLR writes completed with {results} (None: no completion), expected SC for both")
    starts = [header_cycle(env.b, completion) for completion in completions if completion is not None]
    env.log.info("Initiate FLR completions started in cycles %s", starts)
    await watcher
    runs, length = [], 0
    for low in lows + [False]:
        if low:
            length += 1
        elif length:
            runs.append(length)
            length = 0
    resets = [run for run in runs if run >= 12]
    if len(resets) != 1:
        problems.append(f"RX B held low for runs of {runs} cycles after the writes, expected one function reset")

    await flow.done()
    await wait_answers(env, [handle for _, handle in flow.handles], 4_000, "reads from A")
    kinds = {answer_kind(handle) for _, handle in flow.handles}
    assert kinds <= {"data", "CA"}, f"reads from A answered {kinds}"
    await reenumerate(env, env.b)
    await env.cycles(200)
    await check_record(env.a, 4, "B", "second Initiate FLR")
    status = (await bar0(env.a, REG_CONT_STATUS))[0]
    assert status & STATUS_CONTAINED, f"CONT_STATUS {status:#x} after the Initiate FLR"
    await check_dropped(env, env.a, "second Initiate FLR")
    await clear_record(env)
    await env.rearm()
    try:
        await after_rearm_traffic(env, writes=10, reads=4)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


# FLUSH FINISHED WHILE A SIDE IS DOWN
@cocotb.test()
@with_context
async def test_cont_status_flush_finished_while_side_down(dut):
    """Link B drops under traffic both ways. Once everything owed is answered or dropped, CONT_STATUS read from A
    shows the flush finished while B is still down, also after window traffic from A while contained. B then
    comes up with an access in its first cycle, both arm, and traffic crosses again."""
    env = await start(dut, "flush_status_pewter", watchdog=400_000)
    flows = {side.name: Traffic(env, side, 60, 16) for side in env.sides}
    await env.wait_for(lambda: all(flow.sent >= 12 for flow in flows.values()), 20_000, "traffic on both sides")
    event = env.cycle + 1
    env.fail({env.b: 1})
    for flow in flows.values():
        await flow.done()
    await wait_answers(env, [handle for _, handle in flows["A"].handles], 4 * BOUND, "reads of side A")
    late = [handle for _, handle in flows["A"].handles if getattr(handle.request, "rx_cycle", event) < event
            and max(c.offered for c in handle.completions) > event + BOUND]
    assert not late, f"{len(late)} read(s) of side A answered more than {BOUND} cycles after the event"
    await env.quiesce()

    problems = []

    async def flushed(what, armed=()):
        """CONT_STATUS from A with B down: contained, B in reset, the armed bits given, and the flush finished
        within a few hundred cycles of the last TLP."""
        want = STATUS_CONTAINED | STATUS_IN_RESET["B"]
        for name in armed:
            want |= STATUS_ARMED[name]
        seen = []
        for _ in range(6):
            status = (await bar0(env.a, REG_CONT_STATUS))[0]
            assert status & 0x3D == want, f"{what}: CONT_STATUS {status:#x}, expected {want | STATUS_FLUSHED:#x} with B down"
            seen.append(status)
            await env.cycles(100)
        if not all(status & STATUS_FLUSHED for status in seen[2:]):
            problems.append(f"{what}: CONT_STATUS read {[hex(status) for status in seen]} with everything answered "
                            f"and dropped and B down, bit 1 (flush finished) clear")

    await flushed("after the link down")
    await env.a.host.bar0_write(REG_CONT_CTRL, [CONT_ARM])
    await flushed("after side A armed", armed="A")
    host = env.a.host
    for number in range(4):
        host.window_write(0, place_offset((0, 2), 0xF_0000 + 0x100 * number), bytes(range(64)))
    reads = [host.window_read(0, place_offset((0, 2), 0xF_8000 + 0x200 * n), 512) for n in range(3)]
    await wait_answers(env, reads, 2_000, "reads while contained")
    assert {answer_kind(handle) for handle in reads} == {"CA"}
    await env.quiesce()
    await flushed("after window traffic while contained", armed="A")

    env.recover(env.b)
    await first_cycle_access(env, env.b, [])
    await reenumerate(env, env.b)
    cause = (await bar0(env.b, REG_ERR_CAUSE))[0]
    refused = (await bar0(env.b, REG_CNT_REFUSED))[0]
    assert cause in (ERR_VALID | 4, ERR_VALID | 1) and refused >= 1, \
        f"write in the first cycle after link B returned: ERR_CAUSE {cause:#x}, CNT_REFUSED {refused}"
    await clear_errors(env.b)
    await check_dropped(env, env.a, "link B down")
    await clear_record(env)
    await env.rearm(order=("B", "A"))
    status = (await bar0(env.b, REG_CONT_STATUS))[0]
    assert not status & (STATUS_CONTAINED | STATUS_ARMED["A"] | STATUS_ARMED["B"]), f"CONT_STATUS {status:#x} after re-arm"
    await after_rearm_traffic(env, writes=30, reads=8)
    assert not problems, "; ".join(problems)


# ARM AND RECORD CLEAR AROUND AN EVENT
def arm_and_clear_tlp(host):
    """One two-DW BAR0 write of CONT_CTRL.ARM and CONT_CAUSE bit 31."""
    address = host.bars[0] + REG_CONT_CTRL
    tlp = host.memory_tlp(True, address)
    tlp.address = address
    tlp.data = bytearray(b"".join(value.to_bytes(4, "little") for value in (CONT_ARM, CONT_VALID)))
    tlp.length = 2
    tlp.first_be, tlp.last_be = 0xF, 0xF
    return tlp


@cocotb.test()
@with_context
async def test_arm_and_clear_taken_around_event(dut):
    """While contained, host A arms and clears the record in one write, and side B gets an FLR a few cycles before
    or after RX A takes the write's last beat. Taken before the cycle the event is acted on (the input edge plus
    two), the arm is lost and the clear leaves the FLR recorded. Taken in that cycle or later, A stays armed and
    the record reads empty."""
    env = await start(dut, "arm_race_garnet", watchdog=600_000, tx_pause=0.0, rx_gaps=0.0)
    env.fail({env.b: EVENT_LINK_DOWN})
    await env.cycles(200)
    env.recover(env.b)
    await reenumerate(env, env.b)
    await env.quiesce()
    host = env.a.host

    async def send_write(cycle):
        await at_cycle(env, cycle)
        tlp = arm_and_clear_tlp(host)
        env.model.cont.pending = True
        host.send(tlp)
        return tlp

    # Cycles from queueing the write to RX A taking its last beat, with RX A idle and no gaps
    queued = env.cycle + 2
    tlp = await send_write(queued)
    await when(env, lambda: getattr(tlp, "rx_end", None) is not None, 200, "last beat of the calibration write")
    lead = tlp.rx_end - queued
    await env.cycles(100)
    env.model.cont.pending = False
    env.model.cont.armed = {"A": True, "B": False}
    env.model.cont.cause, env.model.cont.failed, env.model.cont.header = 0, None, None

    # offset is the edge that first samples the FLR input less the edge that takes the write's last beat. The
    # input is driven in the cycle before the edge that samples it.
    seen = set()
    problems = []
    for offset in range(-3, 5):
        await env.cycles(7)
        queued = env.cycle + 2
        driven = queued + lead + offset - 1
        if driven < queued:
            queued, driven = 2 * queued - driven, queued
            await at_cycle(env, driven)
            env.fail({env.b: EVENT_FLR})
            tlp = await send_write(queued)
        else:
            tlp = await send_write(queued)
            await at_cycle(env, driven)
            env.fail({env.b: EVENT_FLR})
        env.model.cont.pending = True
        sampled = driven + 1
        await when(env, lambda: getattr(tlp, "rx_end", None) is not None, 200, "last beat of the write")
        await env.cycles(80)
        env.recover(env.b)
        await reenumerate(env, env.b)
        await env.quiesce()
        actual = sampled - tlp.rx_end
        seen.add(actual)
        kept = actual <= -2
        what = f"FLR input sampled {actual:+d} cycles from the last beat of the arm and clear write"
        status = (await bar0(env.a, REG_CONT_STATUS))[0]
        want = STATUS_CONTAINED | (STATUS_ARMED["A"] if kept else 0)
        if status & 0xD != want:
            problems.append(f"{what}: CONT_STATUS {status:#x}, expected bits 0, 2 and 3 as {want:#x}")
        cause = (await bar0(env.a, REG_CONT_CAUSE))[0]
        want = 0 if kept else expected_cause(EVENT_FLR, "B")
        if cause & ~CONT_HAS_HEADER != want:
            problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected {want:#x}")
        # The model cannot place the race, so it takes the outcome read back, checked above
        env.model.cont.pending = False
        env.model.cont.armed = {"A": bool(status & STATUS_ARMED["A"]), "B": False}
        env.model.cont.cause = cause & 0x7
        env.model.cont.failed = ("B" if cause & CONT_FAILED_B else "A") if cause & CONT_VALID else None
        env.model.cont.header = None
    assert not problems, "; ".join(problems)
    assert {-2, -1, 0, 1, 2} <= seen, f"testbench: offsets {sorted(seen)} placed, the rule's edges missed"

    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)
