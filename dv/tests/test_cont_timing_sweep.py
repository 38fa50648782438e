import cocotb
from cocotb.triggers import RisingEdge

from tb.controller import DEFAULT_CREDITS
from tb.model import (
    CAUSE_MEMORY_DISABLED, CFG_MSIX_CAP, ERR_VALID, REG_CNT_REFUSED, REG_ERR_CAUSE, REG_ERR_HDR0, REG_RID_CTRL, CONT_ARM,
    CONT_FAILED_B, CONT_HAS_HEADER, CONT_VALID, EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, MASK32, MEMORY_WRITES,
    REG_CONT_CAUSE, REG_CONT_CTRL, REG_CONT_DROPPED, REG_CONT_HDR0, REG_CONT_STATUS, STATUS_ARMED, STATUS_CONTAINED,
    STATUS_FLUSHED, STATUS_IN_RESET,
)
from tb.msg_model import CAP_ENABLE_BIT, REG_DB_MASK, REG_DB_STATUS, REG_EVENT_VECTOR, REG_PEER_DB_SET, REG_SPAD
from tb.scoreboard import EVENT_LATENCY
from tb.tlp_stream import header_dwords
from test_cont import (
    after_rearm_traffic, answer_kind, bar0, clear_record, place_offset, program_segments, reenumerate, start,
    wait_answers, with_context,
)
from test_cont_races import arm_and_clear_tlp, at_cycle, header_cycle
from test_cont_rearm import measure_leads
from test_cont_corners import outcome
from test_msg import Vectors, posted_write_tlp

CODES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}
RESET_CYCLES = 80  # cycles the event input is held before the side recovers
FLUSH_LIMIT = 1_500
# A BAR0 write has one payload beat, so it leaves the receive pipeline 4 cycles after RX takes its last beat
# (Containment, Events). With the event acted on EVENT_LATENCY edges after the edge that first samples its input,
# a write of the failed side is still in the pipeline when that edge is at most this many cycles after its last beat.
PIPELINE_EXIT = 4
IN_PIPELINE = PIPELINE_EXIT - EVENT_LATENCY
# Offsets are the edge that first samples the event input less the edge that takes the write's last beat.
LIVE_OFFSETS = tuple(range(8, -5, -1))
FAILED_OFFSETS = tuple(range(8, 0, -1))
PEER_OFFSETS = tuple(range(14, -5, -1))
CONT_OFFSETS = (REG_CONT_STATUS, REG_CONT_CAUSE, REG_CONT_DROPPED) + tuple(REG_CONT_HDR0 + 4 * n for n in range(4))
PLACE = (0, 2)  # window 0 segment 2, 1 MB from its BAR offset 0x20_0000
QUEUED = 3  # window writes held by posted credit when the event comes
PRIMED = 1  # window writes dropped while contained before a CONT_DROPPED clear round
LOCAL_SPAD = 15  # a two-DW write of SPAD15 and PEER_SPAD0 is a peer write that leaves SPAD15 unchanged
PEER_SPAD = 0
DOORBELL = 6
EVENT_VECTOR = 11


# MODEL-FREE REGISTER READS
class OpenRegisters:
    """BAR0 reads of the given registers are judged by the test, which knows the cycle placement the
    transaction-level model cannot see, so the model's prediction leaves their data open."""

    def __init__(self, env, offsets):
        self.env = env
        self.offsets = set(offsets)
        self.expect = env.scoreboard.expect
        env.scoreboard.expect = self.hook

    def hook(self, name, outcome):
        completion = outcome.completion
        tlp = getattr(outcome, "rx_tlp", None)
        if outcome.action == "register read" and completion is not None and tlp is not None:
            first = tlp.address - self.env.side(name).host.bars[0]
            care = list(completion.care or [MASK32] * tlp.length)
            for index in range(tlp.length):
                if first + 4 * index in self.offsets:
                    care[index] = 0
            completion.care = care
        self.expect(name, outcome)


def decode_cause(value):
    if not value & CONT_VALID:
        return None
    return value & 0x7, "B" if value & CONT_FAILED_B else "A"


def cause_text(record):
    return "empty" if record is None else f"{CODES.get(record[0], record[0])} of {record[1]}"


async def wait_flushed(env, side, what, problems):
    """CONT_STATUS read by side once the flush has finished, or the last value read and a problem."""
    start_cycle = env.cycle
    while True:
        status = (await bar0(side, REG_CONT_STATUS))[0]
        if status & STATUS_FLUSHED or env.cycle - start_cycle > FLUSH_LIMIT:
            break
        await env.cycles(20)
    if not status & STATUS_FLUSHED:
        problems.append(f"{what}: flush not finished {FLUSH_LIMIT} cycles after recovery, CONT_STATUS {status:#x}")
    return status


# PLACEMENT
async def place(env, writes, offset, failed, code):
    """Queue writes so that RX takes the last beat of each in cycle T, and drive the event input of failed so
    that edge T + offset first samples it. A write of the failed side that would be queued after its input changed
    is left out. Returns T, the sampling edge and the TLPs sent."""
    target = env.cycle + 6 + max(env.leads.values()) + max(0, -offset)
    driven = target + offset - 1
    actions = [(driven, 1, None, None)]
    for side, tlp in writes:
        cycle = target - env.leads[side.name]
        if side is failed and cycle >= driven:
            continue
        actions.append((cycle, 0, side, tlp))
    sent = []
    for cycle, kind, side, tlp in sorted(actions, key=lambda action: action[:2]):
        await at_cycle(env, cycle)
        if kind:
            env.fail({failed: code})
        else:
            side.host.send(tlp)
            sent.append(tlp)
    return target, driven + 1, sent


async def taken(env, tlp, what):
    await env.wait_for(lambda: getattr(tlp, "rx_end", None) is not None, 400, f"{what}: last beat on RX")
    return tlp.rx_end


async def recover(env, failed, segments=False):
    await env.cycles(RESET_CYCLES)
    env.recover(failed)
    await reenumerate(env, failed, segments=segments)
    await env.quiesce()


# ARM AND RECORD CLEAR
class RecordState:
    """The record that the specification leaves after the rounds so far."""

    def __init__(self, record):
        self.record = record


async def record_round(env, code, failed, writer, offset, state):
    """One write of CONT_CTRL.ARM and CONT_CAUSE bit 31 by writer, RX taking its last beat in T, with the event
    input of failed first sampled in T + offset. When the live host writes, the failed host writes ARM in the
    same cycle where its input still allows it."""
    live = failed.peer
    role = "live" if writer is live else "failed"
    planned = f"{CODES[code]} of {failed.name}, arm and clear by {role} host {writer.name}"
    write = arm_and_clear_tlp(writer.host)
    writes = [(writer, write)]
    if writer is live:
        writes.append((failed, posted_write_tlp(failed, REG_CONT_CTRL, [CONT_ARM])))
    _, sampled, _ = await place(env, writes, offset, failed, code)
    actual = sampled - await taken(env, write, planned)
    what = f"{planned}, input sampled {actual:+d} from the last beat"
    await recover(env, failed)

    # The live host's write is taken before the event is acted on when actual > -EVENT_LATENCY, so its arm is lost
    # and its clear comes first (Ordering). The failed host's write is discarded with the receive pipeline when
    # actual <= IN_PIPELINE, and otherwise applied before the event (Containment, Events).
    if writer is live:
        first = actual > -EVENT_LATENCY
        want_record = (code, failed.name) if first else None
        want_armed = set() if first else {live.name}
    else:
        first = actual > IN_PIPELINE
        want_record = (code, failed.name) if first or state.record is None else state.record
        want_armed = set()

    problems = []
    status = await wait_flushed(env, live, what, problems)
    armed = {name for name in "AB" if status & STATUS_ARMED[name]}
    if not status & STATUS_CONTAINED or armed != want_armed or status & (STATUS_IN_RESET["A"] | STATUS_IN_RESET["B"]):
        problems.append(f"{what}: CONT_STATUS {status:#x}, expected contained, armed {sorted(want_armed) or 'none'} "
                        f"and no side in reset")
    seen = {}
    for side in env.sides:
        value = (await bar0(side, REG_CONT_CAUSE))[0]
        seen[side.name] = value
        if decode_cause(value) != want_record or value & CONT_HAS_HEADER:
            problems.append(f"{what}: CONT_CAUSE {value:#x} read by host {side.name} ({cause_text(decode_cause(value))}), "
                            f"expected {cause_text(want_record)} with bit 30 clear (old record {cause_text(state.record)})")
    header = await bar0(live, REG_CONT_HDR0, 2) + await bar0(live, REG_CONT_HDR0 + 8, 2)
    if any(header):
        problems.append(f"{what}: CONT_HDR {[hex(dword) for dword in header]} with no window TLP sent")
    # the next round expects the record the specification leaves, not the one read back
    state.record = want_record
    env.log.info("%s: CONT_STATUS %#x, CONT_CAUSE %#x", what, status, seen[live.name])
    return actual, problems


async def record_sweep(dut, seed, code):
    env = await start(dut, seed, watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    env.fail({env.b: code})
    await recover(env, env.b)
    await measure_leads(env)
    state = RecordState((code, "B"))
    problems, placed = [], set()
    for offset in LIVE_OFFSETS:
        for failed in env.sides:
            actual, found = await record_round(env, code, failed, failed.peer, offset, state)
            placed.add(("live", actual))
            problems += found
    for offset in FAILED_OFFSETS:
        for failed in env.sides:
            actual, found = await record_round(env, code, failed, failed, offset, state)
            placed.add(("failed", actual))
            problems += found
    wanted = {("live", offset) for offset in LIVE_OFFSETS} | {("failed", offset) for offset in FAILED_OFFSETS}
    assert wanted <= placed, f"testbench: offsets {sorted(wanted - placed)} never placed"
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


async def finish_contained(env):
    """Clear the record and the count, re-arm and check traffic both ways and the scoreboard."""
    for side in env.sides:
        await program_segments(env, side)
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)


@cocotb.test()
@with_context
async def test_arm_and_cause_clear_around_link_down(dut):
    """Contained bridge. A host writes CONT_CTRL.ARM and CONT_CAUSE bit 31 in one write, RX takes its last beat in
    cycle T, and i_link_up of either side falls so that T-4 to T+8 first samples it. From the live host, a write
    taken before the cycle the event is acted on loses its arm and its clear comes first, so the new event is
    recorded, and a later one leaves the host armed and the record empty. From the failed host (T+1 to T+8), the
    write is discarded while still in the receive pipeline and applied before the event once it has left, and
    never arms. Every offset is checked and every wrong one reported."""
    await record_sweep(dut, "link_down_record_sweep_tamarind", EVENT_LINK_DOWN)


@cocotb.test()
@with_context
async def test_arm_and_cause_clear_around_hot_reset(dut):
    """The same sweep with i_hot_reset rising."""
    await record_sweep(dut, "hot_reset_record_sweep_juniper", EVENT_HOT_RESET)


@cocotb.test()
@with_context
async def test_arm_and_cause_clear_around_flr(dut):
    """The same sweep with i_flr rising, both sides and both writers."""
    await record_sweep(dut, "flr_record_sweep_quartz", EVENT_FLR)


# CONT_DROPPED CLEAR
async def dropped_round(env, code, failed, writer, offset, number):
    """While contained, CONT_DROPPED is cleared and PRIMED window writes of the live host are dropped, and the
    bridge re-arms. QUEUED window writes from the live host then wait for posted credit at TX of failed. writer
    writes 0 to CONT_DROPPED, RX takes its last beat in T, and the event input of failed is first sampled in
    T + offset."""
    live = failed.peer
    role = "live" if writer is live else "failed"
    planned = f"{CODES[code]} of {failed.name}, CONT_DROPPED clear by {role} host {writer.name}"
    problems = []

    # a count of PRIMED before the round, so that a lost clear reads above QUEUED
    await live.host.bar0_write(REG_CONT_DROPPED, [0])
    await env.quiesce()
    for index in range(PRIMED):
        live.host.window_write(PLACE[0], place_offset(PLACE, 0x8_0000 + 0x100 * ((PRIMED * number + index) % 256)),
                               bytes(64))
    await env.quiesce()
    primed = (await bar0(live, REG_CONT_DROPPED))[0]
    if primed != PRIMED:
        problems.append(f"{planned}: CONT_DROPPED {primed} after a clear and {PRIMED} window write(s) dropped while "
                        f"contained, expected {PRIMED}")
    await env.rearm()
    failed.ctrl.set_credits(ph=0)
    mark = len(failed.ctrl.tx_log)
    base = 0x1_0000 + 0x1000 * (number % 32)
    queued = [live.host.window_write(PLACE[0], place_offset(PLACE, base + 0x100 * n), bytes(range(64)))
              for n in range(QUEUED)]
    await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in queued), 1_000,
                       f"{planned}: writes taken on RX {live.name}")
    await env.cycles(40)
    write = posted_write_tlp(writer, REG_CONT_DROPPED, [0])
    _, sampled, _ = await place(env, [(writer, write)], offset, failed, code)
    actual = sampled - await taken(env, write, planned)
    what = f"{planned}, input sampled {actual:+d} from the last beat"
    await env.cycles(RESET_CYCLES)
    failed.ctrl.set_credits(ph=DEFAULT_CREDITS["ph"])
    env.recover(failed)
    await reenumerate(env, failed)
    await env.quiesce()

    delivered = sum(1 for _, tlp in failed.ctrl.tx_log[mark:] if tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES)
    if delivered:
        problems.append(f"{what}: {delivered} write(s) held by credit at the event reached TX {failed.name}")
    value = (await bar0(live, REG_CONT_DROPPED))[0]
    # A clear taken before the cycle the event is acted on comes first (Ordering). One taken later meets writes
    # that the event has already dropped; the specification gives no cycle by which they are counted, so any
    # count up to QUEUED is taken. The failed host's clear is discarded while it is still in the receive pipeline.
    if writer is live:
        allowed = (QUEUED,) if actual > -EVENT_LATENCY else tuple(range(QUEUED + 1))
    else:
        allowed = (QUEUED,) if actual > IN_PIPELINE else (PRIMED + QUEUED,)
    if value not in allowed:
        problems.append(f"{what}: CONT_DROPPED {value} with {PRIMED} before, expected "
                        f"{' or '.join(map(str, allowed))}")
    env.log.info("%s: CONT_DROPPED %d (%d before)", what, value, primed)
    env.model.cont.settle_dropped(value)
    env.scoreboard.settle_dropped()
    return actual, problems


async def dropped_sweep(dut, seed, rounds):
    env = await start(dut, seed, watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    env.fail({env.b: EVENT_LINK_DOWN})
    await recover(env, env.b, segments=True)
    await measure_leads(env)
    problems, placed = [], set()
    for number, (code, failed_name, role, offset) in enumerate(rounds):
        failed = env.a if failed_name == "A" else env.b
        writer = failed if role == "failed" else failed.peer
        actual, found = await dropped_round(env, code, failed, writer, offset, number)
        placed.add((code, failed_name, role, actual))
        problems += found
    wanted = set(rounds)
    assert wanted <= placed, f"testbench: rounds {sorted(wanted - placed)} never placed"
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


@cocotb.test()
@with_context
async def test_dropped_clear_by_live_host_around_link_down(dut):
    """Each round starts from a count of one, a window write dropped while contained, and re-arms. Three window
    writes from the live host then wait for posted credit at the failed side's TX, the live host writes 0 to
    CONT_DROPPED, RX takes it in cycle T, and the other side's link drops so that T-4 to T+8 first samples it,
    for each side failing. A clear taken before the cycle the event is acted on comes first, so CONT_DROPPED
    reads the three dropped writes. A later clear leaves 0 to 3, never the four of a lost clear."""
    rounds = [(EVENT_LINK_DOWN, failed, "live", offset) for offset in LIVE_OFFSETS for failed in "AB"]
    await dropped_sweep(dut, "dropped_clear_live_cobalt", rounds)


@cocotb.test()
@with_context
async def test_dropped_clear_by_failed_host_each_event(dut):
    """The same with the clear written by the host whose side fails, T+1 to T+8, for a link down, a hot reset and
    an FLR. Still in its receive pipeline at the event, the clear is discarded and the count of one stays under
    the three dropped writes, giving four. Once it has left the pipeline it comes first and CONT_DROPPED reads
    three."""
    rounds = [(code, failed, "failed", offset) for offset in FAILED_OFFSETS
              for code, failed in ((EVENT_LINK_DOWN, "A"), (EVENT_HOT_RESET, "B"), (EVENT_FLR, "A"))]
    await dropped_sweep(dut, "dropped_clear_failed_saffron", rounds)


# PEER WRITES MEETING AN EVENT
def monotonic_problems(samples, what):
    """samples are (offset, dropped) past the receive pipeline: a peer write committed at one offset must be
    committed at every later one, because the event then comes later still."""
    kept = [offset for offset, dropped in samples if not dropped]
    lost = [offset for offset, dropped in samples if dropped]
    if kept and lost and max(lost) > min(kept):
        return [f"{what}: peer write dropped at offset(s) {sorted(lost)} but committed at {sorted(kept)}, "
                f"not one threshold"]
    return []


async def peer_spad_round(env, code, failed, offset, value):
    """The live host writes SPAD15 and PEER_SPAD0 in one two-DW write, RX takes its last beat in T, and the event
    input of failed is first sampled in T + offset. Returns the placed offset, CONT_DROPPED and the problems."""
    live = failed.peer
    planned = f"{CODES[code]} of {failed.name}, SPAD{LOCAL_SPAD} and PEER_SPAD{PEER_SPAD} write from host {live.name}"
    await env.rearm()
    await clear_record(env)
    local = (await bar0(live, REG_SPAD + 4 * LOCAL_SPAD))[0]
    write = posted_write_tlp(live, REG_SPAD + 4 * LOCAL_SPAD, [~value & MASK32, value])
    _, sampled, _ = await place(env, [(live, write)], offset, failed, code)
    actual = sampled - await taken(env, write, planned)
    what = f"{planned}, input sampled {actual:+d} from the last beat"
    await recover(env, failed)

    problems = []
    dropped = (await bar0(live, REG_CONT_DROPPED))[0]
    cause = (await bar0(live, REG_CONT_CAUSE))[0]
    header = await bar0(live, REG_CONT_HDR0, 2) + await bar0(live, REG_CONT_HDR0 + 8, 2)
    spad = (await bar0(failed, REG_SPAD + 4 * PEER_SPAD))[0]
    kept = (await bar0(live, REG_SPAD + 4 * LOCAL_SPAD))[0]
    if kept != local:
        problems.append(f"{what}: SPAD{LOCAL_SPAD} of side {live.name} reads {kept:#x}, was {local:#x}; the local DW of "
                        f"a peer write is never applied")
    sent = header_dwords(write) + [0] * (4 - len(header_dwords(write)))
    if decode_cause(cause) != (code, failed.name):
        problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected {cause_text((code, failed.name))}")
    if actual <= IN_PIPELINE:
        # taken while contained, or still in the receive pipeline at the event: handled at ingress, so dropped,
        # counted and recorded as the first TLP handled at ingress (Containment, Events)
        if dropped != 1:
            problems.append(f"{what}: CONT_DROPPED {dropped}, expected 1 for a peer write handled at ingress")
        if not cause & CONT_HAS_HEADER or header != sent:
            problems.append(f"{what}: CONT_CAUSE {cause:#x} and CONT_HDR {[hex(d) for d in header]}, expected bit 30 "
                            f"set and the peer write's header {[hex(d) for d in sent]}")
    else:
        # queued: committed before the event, or dropped from the queue and counted but not logged
        if dropped not in (0, 1):
            problems.append(f"{what}: CONT_DROPPED {dropped}, expected 0 or 1")
        if cause & CONT_HAS_HEADER or any(header):
            problems.append(f"{what}: CONT_CAUSE {cause:#x} and CONT_HDR {[hex(d) for d in header]} for a peer write "
                            f"past the receive pipeline, which is not handled at ingress")
    if spad != 0:
        problems.append(f"{what}: SPAD{PEER_SPAD} of side {failed.name} reads {spad:#x} after its function reset, "
                        f"expected 0, its function reset clearing the scratchpads")
    env.log.info("%s: CONT_DROPPED %d, CONT_CAUSE %#x", what, dropped, cause)
    env.model.cont.settle_dropped(dropped)
    env.scoreboard.settle_dropped()
    return actual, dropped, problems


@cocotb.test()
@with_context
async def test_peer_spad_toward_failed_side_each_event(dut):
    """The bridge armed, the live host writes SPAD15 and PEER_SPAD0 toward the other side in one two-DW write, RX
    takes it in cycle T, and the other side fails (link down of B, hot reset of A, FLR of B) so that T-4 to T+14 first samples the input.
    Taken while contained or still in the receive pipeline at the event, the write is handled at ingress:
    dropped, counted and recorded in CONT_HDR. Past the pipeline it is committed or dropped and counted without
    a log, with one threshold over the offsets. The destination's scratchpad reads 0 after its reset, and the
    writer's own SPAD15 keeps its value, at every offset."""
    env = await start(dut, "peer_spad_sweep_amaranth", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    await measure_leads(env)
    problems, placed = [], set()
    for code, failed in ((EVENT_LINK_DOWN, env.b), (EVENT_HOT_RESET, env.a), (EVENT_FLR, env.b)):
        samples = []
        for offset in PEER_OFFSETS:
            value = env.rng.getrandbits(32) | 1
            actual, dropped, found = await peer_spad_round(env, code, failed, offset, value)
            placed.add((code, actual))
            problems += found
            if actual > IN_PIPELINE:
                samples.append((actual, dropped))
        problems += monotonic_problems(samples, f"{CODES[code]} of {failed.name}")
        env.log.info("%s of %s: dropped past the pipeline %s", CODES[code], failed.name, samples)
    wanted = {(code, offset) for code in CODES for offset in PEER_OFFSETS}
    assert wanted <= placed, f"testbench: rounds {sorted(wanted - placed)} never placed"
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


async def msix_setup(side):
    """MSI-X enabled on side with the doorbell and event vectors unmasked."""
    view = Vectors(side)
    await view.program(DOORBELL)
    await view.program(EVENT_VECTOR)
    await side.host.bar0_write(REG_DB_MASK, [~(1 << DOORBELL) & MASK32])
    await side.host.bar0_write(REG_EVENT_VECTOR, [EVENT_VECTOR])
    await side.host.cfg_write(CFG_MSIX_CAP, CAP_ENABLE_BIT, be=0x8)
    return view


async def doorbell_round(env, code, failed, offset, view):
    """The failed host rings doorbell DOORBELL of the live side, RX takes its last beat in T, and its own event
    input is first sampled in T + offset."""
    live = failed.peer
    planned = f"{CODES[code]} of {failed.name}, PEER_DB_SET from the failed host"
    await env.rearm()
    await clear_record(env)
    mark = view.mark()
    write = posted_write_tlp(failed, REG_PEER_DB_SET, [1 << DOORBELL])
    _, sampled, _ = await place(env, [(failed, write)], offset, failed, code)
    actual = sampled - await taken(env, write, planned)
    what = f"{planned}, input sampled {actual:+d} from the last beat"
    await recover(env, failed)
    await env.cycles(200)

    problems = []
    status = (await bar0(live, REG_DB_STATUS))[0]
    dropped = (await bar0(live, REG_CONT_DROPPED))[0]
    seen = view.seen(mark)
    rung = bool(status >> DOORBELL & 1)
    rings, events = seen.count(DOORBELL), seen.count(EVENT_VECTOR)
    if events != 1:
        problems.append(f"{what}: {events} MSI-X write(s) of EVENT_VECTOR on TX {live.name}, expected 1")
    if actual <= IN_PIPELINE:
        # discarded with the failed side's receive pipeline, and not counted
        if rung or rings or dropped:
            problems.append(f"{what}: DB_STATUS {status:#x}, {rings} doorbell MSI-X write(s), CONT_DROPPED {dropped}; "
                            f"a peer write in the failed side's receive pipeline is discarded and not counted")
    elif not ((rung and rings == 1 and dropped == 0) or (not rung and rings == 0 and dropped == 1)):
        problems.append(f"{what}: DB_STATUS {status:#x}, {rings} doorbell MSI-X write(s), CONT_DROPPED {dropped}; "
                        f"expected applied with one MSI-X write and nothing counted, or dropped and counted once")
    env.log.info("%s: DB_STATUS %#x, MSI-X %s, CONT_DROPPED %d", what, status, seen, dropped)
    # the model cannot place the race, so it takes the doorbell state read back, checked above
    live.state.message.db_status = status
    if rung:
        await live.host.bar0_write(REG_DB_STATUS, [1 << DOORBELL])
    env.model.cont.settle_dropped(dropped)
    env.scoreboard.settle_dropped()
    return actual, 0 if rung else 1, problems


@cocotb.test()
@with_context
async def test_peer_doorbell_from_failed_side_each_event(dut):
    """The bridge armed and MSI-X enabled on the live side, the host of the other side rings one of its doorbells,
    RX takes the write in cycle T, and its own side fails (link down of B, hot reset of A, FLR of B) so that T+1 to
    T+14 first samples the input. In the receive pipeline at the event, the write is discarded without a count.
    Past it, the doorbell is set with exactly one MSI-X write, or dropped and counted once, with one threshold over
    the offsets. The live side gets exactly one MSI-X write on its EVENT_VECTOR each time."""
    env = await start(dut, "peer_doorbell_sweep_cinnabar", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    await measure_leads(env)
    problems, placed = [], set()
    for code, failed in ((EVENT_LINK_DOWN, env.b), (EVENT_HOT_RESET, env.a), (EVENT_FLR, env.b)):
        view = await msix_setup(failed.peer)
        samples = []
        for offset in [offset for offset in PEER_OFFSETS if offset > 0]:
            actual, dropped, found = await doorbell_round(env, code, failed, offset, view)
            placed.add((code, actual))
            problems += found
            if actual > IN_PIPELINE:
                samples.append((actual, dropped))
        problems += monotonic_problems(samples, f"{CODES[code]} of {failed.name}")
        env.log.info("%s of %s: dropped past the pipeline %s", CODES[code], failed.name, samples)
    wanted = {(code, offset) for code in CODES for offset in PEER_OFFSETS if offset > 0}
    assert wanted <= placed, f"testbench: rounds {sorted(wanted - placed)} never placed"
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# EVENTS OF BOTH SIDES CLOSE TOGETHER
BOTH_OFFSETS = tuple(range(-16, 17, 2)) + (-5, -3, -1, 1, 3, 5)
QUIET_VECTOR_GAP = 3  # acted-on cycles apart within which the first event's MSI-X cannot have been taken


async def both_round(env, codes, gap, views):
    """Side A's event input is first sampled in cycle S and side B's in S + gap."""
    what = f"{CODES[codes['A']]} of A and {CODES[codes['B']]} of B {gap:+d} cycles later"
    await clear_record(env)
    marks = {name: view.mark() for name, view in views.items()}
    sample_a = env.cycle + 8 + max(0, -gap)
    sample_b = sample_a + gap
    plan = {}
    for side, cycle in ((env.a, sample_a), (env.b, sample_b)):
        plan.setdefault(cycle - 1, []).append(side)
    for cycle in sorted(plan):
        await at_cycle(env, cycle)
        env.fail({side: codes[side.name] for side in plan[cycle]})
    await env.cycles(RESET_CYCLES)
    env.recover(env.a, env.b)
    for side in env.sides:
        await reenumerate(env, side, segments=False)
    await env.quiesce()
    await env.cycles(100)

    problems, second_count = [], None
    first = "A" if gap >= 0 else "B"
    want = (codes[first], first)
    for side in env.sides:
        cause = (await bar0(side, REG_CONT_CAUSE))[0]
        if decode_cause(cause) != want or cause & CONT_HAS_HEADER:
            problems.append(f"{what}: CONT_CAUSE {cause:#x} read by host {side.name}, expected {cause_text(want)} "
                            f"with bit 30 clear")
    status = await wait_flushed(env, env.a, what, problems)
    if not status & STATUS_CONTAINED or status & 0x3C:
        problems.append(f"{what}: CONT_STATUS {status:#x}, expected contained, nothing armed, no side in reset")
    for name, view in views.items():
        count = view.seen(marks[name]).count(EVENT_VECTOR)
        # The side that fails first never gets the interrupt. The other is raised one at the first event and is
        # dropped by its own event unless it has started, and the egress takes a vector 4 cycles after its raise
        # at the earliest (Doorbells, scratchpads and MSI-X).
        second = name != first and gap != 0
        if second:
            second_count = count
        allowed = (0, 1) if second and abs(gap) > QUIET_VECTOR_GAP else (0,)
        if count not in allowed:
            problems.append(f"{what}: {count} MSI-X write(s) of EVENT_VECTOR on TX {name}, expected "
                            f"{' or '.join(map(str, allowed))}")
    env.log.info("%s: CONT_STATUS %#x, MSI-X %s", what, status,
                 {name: view.seen(marks[name]) for name, view in views.items()})
    return second_count, problems


@cocotb.test()
@with_context
async def test_events_of_both_sides_close_together(dut):
    """MSI-X enabled on both sides with EVENT_VECTOR unmasked. Side B's event input is first sampled from sixteen
    cycles before to sixteen after side A's, each a link down, hot reset or FLR drawn at random: the record holds the
    event acted on first (side A's when both are acted on in one cycle), the bridge is contained with nothing
    armed, the side failing first gets no interrupt, and the other gets none when the two events are acted on
    within three cycles. Beyond that the other side may get one or none, with one threshold over the gaps for
    each side and kind of second event. After the last round both hosts re-arm and traffic crosses."""
    env = await start(dut, "both_sides_close_mulberry", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    problems = []
    samples = {}
    for gap in BOTH_OFFSETS:
        views = {side.name: await msix_setup(side) for side in env.sides}
        codes = {name: env.rng.choice(tuple(CODES)) for name in "AB"}
        count, found = await both_round(env, codes, gap, views)
        problems += found
        if count is not None:
            second = "B" if gap > 0 else "A"
            cuts = codes[second] in (EVENT_LINK_DOWN, EVENT_HOT_RESET)
            samples.setdefault((second, cuts), []).append((abs(gap), count))
    # The vector raised at the first event is sent when it has started before the second event is acted on
    # (cut short instead if that event is a link down or hot reset and comes inside its two beats). Up to the
    # second event every round runs alike, so for one kind of second event a later one can only keep it.
    for (name, cuts), taken in sorted(samples.items()):
        kind = "a link down or hot reset" if cuts else "an FLR"
        sent = [gap for gap, count in taken if count]
        lost = [gap for gap, count in taken if not count]
        if sent and lost and min(sent) < max(lost):
            problems.append(f"EVENT_VECTOR on TX {name} with {kind} of {name} second: sent at gaps {sorted(sent)} "
                            f"and lost at {sorted(lost)}, not one threshold")
        env.log.info("EVENT_VECTOR on TX %s with %s of %s second, (gap, MSI-X writes): %s", name, kind, name,
                     sorted(taken))
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# FAR EVENT WHILE THE ANSWER IS HALF SENT
ANSWER_BEATS = (1, 2, 20, 40, 60, 79)  # beats of the 80-beat answer taken by TX when the far input changes


async def beats_taken(env, side, count, what):
    """Return in the cycle in which TX of side has taken count beats since the call."""
    bus = side.ctrl.tx_bus
    seen = 0
    edge = RisingEdge(env.dut.i_clk)
    for _ in range(20_000):
        await edge
        if bus.tvalid.value.binstr == "1" and bus.tready.value.binstr == "1":
            seen += 1
            if seen == count:
                return env.cycle
    raise AssertionError(f"{what}: TX {side.name} took {seen} beats, not {count}")


@cocotb.test()
@with_context
async def test_far_event_while_answer_half_sent(dut):
    """A host reads 4 KB through its window (sixteen completions of 256 bytes, 80 beats) with its TX paused at
    random in half the cycles, and the far side gets a link down, hot reset or FLR while the answer leaves: after
    its first header, or its 2nd, 20th, 40th, 60th or 79th beat. The answer's first completion has started, so the
    read finishes with its real data, whole and in order, and the scoreboard finds nothing else on either TX."""
    env = await start(dut, "far_event_mid_answer_sorrel", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    problems = []
    number = 0
    for code in CODES:
        for beat in ANSWER_BEATS:
            near = env.a if number % 2 == 0 else env.b
            far = near.peer
            what = f"{CODES[code]} of {far.name} after beat {beat} of the answer to host {near.name}"
            await env.quiesce()
            near.ctrl.tx_pause(0.5)
            handle = near.host.window_read(0, place_offset(PLACE, 0x2_0000 + 0x1000 * number), 4096)
            cycle = await beats_taken(env, near, beat, what)
            env.fail({far: code})
            await wait_answers(env, [handle], 4_000, what)
            near.ctrl.tx_pause(0)
            kind = answer_kind(handle)
            first = header_cycle(near, handle.completions[0])
            if kind != "data" or len(handle.data) != 4096 or len(handle.completions) != 16:
                problems.append(f"{what}: answered {kind} in {len(handle.completions)} completion(s) with "
                                f"{len(handle.data)} bytes, expected the real 4 KB in 16")
            if first > cycle:
                problems.append(f"testbench: {what}: first completion in cycle {first}, after the event in {cycle}")
            await recover(env, far, segments=True)
            await env.rearm()
            number += 1
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    await after_rearm_traffic(env, writes=10, reads=4)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# SECOND EVENT DURING THE FLUSH
FLUSH_GAPS = (0, 1, 2, 3, 4, 6, 8, 12, 16, 18, 19, 20, 21, 22, 24, 28, 40, 64)
HELD_READS = 6


@cocotb.test()
@with_context
async def test_requester_event_during_flush_of_far_event(dut):
    """Host A has six 512-byte reads waiting at B's completer when side B's link drops or B goes through a hot reset,
    so each is owed one Completer Abort. Side A then fails too (link down, hot reset or FLR), its input first
    sampled 0 to 64 cycles after B's: answers not started by A's event are dropped with A's reads, none leaves
    TX A after that, the record keeps B's event (A's when both are acted on in one cycle), the flush finishes
    and the bridge re-arms once both hosts arm, with traffic crossing again. The sweep must reach rounds with
    answers sent before A's event and rounds without."""
    env = await start(dut, "flush_second_event_marigold", watchdog=1_500_000, tx_pause=0.2, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    near, far = env.a, env.b
    problems, counts = [], []
    for number, gap in enumerate(FLUSH_GAPS):
        far_code = (EVENT_LINK_DOWN, EVENT_HOT_RESET)[number % 2]
        near_code = tuple(CODES)[number % 3]
        what = f"{CODES[far_code]} of B, then {CODES[near_code]} of A sampled {gap} cycle(s) later"
        await clear_record(env)
        mark = len(far.mem.requests)
        far.mem.latency = 3_000
        handles = [near.host.window_read(0, place_offset(PLACE, 0x3_0000 + 0x2000 * number + 0x200 * n), 512)
                   for n in range(HELD_READS)]
        await env.wait_for(lambda: len(far.mem.requests) - mark >= HELD_READS, 4_000, f"{what}: pieces on TX B")
        await env.cycles(20)
        if gap == 0:
            env.fail({far: far_code, near: near_code})
        else:
            env.fail({far: far_code})
            await at_cycle(env, env.cycle + gap)
            env.fail({near: near_code})
        await env.cycles(RESET_CYCLES)
        far.mem.latency = (8, 24)
        env.recover(near, far)
        for side in env.sides:
            await reenumerate(env, side)
        await env.quiesce()

        # answers on TX A after A's event are judged by the scoreboard, which knows the TLPs allowed to follow
        answered = sum(1 for handle in handles if handle.completions)
        want = (near_code, "A") if gap == 0 else (far_code, "B")
        cause = (await bar0(near, REG_CONT_CAUSE))[0]
        if decode_cause(cause) != want:
            problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected {cause_text(want)}")
        status = await wait_flushed(env, near, what, problems)
        if not status & STATUS_CONTAINED or status & 0x3C:
            problems.append(f"{what}: CONT_STATUS {status:#x}, expected contained, nothing armed, no side in reset")
        env.log.info("%s: %d of %d reads answered before A's event, CONT_STATUS %#x", what, answered, HELD_READS, status)
        counts.append((gap, answered))
        await env.rearm()
    env.log.info("(gap, reads answered before A's event): %s", counts)
    if not (any(answered for _, answered in counts) and any(not answered for _, answered in counts)):
        problems.append(f"testbench: the sweep never reached both a round with answers sent before A's event and "
                        f"one without, (gap, answered) {counts}")
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    await after_rearm_traffic(env, writes=10, reads=4)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# DOORBELL BEHIND A WINDOW WRITE
DATA_OFFSETS = tuple(range(1, 25))
HELD_OFFSETS = (1, 2, 3, 4, 6, 10, 16, 24)  # rounds with the window write held by posted credit at the live TX
DATA_BYTES = 256


async def doorbell_behind_write_round(env, code, failed, offset, view, number, held):
    """The failed host sends a 256-byte window write and then rings a doorbell of the live side, with its own
    event input first sampled offset cycles after RX takes the doorbell's last beat. With held, the live TX has
    no posted credit until after the event, so the window write cannot start."""
    live = failed.peer
    planned = f"{CODES[code]} of {failed.name}, window write{' held by credit' if held else ''} and PEER_DB_SET behind it"
    await env.rearm()
    await clear_record(env)
    if held:
        live.ctrl.set_credits(ph=0)
    mark = view.mark()
    address = failed.host.bars[2] + place_offset(PLACE, 0x5_0000 + 0x1000 * (number % 64))
    data = bytes(env.rng.getrandbits(8) for _ in range(DATA_BYTES))
    window = failed.host.memory_tlp(True, address)
    window.set_addr_be_data(address, data)
    ring = posted_write_tlp(failed, REG_PEER_DB_SET, [1 << DOORBELL])
    failed.host.send(window)
    await taken(env, window, planned)
    _, sampled, _ = await place(env, [(failed, ring)], offset, failed, code)
    actual = sampled - await taken(env, ring, planned)
    what = f"{planned}, input sampled {actual:+d} from the doorbell's last beat"
    if held:
        await env.cycles(EVENT_LATENCY + 4)
        live.ctrl.set_credits(ph=DEFAULT_CREDITS["ph"])
    await recover(env, failed, segments=True)
    await env.cycles(200)

    problems = []
    seen = view.seen(mark)
    tx = [(cycle, tlp) for cycle, tlp in live.ctrl.tx_log if cycle >= window.rx_cycle and tlp is not None
          and (tlp.fmt, tlp.type) in MEMORY_WRITES]
    delivered = [cycle for cycle, tlp in tx if tlp.length == DATA_BYTES // 4 and bytes(tlp.data[:DATA_BYTES]) == data]
    rings = [cycle for cycle, tlp in tx if view.vector_of(tlp) == DOORBELL]
    status = (await bar0(live, REG_DB_STATUS))[0]
    dropped = (await bar0(live, REG_CONT_DROPPED))[0]
    rung = bool(status >> DOORBELL & 1)
    if seen.count(EVENT_VECTOR) != 1:
        problems.append(f"{what}: {seen.count(EVENT_VECTOR)} MSI-X write(s) of EVENT_VECTOR on TX {live.name}, expected 1")
    if len(rings) != (1 if rung else 0) or len(delivered) > 1:
        problems.append(f"{what}: DB_STATUS {status:#x} with {len(rings)} doorbell MSI-X write(s) and the window write "
                        f"sent {len(delivered)} time(s)")
    if rung and not delivered:
        problems.append(f"{what}: doorbell applied but the window write ahead of it never left TX {live.name}")
    if rings and delivered and rings[0] < delivered[0]:
        problems.append(f"{what}: doorbell MSI-X write in cycle {rings[0]} before the window write in {delivered[0]}")
    if held and (rung or delivered):
        problems.append(f"{what}: window write sent {len(delivered)} time(s) and DB_STATUS {status:#x}, although no "
                        f"posted credit was given until after the event")
    if rung and actual <= IN_PIPELINE:
        problems.append(f"{what}: doorbell applied although it was in the failed side's receive pipeline")
    # A write counts when it left the receive pipeline and never reached its TX (or the registers); the window
    # write leaves 3 cycles after its last beat, the doorbell 4 after its own.
    window_out = window.rx_end + 3 < sampled + EVENT_LATENCY
    ring_out = actual > IN_PIPELINE
    want = (1 if window_out and not delivered else 0) + (1 if ring_out and not rung else 0)
    if dropped != want:
        problems.append(f"{what}: CONT_DROPPED {dropped}, expected {want} (window write sent {bool(delivered)}, "
                        f"doorbell applied {rung})")
    env.log.info("%s: window write sent %s, DB_STATUS %#x, MSI-X %s, CONT_DROPPED %d", what, delivered, status, seen,
                 dropped)
    live.state.message.db_status = status
    if rung:
        await live.host.bar0_write(REG_DB_STATUS, [1 << DOORBELL])
    env.model.cont.settle_dropped(dropped)
    env.scoreboard.settle_dropped()
    return actual, (bool(delivered), rung), problems


@cocotb.test()
@with_context
async def test_doorbell_behind_window_write_at_source_event(dut):
    """The host of one side sends a 256-byte window write toward the other and rings a doorbell of the other
    behind it, and its own side fails (link down of A, hot reset of B, FLR of A) with the input first sampled 1 to
    24 cycles after RX takes the doorbell, with posted credit at the live TX and, at some offsets, without it
    until after the event. A doorbell applied never passes its data: its one MSI-X write follows
    the window write on the live TX. The EVENT_VECTOR interrupt is sent once. CONT_DROPPED counts exactly the
    writes that left the failed side's receive pipeline and were lost."""
    env = await start(dut, "doorbell_behind_data_vermilion", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    await measure_leads(env)
    problems, placed = [], set()
    number = 0
    for code, failed in ((EVENT_LINK_DOWN, env.a), (EVENT_HOT_RESET, env.b), (EVENT_FLR, env.a)):
        view = await msix_setup(failed.peer)
        outcomes = []
        for offset, held in [(offset, False) for offset in DATA_OFFSETS] + [(offset, True) for offset in HELD_OFFSETS]:
            actual, outcome, found = await doorbell_behind_write_round(env, code, failed, offset, view, number, held)
            number += 1
            placed.add((code, actual, held))
            outcomes.append((actual, outcome))
            problems += found
        env.log.info("%s of %s: (offset, (window write sent, doorbell applied)) %s", CODES[code], failed.name, outcomes)
        reached = {outcome for _, outcome in outcomes}
        if not {(False, False), (True, True)} <= reached:
            problems.append(f"{CODES[code]} of {failed.name}: the sweep reached only {sorted(reached)}")
    wanted = {(code, offset, False) for code in CODES for offset in DATA_OFFSETS}
    wanted |= {(code, offset, True) for code in CODES for offset in HELD_OFFSETS}
    assert wanted <= placed, f"testbench: rounds {sorted(wanted - placed)} never placed"
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# FIRST ACCESS AS THE FUNCTION RESET ENDS
RELEASE_OFFSETS = tuple(range(-3, 5))


@cocotb.test()
@with_context
async def test_first_write_around_reset_end(dut):
    """A side fails (link down, hot reset or FLR, each side), and its host presents a BAR0 write on RX from three
    cycles before to four after the cycle its event input returns. RX holds the write until the function reset has
    ended, and it is then handled like any other TLP: refused because Memory Space Enable is clear, logged with
    cause 4 and its header, and counted once in CNT_REFUSED. Nothing of it reaches the bridge during the reset."""
    env = await start(dut, "first_write_release_heather", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    problems = []
    for code in CODES:
        for failed in env.sides:
            for offset in RELEASE_OFFSETS:
                what = f"{CODES[code]} of {failed.name}, BAR0 write presented {offset:+d} from the input's return"
                env.fail({failed: code})
                release = env.cycle + RESET_CYCLES
                tlp = posted_write_tlp(failed, REG_RID_CTRL, [1])
                for cycle, action in sorted(((release, "release"), (release + offset, "send")),
                                            key=lambda entry: (entry[0], entry[1] == "send")):
                    await at_cycle(env, cycle)
                    if action == "release":
                        env.recover(failed)
                    else:
                        failed.host.send(tlp)
                await taken(env, tlp, what)
                if tlp.rx_cycle <= release + 1:
                    problems.append(f"{what}: RX took the write in cycle {tlp.rx_cycle}, with the input returning "
                                    f"only at edge {release + 1}")
                await reenumerate(env, failed, segments=False)
                await env.quiesce()
                cause = (await bar0(failed, REG_ERR_CAUSE))[0]
                header = (await bar0(failed, REG_ERR_HDR0))[0]
                refused = (await bar0(failed, REG_CNT_REFUSED))[0]
                sent = header_dwords(tlp)[0]
                if cause != ERR_VALID | CAUSE_MEMORY_DISABLED or header != sent or refused != 1:
                    problems.append(f"{what}: ERR_CAUSE {cause:#x}, ERR_HDR0 {header:#x}, CNT_REFUSED {refused}, "
                                    f"expected {ERR_VALID | CAUSE_MEMORY_DISABLED:#x}, {sent:#x} and 1")
                env.log.info("%s: taken in cycle %d, return sampled at %d, ERR_CAUSE %#x", what, tlp.rx_cycle,
                             release + 1, cause)
                await failed.host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
                await failed.host.bar0_write(REG_CNT_REFUSED, [0])
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# RECORD CLEAR WITH A WINDOW WRITE BEHIND IT
HEADER_OFFSETS = tuple(range(12, -5, -1))
HANDLED_BY = 2  # cycles after a TLP leaves the receive pipeline by which it has surely been handled at ingress


async def header_round(env, code, failed, offset, number):
    """While contained, the live host clears the record and sends a 64-byte window write right behind the clear.
    The event input of failed is first sampled offset cycles after RX takes the clear's last beat."""
    live = failed.peer
    planned = f"{CODES[code]} of {failed.name}, CONT_CAUSE clear and a window write behind it from host {live.name}"
    await live.host.bar0_write(REG_CONT_DROPPED, [0])
    await env.quiesce()
    clear = posted_write_tlp(live, REG_CONT_CAUSE, [CONT_VALID])
    address = live.host.bars[2] + place_offset(PLACE, 0x6_0000 + 0x100 * (number % 256))
    window = live.host.memory_tlp(True, address)
    window.set_addr_be_data(address, bytes(64))
    _, sampled, _ = await place(env, [(live, clear), (live, window)], offset, failed, code)
    actual = sampled - await taken(env, clear, planned)
    await taken(env, window, planned)
    acted = sampled + EVENT_LATENCY
    what = f"{planned}, input sampled {actual:+d} from the clear's last beat, write's last beat {window.rx_end - acted:+d} " \
           f"from the cycle the event is acted on"
    await recover(env, failed)

    problems = []
    cause = (await bar0(live, REG_CONT_CAUSE))[0]
    header = await bar0(live, REG_CONT_HDR0, 2) + await bar0(live, REG_CONT_HDR0 + 8, 2)
    sent = header_dwords(window) + [0] * (4 - len(header_dwords(window)))
    recorded = bool(cause & CONT_HAS_HEADER)
    if recorded != any(header) or header not in (sent, [0] * 4):
        problems.append(f"{what}: CONT_CAUSE {cause:#x} with CONT_HDR {[hex(d) for d in header]}, expected bit 30 "
                        f"to show whether CONT_HDR holds the write's header {[hex(d) for d in sent]}")
    if actual > -EVENT_LATENCY:
        # the clear comes first, the event is recorded, and with it the first TLP handled at ingress from the
        # cycle it is acted on (Ordering)
        if decode_cause(cause) != (code, failed.name):
            problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected {cause_text((code, failed.name))}")
        if window.rx_end >= acted and not recorded:
            problems.append(f"{what}: the write was received after the event was acted on, but CONT_HDR is empty")
        if window.rx_end + PIPELINE_EXIT + HANDLED_BY < acted and recorded:
            problems.append(f"{what}: CONT_HDR holds the write, handled at ingress before the event was acted on")
    elif decode_cause(cause) is not None:
        problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected empty, the clear coming after the event")
    if not cause & CONT_VALID and (cause & CONT_HAS_HEADER or any(header)):
        # a clear empties the header with the cause, and no header is recorded without an event (Containment,
        # Events and the CONT_HDR row of the containment block)
        problems.append(f"{what}: CONT_CAUSE {cause:#x} with CONT_HDR {[hex(d) for d in header]}, expected bit 30 "
                        f"clear and CONT_HDR zero with the record empty")
    # the bridge stays contained, so the window write is dropped at ingress and counted once, the clear being
    # a BAR0 write (Containment, Events)
    dropped = (await bar0(live, REG_CONT_DROPPED))[0]
    if dropped != 1:
        problems.append(f"{what}: CONT_DROPPED {dropped} after a clear to 0, expected 1 for the window write "
                        f"dropped at ingress")
    env.log.info("%s: CONT_CAUSE %#x, CONT_DROPPED %d", what, cause, dropped)
    env.model.cont.settle_dropped(dropped)
    env.scoreboard.settle_dropped()
    return actual, recorded, problems


@cocotb.test()
@with_context
async def test_record_clear_with_ingress_write_behind(dut):
    """Contained bridge. The live host writes CONT_CAUSE bit 31 and a 64-byte window write straight behind it, and
    the other side fails (link down of B, FLR of A) with its input first sampled from four cycles before to twelve
    after RX takes the clear. When the clear comes first, the new event is recorded, and CONT_HDR holds the write
    exactly when it was handled at ingress from the cycle the event is acted on: always when it was received
    after that cycle, never when it had left the receive pipeline well before it, with one threshold between.
    When the clear comes later, the record is empty with bit 30 clear and CONT_HDR zero. Bit 30 always agrees
    with CONT_HDR, and CONT_DROPPED, cleared before each round, counts the one write dropped at ingress."""
    env = await start(dut, "record_header_behind_clear_ochre", watchdog=1_500_000, tx_pause=0, rx_gaps=0)
    OpenRegisters(env, CONT_OFFSETS)
    env.fail({env.b: EVENT_LINK_DOWN})
    await recover(env, env.b, segments=True)
    await measure_leads(env)
    problems, placed = [], set()
    number = 0
    for code, failed in ((EVENT_LINK_DOWN, env.b), (EVENT_FLR, env.a)):
        samples = []
        for offset in HEADER_OFFSETS:
            actual, recorded, found = await header_round(env, code, failed, offset, number)
            number += 1
            placed.add((code, actual))
            problems += found
            if actual > -EVENT_LATENCY:
                samples.append((actual, recorded))
        kept = [offset for offset, recorded in samples if recorded]
        lost = [offset for offset, recorded in samples if not recorded]
        if kept and lost and max(kept) > min(lost):
            problems.append(f"{CODES[code]} of {failed.name}: CONT_HDR recorded at offsets {kept} and empty at {lost}, "
                            f"not one threshold")
        env.log.info("%s of %s: (offset, header recorded) %s", CODES[code], failed.name, samples)
    wanted = {(code, offset) for code in (EVENT_LINK_DOWN, EVENT_FLR) for offset in HEADER_OFFSETS}
    assert wanted <= placed, f"testbench: rounds {sorted(wanted - placed)} never placed"
    await finish_contained(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)
